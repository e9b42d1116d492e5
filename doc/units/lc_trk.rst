lc_trk outbound trackers
========================

``lc_trk`` holds every line request of the local cluster from the moment it
leaves ``lc_port`` until its response has been handed back to the port. Each
request takes one tracker of its own domain. The tracker sends the request to
the local home or to the peer, catches the response, stores read data in the
inbound line buffer and waits until every older request of the same domain
and direction has been answered. Trackers are numbered 0 to
``Cfg.num_trackers - 1`` and the tracker number is the ID that the home and
the peer see, so a number is never in use twice.

The unit is built from the modules below. ``lc_trk`` keeps the request
fields and connects the others. The tracker states live in ``lc_trk_state``,
which gives the other modules one flag per tracker and state (free, queued,
waiting on the home, at the peer, landing, done, resend) instead of the state
itself.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``lc_trk``
     - Request fields, dispatch lists, busy domains towards the peer, resend pick
   * - ``lc_trk_state``
     - Tracker states, response codes, quarantine and the granted coherent state
   * - ``lc_trk_respond``
     - Order and burst lists, write retirement, read and B selection and presentation, inbound buffer
   * - ``lc_trk_alloc``
     - Free tracker picks, ``req_ready_o``, ``req_spare_o``, drained groups, and the allocation fields of a line or coherent request
   * - ``lc_trk_capture``
     - Matching of local, semaphore and peer responses, grants and returned numbers to their trackers, ``home_rsp_ready_o``, inbound buffer write port and hold register
   * - ``lc_trk_coh_rsp``
     - Snoops to the port, grant counts, choice and offer of coherent responses, the tracker held by the port
   * - ``lc_trk_dispatch``
     - Dispatch decisions, outbound buffer, local requests and packets to the peer
   * - ``lc_trk_answer``
     - Snoop answer pools of every domain
   * - ``lc_trk_keep``
     - Dirty answer lines, orphaned write-backs and ``RECOVERED``
   * - ``lc_trk_list``
     - A set of FIFOs of tracker numbers, built as linked lists through one next-pointer array
   * - ``lc_trk_pick``
     - Balanced-tree priority encoder that finds the lowest set bit, or the highest with ``Highest`` set

The modules meet at the contracts below. A combinational output is valid in
the cycle of its inputs, and nothing passes between the modules through a
register that the contract does not name.

.. list-table::
   :header-rows: 1

   * - Module
     - Contract
   * - ``lc_trk_alloc``
     - ``alloc_o`` and its fields are combinational from the request and the registered pick of the request's domain (see `Allocation`_). ``answer_o`` marks a snoop answer, which takes no tracker.
   * - ``lc_trk_capture``
     - The hit flags and tracker numbers are combinational in the cycle of the response, from the tracker flags of that cycle. Read data is written into the inbound buffer in the same cycle or, from the hold register, in the next. ``granted_o`` is registered and changes in the cycle after a semaphore answer.
   * - ``lc_trk_coh_rsp``
     - The choice is made in turn cycle 1 for ``select_domain_i``, with an inbound buffer read (``coh_read_o``) whose data is taken in the next cycle. ``coh_take_o`` is asserted in turn cycle 3 when the port takes the offer, and ``port_valid_o`` and ``port_index_o`` name the tracker the port holds from the next cycle until ``coh_delivered_i``. Snoops pass through in the cycle they are delivered.
   * - ``lc_trk_dispatch``
     - Takes the dispatch list heads and the resend pick in turn cycle d - 1, and ``home_xfer_o`` and ``tx_first_o`` pop the lists and move the tracker state in turn cycle d.
   * - ``lc_trk_state``
     - Every event moves its tracker at the next clock edge. The state flags, ``resp_o``, ``coh_state_o`` and ``coh_has_data_o`` come straight from flops.
   * - ``lc_trk_respond``
     - ``retire_o`` is combinational in turn cycle d for domain d. ``read_pick_o`` and ``burst_pick_o`` are combinational in the selection cycle, and the responses are registered and presented in the next cycle. The inbound buffer is read at ``coh_choice_index_i`` whenever ``coh_read_i`` is high, and its data comes out in the next cycle.
   * - ``lc_trk_answer``
     - An answer is stored in the cycle it arrives. ``ready_o``, ``head_o``, ``index_o`` and ``blocked_o`` are combinational from the stored pools, and an entry is freed in the cycle its packet is transferred.

Tracker life
------------

A tracker moves through the states below. Only the transitions shown exist,
and each is caused by exactly one event on one tracker, so a tracker can never
have two requests outstanding.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Left on
   * - ``FREE``
     - Available to its domain
     - Allocation, to ``QUEUED`` (or ``DONE`` when the port already found an error)
   * - ``QUEUED``
     - Waiting in its domain's local or remote dispatch list
     - Transfer to ``lc_home`` (``HOME``) or first packet to ``lc_sched`` (``PEER``)
   * - ``HOME``
     - Waiting for the local home, or for ``lc_sem``
     - Local response or semaphore answer (``LANDING``)
   * - ``PEER``
     - Waiting for the peer
     - ``RD_RSP``, ``WR_RSP``, ``SEM_RSP``, a grant or a returned tracker number (``LANDING``), a link-down timeout for a non-coherent read or write (``DONE`` with SLVERR, quarantined), a new session (``DONE`` with SLVERR, or ``RESEND`` for a coherent release after a peer die reset)
   * - ``LANDING``
     - Response taken, read data being written
     - Always the next cycle (``DONE``)
   * - ``DONE``
     - Complete, waiting for its turn in the response order
     - Presentation of a read or of a B, or retirement of a write line that is not the last of its burst. A coherent tracker leaves when the port takes its response (``PORT``)
   * - ``PORT``
     - Coherent response held by the port
     - The cluster takes it (``FREE``, or ``QUARANTINE``)
   * - ``RESEND``
     - Coherent write-back or evict to send again after a peer die reset
     - Its packet to ``lc_sched`` (``PEER``)
   * - ``QUARANTINE``
     - Answered at a link-down timeout, number kept out of use until the late response
     - The late ``RD_RSP`` or ``WR_RSP``, or ``session_reset_i`` (``FREE``)

Every shared resource of the unit is used on a fixed cycle of the four-cycle
domain rotation, so nothing one domain does changes when another domain's
work happens. The table gives the rotation for domain d (turn cycles are
counted modulo 4 and every action needs ``time_i.run``, except the pick).

.. list-table::
   :header-rows: 1

   * - Turn cycle
     - Action for domain d
   * - d - 1
     - Dispatch decision and outbound buffer read
   * - d
     - Line request transfer, local request and packet transfers, local response transfer, write line retirement
   * - d + 1
     - Free tracker pick for the next rotation
   * - 1, when d owns the next response turn
     - Choice of the next coherent response, inbound buffer read
   * - 2, when d owns the next response turn
     - Selection of the next read line and B when the port has room, inbound buffer read
   * - 3, when d owns the next response turn
     - ``rd_rsp_valid_o`` and ``wr_rsp_valid_o`` with the selected items

Allocation
----------

The pick for domain d runs in turn cycle d + 1 over the flops of d's free
trackers, where ``tables_i.group_owner`` gives each group of
``Cfg.tracker_group`` trackers its domain. The lowest free number wins. The
result is registered and drives ``req_ready_o[d]`` in turn cycle d, three
cycles later, and ``req_ready_o[d]`` is low in every other cycle. A tracker
freed in cycle c is therefore offered by the first pick at c + 1 or later.
Because the pick only looks at d's own trackers and runs at a fixed time,
``req_ready_o[d]`` depends on d's own state and on time only.

A group whose bit of ``tables_i.group_drain`` is set is left out of the pick,
so its domain allocates none of its trackers while requests already there
finish. ``group_drained_o[g]`` is registered and reads 1 when group g is
draining and all its trackers are ``FREE``. This is the first step of a
handover. The second step changes ``group_owner`` through a table switch,
which ``lc_cfg`` allows only for drained groups.

At allocation the request fields go to flops indexed by tracker number, and
the mask and data of a write go to the outbound buffer. The tracker is appended
to its domain's read or write order list and, unless ``err`` is not OKAY, to
its domain's local or remote dispatch list. A request with an error is
``DONE`` at once with that response and is never sent anywhere.

Dispatch
--------

Each domain has two dispatch lists, one per destination, both in allocation
order. While the link is down only the remote list waits, so local requests of
a domain can overtake its remote ones. The home keeps write order per
destination, and a local and a remote write never name the same line, so
this is safe.

In turn cycle d - 1 we look at the heads of d's two lists and register an
offer for each channel, which is presented in turn cycle d. A remote request
is offered only while ``link_up_i`` is high. The packets are:

.. list-table::
   :header-rows: 1

   * - Request
     - Packets, in consecutive transfers of the domain's channel
   * - Read
     - ``RD`` (header), body ``lc_req_body_t``
   * - Write, all 64 mask bits set
     - ``WR`` (data), body ``lc_req_body_t``, line in ``data``
   * - Partial write
     - ``WMASK`` (header), body ``lc_mask_body_t``, then ``WR``
   * - Semaphore operation
     - ``SEM_OP`` (header), body ``lc_sem_body_t``

Unused body bits, and ``data`` of a header packet, are zero. The mask and
data of ``home_req_o`` are zero for a read.

A semaphore operation homed here takes the local list like a home request,
but its offer goes out on ``sem_req_valid_o`` instead of ``home_req_valid_o``
and counts as taken at once, because ``lc_sem`` has no ready. It never reads
the outbound buffer. The operation is decided at allocation: a read is a
try-acquire, a write in lane 0 a release, and a write in lane 1 a subscribe
when line bit 128 is set and an unsubscribe otherwise.

The outbound buffer has one read port, and it is read in turn cycle d - 1 for
domain d only. When both of d's heads need it (a local write and a remote
``WR`` or ``WMASK``), they take turns round-robin and the loser is not offered
in that rotation. The ``WR`` of a started pair always wins, so it follows its
``WMASK`` in the next transfer of the channel, as ``lc_sched`` requires. The
pair is finished even if the link goes down in between, because the transmit
queue keeps its packets across a resumed session.

An offer not taken is simply made again in a later rotation. If the calendar
is held (``time_i.run`` low) between decision and offer, the offer waits for
the domain's cycle with ``run`` high. The outbound buffer returns its data in
the cycle after a read only, so in every held cycle it is read again at the
same address. A request allocated in cycle c is offered
at the earliest in cycle c + 4.

The decision is worked out for every domain at once, each from its own list
heads, answer pool and flags, and the turn cycle only selects one result at
the end. This keeps the frame time off the long paths into the read
addresses of the outbound buffer and of the dirty line RAM.

Responses
---------

Local responses come from ``lc_home`` on its rotation channel, semaphore
answers from ``lc_sem`` three cycles after the operation, and remote ones
from ``lc_link`` (``RD_RSP``, ``WR_RSP`` and ``SEM_RSP`` only). A response is
taken only for a tracker that waits on that source, belongs to the response's
domain and has the right kind (semaphore or not, and direction). Anything else
is dropped, which never happens in normal operation and is asserted.

A semaphore answer writes nothing into the inbound buffer. Its granted bit
is kept in a flop per tracker, and at presentation the R data of an OKAY
try-acquire is that bit in bit 0 and zero elsewhere. The tracker otherwise
moves through ``LANDING`` and ``DONE`` in the same cycles as any response.

Both sources write read data into the inbound buffer, which has one write
port. A received line always writes at once. A local line writes at once when
the port is free, or otherwise goes to a one-line hold register and writes in
the next cycle. To keep the hold register from ever being needed twice, the
local response channel refuses transfers (``home_rsp_ready_o`` low for every
domain) in the last beat of every slot, ``time_i.beat == 4``. Received lines
are at least one slot apart, so between two of them there is always a cycle
without a local line, in which the hold register drains. The cost is 4 of the
20 local response cycles of each domain per frame.

Whatever the write port does, a response taken in cycle c puts its tracker in
``LANDING`` in cycle c + 1 and ``DONE`` in cycle c + 2, and its data is in the
buffer by then. An error from the port is ``DONE`` in the cycle after
allocation, and a completion by a timeout or a new session in the cycle after
the event.

Order and presentation
----------------------

In turn cycle 2 of turn t we look at the domain s that owns turn t + 1 in
``tables_i.rsp_owner``. If the oldest unanswered read of s is ``DONE`` and
``rd_rsp_room_i`` is high, it is selected, its line is read from the inbound
buffer and its tracker is freed. In turn cycle 3 it is presented on
``rd_rsp_valid_o`` and ``rd_rsp_o`` with the echoed ``axi_id``, ``beats``,
``lane`` and ``burst_last``, and the port drives it from the first cycle of turn
t + 1. If ``run`` is low before turn cycle 3, the line is read again from the
inbound buffer in every held cycle, so it is valid when it is presented. The
line also carries the request's ``line`` and ``pid``, which the
port only uses to report a stalled channel. They are read from the dispatch
module's field flops, which therefore take the fields of every allocation,
failed lines included.

The room inputs are the port's promise that it can take a presented item in
turn cycle 3. The port drops them while the cluster stalls R or B. A ``DONE``
read that finds no room stays ``DONE`` at the head of its order list, keeps its
tracker and its data in the inbound buffer, and is tried again in the next
response turn of s. Later reads of s wait behind it, so the order is kept, and
nothing else in the unit changes. Trackers that wait this way are not free,
so a long stall eventually stops s from taking new line requests, which is
the bound on what can wait here. With the room inputs high, which is always
the case while the cluster takes every response, the selection is exactly the
one described above.

For example, with the default tables domain 0 owns turn 2 (frame cycles 8 to
11). A remote read of domain 0 whose ``RD_RSP`` is delivered in frame cycle 4 is
``DONE`` in cycle 6, is selected in cycle 6, presented in cycle 7 and leaves
the port as R beats from cycle 8. Had the data arrived in cycle 5, it would be
``DONE`` in cycle 7, miss the selection in cycle 6 and wait for turn 7.

Write lines retire one per rotation, in turn cycle d, in request order. A line
that retires folds its response into the burst's worst response (DECERR over
SLVERR over OKAY) and frees its tracker. The last line of a burst instead
takes the worst response and moves to the domain's B list, and its tracker
stays in use until the B has been presented. In turn cycle 2 before a
response turn of s the oldest B of s is selected, as long as it joined the
list in an earlier cycle and ``wr_rsp_room_i`` is high, and it is presented in
turn cycle 3 with ``burst_last`` set and zero ``beats``, ``lane`` and ``data``.
Its ``line`` and ``pid`` are those of the burst's last line. A B that finds no
room stays at the head of the B list for the next response turn of s.

Coherent requests
-----------------

Coherent requests come from ``lc_port`` on their own rotation channel
(``lc_coh_line_req_t``) and take a tracker of their domain on the same
``req_ready_o`` as line requests. The port never offers both in one cycle. A
coherent tracker keeps its kind, tag and destination in flops, goes into its
domain's local or remote dispatch list like a read, and never enters the read
and write order lists.

.. list-table:: Coherent requests after dispatch
   :header-rows: 1

   * - Request
     - Sent as
     - Completed by
   * - Read-shared, read-unique, clean-unique of a line homed here
     - ``home_req_o`` with ``coh`` set and ``coh_op``, no data
     - The local coherent response (state, ``has_data``, line)
   * - Read-shared, read-unique, clean-unique to the peer
     - ``RD_SHARED``, ``RD_UNIQUE``, ``CLEAN_UNIQ`` header packet
     - ``COH_RSP`` or ``COH_RSP_DAT`` for the tracker
   * - Write-back to the peer
     - ``WRITE_BACK`` data packet, the line from the outbound buffer
     - Its number returned in a grant, error or ``COH_DONE``
   * - Evict to the peer
     - ``EVICT`` header packet
     - Its number returned in a grant, error or ``COH_DONE``

A grant sets the response state: ``S`` for grant ``S``, ``E`` for ``E`` and
for unique without data, and ``I`` with ``has_data`` 0 when the response is
not OKAY. ``has_data`` is set only for ``COH_RSP_DAT`` with OKAY, whose line
goes into the inbound buffer like an ``RD_RSP``. A returned number completes a
write-back or evict with OKAY and state ``I``. Both returned numbers of a
packet and its grant are taken in the same cycle.

Responses to the port are chosen in turn cycle 1 before a response turn of
s, one per turn. Grants from the peer of s wait in a list in arrival order,
because a snoop from the peer must not reach the cluster before a grant that
arrived ahead of it. Local responses and completed write-backs and evicts
need no order and are found by a lowest-number pick, like the free tracker
pick. When both have a response ready they alternate. The line is read from
the inbound buffer in turn cycle 1, when its read port is otherwise idle, and
kept in a register. In turn cycle 3 the response is offered on
``coh_rsp_valid_o``, and the tracker goes to ``PORT`` if
``coh_rsp_ready_i[s]`` is high. Otherwise it stays ``DONE`` and is chosen
again for a later turn. When the port reports with ``coh_delivered_i`` that
the cluster took it, the tracker is freed, and for a local request
``coh_delivered_valid_o`` names the domain and tracker to ``lc_home`` in the
same cycle. The port holds at most one of our responses, so one register
remembers which tracker it is.

Snoops from the peer
--------------------

``SNP_SHARED``, ``SNP_INV`` and ``PROBE`` go to the port on ``link_snp_o`` in
the cycle they are delivered, with the number of grants of their domain from
the peer that have arrived so far (``link_snp_grants_o``). The port compares
it with ``grants_delivered_o``, the number of those grants the cluster has
taken. Both count modulo 256, which is enough because a domain never has more
than 128 grants waiting.

Answers come back on the coherent request channel with ``answer`` set and
need no tracker. They wait in a pool of 32 per domain (``PeerSnoopLimit``).
An answer is ready once the number of write-backs and evicts of the domain
sent to the peer has reached the count it carries, and dispatch offers the
lowest ready entry ahead of the remote list, never between a ``WMASK`` and its ``WR``, and only while
the link is up. The packet is ``SNP_RSP`` with the answer, ``SNP_RSP_DAT``
with the line, or ``PROBE_RSP``, with the home transaction number in the
tracker field. A link failure keeps the answers not yet sent, because the
peer home still waits for them, and a peer die reset empties the pools.
Each entry's ready flag is a flop, computed from the pool and the release
count of the next cycle, so the pick of the lowest ready entry starts at a
register.

Answers and reads to the peer are ordered so that a read can ride in the
data slot of a dirty answer. The dirty answer is a data packet and the read a
header packet with a short form, so a stream of snoops answered with data and
of new reads costs one slot per line only if the transmit queue holds them as
answer, read, answer, read. Dispatch therefore keeps a flag per domain that
is set when a data packet of the domain enters the transmit queue and cleared
by the domain's next packet. While it is set, a read, read-shared,
read-unique or clean-unique at the head of the remote list goes ahead of the
answers, unless the domain has an orphaned write-back, ``RECOVERED`` or a
resend to send. A read can then reach the home ahead of an answer for its
own line, which is safe because the home refuses a request whose line has an
open transaction until the answer has closed it. Evicts keep their place
behind the answers, because the home takes an evict that crosses its snoop
as a miss.

While the port owes the domain an answer (``owed_o`` of ``lc_trk_keep``) and
the domain's last answer from the port was dirty, such a read is offered
only with that flag set. Without the hold, a domain with trackers to spare
fills its transmit queue with reads whenever no answer is ready, and the
answers that arrive meanwhile go in later back to back, each in a data slot
of its own, while the reads take header slots. After a clean answer there is
no hold, because a clean answer is a header packet that carries no rider,
and holding reads behind a stream of clean answers would starve them. An
answer can wait for the domain's write-backs and evicts, which may be queued
behind a held read, so the hold is lifted while any pooled answer waits for
a release (``blocked_o`` of ``lc_trk_answer``). Writes, write masks, evicts
and the packets sent after a peer reset are never held.

For example, domain 1 streams read-uniques whose back-invalidations are all
answered with data. The dirty answer of one line enters the transmit queue,
the next read-unique follows it in the domain's next rotation, and
``lc_sched`` sends both in one data slot. The reads behind it wait until the
port has handed over the next answer and that answer has gone in.

Dirty lines live in ``lc_trk_keep``, which gives each domain 42 line slots
(``AnswerBuffers`` + ``PeerSnoopLimit`` + ``Cfg.replay_depth``). A dirty answer to
a snoop-shared takes one of slots 0 and 1, the answer buffers, and keeps it
until ``ANSWER_WRITTEN`` with its home transaction number arrives. Any other
dirty answer takes a slot from 2 up and frees it when the link acknowledges
the slot that carried it. The home counts the answer buffers, so one is
always free for a snoop-shared, and slots 2 to 41 cover every snoop the home
can have outstanding and the eight slots of the replay window. The held lines
are needed only for a home die reset. A link failure resumes the session and
replay delivers the answers themselves. Slot s of domain d lies at address
``{s, d}`` of the line RAM, so no adder sits in front of its read address.

When the peer die resets (``session_reset_i`` with ``peer_fresh_i``), every
slot still held becomes an orphaned write-back. The port may still answer
snoops of the old session after the reset, so ``lc_trk_keep`` counts the
snoops handed to the port and the answers returned. The answers owed at the
reset are stale: a dirty one becomes an orphaned write-back in a slot from 2
up, the others are dropped. Dispatch offers ``ORPHAN_WB`` after the snoop
answers and before the releases sent again, with the line offset in an
``lc_req_body_t`` body, the slot number in the tracker field and the line in
``data``. For example, a kept answer in slot 1 whose home died goes out as
``ORPHAN_WB`` with tracker 1, and a dirty snoop-invalidate answer that the
port gave 20 cycles after the reset goes out with tracker 2.

A write of ``COH_RECOVERY`` arms the domain's ``RECOVERED`` if the peer die
has reset since the domain last sent one, and is ignored otherwise, because
the register shares its offset with ``SWITCH_EPOCH``. The first session after
our own reset always finds the peer fresh and does not count as a peer
reset here. It is offered
once the domain has no orphaned write-back, no stale answer owed and no
coherent request to the peer in ``QUEUED``, ``PEER``, ``RESEND`` or
``LANDING``. ``RECOVERED`` is a header packet with zero fields.

Sessions
--------

A link-down timeout does not end the session, so every request in flight
still reaches the peer home once the link is back and its response comes
back. ``session_timeout_i`` completes every non-coherent read and write in
``PEER`` with SLVERR in the same cycle and marks it quarantined. It is
answered in order as usual, but on release it goes to ``QUARANTINE`` instead
of ``FREE``. The late ``RD_RSP`` or ``WR_RSP`` of a quarantined tracker is
dropped (its read data is not written) and clears the mark, which frees the
number if it was already released. A tracker counts as sent to the peer from
its first packet, so a ``WMASK`` without its ``WR`` is completed too, and
dispatch still sends the ``WR``, because the home pairs them by tracker
number. Coherent requests and semaphore operations in ``PEER`` are not
touched by the timeout and wait for their responses, and trackers in
``QUEUED`` are dispatched once the link is up.

For example, tracker 9 sends a remote read, the link falls, and 20,000 cycles
later the timeout completes it with SLVERR. Its R beats leave in the next
response turns and the tracker waits in ``QUARANTINE``. After link-up the
replayed read is served and its ``RD_RSP`` frees tracker 9, which is
allocated again only from then on.

``session_reset_i`` starts a new session, which happens only after a die
reset. It completes every tracker in ``PEER`` with SLVERR and frees every
quarantined number, because the old session's responses will never arrive.

A new session with ``peer_fresh_i`` set, which means the peer die was reset,
sends coherent write-backs and evicts in ``PEER`` again instead of completing
them. They go to ``RESEND``, and in every rotation a pick registered two cycles
before the domain's rotation cycle offers the lowest-numbered one of the
domain to dispatch, after the snoop answers and ahead of the remote list. A
write-back's line is still in the outbound buffer. The resent packet returns
the tracker to ``PEER``, where the returned number completes it as usual. It
does not count again toward the release count that snoop answers wait for,
which keeps that count equal to the port's numbering across any number of
resets.
Coherent reads and upgrades in ``PEER`` complete with SLVERR, state ``I``
and no data.

``tx_valid_o`` is held low in the cycle of ``session_reset_i``, so no packet
enters a transmit queue in the cycle it is emptied. A peer response that
arrives in that cycle is dropped, and the tracker completes with SLVERR.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
     - Kind
   * - Outbound buffer (write mask and data)
     - trackers x 576 bits
     - ``lc_ram_1r1w``, written at allocation, read in turn cycle d - 1
   * - Inbound buffer (read data)
     - trackers x 512 bits
     - ``lc_ram_1r1w``, written on responses, read in turn cycle 2
   * - Request fields (ID, beat plan, line, partition, prot)
     - trackers x 48 bits
     - Flop arrays, each under 4,096 bits. Line and partition are read by dispatch and by the response selection
   * - State, response, flags
     - trackers x 9 bits
     - Flops with reset
   * - List links (dispatch, order, B, peer grants)
     - 4 x trackers x 7 bits
     - Flops, written before they are followed
   * - Coherent fields (kind, tag, state, flags)
     - trackers x 17 bits
     - Flops
   * - Dirty answer and orphan lines (``lc_trk_keep``)
     - 4 domains x 18 x 512 bits
     - ``lc_ram_1r1w``, written when the port hands a dirty answer over, read in turn cycle d - 1
   * - Slot state, line and home transaction number (``lc_trk_keep``)
     - 4 domains x 18 x 32 bits
     - Flops, state with reset

Decisions
---------

The following points are not fixed by the interface specification and were
decided here.

* A read line whose response is not OKAY always carries zero data, also when
  the local memory answered with an error.
* The local response channel is closed in beat 4 of every slot (see
  `Responses`_). ``lc_home`` must offer a refused response again in a later
  rotation.
* Write lines other than the last of a burst free their tracker at
  retirement, before the B has left. Holding them would deadlock a burst longer
  than the domain's trackers.
* Local and remote requests of a domain are dispatched from separate lists,
  so a link that is down holds back only remote requests.
* A local write and a remote write of one domain share one outbound buffer
  read per rotation, round-robin.
* A new session wins over a peer response in the same cycle, and suppresses
  ``tx_valid_o``.
* Write completions carry zero ``beats``, ``lane`` and ``data``.
* A response without room waits in its tracker rather than in a buffer of its
  own, so the space for waiting responses is the domain's trackers.
* Coherent responses of a domain are not in request order. Peer grants keep
  their arrival order, and the rest are taken lowest number first.
* A snoop from the peer waits only for the grants from the peer, not for
  local responses or release completions, because only a grant can hand the
  cluster a copy of a line homed at the peer.
* A snoop answer waits only for the releases already allocated and for a
  release of its own line, not for earlier reads or other answers.
* A read to the peer waits while the port owes its domain an answer after a
  dirty one, and goes right behind the domain's next data packet, so that it
  rides in that packet's slot. No write or release is held back.
* A coherent read or upgrade needs a second free tracker of its domain
  (``req_spare_o``, from a second pick of the highest free tracker), so the
  last one is always left for a write-back or evict.
* Coherent requests to the peer carry zero AXI protection bits, because the
  coherent port has none.

Checks
------

The assertions at the end of each module cover allocation of free, owned
trackers only, one outstanding request per tracker, a ``WMASK`` always
followed by its own ``WR``, responses only for waiting or quarantined
trackers, the hold register being empty when a received line arrives, list
pushes of entries not already
listed and pops of non-empty lists only, rotation channels used only in the
domain's cycle, and responses presented only in the cycle before the
domain's response turn. Every read line and write completion is numbered per
domain at allocation, and the selection must follow those numbers without a
gap, which checks that a response waiting for room is neither lost nor
overtaken, and a ``DONE`` read keeps its tracker until it is selected.

The coherent checks add grants and returned numbers only for coherent
trackers waiting on the peer, no line and coherent request in one cycle, a
delivery report only for a response the port holds, coherent responses only
before their domain's response turn, a snoop answer queue that never
overflows, reads offered while a dirty answer is expected only right behind
a data packet, and no answer offered ahead of a read there.

The split of the unit into the modules above was checked against the
single-module version it replaced. Every port of the four ``lc_trk``
instances of the top-level testbench, and the signals that moved between
modules, were recorded in every cycle of noncoh_random, coh_random and
resume_noncoh_timeout on both versions. The records are identical except for
the power-up values of the two data registers without reset (the held local
line and the coherent line), which draw other random initial values in their
new scope. The coherent line's value also shows in the data of ``coh_rsp_o``
before the first coherent line is read, while ``coh_rsp_valid_o`` is low.

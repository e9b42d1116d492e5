lc_home
=======

``lc_home`` serves every access to the memory of this die, from the local
cluster (through ``lc_trk``) and from the peer (through the link), and is the
home of the coherent lines this die holds. Requests of each domain wait in that
domain's own queues and are started only in the domain's home turns. A turn gives its owner one read start in turn cycle 0 and
one write start in turn cycle 1. Every start of a requester's read or write
sends a label check to ``lc_label``. A read's AR goes out in the start cycle
and its label result is applied when the data is complete. A write's AW and W beats go out three cycles
after the start, when its label result arrives, so a denied write is sent with
every strobe low. Finished operations wait in per-domain response queues and
leave on the rotation channels to ``lc_trk`` and to the transmit queues.

The unit is split into a top level and seventeen children.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``lc_home``
     - Calendar, start, AR, label check pipe, write arrival order, transmit
       arbitration
   * - ``lc_home_pick``
     - Read and write candidates, recall hold, prepared operation, announced
       label check
   * - ``lc_home_local``
     - Local read and write queues, local write line RAM
   * - ``lc_home_remote``
     - Remote entries and lists, pending write masks, remote write line RAM
   * - ``lc_home_rdbuf``
     - Read line buffer and the per-ID read state
   * - ``lc_home_wrpath``
     - Write pipeline, AW and W, outstanding writes, B
   * - ``lc_home_rsp``
     - Response queues, reservations, rotation offers
   * - ``lc_home_coh``
     - Coherent part: ``lc_sf`` and its request port, peer evict queues,
       table events
   * - ``lc_home_coh_snoop``
     - Snoop issue, snoop counts and room, answer decoding
   * - ``lc_home_coh_wb``
     - Write-back store: local write-back queues and lines, holds and
       releases, merges of crossing write-backs, coherent write candidates
   * - ``lc_home_coh_answer``
     - Answer store: dirty answer lines and the merge queues
   * - ``lc_home_coh_tx``
     - Coherent packet queues to the peer
   * - ``lc_home_coh_confirm``
     - Acknowledgement of the confirmations of data taken from the peer
   * - ``lc_home_coh_hold``
     - Line buffer entries of coherent reads, response hold-back, retry queues
   * - ``lc_home_recover``
     - Recovery mode, stand-in misses for snoops lost with a reset peer
   * - ``lc_home_orphan``
     - Line places of orphaned write-backs
   * - ``lc_home_held``
     - Peer writes that arrived while the home was disabled, and the wait
       of the local reads behind them
   * - ``lc_home_check``
     - Check of each started read and plain write against this die's region
       and partition tables
   * - ``lc_home_fifo``
     - Small flop FIFO

``lc_home_pkg`` holds the internal types and must be compiled before the
modules.

Request queues
--------------

Local requests arrive on the rotation channel from ``lc_trk``. Each domain has
a read queue and a write queue of four entries. Write lines and masks are held
in one ``lc_ram_1r1w`` with four slots per domain, and the headers in flops.
``req_ready_o[d]`` is high when both of d's queues have room, because the
ready cannot depend on the kind of the item offered.

Remote requests arrive on ``rx_valid_i`` and are never refused. Each tracker
number has one entry, which holds the line offset, partition ID and
protection of its request. A ``WR`` writes its line and mask into a
``lc_ram_1r1w`` of 128 x 576 bits at its tracker number. A ``WMASK`` is kept
per domain until the ``WR`` of the same tracker arrives, and a ``WR`` without
it is a full line write. Each domain has a list of waiting reads and a list of
waiting writes, and a third list of coherent write-backs, linked through one
next-pointer array shared by all lists, because a tracker number is on at
most one list. The head of every list is kept in registers. The domain's
write head is the write-back head when that list is not empty, and a pop
names the tracker number, so it takes the right list even when the head
changed since the candidate was chosen. A read pops only in the read cycle
of a turn and a write only in the write cycle, so the list to pop is chosen
by a flop that ``lc_home`` loads a cycle ahead from the frame time of the
next cycle. The late start decision then only enables the head update, and
the lookup of the next head through ``next_q`` starts from flops.

Writes of a domain leave in arrival order, so of the two write heads the
older one goes first. We count only the local writes of each domain (9 bits).
A local write takes the count on transfer, and a remote write takes it on
delivery, that is, the number of local writes that arrived before it. The
remote head goes first when its number is lower than or equal to the local
head's. For example, with local writes L0 and L1 and a remote write R
delivered between them, L0 gets 0, R gets 1 and L1 gets 1, so L0, R and L1
leave in that order. A remote and a local write of one domain in the same
cycle get the same number, and the remote one goes first. Remote writes are
not counted because only a remote head and a local head are ever compared.

Home turn pipeline
------------------

Each cycle we register, for every domain, the request it would start next:
for reads a local or a peer read, and for writes the older head. The peer
read is the remote head, or a cancelled peer read waiting for its retry,
which goes ahead of the remote head. A request is eligible only when
its response queue has a place for it, a read only when the line buffer entry
of its ID is free, and a write only when its domain has fewer than 16 writes
outstanding. In the cycle before turn cycle 0 (or 1) we copy the candidate of
the turn's owner into the start registers, so the start itself is driven
from flops.

When a local and a peer read can both go, they take turns. The domain's
preference flips in every read cycle in which its prepared read is offered,
whether or not the read starts.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Read (started in turn cycle 0)
     - Write (started in turn cycle 1)
   * - s-1
     - Owner's read prepared and announced to ``lc_label``
     - Owner's write prepared and announced to ``lc_label``
   * - s
     - AR, label check, queue pop, line buffer entry claimed
     - Label check, queue pop, line RAM read
   * - s+1, s+2
     - Waits for data
     - Line and mask copied from the RAM at the end of s+1, moved to the W
       register at the end of s+2
   * - s+3
     - Label result stored for the entry
     - Label result. AW and W beat 0 (turn cycle 0 of the next turn)
   * - s+4 to s+6
     -
     - W beats 1 to 3, ``WLAST`` on beat 3

In the preparation cycle the home drives ``label_ahead_valid_o`` and
``label_ahead_o`` with the check that the start would send. ``lc_label`` loads
its tag store address registers from it, so the 32 macros of the tag store are
driven from flops. The start itself can still fail (calendar held, an AR still
held, no room on the write path, a session reset), and then the announced
check costs only a tag read. The same holds for the home's own writes, which
are announced like any write but send no check (see `Starts`_).

A request transferred in cycle n can start in cycle n+3 at the earliest. Turn
cycle 2 starts nothing, and turn cycle 3 is left to the configuration port of
``lc_label``. The AR address is ``MEM_BASE`` with the line offset in bits 27:6,
``arid`` is ``{remote, tracker}``, ``awid`` is the domain, and every burst is
four beats of 16 bytes, INCR. Because at most one write starts per turn, the
AW and W windows of two writes never overlap and the W register is free again
exactly when the next write needs it.

Reads
-----

Read data is written beat by beat into the read line buffer, four
``lc_ram_1r1w`` banks of 256 x 128 bits indexed by ARID, with a beat counter
per ID. R beats are registered once before use, so interleaved data needs no
order. On the last beat the response is SLVERR when the label check denied
the read or when any beat came back with a response other than OKAY, and OKAY
otherwise. The entry stays claimed until the response has left the home, and
the line is read out of the buffer only then.

Writes
------

Each domain keeps its started writes in a FIFO of 16 entries until their B
responses, which come back in issue order because the AXI ID is the domain.
The response is SLVERR when the label check denied the write or the memory
answered with an error.

Responses
---------

Each domain has four response queues: local reads (32), remote reads (32),
local writes (16) and remote writes (16). A place is reserved when the
operation starts and released when the response is taken, so a full queue
holds back only its own domain's starts. A finished operation is pushed one
cycle after its last R beat or its B. In the cycle before a domain's rotation
cycle we choose what the local and the remote channel offer and read the line
of at most one read from the buffer, which has one read port. Each channel
alternates between reads and writes, and when both want a read they alternate
too, the loser offering a write if it has one. A response refused by its
consumer is offered again in a later rotation cycle of the domain. For
example, a local read whose last beat arrives in cycle n is offered in the
first rotation cycle of its domain from n+3 on, unless an older response of
the same domain is chosen first.

The data of a read answered with SLVERR is zero. A remote read is answered with
an ``RD_RSP`` data packet and a remote write with a ``WR_RSP`` header packet,
both carrying the requester's tracker number and ``lc_rsp_body_t``.

Coherent requests
-----------------

Coherent lines of this die go through the same queues, turns and memory port
as any other access, and ``lc_home_coh`` adds the snoop filter unit ``lc_sf``
and everything around it. The protocol is the one of the Coherence document
and ``lc_sf`` decides every snoop and grant. This section says how the home
feeds it and carries out its actions.

.. list-table:: Coherent channels of the home
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Use
   * - ``home_snp_valid_o``, ``home_snp_o``
     - out
     - Local snoop or probe, sent in stage 3 of the operation
   * - ``home_snp_rsp_valid_i``, ``home_snp_rsp_i``
     - in
     - Its answer, taken in the cycle the port delivers it
   * - ``local_wb_valid_i``, ``local_wb_i``
     - in
     - Local write-back handed over in a rotation cycle of its domain
   * - ``local_wb_free_valid_o``, ``local_wb_free_domain_o``, ``local_wb_free_slot_o``
     - out
     - Pulse when a local write-back's B has come back
   * - ``coh_delivered_valid_i``, ``coh_delivered_domain_i``, ``coh_delivered_tracker_i``
     - in
     - Pulse when the cluster has taken a local coherent response
   * - ``rply_store_*_i``, ``rply_oldest_seq_i``, ``rply_next_seq_i``
     - in
     - The beats of every fresh slot as ``lc_sched`` stores them in the
       replay buffer, and each domain's replay window, for the
       acknowledgement of the home's confirmations

Starts
~~~~~~

A local coherent request (``coh`` set) waits in its domain's local read queue,
and a peer ``RD_SHARED``, ``RD_UNIQUE`` or ``CLEAN_UNIQ`` in its domain's remote
read list, each in arrival order with the plain reads around it. A peer
``WRITE_BACK`` is kept like a ``WR`` (line RAM at its tracker number, remote
write list, arrival number) and written whole. A peer ``EVICT`` goes to a queue
of its domain in ``lc_home_coh``, and local write-backs to a queue of four per
domain with their line in a RAM of 16 lines.

Every home turn cycle offers ``lc_sf`` at most one operation of the turn's
owner.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Coherent use
   * - 0
     - The prepared read, if it is coherent. Its AR, label check and line
       buffer entry go out only if ``lc_sf`` starts it in the same cycle
   * - 1
     - The prepared write: the dirty write of an open transaction first, then
       the oldest local write-back, then the write heads as before (a peer
       write-back among them). It goes out only if ``lc_sf`` starts it. A
       local or orphaned write-back that ``lc_sf`` refused gives the domain's
       next write cycle to the write heads, because it may wait for a peer
       write-back among them
   * - 2
     - The oldest peer evict of the owner
   * - 3
     - Left to ``lc_label`` and the filter sweep

A request that ``lc_sf`` refuses (line busy, table full, sweep) stays at the
head of its queue and is offered again in a later turn. It holds back only
its own domain's queue. A refused read takes at most every other read cycle
of its domain, because the read preference flips at every offer, so a
waiting read of the other kind starts in the domain's next read cycle. A
peer coherent read is not a candidate at all while its domain's filter
clearing runs after a peer reset, so the local reads of the domain keep
every read cycle of the domain during the clearing. A coherent read is
offered only while its domain has two free places below ``LocalSnoopLimit``
local snoops and two below ``PeerSnoopLimit`` peer snoops outstanding. The choice is made two cycles
before the read cycle and the snoop is counted after stage 3, so when two
turns of the domain follow each other, two reads can be on their way that
the count does not show yet.
``lc_sf`` runs a filter drain walk of a domain only while the domain has at
most ``PeerSnoopLimit`` - 3 peer snoops outstanding (``drain_room``). The
walk's back-invalidation leaves in the turn after the walk step, and by then
the reads of two turns may have taken a place each.

A peer read that ``lc_sf`` cancels in stage 1, because its victim is busy, has
already sent its AR and taken its line buffer entry and response place. It
keeps the entry and the place and waits in a retry queue of its domain. Until
the retry starts the line has no table entry, so a write-back of the line, or
the dirty write of another transaction that starts on it, can be written in
the meantime, and the data of the first AR may be older than memory. The retry
therefore runs as a new read. Once the first AR has returned all its data,
the retry is the domain's peer read candidate (see `Home turn pipeline`_). It
sends a new AR with the same ARID, a new label check and a new start in
``lc_sf``. The first AR's data is dropped when it completes, and the line
buffer entry starts again with the new AR, so only the retry's data and label
result reach the response. Waiting for the first data keeps one read per ID in
memory, which the beat counts of the line buffer rely on. The flag that the
data is back is registered per domain from the queue head and cleared whenever
the head changes, so the pick reads it from a flop.

For example, a peer read-shared of line B is cancelled in turn cycle 1 of a
turn of domain 3, and the local cluster writes B back a few cycles later.
The write-back finds no table entry for B, starts in a later write cycle of
the domain and is written to memory. When the victims are free again, the
retry issues a second AR of B, which returns the written-back data, and the
peer is granted ``S`` with it.

The label check of a coherent read-unique or clean-unique, from either die,
sets ``ownership``, so ``lc_label`` allows it only when both rules pass. The
line buffer then zeroes its data and ``lc_sf`` turns its snoops into probes,
exactly as for a read that fails the read rule.

Note that a coherent AR waits for the line search of ``lc_sf`` in its start
cycle. The plain read's AR still leaves from flops and its timing is
unchanged.

Coherent reads use the line buffer entry and the response queue place of
their ARID like plain reads. A dirty write puts data in memory that the home
took from a snoop answer, and it carries no requester's partition, so it sends
no label check. It still passes through the check pipe of ``lc_home`` with
the timing of a checked write, and in its result cycle both label answers are
forced to allowed. Its strobes are therefore never cleared, ``lc_sf`` sees an
allowed write, and no fault is logged, whatever partition 0 and the page's
label hold.

Snoops and answers
~~~~~~~~~~~~~~~~~~

The local snoop leaves on ``home_snp_o`` in stage 3 with the home transaction
number (HTN). Peer snoops, probes and back-invalidations go into a queue of 32
per domain and take the domain's rotation cycle on the transmit channel when
``lc_home_rsp`` offers nothing there. The same channel carries, in this
order, ``ANSWER_WRITTEN`` packets, the domain's ``ANSWER_TAKEN`` when
``lc_home_coh_confirm`` asks for one, snoops and ``COH_DONE`` packets.

A snoop also goes ahead of the response in the rotation cycle right after a
data response of its domain has gone into the transmit queue, so that it
rides in that response's data slot as its short-form header packet. Once five
snoops of a domain wait, they take its rotation cycles ahead of
``lc_home_rsp`` until all five are in the transmit queue, but only while no
data response is on offer. Five header packets fill one header slot, so such
a run costs the domain one slot, which is cheaper than five header slots but
dearer than five grants that each carry one snoop. With a data response on
offer the run waits, and its snoops ride behind the grants one by one. A
response held back by a snoop is offered again in a later rotation cycle.
A snoop that finds no grant waiting leaves alone when ``lc_home_rsp`` offers
nothing, so the snoops ride only while the peer's reads, and with them the
grants, come at an even pace. A peer that answers back-invalidations with
data sends each read right behind a dirty answer (see the ``lc_trk`` page),
which keeps that pace.
Every one of these decisions looks only at the domain's own queues, so it
keeps isolation.

A back-invalidation that waited behind its line's peer read (``back_inv_o``
of ``lc_sf``) enters the same queue in a cycle without a stage 3 snoop of its
domain. It is taken only while three places below ``PeerSnoopLimit`` are
free, so the two reads that may not be counted yet still fit. It goes out as
``SNP_INV``, or as ``PROBE`` when the read that took its way was denied,
under the HTN of the old read.

A local answer is taken in the cycle the port delivers it and a peer answer in
the cycle the link delivers it. Both go to ``lc_sf`` as table events. A dirty
answer's line is kept in the answer store, one line per table entry and
source. The store has two copies of each source, because a response read and
a dirty write read can fall in the same cycle for different domains.

Responses
~~~~~~~~~

A finished coherent read is pushed into its response queue only once every
snoop of its transaction has been answered. If the data comes back first, its
line buffer entry waits and is pushed later, one per cycle, in cycles where the
line buffer pushes nothing. The response carries the grant of stage 3 and, if
a snoop answer was dirty, the line of the answer store in place of the memory
data. A local read gets ``M`` when ``lc_sf`` takes dirty peer data as modified
(write permission and no snoop-shared). A denied read gets SLVERR with zero
data and state ``I``, and a denied peer read an error of the grant's size.

The table entry of a local read closes after the delivered pulse, and that of
a peer read when its grant is taken by the transmit queue. Both also wait for
the dirty write and, after a kept snoop-shared answer, for ``ANSWER_WRITTEN``
to be in the transmit queue, so every later packet of the line follows it.
An entry that took a dirty answer from the peer then also waits for the
acknowledgement of its confirmation (see `Confirmations`_).

Writes and releases
~~~~~~~~~~~~~~~~~~~

A peer write-back or evict is held in ``lc_sf`` from its arrival, and a local
write-back from its hand-over. At a write-back's B the hold is released, the
table entry closes and the peer's tracker number (or the local line slot, by a
pulse on ``local_wb_free_*``) is returned. A peer write-back's entry stays
open after its B until its ``COH_DONE`` has been acknowledged (see
`Confirmations`_). An evict releases its hold and
returns its number in stage 3. Returned numbers wait in two queues per domain,
one for write-backs and one for evicts, and leave two at a time in
``COH_DONE`` packets. Coherent writes reserve no response queue place and are
not dropped by a new session.

Crossing write-backs
~~~~~~~~~~~~~~~~~~~~

A snoop that misses because the cluster has just given the line up finds the
write-back held at the home. A local miss is looked up among the holds of its
domain in the cycle it arrives, and a local write-back found there is read
from a second copy of the local write line RAM. A peer miss finds a peer
write-back the same way, read from a copy of the write-back lines kept by
tracker number. A peer evict found by a miss leaves the answer a plain miss.
The line read is queued until the answer store's write port is free and then
goes to ``lc_sf`` as a dirty answer (with ``miss`` set for a peer answer, so an
answer buffer comes back). The response of the transaction then carries the
write-back's data like any dirty answer.

The write-back itself stays held and queued. It starts once the transaction
has closed, goes through the write path with every strobe low, and at its B
releases its hold and returns its number as usual. For example, a peer
read-unique of line L snoops the local cluster, the cluster writes L back and
answers miss, and the port hands the write-back over before the answer. The
miss takes the line, the grant carries it, the dirty write puts it in memory,
and the write-back then leaves memory unchanged and frees its line slot.

The other way round, a local read-unique whose peer snoop misses on a held
peer write-back gives the local cluster the peer's data in ``M``, while the
peer still keeps that write-back to send again until its ``COH_DONE``
arrives. The cluster's next write-back of the line therefore waits
(``after_peer``) until the peer's write-back has left its hold, and then
behind that write-back's open entry, so it never reaches memory before the
peer's data or before the peer has dropped it.

Confirmations
~~~~~~~~~~~~~

A transaction that takes data from the peer keeps its entry open until the
peer has dropped its copy, as the interface specification requires ("Data
taken from the peer"). A peer answer with dirty data sets the entry's
``confirm`` flag, and so does the write done of a peer write-back whose
tracker number goes back. The confirmation is the write-back's ``COH_DONE``,
a kept answer's ``ANSWER_WRITTEN``, or, for any other dirty answer, the first
new header or data slot of the domain that ``lc_sched`` builds after the
take. That slot acknowledges the answer's own slot, because ``lc_sched``
fills in the acknowledgement fields of beat 0 one cycle after it stores the
beat, and ``lc_link`` stepped its expected sequence number before it
delivered the answer. Normally the slot is whatever the domain sends next,
such as its next grant, so the confirmation costs no link capacity.

``lc_home_coh`` registers each dirty peer answer and reads the entry's
``answer_buffer`` flag one cycle later to decide whether it was taken
without a buffer. This keeps the filter table select off the path from the
link's delivery. The flag cannot change in that cycle, because a dirty
answer keeps its buffer until its memory write, and ``a_taken_flag_steady``
checks it.

``lc_home_coh_confirm`` watches the beats that ``lc_sched`` stores in the
replay buffer. Only new slots are stored, since a resent slot is loaded
from the buffer instead. In beat 0 of a header slot, beats 1 to 4 of a
header slot and the riding packet of a data slot it looks for
``ANSWER_WRITTEN``, whose tracker field is the HTN, and for ``COH_DONE``,
whose returned write-back numbers it maps back to their entries. An answer
taken waits in a bit per entry, and beat 0 of the domain's next stored slot
takes every entry that waited before that cycle. The unit keeps the sequence
number of the slot per entry, and once the number has left the domain's
replay window (the link has acknowledged it) it raises the entry's bit of
``confirmed_i`` for one cycle, which clears ``confirm``.

When the domain sends nothing, a frame without a new slot ends the wait.
Each domain counts the cycles since its last new slot, and when an answer
waits and the count reaches ``FrameCycles`` (80) the unit asks
``lc_home_coh_tx`` for one ``ANSWER_TAKEN`` with tracker field zero. The
request drops when the packet leaves and stays off until the domain's next
new slot, so a domain has at most one queued. The packet's own header slot
then takes the waiting answers. The peer ignores ``ANSWER_TAKEN``.

A new session drops every waiting answer and every confirmation on the way,
and a peer die reset clears ``confirm`` in every entry through the sweep
start.

For example, a domain 1 write-back of line L arrives from the peer, starts in
a write cycle and gets its B from memory. Its tracker number goes into a
``COH_DONE``, which leaves in the next domain 1 slot as packet 2 of a header
slot with sequence number 5. The entry stays open, and a local read-unique of
L is refused as busy, until a domain 1 slot from the peer acknowledges
sequence number 5. The read-unique then starts in the domain's next read
cycle.

A dirty answer without a buffer waits for a new slot instead. Domain 0
owns slots 0, 4, 8 and 12 of the default schedule, and a dirty
snoop-invalidate answer of domain 0 arrives in frame cycle 30 while a grant
of the domain waits in its transmit queue. Slot 8 is decided in cycle 32 and
its beat 0 is stored in cycle 33, after the take, so the grant's data slot
confirms the answer and no ``ANSWER_TAKEN`` is sent. Had the domain nothing
to send, the ``ANSWER_TAKEN`` would be asked for 80 cycles after its last
new slot.

Units of the coherent home
~~~~~~~~~~~~~~~~~~~~~~~~~~

``lc_home_coh`` keeps ``lc_sf``, the mux of its request port, the peer evict
queues and the table events, and passes everything else to five children.
They hold no copy of the filter and read its table only through
``entry_o`` and ``fields_o``. The contracts below are what each side relies
on, and every path named here is combinational unless a cycle is given.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Contract
   * - ``lc_home_coh_snoop``
     - Takes the stage 3 action and drives ``home_snp_o`` in the same cycle.
       Forms the peer snoop or back-invalidation of each domain for the
       packet queues and counts every snoop from that cycle to its answer.
       ``room_o`` and ``drain_room_o`` come from these counts in flops. Decodes
       the local answer in the cycle the port delivers it and the peer answer
       in the cycle the link does, and a stand-in miss from
       ``lc_home_recover`` in a cycle without a link answer.
   * - ``lc_home_coh_wb``
     - Holds every write-back from arrival or hand-over to its B. Looks up
       the misses among the holds in the cycle of the answer
       (``local_merge_o``, ``peer_merge_o``, ``orphan_take_o``) and gives the
       held line one cycle later. Offers the coherent write of each domain
       from registered state and gives its line in the cycle after the
       write offer. Returns the table entry of a finished write in the cycle
       of its B, and the tracker numbers to return unless they belong to a
       reset peer.
   * - ``lc_home_coh_answer``
     - Writes a dirty answer in the cycle it arrives, and a merged line when
       no dirty answer of the same source arrives. Each merge queue holds
       four lines and ``a_local_merge_room`` and ``a_peer_merge_room`` report
       an overflow. Reads for a response and for a dirty write are answered
       in the next cycle, from the copy of the source that wrote last.
   * - ``lc_home_coh_tx``
     - Offers each domain's answers written, then an answer taken while
       ``taken_request_i`` is high, then snoops, then returned numbers, and
       pops one packet on ``tx_pop_i``. A popped answer taken is reported on
       ``taken_sent_o`` in the same cycle. A peer reset empties the snoop and
       number queues and drops the answers written one per cycle, each
       reported on ``written_sent_o`` as if sent.
   * - ``lc_home_coh_confirm``
     - Takes an answer taken (``taken_i``) one cycle after the link delivers
       it, from the registered answer in ``lc_home_coh``. Registers each
       stored beat and finds the confirmations in it one cycle later, and in
       the same cycle a registered beat 0 of a domain takes the answers that
       waited before it. Marks the entry with the slot's sequence number in
       the next cycle and raises ``confirmed_o`` from a flop in the cycle
       after the number has left the replay window. ``taken_request_o`` comes
       from flops and falls in the cycle after ``taken_sent_i``. Clears
       everything in the cycle of ``session_reset_i``. It relies on no slot
       being acknowledged within two cycles of its last stored beat, which
       the link's round trip (two PHY delays and a slot at the least) gives,
       and ``a_marked_in_window`` checks it.
   * - ``lc_home_coh_hold``
     - Owns the line buffer state of coherent reads by ARID. Pushes a
       finished read in the cycle of its last beat when no snoop of its
       transaction is outstanding, and otherwise one held read per cycle in a
       cycle with no push from the line buffer. Keeps cancelled peer reads in
       a retry queue of eight per domain and reports the done events of
       delivered, granted and dropped reads. A queue entry is the whole head
       of the cancelled read, taken from its start in the cycle before the
       cancel, and each peer ID has its own ``in_pipe`` flag, set at its
       start and cleared at its stage 3 or cancel, for the dropped-read pick.
       A queue head is offered from the cycle after ``line_reading_i`` shows
       its first AR complete, and that AR's data is not pushed.

Page tag recall
---------------

The recall of the interface specification ("Page tag recall") is run by
``lc_home_recall``, which sits next to ``lc_home`` in ``lc_bridge`` between
``lc_cfg`` and ``lc_label``. ``lc_cfg`` keeps a registered flag that the word
named by ``TAG_INDEX`` overlaps a coherent region homed here. For such a word
the second trip of a ``TAG_CMD`` write is a ``TAG_READ``, and its answer
starts the recall with the old word, the new word and the word index. The
tag store is not written then.

``lc_home_recall`` first takes one page of the word per cycle. In the first
cycle it matches the page against the 16 regions, in the second it picks the
first hit and marks the page when its tag changes and the region is coherent
and homed here, with the lowest domain of the region. That takes ten cycles
for the word. It then offers one line start per home turn of the page's
domain, in turn cycle 2, lowest page first, lines 0 to 63, and moves to the
next line only when the start is taken. The offer and its line are
registered in turn cycle 1, so they reach the ``lc_sf`` request port from
flops, as a read's start does. After the last start it waits four
cycles, so the table entries of the last starts are visible, and then for
``recall_open_o`` to fall. It then holds the new word on ``apply_i`` until
``lc_label`` reports it written. ``busy_o`` and the hold cover every cycle
from the one after the start to the one after the write.

In ``lc_home_coh`` a line start is one more source of the ``lc_sf`` request
port, the operation ``LC_SF_OP_RECALL`` in turn cycle 2 of the owner. It is
not offered when the domain has no room for a snoop, and it alternates with a
waiting peer evict of the same domain (``evict_turn_q``), so neither waits
more than one turn for the other. A start that ``lc_sf`` refuses (busy line,
full table) is offered again in the domain's next turn. The rest needs
nothing new: the recall's snoops, answers, merges with crossing write-backs
and dirty writes go the way of a back-invalidation's. ``recall_open_o`` is a
registered OR of every valid table entry of kind recall.

The hold is applied where ``lc_home_pick`` chooses the read candidates. A coherent
head whose line lies in the held word is not eligible, whether it is the
local head, the remote head or a cancelled read waiting for its retry, and
the other head of the domain can go instead. A held head only waits, so its
AR, label check and table entry all come after the hold ends.

Recovery mode reaches the recall through ``lc_sf.recovery_i``, which makes a
recall snoop the peer for every line. ``lc_home_coh`` ties it to zero until
recovery mode is built.

Sessions
--------

A new session starts only after a die reset. A link failure, however long,
resumes the session and changes nothing here, so every peer answer arrives
once, for a transaction that waits for it, which ``lc_home_coh_snoop``
asserts. When our own die was reset there is no old work, and the rest of
this section is about a reset of the peer.

On ``session_reset_i`` the home forgets the old session's remote work. Remote
lists, pending write masks and remote response queues are emptied, and remote
requests that had not started are dropped without reaching memory. Remote
reads and writes already issued are marked stale, finish in memory, and are
discarded when their data or B returns. A read of the new session on a tracker
number whose old read is still in memory waits until that read has returned,
because both use the same ARID and line buffer entry. While it waits, the
domain's later remote reads wait behind it, and local reads go ahead. No remote
response is offered in the cycle of ``session_reset_i``.

A coherent peer read that has started keeps its table entry through the new
session. Its snoops are still answered and its dirty data is still written,
but its grant is dropped, and a done event closes the entry once it has left
the ``lc_sf`` pipeline, one entry per cycle. Until then no read of the new
session starts on its tracker number. A cancelled peer read waiting for its
retry holds no entry and is simply forgotten, and so is a read that ``lc_sf``
cancels in the very cycle of ``session_reset_i``. Peer write-backs and evicts
already started finish normally, and coherent writes are never marked stale.
The write-back lists are not emptied, so a write-back the home has received
is written and releases its hold in any new session.

Peer die reset
--------------

A new session with ``peer_fresh_i`` set means the peer die has reset. In that
cycle we start the clearing sweep of every domain in ``lc_sf``, which also
cancels the filter writes still in its pipeline and counts every answer
buffer free, and we empty the domain's queues of snoops and returned tracker
numbers. The sweep is skipped at the first session after our own reset,
because the filter can only hold entries of a peer that had a session. The
sweep start also clears the ``confirm`` flag of every entry, because the
peer no longer has anything to send again, and the answers taken still
queued are dropped. Answers written that are still queued are dropped one per cycle and
close their entries as if sent.

Every peer snoop outstanding in that cycle is marked in ``lc_home_recover``,
including one leaving stage 3 in that cycle. We answer the marked snoops as
misses, one per cycle, in cycles with no peer answer from the link and no
merge in flight. A stand-in miss takes a held write-back of the line like
any miss, so a local read that snooped the reset peer completes with the
write-back's data if it arrived, and otherwise with memory data. A mark drops
as soon as its snoop is no longer outstanding, so an entry reused for a snoop
of the new peer is never answered here.

Write-backs and evicts of the old peer still finish, but their tracker
numbers are not returned. They are started with source local, so they skip
the filter and do not wait for the sweep, which refuses every peer operation
of the domain. Their remote entries and hold slots are free again within a
few home turns. The fresh peer cannot reuse a tracker number before its own
tag sweep of 8,192 cycles has ended, and the assertion
``a_old_peer_number_free`` reports a reuse while an old release is held.

Recovery
--------

Every domain of the home is in recovery from reset. It leaves recovery when
``RECOVERED`` of the domain arrives, or when a session starts with a fresh
peer, which holds no copies (so after a reset of both dies recovery ends at
the first session). ``lc_sf`` records in each table entry whether it started
in recovery, and in recovery a local read or a recall snoops the peer
whatever the filter shows.

An ``ORPHAN_WB`` is placed in one of 42 line places of its domain
(``SfOrphanHolds``, one per keep slot of the requester), in arrival order,
and held in ``lc_sf`` on the orphan hold slot of that place
(144 + 26d + place). A place is used once per reset of this die, because
orphans follow only that reset and at most ``SfOrphanHolds`` of a domain do,
and the assertion ``a_room`` reports an orphan that finds its place used. Its
tracker field is not used. Each orphan is started in turn cycle 1 as a
write-back of source orphan, after the domain's dirty writes and before its
local write-backs, and its hold is released at its B. The packet carries no
partition ID, so like a dirty write it sends no label check and is allowed in
its result cycle. A peer answer that finds an orphan held on its line takes
the orphan's data, as a merge of a miss, when the answer is clean or a miss.
A dirty answer is newer, so the orphan is then written with every strobe low,
as is an orphan that was taken. Nothing is sent back for an orphan.

Initialization
--------------

The home starts nothing until ``init_done_i`` from ``lc_label`` is set, which
happens after the 8,192 cycles of its tag sweep. ``req_ready_o`` stays low
during the sweep. ``m_axi_rready_o`` and ``m_axi_bready_o`` are high from the
first cycle after reset.

Requests from the peer and from the local cluster also wait for
``home_enable_i`` (``HOME_CTRL.enable``), which software sets once
``MEM_BASE`` and the tables are written. They are stored as usual, during the
sweep or after it, and held at these points:

* peer and local reads, in their candidates (``remote_read_ok`` and
  ``local_read_ok``),
* peer and local plain writes and peer write-backs, at the write candidate,
  where the older of the two heads still goes first,
* peer evicts, in the evict queue of ``lc_home_coh`` (``evict_valid``),
* orphaned write-backs, in ``lc_home_orphan``, which offers no head.

Local write-backs, dirty writes, retries, answers and recall starts are not
held. They only follow transactions that already started, or return a line
that no held peer request can have dirty.

Once the bit is set, a local read could still start in turn cycle 0 ahead of
a held peer write of its line in turn cycle 1. ``lc_home_held`` therefore
marks every peer ``WR`` and ``WRITE_BACK`` that arrives while the bit is low,
by tracker number, and counts the marks per domain. A mark is removed at the
write's B (``write_done`` with the remote flag, plain or peer write-back), and
``local_wait`` holds the domain's local reads in ``lc_home_pick`` while its
count is not zero. A new session clears every mark, because the peer's
unstarted plain writes are then dropped and its write-backs keep their lines
blocked in ``lc_sf`` until they are written. The count needs 8 bits a domain
and the marks one bit a tracker number.

Table check
-----------

The requesting die classifies a request with its own tables, and the home's
may differ at a switch epoch or after a one-sided switch. ``lc_home_check``
looks up, in the start cycle and from the prepared registers, the first
region of ``tables_i`` that holds the line's page and the partition entry of
the request's partition ID. A read or plain write passes when the region is
valid, homed on this die, coherent exactly for a coherent read, holds the
request's domain in its set, and the partition entry is valid and names the
same domain. The result travels beside the label check, and in the result
cycle ``lc_home`` ANDs it into both label answers, so a refused request
takes the path of a denied one everywhere (line buffer, write strobes and
``lc_sf``), with the same timing. When the label check allowed it, the
check reports a ``REGION`` fault with the request's domain, partition ID and
line offset on ``fault_o``. Dirty writes, orphans and write-backs are not
checked.

Memory that drops a ready
-------------------------

The memory must hold ``ARREADY``, ``AWREADY`` and ``WREADY`` high, and the
assertions report it when it does not. If it drops one anyway, the home holds
the AR, AW or W beat until it is taken and loses nothing. No read starts while
an AR is held, and no write starts while an earlier write still waits between
its start and its AW. Home turns of every domain are then delayed, so
isolation is lost, as the interface specification states.

Not built
---------

The following parts of the coherent home are not built. Each one that a
test can reach fires an assertion in the coherent home rather than being
handled silently.

* The error for an untracked request outside recovery (``act.untracked``) and
  for a peer miss on a ``U`` entry with nothing held. The home acts as
  ``lc_sf`` decides.
* Returned tracker numbers riding in grants and errors. They leave only in
  ``COH_DONE`` packets.
* The region recall before a table switch (``REGION_RECALL``, arm refusal
  for a changed coherent region). Only the refusal of the arm while a page
  tag recall runs is built.

Decisions
---------

The following points are not fixed by the interface specification and were
decided here.

* ``MEM_BASE`` is taken as 256 MiB aligned (its register holds only bits 47:28),
  so the memory address is formed by concatenation without an adder.
* Remote requests that have not started when a new session begins are dropped.
  Only operations already issued to memory are completed.
* A memory read beat with any response other than OKAY (EXOKAY included) makes
  the read SLVERR.
* Reads alternate between local and remote sources per domain. Writes follow
  arrival order only, with remote first when both arrive in one cycle.
* At most one read response leaves per cycle, because of the single read port
  of the line buffer. The other channel of the same domain may carry a write
  response in that cycle.
* The queue depths are four local reads and four local writes per domain, and
  32, 32, 16 and 16 responses per domain for the four response queues.
* Label faults are reported by ``lc_label``, and the home's table check adds
  only the ``REGION`` fault.
* A coherent read's AR and label check leave only if ``lc_sf`` starts it in
  the same cycle, which puts the line search of ``lc_sf`` in front of the AR.
* The label check of a read also returns whether a write would be allowed
  (``write_allow``), which ``lc_sf`` needs for ``E`` and ``M``.
* Dirty writes and orphaned write-backs send no label check, and the check
  pipe of ``lc_home`` treats their result cycle as allowed. They keep the
  timing of a checked write.
* A merged write-back is written with every strobe low instead of being taken
  out of its queue, so its release and returned number use the normal path.

Checks
------

The assertions at the end of each module cover the memory ready rules, at most
one read start and one write start per turn and only for the turn's owner, the
AW and its four consecutive W beats ``LabelLatency`` cycles after the write
start with ``WLAST`` on the fourth, no label check in turn cycle 3, the label
result exactly ``LabelLatency`` cycles after each check and none for the
home's own writes, every check announced on ``label_ahead_o`` in the cycle
before, one outstanding read
per ID and at most 16 writes per domain, remote entries written only when
free, a ``WMASK`` followed by the ``WR`` of its tracker, R data only for reads
in memory with ``RLAST`` on the fourth beat, B only for outstanding writes,
responses pushed only into reserved places and offered only in the domain's
rotation cycle, and never two read responses on the line buffer port in one
cycle. The coherent part asserts at most ``LocalSnoopLimit`` local and
``PeerSnoopLimit`` peer snoops outstanding per domain, answers only for
entries with that snoop outstanding, no filter write and no snoop other than a
probe in a denied operation, one coherent read per line buffer entry, one
filter request per cycle, delivery pulses only for open local reads, local
write-backs only on free slots, each held write-back taken by at most one
miss, cancels only of peer reads, within the retry queue, a retry offered
and issued only after its first AR has returned its data, no finished
response kept for a read waiting for its retry, and orphans only on places
not used since reset. The candidate pick asserts that a coherent write
candidate is of a coherent kind and that a retried read is coherent.

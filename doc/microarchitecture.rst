lc_bridge microarchitecture
===========================

This is the contract between the units. The top level ``lc_bridge`` holds only
unit instances and the wiring below, and its port lists are the reference for
every signal named here. The shared types live in ``lc_pkg``. Each unit takes
the configuration struct ``lc_cfg_t`` as ``Cfg`` and its request and response
structs as type parameters whose defaults are the ``lc_pkg`` types.

.. code-block:: text

                      +---------+   line req    +--------+  local req   +---------+  AR/AW/W/R/B
   AXI slave  ------->| lc_port |-------------->| lc_trk |------------->| lc_home |<------------> memory
   coherent   <------>|         |<--------------|        |<-------------|         |
                      +---------+  R/B lines    +--------+  local rsp   +---------+
                           ^                      |    ^                  |  ^  |
                           |                      |    | rx rsp           |  |  | label check
                        tables                 tx |    |          tx rsp  |  |  v
                           |                      v    |                  v  |  +----------+
   APB <-----------> +--------+             +----------+ +---------+         |  | lc_label |
                     | lc_cfg |             | lc_sched |-| lc_rply |         |  +----------+
                     +--------+             +----------+ +---------+     rx req
                           ^                      | build beats              |
                           | status               v                          |
                     +---------+  time     +---------+  rx packets ----------+
   PHY ready/deskew  | lc_lctl |---------->| lc_link |<-----> PHY data
                     +---------+           +---------+

Time base
---------

``lc_lctl`` drives ``time_o`` (``lc_time_t``) to every unit. Its fields are
the frame cycle (0 to 79), slot (0 to 15), beat within the slot (0 to 4), turn
(0 to 19), turn cycle (0 to 3) and epoch. ``run`` is 1 in every cycle in which
the calendar advances. It is 0 only while die 1 holds its calendar to take die
0's frame, and a unit starts no calendar action in a cycle with ``run`` low.
The counters never jump: a hold is the only discontinuity.

``lc_lctl`` also drives ``run_next_o``, the value ``run`` will have in the
next cycle. ``lc_label`` uses it to set up its tag port for a configuration
access in a held cycle.

Table switch
------------

``lc_cfg`` holds the active and shadow tables and drives ``tables_o``, which
is the active copy except while a switch is staging. ``lc_lctl`` carries the
agreement: it takes the armed state, switch epoch and shadow schedule from
``lc_cfg``, hands ``lc_link`` the control word to send (``ctl_word``), takes
back the control bit of every received slot (``rx_ctl_*``) and pulses
``switch_go`` or ``switch_refuse`` in frame cycle 71 of the frame before the
epoch, then ``switch_rx`` when the receive schedule must change. It also
takes the shadow tables (``shadow_o`` of ``lc_cfg``) and ``home_enable``, walks
the must-match tables of both copies for their checksums, and returns the
checksums and the table check to ``lc_cfg`` for ``TABLE_SUM``, ``SHADOW_SUM``
and ``STATUS.table_mismatch``. The receive
schedule is a field of its own, ``tables_o.rx_slot_owner``, which only
``lc_link`` reads. ``lc_trk`` leaves groups set in ``tables_o.group_drain``
out of its pick and reports ``group_drained`` back to ``lc_cfg``.

The snoop filter in ``lc_home`` reads ``tables_o.sf_way_owner`` and
``tables_o.sf_way_drain`` in the same way. It places no new line in a
draining way, back-invalidates the way's lines in the losing domain's turns
and reports ``sf_drained``, one bit per way, to the ``sf_drained_i`` port of
``lc_cfg``. The same walker finds the lines of a region recall (see `Region
recall`_).

The label table is switched inside ``lc_label``, which keeps it in two banks.
``lc_cfg`` pulses ``label_swap`` in the last cycle of the frame before the
epoch, ``lc_label`` flips its active bank and then copies the new active bank
into the new shadow. ``label_busy`` is high during the copy, which keeps
``SWITCH_STATUS.busy`` set and refuses writes of the shadowed registers and a
new arm.

Rotation channels
-----------------

Every internal channel that carries more than one domain's items is a rotation
channel. The producer may assert ``valid`` with an item of domain d only in a
cycle with ``time.turn_cycle == d`` and ``time.run`` high. The consumer drives
a ready vector with one bit per domain, and bit d may depend only on domain d's
own state and on time. A transfer happens when ``valid`` and
``ready[item.domain]`` are both high. The producer must not hold ``valid``
waiting for ready: an item not taken is offered again in the domain's next
rotation cycle.

.. list-table:: Internal channels
   :header-rows: 1

   * - Channel
     - Producer to consumer
     - Struct
     - Calendar
   * - Line requests
     - ``lc_port`` to ``lc_trk``
     - ``lc_line_req_t``
     - Rotation
   * - Read lines and write completions
     - ``lc_trk`` to ``lc_port``
     - ``lc_line_rsp_t``
     - The cycle before a response turn of the item's domain (turn cycle 3 of the turn before it), with a room flag per channel instead of a ready (see below)
   * - Local requests
     - ``lc_trk`` to ``lc_home``
     - ``lc_home_req_t``
     - Rotation
   * - Local responses
     - ``lc_home`` to ``lc_trk``
     - ``lc_home_rsp_t``
     - Rotation
   * - Transmit packets, producer 0 (requests), 1 (responses) and 2 (semaphore answers and notifications)
     - ``lc_trk``, ``lc_home`` and ``lc_sem`` to ``lc_sched``
     - ``lc_tx_pkt_t``
     - Rotation, one channel per producer
   * - Semaphore operations homed here
     - ``lc_trk`` to ``lc_sem``
     - ``lc_sem_req_t``
     - Rotation, no ready, always taken
   * - Semaphore answers
     - ``lc_sem`` to ``lc_trk``
     - ``lc_sem_rsp_t``
     - Exactly three cycles after the operation, no ready
   * - Partition labels and semaphore registers
     - ``lc_cfg`` to ``lc_sem``
     - Label per partition entry, register read address and data, write pulse
     - Continuous
   * - Received packets
     - ``lc_link`` to ``lc_trk``, ``lc_home`` and ``lc_sem``
     - ``lc_rx_pkt_t``
     - Receive frame, no ready. Each consumer takes the opcodes addressed to it
   * - Label checks
     - ``lc_home`` to ``lc_label``
     - ``lc_label_req_t``, ``lc_label_rsp_t``
     - One check per cycle, result exactly ``LabelLatency`` (3) cycles later. Each check is announced in the cycle before on a second ``lc_label_req_t`` port, which may also announce checks that do not start
   * - Configuration access
     - ``lc_cfg`` to ``lc_label``
     - ``lc_lbl_cfg_req_t``
     - Accepted only in turn cycle 3

``lc_trk`` sends requests only (``RD``, ``WMASK`` then ``WR``, and
``SEM_OP``) and takes ``RD_RSP``, ``WR_RSP`` and ``SEM_RSP``. ``lc_home``
sends responses only and takes ``RD``, ``WMASK`` and ``WR``. ``lc_sem`` takes
``SEM_OP`` and ``SEM_NOTIFY`` and sends ``SEM_RSP`` and ``SEM_NOTIFY``. Each
takes a received packet in the cycle it is delivered. They have room by
construction, because the home keeps one remote entry per tracker number,
``lc_sem`` one answer bit per tracker number, and a tracker has at most one
request outstanding.

A line request of a semaphore region carries ``sem`` and is one operation. Its
``remote`` bit follows semaphore number bit 5, and ``lc_trk`` derives the
operation at allocation from the direction, the first lane and, for a write
in lane 1, line bit 128.

A line request carries its read beat plan: ``beats`` (1 to 4) and, for each
beat, the 16-byte lane of the line it returns (``lane``). ``lc_trk`` echoes the
plan, the AXI ID and ``burst_last`` in the read response, so the port needs no
state of its own to format R beats. For writes, ``lc_trk`` returns one
completion per burst, on its ``burst_last`` line, with the worst response of
the burst's lines.

The port drives ``rd_rsp_room_o`` and ``wr_rsp_room_o``. ``lc_trk`` samples
them in turn cycle 2, when it selects the item, and selects nothing for a
channel whose flag is low. The port then takes every item presented in turn
cycle 3 without fail and drives it from the turn's first cycle. An item that
is not selected stays in its tracker and is offered again in a later response
turn of its domain. The flags are high whenever the cluster takes every
response. They are shared by all domains, because R and B are each one
channel at the port.

A response becomes eligible for a response turn a fixed number of cycles after
its data reaches ``lc_trk``, whatever else the inbound line buffer's write port
was doing in those cycles, because a collision with another domain's received
line must never move a response into a later turn.

Transmit path
-------------

``lc_sched`` keeps one ordered transmit queue per domain of
``Cfg.tx_queue_depth`` packets, line data included. Its producers of one domain
meet in the same rotation cycle, and it takes producers 0 and 1 round-robin,
which is arbitration inside one domain. Producer 2 shares producer 1's push
lane and is taken only when producer 1 does not push into the same domain in
that cycle. A ``WMASK`` and its ``WR`` are pushed by the
same producer in consecutive rotation cycles of the domain, and no other packet
of that domain's producer 0 comes between them.

For every slot the scheduler decides, from the owner's state only, what the
slot carries: the next resent slot when the owner is replaying, else the queue
head as one data packet or up to five consecutive header packets (stopping
before a data packet), else a null slot. A slot whose owner has eight
unacknowledged slots carries a null. Outside ``UP`` every slot is a training
slot with ``train_tx_i`` as its payload.

The scheduler delivers the five beats of slot s to ``lc_link`` on
``build_beat_o`` in the five cycles with ``time.slot == s - 1`` (modulo 16),
beat b when ``time.beat == b``, with the control field complete except
``crc``. ``build_slot_o``, ``build_owner_o`` and ``build_train_o`` give the CRC
seed. ``lc_link`` computes the CRC over those cycles and puts beat b of slot s
on ``phy_tx_data_o`` in the cycle with ``time.slot == s`` and
``time.beat == b``. The acknowledgement fields come from the receive side
(``ack_seq_o``, ``ack_valid_o``, ``nak_o``) at the start of the build, and the
scheduler reports each nak it sends on ``nak_sent_o`` (and each ack on
``ack_sent_o``).

``lc_rply`` holds 8 slots of 5 beats per domain in one RAM. The scheduler
stores beats 0 to 4 of every fresh header or data slot as it builds it
(``rply_store_*``, beat 0 with a zero control field except ``kind`` and
``seq``) and reads them back beat by beat for a resent slot (``rply_load_*``,
data one cycle later). Both happen only in the owner's build cycles, so the RAM
port needs no arbitration. ``lc_rply`` keeps the per-domain window from the
peer acknowledgements (``peer_ack_*``), raises ``pending_o[d]`` with
``resend_seq_o[d]`` after a nak or a replay timeout, and advances on
``resent_*``. ``next_seq_o[d]`` is the sequence number of the next fresh slot,
and ``window_full_o[d]`` is set with eight slots unacknowledged.

Receive path
------------

``lc_link`` searches for the training sync word while ``align_search_i`` is
high and reports ``rx_locked_o`` once two training slots in a row pass the CRC
at consistent positions. It then keeps the receive frame position of the beat
on ``phy_rx_data_i`` in ``rx_frame_cycle_o``, in the same cycle. Die 1's
``lc_lctl`` sets its own frame cycle from it.

Every slot is checked at its end. ``rx_slot_done_o`` pulses once per slot with
``rx_slot_ok_o``. A good training slot is reported on ``rx_train_valid_o`` and
``rx_train_o``. In ``UP`` a good slot updates the peer acknowledgement
(``peer_ack_*``) of its domain. The packets of a good, in-sequence header slot
are delivered on ``rx_valid_o`` and ``rx_pkt_o`` one per cycle, packet i in the
cycle with receive position ``(s + 1, i + 1)`` where the slot was ``s``. A data
slot's packet goes out with its line in the cycle with receive position
``(s + 1, 1)``. Nothing else is ever delivered, so a consumer that writes a RAM
on delivery can reserve those cycles. In particular two lines are never
delivered less than five cycles apart.

``lc_trk`` shares its inbound line buffer's write port between received lines
and local responses, so it refuses local responses in the last beat of every
transmit slot (``time.beat == 4``), whatever the traffic. A local response
therefore has 16 of its domain's 20 rotation cycles per frame.

Home pipeline
-------------

Each home turn of domain d gives d four pipeline cycles: turn cycle 0 starts a
read, turn cycle 1 starts a write, turn cycle 2 is for operations without memory
access (peer evicts), and turn cycle 3 is the
configuration access cycle of ``lc_label``. Within a domain the home takes
local and remote requests round-robin, keeping each domain's writes in arrival
order. A read's AR goes out in the cycle it starts and its label result is
applied when the data returns. A write's AW and four W beats go out in the four
cycles starting ``LabelLatency`` cycles after it starts, so its strobes can be
cleared when it is denied. These windows never overlap, because one write
starts per turn.

Read data is assembled in the home line buffer, one entry per read ID, written
beat by beat, so interleaved R data needs no ordering. A read is issued only
when its response can be stored, which keeps ``m_axi_rready_o`` high.

Coherent channels
-----------------

Coherence splits each die into a requester side and a home side. The
requester side (``lc_port`` and ``lc_trk``) serves the local cluster's
coherent requests for lines homed on either die and answers the peer home's
snoops of the local cluster. The home side (``lc_home`` with ``lc_sf``)
serves coherent requests for lines homed here, from either die, snoops the
local cluster through ``lc_port`` and the peer through the link. The protocol
is the one of ``doc/coherence.rst``. The channels below are added to those
of the previous sections, and their structs live in ``lc_pkg``.

.. list-table:: Coherent channels
   :header-rows: 1

   * - Channel
     - Producer to consumer
     - Struct
     - Calendar
   * - Coherent requests and link snoop answers
     - ``lc_port`` to ``lc_trk``
     - ``lc_coh_line_req_t``
     - Rotation
   * - Coherent responses
     - ``lc_trk`` to ``lc_port``
     - ``lc_coh_line_rsp_t``
     - Like read lines: offered in the cycle before a response turn of the
       item's domain, taken on the port's per-domain ready
   * - Local coherent requests
     - ``lc_trk`` to ``lc_home``
     - ``lc_home_req_t`` with ``coh`` set
     - Rotation
   * - Local coherent responses
     - ``lc_home`` to ``lc_trk``
     - ``lc_home_rsp_t`` with ``coh`` set
     - Rotation
   * - Local response delivered
     - ``lc_trk`` to ``lc_home``
     - domain and tracker number
     - A pulse in the cycle the cluster takes the response
   * - Local write-backs
     - ``lc_port`` to ``lc_home``
     - ``lc_local_wb_t``
     - Rotation with credits, see below
   * - Home snoops
     - ``lc_home`` to ``lc_port``
     - ``lc_home_snp_t``
     - Any cycle, no ready, at most one per cycle
   * - Home snoop answers
     - ``lc_port`` to ``lc_home``
     - ``lc_home_snp_rsp_t``
     - Exactly ``SnoopAnswerDelay`` cycles after the port issued the snoop
   * - Snoops from the link
     - ``lc_trk`` to ``lc_port``
     - ``lc_home_snp_t`` and the count of peer grants that arrived before
     - The cycle the packet is delivered, no ready
   * - Coherent response taken by the cluster
     - ``lc_port`` to ``lc_trk``
     - none
     - A pulse in the cycle the cluster takes a response from ``lc_trk``

A coherent request of the cluster holds a tracker of its domain from
acceptance until its response is delivered, like a line request. A read or
upgrade is taken only while the domain has a second free tracker, so the
last one is always left for a write-back or evict (see below). A request
for a line homed here goes to ``lc_home`` on the local request channel, and
one homed at the peer goes into the domain's transmit queue as a
``RD_SHARED``, ``RD_UNIQUE``, ``CLEAN_UNIQ`` or ``EVICT`` header packet or a
``WRITE_BACK`` data packet. A write-back or evict sent to the peer keeps its
tracker number until the peer home returns it in a grant, error or
``COH_DONE`` packet, and completes at the cluster when the number comes back.
This is later than the link acknowledgement that ``doc/coherence.rst``
allows, and it saves a per-packet acknowledgement path from ``lc_rply``. The
cluster sees only a longer release, which the protocol model already
covers, because a snoop meeting a release pending is answered as a miss
either way.

Local write-backs bypass the trackers. The port hands each one to
``lc_home`` on the local write-back channel in a rotation cycle of its
domain, naming one of ``LocalWriteBackSlots`` (4) home line slots of the
domain. The port accepts a write-back of a line homed here from the cluster
only while it holds a free slot of the domain, which is part of the domain's
coherent can-accept flag, so the hand-over always happens within eight
cycles of acceptance. ``lc_home`` holds the line from the hand-over until
the memory's B response, then frees the slot with a pulse naming the domain
and slot. The port completes the write-back at the cluster in the first
response turn of the domain after the hand-over. A local evict ends at the
port and goes nowhere, because the home does not track its own cluster.

``lc_home`` sends a snoop of the local cluster in stage 3 of the operation
that needs it, with the domain, the kind (snoop-shared, snoop-invalidate or
probe), the line and the home transaction number. The port issues it on
``coh_snp_*`` in a snoop cycle of its domain and answers it to ``lc_home``
exactly ``SnoopAnswerDelay`` = ``snoop_bound`` + ``SnoopAnswerSlack`` (8)
cycles after the cluster takes it, which is the issue cycle while the cluster
holds ``coh_snp_ready_i`` high, with miss, clean or dirty and the line. A probe never reaches the cluster.
The port answers it as a miss at the same cycle. The eight extra cycles cover
the hand-over of a write-back that the cluster issued before its miss answer,
so that write-back is always held at the home when the answer is taken. The
home keeps at most ``LocalSnoopLimit`` (8) local snoops of a domain
outstanding, and the port queues that many per domain.

On the requester side the port issues a snoop or probe from the link only
after every grant from the peer of its domain that reached ``lc_trk`` before
the snoop has been delivered. Local responses and release completions are
not waited for, because they never carry a line homed at the peer. Its
answer goes to ``lc_trk`` on the coherent request channel and from there
into the transmit queue as ``SNP_RSP``, ``SNP_RSP_DAT`` or ``PROBE_RSP``. A
dirty answer to a snoop-shared is also kept in one of the domain's
``AnswerBuffers`` (2) answer buffers until ``ANSWER_WRITTEN`` for its home
transaction number arrives, and the home counts the buffers in use as
``doc/coherence.rst`` describes. A snoop answer enters the transmit queue
after the write-back or evict of its own line that the cluster issued before
it, where an answer counts as issued in the cycle the port takes it, so a
write-back sent before a miss answer reaches the home first. It also follows
every release already handed to ``lc_trk``, but it passes releases of other
lines that still wait in the port for a tracker. The port numbers the
domain's write-backs and evicts to the peer, the answer carries the number
it must wait for in ``lc_coh_line_req_t.releases``, and ``lc_trk`` holds the
answer until it has sent that many. Answers that wait do not hold back other
answers, and requests are not ordered against answers.

These rules keep a domain from locking up. A write-back queued without a
tracker could otherwise hold back the answer to a snoop of another line,
while every tracker is held by reads that the peer's home keeps waiting for
that answer (a recall of the page holds every read of it, for example).
Releases leave the port's queue ahead of reads, the last free tracker is
kept for them, and a release that has been sent never waits for an answer,
so a queued release always gets a tracker in the end. The home keeps
at most ``PeerSnoopLimit`` (32) snoops and probes of a domain outstanding at
the peer, and the requester side has room for that many per domain, because
the receiver never pushes back.

``lc_trk`` takes the received ``COH_RSP``, ``COH_RSP_DAT``, ``COH_DONE``,
``SNP_SHARED``, ``SNP_INV``, ``PROBE`` and ``ANSWER_WRITTEN`` packets. ``lc_home`` takes
``RD_SHARED``, ``RD_UNIQUE``, ``CLEAN_UNIQ``, ``WRITE_BACK``, ``EVICT``,
``SNP_RSP``, ``SNP_RSP_DAT``, ``PROBE_RSP``, ``ORPHAN_WB`` and
``RECOVERED``. ``lc_home`` sends its grants, errors, done packets, snoops, probes and
``ANSWER_WRITTEN`` as transmit producer 1, and ``lc_trk`` sends the rest as producer 0.

The home has 42 places per domain for orphaned write-backs
(``SfOrphanHolds``, equal to ``AnswerBuffers + PeerSnoopLimit`` plus the
replay depth), which is
every keep slot of a domain in ``lc_trk_keep``. It fills them in arrival
order, does not read the tracker field of ``ORPHAN_WB`` and sends nothing
back. We size the home for the port's worst case rather than pace the port,
because pacing would need a new acknowledgement packet from the home and a
credit count in ``lc_trk_keep``. The cost is 88 more hold slots in
``lc_sf`` (248 in all) and 88 more lines in each of the two orphan line RAMs
than the four places per domain of the first design.

Page tag recall
---------------

``lc_home_recall`` runs the recall of a tag word with a coherent page homed
here. ``lc_cfg`` reads the old word for such a ``TAG_CMD`` write and pulses
``recall_start_o`` with the old word on ``recall_old_o`` and the index and new
word on ``recall_o``. The sequencer holds the word on ``recall_hold_*`` of
``lc_home``, which keeps coherent reads of it from starting, and offers line
starts on ``recall_offer_i`` and ``recall_line_i`` in turn cycle 2 of the
page's domain. ``lc_home`` answers with ``recall_started_o`` in the same
cycle and shows open recall transactions on ``recall_open_o``. At the end the
sequencer gives the new word to ``lc_label`` on ``apply_valid_i`` and
``apply_i`` (a ``TAG_WRITE`` request), and ``lc_label`` pulses
``apply_done_o`` in the configuration cycle that writes it. ``busy_o`` goes
back to ``lc_cfg`` as ``RECALL_STATUS.tag`` and refuses further tag writes
and arms.

Region recall
-------------

The region recall lives in the same module, next to the tag recall, and the
two never run at once because ``lc_cfg`` refuses either while the other runs
or holds. ``lc_cfg`` checks a ``REGION_RECALL`` start against its active
table and pulses ``region_start_o`` with the region number. The sequencer
copies the region's base, limit and first domain, raises the hold over that
page range on the same ``recall_hold_*`` ports (a tag recall holds the eight
pages of its word), and asks ``lc_sf`` for a walk on ``region_walk_i``.

The walk is the drain walker ``lc_sf_drain``. A domain with a region walk
reads all its own ways in turn cycle 3 instead of its draining ways, and
``lc_sf_filter`` matches a way when it holds a line whose page lies in the
region, leaving out a way that stage 2 is about to write. Stage 1 reports
the first such line on ``region_find_o`` and, unlike a drain, allocates
nothing and stays on the set. The sequencer keeps the line and offers it as
an ordinary recall line start in turn cycle 2 of the domain, and while it
waits (``line_waits``) the walker reads no further set. The line start then
writes the filter way to ``I`` in stage 3, so the read of the same set in
turn cycle 3 right after the start sees that way in stage 2 and skips it.
When the walker reports ``walked`` with no line waiting, the sequencer
waits for the open recall transactions to close, as the tag recall does,
and then shows ``region_done``.

``lc_cfg`` ends the recall with ``region_end_o`` on a release, or in the
last cycle of the frame before the new tables take over (the frame end
where ``staging`` is set and ``frame_new`` not yet), which covers a local
switch too. The arm check compares each coherent region of this home in the
active and shadow tables and lets a change through only when
``region_done`` is set for that region.

Semaphores
----------

``lc_sem`` holds the 32 semaphores of its die in flops and takes every
operation in the cycle it arrives, one from ``lc_trk`` and one from
``lc_link`` per cycle, deciding both three cycles later with the link's first.
It uses no home turn and no label check port: the requester's label comes from
the copy of the partition labels that ``lc_cfg`` keeps, and the semaphore's
label from ``SEM_LABEL`` flops in ``lc_sem``. A local tracker waits in
``HOME`` for the answer, a remote one in ``PEER`` for ``SEM_RSP``, and the
granted bit is kept per tracker and placed in bit 0 of the R data at
presentation, so semaphore answers never use the inbound buffer.
``doc/units/lc_sem.rst`` gives the pipeline.

Sessions and resets
-------------------

``session_reset_o`` pulses when the link enters ``UP`` with a new session,
which happens only after a die reset.
``lc_sched`` and ``lc_rply`` then empty their queues and windows and restart
sequence numbers, ``lc_link`` restarts its expected numbers, ``lc_trk``
completes every request outstanding at the peer with SLVERR and frees its
number, and ``lc_home`` discards the responses of every remote request it still
holds. ``session_timeout_o`` pulses when the link-down timeout expires.
``lc_trk`` then completes every non-coherent read and write sent to the peer
with SLVERR at once and keeps its tracker number out of use until its late
response arrives, which is dropped, or until the next ``session_reset_o``.
Coherent requests and semaphore operations wait, and the session resumes at
the next link-up.
``link_up_o`` gates the dispatch of new requests to the transmit queues.
``lc_sem`` drops the peer's operations in its pipeline and its unsent answers
and notifications on ``session_reset_o``, and when ``status_o.peer_fresh`` is
set in that cycle it also frees the semaphores the peer held.

``lc_trk_keep`` holds the line of each dirty snoop answer in a slot of its
domain until the link has acknowledged it. A domain has ``AnswerBuffers`` +
``PeerSnoopLimit`` + ``Cfg.replay_depth`` (42) slots. The first
``AnswerBuffers`` take snoop-shared answers, which also wait for
``ANSWER_WRITTEN``. The rest cover the 32 answers the home can still be
waiting for and the 8 that can sit in the replay window. We learn which
link slot carried an answer without tagging the packet. ``lc_trk`` is the
only producer of ``SNP_RSP_DAT``, each such packet fills a data slot of its
own, and the transmit queue keeps its order, so ``lc_trk_keep`` queues the
keep slot numbers in the order the answers enter the transmit queue. It
pops one whenever ``lc_sched`` stores beat 0 of a fresh ``SNP_RSP_DAT`` data
slot (``rply_store_*``), recording that slot's sequence number. An answer
is acknowledged once its sequence number has left the window between
``oldest_seq_o`` and ``next_seq_o`` of ``lc_rply``.

On ``session_reset_o`` the order queue empties, and after a peer reset every
held slot becomes an orphaned write-back. A link failure leaves the slots as
they are, because the session resumes and replay delivers the answers. When
``ANSWER_WRITTEN`` meets an answer that is still queued or not yet
acknowledged, the slot waits for the acknowledgement, because freeing it at
once could place its number in the order queue twice.

RAMs
----

Every RAM sits behind ``lc_ram_1rw`` or ``lc_ram_1r1w``. The simulation model
is behavioral, and synthesis maps the wrapper onto the platform's macros.
Read data is defined only in the cycle after a read, and every user takes it
in that cycle or reads again. In every other cycle the model returns ``X``
(the byte pattern ``A5`` with ``LC_RAM_POISON`` defined), so a use of stale
data fails in simulation. A 1R1W read of the word written at the same edge
returns the old word. The macro column is the wrapper's own choice at full
size, as described under RAM mapping in ``synthesis.rst``.

.. list-table::
   :header-rows: 1

   * - RAM
     - Size
     - Ports
     - Unit
     - Macros
   * - Page tag store
     - 8,192 x 64 bits
     - 1RW
     - ``lc_label``
     - 32 ``fakeram_256x64``
   * - Label tables, active and shadow banks, page and requester copies
     - 4 x 256 x 32 bits
     - 1RW each
     - ``lc_label``
     - 4 ``fakeram7_256x32``
   * - Write staging
     - 4 domains x 65 entries x 594 bits (line, mask and its plan)
     - 1R1W per domain
     - ``lc_port``
     - 40 ``fakeregfile_128x64``
   * - Inbound line buffer
     - 128 x 512 bits
     - 1R1W
     - ``lc_trk``
     - 8 ``fakeregfile_128x64``
   * - Outbound write buffer
     - 128 x 576 bits (line and mask)
     - 1R1W
     - ``lc_trk``
     - 9 ``fakeregfile_128x64``
   * - Home read line buffer
     - 256 entries x 4 banks of 128 bits
     - 1R1W per bank
     - ``lc_home``
     - 16 ``fakeregfile_128x64``
   * - Home remote write lines
     - 128 x 576 bits
     - 1R1W
     - ``lc_home``
     - 9 ``fakeregfile_128x64``
   * - Home local write lines
     - 4 domains x 4 x 576 bits
     - 1R1W
     - ``lc_home``
     - 13 ``fakeregfile_32x46``
   * - Transmit queues
     - 2 banks x 4 domains x 8 x 596 bits. Each bank is one RAM of 32 words
       shared by the domains, because a bank of one domain (4,768 bits) would
       fill only a quarter of the 32-word macros it maps to
     - 1R1W per bank
     - ``lc_sched``
     - 26 ``fakeregfile_32x46``
   * - Replay buffer
     - 4 domains x 8 slots x 5 beats x 128 bits
     - 1RW
     - ``lc_rply``
     - 1 ``fakeram_256x128``

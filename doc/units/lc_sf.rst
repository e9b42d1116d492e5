lc_sf
=====

``lc_sf`` holds the coherence state of the lines this die homes: the snoop
filter, the home transaction table of every domain and the write-backs and
evicts held at the home. It runs the home pipeline that starts coherent
operations. The coherent home (``lc_home``) offers one operation in each cycle
of a home turn, and ``lc_sf`` looks the line up, reads the filter set, decides
the snoops, grant and new filter value, and hands the actions back three
cycles later, when the label check of the operation has returned. Everything
that happens to an open transaction afterwards (snoop answers, responses,
memory writes) is reported to ``lc_sf`` as a table event, and the entry closes
by itself once nothing is left outstanding.

The protocol is the one of the Coherence document. This page gives the unit
contract, and the sections are in the order in which an operation passes
through the unit.

Parameters and types
--------------------

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Parameter
     - Default
     - Meaning
   * - ``Cfg``
     - ``LcDefaultCfg``
     - ``sf_sets`` (1,024), ``sf_ways`` (16), ``num_domains``
   * - ``Entries``
     - ``SfEntries`` (64)
     - Home transaction table entries per domain
   * - ``HoldSlots``
     - ``SfHoldSlots`` (160)
     - Held write-back and evict slots
   * - ``Queries``
     - 2
     - Line lookup ports
   * - ``EventPorts``
     - 4
     - Table event ports
   * - ``AnswerBuffers``
     - 2
     - Answer buffers of the peer port per domain, which the peer's
       ``lc_port`` must use too
   * - ``req_t``, ``start_t``, ``cancel_t``, ``label_t``, ``act_t``, ``event_t``, ``hold_t``, ``query_t``, ``entry_t``, ``back_inv_t``
     - ``lc_sf_req_t`` and so on, in ``lc_sf_pkg``
     - Structs of the ports below

``lc_sf_pkg`` must be compiled after ``lc_pkg`` and before ``lc_sf``. The home
transaction number (HTN) is the entry index within the domain's table, 6 bits
(``htn_t``). It fits the 7-bit tracker field of a snoop packet.

Ports
-----

Stage n of an operation started in cycle s is cycle s+n. Every output marked
"registered" comes from flops. The others are combinational from the inputs
of the same cycle and the unit's flops. ``start_o`` and ``query_o`` are a
line search over the domain's table and the holds, so ``req_i`` and
``query_line_i`` should come from flops, as the start registers of
``lc_home`` already do.

.. list-table::
   :header-rows: 1
   :widths: 24 6 18 52

   * - Port
     - Dir
     - Type
     - Timing and meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - Clock, active-low asynchronous reset
   * - ``time_i``
     - in
     - ``lc_time_t``
     - Turn, turn cycle and ``run``
   * - ``tables_i``
     - in
     - ``lc_tables_t``
     - ``home_owner`` (who may start), ``sf_way_owner`` (who owns each way) and ``sf_way_drain`` (ways that take no new line)
   * - ``recovery_i``
     - in
     - ``[MaxDomains]``
     - Recovery mode of each domain, sampled in stage 0
   * - ``init_done_o``
     - out
     - 1
     - Registered. High once the initialization sweep has cleared the filter
   * - ``sweep_start_i``
     - in
     - ``[MaxDomains]``
     - One-cycle pulse per domain after a peer die reset
   * - ``sweep_busy_o``
     - out
     - ``[MaxDomains]``
     - Registered. High from the cycle after ``sweep_start_i`` until the domain's sweep has written its last set
   * - ``drain_room_i``
     - in
     - ``[MaxDomains]``
     - The home can take one more peer snoop of the domain from a drain walk, on top of its reads. Sampled in the walk's stage 0
   * - ``drained_o``
     - out
     - ``[MaxWays]``
     - Bit w high while way w's drain bit is set and a drain walk that covered the way has ended (see `Drain walk`_). For ``SF_DRAINED``
   * - ``req_valid_i``, ``req_i``
     - in
     - ``req_t``
     - Stage 0. One operation, only in a home turn cycle of ``req_i.domain`` that allows its kind
   * - ``start_o``
     - out
     - ``start_t``
     - Stage 0, same cycle. Started, or refused as busy or full, and the HTN given
   * - ``cancel_valid_o``, ``cancel_o``
     - out
     - ``cancel_t``
     - Stage 1. The started operation was withdrawn because its victim is busy
   * - ``label_i``
     - in
     - ``label_t``
     - Stage 3. Label result of the operation started three cycles earlier
   * - ``act_valid_o``, ``act_o``
     - out
     - ``act_t``
     - Stage 3. The decision, issued now. From flops except ``denied``, ``filter_write``, the snoop fields and ``grant``, which also depend on ``label_i``
   * - ``back_inv_valid_o``, ``back_inv_o``
     - out
     - ``[MaxDomains]`` of ``back_inv_t``
     - From the table flops only. A back-invalidation that waited behind its line's peer read is ready, with its HTN, line and whether it goes out as a probe
   * - ``back_inv_take_i``
     - in
     - ``[MaxDomains]``
     - Same cycle. The home has queued that snoop, and the entry becomes a back-invalidation
   * - ``event_valid_i``, ``event_i``
     - in
     - ``[EventPorts]`` of ``event_t``
     - Any cycle. Snoop answers, responses delivered, memory writes done
   * - ``confirmed_i``
     - in
     - ``[MaxDomains][Entries]``
     - Any cycle, one cycle per entry. The link has acknowledged the slot
       that carried the entry's confirmation to the peer (see `Home
       transaction table`_)
   * - ``hold_valid_i``, ``hold_i``
     - in
     - ``[2]`` of ``hold_t``
     - Any cycle. A write-back or evict is held at the home from now on
   * - ``release_valid_i``, ``release_slot_i``
     - in
     - ``[2]`` of ``hold_slot_t``
     - Any cycle. The held write-back or evict has been written or merged
   * - ``query_domain_i``, ``query_line_i``, ``query_o``
     - in, out
     - ``[Queries]``, ``query_t``
     - Same cycle. Table entry and hold of a line, for the home's candidate choice and for a snoop miss
   * - ``entry_o``
     - out
     - ``[MaxDomains][Entries]`` of ``entry_t``
     - Registered. Every table entry, for the home's response and write choice

Starting an operation
---------------------

``req_t`` carries the operation, its source and its line.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - ``domain``
     - Owner of the home turn
   * - ``op``
     - Read-shared, read-unique, clean-unique, write-back, evict, recall, or the
       dirty write of an open transaction
   * - ``source``
     - Local, peer or orphan (orphaned write-back)
   * - ``line``
     - Line offset. The set is bits 9:0, the tag bits 21:10
   * - ``htn``
     - Entry of the open transaction, dirty write only
   * - ``id``
     - Free for the home (tracker number, queue index). Echoed in the cancel
       and the action
   * - ``after_peer``
     - The write-back waits while a peer write-back or evict of its line is
       held (see below). The home sets it for its local write-backs

The turn cycle decides which operations may be offered. A request offered in
any other cycle, or by a domain that does not own the turn, does not start,
sets no flag of ``start_o`` and fires an assertion.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Turn cycle
     - Operations
   * - 0
     - Read-shared, read-unique, clean-unique (local or peer)
   * - 1
     - Write-back (local, peer, orphan), dirty write
   * - 2
     - Peer evict, recall
   * - 3
     - None from the home. The unit runs its sweeps and drain walks here

In stage 0 the line is compared with every valid entry of the domain's table
and every hold of the domain. A read or recall whose line has an entry or a
hold is refused with ``busy``. A write-back or evict is refused with ``busy``
only for a table entry, because its own hold is what brings it here. A
request with ``after_peer`` set (the home sets it on local write-backs) is
also refused while a peer write-back or evict of its line is held, in one of
the tracker hold slots. A snoop miss can hand a held peer write-back's data
to the local cluster, and the cluster's own write-back must not reach memory
before the peer's, which the peer may send again after a reset of this die.
A dirty write is never refused. The unit also refuses every operation before
``init_done_o``, and, while the domain's sweep runs, every peer operation.

An operation that needs a new entry starts only if enough entries are free,
otherwise it is refused with ``full``. It needs one entry for itself, one more
if it is a peer read (its possible victim), and one more if a peer read of the
same domain is in stage 1 now (that victim is allocated in this cycle). This
reservation means a victim always finds an entry, so a victim is cancelled
only when it is busy. A refused request stays in the home's queue and is
offered again in a later turn. Nothing is lost and nothing is changed.

A started operation takes the lowest free entry (``start_o.htn``), marked
``in_pipe``. In the same cycle the set is read from every way the domain owns,
and the home sends the label check for reads and write-backs to ``lc_label``.

For example, with the default tables domain 0 owns ways 0 to 2. A peer
read-unique of line ``0x12345`` offered in turn cycle 0 of turn 3 (frame cycle
12) is compared against domain 0's entries and holds, takes entry 0 if the
table is empty, and reads set ``0x345`` of banks 0 to 2. Its action leaves in
frame cycle 15.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Action
   * - 0
     - Table and hold lookup, entry allocation, filter set read, label check
       sent by the home
   * - 1
     - Filter data with forwarding, hit and free way, decision, victim check
       and victim entry allocation, or cancel. The decision is registered
   * - 2
     - Waits for the label result
   * - 3
     - Label result. Filter write unless denied, action out (snoops, memory
       write, grant), table flags set, ``in_pipe`` cleared

Every operation takes exactly these stages, and the only stall is the cancel.
A dirty write allocates nothing. It marks its entry ``write_busy`` in stage 0
and gives ``mem_write`` in stage 3.

The label result comes ``LabelLatency`` (3) cycles after the check starts, and
a check can only start in a cycle of the domain's own turn, which is the start
cycle. The filter write and the snoops must wait for it, so they sit in stage
3 and not in stage 2 as in the Coherence document. This is the one departure
from its three-stage pipeline. The memory write of a write-back leaves in
stage 3 as well, which is the AW cycle the memory port already uses. The AR of
a read leaves in stage 0 as before.

Forwarding
~~~~~~~~~~

Stage 1 overlays two writes on the data read in stage 0, newest first: the
write of the operation in stage 3 in this cycle and the write completed in the
previous cycle. A filter write is one set with a way mask and one value (one
way for an operation, every owned way with ``I`` for a sweep), so the overlay
is a per-way match of set and mask. The write in stage 3 is taken only if its
label result allows it.

The operation in stage 2 is not forwarded, because its label result is still
unknown. It never matters, because of the order of the turn cycles. One cycle
apart we only find a read followed by a write-back, a write-back followed by
an evict or recall, and the turn cycle 3 sweep before a read. A write-back,
evict or recall uses only the way that holds its own line, and that line has
no entry and is not a victim candidate (it is held), so the earlier operation
cannot write that way. A sweep has no label check, and the set it is about to
write already reads as empty (see `Sweeps`_). An assertion checks that the
stage 1 operation never uses a way that the stage 2 operation writes, and
another that the forwarded set equals a shadow copy of the filter in every
other way.

Victim and cancel
~~~~~~~~~~~~~~~~~

A peer read that misses takes the lowest free way the domain owns. If none is
free, the victim is the first owned way at or after the domain's victim
pointer, and the pointer moves past it. The victim line (its tag and the set)
is compared with the domain's entries, its holds and the line allocated in
stage 0 in the same cycle. With no match, the highest free entry becomes the
victim's back-invalidation entry (kind ``back-invalidation``, ``in_pipe``)
and the read goes on. Its filter write in stage 3 moves the way to the new
line.

When the match is the victim's own peer read, past stage 3 and still waiting
for its grant to leave, its local snoop or its dirty write, the read goes on
as well and the back-invalidation goes behind that peer read. Stage 1 sets
``back_inv_wait`` in the victim's entry, and stage 3 replaces it with
``back_inv_next``, and with ``back_inv_probe`` if the new read was denied.
Once nothing else is outstanding in the entry, ``back_inv_o`` offers it to
the home, lowest entry of the domain first. The home takes it when it can
queue the snoop, and in that cycle the entry's kind becomes
``back-invalidation`` and ``peer_snoop`` is set. From then on it is an
ordinary back-invalidation under the HTN of the old read. We added this
because the victim of a set that the peer fills line by line is nearly
always one of the peer's last reads, and cancelling on it held the read
rate of a domain to about one set's worth of ways per read latency.

Any other match cancels the read: a local read, a back-invalidation, a
held write-back or evict, a line allocated in stage 0 in the same cycle, or
a peer read that closes in this cycle. The read's entry is freed,
``cancel_o`` tells the home, and the home offers it again in a later turn.

Label result
~~~~~~~~~~~~

A denied operation goes through the same stages and cycles. In stage 3 its
filter write is dropped, every snoop becomes a probe, and the victim entry
sends a probe instead of a snoop-invalidate and keeps the way. A denied
snoop-shared gives its answer buffer back. The grant field stays as the
allowed request would get it, so the home can size its error. Evicts,
recalls and dirty writes have no label check and ignore ``label_i``. They
move no data from the requester (a dirty write carries data the home already
took), and an evict only ends the tracking of a copy the peer has dropped.

Note that a denied peer read's victim probe goes out under the victim's own
entry, not under the read's entry as the Coherence document says. The victim
entry is allocated in stage 1, before the result is known, and keeping it with
a probe blocks the victim line for the same time as an allowed read would.

Decision
--------

``x`` is the state of the way whose tag matches the line among the domain's
ways, or ``I`` when none matches. Each row of the home actions table of the
Coherence document is decided as below. Every read has ``mem_data`` set unless
stated, because its AR went out in stage 0.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Operation
     - Decision
   * - local read-shared
     - Peer snoop-shared if ``x`` is ``U``, outside recovery and with an
       answer buffer free, the hit way written ``S`` and grant ``S``.
       Otherwise peer snoop-invalidate if ``x`` is ``U`` or in recovery, and
       the hit way is written ``I``. Without a snoop-shared, grant ``S`` if
       ``x`` is ``S`` and the peer is not snooped, otherwise ``E`` with write
       permission (``write_allow``) and ``S`` without
   * - local read-unique, clean-unique
     - Peer snoop-invalidate if ``x`` is ``S`` or ``U`` or in recovery, hit
       way written ``I``. Grant ``E``
   * - peer read-shared
     - Local snoop-shared. Grant ``S``. Filter ``S`` in the hit way, a free
       way or the victim's way. A hit on a stale ``S`` is served like a miss
       that already has its way
   * - peer read-unique
     - Local snoop-invalidate. Grant ``E``. Filter ``U``
   * - peer clean-unique
     - Local snoop-invalidate. Grant unique without data and no ``mem_data``
       if ``x`` is ``S`` or ``U``, otherwise ``E``. Filter ``U``
   * - peer write-back
     - ``mem_write``. Hit way written ``I``
   * - peer evict
     - Hit way written ``I``. No memory access
   * - local or orphaned write-back
     - ``mem_write``. No filter access
   * - recall
     - Local snoop-invalidate, peer snoop-invalidate if ``x`` is ``S`` or
       ``U`` or in recovery, hit way written ``I``
   * - dirty write
     - ``mem_write``

``untracked`` is set when ``x`` is not what the protocol expects: a peer
read-shared or read-unique that finds ``U``, a peer write-back with ``x``
other than ``U``, a peer evict with ``x`` equal to ``I``. The unit still acts
as listed, and the home treats it as an error outside recovery. Dirty data
(``M`` to the local requester) is not decided here, because it depends on the
snoop answer.

The decision is the combinational module ``lc_sf_decide`` with one case per
operation and one branch per row, so a new row is one more branch there.
The snoop-shared row was added that way.

Actions
-------

``act_t`` gives, in stage 3, everything the home must issue in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``domain``, ``op``, ``source``, ``line``, ``htn``, ``id``
     - The operation
   * - ``denied``, ``recovery``
     - Label result (``!allow``), recovery mode at start
   * - ``untracked``
     - See above
   * - ``filter_old``, ``filter_write``, ``filter_new``
     - ``x``, whether the filter was written, and the value written
   * - ``snoop_local``
     - None, snoop-shared, snoop-invalidate or probe to the local cluster
   * - ``snoop_peer``
     - None, snoop-shared, snoop-invalidate or probe to the peer, under
       ``htn``
   * - ``mem_data``
     - The grant or response carries the memory data of the stage 0 AR
   * - ``mem_write``
     - The memory write (AW) is issued in this cycle
   * - ``grant``
     - ``S``, ``E`` or unique without data
   * - ``victim``, ``victim_line``, ``victim_htn``, ``victim_snoop``
     - Back-invalidation of the victim under its own entry, snoop-invalidate
       or probe

Home transaction table
----------------------

Each domain has its own table of 64 entries in flops, so no domain can take
another's entries. An entry holds the line, its kind, the operation and
source, and the flags below. ``entry_o`` shows them all.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Flag
     - Set and cleared
   * - ``recovery``
     - Recovery mode at start
   * - ``denied``, ``writable``
     - Label result, set in stage 3
   * - ``snoop_shared``
     - The peer was sent snoop-shared, set in stage 3
   * - ``answer_buffer``
     - The entry holds one of the peer port's answer buffers. Set in stage 3
       with a snoop-shared, cleared when the buffer comes back
   * - ``in_pipe``
     - Set in stage 0 (stage 1 for a victim), cleared in stage 3
   * - ``local_snoop``
     - A local snoop or probe is out. Set in stage 3, cleared by a local answer
   * - ``peer_snoop``
     - A peer snoop or probe is out. Set in stage 3, cleared by a peer answer
   * - ``write_needed``
     - Dirty data waits for its memory write. Set by a dirty answer, cleared
       when the dirty write starts
   * - ``write_busy``
     - A memory write is out. Set in stage 3 of a write-back and in stage 0 of
       a dirty write, cleared by the write's B
   * - ``rsp_pending``
     - A read's response or grant has not been delivered. Set in stage 3,
       cleared by the done event
   * - ``back_inv_wait``
     - A later peer read took this peer read's way and is in stages 1 to 3.
       Set in stage 1 of that read, cleared in its stage 3
   * - ``back_inv_next``, ``back_inv_probe``
     - The back-invalidation of this line waits until nothing else is
       outstanding, as a probe if the read that took the way was denied.
       Set in stage 3 of that read, cleared when the home takes it
   * - ``confirm``
     - The entry took data from the peer and waits until the peer has
       dropped its copy. Set by an event with ``confirm`` (a dirty peer
       answer, or the write done of a peer write-back whose tracker number
       goes back), cleared by ``confirmed_i`` and by a sweep start of the
       domain

The phases of the Coherence document's entry table are combinations of these
flags. A local read, for example, is in its peer snoop phase while
``peer_snoop`` is set and waits for the port while only ``rsp_pending`` is
set. A back-invalidation whose answer was dirty waits with ``write_needed``
and then ``write_busy``.

An entry whose flags ``in_pipe``, ``local_snoop``, ``peer_snoop``,
``write_needed``, ``write_busy``, ``rsp_pending``, ``back_inv_wait``,
``back_inv_next`` and ``confirm`` are all low in cycle n is free again from
cycle n+1. An evict started in cycle s is therefore free from
cycle s+5, and a read whose done event comes in cycle n is free from n+2 if
nothing else is outstanding. Events arrive on ``EventPorts`` ports, each
naming a domain and an HTN, and take effect in the next cycle. An entry has
at most one memory write at a time, because only one of its snoops can
return dirty data.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Event
     - Effect
   * - peer answer
     - Clears ``peer_snoop``. If ``dirty``, sets ``write_needed`` unless the
       entry is a local read with ``writable`` and no ``snoop_shared``, which
       takes the data as ``M``. ``miss`` marks a miss that the home answered
       with a held write-back's data. ``confirm`` sets ``confirm``
   * - local answer
     - Clears ``local_snoop``. If ``dirty``, sets ``write_needed``
   * - done
     - Clears ``rsp_pending``
   * - write done
     - Clears ``write_busy``. ``confirm`` sets ``confirm``

The home takes a snoop miss on a held line as the held write-back's data by
finding the hold with a query, releasing it and sending the answer as dirty.

The ``confirm`` flag keeps the line closed after the peer has handed over
data that it could send again after a reset of this die (the interface
specification, "Data taken from the peer"). The unit only holds the flag.
``lc_home_coh_confirm`` watches the slots that carry the home's
confirmations and raises ``confirmed_i`` for the entry once the link has
acknowledged the slot. A write-back's entry, for example, stays open from its
start through its B and then for the round trip of its ``COH_DONE``.

Table depth
~~~~~~~~~~~

A domain holding all 16 slots must carry 0.95 x 16/80 = 0.19 lines per cycle.
A peer read holds its entry from start to its grant, about 100 cycles of
memory latency plus four beats and the wait for its rotation cycle, call it
110. At the full link rate that is 0.19 x 110, about 21 entries. A peer
write-back holds its entry from start to its B, about 105 cycles, and then
until its ``COH_DONE`` has made the round trip to the peer and back, up to
about 200 more, so a stream of write-backs at the same rate needs about 58. Once the domain's ways fill,
most peer reads also back-invalidate a victim, whose entry lives for a link
round trip of about 100 cycles and for a memory write if the victim was dirty.
That brings the need to about 40 entries, and local reads come on top. We
chose 64 entries, a power of two, which keeps the HTN at 6 bits. With the
default tables domain 1 (8 slots) needs about half of that.

A full table refuses starts (``start_o.full``) and the request waits in its
queue. It never holds back another domain.

Answer buffers
--------------

The home counts the answer buffers of the peer port for each domain. A local
read-shared that decides on snoop-shared in stage 1 takes a buffer at once,
so the next decision already sees it, and stage 3 gives it back if the
operation is denied or was dropped by a peer reset. Otherwise the entry holds
it (``answer_buffer``) until a peer answer that is clean or a miss (a miss
taken from a held write-back has ``miss`` set), or until the write done
event of the kept dirty answer. The home sends answer written in that cycle,
for an entry that still shows ``answer_buffer``. A peer die reset
(``sweep_start_i``) sets the domain's count to zero and clears every
``answer_buffer`` flag of the domain, so no answer written goes to the new
peer for an old snoop.

Holds
-----

``hold_i`` records a write-back or evict held at the home: a local write-back
from the cycle the port stages it, a peer write-back or evict from its arrival,
and an orphaned write-back. Slots 0 to 127 are the peer tracker numbers, 128
to 143 the four local write lines of each domain and 144 to 215 the 18
orphan buffers of each domain. Each slot belongs to one domain at a time, so holds do not
interfere either. A hold placed in cycle n is seen by starts from cycle n+1,
and a release in cycle n frees the line from cycle n+1. A write-back staged in
the same cycle as a start therefore counts as staged after it, and the
transaction's snoop miss must take it.

Filter RAM
----------

An entry is a 12-bit tag and a 2-bit state (``I`` is 0), 14 bits. A way is
owned by the domain that ``SF_WAYS`` names for it
(``tables_i.sf_way_owner[w]``), and each way is its own bank. A lookup sees
every way the domain owns, but a new line (a free way or a victim) goes only
into an owned way whose drain bit is clear. A domain whose owned ways all
drain cannot take a peer read that misses, which is cancelled like one of a
domain without ways. A domain reads and writes only the banks it owns, so
domains never share a RAM port.

Stage 3 of one operation falls in the same cycle as stage 0 of another, so a
bank must read and write in one cycle, and the banks are ``lc_ram_1r1w``. A
read and a write of one address in one cycle return the old word. Read data
is used only in the cycle after the read.

Packed words
~~~~~~~~~~~~

A bank word holds the entries of four neighbouring sets of its way, so a
bank is 256 words of 56 bits and fills most of a 64-bit register file. Set
``s`` is in word ``s[9:2]`` at slot ``s[1:0]``, and slot ``k`` takes bits
``14k+13`` to ``14k``, the state in the top two. Because a word belongs to
one way, it holds entries of one domain only, and a write of one domain
never carries another domain's entries.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Banks
     - 16, one per way, ``lc_ram_1r1w`` of 256 x 56 bits
   * - Macro picked by the wrapper
     - ``fakeregfile_128x64``, 2 rows x 1 column per bank
   * - Candidates per bank (0.01 um2)
     - 32x46: 16 tiles, 335,456. 64x64: 4 tiles, 158,208. 128x64: 2 tiles,
       92,948
   * - Total
     - 32 macros, 14,872 um2 with halos (128 macros and 59,487 um2 with one
       set per word)

The wrapper has no write mask, so a filter write rewrites the whole word,
and the three entries it does not change must be current. Every writer reads
the word in its stage 0: operations read the domain's ways, the
initialization sweep reads every way, a clearing sweep reads the domain's
ways and a drain walk its draining ways. The word then travels with the
operation, and in every cycle the filter write of that cycle is merged into
the words of stages 1 and 2 when it falls in the same word and way. In stage
3 the operation's own entry replaces its slot, and the word is written back
in the ways of the write mask. Writes merge one entry each (set, way mask and
value), so a merge never needs the written word itself.

The merges cover every write made between a word's read and its write-back.
For an operation B started d cycles after an operation A, A's write lands
as follows.

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - d
     - Cycle of A's write
     - How B takes it
   * - 1
     - B's stage 2
     - Merged into B's stage 2 word. B's decision does not see it (see
       `Forwarding`_)
   * - 2
     - B's stage 1
     - Merged into B's stage 1 word, before the view and the decision
   * - 3
     - B's stage 0
     - The read returns the old word, and the write registered in the
       previous cycle is merged in stage 1
   * - 4 or more
     - Before B's read
     - In the RAM word

A denied operation, a cancelled one and a write dropped at a sweep start
write nothing, not even their unchanged neighbours, and they are not merged
into the words behind them. Only the write enable of stage 3 decides both.

For example, a peer read of line X in set ``0x2a0`` of domain 1 allocates
way 5 in turn cycle 0, and a peer write-back of line Z, which the filter
holds in way 5 of set ``0x2a1``, follows in turn cycle 1. Both sets are in
word ``0xa8`` of way 5. The write-back reads the word one cycle after the
read does, before X is written. X's write comes in the write-back's stage 2
and is merged into its word, so the write-back's own write one cycle later
keeps X. Without the merge it would write slot 0 back as empty, and the home
would stop snooping a peer that holds X.

The carried words cost 1,792 flops (two stages of 16 words of 56 bits). An
assertion compares the three other entries of every word written with a
shadow of the filter, for every entry written before, and another checks
that a word is written back only in ways its operation read.

Sweeps
------

After reset the unit clears every word of every bank, one set per turn cycle 3
with ``time_i.run`` high, through the pipeline like any write. That takes
4,096 cycles, less than the 8,192-cycle tag sweep of ``lc_label``, and no
operation starts before ``init_done_o``. The ports already hold their ready
signals low for the longer tag sweep, which covers this one, but the
integration should still include ``init_done_o`` in that condition. The table
and the holds are flops and are cleared by the reset itself.

``sweep_start_i[d]`` starts the clearing sweep of domain d after a peer die
reset. A start before ``init_done_o`` is ignored, because the initialization
sweep clears everything anyway, and a start during a sweep restarts it from
set 0. In that cycle every filter write of domain d still in stages 1 to 3 is
dropped. From then on, in each turn cycle 3 of d's home turns, one set of d's
ways is written ``I``, from set 0 upward. With the default tables this takes
1,024 turns of the domain, from 8,192 cycles for domain 1 to 40,960 for domain
3. While it runs, peer operations of d are refused, and local operations see
every set that the sweep has not yet written as all ``I``, so a local read
does not snoop a peer that has lost its copies. ``sweep_busy_o[d]`` falls
after the last set is written.

Drain walk
----------

Ways change owner in two switches (``SF_WAYS``, ``SF_DRAIN`` and
``SF_DRAINED`` in the interface specification). While a domain owns ways with
the drain bit set, ``lc_sf_drain`` walks the 1,024 sets for it, one set in
the turn cycle 3 of each of the domain's home turns that no sweep takes. A
walk operation goes down the pipeline like any other:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Action
   * - 0
     - Read the set from the domain's draining ways, when ``drain_room_i`` of the domain is set
   * - 1
     - With the usual forwarding, find the first draining way that holds a
       line. Unless that line is busy (an entry, a hold, or the line started
       in stage 0 in this cycle) or the table has no free entry, take the
       highest free entry as a back-invalidation entry, exactly as for a
       victim. Move the walk to the next set when no line was found, or when
       the line taken was the only one
   * - 2
     - Waits
   * - 3
     - Write ``I`` into the way, and give ``act_o`` with ``op`` set to
       ``LC_SF_OP_DRAIN``, ``line`` the set number and the back-invalidation
       in the victim fields (always a snoop-invalidate). No action leaves when
       stage 1 took no line

The home needs nothing new for it: it sends the victim's snoop under the
victim's entry and handles the answer as for any victim. A walk operation in
stage 1 counts as a peer read in stage 1 for the entry reservation of stage
0, so a start in the same cycle leaves it an entry.

The walk starts at set 0 whenever the set of the domain's draining ways
changes, and the walk operation of that cycle is not issued. A way reads
drained (``drained_o``) from the cycle after stage 3 of the operation that
left set 1,023, and until its drain bit falls. A way that drains for one
domain only ever loses lines during the walk, because it takes no new line,
so a set left behind stays empty. A domain's walk waits while its clearing
sweep runs.

For example, domain 1 owns ways 3 to 8 and has ten turns a frame. With ways 3
and 4 draining and six lines in them, spread two to a set, the walk needs
1,024 + 6 - 3 = 1,027 turns when no line is busy, about 8,220 cycles.

Modules and timing
------------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``lc_sf``
     - Stage registers, victim and cancel, the stage 1 result
   * - ``lc_sf_start``
     - Stage 0 checks, refusals, entry reservation and the operation for
       stage 1
   * - ``lc_sf_act``
     - Stage 3 label result, filter write enable, actions and table flags
   * - ``lc_sf_table``
     - Home transaction tables, line searches, events, answer buffers
   * - ``lc_sf_hold``
     - Held write-backs and evicts and their line searches
   * - ``lc_sf_filter``
     - Filter banks, packed words and their merges, forwarding, hit, free
       and victim way
   * - ``lc_sf_decide``
     - Decision per operation, combinational
   * - ``lc_sf_sweep``
     - Initialization and clearing sweeps
   * - ``lc_sf_drain``
     - Drain walks, one per domain, and the drained ways
   * - ``lc_trk_pick``
     - Lowest or highest set bit of a vector, as a tree. It is shared with
       ``lc_trk``, ``lc_label`` and ``lc_home``

Every stage carries the same operation struct (``lc_sf_operation_t``): the
valid, sweep, init, drain and kill bits, domain, operation, source, line,
HTN, ID and recovery. The stage 1 struct adds the owned, allocating and
walked ways, and the struct of stages 2 and 3 the decision and the filter
write.

.. list-table:: Contracts of the units inside ``lc_sf``
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Contract
   * - ``lc_sf_start``
     - Combinational. Gives ``start_o`` for ``req_i`` from the table lookup
       of the same cycle (entry hit, hold hit, free entries counted up to 3,
       lowest free HTN) and the operation in stage 1. ``alloc_o`` takes an
       entry, ``read_o`` reads the filter, and ``operation_o.valid`` is high
       exactly when ``start_o.started`` is
   * - ``lc_sf_act``
     - Combinational on the stage 3 registers and ``label_i``. ``write_o``
       is low for a denied operation, a killed one and one whose domain's
       sweep starts in this cycle. ``act_valid_o`` is high for every
       operation other than sweeps and for a walk with a line. ``finish_o``
       and ``finish_info_o`` give the table flags of stage 3
   * - ``lc_sf_hold``
     - One slot per hold, placed and released from the next cycle. A search
       is high when a valid slot holds the line for the domain, and a query
       gives the lowest such slot
   * - ``lc_sf_filter``
     - Reads a word per way in stage 0 and writes the word back in stage 3
       with one entry changed, as in `Packed words`_. The stage 1 view holds
       every filter write up to and including the current cycle, but not the
       write of the operation now in stage 2

``lc_sf_pkg`` holds the port structs and must be compiled before the modules.

The RAM address in stage 0 comes from ``req_i`` or from the sweep and walk
counters, and only the read enable waits for the line search. Stage 1 holds
the longest paths. They start at the RAM outputs and at the write enable of
stage 3, which carries ``label_i``, and end in the cancel and the writes of
the table entries. We keep them short as follows.

* The victim way is found in stage 0 from the domain's victim pointer and
  allocating ways, and registered as an index and a one-hot mask. Only a peer
  read takes a victim, and the next peer read of the same domain starts a
  turn later, after stage 1 has moved the pointer, so the early way is the
  one stage 1 would find.
* The view takes the set's entry out of each RAM word and then overlays the
  two forwarded writes, each selected by a per-way match of set and mask.
  The victim tag is picked from the RAM words by the victim mask, and the
  forwarding is applied after the pick, so the stage 3 write enable only
  meets the last multiplexer.
* Stage 3 registers the part of its write enable that stage 2 already knows
  (``write_ready``), so only the label result and a sweep start of the same
  cycle are left.
* A new way is needed when a peer read neither hits nor finds a free way.
  ``lc_sf`` takes that from the filter's hit and free bits, not from the
  decision.
* The victim search compares the victim line with every entry and hold, and
  the table writes its entries from masks: the highest free entry of the
  domain for a new back-invalidation, and the line's own entry for one that
  goes behind its peer read. Only the HTN for the stage 2 register is
  encoded, as an OR, because a line has one entry at most.
* A drain walk looks up the first draining way that holds a line, without
  the page compare of a region walk, which allocates nothing.
* The answer buffer taken by the stage 1 decision is added after the
  buffers given back in the same cycle.

The decision is registered at the end of stage 1, so stage 3 only combines
the registered decision with ``label_i``. ``doc/synthesis.rst`` gives the
timing of the unit alone.

Assertions
----------

The unit asserts at most one entry per line in each domain's table, at most
one way per line in a set, the stage 0 victim way equal to the one the
pointer gives in stage 1, the victim tag equal to the view of its way, the
entry masks of the victim equal to its HTN, the registered write enable equal
to the one of stage 3, forwarded data equal to the shadow filter in every
way the stage 1 decision may use, the other entries of every word written
equal to the shadow filter, words written only in ways read by their
operation, writes only to banks of the operation's
domain, no filter write in a denied operation, a cancel only with a busy
victim (or a domain without ways), a started operation only in its turn
cycle, sweep writes in set order, events only for valid entries with
something outstanding, answer buffers within the count, no new line in a
draining way, drain walk lines only in the domain's draining ways, and walk
results for the set the walk is on.

Departures from the Coherence document
--------------------------------------

The points below differ from the Coherence document or settle what it
leaves open. Each is explained in its section above.

* The filter write, the snoops and the write-back's memory write are in
  stage 3, one stage later, because they wait for the label result.
* Stage 1 does not forward the write of the operation in stage 2, whose
  label result is still unknown.
* A denied peer read's victim probe goes out under the victim's entry.
* Peer evicts and recalls have no label check.
* While a domain's clearing sweep runs, its peer operations are refused and
  its local operations see the sets not yet cleared as empty.
* A victim is cancelled only when busy, because a peer read starts only
  with a spare entry for its victim.
* A victim whose own peer read is still open is back-invalidated behind
  that read, in its entry, instead of cancelling the new read.

Not covered
-----------

A direct write of ``SF_WAYS`` moves a way with its lines, which then belong
to the new owner. Only the two-step handover empties a way first. A domain
that owns no way, or only draining ways, cannot take peer reads that miss
(they are cancelled until it owns one).

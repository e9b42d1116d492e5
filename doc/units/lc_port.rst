lc_port cluster ingress
=======================

``lc_port`` is where the cluster meets the bridge. It accepts AR, AW and
coherent requests under per-domain flags, classifies every AXI burst against
the window, the partition table and the region table, splits it into line
requests and hands those to ``lc_trk`` on the rotation channel. On the way
back it formats read lines into R beats and drives B and coherent answers in
the response turns of their domain. It also snoops the cluster for the local
home and for the peer's home. Each domain has its own read queue, its own
write staging area, its own coherent queues and its own snoop queues, so
nothing one domain does changes the flags, the offers or the response cycles
of another.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``lc_port``
     - Domain lookup, flags, the rotation offer and its round-robin between reads and writes, fault reports
   * - ``lc_port_classify``
     - Three-stage classification pipeline, one for AR and one for AW
   * - ``lc_port_rdq``
     - Read burst queue and line splitter of one domain
   * - ``lc_port_wstage``
     - AW order queue, W beat walk, line merge and the staging RAM of every domain
   * - ``lc_port_rsp``
     - R and B output registers, the queues behind them, room for lc_trk and stall reports
   * - ``lc_port_coh``
     - Coherent request classification, the port's own answers, local write-backs, the queue to ``lc_trk``, the coherent response register and stall reports
   * - ``lc_port_snp``
     - Snoop queues of the local home and the link, snoop entries, answers to ``lc_home`` and link answers to ``lc_trk``
   * - ``lc_port_stage``
     - Valid and data register loaded on a valid input, the request and match stages of both classifiers
   * - ``lc_port_stall``
     - One ``PORT`` fault per run of stall cycles, for the coherent response and the snoop to the cluster
   * - ``lc_port_pkg``
     - Internal records, the burst walking functions and the region compare that both classifiers use

Accepting requests
------------------

The domain of a request is read from the partition table entry of its
partition ID (``AxUSER`` or ``coh_req_i.pid``), or is ``pid[1:0]`` when that
entry is invalid. ``AxREADY`` and ``coh_req_ready_o`` are the flag of that
domain, so the only combinational path from a request to its ready is a 16-way
table lookup and a 4-way select. Every flag is low until ``init_done_i``.

.. list-table:: Flags of domain d
   :header-rows: 1

   * - Flag
     - High when
   * - ``s_axi_ar_can_accept_o[d]``
     - Fewer than 4 of d's AR bursts are owned, counted from acceptance until lc_trk takes the burst's last line request
   * - ``s_axi_aw_can_accept_o[d]``
     - No staging line of d is reserved, which means d has no write burst in progress
   * - ``coh_req_can_accept_o[d]``
     - Fewer than 4 of d's coherent requests wait at the port, no write-back of d waits at the port, and one of d's 4 local write-back slots is free

Because an AW is only accepted into an empty staging area, a domain holds at
most one write burst at a time. Its AW flag falls in the cycle after
acceptance and rises in the cycle after its last line request is taken.

Classification
--------------

Every accepted AR or AW enters a classification pipeline with a fixed latency
of two cycles after acceptance, so bursts never wait for each other there.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - T
     - AR or AW accepted and registered
   * - T + 1
     - Window check, 32 page comparators (base and limit of 16 entries), per-entry class, domain set and home die, and the first four beat addresses of the burst
   * - T + 2
     - Lowest-numbered match by a prefix OR, response, remote bit and the first line request. Reads enter the domain's read queue, writes set the domain's write context

The window check compares address bits 47:28 with ``WINDOW_BASE``, because
the window is 256 MiB aligned, and the page is bits 27:12. The first matching
rule of the classification table in the interface specification gives
``err``. ``remote`` is set when the region's home die differs from
``die_id_i`` and is always 0 on a failed burst. A region of the reserved class
(3) is treated like a coherent region and gives SLVERR.

A burst in a semaphore region is served only when ``AxLEN`` is 0 and its lane
(address bits 5:4) is 0 for a read or 0 or 1 for a write, which the AW
pipeline knows from its ``IsWrite`` parameter. Such a burst is one line
request with ``sem`` set, and its ``remote`` bit compares address bit 11
(semaphore number bit 5) with ``die_id_i`` instead of the region's home die.
Every other burst there gets SLVERR and a ``REGION`` fault like any other
classification error.

Splitting bursts
----------------

Beat addresses are walked inside the 4 KiB page of the first address, so only
address bits 11:0 change. A line request takes consecutive beats while they
stay in one 64-byte line, up to four. Each line request carries the line
offset, ``beats``, the lane (address bits 5:4) of each of its beats and
``burst_last``. Unused lanes are zero.

A read burst's first line request is computed in the classification pipeline
and can be offered in cycle T + 3. Every later line is planned in two
registered stages from the address and remaining beat count left by the
previous line: the four following beat addresses first, then the beat count,
lanes and the next starting point. The plan is ready three cycles after a
take, and a domain is offered a transfer only every fourth cycle.

For example, a 16-byte INCR burst of 8 beats at offset 0x20 gives three line
requests of 2, 4 and 2 beats with lanes (2, 3), (0, 1, 2, 3) and (0, 1). A
4-byte FIXED burst of 16 beats gives four line requests of 4 beats, all in the
same lane.

Write staging
-------------

An accepted AW enters the AW order queue at once, so ``s_axi_wready_o`` is
high from the next cycle for as long as any accepted AW owes beats, and low
otherwise. The queue holds at most one AW per domain. The W beat walk follows
the queue head and decides for every beat whether it closes its line request
(fourth beat, last beat of the burst, or next beat in another line). The next
beat address is kept in a register, so this decision is a 6-bit compare.

A beat is registered in the cycle it is taken and merged in the next cycle
into a line accumulator (bytes selected by ``WSTRB`` in the beat's lane, a
later beat overwriting an earlier one). The beat that closes a line request
writes the merged line, its byte mask and its beat plan into the next entry of
its domain's staging RAM. Bytes outside the mask are zero. The entry is read
back in the following cycle and offered from the cycle after that, so a line
can leave three cycles after its last beat. ``WLAST`` is not used, because the
AW length decides where the burst ends (an assertion checks that the two
agree).

.. list-table:: Staging RAM, one ``lc_ram_1r1w`` per domain
   :header-rows: 1

   * - Field
     - Bits
   * - Line data
     - 512
   * - Byte mask
     - 64
   * - Line within the page
     - 6
   * - Beats and lanes
     - 3 and 8
   * - Last line of the burst
     - 1

The RAM has ``Cfg.staging_lines + 1`` entries (65). A 256-beat INCR burst of
8-byte beats that starts at offset 0x38 of a line puts one beat in the first
line request and the remaining 255 beats in 64 more, which is 65 line requests
in one burst. The spare entry lets such a burst be staged whole. Because an AW
is accepted only when nothing is reserved, the flag a cluster sees is the same
as with 64 entries.

Line requests
-------------

In a cycle with ``time_i.run`` high and ``time_i.turn_cycle`` equal to d,
domain d offers its next read line or its next staged write line. When both
are ready they alternate, using one pointer per domain. A line not taken is
offered again in the domain's next rotation cycle, and the choice may differ
then. Read line requests carry a zero mask and zero data.

Faults
------

A failed burst raises ``fault_valid_o`` once, in the cycle after lc_trk takes
its first line request, with kind ``DECODE`` for DECERR and ``REGION`` for
SLVERR, the domain, the partition ID and the first line offset (address bits
27:6 for an address outside the window). Reporting at the take rather than at
acceptance bounds the rate at one per cycle, because the rotation channel
moves at most one line per cycle, so no fault queue is needed.

Responses
---------

lc_trk presents a read line or a write completion in turn cycle 3 before a
response turn of its domain. We load the line's first R beat, or the B, into
the output register in that cycle, so it is on the port in the turn's first
cycle. The remaining beats follow one per cycle, each carrying the 16 bytes of
the line in its lane. ``RLAST`` is set on the last beat of a line whose
``burst_last`` is set. Once started, the beats of a line continue one per cycle
even through a calendar hold.

Behind the R register there is a queue of two read lines, and behind the B
register room for one write completion. A line stays in the R queue until its
last beat has been loaded into the register, so the queue also holds the line
being sent. lc_trk selects a response in turn cycle 2 only when we report room
for it on ``rd_rsp_room_o`` or ``wr_rsp_room_o``. We report room while nothing
in the queue is waiting to start, which for R means an empty queue or one that
holds only a line already being sent. Nothing enters the queues between the
selection and the presentation, so a presented response always finds its
entry. The room flags come from the fill state in flops, and they are the same
for every domain because the channel they guard is shared.

With the ready inputs high, a line presented in turn cycle 3 finds the R queue
empty, because the previous line loaded its last beat in turn cycle 2 at the
latest, and a B finds its register free. Both room flags are then high in every
turn cycle 2 and the timing is exactly the calendar. When the cluster holds
``RREADY`` low, the held beat stays in the register, the rest of its line and
the line presented next wait in the queue, and the room flag falls. From then
on lc_trk keeps every further read of every domain in its tracker and offers it
again in later response turns of its domain. B works the same way.

A queued line or completion starts only in turn cycle 3, so its first beat or
its B is on the port in the first cycle of the next turn, which may belong to
another domain. Later beats of a started line follow as soon as the register
frees. Because a new line never starts in the middle of a turn and no room is
reported while a line waits to start, the channel is back on the calendar one
line after the stall ends. For example, with the default tables domain 0 owns
turn 13, domain 2 turn 14 and domain 1 turns 15 and 16. If the cluster holds
``RREADY`` low for one cycle at the second beat of a four-beat line of domain
0 in turn 13, the line's last beat leaves in the first cycle of turn 14 and the
channel is idle for the rest of that turn. Domain 2's line, already presented
for turn 14, waits and leaves in turn 15. The room flag is low when lc_trk
selects for turn 15, so a read of domain 1 for turn 15 stays in its tracker,
and the line selected for turn 16 leaves on the calendar.

Coherent requests
-----------------

A coherent request is classified like an AXI burst, in two registered stages
shared by all domains: the region compare in the cycle after acceptance, the
lowest-numbered match in the next. The compare is the function
``region_match`` of ``lc_port_pkg``, the same one the AXI classifiers use.
The first matching row of the interface's classification table gives the
error, and a reserved ``op`` (5 to 7) gives SLVERR before anything else. In that second cycle the request goes to one of
two queues of its domain, each of 4 entries:

* The answer queue holds what the port answers itself: classification errors,
  evicts of lines homed here and write-backs of lines homed here.
* The tracker queue holds everything else. Its head is offered to ``lc_trk``
  on the coherent request channel in the domain's rotation cycle and taken on
  the line request's ready, because both need a free tracker. When the domain
  also has a line request to offer, the two alternate.

``coh_req_can_accept_o[d]`` counts a request from acceptance until it is
answered here or taken by ``lc_trk``, so the two queues never hold more than
4 together. A write-back's line is kept in one register per domain from
acceptance until it is handed to ``lc_home`` or taken by ``lc_trk``, and the
flag stays low meanwhile. A domain therefore holds one write-back at the port
at a time, which keeps 2,048 bits of flops instead of a RAM.

A write-back of a line homed here is handed to ``lc_home`` on the local
write-back channel in the first rotation cycle of its domain after
classification, naming the lowest free slot of the domain. The slot stays
taken until ``lc_home`` frees it, and the flag is low while all 4 slots of the
domain are taken. The slot is never waited for after acceptance, because the
flag already required a free one.

The port's answers leave oldest first, at most one per response turn of the
domain, in the turn's first cycle. The decision is taken in the cycle before
the turn, for the head of the domain's answer queue. An error or an evict
qualifies once it was accepted four cycles before the turn, and a write-back
eight cycles before and only after its hand-over, which the rotation
guarantees by then while the calendar runs.

A turn without a port answer is offered to ``lc_trk``: ``coh_line_rsp_ready_o[d]``
is high in turn cycle 3 before a response turn of d when the response
register is free (or being emptied) and the answer queue issues nothing in
that turn. A response taken from ``lc_trk`` is loaded into the same register
and goes out in the turn's first cycle. When the cluster takes it, the port
pulses ``coh_line_delivered_o``, which ``lc_trk`` turns into the delivery
pulse to ``lc_home``. A held response keeps the register, so later answers of
every domain wait in their queues and ``lc_trk`` keeps its responses, as for
R and B.

For example, with the default tables domain 0 owns response turns 3, 8, 13
and 18. An evict of a line homed here accepted in frame cycle 9 is classified
in cycle 11, qualifies for turn 8 (cycle 32) and leaves then, and a read-shared
accepted in the same cycle goes to ``lc_trk`` in frame cycle 12 at the
earliest.

Snoops
------

``lc_port_snp`` keeps two snoop queues per domain: 8 entries for ``lc_home``
(``LocalSnoopLimit``) and 32 for the link (``PeerSnoopLimit``). In each cycle
with ``time_i.run`` high, the domain whose rotation cycle it is may offer one
item. A home snoop is always ready. A link snoop is ready once the cluster has
taken every grant of the domain from the peer that reached ``lc_trk`` before
the snoop. ``lc_trk`` gives each link snoop the count of such grants and
counts the grants taken, both modulo 256, and the snoop waits while the first
count is ahead. When both queues have a ready item they alternate.

An item is issued in the cycle the cluster takes it, which is the cycle it is
offered while ``coh_snp_ready_i`` is high. A snoop that is not taken is copied
into a hold register (``held_q`` with the snoop, its domain and which queue it
came from) and driven from there until ready returns, so a table switch in
between cannot change its address. The queue heads stay put meanwhile. While
a snoop is held no other item is offered, a probe included, so at most one
entry opens per cycle and the answer pipeline below is unchanged. Everything
after the issue counts from the take, which is why a stall moves the answer
without changing it. A domain can then issue twice within four cycles (a held
snoop taken just before the domain's next rotation cycle), but never more
than 11 times in any 40 cycles, so the 16 entries and the answer queue of 4
still suffice.

An issued item takes the domain's next 6-bit serial number, which is also bits
5:0 of the snoop ``id`` (bits 7:6 are the domain), and the entry of its
domain's table named by the serial's low 4 bits. A probe takes a serial and an
entry but is not driven on ``coh_snp_o``. The cluster's answer is matched by
``id`` while the entry is open, from the cycle after issue to the end of the
snoop bound (issue + 32), and the entry closes then. An answer that matches
nothing is ignored and flagged by an assertion, and a missing one reads as a
miss. Dirty lines are written into one of two RAMs of 64 lines (domain and
entry), one for home snoops and one for link snoops, so the two answer paths
never need the same read port.

The answer to ``lc_home`` leaves exactly ``SnoopAnswerDelay`` (40) cycles after
issue. Its line is read in the cycle before from the home RAM, and the entry
is freed.

A link answer is built three cycles after the bound, when any request the
cluster issued up to the bound has been classified. It waits in a queue of 4
per domain with the count of the domain's write-backs and evicts to the peer
classified so far, and leaves on the coherent request channel in the domain's
next rotation cycle, ahead of any coherent or line request, because a request
may be waiting for a tracker while the peer's home waits for the answer. Its
line is read from the link RAM in the cycle before, and the entry is freed
when ``lc_trk`` takes the answer. ``lc_trk`` holds the answer back until it has
sent that many write-backs and evicts of the domain, so a write-back that the
cluster issued before a miss answer reaches the home first.

For example, a link snoop of domain 1 issued in frame cycle 5 closes in cycle
37 and is built into the answer queue in cycle 40. Its line could not be read
in cycle 40 for turn cycle 1 of cycle 41, so it leaves for ``lc_trk`` in cycle
45.

Stall reports
-------------

Every run of stall cycles (valid high and ready low) on R, B or the coherent
answers raises one of ``stall_fault_valid_o[2:0]`` (0 R, 1 B, 2 coherent) in
the cycle after the run's first cycle, and a run on the snoop channel raises
``snoop_fault_valid_o`` the same way, with the snoop's domain, partition ID 0
and the snoop's line. The report has kind ``PORT`` and the
domain, partition ID and line of the request whose response was held in that
first cycle. lc_trk carries the partition ID and line of every read line and
write completion in ``lc_line_rsp_t``, the coherent answer queue keeps them
for each request (address bits 27:6), and ``lc_trk`` carries them in
``lc_coh_line_rsp_t``. We keep a copy of these fields next to each
output register, loaded with it, so the report needs no lookup. ``lc_bridge``
wires the three response reports to fault sources 2 to 4 of ``lc_cfg``, after
the failed-burst report of source 0 and ``lc_label``, and the snoop report to
source 8.

Response checks
---------------

The assertions of ``lc_port_rsp`` check that lc_trk presents a line or a B
only into room we reported, so nothing is dropped, and that a held beat or B
does not change until it is taken. A simulation-only copy of the presentation
order, kept apart from the queue pointers, checks that every line starts and
every B leaves in the order it was presented, with the same contents. Once
``RREADY`` (or ``BREADY``) has been high for 20 running cycles, every response
presented must go onto the port at once, which checks that a stall ends and
that the channel returns to the calendar. ``lc_port_coh`` checks that no
answer is issued over a held one. The turn checks of both modules stop after
the first stall.

``lc_port_coh`` also checks that ``lc_home`` frees only slots in use, that a
hand-over always finds a free slot and that ``lc_trk`` presents a coherent
response only in the cycle before a response turn of its domain.
``lc_port_snp`` checks that the home and link queues never overflow, that an
entry is never reused while busy, that every snoop is answered once within
the bound, that a snoop is first offered only in its domain's rotation cycle
and stays unchanged until taken, that every entry opens for exactly one taken
snoop or probe, and that link answers never pile up (which only a calendar
hold with link answers in flight could cause).

Timing
------

Every output is driven from a register except the ready outputs (partition
lookup and flag select) and the line request, whose write data comes from the
staging RAM read of the previous cycle through a 4-way domain select. The
room flags to lc_trk are a few gates on the queue state flops. The
deepest logic is the beat walk of a line (12-bit adders followed by line
compares), which is split over two register stages both in the classification
pipeline and in the read splitter. The region lookup likewise compares in one
stage and picks in the next.

Decisions
---------

These points are not fixed by the interface specification.

* A write staging area has 65 entries, for the 65-line burst described above.
* The read queue holds 4 bursts per domain, and the two coherent queues hold 4 requests per domain together.
* A domain holds one coherent write-back at the port at a time.
* Coherent classification errors write no fault log entry.
* A snoop answer that matches no open entry is ignored, and a snoop with no answer at the bound counts as a miss.
* A probe waits behind a held snoop, although it needs no channel, so that two entries never open in one cycle.
* A snoop stall is logged with partition ID 0, because a snoop carries none.
* Home and link snoops of a domain alternate when both are ready.
* A fault is reported when the failed burst's first line leaves for lc_trk.
* Region class 3 gives SLVERR.
* A semaphore burst of any other shape is a classification error, so a fault is logged once per burst like the other region errors.
* ``AxSIZE`` above 16 bytes is treated as 16 bytes and burst type 3 as INCR. Beat addresses wrap inside the first address's 4 KiB page, which only an illegal burst notices.
* In a build with fewer than four domains, a request whose domain is not built is never accepted.
* Bytes outside the mask of a write line request are zero, and read line requests carry zero mask and data.
* The R queue holds two lines, the line being sent and one more, and the B queue one completion. These are the least that keep the room flags high at the calendar's pace, because the line being sent still counts in turn cycle 2.
* A stall is reported once per run of stall cycles and channel, not once per late response.

Not built
---------

The answer buffers, orphaned write-backs and ``RECOVERED`` live in
``lc_trk`` (``lc_trk_keep``), and ``COH_RECOVERY`` is decoded by ``lc_cfg``.
One part is not built. A dirty answer that was sent and not yet
acknowledged by the link is not kept, because ``lc_trk`` does not see the
link acknowledgements, so a home die reset or a new session loses it.

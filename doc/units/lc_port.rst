lc_port cluster ingress
=======================

``lc_port`` is where the cluster meets the bridge. It accepts AR, AW and
coherent requests under per-domain flags, classifies every AXI burst against
the window, the partition table and the region table, splits it into line
requests and hands those to ``lc_trk`` on the rotation channel. On the way
back it formats read lines into R beats and drives B and coherent answers in
the response turns of their domain. Each domain has its own read queue, its
own write staging area and its own coherent queue, so nothing one domain does
changes the flags, the offers or the response cycles of another.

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
     - Coherent request queues, their SLVERR answers and stall reports
   * - ``lc_port_pkg``
     - Internal records and the burst walking functions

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
     - Fewer than 4 of d's coherent requests wait for their answer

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

Coherent requests are answered with SLVERR, state I, no data and the request's
tag, in the first cycle of a response turn of their domain. The decision is
taken in the cycle before the turn, and a request qualifies when it was
accepted at least four cycles before the turn's first cycle. Requests of one
domain are answered oldest first, one per turn, so a request that arrives
while an older one is waiting is answered in a later turn than the first
qualifying one. An answer is issued only when the response register is free
or its answer is being taken in that cycle. A held answer therefore delays
later answers of every domain to later turns of their own domain, and they
stay in their queues meanwhile. ``coh_snp_valid_o`` is always low.

Stall reports
-------------

Every run of stall cycles (valid high and ready low) on R, B or the coherent
answers raises one of ``stall_fault_valid_o[2:0]`` (0 R, 1 B, 2 coherent) in
the cycle after the run's first cycle. The report has kind ``PORT`` and the
domain, partition ID and line of the request whose response was held in that
first cycle. lc_trk carries the partition ID and line of every read line and
write completion in ``lc_line_rsp_t``, and the coherent queue keeps them for
each request (address bits 27:6). We keep a copy of these fields next to each
output register, loaded with it, so the report needs no lookup. ``lc_bridge``
wires the three reports to fault sources 2 to 4 of ``lc_cfg``, after the
failed-burst report of source 0 and ``lc_label``.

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
* The read queue holds 4 bursts per domain and the coherent queue 4 requests per domain.
* A fault is reported when the failed burst's first line leaves for lc_trk.
* Region class 3 gives SLVERR.
* A semaphore burst of any other shape is a classification error, so a fault is logged once per burst like the other region errors.
* ``AxSIZE`` above 16 bytes is treated as 16 bytes and burst type 3 as INCR. Beat addresses wrap inside the first address's 4 KiB page, which only an illegal burst notices.
* In a build with fewer than four domains, a request whose domain is not built is never accepted.
* Bytes outside the mask of a write line request are zero, and read line requests carry zero mask and data.
* The R queue holds two lines, the line being sent and one more, and the B queue one completion. These are the least that keep the room flags high at the calendar's pace, because the line being sent still counts in turn cycle 2.
* A stall is reported once per run of stall cycles and channel, not once per late response.

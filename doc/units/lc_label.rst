lc_label
========

``lc_label`` decides whether an access may read or write its page. The home
sends one check per cycle for the reads and writes of requesters, and
``lc_label`` answers it exactly ``LabelLatency`` (3) cycles later. The home's
own writes of dirty snoop answers and orphaned write-backs carry no partition
and send no check, so every denial names a requester. The page tag store, the
label table and the partition table are looked up in a fixed three-stage
pipeline that never stalls, so a check costs the same time whatever its
outcome and whatever else is in flight. ``lc_cfg`` reaches the tag store and
the label table through a configuration port that opens only in the last
cycle of a turn, when the home starts no check.

The unit is two modules. ``lc_label`` holds the check pipeline, the tag store
and its port, the initialization sweep and the configuration port.
``lc_label_table`` holds the four label RAMs, picks the user of their ports in
every cycle, and runs the bank switch and the shadow copy. It returns the
active page and requester entries and the shadow entry one cycle after their
read, and ``lc_label`` registers them from there.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Wrapper
   * - Page tag store
     - 8,192 words of 64 bits, eight 8-bit tags per word, in four banks of 2,048 words
     - ``lc_ram_1rw`` per bank
   * - Label table, two banks, each with a page side and a requester side
     - 4 x 256 x 32 bits
     - ``lc_ram_1rw`` per bank and side

One bank holds the active label table and the other the shadow. The page
side and the requester side of a bank always hold the same contents, because
a check reads two entries in one cycle. Page p lives in tag word
``p[15:3]``, byte ``p[2:0]``, where p is bits 21:6 of the line offset. The top
two bits of the word select the bank. A label has its confidentiality set in
bits 31:16 and its integrity set in bits 15:0.

Check pipeline
--------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - t-1
     - Check announced on ``check_ahead_i``, tag port registers loaded
   * - t
     - ``check_valid_i``. Tag word read. Partition entry of ``pid`` looked up
   * - t+1
     - Tag byte selected. Page label read from the page side, requester label
       read from the requester side
   * - t+2
     - Subset compare, registered
   * - t+3
     - ``result_valid_o`` and ``result_o.allow``. ``fault_valid_o`` when denied

A read is allowed when ``Cp & ~Cr`` and ``Ir & ~Ip`` are both zero, and a write
when ``Cr & ~Cp`` and ``Ip & ~Ir`` are both zero. A partition entry that is not
valid denies the check. Every check also returns ``result_o.write_allow``,
the write rule for the same page and requester, because a coherent read grants
ownership only to a requester that may write. A read check with ``ownership``
set (a coherent read-unique or clean-unique) is allowed only when both rules
pass, and when only the write rule fails its denial reports
``LC_FAULT_LABEL_WRITE``. The partition table is sampled in cycle t. A denial
reports ``LC_FAULT_LABEL_READ`` or ``LC_FAULT_LABEL_WRITE`` with the check's
domain, partition ID and line offset in cycle t+3.

Both rules are written once, as ``may_read`` and ``may_write`` of
``lc_label_pkg``, and ``lc_sem`` and ``lc_cfg_revoke`` call the same two
functions. The package must be compiled after ``lc_pkg`` and before any of
these modules.

The home starts checks in turn cycles 0 to 2 only, so the tag port is free in
turn cycle 3 and the label ports are free in turn cycle 0. The configuration
port uses exactly those two cycles. While the calendar is held no check
starts, so every held cycle is a reserved cycle too.

Tag store port
--------------

The tag store is 32 macros at full size, so its address, enable and write
enable must come straight from flops. Each bank has its own copy of these
registers (eight macros each), loaded at the end of cycle t-1 for the access
of cycle t. A bank's registers load only for an access to that bank, so the
copies stay distinct in synthesis. The user of cycle t is known in t-1:

* during the sweep, the next word of the sweep,
* when the next cycle is a reserved cycle (turn cycle 3, or held, which
  ``run_next_i`` tells) and an accepted ``TAG_WRITE`` or ``TAG_READ`` has
  finished its reads, that access,
* when the next cycle is a reserved cycle and neither of the above needs
  it, the new word of a page tag recall on ``apply_i`` (``apply_valid_i``
  high), reported written by ``apply_done_o`` in the cycle of the write,
* otherwise the check that ``lc_home`` announces on ``check_ahead_valid_i``
  and ``check_ahead_i``, the check it has prepared for the next cycle.

An announced check that does not start (the calendar is held, or the home
cannot start it) costs a tag read and nothing else. The write data is a
register loaded with the port, from the recall's word or from the
configuration write data register. Both are zero until the first request, so
the sweep writes zeros. The bank of the last read is registered and selects
the read data.

Configuration port
------------------

``cfg_req_ready_o`` is high in a reserved cycle (turn cycle 3, or
``time_i.run`` low), after the sweep, when no earlier request is still open. One request is
served at a time, but the response cycle of a ``CFG_CHECK``, ``LABEL_READ`` or
``TAG_WRITE`` also takes the next request. That lets ``lc_cfg`` send the
second trip of a label write or tag command in the cycle its check answers.
A ``LABEL_WRITE`` or ``SHADOW_WRITE`` still writes the label tables in the
cycle after its response, and a ``TAG_READ`` answers a cycle after its
reserved cycle, so none of them hands over.

.. list-table::
   :header-rows: 1

   * - Operation
     - Index
     - Response
   * - ``TAG_READ``
     - Tag word (12:0)
     - ``rdata`` is the 64-bit word
   * - ``TAG_WRITE``
     - Tag word (12:0)
     - ``rdata`` zero
   * - ``LABEL_READ``
     - Label entry (7:0)
     - ``rdata`` bits 31:0 hold the active entry, bits 63:32 the shadow entry
   * - ``LABEL_WRITE``
     - Label entry (7:0)
     - ``rdata`` as for ``LABEL_READ``, read before the write. Writes both banks
   * - ``SHADOW_WRITE``
     - Label entry (7:0)
     - ``rdata`` as for ``LABEL_READ``, read before the write. Writes the shadow bank only
   * - ``CFG_CHECK``
     - Partition ID (3:0)
     - ``allow`` set when the requester's label may write the label named by
       ``tables_i.cfg_label``

A label write reads the entry from both banks in its read cycle, like a
``LABEL_READ``, so its answer carries the active entry and the shadow entry
as they were before the write. ``lc_cfg`` uses them to keep its revoke check
up to date without a search of the table.

For ``CFG_CHECK`` the requester's label is the label entry of the partition,
or entry 0 when the partition entry is not valid. The write rule is applied
with the configuration label in the place of the page label. ``allow`` is zero
for every other operation.

A request accepted in cycle c (a reserved cycle) reads the label tables in
c+1. Its response is a single pulse in the first reserved cycle from c+3 on,
which is c+4 while the calendar runs and c+3 while it is held. The tag store is read or written in that reserved cycle,
because its address registers are loaded a cycle ahead, and the configuration
request itself comes from ``lc_cfg`` only in cycle c. A ``TAG_READ`` therefore
answers in c+5, with the word straight from the tag store. A label write, to
both sides of the bank or banks it writes, is performed in the cycle after
the response. Every check that
starts before the response therefore sees the old tag and the old labels, and
every check that starts after it sees the new ones. ``lc_cfg`` completes its
APB write in the response cycle, so this is also the APB completion.

A tag write may be repeated in the reserved cycles that follow its response
while the calendar is held. No check can tell the difference, because checks
start only while the calendar runs. Taking requests in the hold keeps the APB
transfers on die 1 inside their 16-cycle bound while it takes die 0's frame
at bring-up.

Shadow bank and switch
----------------------

``active_bank_q`` names the bank that the checks, ``CFG_CHECK`` and the
active half of ``LABEL_READ`` use. The other bank is the shadow. The port
operations act on the banks as follows.

.. list-table::
   :header-rows: 1

   * - Operation
     - Active bank
     - Shadow bank
   * - ``LABEL_WRITE`` (direct write)
     - Written
     - Written
   * - ``SHADOW_WRITE``
     - Unchanged
     - Written
   * - ``LABEL_READ``
     - Entry in ``rdata`` bits 31:0
     - Entry in ``rdata`` bits 63:32
   * - ``LABEL_WRITE`` and ``SHADOW_WRITE``, before their write
     - Entry in ``rdata`` bits 31:0
     - Entry in ``rdata`` bits 63:32

``lc_cfg`` pulses ``label_swap_i`` in frame cycle 79 of the frame before a
switch epoch (and at the frame end of a local switch). That flips
``active_bank_q``, so checks that start in frame cycle 0 of the epoch or
later read the new table. No check starts in frame cycle 79, which is a
reserved cycle, so no check straddles the flip. The read data mux follows the
bank of the read cycle, not the current one.

After the flip the new shadow still holds the old table. It differs from the
new active bank only in the entries that were written as shadow only since
the last switch, because a direct write changes both banks. ``stale_q`` marks
those entries (a ``SHADOW_WRITE`` sets the bit, a ``LABEL_WRITE`` clears it),
and after the flip we copy exactly them from the active bank into the new
shadow. A copy read takes the lowest stale entry of the lower half from the
page side and the lowest stale entry of the upper half from the requester
side, in a cycle where no check (stage 1) and no configuration access uses
the label ports and the previous cycle held no copy read. The pair is
registered and written into both sides of the shadow in the next two cycles.
``label_copy_busy_o`` is high from the flip until the last stale entry is
written, which is the cycle after the flip when nothing was stale.

Checks and configuration accesses always come first, so the copy adds no
cycle to either. A check stage 1 never falls in turn cycle 0, and while the
copy runs ``lc_cfg`` refuses every label write, so at most one configuration
request reaches the label ports in any two turns. At most 128 copy reads are
needed, so the copy gets enough of the first 256 turn cycles 0 and ends within
1,024 cycles of frame cycle 0 of the epoch. While it runs, the shadow half of
a ``LABEL_READ`` returns the active entry, which is what the shadow entry
becomes.

For example, when software changed labels 3 and 200 in the shadow and
nothing else, one copy read takes both (3 from the lower half, 200 from the
upper half), and the copy is over three cycles after it found the ports
free. When all 256 entries were written as shadow only, under checks in every
turn and an APB read of a ``LABEL`` register every two turns, the copy takes
the turn cycle 0 of every other turn and ends after 256 turns.

Initialization
--------------

After reset ``lc_label`` clears tag word i in cycle i (0 to 8,191) and label
entry i of all four label RAMs in cycle i (0 to 255). Bank 0 is active. The port registers of bank 0 are
reset to the write of word 0. ``init_done_o`` rises in cycle 8,192 and stays
high. Before that neither checks nor configuration requests are taken.
``lc_home``, ``lc_port`` and ``lc_cfg`` take ``init_done_o``.

Decisions
---------

The following points are not fixed by the interface specification and were
decided here.

* A configuration write takes effect at its response, not at acceptance. The
  tag and the label of a write change together for the checks, at a single
  point in time.
* Every cycle with ``time_i.run`` low is a reserved cycle, because no check
  starts in it.
* ``CFG_CHECK`` with an invalid partition entry uses label entry 0, as the
  register interface requires, while a memory check with an invalid entry is
  denied.
* Denials are reported even for checks whose result the home later discards
  (a remote request of a session that has since been reset).

Checks
------

The assertions at the end of the two modules cover checks only after the sweep and
never in the reserved cycle, a result exactly ``LabelLatency`` cycles after
every check and never without one, the tag port registers holding the access
of every check, sweep step and configuration tag access, one tag bank per
cycle, the RAM ports never claimed by two users in one cycle, a response only after its reads have completed, and a one-cycle
response pulse, the flip only between checks and with no copy running, the
copy never meeting a label write, and the copy ending within its bound.

lc_cfg configuration registers
==============================

``lc_cfg`` is the APB4 slave of the bridge. It holds every table that the
other units read through ``tables_o``, shows the link status and counters,
keeps the fault log and drives the interrupt. The label table and the page tag
store are not held here. They live in ``lc_label``, and ``lc_cfg`` reaches
them through the configuration port of ``lc_label``, which opens in the
last cycle of each turn (turn cycle 3) and in every cycle of a calendar hold. The register map itself is given in the
interface specification and is not repeated here. The software view of it is
``sw/lc_bridge_regs.h``.

The unit is split into modules that each own one job.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``lc_cfg``
     - APB transfer control, the label port, the tag recall start and the
       fault sources
   * - ``lc_cfg_regs``
     - The active and shadow tables, the plain registers, the partition label
       copies, the receive schedule, ``HOME_CTRL`` and ``COH_RECOVERY``
   * - ``lc_cfg_read``
     - The read view, decoded from the setup address, combinational
   * - ``lc_cfg_arm``
     - The arm checks and their reason, ``SWITCH_EPOCH``, the switch status,
       and the start, release and end of a region recall
   * - ``lc_cfg_revoke``
     - The revoke check of the shadow tables against the coherent regions of
       this home
   * - ``lc_cfg_log``
     - Fault log, ``FAULT_COUNT``, the link counters and ``IRQ_STATUS``
   * - ``lc_cfg_stage``
     - The staged hand-over of the tables at a switch
   * - ``lc_cfg_pkg``
     - Register offsets, interrupt bits and the table read and write functions

Register access
---------------

The slave handles one transfer at a time. It waits in its idle state until
``PSEL`` is high and ``init_done_i`` is set, so a transfer started during the
tag sweep simply waits in its access phase and starts in the first cycle after
the sweep. ``PREADY`` is never high before ``init_done_i``.

A read of an ordinary register is decoded from ``PADDR`` in the setup cycle
and answered in the access phase with no wait state. A read of ``LABEL[i]``
sends ``LABEL_READ`` to ``lc_label`` and completes in the cycle its answer
arrives. Reads are never checked.

Every write, to any address, first sends ``CFG_CHECK`` with the requester's
partition ID to ``lc_label``. The check request is registered in the setup
cycle and offered from the next cycle on, so no APB input reaches
``lc_label`` in the same cycle. When the answer denies the write, the transfer
completes with ``PSLVERR`` one cycle later, nothing changes and a ``CFG_WRITE`` fault is
reported to the fault log. When it allows the write, the transfer completes in
the next cycle, and an ordinary register is written at the end of that
completion cycle (``reg_write_q``), the same edge at which a label or partition
write lands. Anything that reads the register in the completion cycle still
sees the old value, and ``tables_o`` shows the new one from the next cycle. For
example, a try-acquire that reaches ``lc_sem`` one cycle before a
``SEM_LABEL`` write completes reads the label in the completion cycle and is
judged against the old label. The refusals (a locked direct write, a refused
arm, tag command or region recall, a blocked table write) are still decided
in the answer cycle, so ``PSLVERR`` and the fault report keep their timing.
Side effects follow the write, so the ``CTRL.retrain`` and ``COH_RECOVERY``
pulses come in the cycle after the completion cycle.
A ``LABEL[i]`` write, a ``PARTITION[p]`` write and a ``TAG_CMD`` of 1 or 2
need a second trip (``LABEL_WRITE``, ``LABEL_READ`` of the new label index,
``TAG_WRITE`` or ``TAG_READ``). Its request is offered in the same cycle as the
allowing answer, which ``lc_label`` takes at once, and the transfer completes
in the cycle of its answer. This request depends only on our own registers and
on the answer, which comes from a flop in ``lc_label``. A ``TAG_READ`` answer
is written into ``TAG_DATA_LO`` and ``TAG_DATA_HI``.

A ``TAG_CMD`` of 1 for a word that overlaps a coherent region homed here
(``tag_word_coherent_q``, registered from ``TAG_INDEX`` and the active
regions) sends a ``TAG_READ`` instead of the ``TAG_WRITE``. Its answer is the
old word, which goes with ``TAG_INDEX`` and ``TAG_DATA`` to ``lc_home_recall``
on ``recall_start_o`` and leaves ``TAG_DATA`` unchanged. The transfer then
takes as long as a ``TAG_CMD`` of 2. A ``TAG_CMD`` of 1 is refused with
``PSLVERR`` and a ``CFG_WRITE`` fault while ``recall_busy_i`` is high, and for a
coherent word also while a switch is armed or staging. ``RECALL_STATUS``
shows ``recall_busy_i`` and the recalled pages.

We wait for the answer pulse of every request, including the write requests,
so the figures below follow ``lc_label`` if its answer time changes.

Timing
------

Cycle 0 is the setup cycle (for a transfer started during the sweep, the first
cycle with ``init_done_i`` high). The figures assume ``lc_label`` as built,
which takes one configuration request at a time in turn cycle 3, answers it in
its next reserved cycle four cycles later (a ``TAG_READ`` one cycle after
that), and takes the follow-up of a check in the cycle of its answer. A
transfer length counts every cycle from the setup cycle to the completion
cycle, both included.

.. list-table::
   :header-rows: 1

   * - Transfer
     - ``PREADY`` high in cycle
     - Length in cycles
   * - Read of any register except ``LABEL``
     - 1
     - 2
   * - Read of ``LABEL[i]``
     - 5 to 8
     - 6 to 9
   * - Write that needs one trip, or any denied write
     - 6 to 9
     - 7 to 10
   * - Allowed write of ``LABEL[i]``, ``PARTITION[p]`` or ``TAG_CMD`` 1
     - 9 to 12
     - 10 to 13
   * - Allowed write of ``TAG_CMD`` 2
     - 10 to 13
     - 11 to 14

The spread within each row comes from the phase of the turn at cycle 0. The
check is taken in cycle 1 when cycle 0 is turn cycle 2, and in cycle 4 when
cycle 0 is turn cycle 3. For example a ``LABEL[i]`` write whose setup falls on
turn cycle 3 has its check taken in cycle 4, answered and followed up in cycle
8, and completes in cycle 12, 13 cycles in all. Every transfer therefore
completes within 16 cycles while the calendar runs.

During the hold of up to 79 cycles that die 1 takes once at bring-up to follow
die 0's frame (``time_i.run`` low), no check can start, so ``lc_label`` treats
every held cycle as a configuration cycle. A request is then taken at once and
answered three cycles later, and the tag port is set up a cycle ahead from
``run_next_i``, the calendar's next ``run``. A transfer that straddles the
start or the end of the hold only gets faster, so the 16-cycle bound holds
there too.

Tables
------

``tables_o`` is a flop copy of the table registers. Reset loads
``lc_default_tables()`` from ``lc_pkg``. The base registers hold only bits
47:28 of ``window_base`` and ``mem_base``, and bits 27:0 are always zero. The
calendar registers map bit for bit onto the packed owner arrays (owner of slot
s in bits 2s+1:2s of ``SCHEDULE``, owner of turn t in bits 2t+1:2t of
``{HOME_CAL_HI[7:0], HOME_CAL_LO}``). ``PARTITION[p]`` and the three region
registers fill the fields of ``tables_o.partition[p]`` and
``tables_o.region[r]``. Partition and region entries at or above
``Cfg.partition_entries`` and ``Cfg.region_entries``, and label entries at or
above ``Cfg.label_entries``, read zero and ignore writes.

Shadows and switches
--------------------

``shadow_q`` is a second ``lc_tables_t`` with the same reset value. The
functions ``table_read`` and ``table_write`` of ``lc_cfg_pkg``, which also
holds the register offsets, serve the table registers of both pages, so an address in the shadow page (0x1000 to 0x1FFF) reaches the shadow
through the same code as the active one. A direct write of a shadowed register
changes both copies, a shadow write only the shadow. While ``armed_q`` is set,
a switch is staging or ``lc_label`` is still copying its label table into the
new shadow (``label_busy_i``), a write of ``SWITCH_EPOCH`` or of any shadowed
register is answered with ``PSLVERR`` and changes nothing, and
``SWITCH_STATUS.busy`` reads 1.

``lc_cfg_regs`` sets ``locked`` with the first allowed write of
``HOME_CTRL`` that has bit 0 set, and only reset clears it. From then on a
direct write of any shadowed register (``shadowed()`` of the active address,
``LABEL`` and ``PARTITION`` included) is refused in the cycle of the allowing
answer (``lock_refused``), answers ``PSLVERR`` and reports a ``CFG_WRITE``
through our own fault source, so it takes no second trip to ``lc_label``. The
bit reads back as ``HOME_CTRL`` bit 1. Shadow writes, tag commands and the
registers without a shadow are not affected. For example, after software
has set and cleared ``enable``, a write of ``LABEL[7]`` from an allowed
partition answers ``PSLVERR`` with the timing of a denied write, and
``FAULT_LINE`` reads 0x41C.

An arm (``arm`` or ``local`` of ``SWITCH_CTRL``) is checked in
``lc_cfg_arm``, in the cycle of the allowing answer, against the conditions
below in this order. The first one that fails refuses the arm with its
reason. A refused arm answers ``PSLVERR`` and reports a ``SCHEDULE`` fault
through our own fault source, in place of a ``CFG_WRITE``.

.. list-table::
   :header-rows: 1

   * - Reason
     - The arm needs
   * - 4
     - No switch armed, staging or copying labels, and for ``arm`` the link
       ``UP`` and a lead of ``SWITCH_EPOCH`` over the epoch in range (registered
       a cycle earlier, and corrected by one in the first cycle of a frame), for
       ``local`` the link not ``UP``
   * - 5
     - Every tracker group and filter way whose owner differs between the two
       copies reads drained
   * - 7
     - The shadow schedule gives no domain more than ``DomainSlotLimit`` (9)
       slots (``slots_over_q``, registered)
   * - 6
     - No page tag recall, no region recall without ``region_done``, and
       ``revoked`` of ``lc_cfg_revoke`` low

A new condition goes into the ``if`` chain of ``lc_cfg_arm`` at the place of
its reason, and needs nothing else from ``lc_cfg``.

``lc_lctl`` decides the switch and pulses ``switch_go_i`` in frame cycle 71 of
the frame before the epoch. ``lc_cfg_stage`` then hands the tables over entry
by entry, each just before its first use for the switch frame:

.. list-table::
   :header-rows: 1

   * - Entries
     - New from
     - First user
   * - Slot k of ``slot_owner``
     - The cycle in which ``lc_sched`` decides slot k of frame E (slot k - 2, beat 2), frame cycle 72 of frame E - 1 for slot 0
     - ``lc_sched`` decision
   * - Turn t of ``home_owner`` and ``rsp_owner``
     - The first cycle of turn t - 1 of frame E, frame cycle 76 of frame E - 1 for turn 0
     - ``lc_home`` and ``lc_trk`` look one turn ahead
   * - ``group_owner``, ``group_drain``
     - Frame cycle 77 of frame E - 1
     - The pick for the allocation in frame cycle 0 of frame E
   * - Everything else
     - Frame cycle 0 of frame E
     -

At the end of frame E the shadow is copied into ``tables_q`` and the staging
ends. ``rx_slot_owner`` of ``tables_o`` is a register of its own: it follows
the transmit schedule while the link is not ``UP``, takes direct
``SCHEDULE`` writes, and takes the shadow schedule on ``switch_rx_i``, which
``lc_lctl`` pulses in the last cycle of the receive frame before the peer's
frame E. A local switch copies the shadow at the end of the frame in which its
write completes, also when it completes in the last cycle of the frame.

The label table and its shadow are the two banks of ``lc_label``. A
``LABEL[i]`` shadow write takes the second trip as ``SHADOW_WRITE``, and a read
of either page of ``LABEL[i]`` takes a ``LABEL_READ`` trip, whose answer holds
the active entry in bits 31:0 and the shadow entry in bits 63:32. We pulse
``label_swap_o`` in the last cycle of the frame before the switch frame (or at
the frame end of a local switch), when the staging starts to hand over the
tables of frame cycle 0.

Revoke check
------------

``lc_cfg_revoke`` tells the arm whether the shadow tables take a permission
away on a coherent region of this home that no completed region recall holds,
by the rule of the interface specification (reconfiguration at epochs, recall
before a table switch). Its output ``revoked_o`` is a flop.

Regions and partitions are compared from flops. In one registered stage we
find, for every region that is valid, coherent and homed here in the active
table and not held by a completed recall (``region_done_i`` with
``region_last_i``), whether its shadow entry differs, and which partitions
reach it (``reach_q``). In the same stage each partition is marked changed
when its shadow entry or the label copy of its shadow entry
(``shadow_part_label_q``) differs from the active one. A second stage ORs
these into ``revoked_o``.

The label table is not in flops, so its part is kept as counts. ``used_q``
marks the label entries that a page tag has named since reset (entry 0 from
reset), set from the tag word of every allowed ``TAG_CMD`` 1 in the cycle its
label port trip answers. For every partition p we keep ``count_q[p]``, the
number of marked entries i whose change takes a read or a write from p, judged
with p's active label copy ``Qa`` on both sides by the page rules of
``lc_label_pkg``. We also keep ``differs_q``, one bit per entry whose shadow
differs from the active entry, and ``differ_q``, their number. Every label
write comes back from ``lc_label`` with the active entry and the shadow entry
as they were before the write, so the counts change by what the entry took
before and takes after.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - c
     - Label write answered (``label_done``), or a direct ``PARTITION`` write performed
   * - c+1
     - Entry values registered
   * - c+2
     - Per partition, the loss before and after the write, registered
   * - c+3
     - ``count_q``, ``differ_q`` and ``unknown_q`` updated
   * - c+4
     - ``revoked_o`` up to date

A direct write of a partition entry, or of the label entry that an active
partition names, changes that partition's ``Qa``, and its count then means
nothing. If some entry still differs, the partition is marked ``unknown_q``
and counts as revoking. A tag word that marks an entry for the first time
while its ``differs_q`` bit is set marks every partition in the same way,
because that entry was never counted. When ``differ_q`` reaches zero every count and mark is
cleared, and so is everything at ``label_swap_o``, after which the shadow
becomes equal to the active table. ``busy_o`` covers the four cycles of a
label, partition or tag write and the two of any other table write. The next arm
can be judged at the earliest five cycles after a transfer completes, because
its check waits for a reserved cycle, and an assertion in ``lc_cfg_arm``
checks that ``busy_o`` is low then.

For example, partition 4 names label 9 (0x00030001) and label 20 holds
0x00010001. A shadow write of 0x00040001 to label 20 answers with 0x00010001
in both halves. Partition 4 could read label 20 before and cannot after, so
``count_q[4]`` goes from 0 to 1 and ``differ_q`` from 0 to 1. A second shadow
write of 0x00010001 answers with the active 0x00010001 and the shadow
0x00040001, and both counts return to 0.

Partition labels and semaphore registers
----------------------------------------

We keep a copy of the label of every partition entry for ``lc_sem`` on
``part_label_o``, and a second copy for the shadow partitions, which
``part_label_o`` shows from frame cycle 0 of a switch frame. An allowed ``PARTITION[p]`` write reads the label table
entry at its new index and, in the cycle that answer arrives, writes the
partition entry and its copy together. The shadow copy takes the shadow
table's entry, so it holds the label that the partition will name after the
next switch. An allowed ``LABEL[i]`` write updates, in the cycle of its
answer, the copy of every partition whose index is i, the active and shadow
copies for a direct write and the shadow copies for a shadow write. Both
take effect in the cycle the transfer completes.

The block 0x800 to 0xBFF belongs to ``lc_sem``. A read there returns
``sem_reg_rdata_i`` for ``sem_reg_raddr_o`` (the setup address), and an
allowed write pulses ``sem_reg_write_o`` with ``sem_reg_waddr_o`` and
``sem_reg_wdata_o`` in the completion cycle, which ``lc_sem`` takes at the end
of that cycle like a plain register.

Fault log and counters
----------------------

The log lives in ``lc_cfg_log``. The fault sources are the ``NumFaultSources`` inputs (0 ``lc_port`` failed
bursts, 1 ``lc_label``, 2 to 4 ``lc_port`` stalls of R, B and coherent
answers, 5 and 6 ``lc_sem`` for operations from the link and local ones, 7
``lc_lctl`` for ``SCHEDULE`` faults, 8 ``lc_port`` snoop stalls and 9
``lc_home`` for requests that its tables refuse) followed by our own source,
which carries a ``CFG_WRITE`` or the ``SCHEDULE`` fault of a refused arm. The reports of one
cycle are registered once before they reach the log, because the saturating
add of ``FAULT_COUNT`` would otherwise sit behind the label answer in the same
cycle. A fault reported in cycle c is therefore visible in ``FAULT_STATUS``,
``FAULT_LINE``, ``FAULT_COUNT`` and ``IRQ_STATUS`` from cycle c + 2. For a
denied write this is still before any later APB read can sample it.

When the log is empty, the lowest-numbered source of the cycle is logged and
``overflow`` is set if more than one fault arrived in that cycle. When the log
is full, every new fault sets ``overflow``. ``FAULT_COUNT`` adds every fault,
several per cycle included, and saturates at 0xFFFFFFFF. Writing 1 to
``FAULT_STATUS.valid`` clears ``valid``, ``overflow``, the other fields and
``FAULT_LINE``, which re-arms the log. A fault that reaches the log in the same
cycle as the clear is logged into the emptied log.

A ``CFG_WRITE`` entry carries the partition's domain (0 when the partition
entry is invalid), the requester's partition ID, and the byte offset of the
denied register in ``FAULT_LINE`` bits 15:0. For example a denied write of
``REPLAY_TIMEOUT`` from partition 3 (valid, domain 2) reads
``FAULT_STATUS`` = 0x00003241 and ``FAULT_LINE`` = 0x18.

``CRC_ERRORS[d]`` and ``REPLAYS[d]`` count the pulses of ``crc_error_i[d]`` and
``replay_event_i[d]`` and saturate. Like ``FAULT_COUNT`` they are cleared only
by reset. ``STATUS``, ``EPOCH`` and ``LINK_DOWN_COUNT`` are read straight from
``init_done_i``, ``link_status_i``, ``time_i.epoch`` and ``link_down_count_i``.

Interrupts
----------

The events below are taken from the inputs of one cycle and set their
``IRQ_STATUS`` bit in the next cycle. A bit stays set until software writes 1
to it, and an event in the same cycle as the clear leaves the bit set.
``irq_o`` is ``|(IRQ_STATUS & IRQ_ENABLE)`` from flops. The per-domain lines
``irq_domain_o`` are driven by ``lc_sem``.

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - 0
     - Any fault reaches the log, whether it is logged or only counted
   * - 1
     - ``link_status_i.state`` becomes ``UP``
   * - 2
     - ``link_status_i.state`` leaves ``UP``
   * - 3
     - ``link_status_i.schedule_mismatch`` rises
   * - 4
     - ``link_status_i.session`` changes while ``link_status_i.peer_fresh`` is set
   * - 5
     - The link has been out of ``UP`` for ``LINKDOWN_TIMEOUT`` cycles since it last left ``UP``
   * - 6
     - A switch, agreed or local, has been committed
   * - 7
     - ``switch_refuse_i``

Bit 4 relies on ``lc_lctl`` updating the session number and the peer's fresh
bit together when a session starts, which it does. The first bring-up after
both dies were reset also raises it, because each die sees the other as fresh.
Bit 5 is counted here, because the controller's own expiry pulse is not wired
to ``lc_cfg``. The counter starts when the state leaves ``UP``, fires once per
outage and is not armed before the first ``UP`` after reset. It sets the bit
in the same cycle as ``lc_lctl`` would if its pulse were used, because both
compare the same count with the same register.

Decisions the specification leaves open
---------------------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Behavior
   * - Write to a read-only or undefined address
     - Checked like every write. Denied gives ``PSLVERR`` and a fault, allowed is ignored with OKAY
   * - ``PSTRB``, ``PPROT`` and ``PADDR[1:0]``
     - Ignored
   * - ``TAG_CMD`` value other than 1 or 2
     - Checked, then ignored. ``TAG_CMD`` and ``CTRL`` read zero
   * - ``apb_pid_i``
     - Sampled when the transfer starts
   * - Partition entry invalid for ``CFG_WRITE``
     - Domain 0 is logged, as the check itself uses label entry 0
   * - ``FAULT_LINE`` of a ``CFG_WRITE``
     - Byte offset of the denied register
   * - Clearing the log
     - Clears every field, see above
   * - Several faults into an empty log in one cycle
     - Lowest source logged, ``overflow`` set
   * - ``IRQ_STATUS.fault`` with the log already full
     - Set again, because bit 0 follows every fault

Interface notes
---------------

The transfer bound of 16 cycles is met with two cycles to spare, because
``lc_label`` takes a follow-up in the cycle it answers the check. The
follow-up is still a combinational path from the ``lc_label`` answer flop
through our state into ``lc_label``. It could be registered too if
``LABEL_WRITE`` and the tag operations carried the configuration check
themselves. Wiring ``session_timeout_o`` of ``lc_lctl`` to ``lc_cfg``
would let bit 5 use the controller's own timer instead of a copy.

Assertions
----------

``lc_cfg`` ends with concurrent assertions on the APB protocol (setup followed
by access, stable address, direction and data until completion, ``PENABLE``
held until ``PREADY`` and dropped after it), on ``PREADY`` (only in an access
phase and only with ``init_done_i``), on the label port (a request is held
until taken, and an answer comes only while one is awaited), on plain register
writes (performed only in the completion cycle of an OKAY transfer) and on
``retrain_o`` being a one-cycle pulse.

``lc_cfg_arm`` checks that an accepted arm has every changing group and way
drained and ``revoked_i`` low, and that the revoke check has settled when an
arm is judged. ``lc_cfg_revoke`` checks that its writes come one at a time and
never meet a bank swap, and that its counts stay within the table size.
``lc_cfg_log`` checks that ``FAULT_COUNT`` never falls, that an interrupt bit
falls only when cleared, and that a logged fault holds until cleared.

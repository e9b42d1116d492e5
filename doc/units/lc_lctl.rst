lc_lctl
=======

``lc_lctl`` keeps the calendar that every unit runs on and brings the link up.
It counts the frame from reset, walks the link through ``RESET``, ``DESKEW``,
``TRAIN``, ``UP`` and ``DOWN``, runs the training handshake that starts both
dies in the same epoch, and decides whether a bring-up resumes the session or
starts a new one. Die 0 leads. Die 1 lines its frame up with die 0's, takes
die 0's epoch and follows die 0's decisions.

Time base
---------

The frame is ``slots_per_frame`` slots of five cycles (80 cycles at full size,
20 in the formal configuration). We keep every field of ``time_o`` as its own
counter. The beat and turn cycle wrap at 5 and 4, the slot and turn step on
those wraps, and all of them return to 0 at the end of the frame, when the
epoch increments.

.. list-table:: ``time_o``
   :header-rows: 1

   * - Field
     - Range
     - Meaning
   * - ``frame_cycle``
     - 0 to 79
     - Cycle in the frame
   * - ``slot``, ``beat``
     - 0 to 15, 0 to 4
     - ``frame_cycle`` = 5 ``slot`` + ``beat``
   * - ``turn``, ``turn_cycle``
     - 0 to 19, 0 to 3
     - ``frame_cycle`` = 4 ``turn`` + ``turn_cycle``
   * - ``epoch``
     - 32 bits
     - Frames since reset, or die 0's count once die 1 has taken it
   * - ``run``
     - 1 bit
     - Low only while die 1 holds its calendar

Die 0 runs from reset and never holds. Die 1 also runs from reset until its
receiver locks. From then on it wants its ``frame_cycle`` to equal
``rx_frame_cycle_i``, which makes it send beat b of slot s in the cycle in
which die 0's beat b of slot s is on its ``phy_rx_data_i``. If the two differ,
die 1 holds: ``run`` goes low and the counters freeze until the receive frame
comes round to the frozen value. That takes at most 79 cycles. ``run`` comes
from a flop, so we decide it a cycle ahead by comparing the next value of our
frame cycle with ``rx_frame_cycle_i`` + 1. The hold starts in the cycle after
``rx_locked_i`` rises.

Once aligned, die 1 takes die 0's epoch. We track the epoch of the receive
frame from every good training slot (its payload epoch, plus one when it was
the last slot of its frame, because that slot is reported in cycle 1 of the
next receive frame) and step it at each receive frame end. Die 1 copies it
into its own epoch once per alignment. If the receiver loses its lock, the
alignment is forgotten and is done again on the next lock. A retrain against a
die 0 that did not reset finds the frames already equal and does not hold.

With a 16-cycle PHY, die 1's frame is therefore 16 cycles behind die 0's, and
each die receives the other's frame 32 cycles (die 0) or 0 cycles (die 1)
after its own.

Link states
-----------

.. list-table::
   :header-rows: 1

   * - State
     - Leaves for
     - When
   * - ``RESET``
     - ``DESKEW``
     - ``phy_ready_i`` is high
   * - ``DESKEW``
     - ``TRAIN``, or ``RESET``
     - ``phy_deskew_done_i`` is high, or ``phy_ready_i`` falls
   * - ``TRAIN``
     - ``UP``, or ``RESET``
     - The handshake completed and the start epoch begins, or ``phy_ready_i`` falls
   * - ``UP``
     - ``DOWN``
     - ``phy_ready_i`` falls, 16 slots in a row fail, one slot index fails in two frames in a row, a good training slot arrives, or ``retrain_i``
   * - ``DOWN``
     - ``DESKEW``, or ``RESET``
     - Always after one cycle, to ``RESET`` when ``phy_ready_i`` is low

For the rule of one slot index we keep a bit per slot index, written with
the CRC result each time ``lc_link`` reports a slot of the up link
(``rx_ctl_valid_i``, with ``rx_ctl_slot_i`` and ``rx_slot_ok_i``). A failed
slot whose bit is already set ends ``UP``. The bits clear outside ``UP``. We
use the slot's CRC result rather than ``rx_ctl_ok_i``, because the peer's last
training slots still arrive early in ``UP`` and pass the CRC.

``phy_deskew_req_o`` is high in ``DESKEW`` and ``align_search_o`` in
``TRAIN``. ``link_up_o`` is high in ``UP``. ``link_down_count_o`` counts the
exits from ``UP`` and saturates.

Training handshake
------------------

Both dies send a training slot in every slot outside ``UP``, with the payload
from ``train_tx_o``. On every good training slot (``rx_train_valid_i``) in
``TRAIN`` we keep the peer's ``locked``, ``fresh``, ``timeout_expired`` and
``session``, and compare its schedule with our own ``tables_i.slot_owner``
over the configured slots. A difference sets ``status_o.schedule_mismatch``,
which stops the handshake until a matching slot arrives.

Die 0 proposes once its receiver is locked, the peer's latest payload says
``locked``, and the schedules match. It then sends ``ready`` with
``start_epoch`` = epoch + 2, and with its session decision in ``new_session``
and ``session``. Die 1 reports ``locked`` only when its receiver is locked,
its frame is aligned and it has taken the epoch, so die 0 never proposes
against a frame that is about to move. Die 1 echoes: while locked, it copies
``ready``, ``start_epoch``, ``new_session`` and ``session`` from die 0's
latest payload into its own. Die 0 counts the handshake as complete when an
echo with the same start epoch and session fields arrives.

In the last cycle of the frame before the start epoch each die decides. It
enters ``UP`` if it still holds the proposal (die 0 also needs the echo) and
its receiver is still locked. Otherwise the proposal is dropped and die 0
proposes again with a new start epoch. A die that entered ``UP`` alone
receives training slots and goes ``DOWN``, so the pair retrains.

As an example at full size with a 16-cycle PHY, die 0 proposes in epoch 1 at
frame cycle 33, the echo returns at about frame cycle 18 of epoch 2, and both
dies enter ``UP`` at the start of their own frame of epoch 3. Bring-up from
reset takes about 240 cycles in the testbench.

A received training slot in ``UP`` takes the link down only once the
receive side is armed: after the first good non-training slot, or from receive
frame cycle 6 of the frame after the start epoch on. Die 0 still receives die
1's training slots for 32 cycles after it enters ``UP``, and ``lc_sched``
builds slot 0 of the start frame while the state is still ``TRAIN``, so the
first received slot of the start frame is a training slot on both dies.

Sessions
--------

Reset sets the ``fresh`` bit. The link-down timer starts when the link leaves
``UP``. It counts the cycles out of ``UP``, and when that count reaches
``tables_i.linkdown_timeout``, ``session_timeout_o`` pulses once and the
``timeout_expired`` bit is set. Entering ``UP`` stops the timer and clears
``timeout_expired``. The timeout only tells ``lc_trk`` to complete its
non-coherent requests to the peer, and plays no part in the session decision.

Die 0 decides when it proposes:

* new session when either die is fresh, a resumed session otherwise,
* session number max(own, peer) + 1 for a new session, its own otherwise.

The peer's number is the one in its last payload without ``ready``, which is
its current session. While die 1 follows a proposal it sends the proposed
number instead, and counting that would raise the session by two when a
proposal is dropped and made again. For example, after a reset of die 0 alone
with die 1 in session 1, every proposal of that training carries session 2,
however many of them are dropped.

Die 1 takes both from the proposal. A fresh die refuses a resumed session
(die 1 does not echo it, and neither die launches it). That happens only when
die 1 resets during the handshake, and die 0's next proposal sees the fresh
bit. On entering ``UP`` each die takes the handshake's session number, and for
a new session pulses ``session_reset_o`` in the first cycle of ``UP``.
``status_o.peer_fresh`` is the peer's ``fresh`` bit at the last entry into
``UP``.

``fresh`` clears at the first good non-training slot received in ``UP``,
which only a peer that entered the same session can send. A bit error late in
the handshake can let one die enter ``UP`` alone. If that session was new, the
fresh die is still fresh when the pair trains again, so die 0 decides on
another new session for both. Clearing the bit on entry instead would let die
0 propose a resumed session that a die still in the old session accepts, with
sequence numbers that no longer match. For example, after a reset of die 0
with die 1 in session 1, die 0 enters session 2 alone and comes back down
still fresh, and both dies then enter session 3.

.. list-table:: ``train_tx_o`` fields driven here
   :header-rows: 1

   * - Field
     - Value
   * - ``sync``, ``die_id``
     - ``TrainSync``, ``die_id_i``
   * - ``fresh``, ``timeout_expired``
     - Own bits
   * - ``session``
     - The handshake's session while ``ready``, else the current session
   * - ``new_session``, ``ready``, ``start_epoch``
     - The proposal or its echo, zero when there is none
   * - ``locked``
     - Die 0: receiver locked. Die 1: locked, aligned and epoch taken
   * - ``expected_seq``
     - ``expected_seq_i``
   * - ``schedule``
     - ``tables_i.slot_owner``, unused slots zero
   * - ``slot``, ``epoch``
     - Zero, filled in by ``lc_sched``

Table switch
------------

``lc_lctl_switch`` runs the agreement of the interface specification. It
samples the 128-bit word to send in frame cycle 74 of every frame whose epoch
is 7 modulo 8, just before the first slot of the next period is built, and
keeps the previous period's word for the comparison. The word always carries
the active table checksum and ``HOME_CTRL.enable`` (``home_enable_i``), and
while a switch is armed also ``armed``, ``SWITCH_EPOCH`` bits 15:0, the shadow
schedule and the shadow checksum. ``lc_link`` puts the bits on the wire and
reports the control bit of every slot of the up link with its CRC result and
slot index. We place each bit by the receive epoch, taking the epoch back by
one for slot 15, which is reported in cycle 1 of the next receive frame. The
frame within the period is kept as its low two bits and a half bit, so the
low bits are worked out as they were with four-frame periods. A period counts
as intact when all its slots were reported good while the link stayed up.

When the peer's last slot of a period arrives we latch the verdict: whether
the switch fields (``armed``, epoch, schedule and shadow checksum) equal
those of our word of the same period, and if not, the first difference in
the order of the refusal reasons. In the same cycle an intact period sets or
clears the table check, which says whether both words were enabled and their
active checksums differ. An age counter in frames tells whether the verdict
belongs to the last period that ended before the decision frame. The decision
is registered in frame cycle 70, so ``switch_go_o`` or ``switch_refuse_o`` is
high in frame cycle 71. A switch whose shadow must-match tables equal the
active ones (``same_o`` of ``lc_lctl_sum``) needs only our own armed word,
not the verdict or the link. After a go, ``switch_rx_o`` pulses in the last
cycle of the receive frame whose epoch is one before the switch epoch, so the
new receive owners apply from slot 0 of the peer's frame E.

Table checksums
---------------

``lc_lctl_sum`` computes the CRC-32 of the must-match tables over their 65
register words (``SCHEDULE``, the 16 ``PARTITION`` entries and the three words
of each of the 16 regions), for the tables in use (``tables_i``, which follow
the staged entries through a switch frame) and for the shadows. We build each
word with ``table_read`` of ``lc_cfg_pkg``, so it is exactly what the register
reads. The CRC is linear, so each sum bit is the parity of a fixed set of table
bits, inverted where the seed alone sets it. A function works out these sets
at elaboration by moving a single one through the CRC register, and the sums
are plain parity trees over the table bits, with no state.

The control word therefore takes both checksums in the cycle it is sampled,
together with ``enabled`` and the switch fields, and a word can never carry a
checksum of older tables. This matters in two places. In the first
configuration, software sets ``HOME_CTRL.enable`` in the transfer after its
last table write, and the first word with ``enabled`` set must carry the
final tables. At a switch for an epoch E with E mod 8 = 7, the staged schedule
is complete in frame cycle 67 of frame E and the word is sampled in cycle 74.
Because both dies sample at the same cycle of their own frame, they also agree
on the sum of a schedule that is still half staged, as in the word sampled in
frame E - 1 for a switch with E mod 8 = 0.

``table_sum_o`` and ``shadow_sum_o`` are the sums registered once, and
``same_o``, the exact compare of the two copies, is registered as well. All
three reset to zero, so no switch counts as a one-die switch before the first
cycle after reset. A table write shows in ``TABLE_SUM`` at most two cycles
after its APB transfer ends.

The checksums and the table check reach ``lc_cfg`` for ``TABLE_SUM``,
``SHADOW_SUM`` and ``STATUS.table_mismatch``. ``status_o.table_mismatch_rise``
pulses with the reason 8 fault and sets ``IRQ_STATUS.switch_refused``.

``fault_o`` carries a ``SCHEDULE`` fault for a refusal, for every rise of
``schedule_mismatch`` and for every rise of the table check. A rise of the
table check in the cycle of a refusal is reported one cycle later.
``run_next_o`` is the next value of ``time_o.run``, which ``lc_label`` uses to
set up its tag port for a configuration access in a held cycle.

Decisions the specification leaves open
----------------------------------------

* The start lead is two frames at full size. A shorter frame uses one
  full-size frame's worth of frames plus one (5 frames at 20 cycles), because
  the echo needs about 70 cycles with a 16-cycle PHY.
* ``DESKEW`` is left at once when ``phy_deskew_done_i`` is still high from an
  earlier deskew, since the PHY holds it while the lanes stay deskewed.
* ``retrain_i`` acts only in ``UP``. ``TRAIN`` has no timeout of its own.
* ``session_timeout_o`` pulses T cycles after the first cycle out of ``UP``
  for a timeout T of 1 or more, and one cycle after it for T = 0.
* The peer's die ID, ``timeout_expired`` and expected sequence numbers in the
  payload are not used.
* ``schedule_mismatch`` is cleared outside ``TRAIN``.

Timing
------

Every output comes from a flop or from flops through a few gates. The widest
paths are the 32-bit epoch compares and the receive epoch step, each one adder
or comparator deep, and the checksum trees. Of the 2,080 bits of the 65 words
only 848 are table bits, and each sum bit is the parity of 386 to 459 of them,
nine levels of two-input XOR from the table flops of ``lc_cfg`` to the control
word flops and the ``TABLE_SUM`` flops. The compare of the copies is an
848-bit equality into a flop.

Assertions
----------

The module ends with assertions that the calendar is held for less than a
frame and only in training, that die 0 never holds, that the counters step by
one when ``run`` is high and stand still when it is low, that slot, beat,
turn and turn cycle agree with the frame cycle, that an aligned die 1 stays on
the receive frame, that only the legal state transitions occur and ``DOWN``
lasts one cycle, that ``UP`` is entered at frame cycle 0, that
``session_reset_o`` pulses only in the first cycle of ``UP`` and only with a
fresh die on either side, that a resumed session is entered with the die's own
session number, that ``session_timeout_o`` is a single pulse, that
a slot index failing twice in ``UP`` ends ``UP``, and that a rise of the table
check is reported once. ``lc_lctl_switch`` also checks that the table check
changes only at a period end and that an unarmed word carries no switch
fields, and ``lc_lctl_sum`` that equal copies give equal sums.

lc_link
=======

``lc_link`` turns the beats that ``lc_sched`` builds into slots on the wire and
turns the beats that arrive from the PHY back into checked slots. It owns the
slot CRC in both directions, the receive frame position, the per-domain
expected sequence numbers with their nak state, and the delivery of received
packets to ``lc_trk`` and ``lc_home``. It has no RAM. Everything it keeps is a
few hundred flops of beat buffers and a handful of counters per domain.

Transmit
--------

``lc_sched`` hands over beat b of slot s in the cycle with ``time.slot == s - 1``
and ``time.beat == b``. We register every beat, and fold it into a running CRC
with ``lc_crc_beat``. Beat 0 enters the CRC with its ``crc`` field forced to
zero and with the seed ``lc_crc_seed(build_slot, build_owner, build_train)``,
which we sample together with beat 0. In the cycle that brings beat 4 the CRC
is complete, and beat 0 goes into the PHY flop with the CRC in bits 127:96.

The CRC is linear, so the CRC of a beat b from a state c is the CRC of (c, 0)
XOR the CRC of (0, b). We build the two parts with separate XOR trees. The
state part of the next beat, the CRC of (c, 0), is registered at the end of
each beat (``tx_carry_q``), and the seed part of beat 0 depends only on the
seed inputs. The beat's own tree is then the only deep logic between
``build_beat_i`` and the PHY flop, followed by one XOR and the beat mux.
Beats 1 to 4 follow from the buffer, so beat b of slot s is on
``phy_tx_data_o`` in the cycle with ``time.slot == s`` and ``time.beat == b``.

.. list-table:: Transmit timing for slot s
   :header-rows: 1

   * - Time base
     - What happens
   * - ``(s - 1, b)``, b = 0 to 3
     - Build beat b is registered and added to the CRC
   * - ``(s - 1, 4)``
     - Beat 4 is registered, the CRC completes and beat 0 with its CRC is loaded into the PHY flop
   * - ``(s, b)``
     - Beat b is on ``phy_tx_data_o``

The buffer read for beat b happens one cycle before the next slot's beat b
overwrites it, so one buffer of five beats is enough. Beat sequencing follows
``time.beat``. ``build_beat_index_i`` is only compared against it by an
assertion.

The transmitter sends zero beats in these cases:

* in ``RESET`` and ``DESKEW``,
* in a cycle with ``time.run`` low (die 1 holding its calendar), because the
  slot in flight is split by the hold anyway,
* for every beat of a slot whose beat 0 came without ``build_valid_i``. The
  all-zero slot fails the CRC at the peer.

A beat after beat 0 that comes without ``build_valid_i`` is sent and checked
as zero. In ``TRAIN``, ``UP`` and ``DOWN`` we send whatever ``lc_sched``
builds.

Beat 0 of every non-training slot carries one bit of the table switch
control word, inverted, in bit 85 (``ctl_n``). We replace that bit of the
built beat before it enters the CRC, so ``lc_sched`` and ``lc_rply`` never see
it and a resent slot carries the bit of the position it is resent in. The bit
comes from ``ctl_word_i`` at index ``{epoch of the slot's frame modulo 4,
slot}``, where slot 0 is built in the frame before its own.

Receive position
----------------

The beat on ``phy_rx_data_i`` is registered first, and every decision works
on that register. The receive frame has the same length as the transmit frame
(``slots_per_frame`` slots of five beats). ``rx_frame_cycle_o`` gives the
position of the beat that is on ``phy_rx_data_i`` in the same cycle.

While ``align_search_i`` is high and no position is held, we look for a
training beat 0 in the input register: ``kind`` 3, zero ``seq``, ``ack_seq``,
``ack_valid`` and ``nak``, ``TrainSync`` in bits 83:52, and a slot field (bits
51:48) below ``slots_per_frame``. Such a candidate sets the position from its
own slot field and starts the CRC with the training seed of that slot. Only one
candidate is checked at a time. If its slot fails, the search resumes with the
next beat, so a false candidate costs five cycles.

Once a position is held, every slot end is judged. A good training slot is one
whose CRC passes, whose beat 0 has the training form above, and whose slot
field equals the slot index of its position. Two good training slots in a row
set ``rx_locked_o``. In ``TRAIN`` a slot that is not a good training slot
drops the position and the lock and restarts the search. This is how die 0
follows die 1 when die 1 moves its frame during alignment. In ``UP`` the
position free-runs and the lock holds whatever arrives. In every other state
the position and the lock are cleared, because the PHY deskews again.

Slot check and decision
-----------------------

With beat 0 of slot s on ``phy_rx_data_i`` at receive frame cycle 5s, the
check runs as follows.

.. list-table:: Receive timing for slot s (receive frame cycles, modulo the frame)
   :header-rows: 1

   * - Cycle
     - What happens
   * - 5s
     - Beat 0 on ``phy_rx_data_i``
   * - 5s + 1
     - Beat 0 in the input register, its CRC terms in their registers. Control field captured, CRC started with the seed of the position (training seed when ``kind`` is 3)
   * - 5s + 2 to 5s + 4
     - Beats 1 to 3 added to the CRC
   * - 5s + 5
     - Beat 4 added, CRC compared and the slot decided. Sequence and nak state update at the end of this cycle
   * - 5s + 6
     - ``rx_slot_done_o``, ``rx_slot_ok_o``, ``rx_train_valid_o``, ``peer_ack_valid_o`` and ``crc_error_o`` pulse. A data slot's packet and header packet 0 are delivered
   * - 5s + 7
     - Header packet 1, or the riding packet of a data slot, is delivered
   * - 5s + 6 + i
     - Header packet i is delivered (i = 2 to 4)

Every slot gets one ``rx_slot_done_o`` pulse while a position is held,
including in ``TRAIN``. ``rx_train_valid_o`` pulses for every good training
slot, in ``UP`` too, and ``rx_train_o`` carries the parsed payload only in
that cycle.

A slot counts as a slot of the up link when the link state was ``UP`` both
when its beat 0 was captured and when it was decided. A slot that straddles
the entry into ``UP`` or the exit from it changes nothing. For such a slot of
owner d (the owner of its receive position in ``tables_i.slot_owner``), the
decision is:

.. list-table:: Slot decision in ``UP``, with diff = ``seq`` - expected[d] modulo 16
   :header-rows: 1

   * - Slot
     - Action
   * - CRC fails
     - ``crc_error_o[d]`` pulses. A nak is raised unless one is already raised
   * - Good, any kind but training
     - ``peer_ack_valid_o`` pulses with d and the slot's ``ack_seq`` and ``nak``
   * - Good header or data slot, diff = 0
     - Delivered, expected[d] increments, the raised nak (if any) is cleared
   * - Good header or data slot, diff = 1 to 7
     - Discarded. A nak is raised unless one is already raised
   * - Good header or data slot, diff = 8 to 15
     - Discarded as a duplicate
   * - Good null or training slot
     - Nothing more

A raised nak sets ``nak_o[d]``, which stays set until ``nak_sent_i[d]``. If a
new nak is raised in the cycle ``nak_sent_i[d]`` arrives, the new one wins and
``nak_o[d]`` stays set. ``ack_seq_o[d]`` is expected[d] - 1, and
``ack_valid_o[d]`` is high in ``UP``. ``expected_seq_o`` is the expected
numbers themselves. ``session_reset_i`` sets every expected number to 0 and
clears every nak. Slots whose position belongs to an owner at or above
``num_domains`` are ignored. Outputs of domains at or above ``num_domains``
are zero.

The owner of a receive position comes from ``tables_i.rx_slot_owner``, the
receive schedule, which changes at the start of the peer's frame of a switch
epoch rather than at our own. Every slot of the up link, good or not, reports
its control bit on ``rx_ctl_valid_o``, ``rx_ctl_ok_o`` (CRC passed and not a
training slot), ``rx_ctl_bit_o`` and ``rx_ctl_slot_o`` in the cycle of
``rx_slot_done_o``.

Delivery
--------

The input register feeds a delay line of five stages. In cycle 5s + 6 the
stages hold beat 0 and beats 1 to 4 of slot s, so a data slot's packet goes
out with its line (bytes 0 to 15 from beat 1) in that cycle, and the oldest
stage then walks through the header packets one per cycle. ``rx_valid_o`` is
high only for packets whose opcode is not ``NONE``, with ``rx_pkt_o.domain``
set to the owner. Packet i of a header slot that was at receive position s
therefore leaves at receive position (s + 1, i + 1), where (s + 1, 5) means
beat 0 of slot s + 2. A delivery window never overlaps the next one, because
the next slot is decided in the cycle its predecessor's packet 4 leaves.
``rx_pkt_o.data`` is meaningful only for a data slot's packet.

A data slot's beat 0 holds two short packets. The data packet leaves in cycle
5s + 6 as its short form followed by zeros. The lower 42 bits of the same
beat leave in cycle 5s + 7, in the place of a header slot's packet 1, when
their opcode is not ``NONE``. The riding packet goes through the same
``rx_valid_o`` and ``rx_pkt_o`` as any header packet, so its consumer sees
the same timing as the second packet of a header slot and needs no extra
room. Nothing else about the slot changes: the sequence number, CRC and nak
apply to the slot as a whole, and a slot that fails loses both packets.

Decisions the specification leaves open
----------------------------------------

* Nak state is cleared while the link is not ``UP``. A resumed session rewinds
  every domain anyway, so an old nak would only cost a second rewind.
* ``ack_sent_i`` is not used. Acknowledgements are cumulative and sent in
  every slot, so nothing has to be cleared when one goes out.
* ``crc_error_o`` and the nak logic act only in ``UP``. A failed slot in
  training has no owner.
* In ``TRAIN`` one bad slot drops the lock. Re-locking takes two good slots
  (10 cycles) after the next candidate, which keeps the rule simple and lets
  die 0 follow die 1's frame move without a separate detector.

Timing
------

The receive CRC is split in the same way as the transmit CRC, and every term
is a flop by the time its beat is in ``rx_data_q``:

.. list-table::
   :header-rows: 1

   * - Register
     - Contents
     - Loaded from
   * - ``body_term_q``
     - CRC of (0, bits 95:0 of the beat)
     - ``phy_rx_data_i``
   * - ``field_term_q``
     - CRC of (0, bits 127:96 of the beat), left out for a beat 0
     - ``phy_rx_data_i``
   * - ``search_term_q``
     - CRC of (training seed of the beat's own slot field, 0)
     - ``phy_rx_data_i``
   * - ``seed_train_term_q``, ``seed_normal_term_q``
     - CRC of (training or normal seed of the position, 0)
     - Head position and ``tables_i.slot_owner``
   * - ``rx_carry_q``
     - CRC of (state after the beat, 0)
     - The CRC of the beat

The seed choice on ``tracking_q``, the beat index and ``rx_ctrl.kind`` is a
mux in front of one final XOR. At the slot end the CRC of beat 4 is
``rx_carry_q ^ body_term_q ^ field_term_q``, so ``crc_ok`` is a 32-bit compare
of flops and the decision and sequence update have most of the cycle. The
trees behind ``phy_rx_data_i`` have the cycle less the port's input delay.
The sequence comparison runs in parallel with the CRC.

On the transmit side the beat tree, one XOR with ``tx_carry_q`` or the seed
term and the beat mux lie between ``build_beat_i`` and the PHY flop.

``rx_valid_o``, ``rx_pkt_o.pkt`` and ``rx_pkt_o.domain`` come straight from
flops. The delivery state of the next cycle (``deliver_active_d``,
``deliver_header_d`` and ``deliver_index_d``) picks the packet from the
stages that the delay line will hold then. The choice between a header
packet, a data slot's first short packet and its rider is thus made a cycle
early, and the outputs hold in every cycle the packet that the current
delivery state names. The home decodes a received snoop answer and looks up
its filter entry and the holds of its line in the cycle of delivery, and in
the joined design some bits of ``rx_pkt_o.pkt`` drive about 50 pins, 16 of
them RAM write addresses.

Synthesis maps every flop with an asynchronous reset to a ``DFFASRHQNx1``
with an inverter behind it. The packet and domain registers are therefore
reset synchronously and map to ``DFFHQx4``, which drives such a net in about
a third of the time. ``rx_valid_o`` keeps its asynchronous reset and is low
from the moment ``rst_ni`` falls, so no reader sees the packet before the
first clock edge of the reset clears it.

Assertions
----------

The module ends with assertions that a delivered packet i leaves exactly
i + 1 cycles after its slot was decided and at head beat i + 1, that the
registered packet equals the one that the delivery state and the delay line
name in the same cycle, that a data slot delivers only at index 0 and 1,
that delivery windows never overlap, that each expected number steps by one
per delivered slot and moves at no other time, that delivery and CRC errors
happen only in ``UP``, that nothing is sent in ``RESET`` and ``DESKEW``, and
that ``build_beat_index_i`` matches ``time.beat``.

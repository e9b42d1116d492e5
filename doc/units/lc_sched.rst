lc_sched
========

``lc_sched`` packs the transmit link. Every slot of the frame belongs to the
domain that ``SCHEDULE`` names for it, and we decide what the slot carries from
that domain's own state: the next slot to resend, the head of the domain's
transmit queue, or a null slot. A data slot also takes the header packet
behind its data packet when that packet has a short form, so a grant and the
snoop that follows it share one slot. While the link is not up every slot is a
training slot. The five beats of a slot go to ``lc_link`` one slot ahead of
the wire, and every fresh header or data slot is copied into ``lc_rply`` while
it is built.

The unit is split into ``lc_sched`` (decision, build pipeline and the queue
RAMs) and ``lc_sched_queue`` (pointers and RAM requests of one transmit queue,
instantiated per domain).

Transmit queues
---------------

Each domain has a queue of ``tx_queue_depth`` (16) entries. An entry holds the
84-bit packet and the 512-bit line. Its ``has_data`` flag is kept in flops, so
the slot decision never waits for a RAM read. The entries are spread over one
bank per push lane (two), with consecutive entries in different banks. Bank p of
every domain lives in one ``lc_ram_1r1w`` that ``lc_sched`` shares between the
domains, each domain owning a region of ``tx_queue_depth / 2`` words. At full
size that is two RAMs of 32 x 596 bits, where a bank per domain would be
8 x 596 bits and fill only a quarter of the 32-word macro it maps to.

The sharing is free of interference because each port follows the calendar.
A domain pushes only in its own rotation cycle, and it reads only at the
decision of its slot and in that slot's build cycles. The last read of a slot
comes in the fourth build cycle and the next decision in the fifth, so no two
domains read or write the same RAM in one cycle, which ``lc_sched`` asserts.

Producers push in their domain's rotation cycle. Because consecutive entries
sit in different banks, both push lanes of a domain can be used in the same
cycle and neither producer has to wait four cycles for its next turn.
Same-cycle pushes of producers 0 and 1 are ordered round-robin: the first
place goes to the producer after the one that was served first last time.
Their ``prod_ready_o[p][d]`` never looks at another producer's valid. It is
high when the queue has room for producer p and for every producer ranked
ahead of p in the current order, so with one free entry only the
first-ranked producer is ready.

The third producer (``lc_sem``) shares the second lane with producer 1 and is
taken only when producer 1 does not push into the same domain in that cycle,
so its ready looks at producer 1's valid of that domain. Producers 0 and 1
see exactly the queue they would see without it.

Each entry also has a ``short`` flag in flops, set at the push when the
packet has a short form (``lc_pkt_short``). The queue reports ``head_rider_o``
when the head entry is a data packet with a short form and the entry behind it
is a header packet with one. The two entries always sit in different banks,
so the decision reads both in the same cycle (a pair read), each bank with its
own address. With a single push lane there is one bank and no rider.

Three pointers walk the queue. The tail advances on pushes. The head advances
when a slot takes packets. The release pointer follows the head once the
slot's last queue read is done, and only released entries count as free. This
keeps a push from overwriting a packet that has been taken but not yet read.

A bank is written in every rotation cycle of its domain in which the bank's
next entry (the tail, or the entry after it) is free, whether or not a
producer pushes. The producers' valid signals arrive late in the cycle, and as
write enables they missed timing at the 13 macros of a bank RAM, so they only
select the write data. An entry written without a push holds zeros, lies
outside the queue and is written again before it is read.

Slot decision
-------------

The slot s owned by domain d is decided in the cycle with ``time.slot == s-2``
and ``time.beat == 2`` (modulo the frame). The first matching row wins.

.. list-table::
   :header-rows: 1

   * - Condition
     - Slot
   * - ``link_state_i`` is not ``UP`` in this cycle or the one before
     - Training
   * - d is not below ``num_domains``, or ``session_reset_i`` is high
     - Null
   * - ``rply_pending_i[d]``
     - Resend of ``rply_resend_seq_i[d]``
   * - ``rply_window_full_i[d]``, or d's queue is empty
     - Null
   * - The head packet has data
     - Data slot with the head packet, and the packet behind it as the riding
       packet when ``head_rider_o`` is set, ``seq = rply_next_seq_i[d]``
   * - Otherwise
     - Header slot with the run of header packets at the head, at most five,
       ``seq = rply_next_seq_i[d]``

Only packets pushed before the decision cycle are counted, so a packet pushed
in or after beat 2 of slot s-2 waits for d's next slot.

Pipeline and timing
-------------------

Every step is fixed by the calendar. The build of one slot overlaps the
decision of the next, and the pipeline registers are reused by every slot
whatever its owner.

.. list-table:: Build of slot s
   :header-rows: 1

   * - Cycle (slot, beat)
     - Step
   * - (s-2, 2)
     - Decision. Read of the head entry, and of the entry behind it from the
       other bank when it can ride. ``rply_resent_valid_o`` for a resend.
       Training payload captured
   * - (s-2, 3), (s-2, 4), (s-1, 0), (s-1, 1), (s-1, 2)
     - Beat k = 0 to 4 composed in the k-th of these cycles, and stored to or
       loaded from ``lc_rply``. A header slot reads its packet k+1 here, and a
       data slot reads its head entry again for line beat k. The head
       advances in the first of these cycles and the entries are released in
       the fourth
   * - (s-2, 4)
     - Acknowledgement fields of d sampled into beat 0, ``ack_sent_o`` and
       ``nak_sent_o`` pulse
   * - (s-1, b)
     - Beat b on ``build_beat_o`` (a flop) with ``build_valid_o``
   * - (s, b)
     - Beat b on the wire (``lc_link``)

A queue or replay read returns its data in the next cycle only, so every beat
is composed from a read of the cycle before. A data slot therefore reads its
entry five times, once at the decision for the packet and once for each line
beat, rather than keeping the line in flops.

The replay accesses run two cycles ahead of the beat they serve, because a
load returns one cycle after its request and the build output is registered.
The five cycles from (s-2, 3) are therefore the owner's build cycles for the
replay RAM port. They never overlap the cycles of the slot before or after.

As an example, take the default schedule at full size and domain 0's slot 4,
which is on the wire in frame cycles 20 to 24. It is decided in frame cycle
12, so a packet must be pushed by frame cycle 11. The replay RAM is used in
frame cycles 13 to 17 and the beats reach ``lc_link`` in cycles 15 to 19. A
packet therefore needs at least 9 cycles from its push to its first beat on
the wire.

When ``time.run`` is low every stage holds and ``build_valid_o`` is low. No
decision, replay access, queue read or acknowledgement sample happens in such
a cycle.

Slot contents
-------------

Beat 0 bits 127:84 are the slot control field with ``crc`` zero. A header
slot carries packet i in bits 83:0 of beat i and zeros after the last packet.
A data slot carries the short form of its data packet in beat 0 bits 83:42,
the short form of the riding packet or zero in bits 41:0, and the line in
beats 1 to 4 (``data[127:0]`` in beat 1). The data packet must have a short
form, which ``lc_sched_queue`` asserts at the push. The riding packet is taken
off the queue with the data packet (the head moves by two), is stored in
``lc_rply`` as part of beat 0 and is therefore resent with its slot. A null slot is all zero except ``kind`` and the
acknowledgement fields.

Fresh slots are stored in ``lc_rply`` as built, with the acknowledgement
fields zero. A resent slot is loaded back beat by beat and gets the current
acknowledgement fields, so it carries the same kind, sequence number and
packets as the original.

The acknowledgement fields of a non-training slot of d are ``rx_ack_seq_i[d]``,
``rx_ack_valid_i[d]`` and ``rx_nak_i[d]`` as sampled in (s-2, 4). In that cycle
``ack_sent_o[d]`` pulses, and ``nak_sent_o[d]`` pulses with it when the sampled
nak is 1.

A training slot has ``kind`` 3 and zero ``seq`` and acknowledgement fields.
Its payload is ``train_tx_i`` as sampled at the decision, with ``slot`` set to
s and ``epoch`` set to the epoch of the frame that sends slot s (the current
epoch plus one for the slots decided in the previous frame). It is placed from
slot bit 595 down, so the first 84 bits are in beat 0 and the rest in beat 1.
For a training slot ``build_owner_o`` is 0 and ``build_train_o`` is 1.

Sessions and link state
-----------------------

A slot is a normal slot only when ``link_state_i`` reads ``UP`` in its decision
cycle and in the cycle before. The extra cycle lets a resumed session's rewind
in ``lc_rply`` (made in the first ``UP`` cycle) reach the decision. When
``lc_lctl`` enters ``UP`` at the start of frame E, slots 0 and 1 of frame E
were decided during ``TRAIN`` and go out as training slots, and slot 2 is the
first normal slot. The peer must not treat these two good training slots as a
link failure.

A slot already decided is finished as decided when the link leaves ``UP``.

``session_reset_i`` empties every queue and returns its round-robin order to
producer 0. A push in the same cycle is dropped with the old session's
traffic. A slot decided in that cycle is a null slot (or a training slot). A
header, data or resent slot still being composed stops touching the queue and
``lc_rply`` and is finished with zero beats. This only happens when the reset
comes later than the first ``UP`` cycle, because the slots in flight at that
cycle are training slots.

Decisions beyond the specification
----------------------------------

These choices are not fixed by the interface specification or the
microarchitecture and are stated here so that they can be carried into them.

* Both producers of a domain are taken in the same rotation cycle when there
  is room, in round-robin order, and ``prod_ready_o`` of producers 0 and 1
  does not depend on any valid.
* Producers past the second share the last push lane in fixed order behind
  it, because ``NumProducers`` must stay a power of two for the banks and the
  round-robin ranks of producers 0 and 1 must not change.
* The slot decision is taken in beat 2 of slot s-2 and counts only packets
  pushed before that cycle, so a packet needs at least 9 cycles from its push
  to its first beat on the wire.
* The acknowledgement fields are sampled one cycle before the first build
  beat, and ``ack_sent_o`` and ``nak_sent_o`` pulse in that cycle.
* The owner's build cycles for the replay RAM are the five cycles from beat 3
  of slot s-2.
* A slot is normal only when the link has been up for two cycles at its
  decision, so the first two slots of the start frame are training slots.
* A push in the cycle of ``session_reset_i`` is dropped, and a non-training
  slot caught in flight by the reset is finished with zero beats.
* A schedule entry that names a domain the configuration does not have gives
  a null slot.
* A training slot reports owner 0 on ``build_owner_o``.
* A packet rides only when it is already queued at the decision, like every
  other packet of the slot. A header packet pushed later goes in the next slot
  of the domain even when the data slot had room for it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
     - Use
   * - Calendar
     - ``time_i``, ``tables_i.slot_owner``, ``link_state_i``, ``session_reset_i``
     - Slot positions, owners and the normal or training choice
   * - Producers
     - ``prod_valid_i``, ``prod_pkt_i``, ``prod_ready_o[p][d]``
     - Rotation channels, one per producer
   * - Acknowledgements
     - ``rx_ack_seq_i``, ``rx_ack_valid_i``, ``rx_nak_i``, ``ack_sent_o``, ``nak_sent_o``
     - Fields of the outgoing slots and their reports to ``lc_link``
   * - Replay
     - ``rply_store_*``, ``rply_load_*``, ``rply_pending_i``, ``rply_resend_seq_i``,
       ``rply_next_seq_i``, ``rply_window_full_i``, ``rply_resent_*``
     - See ``lc_rply``
   * - Build
     - ``build_valid_o``, ``build_beat_o``, ``build_beat_index_o``, ``build_slot_o``,
       ``build_owner_o``, ``build_train_o``
     - Beats and CRC seed to ``lc_link``
   * - Training
     - ``train_tx_i``
     - Training payload from ``lc_lctl``

Configuration limits
--------------------

``tx_queue_depth`` must be a power of two, the number of push lanes (the
smaller of ``NumProducers`` and two) a power of two that divides it, ``beats_per_slot`` 5 and ``slots_per_frame`` between 2 and 16. A
schedule entry naming a domain at or above ``num_domains`` gives a null slot
with zero acknowledgement fields and no ``ack_sent_o``.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``a_push_rotation``
     - A producer's valid only in its item's rotation cycle with ``run`` high
   * - ``a_build_cycle``, ``a_build_every_slot``
     - Beat b of slot s only in (s-1, b), and no slot left unbuilt
   * - ``a_replay_owner``
     - Replay store and load only for the owner of the slot being composed
   * - ``a_fresh_window``, ``a_resent_pending``
     - No fresh slot with a full window, no resend without a pending replay
   * - ``a_bank_one_writer``, ``a_bank_one_reader``
     - At most one domain writes and one domain reads each queue RAM in a cycle
   * - ``a_rider_in_data``
     - A riding packet only in a data slot, counted with its data packet
   * - ``lc_sched_queue`` checks
     - No push without room or outside the rotation cycle, a bank write for
       every push, no take past the tail, no release of an entry not taken, no
       read of a free entry, at most one read per cycle, a pair read only at
       the head and from two banks, and a short form for every data packet

Link layer testbench
====================

The link testbench puts two link stacks back to back through a PHY model. A
stack is ``lc_sched``, ``lc_rply``, ``lc_link`` and ``lc_lctl`` wired exactly
as ``lc_bridge`` wires them, with die 0 on one side and die 1 on the other.
Producers stand in for ``lc_trk`` and ``lc_home`` on the transmit channels,
and checkers take the place of their receive ports. Everything expected comes
from a reference of what the producers handed over and from the link format in
the interface specification, never from the design.

The top level can hold two copies of this two-stack system, ``u_main`` and
``u_pair``, clocked together. Tests that compare timing run the same stimulus
in both and differ in one thing only, such as an injected error or the traffic
of the other domains.

Structure
---------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/link/tb_link.sv``
     - Top: clock, test selection, the two systems, phase and paired-run checks, the tests
   * - ``dv/link/lc_link_tb_system.sv``
     - Two stacks, the PHY model, producers, receive checkers and wire monitors
   * - ``dv/link/lc_link_tb_stack.sv``
     - One link stack and its concurrent assertions
   * - ``dv/link/lc_link_tb_phy.sv``
     - PHY model
   * - ``dv/link/lc_link_tb_pkg.sv``
     - Stimulus streams, reference queues, wire monitor and the slot CRC
   * - ``dv/link/tb.f``, ``dv/link/tests.txt``
     - File list and test list

Each stack gets its tables from ``lc_pkg::lc_default_tables()`` or from a copy
that a test modifies before reset (a shorter link-down timeout, a different
schedule).

Build and run from the repository root:

.. code-block:: text

   verilator --binary --timing --assert -j 8 -Wno-fatal --x-assign unique \
       --x-initial unique -f rtl/lc_bridge.f -f dv/link/tb.f --top-module tb_link \
       -Mdir build/linktb/obj
   build/linktb/obj/Vtb_link +test=link_bringup +seed=1 +verilator+rand+reset+2

Every test prints one line, ``TEST PASSED <name>`` or ``TEST FAILED <name>:
<reason>`` with the first failure seen, and measured values on lines that start
with ``figure:``. A failure also ends in ``$fatal``. A watchdog fails a test
that runs past 200,000 cycles. Adding ``+trace`` prints every slot the wire
monitors check.

Stimulus
--------

Each die has two producers, 0 for requests and 1 for responses, and each
producer keeps a backlog per domain. An item of domain d is offered only in a
cycle with ``time.turn_cycle == d`` and ``time.run`` high, and the head of the
backlog is offered again in the domain's next rotation cycle until it is taken.
Producer 0 sends ``RD`` headers, full-line ``WR`` data packets and ``WMASK``
plus ``WR`` pairs, where the ``WR`` follows its ``WMASK`` in the next rotation
cycle of the domain. Producer 1 sends ``WR_RSP`` headers and ``RD_RSP`` data
packets. By default producers offer only while their own die is UP, as
``lc_trk`` does. Tests of link failures also offer while the link is down, so
that packets queue up across the failure.

In every rotation cycle of a domain each producer draws once from that
domain's own random generator, whether or not its last item was taken, and
adds an item to its backlog when the draw falls under its rate (out of 256).
The stimulus of one domain is therefore a function of the seed and the cycle
count alone, which the paired tests rely on. A backlog is capped at eight items
so that full load does not grow it without end. Two loads are used: about half
of each domain's slot capacity (a rate of five per owned slot) and full load
(every rotation cycle).

Every packet carries its stream number in body bits 31:8, and every line of
data carries die, domain and stream number in its first word, with random
contents elsewhere. A producer's packets of one domain and die form one stream
whose order the receiver must keep.

PHY model
---------

The PHY model delays each direction by 16 cycles. It raises ``phy_ready`` on
both dies after reset, answers ``phy_deskew_req`` with ``phy_deskew_done``
after 24 cycles and holds it while the lanes stay up. A test can drop
``phy_ready`` of either die for a number of cycles, and the lanes into that die
carry zero beats meanwhile.

Bit errors are applied where a beat enters the delay line, using the sender's
frame position. A corrupted slot is logged with its cycle, direction, slot
index, owner and control field.

.. list-table:: Error injection
   :header-rows: 1

   * - Mode
     - Selection
   * - Exact
     - Direction, slot index in the sender's frame, beat and bit. The next occurrence of the slot is hit
   * - Aimed
     - Direction, a set of slot indices and a mask and value on the control field (kind, ``seq``, ``ack_seq``, ``ack_valid``, ``nak``), a count, beat and bit. The next matching slots are hit, leaving out a slot index hit in the frame before
   * - Random
     - Direction, a chance per slot (parts per million) and a budget. A hit flips one to three random bits of one random beat. A slot index hit in the frame before is left out, because two failures of one slot index in a row take the link down

Checking
--------

Reference of the streams
~~~~~~~~~~~~~~~~~~~~~~~~

Every packet taken on a producer channel is appended to a reference queue per
sending die and domain. Every delivery on ``rx_valid_o`` and ``rx_pkt_o`` must
match the head of the queue of its domain, opcode, tracker and body, and the
line for data packets. Two items of one domain taken in the same cycle from the
two producers may come in either order, because the transmit queue takes them
round-robin. At the end of each test the producers stop and the test waits up
to 8,000 cycles for every queue to empty, so a lost packet fails the test.

When a die starts a new session (``session_reset_o``) its queues are cut. The
packets still in them belong to the old session and must never be delivered.
A die reset alone does not cut its queues at once, because slots it sent
before the reset may still arrive at the peer and be delivered there.

Delivery timing
~~~~~~~~~~~~~~~

A packet sent as packet i of slot s must be delivered at receive position
``(s + 1, i + 1)``. With the receive frame being the sender's frame delayed by
the PHY, that is exactly 22 + i cycles after beat 0 of the slot left the
sender. The wire monitor records this due cycle for every transmission of
every packet, and each delivery must fall on one of them.

Wire monitor
~~~~~~~~~~~~

One monitor per die reads the transmit beats at the sender, in the sender's
frame, and checks them against the link format.

.. list-table::
   :header-rows: 1

   * - Slot
     - Checks
   * - Every slot sent in TRAIN or UP
     - CRC against an independent implementation of the specified CRC, seeded with slot index and owner (owner 0 for training)
   * - Training
     - ``seq`` and ack fields zero, sync word, slot index, die ID, active schedule, epoch, tail of the payload zero
   * - Every normal slot sent in UP
     - The control bit (``ack_valid``, bit 85) is the inverted bit of the control word. The bench never arms a switch, so the word holds only the active table checksum in bits 127:96, which the monitor computes from the die's tables with its own CRC. The bit is checked against it once the tables have been unchanged for three periods, and is 1 in the first six frames of every period
   * - Null
     - ``seq`` zero, payload zero
   * - Header
     - Packets packed from beat 0 with header opcodes only, the rest zero
   * - Data
     - A data opcode in beat 0
   * - Fresh header or data slot
     - Sequence numbers count up from 0 in each session, at most eight unacknowledged
   * - Resent slot
     - Same kind and payload as the original, within the window, in order from the oldest unacknowledged slot, and no fresh slot of the domain before the rewind has finished

To count unacknowledged slots the monitor believes an ack from an uncorrupted
peer slot from the cycle its last beat reaches the receiver. The design cannot
know it any earlier, so the monitor never counts fewer acknowledgements than
the design and a window check cannot fail falsely.

Outside TRAIN and UP the transmit format is free. A slot sent there, or one
that spans a state change, is followed only if its CRC is correct, because only
then can the peer accept it. Slots are decided two slots ahead, so the first two
slots after the link drops into TRAIN may still be normal or zero slots, and the
epoch field of a training slot may lag for two slots after die 1 takes die 0's
epoch. A training slot at the start of UP is counted and judged by
``link_bringup``.

Assertions
~~~~~~~~~~

The stack carries concurrent assertions at its end. A failed assertion fails
the test with its message.

.. list-table::
   :header-rows: 1

   * - Rule
     - Assertion
   * - Rotation channels
     - A producer's ``valid`` only with ``time.run`` and ``time.turn_cycle`` equal to the item's domain
   * - Delivery
     - One packet per cycle, of the domain that owns the slot of its receive position, header packets in consecutive positions from index 0, a data packet only at index 0, and only for slots that ended in UP
   * - Time base
     - Die 0 never holds, frame cycle, slot, beat, turn and turn cycle agree, the frame cycle steps by one when ``run`` is high and stands still when it is low
   * - Deskew
     - ``phy_deskew_req_o`` held until ``phy_deskew_done_i`` while the lanes are up

The top also checks in every cycle with both dies UP that die 1's frame cycle
trails die 0's by the PHY delay and that their epochs agree, counting an epoch
from the start of its frame on each die.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``link_bringup``
     - Reset both dies, half load for 3,000 cycles
     - Both dies UP, session 1 on both, locked, no mismatch, die 1 holds once for at most 79 cycles, frame phase 16 and epochs equal, no CRC error or link down, every packet delivered. Last, no training slot sent in UP
   * - ``link_random_errors``
     - Full load in all domains, random errors in both directions (2% of slots, 250 per direction) over 60,000 cycles, never on a slot index hit in the frame before
     - Exactly once and in order, CRC error count per die and domain equal to the corrupted slots of that owner, no link down
   * - ``link_error_kinds``
     - Three errors on training slots per direction during bring-up, then three each on null, header and data slots per direction at half load
     - Link comes up, training errors not counted, every UP error counted for its owner, rewinds after header and data errors, exactly once and in order
   * - ``link_lost_nak``
     - One error on a header slot of domain 2 from die 0, and the reverse domain 2 slot carrying the resulting nak corrupted
     - The corrupted slot's packets arrive between ``REPLAY_TIMEOUT`` and ``REPLAY_TIMEOUT`` + 160 cycles after it was sent, die 0 rewound domain 2, one CRC error counted on each die
   * - ``link_seq_wrap``
     - Full load, errors aimed at header and data slots with ``seq`` 14, 15 and 0 in both directions
     - Every domain wraps its sequence numbers at least four times on both dies, CRC counts, exactly once and in order
   * - ``link_replay_full``
     - Domain 2 of die 0 at full load, one of its header slots corrupted and the domain 2 slot from die 1 that carries the nak for it corrupted too, so that no ack of domain 2 arrives until the replay timeout
     - Null slots sent with eight slots unacknowledged, the design's window-full flag seen, a rewind of domain 2, no fresh slot past the window, nothing lost
   * - ``link_retrain``
     - Full load with offers while down, ``phy_ready`` low on both dies for 300 cycles, later ``retrain_i`` on die 1
     - Link back UP each time with the same session and no session reset, two link downs counted on each die, die 1 holds at most once per bring-up, nothing lost or duplicated
   * - ``link_fresh_peer``
     - Full load with offers while down, die 1 reset alone for 40 cycles, later die 0 likewise
     - One new session on the survivor each time, both session numbers equal the survivor's old number plus one, sequence numbers restart from 0, every domain sends in the new session, old traffic dropped and never delivered, later traffic exactly once and in order
   * - ``link_timeout``
     - ``LINKDOWN_TIMEOUT`` set to 3,000, full load with offers while down, ``phy_ready`` low for 4,000 cycles
     - One timeout report per die between 2,999 and 3,002 cycles after it left UP, the session resumed with its number unchanged, and every packet delivered exactly once with none dropped
   * - ``link_schedule_mismatch``
     - Slots 0 and 1 swapped in die 1's schedule, half load offered for 6,000 cycles
     - Neither die ever UP, both in TRAIN, locked and reporting ``schedule_mismatch``, nothing delivered
   * - ``link_crc_penalty``
     - Paired runs of one stimulus at half load, errors only in ``u_pair``. First the directed case, then one error per domain and direction in turn, 1,200 cycles apart
     - Every packet of a domain delivered no earlier and at most 160 cycles later than without errors once that domain has had an error, every other packet in the same cycle, the same packets delivered
   * - ``link_isolation``
     - For each domain d, paired runs with d at half load and the same seed in both, the other domains at half load in ``u_main`` and full load with other seeds in ``u_pair``. Once without errors, once with identical random errors (1.5% of slots)
     - In every cycle, d's deliveries on both dies, its producer ready bits, its transmit beats in UP and its CRC error reports are identical, and the link state and time base agree
   * - ``link_rider_errors``
     - Full load with half of each producer's packets data packets, so that most data slots carry a riding packet. Random errors in both directions (2% of slots, 200 per direction) over 50,000 cycles
     - Exactly once and in order, riding packets included, CRC counts, no link down, more than 1,000 data slots with a riding packet and more than 20 of them corrupted
   * - ``link_rider_nak``
     - Paired runs as in ``link_crc_penalty`` with half of the packets data packets. In ``u_pair`` one bit of the riding packet is flipped in one data slot per domain and direction, 1,200 cycles apart
     - Each corrupted riding packet is delivered once, later than in the error-free run by at most 160 cycles. Every other packet as in ``link_crc_penalty``
   * - ``link_slot_repeat``
     - Full load with offers while down, one error on slot 6 from die 0 in each of two consecutive frames
     - Both errors one frame apart, one link down on each die, the session resumed, every packet delivered exactly once and in order
   * - ``link_slot_schedule``
     - Full load with offers while down, slot 10 of die 0's schedule given to domain 3 while the link is up, later the same on die 1
     - Both dies out of UP within three frames, both in TRAIN with ``schedule_mismatch``, back UP with the same session once the schedules match, one link down each, nothing lost or duplicated, and over 200 control bits per die checked against the table checksum
   * - ``link_replay_zero``
     - ``REPLAY_TIMEOUT`` of 0 on both dies and half load. Domain 1 of die 0 starts after bring-up with header slots only, and its first slot (seq 0) and the first resend of it are corrupted
     - The corrupted slot's packets delivered 1 to 160 cycles after the failed resend, every packet exactly once and in order, two CRC errors counted at die 1, no link down, and a rewind of every domain on both dies

Figures
-------

Figures are measured in the simulation and printed, and are not taken from
the design's own counters except where noted.

.. list-table::
   :header-rows: 1

   * - Figure
     - Test
     - Measurement
   * - Bring-up time and phase
     - ``link_bringup``
     - Cycles from reset release until each die's link state is UP, frame phase as die 0's frame cycle minus die 1's, and die 1's held cycles
   * - Lost-nak recovery
     - ``link_lost_nak``
     - Delivery cycle of the corrupted slot's first packet minus the cycle of its first beat 0 on the wire
   * - Timeout
     - ``link_timeout``
     - Cycle of ``session_timeout_o`` minus the first cycle the die was out of UP
   * - Null slots with a full window
     - ``link_replay_full``
     - Domain 2 null slots sent while the monitor counted eight unacknowledged slots, and resent slots
   * - CRC penalty, directed case
     - ``link_crc_penalty``
     - Domain 2 sends two data packets in slots 6 and 10 of one frame, which the monitor of the error-free run confirms, and slot 6 is corrupted in the other run. The figure is each packet's delivery cycle with the error minus without
   * - CRC penalty, worst per domain
     - ``link_crc_penalty``
     - Largest delivery delay of any packet of the domain, with against without the errors, after one error on a header slot from die 0 and one on a data slot from die 1
   * - Riding packets
     - ``link_rider_errors``
     - Data slots on the wire whose beat 0 carries a riding packet, and how many of the corrupted slots were such slots
   * - Rewinds
     - ``link_random_errors``
     - Pulses of the design's replay event per domain, both dies

Limits
------

The header packets' ``rx_pkt_o.data`` is not compared, in the reference or in
the paired runs, because only data packets carry a line. The session number
after a peer reset is checked as the survivor's number plus one on both dies.
The specification says only that it increments, and the check reads that as
the surviving die's count. Training slots sent in UP are judged in
``link_bringup`` alone, so the other tests still run when that check fails.

lc_sem semaphores
=================

``lc_sem`` holds the 32 semaphores homed on its die, those whose number has
bit 5 equal to ``die_id_i``. Their owner, label and subscribers are flops, so
an operation never waits for a RAM port or for another operation. Each cycle
we take at most one operation from ``lc_trk`` (a semaphore of this die asked
for by the local cluster) and one ``SEM_OP`` from ``lc_link``, and decide both
exactly three cycles later. The answer to a local operation goes straight back
to ``lc_trk``, and the answer to an operation from the peer leaves as a
``SEM_RSP`` packet through ``lc_sem_tx``, the unit's transmit producer.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``lc_sem``
     - Operation pipeline, semaphore state and labels, notification checks, pending registers and interrupt lines
   * - ``lc_sem_tx``
     - Answers and notifications waiting for the peer, and their transmit queue producer

Pipeline
--------

The two lanes (0 from the link, 1 local) move through the same registered
stages. Cycle ``a`` is the cycle the operation is on ``req_valid_i`` or is
delivered on ``rx_valid_i``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - ``a``
     - Operation registered, whatever else arrives
   * - ``a + 1``
     - Requester's label from ``part_label_i`` and partition valid bit from the tables, semaphore label from ``SEM_LABEL``, both label rules
   * - ``a + 2``
     - State: the link lane is applied to the state, then the local lane to the result, and the new state is written
   * - ``a + 3``
     - ``rsp_valid_o`` for the local lane, answer to ``lc_sem_tx`` for the link lane, fault reports, flow check of every subscriber of a release
   * - ``a + 4``
     - ``SEM_PENDING`` bit of a local subscriber set, waiting bit of a peer subscriber set in ``lc_sem_tx``

In cycle ``a + 2`` both lanes see the same base state. When they name the
same semaphore the local lane starts from the link lane's result, so the
order of the interface specification holds without a stall. The write-back
takes the local lane's result for its semaphore, then the link lane's, then
the base state for every other semaphore.

The two label rules of a try-acquire or release (``may_read`` and
``may_write`` of ``lc_label_pkg``, the page rules of ``lc_label``) are
evaluated separately and ANDed, which amounts to label equality. A failed
operation keeps the state it found, answers SLVERR and reports a ``SEMAPHORE``
fault with the layout of ``FAULT_LINE`` given in the interface specification.
Faults leave on ``fault_valid_o[0]`` (link lane) and ``fault_valid_o[1]``
(local lane), which are fault sources 2 and 3 of ``lc_cfg``, so a cycle with
two faults logs the link one.

Notifications
-------------

A successful release records, in the cycle it is applied, the semaphore and
its subscriber set and partitions as the release leaves them. In the next
cycle each of the eight possible subscribers (die e, domain d, index ``4e +
d``) is checked: subscribed, partition valid, and ``may_read`` of the
semaphore label against the partition's label. A local subscriber sets its
``SEM_PENDING`` bit directly. A peer subscriber sets a bit in the waiting
mask of its domain in ``lc_sem_tx``. A third notification lane serves the
releases of a peer reset (see below).

A received ``SEM_NOTIFY`` of domain d sets ``SEM_PENDING[d]`` bits
``32h + i`` for each bit i of its mask, h being the peer's die. A set beats a
write-1-to-clear of the same bit in the same cycle. ``irq_domain_o[d]`` is
``SEM_IRQ_ENABLE[d]`` and the OR of ``SEM_PENDING[d]``, from flops.

Answers and notifications to the peer
-------------------------------------

``lc_sem_tx`` keeps one waiting bit per tracker number for answers (with the
answer's domain, response and granted bit) and one 32-bit mask per domain for
notifications. Neither is a queue, so nothing is dropped while a transmit
queue is full. A tracker has at most one operation outstanding, so its bit is
always free when its answer arrives.

In the turn cycle before domain d's rotation cycle we pick d's lowest waiting
answer, using ``lc_trk_pick`` over the 128 bits masked by domain, or else
take d's whole notification mask, clear what we took and register the packet.
It is offered on producer 2 of ``lc_sched`` in d's rotation cycle. When the
queue refuses it, the taken bits are put back, so a release that lands in
between is never lost, and two releases of one semaphore merge into one bit.

``lc_sched`` gives producer 2 the queue's second push lane when ``lc_home``
(producer 1) does not push into the same domain in that cycle. The ready of
producer 2 therefore looks at producer 1's valid of the same domain, which is
arbitration inside one domain. The packets are ordinary header packets of the
domain's stream. They get sequence numbers, are copied to the replay buffer
and are resent on a nak or a replay timeout like every other slot, so an
operation is delivered and applied exactly once.

Sessions and resets
-------------------

A new session starts only after a die reset. ``session_reset_i`` drops the
link lane in every stage, empties the waiting bits and the pending offer of
``lc_sem_tx``, and suppresses ``tx_valid_o`` in that cycle. When our own die
was the one reset, all of this is already empty. When ``peer_fresh_i`` is
also high the peer has been reset, and in
the same cycle we free every semaphore that the peer holds and remove every
subscription of the peer's die. The local lane in stage ``a + 2`` sees that
state. The freed set is kept and walked one semaphore per cycle over the next
32 cycles through the third notification lane, which checks the local
subscribers only, so the last of these notifications is in ``SEM_PENDING``
34 cycles after the session starts.

A link failure, with or without a link-down timeout, changes nothing here.
The answers and notifications wait in ``lc_sem_tx`` and the transmit queue
until the link resumes the session, and the requester's tracker waits for
them, because ``lc_trk`` never times out a semaphore operation.

Registers
---------

``lc_cfg`` forwards the address block 0x800 to 0xBFF. Reads are
combinational from ``reg_raddr_i``, and an allowed write arrives as a
one-cycle ``reg_write_i`` with its address and data. Addresses in the block
that we do not define read zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
   * - 0x900 + 4i
     - ``SEM_LABEL[i]``, label of semaphore 32 x die + i
   * - 0x980 + 4i
     - ``SEM_STATE[i]``, held, owner and subscriber set, read only
   * - 0xA00 + 8d, 0xA04 + 8d
     - ``SEM_PENDING_LO[d]``, ``SEM_PENDING_HI[d]``, write 1 to clear
   * - 0xA20
     - ``SEM_IRQ_ENABLE``, reset 0xF

Storage
-------

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
   * - Semaphore state (held, owner die and partition, 8 subscriber bits and partitions)
     - 32 x 46 flops
   * - Semaphore labels
     - 32 x 32 flops
   * - Pending bits and interrupt enables
     - 4 x 64 + 4 flops
   * - Waiting answers (bit, domain, response, granted)
     - 128 x 6 flops
   * - Waiting notifications
     - 4 x 32 flops

Decisions
---------

* Two operations per cycle are decided in parallel lanes with forwarding
  rather than in two cycles, so the decision latency is three cycles for
  both.
* Answers to the peer wait as bits per tracker number, notifications as masks
  per domain, and one packet carries every waiting notification of a domain.
* An answer goes before a notification of the same domain, the lowest tracker
  number first.
* The semaphore labels and the pending registers live here, and ``lc_cfg``
  only decodes their block. The partition label copy lives in ``lc_cfg``,
  because it is fed by the label table reads that ``lc_cfg`` already makes.
* Notifications after a peer reset are walked one semaphore per cycle, which
  keeps the flow checks at three lanes of eight.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
     - Use
   * - Time and tables
     - ``time_i``, ``tables_i``, ``part_label_i``, ``die_id_i``
     - Rotation cycles, partition valid bits and labels
   * - Sessions
     - ``session_reset_i``, ``peer_fresh_i``
     - New session, and whether the peer was reset
   * - Local operations
     - ``req_valid_i``, ``req_i``, ``rsp_valid_o``, ``rsp_o``
     - From and to ``lc_trk``, no ready in either direction
   * - Link
     - ``rx_valid_i``, ``rx_pkt_i``, ``tx_valid_o``, ``tx_pkt_o``, ``tx_ready_i``
     - ``SEM_OP`` and ``SEM_NOTIFY`` in, producer 2 of ``lc_sched`` out
   * - Registers
     - ``reg_raddr_i``, ``reg_rdata_o``, ``reg_write_i``, ``reg_waddr_i``, ``reg_wdata_i``
     - Semaphore register block, through ``lc_cfg``
   * - Faults and interrupts
     - ``fault_valid_o``, ``fault_o``, ``irq_domain_o``
     - Fault sources 2 and 3 of ``lc_cfg``, and the per-domain lines

Assertions
----------

The module ends with checks that only semaphores homed here arrive, that a
local operation comes in its domain's rotation cycle, that every operation is
answered exactly three cycles after it arrives and no answer comes without
one, that a failed operation and a busy try-acquire leave the semaphore as
they found it, that a grant only goes to a free semaphore, and that a free
semaphore has no owner. ``lc_sem_tx`` checks that a packet is offered only in
its domain's rotation cycle, that a tracker number never has two answers
waiting, that a refused answer finds its bit clear, and that no empty
notification is offered.

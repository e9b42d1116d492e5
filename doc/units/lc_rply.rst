lc_rply
=======

``lc_rply`` holds the replay buffers of the transmit link and the go-back-N
state of each domain. Every fresh header or data slot that ``lc_sched`` builds
is stored here until the peer acknowledges it. After a nak, a replay timeout
or a resumed session the domain's window is rewound, and ``lc_sched`` resends
its slots in order in the domain's own slots before any new one.

Buffer
------

All domains share one ``lc_ram_1rw`` of ``num_domains * replay_depth * 5``
beats of 128 bits (160 x 128 at full size). A slot occupies five consecutive
words, and slot ``seq`` of domain d sits at word
``(d * replay_depth + seq mod replay_depth) * 5 + beat``. The RAM is used only
through the store and load requests of ``lc_sched``, which come in the five
cycles that belong to the slot being built (from beat 3 of slot s-2 to beat 2
of slot s-1 for slot s). Those cycles belong to one owner at a time, so the
port has no arbiter. A load returns its beat on ``load_data_o`` in the next
cycle and holds it until the next load.

A stored slot is kept as built, so the riding packet of a data slot is kept
and resent with it and needs nothing of its own here.

The window limits a domain's rate. An entry is held from the build of its
slot (beat 3 of slot s-2) until the ack that frees it has been decoded, about
70 cycles with the PHY at 16 cycles each way. Eight entries therefore carry 9
slots per frame, which is why ``lc_cfg`` refuses a switch to a schedule that
gives a domain more than 9 slots (``DomainSlotLimit``).

Window
------

Each domain keeps four sequence numbers and a timer, all reset by ``rst_ni``
and by ``session_reset_i``.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - ``oldest``
     - Oldest unacknowledged slot
   * - ``next`` (``next_seq_o``)
     - Sequence number of the next fresh slot
   * - ``pending`` (``pending_o``), ``resend`` (``resend_seq_o``)
     - A rewind is being resent, and the next slot to resend
   * - timer
     - Cycles left before the replay timeout

The window is ``oldest`` up to ``next - 1``. Its size is ``next - oldest`` modulo
16, and ``window_full_o`` is set at ``replay_depth`` (8). The store of beat 0 of
a fresh slot opens it in the window (``next`` advances in that cycle), well
before the domain's next slot is decided.

A peer acknowledgement (``peer_ack_valid_i`` for domain ``peer_ack_domain_i``)
frees every slot up to ``peer_ack_seq_i`` when that number is inside the
window, and is ignored otherwise. With ``peer_nak_i`` it also rewinds to
``peer_ack_seq_i + 1`` when that number is inside the window after the free.
A nak that leaves nothing to resend is ignored. For example, with slots 3 to 6
unacknowledged, an ack of 4 with nak frees 3 and 4 and resends 5 and 6, while
an ack of 6 with nak frees all four and rewinds nothing.

While ``pending`` is set, ``resend`` advances on every ``resent_valid_i`` of
the domain and ``pending`` drops when it reaches ``next``. Slots opened during
the replay are resent too, because the peer discards them until the rewound
number arrives. An ack that passes ``resend`` moves it to the ack plus one.

Replay timeout and resumed sessions
-----------------------------------

The timer restarts at ``REPLAY_TIMEOUT`` whenever the link is not up, the
window is empty, a replay is pending, a rewind happens or an ack frees a slot.
Otherwise it counts down, and when it runs out the domain rewinds to
``oldest``. A slot stored into an empty window that is never acknowledged is
therefore rewound in the ``REPLAY_TIMEOUT``-th cycle counted from the store of
its beat 0, and a replay that ends without an ack starts a new wait of the same
length.

A slot enters the window only in the cycle after its store, so a
``REPLAY_TIMEOUT`` of 0 acts as 1. The domain then rewinds in every cycle in
which it has unacknowledged slots and no replay pending, and resends its window
over and over until the acks arrive. This costs the domain most of its
bandwidth, but a slot whose resend fails again is still sent once more, which
the receiver needs because it raises only one nak. For example, with a timeout
of 0 a slot stored in cycle 100 is rewound in cycle 101 and resent in the
domain's next slot, whether or not the first copy arrives.

In the first cycle of ``UP`` without ``session_reset_i`` every domain with
unacknowledged slots rewinds to ``oldest`` (a resumed session). A new session
pulses ``session_reset_i`` in that cycle, which empties every window and sets
every sequence number to 0.

``replay_event_o[d]`` pulses once for every rewind (nak, timeout or resume)
that leaves something to resend. In one cycle a session reset wins over a nak,
a nak over a timeout or resume, and a rewind over an advance of ``resend``.

Decisions beyond the specification
----------------------------------

* A nak whose ``ack_seq + 1`` is not an unacknowledged slot rewinds nothing and
  is not counted in ``REPLAYS``.
* The replay timer waits only while nothing is being resent, and it restarts
  after every replay, every freeing ack and every rewind. A timeout of 0
  acts as 1.
* A resumed session rewinds in the first ``UP`` cycle. ``session_reset_i`` in
  that cycle cancels the rewind.
* Slots opened while a replay is pending are resent with it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
     - Use
   * - Control
     - ``time_i``, ``tables_i.replay_timeout``, ``link_state_i``, ``session_reset_i``
     - Timer, resumed-session detection, session reset
   * - Store and load
     - ``store_*``, ``load_*``, ``load_data_o``
     - Beats of ``lc_sched``'s slots
   * - Peer acknowledgements
     - ``peer_ack_valid_i``, ``peer_ack_domain_i``, ``peer_ack_seq_i``, ``peer_nak_i``
     - From ``lc_link``, one per good received slot
   * - Replay state
     - ``resent_valid_i``, ``resent_domain_i``, ``pending_o``, ``resend_seq_o``,
       ``next_seq_o``, ``window_full_o``, ``replay_event_o``
     - To ``lc_sched``, and ``replay_event_o`` to the ``REPLAYS`` counters

``replay_depth`` must be a power of two of at most 8, so that a window never
spans more than half the 4-bit sequence space.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``a_window_depth``
     - No window exceeds ``replay_depth``
   * - ``a_resend_in_window``
     - A pending resend always points inside the window
   * - ``a_store_opens_next``, ``a_store_beats``
     - Beat 0 opens exactly ``next`` into a window that is not full, and beats 1
       to 4 go to the slot just opened
   * - ``a_store_owner``, ``a_load_owner``, ``a_one_access``
     - The RAM port is used only in the owner's build cycles, once per cycle
   * - ``a_resent_pending``
     - A resent report only while a replay is pending

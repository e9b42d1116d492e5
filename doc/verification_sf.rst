Snoop filter testbench
======================

The snoop filter testbench drives one ``lc_sf`` at full size with the default
tables from a model of the home's side of the contract, and compares every
output in every cycle with a reference model written from the ``lc_sf`` unit
page and the Coherence document. Nothing expected is read from the design.

The top level holds two benches, ``u_main`` and ``u_pair``, on one clock and
one calendar. Most tests use ``u_main`` alone. The isolation test drives both
and compares one domain's outputs between them.

Structure
---------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/sf/tb_sf.sv``
     - Top: clock, calendar, test selection, paired-run comparison, the tests
   * - ``dv/sf/lc_sf_tb_bench.sv``
     - One ``lc_sf``, its home stimulus, reference model and scoreboard
   * - ``dv/sf/lc_sf_tb_pkg.sv``
     - Reference model class and home stimulus class
   * - ``dv/sf/tb.f``, ``dv/sf/tests.txt``
     - File list and test list

Build and run from the repository root with ``make test-sf``, or by hand:

.. code-block:: text

   verilator --binary --timing --assert -j 2 -Wno-fatal --x-assign unique \
       --x-initial unique -f rtl/lc_bridge.f -f dv/sf/tb.f --top-module tb_sf \
       -Mdir build/sf/obj
   build/sf/obj/Vtb_sf +test=sf_random_1 +seed=11 +verilator+rand+reset+2

Every test prints ``TEST PASSED <name>`` or ``TEST FAILED <name>: <reason>``
with the first mismatch, and ends in ``$fatal`` on a failure. Measured values
go on lines that start with ``figure:``. A watchdog fails a test that runs
past 150,000 cycles (100,000 for the sweep tests, 200,000 for
``sf_random_sweep``). Adding ``+trace`` prints every request, action, event,
label and sweep start.

Calendar
--------

The top drives ``time_i`` as ``lc_lctl`` would: an 80-cycle frame of 20 turns
of 4 cycles, with slot, beat, turn, turn cycle and epoch derived from the
frame cycle. The random tests hold the calendar (``run`` low) for 1 to 8
cycles with a chance of 2 in 1,024 per cycle. The counters stand still while
``run`` is low.

Home stimulus
-------------

The home keeps a queue of operations per domain. In a cycle with ``run``
high it offers the first queued operation of the turn's owner that the turn
cycle allows (reads in 0, write-backs and dirty writes in 1, evicts and
recalls in 2). A refused operation goes to the back of its queue, and a
cancelled one to the front, to be offered again in a later turn.

A write-back or evict first places its hold, and is offered only from the
cycle after. Peer holds use the tracker slots of the domain's groups, local
write-backs the slots 128 + 4d to 131 + 4d, and orphaned write-backs the
slots 144 + 4d to 147 + 4d. The home numbers its orphan slots differently
(26 per domain), which does not matter to ``lc_sf``. Each domain has
one hold port in every other cycle, alternating between the two ports. Events
take the free event ports in turn, several per domain in one cycle. In the
paired runs each domain instead sends at most one event per cycle, on a port
that rotates with the cycle count, so the timing of one domain's holds,
releases and events never depends on another's traffic.

The label result is returned exactly three cycles after each start. Cycles
without a start carry a random label, which the unit must ignore.

Events follow the table as the reference model holds it. When a flag rises,
its event is given a random delay: a local answer for ``local_snoop``, a
peer answer for ``peer_snoop``, a done for ``rsp_pending`` once no snoop is
out, and a write done for ``write_busy``. An entry gives at most one dirty
answer, and a peer answer to a snoop (not a probe) has ``miss`` set one time
in three. ``write_needed`` queues a dirty write of the entry. A held
write-back is released with its write done, and a held evict after its
action. A back-invalidation that ``back_inv_o`` offers is taken in about
half of the cycles it is ready, from a generator of its own.

In the random tests half of the dirty peer answers and half of the write
done events of peer write-backs carry ``confirm``. The home raises
``confirmed_i`` for such an entry up to 160 cycles after the flag shows in
the model's table. In ``sf_random_sweep`` a domain holds a fifth of its
confirmations back in the 3,000 cycles before its peer reset, and those
entries stay open until the sweep start clears the flag. Three quarters of
the local write-backs have ``after_peer`` set. Half of them come in a pair
with a peer write-back of the same line, whose hold is placed first while
the local write-back is queued ahead of it, so the local one is offered
while only the peer hold exists.

Each domain draws from its own random generator, so a domain's stimulus is a
function of the seed and of that domain's own results only. The paired runs
rely on this.

Reference model
---------------

The model keeps the filter per set and way, the table of every domain, the
holds, the victim pointer and answer buffer count of each domain, the
operations in stages 1 to 3, the state of the sweeps and the drain walk of
each domain (its draining ways, the set it has reached and the ways
drained). In each cycle it
first predicts the outputs from the state of that cycle, then moves to the
next state. Within a cycle the stage 3 write is applied before the stage 1
decision, which is the forwarding of the contract. The write of the
operation in stage 2 is not visible to stage 1.

The scoreboard compares in every cycle:

.. list-table::
   :header-rows: 1

   * - Output
     - Check
   * - ``start_o``
     - ``started`` always, ``busy`` and ``full`` where the contract gives them, ``htn`` of a start
   * - ``cancel_valid_o``, ``cancel_o``
     - Every cycle, every field
   * - ``back_inv_valid_o``, ``back_inv_o``
     - Every cycle, every field of a valid one
   * - ``act_valid_o``, ``act_o``
     - Every field, except ``filter_old`` of an operation without filter access, ``filter_new`` without a write and the victim fields without a victim
   * - ``entry_o``
     - ``valid`` of every entry. For a valid entry the line, kind and all flags (the back-invalidation marks among them), and for entries other than back-invalidations also operation, source and recovery, with ``denied`` and ``writable`` after stage 3
   * - ``query_o``
     - Two random lookups per cycle, aimed at lines in the table and the holds
   * - ``init_done_o``, ``sweep_busy_o``
     - Low until the last sweep turn and high after it plus 8 cycles, and the reverse for a sweep
   * - ``drained_o``
     - Every cycle, every way

The model keeps an entry open while ``confirm`` is set, and refuses a
request with ``after_peer`` as busy while a hold of its line and domain sits
in one of the slots 0 to 127. Holds in the local and orphan slots do not
count for that rule.

Decisions the contract leaves open are taken as follows. Refusals before
``init_done_o`` and in a sweep are checked only as not started. A cancelled
read's entry is free from the next cycle. The victim pointer moves past a
victim even when the read is cancelled. An answer buffer that a dropped
operation gives back after the peer reset has cleared the count leaves the
count at zero. The home offers no operation of a domain from its
second-to-last sweep turn until 8 cycles after the last one, and none at all
in the same window of the initialization sweep. Tests place sweep starts in
cycles without an offer of the domain and without a read-shared in stage 1.
The home gives an entry at most one event with ``confirm``, only to a dirty
peer answer or the write done of a peer write-back, and never in a sweep
start cycle of the domain, where a set and a clear of the flag would meet.
``confirmed_i`` is raised only for an entry that shows ``confirm``, because
the unit asserts that.

The drain bits of the bench's tables change only at the point where the
model steps, so the unit and the model see a new value from the same cycle.
The owners of the ways stay at their defaults.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 60 8

   * - Test
     - Stimulus and checks
     - Seed
   * - ``sf_init``
     - Reads, a write-back and an evict offered from reset, and a sweep start before ``init_done_o``. All refused until the initialization sweep ends, the sweep start ignored, then all start. Recalls read back ``I``, ``S`` and ``U``
     - 1
   * - ``sf_decision_local``
     - Domain 1. Every local read with the filter at ``I``, ``S`` and ``U`` (set up by peer reads), allowed with and without write permission and denied, in and out of recovery, each followed by a recall that reads the filter back. Recalls and local and orphaned write-backs in every state. Every combination must reach stage 3, and dirty answers lead to dirty writes
     - 2
   * - ``sf_decision_peer``
     - Domain 2. Every peer read in every filter state, allowed, without write permission and denied, in and out of recovery. Peer write-backs and evicts in every state, allowed and denied, in and out of recovery
     - 3
   * - ``sf_busy_full``
     - Reads, a write-back, a recall and an evict on a line with an open entry, and a read on a held line, refused as busy until the line is free. A hold placed in the cycle its line starts. A table filled to two free entries, then a peer read and a write-back in one turn (refused full behind the read), a peer read with one free entry and a local read with none
     - 4
   * - ``sf_victim``
     - Domain 0, one set. Victims in a full set, a denied read keeping its victim's way, a cancel on a held victim and on a victim line started in stage 0 in the same cycle, retried until it starts
     - 5
   * - ``coh_victim_busy``
     - Domain 0. Every way of a full set has an open local read, and a peer read is cancelled at each try until the reads close
     - 6
   * - ``coh_filter_back_to_back``
     - Domain 1 in consecutive turns. A write-back in turn cycle 1 frees a way that a read three cycles later must see, an evict in turn cycle 2 one that a read two cycles later must see (no victim expected in either), and a read, write-back and evict of one set in one turn
     - 7
   * - ``sf_sweep``
     - Domain 1. A peer reset with a read in stage 2, then peer operations refused and local operations seeing ``I`` during the sweep, a second reset with a read in stage 3, and recalls after the sweep. Domain 0 keeps its ``U``
     - 8
   * - ``sf_isolation``
     - For each domain d, paired runs with d's stimulus equal in both, other domains on the same sets and lines at other rates and seeds, and a peer reset of another domain in ``u_pair`` only. d's requests, ``start_o``, ``cancel_o``, every field of ``act_o``, its table and ``sweep_busy_o`` equal in every cycle
     - 9
   * - ``sf_random_1`` to ``sf_random_4``
     - 40,000 cycles of random operations on three sets and six tags, the same lines in every domain, 10% denied, recovery toggled, calendar holds, confirmations and ``after_peer`` as above, then every queue and table drained. An entry closed by ``confirmed_i`` and a write-back refused for a peer hold must be seen
     - 11 to 14
   * - ``sf_random_crowded``
     - As above over 60,000 cycles with five times the rate, 40 tags on eight sets and answers up to 1,200 cycles late, so tables fill and victims are busy
     - 18
   * - ``sf_random_sweep``
     - As above over 60,000 cycles, with a peer reset of each domain in turn, started in its turn cycle 3. At least one held confirmation must be cleared by a sweep start
     - 15
   * - ``coh_answer_buffers_full``
     - Domain 2, events held back. Two local read-shared of ``U`` lines send snoop-shared, the third sends snoop-invalidate
     - 16
   * - ``sf_answer_buffers``
     - Domain 1. Local read-shared of ``U`` lines, allowed and denied, giving the buffer back on a clean answer, a miss and a write done. Then a peer reset with one buffer held and one taken by a read in stage 2, after which two snoop-shared fit again
     - 17
   * - ``sf_drain``
     - Domain 1 drains ways 3 and 4, which hold two lines in each of three sets. The walk waits on a line with an open transaction, a peer read into a full set takes its victim from the other ways, and exactly the six lines are back-invalidated. Adding way 5 restarts the walk while ways 3 and 4 stay drained, and clearing the bits clears ``drained_o``
     - 19
   * - ``sf_confirm``
     - Domain 1. A dirty peer answer taken as ``M`` with ``confirm`` leaves the entry open on that flag alone, a local read and a peer write-back of the line are refused busy until ``confirmed_i``, and both start after it. A local write-back without ``after_peer`` starts beside a peer hold of its line, one with it is refused until the hold is released, and one beside an orphan hold and another domain's peer hold starts at once. Last, a peer write-back waits with ``confirm`` until a sweep start frees it, and a local read refused on its line then starts
     - 22
   * - ``sf_drain_random``
     - 96,000 cycles of random operations on three low sets in every domain with calendar holds, while the drain bits of ways in all four domains change every 12,000 cycles. At least three walks end, with busy lines and 12 or more back-invalidations
     - 20

We ran ``sf_packed_words`` once on a copy of the RTL in which stage 2 of
``lc_sf_filter`` does not merge the write of stage 3 into its word. It
failed on the unit's word assertion, and with assertions off
(``+verilator+noassert``) on the reference model, where the write-back of
the first read's line came back as untracked three steps later.

We also ran ``sf_confirm`` once against each of three broken copies of the
reference model: one that closes an entry with ``confirm`` set, one that
ignores ``after_peer`` and one whose sweep start leaves ``confirm`` set. Every
run failed on the scoreboard, at the entry's ``valid``, at ``start_o`` of the
write-back and at the entry's flags.

Limits
------

A domain without ways is not tested, because the default tables give every
domain at least three. Offers outside the allowed turn cycle and events for
idle entries fire the unit's own assertions and are not tested. Peer
operations of a domain are not offered near the end of its sweep, so the
exact cycle of the first accepted one is not checked.
The home gives ``confirm`` only where the real home does, so a clean peer
answer, a local answer or a done event with ``confirm`` set is not tested.

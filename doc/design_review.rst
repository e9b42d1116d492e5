Design review
=============

The plan of the bridge was reviewed before design work by reviewers who had
only the requirements and the plan, and a second set of cases was raised
later against the same plan. Each row gives the failing case as it was shown,
its severity, the fix now in the design or the reason for none, and the test or
run that covers it. "Not yet covered" means the part is not built or the test
does not exist yet, and the README's known-issues list carries it.

Ordinary operation
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A 256-beat write burst of one domain fills its trackers, ``WREADY`` drops for hundreds of cycles and every other domain's W beats wait behind it
     - High
     - Per-domain staging of 65 line entries. An AW is accepted only when its domain can stage a whole maximum burst, so W beats of an accepted burst are never stalled
     - ``max_burst`` (paired systems, other domains compared every cycle)
   * - A snoop from the peer reaches the cluster before the data response it should follow, so the cluster answers "not present" and the peer reads stale memory
     - High
     - Coherent responses are tagged and never held for ID order, and a snoop from the link is issued only after every earlier coherent response of its domain has been delivered
     - ``coh_snoop_overtakes_response`` at the top level, and the same rule in the Murphi protocol model
   * - The memory holds ``ARREADY`` low in one domain's turn and the next domain's AR leaves late
     - Medium
     - The memory must hold its ready signals high, the outstanding bound is stated, and each line's AW and W beats leave inside one window
     - Memory model assertions in every top-level test
   * - Two try-acquires of one semaphore in the same turn answer at different latencies
     - Medium
     - Semaphores get their own path that takes every operation on arrival and answers after a fixed time
     - ``sem_latency`` (every arrival phase, alone and under contention from both dies and other domains, against the latency formula), ``sem_basic`` (operations meeting at the home in one cycle)
   * - A denied coherent request answers at memory time while an allowed one waits for a snoop
     - Medium
     - Every snoop answer is used at a fixed bound, and a denied request runs the same path with its state changes suppressed and probes instead of snoops
     - ``coh_deny_timing`` (paired runs, allowed against denied, each coherent request kind, with and without a peer copy). Non-coherent denial timing: ``label``

Limits, errors and mode changes
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A die resets, trains with the same generation count as before, and the survivor resumes with stale sequence numbers, so both sides nak for ever
     - High
     - A fresh bit set by reset and a session number in the training slots. A fresh peer forces a new session
     - ``reset_die0``, ``reset_die1``, and ``link_fresh_peer`` in the link testbench
   * - After a peer reset the survivor keeps copies of the reset die's lines that nobody tracks
     - High
     - Unacknowledged write-backs are resent in the new session, and the reset die snoops the survivor on every coherent access until software reports recovery
     - ``coh_peer_reset_answer_written``, ``coh_recovery_done_crosses_snoop``, ``coh_recall_in_recovery``, ``coh_reset_die0``, ``coh_reset_die1``, ``coh_home_reset_after_shared_snoop``, ``coh_home_reset_dirty_answer`` and ``coh_orphan_meets_clean_answer``
   * - A link-down timeout frees a tracker number while its old transaction is still alive, and the old response later completes a new request
     - High
     - A timeout forces a new session on both sides, timed-out numbers stay out of use until it is established, and the home drops old-session responses
     - ``link_timeout`` in both testbenches
   * - Handing trackers or filter ways to another domain "once empty" leaks the loser's traffic and may never finish
     - High
     - Two-step handover at two epochs, with a drained status and a refused commit when not drained. Tracker groups drain as their requests complete, and filter ways through a walk that back-invalidates their lines in the losing domain's home turns
     - ``handover`` (commit refused while the group is in use, taken once drained, and the gaining domain's port trace compared in paired runs that differ only in the losing domain's traffic), ``switch_directed``. For filter ways ``sf_drain`` and ``sf_drain_random`` in the snoop filter testbench, and ``handover_ways`` (drained and not drained, with the peer holding lines) and ``handover_ways_isolation`` (the gaining domain's trace in paired runs) at the top level
   * - A write-back denied after a page tag change drops the last copy of a dirty line
     - High
     - A tag write to a coherent page recalls its lines before the new tag applies
     - ``coh_tag_change_in_flight``, ``coh_recall_in_recovery``, ``coh_recall_read_unique_wb``, and ``make test-recall`` for the sequencer alone
   * - A switch that takes a coherent region or permission away leaves a dirty copy whose write-back the new tables deny
     - High
     - A region recall takes the peer's copies of the region from the snoop filter and holds new coherent requests to it until the switch epoch. The arm is refused (reason 6) when a coherent region of this home changes without a completed recall
     - ``switch_revoke_dirty``, and ``make test-recall`` for the sequencer with ``lc_cfg`` (each refusal, release, the end of the hold)
   * - Two dies with different schedules keep passing the CRC and deliver slots to the wrong domain
     - Medium
     - The CRC seed includes the slot's owner, and training carries the schedule
     - ``link_schedule_mismatch`` in the link testbench

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - 64-line bursts cannot fit in 24 to 48 trackers (same fault as the first row, found by arithmetic)
     - High
     - Same fix
     - ``max_burst``
   * - Coherent reads from the peer need two non-memory home cycles per line against one per turn, capping domain 0 at about 2 lines per frame
     - High
     - The local snoop answer is part of the read's own pipeline, and evicts complete on link acknowledgement
     - ``coh_perf_throughput`` with an eviction behind every grant. It fails in domain 1 only: domains 0 to 3 reach 100%, 94%, 99% and 100% of k/80 with riding header packets (known issue, see the Coherence document)
   * - Semaphore latency measured from the home turn hides up to 40 cycles of turn wait for domain 3
     - Medium
     - Latency is given at the port as a function of arrival phase
     - ``sem_latency``, ``sem_isolation``
   * - The CRC penalty ignores go-back-N knock-on and the phase between dies
     - Medium
     - The bring-up fixes the phase between the dies to the PHY delay, and the penalty is measured per domain at that phase
     - ``link_crc_penalty`` (link testbench), ``perf_crc_d0`` to ``perf_crc_d3`` and ``perf_crc_slot6``

Second review of the plan
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A write-back frees its tracker on link acknowledgement, the home falls behind, and a reused tracker number overwrites a line the home has not yet written
     - High
     - Non-coherent writes hold their tracker until the home's answer, which comes after the memory's B response. A write-back or evict keeps its tracker number until the home returns it, after the write or merge
     - ``coh_wb_tracker_reuse``. Write-back and evict tracker numbers are held until the home returns them in ``COH_DONE``
   * - On the home die, a snoop for a peer request misses a line whose grant to the local cluster is still waiting for its response turn, giving two writers
     - High
     - The home keeps a line's transaction open until the local response is delivered, and a local write-back blocks its line from hand-over until its B
     - ``coh_local_grant_vs_peer_snoop``, ``coh_local_wb_vs_peer_snoop``
   * - ``WREADY`` is always high, so W beats sent before their AW is accepted land nowhere
     - High
     - ``WREADY`` is high only while an accepted AW still has beats to come
     - The top-level cluster model checks this ``WREADY`` rule every cycle of every test, and ``w_before_aw`` drives W beats before AWVALID and before the AW is accepted
   * - A coherent request for an already recalled line of a page is granted under the old tag during the recall, and its later write-back is denied
     - High
     - New coherent requests to every page of the tag word are held from the start of its recall until the new word is written
     - ``coh_recall_read_unique_wb`` and ``coh_tag_change_in_flight``
   * - A tag write that waits for a recall makes the APB latency depend on another domain's traffic and can hang while the link is down
     - High
     - Tag writes complete in a fixed time (at most 16 cycles). The recall runs in the background with ``RECALL_STATUS.tag``, and further tag writes are refused until it ends
     - ``apb_timing`` measures every APB transfer against the bound in paired runs with and without traffic and in each link state. ``apb_timing_bringup`` measures them while die 1 comes up alone. ``apb_timing_recall`` measures tag writes that start a recall and tag writes refused while it runs, in paired runs and each link state
   * - A new session drops dirty data that is still in a replay buffer as a snoop response
     - High
     - Write-backs and answers not yet sent are kept and resent in a new session. A dirty answer already sent and not yet acknowledged is not kept, because ``lc_trk`` does not see the link acknowledgements
     - ``coh_session_timeout_dirty_answer``. It fails on that answer (known issue)
   * - Coherent read-shared with a filter eviction behind every grant needs a data slot for the grant and a fifth of a header slot for the back-invalidation, so a domain reaches only about 85% of k/80 however the home schedules its packets
     - High
     - A data slot's beat 0 also carries the next header packet of the domain's stream in a 42-bit short form, which every packet but ``WMASK`` and ``SEM_NOTIFY`` has. The home puts a waiting snoop right behind a data response, so the back-invalidation rides in the grant's slot
     - ``coh_perf_throughput`` (every grant back-invalidates one of the domain's own lines), ``link_rider_errors`` in the link testbench, and ``a_sched_open`` in ``make formal``
   * - A CRC error hits a data slot whose riding packet is the snoop the peer waits for
     - Medium
     - None needed. The riding packet belongs to the slot, so the slot is nakked and resent whole, and go-back-N keeps it ahead of later packets
     - ``link_rider_nak`` (one corrupted riding packet per domain and direction against an error-free paired run, at most 160 cycles later)
   * - Eight replay entries, each held about 70 cycles from slot build to its ack, carry 9 slots per frame, so a domain given 10 or more slots cannot reach 95% of k/80 (domain 1 at 10 slots measured 90%)
     - Medium
     - No domain may hold more than 9 slots. An arm for a schedule that gives a domain more is refused with PSLVERR and reason 7
     - ``perf_throughput`` (the refused arm for 10 slots, and domain 1's reads and writes at 9 slots)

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
     - ``sem_latency_p0`` to ``sem_latency_p3`` (every arrival phase, alone and under contention from both dies and other domains, against the latency formula), ``sem_basic`` (operations meeting at the home in one cycle)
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
     - The timeout ends no session. A timed-out number stays out of use until its late response has arrived and been dropped, or the peer die resets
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
   * - A label or partition switch takes a read or write permission on a coherent region away from a partition, and a dirty copy held under the old label is denied at its write-back, because the hardware left the region recall to software
     - High
     - The arm is also refused (reason 6) when a partition that reaches a coherent region of this home changes its partition entry or label, or loses a read or write permission through any label entry, unless a completed region recall holds the region. ``lc_cfg_revoke`` keeps per-partition counts of revoking label entries, updated from each label write, so the arm needs no search of the label table
     - ``switch_revoke_refused`` (label and partition switches with dirty lines on both homes, refused without the recalls, on one die when only the other has recalled, and taken with both) and ``switch_grant_only`` (a label switch that only grants, and a partition made valid, taken without a recall). ``switch_revoke_dirty`` recalls before each revoking switch and its restore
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
     - ``coh_perf_throughput`` with an eviction behind every grant: 100% of k/80 in every domain with riding header packets
   * - Semaphore latency measured from the home turn hides up to 40 cycles of turn wait for domain 3
     - Medium
     - Latency is given at the port as a function of arrival phase
     - ``sem_latency_p0`` to ``sem_latency_p3``, ``sem_isolation``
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
     - Only a die reset starts a new session, so a link failure drops nothing and replay delivers the answer. For a home die reset the port holds every dirty answer until its slot is acknowledged and sends it as an orphaned write-back
     - ``coh_session_timeout_dirty_answer``, ``coh_home_reset_dirty_answer``
   * - A packed filter word loses an entry written between its read and its write-back. A peer read allocates a way in one set, a write-back of a neighbouring set in the same word and way follows one cycle behind, and its word, read before the allocation, writes the new line back as empty, so the home stops snooping a die that holds it
     - High
     - A word holds neighbouring sets of one way, so it carries one domain's entries only. Each operation reads the word in stage 0 and merges every filter write made before its own write-back, and a denied, cancelled or dropped operation writes nothing
     - ``sf_packed_words`` in the snoop filter testbench, with operations on sets of one word one, two and three cycles apart, denials and a cancel, against the reference model. The unit also asserts that a word write leaves the word's other entries as written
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

Sessions that resume after a timeout
------------------------------------

A link-down timeout used to start a new session, which dropped the replay
buffers and every coherent message in them. The plan was changed so that only
a die reset starts a new session, and the changed plan was reviewed again.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A link-down timeout starts a new session, and a home snoop, a grant, a done packet or an answer written still in the replay buffer is lost, so a coherent request never completes
     - High
     - A timeout completes only the non-coherent requests to the peer with SLVERR. The next link-up resumes the session, and replay delivers every packet of both dies once and in order
     - ``resume_coh_outage_d0`` and ``resume_coh_outage_d1`` (random coherent traffic on both dies, the link lost past the timeout from each side), ``resume_short_outage``, ``resume_noncoh_timeout`` (SLVERR at the timeout, late responses dropped, tracker numbers reused only after them), ``coh_session_timeout_dirty_answer``, ``link_timeout`` in both testbenches, and the ``protocol_outage`` run of ``make model`` (an outage with resume and slot loss in both directions)
   * - A try-acquire answered SLVERR at the timeout is delivered by replay after link-up and granted, and the late grant is dropped, so the semaphore stays held by nobody until a die reset
     - High
     - Semaphore operations, like coherent requests, have no timeout and wait for the link
     - ``resume_sem_outage``, and ``sem_peer_reset`` (a remote try-acquire and a local release decided as the link falls, held past the timeout, each completing once with its true result, and the release's notification delivered after link-up)
   * - A read-unique delivered to the peer before it resets, or a home transaction waiting for the reset peer's snoop answer, waits for ever
     - High
     - Already in the specification. At the new session the requester completes coherent reads and upgrades with SLVERR, state ``I`` and no data, and the home completes transactions waiting on the reset peer as if it had answered miss
     - ``resume_peer_reset_inflight`` (a read-unique delivered to the peer and a home snoop in flight at the reset), ``coh_peer_reset_snoop_d0`` and ``coh_peer_reset_snoop_d0_p1`` (each request kind with its peer snoop outstanding at the reset, two of the four kinds in each), ``coh_reset_die0``, ``coh_reset_die1``
   * - A page tag recall with a fixed end time cannot hold while the link is down, and a write-back queued behind the dead link arrives after the new tag and is denied
     - Medium
     - Already in the specification. The recall ends only when every snoop of the recall has been answered, and the write-back precedes the answer in the domain's stream, so it is taken under the old tag
     - ``resume_recall_wb`` (a remote dirty line written back as the link drops past the timeout during the recall of its page), and ``coh_tag_change_in_flight`` for the recall itself


Agreement of the two dies' tables
---------------------------------

A later review looked at what happens when the two dies end up with
different tables, for example after a switch that one die takes and the
other refuses, and at how software configures a die on its own.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A switch moves slot 10 from domain 2 to domain 3, and a CRC error hides die 0's control word from die 1, so only die 0 switches. Only slot 10 then fails its CRC, never 16 slots in a row, so the link stays up, no later control word is intact, and domains 2 and 3 replay for ever
     - High
     - The same slot index failing its CRC in two consecutive receive frames takes the link down. Training then reports the schedule mismatch (reason 0), and a local switch on the die that refused brings the schedules together
     - ``agree_slot_one_sided`` (the one-sided switch of slot 10 under traffic, the link down and training with the mismatch, the fault entries on both dies, and the local switch after which every request completes with its data and slot 10 carries domain 3 both ways)
   * - Counting the switches each die has taken does not tell whether the tables agree. After a one-sided switch the counts read n + 1 and n, a switch on both dies to mend it gives n + 2 and n + 1, and a die reset sets one count to zero, so the counts never come back into step
     - High
     - The dies compare the tables themselves. Each control word carries a checksum of the die's active must-match tables (schedule, regions and partitions), and both dies compare the two checksums at the end of every intact period, with ``STATUS.table_mismatch`` and a reason 8 fault while they differ. The switch word also carries the checksum of the shadows, so a switch whose shadows differ between the dies is refused on both (reason 9)
     - ``agree_region_one_sided`` (a region entry switched on one die only, the reason 8 fault and interrupt within the bound with the link up, requests the two dies classify differently, and a switch on both dies that clears the mismatch)
   * - Die 1 writes back a modified line homed on die 0 just before die 0 resets. In the new session die 1 sends the write-back again and die 0's home holds it while ``HOME_CTRL.enable`` is low, but a read of the line from die 0's own cluster is not held and returns the old memory data
     - High
     - While ``HOME_CTRL.enable`` is low, no local access overtakes a held write or write-back from the peer to the same line
     - ``agree_reset_held_wb`` (two trials, the write-back sent again in the new session, a local read presented 3,000 cycles before enable, and the read's data checked against the last write). It also passes on the design without the hold, so the case it builds may not be the one that fails. ``agree_reset_held_sweep`` (the link held down through die 0's sweep and table writes, the local read accepted before die 1 sends the write-back again, and enable set after the write-back has arrived)
   * - A switch moves a partition to another domain while one master has writes outstanding. A write with ID 3 accepted before the epoch and one accepted after it go through trackers and memory write IDs of different domains, so the second can reach memory first
     - Medium
     - The specification requires that a partition whose domain changes has no request outstanding at the epoch. We chose a rule for software over a hold in hardware, because a hold would let one domain's traffic set the time of another domain's switch
     - None, since the rule is one for software
   * - A lock on direct writes that follows ``HOME_CTRL.enable`` stops locking when software clears the bit, and a die cannot change the tables that only it uses without arming the peer as well
     - Medium
     - The first setting of ``HOME_CTRL.enable`` locks direct writes of every shadowed table until a die reset. A switch whose must-match shadows equal the active tables changes only the die's own tables, and that die arms and takes it alone
     - ``agree_direct_write_lock`` (a first configuration by direct writes, then refused direct writes with enable set and cleared again, page tags through their recall, and the lock ended by a die reset) and ``agree_one_die_switch`` (die 1's home calendar switched by die 1 alone under traffic)

Resends after a home die reset
------------------------------

A reading of the landed design against the single-writer rule found that the
data a surviving die sends again after a reset of the home die could be older
than a write the home had made in between.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Die 1 writes back line L (version 1), homed on die 0, and die 0 writes it to memory. The link goes down before die 1 receives the ``COH_DONE``. Die 0's cluster takes L, writes version 2 and writes it back. Die 0 then resets, die 1 sends its write-back again in the new session, and memory ends with version 1. The same holds for a dirty snoop answer that die 1 keeps until its slot is acknowledged or until ``ANSWER_WRITTEN``, and for a snoop miss that hands a held write-back's data to die 0's cluster
     - High
     - A home keeps the transaction that took the peer's data open until the link has acknowledged the slot carrying its confirmation (``COH_DONE``, ``ANSWER_WRITTEN``, or for any other dirty answer the next new slot of the domain), so nothing else happens on the line until the peer has dropped its copy. A local write-back also waits while a peer write-back of its line is held
     - ``coh_resend_wb_d0``, ``coh_resend_wb_d1``, ``coh_resend_dirty_answer`` and ``coh_resend_merged_wb`` at the top level, the confirmation steps of ``home_coh``, ``sf_confirm``, and the resend run of the Murphi protocol model

Confirmations and link capacity
-------------------------------

A throughput measurement of the confirmations above found that they took
link capacity that the riding header packets need.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A stream of read-uniques from the peer whose grants each back-invalidate a line that the peer holds modified. Every dirty answer got its own ``ANSWER_TAKEN`` header packet, which rode in the grant's data slot in place of the victim's ``SNP_INV``, so the snoops needed header slots of their own and the domains reached 68% to 85% of k/80
     - High
     - Any new slot of the domain built after the home takes the answer carries the acknowledgement of the answer's slot, so the home waits for the acknowledgement of that slot. It sends ``ANSWER_TAKEN`` only when the domain has built no new slot for 80 cycles while such an answer waits
     - ``coh_perf_dirty`` and ``coh_perf_dirty_d0d3`` and the confirmation steps of ``home_coh``
   * - The same stream in domains 1 and 2, which have more trackers than the loop needs. Reads filled the requester's transmit queue whenever no answer was ready, so answers went in back to back, their data slots left without a rider and the reads took header slots of their own (83% and 92% of k/80)
     - Medium
     - While the port owes a domain an answer after a dirty one, ``lc_trk`` holds the domain's reads for the rotation cycle right after a data packet, where a read at the remote list's head goes ahead of the answers and rides in that packet's slot
     - ``coh_perf_dirty`` (every domain at 100% of k/80), and ``coh_perf_throughput`` for the clean answers that the hold leaves alone


lc_bridge top-level verification
================================

The top-level testbench places two ``lc_bridge`` instances, die 0 and die 1,
on one clock with separate resets, and joins them through a PHY model. Each
die has its own cluster model, memory model and APB master. A transaction-level
reference model of the two-die system, written from the interface
specification only, predicts every response, and a scoreboard compares what
the ports deliver against it. The testbench can hold two complete two-die
systems in one simulation, which is how the paired runs of the isolation,
label and CRC tests are made: both systems see the same clock, reset and
configuration, and the comparison of a domain's port activity happens in
every cycle.

Testbench structure
-------------------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``lc_tb_pkg.sv``
     - Transactions, the reference model, the scoreboard, traffic generators and the per-system environment
   * - ``lc_tb_system.sv``
     - One two-die system: both bridges, the PHY, each die's models, the per-domain port trace and the reset checks
   * - ``lc_tb_axi_master.sv``
     - Cluster model on the AXI4 slave
   * - ``lc_tb_coh_pkg.sv``
     - Coherent reference model and the MESI agents of each die and domain
   * - ``lc_tb_coh_cluster.sv``
     - Cluster model on the coherent port: requests, responses, snoops and snoop answers
   * - ``lc_tb_coh_tests.sv``
     - Coherence tests
   * - ``lc_tb_mem.sv``
     - Memory model on the AXI4 master
   * - ``lc_tb_phy.sv``
     - PHY model with link monitor and bit error injection
   * - ``lc_tb_apb.sv``
     - APB4 master with the partition ID sideband
   * - ``lc_tb_sem_pkg.sv``
     - Semaphore reference model, the port latency formula and the latency probe
   * - ``lc_tb_sem_tests.sv``
     - Semaphore traffic generator and the semaphore tests
   * - ``lc_tb_reconf_tests.sv``
     - Table switches at epochs, the tracker group handover and the fault log tests, with the model's switch decision
   * - ``lc_tb_reconf2_tests.sv``
     - Filter way handover, APB timing around page tag recalls and switches that revoke a coherent permission
   * - ``tb_top.sv``
     - Clock, the two systems, the paired comparison and the tests

Every model drives its outputs on the falling clock edge and samples on the
rising edge, so a sample always sees the values the bridge registers. All
random choices come from ``$urandom`` seeded by ``+seed``, and each traffic
stream (one die, one domain) draws from its own generator. A stream therefore
makes the same requests whatever the other streams do, which the paired runs
rely on.

Models
~~~~~~

The cluster model keeps a request queue per domain and kind (read, write,
coherent). It presents the head of a queue only when the domain's can-accept
flag is set, holds every response ready high and sends W beats, in AW order,
from the cycle after the AW is accepted. It asserts the cluster rules of the
specification: flags obeyed, ready held high, ``AxREADY`` equal to the flag
of the presented domain, ``WREADY`` high exactly while accepted bursts still
owe beats, and one AXI ID never used by two domains (the domain sits in ID
bits 7:6). In free mode the channels are shared round-robin among domains.
For paired runs it works in windowed mode instead, where the AR and coherent
channels belong to domain ``cycle mod 4`` and the AW and W channels to one
domain per window (72 or 264 cycles), a burst starting only if its W beats
end inside the window. Without this the cluster itself would pass one domain's
traffic into another domain's timing, because AXI4 W beats carry no ID.

Two departures from these rules can be switched on by a test. With response
stalls, each die's ``RREADY`` and ``BREADY`` drop at random for 1 to 3 cycles
or, in a set share of the stalls, for 50 to 500 cycles, and a test can also
hold either ready low on one die until it releases it. The model then takes R
beats and B responses only on the handshake, checks that a waiting beat or B
stays on its channel unchanged until it is taken, and counts runs of stall
cycles (valid high, ready low) per channel. With early write data, the next
burst of a chosen domain is picked before its flag is set, its first W beat is
presented at once and ``AWVALID`` follows after a random delay and only under
the flag, so the beat waits with ``WREADY`` low. A beat taken before its AW is
accepted is an error.

The coherent side of the cluster model can stall too. With coherent stalls,
``coh_rsp_ready_i`` and ``coh_snp_ready_i`` drop at random for 1 to 3 cycles
or, in a set share of the stalls, for 20 to 200 cycles, and a test can hold
either one low on one die. The model then takes a coherent response, and
applies a snoop to its MESI state, only on the handshake, answers a snoop
within the bound counted from that cycle, checks that a held response or
snoop stays unchanged, checks the rotation phase only of a snoop's first
offer, and counts stall runs per channel.

The memory model holds ``ARREADY``, ``AWREADY`` and ``WREADY`` high, answers
the first R beat and the B response 100 cycles after the address (a test can
shorten this on one die), and keeps a sparse store of 16-byte words whose
unwritten contents are a hash of die and address. A write's W beats are
collected and the whole line is stored when the last beat arrives, so a burst
that a die reset cuts short leaves the line as it was. It asserts the memory
rules: one aligned four-beat INCR line per request, addresses inside ``MEM_BASE``
plus the window, W beats in the four cycles starting with the AW, at most 256
reads with distinct IDs, at most 64 writes and 16 per domain, and ``RREADY``
and ``BREADY`` high out of reset. An optional jitter mode adds 0 to 12 cycles
and interleaves R beats of different IDs. Lines can be marked to answer
SLVERR. It can also log every memory AW with its die, ID, address and cycle.

The PHY model delays each direction by 16 cycles, drives ``phy_ready`` and
answers the deskew request after 8 cycles. Link drop lowers ``phy_ready`` on
both dies, or on one die only, whose lanes then carry nothing in either
direction while the other die's ``phy_ready`` stays high. Its monitor finds the sender's frame from training slots, checks
the CRC of every normal slot against an independent CRC model seeded with
slot and owner, checks that every packet's tracker belongs to the slot's
owner and that header and data slots carry the right opcodes, checks that die
1 runs 16 cycles behind die 0, and logs request packets, or every packet when
a test asks for it. Bit errors can be
injected at a cycle and bit, at a slot position, beat and bit (optionally only
in a slot carrying a given line), at the first busy slot of a domain, or as a
count at random, per direction.

Reference model
~~~~~~~~~~~~~~~

The model keeps each die's tables as software wrote them through APB (it
also predicts ``PSLVERR`` from the configuration label rule) and each die's
memory contents. For every burst it decodes the first address at the
requesting die (window, first matching region, partition, class, domain
set), splits the burst into line requests as the specification does, applies
the label check at the home die with the home's tags, labels and partition
table, and gives each line its response and data. Reads are predicted when
their first beat arrives, and writes change the model when their B arrives.
The scoreboard requires R data in AR order and B in AW order within each
domain. Requests that may meet on one line in flight are never issued
together, because their order is free. The exceptions are the two write order
tests, which mark their writes so that the cluster may issue them together
and the model leaves them alone at their B responses. ``write_order`` then
applies each pair in the order the specification fixes, and
``write_order_remote_after_local`` applies each group of writes in the one
allowed order that both dies read back. After
a lost session the lines of a write that answered SLVERR become unknown and
are not compared again until fully rewritten. At the end of a test the memory
models are compared with the model.

A test can announce a page tag write to the model together with its APB
command. The model then gives a line of that page the tag in effect when the
request was accepted, and also the new tag when the write completed after the
acceptance and before the answer (the first R beat or the B). When the two
tags disagree, the line may go either way, but only as a whole. The first R
beat decides a read, and every later beat must agree. The B decides a write,
which the model then applies or drops. A request accepted in or after the
completion cycle gets the new tag with no margin, because its check at the
home comes after it has crossed the link. Announced tag writes should only
meet single-line reads, because the model predicts every line of a read burst
at its first beat.

Coherent cluster and reference model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each die's coherent port is driven by one agent per domain, which keeps a
MESI cache of the domain's coherent lines. An agent runs either a list of
directed steps or random traffic over a pool of lines shared with the other
die's agent of the same domain. A step is one of the five requests or a
silent store, and a random step is always legal in the line's current state:
read-shared or read-unique from ``I``, clean-unique or evict from ``S``, a
store or an evict from ``E``, a store or a write-back from ``M``. An agent
keeps one request per line, gives up the line when it presents a write-back
or evict, and frees its tag at the response. Requests are presented under
the domain's flag, round-robin between domains, or in windowed mode in cycle
``cycle mod 4`` of their domain. Snoops are answered from the cache as the
interface table gives, after 1 to 24 cycles drawn from the domain's own
random stream, one answer per cycle. In windowed mode an answer leaves only in
a cycle of the same phase as its snoop, so no domain's answer waits for
another's. Ready is held high on responses and snoops.

The reference model holds, for every line in use, each die's copy state and
the version it holds, the last written version and the line's initial memory
contents. A store makes a new version, whose data is a hash of line and
version. Each copy change (request presented, response, snoop) checks that
there is one owner or several readers and that every copy holds the last
version. Every data response must hold the last version, and a clean-unique
without data is accepted only while the cluster still has its copy.
Responses are predicted where the interface fixes them: a peer read-shared is
granted ``S``, a local clean-unique always has data, a write-back or evict ends
in ``I`` without data, an error carries ``I`` without data and leaves the copy
alone. Other grants (``S`` or ``E`` for a local read-shared, ``E`` or ``M``)
are checked against the invariants only, except in the basic tests, which set
up the other die's copy and expect the values of the home action table in
``coherence.rst``. Memory is compared with the last version of every line
with no dirty copy once every agent has been idle for 600 cycles, because a
write-back completes at the cluster before its memory write. A die reset
drops the die's copies. A line the reset die held dirty or was writing back,
or a line homed there whose dirty snoop data had not settled, may then come
back at an earlier version, and the first data read afterwards sets it.
After a reset of the line's home that version is never older than the one
memory held at the reset, because the surviving die sends again only data
that is at least as new as every write the home has made (see "Data taken
from the peer" in the interface specification). A read or a quiet-period
memory comparison that finds an older version fails.
A dirty snoop answer of the peer die is lost with the peer until the home
has it. When the peer resets after such a snoop and before the line's next
grant or the next quiet period, the first data read must return either the
answer's version or the version that memory held at the reset.
A reset of the home die also loses a write-back that its own cluster
completed since the last quiet period, unless memory already held it. The
first data read after the reset must then return the version that memory held
at the reset or a version that the surviving die writes again in the new
session, which is that of its outstanding write-back or of a dirty
snoop-shared answer it gave since the last quiet period, provided it is not
older than the version memory held. In both cases memory
must hold one of the allowed versions at the next quiet period.

The model reads a line's initial contents from the home's memory, at the
base that the home's tables give. A die reset clears the model's copy of
those tables until the test writes them again, so a test must name every
line it uses on the reset die before the reset. The model fails a line that
is first named while its home's memory base is unwritten.

Semaphores
~~~~~~~~~~

The classification at the requesting die decides whether an accepted burst is a
semaphore operation (a single beat in lane 0 or 1 of a semaphore region). The
semaphore model keeps, for each of the 64 semaphores, its owner (die,
partition ID) and its subscribers with their recorded partition, and for each
die and domain the pending bits. It applies the partition and label checks of
the home die and the errors table, and predicts the R data bit, the response,
the ``SEM_STATE`` word and every ``SEMAPHORE`` fault log entry.

An operation that meets no other operation on its semaphore between AXI
acceptance and response is checked against the model at once. Operations that
overlap are held until their semaphore is quiet, and the model then searches
for an order that respects real time (an operation answered before another was
accepted comes first) and gives every answer seen. The ports do not show the
order of a subscription change against a release that overlaps it, so such a
pending bit or subscription is left open until a later operation or clear
decides it, and the tests that need the exact outcome place both operations at
known cycles.

For a domain that is otherwise idle, the testbench computes from the
specification the cycle in which each operation reaches the home's semaphore
unit and the cycle of its R beat or B. It takes the frame from the link
monitor, with beat b of slot s on ``phy_tx_data_o`` in frame cycle 5s + b.
Besides ``sem_latency``, every operation that a directed test issues with
nothing else in flight is checked against this formula, whatever its answer.
``irq_domain_o`` may be high only while a pending bit is set or a release is in
flight, and every semaphore test reads ``SEM_PENDING`` of both dies at quiet
points and compares it and ``irq_domain_o`` with the model.

Port trace
~~~~~~~~~~

A domain's port trace in one cycle holds its three can-accept flags, its AR,
AW, W, coherent request handshakes with their payloads, its R beats and B
responses, its coherent responses with state and the low word of their data,
its snoops and snoop answers, and on the memory port its AR, AW, W, R and
B (memory reads are attributed through the tracker group of ``arid``, writes
responses, its coherent responses, its ``irq_domain_o`` line, and on the
memory port its AR, AW, W, R and B (memory reads are attributed through the tracker group of ``arid``, writes
through ``awid``). Paired runs compare the traces of the selected domains of
both systems on both dies every cycle, and the first mismatch names the
fields that differ.

Tests
-----

Each test brings both dies out of reset, waits for ``STATUS`` to report the
link up, programs the standard tables (window, memory bases, twelve
partitions, a home-0 and a home-1 region, a coherent, a semaphore and a
domain-1-only region, a region shadowed by it, an invalid entry and unmapped
pages) and then runs. A test ends with ``TEST PASSED <name>`` or
``TEST FAILED <name>: <reason>``. A cycle watchdog and per-step timeouts fail
a test that hangs.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``bringup``
     - Outputs low in reset, ready and flags low through the 8,192-cycle sweep, an APB read and a forced AR presented in the first cycle after reset complete after the sweep, ``ID``, ``DIE``, ``STATUS``, ``EPOCH`` counting frames on both dies, link up, every flag set on idle dies, first writes in every domain
   * - ``regs``
     - Reset values, read-back of every writable register, undefined addresses, tag store cleared by the sweep and written and read back by word, ``IRQ_STATUS`` clearing and ``irq_o``
   * - ``basic_rw``
     - Local and remote reads and writes in every domain from both dies, data written on one die read on the other, coherent requests answered SLVERR, and calendar conformance (below)
   * - ``bursts``
     - INCR up to 256 beats, WRAP 2, 4, 8 and 16, FIXED, every size, unaligned starts, partial strobes, then random shapes in every domain
   * - ``errors``
     - DECERR below, above and inside the window without a region or with an invalid entry, SLVERR for an invalid partition, coherent and semaphore classes and a domain outside the set, first-match order, fault log kind, domain, partition, line, overflow and count, errors mixed with served requests in one domain, memory errors on reads and within a write burst, coherent requests
   * - ``label``
     - Read and write rules, allowed and denied on confidentiality and on integrity, local and remote, in paired systems that differ only in the page tag, each denied request answered in the cycle of the allowed one, denied writes leaving memory unchanged, fault log at the home die, and the configuration label rule
   * - ``label_tag_in_flight``
     - Single-line reads and full-line writes of domain 1 from die 1 stream to four pages homed on die 0, each page in its own tag word, while die 0 writes the pages' tags one after another. Reads and writes run in separate rounds, from allowed to denied and back, denied on confidentiality in the first pair of rounds and on integrity in the second. A request answered in or before the cycle the tag write completed must follow the old tag, one accepted in or after it the new tag, and one in flight across it may follow either, but a denied read must return SLVERR with zero data and an allowed one the model's data. Every written line is read back under the allowing tag. The test prints the count of each class and fails unless some reads and some writes crossed a tag write in each direction
   * - ``noncoh_random``
     - Random traffic in every domain on both dies with errors, coherent requests and memory jitter
   * - ``max_burst``
     - Paired systems where domain 1 sends 256-beat bursts in one only, domains 0, 2 and 3 compared every cycle
   * - ``reset_die0``, ``reset_die1``
     - One die reset in mid-traffic. The survivor's local traffic completes normally (a local write presented at the reset may wait until the victim's tables and ``HOME_CTRL.enable`` are written, because the survivor's trackers of its domain can all be waiting on the victim's home), its requests to the peer complete or answer SLVERR, a new session with an incremented number and a peer-reset interrupt follow, the reset die's first APB read and AXI request (presented in the first cycle after reset) complete after its sweep, and later traffic is correct
   * - ``home_gate``
     - Die 1 configured and enabled, die 0 not yet. A write from die 1 to memory homed on die 0 gets no response and no AW at die 0 for 3,500 cycles, through die 0's table writes. After ``HOME_CTRL.enable`` is set on die 0 it is written exactly once, at ``MEM_BASE`` plus its window offset, answers OKAY and reads back from both dies
   * - ``home_enable_held_reads``
     - Die 1 writes lines homed on die 0 in every domain (twelve in domain 0, two in each other domain) while die 0's ``HOME_CTRL.enable`` is 0, so that the other domains' held writes have their B responses long before domain 0's. Die 0 sets the bit and its cluster at once reads every written line and the line after it. No write may be answered before the enable, every read must return the written data, and no assertion may fire. This runs at the first configuration, after software cleared the bit and after a reset of die 0
   * - ``link_resume``
     - Link dropped for 400 cycles and a software retrain, both with traffic. Nothing is lost and the session is kept
   * - ``realign_local``
     - Die 0 reset twelve times, with reset lengths of 40 to 117 cycles, while die 1 runs dense local reads and writes. Each time die 1 locks to die 0's new frame it holds its calendar (``run`` low) to realign, with line buffer reads of ``lc_trk`` waiting between their read and their use. Every read returns the model's data and memory ends as the model predicts
   * - ``link_timeout``
     - Link held down past a 3,000-cycle timeout. Requests already on the wire answer SLVERR at the timeout and never before it, requests not seen on the wire answer SLVERR no earlier than the timeout or wait for the link, the session resumes with its number unchanged, and later traffic is correct
   * - ``ctl_replay_timeout_zero``
     - ``REPLAY_TIMEOUT`` at 0 on both dies and six single-line reads or full-line writes per domain and die, most of them to the peer. The first slot of domain 1 from die 0 and its copy sent after the nak both fail the CRC at die 1, in different slot indices, so only the timeout can bring the slot again. Every request must complete with the model's data within 15 acknowledgement round trips of 224 cycles (a frame to the domain's next slot, two slots of build and the PHY with the receive check, each way), the memory latency and two frames, counted from the second error. ``CRC_ERRORS[1]`` of die 1 must rise by two and ``REPLAYS[1]`` of die 0 by at least two, with no link down
   * - ``ctl_session_relock``
     - Die 0 reset alone for 6 cycles after traffic in the first session, while die 1 runs local traffic. Once die 1 echoes a proposal that die 0 kept for two slots, a bit error in the echo's slot drops die 0's receiver lock (its training payload must show it) before any echo has arrived, so die 0 proposes again while die 1 still echoes the first proposal. ``STATUS.session`` must then read on both dies the number before the reset plus the entries of die 1 into ``UP`` since (one in this test), die 1 must show the peer-reset interrupt, and traffic must run in the new session
   * - ``ctl_session_alone_d0``
     - Both dies up with plain traffic of every domain from both dies, then die 0 reset alone for 20 cycles while die 1's traffic runs on. Once die 1 echoes die 0's proposal of a new session with start epoch E, one bit of beat 2 of die 0's training slot 13 of frame E - 1 is flipped on its way to die 1, and in a second trial that of slot 12, so the slot leaves 10 to 20 cycles before die 0's frame E. The test fails unless the training log shows the error in that slot with the handshake of E, and die 0 entering ``UP`` at E alone. Both dies must then enter one session within 523 cycles of die 0's frame E (the lone die leaves ``UP`` by cycle 6 of its second receive frame, both receivers lock again with a calendar hold of up to a frame, and the next proposal starts two frames ahead) and stay up. ``STATUS.session`` must read the handshake's number on both dies, the first slot of every domain in each direction in that session must carry sequence number 0, die 1 must show the peer-reset interrupt, and every request must get the model's answer. Only die 1's requests to die 0 accepted before the start of that session may answer SLVERR, and none before die 1's first entry into ``UP`` after the reset
   * - ``ctl_session_alone_d1``
     - The same with die 1 reset and the error in die 1's training slots 8 and 7 of its frame E - 1, 35 to 45 cycles before die 1's frame E, on their way to die 0. Die 1's frame lags die 0's by the PHY delay, so the slot reaches die 0 before its own frame E starts and die 0 loses its lock, while die 1 enters ``UP`` at E alone, which the test requires. The rest is checked as in ``ctl_session_alone_d0`` with the roles of the dies exchanged
   * - ``isolation_dN``
     - Paired systems in which domain N's traffic is identical and the other domains' traffic differs, domain N's trace compared on both dies every cycle
   * - ``isolation_err_dN``
     - The same with 16 identical random bit errors in both systems
   * - ``perf_latency``
     - Domain 0's remote 64-byte read from each die, one read at each of the 80 frame phases
   * - ``perf_throughput``
     - Remote reads of all domains at once, then remote full-line writes of each domain alone, from die 0. Then an arm for a schedule that gives domain 1 ten slots, which must be refused with reason 7, and domain 1's reads and full-line writes again at 9 slots, the schedule written before the link comes up
   * - ``perf_crc_dN``
     - Paired systems with identical traffic, one error in domain N's first busy slot in each direction in one system only
   * - ``resp_stall_random``
     - Random traffic in every domain on both dies, with errors and memory jitter, while both clusters stall ``RREADY`` and ``BREADY`` at random (short and long stalls). Responses must wait at least 200 cycles in all on each channel of each die. Every response is checked for data, code, ID and order, and a waiting beat or B must stay unchanged. ``FAULT_COUNT`` must rise by one per run of stall cycles plus one per decode error. Then 24 directed stalls on R and B of both dies, each after clearing the log, must log one ``PORT`` entry naming the held response's domain, partition and line, readable while the stall still lasts
   * - ``w_before_aw``
     - Paired runs, one per domain, in which that domain's bursts in the first system present their first W beat up to 60 cycles before ``AWVALID``, with every other domain compared every cycle. Then random writes in every domain of one system with the first beat presented early, also while the domain's flag is low. No beat may be taken before its AW is accepted, and data, responses and memory are checked
   * - ``apb_timing``
     - Every APB transfer of paired sequences on both dies (register and label reads, allowed and denied writes, label table writes, tag commands, an undefined address) is measured from ``PSEL`` to ``PREADY``, held to 16 cycles and compared between the systems: traffic in every domain against idle, link up against link down, against training, and against training held by mismatched schedules
   * - ``apb_timing_bringup``
     - APB transfers on both dies held to 16 cycles while die 1, reset alone with the PHY down, comes up after its sweep and takes die 0's frame, at four reset phases
   * - ``switch_directed``
     - A debugging test of the table switch, not a plan for it. Under traffic in every domain of both dies: a switch armed on die 0 alone with a changed ``SCHEDULE`` shadow (refused with reason 1, ``SCHEDULE`` fault and interrupt, die 1 untouched), an arm too close (PSLVERR, reason 4), slots 0 and 10 moved to domain 3 on both dies, and tracker group 3 moved from domain 1 to domain 2 in two switches with a refused commit while group 4 also changes owner. The link monitor checks every slot's CRC against the model's schedule, which changes in die 0's switch frame, and the traffic must complete without a link down or CRC error
   * - ``switch_traffic``
     - ``SCHEDULE``, ``HOME_CAL`` and ``RSP_CAL`` switched together at an agreed epoch under random traffic in every domain of both dies, with different calendars on the two dies. Every response is checked by the model across the switch. R beats, B and coherent responses and memory requests must follow the old calendars before frame E and the new ones from it at one frame offset, and at least 50 events of each kind must fall after the switch on each die. Each slot that changed owner must carry a request of its new owner after the switch. ``done``, the switch count and ``switch_done`` with ``irq_o`` are read in frame E + 1, and the run ends with no link down, CRC error or fault
   * - ``switch_one_die``
     - Paired systems with the same traffic in every domain, where only the first system arms: die 0 alone, the two dies for epochs four frames apart, and both dies with different ``SCHEDULE`` shadows. Each armed die must refuse with the reason the model gives (1, 1 and 1, 2 and 2), ``armed`` held until the decision, the ``SCHEDULE`` fault entry, ``FAULT_COUNT``, ``switch_refused`` and ``irq_o``, and unchanged active tables. Every domain of both dies is compared between the systems every cycle
   * - ``handover``
     - Tracker group 3 moved from domain 1 to domain 2 in two switches, in paired systems that differ only in domain 1's traffic (heavy in the first, light in the second). A commit armed while ``TRK_DRAINED`` bit 3 reads 0 must get PSLVERR with reason 5 and its fault entry. The commit on both systems once drained must be taken, group 3 must carry no domain 1 request after it drained and some domain 2 request after frame E2, and domains 0, 2 and 3 are compared every cycle
   * - ``handover_ways``
     - Filter way 8 moved from domain 1 to domain 2 in two switches. The peer first fills four sets per home with six lines of domain 1 each (half of them dirty), so that every way of domain 1 in those sets holds a line, while random coherent traffic of every domain runs across the drain. A commit armed while ``SF_DRAINED`` bit 8 reads 0 must get PSLVERR with reason 5 and its fault entry, and ``SF_DRAINED`` may read 1 only once every full set has lost exactly one line to a back-invalidation. The commit is then taken on both dies. The ways a domain may use are counted through back-invalidations: the peer reads a run of fresh lines of one set, and each line beyond the domain's usable ways must cost exactly one back-invalidation. This is checked before the handover (4 and 6 ways), during the drain (5 for domain 1) and after it (5 each). Every filled line is read back from both dies and memory is compared with the model
   * - ``handover_ways_isolation``
     - The same handover in paired systems that differ only in domain 1's traffic (set fills and heavy traffic in the first, light traffic in the second). Domain 2's pool holds five lines of one set per home, which fit only after the handover. Domains 0, 2 and 3 are compared every cycle on both dies, and ``+perturb`` shortens domain 2's second stream in the second system
   * - ``apb_timing_recall``
     - Page tag writes of die 0 to a page of domain 1 that both dies hold (the peer's half dirty), in paired systems where only the first has coherent traffic in the other domains. Every transfer (``TAG_INDEX``, ``TAG_DATA``, ``TAG_CMD``, ``RECALL_STATUS`` polls, and a read on the other die beside each) is held to 16 cycles and must start, end and answer alike in both systems, and ``RECALL_STATUS`` must read alike. The first tag write is accepted and sets ``RECALL_STATUS.tag``. A further ``TAG_CMD`` write while it runs must get PSLVERR and log a ``CFG_WRITE`` fault naming 0x20C, and a tag read must return the old word. This is done with the link up, with the PHY down (the recall cannot reach the peer) and through the training that follows, and with a second tag word. When ``tag`` reads 0 again, the pages field must name the page and no copy of it may be left
   * - ``switch_revoke_dirty``
     - Three switches on both dies that take a permission from domain 1's coherent regions while each die holds two dirty lines per home: the label of its partition loses the write rule, the partition points to such a label, or the regions leave its domain set. The region change is first armed without a recall and must be refused with reason 6. Each home then runs the region recall of its region of domain 1 (``REGION_RECALL``, its own cluster cleaned by write-backs, ``region_done`` awaited), after which no copy may be left and memory must hold every last write. A peer read-shared issued during the hold must answer after the switch. After the switch ``RECALL_STATUS`` must read the region bits clear, and a read-unique (read-shared after the region switch) must be denied with an error, state ``I`` and no data, without snooping or changing the other die's copy. The tables are switched back before the next kind, the region with a recall of its own. A region recall started on the die that does not home the region must get PSLVERR
   * - ``regs_shadow``
     - Reset values of the switch, drain and peer word registers and of shadows across the shadow page, then random shadow and direct writes read back from both copies (a shadow write changes only the shadow, a direct write both)
   * - ``faults_all``
     - Each fault kind provoked at the top level: ``DECODE``, ``REGION``, ``LABEL_READ`` and ``LABEL_WRITE`` at the home die, ``CFG_WRITE``, ``SCHEDULE`` with reasons 4 and 1 (the latter with a changed ``SCHEDULE`` shadow on the armed die, since a switch of die-own tables alone is taken), ``PORT`` on R and ``SEMAPHORE`` at the home die. Each entry is checked for ``FAULT_STATUS``, ``FAULT_LINE``, ``FAULT_COUNT``, ``IRQ_STATUS`` and ``irq_o`` under ``IRQ_ENABLE``, then two faults in a row for ``overflow``, and one corrupted slot of domain 2 for ``CRC_ERRORS`` and ``REPLAYS`` of that domain only
   * - ``write_order``
     - In each domain, 32 pairs of a remote write of a line from die 1 and a local write of the same line from die 0 whose AW is accepted 1 to 80 cycles after the remote write's delivery at the home. Most pairs run behind a burst of local writes, and some also behind a stream of remote writes of the same domain, so that the remote write is still waiting at the home when the local one is accepted. Memory must end with the local write applied over the remote one, checked by reading each line back from both dies and by the final memory comparison
   * - ``write_order_remote_after_local``
     - In each domain, 16 groups of two local writes of a line from die 0 that wait behind a burst of the domain's local writes, and a remote write of the same line from die 1 that leaves 0 to 40 cycles after the first local AW is accepted. When a local write reaches the home does not show at the ports, so the remote write may be performed before, between or after the local ones. After the last B both dies read the line, and both must return the same one of the three outcomes that keep die 0's AW order, each write applied whole. Byte 0 of every beat is written only by the local writes, so it always shows their order. At least one group in eight must have the first local write still short of memory when the remote write is delivered, and the final memory comparison takes the order that was read back
   * - ``perf_crc_slot6``
     - Two domain 2 writes swept over 40 arrival phases, the error placed in slot 6 whenever the first write rides there. The case with the second write in slot 10 must occur
   * - ``sem_basic``
     - Try-acquire, busy (also for the owner), release and re-acquire of semaphores homed at each die from each die, releases by another partition, from the other die and of a free semaphore refused with no state change and a fault at the home, narrow and FIXED single beats, shape errors at the requesting die, and operations reaching the home in the same cycle from the link and locally (two try-acquires, a release and a subscribe in both roles)
   * - ``sem_latency``
     - A try-acquire of each domain from each die, local and remote, at each of the 80 arrival phases, alone and with the other domains of both dies hammering the same and other semaphores. Every R beat, and the B of each release that follows a grant, in the cycle of the latency formula, and the same latency for a phase with and without contention
   * - ``sem_isolation``
     - Paired systems where each domain in turn has the same semaphore and memory traffic and the others differ, the observed domain's trace (with ``irq_domain_o``) compared on both dies every cycle. Each round starts from reset, the observed domain also subscribes to the other domains' semaphores under a label that withholds their notifications, and the rounds of domains 2 and 3 carry 16 identical random link errors
   * - ``sem_label``
     - Try-acquire and release denied by each side of each label rule, local and remote, by a ``LABEL``, ``SEM_LABEL`` or ``PARTITION`` write, before the ownership rule, and a partition invalid at the home for all four operations, each with no state change and a fault entry, then notifications delivered or withheld by the subscriber's label on both dies, with labels changed after subscribing, and a ``LABEL`` write swept against a try-acquire (new label from the cycle the write completes, and the case must occur)
   * - ``ctl_sem_label_edge``
     - A ``SEM_LABEL`` write on die 0 that moves a semaphore away from the requester's label, against a try-acquire of each domain on die 0 whose arrival at the semaphore unit, from the latency formula, is swept over 12 cycles around the write's completion cycle. Local arrivals of domain d fall on turn cycle d, so the four domains together reach every distance. An arrival before the completion cycle must be granted under the old label, and one in the completion cycle or later must answer SLVERR with a reason 1 ``SEMAPHORE`` entry. Every distance from 4 cycles before to 3 cycles after the completion cycle must occur
   * - ``sem_notify``
     - Subscribe, release, the local pending bit and ``irq_domain_o`` in the cycle of the specification, remote subscribers through ``SEM_NOTIFY`` in the cycle of the specification on each die, write 1 to clear, ``SEM_IRQ_ENABLE``, resubscribing with another partition, unsubscribing by another partition and by a lane 1 write without byte 16, releases of domains 0 and 1 against a write 1 to clear of their bit swept over 13 offsets (the bit must stay set when the clear completes in or before the cycle the release is decided and be clear when it completes later, and a clear in the decision cycle and one in the cycle after must both occur), and two releases for a remote subscriber whose domain's queue is full of read data (one bit, one rising edge)
   * - ``sem_replay_release``
     - A CRC error in the slot carrying a grant, with a release of the same requester sent while the grant is replayed, swept over 20 delays from each die. The release must reach the wire between the failed and the replayed grant in at least one trial, and every trial ends with the grant, the release, a free semaphore, one notification and one CRC error and one replay counted
   * - ``sem_peer_reset``
     - Die 1 reset while it holds semaphores homed at die 0. The survivor frees them within 40 cycles of the new session and notifies its own subscribers that the label allows, drops die 1's subscriptions, and answers a later release of a semaphore it held at die 1 with SLVERR and a not-owner fault there. Then a link-down timeout with semaphores held and subscribed on both dies, the link falling in the cycle after the home decided a remote try-acquire and a local release. Neither is answered while the link is down, after link-up the try-acquire is granted and the release answers OKAY, the release's notification arrives, the session number is unchanged, and every other owner and subscription is kept

Coherence tests
~~~~~~~~~~~~~~~

The coherence tests add eight coherent regions (one per domain and home
die, 256 pages each from page 0xB000) to the standard tables. Every test
fails on a broken invariant, a wrong prediction, a step that never completes
or a cover case that did not occur. Tests built from crossings run the two
operations on fresh lines at offsets swept over a range of cycles, then read
each line from both dies.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``coh_basic_read_shared``, ``coh_basic_read_unique``, ``coh_basic_clean_unique``, ``coh_basic_write_back``, ``coh_basic_evict``
     - One request kind from each die in each domain, home local and remote, with the other die in ``I``, ``S``, ``E`` and ``M`` where the kind allows, against the grants of the home action table. Local evicts and write-backs are answered in their port turns
   * - ``coh_basic_read_shared_stall`` to ``coh_basic_evict_stall``
     - The same requests while both clusters stall ``coh_rsp_ready_i`` and ``coh_snp_ready_i`` at random. Every grant and snoop is checked by the coherence model (one writer or several readers, last write), and memory at the end. ``FAULT_COUNT`` must rise by exactly the stall runs the cluster counted on both channels. Then 8 directed stalls, each after clearing the log: a held response on each die, and a held snoop on each die from the local home and from the link. Each must log one ``PORT`` entry naming the domain, partition ID (0 for a snoop) and line, and a read-unique whose snoop was held must still get the dirty line
   * - ``coh_snoop_meets_peer_wb``, ``coh_local_wb_vs_peer_snoop``
     - Write-back or evict against a snoop of the same line from the other die, both homes, offsets of -60 to 60 cycles
   * - ``coh_local_grant_vs_peer_snoop``, ``coh_snoop_overtakes_response``
     - Grant of one die against a request of the other that snoops it
   * - ``coh_clean_unique_after_copy_lost``, ``coh_filter_evict_vs_upgrade``
     - Clean-unique against a read-unique of the other die and against back-invalidations that fill the line's filter set
   * - ``coh_shared_snoop_meets_evict``, ``coh_stale_shared_entry_miss``
     - Snoop-shared against the peer's evict, then the peer's read-shared or a local clean-unique on the stale entry
   * - ``coh_answer_buffers_full``
     - Six lines owned dirty by the peer, read-shared locally at once. At most ``AnswerBuffers`` copies are downgraded, the rest are invalidated and granted ``M``
   * - ``coh_shared_answer_write_after_delivery``
     - Local read-shared of a dirty peer line, then both copies evicted and the line read again 0 to 160 cycles later
   * - ``coh_snoop_answer_replay_full``
     - 40 peer requests fill the domain's stream while local read-uniques snoop eight dirty peer lines
   * - ``coh_wb_tracker_reuse``
     - Dense read-unique, store and write-back of eight lines by the peer in every domain
   * - ``coh_filter_back_to_back``, ``coh_victim_busy``
     - Random traffic on six lines of one filter set per home, and set fills whose victims have open transactions
   * - ``coh_peer_read_cancel_retry``
     - In domains 0 to 2 side by side, die 1 fills one filter set of a die 0 home with read-shared copies and then reads one more line of the set while the line that would be its victim is busy: read by die 0's own cluster, held behind a response, held dirty by die 1 and snooped, or written back by die 1. Every read must complete exactly once with the data the model predicts. Some reads must come back later than the latest read of the same set with an idle victim by one and by two home turn gaps. The ports do not show whether a read was cancelled and retried, so the test cannot tell a cancel from other waits (see the known issues)
   * - ``coh_session_meets_retry``
     - In every domain die 1 fills one filter set of a die 0 home with read-shared copies, die 0's cluster reads each of those lines with its coherent responses held, so every victim stays busy, and die 1 reads one more line of each set, which is cancelled turn after turn. Die 1 then resets at a random frame phase (``+trials=N`` repeats this on further sets). A probe of die 0's home (``lc_sf`` starts and cancels, the home's ``session_reset_i``) counts the new sessions that meet a cancelled read waiting for its retry, and the test fails unless every session does. The probe only times and counts. It also prints how many sessions started in a cancel's own cycle, which is always zero at the top level, because the new session reaches the home in frame cycle 0, the first cycle of a home turn, and a cancel falls in the second cycle of a turn. That case is left to the ``home_coh`` step (see the known issues). Afterwards the held reads complete with data, and both dies write and read every line of the sets, each grant checked by the model. The home refuses die 1's requests of a domain until the filter's clearing sweep after the reset has ended, which takes 40,960 cycles in domain 3, so die 1's first request in each domain is given the rest of the sweep on top of the usual step timeout
   * - ``coh_clear_local_reads``
     - Random coherent traffic of every domain on both dies, then a reset of die 1 with the last requests in flight. Once die 1 is configured again, its cluster sends a read-shared and a read-unique of domains 2 and 3 for lines homed on die 0, which must wait at the home until the filter's clearing sweep of their domain has ended, 20,480 cycles after the new session in domain 2 and 40,960 in domain 3. Neither may be answered before the start of the domain's 1,024th home turn plus the memory latency and the PHY delay. While they wait, die 0's cluster reads lines of other filter sets in the same domains, a read-shared, a read-unique and then both together. Each must be granted ``E`` with the model's data within two turn gaps of the domain (the home turn and the response turn), the 100 cycles of memory latency and three more beats, one more turn gap for each read accepted ahead of it, and 64 cycles for the hand-overs between port, trackers and home. For a read alone that is 207 cycles in domain 2 and 247 in domain 3. The new session is placed at the start of the frame of die 0's first normal slot on the PHY
   * - ``coh_retry_after_local_wb``, ``coh_retry_after_local_wb_one_way``
     - Die 0's cluster holds a line B of domain 3 modified, die 1 holds every way of domain 3 in B's filter set, and die 0's cluster reads those lines. Die 1's read of B is then cancelled on its busy victim after its memory read, and die 0's cluster writes B back 0 to 6 cycles after that read (2 cycles in a first trial that measures when the read comes). Die 0's memory answers in 32 cycles, so the first read returns the line from before the write-back. The retried grant must carry the written-back line, and at least half the trials must have a cancel between the memory read and the grant and B written to memory before the grant. Domain 3's three ways outnumber the two answer buffers, so die 1 holds the lines shared and die 0's responses are held until B is written. The one-way form gives domain 3 a single way in ``SF_WAYS`` at the first configuration, and there die 0's read snoop-shares die 1's modified line
   * - ``coh_home_write_no_fault``
     - ``PARTITION[0]`` names a label that fails both rules against every page, and every request comes from partitions 4 to 7. A peer read-shared and a peer read-unique of a line modified in die 0's cluster, a local read-shared of a line modified at the peer, a filter eviction of a modified peer line, a page tag recall of modified lines on both dies and an orphaned write-back after a die 0 reset must each leave ``FAULT_STATUS``, ``FAULT_COUNT`` and ``IRQ_STATUS.fault`` unchanged on both dies. A write and a coherent read-shared from partition 0 must still be denied, each with its ``LABEL_WRITE`` or ``LABEL_READ`` entry, line, count and interrupt at the home
   * - ``coh_corrupt_snoop_answer``
     - A CRC error in the slot carrying a snoop answer, with and without data
   * - ``coh_tag_change_in_flight``, ``coh_recall_read_unique_wb``
     - Page tag writes that recall a page with owned and shared lines and with read-uniques in flight. No dirty data may be lost. Each tag write first waits for ``RECALL_STATUS.tag`` to clear, and at least one must set it
   * - ``coh_home_reset_after_shared_snoop``, ``coh_orphan_meets_clean_answer``, ``coh_home_reset_dirty_answer``, ``coh_recovery_done_crosses_snoop``, ``coh_recall_in_recovery``
     - Home die reset around a dirty snoop answer or a recall, the survivor's clean-up and ``COH_RECOVERY``
   * - ``coh_resend_wb_d0``, ``coh_resend_wb_d1``
     - Domain 3, the home on die 0 (or die 1). The other die takes a line unique, stores v1 and writes it back, and the link goes down as soon as the home's ``COH_DONE`` for it leaves, after memory holds v1. A read-unique of the home's own cluster sent during the 1,000-cycle outage must not be granted. In a first trial the link then comes back, the write-back completes and the read-unique gets v1. In a second the home die resets during the outage, the write-back must be sent again in the new session, and after recovery both dies must read v1
   * - ``coh_resend_dirty_answer``
     - Domain 3, the home on die 0. Die 1 holds a line in ``M`` with v1, die 0's read-unique snoops it, and the link goes down 24 cycles after the dirty answer's slot left die 1, so the home has the answer and its acknowledgement cannot have reached die 1. The read-unique must be granted ``M`` with v1 during the outage, and die 0's cluster stores v2 and writes the line back, which must not reach memory while the link is down. With the link back, v2 must be written. Domain 3 has nothing else for die 1 in this trial, so die 0's first new slot of the domain after the answer must hold ``ANSWER_TAKEN`` alone, with tracker field zero, and the write of v2 must come at least two PHY delays after that slot left. With a reset of die 0 in the outage instead, v2 is lost with the die, die 1 must send an orphaned write-back, and both dies must read v1
   * - ``coh_resend_merged_wb``
     - Domain 3, the home on die 0. Die 1 holds a line in ``M`` with v1 and writes it back as soon as die 0's snoop-invalidate for a local read-unique is on the wire, so the snoop misses and the home passes the held write-back's data to its cluster. The link goes down 24 cycles after the miss left die 1, before the return of the write-back's tracker number can reach it. The read-unique must be granted with v1 during the outage, and die 0's cluster stores v2 and writes the line back, which must not reach memory while the link is down. With the link back, v2 must be written. With a reset of die 0 in the outage instead, die 1 must send its write-back again and both dies must read v1
   * - ``coh_peer_reset_answer_written``, ``coh_peer_reset_stale_filter_write``
     - Peer die reset while a local read-shared snoops it or has read the filter
   * - ``coh_peer_reset_snoop_d0``
     - Die 1 reset while a domain 0 local read-unique, read-shared or clean-unique snoops its ``M``, ``E`` or ``S`` copy, at 32 offsets. The request completes OKAY with data (``S`` after a snoop-shared), the line then reads the last write from both dies, and in each kind at least one reset falls within the snoop bound of the peer's snoop
   * - ``coh_recovery_ends``
     - Die 0 reset, then ``COH_RECOVERY`` written for one domain at a time. In recovery a local read-shared snoops the peer once. After recovery done, read-shared and read-unique of lines the peer never held are granted ``E`` without a peer snoop, and a line the peer owns is still snooped. Latencies before the reset and after recovery are printed, because the specification gives no figure for a local home
   * - ``coh_session_timeout_dirty_answer``
     - Link down past a 3,000-cycle timeout while a dirty snoop answer is in flight. The read-unique still gets ``M`` with the data
   * - ``coh_random``, ``coh_random_errors``
     - Random traffic in every domain on both dies, 24 lines per home, with memory jitter, and with 24 random bit errors, of which at least one must fail a slot's CRC (``CRC_ERRORS``)
   * - ``coh_random_stall``, ``coh_random_stall_s167``
     - ``coh_random`` while both clusters stall both coherent readies at random, then the fault count check and the 8 directed stalls of ``coh_basic_*_stall``
   * - ``coh_reset_die0``, ``coh_reset_die1``
     - Random traffic, a reset of one die, requests from both dies waiting from the first cycle after the reset, recovery and more traffic
   * - ``coh_isolation_d0`` to ``coh_isolation_d3``
     - Paired systems, the observed domain's coherent and non-coherent traffic identical, the other domains' different, traces with snoops compared every cycle
   * - ``coh_deny_timing``
     - Paired systems that differ only in the label of the requester's partition (partition 4 of domain 0). Read-shared, read-unique and clean-unique from each die, both homes, with and without a copy on the other die. The denied request answers SLVERR in the allowed request's cycle and leaves the other copy unsnooped
   * - ``coh_perf_throughput``, ``coh_perf_latency``
     - Read-shared of lines homed on the peer, per domain at its slots, first on lines of distinct filter sets (figure only), then through full filter sets against the target, with a filter eviction behind every grant once the domain's ways are full. Domain 0's read latency over 80 arrival phases (remote home, local home, local home with a dirty peer copy)
   * - ``coh_perf_dirty``, ``coh_perf_dirty_d0d3``
     - Read-uniques of lines homed on the other die, the domains of the mask ``+domains`` (all four by default, 0 and 3 in ``coh_perf_dirty_d0d3``) at once, with domains 0 and 2 homed on die 0 and domains 1 and 3 on die 1. The requesting cluster keeps six requests waiting at its port, takes the filter sets in turn and stores to each line when its grant arrives. Once the domain's ways are full, every grant back-invalidates a modified line and the answer carries data. The number of sets is coprime with the domain's ways and holds eight frames of reads at the target rate, so every victim was read long before. Over 3,200 cycles starting 400 cycles after the last fill grant, each domain must reach 95% of k/80 lines per cycle, counted both as grants at the requesting cluster and as dirty answers leaving the requesting die, because a home can run ahead of its back-invalidations for a while. After the drain, the back-invalidations of the requesting die must equal the reads after the fill and all of them must be answered with data. Every ``ANSWER_TAKEN`` of the run must leave at least a frame after the previous slot of its domain from the same die. The slot counts and the packets by opcode of both directions in the window are printed

Link outages and revoking switches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A link-down timeout does not end the session. These tests take one PHY
down in mid-traffic, with ``LINKDOWN_TIMEOUT`` at 3,000 cycles and outages
of 4,500 cycles (1,200 for the short case), and check afterwards that
``STATUS.session`` is unchanged on both dies and that
``IRQ_STATUS.session_timeout`` is set exactly when the outage passed the
timeout. A coherent request is never answered with an error in them, since
nothing is denied, so any SLVERR on the coherent port fails the test.

The non-coherent test watches tracker numbers on the wire, because the port
only shows AXI IDs. The link monitor logs every packet, a request packet of
die 0 opens its tracker number and the peer's response packet closes it. A
request for another line on a tracker number that is still open is a reuse
before the late response arrived, and fails the test. Replayed slots log the
same packet again, which is not a reuse.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``resume_coh_outage_d0``, ``resume_coh_outage_d1``
     - Random coherent traffic of every domain on both dies, 24 lines per home and memory jitter. The PHY of die 0 (or die 1) drops for 4,500 cycles in mid-traffic. Every coherent request completes exactly once and OKAY, the reference model checks one writer or several readers and the last write on every grant, and memory holds the last write at the end
   * - ``resume_short_outage``
     - Coherent and non-coherent random traffic, the PHY of each die dropped in turn for 1,200 cycles. Nothing is lost, no request is answered SLVERR and no timeout is raised
   * - ``resume_noncoh_timeout``
     - Eight full-line writes and sixteen reads of domain 1 from die 0 to die 1, the PHY of die 1 dropping while they are on their way. Each request is answered before the drop, with SLVERR between 16 cycles before and 400 cycles after the timeout, or after the link returns. While the link is down die 1 writes the lines of the timed-out reads. From the cycle normal slots flow again, die 0 sends every timed-out request again with the same AXI ID and line. These get OKAY with the data the model predicts, a die 1 read issued as each of their B responses arrives sees the new data, and no tracker number is reused before its late response crosses the link. At the end every line reads the same from both dies
   * - ``resume_sem_outage``
     - Four rounds, the PHY of each die in turn. Die 0 holds semaphore 41 and die 1 holds 42. A try-acquire of the free semaphore 40, a try-acquire of 42 and a release of 41 are outstanding when the link drops for 4,500 cycles. None is answered during the outage, and afterwards they answer granted, busy and OKAY. ``SEM_STATE`` matches the model, and 40 can be released by die 0
   * - ``resume_recall_wb``
     - Die 1 writes back a dirty line homed on die 0 while the link drops past the timeout, and die 0 writes the line's page tag (a read-only label) during the outage. The write-back completes OKAY after the link returns, the recall ends, and both dies read the last write under the new tag and again under tag 0
   * - ``resume_peer_reset_inflight``
     - Eight trials in which die 0 sends a read-unique of a die 1 line and a local read-unique of a line that die 1 holds in ``M``, and die 1 resets 40 to 82 cycles later. Both requests complete, the remote one OKAY or SLVERR with ``I`` and no data, the local one OKAY. Both lines then read the last write from both dies
   * - ``switch_revoke_refused``
     - Partition 1 of domain 1 has label 2, with every confidentiality bit and no integrity bit, and the test pages of domain 1's regions carry a tag of the same label. Every other partition has label 0, which neither reads nor writes these pages, so a change of label 2 revokes only on domain 1's regions. A label switch that clears confidentiality bit 0 of label 2, and a partition switch that moves partition 1 to such a label, take both permissions while dirty lines of domain 1's regions sit on both dies for both homes. The arm is refused with PSLVERR and reason 6 on both dies without a region recall, and on die 1 with only die 0's region recalled. The refusals change no line. After both recalls the switch is taken and partition 1's reads and read-uniques are denied. The tables go back with recalls and a switch, and every line reads its last write from both dies
   * - ``switch_grant_only``
     - With dirty lines on both dies, a label switch that only clears a confidentiality bit of a label that no partition uses and one page on each home carries, and a partition switch that makes an invalid partition valid, are both taken without a region recall, and the lines keep their data
   * - ``switch_revoke_label_entry``
     - Page label entry 60 tags coherent pages of a domain and holds every confidentiality bit. A shadow write that clears confidentiality bit 0 of that entry, and one that sets integrity bit 0, each take a permission on the pages, so the arm must be refused with reason 6 without a region recall. With the shadow entry put back the arm is taken
   * - ``switch_tag_after_grant``
     - A shadow write of label entry 50 that only grants, then page tag writes that name label 50 on a coherent page of each home, then an arm without a region recall, which must be taken

Cover points of these tests: at least one coherent request to the peer in
flight at the drop and one answered after the link returns, at least one
non-coherent request answered SLVERR at the timeout, at least one late
response of a timed-out tracker crossing the link after the link returns, a
tag recall started during the outage, and a peer reset that falls after die
1 received the read-unique and after die 0's home snooped die 1, in each
case before the answer.

Table agreement
~~~~~~~~~~~~~~~

These tests make the two dies' tables differ on purpose and check that the
difference is reported and can be mended, and they cover switches and
configuration on one die alone. A one-sided switch is made by arming both
dies and flipping one bit of a slot that die 0 sends in the control period
the decision is taken from, so die 1 has no intact word of die 0 and refuses
with reason 3 while die 0 switches. The reference model takes die 0's new
tables in die 0's frame E and keeps die 1's old ones. In
``agree_region_one_sided`` it also classifies each request to the peer again
with the home's tables, as the home does. ``agree_reset_held_wb`` passes
without the hold it was written for (see the README's known issues), so
``agree_reset_held_sweep`` presents the local read while the link is still
down. The ``ctl_table_`` tests do the opposite. They keep the tables equal
through a first configuration and through switches, and nothing may be
reported.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``agree_slot_one_sided``
     - Slot 10 moves from domain 2 to domain 3 under traffic in every domain, heaviest in domains 2 and 3, and only die 0 switches. The link must go down once on each die and stay in ``TRAIN`` with ``STATUS.schedule_mismatch`` and ``IRQ_STATUS.schedule_mismatch`` set, die 0 must log one ``SCHEDULE`` entry with reason 0, and die 1 its reason 3 entry with one more fault counted. A local switch on die 1 must bring the link up with the new schedule on both dies, every request must then complete with the model's data, and slot 10 must carry domain 3's requests in both directions
   * - ``agree_region_one_sided``
     - Region 4 (non-coherent, homed on die 0) moves from domain 1 to domain 2, and only die 0 switches. ``STATUS.table_mismatch`` must read 1 on both dies within 1,600 cycles of die 0's frame E, with one ``SCHEDULE`` entry of reason 8, ``IRQ_STATUS.switch_refused`` and ``irq_o``, while the link stays up and ``SWITCH_STATUS`` keeps die 1's refusal. Reads and writes of domains 1 and 2 from both dies to the region must then get the answers of the specification for tables that disagree, with the data and memory of the model. A switch on both dies must be taken, clear the bit within the same bound, and leave every request classified alike on both dies
   * - ``agree_partition_move``
     - Partition 1 of domain 1 holds a line of domain 1's coherent region homed on die 0 modified on die 1, domain 1 having no coherent region homed on die 1. A shadow move of partition 1 to domain 2 must be refused at the home's arm with PSLVERR and reason 6, and die 1, armed alone, must refuse at the epoch with reason 1, with neither partition table nor the modified copy changed. After a region recall at the home the line must have left die 1, and the switch must be taken on both dies. Partition 1 then gets SLVERR on the region, and partition 5 of domain 1 reads the last write from both dies
   * - ``agree_direct_write_lock``
     - A first configuration by direct writes, with shadows that follow, and traffic under it. Once ``HOME_CTRL.enable`` has been set, a direct write of each kind of shadowed table on die 1 must get PSLVERR and a ``CFG_WRITE`` entry naming the register, and change neither copy, also after enable was cleared again. Shadow writes and a switch still change the tables, a tag write of a coherent word must start its recall and apply when it ends, and a tag write of another word must apply at once. A reset of die 1 must allow the direct writes of its first configuration again, while die 0 stays locked, and lock them again at die 1's enable
   * - ``agree_one_die_switch``
     - Die 1 alone arms a switch of its home calendar under traffic in every domain of both dies. It must be taken on die 1 with ``done`` and a count of 1, while die 0 shows nothing. Die 1's memory requests must follow the old calendar before its frame E and the new one from it (at least 50 after it, and not the old calendar throughout), die 0's the old one throughout, and the run ends with no link down, CRC error or fault
   * - ``agree_reset_held_wb``
     - Two trials in which die 1 writes back a modified line homed on die 0 and die 0 resets 4 or 16 cycles after the write-back is accepted. Die 0's tables are written again without ``HOME_CTRL.enable``, the write-back must be sent again in the new session, and a read-shared of the line from die 0's own cluster is presented 3,000 cycles before enable. The write-back must not complete before enable, and the read must return the written-back data. Recovery follows, and both dies read the last write
   * - ``agree_reset_held_sweep``
     - One trial of ``agree_reset_held_wb`` (die 0 reset 4 cycles after the write-back is accepted) with the local read ahead of the resent write-back. The PHY stays down from die 0's reset through its page tag sweep and table writes, the read is presented once the tables are written, and the PHY comes back 400 cycles after the read was accepted. Enable is set 200 cycles after the resent write-back has reached die 0. The test fails unless the read was accepted before die 1 sent the write-back again, and the read must return the written-back data. The read cannot be presented during the sweep itself, because every can-accept flag is low then, and a read accepted before the tables are written is answered DECERR by the port
   * - ``ctl_table_first_config``
     - The first configuration after reset, twice, with the same tables on both dies. The die that enables last writes a word of the region table and ``HOME_CTRL.enable`` in back-to-back transfers, placed before it samples its next control word: die 1 with the enable 30 cycles ahead, then, after a reset of both dies, die 0 with the enable 66 cycles ahead. ``STATUS.table_mismatch`` must read 0 on both dies for three periods, after which no fault, ``switch_refused`` or ``fault`` interrupt may be set, and each die's ``PEER_WORD_3`` must hold the other's ``TABLE_SUM`` with ``enabled`` set in ``PEER_WORD_HI``
   * - ``ctl_table_switches_e7``
     - Six switches on both dies at epochs E with E mod 8 = 7, each moving slot 1 between domains 1 and 3, with the tables equal on the two dies throughout and die 1 out of reset 41 cycles after die 0. Each switch must be taken on both dies with its count, ``STATUS.table_mismatch`` must read 0 on both dies from the arm to 11 frames after frame E, and the run ends as in ``ctl_table_first_config``
   * - ``ctl_table_switches_e6``
     - The same with four switches at epochs with E mod 8 = 6, each changing the limit of the unused region 7. It passed on the design before the table checksums followed the tables, so it does not show that fault

Calendar conformance
~~~~~~~~~~~~~~~~~~~~

In ``basic_rw``, ``bursts``, ``errors`` and ``noncoh_random`` every R beat, B and coherent
response and every memory AR and AW is recorded with its domain. At the end
the testbench searches for a frame offset under which, on die 0, every response lies in a
``RSP_CAL`` turn of its domain (a line's beats from the first cycle of the
turn, a B or coherent response in the first cycle), every memory AR leaves in
the first cycle of a ``HOME_CAL`` turn of its domain and every AW in the first
cycle of the turn after one, with at most one of each per turn, and under
which the same holds on die 1 with the offset moved by the 16-cycle PHY delay.
The offset is printed. With the response offset known, each
coherent response must come in exactly the first turn of its domain at least
four cycles after the request, one per turn.

Write order
~~~~~~~~~~~

The specification fixes the order of a domain's writes to one line by the
order in which they reach the home. A local write can reach the home only
after its AW is accepted, so we only need the cycle in which the remote write
reaches the home. The link monitor logs the remote write's ``WR`` packet with
the cycle of beat 4 of its slot. Beat 0 of that slot is on the home die's
``phy_rx_data_i`` 16 cycles after it was sent, and the home receives the packet
at receive position (s + 1, 1), six cycles after beat 0 of slot s. The
delivery cycle is therefore the logged cycle minus 4, plus 16, plus 6. The
local write is held back until 1 to 80 cycles after it.

A pair only tests the order when the remote write could still be overtaken,
so the test counts the pairs in which the remote write reached memory at
least 40 cycles after its delivery and after the local write was accepted
(memory AWs are logged), and fails when fewer than one pair in eight does.
A run prints the count, 85 of 128 pairs with seed 29.

Coherent home bench
~~~~~~~~~~~~~~~~~~~

``make test-home-coh`` runs the script ``home_coh`` of
``dv/tb/tb_home_coh.sv`` against ``lc_home`` with ``lc_sf``, outside the
top-level testbench. The local port, the peer, the label check and memory are
scripted. Each step checks the exact packets, responses, snoops and memory
writes it expects, and that nothing else happens in the 200 cycles after.

The bench also models the transmit side of the link, because the home keeps
a line closed after taking the peer's data until the link has acknowledged
the slot of its confirmation. Every packet that the home hands over waits in
its domain's queue and leaves in the domain's next slot of the default
schedule. Consecutive header packets share a header slot, and a header
packet behind a data packet rides in the data slot's beat 0. The beats of
each slot are passed to ``rply_store_*`` as ``lc_sched`` stores them, and the
slot is acknowledged ``+ack_delay=N`` cycles after its last beat (64 by
default, at least 8) by moving ``rply_oldest_seq_i``. A domain never has more
than eight slots unacknowledged, and a new session empties the queues and
windows. The script can hold a domain's slots or its acknowledgements and
release them later. The model also records the cycle in which beat 0 of
each new slot reaches the home, so a step can name the first new slot of a
domain after a given cycle.

The steps below take data from the peer in domain 0. While the line must stay
closed, each holds the domain's acknowledgements for 800 cycles (400 in the
last step) and requires that no AR or AW of the line, no snoop, no response
and no packet appears. Where the line then opens, the opening AR or AW must
come after the model acknowledged the confirmation's slot. The earlier step
in which the peer answers a local read-unique dirty also expects
``ANSWER_TAKEN`` with tracker field zero, because the domain sends nothing
else after the answer.

.. list-table::
   :header-rows: 1

   * - Step
     - What it checks
   * - Peer write-back held
     - The peer owns the line and writes it back. After the memory write and
       ``COH_DONE`` returning tracker 90, a local read-unique of the line
       waits. Once the acknowledgements are released it starts within three
       read cycles of the domain and gets ``E`` with the written data
   * - Answer taken, busy slots
     - A peer read-shared and then a local read-unique that snoop-invalidates
       the peer. The peer answers dirty after the snoop's slot and once the
       read's memory data is back, and the grant of the peer read is built
       in the next domain 0 slot, less than a frame after the snoop's slot
       (the step fails if it is not). The read gets ``M`` with the answer's
       data within 12 cycles of the answer. No ``ANSWER_TAKEN`` may be sent,
       and the cluster's write-back of the line reaches memory only after
       the model acknowledged the first new slot after the answer
   * - Answer taken, idle domain
     - As above without the peer read, and the answer comes 10 cycles after
       the snoop's slot. Exactly one ``ANSWER_TAKEN`` with tracker field zero
       must be handed over, 80 to 88 cycles after the domain's last new slot
       (a frame, then at most two rotation cycles of the domain). The
       cluster's write-back of the line reaches memory only after that
       packet's slot is acknowledged
   * - Answer written
     - A local read-shared takes a dirty snoop-shared answer. The read gets
       ``S``, memory is written and ``ANSWER_WRITTEN`` carries the HTN. A
       local read-unique of the line waits until that slot is acknowledged
       and then snoop-invalidates the peer
   * - Crossing write-back
     - A local read-unique's snoop misses on a held peer write-back and
       gets ``M`` with its data. The cluster hands its own write-back of the
       line over at once, and a plain peer write of the domain follows.
       Memory takes the peer's write-back (every strobe low) and then the
       plain write while the acknowledgements are held, and the cluster's
       write-back only after the ``COH_DONE`` slot is acknowledged
   * - Peer reset
     - A peer write-back's ``COH_DONE`` is unacknowledged and a local
       read-unique waits. A new session with ``peer_fresh_i`` opens the line,
       and the read starts within two read cycles of the domain and gets
       ``E`` with the written data

Cover points
~~~~~~~~~~~~

The tests are built so that these cases occur, and each test fails when its
case did not happen (no denied case, no request on the wire at a link drop,
no error placed in the wanted slot):

* every burst kind, size 1 to 16 bytes, 1 and 256 beats, lines of 1 to 4
  beats, a burst split into its first and last partial lines,
* each row of the classification table, label denial by each half of each
  rule, memory error on a read line and on one line of a write burst,
* local and remote access from each die in each domain,
* R beats of one domain between those of others, SLVERR lines inside an OKAY
  burst, DECERR bursts between served bursts of one domain,
* a CRC error in each domain's slot in each direction, random errors in any
  slot, link drop shorter and longer than the timeout, retrain, reset of
  each die,
* each semaphore operation local and remote, each error reason, each side of
  each label rule, a notification withheld and delivered on each die, two
  operations reaching a home in the same cycle, a release on the wire while
  its grant is replayed, and a peer reset with semaphores held,
* short and long stalls of coherent responses and snoops on each die, a
  response and a snoop taken after a stall on each die, a held snoop from the
  local home and from the link,
* short and long stalls of R and B on each die, at least 40 bursts whose first
  W beat waited for its AW, a remote write still waiting at the home when a
  local write of its line and domain was accepted.

Measurements
------------

Measurements run with the PHY at 16 cycles each way and memory at 100 cycles,
and print ``FIGURE`` lines. A measurement test runs to its end even after a
figure misses its target, so every figure is printed. Latency is counted from the cycle the AR is
accepted to the cycle of the last R beat. The arrival phase is set by
presenting the read when die 0's transmit frame, as seen by the link
monitor, is at the wanted position. Throughput counts lines whose last R beat
or B falls in a window of 4,800 cycles after 1,600 cycles of warm-up, with
each domain's queue kept full of single-line requests. The CRC penalty is the
largest difference in completion cycle of the affected domain's requests
between the two systems, while every other domain's trace is compared cycle
by cycle.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - Domain 0 remote 64-byte read, worst case over phases
     - 240 cycles at most
   * - Spread of that latency over phases
     - 40 cycles at most
   * - Lines per cycle of a domain with k slots
     - at least 0.95 k/80
   * - Delay of the affected domain after one CRC error
     - 160 cycles at most, other domains unchanged
   * - Coherent read-shared lines per cycle of a domain with k slots, with filter evictions
     - at least 0.95 k/80

Running
-------

The testbench is built and run with::

   verilator --binary --timing --assert -j 8 -Wno-fatal --x-assign unique \
     --x-initial unique -f rtl/lc_bridge.f -f dv/tb/tb.f --top-module tb_top \
     -Mdir build/tb/obj
   build/tb/obj/Vtb_top +test=noncoh_random +seed=7 +verilator+rand+reset+2 \
     +verilator+seed+22048059

Every run starts from a random initial state. ``scripts/sim.sh`` draws
Verilator's seed from the list entry's name, its ``+seed`` and its initial
state number (``+initial_state``, 1 unless the entry says otherwise), and
the first two lines of each log give the seed and the command that repeats
the run. ``make test`` runs every entry from state 1, and the random-traffic
and reset tests once more from state 2 (the entries ending in ``_state2``).

``make test`` runs the tests that CI runs and ``make test-full`` every
test. A test named in ``dv/tb/outside_ci.txt`` (or ``dv/sf/outside_ci.txt``
for the snoop filter list) runs only in ``make test-full``, so a new test in
a list runs in CI until its name is put in that file. CI must pass within
100 minutes on two cores, so it runs 77 of the 160 top-level entries and 15
of the 28 snoop filter entries. It leaves out the second initial states and
extra seeds of the random and reset tests, the isolation tests of domains 1
to 3, the long random runs of the snoop filter, and every directed test whose
features and review findings another CI test also reaches (the
``coh_basic_`` forms other than read-unique and the phase blocks of
``sem_latency`` after the first, for example). Every row of the feature table below
and every finding of ``doc/design_review.rst`` keeps at least one of its
tests in CI, but a few cases are then reached in CI only in part (see
"Features and their top-level tests").

Every bench that a mutant row names is built from a copy of the RTL in
which ``+mutant=N`` selects row N (see "Planted faults"), so the tests run on
that copy with no row selected. The selection is one comparison of a package
variable with the row number in front of the changed expression, and with no
``+mutant`` it always picks the product's expression.

``dv/tb/tests.txt`` lists every test with its plusargs. ``+name`` sets the
name printed in the result line, ``+max_cycles`` the watchdog and
``+verbose`` prints every completed request and memory write. ``+keep_going``
runs a test to its end after the first error, to see every figure and
failure. ``+part=K +parts=N`` runs block K of N of a sweep (the arrival
phases of ``sem_latency``), with every check of the sweep for its phases.
``+perturb`` changes the compared domain's traffic in the second
system of an isolation test, which must then fail. It shows that the
comparison can catch a difference.

Planted faults
--------------

``make mutants`` checks that the tests catch real faults. Each row of
``dv/mutants/table.tsv`` is a deliberate test bug: one RTL line, its faulty
replacement and the test that must fail on it. ``scripts/mutants.py draw``
picks lines with ``shuf`` from a fixed seed, half of them in control logic,
and takes each fault from a fixed list of operators. ``scripts/mutants.py
select`` writes one copy of ``rtl/`` to ``build/rtl`` with every row behind a
test of ``+mutant=N``, and the link, snoop filter, top-level and
``home_coh`` benches of ``make test`` are built from it. ``scripts/mutants.py
run`` then runs each row's test on the build of its bench with its row
selected. The product is never changed, and with no row selected the copy
behaves as the product. The run checks this by passing the first row's test
with no row selected, and every test of ``make test`` runs on the same
builds. A row in ``dv/mutants/outside_ci.txt`` runs only in ``make
mutants-full`` and keeps the status of the last run that held it. The file
names rows 8, 31, 42, 45, 46, 60 and 61, whose tests run longest before the
kill, and row 64, which needs a top-level bench build of its own, so that CI
fits two cores.

The table keeps the line number and which occurrence of the old text it is
(``2/3`` is the second of three identical lines in that file). When edits
move a line, the run follows its text if it is unique, or the same
occurrence while the file still holds that many copies. Otherwise the row
counts as not killed, so a run never quietly tests the wrong line. Rows are
only added by later draws. A row leaves the run only when it does not build
or its line is gone.

The run checks each row against its status. A ``joined`` row must be killed.
A ``survived`` row is a known issue, so it runs and is reported without
failing the run. A ``proved`` row runs its eqy proof
(``formal/mutants/mN.eqy``) on a plain copy of ``rtl/`` against a copy with
the change made outright, and the proof must pass within its time limit
(``doc/formal.rst``, "Equivalence of surviving mutants"). A ``drawn`` row
that has never run, or more than two ``waived`` rows, fails the run, and
``gone`` rows are only counted. The run ends with one line of counts and the
ids of the survivors.

When a line went away with a rewrite while its job stayed in the design, the
row's fault comes back as a new row on the line that does that job now. Rows
59 to 62 are such rows for 13, 49, 50 and 58. Row 59 has the fault of 13 on the
domain check of the local write count in ``lc_home``, because remote writes
are no longer counted. Row 60 has the fault of 49 on the orphan waiting
count, because the held count is gone. Row 61 has the fault of 50 on the
reset of the orphan taken flags, the only place that clears them now. Row 62
has the fault of 58 on the grant match in ``lc_trk_capture``, where the split
of ``lc_trk`` moved it, and runs against ``coh_random`` because the test first
named sends no coherent traffic. No row has been redrawn or had its fault
rewritten.

Rows 37, 59 and 63 run against ``home_coh``, the script of
``dv/tb/tb_home_coh.sv``, which the run builds as a fourth bench. Its step
for row 59 holds four local writes of domain 3 (two home turns in 20) at
the home and delivers a remote write of the same line behind them, and
memory must take the six writes in arrival order. Its step for row 37 fills
domain 0's three ways of a set with peer copies, keeps each line busy under
a local read whose delivery is held, and starts a new session in the cycle
after ``lc_sf`` cancels a fourth peer read. The read must be dropped without
a response, and its tracker number must then serve a new read of the line.
Row 37 is caught by the ``a_event_entry`` and ``a_event_outstanding``
assertions of ``lc_sf_table``, because the faulty home closes the dropped
read with a done event for a free filter entry, and not by the step's own
checks.

The step for row 63 builds the same busy set on other lines and starts the
new session in exactly the cycle in which ``lc_sf`` cancels the fourth read,
the cycle after the read's AR. The read must be closed without a response or
a retry. A new peer read with the same tracker number must then take the
same filter entry, which its local snoop shows by the HTN, and complete
normally. A second session during a later read of that tracker number must
still close its entry, so that a local read-unique of the line snoops the
peer and gets ``E``. Row 63 drops the cancelled read instead. The
assertions of ``lc_sf_table`` then stop its done event for the free entry,
and with assertions that do not stop the run the local read gets no snoop
and no response, because the retry flag left set closes the second read
without its done event.

Row 64 removes the hold of local reads while ``HOME_CTRL.enable`` is low,
which the held write-back case of ``doc/design_review.rst`` needs. Its test,
``agree_reset_held_sweep``, killed it in the full mutant run of commit
6658d31.

A row is placed by widening its changed operator or literal to the
expression around it, up to a bracket, a separator, an assignment or the
ternary, and selecting between the old and the new expression. A row that
cannot be placed this way (an expression that runs on past its line) or that
Verilator rejects in the copy (a constant expression, a generate condition or
a loop that must unroll) gets a build of its own, and the run names it and
the reason. ``select`` finds the second kind with a lint run of the copy. Each row's test runs from the same initial state as in ``make
test``. Only a failing test, the testbench's cycle watchdog included, kills
a row, never a build failure or a wall-clock time-out.

Coverage
--------

The link, snoop filter and top-level test lists run on Verilator builds with
``--coverage-line``, so every ``make test`` leaves one coverage file per test.
``make coverage`` merges the files of the last run and reports line and
branch coverage per RTL file against 90% each. In CI that is the subset
above. The builds are of the copy with the mutant selections, whose own
branches are wrapped in ``coverage_off`` so that only the product's
expressions count, and the figures are given against the files of
``rtl/``. The macro selection functions
of the RAM wrappers run only at elaboration and are left out with Verilator's
``coverage_off`` comment, which carries the reason beside it. The macro
branches of the wrappers are not built in simulation and do not count. The
cover points of the test plan are checked by the tests themselves, as the
section above says.

Features and their top-level tests
----------------------------------

Before a release we walk the requirements and check that every unit, target,
invariant and corner case is in the RTL and exercised by a top-level test in
``dv/tb/tests.txt``. The table names those tests, as read from their bodies.
The last column says which of them run in CI (``make test``). The others are
listed in ``dv/tb/outside_ci.txt`` and run only in ``make test-full``. The
rules that the link monitor, the cluster and memory models and the
scoreboard check in every test are not repeated here.

.. list-table::
   :header-rows: 1
   :widths: 36 46 18

   * - Feature
     - Top-level tests
     - In CI
   * - ``lc_port``: AXI4 slave, bursts split into lines, region table, domain from the partition ID
     - ``basic_rw``, ``bursts``, ``errors``, ``w_before_aw``
     - All
   * - ``lc_port``: coherent port, its five requests and two snoops, answers at the bound
     - ``coh_basic_read_shared`` to ``coh_basic_evict`` and their ``_stall`` forms, ``coh_random``
     - ``coh_basic_read_unique``, ``coh_random``
   * - ``lc_sched``: 16 slots of five beats, null slots carrying acks, no slot lent
     - ``isolation_d0``, ``perf_throughput``, ``switch_traffic``, ``agree_slot_one_sided``
     - All but ``isolation_d0``
   * - ``lc_link``: CRC-32, per-domain sequence numbers, acks and naks in the domain's own slots
     - ``perf_crc_d0`` to ``perf_crc_d3``, ``isolation_err_d0``, ``coh_random_errors``, ``faults_all``
     - All but ``perf_crc_d0`` to ``perf_crc_d2``
   * - ``lc_rply``: eight replay slots per domain, resent only in the domain's slots
     - ``perf_crc_d0`` to ``perf_crc_d3``, ``perf_crc_slot6``, ``sem_replay_release``, ``coh_corrupt_snoop_answer``
     - ``perf_crc_d3``, ``sem_replay_release``, ``coh_corrupt_snoop_answer``
   * - ``lc_trk``: 128 trackers in groups of eight per domain, ID remap, AXI order
     - ``noncoh_random``, ``max_burst``, ``resp_stall_random``, ``handover``
     - All
   * - ``lc_label``: page tags, label table, read and write rules, denial in the allowed cycle
     - ``label``, ``coh_deny_timing``, ``sem_label``
     - All
   * - ``lc_home``: AXI master, snoops of the local cluster, write order per domain
     - ``write_order``, ``write_order_remote_after_local``, ``home_gate``, ``coh_basic_read_unique``
     - All but ``write_order_remote_after_local``
   * - ``lc_sf``: ways split by domain, transient states, back-invalidation in the owning domain only
     - ``coh_filter_back_to_back``, ``coh_victim_busy``, ``coh_perf_throughput``, ``coh_isolation_d0``, ``handover_ways``
     - All but ``coh_victim_busy`` and ``handover_ways``
   * - ``lc_sem``: 64 semaphores, 32 per die, try-acquire at a fixed latency, labels, notifications only where the labels allow
     - ``sem_basic``, ``sem_latency_p0`` to ``sem_latency_p3``, ``sem_label``, ``sem_notify``, ``sem_isolation``
     - ``sem_basic``, ``sem_latency_p0``, ``sem_label``, ``sem_notify``
   * - ``lc_lctl``: bring-up with PHY ready and deskew, frame alignment, switches at a common epoch, error counters, retraining
     - ``bringup``, ``realign_local``, ``link_resume``, ``switch_traffic``, ``switch_one_die``, ``faults_all``
     - ``bringup``, ``switch_traffic``, ``faults_all``
   * - ``lc_cfg``: APB4 tables, shadows switched at epochs, configuration label, fault log, counters, interrupts
     - ``regs``, ``regs_shadow``, ``label``, ``faults_all``, ``apb_timing``
     - All
   * - Domain 0 read within 240 cycles, with a spread of 40 at most
     - ``perf_latency``
     - All
   * - 95% of k/80 lines per cycle
     - ``perf_throughput``, ``coh_perf_throughput``, ``coh_perf_dirty``, ``coh_perf_dirty_d0d3``
     - All
   * - One CRC error adds 160 cycles at most to its domain and nothing to the others
     - ``perf_crc_d0`` to ``perf_crc_d3``, ``perf_crc_slot6``
     - ``perf_crc_d3``
   * - A domain's port trace does not depend on other domains' traffic
     - ``isolation_d0`` to ``isolation_d3``, ``isolation_err_d0`` to ``isolation_err_d3``, ``coh_isolation_d0`` to ``coh_isolation_d3``, ``sem_isolation``, ``max_burst``, ``w_before_aw``, ``handover``, ``switch_one_die``
     - ``isolation_err_d0``, ``coh_isolation_d0``, ``max_burst``, ``w_before_aw``, ``handover``
   * - One writer or several readers, and every read returns the last write
     - ``coh_random``, ``coh_random_errors``, ``coh_random_stall``, and every ``coh_`` test through the coherence model
     - All
   * - A denied access changes no state
     - ``label``, ``coh_deny_timing``, ``sem_label``
     - All
   * - The home writes dirty snoop data and orphaned write-backs without a label check or fault
     - ``coh_home_write_no_fault``
     - All
   * - A peer read retried after a busy victim returns a write-back that reached memory after its first attempt
     - ``coh_retry_after_local_wb``, ``coh_retry_after_local_wb_one_way``
     - All
   * - Local reads after ``HOME_CTRL.enable`` wait for the peer writes held while it was 0
     - ``home_gate``, ``home_enable_held_reads``, ``agree_reset_held_sweep``
     - All
   * - Each domain's packets are delivered exactly once and in order through replay
     - ``isolation_err_d0``, ``coh_random_errors``, ``perf_crc_d0`` to ``perf_crc_d3``, ``resume_coh_outage_d0``
     - All but ``perf_crc_d0`` to ``perf_crc_d2``
   * - Home snoop crossing a write-back of the same line
     - ``coh_snoop_meets_peer_wb`` (the peer's write-back), ``coh_local_wb_vs_peer_snoop`` (the home die's own write-back)
     - Only ``coh_local_wb_vs_peer_snoop``
   * - Corrupted slot carrying a snoop response
     - ``coh_corrupt_snoop_answer``
     - All
   * - Filter eviction against the same domain's pending upgrade
     - ``coh_filter_evict_vs_upgrade``, ``coh_clean_unique_after_copy_lost``
     - Only ``coh_filter_evict_vs_upgrade``
   * - Semaphore release during the replay of its grant
     - ``sem_replay_release``
     - All
   * - Page tag change with accesses to the page in flight
     - ``label_tag_in_flight`` (plain reads and writes), ``coh_tag_change_in_flight``, ``coh_recall_read_unique_wb``, ``resume_recall_wb``, ``apb_timing_recall``
     - All but ``coh_recall_read_unique_wb`` and ``apb_timing_recall``
   * - A line whose data the home took from the peer stays closed until the peer has dropped its copy, so a resend after a home die reset is never older than a write the home made
     - ``coh_resend_wb_d0``, ``coh_resend_wb_d1``, ``coh_resend_dirty_answer``, ``coh_resend_merged_wb``, and the home die reset tests through the coherence model
     - All
   * - Reset of one die alone in mid-traffic
     - ``reset_die0``, ``reset_die1``, ``coh_reset_die0``, ``coh_reset_die1``, ``coh_clear_local_reads``, ``realign_local``
     - ``reset_die0``, ``coh_reset_die1``, ``coh_clear_local_reads``
   * - Access in the first cycle after a reset
     - ``bringup``, ``reset_die0``, ``reset_die1``, ``coh_reset_die0``, ``coh_reset_die1``
     - ``bringup``, ``reset_die0``, ``coh_reset_die1``
   * - No table check report with equal tables, at the first configuration with the enable right after the last table write and after switches of must-match tables
     - ``ctl_table_first_config``, ``ctl_table_switches_e7``, ``ctl_table_switches_e6``
     - All
   * - Replay timeout of 0, the only way back for a resend that fails again
     - ``ctl_replay_timeout_zero``
     - All
   * - ``SEM_LABEL`` write meeting a semaphore operation at its home
     - ``ctl_sem_label_edge``
     - All
   * - One session number per new session when the handshake after a die reset is repeated
     - ``ctl_session_relock``
     - All
   * - A bit error in the last training slots before a new session starts, and a new session that one die enters alone
     - ``ctl_session_alone_d0``, ``ctl_session_alone_d1``
     - All

Every row keeps a test in CI, and three cases run in CI only in part. A home
snoop that meets the peer's write-back on the link is checked, with a cover
point that it happened, only by ``coh_snoop_meets_peer_wb``. In CI only the
``home_coh`` step in which a peer write-back crosses a local read's snoop is
built for it, and the random tests may reach it by chance. The handover of
filter ways runs at the top level only in ``make test-full``, and in CI
through ``sf_drain`` and ``sf_drain_random`` of the snoop filter testbench.
The isolation tests compare a domain under other domains' coherent traffic
only for domain 0 in CI, while ``sem_isolation`` compares every domain under
semaphore and plain traffic.

# lc_bridge

`lc_bridge` is a chip-to-chip bridge for a two-die camera system. One instance
sits on each die, and the two talk over a 128-bit link in each direction to
form a 256 MiB shared memory window. Traffic belongs to four security domains,
and every resource that more than one domain uses is shared by a fixed
calendar, so what a domain sees at the ports depends only on its own traffic,
its own memory responses and link errors. Every access is checked at its home
die against per-page information-flow labels.

This is version 0.9. Every feature of the requirements is in the RTL and
exercised at the top level (`doc/verification.rst`, "Features and their
top-level tests"). It is not a release: the whole design misses 533 MHz,
six of the unit layouts pass sign-off and the others miss or have not
finished, and the top-level test on the
synthesized netlist has not run (see the known issues).

```
          die 0                                              die 1
 +-------------------------------+                +-------------------------------+
 | AXI4 slave --> lc_port        |                |        lc_port <-- AXI4 slave |
 | coherent   <-> |   ^          |                |          ^   |  <-> coherent  |
 |                v   |          |                |          |   v                |
 |              lc_trk ---+      |                |      +--- lc_trk              |
 |                |       |      |   128-bit      |      |       |                |
 |                v       v      |   link each    |      v       v                |
 | memory <-> lc_home  lc_sched -+-> way, 16 TDM -+-> lc_link  lc_home <-> memory |
 | (AXI4)      |  ^    lc_rply   |   slots/frame  |   lc_rply     |  ^   (AXI4)   |
 |         lc_label  \ lc_link <-+----------------+- lc_sched  lc_label           |
 | APB4 <-> lc_cfg     lc_lctl   |                |   lc_lctl     lc_cfg <-> APB4 |
 +-------------------------------+                +-------------------------------+
```

## Features

- AXI4 slave with 48-bit addresses and 128-bit data: INCR, WRAP and FIXED
  bursts, narrow and unaligned transfers, byte strobes, bursts split into
  64-byte line requests.
- Per-domain can-accept flags, per-domain write staging of 64 lines, and R and
  B responses in fixed per-domain response turns.
- 16-entry region table and 16-entry partition table, with DECERR and SLVERR
  classification.
- 128 outbound trackers, partitioned per domain in groups of eight
  (default 24/48/32/24).
- Label check at the home die: 65,536 page tags, 256 labels of 16
  confidentiality and 16 integrity bits, read and write rules, and denials
  that answer in exactly the cycle an allowed access would.
- Home agent with a 20-turn calendar, one AXI write ID per domain and writes
  acknowledged after the memory's B response.
- Time-division link: 16 slots of five beats per 80-cycle frame, CRC-32
  seeded with slot index and owner, per-domain sequence numbers, cumulative
  acks and naks, and per-domain go-back-N replay buffers of eight slots.
- A data slot's beat 0 also carries the next header packet of its domain's
  stream in a 42-bit short form, so a grant and the back-invalidation behind
  it share one slot. No schedule may give a domain more than 9 slots, the
  most its eight replay entries carry.
- Link bring-up with PHY deskew, training, frame alignment of die 1 to die 0,
  and sessions that resume after any link loss. Only a die reset starts a new
  session. At the link-down timeout the non-coherent requests to the peer
  complete with SLVERR and their tracker numbers wait for the late response,
  while coherent requests and semaphore operations wait for the link.
- Cross-die MESI coherence for coherent regions: the cluster's coherent port
  with snoops answered at a fixed bound, counted from the cycle the cluster
  takes the snoop, coherent trackers, a coherent home with a 16,384-line snoop
  filter (1,024 sets of 16 ways split by domain, four sets of a way to each
  RAM word) and a home transaction table per domain, snoop-shared to the peer,
  denied requests that answer at the allowed time, the recall of a coherent
  page's lines before its tag changes, the recall of a coherent region's lines
  before a table switch that revokes it (`REGION_RECALL`), and both sides of
  die resets (recovery mode, answer buffers, orphaned write-backs, recovery
  done, clearing after a peer reset). A home keeps a line closed after it
  takes a write-back or dirty answer from the peer until the link has
  acknowledged the confirmation that lets the peer drop its copy, so what the
  peer sends again after a home die reset is never older than memory.
- Responses and snoops that the cluster stalls on the coherent port are kept
  and sent in order, and each stall is logged as a `PORT` fault.
- 64 hardware semaphores, 32 homed on each die, reached by single-beat AXI
  accesses to a semaphore region: try-acquire answered at a fixed latency,
  release by the owner, label checks at the home and release notifications
  to subscribed domains on either die as pending bits and `irq_domain_o`.
- APB4 registers for every table, shadow tables switched at an epoch that
  both dies agree on over a control bit in every slot, two-step handover of
  tracker groups, a configuration label, fault log, counters and interrupts.
  A switch whose region, label or partition changes take a permission on a
  coherent region of this home is refused until a region recall holds that
  region.
  The dies compare CRC-32 checksums of their schedule, region and partition
  tables in every control word, report tables that differ as a `SCHEDULE`
  fault, and refuse a switch whose shadows of these tables differ. A switch
  of die-own tables only (calendars, trackers, filter ways, bases, labels)
  is taken by one die alone, and a slot that fails its CRC in two frames in a
  row takes the link down.
  After reset the home holds the peer's requests and the local cluster's
  reads and writes until software has written the tables and set
  `HOME_CTRL.enable`, whose first setting locks direct writes of the active
  tables. The home refuses a read or write that its own tables do not agree
  with, as a label denial.
  Filter ways are handed over in two steps as well, with a drain walk that
  back-invalidates a way's lines in the losing domain's home turns. The
  register header is `sw/lc_bridge_regs.h`.

The specification is `doc/interface.rst`. The unit contracts are in
`doc/microarchitecture.rst`, and each unit has a page under `doc/units/`.

## Building and testing

The tools are Verilator 5, slang, Yosys with read_slang, SymbiYosys with its
solvers and Python 3. The test
command is `make ci`, which `.ci/run` calls.

| Command | What it does |
|---|---|
| `make ci` | `lint`, `test`, `coverage`, `elab`, `formal` and `mutants`, as run by CI |
| `make lint` | Verilator `-Wall` and slang on the full-size design, and on `lc_sf` as its own top |
| `make test` | The link-layer testbench (`dv/link`), the snoop filter testbench (`dv/sf`), the top-level two-die testbench (`dv/tb`), every listed test except those named in the list's `outside_ci.txt`, and the three directed checks below |
| `make test-full` | `make test` with every listed test, outside CI |
| `make test-coh-smoke` | A directed check of the coherent requester side (`lc_port` and `lc_trk`) against behavioral homes (`dv/coh_smoke`) |
| `make test-home-coh` | A directed check of the coherent home (`lc_home` with `lc_sf`) against a scripted port, peer, label check and memory, with a model of the transmit slots and their acknowledgements (`dv/tb/tb_home_coh.sv`) |
| `make test-recall` | A directed check of the tag and region recall sequencer (`lc_home_recall`) with `lc_cfg`: recalled pages and lines against a reference, refused starts and open transactions, every refusal of `REGION_RECALL`, the arm's reason 6, release, and the end of the hold at a switch (`dv/recall`) |
| `make elab` | Yosys elaboration of the full design with checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | Every row of the planted-fault table except those in `dv/mutants/outside_ci.txt`: each fault selected in the test build of its bench and run against its test, or its equivalence proof run with eqy, and the counts |
| `make mutants-full` | `make mutants` with every row, outside CI |
| `make formal` | SymbiYosys noninterference and safety proofs on two copies of `lc_sched`, `lc_rply` and `lc_trk` at 2 domains, 4 slots and 4 trackers, and the same properties as SVA in Verilator |
| `make coverage` | Line and branch coverage of the RTL (Verilator `--coverage-line`) merged over the last runs of the three test lists, against 90% each |
| `make model` | The Murphi models of the coherence protocol (`dv/murphi`, needs the `rumur` package), outside CI |
| `make synth` | Bottom-up synthesis of the full-size design with the OpenROAD flow on ASAP7 (`FLOW_HOME` set): the large units side by side, then the top, then timing of the joined netlist at both corners and a table of units, outside CI |
| `make pnr` | Layout of each unit in `PNR_UNITS` with the OpenROAD flow, at full or reduced size (tops in `syn/reduced/`), each checked for unrouted nets, router DRC violations and negative setup or hold slack at 533 MHz, and a failure for each unit in `PNR_MISSING`, which has no layout yet. One unit at a time (`PNR_JOBS`), several hours in all, outside CI |
| `make netlist-xcheck` | A synthesized netlist (`XCHECK_UNITS`, the joined design by default) started from X in Icarus must leave reset with every control output known, outside CI |
| `make netlist-test` | The top-level test `coh_netlist_smoke` on the joined netlist in Verilator, each split unit verilated as a hierarchical block, outside CI |
| `make ram-equiv` | The macro-mapped RAM wrappers against the behavioral ones, outside CI |

The test plans are `doc/verification.rst` (top level),
`doc/verification_link.rst` (link layer) and `doc/verification_sf.rst` (snoop
filter). Tests that fail and stay in the suite are listed in
`dv/known_issues.txt` and below.

Every simulation starts from a random initial state. `scripts/sim.sh` draws
Verilator's seed from the list entry's name, its `+seed` and its initial-state
number, and each log begins with that seed and the command that repeats the
run. `make test` runs every entry from state 1, and the random-traffic and
reset tests once more from state 2 (the `_state2` entries). `sem_latency` runs
as four entries (`sem_latency_p0` to `_p3`), each sweeping 20 of the 80
arrival phases alone and under contention. The top-level testbench holds two
systems of two dies for the paired runs, and a system that a test never
brings up gets no clock, so a single-system test simulates one system.

The mutant table `dv/mutants/table.tsv` lists deliberate test faults. Each
row is a one-line change to a copy of the RTL, never to the product, and the
test that must catch it. The link, snoop filter, top-level and `home_coh`
benches are built from one copy of the RTL in `$(BUILD)/rtl`, in which
`+mutant=N` selects row N at run time (`scripts/mutants.py select`). With no
row selected the copy behaves as the product, so every test of `make test`
runs on this copy with no row selected, and `make mutants` runs each row's
test on the same build with its row selected. The selection's own branch is
left out of line and branch coverage. The directed recall and `coh_smoke`
checks, which no row names, are built from `rtl/` itself. Only a failing
test, the testbench's cycle watchdog included, counts as a kill. A joined row
must be killed. A proved row runs its eqy proof (`formal/mutants/mN.eqy`),
which compares a plain copy of the RTL with a copy that has the change made
outright, and a proof that fails, stays undecided or runs out of time fails
the run. A survived row is a known issue, so it runs and is reported without
failing the run. A drawn row that has never run, or more than two waived
rows, fails the run, and rows whose lines are gone are only counted. The run
ends with one line of counts.

The table has 65 rows. In the `.ci/run` of commit fd8be76, 45 of the rows
in CI were killed by their tests, 5 proved equivalent with eqy (24, 39, 43,
53 and 54) and 2 are waived on argument (23 and 57, whose proofs would need
`lc_bridge` as the top). None survived and 6 have lost their lines. Row 46
was among the killed rows there and has left CI since, because its test
runs 400,000 cycles into a hang before the kill, about 15 CPU minutes at
the end of that run. The seven other rows outside CI last ran on commit
1e82d06, with `scripts/mutants.py run --only` on the builds of its
`.ci/run`, and all seven were killed, row 64 on its own top-level bench
build. Rows 37, 59 and 63 run against `home_coh`, the script of
`dv/tb/tb_home_coh.sv`, on the build of `make test-home-coh`. Rows 59 to 62
and 65 bring back the faults of rows 13, 49, 50, 58 and 38 on the lines that
do their jobs now (`doc/verification.rst`, "Planted faults"). Row 64 removes
the hold of local reads behind held write-backs, and `agree_reset_held_sweep`
kills it. No row has been redrawn or had its fault rewritten.

`make ci` runs the six test targets and `mutants` in one `make -j` call and
then `coverage`, while `lint`, `elab` and `formal` run beside them in one job
whose log is printed at the end. `JOBS` is the core count. The mutant rows
start once their four benches are built, and the tests named in
`LONG_TESTS` start first in the top-level list. The coverage builds put
counters in the RTL only (`dv/coverage.vlt`), since `make coverage` counts
nothing else. Every Verilator build joins its C++ files into 16 compile units
of each kind (`--output-groups 16`) and compiles them through ccache when it
is installed, with its store in `$(BUILD)/ccache`.

CI runs a subset of the test lists, sized so that `.ci/run` fits in 100
minutes on two cores, and `make test-full` runs all of them. The entries
named in `dv/tb/outside_ci.txt` and `dv/sf/outside_ci.txt` are left out of
CI, so CI runs 77 of the 160 top-level entries, 15 of the 28 snoop filter
entries and all 20 link entries. Left out are the extra seeds and second
initial states of the random and reset tests, the isolation tests of
domains 1 to 3, the long random runs of the snoop filter (`sf_random_2` to
`_4`, `sf_random_sweep`, `sf_random_crowded`, `sf_drain_random`), and the
directed tests whose features and review findings a CI test also reaches.
`doc/verification.rst`, "Features and their top-level tests", says which
tests of each feature run in CI. Each feature and each finding of
`doc/design_review.rst` keeps at least one of its tests in CI. A test added
to a list runs in CI, and it is left out by adding its name to the list's
`outside_ci.txt`. Mutant rows leave CI in the same way through
`dv/mutants/outside_ci.txt`, which names rows 8, 31, 42, 45, 46, 60 and 61,
whose tests run longest before the kill (row 31's `sem_isolation` runs to
its cycle watchdog), and row 64, which cannot be selected at run time and
needs a top-level bench build of its own. `make mutants-full` runs them
too, and each was killed in its last run, as described above.

Every entry of the full lists last ran on commit 1e82d06, whose tests are
those of this tree and whose RTL differs from it only in the coherent
response pick of `lc_trk_coh_rsp`, the ready flags of `lc_trk_answer` and
the follow-up term of `lc_cfg` (see the known issues). `.ci/run` ran the 79 top-level, 15 snoop
filter and 20 link entries that were its CI subset then, and the other 81
top-level and 13 snoop filter entries ran with `scripts/run_tests.sh` on the same builds
on six cores (138.2 CPU minutes for the top-level entries, 35.8 for the snoop
filter entries). Every entry passed.

`.ci/run` passed on a clean clone of commit b19cdb5 (the RTL, tests and CI
lists of this tree) with an empty `HOME` on the 8-core machine, beside a
`make synth` run, in about 16 minutes of wall time. All 79 top-level, 15
snoop filter and 20 link entries of CI passed (49.8, 7.4 and 0.4 CPU
minutes), line and branch coverage were 98.5% (5,675 of 5,764) and 97.8%
(3,774 of 3,858), and the mutant rows in CI gave 44 killed, 5 proved, 2
waived and 6 gone. The entries outside CI were not run on this RTL.

The `.ci/run` before it passed on a clean clone of commit db6fdac, whose RTL,
tests and CI lists are those of this tree, with an empty `HOME` on the
8-core machine, beside a layout's detailed routing and a `make synth` run,
in 33.0 minutes of wall time and 197.2 CPU minutes (193.8 user and 3.3
system). All 77 top-level, 15 snoop filter and 20 link entries of CI
passed, line and branch coverage were 98.4% (5,617 of 5,706) and 97.9%
(3,737 of 3,819), and the mutant rows in CI gave 44 killed, 5 proved, 2
waived and 6 gone. Before it, 18 top-level tests chosen for the changed
tracker and configuration logic (`noncoh_random`, `coh_random`,
`coh_random_errors`, `handover`, `switch_revoke_dirty` and others) passed
on a bench of the same RTL.

The `.ci/run` before it passed on a clean clone of commit d873bfe, whose
tests and CI lists are those of this tree and whose RTL differs only in
those two `lc_trk` modules and `lc_cfg`, with an empty `HOME` on the
8-core machine with nothing else running, in 43.6 minutes of wall time and
260.6 CPU minutes (255.6 user and 5.0 system). The top-level list took 129.8
CPU minutes, the snoop filter list 15.2 and the link list 1.3, coverage was
the same as below, and the mutant rows in CI gave 44 killed, 5 proved, 2
waived and 6 gone. The run before it, on a clean clone of commit fd8be76
(the same tree with row 46 still in CI), passed under the same conditions
in 49.2 minutes of wall time and 276.9 CPU minutes (271.8 user and 5.1
system). The top-level list of 77 entries took 127.4 CPU minutes, the snoop filter list 15.7 and the link list 1.4,
and coverage was the same as below. That is slower per test than the run
below, on the same machine an hour earlier with more work beside it, so the
machine's speed varied by about a third between the two runs, and row 46
alone ran the last 15 minutes.

`.ci/run` passed on a clean clone of commit 1e82d06 with an empty `HOME` on
the 8-core machine, beside a `make synth` run with three jobs, in 32.6
minutes of wall time and 212.4 CPU minutes (208.7 user and 3.7 system). The
top-level list took 106.1 CPU minutes, the snoop filter list 10.1 and the
link list 0.9. Line and branch coverage were 98.4% (5,612 of 5,701) and
97.9% (3,736 of 3,818). The machine of this run is slower than the one of
the earlier figures below: on it, with nothing else running, `w_before_aw`
took 269 CPU seconds on the CI build of this tree and 287 on a top-level
bench of the RTL before the hold after peer data, against 346 in the loaded
`.ci/run`, so the rise against the earlier figures comes from the machine
and its load, not from the design.
On two cores of the same machine (`taskset -c 0,1`, a clean clone of commit
e5080e2, which differs from 1e82d06 in the README only, with an empty
`HOME`), while the other six cores ran the tests and mutant rows outside CI
and the X check of the joined netlist, `.ci/run` passed in 130.4 minutes
of wall time and 259.2 CPU minutes (255.4 user and 3.7 system), with the
top-level list at 141.3 CPU minutes. That misses the 100 minutes that CI
aims at on two cores (see the known issues). After it,
`coh_recall_read_unique_wb` and `resume_peer_reset_inflight` (546 CPU
seconds there) left CI. On two cores (`taskset -c 0,1`,
a clean clone of commit 71686d8, with an empty `HOME`) `.ci/run` of the
previous tree passed in 56.3 minutes of wall time and 112.2 CPU minutes,
while the other six cores ran the tests outside CI. Earlier, on an older tree,
`.ci/run` on two cores took 129 minutes of wall time and 254 CPU minutes
and passed, on a clean clone of commit 790c630 with an empty `HOME`, pinned
to two cores of the 8-core machine (`taskset -c 0,1`) while the other six
ran synthesis, layouts and tests. The top-level list took 126.8 CPU minutes
there, against 84 for the same tests beside other work on eight cores, so
the pinned cores ran about a third slower. Later commits moved mutant row
64, whose own bench build took about half an hour of the run, five more
long mutant rows and two top-level tests out of CI.

Each run of a test list writes the CPU time (user and system) of every test
to `cpu.txt` in its log folder, slowest first, and prints the list's total.
Profiles with `perf` show that the test time goes into the RTL itself. In a
`coh_random` run on the top-level coverage build, 87% of the samples fall in
the design's sequential and combinational code and about 1% in the testbench
classes. In an `sf_random_3` run, 87% fall in the combinational logic of
`lc_sf`, which Verilator evaluates four times a cycle there, at both clock
edges and at the bench's two stimulus steps. The clock generator is a delay
loop that wakes that logic at the edges as well, so a stimulus loop that did
not wait on the edge would save nothing.

Build settings were compared on the snoop filter coverage build of
`test-sf` (`rtl/` itself, `JOBS=2`) on the two idle cores, one build and one
run each:

| Setting | Build CPU | `sf_busy_full` | `sf_random_1` |
|---|---|---|---|
| One C++ file per part (`--output-groups 0`), `-O1` | 450 s | 17.6 s | 155.5 s |
| 16 compile units of each kind, `-O1` | 423 s | 19.9 s | 136.6 s |
| 16 compile units of each kind, `-O2` | 589 s | 17.3 s | 146.7 s |

The grouped build saves 6% of the build CPU, most of it system time spent
loading the precompiled header once per file (the top-level header is 137
MB, and each compile of an empty file with it took about one CPU second).
`-O2` costs 39% more build CPU and did not run the tests faster by more than
the spread of single runs, so the builds stay at `-O1` with 16 groups. The
function and file splitting (`--output-split 20000 --output-split-cfuncs
500`) was kept as it was and not measured against Verilator's defaults. The
top-level coverage build of `rtl/` with one file per part took 30 CPU minutes
(27.5 user, 2.5 system) with `JOBS=3` on the loaded cores, of which 3.1 were
Verilator's own.

`make model` checks the cross-die protocol model of one domain (two dies, one
home, the per-domain ordered link with slot loss in both directions and
go-back-N replay) in six configurations (base, two filter ways, page-tag
recall, die reset, a link outage that resumes the session, and resend, a die
reset after which the survivor resends data the home's cluster may have
written again) and the home and snoop filter pipeline model with a two-turn
calendar. The verifiers are built in `$(BUILD)/murphi`. So that each run
finishes within five minutes on a loaded machine, only the outage run loses
slots (a loss only delays a stream in order), and only the outage and resend
runs have two writes per line. In the last `make model` run on two threads,
at a load average of 9 to 16, every configuration passed: base 1,154,467
states in 24 s, recall 999,232 in 23 s, two filter ways 892,916 in 23 s, die
reset 1,509,731 in 45 s, outage 1,169,652 in 31 s, resend 648,669 in 16 s and
the pipeline model 944,290 in 54 s. With the home's hold after peer data left
out by hand, the resend run reports a write-back resent after a home die
reset that puts an older version over a later write. The main things left
out are a die reset during an outage, a second write to a line together
with three requests per cluster or a tag write, and clean-unique, recall and
resets in the pipeline model. `doc/coherence.rst` gives the details.

## Measured results

With the PHY model at 16 cycles each way and memory at 100 cycles.

| Figure | Target | Measured | Target of `make` |
|---|---|---|---|
| Domain 0 remote 64-byte read, AR accepted to last R beat | at most 240 cycles | 214 to 233 cycles over 80 arrival phases, both dies | `test-top` (`perf_latency`) |
| Spread of that latency over arrival phases | at most 40 cycles | 19 cycles | `test-top` (`perf_latency`) |
| Remote read throughput, domains 0 to 3 (4, 8, 3, 1 slots) | 95% of k/80 lines per cycle | 100% of k/80 in every domain | `test-top` (`perf_throughput`) |
| Remote full-line write throughput, domains 0 to 3 | 95% of k/80 lines per cycle | 100% of k/80 in every domain | `test-top` (`perf_throughput`) |
| Domain 1 at the slot limit of 9, reads and writes | 95% of k/80 lines per cycle | 0.1125 lines per cycle (100% of k/80), and an arm for 10 slots refused with reason 7 | `test-top` (`perf_throughput`) |
| Added latency from one CRC error, domains 0 to 3, worst direction | at most 160 cycles | 80, 80, 100 and 160 cycles | `test-top` (`perf_crc_d0` to `perf_crc_d3`) |
| Error in domain 2's slot 6, measured write in slot 10 | at most 160 cycles | both writes move by 80 cycles | `test-top` (`perf_crc_slot6`) |
| Added packet delay from one CRC error, link layer alone, domains 0 to 3 | at most 160 cycles | 80, 70, 120 and 160 cycles | `test-link` (`link_crc_penalty`) |
| Added delay from one corrupted data slot with a riding packet, domains 0 to 3 | at most 160 cycles | 80, 70, 80 and 160 cycles | `test-link` (`link_rider_nak`) |
| Riding packets under random CRC errors | exactly once, in order | 7,749 data slots with riding packets, 148 of them among 388 corrupted slots, nothing lost or repeated | `test-link` (`link_rider_errors`) |
| Other domains' timing under one CRC error | unchanged | unchanged, cycle for cycle | `test-top` (`perf_crc_*`), `test-link` (`link_crc_penalty`, `link_rider_nak`) |
| Domain 0 coherent read-shared from die 0, request accepted to response | | 211 to 230 cycles with the home on die 1, 131 to 150 with the home on die 0, 191 to 210 when die 1 holds the line dirty, over 80 arrival phases | `test-top` (`coh_perf_latency`) |
| Coherent read-shared throughput from die 0, home on die 1, every grant back-invalidating a line of the domain | 95% of k/80 lines per cycle | 100% of k/80 in every domain, with 305, 629, 234 and 79 back-invalidations in the window, and 100% without evictions | `test-top` (`coh_perf_throughput`) |
| Coherent read-unique throughput across the link, every domain at once, every grant back-invalidating a line that the requester holds modified | 95% of k/80 lines per cycle | 100% of k/80 in every domain, counted as grants and as dirty answers, with every slot of the window in both directions a data slot with a riding packet | `test-top` (`coh_perf_dirty`) |
| Coherent port stalls on both dies, random coherent traffic | nothing lost, one `PORT` entry per stall run | one writer or several readers and the last write throughout, and `FAULT_COUNT` equal to the stall runs the testbench counted | `test-top` (`coh_random_stall`, `coh_random_stall_s167`, `coh_basic_*_stall`) |
| Line and branch coverage of the RTL over the three test lists (Verilator `--coverage-line`) | 90% each | 98.4% of lines (5,532 of 5,621), 97.8% of branches (3,689 of 3,771) | `coverage` after `test` |
| Isolation: each domain's port trace against paired runs with other traffic | identical | identical for every domain, with and without link errors | `test-top` (`isolation_*`, `coh_isolation_*`, `max_burst`), `test-link` (`link_isolation`) |

Synthesis with the stock OpenROAD flow on ASAP7 (`make synth`, timing of
the synthesized netlist before placement, ideal clocks, no wire
parasitics, commit 7fc2ca1, whose RTL differs from this tree only in the
read hold of `lc_trk_dispatch`, so `lc_trk` has not been synthesized since
that change). The coherent
design is synthesized bottom-up, and each unit is timed alone with the
SDC's port budgets on its own ports. The joined design follows the table.

| Unit | Cells | Flops | Macros | Setup at WC |
|---|---|---|---|---|
| `lc_bridge` without `lc_home`, `lc_trk` and `lc_port` | 189,771 | 13,594 | 63 | +244.9 ps |
| `lc_port` | 125,996 | 20,400 | 56 | +70.1 ps |
| `lc_trk` | 224,447 | 26,046 | 33 | -11.0 ps, from input ports (missed) |
| `lc_home` without `lc_home_coh` | 125,668 | 19,879 | 38 | +55.2 ps |
| `lc_home_coh` without `lc_sf` and `lc_home_coh_hold` | 278,932 | 39,147 | 128 | -367.8 ps, from input ports (missed) |
| `lc_home_coh_hold` | 82,235 | 9,214 | 0 | -83.5 ps, from an input to an output port |
| `lc_sf` | 264,546 | 22,090 | 32 | -2,090.0 ps (missed) |
| Sum of the units | 1,291,595 | | 350 | |

The per-unit hold figures of this run were not tabulated. Every hold
failure of the joined design is an input port of `lc_port` wired straight
to a write address or data pin of a RAM macro, where the 30 ps minimum input
delay meets the macro's 50 ps hold time with no logic between. Synthesis
does not repair hold, and the layouts buffer such pins, as in `lc_rply`
below, so these figures are no sign-off result.

Timed as one design at both corners (`make synth`, commit 7fc2ca1, 20
minutes of wall time with `SYN_JOBS=3` on the 8-core machine beside test
runs), the joined netlist has 1,291,595 cells and 350 macros. Its setup
slack at WC is -2,261.2 ps on 62,051 failing endpoints, against -2,820.5 ps
on commit 6dade43 before the received packet of `lc_link` left from flops,
and its hold slack at BC is -20.0 ps on 1,120 endpoints, the input-to-macro
paths of `lc_port`.

Unit layouts with the same flow (`make pnr`, or one unit with
`make pnr-unit-<unit>`) are signed off by `syn/check_layout.py` on the
routed design: every net routed, no router DRC violation, and no negative
setup slack at WC or hold slack at BC with the extracted parasitics. In a
layout the port budgets count from the clock at one of the unit's flops
(`doc/synthesis.rst`, "Constraints"). The minimum input delay is 30 ps,
below the fastest clock-to-output of the fast-corner flops, and hold is
repaired with 20 ps to spare (`HOLD_SLACK_MARGIN`, from commit 089515e on).

Each unit of `lc_bridge` is its own layout, so the top, which holds only
instances and wiring, has none. A unit past 40,000 cells is laid out at a
reduced size through a small top in `syn/reduced/` that instantiates the
product's module with a smaller configuration struct and, where a size comes
from a package constant, a copy of that package written into the build
folder with the values changed. `doc/synthesis.rst` ("Layout", table
"Layout units") lists every value that differs from the full size. The units
and their layouts:

| Unit | Layout | Size |
|---|---|---|
| `lc_rply`, `lc_home_recall`, `lc_lctl`, `lc_link`, `lc_label`, `lc_sched`, `lc_sem` | the unit | Full |
| `lc_cfg` | `lc_cfg_reduced` | 4 region and 4 partition entries instead of 16 |
| `lc_trk` | `lc_trk_reduced` | 12 trackers in groups of 3, replay depth 2, 4 peer snoops per domain |
| `lc_home_coh_hold` | `lc_home_coh_hold_reduced` | `TrackerWidth` 5 (64 transaction IDs instead of 256), 16 table entries per domain |
| `lc_sf` | `lc_sf_reduced` | 8 ways of 1,024 sets instead of 16, 4 table entries per domain, 40 hold slots |
| `lc_port`, `lc_home`, `lc_home_coh` | None | `make pnr` names them and fails |

`lc_rply`, `lc_home_recall`, `lc_lctl`, `lc_link`, `lc_label` and
`lc_home_coh_hold_reduced` pass sign-off. `lc_sched` routes without a DRC
violation but misses setup by 13.4 ps. `lc_cfg_reduced` and
`lc_trk_reduced` lost their detailed routing to the kernel's out-of-memory
killer while other layouts routed beside them, `lc_sf_reduced` misses
setup by 960.6 ps after global routing and was not routed further, and
`lc_sem` (64,493 cells at full size) was taken to global routing only. So
`make pnr` fails, and the known issues give each miss. Each row below is one
run at the commit it names. `lc_rply`, `lc_home_recall` and `lc_lctl` were
not laid out again after later changes of `lc_pkg` (a packet opcode) and of
the flow settings of other units, and `lc_trk_reduced` and
`lc_cfg_reduced` ran on the RTL of this tree.

| Unit | Cells and macros | Core | Setup at WC (WNS, TNS) | Hold at BC (WNS, TNS) | DRC | Routed | Wall time | Peak memory | Commit | Sign-off |
|---|---|---|---|---|---|---|---|---|---|---|
| `lc_rply` | 2,417 and 1 | 5,411 um2 | +65.4 ps, 0 | +12.2 ps, 0 | 0 | Yes | 9 min | 2.6 GB | 089515e | Passed |
| `lc_home_recall` | 5,426 | 2,043 um2 | +577.7 ps, 0 | +21.2 ps, 0 | 0 | Yes | 12 min | 2.5 GB | f529099 | Passed |
| `lc_lctl` | 23,360 | 16,462 um2 | +326.8 ps, 0 | +30.0 ps, 0 | 0 | Yes | 32 min | 14.3 GB | 1fb6a26 | Passed |
| `lc_link` | 12,159 | 5,062 um2 | +173.7 ps, 0 | +22.2 ps, 0 | 0 | Yes | 13 min | 6.2 GB | 7fc2ca1 | Passed |
| `lc_label`, macro columns | 13,715 and 36 | 62,416 um2 | +156.5 ps, 0 | +29.4 ps, 0 | 0 | Yes | 55 min | 14.9 GB | f080062 | Passed |
| `lc_home_coh_hold_reduced` | 23,776 | 7,488 um2 | +6.1 ps, 0 | +32.6 ps, 0 | 0 | Yes | 90 min | 7.7 GB | dfcaead | Passed |
| `lc_sched`, 30% core and 6 um macro halo in x | 32,642 and 26 | 20,116 um2 | -13.4 ps, -13.4 ps (1 endpoint) | +28.0 ps, 0 | 0 | Yes | 136 min | 14.0 GB | 75c40a2 | Failed on setup |
| `lc_cfg_reduced` | 44,901 (global route) | 13,548 um2 | +63.5 ps, 0 (global route) | +21.4 ps, 0 (global route) | Not reached | No, killed at 50% of the first pass when the machine ran out of memory | 53 min to the kill | 11.0 GB | 3f3d26a | Not finished |
| `lc_cfg_reduced`, second routing | | | | | Not reached | No, killed at 70% of the first pass when the machine ran out of memory | 37 min of detailed routing | 12.8 GB | 3f3d26a | Not finished |
| `lc_cfg_reduced`, third routing | | | | | Not reached | No, stopped at 30% of the second pass (14,604 violations after the first) for lack of time | 50 min of detailed routing | 13.5 GB | 3f3d26a | Not finished |
| `lc_trk_reduced`, clock buffer every 10 um | 49,902 and 37 (global route) | 39,866 um2 | +10.9 ps, 0 (global route) | +20.0 ps, 0 (global route) | Not reached | No, killed at 20% of the first pass when the machine ran out of memory | 56 min to the kill | 15.3 GB | 917735e | Not finished |
| `lc_trk_reduced`, first run | | | | | Not reached | No, the CTS hold repair stopped at its buffer limit | 26 min to the failure | 0.9 GB | e435f6b | Failed in CTS |
| `lc_sf_reduced` | 32,120 and 16 after synthesis | 21,916 um2 | -960.6 ps, -677.1 ns (global route) | +20.3 ps, 0 (global route) | Not reached | No, not taken past global routing | 91 min | 1.5 GB | abf7362 | Not finished |
| `lc_sem` | 64,493 (global route) | 17,898 um2 | +3.3 ps, 0 (global route) | +22.4 ps, 0 (global route) | Not reached | No, stopped after global routing | 38 min to global routing | 1.8 GB | 75c40a2 | Not finished |

Figures marked global route were taken by hand with `syn/report_layout.tcl`
on `5_1_grt.odb`, with global route parasitics, so they are no sign-off
figures. The runs ran beside each other on the 8-core machine, with
`NUM_CORES` of 2 to 4, and the earlier runs of these units, which no longer
count, are in `doc/synthesis.rst` ("Unit layouts").

`lc_label` failed in detailed placement before (`DPL-0036`): the flow's
macro placer packed its 36 RAM macros edge to edge, every fakeram pin sits
on the left edge of its macro, and the resizer's buffers at the pins of a
macro on the bottom edge had no legal site within reach. Its macros are now
placed by `syn/macro_columns.tcl` in columns of back-to-back pairs, so that
every pin faces a channel of rows, and on the M4 tracks of their pins. An
intermediate version that left the pins between tracks made the router
search ever larger boxes until it stopped with `DRT-0255` at 18.6 GB.
`lc_sched` and `lc_trk_reduced` still use the macro placer, with a 6 um
halo in x, and have not been tried with the macro columns.

`make netlist-xcheck` passes on the synthesized netlists of the `lc_rply`,
`lc_lctl`, `lc_home_recall`, `lc_sched` and `lc_link` layouts of the table
(`XCHECK_UNITS=<unit>`), and the same testbench fails on an `lc_lctl`
netlist whose flop resets are tied off. On the `lc_label` layout netlist it
fails: `fault_valid_o` is known and low after reset, but the fault record
`fault_o` (kind, domain, partition and line of the denied access) holds `X`,
because it comes from the unreset data registers of the check result, and
the testbench counts every port whose name contains `fault` as a control
output (see the known issues).

`doc/synthesis.rst` gives the macro mapping, the failing paths and the runs
before this one, and how the bottom-up synthesis, the unit layouts and
the netlist checks are run.

`make formal` proves, at 2 domains, 4 slots and 4 trackers, that domain 0's
outputs of two copies of `lc_sched` with `lc_rply` are equal when only domain 1's
inputs differ (bounded, 50 cycles), the same for `lc_trk` with the second
copy's domain 1 idle (bounded, 45 cycles), the safety properties of the three
units (bounded, 40 to 50 cycles), and the calendar, acknowledgement and
replay-window properties without a bound (abc pdr). The proofs fix the reset
phase and receive offset, hold the calendar running and the tables constant,
and `doc/formal.rst` lists what else they leave out. The transmit harness
builds data slots with riding packets, and a link-down timeout in the tracker
harness resumes the session. All nine tasks passed in the last CI run, where
they took about 7 minutes with three proof jobs beside the test builds.
Each task has an hour, and a task that runs out of time fails.

## Known issues

- While a page tag or region recall holds, a held coherent read at the head
  of its domain's read queue also holds up the reads behind it. A region
  recall holds for at least 1,024 of the domain's home turns, and until the
  switch epoch after that.
- Only one region recall can hold at a time, so a switch that revokes a
  permission on two coherent regions of one home cannot be armed at once and
  must be made in steps (`doc/interface.rst`, "Revoking label and partition
  changes"). A partition change on a requesting die for a region homed on
  the other die is caught by the home's arm check only while the partition
  tables of the two dies are equal, and a partition whose domain changes
  must have no request outstanding at the epoch, which is left to software.
  The revoke check counts only the label entries that a page tag has named
  since reset.
- Tables are shadowed and switched at an agreed epoch (`doc/interface.rst`,
  "Reconfiguration at epochs"). Direct writes of the active tables take
  effect at once and are locked from the first setting of
  `HOME_CTRL.enable`, so a direct write of `SF_WAYS`, which moves a filter
  way together with its lines, can only happen before traffic. A CRC error
  that hides the control word from one die only can leave the dies with
  different tables. A differing schedule takes the link down and is reported
  at training, and other differing must-match tables are reported by the
  table check within 1,600 cycles, but traffic runs on each die's own tables
  until software mends them with a switch.
- A cluster that stalls R, B, the coherent answers or the snoops delays the
  responses of every domain, and a memory that drops its ready signals delays
  every domain's home turns, so both break isolation (see the rules in
  `doc/interface.rst`). Nothing is lost, and each stall of the cluster is
  logged as a `PORT` fault.
- The home returns tracker numbers only in `COH_DONE`, although grants and
  errors may carry them too, and it raises no error for an untracked peer
  write-back or evict outside recovery, because a back-invalidation that
  crosses an evict looks the same.
- Counted as lines that are neither blank nor comments, ahead of the
  assertions, `lc_home` holds about 760 lines of logic, `lc_home_coh` about
  710 and `lc_trk` about 650 after its split into `lc_trk_state` and
  `lc_trk_respond`, over the style's guide of about 600.
- The coherent design misses 533 MHz. In the `make synth` run of commit
  7fc2ca1 the joined design has setup slack -2,261.2 ps at WC on 62,051
  failing endpoints. The worst path runs from the turn cycle of `lc_lctl`
  into the fetch of `lc_home_rsp` and `lc_home_coh_hold` (35 levels), and
  the paths from the received packet of `lc_link` into the home's read
  queues, filter table and hold-back state now miss by 1.3 to 1.9 ns.
  Inside units, `lc_sf` keeps -2,090.0 ps from its stage 3 register to the
  table entries. Timed alone, `lc_home_coh_hold` misses by 83.5 ps,
  `lc_home_coh` by 367.8 ps and `lc_trk` by 11.0 ps, all from input ports.
  Registers at the unit boundaries would move the latencies that the
  specification states, so they have not been made. `lc_trk` has not been
  synthesized since its read hold after dirty answers, and neither
  `lc_trk_reduced` nor any other layout was run on that change. The packet
  and domain registers of `lc_link`'s delivery are reset synchronously, the
  one exception to the asynchronous reset, because the library's
  asynchronous-reset flops drive their 50-pin nets too slowly
  (`doc/units/lc_link.rst`). The synthesis hold
  failures of -20.0 ps are input ports wired straight to RAM macro pins,
  which synthesis does not repair (see "Measured results").
- When both dies have reset and one of them enters the first new session
  alone, the second new session counts as a peer reset on that die too, so
  its home clears its filter again and holds the peer's coherent requests
  for up to 1,024 home turns of each domain, although its filter holds
  nothing. This follows from the session rules and was found by reading
  `lc_lctl`. No test measures it.
- `ctl_session_alone_d0` and `_d1` accept an OKAY answer that arrives after
  a new session for a request outstanding at it, because the specification
  gives no latency that tells it apart from a response already on its way.
- Just after a reset of die 0, die 1's training slots carry `locked` set
  together with its old epoch, which `doc/units/lc_lctl.rst` does not
  describe, and die 0 sends a proposal for one slot that it withdraws at
  once. Both were seen in `ctl_session_relock`, which allows for them, and
  neither has been traced further.
- `make pnr` fails. Of the unit layouts `lc_rply`, `lc_home_recall`,
  `lc_lctl`, `lc_link`, `lc_label` and `lc_home_coh_hold_reduced` pass
  sign-off, and the others miss as follows (figures in "Measured results").
  - `lc_sched` misses setup at WC by 13.4 ps on one path, from the slot
    index in `time_i` through the owner lookup of the slot decision to a
    read address pin of a transmit queue macro, whose bank the macro placer
    split across the core. No RTL change keeps the port behaviour exact,
    because the active tables can be written directly until they are
    locked, and the macro columns have not been tried on it.
  - `lc_cfg_reduced` and `lc_trk_reduced` have no detailed routing. Each
    run was ended by the kernel's out-of-memory killer while other layouts
    routed beside it (at 11.0 and 12.8 GB, and at 15.3 GB), and after global
    routing both met timing. A third routing of `lc_cfg_reduced`, beside
    `.ci/run`, ended its first pass with 14,604 violations after 39 minutes
    and was stopped in the second for lack of time. Detailed routing of 13,000 to 50,000 cells took
    5 to 15 GB here, so such a layout needs most of the machine to itself.
    The full-size `lc_cfg` paths from `time_i` into the fault log are 58 ps
    longer than in the reduced unit, which leaves a full-size layout little
    margin there.
  - `lc_sf_reduced` misses setup by 960.6 ps after global routing and was
    not routed further. The path runs from the stage 3 register and from
    the sweep start through the filter match (about 0.8 ns), the hold query
    against every hold slot (0.7 ns) and the table update (0.6 ns). It
    needs a pipelining change of `lc_sf` that has not been made.
  - `lc_sem` has 64,493 cells at full size and was taken to global routing
    only, where its register read from `reg_raddr_i` to `reg_rdata_o`
    keeps 3.3 ps. It has no reduced top.
  - `lc_port`, `lc_home` and `lc_home_coh` have no layout, and `make pnr`
    names them and fails (`PNR_MISSING`). Most of `lc_port` is per-domain
    state, and its two-domain reduced top (`lc_port_reduced`, not in
    `PNR_UNITS`) still has 63,827 cells. At 16 tracker numbers the read
    buffer banks of `lc_home` fall under the macro threshold and turn into
    flops, so a reduced `lc_home` with all four home units had 274,832
    cells, and no configuration near 35,000 cells has been found for
    either. These need layouts of their own submodules.
  - `make netlist-xcheck XCHECK_UNITS=lc_label` fails on the `lc_label`
    layout netlist, with `X` on the fault record `fault_o` in every cycle
    after reset while `fault_valid_o` is known and low. Either the record's
    registers must be reset or the check must tell a record qualified by
    its valid from a control output. Neither has been done.
  - `lc_home_coh_hold_reduced` meets the input to output path that its
    split run missed with 6.1 ps, but at full size that select covers four
    times as many table entries, so the layout does not show the full size
    meeting it.
- `make netlist-xcheck` passed on the joined netlist of commit bb5315d
  (`XCHECK_UNITS=lc_bridge`, 22 control outputs, no `X` in 33 checks, in
  5.7 minutes with a peak of 14.2 GB), on the `lc_rply`, `lc_home_recall`
  and `lc_lctl` layout netlists and on the `lc_home_coh_hold` split
  netlist. It passed again on the joined netlist of commit 4a163aa (22
  control outputs, no `X` in 33 checks, 10.5 minutes beside other runs,
  peak 14.5 GB). `make netlist-test` fails because it cannot be built on this
  machine. On commit ee77974 its first Verilator run, which reads the whole
  netlist, was stopped twice by a memory guard while still linking, at
  11.2 GB and at 17.2 GB, so the test never ran
  (`doc/synthesis.rst`, "Netlist checks"). The `lc_home_coh` and top split
  netlists alone did not get through Verilator 5.052 in 13 and 6 minutes.
- Mutant 37 (`lc_home_coh_hold`, a cancelled peer read never marked for
  its retry) is killed only by the `a_event_entry` and
  `a_event_outstanding` assertions of `lc_sf_table`. In the `home_coh` step
  that starts a new session while a cancelled peer read waits for its
  retry, the faulty home closes the read's entry with a done event for a
  free filter entry, which nothing at the home's ports shows. The step for
  a session in the cancel cycle does not see it either, because the read
  cancelled in that cycle is closed without the flag, and with assertions
  that do not stop the run, `home_coh` passes on this mutant. At the top level
  `coh_session_meets_retry` makes a new session meet waiting retries, but
  it has not been run on this mutant. Rows 23 and
  57 are waived on argument. An eqy proof of 23 at `lc_link` shows `rx_pkt_o` differing while
  `rx_valid_o` is low, and 57 changes only data that `lc_home_coh_answer`
  does not store, so both would need a proof with `lc_bridge` as the top,
  which has not been run (`doc/formal.rst`).
- `agree_reset_held_wb` also passes on the design before local requests
  were held with the peer's while `HOME_CTRL.enable` is low, so it does not
  show that this hold is needed. Its local read is presented after the link
  is back up, when the resent write-back has most likely reached the home
  already, and the home in recovery snoops the peer for that read.
  `agree_reset_held_sweep` holds the link down until the local read has
  been accepted, so the read reaches the home first, and it kills mutant
  row 64, which removes the hold.
- A new session cannot start at a home in a cycle in which `lc_sf` cancels
  a peer read, so no top-level test reaches that case, and only the
  `home_coh` step that drives the home's session input itself does (mutant
  row 63 is killed there alone). Both dies enter `UP` at the start of a
  frame, so the new session reaches the home in frame cycle 0 whenever the
  reset is released, which is the first cycle of a home turn, and a peer
  read is cancelled in the second. `HOME_CAL` only moves turns between
  domains and does not change this. `coh_session_meets_retry` therefore
  checks that a new session meets cancelled reads waiting for their retry
  and prints how many sessions fell in a cancel cycle, without requiring
  one. It first required one and failed on every run.
- Two CRC errors that happen to hit the same slot index in consecutive
  frames take the link down, as one slot failing twice must. At an error
  rate of a few percent this happens by chance. The benches that inject
  random errors leave out such pairs on purpose.
- After a new session the home no longer makes local reads wait for the
  peer writes that arrived while `HOME_CTRL.enable` was low, so after a
  peer reset a local non-coherent read may pass a held peer write of its
  line. The specification leaves a read and a write in flight together
  free to order either way, and coherent lines stay held by the filter.
- The hold of a line after the home takes peer data is checked at the top
  level for write-backs, dirty snoop-invalidate answers and a snoop miss
  that takes a held write-back (`coh_resend_*`). The kept snoop-shared
  answer, whose line stays closed until `ANSWER_WRITTEN` is acknowledged,
  is checked only by a `home_coh` step, and no top-level test drops the link
  before `ANSWER_WRITTEN` reaches the peer. In the Murphi protocol model the
  link acknowledgement is the delivery itself, so the hold until a dirty
  answer's confirmation is acknowledged and the wait of a local write-back
  behind a held peer
  write-back never change what the model reaches (`doc/coherence.rst`,
  "Models").
- On the current machine `.ci/run` misses both its time limits: the 30
  minutes on eight cores and the 120 after which a run does not land on
  two (the figures are under "Building and testing"). Per test the machine
  is slower than the one of the earlier 56-minute two-core figure, and the
  top-level bench, with four `lc_bridge` instances, costs about half an hour
  of two cores to build. Two long tests and mutant row 46 have left CI since
  the two-core run, which saves about 5 and 8 minutes there, so the list
  still needs trimming, or the bench a lighter build, before CI fits this
  machine.
- While the link is down, a line whose peer data the home has taken and
  not yet seen confirmed stays closed, so requests of the home's own
  cluster for that line wait for as long as the outage lasts. No latency
  of the next request of such a line is specified or measured.

# lc_bridge

`lc_bridge` is a chip-to-chip bridge for a two-die camera system. One instance
sits on each die, and the two talk over a 128-bit link in each direction to
form a 256 MiB shared memory window. Traffic belongs to four security domains,
and every resource that more than one domain uses is shared by a fixed
calendar, so what a domain sees at the ports depends only on its own traffic,
its own memory responses and link errors. Every access is checked at its home
die against per-page information-flow labels.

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
  done, clearing after a peer reset).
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
  After reset the home holds the peer's requests until software has written
  the tables and set `HOME_CTRL.enable`.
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
| `make test` | The link-layer testbench (`dv/link`), the snoop filter testbench (`dv/sf`), the top-level two-die testbench (`dv/tb`), every listed test, and the three directed checks below |
| `make test-coh-smoke` | A directed check of the coherent requester side (`lc_port` and `lc_trk`) against behavioral homes (`dv/coh_smoke`) |
| `make test-home-coh` | A directed check of the coherent home (`lc_home` with `lc_sf`) against a scripted port, peer, label check and memory (`dv/tb/tb_home_coh.sv`) |
| `make test-recall` | A directed check of the tag and region recall sequencer (`lc_home_recall`) with `lc_cfg`: recalled pages and lines against a reference, refused starts and open transactions, every refusal of `REGION_RECALL`, the arm's reason 6, release, and the end of the hold at a switch (`dv/recall`) |
| `make elab` | Yosys elaboration of the full design with checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | The planted faults that have joined, each selected in a copy of the RTL and run against its test |
| `make formal` | SymbiYosys noninterference and safety proofs on two copies of `lc_sched`, `lc_rply` and `lc_trk` at 2 domains, 4 slots and 4 trackers, and the same properties as SVA in Verilator |
| `make coverage` | Line and branch coverage of the RTL (Verilator `--coverage-line`) merged over the last runs of the three test lists, against 90% each |
| `make model` | The Murphi models of the coherence protocol (`dv/murphi`, needs the `rumur` package), outside CI |
| `make synth` | Synthesis and timing of the full-size design with the OpenROAD flow on ASAP7 (`FLOW_HOME` set), outside CI |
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
arrival phases alone and under contention.

The mutant table `dv/mutants/table.tsv` lists deliberate test faults. Each
row is a one-line change to a copy of the RTL, never to the product, and the
test that must catch it. `make mutants` builds each bench once, from a copy of
the RTL in the build folder in which `+mutant=N` selects row N at run time,
checks that this copy passes a test with no row selected, and then runs each
row's test with its row selected. A row that cannot be selected at run time
would get a build of its own, and the run names it. Only a failing test, the
testbench's cycle watchdog included, counts as a kill. Two rows are waived as
equivalent and three survivors stay out of the run until a test or a proof
catches them, each with its reason in the table and in the known issues. Four
rows left the run because their lines are gone.

`make ci` runs `test` and then `coverage`, while `lint`, `elab` and `formal`
run beside them in one job and `mutants` in another, with `JOBS` set to the
core count. Each side job writes its own log, which is printed when the tests
end. `make test` builds the six benches at once and runs the three lists side
by side, starting the tests named in `LONG_TESTS` first. The coverage builds
put counters in the RTL only (`dv/coverage.vlt`), since `make coverage` counts
nothing else. Every Verilator build writes one C++ file per part of a module
(`--output-groups 0`) and compiles it through ccache, whose store is
`$(BUILD)/ccache`.

CI_TIME_PARAGRAPH

`make model` checks the cross-die protocol model of one domain (two dies, one
home, the per-domain ordered link with loss and go-back-N replay) in four
configurations (base, two filter ways, page-tag recall, die reset) and the
home and snoop filter pipeline model with a two-turn calendar. Each run takes
under five minutes on two threads and explores 0.9 to 5.6 million states. The main things left out are
slot loss in the to-peer direction, a link timeout without a reset, and
clean-unique, recall and resets in the pipeline model. `doc/coherence.rst`
gives the details.

## Measured results

With the PHY model at 16 cycles each way and memory at 100 cycles.

| Figure | Target | Measured | Target of `make` |
|---|---|---|---|
| Domain 0 remote 64-byte read, AR accepted to last R beat | at most 240 cycles | 214 to 233 cycles over 80 arrival phases, both dies | `test-top` (`perf_latency`) |
| Spread of that latency over arrival phases | at most 40 cycles | 19 cycles | `test-top` (`perf_latency`) |
| Remote read throughput, domains 0 to 3 (4, 8, 3, 1 slots) | 95% of k/80 lines per cycle | 100% of k/80 in every domain | `test-top` (`perf_throughput`) |
| Remote full-line write throughput, domains 0 to 3 | 95% of k/80 lines per cycle | 100% of k/80 in every domain | `test-top` (`perf_throughput`) |
| Added latency from one CRC error, domains 0 to 3, worst direction | at most 160 cycles | 80, 80, 120 and 160 cycles | `test-top` (`perf_crc_d0` to `perf_crc_d3`) |
| Error in domain 2's slot 6, measured write in slot 10 | at most 160 cycles | both writes move by 80 cycles | `test-top` (`perf_crc_slot6`) |
| Added packet delay from one CRC error, link layer alone, domains 0 to 3 | at most 160 cycles | 80, 70, 120 and 160 cycles | `test-link` (`link_crc_penalty`) |
| Other domains' timing under one CRC error | unchanged | unchanged, cycle for cycle | `test-top` (`perf_crc_*`), `test-link` (`link_crc_penalty`) |
| Domain 0 coherent read-shared from die 0, request accepted to response | | 211 to 230 cycles with the home on die 1, 131 to 150 with the home on die 0, 191 to 210 when die 1 holds the line dirty, over 80 arrival phases | `test-top` (`coh_perf_latency`) |
| Coherent read-shared throughput from die 0, home on die 1, with filter evictions | 95% of k/80 lines per cycle | 88%, 86%, 88% and 85% of k/80 in domains 0 to 3, against 100% in every domain without evictions. The link carries at most 86%, 89%, 87% and 86% with this traffic | `test-top` (`coh_perf_throughput`, failing) |
| Line and branch coverage of the RTL over the three test lists (Verilator `--coverage-line`) | 90% each | 98.8% of lines, 98.4% of branches | `coverage` after `test` |
| Isolation: each domain's port trace against paired runs with other traffic | identical | identical for every domain, with and without link errors | `test-top` (`isolation_*`, `max_burst`), `test-link` (`link_isolation`) |

Synthesis with the stock OpenROAD flow on ASAP7 (`make synth`, timing of the
synthesized netlist before placement, ideal clocks, no wire parasitics). The
last run that finished covers the full-size design with semaphores and live
reconfiguration, before the coherent units were joined and before the
transmit queue enables changed. Synthesis of the coherent design has not
finished yet (see the known issues).

| Figure | Target | Measured |
|---|---|---|
| Setup slack at the slow corner, 1.876 ns clock | no negative slack | -56.1 ps worst, 13 failing endpoints (missed); +131.4 ps after `repair_design` resizing |
| Hold slack at the fast corner | no negative slack | +2.4 ps worst |
| Cells, flops and macros | | 347,356 cells, 44,783 flops, 156 RAM macros |
| Area | | 44,372 um2 of standard cells, 51,596 um2 of macros |

`doc/synthesis.rst` gives the macro mapping, the failing paths and the runs
before this one. Layout has not been run, and there is no layout target yet.

`make formal` proves, at 2 domains, 4 slots and 4 trackers, that domain 0's
outputs of two copies of `lc_sched` with `lc_rply` are equal when only domain 1's
inputs differ (bounded, 50 cycles), the same for `lc_trk` with the second
copy's domain 1 idle (bounded, 45 cycles), the safety properties of the three
units (bounded, 40 to 50 cycles), and the calendar, acknowledgement and
replay-window properties without a bound (abc pdr). The proofs fix the reset
phase and receive offset, hold the calendar running and the tables constant,
and `doc/formal.rst` lists what else they leave out. All tasks pass.

## Known issues

- While a page tag or region recall holds, a held coherent read at the head
  of its domain's read queue also holds up the reads behind it. A region
  recall holds for at least 1,024 of the domain's home turns, and until the
  switch epoch after that.
- Label and partition switches that remove a permission on coherent lines
  are not checked by the hardware, and software must run a region recall
  first.
- Coherent read-shared throughput with a filter eviction behind every grant
  (`coh_perf_throughput`) reaches 100%, 94%, 99% and 100% of k/80 in
  domains 0 to 3 with riding header packets and 32 peer snoops per domain,
  so domain 1 misses the 95% target (`doc/coherence.rst`, "Throughput with
  filter evictions"). The lost 6% are header slots that carry runs of
  snoops, sent ahead of the grants once five snoops wait. Without riding
  packets it reached 88%, 86%, 88% and 85%.
- Tables are shadowed and switched at an agreed epoch (`doc/interface.rst`,
  "Reconfiguration at epochs"). Direct writes of the active tables still take
  effect at once and are meant for the first configuration, and a direct
  write of `SF_WAYS` moves a filter way together with its lines. A CRC error
  that hides the control word from one die only can leave the dies with
  different tables, which the link then reports as a schedule mismatch at
  training.
- A cluster that stalls R, B or the coherent answers delays the responses of
  every domain, and a memory that drops its ready signals delays every
  domain's home turns, so both break isolation (see the rules in
  `doc/interface.rst`). No response is lost, and each stall of the cluster is
  logged as a `PORT` fault.
- The home returns tracker numbers only in `COH_DONE`, although grants and
  errors may carry them too, and it raises no error for an untracked peer
  write-back or evict outside recovery, because a back-invalidation that
  crosses an evict looks the same.
- `lc_home_coh` holds about 1,150 lines of logic in one module and should be
  split.
- Synthesis of the coherent design has not finished yet. The transaction
  table in `lc_sf_table` is now updated entry by entry and read through
  per-field vectors, and a plain yosys run of `lc_home_coh` shows no
  whole-array multiplexer any more. The last `make synth` run got through
  every yosys pass in about 31 minutes and then sat in ABC's first step for
  33 minutes before it was stopped, so there are no cell counts or timing
  figures for the coherent design (see `doc/synthesis.rst`).
- Timing at 533 MHz was missed by 56.1 ps in the last finished synthesis
  (`make synth`) on the write enables of one transmit queue RAM, which one net
  drove into 13 macros. The enables now depend only on the rotation cycle and
  the queue pointers, but no finished run has timed that yet, and no run has
  wire parasitics or placed clocks. There is no layout target (`make pnr`).
- Mutant 13 of `dv/mutants/table.tsv` (the arrival-order count of remote
  writes in `lc_home`) survives every top-level test, `write_order` included.
  Read against the design, the count only breaks ties between a remote write
  and the next local write, which the remote write wins in either case. An
  eqy run of the mutated `lc_home` against the original at full size, with
  the coherent home, line buffer, write path, response queues and RAM
  wrappers as common black boxes, does not prove it: with the count and the
  stored orders unmatched, the write pick of domain 0 passes a 10-cycle base
  case and fails induction, so the result is unknown. Removing the count is
  the likely fix. The row stays out of the CI run.
- Mutant 37 (`lc_home_coh`, a cancelled peer read marked for retry) acts
  only when a new session starts while a cancelled peer read waits for its
  retry, and no passing test starts a new session with coherent traffic.
  Mutant 39 (`lc_port_coh`, a tie-off in the generate branch for unused
  domains) cannot act at the full size and has no equivalence proof. Both
  stay out of the CI run.
- Mutant 43 (the recall sequencer) has no catching test or equivalence
  proof yet (reason in the table). Mutants 49 and 50, drawn for the orphan
  store, survive. The store is cleared by every reset of its die, and at most
  26 orphaned write-backs of a domain follow one reset, so its ring of 26
  places never comes round and its held count never reaches the limit that
  the two faults need. Neither has an equivalence proof. All three stay out of the CI run.
- `.ci/run` takes about 65 minutes, over the half-hour aim, and the mutants
  take more than half of it. `sem_latency` runs about eight minutes on the
  coverage build, because its sweep of 80 arrival phases is sequential.

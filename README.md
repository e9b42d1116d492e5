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
- Link bring-up with PHY deskew, training, frame alignment of die 1 to die 0,
  sessions that survive a short link loss and restart after a peer reset or a
  timeout.
- APB4 registers for every table, a configuration label, fault log, counters
  and interrupts. The register header is `sw/lc_bridge_regs.h`.

The specification is `doc/interface.rst`. The unit contracts are in
`doc/microarchitecture.rst`, and each unit has a page under `doc/units/`.

## Building and testing

The tools are Verilator 5, slang, Yosys with read_slang and Python 3.

| Command | What it does |
|---|---|
| `make ci` | The CI command: `lint`, `test`, `elab` and `mutants` |
| `make lint` | Verilator `-Wall` and slang on the full-size design |
| `make test` | Link-layer testbench and top-level testbench, every listed test |
| `make elab` | Yosys elaboration with checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | The planted faults that have joined, each on a copy of the RTL |
| `make model` | The Murphi protocol models (needs the `rumur` package), outside CI |

## Measured results

Not yet measured.

## Known issues

- Coherence, semaphores and live reconfiguration at epochs are not built.
  Coherent requests are answered with SLVERR, and AXI accesses to coherent or
  semaphore regions get SLVERR.
- Tables written through APB take effect at once. They must be changed only
  while the domains they affect are idle.

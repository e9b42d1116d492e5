lc_bridge synthesis
===================

We synthesize ``lc_bridge`` with the OpenROAD flow (ORFS) on the ASAP7
platform for 533 MHz, a 1.876 ns cycle. The flow reads the RTL through the
slang frontend, flattens the design and maps it onto the RVT standard cells.
Every RAM wrapper of more than 4,096 bits is built from the platform's
fakeram and fakeregfile macros. The netlist is then timed before placement,
with ideal clocks and no wire parasitics, setup at the slow corner (WC) and
hold at the fast corner (BC).

Running synthesis
-----------------

The targets are in ``syn/synth.mk``, which the top ``Makefile`` includes.
``FLOW_HOME`` must point to the ``flow`` directory of an ORFS installation.
None of them runs in CI.

.. code-block:: text

   make synth            # split synthesis, join, timing of the whole netlist
   make pnr              # unit layouts and their checks
   make netlist-xcheck   # reset X check of a synthesized netlist
   make netlist-test     # one top-level test on the joined netlist
   make ram-equiv        # mapped RAM wrappers against the behavioral ones

The flow works in ``build/syn`` (its ``WORK_HOME``), so nothing is written
into the repository or the flow. Every step gets ``TMPDIR=/tmp``, because ABC
hangs when the temporary path is long. The flow only reruns yosys when the
RTL, a library or a mapping file has changed.

The coherent design is too large for one yosys run. ABC never got through
``lc_home_coh_hold`` inside the whole design, and the coarse passes alone took
up to 90 minutes on a loaded machine. ``make synth`` therefore synthesizes the
design bottom-up. Each large unit is a design of its own, with the unit as
``DESIGN_NAME`` and otherwise the same configuration, and the runs go side by
side (``SYN_JOBS``, 3 by default, each one yosys process).

.. list-table:: Split units
   :header-rows: 1

   * - Unit
     - Instance
     - Units left as black boxes
   * - ``lc_bridge``
     - top
     - ``lc_home``, ``lc_trk``, ``lc_port``
   * - ``lc_home``
     - ``u_home``
     - ``lc_home_coh``
   * - ``lc_home_coh``
     - ``u_home.u_coh``
     - ``lc_home_coh_hold``, ``lc_sf``
   * - ``lc_home_coh_hold``
     - ``u_home.u_coh.u_hold``
     -
   * - ``lc_sf``
     - ``u_home.u_coh.u_sf``
     -
   * - ``lc_trk``
     - ``u_trk``
     -
   * - ``lc_port``
     - ``u_port``
     -

The smaller units (``lc_cfg``, ``lc_sched``, ``lc_label``, ``lc_sem``,
``lc_link``, ``lc_lctl``, ``lc_rply`` and ``lc_home_recall``) stay in the
run of ``lc_bridge``. ``syn/config.mk`` selects the unit with the make
variable ``UNIT`` and the kind of run with ``FLOW_VARIANT`` (``split`` for a
unit of the bottom-up synthesis, ``base`` for the joined design, ``pnr`` for a
layout). There is one configuration and one SDC for every run.

A unit synthesized alone gets its own default parameters, so they must be the
ones ``lc_bridge`` gives it. Every type parameter defaults to the ``lc_pkg``
type that ``lc_bridge`` passes on, and ``Cfg`` defaults to ``LcDefaultCfg``.
Three units get a plain parameter that differs, and the configuration sets it
with ``VERILOG_TOP_PARAMS``: ``lc_sf`` (``EventPorts`` 9 instead of 4),
``lc_sched`` (``NumProducers`` 3 instead of 2) and ``lc_cfg``
(``NumFaultSources`` 10 instead of 2). Only ``lc_sf`` is a split unit, and the
other two matter for their layouts. No wrapper is needed.

The parent runs cannot use the flow's ``SYNTH_BLACKBOXES``, because slang
refuses to black-box a module with type parameters. Each parent elaborates
its whole subtree instead, and ``syn/unit_blackboxes.tcl`` (run by the flow
as ``SYNTH_CANONICALIZE_TCL``) then empties every child unit, gives it its
source name in place of slang's ``lc_home$lc_bridge.u_home`` and writes its
ports to ``1_1_unit_ports.v``. Slang names every other module after its
instance path below the run's top, so no module name appears in two unit
netlists.

When every unit has finished, ``syn/check_join.py`` checks the netlists
before they are joined. Each child unit must be instantiated exactly once by
its parent, its ports (names, directions and widths) must equal those its
parent saw, every unit must be reached from ``lc_bridge``, and no module may
be defined twice. The flow then runs ``lc_bridge`` with the unit netlists as
``SYNTH_NETLIST_FILES``, so the floorplan and timing see the whole design,
and ``syn/report_timing.tcl`` times it, setup at WC and hold at BC. It also
gives the size and worst setup slack of each unit, where an instance or
endpoint belongs to the unit with the longest instance path above it.

.. list-table:: Outputs under ``build/syn``
   :header-rows: 1

   * - File
     - Contents
   * - ``results/asap7/<unit>/split/1_2_yosys.v``
     - Netlist of one unit, its child units left out
   * - ``reports/asap7/<unit>/split/synth_stat.txt``
     - Cell and macro counts and areas of one unit from yosys
   * - ``results/asap7/lc_bridge/base/1_2_yosys.v``
     - Joined netlist of the whole design
   * - ``reports/asap7/lc_bridge/base/synth_summary.txt``
     - Size, slack per corner, the table of units, the 50 worst setup and 20 worst hold paths with their logic depth, failing endpoints grouped by register
   * - ``reports/asap7/lc_bridge/base/synth_setup_wc.rpt``
     - Full report of the 10 worst setup paths at WC
   * - ``reports/asap7/lc_bridge/base/synth_hold_bc.rpt``
     - Full report of the 10 worst hold paths at BC
   * - ``logs/asap7/<unit>/<variant>/``
     - Yosys and OpenROAD logs

Every run is hierarchical (``SYNTH_HIERARCHICAL = 1``). After the coarse pass
yosys keeps every module whose estimated size is above
``SYNTH_MINIMUM_KEEP_SIZE`` (2,000 NAND2 equivalents) and flattens the smaller
ones into their parents, so ABC maps each kept module on its own. The flow's
``keep_hierarchy`` needs a cost on every black box, so the child units get a
nominal one.

The configuration sets ``CORNER = WC`` for mapping and ``CORNERS = WC BC`` for
timing. ``ADDER_MAP_FILE`` is empty, so yosys keeps its own adder mapping.
``MACRO_PLACE_HALO`` is 2 um, and ``GDS_ALLOW_EMPTY`` accepts every fake macro.

Constraints
-----------

``syn/constraint.sdc`` holds one clock, ``clk_i``, which times every port.
The neighbouring blocks are assumed to launch from and capture into flops.
Every port but the clock gets a minimum and a maximum delay. A unit run alone
gets the same budgets on its own ports, which is pessimistic for a unit
whose ports meet another unit's flops and optimistic for one whose ports go
through logic on both sides.

Before placement the clock is ideal and the port delays count from the clock
edge at ``clk_i``. After CTS this would leave the unit's own clock tree (200
to 300 ps in ``lc_sched`` at BC, 290 to 380 ps at WC) on the capture side of
every input path and on the launch side of every output path, while the
neighbours, which hang on the same balanced tree, were taken to launch and
capture on the bare edge. Every input of ``lc_sched`` then missed hold by up
to 219 ps, and the hold repair after CTS stopped at its buffer limit. So in
the layouts (``LAYOUT_TIMING``) the port delays count from the clock as it
arrives at one flop of the unit, the first ``CLK`` pin in name order, given
as ``-reference_pin``. That flop's latency then sits on both sides of a port
path. Synthesis timing is unchanged, because its clock has no latency.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - ``clk_i`` period
     - 1,876 ps
     - 533 MHz
   * - Input delay, max
     - 563 ps (30% of the cycle)
     - The driver's logic and the wire
   * - Input delay, min
     - 30 ps
     - Below the fastest clock-to-output of the fast-corner flops (32.2 ps, ``DFFHQNx1``)
   * - Output delay, max
     - 563 ps (30% of the cycle)
     - The receiver's logic and the wire
   * - Output delay, min
     - 0 ps
     - The receiver checks its own hold
   * - False path from ``rst_ni``, synthesis runs only
     -
     - Before CTS the reset is one unbuffered net to every flop, so its recovery and removal checks mean nothing yet. The layouts (``LAYOUT_TIMING = 1``) time the buffered reset tree like any other input.
   * - False path from ``die_id_i``
     -
     - A strap, stable while the die is out of reset

Layout
------

``make pnr`` lays out one unit at a time with the stock flow, because the
whole design is far larger than the 40,000 cells or so that the flow places
and routes in reasonable time. Each unit in ``PNR_UNITS`` is a design of its
own (``FLOW_VARIANT = pnr``), synthesized with its child units included and
taken through floorplan, placement, CTS, routing and the final report. The
runs go one at a time by default (``PNR_JOBS``), and ``NUM_CORES`` sets the
threads of each OpenROAD step. The core is square and sized for 40%
utilization (``CORE_UTILIZATION``), and the flow places the macros with their
2 um halo. A unit that has no layout yet is named in ``PNR_MISSING``, and
``make pnr`` reports it and fails, so the target always covers every unit of
``lc_bridge``. Detailed routing of 13,000 to 50,000 cells took 5 to 15 GB
here, so on a machine of 24 GB two large layouts must not route at once.

Pins sit on M4 and M5 at the flow's default spacing of two tracks. On
neighbouring tracks two pins are only 24 nm apart, less than the 40 nm corner
and end-of-line spacing of M5, and the first routed ``lc_rply`` kept two M5
spacing faults there (see "Unit layouts" under the results). A unit alone has
far more port bits than its cells would suggest, because its tables and words
come in and go out flat, as in the table below. When the edge of a 40% core
holds too few pins at that spacing, the unit gets a sparser core of its own
(``PNR_UTILIZATION_<unit>`` in ``syn/config.mk``), so that the edge grows and
the spacing stays. ``lc_lctl`` (3,300 port bits, 1,368 um2 of cells) would
have room for only 2,456 pins at 40% and is laid out at 18%, and
``lc_home_recall`` and ``lc_link`` are laid out at 25% and 30% for the same
reason. The replay
buffer macro of ``lc_rply`` is 84 um tall, which does not fit the square core
of 40%, so that unit gets a core twice as tall as it is wide at 30%
(``PNR_ASPECT_RATIO_lc_rply``).

Every fakeram macro has all of its pins on its left edge. The flow's macro
placer packs macros edge to edge with only their 2 um halos between them,
and the rows are cut 2 um around each macro, so a pin can end up facing the
back of the next macro with no row within reach. In ``lc_label`` the
resizer put its slew buffers at such pins of a macro on the bottom edge of
the core, and detailed placement found no legal site for 20 of them within
its window of 27 um (``DPL-0036``). A unit with ``MACRO_COLUMNS_<unit>`` set
in ``syn/config.mk`` therefore has its macros placed by
``syn/macro_columns.tcl`` (the flow's ``MACRO_PLACEMENT_TCL``) instead. The
script takes the macros in name order, so that the tiles of one RAM stay
together, and pairs them back to back, the left one as it is and the right
one mirrored, so that both pin edges face outwards. The pairs are stacked
into columns from the bottom of the core, and the columns share the width
that is left as channels of rows between them and at both core edges. A
channel narrower than 18 um stops the floorplan, because rows under about
14 um beside a macro get no tap cells. Each pair is also moved up until the
pins meet the M4 tracks (origin 12 nm, pitch 48 nm). The first version put
the macros on the placement grid only, the pins of the label table macros
then lay between two tracks, and the router, which found no path to them,
searched ever larger boxes until it had taken 18.6 GB and stopped with
``DRT-0255``. ``lc_label``'s 36 macros fill four
columns of its 40% core with channels of 20 um.

Before the macro columns existed, ``lc_sched`` met the same packing of its
26 ``fakeregfile_32x46`` macros and places its 26 macros with a halo of 6 um in x
(``MACRO_PLACE_HALO`` set for that unit alone), which leaves 12 um between
two macros with 8 um of rows, and its core is sized for 30% so that the
macros and their wider halos still fit.

.. list-table:: Port bits of the layout units
   :header-rows: 1

   * - Unit
     - Port bits
   * - ``lc_cfg``
     - 4,158
   * - ``lc_sched``
     - 3,724
   * - ``lc_lctl``
     - 3,300
   * - ``lc_sem``
     - 3,174
   * - ``lc_link``
     - 2,623
   * - ``lc_home_recall``
     - 1,623
   * - ``lc_rply``
     - 1,607
   * - ``lc_label``
     - 1,587
   * - ``lc_trk_reduced``
     - 6,832
   * - ``lc_port_reduced``
     - 7,668

At two tracks the edge holds about 10.2 pins per micron of its length, so a
square core of side ``a`` um takes about ``41 * a`` pins, and the placer wants
some slots to spare.

.. list-table:: Layout units
   :header-rows: 1

   * - Unit
     - Size
     - Configuration
   * - ``lc_lctl``, ``lc_link``, ``lc_home_recall``, ``lc_rply``, ``lc_sem``, ``lc_sched``, ``lc_label``
     - Full
     - ``LcDefaultCfg``, with ``NumProducers`` 3 for ``lc_sched`` as in ``lc_bridge``
   * - ``lc_cfg``, laid out as ``lc_cfg_reduced``
     - Reduced
     - ``LcDefaultCfg`` with ``region_entries`` 4 (full size 16) and ``partition_entries`` 4 (full size 16), and ``NumFaultSources`` 10 as in ``lc_bridge``
   * - ``lc_trk``, as ``lc_trk_reduced``
     - Reduced
     - ``num_trackers`` 12, ``tracker_group`` 3, ``replay_depth`` 2 and ``PeerSnoopLimit`` 4 (full size 128, 8, 8 and 32)
   * - ``lc_port``, as ``lc_port_reduced``
     - Reduced, synthesized only, not in ``PNR_UNITS``
     - ``num_domains`` 2, ``staging_lines`` 8, ``region_entries`` 4, ``partition_entries`` 4 and ``PeerSnoopLimit`` 4 (full size 4, 64, 16, 16 and 32)
   * - ``lc_sf`` (top ``lc_sf_reduced``)
     - Reduced
     - 8 filter ways of 1,024 sets, 4 table entries per domain (``SfEntries``), 40 hold slots (``SfHoldSlots``, 8 of them for tracker numbers) with 4 orphan places per domain (``SfOrphanHolds``), and ``EventPorts`` 9 as in ``lc_bridge``
   * - ``lc_home_coh_hold`` (top ``lc_home_coh_hold_reduced``)
     - Reduced
     - 32 trackers with ``TrackerWidth`` 5, so 64 transaction IDs and 64 line buffer entries, 16 table entries per domain, and ``PktWidth`` 82 for the narrower tracker field
   * - ``lc_home``, ``lc_home_coh``
     - None
     - Not laid out, see below

``lc_cfg`` is laid out at reduced size. At full size it has 47,792 cells
and 6,009 um2 after synthesis (``FLOW_VARIANT = pnr``, commit ``7fb04ef``),
twice the cells of ``lc_lctl``, whose detailed routing alone took 14.3 GB.
The machine has 24 GB, shared by up to four layouts at a time, so a
full-size run would not fit beside the others. The small top
``syn/reduced/lc_cfg_reduced.sv`` instantiates the product's ``lc_cfg`` with
the configuration in the table above and wires every port straight through. Only two values differ from the full size:
``region_entries`` and ``partition_entries`` are 4 instead of 16. The tables
keep their full width at the ports, so the top has the same 4,158 port bits,
and the entries past the fourth are never written. Yosys keeps most of their
flops anyway, because they load from the shadow copy at a commit, so the
reduced unit still has 37,091 cells and 4,753 um2 (``3f3d26a``). Its core at
35% (``PNR_UTILIZATION_lc_cfg_reduced``) has 4,872 pin slots.

The longest path of the full-size unit ran from ``time_i`` through the arm
checks of ``lc_cfg_arm`` to ``lbl_req_valid_o`` in 19 levels and missed by
25.9 ps before the flow's sizing (``syn/report_timing.tcl`` run by hand
through the flow's ``run`` target on the synthesized full-size netlist of
``7fb04ef``). The reduced unit had the same
path at +23.3 ps. The arm and region recall refusals only refuse writes to
``SWITCH_CTRL`` and ``REGION_RECALL``, which never take the second trip
through the label port, so the follow-up term of ``lc_cfg`` now leaves them
out (``3f3d26a``). The ports behave exactly as before, and
``a_follow_up_not_refused`` checks in simulation that no such refusal meets
a write with a follow-up. A check by hand of ``lc_cfg`` before and after the
change (yosys ``equiv_make`` and ``equiv_simple`` with the flops matched by
name, ``NumFaultSources`` 10) proved all 31,200 equivalence points, and
``make test-recall``, ``make lint`` and ``make elab`` passed. The top-level
tests have not been run on this change. After it, ``time_i`` no longer
reaches an output port through the arm.

The coherent home is far too large for one layout, and a smaller
configuration struct would not help much. The 256 transaction IDs of
``lc_home_coh_hold`` and the 128 remote IDs of ``lc_home_coh`` are sized by
``TrackerWidth`` in ``lc_pkg``, not by ``Cfg``. Only the snoop filter
(``sf_sets``, ``sf_ways``) and the tracker count scale with the struct. So
``lc_sf`` and ``lc_home_coh_hold`` are laid out through their own reduced
tops, sized by the package constants below.

``lc_trk`` is laid out through a small top in ``syn/reduced``, and
``lc_port`` has one that is not laid out (see below). Each instantiates the
unit with a smaller configuration struct and wires every port of the unit
to a port of its own, so both have the unit's full port list. Where a size
comes from a constant of ``lc_pkg``, ``REDUCED_PKG_<top>`` in
``syn/config.mk`` names it, and the run compiles a copy of ``lc_pkg`` with
that value from the build folder. ``PeerSnoopLimit``
is such a constant. It sizes the snoop answer pools and the dirty line slots
of ``lc_trk`` and the link snoop queues of ``lc_port``, none of which scale
with the trackers. At 16 trackers and the full ``PeerSnoopLimit`` the pools
and slots alone took 66,051 of the 97,645 cells of ``lc_trk``.

``lc_trk_reduced`` keeps four domains and gives each a group of three
trackers. At 8 trackers the inbound buffer (8 lines of 512 bits) would fall
under ``RamFlopMaxBits`` and go into 21,079 cells of flops, where the unit
has a RAM macro, and 12 lines keep it a macro. The synthesized top has 39,943
cells and 37 ``fakeregfile_32x46`` macros (8,082 um2 in all). Its 6,832 port
bits set the core, so it is laid out at 22%, and its macros get 6 um halos in
x as in ``lc_sched``.

The clock tree of ``lc_trk_reduced`` is built with a buffer every 10 um
(``CTS_BUF_DISTANCE``). With the flow's default spacing the macro clock net
got three levels of buffers with long wires, the macro clocks arrived from
264 to 474 ps after the edge at BC, and the hold repair of the inputs wired
straight to macro data pins (the line data of ``coh_req_i`` to the dirty
line RAM and of ``home_rsp_i`` to the inbound RAM, among others) found 1,618 endpoints at up to -162.7 ps. It inserted 11,204
buffers and stopped at its limit (``RSZ-0060``) with -58.3 ps left. On the
same placement, CTS at 10, 15 and 20 um gave a worst hold slack at BC of
-43.5, -96.3 and -111.9 ps before any repair, against -162.6 ps at the
default.

Most of ``lc_port`` is per-domain state: the coherent request, answer and
write-back queues of ``lc_port_coh``, whose write-back holds a whole line per
domain, and the snoop queues and entries of ``lc_port_snp``. The tracker
count does not size it, and the other fields shrink it little. With four
domains, 8 staging lines, 4 region and partition entries and a
``PeerSnoopLimit`` of 4 it still has 97,425 cells after synthesis, and with
two domains 63,827 (14,278 um2 with its 42 macros). Both are well past the
30,000 cells or so that the machine lays out in an hour, so ``lc_port`` has
not been laid out and is not in ``PNR_UNITS``. A layout will have to take
it unit by unit, ``lc_port_coh`` and ``lc_port_snp`` each on their own and
the rest together, or with the machine to itself.
A unit too large for a layout at full size is laid out through a small top
in ``syn/reduced/``, named after the unit (``lc_sf_reduced``), which
instantiates the product's own module with a smaller configuration and
brings every port of the unit out to a port of its own. A pnr run reads only
the top of its own unit from that folder. Most of the home's sizes are not
in the configuration struct. The 256 transaction IDs of
``lc_home_coh_hold`` and the remote IDs of ``lc_home_coh`` follow
``TrackerWidth`` of ``lc_pkg``, and the home transaction tables and hold
slots of ``lc_sf`` follow ``SfEntries``, ``SfOrphanHolds`` and
``SfHoldSlots`` of ``lc_sf_pkg``. ``REDUCED_PKG_<top>`` in
``syn/config.mk`` names such constants and their values, and
``syn/synth.mk`` then writes copies of ``lc_pkg``, ``lc_sf_pkg`` and
``lc_home_pkg`` with those values into the build folder, which the run
compiles in place of the packages in ``rtl/``. A constant that is not found
exactly once in the three packages stops the run. A derived constant that
the packages state as a plain number must be listed as well, such as
``PktWidth``, which is the opcode, the tracker field and the 72 body bits.

We picked each reduced size from the cell count of the pnr variant's
synthesis alone (the flow target ``synth`` with ``UNIT=<top>
FLOW_VARIANT=pnr``, commit ``dfcaead`` for the first two rows and
``abf7362`` for the last two). The third row ran on the tree of ``dfcaead``
with the package copies edited by hand to its values, so no commit holds
that setting. Every size keeps the unit's structure, four domains, and the
failing path of its split run.

.. list-table:: Synthesized size of reduced configurations
   :header-rows: 1

   * - Top
     - Configuration
     - Cells
   * - ``lc_home_coh_hold_reduced``
     - ``TrackerWidth`` 5, 32 trackers, 16 table entries per domain
     - 23,452
   * - ``lc_sf_reduced``
     - 16 ways, 16 table entries per domain, 200 hold slots
     - 112,922
   * - ``lc_sf_reduced``
     - 16 ways, 8 table entries per domain, 40 hold slots with 4 orphan places per domain
     - 51,125
   * - ``lc_sf_reduced``
     - 8 ways, 4 table entries per domain, 40 hold slots with 4 orphan places per domain
     - 32,120
   * - ``lc_home_reduced``
     - ``TrackerWidth`` 4, 16 trackers, 4 peer snoops per domain, 8 ways, 4 table entries per domain, 88 hold slots
     - 274,832

In ``lc_sf`` the hold slots cost far more per slot than the table entries,
because every slot is compared on the stage 0 lookup, the victim search and
both queries. At 8 table entries and 40 slots the table took 19,327 cells,
the holds 10,802 and the filter 15,126, and halving the ways and the entries
brought the unit to 32,120 cells. Both reduced tops keep the default core of
40%, whose edge holds their pins (3,092 port bits in ``lc_sf_reduced`` and
2,533 in ``lc_home_coh_hold_reduced``). ``lc_home_reduced`` holds all four home
units and shrinks badly. At 16 trackers each bank of the home read buffer
falls under the 4,096 bits from which a RAM wrapper takes a macro, so the
four banks become flops of 20,053 cells each, and the response queues
(26,009 cells), the merge queues of the answer store (10,659 each) and the
88 hold slots of ``lc_sf`` (23,164) keep most of their size. We found no
configuration of ``lc_home`` or ``lc_home_coh`` near the 35,000 cells that
the machine routes, and neither is laid out.

``syn/report_layout.tcl`` then loads the final database with the parasitics
that the final report extracted and writes ``6_layout_check.rpt`` with three
sections. ``design`` gives the clock period, the parasitics used, the cell
and macro counts (filler, tap and decap cells left out) and the standard
cell, macro and core areas. ``routing`` gives the number of signal nets and
of those without a routed wire. ``timing`` gives the worst and total negative
setup slack at WC and hold slack at BC with the failing endpoints.
``syn/check_layout.py`` reads that report and the router's DRC report
(``5_route_drc.rpt``). It fails when a report, a section or a figure is
missing or a line cannot be parsed, and when the timing used anything but
the extracted SPEF, the clock is not 1,876 ps, a net is unrouted, the router
left a DRC violation, or a setup or hold slack is negative. A failing path is
listed with its start and end point, so that it can be fixed in the RTL. The
clock is never relaxed.

Netlist checks
--------------

Two simulations check the synthesized netlist itself. Both use the
platform's Verilog models of the RVT cells (with ``empty.v`` for the physical
cells) and the RAM models of ``syn/models``.

``make netlist-xcheck`` starts a netlist from ``X`` in Icarus, with no initial
values anywhere. ``syn/xcheck.py`` writes a testbench for the netlist's top
module that holds every input but the clock at 0, keeps ``rst_ni`` low for 8
cycles and then runs 32 cycles out of reset. Every control output must be
free of ``X`` at the end of reset and in every cycle after it. A control
output is a port whose name contains ``valid``, ``ready``, ``irq``, ``err``,
``fault``, ``can_accept``, ``pending``, ``full``, ``busy``, ``done`` or
``event``, or any port that starts with ``phy_``, so the transmit lane is
checked along with the deskew request. ``XCHECK_UNITS`` selects the netlists.
``lc_bridge``, the default, is the joined netlist of the whole design, any
other split unit is simulated from its own netlist and those of the units
below it, and a layout unit from the netlist its layout started from
(``results/asap7/<unit>/pnr/1_2_yosys.v``). A missing netlist fails the
check.

``make netlist-test`` builds the top-level testbench of ``dv/tb`` with
Verilator, with the joined netlist in place of the RTL (only the packages are
read from ``rtl``), and runs one test, ``coh_netlist_smoke`` by default
(``NETLIST_TEST``). That test brings both dies up and then, from each die, makes
a non-coherent write and read and a coherent read-shared and write-back to the
other die's memory. It is in the regular test list as well, so it also runs
on the RTL, where it passes from a random and from a zero initial state.

The joined netlist is too large for one Verilator run. A trial verilation of
the 80,418 cells of ``lc_home_coh_hold`` alone peaked at 1.9 GB, so the
whole netlist extrapolates to about 30 GB. The build therefore makes every
unit of the split synthesis a hierarchical block of its own
(``--hierarchical``, with one ``hier_block`` line per unit in ``units.vlt``
in the build folder). Verilator takes the blocks one at a time, and the C++
of all of them is compiled in parallel afterwards. Verilator's preprocessor
also refuses a line of more than 40,000 tokens, and yosys writes some ports
of whole tables on one line (an ``lc_sf_table`` port of 11,520 entries takes
196,000 characters), so the build reads a copy of the netlist in which those
lines are broken after every 200th comma. Neither step changes the netlist,
the cell and RAM models or the test.

RAM mapping
-----------

The wrappers ``lc_ram_1rw`` and ``lc_ram_1r1w`` keep their behavioral array
for simulation. With ``SYNTHESIS`` defined, an array of up to 4,096 bits stays
in flops and a larger one is tiled with macros. A one-port RAM uses a
fakeram, and a 1R1W RAM uses a fakeregfile. Both wrappers take their macro
lists and the choice function from ``lc_ram_pkg``. Among the macros of that
kind the choice takes the one whose grid of ceil(Depth/d) x ceil(Width/w) tiles has
the smallest footprint, counting the 2 um halo on every side, so a better fit
beats a bigger macro. For example, each 2,048 x 64 bank of the page tag store
fits 8 fakeram_256x64 (7,625 um2 with halos) better than 2 fakeram7_2048x39
(8,301 um2), because the 2048x39 grid wastes 14 of its 78 bits.

The low address bits go to every tile and the high bits select a row of
tiles. Only the selected row is enabled, the row of a read is registered,
and it selects the read data in the next cycle. The last column is padded with
zeros. The wrapper output is the macro output. It is defined only in the cycle
after a read, and every user takes its data in that cycle, so the wrappers
need no copy of the last word read. An array that stays in flops keeps its
output register, but nothing may rely on it either. The register loads ``X``
in a cycle without a read, so synthesis is free to drop its enable (a generic
yosys run of a 16 x 64 array gives 64 output flops without enable). In
simulation the output is therefore ``X`` in every cycle that does not follow a
read (or the byte pattern ``A5`` with ``LC_RAM_POISON`` defined), and a use of
stale data fails.

Three users had to change for this. The home write path copies the write
line into its stage 2 register in the cycle after the read. A data slot in
``lc_sched`` reads its queue entry again for each of the four line beats
instead of keeping the line. The inbound and outbound buffers of ``lc_trk``
are read again at the same address in every cycle in which ``run`` is low
between the read and the use, so the line is valid when the calendar moves
on.

.. list-table:: Macros used by the full-size design
   :header-rows: 1

   * - RAM
     - Instance
     - Size
     - Macro
     - Grid
     - Macros
   * - Page tag store, per bank
     - ``u_label.g_tag_bank[b].u_tag_ram``
     - 4 x (2,048 x 64)
     - ``fakeram_256x64``
     - 8 x 1
     - 32
   * - Page label table, per bank
     - ``u_label.g_label_bank[b].u_page_label_ram``
     - 2 x (256 x 32)
     - ``fakeram7_256x32``
     - 1 x 1
     - 2
   * - Requester label table, per bank
     - ``u_label.g_label_bank[b].u_requester_label_ram``
     - 2 x (256 x 32)
     - ``fakeram7_256x32``
     - 1 x 1
     - 2
   * - Replay buffer
     - ``u_rply.u_ram``
     - 160 x 128
     - ``fakeram_256x128``
     - 1 x 1
     - 1
   * - Write staging, per domain
     - ``u_port.u_wstage.g_domain[d].g_used.u_stage``
     - 4 x (65 x 594)
     - ``fakeregfile_128x64``
     - 1 x 10
     - 40
   * - Dirty snoop answer lines, home answers
     - ``u_port.u_snp.u_dirty_lines``
     - 64 x 512
     - ``fakeregfile_64x64``
     - 1 x 8
     - 8
   * - Dirty snoop answer lines, link answers
     - ``u_port.u_snp.u_link_lines``
     - 64 x 512
     - ``fakeregfile_64x64``
     - 1 x 8
     - 8
   * - Inbound line buffer
     - ``u_trk.u_respond.u_inbound_buffer``
     - 128 x 512
     - ``fakeregfile_128x64``
     - 1 x 8
     - 8
   * - Outbound line buffer
     - ``u_trk.u_dispatch.u_outbound_buffer``
     - 128 x 576
     - ``fakeregfile_128x64``
     - 1 x 9
     - 9
   * - Kept lines of the trackers
     - ``u_trk.u_keep.u_lines``
     - 104 x 512
     - ``fakeregfile_128x64``
     - 1 x 8
     - 8
   * - Home remote write lines
     - ``u_home.u_remote.u_line_ram``
     - 128 x 576
     - ``fakeregfile_128x64``
     - 1 x 9
     - 9
   * - Home local write lines
     - ``u_home.u_local.u_line_ram``
     - 16 x 576
     - ``fakeregfile_32x46``
     - 1 x 13
     - 13
   * - Home read buffer, per beat
     - ``u_home.u_rdbuf.g_bank[b].u_bank_ram``
     - 4 x (256 x 128)
     - ``fakeregfile_128x64``
     - 2 x 2
     - 16
   * - Snoop filter, per way
     - ``u_home.u_coh.u_sf.u_filter.g_bank[w].u_ram``
     - 16 x (256 x 56)
     - ``fakeregfile_128x64``
     - 2 x 1
     - 32
   * - Coherent home local answer lines, two copies
     - ``u_home.u_coh.u_answer.g_answer_ram[c].u_local_ram``
     - 2 x (256 x 512)
     - ``fakeregfile_128x64``
     - 2 x 8
     - 32
   * - Coherent home peer answer lines, two copies
     - ``u_home.u_coh.u_answer.g_answer_ram[c].u_peer_ram``
     - 2 x (256 x 512)
     - ``fakeregfile_128x64``
     - 2 x 8
     - 32
   * - Coherent home peer write-back copy
     - ``u_home.u_coh.u_wb.u_peer_wb_copy``
     - 128 x 512
     - ``fakeregfile_128x64``
     - 1 x 8
     - 8
   * - Coherent home local write-back lines
     - ``u_home.u_coh.u_wb.u_local_wb_ram``
     - 16 x 512
     - ``fakeregfile_32x46``
     - 1 x 12
     - 12
   * - Coherent home local write-back copy
     - ``u_home.u_coh.u_wb.u_local_wb_copy``
     - 16 x 512
     - ``fakeregfile_32x46``
     - 1 x 12
     - 12
   * - Orphaned write-back lines
     - ``u_home.u_coh.u_wb.u_orphan.u_write_ram``
     - 104 x 512
     - ``fakeregfile_128x64``
     - 1 x 8
     - 8
   * - Orphaned write-back answer copy
     - ``u_home.u_coh.u_wb.u_orphan.u_answer_ram``
     - 104 x 512
     - ``fakeregfile_128x64``
     - 1 x 8
     - 8
   * - Transmit queue banks
     - ``u_sched.g_bank[b].u_ram``
     - 2 x (32 x 596)
     - ``fakeregfile_32x46``
     - 1 x 13
     - 26

That is 37 fakerams and 289 fakeregfiles, 326 macros in all. These are the
macro instances of the design elaborated by yosys with ``SYNTHESIS`` defined
and the macros read as black boxes (``read_verilog -lib`` of ``syn/models``
before ``read_slang``), so they come from the wrappers' own choice function.
No wrapper instance of the design stays in flops. The snoop filter packs
four sets of a way into each 56-bit word (see the ``lc_sf`` unit page), so
each of its 16 banks takes 2 macros instead of the 8 that 1,024 words of 14
bits took, 32 instead of 128 in all. The transmit queues used to have a RAM
per domain and bank of 8 x 596 bits, 4,768 bits each, just over the flop limit, so each became 13
fakeregfile_32x46 of which only 8 of the 32 words were used, 104 macros in all.
The pushes of a domain come only in its rotation cycle, and its queue reads
only at its slot decision and in the build cycles of its slot, which end
before the next decision. Two domains therefore never use a port of the same
bank in one cycle (asserted in ``lc_sched``). We therefore put the four domains' banks
of one producer into one RAM of 32 x 596 bits, one region of 8 words per
domain, which fills the macros. The alternative, splitting every bank into
two arrays under the flop limit, would put 38,144 bits into flops. Their
DFFHQNx1 cells alone take 11,123 um2, twice the 5,451 um2 of the 26 macros
with their halos, before any write enable or read multiplexer.

The liberty and LEF views of the macros say nothing about function, so the
wrappers assume the following, and the simulation models in ``syn/models``
behave that way.

* Enables (``ce_in``, ``we_in``, ``wen_in``, ``ren_in``) are active high, and
  a set ``wmask_in`` bit writes its data bit. The wrappers tie the mask high.
* A fakeregfile read and write of the same address at one edge returns the
  old word, which is the read-during-write result of ``lc_ram_1r1w``.
* Read data is defined only in the cycle after a read. The models return
  ``X`` otherwise, so a use of stale data shows up in simulation.

The platform's Verilog views of the fakeregfiles have the one-port pin names
of the fakerams and do not match their LEF and liberty. Synthesis needs no
Verilog for the macros, because slang takes them as black boxes from the
liberty files, but simulation must use ``syn/models``.

``make ram-equiv`` compiles each wrapper twice, as written and preprocessed
with ``SYNTHESIS`` (renamed ``*_mapped``), and drives both with the same
random traffic next to a reference array in the testbench. It covers the
design's sizes (the snoop filter's 256 x 56 among them) and some odd shapes
(300 x 50, 1000 x 9, 96 x 70, 200 x 70, 100 x 100, 40 x 46), plus a
flop-sized array of each kind. Each configuration
first writes every word, then runs 20,000 random cycles, and about one 1R1W
read in eight hits the word written in the same cycle. In the cycle after
every read both outputs must equal the reference. Other cycles are not
compared, and the run gives ``X`` random values, so neither output has a
defined value there. The test fails on any difference, on fewer than 5,000
checked cycles and on fewer than 500 same-address reads.

Results
-------

Bottom-up run
~~~~~~~~~~~~~

The latest ``make synth SYN_JOBS=3`` ran on commit 7fc2ca1, whose RTL is that of this tree but for the read hold of ``lc_trk_dispatch``, that is
05d452d with the delivery registers of ``lc_link`` (see "Failing paths"),
with the 30 ps minimum input delay. It took 20 minutes of wall time on the
8-core machine, beside test runs that held the load average near 5, with a
peak of 3.7 GB in one step. The table gives each unit timed alone and inside
the joined design. The same run on commit 6dade43, before the registered
answer taken of ``lc_home_coh`` and the ``lc_link`` change, had 1,292,644
cells and setup slack -2,820.5 ps joined on 64,865 failing endpoints, and the
run on commit 4a163aa had -2,822.3 ps. The run on commit bb5315d, before the
confirmation hold, had 1,267,028 cells and -2,314.1 ps joined. The earlier
runs on commits 2e1d5f6 and 6658d31 were of older RTL with the 94 ps minimum
input delay.

.. list-table:: Joined design at 533 MHz (``make synth``, commit 05d452d with the delivery registers of ``lc_link``)
   :header-rows: 1

   * - unit
     - cells
     - flops
     - macros
     - cell area (um2)
     - macro area (um2)
     - setup WC alone (ps)
     - setup WC joined (ps)
   * - ``lc_home_coh_hold``
     - 82,235
     - 9,214
     - 0
     - 9,914.2
     - 0.0
     - -83.5
     - -1,821.0
   * - ``lc_sf``
     - 264,546
     - 22,090
     - 32
     - 34,819.2
     - 8,988.7
     - -2,090.0
     - -2,090.1
   * - ``lc_bridge`` (top and small units)
     - 189,771
     - 13,594
     - 63
     - 22,877.2
     - 27,936.4
     - +244.9
     - -951.4
   * - ``lc_home_coh``
     - 278,932
     - 39,147
     - 128
     - 35,698.1
     - 31,664.6
     - -367.8
     - -2,261.2
   * - ``lc_home``
     - 125,668
     - 19,879
     - 38
     - 16,788.7
     - 8,350.3
     - +55.2
     - -1,924.5
   * - ``lc_trk``
     - 224,447
     - 26,046
     - 33
     - 27,829.0
     - 9,269.6
     - -11.0
     - -1,143.7
   * - ``lc_port``
     - 125,996
     - 20,400
     - 56
     - 17,075.5
     - 14,981.1
     - +70.1
     - +149.4

The whole design has 1,291,595 cells, 150,370 flops and 350 macros, with
setup slack -2,261.2 ps at WC on 62,051 failing endpoints. Its hold slack at
BC is -20.0 ps on 1,120 endpoints, each an input port of ``lc_port`` wired
straight to a write pin of a RAM macro, where the 30 ps minimum input delay
meets the macro's 50 ps hold time. The same kind of path fails hold in
``lc_trk``, ``lc_home`` and ``lc_home_coh`` timed alone. Synthesis does not
repair hold, and a layout buffers these pins as it did in ``lc_rply``.

The worst joined path runs from the turn cycle of ``lc_lctl`` through the
response fetch of ``lc_home_rsp`` and the answer store address of
``lc_home_coh_hold`` (``fetch_addr_o``) to the read of the answer source
flags in ``lc_home_coh_answer`` (``fetch_peer_q``), 35 levels. Two gates on
it take 1.57 ns of the 4.12 ns: the fetch tracker's output in
``lc_home_rsp`` (fanout 17, 523 ps) and a bit of ``fetch_addr_o`` (fanout
38, 1,048 ps), which also drives the read addresses of the answer RAMs. This
path had -2,223.1 ps on commit 6dade43 and is not new. The paths from the
link's delivery, worst before, now have -1,924.5 ps.

A unit's joined figure is the worst path ending in it. Most of the joined
misses start in another unit: the delivered packet of ``lc_link`` reaches
the home's read queues, filter table, hold-back state and write-back store
in 19 to 57 levels, and the calendar of ``lc_lctl`` (the turn cycle and
``run_q``) reaches ``lc_trk``, the home, ``lc_label`` and ``lc_home_recall``
in 14 to 53 levels. These signals fan out through the unit's input decode
before any register. A register stage at those boundaries would move the
latencies of the specification, so it has not been added. Inside ``lc_sf``,
-2,090.1 ps remain from its stage 3 register to the table entries.

An earlier ``make synth`` ran on the RTL with the reworked hold-back state of
``lc_home_coh_hold`` and the reworked filter table, with ``SYN_JOBS=3`` on
the 8-core machine beside other builds. Each unit below is timed alone, so
its ports get the 30% input and output budgets of the SDC. A path that runs
straight from an input port to an output port of a unit therefore has only
40% of the cycle, which is stricter than the joined design gives it.

.. list-table:: Units of an earlier split run (``make synth``, WC setup and BC hold of each unit alone)
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Standard cells (um2)
     - Macros (um2)
     - Setup WC (ps)
     - Hold BC (ps)
   * - ``lc_bridge`` without ``lc_home``, ``lc_trk`` and ``lc_port``
     - 179,097
     - 13,687
     - 63
     - 21,139.9
     - 27,936.4
     - +283.7
     - +7.2
   * - ``lc_port``
     - 125,996
     - 20,400
     - 56
     - 17,075.5
     - 14,981.1
     - +70.1
     - +30.8
   * - ``lc_trk`` (``make synth-unit-lc_trk`` after the dispatch change)
     - 225,143
     - 26,046
     - 33
     - 28,007.9
     - 9,269.6
     - -186.7 (310 endpoints, all from input ports)
     - +28.4
   * - ``lc_home`` without ``lc_home_coh``
     - 125,310
     - 19,750
     - 38
     - 16,721.9
     - 8,350.3
     - +64.4
     - +19.3
   * - ``lc_sf``, before the stage 1 rework
     - 262,856
     - 21,813
     - 32
     - 34,714.9
     - 8,988.7
     - -2,113.6 (12,039 endpoints)
     - +30.7
   * - ``lc_home_coh`` without ``lc_sf`` and ``lc_home_coh_hold``
     - 258,871
     - 36,351
     - 128
     - 32,933.2
     - 31,664.6
     - -324.0 (481 endpoints)
     - +35.4
   * - ``lc_home_coh_hold``
     - 81,105
     - 9,210
     - 0
     - 9,775.5
     - 0
     - -83.5 (7 endpoints)
     - +35.9

The ``lc_home`` row comes from a later ``make synth-unit-lc_home`` on the
RTL with the registered read cycle of the remote list heads (see "Failing
paths"), and the ``lc_home_coh`` row from a later ``make
synth-unit-lc_home_coh`` on the RTL with its reworked answer store and
written queue push. Both ran one after the other on the loaded machine. The
other rows are from the split run.

The top run took about 6 minutes of yosys and ABC once the machine was
quiet, and ``lc_home_coh_hold`` about 6 minutes as well, 92% of it in ABC.
The seven failing endpoints of ``lc_home_coh_hold`` are all paths from an
input port to an output port (``peer_answer_htn_i`` and ``done_i`` to
``push_o``, 20 to 21 levels, and ``local_merge_domain_i`` to
``push_valid_o``), which only the joined design times with their real
budgets. The worst path of the top starts at the shadow tables of
``lc_cfg`` and ends at a read enable of a transmit queue RAM of
``lc_sched``.

Every unit finished. ABC took more than an hour on ``lc_sf_table`` alone.
The first split run had stopped the other units after a configuration error
in the timing step of a unit without children, since fixed, so
``lc_home_coh``, ``lc_home``, ``lc_trk`` and ``lc_port`` ran in a second
``make`` of their unit targets. The join, the timing of the whole design and
the table of ``syn/unit_table.py`` have not run yet, and
``syn/check_join.py`` has not checked real netlists.

Four units missed timing in that run by more than their port budgets
explain, and ``lc_home`` has since been fixed. The worst groups of the
other three are:

.. list-table:: Worst failing setup groups at WC, units alone
   :header-rows: 1

   * - Unit
     - Worst slack (ps)
     - Endpoints
     - Levels
     - From and to
   * - ``lc_sf``
     - -2,113.6
     - 11,520
     - 56
     - ``s3_q`` to ``u_table/entry_o``
   * - ``lc_sf``
     - -1,856.3
     - 40
     - 50
     - ``s3_q`` to ``u_issue/u_drain.set_q``
   * - ``lc_trk``
     - -351.3
     - 48
     - 27
     - ``time_i`` to the read addresses of ``u_keep/u_lines``
   * - ``lc_trk``
     - -189.9
     - 2
     - 31
     - ``u_dispatch/u_answer`` sent flags to ``u_dispatch/outbound_raddr_q``

The two ``lc_sf`` groups are one path seen at two ends. The write enable of
stage 3 (``s3_q`` and ``label_i``) enters the stage 1 forwarding, and from
there the path runs through the view of the set, the victim way's tag, the
victim search over the domain's entries and the holds and the cancel, and
ends in the update of every table entry or, for a drain walk, in the walk's
set counter. The split synthesis maps every module above
``SYNTH_MINIMUM_KEEP_SIZE`` on its own against the whole clock period, and
this path crosses ``lc_sf_filter``, ``lc_sf``, ``lc_sf_table`` and
``lc_sf_hold``, so ABC never sees it in one piece.

We have since reworked stage 1 without changing the unit's ports or
latencies (``lc_sf`` unit page, "Modules and timing"). The victim way is
found in stage 0, the forwarding is applied after the way select, most of
the stage 3 write enable is registered, the new-way condition comes from the
filter's hit and free bits instead of the decision, and the table writes its
entries from masks instead of encoding an HTN and decoding it again in every
entry. The figures of ``lc_sf`` above are of the RTL before the rework.
``make synth-unit-lc_sf`` of the reworked RTL was started on a machine with
a load average of 30 to 60 on 8 cores and has not finished, so there is no
timing figure for it yet. If stage 1 still misses, the next step is to move
the cancel decision and the victim's hold search into ``lc_sf_table``, so
that the search and the entry writes are mapped as one module.

``lc_home_coh`` missed timing in that run. The failing endpoints, grouped by
register bus, were:

.. list-table:: Failing setup groups of ``lc_home_coh`` at WC, split run
   :header-rows: 1

   * - Worst slack (ps)
     - Endpoints
     - Levels
     - From and to
   * - -531.0
     - 240
     - 14
     - ``rx_pkt_i`` to ``u_answer/dirty_from_peer_q``
   * - -307.4
     - 1
     - 16
     - ``write_head_i`` to ``write_drop_o``
   * - -288.6
     - 16
     - 10
     - ``home_snp_rsp_i`` to ``u_answer/dirty_from_peer_q``
   * - -259.5
     - 60
     - 35 to 37
     - ``write_done_i`` to the written queues of ``u_tx``
   * - -96.4
     - 128
     - 10
     - ``rx_pkt_i`` to the write addresses of the answer RAMs

The first three groups and the last start at input ports, which the SDC
gives 70% of the cycle, so the joined design must judge them. The paths
from ``write_done_i`` to the written queues were 35 to 37 levels deep and
have since been shortened in the RTL (see "Failing paths").

An earlier split run of the RTL before these reworks, on a machine so loaded
that its units got about a quarter of a core each, got only the top through
yosys, in 95 minutes (173,073 cells and 13,202 flops), and lost that netlist
when a script stopped make while it finished the target.

Unit layouts
~~~~~~~~~~~~

Every row below is one run of ``make pnr PNR_UNITS=<unit>``, from synthesis
to ``syn/check_layout.py``, on the 8-core machine beside other jobs. Each flow
was pinned to four cores (``taskset -c 4-7 nice -n 5``, so each OpenROAD step
ran four threads), and at most two flows ran at a time. Cells leave out
filler, tap and decap cells, the slack of a routed unit comes from the
extracted SPEF, and the DRC count is that of ``5_route_drc.rpt``. The wall
time is that of the whole ``make pnr`` and the peak memory that of its
largest step, both from ``/usr/bin/time``, or from the flow's step logs for
a run that was stopped.

The layouts of this table were made with a minimum input delay of 30 ps
and, from commit ``089515e``, with hold repaired to a margin of 20 ps
(``HOLD_SLACK_MARGIN``). They ran unpinned on the 8-core machine, with
``NUM_CORES`` of 2 to 4, beside test builds, except the second ``lc_lctl``
run, whose steps took all eight cores. The rows of the next table were
made with the earlier minimum input delay of 94 ps and zero hold margin, and
no longer count for sign-off.

.. list-table:: Unit layouts with the 30 ps minimum input delay
   :header-rows: 1

   * - Unit
     - Cells and macros
     - Core (um2)
     - Setup at WC, WNS and TNS (ps)
     - Hold at BC, WNS and TNS (ps)
     - DRC
     - Routed
     - Wall time
     - Peak memory
     - Commit
     - Sign-off
   * - ``lc_rply``
     - 2,417 and 1
     - 5,411.2
     - +65.4, 0
     - +12.2, 0
     - 0
     - Yes, 2,718 nets
     - 9 min
     - 2,616 MB
     - ``089515e``
     - Passed
   * - ``lc_rply``, zero hold margin
     - 2,312 and 1
     - 5,411.2
     - +64.3, 0
     - -5.3, -12.9
     - 0
     - Yes, 2,613 nets
     - 9 min
     - Not taken
     - ``b1a4401``
     - Failed on hold
   * - ``lc_home_recall``, zero hold margin
     - 5,426
     - 2,042.8
     - +577.7, 0
     - +21.2, 0
     - 0
     - Yes, 6,273 nets
     - 12 min
     - 2,528 MB
     - ``f529099``
     - Passed
   * - ``lc_lctl``, zero hold margin
     - 23,439
     - 16,406.5
     - +272.0, 0
     - +30.0, 0
     - 0
     - Yes, 25,325 nets
     - 36 min
     - 12,270 MB
     - ``b1a4401``
     - Passed
   * - ``lc_lctl``, 20 ps hold margin
     - 23,360
     - 16,461.9
     - +326.8, 0
     - +30.0, 0
     - 0
     - Yes, 25,249 nets
     - 32 min
     - 14,258 MB
     - ``1fb6a26``
     - Passed
   * - ``lc_sched``
     - Not reached
     - 15,098.8
     - Not reached
     - Not reached
     - Not reached
     - No, killed in detailed routing
     - 23 min to the kill
     - 10,522 MB (detailed routing, at the kill)
     - ``f529099``
     - Not finished
   * - ``lc_cfg_reduced``
     - 44,901 after global routing
     - 13,548.3
     - +63.5, 0 after global routing
     - +21.4, 0 after global routing
     - Not reached
     - No, killed in detailed routing
     - 53 min to the kill
     - 11,036 MB (detailed routing, at the kill)
     - ``3f3d26a``
     - Not finished
   * - ``lc_cfg_reduced``, second routing
     - Not reached
     - 13,548.3
     - Not reached
     - Not reached
     - Not reached
     - No, killed in detailed routing
     - 37 min to the kill
     - 12,821 MB (detailed routing, at the kill)
     - ``3f3d26a``
     - Not finished
   * - ``lc_cfg_reduced``, third routing
     - Not reached
     - 13,548.3
     - Not reached
     - Not reached
     - Not reached
     - No, stopped at 30% of the second pass, 14,604 violations after the first
     - 50 min of detailed routing to the stop
     - 13,524 MB (detailed routing, at the stop)
     - ``3f3d26a``
     - Not finished
   * - ``lc_sched``, core of 30% and macro halo of 6 um in x
     - 32,642 and 26
     - 20,116.0
     - -13.4, -13.4
     - +28.0, 0
     - 0
     - Yes, 35,985 nets
     - 136 min
     - 14,031 MB (detailed routing)
     - ``75c40a2``
     - Failed on setup
   * - ``lc_link``
     - 12,383
     - 5,050.1
     - +139.3, 0
     - +20.9, 0
     - 0
     - Yes, 12,733 nets
     - 30 min
     - 4,864 MB (detailed routing)
     - ``75c40a2``
     - Passed
   * - ``lc_link``, delivery from flops
     - 12,159
     - 5,061.6
     - +173.7, 0
     - +22.2, 0
     - 0
     - Yes, 12,505 nets
     - 13 min
     - 6,173 MB (detailed routing)
     - This tree
     - Passed
   * - ``lc_sem``
     - 64,493 after global routing
     - 17,898.4
     - +3.3, 0 after global routing
     - +22.4, 0 after global routing
     - Not reached
     - No, stopped after global routing
     - 38 min to global routing
     - 1,814 MB (global routing)
     - ``75c40a2``
     - Not finished
   * - ``lc_trk_reduced``, clock buffers every 10 um
     - 49,902 and 37 after global routing
     - 39,866.1
     - +10.9, 0 after global routing
     - +20.0, 0 after global routing
     - Not reached
     - No, killed in detailed routing
     - 56 min to the kill
     - 15,312 MB (detailed routing, at the kill)
     - ``917735e``
     - Not finished
   * - ``lc_trk_reduced``, default clock buffer spacing
     - Not reached
     - 39,866.1
     - Not reached
     - -58.3 after the flow's hold repair (with the 20 ps margin)
     - Not reached
     - No
     - 26 min to the failure
     - 892 MB (CTS)
     - ``e435f6b``
     - Failed in CTS
   * - ``lc_label``, macro columns on the pin tracks
     - 13,715 and 36
     - 62,415.5
     - +156.5, 0
     - +29.4, 0
     - 0
     - Yes, 16,197 nets
     - 55 min
     - 14,884 MB (detailed routing)
     - ``f080062``
     - Passed
   * - ``lc_label``, macro columns on the placement grid only
     - Not taken
     - 62,415.5
     - Not reached
     - Not reached
     - Not reached
     - No, ``DRT-0255`` at 20% of the first pass
     - 8 min of detailed routing
     - 18,637 MB (detailed routing)
     - ``c651d69``
     - Failed in detailed routing
   * - ``lc_label``, macro placer with 10 um halo in x, core of 25%
     - Not reached
     - 99,861.0
     - Not reached
     - Not reached
     - Not reached
     - No, stopped at 30% of the first pass
     - 14 min of detailed routing
     - 17,213 MB (detailed routing, at the stop)
     - None, flow settings on the command line
     - Stopped
   * - ``lc_label``, macro placer with 2 um halo, core of 40%
     - Not reached
     - 62,415.5
     - Not reached
     - Not reached
     - Not reached
     - No, detailed placement failed (``DPL-0036``)
     - 5 min to the failure
     - 0.5 GB
     - ``07c08c0``
     - Failed in placement
   * - ``lc_home_coh_hold_reduced``
     - 23,776
     - 7,488.3
     - +6.1, 0
     - +32.6, 0
     - 0
     - Yes, 24,114 nets
     - 90 min
     - 7,714 MB (detailed routing)
     - ``dfcaead``
     - Passed
   * - ``lc_sf_reduced``
     - 32,120 and 16 after synthesis
     - 21,916.1
     - -960.6, -677,120 after global routing
     - +20.3, 0 after global routing
     - Not reached
     - No, not taken past global routing
     - 91 min to global routing
     - 1,497 MB (global routing)
     - ``abf7362``
     - Not finished

The four ``lc_label`` runs above went through ``make pnr-unit-lc_label``
with ``NUM_CORES`` of 2 to 4. The first failed as the unit had before: 20
slew buffers at the pins of a bottom-edge tag macro had no legal site
within the detailed placer's window. A halo of 10 um in x on a 25% core
placed and went through CTS and global routing, but its detailed routing
reached 17.2 GB at 30% of the first pass and was stopped to keep the
machine's memory for the other layouts. The macro columns of ``c651d69``
kept the 40% core, and the router then found no path to pins of the label
table macros, which lay between two M4 tracks, and stopped with
``DRT-0255`` after searching boxes of up to 926 by 1,099 tracks. With the
pairs moved onto the pin tracks (``f080062``) the router went from 2,341
violations after its first pass to 300, 118 and none after the fourth, and
the unit passes sign-off. Its detailed routing still took 14.9 GB for
13,715 cells.

Both ``lc_trk_reduced`` runs went through ``make pnr-unit-lc_trk_reduced
BUILD=<build> NUM_CORES=2`` beside other layouts. The first
stopped in CTS at the hold buffer limit, as described under "Layout". The
second needed 2,934 hold buffers for 738 endpoints after CTS and 38 more
after global routing. Detailed routing was at 20% of its first pass with no
violation reported yet when the kernel's out-of-memory killer ended it after 20
minutes at 15.3 GB, while other detailed routings ran on the machine. Its timing was
then taken by hand with ``syn/report_layout.tcl`` loading ``5_1_grt.odb``
through the flow's ``run`` target, with global route parasitics, so it is
no sign-off figure. The worst setup path at WC runs from ``rst_ni`` to the
reset of a flop, and no input path fails. The reduced top has the input
paths of both failing groups of the full-size unit, with 12 trackers and 4
answers per pool instead of 128 and 32.

The four hold failures of the zero-margin ``lc_rply`` run were write data
inputs of its replay macro (``store_data_i`` bits 123 to 127), which routing
made 1.1 to 5.3 ps faster than the repair after CTS had counted. The
first ``lc_sched`` run of this table was in the first pass of detailed
routing, at 80% of the core with 10,481 violations, when the kernel's
out-of-memory killer ended it while four test benches were being compiled
beside it. ``lc_lctl`` is larger
than before because its table checksums are now parity trees, and its
detailed routing took 12.3 GB. The second ``lc_lctl`` run is of the RTL of
this tree, in which the fresh bit clears at the first good slot from the
peer, and its detailed routing took 14.3 GB. ``make netlist-xcheck`` passes
on the netlists of the four routed layouts of this table (for the second
``lc_lctl`` netlist, five control outputs and no ``X`` in 33 checks).

The second ``lc_sched`` run of this table is the first to finish detailed
routing. In the earlier runs the macro placer had packed the 26
``fakeregfile_32x46`` macros at their 2 um halos, 4 um apart, in a row along
the bottom, a row along the top, a column at the left and a block of nine at
the right. Every pin of that macro sits on its left edge, 153 M4 pins on
15 um, and the 4 um gaps hold no rows, so every pin had to turn onto M5
inside its gap. In two gaps the pin edges of two macros faced each other.
The standard cells shared the remaining 9,650 um2 of a core of 40%, about
3.5 cells per um2. The run of ``75c40a2`` gives these macros a halo of 6 um
in x and the unit a core of 30% (see "Layout"). The macros then stand 12 um
apart with 8 um of rows between them, and three gaps have two facing pin
edges. Global routing had no overflow (26.8% of the resources used, M3 the
fullest at 41.3%). Detailed routing went from 14,580 violations after the
first pass to 2,641, 2,129, 30, 1, 1 and none after the seventh, in 95
minutes of ``detailed_route`` with three threads and a peak of 14.0 GB. Most
violations of the first pass were M2 end-of-line keep-outs at cell pins
rather than at the macros, so we cannot tell how much of the gain came from
the halo and how much from the sparser core. CTS inserted 818 hold buffers,
and global routing needed none.

That layout misses setup at WC on one endpoint by 13.4 ps. The path starts
at ``time_i[42]``, bit 0 of the slot index, which selects the owner of slot
s+2 from ``tables_i.slot_owner``. The owner picks the domain whose queue head
is read, and the read address goes to all 13 macros of bank 0, here to
``raddr_in[2]`` of the macro of column 5. The placer put six macros of that
bank at the bottom left and seven along the top edge, so the address net
crosses the core, and its buffers take about 290 ps. The macros also hang on
a branch of the clock tree of their own, which reaches them 39 ps before the
flop that the port budgets count from. The next endpoints are two more read
address pins of the bank at +1.6 and +2.8 ps and ``rply_store_data_o[70]``,
fed from ``time_i`` through the compose stage, at +2.0 ps. Timed by hand on
``5_1_grt.odb`` with global route parasitics, the failing endpoint still had
+3.5 ps, so the routed wires cost it 17 ps. We have not laid out a fix. A macro placement that keeps each bank in one group would
shorten the address net without touching the RTL. Taking the owner lookup
out of the decision cycle is harder. The calendar only counts or stands
still, so the slot index of the decision is already known a cycle earlier,
but the active tables can be written directly until they are locked, and an
owner registered a cycle early would then differ at the ports.

``lc_link`` routes clean at 30% on the first try. Its pin placer found 2,984
slots for 2,623 pins, and detailed routing went from 1,896 violations after
the first pass to none after the fourth, in 15 minutes of ``detailed_route``
at 4.9 GB. Its worst setup path has 139.3 ps to spare. ``make
netlist-xcheck`` passes on the netlists of both new layouts
(``XCHECK_UNITS=lc_sched`` and ``lc_link``). With the delivered packet
registered (see "Failing paths") ``lc_link`` was laid out again on its own
with ``make pnr-unit-lc_link``. Detailed routing went from 1,817 violations
to none in four passes and 6 minutes, and the worst setup path has 173.7 ps
to spare. ``make netlist-xcheck XCHECK_UNITS=lc_link`` passes on that
netlist as well, with no ``X`` in 33 checks.

Both runs went through the flow's targets of ``make pnr-unit-<unit>`` with
``NUM_CORES=3`` beside other layouts, and their wall times are the sums of
the step logs. Their synthesis had run before on its own. For ``lc_sched``
it came from a start of the same flow on ``07c08c0`` (whose RTL and
synthesis settings are those of ``75c40a2``), which we stopped in global
placement to change the floorplan.

``lc_sem`` fits its pins at 40%, where the pin placer found 5,600 slots for
its 3,174 pins. It has 65,092 cells (7,177 um2) after synthesis and 64,493
after global routing, twice as many as ``lc_sched``. Global routing had no
overflow (M2 the fullest at 49.0%). Its timing there, taken by hand on
``5_1_grt.odb`` with global route parasitics, has +3.3 ps of setup at WC and
+22.4 ps of hold at BC. The worst setup paths run from ``reg_raddr_i`` to
``reg_rdata_o``, an input to an output port through the register read, with
3.3 to 14.6 ps to spare, and ``lc_sched`` lost 17 ps on its worst path
between global and detailed routing, so the routed layout may well miss
there. We did
not start its detailed routing. ``lc_sched`` had needed 14.0 GB for half as
many cells, and 12 GB of the machine were free at the time.
The two reduced tops ran with ``NUM_CORES=2`` beside other layouts. Each
went through the flow targets of ``make pnr-unit-<top>`` in two parts, up to
``5_1_grt.odb`` and then the rest, so that detailed routing could wait until
10 GB of memory were free. The wall time is that of the flow steps from the
step logs, without the waits between the parts, and the peak memory is that
of the largest step.

``lc_home_coh_hold_reduced`` passes. Its worst setup path is the one its
split run missed, from an input port to an output port with 40% of the
cycle between them: ``peer_answer_domain_i`` selects the answer's table
entry in ``fields_i`` and decides whether the finished read's response is
pushed as M (``push_o`` bit 0). That path missed by 6.5 ps after global
routing and meets with 6.1 ps after detailed routing and the final repair.
At full size the same select covers 256 table entries instead of 64, so
this layout does not show that the full-size path meets. The run took 19
minutes to global routing and 72 for the rest, 49 of them in detailed
routing, which came down from 6,420 violations after its first pass to
none. The commit of the row is ``dfcaead``, and ``abf7362`` and later change
neither the top nor its settings.

``lc_sf_reduced`` misses setup by far. After CTS its timing with placement
parasitics (``4_cts.odb``, checked by hand) is -952.3 ps at WC on 895
endpoints. The setup repair after CTS could not move the worst slack
(``RSZ-0062``), and the hold repair put in 1,151 buffers for 644 endpoints
and ended at +20.0 ps. The two repairs took 30 minutes. The worst endpoint
is ``cancel_valid_o``, an output reached from the stage 3 register through
stage 1. The table entries follow
at -902.3 ps from ``sweep_start_i``, and at -429.6 ps from ``s3_q`` itself,
which is the register-to-register path of the split run. Its 2.1 ns of
logic divide into about 0.8 ns in ``lc_sf_filter`` (the stage 3 write
enable, the forwarding into the set, the victim way and its tag), 0.7 ns in
``lc_sf_hold`` (the victim line against every hold slot) and 0.6 ns in
``lc_sf_table`` (busy, cancel and the update of every entry). We stopped the
run in global routing so that the hold-back layout could be routed while
memory was free, because only one flow runs at a time. Taken up again, its
global routing ended at -960.6 ps of setup on 951 endpoints and +20.3 ps of
hold, as the repair after global routing reported them with global route
parasitics, so neither is a sign-off figure. Detailed routing was not
started for lack of time. Its 21,916 um2 core is larger
than that of ``lc_lctl``, whose detailed routing took 14.3 GB. The path
needs a change in the RTL, which has not been made. At full size the
victim search covers 64 entries per domain and 312 hold slots instead of 4
and 40, so the reduced layout shows a shorter version of the same path.

.. list-table:: Unit layouts (``make pnr PNR_UNITS=<unit>``)
   :header-rows: 1

   * - Unit
     - Cells and macros
     - Core (um2)
     - Setup at WC, WNS and TNS (ps)
     - Hold at BC, WNS and TNS (ps)
     - DRC
     - Routed
     - Wall time
     - Peak memory
     - Commit
     - Sign-off
   * - ``lc_rply``
     - 2,261 and 1
     - 5,380.4
     - +43.1, 0
     - +48.6, 0
     - 0
     - Yes, 2,560 nets
     - 22 min
     - 3,144 MB
     - ``7e9fecd``
     - Passed
   * - ``lc_rply``, port budgets from the clock port
     - 2,625 and 1
     - 5,380.4
     - +42.2, 0
     - +12.2, 0
     - 0
     - Yes, 2,924 nets
     - 26 min
     - 3,183 MB
     - ``6658d31``
     - Passed
   * - ``lc_home_recall``
     - 5,426
     - 2,042.8
     - +577.7, 0
     - +37.1, 0
     - 0
     - Yes, 6,273 nets
     - 27 min
     - 3,085 MB
     - ``dc5e968``
     - Passed
   * - ``lc_home_recall``, core of 40%
     - Not reached
     - 1,276.0
     - Not reached
     - Not reached
     - Not reached
     - No
     - 3 min to the failure
     - 339 MB
     - ``7e9fecd``
     - Failed in pin placement
   * - ``lc_lctl``
     - 14,214 after global routing
     - 7,572.6
     - +235.2, 0 after global routing
     - +40.2, 0 after global routing
     - Not reached
     - No, detailed routing killed
     - 65 min to the kill
     - 6,389 MB (detailed routing)
     - ``7e9fecd``
     - Not finished
   * - ``lc_sched``
     - 31,535 and 26 after global routing
     - 15,098.8
     - +35.6, 0 after global routing
     - +42.3, 0 after global routing
     - Not reached
     - No, stopped in detailed routing
     - 68 min to the stop
     - 7,808 MB (detailed routing, at the stop)
     - ``7e9fecd``
     - Not finished
   * - ``lc_sched``, port budgets from the clock port
     - Not reached
     - Not reached
     - Not reached
     - -163.1 after the flow's hold repair (worst of both corners)
     - Not reached
     - No
     - About 26 min to the failure
     - 945 MB
     - ``6658d31``
     - Failed in CTS
   * - ``lc_lctl``, port budgets from the clock port
     - Not reached
     - Not reached
     - Not reached
     - Not reached
     - Not reached
     - No
     - 10 min, stopped in CTS
     - Not taken
     - ``cc80457``
     - Stopped

``lc_rply`` now routes clean. The run of ``6658d31`` kept its pins at the
default spacing of two tracks, and the router went from 584 violations after
its first pass to 2 after the third (both V5 cut spacing, away from the pins)
and to none after the sixth, in 18 minutes of ``detailed_route``. The earlier
layout with its pins on every track had needed 64 iterations and kept two M5
spacing faults between ``clk_i`` and a ``tables_i`` pin. Commit ``cc80457``
then put ``lc_lctl`` on the default spacing as well, with a core of 18%, so
no unit places pins on neighbouring tracks any more.

``lc_sched`` failed in the CTS step of its first run. With the port budgets
counted from the clock port, the hold repair found 2,019 endpoints at up to
-219 ps, inserted 6,616 buffers and stopped with ``RSZ-0060`` (max buffer
count) at -163 ps. Timing of the same placement after CTS showed why: the
clock reaches the flops 200 to 280 ps after the edge at BC and 290 to 380 ps
at WC, while the inputs arrive 94 ps after it. Commit ``7e9fecd`` counts the port budgets from a
flop's clock instead (see "Constraints"). On the same placement this gave
+11.6 ps of hold at BC and +83.6 ps at WC before any repair, and +59.7 ps
of setup at WC, so every one of the hold violations had been a path from a
port. The ``lc_lctl`` run of ``cc80457`` was stopped in CTS for
the new constraints, and the ``lc_rply`` row of ``7e9fecd`` is the one that
counts. It needed no hold buffer, where the run of ``6658d31`` had put in
364.

The second ``lc_sched`` run, with the new budgets, needed 2 hold buffers
after CTS and none after global routing, and its timing after global routing
(``syn/report_layout.tcl`` run by hand on ``5_1_grt.odb`` with global route
parasitics, not a sign-off figure) is +35.6 ps of setup at WC and +42.3 ps of
hold at BC. Its 26 macros are ``fakeregfile_32x46`` macros, 13 in each of
its two RAM banks, with 2,655.7 um2 beside 3,331.6 um2 of cells. We stopped
it after 15 minutes of ``detailed_route``, in the first pass at 30% of the
core with 3,620 violations and 7.8 GB of memory and rising, with ``lc_lctl`` routing
beside it at 6 GB. At that pace it would not have finished in the time
left, so the cores went to the smaller units.

``lc_lctl`` ran with its pins at the default spacing on a core of 18%, and
the pin placer found 3,652 slots for its 3,300 pins. CTS and global routing
needed no hold buffer. Detailed routing had come down from 2,555 violations
after the first pass to 310 after the second and was at 90% of the third
with 126 left when the kernel's out-of-memory killer ended it, after 47
minutes of ``detailed_route`` at 6.4 GB. The machine as a whole had run out
of memory, with our ``lc_home_recall`` layout and other jobs beside it, so
it does not count as a failure of the unit, but it leaves no DRC count and
no post-route slack. The timing above was taken by hand on ``5_1_grt.odb``
in the same way as for ``lc_sched``.

``lc_home_recall`` failed in pin placement at 40%, where its core edge has
1,516 slots for 1,623 pins. At 25% (``dc5e968``) the placer found 1,912 slots,
CTS and global routing needed no hold buffer, and the router went from 1,237
violations after its first pass to none after its fourth, in 17 minutes of
``detailed_route``. It passes sign-off. When the utilization of a unit
changes, its ``2_*`` and ``3_*`` results must be deleted first, because the
flow does not track the variable and would reuse the old floorplan.

``lc_link`` fails the same way at 40% (2,588 slots for 2,623 pins, from a run
of the flow up to ``3_2_place_iop.odb`` only). At 30% its core of 5,050 um2
has 2,984 slots, and the later run of ``75c40a2`` above passes sign-off.
The same partial run of ``lc_cfg`` gave 47,167 cells and 5,981 um2 after
synthesis, a core of 14,914 um2 at 40% and 5,112 slots for its
4,158 pins, so it needs no sparser core. It is the largest of the small
units, larger than ``lc_sched``, and its detailed routing will likely need
more than the 7.8 GB at which ``lc_sched`` was stopped. ``lc_label`` has
not been run at all.

``lc_cfg`` is laid out as ``lc_cfg_reduced`` (see "Layout"). Its run of
``3f3d26a`` took 26 minutes from synthesis to global routing, with
``NUM_CORES`` 2. The pin placer found 4,872 slots for the 4,158 pins, CTS
inserted 7 hold buffers and global routing none. Timing after global routing
(``syn/report_layout.tcl`` run by hand on ``5_1_grt.odb`` with global route
parasitics, not a sign-off figure) is +63.5 ps of setup at WC and +21.4 ps of
hold at BC. The worst setup paths run from ``time_i`` through the arm checks
into the first fault register of ``lc_cfg_log`` (``first_fault_q``). The
same paths had +267.0 ps in the synthesis of the reduced unit and +208.6 ps
in that of the full size, so a full-size layout would leave them only a few
ps. Detailed routing started with 21 GB free, and the kernel's out-of-memory
killer ended it at 50% of the first pass (3,164 violations), after 27
minutes at 11.0 GB, while another layout was routing beside it. We started
detailed routing again on the same global routing with 14 GB free, and it
was killed in the same way at 70% of the first pass (6,125 violations),
after 37 minutes at 12.8 GB, when another layout had started routing. The unit
has no DRC count, no post-route slack and no sign-off. Its detailed
routing needs about 13 GB and some 45 minutes for the first pass on
two threads, so it should run when no other layout is routing.

``make netlist-xcheck`` passes on the netlists that these layouts started
from. ``lc_lctl`` did not route, but its netlist was checked as well.

.. list-table:: Reset X check of the layout netlists (``make netlist-xcheck XCHECK_UNITS=<unit>``)
   :header-rows: 1

   * - Unit
     - Control outputs checked
     - Result
   * - ``lc_rply``
     - ``pending_o``, ``window_full_o``, ``replay_event_o``
     - Passed, no ``X`` in 33 checks
   * - ``lc_home_recall``
     - ``busy_o``, ``region_busy_o``, ``region_done_o``, ``hold_valid_o``, ``offer_valid_o``, ``apply_valid_o``
     - Passed, no ``X`` in 33 checks
   * - ``lc_lctl``
     - ``phy_deskew_req_o``, ``link_up_o``, ``session_reset_o``, ``fault_valid_o``, ``fault_o``
     - Passed, no ``X`` in 33 checks
   * - ``lc_sched``
     - ``prod_ready_o``, ``rply_store_valid_o``, ``rply_load_valid_o``, ``rply_resent_valid_o``, ``build_valid_o``
     - Passed, no ``X`` in 33 checks
   * - ``lc_link``
     - ``phy_tx_data_o``, ``rx_ctl_valid_o``, ``rx_train_valid_o``, ``rx_slot_done_o``, ``ack_valid_o``, ``peer_ack_valid_o``, ``rx_valid_o``, ``crc_error_o``
     - Passed, no ``X`` in 33 checks

Earlier layouts
^^^^^^^^^^^^^^^

The first routed ``lc_rply`` had its pins on every track. It finished
detailed routing after 64 iterations (41 minutes of ``detailed_route``) with
every net routed and two router DRC violations left, both M5 metal spacing
faults between ``clk_i`` and a neighbouring ``tables_i`` pin at the core
edge. ``syn/check_layout.py`` failed that layout on the two violations, as it
must. Its extracted timing was +53.7 ps of setup slack at WC and +15.9 ps of
hold slack at BC, with 2,623 cells and one macro, 285.9 um2 of cells and
1,404.5 um2 of macro in a core of 5,380.4 um2.

The figures below are older. ``make pnr PNR_UNITS=lc_lctl`` and
``make pnr PNR_UNITS=lc_rply`` ran side by side with ``NUM_CORES=3`` on a
machine whose load stayed between 35 and 68 on 8 cores, with less than 3 GB
of memory left at times. Both got through synthesis, floorplan, placement,
CTS and global routing and were still in detailed routing when these figures
were taken. The timing below comes from ``syn/report_layout.tcl`` run by hand
on the global route database (``5_1_grt.odb``) through the flow's ``run``
target, with global route parasitics, setup at WC and hold at BC. It is not
the signoff figure that ``make pnr`` would give from the extracted SPEF.

.. list-table:: Layouts after global routing (``make pnr``, timing by hand on ``5_1_grt.odb``)
   :header-rows: 1

   * - Figure
     - ``lc_lctl``
     - ``lc_rply``
   * - Cells after synthesis
     - 11,152
     - 1,771 and 1 macro
   * - Cell area after synthesis (um2)
     - 1,367.6
     - 215.4
   * - Cells after global routing (no filler, tap or decap cells)
     - 14,353
     - 2,623 and 1 macro
   * - Standard cell and macro area after global routing (um2)
     - 1,599.0 and 0
     - 285.9 and 1,404.5
   * - Core area (um2)
     - 3,407.5
     - 5,380.4
   * - Signal nets
     - 16,241
     - 2,924
   * - Setup at WC, worst and total negative slack (ps)
     - +239.6, 0
     - +10.7, 0
   * - Hold at BC, worst and total negative slack (ps)
     - +31.2, 0
     - +9.9, 0
   * - Sum of the flow step times, synthesis to global routing
     - 47 minutes
     - 20 minutes
   * - Peak memory of one step up to global routing
     - 780 MB
     - 518 MB
   * - Detailed routing when stopped
     - 0th iteration
     - 0th iteration done after 39 minutes with 560 violations, peak 2.7 GB

Neither unit has a DRC count, an unrouted-net count or post-route slack, and
neither may be called routed. Most of the time went to the machine's load,
because the steps got 30 to 40% of a core each. For ``lc_rply`` the
``repair_timing`` of the global route step left one hold path at WC at -0.15
ps (``store_data_i[98]`` to the replay buffer macro, whose 50 ps hold time
meets a clock that arrives 169 ps late). The check judges hold at BC only,
where that unit has +9.9 ps.

``syn/check_layout.py`` run on a copy of the ``lc_lctl`` report fails, as it
should, because the report was timed with global route parasitics and all
16,241 nets are unrouted. Given a handmade report, it also fails on a
missing section, an unparsable line, a missing figure and a line of the DRC
report, and passes a clean one.

The other six units (``lc_sem``, ``lc_link``, ``lc_sched``, ``lc_label``,
``lc_cfg`` and ``lc_home_recall``) have not been laid out, because the first
two layouts took the time there was. The synthesis of ``lc_sem`` for its
layout was stopped in ABC after 55 minutes, in which it got about 12% of a
core. ``lc_label`` will need 36 macros (32 ``fakeram_256x64`` and 4
``fakeram7_256x32``) placed in its core, and ``lc_cfg`` has 4,158 port bits,
the most of any unit.

``make netlist-xcheck`` passes on the synthesized netlists of both layouts,
on the split netlist of ``lc_home_coh_hold`` and on the joined netlist of
the whole design.

.. list-table:: Reset X check of the earlier layout netlists (``make netlist-xcheck``)
   :header-rows: 1

   * - Unit
     - Netlist
     - Control outputs checked
     - Result
   * - ``lc_lctl``
     - ``pnr/1_2_yosys.v``
     - ``phy_deskew_req_o``, ``fault_valid_o``, ``fault_o``
     - Passed, no ``X`` in 33 checks
   * - ``lc_rply``
     - ``pnr/1_2_yosys.v``
     - ``pending_o``, ``window_full_o``, ``replay_event_o``
     - Passed, no ``X`` in 33 checks
   * - ``lc_home_coh_hold``
     - ``split/1_2_yosys.v``
     - ``retry_valid_o``, ``push_valid_o``, ``drop_done_o``
     - Passed, no ``X`` in 33 checks
   * - ``lc_bridge``
     - ``base/1_2_yosys.v``, the joined design
     - 22 ports: the ``valid`` and ``ready`` signals of every AXI, coherent and
       APB channel, ``s_axi_ar_can_accept_o``, ``s_axi_aw_can_accept_o``,
       ``coh_req_can_accept_o``, ``apb_pslverr_o``, ``phy_tx_data_o``,
       ``phy_deskew_req_o``, ``irq_o`` and ``irq_domain_o``
     - Passed, no ``X`` in 33 checks

To show that it can fail, we ran the same testbench by hand on a copy of the
``lc_lctl`` netlist whose 1,010 flops reset through ``RESETN`` had that pin
tied high. It failed with ``X`` on ``fault_valid_o`` and ``fault_o`` in
every cycle after reset (66 ``X`` in 33 checks). Untying only the three
flops of ``link_state_o`` did not fail, because with every input at 0 the
next state is known whatever the old one was.

The joined netlist was checked with ``taskset -c 2-5 make netlist-xcheck``
(``XCHECK_UNITS=lc_bridge``, the default) on commit 6658d31, right after the
``make synth`` above. It took 9 minutes 49 seconds of wall time: about 6 for
``iverilog``, which peaked at 14.1 GB, and 3 for ``vvp`` at about 5 GB. The
1.25 million cells of the netlist therefore need more than half of the
machine's 24 GB, and the check cannot run beside a layout. The split
netlist of ``lc_home_coh_hold`` (80,418 cells) took 37 seconds and 0.8 GB
with ``make xcheck-unit-lc_home_coh_hold``.

``make netlist-test`` has not run to its end, so it counts as failed. It was
started twice with ``taskset -c 2-5 make netlist-test`` on commit ee77974,
after the X check, and both times a memory guard stopped it while the first
Verilator run, the one that reads the whole design before the blocks are
verilated, was past parsing and still linking. The first attempt had reached
11.2 GB after 2 minutes, when other jobs had left 1.2 GB of the machine
free. The second peaked at 17.2 GB after 3 minutes and still held 17.0 GB
when it was stopped half a minute later, with other jobs holding about 6 GB.
No block was verilated and no C++ was compiled, so the test itself never
started.

The trials on the split netlists point the same way. Verilator 5.052 built
``lc_home_coh_hold`` (one module of 80,418 cells) in 7 minutes with a peak
of 1.9 GB, 2.3 minutes of it in Verilator and the rest compiling 100 MB of
C++ with two jobs. The split netlist of ``lc_home_coh`` (22 modules, 258,871
cells) had not finished after 13 minutes at 2.7 GB, nor after 10 minutes
with ``--lint-only``, and that of the top (33 modules) had not finished
``--lint-only`` after 6 minutes at 2.0 GB. Both printed nothing after
sorting the modules. Inside ``lc_home_coh``, one snoop queue
(``lc_home_fifo``, 11,891 cells) took 50 seconds with ``--lint-only``, but
``lc_home_coh_tx`` with its four queues (about 84,000 cells) had not
finished after 8 minutes. In small tests of our own, Verilator's time grew
about with the square of the instances of one module in one parent (10,000
instances took 11 seconds with ``--lint-only``, 20,000 took 55), which would
fit, but we have not traced the stalls to a pass. A netlist test of the
whole design therefore needs a machine with well over 17 GB free and several
hours, or a reduced-size configuration that has not been written. The two
ways that are cheaper than that, fewer Verilator threads and a lower C++
optimization, act on stages that these runs never reached.

Earlier runs
~~~~~~~~~~~~

The last run of ``make synth`` that finished covers the full-size design with
semaphores and live reconfiguration, before the coherent home, the coherent
port and the snoop filter were joined to it, so its snoop filter macros (128
``fakeregfile_128x64``) and its coherent logic are missing from these
figures. The transmit queue enables have changed since (see the failing
paths below).

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, macros included
     - 347,356
   * - Flops
     - 44,783
   * - Macros
     - 156
   * - Standard cell area
     - 44,372.3 um2
   * - Macro area
     - 51,595.5 um2
   * - Worst setup slack at WC
     - -56.1 ps
   * - Total negative setup slack at WC
     - -729.1 ps
   * - Failing setup endpoints at WC
     - 13
   * - Worst setup slack at WC after ``repair_design``
     - +131.4 ps, no failing endpoint
   * - Worst hold slack at BC
     - +2.4 ps
   * - Failing hold endpoints at BC
     - 0

The areas are LEF footprints. Yosys, which uses the liberty areas, reports
94,230.8 um2 for the whole chip.

The coherent design has not been synthesized to the end yet. ``make synth``
of commit ``0e510e2`` was stopped after 22 minutes, still in the coarse part of
yosys ``synth``, where the ``check`` pass of the unflattened design alone took
about 14 minutes. An earlier run of the same design reached ABC and sat at
"Extracting gate netlist of module lc_bridge" for over 85 minutes before it was
stopped. Without the coherent units, yosys needs about 3 minutes.

The cause was the way the home transaction tables were updated and read.
``lc_sf_table`` keeps the tables of the four domains (64 entries of 45 bits
each, 11,520 bits in all) in one array. It used to update the array in one
``always_comb`` block that started from a copy of the array and then wrote
single fields at variable indexes, such as
``table_d[event_i[p].domain][event_i[p].htn]``. Yosys turns each of these
writes into a multiplexer over the whole array, so the nine event ports,
stage 3, the dirty write start, the cancel and the two allocations became a
long chain of whole-array multiplexers. ``lc_home_coh`` read one flag of the
table for each of its 128 remote IDs
(``entries[domain_q[i]][htn_q[i]].in_pipe``), and each of these reads
selected a whole 2,880-bit domain table first.

Both are now built the way yosys handles well. Each entry of the table
decodes the ports that address it (for example, event port ``p`` hits entry
``e`` of domain ``d`` when it is valid and its domain and HTN are ``d`` and
``e``) and computes its own next value. The ports are applied in the order
of the old block, so the table behaves exactly as before. Fields that are
read at a variable domain and HTN come from ``fields_o``
(``lc_sf_fields_t``), which holds one vector per field indexed by
``{domain, htn}``, so the ``in_pipe`` read of a remote ID is a 256-to-1
multiplexer of one bit.

``make synth`` of commit ``bf3db6d``, which has the new table, ran on a
machine shared with other builds (load average near 30 on 8 cores). Yosys
finished the coarse pass of the hierarchical design (``synth -run :fine``),
past the point where the run of ``0e510e2`` had been stopped. It was then
killed by the kernel's out-of-memory killer, in the first ``opt_expr`` of the
flattened second pass (``synth -flatten -run coarse:fine``), after 44 minutes
with a peak of 2.8 GB, when the machine as a whole ran out of memory. It never
reached ABC, so there are no cell counts or timing figures for the coherent
design yet.

A second ``make synth``, of the design with the region recall, the home
enable and the larger keep and orphan stores joined to the new table, ran
with less other load. Yosys got through both coarse passes, the flattening,
the technology mapping of flops and the optimizations in about 31 minutes
and reached the ABC pass. ABC then stayed in its first step, extracting the
gate netlist of ``lc_bridge``, until the run was stopped after 33 more
minutes to free the machine. Earlier designs without the coherent units
finished ABC in about 20 minutes, so the flattened coherent design is still
too large or too deep for ABC in one piece. Splitting the synthesis by unit,
or finding the remaining wide logic (the per-entry line searches of
``lc_sf_table`` still select whole domain tables), is the next step. There
are no cell counts or timing figures for the coherent design.

Two hierarchical runs followed. The first, of the design before the coherent
home was split into units, got through every yosys pass in about 35 minutes on
a machine loaded with other builds (load average about 20 on 8 cores) and
reached ABC. ABC mapped ``lc_bridge``, ``lc_cfg`` and ``lc_home`` on their own
in a few minutes each and then worked on ``lc_home_coh`` for 75 minutes until
the run was stopped. That module, with its small children flattened into it,
gave ABC a netlist of 54,914 inputs and 605,409 AND nodes, 405 levels deep
after structural hashing. A separate ABC run of the same netlist with the
flow's area script was still in its ``dch`` step after 20 minutes. The depth
points at long chains of searches in the coherent home, which would also fail
timing. The second run is of the design with the coherent home split into
``lc_home_coh_snoop``, ``_wb``, ``_answer``, ``_tx`` and ``_hold``, each kept
on its own, which gives ABC a netlist of ``lc_home_coh`` about a seventh of the
size. The second run got through yosys in about 90 minutes
at a load average of 16 to 30 and reached ABC, which mapped ``lc_bridge``,
``lc_cfg``, ``lc_home``, ``lc_home_coh`` (in about 10 minutes) and
``lc_home_coh_answer`` on their own. It then worked on ``lc_home_coh_hold``,
whose netlist for ABC is two thirds of the size of the whole unsplit module,
for more than 40 minutes until the run was stopped, so there are still no
cell counts or timing figures for the coherent design.
``lc_home_coh_hold`` picked its held response and its dropped peer read with
loops over the 256 and 128 IDs, which yosys turns into priority chains as
long as the loops, and each step of the dropped-read loop read ``in_pipe`` of
the ID's transaction through a 256-to-1 multiplexer. ``lc_home_coh_wb`` picked
the dirty write of each domain with a loop over 64 entries.

These picks now use ``lc_trk_pick``, the balanced tree that finds the
lowest set bit. The held-response pick takes ``pending_q`` with the dropped IDs
masked, and each dirty-write pick takes one ready bit per entry of its domain.
For the dropped-read pick we first look up ``in_pipe`` for every peer read, so
the tree gets one ready bit per ID (dropped, and its transaction out of the
pipeline). Every request vector comes from flops or from a single lookup of
flops, so nothing had to be registered and every pick keeps its cycle.

We checked that both modules behave exactly as before with a yosys miter of
the old and the new module. Every flop and every RAM macro is cut into an
input and an output (``expose -evert-dff -evert``), and ``sat -prove`` shows
that the outputs and the next state agree for every input and every state. The
only signal left out is the picked index in a cycle with nothing to pick, which
no output or flop uses then. The same check with a fault planted in the new
dropped-read pick (ID 128 never picked) fails, as it should.

We synthesized both modules alone, before and after, with plain yosys
(``synth -flatten`` to its own gate library with its default ABC script, then
``stat`` and ``ltp -noff``), with ``SYNTHESIS`` defined and the RAM macros read
as black boxes. The runs shared the machine with other builds at a load
average of about 18 on 8 cores, so their times are wall-clock times under that
load. Two runs of the same netlist differed by up to a factor of two.

.. list-table:: Single modules, yosys gates
   :header-rows: 1

   * - Module
     - Picks
     - Cells
     - Flops
     - Logic levels
     - Yosys time
   * - ``lc_home_coh_hold``
     - Loops
     - 257,304
     - 20,393
     - 274
     - 23 min
   * - ``lc_home_coh_hold``
     - ``lc_trk_pick``
     - 260,312
     - 20,393
     - 42
     - 27 min
   * - ``lc_home_coh_wb``
     - Loops
     - 38,427
     - 6,817
     - 76
     - 3 min
   * - ``lc_home_coh_wb``
     - ``lc_trk_pick``
     - 38,557
     - 6,817
     - 31
     - 3 min

The cells of ``lc_home_coh_wb`` include its 64 macros. The longest path of
``lc_home_coh_hold`` used to run from ``pending_q`` through the whole
held-response chain to ``push_o``. It now runs from ``in_pipe`` through the
lookup, the dropped-read pick and the read of ``domain_q`` to
``drop_domain_o``. The size of the module hardly changes, because most of its
logic is elsewhere. The four retry heads are read out of ``start_head_q`` (256
entries of 49 bits) through 256-to-1 multiplexers, about 50,000 multiplexer
inputs, and the 128 lookups of ``in_pipe`` add about 33,000. Both are wide but
only eight levels deep. Both have since been removed (see "Hold-back state of
the coherent home" below).

``make synth`` of the design with the new picks (commit ``36b1ed5``) ran at a
load average of 17 to 21 on 8 cores. After 75 minutes yosys was still in the
flattening coarse pass (``synth -flatten -run coarse:fine``) and had not
reached ABC, so whether ABC now gets through ``lc_home_coh_hold`` is still
open. There are no cell counts, areas or slack figures for the coherent
design yet.

To look for other large structures we ran plain yosys on single units, with
``SYNTHESIS`` defined and the RAM models of ``syn/models`` read as in
``syn/elab.ys``. The multiplexer input bits below add up the data inputs of
every ``$mux``, ``$pmux``, ``$bmux``, ``$bwmux`` and ``$demux`` cell, each
times its width.

.. list-table:: Single units, word-level cells
   :header-rows: 1

   * - Unit
     - Yosys passes
     - Cells
     - Multiplexer input bits
   * - ``lc_home_coh`` with ``lc_sf``, old table (``5a1761c``)
     - ``proc``, ``opt -fast``
     - 37,698
     - 5,183,628
   * - ``lc_home_coh`` with ``lc_sf``
     - ``proc``, ``opt -fast``
     - 82,360
     - 654,668
   * - ``lc_sf``
     - ``synth -run coarse``
     - 41,704
     - 313,818
   * - ``lc_trk``
     - ``synth -run coarse``
     - 22,881
     - 86,686
   * - ``lc_cfg``
     - ``proc``, ``opt -fast``
     - 2,264
     - 106,726
   * - ``lc_sem``
     - ``proc``, ``opt -fast``
     - 2,692
     - 56,620
   * - ``lc_trk_dispatch``
     - ``proc``, ``opt -fast``
     - 1,536
     - 25,219
   * - ``lc_label``
     - ``proc``, ``opt -fast``
     - 1,280
     - 23,788
   * - ``lc_port_coh``
     - ``proc``, ``opt -fast``
     - 1,693
     - 16,494

No single multiplexer of these units has more than 12,544 input bits. The
line searches of ``lc_sf_table`` then selected a whole 2,880-bit domain table
each (four such selects in ``lc_sf``, since changed, see `Unit sizes`_), and ``lc_home_coh`` reads a 22-bit
line out of ``fields_o`` through ten 256-to-1 selects. The other units show
no multiplexer of that kind, so they were left as they are. ``lc_home`` as a
whole was not run to the end.

The earlier runs give the history of the repair. With only the parallel CRC
in place the worst slack was -241.9 ps at 182 endpoints of the page tag store.
After the link and label changes it was +129.4 ps, and the same design
without the hold flops and with the merged transmit queues gave +52.4 ps
(260,554 cells, 37,704 flops, 156 macros). Semaphores added a third transmit
producer and live reconfiguration added the staged tables, which together
give the paths below.

Hold-back state of the coherent home
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lc_home_coh_hold`` used to keep the head of every coherent read's first
start (256 entries of 49 bits, 12,544 flops) so that a cancelled peer read
could be offered again, and read the four retry heads out of that array
through 256-to-1 multiplexers. Now it keeps only the head of the last start.
``lc_sf`` cancels a read in stage 1, the cycle after its start, so the head
in that register is always the cancelled read's own, and it goes into the
retry queue with the cancel. A queue entry is the 49-bit head instead of an
8-bit ID, and the retry heads are the queue heads.

The dropped-read pick needed the table flag ``in_pipe`` of each dropped peer
read's transaction, which it looked up for all 128 peer IDs. Each peer ID now
has its own flag ``in_pipe_q``. It is set when the read starts and cleared at
its stage 3 (``act_read_i``) or its cancel, the same events that set and clear
the flag of the read's table entry. The dropped, retry and ``in_pipe`` flags
cover the 128 peer IDs only. The other per-ID arrays (state bits, grant,
response, domain and HTN) are needed for local and peer reads alike and were
kept.

The figures below come from single-module yosys runs, with ``SYNTHESIS``
defined, the RAM macros read as black boxes and the module as top:
``read_slang`` of ``rtl/lc_bridge.f``, ``synth -flatten -run begin:fine``,
``memory_map``, ``techmap`` and ``opt -fast``, then ``stat`` and ``ltp
-noff``. Cells are yosys' own gates and flops before ABC, and levels are the
longest path of ``ltp -noff`` in those gates. The run before the change took
1.5 minutes at a light load and the run after it 18 minutes at a load average
of about 40 on 8 cores.

The same runs of ``lc_home_coh`` and ``lc_home``, with ``lc_sf`` as a black
box because the flow maps it on its own, were stopped after 20 minutes, still
in the coarse passes, on a machine at a load average of 35 to 64 with almost
no free memory. They have no figures. Nothing else in these modules changed,
so their cells and flops fall by the amounts of ``lc_home_coh_hold``.

.. list-table:: Coherent home before and after, yosys gates without ABC
   :header-rows: 1

   * - Module
     - Version
     - Cells
     - Flops
     - Levels
   * - ``lc_home_coh_hold``
     - Before
     - 152,515
     - 20,393
     - 27
   * - ``lc_home_coh_hold``
     - After
     - 60,244
     - 9,210
     - 23

The longest path of ``lc_home_coh_hold`` now runs from
``local_answer_domain_i`` through the ``id_of_htn_q`` read of the answer's
read, the ``cleared`` check and ``done_waits`` to ``parked_q``.

The flop arrays of more than 2,048 bits left in these modules and in the
children of ``lc_home`` are listed below. None is over 4,096 bits, so
``lc_ram_1r1w`` would keep each in flops as well.

.. list-table:: Flop arrays over 2,048 bits
   :header-rows: 1

   * - Module
     - Array
     - Bits
     - Reason
   * - ``lc_home_coh``
     - ``evict_line_q``
     - 2,816 (128 x 22)
     - The line of a peer evict is read in the turn cycle of its offer, at
       the head of the owner's evict queue, which can change in the cycle
       before.
   * - ``lc_home_remote``
     - ``header_q``
     - 3,712 (128 x 29)
     - At a pop, the header of the entry behind the popped one is read into
       the list's head register, and its index comes from ``next_q`` in the
       same cycle.

``id_of_htn_q`` of ``lc_home_coh_hold`` (256 x 8) is exactly 2,048 bits. The
home transaction tables (11,520 bits) are in ``lc_sf_table``, under ``lc_sf``.

``lc_home_coh`` reads a 22-bit line out of ``fields_o`` in ten places, two in
its own query of the holds, four in the dirty-write heads of
``lc_home_coh_wb`` and four in the back-invalidations of ``lc_sf_table``. The
same yosys run of one 256-to-1 select of 22 bits alone gives a tree of 5,610
multiplexers, 8 levels deep, and a 64-to-1 select (the domain is fixed) needs
1,386. We kept them. The two query selects are read at the domain and HTN of
a snoop answer in the cycle it arrives. Carrying the line with the answer
would need it in the answer itself. A peer answer (``lc_answer_body_t``) has
no line field, and one in its reserved bits would change the link protocol
of ``doc/interface.rst`` and let the peer name the line that the home matches
against its held write-backs. A local answer would need ``lc_port`` to keep
the line of every outstanding snoop, which only moves the flops into the
port. The four dirty-write heads pick their entry from the table flags in
the cycle they are offered, and a registered copy of the line would offer a
dirty write a cycle late. None of the six selects in ``lc_home_coh`` lies on
a failing path of its unit run, and all six together come to about 16,800 of
yosys' multiplexers before ABC.

We checked the new ``lc_home_coh_hold`` by simulation only. The miter of
"Results" needs the same flops in both modules, and the new module keeps its
state differently, so it does not apply. Assertions of the module check the
new state in every simulation. ``a_cancel_last_start`` checks that a cancel
follows the start of the same read by one cycle, and ``a_in_pipe`` checks that
``in_pipe_q`` of every peer read equals the flag of its table entry, or is
clear while the read waits for its retry and holds no entry. A new session in
the very cycle of a cancel closes the cancelled read at once, as one that
waits for its retry, and ``a_retry_pending`` checks that no retry flag is left
on a closed or dropped read.

With the change, ``make test-home-coh`` and ``make test-coh-smoke`` passed, and
so did 31 top-level tests from state 1: ``coh_peer_read_cancel_retry``,
``coh_filter_back_to_back``, ``coh_victim_busy``, ``coh_reset_die0``,
``coh_reset_die1``, ``coh_random``, ``coh_random_stall``,
``coh_recovery_ends``, ``coh_peer_reset_snoop_d0``,
``coh_home_reset_after_shared_snoop``, ``coh_peer_reset_answer_written``,
``coh_snoop_answer_replay_full``, ``coh_answer_buffers_full``,
``coh_orphan_meets_clean_answer``, ``coh_recall_in_recovery``,
``coh_recovery_done_crosses_snoop``, ``coh_shared_snoop_meets_evict``,
``coh_stale_shared_entry_miss``, ``coh_wb_tracker_reuse``, the ten
``coh_basic_*`` tests, ``noncoh_random`` and ``write_order``. The other ``coh_*`` entries of
``dv/tb/tests.txt`` have not been run with it.

Unit sizes
~~~~~~~~~~

To find what keeps the coherent design from finishing, we sized every unit
of ``lc_bridge`` on its own with generic yosys. Each run elaborates the whole
design with ``SYNTHESIS`` defined, the RAM macros as black boxes and the
hierarchy kept, so the unit has exactly the parameters that ``lc_bridge``
gives it, and then runs the coarse synthesis on that unit alone. For
``lc_sf`` the commands are:

.. code-block:: text

   read_verilog -sv -lib syn/models/*.sv
   read_slang -DSYNTHESIS -f rtl/lc_bridge.f --top lc_bridge --keep-hierarchy
   hierarchy -top \lc_sf$lc_bridge.u_home.u_coh.u_sf
   synth -run begin:fine
   stat
   flatten
   ltp -noff

These are generic yosys counts, not gates. A cell is a word-level cell after
the coarse pass (``$mux``, ``$eq``, ``$adff`` and so on), which can stand for
anything from one gate to a wide multiplexer, so the counts cannot be compared
with the ORFS figures above. The flops add the bits of every flop cell and of
every memory that is built from flops, those inside the RAM wrappers
included. A flop array is one register, or one memory outside a RAM wrapper,
of more than 2,048 bits. Every run had 20 minutes, with up to three runs side
by side on a machine loaded with other builds (load average 35 to 45 on 8
cores). The runs are of commit ``393f793``, before the changes described
below.

.. list-table:: Units of ``lc_bridge``, generic yosys cells after ``synth -run begin:fine``
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Flop arrays over 2,048 bits
   * - ``lc_port``
     - 6,602
     - 20,958
     - None
   * - ``lc_trk``
     - 34,227
     - 26,721
     - ``u_dispatch`` line numbers, 2,816
   * - ``lc_home``
     - Not finished in 20 minutes
     -
     -
   * - ``lc_home_coh`` with ``lc_sf``
     - Not finished in 20 minutes
     -
     -
   * - ``lc_sf``
     - 93,294
     - 21,839
     - Home transaction tables, 11,520. Held write-backs and evicts, 7,800
   * - ``lc_sem``
     - 2,452
     - 4,025
     - None
   * - ``lc_label``
     - 975
     - 770
     - None
   * - ``lc_cfg``
     - 4,335
     - 5,016
     - None
   * - ``lc_rply``
     - 297
     - 117
     - None
   * - ``lc_sched``
     - 1,121
     - 708
     - None
   * - ``lc_link``
     - Not finished in 20 minutes
     -
     -
   * - ``lc_lctl``
     - Not run
     -
     -
   * - ``lc_home_recall``
     - Not run
     -
     -

``lc_link`` ran out of time under this load, in which even ``lc_sched`` took
17 minutes. ``lc_lctl`` and ``lc_home_recall``
were stopped before their turn came.

Two units stood out. ``lc_sf`` has three times the cells of ``lc_trk``, and
``lc_sf_hold`` alone holds four multiplexers of 15,600 input bits, one for
each write of a hold or release port into the array of 312 slots. The line
searches of ``lc_sf_table`` each selected a whole 2,880-bit domain table
before comparing. In ``lc_trk`` the longest path was 258 cells deep, a chain
through all 128 trackers that set the busy bit of ``tracker_domain[t]`` for
each tracker in turn. Both ``lc_home`` and ``lc_home_coh`` were still in the
coarse pass when their 20 minutes ran out.

We changed these, each without changing any cycle:

* The line searches of ``lc_sf_table`` compare every entry of every domain and
  let the domain only qualify the hits.
* Every slot of ``lc_sf_hold`` decodes the hold and release ports that address
  it, the way the table entries already did.
* ``lc_trk`` reduces the busy trackers of each domain with an OR tree.

With these, every array of more than 4,096 bits outside a RAM wrapper was in
the snoop filter. Both stay in flops, because all entries are compared in the
same cycle by the stage 0, stage 1 and query searches, and a RAM would turn
each search into a walk over many cycles. We store them as the arrays below,
one per domain or holder, which changes no logic.

.. list-table:: Flop arrays over 2,048 bits outside a RAM wrapper
   :header-rows: 1

   * - Array
     - Bits
     - Reason it is in flops
   * - ``lc_sf_table``, one per domain (``g_domain[d].domain_table_q``)
     - 4 x 2,880
     - Every entry is compared on each line search and decodes its own events
   * - ``lc_sf_hold``, peer tracker holds (``g_group[0].group_q``)
     - 3,200
     - Every slot is compared on each line search
   * - ``lc_trk_dispatch``, line numbers of the trackers (``line_q``)
     - 2,816
     - Read at five tracker numbers in one cycle (local and peer dispatch, read and B selection, coherent response), more ports than a RAM has

The local write line holds (400 bits) and the orphan holds of each domain
(1,050 bits) are also separate arrays of ``lc_sf_hold``.

We tried to check the new ``lc_sf_hold`` against commit ``393f793`` with the
miter method above, with its storage written as one array so that the flops of
old and new have the same names. ``expose -evert-dff`` left some flops of the
new module uncut, so we paired the flops and outputs of the two modules with
``equiv_make`` instead and proved the 26,446 pairs one by one with
``equiv_simple``. Every pair was proven, so from reset the new module behaves
exactly as the old one for every input. The check took 26 minutes, and the
same check of ``lc_sf_table`` was not run for lack of time. The new line
searches, the split of the storage into per-domain and per-holder arrays, the
stage and stall modules of ``lc_port``, the split of ``lc_trk`` and its busy
reduction were therefore only simulated, with the snoop filter testbench and
top-level tests. Every test of ``dv/sf/tests.txt`` passed. The top-level tests
``coh_filter_back_to_back``, ``coh_filter_evict_vs_upgrade``,
``handover_ways``, ``handover_ways_isolation``, every ``coh_random`` test of
the list (10 of them), ``noncoh_random``, ``noncoh_random_state2`` and
``coh_basic_read_shared_stall`` all passed. The rest of the top-level list,
the directed checks and the mutant rows were not run on these changes.

Failing paths
-------------

On commit 6dade43 the worst joined path (-2,820.5 ps, 63 levels, 4.69 ns)
ran from the delivery index of ``lc_link`` (``deliver_index_q``) through the
choice of the delivered packet, the peer answer decode of ``lc_home_coh``,
the line of the answer's filter entry, the hold query of ``lc_sf``, the merge
decision of ``lc_home_coh_wb`` and the hold-back of ``lc_home_coh_hold`` into
the read queues of ``lc_home_rsp``. Two gates took 1.47 ns of it. The first
was the last gate of the packet choice in ``lc_link``, an ``AOI21x1`` at
669 ps, whose output (bit 0 of the packet's tracker number) drives 49 pins in
the home, ``lc_trk`` and ``lc_sem``, 16 of them RAM write addresses. The
second was the last gate of the hold query's pick in ``lc_sf_hold``, an
``OAI22x1`` at 797 ps, whose output (bit 0 of the hold slot) drives 30 pins
in ``lc_home_coh_wb``, 24 of them RAM read addresses. Each unit is
synthesized alone, so yosys sizes neither gate for a load in another unit.

``lc_link`` now registers ``rx_valid_o``, ``rx_pkt_o.pkt`` and
``rx_pkt_o.domain``, picked a cycle early from the next delivery state
(``lc_link`` unit page, "Timing"). The packet and domain registers are reset
synchronously, so they map to ``DFFHQx4``, and the tracker bit reaches its
53 pins 271 ps after the clock instead of 747 ps through a ``DFFASRHQNx1``
and its inverter. ``a_deliver_pkt`` checks in every cycle that the
registered packet is the one the delivery state names, so the link's ports
behave cycle for cycle as before. ``lc_home_coh`` now also registers the
answer taken before it reads the entry's answer buffer flag (``lc_home``
unit page), which takes the taken queues of ``lc_home_coh_tx`` and that
flag off the decoded answer. The hold query is unchanged, and its pick gate
is still the largest single delay on these paths.

.. list-table:: Worst joined setup groups at WC before and after (``make synth``)
   :header-rows: 1

   * - From and to
     - Commit 6dade43 (ps)
     - This tree (ps)
   * - Delivered packet of ``lc_link`` to the read queue entries of ``lc_home_rsp``
     - -2,820.5
     - -1,924.5
   * - The same to the read queue counts
     - -2,733.0
     - -1,840.1
   * - The same to the filter table entries
     - -2,668.6
     - -1,761.4
   * - The same to ``parked_q`` of ``lc_home_coh_hold``
     - -2,594.3
     - -1,701.4
   * - The same to the answers taken
     - -2,545.3 (``taken_q`` of ``lc_home_coh_tx``)
     - -1,316.3 (``taken_answer_q`` of ``lc_home_coh``)
   * - The same to ``peer_merge_q`` of ``lc_home_coh_answer``
     - -2,441.9
     - -1,548.1
   * - Turn cycle of ``lc_lctl`` to ``fetch_peer_q`` of ``lc_home_coh_answer``
     - -2,223.1
     - -2,261.2
   * - Stage 3 register of ``lc_sf`` to the filter table entries
     - -2,090.1
     - -2,090.1

With these changes ``make lint``, ``make elab``, ``make test-link``, ``make
test-sf`` and ``make test-home-coh`` passed, and so did the top-level tests
``basic_rw``, ``noncoh_random``, ``perf_latency`` (214 to 233 cycles, spread
19), ``perf_throughput``, ``coh_random``, ``coh_isolation_d0``,
``coh_perf_throughput`` (629, 234 and 79 back-invalidations),
``coh_resend_dirty_answer`` and ``coh_snoop_meets_peer_wb``.

The worst path left runs from the turn cycle into the answer source flags
(see "Bottom-up run"). ``lc_home_coh_answer`` could read the flag a cycle
later from a registered fetch address, with a bypass for a flag written in
the fetch cycle, since the line it selects is only used then. On the answer
path the next step would be to give ``lc_home_coh_wb`` the hold query's hits
of the tracker slots as a mask instead of the encoded slot, so that the
merge decision no longer waits for the heavily loaded slot bits.

``lc_home`` missed by 270.3 ps on 537 endpoints, all head registers of
``lc_home_remote``. The start decision of the turn, which depends on the
frame time (``time_i``), chose the list to pop, and that list's head then
selected the ``next_q`` entry and the header loaded into the head register,
35 levels in all. A read pops only in the read cycle of a turn and a write
only in the write cycle, so ``lc_home`` now decodes the read cycle a cycle
ahead from the frame time of the next cycle (``read_cycle_q``), and that flop
picks the list. The start decision only enables the head update.
``a_read_cycle_ahead`` checks the flop against the frame time in every
cycle, and ``a_pop_cycle`` of ``lc_home_remote`` checks that every pop falls
in its own cycle. ``make synth-unit-lc_home`` then gave +64.4 ps at WC with
no failing endpoint. The worst paths now run from ``time_i`` through
``lc_home_pick`` to ``label_ahead_o`` in 17 levels, from an input to an
output port.

In ``lc_home_coh`` the answer-written flag of a finished dirty write was read
from ``fields_o`` at the HTN that ``lc_home_coh_wb`` looks up for each kind of
write, so the HTN lookup of the peer write-backs (256-to-1) lay in front of
the 256-to-1 select of ``answer_buffer`` and the push of the written queues,
35 to 37 levels from ``write_done_i``. A dirty write carries its HTN as its
tracker number, so the flag is now read, and the written queue fed, with the
tracker number itself. ``a_written_htn`` checks that both HTNs agree for
every answer written.

The source flags of the answer store (``dirty_from_peer_q``, 256 flags) were
written at an address that the dirty answer decode chose. For the peer side,
the received opcode picked the answer's address or the merge queue head, and
the picked address was then decoded. Now every place decodes the answer's
domain and HTN, taken straight from ``rx_pkt_i`` and ``home_snp_rsp_i``, and
the merge head's beside it, and the dirty decode only picks one of the two
hits. The write ports of the peer answer RAMs take the received address in
the same way. ``a_rx_answer_addr`` checks that a dirty peer answer's address
is that of the received packet. Both changes keep the ports cycle for cycle.

With these changes ``make test-home-coh``, ``make test-recall``, ``make
lint`` and ``make elab`` passed, and so did the top-level tests
``basic_rw``, ``noncoh_random``, ``perf_latency`` (214 to 233 cycles,
spread 19), ``perf_throughput``, ``coh_random``, ``coh_isolation_d0`` and
``coh_perf_throughput``. ``coh_perf_latency``, ``isolation_d0``,
``apb_timing_recall``, ``coh_peer_reset_snoop_d0`` and the rest of the list
have not been run to the end on this RTL.

We traced the other input groups into the parent. ``write_head_i`` is
``write_prep_head_q`` of ``lc_home``, and ``write_drop_o`` reaches
``check_drop_q`` there through one AND, so that path has about 18 levels
between two flops. ``rx_pkt_i`` leaves ``lc_link`` a few levels after its
deliver registers (the choice of header, first short packet or rider), and
``home_snp_rsp_i`` leaves ``lc_port_snp`` after the read of its snoop entry.
None looked clearly over a cycle, so the received packet is not registered
at the home's entry, which would move every receive of the home by a cycle.
The joined design must still time these paths.

``make synth-unit-lc_home_coh`` on this RTL gave -324.0 ps at WC on 481
endpoints and +35.4 ps of hold at BC. Every failing path now starts at an
input port. The groups to the source flags and to the written queues are
gone.

.. list-table:: Failing setup groups of ``lc_home_coh`` at WC, ``make synth-unit-lc_home_coh``
   :header-rows: 1

   * - Worst slack (ps)
     - Endpoints
     - Levels
     - From and to
   * - -324.0
     - 1
     - 16
     - ``write_head_i`` to ``write_drop_o``
   * - -103.8
     - 224
     - 3
     - ``home_snp_rsp_i`` to the write addresses of the local answer RAMs
   * - -92.4
     - 224
     - 8
     - ``rx_pkt_i`` to the write addresses of the peer answer RAMs
   * - -39.2
     - 32
     - 7
     - ``rx_pkt_i`` to the write addresses of the orphan RAMs of ``u_wb/u_orphan``

The first group runs from an input to an output port and gets 40% of the
cycle alone. The others end at macro address pins, which the answer's
address reaches after the choice between the answer and the merge queue
head and a buffer tree to 16 macros per RAM. If the joined design still
misses there, the answer store's write can be registered, with the read
path forwarding the line written in the cycle before.

In the last run that finished, all 13 failing endpoints were the write enables
of the macros of one transmit queue RAM in ``lc_sched``, reached from
``u_lctl.turn_cycle_q`` in 21 logic levels. The enable was the OR of the four
domains' push decisions, which include the lane merge of the third producer,
and it drove 13 macros from one net. Resizing alone (``repair_design``) closed
it with +131.4 ps.

``lc_sched_queue`` now writes each bank in every rotation cycle of its domain in
which the bank's next entry is free, with or without a push, so the enable
depends only on the turn cycle and the queue pointers. The producers' valid
signals only select the write data, whose pins have a fanout of one. An entry
written without a push lies outside the queue and is written again before it
is read, so the queue behaves exactly as before. No run that finished has
timed this change yet.

The closest passing paths of the run before (+52.4 ps) ran from the same
flop into the read address of the home read buffer (``u_home.u_rdbuf``) in
22 levels.

Tracker dispatch
~~~~~~~~~~~~~~~~

In the split run above, ``lc_trk`` timed alone missed by 351.3 ps
(``make synth-unit-lc_trk``). The 48 worst endpoints were the read
addresses of the dirty line RAM ``u_keep/u_lines``, reached from ``time_i``
in 27 levels, and the next group ended at ``u_dispatch/outbound_raddr_q``,
reached from the release counts of the snoop answer pools in 31 levels
(-189.9 ps). Both ran through the dispatch decision, which first selected a
domain's list heads, answer pool and flags by the turn cycle and only then
worked out what to send. The changes are:

* ``lc_trk_dispatch`` works out the decision of every domain in parallel
  from its own flops, and the turn cycle selects one result through a
  one-hot AND-OR at the end. The lookups by list head are therefore made
  once per domain instead of once.
* ``lc_trk_answer`` keeps each entry's ready flag in a flop, computed from
  the pool and release count of the next cycle, so the pick of the lowest
  ready answer starts at a register. An assertion checks the flag against
  the pool in every cycle.
* ``lc_trk_keep`` places slot s of domain d at address ``{s, d}`` of the
  line RAM, so the read address needs no multiply and add.

The unit's ports behave cycle for cycle as before. With these changes
``make synth-unit-lc_trk`` gives -186.7 ps at WC (310 endpoints) and +28.4 ps
at BC, with 225,143 cells, 26,046 flops and 33 macros (28,007.9 um2 of
standard cells). Both groups above are gone. Every failing path left starts
at an input port, which the joined design times with its real budget, and
that join has not run:

.. list-table:: Failing setup groups of ``lc_trk`` alone at WC after the change
   :header-rows: 1

   * - Worst slack (ps)
     - Endpoints
     - Levels
     - From and to
   * - -186.7
     - 8
     - 26
     - ``tables_i`` to the read addresses of ``u_respond/u_inbound_buffer``
   * - -97.6
     - 294
     - 17
     - ``coh_req_valid_i`` to the answer pool entries of ``u_dispatch/u_answer``
   * - -22.1
     - 8
     - 24
     - ``tables_i`` to the read enables of ``u_respond/u_inbound_buffer``

The first and third groups run through the coherent response pick of
``lc_trk_coh_rsp``. Each tracker's request compared its group's owner from
``tables_i`` with the selected domain, and a pick over all 128 trackers and
a 128-to-1 select of the tracker's data flag followed. The pick is now made
in two steps. Every group of eight picks its lowest ready tracker and that
tracker's data flag from flops alone, and the owner compare only qualifies
the 16 group results, so a pick over 16 groups and a 16-to-1 select are left
behind the input. ``a_group_pick`` checks the result against a pick over
every tracker in every cycle, and ``a_group_owner`` checks that the trackers
of a group share its owner.

The second group ended at the registered ready flags of the answer pools. A
new answer's flag was worked out from the entry's release count after the
push decode had chosen between the new answer and the stored one, so the
subtraction of the sent count sat behind ``coh_req_valid_i``. Each domain of
``lc_trk_answer`` now works out the new answer's flag once, beside those of
the stored entries, and the push decode only selects it. Both changes give
the same value in every cycle, so the unit's ports behave as before.

With both changes ``make lint``, ``make elab``, ``make test-coh-smoke``, the
four ``lc_trk`` tasks of ``formal/lc_ni.sby`` (``safe_trk``, ``ni_trk``,
``safe_trk_wr`` and ``cal_trk``) and the Verilator run of the same
properties (``tb_ni``, three seeds) passed, and so did ``.ci/run`` on
commit ``db6fdac`` with every test of its lists. The unit has not been timed
at full size with them.

The earlier runs failed in ``lc_link`` and at the page tag store. These are
the changes that closed them.

* ``lc_crc_beat`` builds the CRC-32 of a beat as one XOR tree per output bit
  over constant masks, instead of a 128-step shift chain (36 XOR levels).
* ``lc_link`` splits each CRC into the beat's own tree and the seed or running
  state part, which is ready in a flop. On the receive side the beat terms are
  registered straight from ``phy_rx_data_i``, the seed choice is a mux in
  front of one XOR, and ``crc_ok`` is a compare of flops, so the slot decision
  keeps its cycle (5s + 5). On the transmit side only the beat's tree and one
  XOR lie between ``build_beat_i`` and the PHY flop.
* ``lc_label`` drives the tag store from registers loaded a cycle ahead, from
  the check ``lc_home`` announces and from its own configuration state. The
  store is split into four banks of eight macros, each with its own copy of
  the registers. ``LabelLatency`` stays 3.
* ``lc_cfg`` registers its configuration check request, so no APB input
  reaches ``lc_label`` combinationally.

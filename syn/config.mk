# lc_bridge design configuration for the OpenROAD flow

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(SYN_DIR)..)

# Unit to run, lc_bridge for the whole design
UNIT ?= lc_bridge

# Flow variants
# split: one unit of the bottom-up synthesis, its child units left as black boxes
# unit: one split unit timed alone
# base: lc_bridge joined from the split netlists, for timing of the whole design
# partial: the same with some units left empty
# pnr: one unit laid out on its own, child units included
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export PLATFORM = asap7

# Child units of each split run
SPLIT_UNITS = lc_home_coh_hold lc_sf lc_bridge lc_home_coh lc_home lc_trk lc_port
SPLIT_CHILDREN_lc_bridge = lc_home lc_trk lc_port
SPLIT_CHILDREN_lc_home = lc_home_coh
SPLIT_CHILDREN_lc_home_coh = lc_home_coh_hold lc_sf

# Instance path of each unit in lc_bridge
UNIT_PATH_lc_home = u_home
UNIT_PATH_lc_home_coh = u_home/u_coh
UNIT_PATH_lc_home_coh_hold = u_home/u_coh/u_hold
UNIT_PATH_lc_sf = u_home/u_coh/u_sf
UNIT_PATH_lc_trk = u_trk
UNIT_PATH_lc_port = u_port
UNIT_PATHS = $(foreach unit,$(filter-out lc_bridge,$(SPLIT_UNITS)),$(unit) $(UNIT_PATH_$(unit)))

# Parameters that lc_bridge sets apart from a unit's defaults. The type
# parameters all default to the lc_pkg types, which lc_bridge passes on.
TOP_PARAMS_lc_sf = EventPorts 9
TOP_PARAMS_lc_sched = NumProducers 3
TOP_PARAMS_lc_cfg = NumFaultSources 10
export VERILOG_TOP_PARAMS = $(TOP_PARAMS_$(UNIT))

export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell grep -v '^[-+]' $(REPO_DIR)/rtl/lc_bridge.f))
# A reduced top reads only its own file, so editing one top does not rerun
# the synthesis of every other layout
ifeq ($(FLOW_VARIANT),pnr)
export VERILOG_FILES += $(wildcard $(SYN_DIR)reduced/$(UNIT).sv)
endif

# lc_trk_reduced takes a PeerSnoopLimit of 4, because its snoop answer pools
# and dirty line slots are sized by it and not by the trackers.
REDUCED_PKG_lc_trk_reduced = PeerSnoopLimit=4

# lc_port_reduced takes a PeerSnoopLimit of 4 as well, for its snoop queues.
REDUCED_PKG_lc_port_reduced = PeerSnoopLimit=4

# Reduced-size layouts
# A top in syn/reduced/ lays out a unit with a smaller configuration struct.
# Where a size comes from a constant of lc_pkg instead, REDUCED_PKG_<top>
# lists the constants and their values (name=value), and the run compiles a
# copy of rtl/lc_pkg.sv with those values, which syn/synth.mk writes into the
# build folder. Every module body is still the product's own file.
# Constants of lc_sf_pkg and lc_home_pkg are set the same way, since the
# table and hold sizes of the home live there.
REDUCED_PACKAGES = lc_pkg lc_sf_pkg lc_home_pkg
# The list is expanded when used, because the REDUCED_PKG_<top> settings
# come further down in this file.
ifeq ($(FLOW_VARIANT),pnr)
PRODUCT_FILES := $(VERILOG_FILES)
REDUCED_FILES = $(patsubst %,$(REPO_DIR)/rtl/%.sv,$(REDUCED_PACKAGES))
export VERILOG_FILES = $(foreach file,$(PRODUCT_FILES),$(if $(and $(REDUCED_PKG_$(UNIT)),$(filter $(REDUCED_FILES),$(file))),$(WORK_HOME)/reduced/$(UNIT)/$(notdir $(file)),$(file)))
endif
export SDC_FILE = $(SYN_DIR)constraint.sdc
export LAYOUT_TIMING = $(if $(filter pnr,$(FLOW_VARIANT)),1,0)

ifeq ($(FLOW_VARIANT),split)
export UNIT_BLACKBOXES = $(SPLIT_CHILDREN_$(UNIT))
ifneq ($(UNIT_BLACKBOXES),)
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)unit_blackboxes.tcl
endif
endif

# unit: one split netlist timed alone, its child units as empty modules
ifeq ($(FLOW_VARIANT),unit)
SPLIT_RESULTS = $(WORK_HOME)/results/$(PLATFORM)/$(UNIT)/split
# The flow copies a one-file list by name, so the list must carry no blank
export SYNTH_NETLIST_FILES = $(strip $(SPLIT_RESULTS)/1_2_yosys.v \
	$(if $(SPLIT_CHILDREN_$(UNIT)),$(SPLIT_RESULTS)/1_1_unit_ports.v))
endif

# partial: like base, with the units in STUB_UNITS left empty. The port
# lists of every parent come last, and only their modules that no unit
# netlist defines are used.
ifeq ($(FLOW_VARIANT)-$(UNIT),partial-lc_bridge)
SPLIT_RESULTS = $(WORK_HOME)/results/$(PLATFORM)
export SYNTH_NETLIST_FILES = \
	$(foreach unit,$(filter-out $(STUB_UNITS),$(SPLIT_UNITS)),$(SPLIT_RESULTS)/$(unit)/split/1_2_yosys.v) \
	$(foreach unit,$(SPLIT_UNITS),$(if $(SPLIT_CHILDREN_$(unit)),$(SPLIT_RESULTS)/$(unit)/split/1_1_unit_ports.v))
export UNIT_PATHS
endif

ifeq ($(or $(FLOW_VARIANT),base)-$(UNIT),base-lc_bridge)
SPLIT_RESULTS = $(WORK_HOME)/results/$(PLATFORM)
export SYNTH_NETLIST_FILES = $(foreach unit,$(SPLIT_UNITS),$(SPLIT_RESULTS)/$(unit)/split/1_2_yosys.v)
export UNIT_PATHS
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# ABC stalls on large flattened units, so every module of more than
# SYNTH_MINIMUM_KEEP_SIZE NAND2 equivalents is kept and mapped on its own
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 2000

# Timing corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros the wrappers can pick
RAM_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
	fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram_256x64 \
	fakeram_256x128 fakeram7_256x256 fakeram_512x8 fakeram7_2048x39 \
	fakeram_32x46 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Yosys maps the adders itself
export ADDER_MAP_FILE =

# Layout
# The replay buffer macro of lc_rply is 84 um tall, taller than the square
# core of 40% utilization, so that unit gets a tall and sparser core.
PNR_UTILIZATION_lc_rply = 30
PNR_ASPECT_RATIO_lc_rply = 2
export CORE_UTILIZATION ?= $(or $(PNR_UTILIZATION_$(UNIT)),40)
export CORE_ASPECT_RATIO = $(or $(PNR_ASPECT_RATIO_$(UNIT)),1)
export PLACE_DENSITY_LB_ADDON = 0.10
export TNS_END_PERCENT = 100

# Hold is repaired with 20 ps to spare, because routing moves the input paths
# into the RAM macros by a few ps after CTS. Repaired to zero, lc_rply kept
# four write data pins of its replay macro 1 to 5 ps short at BC.
export HOLD_SLACK_MARGIN = 20

# Pins keep the flow's default spacing of two tracks. Pins on neighbouring M5
# tracks are 24 nm apart, less than the 40 nm corner and end-of-line spacing
# of that layer, and gave lc_rply two spacing faults at the core edge.
#
# A unit alone can have more port bits than the edge of its core holds at that
# spacing, so such a unit gets a sparser core for the edge, not for its cells.
# lc_lctl has 3,300 port bits and 1,368 um2 of cells, and its core at 40%
# holds only 2,456 pins. At 18% the edge holds about 3,650.
PNR_UTILIZATION_lc_lctl = 18
# lc_home_recall has 1,623 port bits and 510 um2 of cells. Its core at 40%
# holds 1,516 pins, at 25% about 1,890.
PNR_UTILIZATION_lc_home_recall = 25
# lc_link has 2,623 port bits and 1,509 um2 of cells. At 40% its core holds
# 2,588 pins, at 30% about 3,000.
PNR_UTILIZATION_lc_link = 30

# lc_cfg is laid out as lc_cfg_reduced, with 4 region and 4 partition entries.
# It keeps the 4,158 port bits of the full size and has 4,753 um2 of cells
# after synthesis. Its core at 40% holds about 4,470 pins, and at 35% the pin
# placer found 4,872 slots.
PNR_UTILIZATION_lc_cfg_reduced = 35

# Macro columns
# A unit whose macros RTLMP packs edge to edge gets them in columns of
# back-to-back pairs instead (syn/macro_columns.tcl), so that every macro pin
# faces a channel of rows. In lc_label the packed macros left the resizer's
# buffers at the pins of a bottom-edge macro with no legal site.
MACRO_COLUMNS_lc_label = 1
ifeq ($(FLOW_VARIANT)-$(MACRO_COLUMNS_$(UNIT)),pnr-1)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)macro_columns.tcl
endif

# lc_sched, lc_sem and lc_link
# Every pin of a fakeregfile_32x46 sits on its left edge, 153 pins on 15 um of
# M4. At the 2 um halo the macro placer left gaps of 4 um with no rows
# between the 26 queue macros of lc_sched, two of them between facing pin
# edges, and every pin had to turn onto M5 inside its gap. We give these
# macros 6 um in x, which leaves gaps of 12 um with 8 um of rows, and a core
# of 30% so that the macros and their halos still fit.
PNR_UTILIZATION_lc_sched = 30
ifeq ($(UNIT),lc_sched)
export MACRO_PLACE_HALO = 6 2
endif

# lc_trk_reduced has 6,832 port bits and 8,082 um2 of cells and macros. At
# 22% its core is about 192 um on a side, whose edge holds about 7,850 pins.
# Its 37 macros are fakeregfile_32x46 with every pin on the left edge, so
# they get 6 um in x, as in lc_sched.
#
# The clock tree of lc_trk_reduced gets a buffer every 10 um. At the default
# spacing its macro clocks arrived up to 210 ps apart at BC, and the hold
# repair of the inputs wired straight to the macro data pins stopped at its
# buffer limit (RSZ-0060) with -58 ps left. At 10 um, before any repair, the
# worst hold slack after CTS was -43.5 ps at BC instead of -162.6 ps.
PNR_UTILIZATION_lc_trk_reduced = 22
ifeq ($(UNIT),lc_trk_reduced)
export MACRO_PLACE_HALO = 6 2
export CTS_BUF_DISTANCE = 10
endif

# Reduced snoop filter
# The home transaction tables and the hold slots are sized by lc_sf_pkg, so
# the reduced top takes 4 entries per domain and 40 hold slots from there,
# 8 of them for tracker numbers and 4 orphan places per domain. Its filter
# keeps 1,024 sets in 8 ways, which the top sets in its struct.
REDUCED_PKG_lc_sf_reduced = SfEntries=4 SfOrphanHolds=4 SfHoldSlots=40

# Reduced hold-back table of the coherent home
# Its per-ID state is sized by TrackerWidth of lc_pkg (2^(TrackerWidth+1)
# transaction IDs), and the packet width follows the tracker field.
REDUCED_PKG_lc_home_coh_hold_reduced = TrackerWidth=5 PktWidth=82 SfEntries=16

# Reduced home, with lc_home_coh, lc_home_coh_hold and lc_sf inside
# Sixteen tracker numbers (TrackerWidth 4) size the per-ID state, four peer
# snoops per domain the orphan buffers, and the hold slots of lc_sf must
# start the local write-back holds where lc_home_pkg puts them.
REDUCED_PKG_lc_home_reduced = TrackerWidth=4 PktWidth=81 PeerSnoopLimit=4 SfEntries=4 SfHoldSlots=88 LocalHoldBase=16

# Synthesis and RAM mapping targets, included by the top Makefile

empty :=
space := $(empty) $(empty)
comma := ,

SYN_BUILD = $(abspath $(BUILD)/syn)
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_BUILD)
SYN_RESULTS = $(SYN_BUILD)/results/asap7

# Units of the split synthesis, longest first, and each unit's children
SYN_UNITS := $(shell sed -n 's/^SPLIT_UNITS = //p' syn/config.mk)
SYN_CHILDREN = $(shell sed -n 's/^SPLIT_CHILDREN_$(1) = //p' syn/config.mk)
SYN_JOBS ?= 3

.PHONY: synth synth-units synth-partial ram-equiv

# yosys-abc hangs when TMPDIR is a long path, so every flow step gets /tmp
synth-unit-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to the OpenROAD flow"; exit 1; }
	TMPDIR=/tmp $(SYN_FLOW) UNIT=$* FLOW_VARIANT=split $(SYN_RESULTS)/$*/split/1_2_yosys.v
	TMPDIR=/tmp $(SYN_FLOW) UNIT=$* FLOW_VARIANT=unit synth
	TMPDIR=/tmp $(SYN_FLOW) UNIT=$* FLOW_VARIANT=unit run \
		RUN_SCRIPT=$(abspath syn/report_timing.tcl) RUN_LOG_NAME_STEM=1_4_timing

synth-units:
	$(MAKE) --no-print-directory -j$(SYN_JOBS) $(addprefix synth-unit-,$(SYN_UNITS))

synth: synth-units
	python3 syn/check_join.py $(SYN_RESULTS) lc_bridge \
		$(foreach unit,$(SYN_UNITS),$(unit):$(subst $(space),$(comma),$(call SYN_CHILDREN,$(unit))))
	TMPDIR=/tmp $(SYN_FLOW) UNIT=lc_bridge FLOW_VARIANT=base synth
	TMPDIR=/tmp $(SYN_FLOW) UNIT=lc_bridge FLOW_VARIANT=base run \
		RUN_SCRIPT=$(abspath syn/report_timing.tcl) RUN_LOG_NAME_STEM=1_4_timing
	python3 syn/unit_table.py $(SYN_BUILD)/reports/asap7 $(SYN_UNITS) | tee $(SYN_BUILD)/reports/unit_table.txt

# Timing of the joined design with the units in STUB_UNITS left empty, for
# when a unit has not finished. Paths into and out of those units are lost.
synth-partial:
	@test -n "$(STUB_UNITS)" || { echo "STUB_UNITS must name the units to leave empty"; exit 1; }
	python3 syn/check_join.py $(foreach unit,$(STUB_UNITS),--stub $(unit)) $(SYN_RESULTS) lc_bridge \
		$(foreach unit,$(SYN_UNITS),$(unit):$(subst $(space),$(comma),$(call SYN_CHILDREN,$(unit))))
	TMPDIR=/tmp $(SYN_FLOW) UNIT=lc_bridge FLOW_VARIANT=partial STUB_UNITS="$(STUB_UNITS)" synth
	TMPDIR=/tmp $(SYN_FLOW) UNIT=lc_bridge FLOW_VARIANT=partial STUB_UNITS="$(STUB_UNITS)" run \
		RUN_SCRIPT=$(abspath syn/report_timing.tcl) RUN_LOG_NAME_STEM=1_4_timing

# Mapped RAM wrappers against the behavioral ones
SYN_EQUIV = $(SYN_BUILD)/equiv
SYN_EQUIV_SOURCES = rtl/ram/lc_ram_pkg.sv rtl/ram/lc_ram_1rw.sv rtl/ram/lc_ram_1r1w.sv \
	$(wildcard syn/models/*.sv) $(wildcard syn/tb/*.sv)

$(SYN_EQUIV)/%_mapped.sv: rtl/ram/%.sv
	mkdir -p $(SYN_EQUIV)
	$(VERILATOR) -E -P -DSYNTHESIS $< | sed 's/^module $*\b/module $*_mapped/' > $@

$(SYN_EQUIV)/obj/Vtb_ram_equiv: $(SYN_EQUIV_SOURCES) \
		$(SYN_EQUIV)/lc_ram_1rw_mapped.sv $(SYN_EQUIV)/lc_ram_1r1w_mapped.sv
	mkdir -p $(SYN_EQUIV)/obj
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) $^ --top-module tb_ram_equiv -Mdir $(SYN_EQUIV)/obj

ram-equiv: $(SYN_EQUIV)/obj/Vtb_ram_equiv
	$< +verilator+rand+reset+2

# Unit layouts, outside CI
PNR_UNITS ?= lc_lctl lc_link lc_home_recall lc_rply lc_sem lc_cfg_reduced lc_sched lc_label lc_trk_reduced \
	lc_sf_reduced lc_home_coh_hold_reduced
PNR_JOBS ?= 1

.PHONY: pnr

# The copies of the packages for a reduced top with REDUCED_PKG_<top> set.
# Each constant must be found exactly once in the packages of
# REDUCED_PACKAGES, or no copy is written. Every package of the list is
# copied, changed or not, and lc_pkg.sv stands for the set.
REDUCED_PKG = $(shell sed -n 's/^REDUCED_PKG_$(1) = //p' syn/config.mk)
REDUCED_PACKAGES := $(shell sed -n 's/^REDUCED_PACKAGES = //p' syn/config.mk)

$(SYN_BUILD)/reduced/%/lc_pkg.sv: $(addprefix rtl/,$(addsuffix .sv,$(REDUCED_PACKAGES))) syn/config.mk
	mkdir -p $(@D)
	for package in $(REDUCED_PACKAGES); do cp rtl/$$package.sv $(@D)/$$package.sv.tmp; done
	for pair in $(call REDUCED_PKG,$*); do \
		name=$${pair%%=*}; value=$${pair#*=}; \
		test "$$(cat $(@D)/*.sv.tmp | grep -c "^  localparam int unsigned $$name = ")" -eq 1 || \
			{ echo "the reduced packages have no single constant $$name"; exit 1; }; \
		sed -i "s/^\(  localparam int unsigned $$name = \).*;/\1$$value;/" $(@D)/*.sv.tmp; \
	done
	for package in $(filter-out lc_pkg,$(REDUCED_PACKAGES)) lc_pkg; do mv $(@D)/$$package.sv.tmp $(@D)/$$package.sv; done

pnr-unit-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to the OpenROAD flow"; exit 1; }
	$(if $(call REDUCED_PKG,$*),$(MAKE) --no-print-directory $(SYN_BUILD)/reduced/$*/lc_pkg.sv)
	TMPDIR=/tmp $(SYN_FLOW) UNIT=$* FLOW_VARIANT=pnr $(SYN_BUILD)/logs/asap7/$*/pnr/6_report.log \
		$(SYN_RESULTS)/$*/pnr/6_final.sdc
	TMPDIR=/tmp $(SYN_FLOW) UNIT=$* FLOW_VARIANT=pnr run \
		RUN_SCRIPT=$(abspath syn/report_layout.tcl) RUN_LOG_NAME_STEM=6_layout_check
	python3 syn/check_layout.py $(SYN_BUILD)/reports/asap7/$*/pnr

# Units of lc_bridge without a layout that the flow can finish here. make pnr
# names each of them and fails, so that it always covers every unit.
PNR_MISSING ?= lc_port lc_home lc_home_coh

pnr-missing-%:
	@echo "$*: no layout, see the known issues in README.md"; exit 1

pnr:
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS)) \
		$(addprefix pnr-missing-,$(PNR_MISSING))

# Reset X check of synthesized netlists, outside CI
# lc_bridge checks the joined netlist, any other split unit its own netlist
# with those of the units below it, and a layout unit the netlist that its
# layout started from.
XCHECK_UNITS ?= lc_bridge
SYN_BELOW = $(foreach child,$(call SYN_CHILDREN,$(1)),$(child) $(call SYN_BELOW,$(child)))
XCHECK_NETLISTS = $(if $(filter lc_bridge,$(1)),$(SYN_RESULTS)/lc_bridge/base/1_2_yosys.v,\
	$(if $(filter $(SYN_UNITS),$(1)),\
	$(foreach unit,$(1) $(call SYN_BELOW,$(1)),$(SYN_RESULTS)/$(unit)/split/1_2_yosys.v),\
	$(SYN_RESULTS)/$(1)/pnr/1_2_yosys.v))
SIM_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v $(wildcard syn/models/*.sv)

.PHONY: netlist-xcheck

xcheck-unit-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to the OpenROAD flow"; exit 1; }
	mkdir -p $(SYN_BUILD)/xcheck/$*
	python3 syn/xcheck.py $(firstword $(call XCHECK_NETLISTS,$*)) $* $(SYN_BUILD)/xcheck/$*/tb_xcheck.v
	iverilog -g2012 -o $(SYN_BUILD)/xcheck/$*/sim -s tb_xcheck $(SYN_BUILD)/xcheck/$*/tb_xcheck.v \
		$(call XCHECK_NETLISTS,$*) $(SIM_CELLS)
	vvp -n $(SYN_BUILD)/xcheck/$*/sim > $(SYN_BUILD)/xcheck/$*/sim.log; \
		status=$$?; tail -n 30 $(SYN_BUILD)/xcheck/$*/sim.log; test $$status -eq 0
	grep -q '^TEST PASSED xcheck $*' $(SYN_BUILD)/xcheck/$*/sim.log

netlist-xcheck:
	$(MAKE) --no-print-directory -k $(addprefix xcheck-unit-,$(XCHECK_UNITS))

# One top-level test on the joined netlist of the whole design, outside CI
NETLIST_TEST ?= coh_netlist_smoke
NETLIST_BUILD = $(SYN_BUILD)/netlist_test
NETLIST_SOURCES = $(shell grep '_pkg\.sv$$' $(RTL_F)) $(NETLIST_BUILD)/lc_bridge.v \
	$(SIM_CELLS) $(shell grep -v '^[-+]' $(TB_F))

.PHONY: netlist-test

$(SYN_RESULTS)/lc_bridge/base/1_2_yosys.v:
	@echo "There is no joined netlist of lc_bridge, make synth must finish first"; exit 1

# Verilator's preprocessor refuses a line of more than 40,000 tokens, and
# yosys writes some ports of whole tables on one line (the 11,520 entries of
# an lc_sf_table port take 196,000 characters), so the copy that Verilator
# reads has those lines broken after every 200th comma.
$(NETLIST_BUILD)/lc_bridge.v: $(SYN_RESULTS)/lc_bridge/base/1_2_yosys.v
	mkdir -p $(@D)
	perl -pe 'if (length > 20000) { my $$n = 0; s/, /++$$n % 200 ? ", " : ",\n"/ge }' $< > $@

# One Verilator run of the joined netlist extrapolates to some 30 GB, so every
# split unit is a hierarchical block of its own. Verilator takes the blocks
# one at a time (--build-jobs 1), and the C++ of all of them is compiled in
# parallel afterwards. Each block run still parses every source, and the
# first run links the whole design, which has not yet fitted in the 17 GB
# that other jobs left free.
NETLIST_FLAGS = $(filter-out --binary,$(VERILATOR_SIM_FLAGS)) --cc --exe --main \
	--hierarchical --build-jobs 1 -Wno-SPECIFYIGN +define+LC_NETLIST

$(NETLIST_BUILD)/units.vlt: syn/config.mk
	mkdir -p $(@D)
	{ echo '`verilator_config'; $(foreach unit,$(SYN_UNITS),echo 'hier_block -module "$(unit)"';) } > $@

$(NETLIST_BUILD)/obj/Vtb_top: $(NETLIST_SOURCES) $(NETLIST_BUILD)/units.vlt
	mkdir -p $(NETLIST_BUILD)/obj
	$(VERILATOR) $(NETLIST_FLAGS) $(NETLIST_BUILD)/units.vlt $(NETLIST_SOURCES) \
		--top-module tb_top -Mdir $(NETLIST_BUILD)/obj
	$(MAKE) -C $(NETLIST_BUILD)/obj -f Vtb_top_hier.mk -j $(JOBS) hier_build \
		OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

netlist-test: $(NETLIST_BUILD)/obj/Vtb_top
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to the OpenROAD flow"; exit 1; }
	scripts/sim.sh $(NETLIST_TEST) $(NETLIST_BUILD)/$(NETLIST_TEST).log $< \
		+test=$(NETLIST_TEST) +seed=172 +max_cycles=3000000; \
		tail -n 5 $(NETLIST_BUILD)/$(NETLIST_TEST).log
	grep -q '^TEST PASSED $(NETLIST_TEST)' $(NETLIST_BUILD)/$(NETLIST_TEST).log

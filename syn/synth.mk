# Synthesis and RAM mapping targets, included by the top Makefile

SYN_BUILD = $(abspath $(BUILD)/syn)
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_BUILD)

.PHONY: synth ram-equiv

# yosys-abc hangs when TMPDIR is a long path, so every flow step gets /tmp
synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to the OpenROAD flow"; exit 1; }
	TMPDIR=/tmp $(SYN_FLOW) synth
	TMPDIR=/tmp $(SYN_FLOW) run RUN_SCRIPT=$(abspath syn/report_timing.tcl) \
		RUN_LOG_NAME_STEM=1_4_timing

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

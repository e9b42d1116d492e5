# lc_bridge build, lint and test targets

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)

RTL_F := rtl/lc_bridge.f
TB_F := dv/tb/tb.f
LINK_F := dv/link/tb.f
COH_SMOKE_F := dv/coh_smoke/tb.f
SF_F := dv/sf/tb.f
HOME_COH_F := dv/tb/home_coh.f

VERILATOR ?= verilator
VERILATOR_SIM_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal \
	--x-assign unique --x-initial unique \
	--output-split 20000 --output-split-cfuncs 500 --output-groups 0 \
	-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1

# Compiler cache in the build folder
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR := $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
endif

# Top-level tests that start first, longest first
LONG_TESTS := coh_peer_reset_snoop_d0 coh_peer_reset_snoop_d0_p1 apb_timing_recall coh_recovery_ends coh_local_wb_vs_peer_snoop \
	coh_snoop_overtakes_response coh_snoop_meets_peer_wb coh_clean_unique_after_copy_lost \
	coh_local_grant_vs_peer_snoop coh_peer_reset_answer_written handover_ways \
	handover_ways_isolation coh_stale_shared_entry_miss realign_local

# The three test lists run on builds with line coverage, and make coverage
# merges what they wrote
TEST_FLAGS := $(VERILATOR_SIM_FLAGS) --coverage-line dv/coverage.vlt
COV := $(BUILD)/cov

# The command CI runs
# Lint, elaboration, the proofs and the mutants run beside the tests, each
# into its own log, so that their single-threaded steps (Verilator's front
# end, yosys, the solvers) fill the cores that the test builds leave idle. A
# failed step still waits for the others.
ci:
	mkdir -p $(BUILD)
	$(MAKE) -k lint elab formal > $(BUILD)/ci_side.log 2>&1 & side=$$!; \
	$(MAKE) mutants > $(BUILD)/ci_mutants.log 2>&1 & mutants=$$!; \
	status=0; \
	{ $(MAKE) test && $(MAKE) coverage; } || status=1; \
	wait $$side || status=1; \
	cat $(BUILD)/ci_side.log; \
	wait $$mutants || status=1; \
	cat $(BUILD)/ci_mutants.log; \
	test $$status -eq 0

.PHONY: ci all formal lint test test-top test-link test-sf test-coh-smoke test-home-coh test-recall elab mutants model coverage clean

all: lint test elab

# Lint of the shipped build with Verilator and slang
lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module lc_bridge
	slang -q --top lc_bridge -f $(RTL_F)
	$(VERILATOR) --lint-only -Wall rtl/lint_unit.vlt -f $(RTL_F) --top-module lc_sf
	slang -q --top lc_sf -f $(RTL_F)

# Self-checking tests
$(BUILD)/top/obj/Vtb_top: $(shell cat $(RTL_F) $(TB_F) 2>/dev/null | grep -v '^[-+]') dv/coverage.vlt
	@# Verilator's parallel writer does not create the output folder itself
	mkdir -p $(BUILD)/top/obj
	$(VERILATOR) $(TEST_FLAGS) -f $(RTL_F) -f $(TB_F) --top-module tb_top -Mdir $(BUILD)/top/obj

$(BUILD)/link/obj/Vtb_link: $(shell cat $(RTL_F) $(LINK_F) 2>/dev/null | grep -v '^[-+]') dv/coverage.vlt
	mkdir -p $(BUILD)/link/obj
	$(VERILATOR) $(TEST_FLAGS) -f $(RTL_F) -f $(LINK_F) --top-module tb_link -Mdir $(BUILD)/link/obj

test-link: $(BUILD)/link/obj/Vtb_link
	rm -rf $(COV)/link && mkdir -p $(COV)/link
	JOBS=$(JOBS) COVERAGE_DIR=$(abspath $(COV)/link) scripts/run_tests.sh $< dv/link/tests.txt \
		dv/known_issues.txt $(BUILD)/link/logs

$(BUILD)/sf/obj/Vtb_sf: $(shell cat $(RTL_F) $(SF_F) 2>/dev/null | grep -v '^[-+]') dv/coverage.vlt
	mkdir -p $(BUILD)/sf/obj
	$(VERILATOR) $(TEST_FLAGS) -f $(RTL_F) -f $(SF_F) --top-module tb_sf -Mdir $(BUILD)/sf/obj

test-sf: $(BUILD)/sf/obj/Vtb_sf
	rm -rf $(COV)/sf && mkdir -p $(COV)/sf
	JOBS=$(JOBS) COVERAGE_DIR=$(abspath $(COV)/sf) scripts/run_tests.sh $< dv/sf/tests.txt \
		dv/known_issues.txt $(BUILD)/sf/logs

test-top: $(BUILD)/top/obj/Vtb_top
	rm -rf $(COV)/top && mkdir -p $(COV)/top
	JOBS=$(JOBS) LONG_TESTS="$(LONG_TESTS)" COVERAGE_DIR=$(abspath $(COV)/top) \
		scripts/run_tests.sh $< dv/tb/tests.txt \
		dv/known_issues.txt $(BUILD)/top/logs

$(BUILD)/coh_smoke/obj/Vtb_coh_smoke: $(shell cat $(RTL_F) $(COH_SMOKE_F) 2>/dev/null | grep -v '^[-+]')
	mkdir -p $(BUILD)/coh_smoke/obj
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -f $(RTL_F) -f $(COH_SMOKE_F) --top-module tb_coh_smoke \
		-Mdir $(BUILD)/coh_smoke/obj

# Directed check of the requester side of coherence against behavioral homes
test-coh-smoke: $(BUILD)/coh_smoke/obj/Vtb_coh_smoke
	scripts/sim.sh coh_smoke $(BUILD)/coh_smoke/run.log $<; tail -n 4 $(BUILD)/coh_smoke/run.log
	grep -q '^TEST PASSED coh_smoke' $(BUILD)/coh_smoke/run.log

# Every bench builds at once and the three lists run side by side, so the
# short lists and directed tests finish while the top list still runs. Each
# target prints its output when it ends.
test:
	$(MAKE) --no-print-directory -O -j 6 test-top test-sf test-link test-coh-smoke \
		test-home-coh test-recall

# Directed test of the coherent home alone
$(BUILD)/home_coh/obj/Vtb_home_coh: $(shell cat $(RTL_F) $(HOME_COH_F) 2>/dev/null | grep -v '^[-+]')
	mkdir -p $(BUILD)/home_coh/obj
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -f $(RTL_F) -f $(HOME_COH_F) --top-module tb_home_coh -Mdir $(BUILD)/home_coh/obj

test-home-coh: $(BUILD)/home_coh/obj/Vtb_home_coh
	scripts/sim.sh home_coh $(BUILD)/home_coh/test.log $<; cat $(BUILD)/home_coh/test.log
	grep -q '^TEST PASSED home_coh' $(BUILD)/home_coh/test.log

# Directed test of the page tag recall sequencer alone
$(BUILD)/recall/obj/Vtb_recall: $(shell cat $(RTL_F) 2>/dev/null | grep -v '^[-+]') dv/recall/tb_recall.sv
	mkdir -p $(BUILD)/recall/obj
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -f $(RTL_F) dv/recall/tb_recall.sv --top-module tb_recall -Mdir $(BUILD)/recall/obj

test-recall: $(BUILD)/recall/obj/Vtb_recall
	scripts/sim.sh recall $(BUILD)/recall/test.log $<; tail -n 9 $(BUILD)/recall/test.log
	grep -q '^TEST PASSED recall' $(BUILD)/recall/test.log

# Elaboration checks: no latch, combinational loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# Line and branch coverage of the RTL over the runs of the three test lists
coverage:
	set -o pipefail; python3 scripts/coverage.py --min 90 --info $(COV)/merged.info \
		$(wildcard $(COV)/top/*.dat) $(wildcard $(COV)/link/*.dat) $(wildcard $(COV)/sf/*.dat) \
		| tee $(COV)/summary.txt

# Planted faults, each applied to a copy of the RTL
mutants:
	python3 scripts/mutants.py run --table dv/mutants/table.tsv --build $(BUILD)/mutants --jobs $(JOBS)

# Noninterference and safety proofs at the small configuration
formal:
	mkdir -p $(BUILD)/formal/sim
	sby -f --prefix $(BUILD)/formal/lc_ni -j 3 formal/lc_ni.sby
	$(VERILATOR) --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
		-Mdir $(BUILD)/formal/sim --top-module tb_ni -f formal/lc_ni.f
	for seed in 1 2 3; do \
		scripts/sim.sh tb_ni $(BUILD)/formal/sim/seed$$seed.log $(BUILD)/formal/sim/Vtb_ni \
			+seed=$$seed +cycles=4000; \
		status=$$?; cat $(BUILD)/formal/sim/seed$$seed.log; \
		test $$status -eq 0 && grep -q '^TEST PASSED tb_ni' $(BUILD)/formal/sim/seed$$seed.log || exit 1; \
	done

# Protocol models, outside CI
model:
	bash dv/murphi/run_models.sh

clean:
	rm -rf $(BUILD)

# Synthesis, timing and the RAM mapping check, outside CI
include syn/synth.mk

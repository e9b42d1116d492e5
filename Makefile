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
	--output-split 20000 --output-split-cfuncs 500 --output-groups 16 \
	-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1

# Compiler cache in the build folder
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR := $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
endif

# Top-level tests that start first, longest first
LONG_TESTS := coh_peer_reset_snoop_d0 coh_peer_reset_snoop_d0_p1 apb_timing_recall coh_recovery_ends \
	coh_snoop_meets_peer_wb coh_clean_unique_after_copy_lost coh_local_grant_vs_peer_snoop \
	coh_peer_reset_answer_written handover_ways handover_ways_isolation coh_stale_shared_entry_miss \
	w_before_aw switch_revoke_dirty sem_latency_p0 coh_local_wb_vs_peer_snoop coh_recall_read_unique_wb \
	coh_tag_change_in_flight handover coh_snoop_overtakes_response coh_deny_timing switch_revoke_refused \
	coh_perf_throughput resume_peer_reset_inflight perf_throughput

# The three test lists run on builds with line coverage, and make coverage
# merges what they wrote
TEST_FLAGS := $(VERILATOR_SIM_FLAGS) --coverage-line dv/coverage.vlt
COV := $(BUILD)/cov

# The benches that mutant rows run on are built once, from a copy of the RTL
# with every row behind its own +mutant=N selection, and the tests and the
# mutant runs share that build. With no +mutant the copy is the product.
MUTANT_TABLE := dv/mutants/table.tsv
SELECT := $(BUILD)/rtl
SELECT_F := $(SELECT)/lc_bridge.f

# Tests and mutant rows named in these files run only in test-full and
# mutants-full
OUTSIDE_CI = $(if $(FULL),,$(1))

# The command CI runs
# Lint, elaboration and the proofs run beside the tests in one job with its
# own log, so that their single-threaded steps fill the cores that the builds
# leave idle. The mutant runs start once their four benches are built, and a
# failed step still waits for the others.
TEST_TARGETS := test-top test-sf test-link test-coh-smoke test-home-coh test-recall

ci:
	mkdir -p $(BUILD)
	$(MAKE) -k lint elab formal > $(BUILD)/ci_side.log 2>&1 & side=$$!; \
	status=0; \
	$(MAKE) --no-print-directory -k -O -j 8 $(TEST_TARGETS) mutants || status=1; \
	$(MAKE) coverage || status=1; \
	wait $$side || status=1; \
	cat $(BUILD)/ci_side.log; \
	test $$status -eq 0

.PHONY: ci all formal lint test test-full test-top test-link test-sf test-coh-smoke test-home-coh test-recall elab mutants mutants-full model coverage clean

all: lint test elab

# Lint of the shipped build with Verilator and slang
lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module lc_bridge
	slang -q --top lc_bridge -f $(RTL_F)
	$(VERILATOR) --lint-only -Wall rtl/lint_unit.vlt -f $(RTL_F) --top-module lc_sf
	slang -q --top lc_sf -f $(RTL_F)

$(SELECT_F): $(shell grep -v '^[-+]' $(RTL_F) 2>/dev/null) $(MUTANT_TABLE) scripts/mutants.py
	python3 scripts/mutants.py select --table $(MUTANT_TABLE) --out $(SELECT)

# Self-checking tests
$(BUILD)/top/obj/Vtb_top: $(SELECT_F) $(shell grep -v '^[-+]' $(TB_F) 2>/dev/null) dv/coverage.vlt
	@# Verilator's parallel writer does not create the output folder itself
	mkdir -p $(BUILD)/top/obj
	$(VERILATOR) $(TEST_FLAGS) -f $(SELECT_F) -f $(TB_F) --top-module tb_top -Mdir $(BUILD)/top/obj

$(BUILD)/link/obj/Vtb_link: $(SELECT_F) $(shell grep -v '^[-+]' $(LINK_F) 2>/dev/null) dv/coverage.vlt
	mkdir -p $(BUILD)/link/obj
	$(VERILATOR) $(TEST_FLAGS) -f $(SELECT_F) -f $(LINK_F) --top-module tb_link -Mdir $(BUILD)/link/obj

test-link: $(BUILD)/link/obj/Vtb_link
	rm -rf $(COV)/link && mkdir -p $(COV)/link
	JOBS=$(JOBS) COVERAGE_DIR=$(abspath $(COV)/link) scripts/run_tests.sh $< dv/link/tests.txt \
		dv/known_issues.txt $(BUILD)/link/logs

$(BUILD)/sf/obj/Vtb_sf: $(SELECT_F) $(shell grep -v '^[-+]' $(SF_F) 2>/dev/null) dv/coverage.vlt
	mkdir -p $(BUILD)/sf/obj
	$(VERILATOR) $(TEST_FLAGS) -f $(SELECT_F) -f $(SF_F) --top-module tb_sf -Mdir $(BUILD)/sf/obj

test-sf: $(BUILD)/sf/obj/Vtb_sf
	rm -rf $(COV)/sf && mkdir -p $(COV)/sf
	JOBS=$(JOBS) COVERAGE_DIR=$(abspath $(COV)/sf) SKIP=$(call OUTSIDE_CI,dv/sf/outside_ci.txt) \
		scripts/run_tests.sh $< dv/sf/tests.txt dv/known_issues.txt $(BUILD)/sf/logs

test-top: $(BUILD)/top/obj/Vtb_top
	rm -rf $(COV)/top && mkdir -p $(COV)/top
	JOBS=$(JOBS) LONG_TESTS="$(LONG_TESTS)" COVERAGE_DIR=$(abspath $(COV)/top) \
		SKIP=$(call OUTSIDE_CI,dv/tb/outside_ci.txt) \
		scripts/run_tests.sh $< dv/tb/tests.txt dv/known_issues.txt $(BUILD)/top/logs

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
	$(MAKE) --no-print-directory -O -j 6 $(TEST_TARGETS)

# Every test, those outside CI included
test-full:
	$(MAKE) --no-print-directory test FULL=1

# Directed test of the coherent home alone
$(BUILD)/home_coh/obj/Vtb_home_coh: $(SELECT_F) $(shell grep -v '^[-+]' $(HOME_COH_F) 2>/dev/null)
	mkdir -p $(BUILD)/home_coh/obj
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -f $(SELECT_F) -f $(HOME_COH_F) --top-module tb_home_coh \
		-Mdir $(BUILD)/home_coh/obj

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
	set -o pipefail; python3 scripts/coverage.py --min 90 --info $(COV)/merged.info --strip $(SELECT)/ \
		$(wildcard $(COV)/top/*.dat) $(wildcard $(COV)/link/*.dat) $(wildcard $(COV)/sf/*.dat) \
		| tee $(COV)/summary.txt

# Planted faults, each selected at run time in the bench builds of the tests
MUTANT_BINARIES := $(BUILD)/top/obj/Vtb_top $(BUILD)/link/obj/Vtb_link $(BUILD)/sf/obj/Vtb_sf \
	$(BUILD)/home_coh/obj/Vtb_home_coh

mutants: $(MUTANT_BINARIES)
	python3 scripts/mutants.py run --table $(MUTANT_TABLE) --build $(BUILD)/mutants --jobs $(JOBS) \
		--skip $(or $(call OUTSIDE_CI,dv/mutants/outside_ci.txt),/dev/null) --rtl $(SELECT) --shared $^

# Every row, those outside CI included
mutants-full:
	$(MAKE) --no-print-directory mutants FULL=1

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
	bash dv/murphi/run_models.sh $(abspath $(BUILD))/murphi

clean:
	rm -rf $(BUILD)

# Synthesis, timing and the RAM mapping check, outside CI
include syn/synth.mk

# Rumba-RHM build, lint and test targets

BUILD ?= build
TESTS ?=
JOBS ?= $(shell nproc)
TOP ?= rhm_top

# Shipped builds, each linted and elaborated on its own: everything (the
# default), without PRAC, without the quarantine, and without both
SHIPPED_BUILDS ?= rtl/rhm.f rtl/rhm_noprac.f rtl/rhm_noquar.f rtl/rhm_base.f

include tools/tools.mk

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

TEST_LISTS := $(sort $(shell find dv -name tests.list))
# Tests in the order that make -j starts them: those that build a Verilator
# model of the top-level testbench, the other Verilator builds, the rest of the
# top-level tests, and then the unit tests, so that the longest start first
TEST_NAMES := $(shell cat $(TEST_LISTS) /dev/null | awk '$$1 !~ /^\#/ && NF { \
	  print ($$6 == "second" ? 2 : 0) + ($$2 == "rhm_tb" ? 0 : 1), $$1 }' | \
	sort -s -n -k 1,1 | cut -d ' ' -f 2 | grep -E -e '$(TESTS)')
MODELS := $(wildcard model/*.m)
PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_JOBS ?= $(JOBS)
SOURCES := $(shell find rtl dv -name '*.sv' -o -name '*.svh')

.PHONY: help ci lint test test-run elab mutants mutant-run model formal formal-run synth pnr \
	format clean check-tools coverage coverage-run FORCE

help:
	@echo "targets: lint test elab coverage formal mutants model synth pnr format ci clean"
	@echo "options: BUILD=$(BUILD) TESTS=<pattern> JOBS=$(JOBS)"

# Lint, elaboration, the tests, the mutants, the proofs and the coverage run
# side by side in one job pool, and every step runs even after one fails. Each
# mutant starts once its test has passed on the unchanged tree. The coverage
# run and the proofs start first, because they are the longest paths.
# The test summary comes last so that its closing line ends the log.
ci: check-tools
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) coverage-run formal-run lint elab test-run \
	  mutant-run || { echo "error: make lint or make elab failed"; status=1; }; \
	dv/scripts/formal_run.sh --summary $(PROOFS) || { echo "error: make formal failed"; status=1; }; \
	tail -n 60 $(BUILD)/coverage.log; \
	[[ $$(cat $(BUILD)/coverage.status 2>/dev/null) == 0 ]] || \
	  { echo "error: make coverage failed"; status=1; }; \
	BUILD=$(BUILD) dv/scripts/mutant_run.sh --summary || \
	  { echo "error: make mutants failed"; status=1; }; \
	dv/scripts/test_summary.sh $(BUILD) $(TEST_NAMES) || status=1; \
	exit $$status

# The coverage run of make ci, which records its status instead of failing
# the job pool
coverage-run:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/coverage.status
	@echo "coverage started"
	@BUILD=$(BUILD) COVERAGE_JOBS=$(COVERAGE_JOBS) VERILATOR_JOBS=$${VERILATOR_JOBS:-$(JOBS)} \
	  dv/scripts/coverage.sh >$(BUILD)/coverage.log 2>&1; echo $$? >$(BUILD)/coverage.status
	@echo "coverage finished with status $$(cat $(BUILD)/coverage.status)"

check-tools:
	@for tool in verilator verilator_coverage slang sby yosys eqy $(TEAM_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "error: $$tool not found on PATH"; exit 1; }; \
	done

# One target per shipped build for lint and elaboration, so that -j runs them
# side by side
BUILD_NAMES := $(basename $(notdir $(SHIPPED_BUILDS)))

lint: $(BUILD_NAMES:%=lint-%) lint-layout

lint-%: FORCE
	@mkdir -p $(BUILD)/lint
	@echo "lint rtl/$*.f"
	@verilator --lint-only --quiet -Wall --top-module $(TOP) dv/lint/verilator.vlt -f rtl/$*.f
	@slang -q -f dv/lint/slang.f --top $(TOP) -f rtl/$*.f

# The layout size, by slang alone
lint-layout: FORCE
	@echo "lint $(PNR_LIST)"
	@verilator --lint-only --quiet -Wall --top-module $(TOP) dv/lint/verilator.vlt -f $(PNR_LIST)
	@slang -q -f dv/lint/slang.f --top $(TOP) -f $(PNR_LIST)

# A read that can pass the end of an array fails the build, because its value
# in the netlist is left free
elab: $(BUILD_NAMES:%=elab-%)

elab-%: FORCE
	@mkdir -p $(BUILD)/elab
	@echo "elab rtl/$*.f"
	@$(call elab_cmd,rtl/$*.f,$(TOP),$(BUILD)/elab/$*.log) || { cat $(BUILD)/elab/$*.log; exit 1; }
	@grep -i '^warning' $(BUILD)/elab/$*.log || true
	@if grep -q -e '$(elab_overrun_pattern)' $(BUILD)/elab/$*.log; then \
	  echo "error: rtl/$*.f has reads past the end of an array"; exit 1; \
	fi

# One result file per test, run JOBS at a time
test:
	@$(MAKE) --no-print-directory -j$(JOBS) test-run
	@dv/scripts/test_summary.sh $(BUILD) $(TEST_NAMES)

test-run: $(TEST_NAMES:%=$(BUILD)/%/result)

$(BUILD)/%/result: FORCE
	@BUILD=$(BUILD) TOP_MODEL_JOBS=$(JOBS) dv/scripts/run_test.sh $* || true

mutants:
	@BUILD=$(BUILD) JOBS=$(JOBS) dv/scripts/mutant_run.sh

# One target per mutant, after its test's result, for the job pool of make ci
MUTANT_ROWS := $(shell awk -F '\t' '$$1 ~ /^m[0-9]+$$/ {print $$1 ":" $$7}' dv/mutants/mutants.tsv)
MUTANT_IDS := $(foreach row,$(MUTANT_ROWS),$(word 1,$(subst :, ,$(row))))
$(foreach row,$(MUTANT_ROWS),$(eval \
  $(BUILD)/mutants/$(word 1,$(subst :, ,$(row)))/outcome: $(BUILD)/$(word 2,$(subst :, ,$(row)))/result))

mutant-run: $(MUTANT_IDS:%=$(BUILD)/mutants/%/outcome)

$(BUILD)/mutants/%/outcome: FORCE
	@BUILD=$(BUILD) dv/scripts/mutant_run.sh --row $*

model:
	@test -n "$(MODELS)" || { echo "error: no model/*.m to check"; exit 1; }
	@command -v rumur >/dev/null || { echo "error: rumur not found on PATH"; exit 1; }
	@mkdir -p $(BUILD)/model
	@for model in $(MODELS); do \
	  name=$(BUILD)/model/$$(basename $$model .m); \
	  echo "model $$model"; \
	  rumur --output $$name.c $$model || exit 1; \
	  cc -O2 -mcx16 -o $$name $$name.c -lpthread || exit 1; \
	  timeout 300 $$name >$$name.log 2>&1; status=$$?; \
	  tail -n 5 $$name.log; \
	  if [ $$status -eq 124 ]; then echo "error: $$model ran past 5 minutes"; exit 1; fi; \
	  if [ $$status -ne 0 ]; then echo "error: $$model failed, see $$name.log"; exit 1; fi; \
	done

# SymbiYosys proofs at the formal size, one per dv/formal/*.sby, JOBS at a
# time. A proof passes only on sby's status PASS.
formal:
	@test -n "$(PROOFS)" || { echo "error: no dv/formal/*.sby to prove"; exit 1; }
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) formal-run || true
	@dv/scripts/formal_run.sh --summary $(PROOFS)

formal-run: $(PROOFS:%=$(BUILD)/formal/%/result)

$(BUILD)/formal/%/result: FORCE
	@BUILD=$(BUILD) dv/scripts/formal_run.sh $* || true

# Line, branch and cover-point coverage of the default build, on the Verilator
# model that the tests of that build share, with the runs JOBS at a time
COVERAGE_JOBS ?= $(JOBS)

coverage:
	@BUILD=$(BUILD) COVERAGE_JOBS=$(COVERAGE_JOBS) VERILATOR_JOBS=$${VERILATOR_JOBS:-$(JOBS)} \
	  dv/scripts/coverage.sh

# Full-size synthesis and timing at the slow corner, outside CI. A unit
# synthesized alone (TOP=<unit> SYNTH_SDC=) is timed on the block clock only,
# taken from the top's constraints, because its ports are not the block's.
SYNTH_BUILD ?= rtl/rhm.f
SYNTH_SDC ?= syn/rhm_top.sdc
SYNTH_CLOCK_SDC = $(BUILD)/synth/clock.sdc

synth:
	@mkdir -p $(BUILD)/synth
	@rm -f $(BUILD)/synth/*.rpt $(SYNTH_CLOCK_SDC)
	@echo "synth $(SYNTH_BUILD)"
	@$(if $(SYNTH_SDC),:,$(call clock_sdc_cmd,syn/rhm_top.sdc,$(SYNTH_CLOCK_SDC)) || \
	  { echo "error: the block clock was not found in syn/rhm_top.sdc"; exit 1; })
	@$(call synth_cmd,$(SYNTH_BUILD),$(TOP),$(or $(SYNTH_SDC),$(SYNTH_CLOCK_SDC)),$(BUILD)/synth) || \
	  { tail -n 20 $(BUILD)/synth/synth.log; echo "error: synthesis failed"; exit 1; }
	@syn/timing_report.py $(BUILD)/synth $(TOP)

# Layout of the size in syn/pnr/size.f at 600 MHz, outside CI: synthesis, the
# OpenROAD flow and a check of its reports, the routed netlist proved equal to
# the RTL, and the synthesized netlist in the top-level testbench from unknown
# values. Every step runs even after one fails. The flow's databases are
# deleted at the end, since they take gigabytes.
PNR_DIR = $(BUILD)/pnr
PNR_LIST := syn/pnr/rhm_top.f
PNR_CONFIG := syn/pnr/config.mk
PNR_TEST := top_gate

pnr:
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)/synth $(PNR_DIR)/flow $(PNR_DIR)/equiv $(PNR_DIR)/gate
	@date +%s >$(PNR_DIR)/started
	@echo "pnr synthesis $(PNR_LIST)"
	@$(call pnr_synth_cmd,$(PNR_LIST),rhm_top,$(SYNTH_SDC),$(PNR_DIR)/synth,$(PNR_DIR)/equiv/stages) || \
	  { tail -n 20 $(PNR_DIR)/synth/synth.log; echo "error: synthesis failed"; exit 1; }
	@echo "pnr layout"
	@$(call layout_cmd,$(PNR_CONFIG),$(PNR_DIR)/flow,$(PNR_DIR)/synth/rhm_top.v) || \
	  { tail -n 20 $(PNR_DIR)/flow/flow.log; find $(PNR_DIR)/flow -name '*.odb' -delete; \
	    echo "error: layout failed"; exit 1; }
	@status=0; \
	syn/pnr/check_layout.py $(PNR_DIR)/flow || status=1; \
	echo "pnr equivalence"; \
	$(call equiv_cmd,$(PNR_LIST),rhm_top,$(PNR_DIR)/flow/results/asap7/rhm_top/base/6_final.v,$(PNR_DIR)/equiv) || \
	  { tail -n 20 $(PNR_DIR)/equiv/equiv.log; echo "error: the routed netlist is not proved equal to the RTL"; status=1; }; \
	echo "pnr gate-level $(PNR_TEST)"; \
	sed 's/^module rhm_top(/module rhm_top_gates(/' $(PNR_DIR)/synth/rhm_top.v >$(PNR_DIR)/gate/rhm_top_gates.v; \
	if $(call gate_sim_cmd,syn/pnr/size.f dv/gate/rhm_tb_gate.f,$(PNR_DIR)/gate/rhm_top_gates.v,$(PNR_TEST),$(PNR_DIR)/gate) && \
	  grep -q '^PASS $(PNR_TEST)$$' $(PNR_DIR)/gate/sim.log; then :; else \
	  tail -n 20 $(PNR_DIR)/gate/sim.log; echo "error: the gate-level test failed"; status=1; \
	fi; \
	find $(PNR_DIR)/flow -name '*.odb' -delete; rm -rf $(PNR_DIR)/flow/objects; \
	echo "pnr took $$(( ($$(date +%s) - $$(cat $(PNR_DIR)/started)) / 60 )) minutes"; \
	exit $$status

format:
	verible-verilog-format --inplace $(SOURCES)

clean:
	rm -rf $(BUILD)

FORCE:

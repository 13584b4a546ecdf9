# =============================================================================
# Makefile : lint, tests, elaboration and models
# =============================================================================

HRM_ROOT := $(abspath .)
export HRM_ROOT

include tools/tools.mk

BUILD    ?= build
BUILDS   := large small
SEED     ?= 1

UNIT_TESTS := $(sort $(notdir $(wildcard dv/unit/*)))
TOP_CASES  := $(sort $(basename $(notdir $(wildcard dv/tests/cases/*.args))))
KNOWN_FAIL := $(shell sed -e 's/\#.*//' dv/tests/known_failures.txt 2>/dev/null)

# Top-level cases start from a random state unless listed here
FOUR_STATE_CASES := $(shell sed -e 's/\#.*//' dv/tests/four_state.txt 2>/dev/null)

VERILATOR_WAIVERS := rtl/lint/waivers.vlt

.PHONY: all lint test elab model unit top perf coverage mutants clean tools-check

all: lint test elab mutants formal

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: lint-regs $(addprefix lint-,$(BUILDS))

lint-regs:
	python3 sw/check_regs.py $(BUILD)/lint

lint-%:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall $(VERILATOR_WAIVERS) -f rtl/hrm_$*.f --top-module hrm_top_$*
	slang --quiet -Werror -f rtl/hrm_$*.f --top hrm_top_$*

# -----------------------------------------------------------------------------
# Tests: unit testbenches, then top-level cases
# -----------------------------------------------------------------------------

test: unit top
	@dv/summarize.sh $(BUILD)/test $(KNOWN_FAIL)

unit: $(addprefix $(BUILD)/test/unit_,$(addsuffix .log,$(UNIT_TESTS)))

top: $(addprefix $(BUILD)/test/top_,$(addsuffix .log,$(TOP_CASES)))

# Measurement cases alone, each printing its figure against its target
perf: $(addprefix $(BUILD)/test/top_,$(addsuffix .log,$(filter perf_%,$(TOP_CASES))))
	@grep -h MEASURED $^ || true
	@dv/summarize.sh $(BUILD)/test $(KNOWN_FAIL)

$(BUILD)/test/unit_%.log: FORCE
	@mkdir -p $(BUILD)/test
	@echo "unit $*"
	@$(SIM_RUN) -f dv/unit/$*/files.f $(SIM_TOP) tb $(SIM_SEED) $(SEED) > $@ 2>&1; echo "exit $$?" >> $@

$(BUILD)/test/top_%.log: FORCE
	@mkdir -p $(BUILD)/test
	@echo "top $*"
	@$(SIM_RUN) -f dv/tb/tb.f -f dv/tests/cases/$*.args $(SIM_TOP) tb $(SIM_SEED) $(SEED) \
	  $(if $(filter $*,$(FOUR_STATE_CASES)),,$(call SIM_RAND_INIT,$(SEED),hrm_top)) > $@ 2>&1; \
	  echo "exit $$?" >> $@

FORCE:

# -----------------------------------------------------------------------------
# The same tests under Verilator, with line, branch and cover-point coverage
# -----------------------------------------------------------------------------

VL_OUT := $(abspath $(BUILD))/vl

# One model per unit testbench and per define set, each built once and run
# by every case that needs it
ifneq ($(filter coverage,$(MAKECMDGOALS)),)
$(shell rm -rf $(VL_OUT)/log $(VL_OUT)/cov && mkdir -p $(VL_OUT) && date +%s > $(VL_OUT)/start && \
  dv/coverage/vl_case.sh rules $(VL_OUT) > $(VL_OUT)/rules.mk)
include $(VL_OUT)/rules.mk
endif

coverage: $(VL_TOP_LOGS) $(VL_UNIT_LOGS)
	@start=$$(cat $(VL_OUT)/start); echo "coverage run: $$(( $$(date +%s) - start )) s wall time"
	@dv/summarize.sh $(VL_OUT)/log $(KNOWN_FAIL) > $(VL_OUT)/summary.txt; status=$$?; \
	  cat $(VL_OUT)/summary.txt; \
	  dv/coverage/report.py --logs $(VL_OUT)/log $(VL_OUT)/cov/*.dat > $(VL_OUT)/coverage.txt || status=1; \
	  cat $(VL_OUT)/coverage.txt; \
	  exit $$status

$(VL_OUT)/obj/%/vtb: FORCE
	@dv/coverage/vl_case.sh build $* $(VL_OUT)

$(VL_OUT)/log/unit_%.log: FORCE
	@dv/coverage/vl_case.sh run unit $* $(VL_OUT) $(SEED)

$(VL_OUT)/log/top_%.log: FORCE
	@dv/coverage/vl_case.sh run top $* $(VL_OUT) $(SEED)

# -----------------------------------------------------------------------------
# Mutants: deliberate one-line faults, each applied to a copy
# -----------------------------------------------------------------------------

MUTANTS := $(shell awk -F'\t' '/^M/ {print $$1}' dv/mutants/mutants.tsv 2>/dev/null)

# Fails when a row survives without a waiver or ends without a verdict
mutants:
	@mkdir -p $(BUILD)/mutants
	@rm -f $(BUILD)/mutants/results.txt
	@printf '%s\n' $(MUTANTS) | xargs -P $(or $(MUTANT_JOBS),4) -I{} \
	  dv/mutants/run.sh {} $(abspath $(BUILD))/mutants > $(BUILD)/mutants/results.txt || true
	@dv/mutants/score.sh $(BUILD)/mutants/results.txt

# -----------------------------------------------------------------------------
# Elaboration by the synthesis tool
# -----------------------------------------------------------------------------

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	$(SYNTH_ELAB) --top hrm_top_$* -f rtl/hrm_$*.f > $(BUILD)/elab/$*.log 2>&1 || \
	  { cat $(BUILD)/elab/$*.log; exit 1; }
	@tail -n 3 $(BUILD)/elab/$*.log

# -----------------------------------------------------------------------------
# Synthesis and timing, outside CI
# -----------------------------------------------------------------------------

include syn/synth.mk

# -----------------------------------------------------------------------------
# Layout at reduced sizes, outside CI
# -----------------------------------------------------------------------------

include pnr/pnr.mk

# -----------------------------------------------------------------------------
# Protocol models, outside CI
# -----------------------------------------------------------------------------

model:
	MODEL_BUILD_DIR=$(abspath $(BUILD))/model model/run.sh hrm_msg
	MODEL_BUILD_DIR=$(abspath $(BUILD))/model model/run.sh hrm_msg TXNS=3 CHAN=1 PROGRESS=0 ORD_LO=1
	MODEL_BUILD_DIR=$(abspath $(BUILD))/model model/run.sh hrm_pipe

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------

.PHONY: formal

# Each smtbmc proof runs two solvers, so three proofs at a time fill six cores
formal:
	FORMAL_BUILD_DIR=$(abspath $(BUILD))/formal FORMAL_JOBS=$(or $(FORMAL_JOBS),3) formal/run.sh

clean:
	rm -rf $(BUILD)

tools-check:
	@$(TOOL_CHECK) && for t in verilator slang sby yosys yosys-abc bitwuzla python3; do \
	  command -v $$t >/dev/null || { echo "$$t is missing: see tools/README.rst"; exit 1; }; done

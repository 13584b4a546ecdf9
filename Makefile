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

.PHONY: all lint test elab model unit top perf coverage vl-runs mutants clean tools-check

all: lint test elab coverage mutants formal

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: lint-regs $(addprefix lint-,$(BUILDS))

lint-regs:
	python3 sw/check_regs.py $(BUILD)/lint

lint-%:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall --verilate-jobs 1 $(VERILATOR_WAIVERS) -f rtl/hrm_$*.f --top-module hrm_top_$*
	slang --quiet -Werror --threads 1 -f rtl/hrm_$*.f --top hrm_top_$*

# -----------------------------------------------------------------------------
# Tests: unit testbenches, then top-level cases
# -----------------------------------------------------------------------------

test: top unit
	@dv/summarize.sh $(BUILD)/test $(KNOWN_FAIL)

unit: $(addprefix $(BUILD)/test/unit_,$(addsuffix .log,$(UNIT_TESTS)))

# Longest first: the cases below by the CPU time of their last measured run
# (30 s and more), then the others by their cycle limit (MAX_CYCLES)
TOP_LONGEST  := perf_loss_large perf_loss_small nack_stamp_alias perf_tput_small perf_tput_large \
                perf_txrate_small perf_tput256_small teardown_in_flight resend_wait_4k admit_refuse \
                perf_hdr_eack_large lossy_mix_s3 sweep_req_win refused_rto drain_retry \
                tgt_timer_fill_stress_s2 tgt_timer_fill_stress_s1 nack_time_wrap nack_time_wrap_small \
                nack_resource_wrap_small nack_resource_wrap
TOP_BY_LIMIT := $(shell for f in dv/tests/cases/*.args; do \
                  echo "$$(sed -n 's/^+MAX_CYCLES=//p' $$f | tail -n 1) $$(basename $$f .args)"; \
                done | sort -k1,1nr -k2,2 | cut -d' ' -f2)
TOP_ORDER    := $(filter $(TOP_CASES),$(TOP_LONGEST)) $(filter-out $(TOP_LONGEST),$(TOP_BY_LIMIT))

top: $(addprefix $(BUILD)/test/top_,$(addsuffix .log,$(TOP_ORDER)))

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

# Cases that fail under Verilator alone, each with its reason. Only cases
# that pass are counted, so these are not run under coverage.
VL_KNOWN_FAIL := $(shell sed -e 's/\#.*//' dv/coverage/known_failures.txt 2>/dev/null)

# Longest first: the cases below by their CPU time under Verilator, measured
# or scaled from the simulator's, then the others in the order of make test.
# A case took 0.7 to 3.5 times its simulator time under Verilator, about
# twice on the whole.
VL_LONGEST := perf_loss_large perf_loss_small reset_unsync_parked_small lossy_mix_s6 \
              parked_old_gen_sweep reset_unsync_refused pull_stall perf_tput_small \
              reset_unsync_refused_small nack_time_wrap perf_tput_large nvme_target_pool \
              parked_old_gen_sweep_small nack_time_wrap_small nack_resource_wrap_small \
              lossy_mix_s4 nack_resource_wrap teardown_in_flight admit_refuse perf_txrate_small \
              resend_wait_4k lossy_mix_s3 perf_hdr_eack_large refused_rto
VL_ORDER   := $(filter $(TOP_CASES),$(VL_LONGEST)) $(filter-out $(VL_LONGEST),$(TOP_ORDER))

# One model per build and per unit testbench, each built once and run by
# every case that needs it
ifneq ($(filter coverage,$(MAKECMDGOALS)),)
$(shell rm -rf $(VL_OUT)/log $(VL_OUT)/cov && mkdir -p $(VL_OUT) && date +%s > $(VL_OUT)/start && \
  dv/coverage/vl_case.sh rules $(VL_OUT) $(VL_ORDER) > $(VL_OUT)/rules.mk)
endif
ifneq ($(filter coverage vl-runs,$(MAKECMDGOALS)),)
include $(VL_OUT)/rules.mk
endif

# Unit models with the longest builds first
VL_UNIT_LONGEST := ack_proc
VL_UNIT_ORDER   := $(filter-out $(VL_KNOWN_FAIL),$(filter $(UNIT_TESTS),$(VL_UNIT_LONGEST)) \
                     $(filter-out $(VL_UNIT_LONGEST),$(UNIT_TESTS)))

VL_TOP_MODELS  := $(addprefix $(VL_OUT)/obj/,$(addsuffix /vtb,top_large top_small top_default))
VL_UNIT_MODELS := $(addprefix $(VL_OUT)/obj/unit_,$(addsuffix /vtb,$(VL_UNIT_ORDER)))

# The cases run in a make of their own once every model exists. make walks
# the prerequisites of a target once per pass, so a case passed over while
# its model was built would otherwise start last, however long it runs.
coverage: $(VL_TOP_MODELS) $(VL_UNIT_MODELS)
	@$(MAKE) --no-print-directory vl-runs
	@start=$$(cat $(VL_OUT)/start); echo "coverage run: $$(( $$(date +%s) - start )) s wall time"
	@dv/summarize.sh $(VL_OUT)/log $(KNOWN_FAIL) $(VL_KNOWN_FAIL) > $(VL_OUT)/summary.txt; status=$$?; \
	  cat $(VL_OUT)/summary.txt; \
	  dv/coverage/report.py --logs $(VL_OUT)/log --expected $(VL_OUT)/expected.txt \
	    --models $(VL_OUT)/obj --missed $(VL_OUT)/missed.txt --sweep "$(VL_SWEEP_CASES)" --own-set "$(VL_OWN_SET_CASES)" \
	    --test-only "$(VL_TEST_ONLY_CASES)" \
	    --known-fail "$(VL_KNOWN_CASES)" $(VL_OUT)/cov/*.dat \
	    > $(VL_OUT)/coverage.txt || status=1; \
	  cat $(VL_OUT)/coverage.txt; \
	  exit $$status

vl-runs: $(VL_TOP_LOGS) $(VL_UNIT_LOGS)

# The C++ compile of a model takes its jobs from the job server of this make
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

# One make job per row. Fails when a row survives without a waiver or ends
# without a verdict.
MUTANT_OUT := $(abspath $(BUILD))/mutants

mutants: $(addprefix $(MUTANT_OUT)/,$(addsuffix .verdict,$(MUTANTS)))
	@cat $^ > $(MUTANT_OUT)/results.txt
	@dv/mutants/score.sh $(MUTANT_OUT)/results.txt

$(MUTANT_OUT)/%.verdict: FORCE
	@mkdir -p $(MUTANT_OUT)
	@rm -f $@
	@dv/mutants/run.sh $* $(MUTANT_OUT) > $@.new || true; mv $@.new $@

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

# One make job per proof. An smtbmc proof runs its base case and induction
# side by side, and the second solver takes a job from make's job server.
FORMAL_OUT    := $(abspath $(BUILD))/formal
FORMAL_PROOFS := $(subst :,+,$(shell formal/run.sh --list))

# The proofs that run longest, which formal/run.sh lists first
FORMAL_LONGEST := $(wordlist 1,6,$(FORMAL_PROOFS))

formal: $(addprefix $(FORMAL_OUT)/,$(addsuffix .proof,$(FORMAL_PROOFS)))
	@FORMAL_BUILD_DIR=$(FORMAL_OUT) formal/run.sh --summary

$(FORMAL_OUT)/%.proof: FORCE
	@mkdir -p $(FORMAL_OUT)
	@FORMAL_BUILD_DIR=$(FORMAL_OUT) formal/run.sh $(subst +,:,$*) > $@ 2>&1 || true

# -----------------------------------------------------------------------------
# Order of jobs when the goals run together
# -----------------------------------------------------------------------------

# make starts the jobs of a goal in the order of its prerequisites, and every
# job of one goal before the jobs of the next, which would start the longest
# chains last. With lint among the goals, the jobs below start first, in this
# order: the top-level coverage models, the two longest simulator cases, the
# unit coverage models, the longest proofs and the next longest simulator
# cases. The coverage cases follow in a make of their own once every model is
# built, taking turns for the job slots with the rest of the run.
CI_FIRST :=
ifneq ($(filter coverage,$(MAKECMDGOALS)),)
CI_FIRST += $(VL_TOP_MODELS)
endif
ifneq ($(filter test,$(MAKECMDGOALS)),)
CI_FIRST += $(addprefix $(BUILD)/test/top_,$(addsuffix .log,$(wordlist 1,2,$(TOP_ORDER))))
endif
ifneq ($(filter coverage,$(MAKECMDGOALS)),)
CI_FIRST += $(VL_UNIT_MODELS)
endif
ifneq ($(filter formal,$(MAKECMDGOALS)),)
CI_FIRST += $(addprefix $(FORMAL_OUT)/,$(addsuffix .proof,$(FORMAL_LONGEST)))
endif
ifneq ($(filter test,$(MAKECMDGOALS)),)
CI_FIRST += $(addprefix $(BUILD)/test/top_,$(addsuffix .log,$(wordlist 3,12,$(TOP_ORDER))))
endif
ifneq ($(filter lint,$(MAKECMDGOALS)),)
lint: | $(CI_FIRST)
endif

clean:
	rm -rf $(BUILD)

tools-check:
	@$(TOOL_CHECK) && for t in verilator slang sby yosys yosys-abc bitwuzla python3; do \
	  command -v $$t >/dev/null || { echo "$$t is missing: see tools/README.rst"; exit 1; }; done

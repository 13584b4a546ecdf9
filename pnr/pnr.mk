# =============================================================================
# pnr.mk : layout of each block at the reduced sizes
# =============================================================================

include tools/pnr.mk

PNR_DIR    = $(BUILD)/pnr
PNR_CORES  ?= 2

# Units of under about 40,000 cells at the small build's sizes are laid out
# at those sizes, the others and the whole block at the reduced sizes
PNR_SMALL   = ack_gen rue regs tx_fmt desc_store
PNR_REDUCED = init_tl tgt_tl tx_sched timer_mgr rx_parse ctx_rx ack_proc ctx_tx top
PNR_BLOCKS ?= $(PNR_SMALL) $(PNR_REDUCED)
pnr_build   = $(if $(filter $(1),$(PNR_SMALL)),small,pnr)
pnr_top     = $(if $(filter top,$(1)),hrm_top,$(if $(filter ctx_%,$(1)),hrm_ctx_store,hrm_$(1)))

.PHONY: pnr

# Blocks run side by side up to make's job limit; the table is written
# whether or not they meet
pnr: $(addprefix $(PNR_DIR)/,$(addsuffix /check.txt,$(PNR_BLOCKS)))
	@cat $^ > $(PNR_DIR)/summary.txt; cat $(PNR_DIR)/summary.txt
	@! grep -q MISSED $(PNR_DIR)/summary.txt

# Synthesis at the block's sizes, the stock flow to a routed layout, then
# the goals. A block that fails in the flow is listed as missed. The stock
# flow runs its stages one at a time, since it breaks under make's jobs.
$(PNR_DIR)/%/check.txt: FORCE
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*
	@echo "layout $*"
	@$(MAKE) --no-print-directory synth-$(call pnr_build,$*)-$* \
	  SYNTH_STAGES=$(abspath $(SYN_DIR)/$(call pnr_build,$*)/$*/stages) \
	  > $(PNR_DIR)/$*/synth.txt 2>&1 || true
	@$(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(HRM_ROOT)/pnr/config.mk WORK_HOME=$(abspath $(PNR_DIR)/$*) \
	  PNR_TOP=$(call pnr_top,$*) PNR_BLOCK=$* PNR_NETLIST=$(abspath $(SYN_DIR)/$(call pnr_build,$*)/$*/netlist.v) \
	  POST_FINAL_REPORT_TCL=$(HRM_ROOT)/pnr/signoff.tcl NUM_CORES=$(PNR_CORES) $(LAYOUT_ARGS) \
	  finish > $(PNR_DIR)/$*/flow.log 2>&1 || echo "flow stopped, see $(PNR_DIR)/$*/flow.log" > $(PNR_DIR)/$*/flow.err
	@pnr/check.py $(PNR_DIR)/$* $* > $@ || true
	@[ ! -f $(PNR_DIR)/$*/flow.err ] || cat $(PNR_DIR)/$*/flow.err >> $@
	@cat $@

# -----------------------------------------------------------------------------
# Equivalence of each routed netlist with its RTL
# -----------------------------------------------------------------------------

.PHONY: equiv
equiv: $(foreach b,$(PNR_BLOCKS),equiv-$(call pnr_build,$(b))-$(b))
	@cat $(foreach b,$(PNR_BLOCKS),$(PNR_DIR)/$(b)/equiv/verdict.line) > $(PNR_DIR)/equiv.txt; \
	  cat $(PNR_DIR)/equiv.txt; ! grep -qv ' equivalent$$' $(PNR_DIR)/equiv.txt

# One block as equiv-BUILD-BLOCK; the stages of its synthesis guide the proof
equiv-%: FORCE
	@mkdir -p $(PNR_DIR)/$(syn_block)/equiv
	@$(EQUIV_BLOCK) $(PNR_DIR)/$(syn_block)/equiv $(call pnr_top,$(syn_block)) $(syn_files) \
	  $(PNR_DIR)/$(syn_block)/results/asap7/$(syn_block)/base/6_final.v $(SYN_DIR)/$(syn_build)/$(syn_block)/stages \
	  $(filter $(addsuffix =%,$(syn_uses)),$(SYN_PARAMS_$(syn_build))) $(SYN_MORE_$(syn_block)) \
	  > /dev/null 2>&1; \
	  echo "$(syn_block) $$(cat $(PNR_DIR)/$(syn_block)/equiv/verdict.txt 2>/dev/null || echo 'not run')" \
	  > $(PNR_DIR)/$(syn_block)/equiv/verdict.line; cat $(PNR_DIR)/$(syn_block)/equiv/verdict.line

# -----------------------------------------------------------------------------
# Synthesized netlist of the whole block in the simulator, from X
# -----------------------------------------------------------------------------

ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
                    $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_CASE ?= smoke_4state

.PHONY: gate
gate:
	@mkdir -p $(BUILD)/gate
	@[ -f $(SYN_DIR)/pnr/top/netlist.v ] || $(MAKE) --no-print-directory synth-pnr-top
	@echo "gate $(GATE_CASE)"
	@$(SIM_RUN) -f dv/gate/gate.f $(abspath $(SYN_DIR)/pnr/top/netlist.v) $(ASAP7_CELL_MODELS) \
	  -f dv/tests/cases/$(GATE_CASE).args $(SIM_GATE) $(SIM_TOP) tb $(SIM_SEED) $(SEED) \
	  > $(BUILD)/gate/$(GATE_CASE).log 2>&1; echo "exit $$?" >> $(BUILD)/gate/$(GATE_CASE).log
	@grep -q '^exit 0$$' $(BUILD)/gate/$(GATE_CASE).log && grep -q 'TEST PASSED' $(BUILD)/gate/$(GATE_CASE).log && \
	  ! grep -q 'TEST FAILED' $(BUILD)/gate/$(GATE_CASE).log && echo "gate $(GATE_CASE): passed" || \
	  { echo "gate $(GATE_CASE): failed, see $(BUILD)/gate/$(GATE_CASE).log"; exit 1; }

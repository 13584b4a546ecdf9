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
# the goals. A netlist with its stages that is newer than every RTL file is
# laid out again as it is. A block that fails in the flow is listed as
# missed. The stock flow runs its stages one at a time, since it breaks
# under make's jobs.
$(PNR_DIR)/%/check.txt: FORCE
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*
	@echo "layout $*"
	@{ git log -1 --format=%h --abbrev=12 -- rtl; git status --porcelain --untracked-files=no rtl | grep -q . && echo "with RTL changes"; } \
	  > $(PNR_DIR)/$*/commit.txt 2>&1 || true
	@syn=$(SYN_DIR)/$(call pnr_build,$*)/$*; \
	if [ -f $$syn/netlist.v ] && [ -d $$syn/stages ] && [ -f $$syn/summary.txt ] && \
	   [ -z "$$(find rtl -newer $$syn/netlist.v -name '*.sv*' | head -n 1)" ]; then \
	  cp $$syn/summary.txt $(PNR_DIR)/$*/synth.txt; \
	else \
	  $(MAKE) --no-print-directory synth-$(call pnr_build,$*)-$* SYNTH_STAGES=$(abspath $(SYN_DIR)/$(call pnr_build,$*)/$*/stages) \
	    > $(PNR_DIR)/$*/synth.txt 2>&1 || true; \
	fi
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
	@$(syn_known)mkdir -p $(PNR_DIR)/$(syn_block)/equiv
	@$(EQUIV_BLOCK) $(PNR_DIR)/$(syn_block)/equiv $(call pnr_top,$(syn_block)) $(syn_files) \
	  $(PNR_DIR)/$(syn_block)/results/asap7/$(syn_block)/base/6_final.v $(SYN_DIR)/$(syn_build)/$(syn_block)/stages \
	  $(syn_params) \
	  > /dev/null 2>&1; \
	  echo "$(syn_block) $$(cat $(PNR_DIR)/$(syn_block)/equiv/verdict.txt 2>/dev/null || echo 'not run')" \
	  > $(PNR_DIR)/$(syn_block)/equiv/verdict.line; cat $(PNR_DIR)/$(syn_block)/equiv/verdict.line

# -----------------------------------------------------------------------------
# Synthesized netlist of the whole block in the simulator, from X
# -----------------------------------------------------------------------------

ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
                    $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_CASE    ?= smoke_4state
GATE_NETLIST  = $(SYN_DIR)/pnr/top/netlist.v
GATE_LOG      = $(BUILD)/gate/$(GATE_CASE).log

# The netlist is synthesized again when any RTL file is newer. The run is
# four-state with no random start, so every register starts at X, and it
# passes on the case's closing line and one reset check line from each end.
.PHONY: gate
gate:
	@mkdir -p $(BUILD)/gate
	@if [ ! -f $(GATE_NETLIST) ] || [ -n "$$(find rtl -newer $(GATE_NETLIST) -name '*.sv*' | head -n 1)" ]; then \
	  $(MAKE) --no-print-directory synth-pnr-top || exit 1; fi
	@echo "gate $(GATE_CASE)"
	@$(SIM_RUN) -f dv/gate/gate.f $(abspath $(GATE_NETLIST)) $(ASAP7_CELL_MODELS) \
	  -f dv/tests/cases/$(GATE_CASE).args $(SIM_GATE) $(SIM_TOP) tb $(SIM_SEED) $(SEED) \
	  > $(GATE_LOG) 2>&1; echo "exit $$?" >> $(GATE_LOG)
	@grep -q '^exit 0$$' $(GATE_LOG) && grep -q '^TEST PASSED' $(GATE_LOG) && \
	  ! grep -q 'TEST FAILED' $(GATE_LOG) && [ "$$(grep -c '^reset check: end [01], .* known' $(GATE_LOG))" -eq 2 ] && \
	  { grep '^reset check' $(GATE_LOG); echo "gate $(GATE_CASE): passed"; } || \
	  { echo "gate $(GATE_CASE): failed, see $(GATE_LOG)"; exit 1; }

# The same run on a copy of the netlist whose s_axil_bvalid_o register has
# its reset tied off. It passes when the reset check fails on that copy.
GATE_FAULT_FLOP ?= u_regs.b_valid_q
GATE_FAULT_DIR   = $(BUILD)/gate/fault

.PHONY: gate-fault
gate-fault:
	@[ -f $(GATE_NETLIST) ] || { echo "gate-fault: no netlist, run make gate first"; exit 1; }
	@mkdir -p $(GATE_FAULT_DIR)
	@awk -v flop='$(GATE_FAULT_FLOP)' -f dv/gate/drop_reset.awk $(GATE_NETLIST) > $(GATE_FAULT_DIR)/netlist.v
	@! $(MAKE) --no-print-directory gate GATE_NETLIST=$(GATE_FAULT_DIR)/netlist.v \
	  GATE_LOG=$(GATE_FAULT_DIR)/$(GATE_CASE).log > $(GATE_FAULT_DIR)/make.log 2>&1 || \
	  { echo "gate-fault: the run on the faulty copy passed"; exit 1; }
	@grep -q 'ERROR: reset check: end 0 control outputs unknown' $(GATE_FAULT_DIR)/$(GATE_CASE).log || \
	  { echo "gate-fault: the reset check did not fire, see $(GATE_FAULT_DIR)/$(GATE_CASE).log"; exit 1; }
	@grep -m 2 'ERROR: reset check' $(GATE_FAULT_DIR)/$(GATE_CASE).log
	@echo "gate-fault: reset of $(GATE_FAULT_FLOP) tied off, caught"

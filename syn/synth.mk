# =============================================================================
# synth.mk : synthesis and timing of each unit and both builds
# =============================================================================

include tools/synth.mk

comma := ,
SYN_DIR = $(BUILD)/synth
SYN_PARAMS_small := NUM_CONN=1024 POOL=1024 DATA_WIN=128 REQ_WIN=32 DATA_W=256 MTU=9216 READ_CREDIT_B=24576 READ_BURSTS=128 TGT_SLOTS=64
SYN_PARAMS_large := NUM_CONN=16384 POOL=4096 DATA_WIN=256 REQ_WIN=64 DATA_W=1024 MTU=9216 READ_CREDIT_B=98304 READ_BURSTS=320 TGT_SLOTS=64
# Setup margin in picoseconds: a tenth of the period is kept for layout
SYN_MARGIN ?= 188
# Reduced sizes for layout, used by synth-pnr-BLOCK and make pnr
SYN_PARAMS_pnr   := NUM_CONN=64 POOL=64 DATA_WIN=64 REQ_WIN=32 DATA_W=256 MTU=2048 READ_CREDIT_B=32768 READ_BURSTS=64 TGT_SLOTS=64
# Units with the top-level parameters each takes, then those the top level derives
SYN_UNITS := ctx_tx:NUM_CONN ctx_rx:NUM_CONN desc_store:POOL timer_mgr:NUM_CONN,POOL init_tl:NUM_CONN,POOL,DATA_W,MTU \
  tx_sched:NUM_CONN,POOL tx_fmt:POOL,DATA_W,MTU,READ_CREDIT_B,READ_BURSTS rx_parse:NUM_CONN,DATA_WIN,REQ_WIN,DATA_W,MTU,TGT_SLOTS \
  tgt_tl:NUM_CONN,POOL,DATA_WIN,REQ_WIN,DATA_W,TGT_SLOTS ack_gen:NUM_CONN,DATA_WIN,REQ_WIN \
  ack_proc:NUM_CONN,POOL,DATA_WIN,REQ_WIN rue:NUM_CONN regs:NUM_CONN,POOL,DATA_WIN,REQ_WIN,DATA_W,MTU
SYN_MORE_ctx_tx = 'WIDTH=$$bits(hrm_pkg::tx_ctx_t)' NUM_CLIENTS=5 LOCK_SLOTS=8
SYN_MORE_ctx_rx = 'WIDTH=hrm_pkg::rx_word_bits($(call syn_value,REQ_WIN),$(call syn_value,DATA_WIN))' NUM_CLIENTS=4
SYN_MORE_regs   = STAT_SRCS=7 ERR_SRCS=3
SYN_BLOCKS := $(foreach u,$(SYN_UNITS),$(firstword $(subst :, ,$(u)))) top
syn_build = $(word 1,$(subst -, ,$*))
syn_block = $(word 2,$(subst -, ,$*))
syn_value = $(patsubst $(1)=%,%,$(filter $(1)=%,$(SYN_PARAMS_$(syn_build))))
syn_all   = NUM_CONN POOL DATA_WIN REQ_WIN DATA_W MTU READ_CREDIT_B READ_BURSTS TGT_SLOTS
syn_uses  = $(if $(filter pnr-top,$(syn_build)-$(syn_block)),$(syn_all),$(subst $(comma), ,$(patsubst $(syn_block):%,%,$(filter $(syn_block):%,$(SYN_UNITS)))))
# The shipped builds have their own tops; the reduced one sets hrm_top's parameters
syn_top   = $(if $(filter top,$(syn_block)),$(if $(filter pnr,$(syn_build)),hrm_top,hrm_top_$(syn_build)),$(if $(filter ctx_%,$(syn_block)),hrm_ctx_store,hrm_$(syn_block)))
syn_files = $(HRM_ROOT)/rtl/$(if $(filter top,$(syn_block)),$(if $(filter pnr,$(syn_build)),hrm_core.f,hrm_$(syn_build).f),hrm_core.f)

.PHONY: synth $(addprefix synth-,$(BUILDS))
synth:
	@status=0; for b in $(BUILDS); do $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-$$b || status=1; done; exit $$status

# Every block of one build, then its table; a failed block fails the target
$(addprefix synth-,$(BUILDS)): synth-%:
	@status=0; for b in $(SYN_BLOCKS); do $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-$*-$$b || status=1; done; \
	{ echo "$(SYNTH_HEADER)"; for b in $(SYN_BLOCKS); do cat $(SYN_DIR)/$*/$$b/summary.txt; done; } > $(SYN_DIR)/$*/summary.txt; \
	cat $(SYN_DIR)/$*/summary.txt; exit $$status

# One block of one build, as synth-BUILD-BLOCK
synth-%: FORCE
	@SYNTH_SETUP_MARGIN=$(SYN_MARGIN) $(SYNTH_BLOCK) $(SYN_DIR)/$(syn_build)/$(syn_block) $(syn_build)-$(syn_block) $(syn_top) $(syn_files) \
	  $(HRM_ROOT)/syn/constraints.sdc $(filter $(addsuffix =%,$(syn_uses)),$(SYN_PARAMS_$(syn_build))) $(SYN_MORE_$(syn_block))

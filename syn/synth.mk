# =============================================================================
# synth.mk : synthesis and timing of each unit and both builds
# =============================================================================

include tools/synth.mk

SYN_DIR = $(BUILD)/synth
# Setup margin in picoseconds: a tenth of the period is kept for layout
SYN_MARGIN ?= 188
# Reduced sizes for layout, used by synth-pnr-BLOCK and make pnr
SYN_PARAMS_pnr := NUM_CONN=64 POOL=64 DATA_WIN=64 REQ_WIN=32 DATA_W=256 MTU=2048 READ_CREDIT_B=32768 READ_BURSTS=64 TGT_SLOTS=64

# -----------------------------------------------------------------------------
# Unit parameters
# -----------------------------------------------------------------------------

# Every unit is built with the parameters that hrm_top gives its instance,
# read from rtl/top for the shipped builds and from SYN_PARAMS_pnr for the
# reduced one. The include is made again whenever the top level changes.
SYN_UNIT_PARAMS = $(SYN_DIR)/unit_params.mk

$(SYN_UNIT_PARAMS): syn/unit_params.py syn/synth.mk $(wildcard rtl/top/hrm_top*.sv)
	@mkdir -p $(@D)
	@syn/unit_params.py rtl/top $(SYN_PARAMS_pnr) > $@.new && mv $@.new $@

-include $(SYN_UNIT_PARAMS)

SYN_BLOCKS := $(SYN_UNITS) top
syn_build  = $(word 1,$(subst -, ,$*))
syn_block  = $(word 2,$(subst -, ,$*))
# The shipped builds have their own tops; the reduced one sets hrm_top's parameters
syn_params = $(if $(filter top,$(syn_block)),$(if $(filter pnr,$(syn_build)),$(SYN_TOP_PARAMS_pnr)),$(SYN_PARAMS_$(syn_build)_$(syn_block)))
syn_known  = $(if $(filter top,$(syn_block))$(filter $(syn_block),$(SYN_UNITS)),,$(error no unit $(syn_block) in $(SYN_UNIT_PARAMS)))
syn_top    = $(if $(filter top,$(syn_block)),$(if $(filter pnr,$(syn_build)),hrm_top,hrm_top_$(syn_build)),$(if $(filter ctx_%,$(syn_block)),hrm_ctx_store,hrm_$(syn_block)))
syn_files  = $(HRM_ROOT)/rtl/$(if $(filter top,$(syn_block)),$(if $(filter pnr,$(syn_build)),hrm_core.f,hrm_$(syn_build).f),hrm_core.f)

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
	@$(syn_known)SYNTH_SETUP_MARGIN=$(SYN_MARGIN) $(SYNTH_BLOCK) $(SYN_DIR)/$(syn_build)/$(syn_block) $(syn_build)-$(syn_block) $(syn_top) $(syn_files) \
	  $(HRM_ROOT)/syn/constraints.sdc $(syn_params)

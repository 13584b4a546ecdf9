# =============================================================================
# pnr.mk : layout tool that runs the stock flow
# =============================================================================

# laypnr takes OpenROAD's commands and variables, so the stock flow runs on it
LAYOUT      ?= laypnr
LAYOUT_ARGS  = OPENROAD_EXE=$(shell command -v $(LAYOUT))

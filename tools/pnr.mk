# =============================================================================
# pnr.mk : layout tool that runs the stock flow
# =============================================================================

# laypnr takes OpenROAD's commands and variables, so the stock flow runs on it
LAYOUT      ?= laypnr
# The port budgets count from the edge at the neighbouring registers, so the
# virtual clock of the ports follows the clock tree
LAYOUT_ARGS  = OPENROAD_EXE=$(shell command -v $(LAYOUT)) PNR_ALIGN_VIRTUAL_CLOCKS=1

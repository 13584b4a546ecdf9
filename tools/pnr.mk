# =============================================================================
# pnr.mk : layout tool that runs the stock flow
# =============================================================================

# laypnr takes OpenROAD's commands and variables, so the stock flow runs on it
LAYOUT      ?= laypnr
# The port budgets count from the edge at the neighbouring registers, so the
# virtual clock of the ports follows the clock tree. The hook runs before
# each step, since the variable alone left the latency at 0 in the logs.
LAYOUT_ALIGN = $(HRM_ROOT)/tools/pnr_align.tcl
LAYOUT_ARGS  = OPENROAD_EXE=$(shell command -v $(LAYOUT)) PNR_ALIGN_VIRTUAL_CLOCKS=1 \
               PRE_FLOORPLAN_TCL=$(LAYOUT_ALIGN) PRE_GLOBAL_PLACE_TCL=$(LAYOUT_ALIGN) \
               PRE_RESIZE_TCL=$(LAYOUT_ALIGN) PRE_CTS_TCL=$(LAYOUT_ALIGN) \
               PRE_GLOBAL_ROUTE_TCL=$(LAYOUT_ALIGN) PRE_DETAIL_ROUTE_TCL=$(LAYOUT_ALIGN) \
               PRE_FINAL_REPORT_TCL=$(LAYOUT_ALIGN)

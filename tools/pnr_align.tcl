# =============================================================================
# pnr_align.tcl : virtual clock of the port budgets follows the clock tree
# =============================================================================

# The flow's own variable for this is not read by its step scripts, so the
# command is given at the start of each step. It is kept in the database,
# and a second call changes nothing.
align_virtual_clocks -follow

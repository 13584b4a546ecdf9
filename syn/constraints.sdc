# =============================================================================
# constraints.sdc : core clock and port budgets
# =============================================================================

# The ASAP7 libraries count time in picoseconds and load in femtofarads

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clk_period   1876.0
set clk_port     [get_ports clk_i]

create_clock -name clk -period $clk_period $clk_port

# Port budgets count from the edge at the neighbouring registers, which sit
# on the same clock tree, so they are given against a virtual clock
create_clock -name clk_io -period $clk_period

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

# Share of the period spent outside the block, before inputs and after outputs
set in_max_share  0.30
set in_min_share  0.05
set out_max_share 0.30
set out_min_share 0.00

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk_io -max [expr {$in_max_share * $clk_period}]  $data_inputs
set_input_delay  -clock clk_io -min [expr {$in_min_share * $clk_period}]  $data_inputs
set_output_delay -clock clk_io -max [expr {$out_max_share * $clk_period}] [all_outputs]
set_output_delay -clock clk_io -min [expr {$out_min_share * $clk_period}] [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

# The reset input is asserted asynchronously and released through the
# reset synchronizer, so no path from the port is timed. Its tree is built
# in layout, so its recovery checks count only there.
set_false_path -from [get_ports rst_ni]

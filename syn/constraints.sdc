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
# Clock uncertainty
# -----------------------------------------------------------------------------

# The clock source lies outside the block and has no specification yet, so
# 30 ps of cycle-to-cycle jitter (1.6% of the period) is assumed and must be
# confirmed against the PLL chosen. Setup adds 30 ps of margin for what the
# single timing view of the macros and the extraction leave out. Hold checks
# launch and capture on the same edge, so they carry the margin of 20 ps
# alone.
set clk_jitter        30.0
set clk_setup_margin  30.0
set clk_hold_margin   20.0

# Synthesis keeps a further setup margin for layout, passed in the
# environment as SYNTH_SETUP_MARGIN, so its slack is what remains beyond it
set layout_margin     0.0
if {[info exists ::env(SYNTH_SETUP_MARGIN)] && $::env(SYNTH_SETUP_MARGIN) ne ""} {
  set layout_margin $::env(SYNTH_SETUP_MARGIN)
}

set_clock_uncertainty -setup [expr {$clk_jitter + $clk_setup_margin + $layout_margin}] [all_clocks]
set_clock_uncertainty -hold  $clk_hold_margin [all_clocks]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

# The name of the design is an object in one timer and a string in the other
set design_name [current_design]
if {![catch {get_name $design_name} name]} {
  set design_name $name
}

# At the top level the reset port is asserted asynchronously and released
# through the reset synchronizer, so no path from the port is timed. A unit
# takes the synchronized reset on rst_ni, which clears its flops directly,
# so recovery and removal from that port are timed against the port budget.
if {[string match hrm_top* $design_name]} {
  set_false_path -from [get_ports rst_ni]
}

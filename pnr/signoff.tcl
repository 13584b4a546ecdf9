# =============================================================================
# signoff.tcl : slack per corner and unrouted nets after the final report
# =============================================================================

# Lines of the form "signoff KEY VALUE" are read by check.py

set signoff_file $::env(REPORTS_DIR)/signoff.txt
set out [open $signoff_file w]

# -----------------------------------------------------------------------------
# Worst setup and hold slack at each corner
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack_scene [sta::find_scene $corner] max]
  set hold  [sta::worst_slack_scene [sta::find_scene $corner] min]
  puts $out [format "signoff setup_%s %.1f" $corner [sta::time_sta_ui $setup]]
  puts $out [format "signoff hold_%s %.1f" $corner [sta::time_sta_ui $hold]]
}

# -----------------------------------------------------------------------------
# Worst recovery and removal slack at each corner
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    set paths [find_timing_paths -scenes $corner -path_group asynchronous -path_delay $delay \
                 -group_path_count 1 -sort_by_slack]
    if {[llength $paths] > 0} {
      set slack [[lindex $paths 0] slack]
      puts $out [format "signoff %s_%s %.1f" $check $corner [sta::time_sta_ui $slack]]
    }
  }
}

# -----------------------------------------------------------------------------
# Signal nets with two or more pins and no wire
# -----------------------------------------------------------------------------

set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "signoff signal_nets $signal_nets"
puts $out "signoff unrouted_nets $unrouted"
close $out

# =============================================================================
# synth.tcl : gatesyn run of one block at the slow corner
# =============================================================================

# Arguments: output folder, top, file list, constraints, then NAME=VALUE
# parameters of the top
lassign $argv out_dir top file_list sdc_file
set params [lrange $argv 4 end]

if {$sdc_file eq ""} {
  puts stderr "usage: gatesyn synth.tcl OUT_DIR TOP FILE_LIST SDC \[NAME=VALUE ..\]"
  exit 2
}

file mkdir $out_dir

# -----------------------------------------------------------------------------
# Libraries: ASAP7 RVT at the slow corner, then the memory macros
# -----------------------------------------------------------------------------

if {[info exists env(FLOW_HOME)]} {
  set flow_home $env(FLOW_HOME)
} else {
  set flow_home /opt/orfs/flow
}
set platform_dir $flow_home/platforms/asap7
set lib_dir      $platform_dir/lib/NLDM

set cell_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
}

# The macros have one timing view, which stands for every corner
set macros {
  fakeregfile_128x64
  fakeregfile_64x64
  fakeregfile_32x46
  fakeram7_2048x39
  fakeram7_256x256
  fakeram7_256x32
  fakeram7_128x64
  fakeram7_64x256
  fakeram7_64x28
}

# The first library sets the time unit, so the cells come before the macros
foreach lib $cell_libs {
  read_liberty $lib_dir/$lib
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

read_lef -tech $platform_dir/lef/asap7_tech_1x_201209.lef
read_lef $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform_dir/lef/$macro.lef
}
flow_source $platform_dir/setRC.tcl

set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------

# File lists as the simulators take them: +incdir+, -f and ${NAME}. A line
# that names a .f file alone is read as a nested list too.
proc expand_env {text} {
  global env
  while {[regexp {\$\{(\w+)\}} $text match name]} {
    set text [string map [list $match $env($name)] $text]
  }
  return $text
}

proc read_file_list {path} {
  set files {}
  set dirs {}
  set fh [open $path r]
  foreach line [split [read $fh] "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim [expand_env $line]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^\+incdir\+(.+)$} $line -> dir]} {
      lappend dirs {*}[split [string trimright $dir +] +]
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested] || [regexp {^(\S+\.f)$} $line -> nested]} {
      lassign [read_file_list $nested] nested_files nested_dirs
      lappend files {*}$nested_files
      lappend dirs {*}$nested_dirs
    } else {
      lappend files $line
    }
  }
  close $fh
  return [list $files $dirs]
}

lassign [read_file_list $file_list] sources include_dirs

set rtl_args [list -top $top -define HRM_RAM_MACROS]
foreach dir [lsort -unique $include_dirs] {
  lappend rtl_args -include $dir
}
foreach param $params {
  lappend rtl_args -parameter $param
}
read_rtl {*}$rtl_args {*}$sources

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------

# Registers keep the polarity of the source for the equivalence check
set_design_rules -same_polarity

# Arrays over this size must sit behind the RAM wrappers. A larger limit
# lets a block that breaks the rule still be timed.
if {[info exists env(SYNTH_MEMORY_LIMIT)] && $env(SYNTH_MEMORY_LIMIT) ne ""} {
  set_memory_limit $env(SYNTH_MEMORY_LIMIT)
} else {
  set_memory_limit 4096
}
set_reset_inputs rst_ni
if {[info exists env(SYNTH_THREADS)] && $env(SYNTH_THREADS) ne ""} {
  set_thread_count $env(SYNTH_THREADS)
} else {
  set_thread_count 2
}

# Effort 2 (medium) unless SYNTH_EFFORT names another, up to 4
if {[info exists env(SYNTH_EFFORT)] && $env(SYNTH_EFFORT) ne ""} {
  set effort $env(SYNTH_EFFORT)
} else {
  set effort medium
}

# The constraints add SYNTH_SETUP_MARGIN of the environment to their own
# setup uncertainty. A set_clock_uncertainty here would replace theirs.
read_sdc $sdc_file

# The inner stages guide the equivalence check of the netlist and of its
# layout, and leave the netlist as it is
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  synthesize -effort $effort -stages $env(SYNTH_STAGES)
} else {
  synthesize -effort $effort
}

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------

write_netlist $out_dir/netlist.v
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_memories > $out_dir/memories.txt
report_cell_usage > $out_dir/cells.txt

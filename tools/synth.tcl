# =============================================================================
# synth.tcl : synthesis of the design or one unit
# =============================================================================

proc setting {name} {
  global env
  if {![info exists env($name)] || $env($name) eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 2
  }
  return $env($name)
}

# Plain file lists only, so a word the script does not know stops the run
proc read_file_list {path} {
  set files {}
  set handle [open $path r]
  while {[gets $handle line] >= 0} {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "-*" $line] || [string match "+*" $line]} {
      puts stderr "synth.tcl: $path: option not supported: $line"
      exit 2
    }
    lappend files $line
  }
  close $handle
  return $files
}

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
set top        [setting HDO_SYN_TOP]
set file_list  [setting HDO_SYN_FILE_LIST]
set sdc        [setting HDO_SYN_SDC]
set out_dir    [setting HDO_SYN_OUT]
set cell_libs  [setting HDO_SYN_CELL_LIBS]
set macro_libs [setting HDO_SYN_MACRO_LIBS]
set dont_use   [setting HDO_SYN_DONT_USE]
set defines    [setting HDO_SYN_DEFINES]
set reset      [setting HDO_SYN_RESET]
set threads    [setting HDO_SYN_THREADS]

# Inner stages guide the equivalence checker and leave the netlist unchanged
set stages_dir ""
if {[info exists env(HDO_SYN_STAGES)]} {
  set stages_dir $env(HDO_SYN_STAGES)
}

file mkdir $out_dir
set_thread_count $threads

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty $lib
}
set_dont_use $dont_use

# -----------------------------------------------------------------------------
# Design and constraints
# -----------------------------------------------------------------------------
set read_args [list -top $top]
foreach define $defines {
  lappend read_args -define $define
}
read_rtl {*}$read_args {*}[read_file_list $file_list]

if {$reset ne "none"} {
  set_reset_inputs $reset
}
# Units kept apart are built in place, with the ports of the text
if {[info exists env(HDO_SYN_KEEP)] && $env(HDO_SYN_KEEP) ne ""} {
  set_keep_hierarchy -in_place {*}$env(HDO_SYN_KEEP)
}
set_design_rules -same_polarity
read_sdc $sdc

# -----------------------------------------------------------------------------
# Build and reports
# -----------------------------------------------------------------------------
# Effort of the build, when a block asks for more than the default
set build_args {}
if {[info exists env(HDO_SYN_EFFORT)] && $env(HDO_SYN_EFFORT) ne ""} {
  lappend build_args -effort $env(HDO_SYN_EFFORT)
}
if {$stages_dir ne ""} {
  lappend build_args -stages $stages_dir
}
synthesize {*}$build_args

report_results > $out_dir/results.txt
report_checks -path_count 4 > $out_dir/paths.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_self_check > $out_dir/self_check.txt
write_netlist $out_dir/$top.v

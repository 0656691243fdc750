# =============================================================================
# synth.tcl : gatesyn run of one unit at the slow corner
# =============================================================================
# Words: TOP OUT_DIR FILE_LIST SDC THREADS LIB...  (macro libraries last)

lassign $argv top out_dir file_list sdc threads
set libs [lrange $argv 5 end]

# -----------------------------------------------------------------------------
# File list
# -----------------------------------------------------------------------------
proc read_file_list {path} {
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[string match "-f *" $line]} {
      lappend files {*}[read_file_list [string trim [string range $line 3 end]]]
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

# -----------------------------------------------------------------------------
# Libraries and sources
# -----------------------------------------------------------------------------
set_thread_count $threads
read_liberty {*}$libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Registers must hold the value of the source, never its complement, so that
# the equivalence check can pair them.
set_design_rules -same_polarity -no_loops

# Build buffer trees here rather than leave them to layout, so that the
# netlist's own timing report agrees with the estimate. Aim at 85% of the
# period, because report_checks on the unplaced netlist times register paths
# up to about 200 ps slower than the estimate that the build stops at.
set_layout_estimate -figures {hand_over 0 pin_trees 4 aim 0.85}

# Optional black boxes and top parameters, as words of the environment
set options {}
if {[info exists ::env(SYNTH_BLACKBOX)]} {
  foreach module $::env(SYNTH_BLACKBOX) {
    lappend options -blackbox $module
  }
}
if {[info exists ::env(SYNTH_PARAMS)]} {
  foreach setting $::env(SYNTH_PARAMS) {
    lappend options -parameter $setting
  }
}

set_reset_inputs rst_ni
read_rtl -top $top -ignore_assertions {*}$options {*}[read_file_list $file_list]
read_sdc $sdc

# -----------------------------------------------------------------------------
# Build and reports
# -----------------------------------------------------------------------------
synthesize -stages $out_dir/stages

report_results                    > $out_dir/results.rpt
report_design_area                > $out_dir/area.rpt
report_cell_usage                 > $out_dir/cells.rpt
report_worst_slack -max           > $out_dir/slack.rpt
report_checks -path_count 5       > $out_dir/paths.rpt

# Paths between registers alone, apart from the budgets at the ports
set launch  [all_registers -clock_pins]
set capture [all_registers -data_pins]
report_checks -path_count 5 -from $launch -to $capture > $out_dir/internal.rpt

# Every register endpoint that misses, one line each, so that the misses of a
# small module are not hidden behind those of a large one
report_checks -path_count 1000000 -format end -slack_max 0 -from $launch -to $capture \
  > $out_dir/internal_misses.rpt
report_checks -path_count 50 -format end > $out_dir/ends.rpt
report_estimate                   > $out_dir/estimate.rpt
report_memories                   > $out_dir/memories.rpt
report_self_check                 > $out_dir/self_check.rpt

write_netlist $out_dir/$top.v

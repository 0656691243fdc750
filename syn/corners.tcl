# =============================================================================
# corners.tcl : slack by corner and check, and unrouted nets
# =============================================================================

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Worst slack of a corner over some path groups, or none if no path is timed
proc group_slack {corner delay groups} {
  set worst none
  set ends [find_timing_paths -path_group $groups -path_delay $delay -corner $corner \
              -group_path_count 1]
  foreach end $ends {
    set slack [get_property $end slack]
    if {$worst eq "none" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

proc slack_text {slack} {
  if {$slack eq "none"} {
    return none
  }
  return [format "%.2f" $slack]
}

# Recovery and removal fall in the asynchronous group, setup and hold in the others
set async_groups {asynchronous}
set data_groups {}
foreach group [sta::path_group_names] {
  if {$group ni {asynchronous unconstrained}} {
    lappend data_groups $group
  }
}

puts $report "async_checks $::sta_recovery_removal_checks_enabled"

# -----------------------------------------------------------------------------
# Slack of each corner alone
# -----------------------------------------------------------------------------
foreach corner [sta::corners] {
  set name [$corner name]
  puts $report "corner $name setup [slack_text [group_slack $name max $data_groups]]"
  puts $report "corner $name hold [slack_text [group_slack $name min $data_groups]]"
  puts $report "corner $name recovery [slack_text [group_slack $name max $async_groups]]"
  puts $report "corner $name removal [slack_text [group_slack $name min $async_groups]]"

  # Worst path to a reset pin of each check, in full
  report_checks -path_group asynchronous -path_delay max -corner $name \
    > $::env(REPORTS_DIR)/6_recovery_$name.rpt
  report_checks -path_group asynchronous -path_delay min -corner $name \
    > $::env(REPORTS_DIR)/6_removal_$name.rpt
}

# -----------------------------------------------------------------------------
# Signal nets with two or more pins and no wire
# -----------------------------------------------------------------------------
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $signal_nets"
puts $report "unrouted $unrouted"
close $report

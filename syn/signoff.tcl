# figures for the layout table, after extraction of the routed design

# nets with two or more pins and no wire
proc unrouted_net_count {} {
  set count 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [lsearch {SIGNAL CLOCK RESET} [$net getSigType]] < 0} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins >= 2 && [$net getWire] eq "NULL"} {
      incr count
    }
  }
  return $count
}

set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]
foreach corner {WC BC} {
  puts $signoff "setup_slack_$corner [format %.2f [worst_slack -max -corner $corner]]"
  puts $signoff "hold_slack_$corner [format %.2f [worst_slack -min -corner $corner]]"
}
puts $signoff "unrouted_nets [unrouted_net_count]"
close $signoff

# worst paths of each check at each corner
foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -group_path_count 10 -format end > $::env(REPORTS_DIR)/6_setup_$corner.rpt
  report_checks -path_delay max -corner $corner -fields {input_pin} > $::env(REPORTS_DIR)/6_setup_${corner}_path.rpt
  report_checks -path_delay min -corner $corner -group_path_count 10 -format end > $::env(REPORTS_DIR)/6_hold_$corner.rpt
  report_checks -path_delay min -corner $corner -fields {input_pin} > $::env(REPORTS_DIR)/6_hold_${corner}_path.rpt
}

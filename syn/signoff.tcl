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
puts $signoff "setup_slack_WC [format %.2f [worst_slack -max -corner WC]]"
puts $signoff "hold_slack_BC [format %.2f [worst_slack -min -corner BC]]"
puts $signoff "setup_slack_BC [format %.2f [worst_slack -max -corner BC]]"
puts $signoff "hold_slack_WC [format %.2f [worst_slack -min -corner WC]]"
puts $signoff "unrouted_nets [unrouted_net_count]"
close $signoff

# worst paths of the two corners that sign-off counts
report_checks -path_delay max -corner WC -group_path_count 10 -format end > $::env(REPORTS_DIR)/6_setup_WC.rpt
report_checks -path_delay max -corner WC -fields {input_pin} > $::env(REPORTS_DIR)/6_setup_WC_path.rpt
report_checks -path_delay min -corner BC -group_path_count 10 -format end > $::env(REPORTS_DIR)/6_hold_BC.rpt

set report_file $::env(REPORTS_DIR)/unit_summary.rpt
set summary [open $report_file w]

# worst slack and total negative slack at each corner
foreach corner $::env(CORNERS) {
  foreach {check direction} {setup max hold min} {
    set worst [worst_slack -$direction -corner $corner]
    set total [total_negative_slack -$direction -corner $corner]
    puts $summary [format "slack %s %s worst %.1f total %.1f" $corner $check $worst $total]
  }
}

# signal nets with more than one pin and no routed wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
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
puts $summary "nets $signal_nets unrouted $unrouted"

puts $summary "instances [llength [[ord::get_db_block] getInsts]]"
puts $summary "end"
close $summary

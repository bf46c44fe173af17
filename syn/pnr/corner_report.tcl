# SLACK BY CORNER
# The flow's own report gives the worst slack over all corners, so each corner is written
# here for the layout check.
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check flag} {setup -max hold -min} {
    set worst [worst_slack $flag -corner $corner]
    set total [total_negative_slack $flag -corner $corner]
    puts $report [format "%s %s worst %.2f total %.2f" $corner $check $worst $total]
  }
}
close $report

# NETS WITHOUT WIRES
# A signal net with two or more pins and no wire was left open by the router.
set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL" || [$net isSpecial]} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] >= 2 && [$net getWire] eq "NULL"} {
    incr open_nets
  }
}
set report [open $::env(REPORTS_DIR)/6_corners.rpt a]
puts $report "open nets $open_nets"
close $report

# CLOCK INSERTION
# The fast corner's insertion sets the minimum port delays of the SDC. It is a figure for the
# reader, so a failure is written to the file and the run goes on.
set path $::env(REPORTS_DIR)/6_clock_latency.rpt
set report [open $path w]
close $report
foreach corner $::env(CORNERS) {
  set report [open $path a]
  puts $report "corner $corner"
  close $report
  if {[catch {report_clock_latency -include_internal_latency -scenes $corner >> $path} message]} {
    set report [open $path a]
    puts $report "report_clock_latency failed: $message"
    close $report
  }
}

# Setup and hold at each corner

# The final report gives each slack as the worst over all corners, so the
# layout sign-off reads this report instead.
set ::corner_report $::env(REPORTS_DIR)/6_corners.rpt
set channel [open $::corner_report w]
close $channel

proc corner_report_line { text } {
  set channel [open $::corner_report a]
  puts $channel $text
  close $channel
}

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    # Report the worst path of every group
    corner_report_line "@@worst $corner $check"
    report_checks -path_delay $delay -scenes $corner -format end \
      -group_path_count 1 -no_line_splits >> $::corner_report

    # List every failing endpoint
    corner_report_line "@@failing $corner $check"
    report_checks -path_delay $delay -scenes $corner -format end \
      -group_path_count 100000 -endpoint_path_count 1 -slack_max -0.001 \
      -no_line_splits >> $::corner_report
  }
}

# Count the nets that have pins to join and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL" && [$net getSigType] ne "CLOCK"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
corner_report_line "@@unrouted_nets $unrouted"
corner_report_line "@@end"

# worst setup and hold path per corner and the count of unrouted nets, read by pnr_report.py
set slack_report $::env(REPORTS_DIR)/pnr_slack.rpt
puts "Writing $slack_report"
file delete -force $slack_report

proc pnr_section {path title} {
  set handle [open $path a]
  puts $handle "=== $title ==="
  close $handle
}

foreach scene $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    pnr_section $slack_report "$check $scene"
    report_checks -path_delay $delay -scenes $scene -group_path_count 1 -endpoint_path_count 1 \
      -format end -digits 1 >> $slack_report
  }
}

# a net with two or more pins and no wire was never routed
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
pnr_section $slack_report "routing"
set handle [open $slack_report a]
puts $handle "unrouted nets $unrouted"
close $handle

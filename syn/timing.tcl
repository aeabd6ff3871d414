# Resets are not buffered until placement, so recovery and removal checks are left out here
# and only data pins are timed. The hook runs inside a procedure, hence the global names.
set ::sta_recovery_removal_checks_enabled 0

set timing_report $::env(REPORTS_DIR)/synth_timing.rpt
puts "Writing $timing_report"

# A wide bus repeats one path per bit, so many paths are needed to see ten distinct ones.
report_wns -max -digits 1 > $timing_report
report_tns -max -digits 1 >> $timing_report
report_worst_slack -max -digits 1 >> $timing_report
report_checks -path_delay max -scenes WC -group_path_count 1000 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 >> $timing_report

# one line per endpoint, so that report.py can give the worst slack of every unit
set endpoint_report $::env(REPORTS_DIR)/synth_endpoints.rpt
puts "Writing $endpoint_report"
report_checks -path_delay max -scenes WC -group_path_count 10000000 -endpoint_path_count 1 \
  -format end -digits 1 > $endpoint_report

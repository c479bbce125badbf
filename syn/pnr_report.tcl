# Worst setup and hold paths at both corners, after the flow's final extraction
foreach scene {WC BC} {
  set corner [string tolower $scene]
  report_checks -path_delay max -scenes $scene -format full_clock_expanded -digits 1 \
    > $::env(REPORTS_DIR)/6_setup_${corner}.rpt
  report_checks -path_delay min -scenes $scene -format full_clock_expanded -digits 1 \
    > $::env(REPORTS_DIR)/6_hold_${corner}.rpt
}

# CONSTRAINT CHECKS
# Unclocked registers, unconstrained endpoints, ports without delays and loops. The last
# line of the report says whether the check passed, so a report cut short does not read
# as a clean one.
set check_file $::env(REPORTS_DIR)/6_check_setup.rpt
set check_passed [check_setup -verbose > $check_file]
set check_out [open $check_file a]
puts $check_out "check_setup [expr {$check_passed ? {passed} : {failed}}]"
close $check_out

# Worst setup and hold paths at both corners, after the flow's final extraction
foreach scene {WC BC} {
  set corner [string tolower $scene]
  report_checks -path_delay max -scenes $scene -format full_clock_expanded -digits 1 \
    > $::env(REPORTS_DIR)/6_setup_${corner}.rpt
  report_checks -path_delay min -scenes $scene -format full_clock_expanded -digits 1 \
    > $::env(REPORTS_DIR)/6_hold_${corner}.rpt
}

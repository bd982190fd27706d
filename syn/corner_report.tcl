# worst setup and hold at each corner on the extracted wires
set corner_report $::env(REPORTS_DIR)/6_corners.rpt
file delete $corner_report
foreach corner $::env(CORNERS) {
  set label [open $corner_report a]
  puts $label "corner $corner"
  close $label
  report_checks -path_delay max -scenes $corner -group_path_count 1 -format end >> $corner_report
  report_checks -path_delay min -scenes $corner -group_path_count 1 -format end >> $corner_report
}
report_tns -max >> $corner_report
report_tns -min >> $corner_report

# ports without delays and untimed endpoints
check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay >> $corner_report

# Worst path per corner for the layout check, and the worst release of the reset

set signoff_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set reset_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach delay {max min} check {recovery removal} {
    with_output_to_variable paths {
      report_checks -path_delay $delay -corner $corner -group_path_count 1 -format end -digits 1
    }
    puts $signoff_file "corner $corner $delay"
    puts $signoff_file $paths
    with_output_to_variable paths {
      report_checks -path_delay $delay -corner $corner -to $reset_pins -group_path_count 1 \
        -format end -digits 1
    }
    puts $signoff_file "corner $corner $check"
    puts $signoff_file $paths
  }
}
with_output_to_variable area {report_design_area}
puts $signoff_file $area
close $signoff_file

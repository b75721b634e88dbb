# Libraries and timing reports shared by synth.tcl and timing.tcl

set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM

# The standard cells come first because the first library sets the units (ps). The macros have
# one typical view only, which we use at the slow corner too.
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$group
}
set macro_libs [lsort [glob $lib_dir/fakeram7_*.lib $lib_dir/fakeregfile_*.lib]]
read_liberty {*}$cell_libs
read_liberty {*}$macro_libs

# Timing reports of a linked or synthesized design, wns.rpt last so that it marks a finished run
proc write_timing_reports {out_dir} {
  report_checks -path_count 20 -group_path_count 20 -format full -digits 1 > $out_dir/timing.rpt
  report_checks -path_count 200 -format end > $out_dir/endpoints.rpt
  report_checks -from [all_registers] -to [all_registers] -path_count 20 -format full -digits 1 \
    > $out_dir/reg2reg.rpt
  report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/drv.rpt
  report_worst_slack -max > $out_dir/wns.rpt
  report_wns >> $out_dir/wns.rpt
  report_tns >> $out_dir/wns.rpt
}

# Synthesis of the switch or one of its units for the ASAP7 slow corner, run by gatesyn
#   gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR [THREADS] [BOXED_MODULES]

lassign $argv top file_list sdc_file out_dir threads boxed_modules
if {$threads eq ""} {
  set threads 4
}
set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
file mkdir $out_dir

# File list reader for +incdir+, +define+ and nested -f
set rtl_files {}
set rtl_options {}
proc read_file_list {path} {
  global rtl_files rtl_options
  set handle [open $path]
  set words [regsub -all {//[^\n]*|#[^\n]*} [read $handle] ""]
  close $handle
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      read_file_list [lindex $words $i]
    } elseif {[string match "+incdir+*" $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} {lappend rtl_options -include $dir}
      }
    } elseif {[string match "+define+*" $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} {lappend rtl_options -define $define}
      }
    } else {
      lappend rtl_files $word
    }
  }
}
read_file_list $file_list

# Libraries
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
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Design
set_thread_count $threads
foreach module $boxed_modules {
  lappend rtl_options -blackbox $module
}
read_rtl -top $top {*}$rtl_options $rtl_files
set_reset_inputs rst_ni
set_design_rules -same_polarity -no_loops
read_sdc $sdc_file

synthesize -effort medium -goal balanced -stages $out_dir/stages

# Results
write_netlist $out_dir/$top.v
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_memories > $out_dir/memories.rpt
report_worst_slack -max > $out_dir/wns.rpt
report_wns >> $out_dir/wns.rpt
report_tns >> $out_dir/wns.rpt
report_checks -path_count 20 -group_path_count 20 -format full -digits 1 > $out_dir/timing.rpt
report_checks -path_count 200 -format end > $out_dir/endpoints.rpt
report_checks -from [all_registers] -to [all_registers] -path_count 20 -format full -digits 1 \
  > $out_dir/reg2reg.rpt
report_estimate -path_count 10 > $out_dir/estimate.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/drv.rpt

# Synthesis of the switch or one of its units for the ASAP7 slow corner, run by gatesyn
#   gatesyn tools/synth.tcl TOP FILE_LIST SDC_FILES OUT_DIR [THREADS] [BOXED_MODULES]

lassign $argv top file_list sdc_files out_dir threads boxed_modules
if {$threads eq ""} {
  set threads 4
}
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
source [file join [file dirname [info script]] common.tcl]
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Design
set_thread_count $threads
foreach module $boxed_modules {
  lappend rtl_options -blackbox $module
}
read_rtl -top $top {*}$rtl_options $rtl_files
set_reset_inputs rst_ni
set_design_rules -same_polarity -no_loops
foreach sdc_file $sdc_files {
  read_sdc $sdc_file
}

synthesize -effort medium -goal balanced -stages $out_dir/stages

# Results, the netlist last so that a finished netlist means a finished run
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_memories > $out_dir/memories.rpt
report_estimate -path_count 10 > $out_dir/estimate.rpt
write_timing_reports $out_dir
write_netlist $out_dir/netlist.v

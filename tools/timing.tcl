# Switch-wide timing of unit netlists linked under the top netlist, run by gatesyn
#   gatesyn tools/timing.tcl TOP SDC_FILES OUT_DIR TOP_NETLIST UNIT_NETLIST..

lassign $argv top sdc_files out_dir top_netlist
set unit_netlists [lrange $argv 4 end]
file mkdir $out_dir

source [file join [file dirname [info script]] common.tcl]

# The unit netlists are built at their default parameters, so the parameters that the top gives
# its boxes are dropped. Only the route replicas differ from the default, by the port index that
# clears their own bit of a multicast mask, and each is timed with the netlist of port 0.
set handle [open $top_netlist]
set text [read $handle]
close $handle
set dropped [regsub -all -line {^(\s+\w+) #\([^()]*(?:\([^()]*\)[^()]*)*\)} $text {\1} text]
set handle [open $out_dir/top.v w]
puts -nonewline $handle $text
close $handle
unset text
puts "timing: parameters dropped from $dropped box instances"

read_verilog $out_dir/top.v {*}$unit_netlists
link_design -as_written $top
foreach sdc_file $sdc_files {
  read_sdc $sdc_file
}

# Slew and load limits are left out, since nets between units have no buffers yet
proc write_path_reports {out_dir} {
  report_checks -path_count 20 -group_path_count 20 -format full -digits 1 > $out_dir/timing.rpt
  report_checks -path_count 200 -format end > $out_dir/endpoints.rpt
  report_checks -from [all_registers] -to [all_registers] -path_count 20 -format full -digits 1 \
    > $out_dir/reg2reg.rpt
  report_worst_slack -max > $out_dir/wns.rpt
  report_wns >> $out_dir/wns.rpt
  report_tns >> $out_dir/wns.rpt
}

report_cell_usage > $out_dir/cells.rpt
write_path_reports $out_dir

# Top nets that one unit drives into many others have no buffer tree before layout, so the same
# reports are written again with those nets ideal. The truth lies between the two, and only the
# first counts as the switch's slack.
proc unit_of {pin} {
  if {[regexp {^((?:g_\w+\[\d+\]\.)?u_\w+)\.} [get_full_name $pin] -> unit]} {
    return $unit
  }
  return top
}

set broadcast {}
foreach net [get_nets *] {
  if {[get_property $net fanout] <= 64} {
    continue
  }
  set units {}
  set pins [$net pin_iterator]
  while {[$pins has_next]} {
    dict set units [unit_of [$pins next]] 1
  }
  $pins finish
  if {[dict size $units] > 1} {
    lappend broadcast $net
  }
}
puts "timing: [llength $broadcast] nets from one unit to others with a fan-out over 64"
set_ideal_net $broadcast
file mkdir $out_dir/ideal_broadcast
write_path_reports $out_dir/ideal_broadcast

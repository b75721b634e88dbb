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

# Nets between units
# Their buffers and wires belong to layout, so each net that joins two units, or a unit and the
# top's own logic, gets an ideal driver, and every path from it into another unit takes the wire
# share of the period as a margin (syn/gd_budgets.tcl). Paths to loads in the driving unit keep
# their budget, and a path through two such nets takes the margin once.
source [file join [file dirname [lindex $sdc_files 0]] gd_budgets.tcl]
set wire_delay [expr {$wire_share * [get_property [get_clocks core_clk] period] / 100.0}]

proc unit_of {name} {
  if {[regexp {^((?:g_\w+\[\d+\]\.)?u_\w+)\.} $name -> unit]} {
    return $unit
  }
  return top
}

set port_names {}
foreach port [concat [all_inputs] [all_outputs]] {
  dict set port_names [get_full_name $port] 1
}
set between {}
set far_pins {}
foreach net [get_nets *] {
  set source {}
  set loads {}
  set pins [$net pin_iterator]
  while {[$pins has_next]} {
    set pin [$pins next]
    set name [get_full_name $pin]
    if {[dict exists $port_names $name]} {
      set source {}
      break
    }
    if {[get_property $pin direction] eq "output"} {
      set source [unit_of $name]
    } else {
      lappend loads [unit_of $name] $pin
    }
  }
  $pins finish
  set far {}
  foreach {unit pin} $loads {
    if {$source ne "" && $unit ne $source} {
      lappend far $pin
    }
  }
  if {[llength $far]} {
    lappend between $net
    lappend far_pins {*}$far
  }
}
puts "timing: [llength $between] nets between units, with $wire_delay ps of wire to\
  [llength $far_pins] pins in other units"
set_ideal_network $between
set_path_margin $wire_delay -through $far_pins

# Slew and load limits are left out, since nets between units have no buffers yet
report_cell_usage > $out_dir/cells.rpt
report_checks -path_count 20 -group_path_count 20 -format full -digits 1 > $out_dir/timing.rpt
report_checks -path_count 200 -format end > $out_dir/endpoints.rpt
report_checks -from [all_registers] -to [all_registers] -path_count 20 -format full -digits 1 \
  > $out_dir/reg2reg.rpt
report_checks -to [all_registers -async_pins] -path_count 20 -format full -digits 1 \
  > $out_dir/recovery.rpt
report_worst_slack -max > $out_dir/wns.rpt
report_wns >> $out_dir/wns.rpt
report_tns >> $out_dir/wns.rpt

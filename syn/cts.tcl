# Port delays from our own clock tree, then timing repair

# Before the tree, the SDC counts every port between units from the ideal latency, which stands
# for our own tree. Now that the tree is built, these ports are timed from its real depth through
# reference pins, which follow the tree at each corner. An input arrives in its budget after the
# clock of our middle flip-flop and can change tree_skew before our earliest flip-flop's clock. An
# output must reach its pin in its budget after the clock of the register that launches it, and
# must not change before tree_skew ahead of that clock. An output that no register drives through
# buffers alone is counted from our earliest flip-flop. External ports keep the SDC's figures.
source [file join [file dirname [info script]] gd_budgets.tcl]
source [file join [file dirname [info script]] gd_ports.tcl]

set_propagated_clock [all_clocks]
estimate_parasitics -placement

set clock [get_clocks core_clk]
set period [get_property $clock period]
set design [current_design]
set kinds {}
if {[dict exists $port_kind $design]} {
  set kinds [dict get $port_kind $design]
}

# Earliest and middle flip-flop of our own tree
# The macros are left out, because the tree reaches their clock pins far earlier than any
# flip-flop's and they say nothing of when another unit's registers are clocked. The middle
# flip-flop at WC stands for the depth of our own tree, which the top tree matches to the other
# units', and the earliest over both corners for the earliest change of an input.
set sequential [dict create]
set early_pin {}
set depths {}
foreach pin [all_registers -clock_pins] {
  set cell [get_cells -of_objects $pin]
  set type [get_property $cell ref_name]
  if {![dict exists $sequential $type]} {
    dict set sequential $type [get_property [get_lib_cells -of_objects $cell] is_sequential]
  }
  if {![dict get $sequential $type]} {
    continue
  }
  set early [get_property $pin arrival_min_rise]
  if {$early_pin eq "" || $early < $early_time} {
    set early_pin $pin
    set early_time $early
  }
  lappend depths [list [get_property $pin arrival_max_rise] $pin]
}
set depths [lsort -real -index 0 $depths]
lassign [lindex $depths [expr {[llength $depths] / 2}]] middle_time middle_pin
puts "cts.tcl: own tree from [format %.1f $early_time] ps at [get_full_name $early_pin],\
  middle [format %.1f $middle_time] ps at [get_full_name $middle_pin],\
  latest [format %.1f [lindex $depths end 0]] ps"

# Clock pin of the register behind an output, through buffers and inverters
set registers [dict create]
foreach cell [all_registers -cells] {
  dict set registers [get_full_name $cell] 1
}
proc launch_pin {port registers} {
  set net [get_nets -of_objects $port]
  for {set step 0} {$step < 32} {incr step} {
    set driver [get_pins -of_objects $net -filter "direction==output"]
    if {[llength $driver] != 1} {
      return {}
    }
    set cell [get_cells -of_objects $driver]
    if {[dict exists $registers [get_full_name $cell]]} {
      return [get_pins -of_objects $cell -filter "is_clock==1"]
    }
    set type [get_lib_cells -of_objects $cell]
    if {![get_property $type is_buffer] && ![get_property $type is_inverter]} {
      return {}
    }
    set net [get_nets -of_objects [get_pins -of_objects $cell -filter "direction==input"]]
  }
  return {}
}

# Ports between units by kind
proc between_units {ports kinds} {
  set groups [dict create]
  foreach port $ports {
    regsub {\[[0-9]+\]$} [get_full_name $port] {} base
    if {![dict exists $kinds $base]} {
      continue
    }
    set kind [dict get $kinds $base]
    if {$kind eq "external"} {
      continue
    }
    if {$base eq "rst_ni"} {
      set kind reset
    }
    dict lappend groups $kind $port
  }
  return $groups
}

dict for {kind ports} [between_units [all_inputs] $kinds] {
  set budget [expr {[lindex [dict get $share $kind] 0] * $period / 100.0}]
  unset_input_delay -clock $clock $ports
  set_input_delay -clock $clock -max $budget -reference_pin $middle_pin $ports
  set_input_delay -clock $clock -min [expr {-$tree_skew}] -reference_pin $early_pin $ports
  puts "cts.tcl: [llength $ports] $kind inputs"
}
set launched 0
dict for {kind ports} [between_units [all_outputs] $kinds] {
  set budget [expr {[lindex [dict get $share $kind] 1] * $period / 100.0}]
  unset_output_delay -clock $clock $ports
  set by_pin [dict create]
  foreach port $ports {
    set pin [launch_pin $port $registers]
    if {[llength $pin] == 1} {
      incr launched
    } else {
      set pin $early_pin
    }
    dict lappend by_pin $pin $port
  }
  dict for {pin group} $by_pin {
    set_output_delay -clock $clock -max $budget -reference_pin $pin $group
    set_output_delay -clock $clock -min $tree_skew -reference_pin $pin $group
  }
  puts "cts.tcl: [llength $ports] $kind outputs"
}
puts "cts.tcl: $launched outputs counted from their own register"

# Repair
# The flow's repair after the tree is skipped, so that it sees these delays. Units with a margin
# on hold take a second pass without the flow's cap of 20% of the instances, because their
# outputs can need several buffers each at BC.
repair_timing_helper
if {[info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) > 0} {
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
}
detailed_placement
check_placement -verbose

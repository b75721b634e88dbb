# Port delays from our own clock tree, then timing repair

# Before the tree, the SDC counts every port between units from the ideal latency, which stands
# for our own tree. Now that the tree is built, these ports are timed from its real depth through
# reference pins, which follow the tree at each corner. An input arrives in its budget after our
# latest register's clock and can change tree_skew before our earliest register's clock. An
# output must reach its pin in its budget after our earliest register's clock, and must not
# change before tree_skew ahead of it. External ports keep the SDC's figures.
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

# Earliest and latest register of our own tree, over both corners
set early_pin {}
set late_pin {}
foreach pin [all_registers -clock_pins] {
  set early [get_property $pin arrival_min_rise]
  set late [get_property $pin arrival_max_rise]
  if {$early_pin eq "" || $early < $early_time} {
    set early_pin $pin
    set early_time $early
  }
  if {$late_pin eq "" || $late > $late_time} {
    set late_pin $pin
    set late_time $late
  }
}
puts "cts.tcl: own tree from [format %.1f $early_time] ps at [get_full_name $early_pin]\
  to [format %.1f $late_time] ps at [get_full_name $late_pin]"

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
  set_input_delay -clock $clock -max $budget -reference_pin $late_pin $ports
  set_input_delay -clock $clock -min [expr {-$tree_skew}] -reference_pin $early_pin $ports
  puts "cts.tcl: [llength $ports] $kind inputs"
}
dict for {kind ports} [between_units [all_outputs] $kinds] {
  set budget [expr {[lindex [dict get $share $kind] 1] * $period / 100.0}]
  unset_output_delay -clock $clock $ports
  set_output_delay -clock $clock -max $budget -reference_pin $early_pin $ports
  set_output_delay -clock $clock -min $tree_skew -reference_pin $early_pin $ports
  puts "cts.tcl: [llength $ports] $kind outputs"
}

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

# Gaida-SW constraints, times in ps as in the ASAP7 libraries

# Core clock at 360 MHz
set clk_period 2778
create_clock -name core_clk -period $clk_period [get_ports clk_i]

# Budgets and port kinds
# syn/gd_port_kinds.py derives the kind of each unit port from the RTL. A port between units
# that leaves a register with no logic after it is a register port, any other port between units
# a combinational one, and a port that meets the link layer or the AXI4-Lite master is external.
# The flow copies this file before it reads it, so the two tables are also looked for in the
# design folder.
proc syn_file {name} {
  set path [file join [file dirname [info script]] $name]
  if {![file exists $path] && [info exists ::env(DESIGN_DIR)]} {
    set path [file join $::env(DESIGN_DIR) $name]
  }
  return $path
}
source [syn_file gd_budgets.tcl]
source [syn_file gd_ports.tcl]
set_clock_latency $tree_delay [get_clocks core_clk]

set design [current_design]
if {![catch {get_name $design} name]} {
  set design $name
}
set kinds {}
if {[dict exists $port_kind $design]} {
  set kinds [dict get $port_kind $design]
}

# Ports by kind and direction
proc group_ports {ports kinds} {
  set groups [dict create]
  foreach port $ports {
    set name [get_full_name $port]
    regsub {\[[0-9]+\]$} $name {} base
    if {$base eq "clk_i"} {
      continue
    }
    set kind external
    if {[dict exists $kinds $base]} {
      set kind [dict get $kinds $base]
    }
    if {$base eq "rst_ni" && $kind ne "external"} {
      set kind reset
    }
    dict lappend groups $kind $port
  }
  return $groups
}
set input_groups [group_ports [all_inputs] $kinds]
set output_groups [group_ports [all_outputs] $kinds]

# Input and output delays
# External ports keep their budget from the far side's tree at min and max. A port between
# units can change one clock-to-output after the launching register's clock, which is taken as
# tree_skew ahead of our own tree, and its output must not change before that time either.
dict for {kind inputs} $input_groups {
  set input_max [expr {[lindex [dict get $share $kind] 0] * $clk_period / 100.0 + $tree_delay}]
  if {$kind eq "external"} {
    set input_min [expr {$external_min_share * $clk_period / 100.0 + $tree_delay}]
  } else {
    set input_min [expr {$tree_delay - $tree_skew}]
  }
  set_input_delay -network_latency_included -clock core_clk -max $input_max $inputs
  set_input_delay -network_latency_included -clock core_clk -min $input_min $inputs
}
dict for {kind outputs} $output_groups {
  set output_max [expr {[lindex [dict get $share $kind] 1] * $clk_period / 100.0 - $tree_delay}]
  if {$kind eq "external"} {
    set output_min [expr {-$tree_delay}]
  } else {
    set output_min [expr {$tree_skew - $tree_delay}]
  }
  set_output_delay -network_latency_included -clock core_clk -max $output_max $outputs
  set_output_delay -network_latency_included -clock core_clk -min $output_min $outputs
}

# Asynchronous reset
# Only at the top, and in the synchronizer itself, is rst_ni the board's reset. It asserts
# asynchronously and is released through the two-register synchronizer, so its path into the
# synchronizer is not timed. In every unit rst_ni is the synchronized reset, whose release is
# timed for recovery and removal at every register.
if {[dict exists $input_groups external]} {
  foreach port [dict get $input_groups external] {
    if {[get_full_name $port] eq "rst_ni"} {
      set_false_path -from $port
    }
  }
}

# Port drive and load
set data_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni {clk_i rst_ni}} {
    lappend data_inputs $port
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

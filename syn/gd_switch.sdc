# Gaida-SW constraints, times in ps as in the ASAP7 libraries

# Core clock at 360 MHz
set clk_period 2778
create_clock -name core_clk -period $clk_period [get_ports clk_i]

# Port budgets
# The link layer and the AXI4-Lite master run on the same clock and are taken to drive from and
# sample into registers, so we give them 30% of the period on each side, and an input is taken
# to change no earlier than 15% of the period after the launching register's clock.
set in_max [expr {0.3 * $clk_period}]
set in_min [expr {0.15 * $clk_period}]
set out_max [expr {0.3 * $clk_period}]
set out_min 0

# Clock trees at the ports
# The registers that drive an input or take an output sit behind a clock tree of their own, in
# another unit or in the link layer and the AXI4-Lite master. We count the budgets from the edge
# as it reaches those registers, so an input changes tree_delay later than its budget says and an
# output is taken tree_delay later, at min and max alike. Without it the hold repair pads every
# input path by the whole insertion delay of our own tree. The same figure is the ideal latency of
# our own tree until the tree is built, so a path's budget before layout is as it was, though
# synthesis then takes this figure in place of its own estimate of the tree. The port delays are
# marked as holding that latency, so it is not added to them twice and stays in them once the
# clock is propagated. This holds for every unit and for the switch as a whole. The figure is the
# smaller insertion delay of the trees that the layouts of ibuf (which drives the crossbar) and tx
# (which takes from it) build at the slow corner, rounded down.
set tree_delay 230
set_clock_latency $tree_delay [get_clocks core_clk]

# The same file serves the units, so ports are found by direction rather than by name
set data_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni {clk_i rst_ni}} {
    lappend data_inputs $port
  }
}
set data_outputs [all_outputs]

set input_max [expr {$in_max + $tree_delay}]
set input_min [expr {$in_min + $tree_delay}]
set output_max [expr {$out_max - $tree_delay}]
set output_min [expr {$out_min - $tree_delay}]

set_input_delay -network_latency_included -clock core_clk -max $input_max $data_inputs
set_input_delay -network_latency_included -clock core_clk -min $input_min $data_inputs
set_output_delay -network_latency_included -clock core_clk -max $output_max $data_outputs
set_output_delay -network_latency_included -clock core_clk -min $output_min $data_outputs

set_input_delay -network_latency_included -clock core_clk -max $input_max [get_ports rst_ni]
set_input_delay -network_latency_included -clock core_clk -min $input_min [get_ports rst_ni]

# Asynchronous reset
# rst_ni only asserts asynchronously and is released through the two-register synchronizer, so
# its path into the synchronizer is not timed.
set_false_path -from [get_ports rst_ni]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

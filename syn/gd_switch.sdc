# Gaida-SW constraints, times in ps as in the ASAP7 libraries

# Core clock at 360 MHz
set clk_period 2778
create_clock -name core_clk -period $clk_period [get_ports clk_i]

# Port budgets
# The link layer and the AXI4-Lite master run on the same clock and are taken to drive from and
# sample into registers, so we give them 30% of the period on each side. Their launching
# registers sit behind a clock tree about as deep as ours, so an input is taken to change no
# earlier than 15% of the period after the edge at clk_i. With a smaller minimum the hold repair
# pads every input path by the whole insertion delay of our own tree.
set in_max [expr {0.3 * $clk_period}]
set in_min [expr {0.15 * $clk_period}]
set out_max [expr {0.3 * $clk_period}]
set out_min 0

# The same file serves the units, so ports are found by direction rather than by name
set data_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni {clk_i rst_ni}} {
    lappend data_inputs $port
  }
}
set data_outputs [all_outputs]

set_input_delay -clock core_clk -max $in_max $data_inputs
set_input_delay -clock core_clk -min $in_min $data_inputs
set_output_delay -clock core_clk -max $out_max $data_outputs
set_output_delay -clock core_clk -min $out_min $data_outputs

set_input_delay -clock core_clk -max $in_max [get_ports rst_ni]
set_input_delay -clock core_clk -min $in_min [get_ports rst_ni]

# Asynchronous reset
# rst_ni only asserts asynchronously and is released through the two-register synchronizer, so
# its path into the synchronizer is not timed.
set_false_path -from [get_ports rst_ni]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# Exceptions for timing before layout, read after gd_switch.sdc

# The reset tree is built in layout. Before that a single unbuffered net from the synchronizer
# (rst_n at the top, rst_ni in a unit) reaches every register, so we take that net as ideal.
# Recovery is then timed against the reset's budget at each unit's pin, and the tree's own delay
# is left to the layout runs. At the top rst_ni is the board's reset, whose path is not timed.
set design [current_design]
if {![catch {get_name $design} name]} {
  set design $name
}
if {$design eq "gd_switch"} {
  set_ideal_network [get_nets rst_n]
} else {
  set_ideal_network [get_ports rst_ni]
}

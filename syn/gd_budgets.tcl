# Port budgets and clock tree figures, read by the SDC and by the layout after the clock tree

# Clock trees
# Until layout builds our own tree, it takes tree_delay as its ideal latency. The link layer and
# the AXI4-Lite master clock their registers behind a tree of the same depth. The switch's top
# tree balances the units' insertion delays to within tree_skew, so a unit on the far side of a
# port between units is taken to clock as deep as our own tree, and tree_skew earlier when a
# port's earliest change is timed.
set tree_delay 230
set tree_skew 50

# Budgets by kind, in percent of the period: input delay, output delay
# A register port leaves 10% to the driving register and its pin buffer and 10% to the wire, and
# a combinational one splits the period as 45%, 10% of wire and 45%. The reset leaves the
# synchronizer at the top through a buffer tree across the die, which gets 20% in place of the
# wire's 10%. External ports change no earlier than external_min_share after the far side's clock.
set share {external {30 30} register {20 90} combinational {55 55} reset {30 90}}
set external_min_share 15

# Wire between units, taken on every net between units when the linked switch is timed
set wire_share 10

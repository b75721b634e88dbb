Implementation
==============

Units and connections
---------------------

``gd_switch`` connects the units as the table shows. A broadcast from one unit reaches every
instance named in the second column.


==================== ====================== ===================================================
from                 to                     signals
==================== ====================== ===================================================
rx                   ibuf                   flit writes, the charge of each packet, the charge
                                            of a packet dropped on arrival, to be returned,
                                            tokens taken and returned
ibuf                 rx                     room and spare reserve of each VL
rx                   route                  header
route                drop                   routing result
drop                 voq                    filtered routing result, HOQ discards, starving
                                            flags
voq                  drop                   queue heads and the entries behind them,
                                            head-of-line waits
ibuf                 voq                    header cell of each packet, departures
voq                  ibuf                   token returns
voq (request stage)  alloc                  unicast requests per output, multicast and
                                            discard requests, VL requests, starving flags,
                                            multicast candidate, discard marks, wanted outputs
alloc                voq of every input     credit per output and VL, link state, chosen VL,
                                            unicast holds, multicast reservation, dequeue,
                                            debit, outputs busy for the next slot
alloc                drop                   dequeue
alloc                route                  load figure of every output, link state
alloc                ibuf (read engine)     pending grant (valid, discard, copy mask)
ibuf                 ibuf of every input    outputs of the packet in service, end of a read
alloc                voq                    copy mask of the pending grant
voq                  ibuf (read engine)     descriptor of the granted head (cell, length, VL,
                                            bank)
ibuf                 xbar                   flits and issues
xbar                 tx                     flits and issues
alloc                tx (credit unit)       debit
tx (credit unit)     alloc                  credit available on each VL, room
tx (credit unit)     voq of every input     reach of each VL, the most a packet there can
                                            ever be charged
reconf               voq, alloc             gate of each output channel
reconf               tx                     token and start requests, port hold, target epoch
rx, voq, tx          reconf                 start tokens, processed channels, tokens and
                                            starts sent
reconf               rx, route, drop, voq,  state, with a copy of the bank register for each
                     alloc, csr             input port, one for alloc and one for csr
csr                  every unit             configuration, and the SL-to-VL map to route, voq
                                            and tx
csr                  route, reconf          forwarding table access, dependency masks
rx, drop, ibuf,      csr                    counter events and drop causes
alloc, tx
voq                  csr                    outputs left out of a multicast grant, from a
                                            register
rx, ibuf, voq,       csr                    empty flag of each unit, from a register
xbar, tx
==================== ====================== ===================================================

Every signal between voq and the allocator, and from the allocator to route, leaves its unit from
a register. The discard marks and the candidate's ready bit leave voq as a select of registers by
registers, so no path crosses voq, the allocator and route through more than that select.
csr ANDs the empty flags into its BANK_SWAP decision and hands the swap to reconf from a
register, and route copies FAULTY into a register before its adaptive choice reads it.

Synthesis
---------

``make synth`` synthesizes each unit at full size on its own, with one SDC file
(``syn/gd_switch.sdc``) for every unit and the exceptions before layout
(``syn/gd_switch_prelayout.sdc``), and then the top with every unit as a black box. It then links
the unit netlists under the top netlist and times the whole switch at the slow corner (see Linked
switch below). The full switch does not fit in one synthesis run on a 24 GB machine. The request stage (``gd_voq_req``)
is also synthesized alone, so that the cells of 16 request stages and the allocator can be checked
against their budget.

The SDC gives every unit the switch's port budgets, so a unit's paths from and to its ports are
estimates until the linked switch is timed.

=============================== =================================================
setting                         value
=============================== =================================================
clock                           2,778 ps (360 MHz)
ideal latency of the clock      230 ps until layout builds the tree
driving cell of every input     ``BUFx2_ASAP7_75t_R``
load of every output            2.0 fF
=============================== =================================================

Port budgets
~~~~~~~~~~~~

Every port of a unit is of one of the kinds below. Delays are shares of the period, counted from
the clock of the register that launches the signal, and every minimum delay is counted from the
earliest change of that register's output.

=============================== =========== ============ ===========
kind                            input (max) output (max) input (min)
=============================== =========== ============ ===========
external (link, AXI4-Lite)      30%         30%          15%
between units, from a register  20%         90%          0
between units, combinational    55%         55%          0
reset of a unit (``rst_ni``)    30%                      0
=============================== =========== ============ ===========

A register port leaves 10% of the period to the launching register and its pin buffer and 10% to
the wire, and a combinational crossing splits the period as 45%, 10% of wire and 45%. For
example, ibuf's ``rd_o`` must reach its pin 278 ps after ibuf's clock, and the crossbar has
2,222 ps from its ``rd_i`` pin to its first register stage.

``syn/gd_port_kinds.py`` reads the RTL with Yosys and writes the kind of every port to
``syn/gd_ports.tcl``, which the SDC reads. An input between units is a register port when every bit
that drives it leaves a register and crosses the top as plain wires. The test is made per bit, so
an input that takes only the registered fields of a mixed output is a register port. An output
takes the kind of its whole port. Any other port between units is a combinational crossing, and
each crossing is listed with its reason in ``syn/gd_crossings.txt``.
``make lint`` fails when the table or the list no longer matches the RTL, and ``make port-kinds``
writes the table again. A port that meets crossings of several kinds takes the largest delay
among them.

A path of logic through a unit from one combinational crossing to another has two budgets of 55%
around it, which leave less than nothing inside that unit. A register therefore ends each such
path. The crossbar registers the issue of each output after its select, csr registers the bank
swap, and csr takes the end of the initialization sweep into a register before a table access may
issue. The allocator shows its pending grant from a register, and each read engine takes it by the
allocator's own rule (Allocator, Holds and the late checks). For that every ibuf registers the
outputs of its packet in service, and each ibuf forms the outputs held past the cycle from every
input's mask and ``done_o``. The end of a read thus crosses once, on one net, from the ibuf that
ends its packet to the ibuf that takes a grant (``done_o`` to ``peer_done_i``), and again to the
allocator's registers (``done_o`` to ``done_i``). An OR of the masks in the top would put two nets
on that path where the budgets leave wire for one, so the OR sits in each ibuf.
``syn/gd_port_kinds.py`` traces the logic inside each unit from every crossing, and ``make lint``
fails on such a path unless ``syn/gd_crossings.txt`` lists it. None is listed.

The far side of an external port is taken to clock its registers behind a tree of 230 ps. The
far side of a port between units is taken to clock as deep as the unit's own tree, because the
switch's top tree balances the units' insertion delays to within 50 ps. An input between units
can therefore change 50 ps before the unit's own registers are clocked, and an output between
units must not change before that time. Before layout the unit's own tree is the ideal latency
of 230 ps, so these ports have a minimum input delay of 180 ps from the ideal edge. After the
clock tree is built they are timed from the tree itself (see Layout).

In every unit ``rst_ni`` is the synchronized reset from ``gd_rst_sync`` at the top, and its release
is timed for recovery and removal at every register. Its budget of 30% at the unit's pin leaves
20% of the period for the top's reset tree. Only where ``rst_ni`` is the board's reset, at the
top and in the synchronizer itself, is its path false. Before layout the reset net is taken as
ideal (``syn/gd_switch_prelayout.sdc``, which unit synthesis reads too), so recovery is timed
against the budget alone.

Linked switch
~~~~~~~~~~~~~

The switch-wide run gives every net between two units, or between a unit and the top's own
logic, an ideal driver and 10% of the period of wire, because the buffers and wires of these nets
belong to layout. It must show no negative slack, which checks that every port is of the kind
its budget says.

What each run checks:

============================== ======== =========================================== ===========
run                            corners  checks                                      fails on
============================== ======== =========================================== ===========
``make synth``, each unit      WC       setup, recovery (reset ideal)               nothing
``make synth``, linked switch  WC       setup, recovery                             setup
``make pnr``, each unit        WC, BC   setup, hold, recovery, removal              any of them
============================== ======== =========================================== ===========

Hold and removal are timed only in the unit layouts, where every port between units is checked on
both sides against the 50 ps of the top tree. The synthesis tool times no hold, and the layout
tool cannot give nets an ideal driver, so the linked switch is not timed for them.

Layout
------

``make pnr`` lays out all ten units at full size from one configuration (``syn/config.mk``) and
the same SDC, and proves each routed netlist equal to its RTL. A sub-make runs ``PNR_JOBS`` units
side by side, longest first, and starts each unit's proof when its layout has finished. A failed
unit does not stop the others, because the check reads every unit once all have ended. It fails
on an unrouted net, a router DRC violation, a negative setup, hold, recovery or removal slack at
the slow (WC) or fast (BC) corner, a clock period over 2778 ps, a port without both a minimum and
a maximum delay, a layout or proof that did not pass, a missing report, or a report line that it
cannot read. ``PNR_UNITS`` narrows the run (``make pnr PNR_UNITS=gd_rx``), and ``make pnr-gd_rx``
lays out and proves one unit without the check. The top's own logic (the reset synchronizer, the
credit clamps and the merge of drop causes, 2,275 cells in synthesis) and the reduced switch are
not laid out.

Floorplan
~~~~~~~~~

Most units get a die sized by area, with ``CORE_UTILIZATION`` of 25% (20% for ibuf and 28% for
the allocator). The crossbar, the register file, reconf, voq and drop have ports with far more
bits than their cell area gives edge for, so they are sized by their pins instead. We set
``DIE_AREA`` and ``CORE_AREA`` (core 5 um inside the die) and let the pin placer put pins one track
apart (``PLACE_PINS_ARGS``). With 48 nm tracks on M4 and M5 a square die of edge E has about
4E / 0.048 pin slots, and we pick E so that half to two thirds of them are used. M6 and M7 have
64 nm tracks, and with them a die has about 36.5 slots per um of edge instead of 20.8.

========= ========= ========== ==========
unit      die (um)  pin layers slots used
========= ========= ========== ==========
gd_xbar   440       M4 to M7   53%
gd_csr    420       M4, M5     56%
gd_reconf 400       M4, M5     53%
gd_voq    360       M4, M5     66%
gd_drop   310       M4, M5     58%
========= ========= ========== ==========

The allocator is sized by area at 28%, to keep the wires from its pins to its logic short, because
its worst paths start at inputs. Its ports would fill 75% of the M4 and M5 slots of its die, so its
pins also go on M6 and M7, one track apart, which fills the four layers to 43%. The die follows the
cell area, so the pin count must be checked against the slots again whenever the allocator's area
changes.

The allocator's core also stands 5 um inside its die. With the flow's margin of 1 um the rows,
their rails and the straps of the grid reach almost to the pins, and the router twice left a
short between two top-layer pins at the die edge (on M6 at 30% and on M7 at 28%). In the M7 case
a pin's wire ran 31 um along the edge on M6, within the 1 um strip, and then up onto the track of
a neighbouring pin. The 5 um band holds no cells and no straps, so the wires from
about 16 pins per um of edge can spread out on all four layers before they reach the rows.

Macros
~~~~~~

The macros of ibuf and voq are placed by hand (``syn/gd_ibuf_macros.tcl`` and
``syn/gd_voq_macros.tcl``, read through ``MACRO_PLACEMENT_TCL``). The M5 straps of the power grid
run over the macros in pairs every 5.4 um, and a pin edge close to a pair left hundreds of router
violations, so every pin edge lies half way between two pairs. In voq the pin edges also keep one
phase to the 48 nm M5 track grid, which repeats every 10.8 um, so its columns stand 32.4 um apart
and each pin edge lies 18 nm to the right of an M5 track. With a track over the 24 nm pins of a
column the router left over 500 violations there. Why that phase matters is not understood, so a
change to voq's pins or die must be laid out again before its placement is trusted.

Timing after the clock tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The flow's repair after the clock tree is skipped, and ``syn/cts.tcl`` runs in its place. It sets
the delays of the ports between units against clock pins of the unit's own tree, which serve as
reference pins, so that the delays follow the tree at each corner. An output must reach its pin
in its budget after the clock of the register that launches it, found through buffers and
inverters, and must not change before 50 ps ahead of that clock. An input arrives in its budget
after the clock of the flip-flop in the middle of the tree at WC, which stands for the tree depth
that the top tree matches, and can change 50 ps before the earliest flip-flop's clock. The
macros are left out of this choice, because the tree reaches their clock pins far earlier than
any flip-flop's (by 350 ps in ibuf). The reset is set in the same way with its own budget, and
external ports keep the SDC's figures. The hook then repairs setup and hold.

Note that the flow writes its report of the clock tree stage (``4_cts_final.rpt``) before the
hook runs, so that report times the tree without the repair and with the SDC's port delays. The
slack after the repair is the one in the hook's own log, and the report after global routing is
the first one that includes it.

Every unit repairs hold to a margin of 20 ps (40 ps for tx and ibuf), with a second pass without the
flow's cap of 20% of the instances, because detailed routing took up to 11 ps from what repair had
left at BC, and 26 ps in ibuf at the skid registers behind ``wr_i``. The flip-flops deep in a unit's
tree get hold buffers on their inputs, since an input can change 50 ps before the earliest flip-flop
is clocked.

The reset net reaches every register of a unit, so layout must buffer it as a tree. The flow's
repair of slew and load builds that tree, and the signoff report gives the worst recovery and
removal path at each corner, which the layout check reads.

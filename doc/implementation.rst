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
                                            debit
alloc                drop                   dequeue
alloc                route                  load figure of every output, link state
alloc                ibuf (read engine)     grant (valid, discard, copy mask)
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
csr ANDs the empty flags into a register of its own, and route copies FAULTY into a register
before its adaptive choice reads it.

Synthesis
---------

``make synth`` synthesizes each unit at full size on its own, with one SDC file
(``syn/gd_switch.sdc``) for every unit, and then the top with every unit as a black box. It then
links the unit netlists under the top netlist and times the whole switch at the slow corner, once
as built and once with the nets of more than 64 pins between units taken as ideal. The full
switch does not fit in one synthesis run on a 24 GB machine. The request stage (``gd_voq_req``)
is also synthesized alone, so that the cells of 16 request stages and the allocator can be checked
against their budget.

The SDC gives every unit the switch's port budgets, so a unit's paths from and to its ports are
estimates:

=============================== =================================================
setting                         value
=============================== =================================================
clock                           2,778 ps (360 MHz)
input delay, max and min        30% and 15% of the period, plus the tree figure
output delay, max and min       30% of the period and 0, less the tree figure
clock tree figure               230 ps
driving cell of every input     ``BUFx2_ASAP7_75t_R``
load of every output            2.0 fF
``rst_ni``                      false path into the reset synchronizer
=============================== =================================================

Clock tree figure
~~~~~~~~~~~~~~~~~

Every port of a unit faces registers of another unit, or of the link layer or AXI4-Lite master,
which sit behind a clock tree of their own. The SDC counts each port budget from the edge as it
reaches those registers, so it adds the tree figure to the input delays and takes it off the
output delays, at min and max alike, and marks the port delays as holding the clock's network
latency. The same figure is the ideal latency of the unit's own clock until its tree is built, so
every path keeps its budget before layout. The figure is the smaller of the insertion delays that
the layouts of ibuf and tx build at WC, on either side of the crossbar, rounded down to 10 ps.

Without it the crossbar's input minimum delay came before its own tree, and hold repair padded
every input path by the whole insertion delay. A unit whose own tree is shallower than the figure
gets hold buffers on its outputs instead, because they must not change before the taking unit's
registers are clocked.

Layout
------

``make pnr`` lays out the units of ``PNR_UNITS`` one by one at full size from one configuration
(``syn/config.mk``) and the same SDC, then proves each routed netlist equal to its RTL. Its check
fails on an unrouted net, a router DRC violation, a negative setup or hold slack at the slow (WC)
or fast (BC) corner, or a report line that it cannot read. The reduced switch is not laid out.

Floorplan
~~~~~~~~~

Most units get a die sized by area, with ``CORE_UTILIZATION`` of 25% (20% for ibuf and 30% for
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

The allocator is sized by area at 30%, to keep the wires from its pins to its logic short, because
its worst paths start at inputs. Its ports would fill nearly all the M4 and M5 slots of that die,
so its pins also go on M6 and M7, one track apart. The die follows the cell area, so the pin count
must be checked against the slots again whenever the allocator's area changes.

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

Hold repair
~~~~~~~~~~~

The clock trees of rx and tx are shallower than the tree figure, and the allocator's is shallower
at BC, so their outputs need the most hold buffers. For these units the configuration repairs hold to a margin (20 ps,
40 ps for tx, because detailed routing took more than 20 ps from it) and runs a second hold repair
without the flow's cap of 20% of the instances after the clock tree (``syn/hold.tcl``). The other
units repair hold with the flow's defaults.

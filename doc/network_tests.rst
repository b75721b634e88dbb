Network tests
=============

The network tests wire several switches of the network build (five ports, 64-byte flits, 128 cells,
four VLs) into a torus or mesh and replace the routing function while uniform traffic flows. They
run the five reconfiguration scenarios of Lysne et al., "Simple Deadlock-Free Dynamic Network
Reconfiguration", section 3.2 (Table 1).

Testbench
---------

Switch *s* sits at column ``s % W`` and row ``s / W`` of a W x W network, so switch 0 is the upper
left corner. Ports 0 to 3 lead east, west, south and north, and port 4 holds the host. Every host
has destination ID *s*, and every switch has a unicast entry for each host.

``dv/net/routes.py`` computes both routing functions of a scenario with NumPy, follows every
source and destination pair through the tables, builds the channel dependency graph on VL 0 and
fails if it holds a cycle. The dependency mask of an output channel is the set of input channels of
that switch (host port included) through which some path of Rold enters the switch and leaves on
that output channel. We run two active VLs. The NIC puts service level *sl* on VL ``sl % 2`` and
every SL-to-VL map keeps it there, so VL 1 carries the same routes and masks as VL 0. The generator
writes one case file a scenario into ``dv/tests/cases/`` and, with ``--check``, only compares them.

Up*/down* takes its link directions from a breadth-first search from the root. The up end of a
link is the switch with the lower (level, switch index). A switch that can reach the destination
over down links alone always does so, so a packet that has turned down never meets an entry that
sends it up again. Otherwise it goes up toward the neighbour with the shortest remaining legal path.
Ties go to the lowest port number. XY and YX are the usual dimension-order routes of a mesh.

``dv/net/tb_net.sv`` connects the switches port to port through wire models with a configurable
cable delay (8 cycles unless ``+CABLE`` says otherwise) and puts the testbench NIC model on every
host port. One firmware model per switch loads Rold over the AXI port and swaps it in with
BANK_SWAP. Traffic then starts, Rnew and the Rold masks are written into every switch, and
RECONF_START goes to one switch picked by the seed. Traffic continues until every switch has
raised RECONF_DONE and for 2,000 cycles after that, and then the network drains.

Every packet carries its source, a sequence number and the epoch of its host at injection, which
tells the function that must route it. The wire models watch every switch-to-switch link at the
sending pins.

Checks
------

====================================== ================================================================
invariant                              how it is checked
====================================== ================================================================
single function per packet             at every hop, the output port is the one the packet's own
                                       function gives at that switch, and at the end the packet is at
                                       its destination after exactly that function's hop count
old, token, new on every channel       on every link and host channel a packet of function *f* needs
                                       the channel at epoch *f*, a token must raise the epoch by one,
                                       and the port's start token must come first
exactly one token per channel          after the drain every active channel has carried one token and
                                       every port one start token
termination                            every switch raises RECONF_DONE within 20,000 cycles of the
                                       start (``+RECONF_LIMIT``), the watchdog (half that) stays
                                       quiet, and CNT_RECONF_DONE reads 1
credits                                every sender keeps the credit rule at its pins, no return goes
                                       below zero, and after the drain every link has all data and
                                       token credit home
delivery                               every packet leaves its destination host port exactly once,
                                       with its header (apart from the VL) and payload intact
order                                  packets of one source, destination and VL arrive in injection
                                       order, across the change of function
no drops                               every drop and error counter of every port reads zero
====================================== ================================================================

A run that checks nothing useful fails too: at least one old packet must be delivered after the
start and at least one new packet must be sent.

Scenarios
---------

====================== ============ =========================== ===========================
scenario               network      Rold                        Rnew
====================== ============ =========================== ===========================
``torus4_ud``          4 x 4 torus  up*/down*, root 0           up*/down*, root 10 (center)
``mesh4_ud``           4 x 4 mesh   up*/down*, root 0           up*/down*, root 15
``mesh8_ud``           8 x 8 mesh   up*/down*, root 0           up*/down*, root 63
``mesh4_xy_ud``        4 x 4 mesh   XY                          up*/down*, root 0
``mesh4_xy_yx``        4 x 4 mesh   XY                          YX
====================== ============ =========================== ===========================

A 4 x 4 torus has no single center switch, and we take switch 10 (column 2, row 2).

A mesh leaves ports open at its border. Their links never come up, so their input channels count
as processed from the start. Each mesh scenario also runs with ``+STUB_PORTS``, which puts an
idle NIC on every open port, so that every link of every switch is up. Such a NIC carries no
traffic and only answers the start token with its own tokens.

The network tests send unicast packets on deterministic VLs with every link up throughout. Multicast,
adaptive VLs, faulty outputs and links that go down during a reconfiguration are not exercised
here.

``make net`` runs the 4 x 4 scenarios and three heavier variants, and ``make net8`` runs the 8 x 8
mesh, which takes longer. Both first check that the case files match the generator. The heavier
variants offer 70% to 100% of the line rate, with cables of 0 or 20 cycles.

Results
-------

The figures below were measured with ``make net`` (the first ten runs) and ``make net8`` (the
8 x 8 runs), with the seeds of the test lists. The load is the share of the 200 Gb/s line rate
offered by every host. The reconfiguration time runs from the RECONF_START write to the last
RECONF_DONE. Run times are wall-clock with two simulations in parallel, so ``make net`` takes about
2.5 minutes and ``make net8`` about 3.5 minutes. Every run passed.

.. table:: Scenario results

   ========================= =============== ======= ============== ======== ========= =========
   run                       load            result  reconf cycles  packets  old late  run time
   ========================= =============== ======= ============== ======== ========= =========
   net_torus4_ud             30%, cable 8    PASS    262            7021     136       28 s
   net_mesh4_ud              30%, cable 8    PASS    311            7112     175       28 s
   net_mesh4_xy_ud           30%, cable 8    PASS    269            7001     165       32 s
   net_mesh4_xy_yx           30%, cable 8    PASS    269            6925     165       27 s
   net_mesh4_ud_stub         30%, cable 8    PASS    319            7036     159       23 s
   net_mesh4_xy_ud_stub      30%, cable 8    PASS    263            6926     182       33 s
   net_mesh4_xy_yx_stub      30%, cable 8    PASS    263            6994     182       37 s
   net_torus4_ud_load70      70%, cable 0    PASS    163            15978    183       33 s
   net_mesh4_ud_load100      100%, cable 20  PASS    1614           23927    1553      38 s
   net_mesh4_xy_yx_load100   100%, cable 20  PASS    466            23983    984       23 s
   net_mesh8_ud              30%, cable 8    PASS    678            31893    1162      83 s
   net_mesh8_ud_stub         30%, cable 8    PASS    700            31773    1144      72 s
   net_mesh8_ud_load80       80%, cable 20   PASS    4990           56612    8130      133 s
   ========================= =============== ======= ============== ======== ========= =========

"Old late" counts old packets delivered after the start, which shows how much old traffic was
still in the network when the switches began to change function.

Network tests
=============

The network tests wire several switches of the network build (five ports, 64-byte flits, 128 cells,
four VLs) into a torus or mesh and replace the routing function while unicast and multicast traffic
flows on four VLs, two of them adaptive. They run the five reconfiguration scenarios of Lysne et
al., "Simple Deadlock-Free Dynamic Network Reconfiguration", section 3.2 (Table 1), and one more in
which a link that the old function uses fails in the middle of the reconfiguration.

Testbench
---------

Switch *s* sits at column ``s % W`` and row ``s / W`` of a W x W network, so switch 0 is the upper
left corner. Ports 0 to 3 lead east, west, south and north, and port 4 holds the host. Every host
has destination ID *s*, and every switch has a unicast entry for each host.

Each switch sits in the same harness module as the top-level testbench's switch, which holds its
AXI4-Lite master and drives the link models on its host port and idle end nodes.
``dv/net/tb_net.sv`` connects the switches port to port through wire models with a configurable
cable delay (8 cycles unless ``+CABLE`` says otherwise). One firmware model per switch loads Rold
over the AXI port and swaps it in with BANK_SWAP. Traffic then starts, Rnew and the Rold masks are
written into every switch, and RECONF_START goes to one switch picked by the seed. Traffic continues
until every switch has raised RECONF_DONE and for 2,000 cycles after that, and then the network
drains.

Routing functions
~~~~~~~~~~~~~~~~~

``dv/net/routes.py`` computes both functions of a scenario with NumPy and writes one case file a
scenario into ``dv/tests/cases/``. With ``--check`` it only compares them. A function has three
parts per switch:

* a primary port per destination, used on deterministic VLs;
* an adaptive group per destination, holding the primary port and the other ports the function
  allows, used on adaptive VLs;
* a multicast mask per group, taken from a spanning tree of the function pruned to the group's
  members, with the host port set on every member.

Up*/down* takes its link directions from a breadth-first search from the root. The up end of a
link is the switch with the lower (level, switch index). A switch that can reach the destination
over down links alone always does so, and otherwise it goes up toward a neighbour with the shortest
remaining legal path. The primary port is the lowest such port, and the group holds all of them.
The multicast tree is the breadth-first tree of the root, each switch joined to its parent of lowest
rank, so every turn in it is a legal up*/down* turn.

XY and YX are the usual dimension-order routes of a mesh. Their groups follow the minimal turn
models that contain them: west-first for XY (a packet bound west goes west alone, otherwise it may
take any productive port) and north-first for YX. The XY tree is column 0 with every row, and the
YX tree row 0 with every column, so the tree's turns are among those the turn model allows.

Six multicast groups of three to six members (three to ten on the 8 x 8 mesh) are drawn once per
scenario with a fixed seed and listed in the case file's header. A copy set reaches every member
but the source, each link of the pruned tree exactly once.

The generator follows every packet from every source host through the tables, for every choice in
the adaptive groups and from every member of every group, and builds one channel dependency graph
for a deterministic VL (primary ports and multicast trees) and one for an adaptive VL (groups and
trees), for both functions. It fails if a graph holds a cycle. The dependency mask of an output
channel is the set of input channels of that switch (host port included) through which some hop of
Rold of that VL's kind enters the switch and leaves on that output channel. The NIC puts service
level *sl* on VL ``sl % 4``, every SL-to-VL map keeps it there, and VLs 2 and 3 are marked in
ADAPTIVE_VLS.

Traffic
~~~~~~~

Every host offers uniform random traffic at the load of ``+LOAD`` (30% unless given) with lengths
from 20 to 276 bytes (MTU 256). A share of ``+MC`` percent (10% unless given) is multicast to a
group the host belongs to, and the rest is unicast to another host. The service level is drawn at
random, so every VL carries both kinds. Every packet carries its source, a sequence number and the
epoch of its host at injection, which tells the function that must route it. The wire models watch
every switch-to-switch link at the sending pins, and the host ports are watched at the switch pins
and by the host scoreboard.

Checks
------

====================================== ================================================================
invariant                              how it is checked
====================================== ================================================================
single function per packet             at every hop, a unicast packet leaves by its own function's
                                       primary port (deterministic VL) or by a port of its group
                                       (adaptive VL), and reaches its destination after exactly that
                                       function's hop count. A multicast packet crosses exactly the
                                       links of its own function's tree, each once, and one copy
                                       reaches every member but the source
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
delivery                               every copy leaves at its host port exactly once, with its
                                       header (apart from the VL) and payload intact
order                                  on deterministic VLs, packets of one source, destination or
                                       group, VL and function arrive at a host in injection order.
                                       The host scoreboard also holds unicast packets of one source
                                       and VL to injection order across the change of function.
                                       Adaptive VLs are not checked for order
drops                                  every drop and error counter of every port reads zero, but for
                                       the failed link (see below)
====================================== ================================================================

A run that checks nothing useful fails too: at least one old packet must be delivered after the
start, and at least one new packet and one multicast packet must be sent. Each run reports the
number of hops on adaptive VLs that left by a group port other than the primary one.

Failed link
-----------

In ``mesh4_ud_fail`` the link between switch 5 and switch 6 fails. Rold (up*/down* rooted at
switch 0) uses it, and Rnew (up*/down* rooted at switch 15) is computed on the mesh without it,
as a fabric manager reroutes around a failed link. The dependency masks are those of Rold on the
whole mesh. Once the start token has crossed the link both ways, and ``+FAIL_DELAY`` cycles later
(20 unless given), both directions of the wire go down for good. The test checks that both ends
complete after the fall. The failed link is left out of the one-token-per-channel check, because a
token may be in its cable when it falls.

Only old packets may be lost, and only when the failed link takes them. The testbench predicts
them from what the wire models saw:

* a packet in the cable when the link falls is cut. If some of its flits had entered the far
  switch, that switch forwards it truncated (LINK_TRUNC), every later switch on its way counts it
  as EARLY_EOP, and every copy past the link must arrive with exactly those flits (and perhaps one
  closing flit of zero data). If none had, every copy past the link may be missing;
* an old unicast packet that never crossed the link may be missing if some port of its function
  (its group on an adaptive VL) can take it from the last switch it was seen at across the link.
  Such a packet must be dropped and counted once at the near switch, as DEAD_OUT on its input if
  it had not been granted when the link fell and as DEAD_LINK on the failed port if it had;
* an old multicast packet that never crossed the link may miss the copies past it. Where the link
  was the only output left of its copy set at the near switch, it is counted once there, as for a
  unicast packet. Where the packet had other outputs there, its copy for the link is counted as
  DEAD_LINK if it was granted before the fall, and is removed from the copy set uncounted if not.

Every other copy, every new packet included, must arrive intact and exactly once. Over the whole
network, LINK_TRUNC must count the packets cut in part, and EARLY_EOP the switches that took in a
truncated packet after the far one. DEAD_OUT and DEAD_LINK together must count at least the
predicted drops, and at most that number plus the cut packets and the multicast copies that the
link stopped at a near switch where the packet had other outputs. The near switch counts a packet
that the link lost while it was on the wire only if its last flit had not yet left. DEAD_LINK may
count only on the two ports of the failed link, and no other drop cause may count.

Faulty link
-----------

With ``+FAULTY`` the same scenario keeps the link between switch 5 and switch 6 up. Instead, at the
moment the link would fall, the fabric manager writes the FAULTY register of both ends with the
port of that link, as it would when it sees errors on a link that has not yet gone down. Old
packets that need the link from then on are dropped, and new packets never use it, because Rnew
avoids it.

The prediction is the one of the failed link without the cut packets. An old unicast packet that
never crossed the link may be missing where some port of its function could take it across, and an
old multicast packet may miss the copies past it. Every such drop must be counted as FAULTY at the
arrival port of the switch where the wire models last saw the packet, and the count must match on
every port. A run in which no old packet is dropped fails. Since no token can be lost, every
channel of the link must carry exactly one token.

Which old packets may still cross is set by the interface specification (Faulty outputs). After a
FAULTY write whose AW and W handshake is in cycle *t*, an old packet leaves on the newly faulty
output only if its grant commits by *t + 2*, or by *t + 3* for a multicast copy, and a grant is on
the read engine's grant port (``grant_i`` of the input's ``gd_ibuf``) one cycle after it commits.
The bench stamps the handshake of each end's write, and a monitor bound into every switch
(``dv/net/gd_net_grant_tap.sv``) reads the grants of all its inputs and lists the data grants for
the faulty ports. An output sends its packets in grant order, so the k-th grant for the faulty port
belongs to the k-th data packet on its wire, and the two lengths must agree. An old packet whose
grant was shown after *t + 3* (*t + 4* for a multicast copy) fails the run. The run prints, for each
end, the packets that crossed, the old ones on grants shown after *t* and the latest such grant.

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
``mesh4_ud_fail``      4 x 4 mesh   up*/down*, root 0           up*/down*, root 15, without
                                                                the link from 5 to 6
====================== ============ =========================== ===========================

A 4 x 4 torus has no single center switch, and we take switch 10 (column 2, row 2).

A mesh leaves ports open at its border. Their links never come up, so their input channels count
as processed from the start. Each mesh scenario also runs with ``+STUB_PORTS``, which puts an
idle NIC on every open port, so that every link of every switch is up. Such a NIC carries no
traffic and only answers the start token with its own tokens.

``make net`` runs the 4 x 4 scenarios, three heavier variants, the failed-link runs and two
faulty-link runs, and ``make net8`` runs the 8 x 8 mesh, which takes longer. Both first check that
the case files match the generator. The heavier variants offer 70% to 100% of the line rate, with
cables of 0 or 20 cycles. The load is the share of the line rate that every host offers, where the
line rate is 625/1152 of a flit per cycle (100 Gb/s with the network build's 64-byte flits).

What the tests leave out
------------------------

* Order is checked on deterministic VLs only, and on adaptive VLs any port of the group is
  accepted at every hop.
* A single link fails or is marked faulty, in one scenario, and it is not repaired within the run.
* The faulty-link runs read each grant at the read engine's grant port, so a grant held back
  after its commit would be counted as late.

Known issues
============

Each line is a failing test, a missed target, an open check or a feature not yet built, with its
reason. The failing tests stay in ``make test`` and ``make net`` and are marked as known failures
in their test lists, so they run but do not fail the suite.

Failing tests
-------------

* ``top_perm58_full``, ``top_perm58_net`` and ``top_perm58_small``: the permutation rate misses
  its target at every size (see Missed targets).
* ``top_uniform90_small``: the small build's buffer of 64 cells of 64 bytes cannot cover a 20 m
  credit loop at line rate, so 90% uniform load is not sustained there (0.8067 accepted in
  ``make test`` on the RTL of commit 3d9befe). The target is met at full size.
* ``alloc_credit_hold_mc_full`` and ``alloc_credit_hold_mc_small``, listed as known failures: the
  multicast between two credit holds of one output (design review, CH3 and CR5 to CR8). Output 5
  gets one unit back every second cycle on VL 0, inputs 7 and 6 (3 and 2 at the small size) have
  flagged 10-unit VL 0 heads for it, and once the first claim is a credit hold, input 4 (0) shows a
  one-cell multicast for outputs 5 and 2 with its copies on VL 0. The case expects the multicast to
  commit before the second head. Run alone, the heads commit at cycles 39 and 59 of the case and
  the multicast at 64 (69 at the small size). voq offers no multicast
  queue whose copy set meets another input's hold of either kind, so the multicast is no candidate
  while the first credit hold stands, does not keep the credit kind off the output, and the second
  holder takes the kind over at the handover. A change that kept the head a candidate beside a
  credit hold and let it go ahead of the claim handed on (C2) passed the small case only, and the
  review showed that it cannot give CH3 and that a candidate passed over on one output then keeps
  the credit kind off another, where its own input's short head can starve (CR6). At full size the
  multicast also becomes a candidate three cycles after the first head has committed, and by then
  the commit has taken the VL 0 credit that it needs. C2 is not built. The fix the review proposes
  is a pending multicast record in R: the first candidate passed over for a standing credit hold,
  on whose outputs no credit kind starts or carries over, taken ahead of the pointer once no credit
  hold stands on its mask. With C2 the credit kind could also stay between two credit holds of one
  holder through the bar alone, so that a candidate waits through every credit wait of one claim
  (CR7), and the texts on whether R holds or passes over such a candidate disagreed (CR8, the design
  now says it passes over). With C2 built, the small case passed where it ran after four other
  credit hold cases and failed with a fifth ahead of it, so that result depended on the state the
  cases ahead left.
* ``top_credit_hold_mc_small`` and ``top_credit_hold_mc_full``, listed as known failures: the
  same multicast at the top. Output 5's receiver gives one unit back every fourth cycle, inputs 7
  and 3 (2 and 1 at the small size) have flagged 10-unit VL 0 heads for it, and returns stop from
  before the earliest flag until both heads are flagged, so that one of them holds the channel.
  A one-cell multicast from input 4 (0) for outputs 5 and 6 (3 and 2), with its copy to output 5
  on VL 0, then arrives, and returns start again 30 cycles later. The test expects the multicast to
  leave between the two heads. At the small size it leaves after both (cycle 2279, the heads at
  2223 and 2263), and at full size it has not left 1,012 cycles after the returns start again,
  because the streams take every returned cell once both heads have gone. Both heads leave before
  their lifetime at both sizes.

Missed targets
--------------

* Under permutation traffic of 58-byte packets the switch falls short of one packet per port per
  cycle (``top_perm58_full``, ``top_perm58_net``, ``top_perm58_small``). Every NIC offers one packet
  per cycle, and the test allows one packet per port at each edge of a 3000-cycle window, so at
  least 2998 per port. The outputs carry 47,682 of 48,000 packets at full size
  (0.9934), 14,879 of 15,000 at the network build (0.9919) and 11,651 of 12,000 at the small build
  (0.9709, with 11,741 entered). The best figures before came from the one-stage allocator of
  earlier builds (0.9987, 0.9972 and 0.9978), which did not meet the clock. A probe outside the
  repository found 319 output cycles without a commit in the window at full size and 120 at the
  network build, each on a request for a queue committed in the cycle before with no next entry
  judged while another queue of the same input had a ready head that fit, and 349 at the small
  build, 83 of that kind and 266 accepts killed by the late check on ``done_i``. The second attempt
  at this target was a rule that makes the request stage pass over such a shallow queue (allocator
  design, Current RTL, the second attempt at the permutation rate), built on a branch. With it every size carries all its packets (48,000, 15,000 and
  12,000, 1.0000 packet per port per cycle), all 12,000 enter at the small build, and the probe
  finds no output cycle without a commit. The rule is not in the RTL, because its review found
  that it can starve a queue whose only packet sits beside a stream of multi-cell packets of the
  same input on another VL (design review, PR1 and PR2). After these two attempts the target is
  listed as missed, with 0.9934 at full size on the RTL as it stands (``make test``).
* Timing at 360 MHz is not closed. ``make synth`` links the unit netlists and times the whole
  switch at the slow corner. On the RTL of commit aaf780e, with two threads, it gives -7549.6 ps,
  from the FAULTY bit of port 4 in the register file (``cfg_q[204]``) into drop's marks
  (``mark_q``) of every input. One inverter in csr drives that bit into 802 pins (49 in each drop)
  on a net that has no buffer before layout, so this figure is far worse than a buffered net would
  give. The runs on the RTL of commits 6506594 and e30b666 gave the same figure on the same path.
  The switch-wide figure has had more than two attempts: the copies of reconf's bank register, the
  registered starving flags, candidate and load figure, and the fan-out limit that was not kept,
  each described below.
* With the 2982 nets of more than 64 pins between units taken as ideal, the same run gives
  -784.6 ps. Every one of the 200 worst endpoints, down to -370.8 ps, starts at the allocator's
  debit register (``debit_q``): 113 end in tx's credit figures (``avail_q``), 64 in voq's request
  stage and 23 in the allocator's own VL arbiters (``vl_q``), the worst of them. One inverter in
  the allocator drives ``debit_o`` into the allocator, every voq and every tx on a net below the 64
  pins that the ideal copy takes. On the RTL of commit 6506594 this run gave -451.1 ps from the
  same register into voq's requests, and on that of commit e30b666 -887.1 ps, on a path from the
  allocator's dequeue register (``deq_q``) through a voq's starving flags back into the
  allocator's unicast holds. The starving flags, the multicast candidate and the load figure are
  now registered where they are formed (allocator design, Timing, Paths between units), and no
  path of those kinds is among the 200 worst. The run before the allocator was pipelined gave
  -2928.1 ps.
* A fan-out limit of 16 pins on every net (``set_max_fanout`` in the SDC), tried on the RTL of
  commit e07fdec in a branch run of ``make synth``, made each unit build the buffer tree behind its
  own inputs. It gave -2732.1 ps switch-wide, from ``debit_q`` of the allocator, whose one
  inverter then drove 165 pins (ten in each voq), and -462.4 ps with the wide nets ideal. It also
  made ibuf miss its own run by 67.1 ps (``packet_vl_q`` to ``room_q``, +160.1 ps without it) and
  grew the request stage by 4.8%, so it was not kept. Closing the switch-wide figure needs a buffer
  at each unit input, as layout puts there, or a buffer tree on each net between units with a
  driver sized for all its readers. ``make synth`` builds neither, because synthesis keeps the
  buffer it expects at each port out of the netlist and puts none before the pins of a box.
* An earlier run gave -8887.8 ps switch-wide, on the current bank of the reconfiguration
  state, which one inverter in reconf drove into 693 pins. reconf now keeps 18 copies of the bank
  register, one for the route, voq and drop of each input port and one each for alloc and csr,
  which swap in the same cycle. Its netlist keeps every copy with its own inverter and is proved
  equal to the RTL, and in the unit netlists the copy of each input port drives 43 pins (14 in
  drop, 4 in route and 25 in voq). The bank is not among the 200 worst endpoints of the
  current run.
* Unit by unit under ``make synth``, with the switch's port budgets on every port, the allocator
  and voq miss the clock now that the request stage runs in voq. On the RTL of commit aaf780e
  with two threads, the allocator misses by 213.3 ps with 98,887 cells on 12,530 square
  micrometres, on a path from ``disc_req_i`` into ``late_old_q``, and voq by 448.3 ps with 164,333
  cells on 26,063 square micrometres, from ``deq_i`` through the request stage into the holder's
  report of the credit hold (``short_q``). The request stage built alone (``gd_voq_req``) misses
  by 43.0 ps on the same path, with 63,523 cells. These paths start at a port whose input budget
  of 30% of the period assumes a late arrival, while the request and the dequeue come straight
  from a register of the other unit. On the RTL of commit 6506594, before the credit hold, the
  allocator missed by 86.7 ps (95,581 cells), voq by 306.5 ps (153,475 cells) and the request
  stage by 53.3 ps (51,927 cells). Earlier runs gave the allocator -171.2 ps (on e30b666),
  -197.7 ps (with the registered flags alone), -181.3 ps (with the handover alone), -335.1 ps and
  -387.9 ps, voq -213.0 to -438.3 ps and the request stage -21.9 to -196.0 ps. The spread between
  runs of nearly the same RTL is as large as the changes, and its cause was not found. A second
  attempt on the allocator's own paths tried four rewrites of the commit, which gave between
  -174.4 and -289.1 ps against -171.2 ps and were left out (allocator design, Timing). Before the
  move the allocator missed by 292.1 ps with 2,046,901 cells, and the one-stage allocator by
  1845.3 ps.

  tx met by 36.2 ps in that run. Its credit unit then took only the pool part of each debit off
  the held VL's spare pool (commit 013fd4c), which puts the pool part of the arriving debit, worked
  out from the outstanding units, in front of the credit figure, and its synthesis in ``make pnr``
  on the RTL of commit c871649 misses by 36.0 ps (``out_q`` to ``avail_q``, 23,348 cells). Working
  out each VL's headroom a cycle ahead would take that subtract off the path, and is not built.

  The other units meet, with the worst slack in the table below from the same run.

  ======  ===========  ==================================================
  Unit    Slack (ps)   Worst path
  ======  ===========  ==================================================
  rx      319.3        ``spare_i`` to the flits left (``remain_q``)
  drop    334.6        ``cfg_i`` to the starving flags (``starve_q``)
  ibuf    160.1        last cycle's packet VL to the registered room
  csr     305.0        registered counter events to the units-in counters
  reconf  696.1        ``start_i`` to the current epoch of the start stage
  xbar    673.0        ``issue_i`` to ``issue_o``
  route   179.3        ``up_i`` to ``rt_o``
  ======  ===========  ==================================================

* The request stages of all 16 inputs and the allocator come to 1,115,255 cells in ``make synth``
  on the RTL of commit aaf780e (16 x 63,523 + 98,887), over the 1,000,000 set for them. The
  allocator's 15,859 port bits are within their 16,000. The first attempt at this budget, moving
  the request stages into voq, gave about 1,651,000 cells, and the second, which trimmed the
  request stage, 926,413 (RTL of commit 6506594). The credit hold then added about 11,600 cells
  to each request stage, for the compare of every unicast head with its channel's reach figure
  (an eight-way select by the output VL per queue) and the bar on held channels. A form that judges
  the reach of one short head per output, the one the holder's report would name, would take most
  of that back, but it changes which heads count toward a claim and has been neither reviewed nor
  built. After its two attempts the budget is listed as missed with this figure.
* The layout runs unit by unit at full size (``make pnr``). rx, drop, reconf and ibuf were laid
  out on the RTL of commit e30b666 with the SDC's clock tree figure, route on that of commit
  3d9befe, voq on that of commit aaf780e, tx on that of commit c871649, and the crossbar and the
  register file on that of commit c24033b. Every one of them routes clean with no router DRC
  violation, is proved equal to its RTL and meets setup and hold at both corners. On the RTL of
  commit c871649 each of them elaborates for synthesis to the same design as on the commit it was
  laid out on. drop's RTL changed only by an assertion left out of Verilator's builds, so it was
  not laid out again. The allocator fails its layout check (see below). The 18 register copies of
  reconf's current bank (``bank_q``) are still 18 flops in its routed netlist.
* The allocator fails its layout check on setup at WC, and its routed netlist has not been proved
  equal to its RTL. On the RTL of commit e07fdec (``make pnr PNR_UNITS=gd_alloc PNR_CORES=4``) it
  was laid out on a die of 203.4 um, sized at 30% of its cell area, with its 15,939 pins on M4 to
  M7 and the hold settings of rx (a 20 ps margin and the uncapped pass of ``syn/hold.tcl``). Every
  net is routed and the router leaves no DRC violation. Hold is met at WC by 64.7 ps
  (``vl_live_q`` into ``vl_old_live_q`` of VL arbiter 2) and at BC by 3.2 ps (``credit_q`` to the
  output ``credit_o``), and setup at BC by 726.0 ps, with 2,219 hold buffers. Setup at WC misses
  by 143.8 ps (TNS -28,223 ps) from ``uc_req_i`` through round 1 into ``late_old_q``, the path
  that synthesis misses by 181.3 ps on the same RTL. The path has 50 cells, which take 2,023 ps of
  it, and its wires add 99 ps. Its endpoint is clocked at 297.0 ps, 67 ps after the SDC's clock
  tree figure (the tree is 312.2 to 316.9 ps deep at WC at the clock tree stage), and the cells
  alone take more than the 1,987 ps between the input's arrival and the endpoint's required time.
  The gap therefore lies in the logic, which the repair sized and partly rebuilt without closing
  it. The repair reported a miss over 4% of the period at the clock tree stage and after global
  routing (122.6 and 129.7 ps), beyond which it makes no change to the clock tree and pays no more
  area for speed.

  The equivalence proof ran out of its 1,800 s budget (exit 2) with 21,165 of its 40,395 compare
  points undecided and no difference found, so it counts as not passed. The repairs rebuilt 7,080
  cones of logic (5,670 at the clock tree stage and 1,410 after global routing), which lengthens
  the proof. The same proof run alone with a budget of 3,000 s (the equivalence step of
  ``make pnr`` with its budget raised) also ended without a verdict, with 1,716 compare points
  undecided and 4,304 registers of the two sides left without a partner. ``make pnr`` stops at
  the proof's exit code, so its layout check was run on its own afterwards and fails on setup at
  WC alone.
  Layout and proof took 3,139 s with four threads on a machine whose load stood at 30 to 40.

  The first layout, on the RTL of commit e30b666 with a die of 220.3 um (25%), no hold margin and
  two threads, missed setup at WC by 81.7 ps and hold at BC by 10.4 ps on ``credit_o``, with 1,214
  hold buffers, and its proof was ended for lack of memory. The 62 ps of setup lost since then is
  not traced to one cause, because the RTL (the handover change), the die, the hold repair and the
  threads all changed at once. A run on the same RTL and settings that also left the ports
  unbuffered (``DONT_BUFFER_PORTS``) missed setup at WC by 224.9 ps and hold at BC by 0.3 ps, with
  3,711 hold buffers, because every input net then carried its whole load from the SDC's driving
  cell (``uc_req_i`` drove 12 fF with a slew of 96 ps). The ports are therefore buffered again.
  Its proof also ran out of its budget without a verdict. Timing-driven placement was on in every
  run, as the flow's default, and the setup repair aimed at 0 ps on all failing endpoints. The
  reduced 4-port switch was not laid out.

  These are the two attempts at the allocator's layout, and it stays listed as missed with its
  best figures: setup at WC -81.7 ps (first attempt) and hold at BC +3.2 ps (second). Its RTL has
  changed since both (the registers on the starving flags, the multicast candidate and the load
  figure, merged in commit 9d614bc, and the credit hold, merged in commit aaf780e), and it has
  not been laid out on the current RTL.

Open checks
-----------

* ibuf's worst setup path at the slow corner, on the RTL of commit e30b666, runs from ``room_i``
  to the output ``cause_o`` and meets by 453.4 ps in the layout. Hold at the fast corner is met by
  15.0 ps only, into the write data of a data bank macro.
* The port delays of the SDC count from a clock tree of 230 ps on the far side of every port
  (Gaida-SW, section Layout). The figure is one for every unit and for both corners, while the
  trees differ (177.6 to 181.3 ps in rx, 185.8 to 192.4 ps in route, 213.1 to 224.4 ps in tx,
  312.2 to 316.9 ps in the allocator, 371.6 to 379.6 ps in drop, 411.2 to 430.1 ps in ibuf, 448.5
  to 461.3 ps in the register file, 456.0 to 463.7 ps in reconf, 476.4 to 489.6 ps in voq and
  508.7 to 515.7 ps in the crossbar, at WC) and are shorter at BC. An output must not change
  before 230 ps after the edge at either corner, which is pessimistic at BC, and a unit whose own
  tree is shallower than that pays for it in hold buffers on its outputs. Every unit has now been
  laid out with the figure (``make pnr``). Its hold cost, in buffers added by hold repair, is:

  ======  ==========  ============  ============
  Unit    RTL commit  Hold buffers  BC hold (ps)
  ======  ==========  ============  ============
  rx      e30b666     8,206         7.8
  tx      c871649     9,137         12.3
  route   3d9befe     1,232         29.1
  reconf  e30b666     300           39.1
  drop    e30b666     316           12.3
  ibuf    e30b666     1,419         15.0
  voq     aaf780e     617           34.2
  csr     c24033b     2,268         36.8
  xbar    c24033b     3,221         16.1
  alloc   e07fdec     2,219         3.2
  ======  ==========  ============  ============

  rx and tx, whose trees are among the shallowest, missed hold at BC in their first runs (by
  90.7 ps with 4,518 buffers and by 4.3 ps with 4,468), because rx's repairs stopped at their cap
  of 20% of the instances and tx lost the last picoseconds in detailed routing. They now repair
  hold to a 20 ps margin with a second, uncapped pass after the clock tree (``syn/hold.tcl``). rx
  meets, and its hold buffers nearly match its other cells in number. tx still missed by 1.8 ps on
  ``tx_flit_o`` with that margin, since detailed routing took more than it, and met by 16.4 ps with
  a margin of 40 ps on the RTL of commit e30b666. On that of commit c871649, with the credit hold
  and the spare pool in its credit unit (``make pnr PNR_UNITS=gd_tx PNR_CORES=3``), its tree is
  213.1 to 224.4 ps and 2,200 endpoints fall short of the margin at the clock tree stage. It meets
  hold by 80.0 ps at WC (between two entries of the credit unit's debit history, ``hist_q``) and by
  12.3 ps at BC (``avail_q`` to the output ``avail_o``), with 9,137 buffers, 6,440 and 2,161 in the
  two repairs after the clock tree and 536 after global routing. Setup meets by 167.0 ps at WC
  (``res_q`` into ``avail_q``) and by 987.0 ps at BC, while the synthesis of the same run misses by
  36.0 ps. The input minimum delay of 15% of the period is now counted after the launching tree,
  and nothing in the launching unit's own constraints (an output minimum delay of 0) holds it to
  that.

  route's tree fell from 256.8 to 259.4 ps on the RTL of commit e30b666 to 185.8 to 192.4 ps on
  that of commit 3d9befe, with the same settings, and the cause was not traced. Its layout on
  commit 3d9befe (``make pnr PNR_UNITS=gd_route PNR_CORES=2``) found 83 endpoints short of hold at
  the clock tree stage and added 504 buffers there and 728 after global routing. It meets hold
  without a margin, by 62.3 ps at WC and 29.1 ps at BC, both from ``s1_hp_q`` into ``s2_hp_q``,
  two stages of its header pipeline. Its worst setup path at WC runs from ``up_i`` into
  ``rt_o`` and meets by 326.4 ps. On commit e30b666, before ``up_i`` was added, the worst setup
  slack at WC was 551.5 ps.
* voq meets setup at WC by only 6.2 ps in its layout on the RTL of commit aaf780e
  (``make pnr PNR_UNITS=gd_voq PNR_CORES=2``), from ``deq_i`` into the holder's report of the
  credit hold (``short_q``), though its synthesis misses by 448.3 ps on the same kind of path in
  the synthesis run of ``make pnr``. The layout gains because voq's own tree (476.4 to 489.6 ps)
  clocks its registers about 250 ps later than the 230 ps that the SDC gives the allocator's tree,
  from which ``deq_i`` and ``debit_i`` come. The allocator's routed tree reached its registers at
  274.6 to 338.5 ps on the RTL of commit e07fdec, so with the two units together 45 to 109 ps of
  the gain would be lost, which is more than the 6.2 ps left. voq's outputs lose the same amount
  (``grant_desc_o`` stood at -533.2 ps before repair at the clock tree stage). The repair at that
  stage left ``short_q`` at -239.2 ps, and the repairs after global routing closed it. Hold is met
  by 74.1 ps at WC (``uc_ready_q`` into ``starve_q`` of the request stage) and 34.2 ps at BC (from
  the third descriptor of a queue into the second, ``third_q`` into ``next_q``), and all 617 hold
  buffers were added after global routing, for endpoints that met hold too narrowly. Before the
  credit hold, on the RTL of commit 3d9befe, the layout met setup at WC by 120.3 ps (``debit_i``
  into ``uc_req_q``) with a tree of 481.5 to 494.9 ps and 690 hold buffers, and on that of commit
  e30b666 by 122.1 ps with a tree of 433.5 to 451.5 ps.
* voq routes clean only with its macros placed by hand at one phase to the M5 track grid
  (``syn/gd_voq_macros.tcl``), and why that phase matters is not understood. The unit has a die
  of 360 um, which its 13,770 pins set on the RTL of commit 98d23fb and which its cells filled to
  16%. Four runs were made on that RTL (``make pnr PNR_UNITS=gd_voq``):

  ============================================ ========== ====== ====== ========
  floorplan                                    violations shorts routed time (s)
  ============================================ ========== ====== ====== ========
  macro placer, rows 6 um from the macros      484        19     yes    812
  macro placer, rows 10 um from the macros     472        19     yes    419
  by hand, R0, columns 27 um apart             1,125      263    no     571
  by hand, R0, columns 32.4 um apart           0          0      yes    532
  ============================================ ========== ====== ====== ========

  In the first two runs the router left its violations almost all on M4 at the signal pin edges
  of the same two descriptor macros. Each of those had about 90 tie cells (its write mask and
  unused write data bits) 6 um from its pins, but the link macros had as many at the same
  distance and routed clean. In the last two runs the eight macros stood in two rows of four,
  with every pin edge half way between two pairs of M5 straps as in the buffer unit. With columns
  27 um apart (562.5 tracks of 48 nm) an M5 track ran over the 24 nm pins of the first and third
  column, which had 531 and 537 violations, and two tracks passed on either side of the pins of
  the second and fourth, which had 4 between them. With columns 32.4 um apart every pin edge lies
  18 nm to the right of an M5 track, as in the second and fourth column before, and the unit
  routes clean. The first three layouts had shorts, which extraction refuses (RCX-0577), so only
  the last has slack and equivalence figures (602.5 ps of setup slack at WC and 30.4 ps of hold
  slack at BC, proved equal to its RTL). The rule is not general.
  Half of the buffer unit's macros stand at the other phase, and so did one descriptor macro of
  the first runs, and both route clean. A change to voq's pins or die must
  therefore be laid out again before the placement is trusted. The times are wall times with
  four threads for the first run and three for the others. The third run was stopped once by a
  memory guard after placement, when other jobs filled the machine, and went on from there. With
  the request stage (RTL of commit e30b666) voq has 19,133 pins on the same die and placement,
  its cells fill 24% of the core, and it routes clean again with no violation. On the RTL of
  commit 3d9befe, with the candidate's ready bit, it has 19,134, and on that of commit aaf780e,
  with the credit hold's reach inputs and short-head outputs, 19,859, and it still routes clean.
* drop's ``a_starve_clear_after_pop`` (a head's starving flag is clear in the cycle after it
  leaves) is checked only in the simulator of ``make test``. In the coverage build, Verilator 5.052
  reported it failed in four stress runs (``top_stress_hot_small``, ``top_stress_flap_small``,
  ``top_stress_hot_net`` and ``top_stress_flap_net``), although drop clears the flag on every pop.
  A small case of the same shape (a flag cleared after a pop, in a generate loop, with the pop
  formed from another module's registers) fails the same way in Verilator and passes in the other
  simulator, while the same property in one flat module passes in both. The cause in Verilator
  was not traced further, and the assertion is left out of its builds. The coverage runs draw other
  random values than ``make test`` (``top_stress_hot_small`` ran with a lifetime of 4 in place of
  5 there), so those four stimuli have not been run with the assertion on.
* tx's ``a_reach_covers_reserve`` (each VL's reach is at least its reserve under the cap) was first
  written with a past value of a net assigned inside a generate loop, and in the coverage build
  Verilator 5.052 reported it failed in 14 reconfiguration runs that pass in the event simulator,
  which ran other random values. The same property, taken from registers of the check's own, passes
  in the three of those runs that were repeated (``top_reconf_small``,
  ``top_stress_reconf_small_s3``, ``top_token_overtake_net``). Both forms state the same property
  and the repeated runs draw the same values, so those runs hold no cycle that breaks it. Why the
  tool failed the first form, as it does drop's check above, was not traced, and the other 11 runs
  were not repeated before this landing.
* Four allocator assertions have not been seen to fire on a planted fault, because no build
  reaches their fault: ``a_uc_ptr_in_range`` and ``a_mc_ptr_in_range`` in the request stage and
  ``a_turn_in_range`` in the VL choice guard pointers that wrap at ``NUM_VLS``, which is a power of
  two in every shipped build, and ``a_res_ptr_in_range`` in the reservation needs a multicast
  holder on the last queue of the network build.
* The handover to the inputs kept out has no allocator case in which the recorded input holds
  another output for flagged heads, and ``alloc_kept_out_small`` serves VL 0 beside the short
  VL 1 head in its pool case because the small build has two VLs. A recorded input whose request
  disappears still steers the handover for one cycle (allocator design, Known weaknesses).
* No allocator case looks at the record of inputs kept out in the cycles that the registered
  flags add around an output hold: the ordinary round before a new hold, R's one-cycle wait for a
  stale flag, and the end of a hold on the holder's stale flag. ``a_waiting_unclaimed`` and
  ``a_pass_claimed`` check in every simulation that no round sees the record beside a claim or
  the close on a stale flag, and ``top_starve_cells_shared_*`` runs the end of a hold beside the
  record, but the cost of these cycles to a recorded input is not measured.
* The starving flags, the multicast candidate and the load figure are now registered where they
  are formed, and none of their paths is among the 200 worst endpoints of the switch-wide runs on
  the RTL of commits 524991b and 6506594 (see Missed targets). That run does not report their slack one by one,
  so whether they meet is not shown. The discard marks (``uc_mark_o`` and ``uc_old_mark_o``) now leave registers of the request
  stage, and their worst paths into the allocator meet by 1210.7 ps or more even with every net
  timed as it stands.
* The multicast pick on a one-cycle-old candidate (a candidate that has just committed, is no
  longer ready or meets a new unicast hold) is checked by directed cases on the reservation alone
  (``alloc_mcres_small``), with the candidates driven by the testbench. No allocator case builds
  these candidates through the request stages.
* A multicast head waits for its reservation while another input's unicast hold is on any output
  of its mask (allocator design, Multicast reservation (R)). No test measures that wait or shows
  it within the lifetime on an output overloaded with flagged heads.
* An output waits at most one cycle for an input whose flag may be stale. An input that commits
  on the output in two cycles in a row can then take a hold whose flagged heads have left, which
  idles the output for up to two cycles in M1. No test builds that case.
* route puts a group output whose link is down behind every live one, from the link state of the
  cycle before. The scoreboard checks the adaptive choice only on a quiet switch with group links
  steady for 8 cycles, so no test changes a group link within the cycles this rule covers.
* After a BANK_SWAP with packets still queued behind disabled ports, a write to the new shadow
  bank's SL-to-VL map reaches a multicast packet that is not yet head of its queue, but not a
  multicast head or a queued unicast packet of the same channel and SL, because a unicast packet
  reads its output VL at routing and a multicast packet as it becomes head (interface
  specification, Forwarding). They can then leave on different output VLs. No test covers it.
* No test shows that the room ibuf gives rx holds a return by the cycle in which a sender could
  spend it. The unit testbench ties ``cnt_i`` to zero, so the room is checked only by the
  assertions of ibuf in top-level tests, and these compare it with the held units and charges of
  ibuf itself. A copy of the RTL whose room took each return a cycle later than a sender with no
  link delay could spend it gave the same figures as the design in ``top_perm58_small`` and
  ``top_uniform90_small`` (0.9709 and 0.7566 on the RTL of that time, where ``make test`` on the
  RTL of commit 3d9befe gives 0.9709 and 0.8067), with no other check failed. A test that spends a
  returned credit in the cycle it arrives, with the pool exhausted, is not written.
* The credit check at the first flit of a data packet has not been timed across the whole switch
  since its loop was cut. ibuf now gives rx the room and the spare reserve of each VL straight from
  registers, with every packet up to the one on ``cnt_i`` taken off, and rx takes off the packet
  in its own charge register (``cnt_o``). rx also loads its write data register at every arrival,
  so the credit check no longer drives the enable of its 1024 flops. ``make synth`` does not time
  this pair alone, so we linked the rx and ibuf netlists of ``make synth`` for one port under the
  same constraints and read the paths between them. The table gives the worst slack of each
  group of paths, on the tree before the change and after it. The switch-wide report of the
  earlier tree had given -147.1 ps from ``cnt_o`` of port 1, where ``cnt_o`` also drives csr.

  ===================================  ==============  =============
  Paths                                Before (ps)     After (ps)
  ===================================  ==============  =============
  from rx's ``cnt_o`` into rx          -32.5           270.8
  from ibuf's registers into rx        -633.5          675.4
  from rx's registers into ibuf        1021.3          303.2
  worst of the pair                    -633.5          26.4
  ===================================  ==============  =============

  The worst path before the change ran from ibuf's spare of the older packet (``cnt_spare_q``)
  through ``room_o`` into rx's ``remain_q``. After it, the worst lies inside ibuf, from
  ``owed_q`` to ``room_q``. ibuf has since prepared the room of each VL a cycle ahead. In the
  switch-wide run of ``make synth`` on the RTL of commit e30b666, with the nets of more than 64
  pins between units taken as ideal, the worst paths into rx's ``remain_q`` meet by 1131.0 ps
  through ``room_o``, by 567.6 ps through ``spare_o`` and by 198.2 ps from rx's own ``cnt_o``.
* A multicast copy whose output is already down at the grant is removed from the copy set and
  counted nowhere, as the interface specification sets out (Link state). A testbench that does not
  know the grant cycle can therefore bound such copies but not balance them exactly. The
  failed-link runs of ``make net`` check DEAD_OUT and DEAD_LINK together against such a bound, and
  ``top_link_down`` checks DEAD_LINK of the fallen port only against the number of its copies that
  never arrived, which also holds the packets dropped as DEAD_OUT after the fall.
* The input buffer's cell accounting and overrun checks are bounded, with 16 cells: 25 and 33
  cycles from reset, and 40 and 46 cycles with a harness that fills the buffer first, which leaves
  about 7 and 13 cycles of free inputs from a full buffer. Only the free list is proved for every
  reachable state, and only at 4 cells, because the induction at 8 cells gave no answer within the
  time limit. A k-induction of the whole ibuf harness fails in its
  induction step and would need invariants of the read engine and the credit manager.
* The token protocol model runs two VLs with a packet only on the triangle without the link
  failure, and that run leaves out the stale token, with which it does not finish within the five
  minutes of ``make model`` (protocol models, Token protocol model). The failure and the
  four-switch ring are model-checked for ownership, order and data credit with one VL. Only the triangle with one VL runs with link latency.
* The model holds an adaptive packet to the member that the occupancy figures give only where
  the figures are known: in a quiet switch, and in ``top_adaptive_tie_*``, which states them.
  Under load they depend on queue heads that the pins do not show, so the scoreboard accepts any
  member of the group there. In ``top_adaptive_spread_*`` and ``top_adaptive_reconf_*`` no
  adaptive packet met a quiet switch, and the network tests accept any port of the group at every
  hop.
* Where the build has no DEAD_LINK cause, the top-level tests print the number of link falls and
  check no counter for the copies those falls lost, because there is none to check. Where it has
  one, a lost copy counts as surely past its grant only when one of its packet's copies showed its
  first flit at a pin, or the test saw the return of a one-flit packet's charge, before the fall.
  Every other copy lost at a fallen output widens the range that the DEAD_LINK count must fall in,
  so tests with random traffic across a fall check a range, and ``top_mc_copy_fall`` checks exact
  counts in the rounds where its copies are placed.
* A discarded reconfiguration token gets its token credit back, but a receiver that needed that
  token (one that came during an overlapping start) still waits for it, so its next
  reconfiguration does not finish (design review, T6). Overlapping reconfigurations are not built,
  and the firmware sequence waits for completion on every switch before the next start.
* ``top_drop_causes`` still bounces the link after its discarded token, as it did when the credit
  was lost, and checks nothing about that credit. The return is checked in
  ``top_rx_token_discard_small`` and ``top_rx_token_discard_net``.
* The network tests check order only on deterministic VLs.
* The ``top_stress_*`` tests bound a head's wait from above only for unicast packets whose
  outputs return credit at once, are not hot and do not fall. Those must never be dropped at the
  head. For a hot output, which its feeders offer 1.3 times its line rate, for a multicast head
  and for a head that waits for credit, neither the interface specification nor the allocator's
  bound fixes a wait without the counts of flagged heads, multicast copies and idle holds ahead of
  it, so their head drops are only accounted for. The lifetime from below is checked at polls of
  the HOQ counters every 512 cycles, against the lost packets that had arrived HOQ_LIMIT - 1 ticks
  before the poll.
* After a link fall in ``top_stress_flap_*``, a packet that left on no output and whose outputs
  (for an adaptive packet, any member of its group) include the fallen one may have been dropped as
  HOQ or DEAD_OUT on its input or as DEAD_LINK on the output. The input counters are then checked
  against a range, and DEAD_LINK by the fall accounting of the other tests.
* ``make netlist-sim`` runs ``smoke``, ``uc_random`` and ``reset_traffic`` only. The
  ``faulty_stream`` case samples the grant inside the RTL, which the netlist does not keep, so its
  netlist build fails at its start and the FAULTY bound is not checked on a netlist.
* The faulty-link runs take the grant of each packet that crosses the faulty link from the read
  engine's grant port, as the interface specification (Faulty outputs) defines its bound there. A
  grant that the allocator holds back after it commits would be shown later than the cycle after
  its commit, and the check would then count it as late.
* The adaptive choice does not leave out group members that cannot carry the packet. An idle
  faulty member has the figure 0 and is taken first, and the old packets sent to it are dropped as
  FAULTY while another member could carry them. A member whose link was down in the cycle before
  the choice ranks behind every live one (interface specification, Adaptive groups), but the choice
  is never revisited, so a packet whose member falls after it can be dropped as DEAD_OUT beside a
  live member. ``top_stress_flap_*`` makes the second case under load and takes such a packet as a
  possible DEAD_OUT, and no test makes the first.
* BANK_SWAP is refused while a PORT_EN bit is set, but the check reads only the register. A link
  stays up for a few cycles after its bit is cleared, and packets that arrived in its last session
  can still be queued, so a swap written at once after PORT_EN is cleared can still meet them. No
  test swaps in that window, and the top-level and network testbenches swap only after reset.
* No test makes the multicast grant that the bound of a FAULTY write allows one cycle after the
  unicast one. The multicast phase of ``top_faulty_stream`` checks the bound, but its last grant
  onto the faulty output came no later than the cycle of BVALID. The bounds at a bank swap follow
  from the same pipeline and are not tested.

* The starvation holds are built, with these limits:

  * The credit hold (allocator design, Credit hold) leaves these open:

    * The time in which a credit hold waits for its output's returns is not bounded by the
      allocator, so the bound of a flagged head carries a term *Q* for the credit holds ahead of it,
      and how many credit holds ``top_reconf_hoq_full`` forms, and how long they last, has not been
      measured.
    * A head takes a credit hold only within its channel's reach figure, but a head whose charge is
      close to that figure can still wait for its lifetime: the allocator takes every debit in flight
      off every VL of the output, so while the other VLs commit in nearly every cycle the held head is
      judged against two debits less than its channel holds (design review, CR3). With ``VL_CAP``
      at 66 units and a 66-unit head, the channel stays barred from flag to mark. The fix the review
      proposes, leaving the other VLs' debits off the held VL's figure in C and E once the hold has
      stood four cycles, is not built, and no test drives the case.
    * No test writes MTU with packets queued or re-advertises a smaller pool during a credit hold
      (design review, CR2 and CR4), which the per-head reach compare answers by reasoning.
    * Where a receiver's reserve is below the largest packet of its VL, outside the reserve rule of
      the interface specification, a packet of that VL on an output with a credit hold on another VL
      waits until the held head commits.
    * The allocator takes every debit in flight off every VL of the output for one or two cycles, so
      while other VLs of a credit-held output commit in every cycle, the held head needs up to two of
      their debits more than its charge, and waits until they pause where its credit cannot rise
      that far.
    * The credit kind waits for every multicast candidate and reservation on its output, so a steady
      multicast load on the output can delay it without limit.
    * The credit hold was synthesized in ``make synth`` on the RTL of commit aaf780e (see Missed
      targets). Its report path in the request stage (``deq_i`` to ``short_q``) is voq's worst, its
      per-queue reach compare takes the request stages over their cell budget, and the reach
      figures (768 bits into each voq at full size, from registers in tx) have not been timed
      between units other than in the switch-wide run, where none of them is among the 200 worst
      endpoints.
    * voq offers no multicast queue whose copy set meets another input's hold, of either kind
      (review row XF4). A multicast head whose copy lies on an output where the claims of other
      inputs follow each other without a gap is then never a candidate, never blocks the credit
      kind, and waits for every holder in the chain, up to its lifetime. The failing case of
      ``alloc_credit_hold_mc_*`` above is a chain of two.
    * ``pass_q`` closes an output for one cycle after each unicast commit or discard of its holder
      on it while another input flags it, whatever the claim's kind. A credit holder goes on
      committing its other VLs on the output in the ordinary rounds, so each of those commits costs
      the output one cycle while another input flags it. This was found by reasoning and has not
      been measured.
    * When a credit hold ends and the output's round robin first reaches an input whose flag may be
      stale, R takes no holder for one cycle (``skip_q``), so the credit kind is not handed on. The
      channel is open from then until the next holder's own report turns its claim into a credit
      hold again, at least four cycles, in which heads of other inputs can take returns that the
      next holder's short head waits for. Found by reasoning, not measured.
  * The bound of the output hold (allocator design, Starvation reservation) does not limit the time
    in which a holder's input runs discards (*S*), nor, in the worst case, the time in which an
    output waits for a picked input that holds another output (*J*). Both can take a flagged head
    past its lifetime. In the unit case with discards on the holder's input (``alloc_starve_full``)
    the flagged head commits within its bound.
  * At a handover between two holds of one output the rounds offer the output to nobody for one
    cycle in M1 and two in M2, because the new holder's request there was formed before its hold
    (allocator design, Starvation reservation, Handover between holds). Worked by hand, a handover
    between two inputs that send one-cell packets leaves the output without a flit for two cycles,
    one more than an ordinary handover. This has not been measured, and the rate tests
    (``top_uniform90_full``, ``top_perm58_full``) flag no head, so they form no hold. A flag that R sees in cycle *f* can still meet an ordinary
    commit in M1 at *f*, and an output whose picked input holds another output runs the ordinary
    rounds while its flagged head waits.

Features not yet built
----------------------

* Source-routed packets, overlapping reconfigurations tracked by epoch, congestion marking with an
  injection-throttle interface, partition-key enforcement and link-level retry are later work.

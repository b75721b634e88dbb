Known issues
============

Each line is a failing test, a missed target, an open check or a feature not yet built, with its
reason. The failing tests stay in ``make test`` and ``make net`` and are marked as known failures
in their test lists, so they run but do not fail the suite.

Failing tests
-------------

* ``top_uniform90_small``: the small build's buffer of 64 cells of 64 bytes cannot cover a 20 m
  credit loop at line rate, so 90% uniform load is not sustained there (0.82 accepted). The target
  is met at full size.
* ``top_reconf_hoq_full`` drops 301 heads as HOQ with the pipelined allocator, with or without
  the trial VL queue in tx, against about 150 before. Each dropped packet is then reported as not
  drained. The cause below has not been looked at again.
* ``top_reconf_hoq_full``: the token gates are held closed for 6000 cycles at 80% unicast load with
  HOQ_LIMIT at 1024 cycles. No packet is dropped while the gates are closed, but about 1080 cycles
  after they open some 150 heads reach the lifetime together and are dropped as HOQ. A trace of
  seed 1 shows that every one of them was eligible (gate open, whole-packet credit) in every cycle
  since the gates opened, so the timer counts only the wait that the lifetime rule names. Meanwhile
  each of their outputs granted about 50 packets of the head's own output VL to other inputs, and
  two thirds of these heads got none of them, although their own input took about 16 grants from
  the same output on other VLs. The allocator's round robin therefore does not reach every
  eligible head of a VL within the lifetime while the backlog drains. With seed 1 the run drops
  114 heads as HOQ on 15 ports. A build in which every output kept one grant pointer per VL, moved
  only by grants on that VL, dropped 112, so the sharing of the output pointer across VLs is not
  the cause, and that build was not kept.
* ``top_token_overtake_net`` and ``top_token_mid_packet_net``: the token of port 2 on VL 1 leaves
  2 cycles before the last old packet of its dependent input leaves on port 3, and the test asks
  for a delay of 0 to 16 cycles against that tail. The specification lets a token go once no flit
  of its own VL is ahead at its own port, and the token delay test counts such early tokens as
  met. At full size the same cases give 2 cycles and pass. The test or the specification has to
  settle whether a token may lead an old tail on another port.
* ``net_mesh4_ud_fail_load70``: the link between switches 5 and 6 fails at cycle 5344, during the
  reconfiguration at 70% load. Switch 6 then reports a token of a channel of that link as sent one
  cycle after reconf has withdrawn its request, because the channel went inactive, and the
  assertion ``a_tok_sent_requested`` fires (tx now reports sent tokens from a register). A packet
  of switch 5 (p19#662) later arrives with one of its four flits, and LINK_TRUNC counts 1 where
  the network bench expects none. Switch 5 also shows a flit on its pins toward the failed link two
  cycles after the fall, because tx does not gate its flit valid with the link state. Every
  reconfiguration terminates and every other packet arrives intact. The run passed on the token
  rework before it was merged with the two-round allocator, and the other three runs with the
  failed link pass.
* ``top_token_delay_long_net``: at the network build with MTU 4096 and 4 VLs the reserve is 21
  units and a packet of 4116 bytes takes 65, which meets the rule that one packet of the largest
  size fits beside the other VLs' reserves. At 80% load the reconfiguration still never ends. New
  packets held at closed token gates keep the shared pool, so an old packet of another VL gets no
  credit at its NIC, and the token behind it, on which those gates wait, never arrives. At full
  size the reserve holds a whole packet and the case cannot arise.

* ``alloc_full`` and ``alloc_small``: with the pipelined allocator, two cases fail by design. The
  pair that round 1 leaves free is not matched in the first cycle that grants, because the next
  allocation's first round gives the free output to the round-1 winner and the filter drops the
  round-2 grant. The VL weight cases feed two VLs of one output from two inputs, so each change of
  VL is a handover with an idle cycle (400 to 436 grants in 600 against 590), and the shares drift
  by up to 0.07 against 0.03 because the turn state sees each commit three cycles after its choice.
* Every top-level test with mixed VLs (for example ``top_uc_random_*``, ``top_reconf_*``,
  ``top_uniform90_*``) fails on ``a_arrival_vl`` in tx with the pipelined allocator, while its own
  checks pass. tx takes the
  VL of issued flits from the last debit, and an input now commits its next packet to an output
  while the current one is in service, so a debit of another VL can arrive before the current
  packet's flits are issued. tx needs the debit VLs in order, one per packet not yet issued.

Missed targets
--------------

* Under permutation traffic of 58-byte packets the switch falls short of one packet per port per
  cycle (``top_perm58_full``, ``top_perm58_net``, ``top_perm58_small``). Every NIC offers one packet
  per cycle and all of them enter, but over a window of 3000 cycles the outputs carry 47,936 of
  48,000 packets at full size (0.9987), 14,958 of 15,000 at the network build (0.9972) and 11,973 of
  12,000 at the small build (0.9978). The test allows one packet per port at each edge of the
  window, so at least 2998 per port.
  With the pipelined allocator the rate falls to 0.9903 at the network build and 0.9728 at the
  small build, and ``top_uniform90_small`` to 0.7724. At full size the permutation rate is 0.9941. The small build loses the packets at its
  ingress, whose credit loop one more cycle of buffer residency lengthens. The network build loses
  a cycle whenever a queue committed in the cycle before showed the request stage only two entries.
* Timing at 360 MHz is not closed. ``make synth`` links the unit netlists and times the whole
  switch at the slow corner, and its worst setup slack is -7647 ps. That path runs from the
  reconfiguration state's current bank, which one cell in reconf drives into 709 pins of 50 units,
  into the drop counters. Nets between units get their buffer trees only in layout, so this figure
  overstates the miss. The run was made before the two-round allocator, the token insertion
  between flits and the credit check at the first flit were merged, and has not been repeated.
* With the 52 nets of more than 64 pins between units taken as ideal, the switch-wide worst slack
  is -1688 ps. That path runs from the read engine's done (1.2 ns deep in ibuf) through the
  allocator's matching stage, whose dequeue reaches voq 3.2 ns after the clock edge, into the
  queue flops of voq. The dequeue into voq and drop and the grant into the ibuf count array are
  one-cycle paths by design, because a queue granted in every cycle needs its refill read in the
  cycle of the dequeue. A register on the dequeue needs an allocator that judges the third entry
  of a queue and steps past the grants of the two cycles before.
* Unit by unit, with the switch's port budgets on every port, the allocator misses by 1019 ps from
  ``done_i`` and by 809 ps between its own registers, tx by 929 ps from ``link_up_i`` into its
  FIFO count, and reconf by 104 ps from ``start_i`` into the done counter. voq, ibuf and drop meet
  with 472, 117 and 216 ps to spare. With its third entry in flops voq meets with 273.6 ps to
  spare, against 369.2 ps for the build before it (``make synth``, gd_voq alone). The allocator figures are of its build with one round. With
  two rounds in one cycle, and the reservation still reading the live readiness and dequeue, it
  missed by 1957.6 ps from ``done_i`` and by 1653.9 ps between its registers, both through the
  rounds and the dequeue into the reservation state (``make synth``, gd_alloc alone, 134,050
  square micrometres). The reservation now reads registered readiness and dequeues. That build
  misses by 1931.4 ps from ``done_i`` and by 1564.1 ps between its registers, both into the turn
  registers of the VL choice (``make synth``, gd_alloc alone, 134,358 square micrometres).
* The tx and reconf figures above are from the token insertion before the rework, and the merged
  tx and reconf have not been synthesized. A unit run of the rework alone, before the port budgets
  were added, gave 463 ps to spare in reconf and a miss of 120 ps in tx from ``link_up_i`` into the
  output FIFO's count, through a net that synthesis left unbuffered. The layout of rx, tx and
  reconf has not been run again either.
* The layout runs unit by unit at full size (``make pnr``). rx, route, tx, reconf and drop routed
  clean with met setup and hold at both corners and were proved equal to their RTL, but they have
  not been laid out again since the layout check was added, so ``make pnr`` has measured none of
  their figures.
* The crossbar has not finished a layout, so it has no routed, DRC or equivalence figures. The
  run on a die of 600 um square was stopped during hold repair after global routing. At that
  point the clock tree stage reported a worst setup slack of +470 ps at WC, global routing had 18
  tracks of overflow left, and hold at the input registers (``in_data_q``) was short by up to
  193 ps before repair and still by 147 to 167 ps after 17,496 to 26,240 hold buffers. The clock tree across so wide a die
  is deeper than the 15% input minimum delay of the SDC allows for, so the input registers need
  either many more hold buffers or a smaller die with the pins packed closer.
* ibuf and voq have not been laid out with their new settings (20% utilization and a 10 um macro
  halo for ibuf, a die of 360 um square sized by its 13,770 pins and the same halo for voq). Their
  last layouts had 288 router DRC violations along a macro edge (ibuf) and about 900 (voq), so
  ``make pnr`` fails its check on them until they route clean.
* The allocator is not laid out while it is being redesigned. The reduced 4-port switch (about
  520,000 cells) was not laid out.

Open checks
-----------

* Four allocator assertions have not been seen to fire on a planted fault, because no build
  reaches their fault: ``a_uc_ptr_in_range`` and ``a_mc_ptr_in_range`` in the request stage and
  ``a_turn_in_range`` in the VL choice guard pointers that wrap at ``NUM_VLS``, which is a power of
  two in every shipped build, and ``a_res_ptr_in_range`` in the reservation needs a multicast
  holder on the last queue of the network build.
* The token delay test of the network build has not been run again in Verilator since tokens go
  by VL. It gave 31 cycles there before, with a random stream that differs from the simulator's.

* The credit check at the first flit of a data packet has not been synthesized. rx compares the
  charge with the room that ibuf gives for the VL, and ibuf takes the packet accepted in the
  previous cycle off a registered room, so about three adder levels sit in front of rx's packet
  state. The per-VL room itself is a sum over the VLs within one cycle in ibuf.
* A multicast packet with several outputs can be lost without a count when their links fall
  while the first flit of one copy is queued in tx and that of another is still on its way. The
  interface specification allows this (see Link state), but it is a lost packet that no counter
  shows, and no test makes the case.
* The input buffer's cell accounting and overrun checks are bounded, with 16 cells: 25 and 33
  cycles from reset, and 40 and 46 cycles with a harness that fills the buffer first, which leaves
  about 7 and 13 cycles of free inputs from a full buffer. Only the free list is proved for every
  reachable state, and only at 4 cells, because the induction at 8 cells gave no answer within the
  time limit. A k-induction of the whole ibuf harness fails in its
  induction step and would need invariants of the read engine and the credit manager.
* The token protocol model runs two VLs with a packet only on the triangle without the link
  failure. The failure and the four-switch ring are model-checked for ownership, order and data
  credit with one VL. Only the triangle with one VL runs with link latency.
* ``make coverage`` reaches every cover point of the test plan and 99.4% of lines and 98.1% of
  branches in total, but rx is at 86.7% of branches on its own. The branches never taken are
  checks of the packet state on a start or reconfiguration token and of a link that falls in
  particular receive states.
* A reconfiguration token of a wrong epoch is discarded and counted, and its token credit is never
  returned (seen in ``top_drop_causes``). The specification returns a token credit only for a
  processed token and says nothing of a discarded one. The sender then cannot send its next real
  token on that VL until its link goes down and up, so the next reconfiguration would not finish.
  The test bounces the link and checks nothing about that credit.
* The adaptive choice between group members of equal occupancy is not specified, and the model
  accepts any member of the group.
* The network tests do not exercise the FAULTY mask, and they check order only on deterministic
  VLs.

Features not yet built
----------------------

* The pipelined allocator has not been synthesized, so its stage timing is known only from the
  estimates in the allocator design (Timing).
* The mutant table still names lines of the one-stage allocator (``m18`` in the eligibility
  module has moved, and the text of ``m29`` in the matching module no longer exists), and has not
  been drawn again.

* Source-routed packets, overlapping reconfigurations tracked by epoch, congestion marking with an
  injection-throttle interface, partition-key enforcement and link-level retry are later work.

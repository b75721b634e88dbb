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
* ``top_token_delay_long_net``: at the network build with MTU 4096 and 4 VLs the reserve is 21 units
  and a packet of 4116 bytes takes 65, which meets the rule that one packet of the largest size fits
  beside the other VLs' reserves. At 80% load the reconfiguration still never ends. New packets held
  at closed token gates keep the shared pool, so an old packet of another VL gets no credit at its
  NIC, and the token behind it, on which those gates wait, never arrives. An old packet is sure of
  credit only when the reserve of its VL holds one packet of the largest size, because a VL with
  nothing outstanding can then start such a packet whatever the other VLs hold. That needs
  ACTIVE_VLS times the largest charge to fit in the buffer. The network build's 128 units allow MTU
  1024 on 4 VLs, MTU 2048 on 3 and MTU 4096 on one, and the small build's 64 units allow MTU 1024 on
  2 VLs and MTU 2048 on one. The rule for the reduced builds in the interface specification
  (Credits) asks for less, so either that rule is raised to a whole packet of reserve per active VL,
  which takes this case out of the specified range, or the network build gets 512 cells. At full
  size the reserve of 66 units holds a whole packet and the case cannot arise.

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
  switch at the slow corner, and its worst setup slack is -8887.8 ps. That path runs from the
  current bank of the reconfiguration state, which one inverter in reconf drives into 693 pins,
  into the multicast reservation of the allocator (``res_vl_q``). The inverter alone takes 4.6 ns.
  Nets between units get their buffer trees only in layout, so this figure overstates the miss.
  Driving the bank from several copies of its register, each to one group of units, would take
  the load off that one cell without changing the cycle in which any unit sees the swap.
* With the 86 nets of more than 64 pins between units taken as ideal, the switch-wide worst slack
  is -2694.3 ps. That path runs from the read engine's done (1.1 ns deep in ibuf, from the skid
  count of its store) through the allocator, into the queue flops of voq (``next_q``). The
  dequeue into voq and drop and the grant into the ibuf count array are one-cycle paths by
  design, because a queue granted in every cycle needs its refill read in the cycle of the
  dequeue. A register on the dequeue needs an allocator that judges the third entry of a queue
  and steps past the grants of the two cycles before.
* Unit by unit under ``make synth``, with the switch's port budgets on every port, only the allocator
  misses, by 1931.4 ps from ``done_i`` and by 1564.1 ps between its own registers,
  both into the cell count of a VL arbiter (``used_cell_q``), the second from the registered
  dequeue of the reservation (``res_deq_q``), at 134,358 square micrometres. tx missed by 60.6 ps
  from ``link_up_i`` into its output FIFO's count, and meets since ``link_up_i`` and ``tx_ready_i``
  were taken off its long paths. The other units meet, with their worst slack given in the table
  below. The tx row was measured after the switch-wide run above.

  ======  ===========  ===========================================* The allocator is not laid out while it is being redesigned. The reduced 4-port switch (about
  520,000 cells) was not laid out.

Open checks
-----------

* Four allocator assertions have not been seen to fire on a planted fault, because no build
  reaches their fault: ``a_uc_ptr_in_range`` and ``a_mc_ptr_in_range`` in the request stage and
  ``a_turn_in_range`` in the VL choice guard pointers that wrap at ``NUM_VLS``, which is a power of
  two in every shipped build, and ``a_res_ptr_in_range`` in the reservation needs a multicast
  holder on the last queue of the network build.
* The credit check at the first flit of a data packet misses at 360 MHz. ibuf registers the
  charges, sums the VLs in the next cycle and takes the packets of the two previous cycles off
  that sum at ``room_o``, whose path from ``cnt_i`` meets with 65.4 ps to spare under the port
  budgets (``make synth``). Across the units the loop is longer. On the netlists that
  ``make synth`` links, a path report from rx's charge register (``cnt_o``) of port 1 gives
  -147.1 ps into rx's ``remain_q``. ibuf's room is ready 1.15 ns after the edge, the compare in
  rx takes 0.55 ns, and two enables of about 300 pins each in rx take another 0.75 ns. The
  ``make synth`` reports do not show this path, because their 200 worst endpoints all lie
  elsewhere. Taking the newest packet off in rx rather than in ibuf would leave ibuf a room that
  comes from registers alone.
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
* A reconfiguration token of a wrong epoch is discarded and counted, and its token credit is never
  returned (seen in ``top_drop_causes``). The specification returns a token credit only for a
  processed token and says nothing of a discarded one. The sender then cannot send its next real
  token on that VL until its link goes down and up, so the next reconfiguration would not finish.
  The test bounces the link and checks nothing about that credit. Returning the credit at once on
  the discard was reviewed (design review, Token credit of a discarded token) and needs a rule for
  a link that falls around the discard and a change to the token model first. It would restore the
  credit, not the token, so a receiver that needed the token still waits for it.
* The adaptive choice between group members of equal occupancy is not specified, and the model
  accepts any member of the group.
* The network tests check order only on deterministic VLs.
* The interface specification does not say from which arrival on a FAULTY write applies, nor
  whether it removes outputs from old packets already queued. The faulty-link runs therefore let an
  old packet cross the marked link when it reached the near switch up to 20 cycles after the write
  ended, and check only that every old packet that did not cross is counted as FAULTY where it
  stopped.

Features not yet built
----------------------

* The pipelined allocator misses 360 MHz in the unit run of ``make synth`` (``gd_alloc``) by
  383.9 ps, from the hold state through a round and the commit into the debit register, and by
  about 0.3 ns from ``head_i`` and ``hoq_discard_i`` into the request stage (allocator design,
  Timing). Its cells take
  268,259.8 square micrometres, about twice the one-stage build, largely because each of the 6,144
  lookups by bank and SL in the request stages reads 13 bits (output VL, credit and gate) instead
  of 3 followed by an 8-way select. The charge select that followed that run has not been
  synthesized.
* The mutant table still names lines of the one-stage allocator (``m18`` in the eligibility
  module has moved, and the text of ``m29`` in the matching module no longer exists), and has not
  been drawn again.

* Source-routed packets, overlapping reconfigurations tracked by epoch, congestion marking with an
  injection-throttle interface, partition-key enforcement and link-level retry are later work.

Known issues
============

Each line is a failing test, a missed target, an open check or a feature not yet built, with its
reason. The failing tests stay in ``make test`` and are marked as known failures in the test list,
so they run but do not fail the suite.

Failing tests
-------------

* ``top_uniform90_small``: the small build's buffer of 64 cells of 64 bytes cannot cover a 20 m
  credit loop at line rate, so 90% uniform load is not sustained there (0.82 accepted). The target
  is met at full size.
* ``top_reconf_hoq_full``: the token gates are held closed for 6000 cycles at 80% unicast load with
  HOQ_LIMIT at 1024 cycles. No packet is dropped while the gates are closed, but from 1000 to 1500
  cycles after they open, 155 packets are dropped as HOQ, 40 of which arrived after the gates
  opened. The same load without a reconfiguration drops nothing. It is not yet known whether heads
  are starved while the backlog drains or whether a head's timer keeps time from before the gate
  opened.

Missed targets
--------------

* The token delay at 80% uniform load exceeds 16 cycles on some seeds: 18 and 19 cycles at full
  size with seeds 2 and 3 (``top_token_delay_full_s2``), 17 at the network build with seed 6
  (``top_token_delay_net_s6``), and 31 in the Verilator run of the network build's seed 1, whose
  random stream differs (so ``top_token_delay_net`` is listed too). Seed 1 gives 9 cycles at full
  size. Two backlog caps were tried (640 and 768 bytes); packets of other VLs granted to the output
  between the last old tail and the token request still go out ahead of the token.

* Timing at 360 MHz is not closed. ``make synth`` links the unit netlists and times the whole
  switch at the slow corner, and its worst setup slack is -7647 ps. That path runs from the
  reconfiguration state's current bank, which one cell in reconf drives into 709 pins of 50 units,
  into the drop counters. Nets between units get their buffer trees only in layout, so this figure
  overstates the miss.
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
  with 472, 117 and 216 ps to spare.
* The layout runs unit by unit at full size. rx, route, tx, reconf and drop route clean with met
  setup and hold at both corners and are proved equal to their RTL. ibuf is left with 288 router
  DRC violations along a macro edge and voq with about 900, and the allocator, crossbar and
  register file are not laid out. The reduced 4-port switch (about 520,000 cells) was not laid out.
  The synthesized netlist has not been simulated.

Open checks
-----------

* Mutants m03 (tx, reset value of the pool valid bit) and m06 (voq, reset value of the route FIFO
  read pointer) survive. Both are equivalent at the switch level by reasoning, but neither is
  proved, and the two waivers allowed are used by m10 and m22.
* The formal proofs of the input buffer's cell accounting are bounded at 25 to 33 cycles with 16
  cells, which never reaches a full buffer.
* Eleven cover points of the coverage test plan are not reached by the regression and are listed
  with their reasons as known gaps of ``make coverage``: table access blocked by a lookup, adaptive
  choice, the EPOCH_MISMATCH, HOQ, LATE_OLD, OVERRUN and TOKEN_EPOCH counters at the switch level,
  a head-of-queue discard, a marker waiting for its head cell, two drops of one cause in one cycle,
  and a reconfiguration token starting an IDLE switch.
* The network tests carry unicast traffic only, on deterministic VLs, with every link up
  throughout.

Features not yet built
----------------------

* Source-routed packets, overlapping reconfigurations tracked by epoch, congestion marking with an
  injection-throttle interface, partition-key enforcement and link-level retry are later work.

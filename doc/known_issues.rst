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

* Timing at 360 MHz is not closed (``make synth``, unit by unit at the slow corner). The allocator
  misses by 809 ps between its own registers, on the path from the registered debit through the
  credit subtract and eligibility into the multicast reservation state, and by up to 1019 ps from
  its inputs (``done_i`` into the VL arbitration and request registers). These allocator figures
  are of the build with one round. The build with two rounds in one cycle has not been synthesized
  to the end, and its paths through the rounds will be longer. voq, ibuf, reconf and tx
  miss by 33 to 155 ps on paths from their inputs, which the layout estimate meets. A flat 4-port
  build shows a 274 ps path from the allocator's dequeue into drop and the voq link RAM.
* The full-size switch does not synthesize in one run on this machine (killed at 15.6 GB), so
  ``make synth`` runs unit by unit and the switch-wide worst slack is not measured.
* The layout runs unit by unit at full size. rx, route, tx, reconf and drop route clean with met
  setup and hold at both corners and are proved equal to their RTL. ibuf is left with 288 router
  DRC violations along a macro edge and voq with about 900, and the allocator, crossbar and
  register file are not laid out. The reduced 4-port switch (about 520,000 cells) was not laid out.
  The synthesized netlist has not been simulated.

Open checks
-----------

* Four allocator assertions have not been seen to fire on a planted fault, because no build
  reaches their fault: ``a_uc_ptr_in_range`` and ``a_mc_ptr_in_range`` in the request stage and
  ``a_turn_in_range`` in the VL choice guard pointers that wrap at ``NUM_VLS``, which is a power of
  two in every shipped build, and ``a_res_ptr_in_range`` in the reservation needs a multicast
  holder on the last queue of the network build.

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

* The allocator is not yet built to its design (see the allocator design, Current RTL). The
  pipelined second round, the pending grant register, the third queue entry, ``refused_q`` and the
  late checks on ``done_i`` are missing, so voq does not show a third entry and ``deq_t`` has no
  discard bit. The RTL runs both rounds in one cycle.

* Source-routed packets, overlapping reconfigurations tracked by epoch, congestion marking with an
  injection-throttle interface, partition-key enforcement and link-level retry are later work.

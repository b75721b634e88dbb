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
  HOQ_LIMIT at 1024 cycles. No packet is dropped while the gates are closed, but about 1080 cycles
  after they open some 150 heads reach the lifetime together and are dropped as HOQ. A trace of
  seed 1 shows that every one of them was eligible (gate open, whole-packet credit) in every cycle
  since the gates opened, so the timer counts only the wait that the lifetime rule names. Meanwhile
  each of their outputs granted about 50 packets of the head's own output VL to other inputs, and
  two thirds of these heads got none of them, although their own input took about 16 grants from
  the same output on other VLs. The allocator's round robin therefore does not reach every
  eligible head of a VL within the lifetime while the backlog drains.

Missed targets
--------------

* Timing at 360 MHz is not closed (``make synth``, unit by unit at the slow corner). The allocator
  misses by 809 ps between its own registers, on the path from the registered debit through the
  credit subtract and eligibility into the multicast reservation state, and by up to 1019 ps from
  its inputs (``done_i`` into the VL arbitration and request registers). voq and ibuf miss by 33
  to 155 ps on paths from their inputs, which the layout estimate meets. Since tokens go by VL,
  reconf meets the clock with 463 ps to spare, and tx misses by 120 ps from ``link_up_i`` into the
  output FIFO's count, through a net that synthesis leaves unbuffered
  (the unit step of ``make synth``, run with one thread). The layout of rx, tx and reconf has not
  been run again since. A flat 4-port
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

* The token delay test of the network build has not been run again in Verilator since tokens go
  by VL. It gave 31 cycles there before, with a random stream that differs from the simulator's.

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

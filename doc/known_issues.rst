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

* ``top_drop_overrun_small``, ``_net`` and ``_full``: a sender that ignores its credit sends 64
  one-flit packets more than the input buffer holds while their output is stalled. The OVERRUN
  count equals the packets lost (54 of 128 at the small build), but the input buffer and voq of
  that port are left broken. The RTL assertions ``a_receiver_invariant``, ``a_no_overrun`` and
  ``a_head_kept`` (ibuf) and ``a_rt_fifo_no_overflow`` (voq) fail from the first lost flit, and
  after the link goes down and up again, later packets of that port leave on outputs and VLs
  outside their output set, credit returns exceed what was sent, and ``a_within_length`` and
  ``a_return_covered`` fail. With only 3 to 8 packets too many nothing is lost, yet
  ``a_receiver_invariant`` still fails, so an overrun can never pass with assertions on.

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
  its inputs (``done_i`` into the VL arbitration and request registers). voq, ibuf, reconf and tx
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

* Mutants m03 (tx, reset value of the pool valid bit) and m06 (voq, reset value of the route FIFO
  read pointer) survive. Both are equivalent at the switch level by reasoning, but neither is
  proved, and the two waivers allowed are used by m10 and m22.
* The formal proofs of the input buffer's cell accounting are bounded at 25 to 33 cycles with 16
  cells, which never reaches a full buffer.
* Three cover points of the coverage test plan are not reached by the regression and are listed
  with their reasons as known gaps of ``make coverage``: the OVERRUN counter at the switch level
  (its only test is a known failure), a marker waiting for its head cell, and a reconfiguration
  token starting an IDLE switch.
* A reconfiguration token of a wrong epoch is discarded and counted, and its token credit is never
  returned (seen in ``top_drop_causes``). The specification returns a token credit only for a
  processed token and says nothing of a discarded one. The sender then cannot send its next real
  token on that VL until its link goes down and up, so the next reconfiguration would not finish.
  The test bounces the link and checks nothing about that credit.
* The adaptive choice between group members of equal occupancy is not specified, and the model
  accepts any member of the group.
* The network tests carry unicast traffic only, on deterministic VLs, with every link up
  throughout.

Features not yet built
----------------------

* Source-routed packets, overlapping reconfigurations tracked by epoch, congestion marking with an
  injection-throttle interface, partition-key enforcement and link-level retry are later work.

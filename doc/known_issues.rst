Known issues
============

Each entry is a failing test, a missed target, an open check or a feature not yet built, with its
reason. Failing tests stay in ``make test`` and are marked as known failures in their test lists,
so they run but do not fail the suite.

Failing tests
-------------

* ``top_perm58_full``, ``top_perm58_net`` and ``top_perm58_small`` fail on the permutation rate,
  which is a missed target (below).
* ``top_uniform90_small`` accepts 0.8332 of the offered load (``make test``). The test offers 90 %
  of the link rate in 276-byte packets (256-byte payloads) spread over both VLs. Its links carry
  625/1152 of a flit per cycle, which is 200 Gb/s at full size but 100 Gb/s at the small build. The
  cable takes 36 cycles each way, the receiver returns credit 2 cycles after each tail, and the
  downstream pool is 64 units. The small build's buffer of 64 cells cannot cover that credit loop,
  and the target is met at full size.
* ``alloc_credit_hold_mc_full`` and ``alloc_credit_hold_mc_small`` expect a multicast head to
  commit between two credit holds of one output, and it waits for both. voq offers no multicast
  queue whose copy set meets another input's hold, so the head is never a candidate while the
  first credit hold stands (design review, CH3 and CR5 to CR8).
* ``top_credit_hold_mc_full`` and ``top_credit_hold_mc_small`` fail on the same multicast at the
  top level. At the small size it leaves after both held heads, and at full size it has not left
  1,012 cycles after the receiver's returns restart, because one-cell streams take every returned
  cell once both heads have gone.

* ``top_shallow_same_input_small`` and ``_net`` (PR1 at the top level) see a lone one-cell packet
  beside its own input's stream of 2-cell packets leave after 31 to 34 cycles against a bound of 28,
  because the VL requests do not yet look past the requests in flight (design review, DR21).
  ``top_shallow_same_input_full`` is listed too, and passed at 27 cycles.
* ``top_shallow_other_input_*`` (PR2) see the lone packet leave after about 760 cycles against a
  bound of 36, only around its starvation flag, for the same reason.
* ``top_mc_short_*`` (DR23) see a 33-cell multicast whose second output returns one unit every
  second cycle to another input's stream dropped at its lifetime, because a multicast head short
  of credit does not yet count toward its wait or take a credit claim.
* ``top_vl_share_*`` and ``top_vl_share_one_vl_*`` keep one-cell packets waiting for output 0
  on every VL and expect each VL's share of the units within 0.03 of the weighted arbitration
  rule, with a packet in every cycle. At full size VL 0 and VL 1 take 0.467 and 0.533 and the
  other six VLs nothing, and the output carries 1,034 packets in 2,000 cycles (0.500 each and
  1,143 packets with one VL per input). At the small build the shares are 0.333 and 0.667
  against 0.721 and 0.279, with 1,200 packets (0.600 and 0.400 and 1,250 packets with one VL per
  input), in ``make test``.
* ``top_old_vs_token_*`` send one old packet for port 0 (multicast for ports 0 and 2) with every
  mask empty, its sop 1 to 8 cycles before the RECONF_START handshake. At 2 to 4 cycles the copy
  leaves after its output channel's token and LATE_OLD is not counted.
* ``top_fall_after_start_*`` take the last port's link down 0 to 4 cycles after the
  RECONF_START handshake. A fall 2 cycles after it fires the RTL assertion
  ``a_start_sent_requested``. The test's own checks pass, so the simulator's exit status is the
  only sign, and the test run counts the test as failed even though it is listed.
* ``top_perm_mixed_*`` fail on the permutation rate with a random VL for every packet, which is
  a missed target (below).
* ``alloc_vl_full`` and ``alloc_vl_small`` find an idle cycle inside VL 0's turns at weights of 4
  and 1 cells, because a lone input fed three packets deep idles one cycle in four and VL 0's
  turns now run to the rule's 4 packets. They are not marked as known failures.
* ``alloc_kept_out_full`` and ``alloc_kept_out_small`` see the VL 1 input of the three-input case
  wait 3 grants against a bound of 2. At weights of one cell the output's holder commits one more
  packet of the old VL after each change of VL, and that packet counts toward its VL's next turn.
  They are not marked as known failures.
  They are not marked as known failures.
* ``top_watchdog_full`` sees its second reconfiguration at 40% load stay ACTIVE past the
  watchdog limit of 3,000 cycles, so the watchdog fires a second time. The tokens of that run
  leave a cycle later than before and wait for no debit of their VL in their own cycle. Why this
  lengthens the whole reconfiguration beyond the limit is not found, and it is not marked as a
  known failure.

Missed targets
--------------

* Under 58-byte permutation traffic the outputs carry 0.9934 packets per port and cycle at full
  size, 0.9919 at the network build and 0.9709 at the small build (``make test``, target 1). An
  output idles when its input's request names a queue committed in the cycle before with no next
  entry judged, while another queue of the input has a ready head. A request stage rule that
  passes over such a shallow queue reaches 1.0000, but it can starve a lone packet beside a stream
  of the same input (design review, PR1 and PR2), so it is not built.
* With a random VL in and out for every packet (``top_perm_mixed_*``) the outputs carry 0.9942
  packets per port and cycle at full size, 0.9911 at the network build and 0.9067 at the small
  build (``make test``, target 1), and the worst ports carry 2,963, 2,954 and 17,823 packets in
  windows of 3,000, 3,000 and 20,000 cycles.
* Timing at 360 MHz is not closed for the linked switch, which misses by 7549.6 ps at the slow
  corner (``make synth``). The worst path runs from one FAULTY bit of csr, driven by one
  inverter into 802 pins, into drop's marks. Synthesis builds no buffer tree on nets between
  units, and with the 2982 nets of more than 64 pins taken as ideal the miss is 784.6 ps, from the
  allocator's debit register (``debit_q``) into its VL arbiters, voq and tx.
* Unit by unit, the allocator misses 360 MHz by 213.3 ps (``disc_req_i`` to ``late_old_q``), voq
  by 448.3 ps and the request stage alone (``gd_voq_req``) by 43.0 ps (both ``deq_i`` to
  ``short_q``), in ``make synth``. These paths start at a port whose input budget assumes a late
  arrival, while the signals come straight from a register of the other unit. tx misses by
  36.0 ps from ``out_q`` through the spare pool into ``avail_q`` in the synthesis of ``make pnr``.
  Each VL's figure now also compares other VLs' pool draws with its own spare on the way into
  ``avail_q``, and neither run has been repeated since.
* The request stages of all 16 inputs and the allocator come to 1,115,255 cells against the
  1,000,000 set for them (``make synth``). The per-queue reach compare of the credit hold adds
  about 11,600 cells to each request stage. The allocator's 15,859 port bits are within their
  16,000 (``make alloc-ports``).
* The allocator fails its layout check on setup at WC, with a best figure of -81.7 ps
  (``make pnr``), on the path from ``uc_req_i`` through round 1 into ``late_old_q``. The cells of
  that path alone take more than its budget. Its equivalence proof ended without a verdict within
  its time budget, so it counts as not passed, and it has not been laid out on the current RTL.

Open checks
-----------

* voq meets setup at WC by only 6.2 ps in its layout (``make pnr``), because its own clock tree
  is about 250 ps deeper than the 230 ps that the SDC takes for the allocator's. The allocator's
  routed tree is 45 to 109 ps deeper than that figure, which would take more than the margin if
  the two units were laid out together.
* ibuf meets hold at the fast corner by 15.0 ps only, into the write data of a data bank macro.
* The SDC takes one clock tree depth of 230 ps on the far side of every port, for every unit and
  both corners. Real trees run from 177.6 to 515.7 ps at WC and are shorter at BC, so the figure is
  pessimistic at BC and costs hold buffers in units with shallow trees (Implementation, Clock tree
  figure).
* voq routes clean only with its macros placed by hand at one phase to the M5 track grid, and why
  that phase matters is not understood. A change to its pins or die must be laid out again before
  the placement is trusted.
* drop's ``a_starve_clear_after_pop`` is left out of the coverage simulator's builds, where it
  failed in four stress runs that the event simulator passes. A small case of the same shape fails
  there too, so the tool is suspected, but the four coverage stimuli have not run with it on.
* tx's ``a_reach_covers_reserve`` failed in 14 reconfiguration runs of the coverage build when
  written on a past value of a generate-local net. Rewritten on its own registers it passes the
  three of those runs that were repeated, and the other 11 have not been run again.
* ``a_uc_ptr_in_range``, ``a_mc_ptr_in_range`` and ``a_turn_in_range`` guard pointers that wrap at
  a power of two in every shipped build, and ``a_res_ptr_in_range`` needs a multicast holder on the
  last queue of the network build. None has been seen to fire on a planted fault.
* No allocator case makes the handover to the inputs kept out while the recorded input holds
  another output. A recorded input whose request disappears still steers the handover for one
  cycle.
* The cost to a recorded input of the cycles that the registered flags add around an output hold
  is not measured. ``a_waiting_unclaimed`` and ``a_pass_claimed`` check in every simulation that a
  round never sees the record beside a claim.
* The starving flags, the multicast candidate and the load figure leave registers, and none of
  their paths is among the 200 worst endpoints of the switch-wide run, but their slack is not
  reported one by one.
* The multicast pick on a one-cycle-old candidate is checked only by ``alloc_mcres_small``, whose
  candidates the testbench drives. No case builds them through the request stages.
* No test measures how long a multicast head waits for its reservation while another input's
  unicast hold is on an output of its mask.
* An input that commits on an output in two cycles in a row can take a hold whose flagged heads
  have left, which idles the output for up to two cycles in M1. No test builds the case.
* The scoreboard checks the adaptive choice only on a quiet switch with group links steady for
  8 cycles, so no test changes a group link within the cycle that route's ranking reads. Under
  load it accepts any member of the group, and the network tests do so at every hop.
* No test spends a returned credit in the cycle it arrives with the pool exhausted, so nothing
  shows that the room ibuf gives rx holds a return by then. The unit testbench ties ``cnt_i`` to
  zero, and a copy of the RTL that took returns a cycle late passed every test.
* The credit check at the first flit of a data packet has been timed across rx and ibuf of one
  port linked by hand and in the switch-wide run with wide nets ideal, but not since ibuf began to
  prepare the room a cycle ahead.
* The scoreboard leaves open a copy whose output fell within 64 cycles of its arrival, when drop
  may still have removed it uncounted, and every copy of a packet it never saw granted. Tests
  with such falls, the ``top_stress_flap_*`` runs among them, check DEAD_LINK against a range.
* voq tells a copy left out of a multicast grant for FAULTY from one left out for a dead link by
  FAULTY and the current bank in the cycle of the dequeue, two or three cycles after the request
  was judged. A FAULTY write or a bank swap inside that window can count a FAULTY copy as
  DEAD_LINK or leave a dead copy uncounted. Found by reasoning, and no test writes FAULTY there.
* ibuf's cell accounting and overrun checks are bounded proofs at 16 cells (25 to 46 cycles). Only
  the free list is proved for every reachable state, at 4 cells, because induction at 8 cells did
  not finish in time.
* The token protocol model runs two VLs only on the triangle without link failure and without the
  stale token, which would not finish within the five minutes of ``make model``. The link failure
  and the four-switch ring run with one VL.
* A discarded token returns its token credit, but a receiver that needed it still waits for it, so
  its next reconfiguration does not finish (design review, T6). The firmware sequence waits for
  completion on every switch before the next start, and overlapping reconfigurations are later
  work.
* The rule that keeps other VLs' debits off a credit-held VL's figure is checked only by
  ``alloc_credit_hold_reach_*``. ``top_reach_flagged_*`` pass with it taken out of the RTL, so no
  top-level case keeps a credit-held head at its reach short while other VLs commit.
* ``top_drop_causes`` checks nothing about the credit of its discarded token. The return is checked
  in ``top_rx_token_discard_small`` and ``top_rx_token_discard_net``.
* The network tests check order only on deterministic VLs.
* The ``top_stress_*`` tests bound a head's wait from above only for unicast heads on outputs that
  return credit at once, are not hot and do not fall. Other head drops are only accounted for,
  because no bound fixes their wait.
* After a link fall in ``top_stress_flap_*`` a lost packet may have been dropped as HOQ or
  DEAD_OUT on its input or as DEAD_LINK on the output, so the input counters are checked against
  a range.
* ``make netlist-sim`` runs ``smoke``, ``uc_random`` and ``reset_traffic`` only. ``faulty_stream``
  samples the grant inside the RTL, which the netlist does not keep, so the FAULTY bound is not
  checked on a netlist.
* The faulty-link runs take each grant from the read engine's grant port. A grant held back after
  its commit would be counted as late.
* The adaptive choice is made once, so a packet whose member falls or turns FAULTY after the
  choice can be dropped as DEAD_OUT or FAULTY beside a live member.
* No test makes the multicast grant that the FAULTY bound allows one cycle after the unicast one,
  and the bounds at a bank swap are not tested.

Limits of the starvation holds
------------------------------

* The allocator does not bound how long a credit hold waits for returns, so the bound of a flagged
  head carries a term for the credit holds ahead of it. How many credit holds
  ``top_reconf_hoq_full`` forms, and how long they last, is not measured.
* No test writes MTU with packets queued or re-advertises a smaller pool during a credit hold
  (design review, CR2 and CR4). The per-head reach compare answers both by reasoning.
* Where a receiver's reserve is below the largest packet of its VL, outside the reserve rule, a
  packet of that VL waits beside another VL's credit hold until the held head commits.
* The credit kind waits for every multicast candidate and reservation on its output, so a steady
  multicast load can delay it without limit.
* A multicast head whose copy lies on an output with a chain of claims of other inputs is never a
  candidate and waits for every holder in the chain, up to its lifetime (design review, XF4). The
  failing ``alloc_credit_hold_mc_*`` case is a chain of two.
* ``pass_q`` closes an output for one cycle after each commit of its holder while another input
  flags it, whatever the claim's kind, so a credit holder's commits on its other VLs each cost one
  cycle. Found by reasoning, not measured.
* When a credit hold ends on a stale flag, R takes no holder for one cycle, so the credit kind is
  not handed on and other heads can take returns for at least four cycles. Found by reasoning, not
  measured.
* The output hold's bound does not limit the time in which a holder's input runs discards, nor the
  time an output waits for a picked input that holds another output. Both can take a flagged head
  past its lifetime.
* At a handover between two holds the rounds offer the output to nobody for one cycle in M1 and two
  in M2, which leaves one-cell packets two cycles without a flit. It is not measured, because the
  rate tests flag no head.

Features not yet built
----------------------

* The look-past VL requests, the pending multicast record and the multicast credit claims (design
  review, DR21 to DR23) are not in the RTL. The credit claims as planned deadlock the 4x4 mesh at
  full load (``net_mesh4_ud_load100``), because a reservation kept while its head waits for credit
  on one output keeps its other outputs closed, and two such reservations in neighbouring switches
  each close the output that the other's credit drains through. They wait for a changed rule.

* Source-routed packets, overlapping reconfigurations tracked by epoch, congestion marking with an
  injection-throttle interface, partition-key enforcement and link-level retry are later work.

Known issues
============

Each entry is a failing test, a missed target, an open check or a feature not yet built, with its
reason. Failing tests stay in ``make test`` and are marked as known failures in their test lists,
so they run but do not fail the suite.

Failing tests
-------------

* ``top_perm58_full``, ``top_perm58_net`` and ``top_perm58_small`` fail on the permutation rate,
  which is a missed target (below).
* ``top_uniform90_small`` accepts 0.8067 of the offered load (``make test``). The small build's
  buffer of 64 cells cannot cover a 20 m credit loop at line rate, and the target is met at full
  size.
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
* ``top_bank_swap_empty_*`` expect BANK_SWAP to be refused while packets are still queued behind
  disabled ports and STATUS.EMPTY to show when the switch is empty. Neither is built, so the swap
  is taken at once.
* ``top_adaptive_faulty_member_*`` expect an old packet to leave on the healthy member of its
  group, and it is sent to the idle FAULTY member and dropped (see Open checks).
* ``top_mc_trim_dead_*`` expect every multicast copy trimmed at the grant for an output already
  down to count as DEAD_LINK there, and none is counted (see Open checks).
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
* After a BANK_SWAP with packets still queued behind disabled ports, a write to the new shadow
  bank's SL-to-VL map reaches a multicast packet that is not yet a head but not a queued unicast
  packet of the same channel and SL, so the two can leave on different output VLs. No test covers
  it.
* No test spends a returned credit in the cycle it arrives with the pool exhausted, so nothing
  shows that the room ibuf gives rx holds a return by then. The unit testbench ties ``cnt_i`` to
  zero, and a copy of the RTL that took returns a cycle late passed every test.
* The credit check at the first flit of a data packet has been timed across rx and ibuf of one
  port linked by hand and in the switch-wide run with wide nets ideal, but not since ibuf began to
  prepare the room a cycle ahead.
* A multicast copy whose output is already down at the grant is counted nowhere (interface
  specification, Link state). Tests that do not know the grant cycle check DEAD_LINK against a
  range, and only ``top_mc_copy_fall`` checks exact counts.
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
* The adaptive choice does not leave out members that cannot carry the packet. An idle faulty
  member has the figure 0 and is taken first, so its old packets are dropped as FAULTY, and a
  packet whose member falls after the choice can be dropped as DEAD_OUT beside a live member. No
  test makes the first case.
* BANK_SWAP is refused while a PORT_EN bit is set, but a link stays up for a few cycles after its
  bit is cleared and its packets can still be queued. No test swaps in that window.
* No test makes the multicast grant that the FAULTY bound allows one cycle after the unicast one,
  and the bounds at a bank swap are not tested.

Limits of the starvation holds
------------------------------

* The allocator does not bound how long a credit hold waits for returns, so the bound of a flagged
  head carries a term for the credit holds ahead of it. How many credit holds
  ``top_reconf_hoq_full`` forms, and how long they last, is not measured.
* The allocator takes every debit in flight off every VL of the output, so while other VLs commit
  in nearly every cycle a credit-held head needs up to two of their debits more than its charge. A
  66-unit head with ``VL_CAP`` at 66 stays barred from flag to mark (design review, CR3), and no
  test drives the case.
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

* The look-past VL requests, the pending multicast record, the multicast credit claims and the
  rule that keeps other VLs' debits off a credit-held VL's figure (design review, DR21 to DR23 and
  CR3) are not in the RTL. A first build of the last three made the 4x4 mesh at full load
  (``net_mesh4_ud_load100``) stop short of completing its reconfiguration, so it was taken out.

* Source-routed packets, overlapping reconfigurations tracked by epoch, congestion marking with an
  injection-throttle interface, partition-key enforcement and link-level retry are later work.

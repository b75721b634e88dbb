Known issues
============

Each entry is a failing test, a missed target, an open check or a feature not yet built, with its
reason. Failing tests stay in ``make test`` and are marked as known failures in their test lists,
so they run but do not fail the suite.

Failing tests
-------------

* ``top_uniform90_small`` accepts 0.8350 of the offered load (``make test``). The test offers 90 %
  of the link rate in 276-byte packets (256-byte payloads) spread over both VLs. Its links carry
  625/1152 of a flit per cycle, which is 200 Gb/s at full size but 100 Gb/s at the small build. The
  cable takes 36 cycles each way, the receiver returns credit 2 cycles after each tail, and the
  downstream pool is 64 units. The small build's buffer of 64 cells cannot cover that credit loop,
  and the target is met at full size.
* ``top_vl_share_long_*`` see VL turns of 2-cell packets longer than the weighted rule of the
  interface specification (Forwarding), 3 packets where it gives 1 at full size, and at the reset
  BACKLOG caps VL 0 takes 0.573 of the output against 0.500 (``make test``).
* ``alloc_kept_order_two_cell_*`` see VL 0 turns of three 2-cell packets where weights of one cell
  give one, so after a VL 0 input's run the output goes to the other VL 0 input and back before
  the VL 1 input gets its turn (``make test``). The case is the example of the allocator design
  (Taking an output from a stream) with 2-cell packets, and ``alloc_kept_order_*`` see the order
  that the design gives with packets of 1, 3 and 8 cells. The long turns look like those of
  ``top_vl_share_long_*``, and their cause was not found.
* ``top_watchdog_full`` expects its second reconfiguration at 40 % load to finish within the
  3,000-cycle watchdog limit, and it takes longer (``make test``). The case starts it while about
  900 packets are still pending from the held reconfiguration before, and that backlog drains
  slowly because multicast copies granted together pause while any output of their set lacks
  room. Two causes share the loss. tx counts one full flit more in its room in every cycle after
  it showed room (see Forwarding in the interface specification), and the reset BYTES cap lets an
  output hold six full flits in seven cycles. A room rule that sees the issues of the cycle before
  exactly was emulated in a copy of the RTL and still took about 3,100 cycles on seed 1, so
  changing the room rule alone does not meet the case, and its cost (about 8,000 cells and a
  deeper path into ``done_o``) was not taken on.

Missed targets
--------------

``make synth`` and ``make pnr`` fail on the misses below. Every other unit meets setup, hold,
recovery and removal at both corners in ``make pnr``.

* In unit synthesis (``make synth``) gd_alloc misses setup at WC by 138.5 ps (136,275 cells), on
  the VL arbiter's path from ``vl_high_i`` into ``vl_q``. Its other failing paths run from the
  registered requests ``uc_req_i`` through the rounds, the commit and the late checks into
  ``refused_q``, ``old_q`` and the debit registers (up to 104.1 ps). Most of such a path is the
  request checks and both round-robin searches, followed by wide ORs behind heavily loaded commit
  bits, so it needs a restructure of the round rather than local buffering.
* In ``make pnr`` gd_alloc misses setup by 180.9 ps at WC, on the same round and commit paths,
  and hold at BC by 0.9 ps into ``uc_old_q`` after detailed routing, against a hold repair margin
  of 20 ps (217,633 cells). Every net is routed with no router DRC violation, and the routed
  netlist is proved equal to its RTL.
* In unit synthesis gd_voq misses setup by 175.6 ps (171,610 cells), from ``hold_i`` through the
  request stage's credit-less-debit carry chain into ``vl_req_q``, where an x1 driver carries 32
  loads. Its worst path from ``deq_i`` misses by 99.7 ps. The granted descriptor ``grant_desc_o``
  is not among the 200 worst endpoints. The request stage gd_voq_req synthesized alone meets setup
  by 13.3 ps (71,913 cells), but another synthesis seed gave -136.2 ps on the same RTL, so its
  margin is within the spread from run to run. The 16 request stages and the allocator come to
  1,286,883 cells against 1,300,000, which leaves no room to duplicate the request logic.
* In ``make pnr`` gd_voq misses setup by 401.1 ps at WC, on the path from ``deq_i`` to
  ``grant_desc_o``, the descriptor that follows a dequeue of the same cycle to ibuf across a
  listed combinational crossing. In synthesis, with the descriptor selects decoded on gates of
  their own, that path is not among the 200 worst endpoints. Those selects are kept from
  synthesis under dont_touch, so layout does not buffer them either, and each drives its queue's
  descriptor bits unbuffered across the die. That is the likely cause of the loss, but no layout
  has tested it. The descriptor cannot leave a register, because voq learns which queue was
  committed only from ``deq_i`` in that cycle, and a register would show it to ibuf a cycle later.
  Every net is routed with no router DRC violation, and hold, recovery and removal are met at both
  corners.
* The linked switch misses setup at WC by 272.8 ps in ``make synth`` on the RTL before the queue
  unit's last change (the granted descriptor's own decode), on the path from the allocator's
  ``deq_q`` through voq into the request stage's ``vl_req_q``. That run times setup and recovery
  at WC only, so hold and removal between units are timed only in the unit layouts.

Open checks
-----------

* A planted fault, m77, survives every test it was run against and is listed as open in the
  mutant table. It counts a pending grant that stays as leaving, which gives the keep rule a lead
  it should not have. By reasoning it changes no port, because an input whose pending grant stays
  is not offered and so asks for nothing that the lead would act on, but no proof has been run.
* ``top_wait_weighted_*`` never reach their bound of 5 packets on the current RTL, while the
  allocator design gives 9 for their case (Wait on a free output). Their worst lone packet follows
  4 counted packets at the small build and 3 at full size, so a design that waits one packet longer
  at the small build, or two at full size, still passes. At the small build VL 0's weight covers two packets, so the rival's packet
  and the lone packet can share one VL 0 turn. Why full size stays two short was not found.
* The VL turns of ``top_wait_weighted_*`` are not checked there. ``top_vl_share_long_*`` check
  them under Failing tests.
* Taking the earliest change of an input between units as 50 ps before the unit's earliest
  flip-flop, against trees with 80 to 190 ps of internal skew, costs many hold buffers (108,189 in
  gd_xbar and 5,348 in gd_ibuf in ``make pnr``).
* ``make pnr`` lays out the ten units but not the top's own logic (the reset synchronizer, the
  credit clamps and the merge of drop causes, 2,275 cells in synthesis), whose layout would need
  every unit as a macro.
* The layout check counts a net as unrouted only when the final DEF gives it no wire, so an open
  inside a routed net would pass it. None of the reports that it reads lists opens.
* The port kinds of the SDC are derived from the small build and taken as the same at every size.
* BANK_SWAP decides on empty flags one cycle old, and the banks move two cycles after the write,
  so a flit that reaches rx after the flags were taken is looked up with the new bank. No packet
  is missed, but the margin is zero and no assertion checks it. STATUS.EMPTY does not wait for
  reconfiguration tokens in the header path, so a token arriving on a disabled port whose link is
  still up can set its channel's bank select after the swap.
* voq routes clean only with its macros placed by hand at one phase to the M5 track grid, and why
  that phase matters is not understood. A change to its pins or die must be laid out again before
  the placement is trusted.
* Verilator 5.052 gives a process forked with join_none its own copy of a task variable that the
  process's loop condition reads, so a flag that the task sets later never ends that loop there.
  The loop of ``top_faulty_stream_*`` that samples grants therefore runs on there after its case
  has ended, until the run finishes.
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
* The scoreboard takes a multicast packet that left on part of its set as a head drop when the
  HOQ count of its input covers every such packet of that input and every packet of it that left
  on no output. The count is per port, so it cannot tell which packet was counted, and a partial
  delivery beside a unicast HOQ drop of the same input is taken as well.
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

* The read engine's keep reads of split multicast copies are not in the ibuf proofs, whose
  harness grants every packet once with keep clear.
* The reconfiguration pipeline model has a split copy's commit with a trim or a lifetime end in
  one cycle (design review, MS2) for old packets only. With its masks a new multicast head is
  never split, so for new packets these collisions are checked in simulation by the request
  stage's assertions on the remaining set and keep bit only. No directed test makes a copy commit
  in the cycle in which the other copy is cut or the head reaches its lifetime, so the rule of the
  interface specification for that cycle is checked in the RTL only by those assertions.
* No test lets every remaining link of a split head fall after a copy has left, so the discard
  without an input count and the DEAD_LINK count of its lost copies are not seen in any test.
* The pending record is checked at the switch's ports, by the order in which the copies leave and
  by the time of a head drop (``top_pending_twice_*``, ``top_pending_prompt_*``,
  ``top_pending_behind_*``, ``top_pending_trim_full``, ``top_pending_trim_fall_full``, and
  ``top_pending_kept_full`` as the untrimmed case), and in the allocator's unit testbench by the
  order of the commits on the recorded output (``alloc_mc_pending_*``). The trim cases need 16
  ports, so they run at full size only.
* Eleven one-line faults planted in a copy of the record each fail at least one of these tests,
  but a record made on an output whose claim came from a record (design review, MS4) and a
  pending candidate that keeps the credit kind off its outputs (DR22) fail
  ``top_pending_twice_small`` only. They pass ``top_pending_twice_full`` and the unit case, and a
  new record written over a standing one fails ``top_pending_kept_full`` only.

Limits of the starvation holds
------------------------------

* The allocator does not bound how long a credit hold waits for returns, so the bound of a flagged
  head carries a term for the credit holds ahead of it. How many credit holds
  ``top_reconf_hoq_full`` forms, and how long they last, is not measured.
* No test writes MTU with packets queued or re-advertises a smaller pool during a credit hold
  (design review, CR2 and CR4). The per-head reach compare answers both by reasoning.
* Where a receiver's reserve is below the largest packet of its VL, outside the reserve rule, a
  packet of that VL waits beside another VL's credit hold until the held head commits.
* The credit kind waits for every reservation candidate and reservation on its output, so a steady
  multicast load can delay it without limit.
* A multicast head whose copy lies on an output under another input's output hold is neither a
  reservation candidate nor recorded, so it waits until drop flags it at three quarters of its
  lifetime and is then served copy by copy (design review, XF4).
* A multicast head that drop flags while another head of its input is split keeps its timer still
  until that head leaves, so it can stay queued for up to two lifetimes.
* A split head is served one copy at a time from one read engine, and drop flags it with a quarter
  of its lifetime left. A head with many copies on long packets, each waiting its turn for a claim,
  can therefore reach its lifetime with copies left and is then dropped as HOQ. No test bounds the
  time a split head needs against the flag's lead (design review, MS3).
* The recorded copy takes the next claim of its output only while its flag shows. Its flag follows
  the split by about three cycles, so a claim that ends in those cycles goes by the round robin.
  Found by reasoning, not measured.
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

* Source-routed packets, overlapping reconfigurations tracked by epoch, congestion marking with an
  injection-throttle interface, partition-key enforcement and link-level retry are later work.

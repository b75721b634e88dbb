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

* ``top_token_into_packet_full`` and ``top_token_into_packet_net``: a NIC puts its tokens of the
  other VLs between two flits of its own long old packet. The switch processes the tokens but ends
  the packet at the flit before the first token and counts it as EARLY_EOP, so the packet leaves
  with 3 of its 33 (full) or 65 (network) flits. This follows the interface specification, which
  treats any sop inside an open packet that way, while the design allows a token of another VL
  there. The specification has to settle which holds.
* ``top_credit_overrun_net`` and ``top_credit_overrun_full``: a NIC that ignores the credit rule
  floods a stalled output until its flits find no free cell. The flits are counted as OVERRUN (246
  at the network build, 1018 at full size), but assertions fail in ibuf (``a_no_overrun``,
  ``a_head_kept``, ``a_receiver_invariant``), the read engine (``a_within_length``), voq
  (``a_rt_fifo_no_overflow``) and the downstream credit counters (``a_return_covered``). After
  the output is released and the NIC's link is cycled, packets from that port leave on outputs
  and VLs outside their output sets and the switch returns more credit than the NIC holds. The
  interface specification has a lost flit counted and nothing else disturbed.
* ``top_token_delay_long_net``: at the network build with MTU 4096 and 4 VLs the reserve is 21
  units and a packet of 4116 bytes takes 65, which meets the rule that one packet of the largest
  size fits beside the other VLs' reserves. At 80% load the reconfiguration still never ends. New
  packets held at closed token gates keep the shared pool, so an old packet of another VL gets no
  credit at its NIC, and the token behind it, on which those gates wait, never arrives. At full
  size the reserve holds a whole packet and the case cannot arise.
* ``net_mesh4_ud_fail``, ``net_mesh4_ud_fail_load70`` and ``net_mesh4_ud_fail_cut``: when a link
  fails in the middle of a reconfiguration, an old packet that reached the near switch shortly
  before the fall and was routed to that link is dropped, but no drop counter of any switch counts
  it. In ``net_mesh4_ud_fail`` a unicast packet on adaptive VL 2 reached switch 6 eight cycles
  before the link to switch 5 fell, never left switch 6, and every counter of switch 6 reads zero.
  DEAD_OUT falls one short of the prediction in each of the three runs (two and three short with
  seeds 2 and 5, which are not in the list). Every other packet arrives intact and every
  reconfiguration terminates. The specification says that a packet already granted to an output
  whose link goes down is dropped there, but not under which cause it is counted.

Missed targets
--------------

* A token waits for the end of a packet of another VL that is already on the link, so it leaves
  41 cycles (full size) or 100 cycles (network build) after the last old tail of its input when a
  packet of 4116 bytes goes to a receiver at line rate (``top_token_overtake_*`` and
  ``top_token_mid_packet_*``), and up to 63 cycles in the token delay test at 80% load with
  packets of 276 to 4116 bytes (``top_token_delay_long_full``). The target is 16 cycles.

* Under permutation traffic of 58-byte packets the switch falls short of one packet per port per
  cycle (``top_perm58_full``, ``top_perm58_net``, ``top_perm58_small``). Every NIC offers one packet
  per cycle and all of them enter, but over a window of 3000 cycles the outputs carry 47,936 of
  48,000 packets at full size (0.9987), 14,958 of 15,000 at the network build (0.9972) and 11,973 of
  12,000 at the small build (0.9978). The test allows one packet per port at each edge of the
  window, so at least 2998 per port.

* The token delay at 80% uniform load exceeds 16 cycles on five of the ten seeds at full size and
  on one of ten at the network build (``top_token_delay_full_s*``, ``top_token_delay_net_s*``,
  worst delay per seed below). It was 31 cycles in the Verilator run of the network build's seed 1,
  whose random stream differs, so ``top_token_delay_net`` is listed too. Two backlog caps were
  tried (640 and 768 bytes). Packets of other VLs granted to the output between the last old tail
  and the token request still go out ahead of the token.

  ============ == == == == == == == == == ==
  seed         1  2  3  4  5  6  7  8  9  10
  ============ == == == == == == == == == ==
  full size    9  18 19 17 25 12 10 20 14 16
  network      14 10 6  11 9  17 9  12 12 9
  ============ == == == == == == == == == ==

* Timing at 360 MHz is not closed (``make synth``, unit by unit at the slow corner). The allocator
  misses by 809 ps between its own registers, on the path from the registered debit through the
  credit subtract and eligibility into the multicast reservation state, and by up to 1019 ps from
  its inputs (``done_i`` into the VL arbitration and request registers). voq, ibuf, reconf and tx
  miss by 33 to 155 ps on paths from their inputs, which the layout estimate meets. A flat 4-port
  build shows a 274 ps path from the allocator's dequeue into drop and the voq link RAM.
* The full-size switch does not synthesize in one run on this machine (killed at 15.6 GB), so
  ``make synth`` runs unit by unit and the switch-wide worst slack is not measured.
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
  520,000 cells) was not laid out. The synthesized netlist has not been simulated.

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
* The network tests do not exercise the FAULTY mask, and they check order only on deterministic
  VLs.

Features not yet built
----------------------

* Source-routed packets, overlapping reconfigurations tracked by epoch, congestion marking with an
  injection-throttle interface, partition-key enforcement and link-level retry are later work.

Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and who worked
concrete cases through it. A second review of the plan added the cases S1 to S6. After the
first build a review of the changed plan revised DR1 and added DR12 and DR13, and a review of the
allocator design added A1 to A5, and a review of a proposed return of the token credit on a
discard found T1 to T6. A review of the early handover of an output in the built allocator found
H1 to H3, and a review of a proposed starvation reservation in the allocator found U1 to U4. A
review of the second form of that proposal, with output and credit holds, found V1 to V4, and a
review of the output hold as built found W1 to W4. The FAULTY timing was worked out as F1 and
F2, a review of the plan for request stages at the inputs found DR16 to DR20 and one of the split
as built R1 to R4, a review of the close of an
output at a handover between two holds found K1, one of the handover to the inputs kept out found
SS1 to SS7, a review of the credit hold as designed found CH1 to CH7, and a review of the
registers between voq, alloc and route found XF1 to XF7, and a review of three changes to the
credit hold found CR1 to CR9. Each row gives the
failing case, its severity, the fix now in the design, and the test or run that covers it. A test
named here runs in ``make test``, and a name ending in ``*`` runs at several build sizes.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - DR1
     - high
     - Two allocator rounds in one cycle need about 6 ns against 2.778 ns.
     - One round in the one-cycle matching loop at 360 MHz, VL choice in the registered request stages, unmatched requests retry next cycle.
     - top_perm58_full and top_uniform90_full; the loop's timing comes from make synth
   * - DR2
     - high
     - Registered request stages grant one head twice or overdraw one credit, or halve the rate if blocked.
     - Bypass of the previous grants, next pointers in a 1R1W array, two heads of every queue in flops.
     - alloc unit test (back-to-back grants, two inputs and one credit), top_perm58_*
   * - DR3
     - medium
     - One VL of one-cell packets needs 188 cells of credit around a 520 ns loop, not 104.
     - Per-VL cap defaults to the reserve plus 188 cells.
     - top_loop187_full
   * - DR4
     - medium
     - A full tx FIFO delays the token past 16 cycles.
     - Backlog between the read engine and the link capped in flits and bytes (see S6).
     - top_token_delay_*
   * - DR5
     - high
     - A link down before the start never gets a token, so its dependent outputs wait forever.
     - Inactive input channels count as having their token, dead outputs count as sent, a link that comes up while ACTIVE stays out of service.
     - top_reconf_link_down_*, top_link_repair_*
   * - DR6
     - high
     - An empty-mask output sends its token before the start token, and the IDLE neighbour discards it.
     - Start token first on every port; a token of epoch C + 1 arriving while IDLE starts the reconfiguration.
     - reconf unit test, top_empty_mask_start_*
   * - DR7
     - high
     - Packets routed by the new function and still queued at completion are not old in the next reconfiguration.
     - Per-bank outstanding count per input channel; old means the current bank.
     - top_reconf_back_to_back_*, top_held_across_swap_*
   * - DR8
     - high
     - A new multicast packet reserving an output blocks the old packet its own token waits for.
     - Reservations kept only while eligible on every output of the copy set.
     - alloc unit test, top_mc_gated_*
   * - DR9
     - high
     - One switch reset with its links up loses flits and leaks credit.
     - Port enables cleared by reset; a link is up only while both ends enable it.
     - top_reset_traffic_*
   * - DR10
     - medium
     - Padding a truncated packet needs writes the input cannot absorb.
     - A packet ends at its last received flit, and the charge is still returned in full.
     - top_eop_early_*, top_eop_late_*, top_link_down_*
   * - DR11
     - medium
     - A head-of-queue lifetime counting the token wait drops packets in a long reconfiguration.
     - The timer runs only during credit or arbitration waits, and a head that has waited three quarters of its lifetime, ready and fitting, holds its output until it leaves (allocator design, Starvation reservation).
     - top_reconf_hoq_*, with top_reconf_hoq_full on seeds 1 to 3
   * - S1
     - high
     - Two multicast heads each reserve an output the other needs, so neither is ever granted.
     - One switch-wide reservation holder, chosen round robin.
     - alloc unit test
   * - S2
     - high
     - An input link fails after the read engine has sent every received flit, so no tail is read and the output hangs.
     - The read engine closes the packet with one extra eop flit.
     - ibuf unit test, top_link_down_*
   * - S3
     - high
     - A port that was down during a reconfiguration keeps routing with the old bank after repair.
     - Every bank select follows the new current bank at the swap.
     - top_link_repair_*
   * - S4
     - high
     - A channel counts as processed after link-down while an old header is still on its way to the queues.
     - rx sends a link-down marker down the header path, and the channel is inactive only once it reaches the queues; a port that never came up counts as down from reset.
     - top_header_in_flight_*, the reconf pipeline Murphi model, make net
   * - S5
     - medium
     - Shared-pool credit given to an idle VL is never recovered, so another VL runs at a quarter of line rate.
     - Sender-side pool accounting from advertised reserves and pool.
     - top_vl_after_idle_full
   * - S6
     - medium
     - A five-flit backlog cap throttles one-cell packets, while eight flits miss the token delay.
     - Room means one flit under a cap of 10 flits or 768 bytes, whichever is reached first.
     - top_perm58_*, top_uniform90_full, top_token_delay_*
   * - DR1, second
     - high
     - One round per allocation is not the iterative allocator asked for, and the one-round allocator still missed 360 MHz by about 0.8 ns on the loop from the registered debit through the credit compare into the multicast reservation.
     - Two rounds per allocation (ALLOC_ITERS 2), the second in the next stage over the ports still free, with the credit and the multicast readiness registered between the debit and the reservation.
     - alloc unit test (a pair that only the second round matches), top_perm58_*, top_uniform90_*, top_latency_*; the current RTL runs both rounds in one cycle and misses timing (see the known issues)
   * - DR12
     - high
     - A pipelined second round gives output 5 to input 1 while the next allocation's first round gives it to input 0, so output 5 has two sources and its credit is debited twice after one compare.
     - A second-round grant commits only where the first round beside it, the discard slot and the reservation leave its input and outputs untouched, and both rounds' commits feed the next cycle's bypass.
     - alloc unit test (two sources for output 5), a_one_grant_per_output and a_credit_not_negative under random traffic
   * - DR13
     - medium
     - A credit compare with an MTU margin never passes a 4 KB head on a channel that one-cell packets keep busy, and its lifetime then drops it.
     - The compare takes off the actual charge of the commit in flight.
     - alloc unit test (a long head behind a one-cell stream), top_loop187_full
   * - A1
     - high
     - An input streaming one-cell packets to an output keeps it, because its own next packet is always offered first, so another input's head on that output waits until its lifetime drops it.
     - A flag per output, set when another input's request is kept out by the hold, stops the output being offered to the holder until it commits to someone else.
     - alloc unit test (a stream and a waiting input)
   * - A2
     - medium
     - A first-round accept killed by the late check keeps its input out of the second round, so its packet for an idle output waits for the late tail on the busy one.
     - An input whose first-round accept was killed takes part in the second round without the outputs of that accept.
     - alloc unit test (a packet for an idle output beside a late tail)
   * - A3
     - high
     - A discard commits over a pending grant that the read engine has not taken, so that packet is never read, its cells leak and the reconfiguration waits on its old count forever.
     - The late check on a pending grant, a busy read engine and done_i low applies to the discard slot too.
     - alloc unit test, random traffic with discards and read stalls; the current RTL has no pending grant register
   * - A4
     - medium
     - With two VLs from one input to one output, a request behind another queue's commit is void, so one-cell packets run at w/(w+1) per cycle for w packets per turn.
     - Behind a one-cell commit of its own input, a request is granted when its head fits after one more cell.
     - alloc unit test (two VLs from one input to one output)
   * - A5
     - medium
     - When an output's link goes down, commits made on credit from before present debits to counters that tx has cleared, so a counter underflows.
     - A commit to an output whose link is down in that cycle is killed, and a_credit_not_negative is checked only while the link is up. The debits of earlier commits still go to tx, which counts granted headers with them and leaves them out of its cleared counters.
     - top_link_down_*, alloc unit test random traffic with link drops

Changes after the first build
-----------------------------

The first build missed the token delay target on some seeds, and a review of the changed plan
found two more faults in the token insertion. The rows below keep the same form.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - DR4
     - medium
     - A token that waits for every flit in the output backlog also waits for packets of other VLs granted after the last old tail, and the token delay reached 17 to 31 cycles on some seeds.
     - A token waits only for the flits of its own VL, counted per output VL from the read engine's issue to the link, and then goes at the next flit boundary ahead of other VLs' packets. The port-wide hold on new grants is gone.
     - top_token_delay_* (full size with seeds 1 to 3, network size with seeds 1 and 6), top_token_overtake_*
   * - DR14
     - high
     - A token that waits for a packet boundary sits behind a long packet of another VL already on the link, about 61 cycles for a 4,116-byte packet.
     - A token is one flit and may go between two flits of another VL's packet. rx takes it off the packet stream to its own channel's header path, and the packet goes on.
     - top_token_mid_packet_*
   * - DR15
     - high
     - A per-VL count kept in tx from crossbar arrival misses an old tail still in the read engine or crossbar, so the token could pass it.
     - The count is raised when the read engine issues the flit, before the processed event its tail can cause, and lowered when the flit leaves on the link.
     - top_token_last_tail_*, the scoreboard's per-channel order check

Token credit of a discarded token
---------------------------------

A reconfiguration token of a wrong epoch was discarded and its token credit never came back, so
the sender could not send its next token on that VL until the link went down and up. We
considered returning the credit at once on a TOKEN_EPOCH discard, as the charge of a refused
packet is. A reviewer who had no part in the proposal worked cases through it on paper and showed
the faults below. The change is now built with the fixes T1 to T5, and the interface
specification gives the rule under Credits (Token credit). rx marks every reconfiguration token it
takes on a VL of the build and asks for its return at once when no input channel takes it, and the
credit manager of ibuf sends a token return only for a token marked in the current link session.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - T1
     - high
     - A token discarded just before its link falls has its return made after the fall, or in the cycle that clears the pending returns. The receiver is IDLE, so the link can come back within a few cycles, and the stale return reaches the sender in the new session, which then holds two token credits and can overwrite an unprocessed token slot.
     - A token that arrived before its link fell gets no return, and pending token returns are cleared with the rest of the credit state at the fall. In the RTL the marks of owed tokens and the pending returns are cleared from the fall until the credit manager has left its down state, and a return asked for a token without a mark is not sent. A token taken while the buffer still drains after link-up keeps its return, which leaves after POOL. A token return while the sender already holds that VL's credit fails a_token_return_expected in gd_tx_credit, and the testbench link model and the network testbench check the same.
     - ibuf_full, ibuf_small and ibuf_bank_run: at each of 16 link falls every VL owes a token whose return is asked for while the link is down, and tokens are taken during the drain. With the clear at the fall taken out of a copy of the RTL, and with the old clear during the drain put back, ibuf_small fails. The gate on the mark is not exercised, because a return asked for a marked token of an earlier session after the link is back would fail a_token_return_owed, and no test has made one. The directed top-level test with the fall 0 to a few cycles after the token is not written
   * - T2
     - medium
     - A token of epoch C while IDLE (a token arriving after the receiver completed) may be read as a duplicate start and ignored rather than counted as TOKEN_EPOCH, and its credit is lost as today.
     - The start rules apply to a reconfiguration token only at epoch C+1 while IDLE. Every other wrong epoch is TOKEN_EPOCH, with its credit returned at once. The RTL already counted epoch C as TOKEN_EPOCH, and the return is new.
     - top_rx_token_discard_small and _net: tokens of epoch C and C+3 while IDLE and of C+2 while ACTIVE, each with its return checked at the link model. During the reconfiguration the link model's own token on that VL waits for the return, so the case finishes only if the return comes. top_drop_causes_* not extended
   * - T3
     - medium
     - With different ACTIVE_VLS at the two ends, a token of the right epoch for an inactive, already processed channel enters a slot that is never processed and gets no return, or is TOKEN_EPOCH if it arrives after completion, depending on a race.
     - Every token on a VL below NUM_VLS gets exactly one return. The RTL returns it when the channel is processed for a token that an input channel takes, and at once for a TOKEN_EPOCH discard and for a token of the expected epoch on a VL not below ACTIVE_VLS, which now enters no token slot.
     - top_rx_token_discard_small and _net start a reconfiguration with a token of epoch C+1 on a VL not below ACTIVE_VLS and check its return and the completion. a_token_takes_one, a_token_return_taken and a_token_slot_or_return in gd_rx, and a_token_one_owed in gd_ibuf_credit, run in every test that sends tokens. The race at completion that the failing case describes is not run, and the network test with different ACTIVE_VLS at the two ends is not written
   * - T4
     - medium
     - A token whose VL is past the build's count and whose epoch is C+1 would start a reconfiguration for a channel that does not exist, and could alias to a real channel if the index is truncated.
     - The VL is checked before the epoch. Such a token starts nothing, takes no slot, gets no return and is counted.
     - top_rx_token_discard_small and _net send one of epoch C+1 while IDLE and check that the switch stays IDLE. Tokens with a VL past the count at each epoch are not written, and the full build has no such VL field
   * - T5
     - low
     - A C+1 reconfiguration token in the same cycle as a start token of a wrong epoch on a lower port is judged with that start, rejected, and left with no outcome.
     - A C+1 reconfiguration token while IDLE is judged on its own and starts the reconfiguration. A start request from rx carries a token bit, and gd_reconf_start starts an IDLE switch on such a request whatever the first request of the cycle is, with no other outcome counted.
     - reconf_full and reconf_small (the directed case beside a stale start token on port 0, and token starts among the random ones), a_token_starts_idle in gd_reconf_start. The same-cycle case in top_start_tokens_* is not written
   * - T6
     - medium
     - When the receiver needed the discarded token (a start that overlapped its running reconfiguration), returning the credit does not bring the token back, and the next reconfiguration still waits for it.
     - None within this change. Overlapping reconfigurations are later work, and the firmware sequence waits for completion on every switch before the next start. Listed in the known issues.
     - not built, the overlap case in the network tests

Early handover of an output
---------------------------

The built allocator departs from its reviewed design in one place. An output is offered to a new
source while the old source's packet has at most one flit left to issue (``serv_end_q``), and the
new grant is held pending until ``done_i`` of the old source instead of being killed at commit.
The allocator design describes this under Current RTL. A reviewer who had no part in the change
worked cases through that description on paper, cycle by cycle, and found the faults below. H1
and H2 were then checked against the RTL, which turned out to kill those commits already, so they
are faults of the description. H3 has not been run, and its fix is not made.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - H1
     - high
     - Input 0 has one-cell packets A, B and C for outputs 2, 5 and 7, and input 9 serves a three-flit packet P on output 5 whose last flit, due at t+2, slips to t+3. A commits at t, and B commits at t+1 because output 5 is offered early. At t+2 A issues and done_i of input 0 is high, but done_i of input 9 is low, so B is not taken. Input 0 is still offered through serv_end_q, the first late check passes on done_i of input 0, and C commits over the pending B. B was dequeued and debited but is never read. Its cells and its charge of credit on output 5 are lost for good, and if B is old, its channel never processes its token and the reconfiguration never completes.
     - The RTL already made this fix together with the early offer. The first late check in gd_alloc_match is in_late of gd_alloc_hold, which is set whenever the pending grant is not taken in that cycle, for data and discard alike, while the allocator design still gave the check on the input's own read engine. The design now gives the check of the RTL. The inputs that a pending grant waits on are now found from registers, so the other inputs' done_i reach the check and grant_o.valid through one AND and a 16-wide OR. The allocator design gives its timing under Current RTL. Not offering an input whose pending grant waits on another input was not chosen, because it costs the input one cycle after every early handover of a one-cell packet.
     - a_no_commit_over_pending and a_pending_kept in gd_alloc_hold, in alloc_full and alloc_small (random traffic) and in the top-level tests. With the description's first check applied to a copy of the RTL, the random traffic of alloc_full and alloc_small fails a_no_commit_over_pending and the check that each grant is the committed entry (5,704 and 508 assertion failures), and top_uc_random_small and top_uc_random_net lose 6 and 23 packets with as many failures of the assertion. The directed unit test of this case is not written
   * - H2
     - high
     - Input 2 is idle, and its packet B commits at c on output 5, offered early while input 9's packet P has one flit left. In E at c input 2 forms a discard request for the head of another of its queues, which drop has marked. At c+1 P's last flit slips and B is not taken. Input 2 is offered because its read engine is idle, and the first late check passes because it needs a busy read engine, so the discard commits over B with the loss of H1. This is the fault of A3 again.
     - The first late check of H1 applies to the discard slot as well, and in the RTL it already did. An input whose read engine is idle is offered, but its discard is killed while its pending grant is not taken.
     - as H1. top_reconf_hoq_* not run for this fix
   * - H3
     - high
     - Input 9 serves a two-flit packet P on output 5, VL0, and input 4's one-cell packet Q for output 5 on VL1 commits at c, offered early. Q's debit is on debit_o at c+1, and P's last flit, due at c+1, slips to c+2. tx takes the VL of each issued flit from the last debit, so it counts P's tail on VL1. a_arrival_vl fires, and the VL0 count that a token of output 5, VL0 waits for misses an old tail, which is the fault of DR15. The allocator design expects the wrong VL only between packets of one input, but with the early offer it also follows a handover between two inputs.
     - tx keeps the VLs of the debits in order per output and moves to the next one at each packet's first issued flit, as the allocator design already requires. The tests of that change must include a handover between two inputs on different VLs with a late old tail, and the known issue must name handovers between inputs.
     - not built, top_token_last_tail_* with another input's packet of another VL following the old tail on its output, and a_arrival_vl

No fault was found in the other cases worked: back-to-back one-cell grants on one input without an
early offer and on one output from two inputs, two inputs contending for exactly one packet of
credit on an output whose old packet slips, a multicast reservation that takes effect while an
output is offered early, a multicast grant whose outputs are freed by two old packets ending in
different cycles, a drop mark on a head in the cycle it commits, a link going down on the output
while the new grant is pending, and a reset in mid-traffic.

Starvation reservation of the allocator
---------------------------------------

The allocator design proposes that a unicast head which has waited half its lifetime for credit
or arbitration reserves its output as the output frees, one holder per output, in the way the
multicast holder reserves its mask. A reviewer who had no part in the proposal worked cases
through its stages, the pending grant, the hold state and the multicast reservation on paper, and
showed the faults below. The reservation was not built when they were found, and the output hold
built later answers U1, U3 and U4 (see Starvation output hold).

The figures use the link rate of 0.54 flit per cycle, so a 600-byte packet takes about 9 cycles
on its output. When the token gates open on a backlog at 80% uniform load, every head on an
output starts its wait at once. With 16 inputs and four active VLs, output 5 has 64 heads, which
it can serve in about 576 cycles, inside the lifetime of 1,025 to 1,280 cycles. With eight
active VLs its 128 heads take about 1,150 cycles, so the last of them can reach the lifetime under
any order of service, and no reservation can prevent that drop.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - U1
     - high
     - After the gates open on a backlog, every input keeps a starving head for output 5, so output 5 serves holders only and input 3 gets a turn every 16 holders (144 cycles with 600-byte packets). Input 3 has starving heads on VL0 to VL3 for output 5 at cycle T. R takes the lowest VL at the input, so VL0, VL1 and VL2 go at T, T+144 and T+288. The heads that replace them are flagged 384 cycles after they reach the head and take the turns at T+432, T+576 and T+720. The VL3 head is marked at T+768, although the 64 heads of output 5 need only about 576 cycles in all.
     - At the picked input, R takes the VL by a round robin of its own per output, or the head with the highest timer, so that every starving head of an input is served within as many turns as the input has starving VLs.
     - built as the output hold (an input's hold serves all its flagged heads, round robin over its VLs); top_reconf_hoq_full, top_reconf_hoq_full_s2 and top_reconf_hoq_full_s3 (no HOQ drop). alloc_starve_cells_full and alloc_starve_cells_small (the flagged one-cell heads of one input, one per VL, within their bound, and a backlog of one-cell packets on every queue of one output)
   * - U2
     - medium
     - Output 5 gets back one credit unit every 2 cycles because its downstream input channel drains a backlog of its own. Inputs 0 to 2 each have a backlog of one-unit packets for output 5, and head H of input 7 needs 10 units (600 bytes). Each returned unit is taken by a one-unit head within two cycles, so the credit never reaches 10, H never fits, never becomes a candidate, and is marked at the lifetime while output 5 sends all that its credit allows. A head that does fit when R picks it can still lose the hold, because commits of other inputs in the two cycles before the hold reaches M1 take the credit and the holder releases when it no longer fits.
     - Built as the credit hold (allocator design, Credit hold). A flagged head that is ready but short of credit is a candidate for the claim, and the claim turns into a credit hold that keeps its channel's returns for it. The time it waits for those returns is not bounded by the allocator (known issues).
     - alloc_credit_hold_full and alloc_credit_hold_small (the 10-unit head among one-cell streams commits 22 to 24 cycles after its flag at the small size), top_credit_hold_small and top_credit_hold_full
   * - U3
     - medium
     - Input 3 holds output 5 for head H when the link of output 9 goes down with 200 one-cell packets queued at input 3 for it. drop marks them, E gives input 3 a discard at every offer and holds back H's request, and uc_elig_q still shows H ready and fitting, so R keeps the hold. Output 5 is closed to every other input and idle for at least 200 cycles, while H's timer runs. The same happens while input 3 is the multicast holder, whose input requests only its multicast queue, so output 5 stays idle until the multicast commits.
     - A held output is closed only in a round whose own requests carry the holder's starving request, so while the holder runs discards the output goes through the ordinary rounds. An output in the multicast reservation's mask is open to the multicast holder only, whatever the hold. The bound names that time S and does not limit it.
     - built; alloc_starve_full, the case of V1 (the holder's discards drawn from its discard queue and marked heads, output 2 idle in 0 of 258 cycles)
   * - U4
     - low
     - The bound in the allocator design counts one cycle per flit, but on a busy output a read engine issues at the link rate once the tx backlog is full. At MTU 4096 a holder waits for two 33-flit packets on its output and one on its own input, about 186 cycles rather than 103, and at 600 bytes about 32 cycles rather than 19. Only four starving 4 KB heads per output then fit into the 768 cycles left after the flag.
     - None in the mechanism. The bound must be given at the link rate, and the lifetime of the test compared with it.
     - built; the longest wait from flag to commit, measured with a probe outside the repository, was 266, 311 and 258 cycles in top_reconf_hoq_full on seeds 1, 2 and 3, against 512 cycles from flag to mark

Cases worked without a fault were two starving heads from different inputs on one output (served
one after the other, with at most one packet of another input between them, inside the stated
bound), a unicast holder on an output that the multicast holder wants, a token hold or credit
shortfall while holding (the holder releases, so no new packet keeps an output from an old one), a
hold that starts while a round-2 grant and a pending grant are in flight (at most two packets of
other inputs reach the output), a holder marked by drop, bound for a faulty output or behind a link
that goes down, back-to-back one-cell packets behind the holder (up to two more from its queue
before the release reaches M1, then the ordinary hold rules), and reset in mid-traffic.
Note that the token gate of a held head cannot close, because an old packet is not gated and a new
packet's gate only opens. Under 58-byte permutation traffic no head waits for arbitration, and
under uniform 90% load a wait of 257 cycles is about 66 packet times, far in the tail of the output
queue at that load, so neither takes reservations that would idle an output.

Second form of the starvation reservation
-----------------------------------------

The allocator design now proposes two holds for a starving head, an output hold that serves all
of one input's flagged heads for an output and a credit hold that keeps the returns of one output
channel for one head. A reviewer who had no part in it worked cases through the allocator design
alone, cycle by cycle where the stage offsets matter, and found the faults below. Only the output
hold was built after this review, and none of these cases has been run as a directed test.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - V1
     - medium
     - Input 3 holds output 5 for head H, and drop marks 200 one-cell packets in one queue of input 3 for output 9, whose link went down. The discard queue is granted at most every third cycle, so E has a discard pending in cycles x and x+1 and none in x+2, and input 3 requests H only in the allocation formed in x+2. The suspension reaches M1 two cycles after the requests it belongs to (disc_req_q read by R, then ures_q read by M1), so M1 at t is suspended exactly when E at t-3 had a discard pending. The phases then line up wrongly in every period. M1 in x+3 runs H's request with the hold suspended, so H gets no priority, and M1 in x+5 runs an allocation without H's request with the hold active, so output 5 is closed to every input and idles in that cycle whenever it is free. The same happens with a period of four cycles. The 200 discards also take at least 600 cycles, longer than the 512 cycles from flag to mark, so S alone can let H be marked.
     - Built as given. M1 and M2 close a held output only when the registered requests that they run carry the holder's starving request, and R keeps no suspension. The bound says that S is not limited.
     - built; alloc_starve_full, where input 1 holds output 2 while its discards are pending and output 2 commits to input 3 in every free cycle (idle in 0 of 258 cycles), and the flagged head then commits within its bound
   * - V2
     - high
     - Input 3 holds outputs 5 and 6, with flagged one-cell heads for both, and both outputs free in the same cycle while input 3 is offered. By the rule at the holder's input, the live held output 5 takes every other request of input 3 out of the round, including the request for 6, and output 6 takes the request for 5 out. Input 3 accepts neither. Neither output is offered to any other input, the state is the same in the next cycle, and both outputs stay idle until drop marks the two heads, up to 512 cycles after their flags.
     - An input holds one output at most (W1), so two held outputs of one input cannot meet. At the holder's input only the requests for outputs that it does not hold are taken out.
     - built; a_one_hold_per_input in gd_alloc_ucres in every simulation, top_reconf_hoq_full, top_reconf_hoq_full_s2 and top_reconf_hoq_full_s3 (no HOQ drop), and alloc_starve_full with two flagged heads of one input whose outputs free in the same cycle (one commits at once, the other within its bound)
   * - V3
     - medium
     - Credit of an output is one pool behind the per-VL reserves, and tx and E take every debit from every VL of the output. Output 5's downstream input has VL1 over its reserve and VL2 over its reserve, and one pool unit comes back every 2 cycles. Head H of input 7 on (5, VL1) needs 10 units and takes the credit hold of (5, VL1). Inputs 0 to 2 stream one-unit packets on (5, VL2), which the hold does not hold back, and each returned unit goes to one of them within two cycles. H never fits and is marked, as in U2. So U2 is answered only when the small heads share H's output VL.
     - Built. A packet on another VL *u* of a credit-held output gets credit only up to its room, *u*'s headroom under its reserve plus the pool that the held VL cannot use under its VL_CAP, which tx works out and sends while it is told the held VL. Here VL 2 is over its reserve and H waits on the pool, so the VL 2 heads get no credit on output 5 and each return goes to H (allocator design, Credit hold).
     - alloc_credit_hold_full and alloc_credit_hold_small (the case of CH1, and a check in the testbench's credit model that no debit of another VL lowers the held VL's credit once the hold has stood four cycles), top_credit_hold_vl_small and top_credit_hold_vl_full (the streams on another VL than the short head)
   * - V4
     - high
     - Input 3 holds output 5 for its flagged one-unit head G on (5, VL1), and output 5 is still busy with another input's packet. R then sets the credit hold of (5, VL1) for head H of input 7, which does not fit. From the next E, G is left out as a head on the held channel that is not the held one. uc_ready_q and uc_fit_q are the head judgement of E, and the proposal does not say that the leave-out reaches them, so R still sees G ready and fitting and keeps input 3's hold. Output 5 is then closed to every input but input 3, which requests nothing for it. The returns build up, H fits but cannot take the output hold while input 3 has one, and output 5 idles until G is marked, up to 512 cycles after its flag.
     - Built. The output hold and the credit hold are one claim register per output, so input 7 gets its claim only after input 3's has ended. Only another input's credit hold bars a head, the holder's own flagged heads are never barred, and a barred head still shows to R as flagged and ready (allocator design, Credit hold).
     - alloc_credit_hold_full and alloc_credit_hold_small with partner 3 (a second short head of another input takes the claim after the first and commits 22 cycles after its flag at the small size), and with partner 2 (a flagged one-cell head of another input on another VL commits at once beside the claim)

No fault was found in the other cases worked: back-to-back one-cell grants on the held output
(one flagged head per cycle, and nothing left for the holder to pick in the two cycles before its
release reaches M1) and on the holder's input, the last credit unit of a channel when its credit hold is set (at most two
commits on the output from requests formed earlier, because M2 skips an output with a commit in
either cycle before it), a multicast reservation that takes effect beside a round 2 that follows
the output hold of the next M1, two inputs that flag heads for one output in the same cycle (one
hold after the other), a held head that is discarded, marked or whose link goes down (each ends the
hold through ready), the token gate (a credit hold keeps back only its own output channel, and an
output hold needs only packets already granted), reset in mid-traffic, and 58-byte permutation and
uniform 90% load at full size, where no head waits near 513 cycles. Note that ``top_uniform90_small``
accepts only 0.7765 of its offered load, and if its queues grow, heads there reach the flag and
holds will idle its outputs. The bound was recomputed at the link rate and matches the design
(505.6 cycles at F = 30 against the 512 cycles from flag to mark, which hold only if the mark comes
when the timer passes ``HOQ_LIMIT``). U1 and U4 are answered. U2 is answered for heads of one
output channel only (V3 and V4), and U3 for the idle output only in part (V1).

Starvation output hold
----------------------

The allocator now builds the output hold for starving unicast heads that the allocator design
describes under Starvation reservation, without the credit hold. A review by someone who had no
part in it worked cases through that description and the stages before it on paper, cycle by cycle
where the stage offsets matter, and found the faults below. The RTL and the testbench were not
read, and none of these cases has been run. *P* is 9.2 cycles, a 600-byte packet of five flits at
0.543 flit per cycle.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - W1
     - high
     - Nothing limits the number of outputs that one input holds. No hold has been made since reset, so ``ptr_q`` of every output rests on input 0. The token gates open on the backlog of ``top_reconf_hoq_full``, and at one tick T every input has two flagged 600-byte heads (VL0 and VL1) for every output, ready and fitting, because their timers all started when the gates opened. At T+1 R makes input 0 the holder of all 16 outputs. From M1 at T+3 input 0 has a request for each of them, so every output is closed to inputs 1 to 15, which commit nothing. Input 0 commits about once per 5 cycles (five flits into an empty tx FIFO, or slower if the tx backlog cap is below five flits), and its accept round robin visits the outputs in turn, so each output carries one packet every 80 cycles and is released after input 0's second commit on it, between T+80 and T+160. R hands each output to input 1, which repeats the pattern, and input j takes its first output at about T+80j. The links run at under a quarter of their rate, and inputs 7 to 15 commit nothing before T+512, when all their 288 flagged heads are marked. The 32 flagged heads of one output need 294 cycles of link time. The bound uses *K* = 1 or 2, but with *K* > 1 a holder's further heads do not follow one per packet either, because each waits for the holder's other held outputs.
     - Built. R gives an input one output hold at most. Outputs without a holder pick in one separable round, each output taking its round-robin candidate and each input that holds no output keeping one of the outputs that picked it, round robin. An output whose pick holds or takes another output stays without a holder and keeps its pointer on that input, which so keeps its place, and the output runs the ordinary rounds meanwhile. The wait is the term J of the bound, at most N - 1 holds of that input per pick.
     - built; a_one_hold_per_input in gd_alloc_ucres in every simulation, top_reconf_hoq_full, top_reconf_hoq_full_s2 and top_reconf_hoq_full_s3 (no HOQ drop), and alloc_starve_full with every input flagged for every output in one cycle (its bound comes from the worst case of J, so the one hold per input is checked there by the assertion only)
   * - W2
     - medium
     - Input 3 holds output 5. Its last flagged head H for output 5 is a one-cell packet in queue q, with an unflagged 600-byte packet Q2 behind it, and input 7 has a flagged head G for output 5. H commits in M1 at c. At c+1 E ignores q's flag (q is in the ``deq_o`` register), finds no flagged head of input 3 for output 5 and picks as usual, which gives Q2 by the entry shift, and R releases output 5 to input 7. M1 at c+2 still reads the hold that R wrote at c, and input 3 has a request for output 5, so output 5 is closed to input 7. Input 3 is offered because H is one flit, and Q2 commits ahead of G. Each hold that ends this way adds an unflagged packet of up to *P* that the bound does not count, because *F* counts flagged heads. With one per hold, the example of 16 holders at *F* = 30 gives W = 505.6 + 16 x 9.2 = 652.8 cycles, past the 512 cycles from flag to mark. The same happens at a handover when the new holder's flagged head no longer fits once E reads the hold (the commits of the two cycles before were not in its credit), because E then picks an unflagged head for the held output.
     - Built. E sets a starving bit on a request that it formed from a flagged head for an output that its input holds, and only such a request closes the held output.
     - built; a_held_output_to_holder in gd_alloc_match in every simulation, and top_reconf_hoq_full, top_reconf_hoq_full_s2 and top_reconf_hoq_full_s3 (no HOQ drop). A unit case of exactly this stimulus showed input 1's unflagged packet no longer first, but an ordinary round between the two holds, which the bound does not count (see the known issues); it is not in the test list
   * - W3
     - low
     - The design says that drop presents ``starve_o`` from a register and that E and R ignore the flag of the queue in the ``deq_o`` register, but not in which cycle the flag reflects a dequeue. Queue q of input 3 commits its flagged head at c, and drop sees the dequeue on ``deq_o`` at c+1. If drop registers the flag from its timer register, which clears at the end of c+1, ``starve_i`` at c+2 still shows q flagged while ``deq_o`` no longer names q. E at c+2 then takes q's new head, which has not waited, as flagged and picks it for a held output of input 3, and R at c+3 keeps or gives input 3 a hold for it.
     - Stated in the allocator design. drop clears the flag register in the cycle in which it sees the dequeue on deq_o, which the RTL already did.
     - a_starve_clear_after_pop in gd_drop in every simulation; no drop unit test
   * - W4
     - low
     - For ``HOQ_LIMIT`` of 1 to 3, ``HOQ_LIMIT / 4`` is 0, so the threshold is the limit itself and the flag comes one tick (256 cycles) before the mark. With *K* = 1, *N* = 16 and *P* = 9.2 cycles the bound fits into 256 cycles only for *F* of 2 or less. At ``HOQ_LIMIT`` = 1 a head that waits one cycle across a tick boundary is flagged, so holds form under ordinary load on heads that are nowhere near their lifetime.
     - Built. The flag needs a timer of at least 2 ticks, and the allocator design and the interface specification (Drops) give HOQ_LIMIT of 4 and above as the range of the hold.
     - top_drop_hoq_small, top_drop_hoq_net and top_drop_hoq_full (HOQ_LIMIT 1) still pass

No fault was found in the other cases worked. Two inputs that flag heads for one output in the same
cycle get one hold after the other. At a handover R ignores the committed queue's flag through the
``deq_o`` register, so it releases one cycle after the last flagged commit, and the new holder meets
the old holder's packets and at most one more (W2). A release on the count lets exactly one more
flagged commit through, as the bound says. A held output that frees while its holder's input
finishes one packet on an unheld output idles for at most that packet, the *K P* term at *K* = 1.
With the multicast reservation on a held output, the output is open to the multicast holder only,
the unicast holder's request is not live, and its other requests stay in the round. A holder's input
that runs discards or holds the multicast reservation forms no unicast request, so its held output
goes through the ordinary rounds. A held head that is marked, whose output goes down or turns
faulty, or whose output channel gets a token request stops being ready, and the hold ends without
keeping the token back. A hold never waits on a token gate, because it needs only packets already
granted and with their credit to end, so a new holder cannot deadlock an old packet, even in W1,
where the waits are long but finite. Round 2 at a handover follows the hold of the next round 1 and
adds nothing beyond W2. Reset clears every hold register with the rest of the switch. The bound was
recomputed at the link rate and matches the design at *K* = 1 (505.6 cycles at *F* = 30). Under
58-byte permutation traffic no head waits for another input, and under uniform 90% load at full
size with ``HOQ_LIMIT`` = 4 no head waits near 513 cycles, so neither forms holds, except at
``HOQ_LIMIT`` below 4 (W4).

FAULTY writes and queued packets
--------------------------------

We worked the timing of a FAULTY write through drop and the allocator to find the last grant that
can still reach a newly faulty output, and found F1 and F2. The bounds that result are in the
interface specification (Drops, Faulty outputs).

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - F1
     - high
     - drop judged only the registered head of each queue and cleared its mark in the cycle of a pop, and E judges the entry behind a popped head without FAULTY. Input 0 streams one-flit packets to output 1, one grant a cycle. In every cycle the head that drop sees is the one leaving, and the kill in M1 reads a mark made from that head, so every packet granted one cycle after the one before it goes out on output 1 after FAULTY marks it, for as long as the queue is granted every cycle. With a backlog of 61 packets for output 1 released just before the write, ``top_faulty_stream_small`` saw grants onto the faulty output on ``grant_o`` up to 8 cycles after BVALID, where a waiting head is stopped after 1 cycle.
     - Built. In the cycle a head is dequeued drop judges the entry behind it (``next_o`` of voq), so the mark reaches both rounds one cycle after the write is in force, whatever the grant pattern. A mark made for an entry that is granted in that same cycle holds off the queue's next grant for one cycle. The cause of a marked head is kept in a register at its pop, because the queue can take a new mark in that cycle.
     - ``top_faulty_stream_small``, ``top_faulty_stream_net`` and ``top_faulty_stream_full`` (last unicast grant one cycle after BVALID, FAULTY count equal to the unicast packets that did not leave), and the drop and faulty tests of ``make test``
   * - F2
     - low
     - A multicast copy set is trimmed of faulty outputs in E, and the second round commits requests that E judged two cycles before. A multicast request judged in the cycle before the write is in force can therefore commit with the faulty output in its second round, one cycle after the last unicast grant.
     - None. The interface specification gives the multicast bound one cycle later than the unicast one.
     - ``top_faulty_stream_*`` checks the multicast bound on a stream of multicast packets to the faulty output and one other, but there the last grant onto the faulty output came no later than the cycle of BVALID, so no test makes the second-round grant

Request stages at the inputs
----------------------------

The first build's central allocator took every queue head of every input (332,000 port bits,
2,046,901 cells) and missed the clock. The plan moved the output VL lookup of a unicast packet to
route and the request stage to each input's voq, and added a credit hold. A review of that plan by
someone who had no part in it found DR16 to DR20.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - DR16
     - high
     - Output busy judged in the request stage from a registered broadcast. A 2-cell packet granted at cycle 0 has its tail read at 2, the release reaches the request stage at 4 and the next grant comes at 5, so an output carries one 256-byte packet per 5 cycles (0.20) against the 0.244 that 90% load needs.
     - Built. Busy stays in the allocator's hold state, which takes the read engine's release in the cycle it arrives, so the request stages do not wait for it.
     - alloc_claims_full and alloc_claims_small (two inputs with 2-cell packets on one output, busy 200 of 200 cycles with no idle cycle at a handover); top_uniform90_full (0.9988 accepted, no drops)
   * - DR17
     - high
     - Two exclusive claims on one output (a multicast reservation and a credit hold, or a credit hold and an output hold) each bar the other's head, and the output idles until a lifetime drop.
     - Built. An output carries one claim at a time: the output hold and the credit hold are one claim register, and a head that meets another input's claim is not eligible there. The credit kind is never set or carried over on an output in the mask of the reservation or of a multicast candidate, and no candidate whose mask holds a credit-held output is picked, so a reservation and a credit hold never stand on one output (allocator design, Credit hold).
     - alloc_claims_full and alloc_claims_small (every pair of the output hold and the reservation on one output, each head within its bound); alloc_credit_hold_full and alloc_credit_hold_small (a multicast beside two credit holds commits ahead of the second); a_reserved_copy_not_held and a_credit_kind_valid in every simulation
   * - DR18
     - high
     - A request that names only the head's charge. Input 0's queue holds A (1 cell) then B (33 cells) with credit for 34; after A the bypass turns the request into B, whose charge the allocator never saw, so it either frees the output after one cycle (two sources, credit -1) or holds it to the tail and loses the permutation rate.
     - Built. The request carries the charges of the head and of the entry behind it and whether that entry fits after the head, and the read engine takes the descriptor from its own voq.
     - alloc_claims_full and alloc_claims_small (exactly this sequence, B right after A, no other input between, credit never below zero); voq_req_full and voq_req_small (the entry behind a head committed in the cycle before); top_perm58_full (0.9934, a listed miss)
   * - DR19
     - high
     - VL choice over heads that wait on credit. On a ring with a dateline a switch whose next hop's VL0 input is full keeps choosing VL0, matches nothing and stops VL1 as well, which fills back around the ring.
     - Built. The VL requests of each output count only heads that are ready (gate open, not marked) and fit their whole packet's credit.
     - alloc_claims_full and alloc_claims_small (VL0 heads with no credit beside eligible VL1 heads, VL1 served 200 of 200 cycles from one input); the ring case is not run at top level
   * - DR20
     - low
     - BANK_SWAP under traffic. A multicast packet routed with bank 0 waits, firmware swaps the banks and loads the shadow map, and the packet reads its copies' VLs from the new map.
     - Built. BANK_SWAP is accepted only while the switch is IDLE and every port is disabled, and is refused with SLVERR otherwise (interface specification, Registers).
     - csr_full, csr_small and csr_net (refusal with each port enabled, acceptance with every port disabled, refusal while ACTIVE)

The rows R1 to R4 below come from the review of the split as built.

Request stages as built
-----------------------

The allocator's request stage moved into each input's voq, and route now carries the output VL of
a unicast packet in its descriptor (allocator design, Request stages at the inputs). A reviewer who
had no part in the change read the requirements, the plan and that section, worked the cases below
on paper and recomputed the port budget (15,649 bits in the reviewed text, 15,939 as built and
counted by ``make alloc-ports``, against 16,000). The RTL was not read.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - R1
     - medium
     - The text said voq registers nothing new for the grant. Input 0's queue holds P1, P2 and P3 for output 2, P1 commits at *t* and the read engine takes it only at *t+3*. voq pops P1 at the end of *t+1*, so from *t+2* the head of the queue is P2, and the read engine would get P2's head cell with P1's grant. P1 would be lost and P2 read twice.
     - The RTL already held the granted descriptor in one register per input (``grant_desc_q``), loaded at every dequeue. The text now says so.
     - voq_req_full and voq_req_small (the descriptor of a grant that waits while the queue behind it moves on); every top-level and network test
   * - R2
     - low
     - A unicast packet reads its output VL at routing and a multicast copy at the head of its queue. With BANK_SWAP accepted while packets are still queued, a later write to the shadow map reaches a queued multicast copy but not a queued unicast packet of the same channel and SL, so the two leave on different output VLs.
     - BANK_SWAP is refused while any port is enabled (interface specification, Registers). The read points are written in the interface specification (Forwarding). A swap written while packets of a port whose link is still going down are queued can still meet this, which is listed in the known issues.
     - csr_full and csr_small (refusal with a port enabled); the swap window is not tested
   * - R3
     - low
     - Each input's multicast candidate was said to read the link state, which R did not. A link falling in the cycle before a pick could give another holder than before.
     - None needed. The RTL before the move also read the link state through the copy set that R saw, and the text now says so.
     - logs of alloc_full, alloc_small and the multicast top-level tests identical before and after the move
   * - R4
     - low
     - The stage table put the starving flags in a registered stage in voq, while the departures said they are not registered. A registered flag would move every hold decision by one cycle.
     - The stage table gives the starving flags, the multicast candidate and the discard marks their own rows, as combinational outputs of voq, and the starvation section places the ready and fit registers in voq.
     - top_reconf_hoq_full on seeds 1 to 3 (no HOQ drop); alloc_starve_full and alloc_starve_small

No fault was found in the other cases worked: a queue granted in consecutive cycles with the grant
of the entry behind its head, a multicast head becoming the reservation holder, a discard mark
appearing between the request and either round, a link falling, a reconfiguration starting and
completing with its bank swap, the 10-bit saturation of the credit input, and reset. The
reviewer's suspicions that could not be shown were the timing of the paths that now cross between
voq and alloc without a register, and the cell budget, which the text does not give. Both are in
the known issues.

Handover between two holds
--------------------------

At a handover between two output holds the rounds saw the new holder two cycles after R chose it,
and an ordinary round in between could commit an unflagged packet of a third input
(``alloc_between_holds_full``). The allocator now closes the output in M1 and M2 while the hold that
R wrote differs from the hold the round uses (allocator design, Handover between holds). A reviewer
who had no part in the change read the requirements, the plan and that subsection and worked the
cases below on paper. The RTL was not read.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - K1
     - medium
     - M2 misses the handover by one cycle. Input 1, holding output 5, commits its last flagged one-cell head at 100, and R hands output 5 to input 0 at 101. Input 0 is busy with a 33-flit packet for output 7. Input 2 streams unflagged 33-flit packets to output 5. In M2 at 103 the two hold registers already agree, but M2 runs requests formed under the old hold, so input 2 commits there and holds output 5 for about 61 cycles between the two holds. One such packet takes the bound of ``top_reconf_hoq_full`` from 505.6 to 514.8 cycles, past the 512 cycles from flag to mark.
     - Built. M2 keeps the hold of the cycle before beside its requests and closes the output in the cycle after its own hold changes.
     - a_no_commit_at_handover in gd_alloc_match in every simulation; alloc_between_holds_full and alloc_between_holds_small; top_reconf_hoq_full on seeds 1 to 3. The directed case of this stimulus with a busy new holder is not written.

No fault was found in the other cases worked: a holder that lets go after ``NUM_VLS`` commits, a
multicast reservation on the same output, discards on the holder's input, a link falling, flagged
heads that stop fitting, and credit within one cell of a charge. A handover closes the output for
one cycle in M1 and two in M2, so one-cell packets see two idle cycles at a handover. The rate
tests flag no heads and so never form a hold, which leaves that cost unmeasured (listed).

Handover to the inputs kept out
-------------------------------

While an output's stream runs off its chosen VL, the allocator records the inputs kept out and
gives the handover to them (allocator design, Holds and the late checks). A reviewer who had no
part in the change worked the cases below through the design text and the RTL note on
``refused_q``, with output 5, one-cell packets and ample credit unless a row says otherwise. The
rows give the case as it was reviewed. Before the fix, ``alloc_kept_out_small`` failed only on
SS1 (the full size was not run on that RTL). In the RTL of that time the record steered an output only while it was held, so in the
cases of SS2 to SS6 the output went to the ordinary round robin once the holder's packet had
ended, and it idled at most two cycles at a handover (nine in the SS3 case with 8-flit packets,
where the fix gives seven), not until a lifetime drop. The fix of SS4 and the figures of SS4 and
SS5 were restated after the registered flags and candidate of XF1 to XF7 were merged in. No other
row of either set changes.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - SS1
     - high
     - Inputs 0 and 1 have backlogs of VL 0 packets for output 5 and input 3 of VL 1 packets, with weights of one cell. Input 3's stream records 0 and 1, input 0 wins the handover, and its commit clears input 1 with the rest. During input 0's stream only input 3 is recorded, because input 1's request is never on a chosen VL other than VL 0, and the pointer gives the next handover after input 3 to input 0 again. Input 1 is never served.
     - Built. Only the committing input's bit clears on a commit, so the recorded inputs are served in turn. ``refused_q`` is not held set by the record (see the allocator design for the cost of doing so).
     - alloc_kept_out_small and alloc_kept_out_full, three inputs on two VLs: at most three grants of others between two grants of one input, bounds six and two. Before the fix one VL 0 input had no grant in 600 cycles at the small size (the full size was not run on that RTL).
   * - SS2
     - high
     - Input 3's recorded VL 1 head is discarded at its lifetime, or output 5's link goes down and drop discards every head for it, before the handover. The record stays, so output 5 is offered only to input 3, which has nothing for it, and idles.
     - Built. A bit is kept only while its input asks for the output on some VL, the record steers the output only while a recorded input is offered, and the whole record clears while the output's link is down.
     - alloc_kept_out_*, recorded head discarded at six leads, with and without the link going down: idle at most two cycles, first commit two cycles after the link comes back (bound four).
   * - SS3
     - high
     - Input 3's recorded 33-cell VL 1 head fits only from the shared pool, and the stream's later VL 0 commits take the pool below it. Output 5 then serves nothing, not even input 4's VL 2 packet within VL 2's own reserve, until pool credit returns, which makes VL 2 wait on other VLs' buffers.
     - Built with SS2. A head short of credit forms no request, so its bit clears in the next cycle. The restriction reads that request one cycle old, so such a head can idle the output for one cycle at most.
     - alloc_kept_out_*, recorded MTU head short of pool credit while its input reads another MTU packet, VL 0 streams of 8-flit packets at 12 shows: idle at most seven cycles, bound nine (a packet, the handover cycle and the register). The case has two VLs at the small size, so the VL served beside the short head is VL 0, not a third VL.
   * - SS4
     - high
     - Input 3 is recorded, and R then gives output 5 to input 7 for a flagged VL 0 head. The hold offers output 5 only to input 7 and the record only to input 3, so nothing commits until the flagged head is dropped at its lifetime.
     - Built. R's claim clears the record in the cycle in which the rounds first see it, and no input is recorded while the claim lasts. ``a_waiting_unclaimed`` in ``gd_alloc_hold`` checks that no round sees both. With the registered flags (XF1 to XF7) the claim starts and ends one cycle later, the record follows it as R writes it, and the close on a holder's stale flag comes inside the claim (allocator design, Holds and the late checks).
     - alloc_kept_out_*, output hold beside a recorded input at six offsets: committed four cycles after its flag (bound nine) with the registered flags, three (bound seven) before them, idle at most two cycles (bound three); a_waiting_unclaimed in gd_alloc_hold and a_pass_claimed in gd_alloc in every simulation.
   * - SS5
     - high
     - Input 3 is recorded, and input 4's multicast for outputs 2 and 5 becomes the reservation holder. The reservation opens output 5 only to input 4 and the record only to input 3, so neither commits and output 2 stays reserved and idle, a deadlock at ``HOQ_LIMIT`` 0.
     - Built with SS4. The reservation's mask clears the record like a hold.
     - alloc_kept_out_*, multicast reservation beside a recorded input at six offsets: committed 20 to 21 cycles after showing (bound 24) with the registered candidate, 19 to 20 (bound 23) before it, idle at most two cycles (bound three).
   * - SS6
     - low
     - Input 3, the only recorded input, starts a 33-flit packet on output 2, or holds output 2, just as input 0's packet on output 5 ends. Output 5 idles while inputs 0 and 1 wait, up to about 61 cycles per handover, or 673 with a hold.
     - Built with SS2. The record steers the output only while a recorded input is offered.
     - alloc_kept_out_*, the SS3 case, where the recorded input reads an MTU packet for another output. A hold on the other output was not written as a case.
   * - SS7
     - low
     - The design text says that every input kept out while the chosen VL differs from the last commit's is recorded, without saying that the request must be on the chosen VL. Under that reading input 1's VL 0 request is recorded in the text's own example and wins the handover.
     - Written. The allocator design lists the conditions of a record, on the chosen VL or a multicast, and each way a bit clears.
     - the text; the rule is the one of ``gd_alloc_hold`` and of the SS1 case above.

Credit hold design
------------------

The allocator design gives a credit hold for a flagged head that is short of credit, as a kind of
the output's one claim (allocator design, Credit hold). A reviewer who had no part in it read the
requirements, the plan and that section, before it was built, and worked the cases below through
its rules and formulas. Nothing was simulated in the review. The design was revised to answer each
row, and the fixes are now built. The case of CH2 in a reconfiguration is not written as a test.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - CH1
     - medium
     - Output 5 holds VL 0 for a 10-unit head H that waits on the pool, with 6 units free, and VL 1 has 2 units of reserve left (avail 6 and 8, a difference of one cell). Inputs 0 and 1 each have a one-cell VL 1 head for output 5. Input 0's head commits at 100 from VL 1's reserve, C at 101 takes its debit off both figures of the difference, where it cancels, and E at 102 takes off only the commits of 101. Input 1's head commits at 103 with both units from the pool that H waits on. This recurs after every reserve commit of another VL, and the compare assertion cannot see it because it reads the same figures.
     - No difference is taken. tx sends each other VL of a credit-held output its room, headroom under its reserve plus the pool that the held VL cannot use under its VL_CAP. A debit lowers that room only on its own VL and through the allocator's subtract of every debit in flight, so here VL 1's figure is 0 after input 0's commit. tx also takes a debit off the other VLs' figures only by the units it draws from the pool.
     - tx_credit_small and tx_credit_full with a_held_debit_in_room; alloc_credit_hold_full and alloc_credit_hold_small (credit_hold_two_vl_case: exactly one of the two VL 1 heads commits before the flagged head, which commits 39 cycles after its flag at the small size), with the testbench's check on the held VL's credit at every debit
   * - CH2
     - high
     - At MTU 4096 every reserve is 66 units. Downstream of output 5, VL 0 holds 10 units at a closed gate and new VL 2 packets fill the pool at another, so a flagged 66-unit VL 0 head H takes a credit hold. An old 66-unit VL 1 head fits VL 1's empty reserve exactly but sees a difference of only 10 units and waits. If those gates wait for the token behind this old packet, nothing moves until H is discarded, so the hold makes VL 1 wait on VL 0 during a reconfiguration. With reserves below one packet the rule stops every larger packet of another VL until H commits.
     - Other VLs are judged against their room, which is their exact headroom while H waits on the pool, so the old VL 1 head fits. tx is told the held VL from the claim broadcast, and avail_i moves to cells to pay for the claim's fields (15,811 port bits, from the portlist of make alloc-ports run on a copy with only the new port types). The design states that it adds no dependency between VLs only where every reserve covers the largest packet of its VL, as the interface specification's reserve rule requires, and the known issues list the case outside it.
     - built; top_credit_hold_vl_small and top_credit_hold_vl_full (streams on VL 1 beside the short VL 0 head, which leaves 739 cycles after its arrival at the small size, before its lifetime); the reconfiguration case is not written
   * - CH3
     - medium
     - Inputs 0 to 6 keep backlogs of 66-unit VL 0 packets for output 5, which gets one unit back every second cycle, so every head is flagged before its turn and each handover carries the credit kind over. Input 7's one-cell multicast M for outputs 2 and 5, with its copy for 5 on VL 0, is not ready under the bar, never counts toward its wait threshold or takes the reservation, and is discarded at its lifetime.
     - A multicast head with a copy on a barred channel forms no request but counts toward its wait while its copies are ready and fit apart from the bar, and can become a candidate. R neither sets nor carries over the credit kind on an output in the mask of a candidate, so M takes the reservation when the credit hold it waits for ends.
     - built; alloc_credit_hold_full and alloc_credit_hold_small (credit_hold_multicast_case: two 10-unit flagged heads and a one-cell multicast whose copy is on the held channel; the multicast commits 26 cycles after it showed, between the two heads, at the small size), and a_credit_kind_valid
   * - CH4
     - medium
     - Input 3 holds a credit hold on output 5 for about 132 cycles, or up to the head's lifetime if the returns stop, and also has a flagged head for output 9. Output 9's round robin stops on input 3 and waits for the whole credit hold, so the flagged heads of inputs 0 to 2 on output 9 get no hold. The bound's J and its term N (P + 4) assume holds that end within a few packets, and W was not restated.
     - An output whose picked input holds a credit hold elsewhere moves its pointer past it and picks its next candidate, so J counts output holds only. W is restated with a term Q, the credit waits of the holders ahead of H, which the allocator does not bound, and the known issues list it.
     - built; alloc_credit_hold_full and alloc_credit_hold_small (credit_hold_elsewhere_case: an input holds a credit hold on one output while the other inputs' flagged heads for another output commit within 3 cycles of their flags, bound 23, at the small size), and a_no_wait_on_credit
   * - CH5
     - low
     - In one cycle R picks multicast head M, whose copy for output 5 is on VL 0, as the new reservation holder and turns input 7's claim on output 5 into a credit hold on VL 0. The rule read only the standing reservation, so both stand from the next cycle, E bars M's copy, and output 5 is closed to all but M for about three cycles in which neither M nor H can commit.
     - R blocks the credit kind on every output in the mask of each multicast candidate of the cycle, which includes the reservation it writes. The assertion a_credit_kind_valid checks against both.
     - built; alloc_credit_hold_full and alloc_credit_hold_small (credit_hold_multicast_case, as for CH3), and a_credit_kind_valid and a_reserved_copy_not_held
   * - CH6
     - low
     - Holder p has short flagged heads on (5, VL 0) and (5, VL 1). When the VL 0 head commits, the credit hold moves to VL 1, and E frees VL 0 while the figures it reads still carry VL 0's raw credit, pool included, so one packet of another input on VL 0 can take pool units that the VL 1 head waits on. Nothing checks a changed hold.
     - C registers zero for the other VLs of an output whose claim is, or by the holder's report will be, a credit hold on a VL under which tx did not form the figure. The freed VL is thus judged against zero until its room under the new held VL reaches E, and a_held_figure checks every such figure. Once the held head has gone, the claim keeps the bar on its VL without the room until the holder's other heads are judged against plain figures, so the old VL stays barred until the next credit hold, if any, takes over.
     - built; alloc_credit_hold_full and alloc_credit_hold_small (credit_hold_moves_case: two short heads of one holder on two VLs and a stream of another input on the first, no stream packet between the two heads), and a_held_figure. A planted fault that drops the report from the zero rule fails a_held_figure in that case; the stream count alone did not catch it
   * - CH7
     - low
     - The worked example says that 10 units need about 20 returns at one unit every second cycle. They need 10 returns, which take about 20 cycles.
     - The sentence is corrected.
     - the allocator design, Credit hold, Worked example

No fault was found in the other cases worked: the port count as given before the revision
(15,939 bits), the credit broadcast in cells, one claim per output and the fresh flag at a new
holder, a credit hold that waits on VL_CAP, the end of a credit hold at H's commit, discard or link
loss, two credit holds in one switch, reset, BANK_SWAP, and the channel from the third cycle of an
unchanged credit hold.

Registers between voq, alloc and route
--------------------------------------

The starving flags and the multicast candidate are registered in voq and the load figure in
alloc, so that no signal crosses voq, alloc and route through logic (allocator design, Timing,
Paths between units). A reviewer who had no part in the change read the requirements, the plan
and the design text and worked the cases below on paper. The rows give the design's answer as now
built.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - XF1
     - high
     - Input 1 holds output 5, inputs 2 and 3 flag 5, and ``ptr_q[5]`` is on input 2. Input 1's hold ends while input 2's unflagged commit on 5 is in ``deq_q``, so R ignores input 2's flag and gives 5 to input 3, and the pointer moves past input 2. Each skip costs input 2 up to 15 more holds, so W holds for no N.
     - Built. When the round robin of an output reaches first an input whose commit or discard on that output is in ``deq_q``, the output takes no holder in that cycle and keeps its pointer. It waits in this way for one cycle at most (``skip_q``), because an input that streams on the output would otherwise keep it without a holder for as long as its stream lasts. W gains the terms 2 *S* + 1.
     - alloc_hold_skip_small and alloc_hold_skip_full (a_hold_waits_for_stale in gd_alloc_ucres). A copy of the RTL without the wait failed alloc_hold_skip_small.
   * - XF2
     - medium
     - R's multicast pointer is on slot 17. Input 2 waits on slots 17 and 19 and input 5 on slot 45. Slot 17 commits at *c-1*, R leaves input 2 out in *c* and takes slot 45, so slot 19 waits until the pointer wraps.
     - Built. When the input that the round robin reaches first has a candidate that ``deq_q`` names, R takes no holder in that cycle and keeps the pointer. voq offers that input's next queue one cycle later.
     - alloc_mcres_small (the stimulus above on 8 slots, with the candidates driven by the testbench); a_late_pick_waits in gd_alloc_mcres in every simulation; alloc_full and alloc_small. A copy of the RTL that left the input out, as before, failed alloc_mcres_small. No case builds the stale candidate through the request stages.
   * - XF3
     - medium
     - A flagged head leaves through the discard slot at *d*, and ``starve_q`` in *d+1* still shows it, so R can make its input the holder for a head that has left, or keep a holder's stale hold without ``pass_q``.
     - Built. A discard in ``deq_q`` counts as a commit for the stale-flag rules and for ``pass_q``. The stale flag cannot arise in any case, because E judges a marked head not ready and a discard commits at least one cycle after its mark, so ``starve_q`` is clear by *d+1*. The design text now says so.
     - a_ready_head_valid in gd_alloc_elig and a_no_commit_at_handover in gd_alloc_match, which now covers ``pass_q``, in every simulation; alloc_hold_skip_* ends each hold on a discard and checks that the old holder lets go within two cycles of its head leaving.
   * - XF4
     - medium
     - A multicast reservation takes output 5 after input 1's unicast hold on 5 arose, and later reservations can follow it, so the flagged head waits behind every one of them. The plan serves one claim per output in the order the claims arise, and *M* in W had no bound.
     - Built to the plan's order. A multicast queue whose copy set meets another input's unicast hold is no candidate in voq, and R takes no holder when the candidate it reaches meets a hold that arose since. A reservation and a hold taken in the same cycle count as if the reservation came first. *M* is at most *N* + 1 outside *J*. The cost is listed: a multicast head waits for its reservation while its outputs carry unicast holds.
     - alloc_mcres_small (a candidate that meets another input's older hold waits, one beside its own input's hold is taken); a_holder_ready_when_taken in gd_alloc_mcres in every simulation; alloc_claims_* and alloc_full. No case builds the candidate through the request stages.
   * - XF5
     - low
     - A candidate whose readiness fell in E at *c-1* is picked in *c*, kept in *c+1* by ``fresh_q`` and released in *c+2*, five cycles after the change where the text says four.
     - Built. voq sends the candidate queue's current ``mc_ready_q`` beside the candidate (16 port bits, 15,955 in all), and R takes no holder on a candidate that is not ready.
     - alloc_mcres_small (a candidate no longer ready waits); a_holder_ready_when_taken and a_late_pick_waits in gd_alloc_mcres in every simulation; top_mc_* and the reservation cases of alloc_full.
   * - XF6
     - low
     - A group output whose link falls at *L* still scores its old figure in *L+2*, so a packet whose choice falls there takes the dead output over a live one and is dropped. The interface specification's sentence on the cycle of the figure can be read two ways.
     - Built. route reads alloc's registered link state and ranks a dead output above every live one. The interface specification (Adaptive groups) now says that the choice in *c* sees the heads judged in *c-2*, the link state of *c-2* in the figure and that of *c-1* in the ranking.
     - top_adaptive_* (small and net); the scoreboard ranks a dead output apart from the figures. No case changes a group link within the cycles that the scoreboard leaves open.
   * - XF7
     - low
     - The *J* term and the testbench bounds still count *P* + 4 per holder and one cycle for R to read the readiness, although the design needs one more cycle in each.
     - Built. *J* is (``NUM_VLS`` + 3) *P* + 5 (106.2 cycles at 600 bytes), and the formula-based bounds of the allocator testbench follow the restated design.
     - alloc_starve_*, alloc_starve_cells_*, alloc_claims_*, alloc_between_holds_* and alloc_full.

Credit hold beside the registered flags
---------------------------------------

The credit hold (CH1 to CH7) and the registered flags (XF1 to XF7) were designed from the same
base and merged afterwards. We worked through the rows of both sets against the merged rules
(allocator design, Credit hold, Registered flags and the credit hold). No new review was held, and
the rows below are the ones whose answer changes or gains a condition. Every other row stands as
written.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - row
     - change
   * - CH3
     - Open. voq offers no multicast queue whose copy set meets another input's hold (XF4), so a
       multicast head on a credit-held output is no candidate while the claim stands and does not
       block the credit kind, and the next holder takes the kind over. credit_hold_multicast_case
       fails at both sizes with the multicast behind both heads. It runs alone as
       alloc_credit_hold_mc_small and _full, listed as known failures (Credit hold changes, CR5).
   * - CH4, XF1
     - An output's round robin passes over credit holders first, and the wait for a stale flag
       (``skip_q``) applies to the input that it then reaches. An output never waits for a credit
       holder and waits one cycle at most for a stale flag. ``a_no_wait_on_credit`` and
       ``a_hold_waits_for_stale`` both stand.
   * - CH5
     - The credit kind is blocked by the registered candidates, one cycle old, which are exactly
       the candidates that R may pick in the cycle, so a reservation and a credit hold still never
       start together. ``a_credit_kind_valid`` and ``a_reserved_copy_not_held`` stand.
   * - XF3
     - ``pass_q`` also follows the commits of a credit holder on its output. A credit holder goes
       on committing its other VLs there, so each such commit while another input flags the output
       costs one closed cycle, which the known issues list.
   * - XF4
     - R first passes over every candidate with an output under a credit hold, the holder's own
       input included, and then applies the late pick to the candidates that remain. A credit hold
       therefore moves the pointer past a candidate instead of holding it. alloc_mcres_small checks
       this with a candidate on its own input's credit hold.

Credit hold changes
-------------------

Three changes to the merged credit hold were put to a reviewer who was given only the requirements,
the allocator design's sections on the claims and the changes: a reach bit per output channel, so
that a short head takes a claim only where the largest legal packet can fit (C1), a multicast head
that stays a candidate beside a credit hold (C2), and the bar alone on the held channel once the
held head has gone (C3). Nothing was simulated in the review. C1 was built in the per-head form of
CR1, C2 was not built, and C3 stands as built.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - CR1
     - high
     - The bit compares the largest legal packet. The receiver of top_credit_hold_* (one cell of reserve per VL, a pool of 32 cells, 8 VLs) at MTU 4096 gives min(VL_CAP, 64 - 14) = 50 units below the 66 of the largest packet, so the bit is clear on every VL, the 10-unit head takes no claim and the streams take every returned cell until its lifetime.
     - tx sends each VL's reach figure in cells, min(VL_CAP, pool - sum over u != v of res[u]), zero while the link is down and before POOL, and the request stage compares each short head's own charge with its channel's figure. The figures run from tx to every voq (768 bits into each at full size) and none pass through alloc (allocator design, Credit hold, Reach).
     - built; tx_credit_small and tx_credit_full check every figure against the testbench's own and see figures both above and below the largest packet; voq_req_credit_small and _full drive figures below a head's charge; alloc_starve_* (a head above its reach among a stream) and top_credit_hold_* pass; a_reach_covers_reserve and a_short_has_reach
   * - CR2
     - medium
     - With packets still queued, MTU is written from 4096 to 1024. The bit is then set toward a pool of 40 units, and a queued 4,116-byte head takes a claim and bars its channel until its mark.
     - The per-head compare of CR1 judges the queued head by its own charge.
     - built with CR1; no test writes MTU with packets queued
   * - CR3
     - high
     - A set bit does not make sure that H ever fits. With VL_CAP at 66 units, H of 66 units takes a credit hold while VLs 1 to 7 commit two-unit packets in nearly every cycle, and the allocator takes each debit in flight off every VL, so H is judged against 62 or 64 units and never commits.
     - Listed, not fixed (known issues). The reviewer's fix, to stop taking other VLs' debits off the held VL's figure in C and E once the hold has stood four cycles, is not built.
     - none; no test drives other VLs in every cycle beside a head whose charge equals its reach
   * - CR4
     - high
     - The report's first rule keys on "still ready", so a credit hold survives a head that has fallen beyond its reach after a smaller advertisement, and the holder's other heads are judged against the room meanwhile.
     - The first rule reads "still ready, and fitting or short within its reach". A head beyond its reach ends the report, and with it the credit kind.
     - built; voq_req_credit_small and _full (the reference report applies the same rule with random reach figures); no test re-advertises a smaller pool during a credit hold
   * - CR5
     - high
     - C2 does not give CH3. At the handover the new holder's claim is an output hold, because the candidate keeps the credit kind off, the late pick finds that newer hold, voq takes the head out of the candidates, and the new holder's report sets the credit kind in the next cycle, so the multicast waits for every later short head.
     - C2 is not built, and the rule on main stands: a multicast head whose copy set meets another input's hold of either kind is no candidate. The reviewer's fix is a pending multicast record in R (the first candidate passed over for a standing credit hold, no credit kind anew or carried over on its outputs, taken ahead of the pointer once no credit hold stands on its mask), which is not built.
     - alloc_credit_hold_mc_small and _full, listed as known failures (known issues)
   * - CR6
     - high
     - C2 ties two outputs through the candidate's input: a candidate passed over for a long credit hold on output 5 also keeps the credit kind off output 6, where its own input's short head then starves behind the streams until its mark.
     - Not built with C2. The pending record of CR5 would block the credit kind only on outputs where it waits for a standing credit hold, and the remaining coupling would go into the bound.
     - none; C2 is not built
   * - CR7
     - medium
     - The bar alone keeps the credit kind standing between two credit holds of one holder on two VLs, so a multicast candidate on that output waits through up to NUM_VLS credit waits of one claim.
     - Listed as a weakness. It arises only beside a candidate that the credit kind must wait for, which C2 would have made common.
     - none
   * - CR8
     - low
     - C2 says that R holds its pick beside a credit hold, while the allocator design says that R passes over it.
     - The design text keeps R passing over such a candidate, as built. C2 is not built.
     - alloc_mcres_small
   * - CR9
     - low
     - C1's example says that a second input's one-cell flagged head commits within the output hold's bound. On a channel whose bit is clear it shows its flag only while it fits and commits through the ordinary rounds.
     - The example is restated. With the per-head figure the one-cell head is within its reach and takes the claim of either kind, and a head beyond its reach shows its flag only in the cycles in which it fits, so it commits through the ordinary rounds and the output hold's bound does not cover it.
     - the allocator design, Credit hold, Reach; alloc_starve_* (the one-cell flagged head commits 3 cycles after its flag, bound 9)

The reviewer found sound: the reach figure equals ``avail[v]`` with ``out[v]`` at zero and the
other VLs at their reserves, a link that falls ends the report, the flag and the claim, a clear
reach with H the only flagged head ends the claim, and the move from the bar alone to a credit hold
on another VL. The bound W was not recomputed.

The RTL that this section answers also moves tx's use of the claim two cycles later (allocator
design, Credit hold, Cycle by cycle), which the review did not see.

Shallow-queue rule
------------------

A rule that makes the request stage pass over a queue that M1 may empty, and ask for a head off the
output's chosen VL where that queue holds the only ready head on it, was built on a branch as the
second attempt at the permutation rate (allocator design, Current RTL). It was reviewed after its
RTL by a reviewer given only the requirements and the allocator design's sections on the credit
loop, eligibility, the request stages, the VL choice and the rounds. Its two findings keep it out of
the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - PR1
     - high
     - Input 2 has one VL 0 packet Q and a backlog of 2-cell VL 3 packets R for output 5, which has chosen VL 0. E asks for Q after each commit of R, M1 voids it while the output carries R, E then calls Q shallow and asks for R off the chosen VL, and M1 grants R once the output frees. Q waits until its lifetime, and the starvation hold keeps choosing VL 0 without serving Q.
     - The rule is not built. The reviewer's fix is to call a queue shallow only when M1 can take it (the output not held for a longer packet and the input's commit of the cycle before not a multi-cell packet of another queue) and never to pass over a flagged queue.
     - none; the rule is not in the RTL
   * - PR2
     - medium
     - With input 3 filling output 5 with 2-cell packets in every other cycle, input 2's requests for Q and R alternate in a phase that puts R, off the chosen VL, in the cycles in which the output frees, so input 2 gets no grant on output 5 until its starvation hold.
     - As PR1.
     - none; the rule is not in the RTL

The reviewer found sound: the credit bypass behind a one-cell commit, no double grant and no
negative credit, order on deterministic VLs, gates and multicast, and the VL weights with both VLs
backlogged.

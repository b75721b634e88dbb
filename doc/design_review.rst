Design review
=============

The architecture, and every later change to it, was reviewed by reviewers who had no part in it.
They worked concrete cases through the plan or the built design and reported the faults they
could show. The table keeps each failing case with its fix, or the reason there is none, and the
test or run that covers it. A test named here runs in ``make test``, and a name ending in ``*``
runs at several build sizes. A fix marked planned belongs to work that is not yet in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 8 7 32 32 21

   * - case
     - severity
     - failing case
     - fix
     - covered by
   * - DR1
     - high
     - Two allocator rounds in one cycle need about 6 ns against the 2.778 ns period.
     - Superseded by DR1, second. The first build ran one round per cycle, with the VL choice in
       the registered request stages and unmatched requests retried.
     - top_perm58_full, top_uniform90_full, make synth
   * - DR2
     - high
     - Registered request stages grant one head twice or overdraw one credit, or halve the rate
       when blocked.
     - A bypass of the previous grants, next pointers in a 1R1W array and the first entries of
       every queue in flops.
     - alloc unit test (back-to-back grants, two inputs and one credit), top_perm58_*
   * - DR3
     - medium
     - One VL of one-cell packets needs 188 cells of credit around a 520 ns loop, not 104.
     - The per-VL cap defaults to the reserve plus 188 cells.
     - top_loop187_full
   * - DR4
     - medium
     - A full tx FIFO delays the token past 16 cycles.
     - The backlog between the read engine and the link is capped in flits and bytes (S6).
     - top_token_delay_*
   * - DR5
     - high
     - A link that is down before the start never gets a token, so its dependent outputs wait
       forever.
     - Inactive input channels count as having their token and dead outputs as having sent it. A
       link that comes up while ACTIVE stays out of service.
     - top_reconf_link_down_*, top_link_repair_*
   * - DR6
     - high
     - An output with an empty mask sends its token before the start token, and the IDLE neighbour
       discards it.
     - The start token goes first on every port, and a token of epoch C + 1 arriving while IDLE
       starts the reconfiguration.
     - reconf unit test, top_empty_mask_start_*
   * - DR7
     - high
     - Packets routed by the new function and still queued at completion are not old in the next
       reconfiguration.
     - An outstanding count per bank and input channel, where old means the current bank.
     - top_reconf_back_to_back_*, top_held_across_swap_*
   * - DR8
     - high
     - A new multicast packet that reserves an output blocks the old packet that its own token
       waits for.
     - A reservation is kept only while its head is eligible on every output of the copy set.
     - alloc unit test, top_mc_gated_*
   * - DR9
     - high
     - A reset of one switch with its links up loses flits and leaks credit.
     - Reset clears the port enables, and a link is up only while both ends enable it.
     - top_reset_traffic_*
   * - DR10
     - medium
     - Padding a truncated packet needs writes that the input cannot absorb.
     - A packet ends at its last received flit, and its charge is still returned in full.
     - top_eop_early_*, top_eop_late_*, top_link_down_*
   * - DR11
     - medium
     - A head-of-queue lifetime that counts the token wait drops packets in a long reconfiguration.
     - The timer runs only during credit or arbitration waits, and a head that has waited three
       quarters of its lifetime holds its output (allocator design, Starvation reservation).
     - top_reconf_hoq_*, top_reconf_hoq_full on seeds 1 to 3
   * - S1
     - high
     - Two multicast heads each reserve an output that the other needs, so neither is granted.
     - One switch-wide reservation holder, chosen round robin.
     - alloc unit test
   * - S2
     - high
     - An input link fails after the read engine has sent every received flit, so no tail is read
       and the output hangs.
     - The read engine closes the packet with one extra eop flit.
     - ibuf unit test, top_link_down_*
   * - S3
     - high
     - A port that was down during a reconfiguration keeps routing with the old bank after repair.
     - Every bank select follows the new current bank at the swap.
     - top_link_repair_*
   * - S4
     - high
     - A channel counts as processed after link-down while an old header is still on its way to the
       queues.
     - rx sends a link-down marker down the header path, and the channel is inactive only once it
       reaches the queues. A port that never came up counts as down from reset.
     - top_header_in_flight_*, the reconf pipeline model, make net
   * - S5
     - medium
     - Pool credit given to an idle VL is never recovered, so another VL runs at a quarter of line
       rate.
     - The sender keeps the pool accounting from the advertised reserves and pool.
     - top_vl_after_idle_full
   * - S6
     - medium
     - A backlog cap of five flits throttles one-cell packets, while eight flits miss the token
       delay.
     - Room means one flit under a cap of 10 flits or 768 bytes, whichever is reached first.
     - top_perm58_*, top_uniform90_full, top_token_delay_*
   * - DR1, second
     - high
     - One round per allocation is not the iterative allocator asked for, and it still missed 360
       MHz by about 0.8 ns from the debit register through the credit compare into the reservation.
     - Two rounds per allocation, the second in the next stage over the ports still free, with the
       credit and the multicast readiness registered between the debit and the reservation.
     - alloc unit test (a pair that only the second round matches), top_perm58_*, top_uniform90_*,
       top_latency_*
   * - DR12
     - high
     - A pipelined second round gives output 5 to input 1 while the next first round gives it to
       input 0, so output 5 has two sources and is debited twice after one compare.
     - A second-round grant commits only where the first round beside it, the discard slot and the
       reservation leave its ports untouched, and both rounds' commits feed the next bypass.
     - alloc unit test (two sources for output 5), a_one_grant_per_output, a_credit_not_negative
   * - DR13
     - medium
     - A credit compare with an MTU margin never passes a 4 KB head on a channel that one-cell
       packets keep busy.
     - The compare takes off the actual charge of the commit in flight.
     - alloc unit test (a long head behind a one-cell stream), top_loop187_full
   * - A1
     - high
     - An input that streams one-cell packets keeps its output, because its own next packet is
       always offered first, and another input's head waits until its lifetime.
     - A flag per output (refused_q), set when another input's request is kept out by the hold,
       stops offering the output to the holder until it commits to someone else.
     - alloc unit test (a stream and a waiting input)
   * - A2
     - medium
     - A first-round accept killed by a late check keeps its input out of the second round, so its
       packet for an idle output waits.
     - The input takes part in the second round without the outputs of the killed accept.
     - alloc unit test (a packet for an idle output beside a late tail)
   * - A3
     - high
     - A discard commits over a pending grant not yet taken, so that packet is never read, its
       cells leak and the reconfiguration waits forever.
     - The late check on a pending grant applies to the discard slot too.
     - alloc unit test, random traffic with discards and read stalls
   * - A4
     - medium
     - With two VLs from one input to one output, a request behind another queue's commit is void,
       so one-cell packets run at w/(w+1) per cycle.
     - Behind a one-cell commit of its own input, a request is granted when its head fits after one
       more cell.
     - alloc unit test (two VLs from one input to one output)
   * - A5
     - medium
     - When an output's link goes down, commits made on earlier credit present debits to counters
       that tx has cleared, so a counter underflows.
     - A commit to an output whose link is down is killed, tx leaves debits out of its cleared
       counters, and a_credit_not_negative is checked only while the link is up.
     - top_link_down_*, alloc unit test (random traffic with link drops)
   * - DR4, second
     - medium
     - A token that waits for every flit in the output backlog also waits for other VLs' packets
       granted after the last old tail, and the delay reached 17 to 31 cycles.
     - A token waits only for the flits of its own VL, counted per output VL, and then goes at the
       next flit boundary. The port-wide hold on new grants is gone.
     - top_token_delay_*, top_token_overtake_*
   * - DR14
     - high
     - A token that waits for a packet boundary sits about 61 cycles behind a 4,116-byte packet of
       another VL.
     - A token is one flit and may go between two flits of another VL's packet, and rx takes it off
       the packet stream.
     - top_token_mid_packet_*
   * - DR15
     - high
     - A per-VL count in tx from crossbar arrival misses an old tail still in the read engine or
       crossbar, so the token could pass it.
     - The count is raised from the read engine's issue and lowered when the flit leaves on the
       link. tx sees the issue two cycles after it, and the processed event of a tail reaches
       the token choice no earlier than four cycles after the tail's issue.
     - top_token_last_tail_*, the scoreboard's per-channel order check
   * - T1
     - high
     - A token discarded just before its link falls has its return made in the new session, so the
       sender holds two token credits and can overwrite an unprocessed slot.
     - A token that arrived before its link fell gets no return, and pending token returns are
       cleared with the rest of the credit state at the fall. a_token_return_expected checks the
       sender side.
     - ibuf_full, ibuf_small, ibuf_bank_run (a token owed at each of 16 link falls). The directed
       top-level case is not written.
   * - T2
     - medium
     - A token of epoch C while IDLE may be read as a duplicate start, and its credit is lost.
     - Start rules apply to a token only at epoch C+1 while IDLE. Every other wrong epoch is
       TOKEN_EPOCH, with its credit returned at once.
     - top_rx_token_discard_small and _net (epochs C and C+3 while IDLE, C+2 while ACTIVE, each
       return checked)
   * - T3
     - medium
     - With different ACTIVE_VLS at the two ends, a token for an inactive channel enters a slot
       that is never processed, or is TOKEN_EPOCH, depending on a race.
     - Every token on a VL below NUM_VLS gets exactly one return, and a token on a VL not below
       ACTIVE_VLS enters no slot.
     - top_rx_token_discard_*, a_token_takes_one, a_token_return_taken, a_token_slot_or_return,
       a_token_one_owed. The race at completion and the network case are not run.
   * - T4
     - medium
     - A token whose VL is past the build's count and whose epoch is C+1 starts a reconfiguration
       for a channel that does not exist.
     - The VL is checked before the epoch. Such a token starts nothing, takes no slot, gets no
       return and is counted.
     - top_rx_token_discard_small and _net (one of epoch C+1 while IDLE)
   * - T5
     - low
     - A C+1 token in the same cycle as a wrong-epoch start token on a lower port is judged with
       that start and left with no outcome.
     - A C+1 token while IDLE is judged on its own and starts the reconfiguration.
     - reconf_full, reconf_small, a_token_starts_idle. The same-cycle top-level case is not
       written.
   * - T6
     - medium
     - When the receiver needed a discarded token (a start that overlapped its reconfiguration),
       returning its credit does not bring the token back, so the next reconfiguration waits.
     - None. Overlapping reconfigurations are later work, and the firmware waits for completion on
       every switch before the next start (known issues).
     - not built
   * - H1
     - high
     - With the early offer, input 0's B commits on output 5 while input 9's tail slips, and C then
       commits over the pending B on the late check of input 0 alone. B is lost with its cells and
       credit.
     - The first late check is the take: any commit on an input whose pending grant is not
       taken in this cycle is killed. The inputs a grant waits on are found from registers.
     - a_no_commit_over_pending, a_pending_kept in alloc_full, alloc_small and the top-level tests.
       The directed unit case is not written.
   * - H2
     - high
     - An idle input's discard commits over its pending grant B, which waits on another input's
       slipped tail, as in A3.
     - The late check of H1 applies to the discard slot.
     - as H1
   * - H3
     - high
     - With the early offer, tx takes the VL of another input's packet for an old tail that
       slipped, so the per-VL count misses the tail (DR15).
     - tx keeps the debits' VLs in order per output and moves to the next at each packet's first
       issued flit.
     - not built. Planned: top_token_last_tail_* with another input's packet of another VL after
       the tail, a_arrival_vl.
   * - U1
     - high
     - With every input flagged for output 5, an input's flagged heads on VL 0 to VL 3 are served
       one per 16 holds, lowest VL first, so its VL 3 head is marked.
     - An input's hold serves all its flagged heads for the output, round robin over its VLs.
     - top_reconf_hoq_full on seeds 1 to 3 (no HOQ drop), alloc_starve_cells_*
   * - U2
     - medium
     - Output 5 gets one unit back every 2 cycles and one-unit heads of other inputs take each, so
       a flagged 10-unit head never fits and is marked.
     - The credit hold: a flagged head that is ready but short makes the claim keep its channel's
       returns for it. Its wait for returns is not bounded (known issues).
     - alloc_credit_hold_*, top_credit_hold_*
   * - U3
     - medium
     - A holder busy with 200 discards keeps its output closed to every other input while its
       head's timer runs.
     - A held output is closed only in a round whose requests carry the holder's starving request.
       The bound names that time S and does not limit it.
     - alloc_starve_full (the V1 case)
   * - U4
     - low
     - The bound counted one cycle per flit, while a busy output issues at the link rate, so a
       holder waits about 186 cycles at MTU 4096, not 103.
     - The bound is given at the link rate.
     - top_reconf_hoq_full (longest wait 266, 311 and 258 cycles on seeds 1 to 3, against 512 from
       flag to mark)
   * - V1
     - medium
     - A suspension of the hold while its holder runs discards reaches M1 two cycles late, so the
       output idles in the wrong phase, and 200 discards alone outlast the time from flag to mark.
     - M1 and M2 close a held output only when their own requests carry the holder's starving
       request, and R keeps no suspension. S is not limited.
     - alloc_starve_full (output 2 idle in 0 of 258 cycles)
   * - V2
     - high
     - An input that holds outputs 5 and 6 takes each request out for the other and accepts
       neither, so both idle until the marks.
     - An input holds one output at most (W1), and only requests for outputs it does not hold are
       taken out.
     - a_one_hold_per_input, top_reconf_hoq_full on seeds 1 to 3, alloc_starve_full
   * - V3
     - medium
     - A credit hold on (5, VL1) does not stop one-unit packets on VL2 from taking every pool unit,
       so the held head never fits.
     - A packet on another VL of a credit-held output gets credit only up to its room, which tx
       works out (allocator design, Credit hold).
     - alloc_credit_hold_*, top_credit_hold_vl_*
   * - V4
     - high
     - A credit hold of input 7 bars input 3's flagged head, which R still sees ready, so input 3
       keeps an output hold it cannot use and the output idles.
     - The output hold and credit hold are one claim register per output, and the holder's own
       flagged heads are never barred.
     - alloc_credit_hold_* (partners 2 and 3)
   * - W1
     - high
     - Nothing limits the outputs one input holds, so input 0 takes all 16 outputs at once and the
       links run at under a quarter of their rate.
     - An input holds one output at most. Outputs without a holder pick in one separable round, and
       an output whose pick holds another keeps its pointer there (term J).
     - a_one_hold_per_input, top_reconf_hoq_full on seeds 1 to 3, alloc_starve_full
   * - W2
     - medium
     - At the end of a hold the old holder's unflagged packet commits on a request formed under the
       hold, ahead of the next holder's flagged head, which the bound does not count.
     - Only a request that E formed from a flagged head (its starving bit) closes the held output.
     - a_held_output_to_holder, top_reconf_hoq_full on seeds 1 to 3
   * - W3
     - low
     - The design did not say in which cycle the starving flag reflects a dequeue, so a new head
       could be taken as flagged.
     - drop clears the flag register in the cycle in which it sees the dequeue on deq_o.
     - a_starve_clear_after_pop (event simulator only, known issues)
   * - W4
     - low
     - For HOQ_LIMIT 1 to 3 the flag comes one tick before the mark, and at 1 holds form under
       ordinary load.
     - The flag needs a timer of at least two ticks, and the hold is meant for HOQ_LIMIT of 4 and
       above.
     - top_drop_hoq_* (HOQ_LIMIT 1)
   * - F1
     - high
     - drop judged only the registered head, so a stream granted every cycle kept going out on a
       FAULTY output for up to 8 cycles after BVALID.
     - In the cycle a head leaves, drop judges the entry behind it, so the mark reaches both rounds
       one cycle after the write is in force.
     - top_faulty_stream_* (last unicast grant one cycle after BVALID)
   * - F2
     - low
     - A multicast request judged before a FAULTY write can commit with the faulty output in the
       second round, one cycle after the last unicast grant.
     - None. The interface specification gives the multicast bound one cycle later than the unicast
       one.
     - top_faulty_stream_*. No test makes the second-round grant.
   * - DR16
     - high
     - Output busy judged in the request stage from a registered broadcast gives one 256-byte
       packet per 5 cycles (0.20), against the 0.244 that 90% load needs.
     - Busy stays in the allocator's hold state, which takes the read engine's release in the cycle
       it arrives.
     - alloc_claims_* (no idle cycle at a handover), top_uniform90_full
   * - DR17
     - high
     - Two exclusive claims on one output each bar the other's head, and the output idles until a
       lifetime drop.
     - One claim per output. A head that meets another input's claim is not eligible there, and a
       reservation and a credit hold never stand on one output.
     - alloc_claims_*, alloc_credit_hold_*, a_reserved_copy_not_held, a_credit_kind_valid
   * - DR18
     - high
     - A request that names only the head's charge lets the bypass grant a 33-cell entry whose
       charge the allocator never saw.
     - The request carries the charges of the head and of the entry behind it, and the read engine
       takes the descriptor from its own voq.
     - alloc_claims_*, voq_req_*, top_perm58_full
   * - DR19
     - high
     - A VL choice over heads that wait on credit keeps choosing a full VL and stops the other,
       which can deadlock a ring with a dateline.
     - The VL requests count only heads that are ready and fit their whole packet.
     - alloc_claims_* (VL 1 served 200 of 200 cycles). The ring case is not run.
   * - DR20
     - low
     - A BANK_SWAP under traffic lets a queued multicast read its copy VLs from the new map.
     - BANK_SWAP is accepted only while IDLE with every port disabled and STATUS.EMPTY set, and
       refused with SLVERR otherwise.
     - csr_full, csr_small, csr_net, top_bank_swap_ports_*, top_bank_swap_empty_*
   * - R1
     - medium
     - voq pops a granted packet before the read engine takes it, so the engine would read the next
       packet with the old grant.
     - voq keeps the granted descriptor in one register per input (grant_desc_q).
     - voq_req_*, every top-level and network test
   * - R2
     - low
     - A unicast packet reads its output VL at routing and a multicast copy at the head, so a map
       write after a swap with packets queued splits them.
     - BANK_SWAP is refused while any port is enabled. A swap just after a port is disabled can
       still meet this (known issues).
     - csr_full, csr_small. The swap window is not tested.
   * - R3
     - low
     - The text said each input's multicast candidate reads the link state, which R did not.
     - None needed. The candidate reads it through the copy set, as before the move.
     - alloc_full, alloc_small and the multicast tests, logs identical
   * - R4
     - low
     - The stage table and the text disagreed on whether the starving flags are registered.
     - The stage table gives the flags, the candidate and the marks their own rows.
     - top_reconf_hoq_full on seeds 1 to 3, alloc_starve_*
   * - K1
     - medium
     - M2 runs requests formed under the old hold one cycle after a handover, so an unflagged
       33-flit packet of a third input commits between two holds.
     - M2 keeps the hold of the cycle before and closes the output in the cycle after its own hold
       changes.
     - a_no_commit_at_handover, alloc_between_holds_*, top_reconf_hoq_full on seeds 1 to 3
   * - SS1
     - high
     - With inputs 0 and 1 on VL 0 and input 3 on VL 1, input 0's commit cleared input 1's record
       with the rest, so input 1 was never served.
     - Only the committing input's bit clears on a commit, so the recorded inputs are served in
       turn.
     - alloc_kept_out_* (at most three grants of others between two grants of one input)
   * - SS2
     - high
     - A recorded head that is discarded, or whose output link goes down, leaves the output offered
       only to an input with nothing for it.
     - A bit is kept only while its input asks for the output, the record steers only while a
       recorded input is offered, and it clears while the link is down.
     - alloc_kept_out_* (idle at most two cycles)
   * - SS3
     - high
     - A recorded head that fits only from the pool loses that pool to the stream, and the output
       then serves nothing.
     - A head short of credit forms no request, so its bit clears in the next cycle.
     - alloc_kept_out_* (idle at most seven cycles, bound nine)
   * - SS4
     - high
     - A recorded input beside a new output hold of another input closes the output to both until a
       lifetime drop.
     - R's claim clears the record in the cycle in which the rounds first see it, and no input is
       recorded while it lasts.
     - alloc_kept_out_*, a_waiting_unclaimed, a_pass_claimed
   * - SS5
     - high
     - A recorded input beside a multicast reservation on the same output deadlocks at HOQ_LIMIT 0.
     - The reservation's mask clears the record like a hold.
     - alloc_kept_out_*
   * - SS6
     - low
     - The only recorded input starts a long packet on another output just as the stream ends, so
       the output idles while others wait.
     - The record steers the output only while a recorded input is offered.
     - alloc_kept_out_* (the SS3 case). A hold on the other output is not written as a case.
   * - SS7
     - low
     - The design text did not say that a recorded request must be on the chosen VL.
     - The allocator design lists the conditions of a record and each way a bit clears.
     - the text, gd_alloc_hold
   * - CH1
     - medium
     - A credit hold judged other VLs by the difference of two figures, in which a debit in flight
       cancelled, so a VL 1 head took pool units that the held VL 0 head waited on.
     - tx sends each other VL of a credit-held output its room, and takes a debit off the other VLs
       only by its pool part.
     - tx_credit_*, a_held_debit_in_room, alloc_credit_hold_* (credit_hold_two_vl_case)
   * - CH2
     - high
     - The difference rule made an old VL 1 head that fits its own reserve wait on the held VL 0, a
       dependency between VLs during reconfiguration.
     - Other VLs are judged against their room, their exact headroom while the held head waits on
       the pool. The VLs stay independent where every reserve covers the largest packet of its VL.
     - top_credit_hold_vl_*. The reconfiguration case is not written.
   * - CH3
     - medium
     - A multicast copy on a credit-held channel never counts toward its wait while the credit kind
       passes from holder to holder, and it is discarded at its lifetime.
     - Not fixed. voq offers no multicast queue whose copy set meets another input's hold (XF4), so
       the head waits for every holder. The pending record of CR5 is the proposed fix.
     - alloc_credit_hold_mc_*, a listed known failure
   * - CH4
     - medium
     - An output's round robin waits on an input that holds a long credit hold elsewhere, so
       flagged heads of other inputs get no hold.
     - An output passes over credit holders first, and the stale-flag wait then applies to the
       input it reaches. The bound gains a term Q for credit waits, which the allocator does not
       bound.
     - alloc_credit_hold_* (credit_hold_elsewhere_case), a_no_wait_on_credit,
       a_hold_waits_for_stale
   * - CH5
     - low
     - A reservation and a credit hold that start in the same cycle on one output close it to both
       for about three cycles.
     - R blocks the credit kind on every output in the mask of each registered multicast candidate,
       which includes any reservation it writes.
     - alloc_credit_hold_*, a_credit_kind_valid, a_reserved_copy_not_held
   * - CH6
     - low
     - When a credit hold moves to another VL of the same holder, the freed VL is judged against
       raw credit and takes pool units that the new held head waits on.
     - C registers zero for the other VLs while tx's figure was formed under another held VL, and
       the claim keeps the bar on the old VL until the next credit hold takes over.
     - alloc_credit_hold_* (credit_hold_moves_case), a_held_figure
   * - CH7
     - low
     - A worked example miscounted the returns that 10 units need.
     - Corrected.
     - the text
   * - XF1
     - high
     - With registered flags, R ignored a stale flag and moved the pointer past that input, which
       then waited up to 15 more holds.
     - The output takes no holder for one cycle and keeps its pointer (skip_q), at most one cycle.
       The bound gains 2 S + 1.
     - alloc_hold_skip_*, a_hold_waits_for_stale
   * - XF2
     - medium
     - A multicast candidate that had just committed made R skip the rest of its input's waiting
       queues until the pointer wrapped.
     - R takes no holder in that cycle and keeps the pointer, and voq offers the next queue one
       cycle later.
     - alloc_mcres_small, a_late_pick_waits. No case builds the candidate through the request
       stages.
   * - XF3
     - medium
     - A flagged head that leaves through the discard slot could still show in starve_q and give or
       keep a stale hold.
     - A discard counts as a commit for the stale-flag rules and pass_q. pass_q also follows a
       credit holder's commits on its other VLs, which costs a cycle each (known issues).
     - a_ready_head_valid, a_no_commit_at_handover, alloc_hold_skip_*
   * - XF4
     - medium
     - Reservations taken after a unicast hold could follow each other on its output, so the
       flagged head's wait had no bound in M.
     - A multicast queue whose copy set meets another input's hold is no candidate, and R first
       passes over every candidate with an output under a credit hold. M is at most N + 1.
     - alloc_mcres_small, a_holder_ready_when_taken, alloc_claims_*
   * - XF5
     - low
     - A candidate whose readiness fell was released five cycles after the change, one more than
       the text says.
     - voq sends the candidate queue's current readiness beside it, and R takes no holder on a
       candidate that is not ready.
     - alloc_mcres_small, a_holder_ready_when_taken, a_late_pick_waits
   * - XF6
     - low
     - A group output whose link falls still scores its old figure two cycles later, so a packet
       can take it and be dropped.
     - route reads the allocator's registered link state and ranks a dead output behind every live
       one (interface specification, Adaptive groups).
     - top_adaptive_*. No case changes a group link within the cycles the scoreboard leaves open.
   * - XF7
     - low
     - The J term and the testbench bounds still counted P + 4 per holder.
     - J is (NUM_VLS + 3) P + 5, and the testbench bounds follow.
     - alloc_starve_*, alloc_starve_cells_*, alloc_claims_*, alloc_between_holds_*, alloc_full
   * - CR1
     - high
     - A reach bit that compares the largest legal packet is clear on every VL toward a small
       receiver, so a short 10-unit head takes no claim.
     - tx sends each VL's reach figure, and the request stage compares each short head's own charge
       with it.
     - tx_credit_*, voq_req_credit_*, alloc_starve_*, top_credit_hold_*, a_reach_covers_reserve,
       a_short_has_reach
   * - CR2
     - medium
     - With packets queued, MTU is lowered and a queued large head takes a claim it can never use.
     - The per-head compare of CR1 judges the head by its own charge.
     - none. No test writes MTU with packets queued.
   * - CR3
     - high
     - A head whose charge equals its reach never fits while other VLs commit in nearly every
       cycle, because every debit in flight is taken off its VL too.
     - Other VLs' debits judged against the held VL's room stay off its figure in C and E, and tx
       takes other VLs' pool draws off a VL only beyond the pool it cannot use.
     - alloc_credit_hold_reach_*, top_reach_held_*
   * - CR4
     - high
     - A credit hold survives a head that fell beyond its reach after a smaller advertisement.
     - The report keeps a credit hold only for a head that fits or is short within its reach.
     - voq_req_credit_*. No test re-advertises a smaller pool during a hold.
   * - CR5
     - high
     - Keeping a multicast head a candidate beside a credit hold and letting it go ahead at the
       handover (C2) does not give CH3, because the new holder's claim takes it out again.
     - C2 is not built. A pending multicast record in R splits the head, and its copy takes the
       held output's next claim (MS1 to MS8).
     - alloc_credit_hold_mc_*, top_credit_hold_mc_*
   * - CR6
     - high
     - C2 ties two outputs through the candidate's input, so its own short head on another output
       starves.
     - C2 is not built.
     - none
   * - CR7
     - medium
     - The bar alone keeps the credit kind between two credit holds of one holder, so a multicast
       candidate waits through every credit wait of one claim.
     - Listed as a weakness.
     - none
   * - CR8
     - low
     - C2 and the allocator design disagreed on whether R holds or passes over a candidate beside a
       credit hold.
     - R passes over it, as built.
     - alloc_mcres_small
   * - CR9
     - low
     - An example said a head beyond its reach commits within the output hold's bound.
     - Restated. Such a head shows its flag only while it fits and commits through the ordinary
       rounds.
     - alloc_starve_*
   * - PR1
     - high
     - A shallow-queue rule asks for a multi-cell VL 3 packet off the chosen VL after each void
       request for a lone VL 0 packet, which then waits until its lifetime.
     - The rule is not built. The proposed fix calls a queue shallow only when M1 can take it and
       never passes over a flagged queue.
     - alloc_shallow_same_input_*, top_shallow_same_input_*
   * - PR2
     - medium
     - Under the same rule a stream of another input sets a phase in which the lone packet's input
       gets no grant until its starvation hold.
     - The refusal and the record closed the holder at every handover where its lone packet's VL
       was chosen. The holder's request on the chosen VL is offered while that VL differs from
       the VL of the output's last commit (the turn offer).
     - alloc_shallow_other_input_*, top_shallow_other_input_*
   * - TO1
     - medium
     - The wait bound on a free output assumed that the head commits at the first handover with
       its VL chosen and its input first on the VL's pointer. With the VL's turn going on, the
       head's input is kept out without a record, and an input recorded on another VL takes the
       handover alone and moves the pointer, so the stated figure of 5 was reached with no margin.
     - The derivation allows one such handover in a wait, with its pointer move, which gives
       B = 3 + 2K + 2(K + 1)A. The test figures are unchanged.
     - top_wait_weighted_* (the case's weights, checked against 5 packets), alloc_lone_head_*,
       alloc_shallow_*, top_lone_head_*, top_shallow_*. The bound itself was worked by hand.
   * - TO2
     - low
     - M2 took the turn offer's VL comparison of its own cycle but the requests of the cycle
       before, so a holder's stream on one VL could commit in M2 over the refusal when the VL
       choice turned between the two cycles.
     - M2 uses the comparison registered in its allocation's M1 cycle. An assertion checks that
       a commit opened only by the turn offer is off the last VL.
     - alloc_turn_m2_*
   * - TO3
     - low
     - Behind the holder's single-flit grant, the turn offer opened the holder's long request on
       the chosen VL, whose keep deferred every other input, so the holder won the VL's turn with
       no round robin.
     - M1 gives no turn offer where the holder's request would keep the output behind its own
       single-flit grant. An assertion checks that no turn-offer commit lands while another
       input is deferred.
     - alloc_turn_keep_*
   * - TO4
     - low
     - The allocator design's example of the turn offer had input 0 win the handover after the
       holder's next VL 1 packet, but V's choice for the slot behind the lone packet stays on
       VL 0, so input 0 goes directly behind it.
     - Example corrected.
     - alloc_shallow_other_input_*, top_shallow_other_input_* check the lone packet's wait. No
       test checks the source behind it.
   * - DR21
     - high
     - With look-past VL requests, a lone one-cell VL 0 packet is counted as in flight while its
       output carries the input's VL 1 stream, and the VL choice locks into a phase that starves
       it.
     - A request counts as in flight only where its output is free for its slot (alloc's busy
       outputs and the debit of the cycle before) and it is on the chosen VL, so the lone
       packet's VL stays counted while the output carries the stream. An input's only queue with
       an eligible head counts on its head, because a shallow backlogged VL that dropped out of
       its requests lost its turn in the VL choice.
     - top_lone_head_*, top_shallow_*, top_perm58_* (the last two listed known failures)
   * - DR22
     - high
     - A pending multicast record that waits for a credit hold on one output keeps a flagged head
       on its other output from its own credit hold, and that head ages out.
     - Replaced. The record bars no claim on any output, and its head is split, so the flagged
       head takes its own credit hold (MS4 to MS6).
     - alloc_mc_pending_*, top_credit_hold_mc_*
   * - DR23
     - high
     - A multicast head short of credit is never eligible, never counts toward its wait and is
       never flagged, so it is discarded at its lifetime with every multicast packet behind it.
     - The planned fix (a reservation that also takes each short channel's returns) stopped the
       4x4 mesh at full load, because two reservations in neighbouring switches each closed an
       output that the other's missing credit drained through, and two revisions failed review
       (MC1 to MC10). drop now flags multicast heads, and a flagged head is served copy by copy,
       each copy claiming only its own output channel (MS1 to MS8).
     - alloc_mc_short_*, top_mc_short_*, top_mc_split_short_*, net_mesh4_ud_load100
   * - DR24
     - high
     - Port budgets of 80% out and 20% in leave no time for the wire between units, and a register
       output changes at about 40 ps, not at 15% of the period, so every hold check was optimistic.
     - Register ports get an output delay of 90% and an input delay of 20%, the linked run adds a
       10% wire delay, and ports between units are timed from the unit's own tree in layout, with
       hold, recovery and removal at both corners.
     - make synth, make pnr (figures and misses in the known issues)
   * - DR25
     - low
     - A bank select that names a bank outright points every input at the invalid bank after a
       bring-up BANK_SWAP, and at the shadow bank for an input that was down through a whole
       reconfiguration.
     - The select is kept relative to the current bank and clears when the current bank changes, as
       route already does.
     - top_bank_select_swap_*: an input down through a reconfiguration, and traffic after a
       bring-up BANK_SWAP
   * - MC1
     - high
     - Multicast claims, first revision (a short multicast claims only the credit of its short
       channels and reserves outputs once every copy fits). On a 4x4 up*/down* mesh a credit claim
       kept on a channel that has refilled bars packets that wait on another copy's credit, and
       five streams close a wait cycle through it.
     - Not built. A claim may never be held while its head waits for credit on another channel.
     - none
   * - MC2
     - high
     - Same revision. Another input's claim on an output where the head's copy fits makes the head
       not ready, so it drops its credit claims, and a queue of flagged heads on that output keeps
       it from ever committing.
     - Not built.
     - none
   * - MC3
     - medium
     - Same revision. A credit claim that a reservation replaced is gone when the reservation is
       given back, so the claimed set can shrink and nothing bounds the rounds.
     - Not built.
     - none
   * - MC4
     - medium
     - Same revision. A multicast credit claim takes the output's one claim, so a flagged unicast
       head of another VL cannot take its hold and ages out on a healthy channel.
     - Not built.
     - none
   * - MC5
     - medium
     - The claim rules were worded as output-wide, so read literally a credit claim on (o, VL 0)
       stops VL 1 on o and a dateline ring deadlocks as in DR19.
     - The built credit hold bars only its own output channel and judges other VLs against their
       reserves.
     - alloc_credit_hold_*
   * - MC6
     - high
     - Multicast claims, second revision (a credit claim only while exactly one copy is short,
       reservations only once every copy fits). A reservation kept while another input's credit
       hold stands on an output of the same set waits on that credit, and two switches, each with
       such a multicast and a flagged unicast head, close a wait cycle. Under reconfiguration an
       old packet then waits behind a new one.
     - Not built. The proposed fix gives back every claim while another credit claim stands on the
       set and bars new credit holds on the set once it reserves.
     - none
   * - MC7
     - medium
     - Same revision. One claim per output lets a long multicast credit claim keep flagged heads of
       the other VLs of that output from their holds.
     - Not built. A credit claim per output channel is proposed.
     - none
   * - MC8
     - medium
     - Same revision. The pending record has no end while the reservation stage serves another
       multicast or the pending head has nothing to claim, so paused timers outlast the hold.
     - Not built. The record would end as soon as no credit hold stands on its set.
     - none
   * - MC9
     - low
     - Same revision. A multicast between two credit holds of one output no longer commits between
       them once one of its other copies falls short.
     - Not built.
     - none
   * - MC10
     - low
     - Same revision. A multicast credit claim taken at the wait threshold holds every other VL of
       its output to its reserve for the whole credit wait.
     - Not built. The claim would start only once the head is flagged.
     - none
   * - PB1
     - medium
     - The port budgets give a combinational crossing 55% of the period on each side, so a path
       through two crossings (the bank swap from csr through reconf to route and voq, and the
       issue from ibuf through the crossbar to tx) has less than nothing left in the middle unit.
     - The crossbar registers the issue, and csr registers the bank swap and the end of the
       initialization sweep, whose path into route's table port was a third such path. tx counts
       a flit in flight in its room and queues three debits. The port check fails on any path
       through a unit from one crossing to another that is not listed. The allocator's pending
       grant (done_i to grant_o) was such a path. grant_o now leaves the pending register, and
       each read engine takes the grant by the allocator's own rule, so done_i ends in the
       allocator's registers and no path is listed.
     - make lint, make pnr of gd_reconf, gd_xbar and gd_csr, top_starve_cells_*, a_takes_agree in
       every top-level simulation, alloc_*, ibuf_*
   * - PB1a
     - medium
     - The first form of that fix ORed the read engines' held outputs in the top. The end of a
       read then runs on two nets, from one ibuf to the OR and from the OR to another ibuf, while
       the port budgets leave 10% of the period for the wire of one net beside 45% in each ibuf.
       The path needs about 110% of the period and the OR.
     - Every ibuf registers the outputs of its data packet in service, and each ibuf takes every
       input's mask (register ports) and done_o and forms the outputs held past the cycle itself.
       The end of a read reaches the other read engines on one net.
     - make lint (port kinds), unit synthesis of gd_ibuf; the linked switch was not timed
   * - PB1b
     - low
     - The late checks and their assertions were worded on grant_o's valid. Once grant_o shows the
       pending grant, read literally neither check kills, and a commit over a pending grant loses
       it (H1), or two pending grants on one output are read onto it together.
     - The checks, a_no_commit_over_pending and a_pending_kept are stated and built on the
       allocator's own take, and the documents now define grant_o as the pending grant.
     - a_no_commit_over_pending, a_pending_kept, a_one_pending_per_output in every simulation
       that holds the allocator
   * - PB1c
     - low
     - The crossing list took a line whose two ends name one unit for a path through that unit,
       so a crossing from one ibuf to another was misread.
     - The port check tells the two by the direction of the ports (output to input for a
       crossing, input to output for a path through a unit) and fails on a line it cannot read.
     - make lint (port kinds)
   * - MS1
     - high
     - Split service. A one-cell split copy committed in one cycle is still named by the request
       registered before that commit, and since a copy moves no queue head the bypass lets the
       allocator commit it again.
     - A copy committed in the cycle before, by either stage, is taken off the remaining set that
       E judges, M1 voids a split request whose copy was committed then, and a split request names
       no entry behind it.
     - a_keep_within_rem and a_split_no_next in every simulation, alloc_mc_short_*, top_mc_split_short_*
   * - MS2
     - high
     - Split service. A trim or lifetime end in the cycle of a copy commit can leave a packet with
       no copy left and no last read (its cells, credit and old count leak, and the
       reconfiguration never completes), or end it twice (credit returned twice, the old count
       falls twice and a token can pass an old packet).
     - Each packet has exactly one end. The commit that empties the remaining set is the last
       copy, and its read is the departure. A trim or lifetime end that empties the set, or a
       lifetime end with copies left, sends the packet to the discard slot after any copy read in
       flight. A commit and a trim of one cycle are applied to one state, commit first.
     - top_mc_split_fall_*, top_mc_split_hoq_*, top_mc_split_reconf_*
   * - MS3
     - medium
     - Split service. A split head that takes an output hold on every copy at once keeps the
       outputs of its later copies idle while its one read engine sends the earlier ones (about
       676 cycles for 15 copies at MTU 4096).
     - A split head requests one copy at a time and holds at most one output.
     - alloc_mc_short_*, top_mc_split_short_*
   * - MS4
     - medium
     - Pending record. Multicast heads recorded one after another on one output channel each go
       ahead of the same flagged head, up to 33 times at MTU 4096.
     - No record is made on an output channel whose current claim came from a record.
     - top_pending_twice_*
   * - MS5
     - medium
     - Pending record. A recorded copy trimmed by a link fall or FAULTY leaves the switch-wide
       record standing on a copy that no longer exists.
     - The record ends when its copy leaves the remaining set.
     - none
   * - MS6
     - low
     - Readiness was defined for the whole head, so a recorded head, which meets a claim by
       definition, ended its record in the cycle it was made.
     - Readiness is per copy, and the record ends when its copy stops being ready for any reason
       other than the awaited hold.
     - alloc_credit_hold_mc_*, alloc_mc_pending_*
   * - MS7
     - medium
     - Split requests for every multicast queue of every input would add about 348,000 cells,
       past the 1,300,000-cell budget of the request stages and allocator.
     - One split head per input at a time, held in flops. A multicast head flagged while another
       of its input is split pauses its timer until that head leaves.
     - make synth
   * - MS8
     - low
     - Nothing said how a packet with some copies sent and the rest dropped is counted or checked.
     - Every copy uses the bank the packet was routed with. A packet dropped as HOQ after some
       copies left counts once on its input, and the copies sent stand whole. A trim counts per
       output by its cause.
     - top_mc_split_hoq_*, top_mc_split_plant_*_small

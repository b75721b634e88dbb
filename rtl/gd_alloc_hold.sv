// Hold state of every input and output. A commit waits in the input's pending grant register, which
// grant_o shows, until the read engine is idle or ends its packet and every other input's packet in
// service on its outputs has ended. The read engine then takes it by the same rule, and here it
// becomes the packet in service. The rounds read only these registers. An output is offered to a
// new source while the old source's packet has at most one flit left, or its single-flit grant is
// taken now, so the grant can follow the old packet's done_i without an idle cycle.

`include "gd_assert.svh"

module gd_alloc_hold
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  alloc_grant_t [NUM_PORTS-1:0] commit_i,
    input  flits_t       [NUM_PORTS-1:0] commit_flits_i,
    input  pmask_t                       commit_one_i,
    input  pmask_t       [NUM_PORTS-1:0] want_i,
    input  pmask_t       [NUM_PORTS-1:0] deferred_i,
    input  logic         [NUM_PORTS-1:0] done_i,
    input  pmask_t                       room_i,
    input  vl_t          [NUM_PORTS-1:0] chosen_vl_i,
    input  vl_t          [NUM_PORTS-1:0] last_vl_i,
    input  pmask_t       [NUM_PORTS-1:0] asks_i,
    input  pmask_t                       claim_i,
    input  pmask_t                       claim_stage_i,
    input  pmask_t                       out_up_i,
    output alloc_grant_t [NUM_PORTS-1:0] grant_o,
    output pmask_t                       in_offer_o,
    output pmask_t       [NUM_PORTS-1:0] out_offer_o,
    output pmask_t                       in_late_o,
    output pmask_t                       out_late_o,
    output pmask_t       [NUM_PORTS-1:0] lead_o,
    output pmask_t                       busy_o,
    output pmask_t                       busy_next_o,
    output pmask_t       [NUM_PORTS-1:0] own_o,
    output pmask_t       [NUM_PORTS-1:0] kept_out_o,
    output pmask_t       [NUM_PORTS-1:0] out_base_o
);

  alloc_grant_t [NUM_PORTS-1:0] pend_q;
  alloc_grant_t [NUM_PORTS-1:0] pend_d;
  flits_t       [NUM_PORTS-1:0] pend_flits_q;
  flits_t       [NUM_PORTS-1:0] pend_flits_d;
  pmask_t                       busy_q;
  pmask_t                       busy_d;
  pmask_t       [NUM_PORTS-1:0] serv_mask_q;
  pmask_t       [NUM_PORTS-1:0] serv_mask_d;
  flits_t       [NUM_PORTS-1:0] left_q;
  flits_t       [NUM_PORTS-1:0] left_d;
  pmask_t                       pend_one_q;
  pmask_t                       pend_one_d;
  pmask_t                       refused_q;
  pmask_t                       refused_d;
  pmask_t       [NUM_PORTS-1:0] waiting_q;
  pmask_t       [NUM_PORTS-1:0] waiting_d;
  pmask_t                       near_end_next;
  pmask_t                       serv_end_next;
  pmask_t                       in_offer_q;
  pmask_t                       in_offer_d;
  pmask_t                       pend_stays_q;
  pmask_t                       pend_stays_d;
  pmask_t       [NUM_PORTS-1:0] pend_kept_q;
  pmask_t       [NUM_PORTS-1:0] pend_kept_d;
  pmask_t       [NUM_PORTS-1:0] serv_kept_q;
  pmask_t       [NUM_PORTS-1:0] serv_kept_d;

  pmask_t                       take;
  pmask_t                       wait_out;
  pmask_t                       out_free_q;
  pmask_t                       out_free_d;
  pmask_t                       stalled;
  pmask_t                       leaving;

  // Pending grant and packet in service
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
    assign take[i] = pend_q[i].valid && (!busy_q[i] || done_i[i]) && !wait_out[i];
    assign stalled[i] = (serv_mask_q[i] & ~room_i) != '0;
    assign grant_o[i] = pend_q[i];

    always_comb begin
      pend_d[i] = pend_q[i];
      busy_d[i] = busy_q[i];
      serv_mask_d[i] = serv_mask_q[i];
      pend_one_d[i] = pend_one_q[i];
      pend_flits_d[i] = pend_flits_q[i];
      left_d[i] = (left_q[i] != '0 && !stalled[i]) ? left_q[i] - flits_t'(1) : left_q[i];
      if (done_i[i]) begin
        busy_d[i] = 1'b0;
        serv_mask_d[i] = '0;
      end
      if (take[i]) begin
        busy_d[i] = 1'b1;
        serv_mask_d[i] = pend_q[i].discard ? '0 : pend_q[i].mask;
        left_d[i] = pend_q[i].discard ? '0 : pend_flits_q[i] - flits_t'(1);
        pend_d[i] = '0;
      end
      if (commit_i[i].valid) begin
        pend_d[i] = commit_i[i];
        pend_one_d[i] = commit_one_i[i];
        pend_flits_d[i] = commit_flits_i[i];
      end
    end

    // An input is offered only when a commit now can be taken in the next cycle, as its packet in
    // service ends then, or the pending grant taken now is a single flit. A commit made earlier
    // would hold its outputs idle while this input's own packet drains. The offer is registered
    // from the next state, because every round starts from it.
    assign serv_end_next[i] = busy_d[i] && (left_d[i] == '0);
    assign near_end_next[i] = busy_d[i] && (left_d[i] <= flits_t'(1));
    assign in_offer_d[i] = pend_d[i].valid ? ((!busy_d[i] || serv_end_next[i]) && pend_one_d[i]) :
        (!busy_d[i] || near_end_next[i]);
    assign in_offer_o[i] = in_offer_q[i];
    assign in_late_o[i] = pend_q[i].valid && !take[i];

    // A single-flit pending grant that the read engine can take now leaves its outputs in this
    // cycle, as the input offer above assumes. Any other pending grant stays, and that is
    // registered from the next state for the output offers.
    assign pend_stays_d[i] = pend_d[i].valid && !(pend_one_d[i] && (!busy_d[i] || serv_end_next[i]));
    assign pend_kept_d[i] = pend_stays_d[i] ? pend_d[i].mask : '0;
    assign serv_kept_d[i] = near_end_next[i] ? '0 : serv_mask_d[i];
    assign leaving[i] = pend_q[i].valid && !pend_stays_q[i];
  end

  // Output holders
  pmask_t [NUM_PORTS-1:0] pend_col;
  pmask_t [NUM_PORTS-1:0] serv_col;
  pmask_t [NUM_PORTS-1:0] pend_hard;
  pmask_t [NUM_PORTS-1:0] serv_hard;
  pmask_t                 pend_any;
  pmask_t                 serv_any;
  pmask_t                 blocked;
  pmask_t                 new_source;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        pend_col[o][i]  = pend_q[i].valid && pend_q[i].mask[o];
        serv_col[o][i]  = serv_mask_q[i][o];
        pend_hard[o][i] = pend_kept_q[i][o];
        serv_hard[o][i] = serv_kept_q[i][o];
      end
      pend_any[o]   = pend_hard[o] != '0;
      serv_any[o]   = serv_hard[o] != '0;
      out_late_o[o] = (pend_col[o] & in_late_o) != '0;
      lead_o[o]     = pend_col[o] & leaving;
    end
  end

  // Offers per input and output. An input's own packets never collide with its next one.
  pmask_t [NUM_PORTS-1:0] own;
  pmask_t [NUM_PORTS-1:0] kept_out;
  pmask_t                 handover_kept;

  // The handover is kept for the inputs kept out only while one of them is offered. Their
  // requests enter through waiting_q, one cycle old, so the offers wait on no request of the
  // round.
  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      handover_kept[o] = !out_free_q[o] && ((waiting_q[o] & in_offer_o) != '0);
    end
  end

  // An output has one pending grant and one packet in service at most, so another input keeps
  // it when any input does and this one does not. That saves a wide OR per input and output.
  always_comb begin
    for (int unsigned j = 0; j < NUM_PORTS; j++) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        own[j][o] = pend_col[o][j] || serv_col[o][j];
        kept_out[j][o] = (pend_any[o] && !pend_hard[o][j]) || (serv_any[o] && !serv_hard[o][j]);
        out_offer_o[j][o] = !kept_out[j][o] && !(refused_q[o] && own[j][o]) &&
            !(handover_kept[o] && !waiting_q[o][j]);
      end
    end
  end

  // The rounds add the turn offer to the offer below and apply the kept-out term last, as it is
  // the latest of these terms
  always_comb begin
    for (int unsigned j = 0; j < NUM_PORTS; j++) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        out_base_o[j][o] = !(refused_q[o] && own[j][o]) && !(handover_kept[o] && !waiting_q[o][j]);
      end
    end
  end

  assign own_o      = own;
  assign kept_out_o = kept_out;

  always_comb begin
    blocked = '0;
    new_source = '0;
    for (int unsigned j = 0; j < NUM_PORTS; j++) begin
      blocked |= (want_i[j] & kept_out[j] & {NUM_PORTS{in_offer_o[j]}}) | deferred_i[j];
      new_source |= commit_i[j].mask & ~own[j];
    end
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      logic off_turn;
      off_turn = chosen_vl_i[o] != last_vl_i[o];
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        logic committed;
        committed = commit_i[j].mask[o];
        waiting_d[o][j] = ((want_i[j][o] && kept_out[j][o] && in_offer_o[j] && off_turn) ||
                           waiting_q[o][j]) && asks_i[j][o] && !committed && !claim_i[o] &&
            out_up_i[o];
      end
    end
  end

  // Outputs with no pending grant and no packet in service in the next cycle. A commit lands only
  // on an input whose pending grant is empty or taken now, so the commits and the grants that
  // stay pending are ORed apart, and the commits reach the register through one wide OR.
  always_comb begin
    pmask_t next_held;
    next_held = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      next_held |= commit_i[i].mask | serv_mask_d[i];
      if (pend_q[i].valid && !take[i]) begin
        next_held |= pend_q[i].mask;
      end
    end
    out_free_d = ~next_held;
  end

  // A pending grant waits for another input's packet in service on its outputs to end. The inputs
  // it waits on are found from registers, so done_i of the other inputs reaches the take and the
  // first late check through one AND and a NUM_PORTS-wide OR.
  pmask_t [NUM_PORTS-1:0] wait_on;

  always_comb begin
    for (int unsigned j = 0; j < NUM_PORTS; j++) begin
      for (int unsigned k = 0; k < NUM_PORTS; k++) begin
        wait_on[j][k] = (k != j) && ((pend_q[j].mask & serv_mask_q[k]) != '0);
      end
      wait_out[j] = (wait_on[j] & ~done_i) != '0;
    end
  end

  // A stream from one input gives way once another input's request is kept out by the hold. When
  // the stream runs off the chosen VL, only the inputs kept out take the output over from its
  // last packet. With the round robin open to all, a third input could win every such handover
  // on the stream's VL, while V counts the chosen VL as served in the cycles that the stream
  // holds, so the input kept out on it would never get in. An input kept out loses its place
  // only when it commits to the output or stops asking for it, or when a hold, the reservation
  // or a link fall takes the output.
  assign refused_d = blocked | (refused_q & ~new_source);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
      pend_flits_q <= '0;
      busy_q <= '0;
      serv_mask_q <= '0;
      left_q <= '0;
      pend_one_q <= '0;
      refused_q <= '0;
      waiting_q <= '0;
      in_offer_q <= '1;
      pend_stays_q <= '0;
      pend_kept_q <= '0;
      serv_kept_q <= '0;
      out_free_q <= '1;
    end else begin
      pend_q <= pend_d;
      pend_flits_q <= pend_flits_d;
      pend_one_q <= pend_one_d;
      busy_q <= busy_d;
      serv_mask_q <= serv_mask_d;
      left_q <= left_d;
      refused_q <= refused_d;
      waiting_q <= waiting_d;
      in_offer_q <= in_offer_d;
      pend_stays_q <= pend_stays_d;
      pend_kept_q <= pend_kept_d;
      serv_kept_q <= serv_kept_d;
      out_free_q <= out_free_d;
    end
  end

  always_comb begin
    busy_o = '0;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      busy_o[o] = !out_free_q[o];
    end
  end

  // Outputs that the packets committed up to the cycle before hold past the next cycle: a
  // packet in service then with more than one flit left, or a grant still pending then. The
  // commits of this cycle are left out, so that the figure stays off the commit path. The
  // request stages add them from deq_o and debit_o.
  always_comb begin
    busy_next_o = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      if (busy_d[i] && left_d[i] > flits_t'(1)) begin
        busy_next_o |= serv_mask_d[i];
      end
      if (pend_q[i].valid && !take[i]) begin
        busy_next_o |= pend_q[i].mask;
      end
    end
  end

  // A done ends a packet in service, and a commit never overwrites a grant that is not taken.
  // The offer terms registered from the next state match their decode from this state.
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_check
    logic serv_ends;
    logic near_ends;
    assign serv_ends = !busy_q[i] || left_q[i] == '0;
    assign near_ends = !busy_q[i] || left_q[i] <= flits_t'(1);

    `GD_ASSERT(a_done_expected, done_i[i] |-> busy_q[i])
    `GD_ASSERT(a_no_commit_over_pending, commit_i[i].valid |-> (!pend_q[i].valid || take[i]))
    `GD_ASSERT(a_pending_kept, (pend_q[i].valid && !take[i]) |=> $stable(pend_q[i]))
    // The output masks of a commit alone tell where it lands, so the holders take no valid
    `GD_ASSERT(a_commit_mask_valid, (commit_i[i].mask != '0) |-> commit_i[i].valid)
    `GD_ASSERT(a_discard_without_outputs,
               (pend_q[i].valid && pend_q[i].discard) |-> (pend_q[i].mask == '0))
    `GD_ASSERT(a_stays_registered,
               pend_stays_q[i] == (pend_q[i].valid && !(pend_one_q[i] && serv_ends)))
    `GD_ASSERT(a_kept_registered,
               pend_kept_q[i] == (pend_stays_q[i] ? pend_q[i].mask : '0) &&
               serv_kept_q[i] == ((busy_q[i] && near_ends) ? '0 : serv_mask_q[i]))
    `GD_ASSERT(a_offer_registered,
               in_offer_q[i] == (pend_q[i].valid ? (serv_ends && pend_one_q[i]) : near_ends))
  end

  // Two inputs hold one output only while the older packet ends, and no input waits for an
  // output that a hold or the reservation claims
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_owner
    `GD_ASSERT(a_one_pending_per_output, $onehot0(pend_col[o]))
    `GD_ASSERT(a_one_served_per_output, $onehot0(serv_col[o]))
    `GD_ASSERT(a_free_registered, out_free_q[o] == ((pend_col[o] == '0) && (serv_col[o] == '0)))
    `GD_ASSERT(a_waiting_unclaimed, (waiting_q[o] != '0) |-> !claim_stage_i[o])
  end

endmodule

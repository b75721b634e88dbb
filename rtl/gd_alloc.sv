// Packet-granular allocator. C registers the credit and output state, V the output VL choice
// and R the multicast reservation and the output holds, all from registered values. Each input's
// request stage (E) sits in its voq and registers one request per output from these registers,
// M1 runs the first round on them and M2 the second round one cycle later beside the next M1.
// Both rounds commit into the pending grant, dequeue and debit registers, so deq_o and debit_o
// leave from flops a cycle after the commit. grant_o is the pending grant register, which the read
// engine takes by the rule that the hold state uses, with its descriptor from its own voq.

`include "gd_assert.svh"

module gd_alloc
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  vmask_t                                      vl_high_i,
    input  logic         [  NUM_VLS-1:0][          7:0] vl_weight_i,
    input  logic         [          7:0]                high_limit_i,
    input  logic                                        rc_active_i,
    input  logic                                        cur_bank_i,
    input  avail_t       [NUM_PORTS-1:0][  NUM_VLS-1:0] avail_i,
    input  pmask_t                                      room_i,
    input  pmask_t                                      out_up_i,
    input  chmask_t                                     tok_gate_i,
    input  pmask_t                                      tok_hold_i,
    input  logic         [NUM_PORTS-1:0]                done_i,
    // Requests of every input's request stage
    input  uc_req_t      [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_req_i,
    input  mc_ask_t      [NUM_PORTS-1:0]                mc_req_i,
    input  disc_req_t    [NUM_PORTS-1:0]                disc_req_i,
    input  vmask_t       [NUM_PORTS-1:0][NUM_PORTS-1:0] vl_req_i,
    input  pmask_t       [NUM_PORTS-1:0]                starve_i,
    input  uc_short_t    [NUM_PORTS-1:0]                short_i,
    input  mc_cand_t     [NUM_PORTS-1:0]                mc_cand_i,
    input  pmask_t       [NUM_PORTS-1:0]                uc_mark_i,
    input  pmask_t       [NUM_PORTS-1:0]                uc_old_mark_i,
    input  pmask_t                                      mc_mark_i,
    input  pmask_t                                      mc_old_mark_i,
    input  pmask_t       [NUM_PORTS-1:0]                wanted_i,
    // Registers broadcast to the request stages
    output seen_t        [NUM_PORTS-1:0][  NUM_VLS-1:0] credit_o,
    output pmask_t                                      up_o,
    output vl_t          [NUM_PORTS-1:0]                chosen_vl_o,
    output uc_hold_t     [NUM_PORTS-1:0]                hold_o,
    output mc_res_t                                     res_o,
    output mc_pend_t                                    pend_o,
    output slot_t                                       res_ptr_o,
    output alloc_grant_t [NUM_PORTS-1:0]                grant_o,
    output deq_t         [NUM_PORTS-1:0]                deq_o,
    output debit_t       [NUM_PORTS-1:0]                debit_o,
    output pmask_t                                      debit_free_o,
    output pmask_t                                      busy_o,
    output pmask_t                                      slot_busy_o,
    output logic         [NUM_PORTS-1:0][          1:0] occupancy_o,
    output pmask_t                                      late_old_o
);

  // The second round runs beside the next allocation's first, and a third has no stage
  if (ALLOC_ITERS != 2) begin : g_iters
    $error("gd_alloc runs exactly two rounds, ALLOC_ITERS is %0d", ALLOC_ITERS);
  end

  deq_t     [NUM_PORTS-1:0]                deq_q;
  debit_t   [NUM_PORTS-1:0]                debit_q;
  pmask_t   [NUM_PORTS-1:0]                uc_out_q;

  // Stage C
  seen_t    [NUM_PORTS-1:0][  NUM_VLS-1:0] credit_q;
  seen_t    [NUM_PORTS-1:0][  NUM_VLS-1:0] credit_d;
  pmask_t                                  room_q;
  pmask_t                                  up_q;
  pmask_t                                  tok_hold_q;
  pmask_t                                  out_open;
  uc_hold_t [NUM_PORTS-1:0]                uc_hold;
  pmask_t   [ HELD_LAG+3:0]                formed_q;
  vl_t      [ HELD_LAG+3:0][NUM_PORTS-1:0] formed_vl_q;
  pmask_t                                  debit_free_q;

  // tx formed this cycle's figures under the claims of HELD_LAG + 1 cycles before. A figure of
  // another VL of a credit-held output is used only where tx formed it as the room under that same
  // held VL, and otherwise goes in as zero. The holder's report counts as well as the claim,
  // because R reads it now and E will judge this figure under the claim that R writes from it.
  function automatic logic held_elsewhere(logic valid, vl_t held, int unsigned vl, logic formed,
                                          vl_t formed_vl);
    return valid && 32'(held) != vl && !(formed && formed_vl == held);
  endfunction

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      uc_short_t report;
      logic      formed;
      logic      claimed;
      report  = short_i[uc_hold[o].port];
      formed  = formed_q[HELD_LAG][o];
      claimed = uc_hold[o].valid && uc_hold[o].credit && uc_hold[o].room;
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        avail_t left;
        left = less_debit(
          avail_i[o][v],
          debit_q[o].valid && !(debit_free_q[o] && uc_hold[o].vl == vl_t'(v)),
          debit_q[o].num_units
        );
        credit_d[o][v] = (left > avail_t'(SEEN_MAX)) ? seen_t'(SEEN_MAX) : seen_t'(left);
        if (held_elsewhere(
                claimed, uc_hold[o].vl, v, formed, formed_vl_q[HELD_LAG][o]
            ) || held_elsewhere(
                uc_hold[o].valid && report.valid && report.room,
                report.vl,
                v,
                formed,
                formed_vl_q[HELD_LAG][o]
            )) begin
          credit_d[o][v] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q    <= '0;
      room_q      <= '0;
      up_q        <= '0;
      tok_hold_q  <= '0;
      formed_q    <= '0;
      formed_vl_q <= '0;
    end else begin
      credit_q <= credit_d;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        formed_q[0][o]    <= uc_hold[o].valid && uc_hold[o].credit && uc_hold[o].room;
        formed_vl_q[0][o] <= uc_hold[o].vl;
      end
      for (int unsigned k = 1; k <= HELD_LAG + 3; k++) begin
        formed_q[k]    <= formed_q[k-1];
        formed_vl_q[k] <= formed_vl_q[k-1];
      end
      room_q     <= room_i;
      up_q       <= out_up_i;
      tok_hold_q <= tok_hold_i;
    end
  end

  assign out_open = room_q & up_q & ~tok_hold_q;
  assign credit_o = credit_q;
  assign up_o     = up_q;

  // VL requests of every input, registered in the request stages
  vmask_t [NUM_PORTS-1:0] vl_req_q;

  always_comb begin
    vl_req_q = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        vl_req_q[o] |= vl_req_i[i][o];
      end
    end
  end

  // Stage V
  vl_t     [NUM_PORTS-1:0] chosen_vl_q;
  mc_res_t                 res;
  vl_t     [NUM_PORTS-1:0] res_vl;

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_vlarb
    gd_alloc_vlarb u_vlarb (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .vl_high_i   (vl_high_i),
        .weight_i    (vl_weight_i),
        .high_limit_i(high_limit_i),
        .req_i       (vl_req_q[o]),
        .open_i      (out_open[o]),
        .force_i     (res.mask[o]),
        .force_vl_i  (res_vl[o]),
        .vl_q_o      (chosen_vl_q[o]),
        .grant_i     (debit_q[o].valid),
        .grant_vl_i  (debit_q[o].vl),
        .units_i     (debit_q[o].num_units)
    );
  end

  assign chosen_vl_o = chosen_vl_q;

  // Claims (R) for starving heads, from the flags and reports of the request stages
  uc_hold_t [NUM_PORTS-1:0] hold_stage_q;
  pmask_t   [NUM_PORTS-1:0] holder;
  pmask_t   [NUM_PORTS-1:0] holder_stage_q;
  uc_hold_t [NUM_PORTS-1:0] hold_next;
  pmask_t                   claim_credit;
  vl_t      [NUM_PORTS-1:0] claim_vl;
  pmask_t                   hold_pass;
  mc_pend_t                 pend;
  pmask_t                   rec_claim;

  gd_alloc_ucres u_ucres (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .starve_i     (starve_i),
      .deq_i        (deq_q),
      .uc_out_i     (uc_out_q),
      .short_i      (short_i),
      .res_mask_i   (res.mask),
      .mc_cand_i    (mc_cand_i),
      .pend_i       (pend),
      .hold_o       (uc_hold),
      .holder_o     (holder),
      .rec_claim_o  (rec_claim),
      .hold_next_o  (hold_next),
      .next_credit_o(claim_credit),
      .next_vl_o    (claim_vl),
      .pass_o       (hold_pass)
  );

  // tx and the request stages read the claims straight from a register of their own, which
  // synthesis must not join with R's own heavily loaded copy
  (* dont_touch = "true" *)
  uc_hold_t [NUM_PORTS-1:0] hold_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_port_q <= '0;
    end else begin
      hold_port_q <= hold_next;
    end
  end

  assign hold_o = hold_port_q;

  `GD_ASSERT(a_hold_port_copy, hold_port_q == uc_hold)

  // Stage R, from the candidates of the request stages
  mc_res_t res_stage_q;

  gd_alloc_mcres u_mcres (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .mc_cand_i  (mc_cand_i),
      .deq_i      (deq_q),
      .uc_out_i   (uc_out_q),
      .hold_i     (uc_hold),
      .rec_claim_i(rec_claim),
      .pend_o     (pend),
      .res_o      (res),
      .res_vl_o   (res_vl),
      .ptr_o      (res_ptr_o)
  );

  assign res_o  = res;
  assign pend_o = pend;

  // Requests, and a copy one cycle older for M2. A multicast request is made only when every copy
  // is on its output's chosen VL, so its copy VLs are the choice of the cycle before.
  uc_req_t   [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_req;
  mc_req_t   [NUM_PORTS-1:0]                mc_req;
  disc_req_t [NUM_PORTS-1:0]                disc_req;
  uc_req_t   [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_old_q;
  mc_req_t   [NUM_PORTS-1:0]                mc_old_q;
  vl_t       [NUM_PORTS-1:0]                chosen_old_q;

  assign uc_req   = uc_req_i;
  assign disc_req = disc_req_i;

  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      mc_req[i].valid = mc_req_i[i].valid;
      mc_req[i].vl    = mc_req_i[i].vl;
      mc_req[i].mask  = mc_req_i[i].mask;
      mc_req[i].outvl = chosen_old_q;
      mc_req[i].cells = mc_req_i[i].cells;
      mc_req[i].bank  = mc_req_i[i].bank;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_stage_q   <= '0;
      holder_stage_q <= '0;
      res_stage_q    <= '0;
      uc_old_q       <= '0;
      mc_old_q       <= '0;
      chosen_old_q   <= '0;
    end else begin
      hold_stage_q   <= uc_hold;
      holder_stage_q <= holder;
      res_stage_q    <= res;
      uc_old_q       <= uc_req;
      mc_old_q       <= mc_req;
      chosen_old_q   <= chosen_vl_q;
    end
  end

  // Stages M1 and M2
  pmask_t  [NUM_PORTS-1:0] last_mask_q;
  pmask_t                  last_one_q;
  pmask_t                  old_in_q;
  pmask_t                  old_out_q;
  pmask_t  [NUM_PORTS-1:0] killed_q;
  pmask_t                  old_in_busy;
  pmask_t                  old_out_busy;

  pmask_t  [NUM_PORTS-1:0] want;
  accept_t [NUM_PORTS-1:0] commit;
  pmask_t                  from_old;
  pmask_t  [NUM_PORTS-1:0] killed;
  vl_t     [NUM_PORTS-1:0] commit_outvl;
  pmask_t                  in_offer;
  pmask_t  [NUM_PORTS-1:0] out_offer;
  pmask_t  [NUM_PORTS-1:0] out_own;
  pmask_t  [NUM_PORTS-1:0] kept_out;
  pmask_t  [NUM_PORTS-1:0] out_base;
  vl_t     [NUM_PORTS-1:0] last_vl;
  pmask_t                  in_late;
  pmask_t                  out_late;
  pmask_t                  out_after_one;
  pmask_t  [NUM_PORTS-1:0] lead;
  pmask_t  [NUM_PORTS-1:0] deferred;
  pmask_t  [NUM_PORTS-1:0] uc_commit1;
  pmask_t  [NUM_PORTS-1:0] uc_commit2;
  pmask_t                  mc_commit1;
  pmask_t                  mc_commit2;
  pmask_t  [NUM_PORTS-1:0] repeated;

  pmask_t                  last_out;

  always_comb begin
    last_out = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      old_in_busy[i] = old_in_q[i] || deq_q[i].valid;
      last_out |= last_mask_q[i];
    end
    old_out_busy = old_out_q | last_out;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      out_after_one[o] = debit_q[o].valid && debit_q[o].num_units == units_t'(CELL_UNITS);
    end
  end

  // Dequeues of the cycle before, decoded into the output of a unicast queue, a multicast queue
  // and the VL, so that M1 finds the queue of each request by an AND instead of a wide compare
  pmask_t [NUM_PORTS-1:0] deq_out_q;
  pmask_t                 deq_mcq_q;
  vmask_t [NUM_PORTS-1:0] deq_vl_q;

  gd_alloc_match u_match (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .uc_req_i       (uc_req),
      .mc_req_i       (mc_req),
      .disc_req_i     (disc_req),
      .uc_old_i       (uc_old_q),
      .mc_old_i       (mc_old_q),
      .last_deq_i     (deq_q),
      .last_out_i     (deq_out_q),
      .last_mcq_i     (deq_mcq_q),
      .last_vl_i      (deq_vl_q),
      .last_mask_i    (last_mask_q),
      .last_one_i     (last_one_q),
      .old_in_busy_i  (old_in_busy),
      .old_out_busy_i (old_out_busy),
      .old_killed_i   (killed_q),
      .res_i          (res_stage_q),
      .hold_i         (hold_stage_q),
      .holder_i       (holder_stage_q),
      .hold_next_i    (uc_hold),
      .pass_i         (hold_pass),
      .in_offer_i     (in_offer),
      .out_offer_i    (out_offer),
      .own_i          (out_own),
      .kept_out_i     (kept_out),
      .out_base_i     (out_base),
      .out_last_vl_i  (last_vl),
      .in_late_i      (in_late),
      .out_late_i     (out_late),
      .out_after_one_i(out_after_one),
      .chosen_vl_i    (chosen_old_q),
      .lead_i         (lead),
      .out_open_i     (out_open),
      .out_up_i       (out_up_i),
      .uc_mark_i      (uc_mark_i),
      .uc_old_mark_i  (uc_old_mark_i),
      .mc_mark_i      (mc_mark_i),
      .mc_old_mark_i  (mc_old_mark_i),
      .want_o         (want),
      .deferred_o     (deferred),
      .commit_o       (commit),
      .from_old_o     (from_old),
      .killed_o       (killed),
      .outvl_o        (commit_outvl),
      .uc_commit1_o   (uc_commit1),
      .uc_commit2_o   (uc_commit2),
      .mc_commit1_o   (mc_commit1),
      .mc_commit2_o   (mc_commit2),
      .repeat_o       (repeated)
  );

  // Charges of the commits, from the requests. A queue committed in the cycle before gives its
  // next entry to M1, and M2 only ever commits a head. Every charge, bank and VL is chosen for
  // each input and output ahead of the commit, which then selects it by one AND-OR.
  flits_t       [NUM_PORTS-1:0]                commit_flits;
  pmask_t                                      commit_one;
  alloc_grant_t [NUM_PORTS-1:0]                commit_grant;
  pmask_t       [NUM_PORTS-1:0]                data_commit;
  flits_t       [NUM_PORTS-1:0][NUM_PORTS-1:0] data_flits;
  pmask_t       [NUM_PORTS-1:0]                data_old;
  pmask_t                                      uc_one;

  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      logic mc_one;
      logic mc_old_one;
      mc_one = mc_req[i].cells == flits_t'(1);
      mc_old_one = mc_old_q[i].cells == flits_t'(1);
      commit_flits[i] = (mc_commit1[i] ? mc_req[i].cells : '0) |
          (mc_commit2[i] ? mc_old_q[i].cells : '0);
      uc_one[i] = 1'b0;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        flits_t cells;
        logic   bank;
        logic   mc_here;
        logic   mc_old_here;
        cells = repeated[i][o] ? uc_req[i][o].next_cells : uc_req[i][o].head_cells;
        bank = repeated[i][o] ? uc_req[i][o].next_bank : uc_req[i][o].head_bank;
        mc_here = mc_commit1[i] && mc_req[i].mask[o];
        mc_old_here = mc_commit2[i] && mc_old_q[i].mask[o];
        data_commit[i][o] = uc_commit1[i][o] || uc_commit2[i][o] || mc_here || mc_old_here;
        data_flits[i][o] = (uc_commit1[i][o] ? cells : '0) |
            (uc_commit2[i][o] ? uc_old_q[i][o].head_cells : '0) |
            (mc_here ? mc_req[i].cells : '0) | (mc_old_here ? mc_old_q[i].cells : '0);
        data_old[i][o] = (uc_commit1[i][o] && bank == cur_bank_i) ||
            (uc_commit2[i][o] && uc_old_q[i][o].head_bank == cur_bank_i) ||
            (mc_here && mc_req[i].bank == cur_bank_i) ||
            (mc_old_here && mc_old_q[i].bank == cur_bank_i);
        commit_flits[i] |= (uc_commit1[i][o] ? cells : '0) |
            (uc_commit2[i][o] ? uc_old_q[i][o].head_cells : '0);
        uc_one[i] |= (uc_commit1[i][o] && cells == flits_t'(1)) ||
            (uc_commit2[i][o] && uc_old_q[i][o].head_cells == flits_t'(1));
      end
      commit_one[i] = (commit[i].kind == ACC_DISC) || uc_one[i] || (mc_commit1[i] && mc_one) ||
          (mc_commit2[i] && mc_old_one);
      commit_grant[i].valid = commit[i].kind != ACC_NONE;
      commit_grant[i].discard = commit[i].kind == ACC_DISC;
      commit_grant[i].mask = commit[i].mask;
    end
  end

  // Outputs each input asks for on any VL, and the outputs claimed by a hold or the reservation,
  // as R writes them and as the rounds see them
  pmask_t [NUM_PORTS-1:0] asks;
  pmask_t                 claim;
  pmask_t                 claim_stage;

  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        asks[i][o] = uc_req[i][o].head || (mc_req[i].valid && mc_req[i].mask[o]);
      end
    end
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      claim[o] = uc_hold[o].valid || res.mask[o];
      claim_stage[o] = hold_stage_q[o].valid || res_stage_q.mask[o];
    end
  end

  // VL of each output's last commit before this cycle. The debit register carries the commit of
  // the cycle before, so the register below only keeps the older ones, off the commit path.
  vl_t [NUM_PORTS-1:0] last_vl_q;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      last_vl[o] = debit_q[o].valid ? debit_q[o].vl : last_vl_q[o];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_vl_q <= '0;
    end else begin
      last_vl_q <= last_vl;
    end
  end

  pmask_t busy_next;

  gd_alloc_hold u_hold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .commit_i      (commit_grant),
      .commit_flits_i(commit_flits),
      .commit_one_i  (commit_one),
      .want_i        (want),
      .deferred_i    (deferred),
      .done_i        (done_i),
      .room_i        (room_i),
      .chosen_vl_i   (chosen_old_q),
      .last_vl_i     (last_vl),
      .asks_i        (asks),
      .claim_i       (claim),
      .claim_stage_i (claim_stage),
      .out_up_i      (out_up_i),
      .grant_o       (grant_o),
      .in_offer_o    (in_offer),
      .out_offer_o   (out_offer),
      .in_late_o     (in_late),
      .out_late_o    (out_late),
      .lead_o        (lead),
      .busy_o        (busy_o),
      .busy_next_o   (busy_next),
      .own_o         (out_own),
      .kept_out_o    (kept_out),
      .out_base_o    (out_base)
  );

  // Outputs that cannot take a commit in the next cycle from packets committed up to the cycle
  // before, or for want of room, link or token state, for the request stages' VL requests
  pmask_t slot_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '1;
    end else begin
      slot_busy_q <= busy_next | ~room_i | ~out_up_i | tok_hold_i;
    end
  end

  assign slot_busy_o = slot_busy_q;

  // Dequeue, debit and the commit history that the next stages read
  deq_t   [NUM_PORTS-1:0] deq_d;
  debit_t [NUM_PORTS-1:0] debit_d;
  pmask_t [NUM_PORTS-1:0] last_mask_d;
  pmask_t [NUM_PORTS-1:0] uc_out_d;
  pmask_t                 last_one_d;
  pmask_t                 old_d;
  pmask_t                 debit_free_d;

  always_comb begin
    old_d = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      deq_d[i].valid = commit[i].kind != ACC_NONE;
      deq_d[i].discard = commit[i].kind == ACC_DISC;
      deq_d[i].q = commit[i].q;
      last_mask_d[i] = data_commit[i];
      uc_out_d[i] = uc_commit1[i] | uc_commit2[i];
      last_one_d[i] = uc_one[i];
    end
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      debit_d[o] = '0;
      debit_d[o].vl = commit_outvl[o];
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        debit_d[o].valid |= data_commit[i][o];
        debit_d[o].num_units |= units_t'(data_flits[i][o]) * units_t'(CELL_UNITS);
        old_d[o] |= rc_active_i && data_old[i][o];
      end
    end
  end

  // Decode of a queue index into the output of a unicast queue, a multicast queue and the VL
  function automatic logic [NUM_PORTS+NUM_VLS:0] queue_flags(logic valid, qidx_t index);
    int unsigned q;
    pmask_t      out;
    logic        mcq;
    vmask_t      vls;
    q   = 32'(index);
    out = '0;
    mcq = 1'b0;
    vls = '0;
    if (valid && q < NUM_UCQ) begin
      out[q/NUM_VLS] = 1'b1;
      vls[q%NUM_VLS] = 1'b1;
    end else if (valid && q >= MCQ_BASE && q < MCQ_BASE + NUM_VLS) begin
      mcq = 1'b1;
      vls[q-MCQ_BASE] = 1'b1;
    end
    return {out, mcq, vls};
  endfunction

  pmask_t [NUM_PORTS-1:0] deq_out_d;
  pmask_t                 deq_mcq_d;
  vmask_t [NUM_PORTS-1:0] deq_vl_d;

  // The decode comes from the commit itself rather than from the queue index, whose encode and
  // decode would follow the rounds. A unicast commit names its output, the VL of every commit is
  // picked by one AND-OR, and the discard's queue is decoded from its register ahead of the commit.
  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      logic   data_mc;
      logic   discard;
      vl_t    vl;
      pmask_t disc_out;
      logic   disc_mcq;
      vmask_t disc_vls;
      {disc_out, disc_mcq, disc_vls} = queue_flags(disc_req[i].valid, disc_req[i].q);
      discard = commit[i].kind == ACC_DISC;
      data_mc = mc_commit1[i] || mc_commit2[i];
      vl = (mc_commit1[i] ? mc_req[i].vl : '0) | (mc_commit2[i] ? mc_old_q[i].vl : '0);
      deq_out_d[i] = '0;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        deq_out_d[i][o] = (uc_commit1[i][o] && !uc_req[i][o].mc) ||
            (uc_commit2[i][o] && !uc_old_q[i][o].mc);
        data_mc |= (uc_commit1[i][o] && uc_req[i][o].mc) || (uc_commit2[i][o] && uc_old_q[i][o].mc);
        vl |= (uc_commit1[i][o] ? uc_req[i][o].vl : '0) | (uc_commit2[i][o] ? uc_old_q[i][o].vl : '0);
      end
      deq_out_d[i] |= discard ? disc_out : '0;
      deq_mcq_d[i] = data_mc || (discard && disc_mcq);
      deq_vl_d[i] = ((commit[i].kind == ACC_UC || commit[i].kind == ACC_MC) ?
                     (vmask_t'(1) << vl) : '0) | (discard ? disc_vls : '0);
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_check_deq
    `GD_ASSERT(a_deq_decoded, {deq_out_d[i], deq_mcq_d[i], deq_vl_d[i]} == queue_flags(
               deq_d[i].valid, deq_d[i].q))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deq_out_q <= '0;
      deq_mcq_q <= '0;
      deq_vl_q  <= '0;
    end else begin
      deq_out_q <= deq_out_d;
      deq_mcq_q <= deq_mcq_d;
      deq_vl_q  <= deq_vl_d;
    end
  end

  // An old packet is late when tx took its channel's token in the cycle of its commit or
  // earlier. The gate shows a token taken in cycle c from c + 2, so we judge each old commit two
  // cycles on. A commit whose link falls by then is lost on the link instead.
  pmask_t                 old_q;
  pmask_t                 old_then_q;
  vl_t    [NUM_PORTS-1:0] old_vl_q;
  pmask_t                 late_old_d;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      late_old_d[o] = old_then_q[o] && out_up_i[o] && tok_gate_i[ch_index(port_t'(o), old_vl_q[o])];
    end
  end

  // Debits that leave the held VL's figure alone. Under a credit hold on (o, h), a commit on
  // another VL that E judged against tx's room for h takes nothing that h could use, so C and E
  // do not take it off h's figure. Such a commit was judged on C's figures of three and four
  // cycles before its debit, and both must have been formed by tx under the same hold. A debit
  // judged on a plain figure may come out of the shared pool and is still taken off.
  //
  // Each commit's VL is compared with the claim's ahead of the commit, which then only picks the
  // result, so the mark does not wait for the debit's own VL.
  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      logic other_vl;
      logic formed;
      other_vl = 1'b0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        vl_t vl;
        vl = repeated[i][o] ? uc_req[i][o].next_outvl : uc_req[i][o].head_outvl;
        other_vl |= uc_commit1[i][o] && vl != claim_vl[o];
        other_vl |= uc_commit2[i][o] && uc_old_q[i][o].head_outvl != claim_vl[o];
        other_vl |= mc_commit1[i] && mc_req[i].mask[o] && mc_req[i].outvl[o] != claim_vl[o];
        other_vl |= mc_commit2[i] && mc_old_q[i].mask[o] && mc_old_q[i].outvl[o] != claim_vl[o];
      end
      formed = formed_q[HELD_LAG+2][o] && formed_vl_q[HELD_LAG+2][o] == claim_vl[o] &&
          formed_q[HELD_LAG+3][o] && formed_vl_q[HELD_LAG+3][o] == claim_vl[o];
      debit_free_d[o] = hold_next[o].credit && formed && other_vl;
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_check_free
    `GD_ASSERT(a_debit_free_direct,
               debit_free_d[o] == (debit_d[o].valid && debit_d[o].vl != claim_vl[o] &&
                                   hold_next[o].valid && claim_credit[o] &&
                                   formed_q[HELD_LAG+2][o] &&
                                   formed_vl_q[HELD_LAG+2][o] == claim_vl[o] &&
                                   formed_q[HELD_LAG+3][o] &&
                                   formed_vl_q[HELD_LAG+3][o] == claim_vl[o]))
  end

  // Load figure, from the request stages' registered flags and the link state of their cycle
  pmask_t                      late_old_q;
  logic   [NUM_PORTS-1:0][1:0] occupancy_d;
  logic   [NUM_PORTS-1:0][1:0] occupancy_q;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      int unsigned count;
      count = 0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        count += {31'd0, wanted_i[i][o]};
      end
      occupancy_d[o] = (!up_q[o] || count >= 4) ? 2'd3 : (count >= 2) ? 2'd2 : 2'(count);
    end
  end

  assign occupancy_o = occupancy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deq_q        <= '0;
      debit_q      <= '0;
      debit_free_q <= '0;
      last_mask_q  <= '0;
      uc_out_q     <= '0;
      last_one_q   <= '0;
      old_in_q     <= '0;
      old_out_q    <= '0;
      killed_q     <= '0;
      old_q        <= '0;
      old_then_q   <= '0;
      old_vl_q     <= '0;
      late_old_q   <= '0;
      occupancy_q  <= '0;
    end else begin
      deq_q        <= deq_d;
      debit_q      <= debit_d;
      debit_free_q <= debit_free_d;
      last_mask_q  <= last_mask_d;
      uc_out_q     <= uc_out_d;
      last_one_q   <= last_one_d;
      killed_q     <= killed;
      old_q        <= old_d;
      old_then_q   <= old_q;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        old_vl_q[o] <= debit_q[o].vl;
      end
      late_old_q  <= late_old_d;
      occupancy_q <= occupancy_d;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        old_in_q[i] <= deq_q[i].valid;
      end
      old_out_q <= last_out;
    end
  end

  // tx and the request stages read the debit from a register of their own too, apart from the
  // copy that C, V and the late checks load
  (* dont_touch = "true" *)
  debit_t [NUM_PORTS-1:0] debit_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      debit_port_q <= '0;
    end else begin
      debit_port_q <= debit_d;
    end
  end

  `GD_ASSERT(a_debit_port_copy, debit_port_q == debit_q)

  assign deq_o        = deq_q;
  assign debit_o      = debit_port_q;
  assign debit_free_o = debit_free_q;
  assign late_old_o   = late_old_q;

  // Commits only where allowed, no credit below zero. tx clears its counters while the link is
  // down and ignores debits then, so the credit check holds only while the link is up.
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_check_out
    `GD_ASSERT(a_commit_output_open,
               debit_d[o].valid |-> (room_q[o] && up_q[o] && out_up_i[o] && !tok_hold_q[o]))
    `GD_ASSERT(a_credit_not_negative,
               (debit_o[o].valid && out_up_i[o]) |-> (32'(debit_o[o].vl) < NUM_VLS &&
                                     (debit_o[o].num_units >> CELL_SHIFT) <= units_t'(avail_i[o][debit_o[o].vl[VL_IDX_W-1:0]])))
    // The close on the holder's stale flag comes inside R's claim, so the record of inputs kept
    // out is already empty when it shuts the output
    `GD_ASSERT(a_pass_claimed, hold_pass[o] |-> claim_stage[o])
  end

  // Figures of the other VLs of a credit-held output, as E will judge them under the claim that R
  // writes now, and no reservation beside a credit hold
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_check_held
    // The holder of the next claim does not matter here
    /* verilator lint_off UNUSEDSIGNAL */
    uc_hold_t next_hold;
    /* verilator lint_on UNUSEDSIGNAL */
    assign next_hold = hold_next[o];
    for (genvar v = 0; v < NUM_VLS; v++) begin : g_vl
      `GD_ASSERT(a_held_figure,
                 (next_hold.valid && next_hold.credit && next_hold.room && 32'(next_hold.vl) != v) |->
                 (credit_d[o][v] == '0 ||
                  (formed_q[HELD_LAG][o] && formed_vl_q[HELD_LAG][o] == next_hold.vl)))
    end
    `GD_ASSERT(a_reserved_copy_not_held, !(res.mask[o] && uc_hold[o].valid && uc_hold[o].credit))
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_check_in
    `GD_ASSERT(a_mc_commit_within_mask,
               (commit[i].kind == ACC_MC) |-> (commit[i].mask != '0 &&
                                               (commit[i].mask & ~(from_old[i] ? mc_old_q[i].mask :
                                                                   mc_req[i].mask)) == '0))
    `GD_ASSERT(a_uc_commit_one_output, (commit[i].kind == ACC_UC) |-> $onehot(commit[i].mask))
    `GD_ASSERT_KNOWN(a_grant_known, grant_o[i].valid)
  end

endmodule

// Packet-granular allocator, one matching per cycle. Queue heads are judged and one request per
// input and output is registered in the request stage, where each output also picks its VL. The
// matching stage then runs ALLOC_ITERS rounds in the same cycle, steps past the previous cycle's
// grants so that no entry is granted twice and no credit goes negative, and issues grant and
// dequeue together. The debit follows from a register in the next cycle.

`include "gd_assert.svh"

module gd_alloc
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Broadcast structs, of which only a few fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                   cfg_i,
    input  rc_state_t                              rc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sl2vl_t                                 sl2vl_i,
    input  qhead_t    [NUM_PORTS-1:0][  NUM_Q-1:0] head_i,
    input  qhead_t    [NUM_PORTS-1:0][  NUM_Q-1:0] next_i,
    // Only checked here, because the dequeue still leaves in the cycle of the grant
    /* verilator lint_off UNUSEDSIGNAL */
    input  qhead_t    [NUM_PORTS-1:0][  NUM_Q-1:0] third_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [NUM_PORTS-1:0][  NUM_Q-1:0] hoq_discard_i,
    input  units_t    [NUM_PORTS-1:0][NUM_VLS-1:0] avail_i,
    input  pmask_t                                 room_i,
    input  pmask_t                                 out_up_i,
    input  chmask_t                                tok_gate_i,
    input  pmask_t                                 tok_hold_i,
    input  logic      [NUM_PORTS-1:0]              done_i,
    output grant_t    [NUM_PORTS-1:0]              grant_o,
    output deq_t      [NUM_PORTS-1:0]              deq_o,
    output debit_t    [NUM_PORTS-1:0]              debit_o,
    output pmask_t                                 busy_o,
    output logic      [NUM_PORTS-1:0][  NUM_Q-1:0] hol_wait_o,
    output logic      [NUM_PORTS-1:0][        1:0] occupancy_o,
    output pmask_t                                 late_old_o
);

  avail_map_t                                avail;
  uc_eval_t   [NUM_PORTS-1:0][  NUM_UCQ-1:0] uc_head;
  uc_eval_t   [NUM_PORTS-1:0][  NUM_UCQ-1:0] uc_next;
  mc_eval_t   [NUM_PORTS-1:0][  NUM_VLS-1:0] mc_head;
  disc_req_t  [NUM_PORTS-1:0]                disc;
  logic       [NUM_PORTS-1:0][    NUM_Q-1:0] waiting;
  vmask_t     [NUM_PORTS-1:0]                vl_req;
  vmask_t     [NUM_PORTS-1:0]                vl_req_q;
  vl_t        [NUM_PORTS-1:0]                chosen_vl;
  vl_t        [NUM_PORTS-1:0]                chosen_vl_q;
  mc_res_t                                   res;
  vl_t        [NUM_PORTS-1:0]                res_vl;
  mc_res_t                                   res_stage_q;
  uc_req_t    [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_req;
  mc_req_t    [NUM_PORTS-1:0]                mc_req;
  disc_req_t  [NUM_PORTS-1:0]                disc_req;
  accept_t    [NUM_PORTS-1:0]                accept;
  vl_t        [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_outvl;
  vl_t        [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_qvl;
  pmask_t                                    in_free;
  pmask_t                                    out_free;
  pmask_t                                    out_open;
  pmask_t                                    out_last;
  deq_t       [NUM_PORTS-1:0]                last_deq;
  desc_t      [NUM_PORTS-1:0]                granted;
  logic       [NUM_PORTS-1:0]                data_grant;
  pmask_t     [NUM_PORTS-1:0]                out_grant;
  pmask_t                                    late_old_q;
  logic       [NUM_PORTS-1:0][          1:0] occupancy_q;
  logic       [NUM_PORTS-1:0][    NUM_Q-1:0] hol_wait_q;

  // Credit for the request stage, zero for VLs that do not exist. The debit leaving in this cycle
  // is not in avail_i yet, so we take it off every VL of its output (tx lowers them all until its
  // pool figure settles), and the matching stage steps past the grants of the cycle before.
  debit_t     [NUM_PORTS-1:0]                debit_d;
  debit_t     [NUM_PORTS-1:0]                debit_q;

  always_comb begin
    avail = '0;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        units_t left;
        left = (!debit_q[o].valid) ? avail_i[o][v] :
            (avail_i[o][v] > debit_q[o].num_units) ? avail_i[o][v] - debit_q[o].num_units : '0;
        avail[o][v] = (left > units_t'(AVAIL_MAX)) ? avail_t'(AVAIL_MAX) : avail_t'(left);
      end
    end
  end

  // Request stage
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_elig
    gd_alloc_elig u_elig (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .cur_bank_i   (rc_i.cur_bank),
        .faulty_i     (cfg_i.faulty),
        .sl2vl_i      (sl2vl_i),
        .tok_gate_i   (tok_gate_i),
        .out_up_i     (out_up_i),
        .avail_i      (avail),
        .head_i       (head_i[i]),
        .next_i       (next_i[i]),
        .hoq_discard_i(hoq_discard_i[i]),
        .uc_head_o    (uc_head[i]),
        .uc_next_o    (uc_next[i]),
        .mc_head_o    (mc_head[i]),
        .disc_o       (disc[i]),
        .wait_o       (waiting[i])
    );
  end

  // VLs requested at each output; VLs past NUM_VLS fall off with the upper bits. The VL choice
  // works from the requests of the cycle before, so that it runs beside the head checks rather
  // than after them.
  logic [NUM_PORTS-1:0][VL_SPAN-1:0] vl_req_wide;

  always_comb begin
    vl_req_wide = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        for (int unsigned v = 0; v < NUM_VLS; v++) begin
          if (uc_head[i][o*NUM_VLS+v].ready && uc_head[i][o*NUM_VLS+v].fit) begin
            vl_req_wide[o][uc_head[i][o*NUM_VLS+v].outvl] = 1'b1;
          end
          if (mc_head[i][v].ready && mc_head[i][v].mask[o]) begin
            vl_req_wide[o][mc_head[i][v].outvl[o]] = 1'b1;
          end
        end
      end
    end
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      vl_req[o] = vl_req_wide[o][NUM_VLS-1:0];
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_vlarb
    gd_alloc_vlarb u_vlarb (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .vl_high_i   (cfg_i.vl_high),
        .weight_i    (cfg_i.vl_weight),
        .high_limit_i(cfg_i.high_limit),
        .req_i       (vl_req_q[o]),
        .open_i      (out_open[o]),
        .force_i     (res.mask[o]),
        .force_vl_i  (res_vl[o]),
        .vl_o        (chosen_vl[o]),
        .vl_q_o      (chosen_vl_q[o]),
        .grant_i     (debit_d[o].valid),
        .grant_vl_i  (debit_d[o].vl),
        .units_i     (debit_d[o].num_units)
    );
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_req
    gd_alloc_req u_req (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .uc_head_i  (uc_head[i]),
        .uc_next_i  (uc_next[i]),
        .mc_head_i  (mc_head[i]),
        .disc_i     (disc[i]),
        .chosen_vl_i(chosen_vl),
        .holder_i   (res.valid && res.port == port_t'(i)),
        .holder_vl_i(res.vl),
        .accept_i   (accept[i]),
        .uc_req_o   (uc_req[i]),
        .mc_req_o   (mc_req[i]),
        .disc_req_o (disc_req[i])
    );
  end

  // The reservation reads registered readiness and dequeues, which keeps the credit compare and
  // the matching rounds off its paths. It therefore takes and lets go of its outputs a cycle later.
  // A head whose copy set has emptied since its readiness was registered is not a candidate.
  logic     [NUM_PORTS-1:0][NUM_VLS-1:0] mc_ready_q;
  deq_t     [NUM_PORTS-1:0]              res_deq_q;
  mc_eval_t [NUM_PORTS-1:0][NUM_VLS-1:0] mc_res_view;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mc_ready_q <= '0;
      res_deq_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        for (int unsigned v = 0; v < NUM_VLS; v++) begin
          mc_ready_q[i][v] <= mc_head[i][v].ready;
        end
      end
      res_deq_q <= deq_o;
    end
  end

  always_comb begin
    mc_res_view = mc_head;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        mc_res_view[i][v].ready = mc_ready_q[i][v] && (mc_head[i][v].mask != '0);
      end
    end
  end

  gd_alloc_mcres u_mcres (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .mc_head_i(mc_res_view),
      .deq_i    (res_deq_q),
      .res_o    (res),
      .res_vl_o (res_vl)
  );

  // The matching stage sees the reservation the requests were formed with
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_stage_q <= '0;
      vl_req_q <= '0;
    end else begin
      res_stage_q <= res;
      vl_req_q <= vl_req;
    end
  end

  // Matching stage. A head that drop marks in this very cycle is not granted as data, because
  // drop counts it as discarded when it leaves; the discard slot takes it in the next cycle.
  pmask_t [NUM_PORTS-1:0] uc_marked;
  pmask_t                 mc_marked;

  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        uc_marked[i][o] = 1'b0;
        for (int unsigned v = 0; v < NUM_VLS; v++) begin
          uc_marked[i][o] |= (uc_qvl[i][o] == vl_t'(v)) && hoq_discard_i[i][o*NUM_VLS+v];
        end
      end
      mc_marked[i] = 1'b0;
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        mc_marked[i] |= (mc_req[i].vl == vl_t'(v)) && hoq_discard_i[i][MCQ_BASE+v];
      end
    end
  end

  assign out_open = out_free & room_i & out_up_i & ~tok_hold_i;

  gd_alloc_match u_match (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .uc_req_i  (uc_req),
      .mc_req_i  (mc_req),
      .disc_req_i(disc_req),
      .uc_stop_i (uc_marked),
      .mc_stop_i (mc_marked),
      .res_i     (res_stage_q),
      .in_free_i (in_free),
      .out_open_i(out_open),
      .out_last_i(out_last),
      .last_deq_i(last_deq),
      .accept_o  (accept),
      .uc_outvl_o(uc_outvl),
      .uc_qvl_o  (uc_qvl)
  );

  gd_alloc_hold u_hold (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .accept_i  (accept),
      .done_i    (done_i),
      .in_free_o (in_free),
      .out_free_o(out_free),
      .out_last_o(out_last),
      .busy_o    (busy_o),
      .last_deq_o(last_deq)
  );

  // Candidate descriptors are taken from the live heads alongside the match, which already
  // reflect the last dequeue. After the match only a short one-hot select remains.
  localparam desc_t NO_DESC = '0;

  desc_t  [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_desc;
  desc_t  [NUM_PORTS-1:0]                mc_desc;
  desc_t  [NUM_PORTS-1:0]                disc_desc;
  units_t [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_charge;
  units_t [NUM_PORTS-1:0]                mc_charge;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_cand
    always_comb begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        uc_desc[i][o] = '0;
        for (int unsigned v = 0; v < NUM_VLS; v++) begin
          uc_desc[i][o] |= (uc_qvl[i][o] == vl_t'(v)) ? head_i[i][o*NUM_VLS+v].desc : NO_DESC;
        end
        uc_charge[i][o] = pkt_units(uc_desc[i][o].length);
      end
      mc_desc[i] = '0;
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        mc_desc[i] |= (mc_req[i].vl == vl_t'(v)) ? head_i[i][MCQ_BASE+v].desc : NO_DESC;
      end
      mc_charge[i] = pkt_units(mc_desc[i].length);
      disc_desc[i] = '0;
      for (int unsigned q = 0; q < NUM_Q; q++) begin
        disc_desc[i] |= (disc_req[i].q == qidx_t'(q)) ? head_i[i][q].desc : NO_DESC;
      end
    end
  end

  // Grant, dequeue and debit
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_grant
    logic uc_grant;
    logic mc_grant;
    logic disc_grant;

    assign uc_grant = accept[i].kind == ACC_UC;
    assign mc_grant = accept[i].kind == ACC_MC;
    assign disc_grant = accept[i].kind == ACC_DISC;
    assign data_grant[i] = uc_grant || mc_grant;

    always_comb begin
      granted[i] = (mc_grant ? mc_desc[i] : NO_DESC) | (disc_grant ? disc_desc[i] : NO_DESC);
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        granted[i] |= (uc_grant && accept[i].mask[o]) ? uc_desc[i][o] : NO_DESC;
      end
    end

    always_comb begin
      grant_o[i] = '0;
      grant_o[i].valid = accept[i].kind != ACC_NONE;
      grant_o[i].discard = disc_grant;
      grant_o[i].hcell = granted[i].hcell;
      grant_o[i].length = granted[i].length;
      grant_o[i].vl = granted[i].vl;
      grant_o[i].bank = granted[i].bank;
      grant_o[i].mask = data_grant[i] ? accept[i].mask : '0;
    end

    assign deq_o[i].valid = accept[i].kind != ACC_NONE;
    assign deq_o[i].discard = disc_grant;
    assign deq_o[i].q = accept[i].q;
  end

  // Debits, on the VL each output chose in the request stage
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_debit
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
      assign out_grant[o][i] = data_grant[i] && accept[i].mask[o];
    end

    always_comb begin
      debit_d[o] = '0;
      debit_d[o].valid = out_grant[o] != '0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if (out_grant[o][i]) begin
          debit_d[o].num_units |= (accept[i].kind == ACC_UC) ? uc_charge[i][o] : mc_charge[i];
          debit_d[o].vl |= (accept[i].kind == ACC_UC) ? uc_outvl[i][o] : chosen_vl_q[o];
        end
      end
    end
  end

  // Debits leave from flops, a cycle after their grant, because tx needs them early in the cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      debit_q <= '0;
    end else begin
      debit_q <= debit_d;
    end
  end

  assign debit_o = debit_q;

  // Late old packets, load figure and head-of-line wait
  pmask_t                            late_old_d;
  logic   [NUM_PORTS-1:0][      1:0] occupancy_d;
  logic   [NUM_PORTS-1:0][NUM_Q-1:0] hol_wait_d;

  always_comb begin
    late_old_d = '0;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if (out_grant[o][i] && rc_i.active && granted[i].bank == rc_i.cur_bank &&
            tok_gate_i[ch_index(
                port_t'(o), debit_d[o].vl
            )]) begin
          late_old_d[o] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      int unsigned count;
      count = 0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        logic wanted;
        wanted = 1'b0;
        for (int unsigned v = 0; v < NUM_VLS; v++) begin
          wanted |= uc_head[i][o*NUM_VLS+v].ready;
        end
        count += {31'd0, wanted};
      end
      occupancy_d[o] = (!out_up_i[o] || count >= 4) ? 2'd3 : (count >= 2) ? 2'd2 : 2'(count);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      hol_wait_d[i] = waiting[i];
      if (deq_o[i].valid) begin
        hol_wait_d[i][deq_o[i].q] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_old_q  <= '0;
      occupancy_q <= '0;
      hol_wait_q  <= '0;
    end else begin
      late_old_q  <= late_old_d;
      occupancy_q <= occupancy_d;
      hol_wait_q  <= hol_wait_d;
    end
  end

  assign late_old_o  = late_old_q;

  assign occupancy_o = occupancy_q;
  assign hol_wait_o  = hol_wait_q;

  // One grant per output, grants only where they are allowed, no credit below zero. tx clears its
  // counters while the link is down and ignores debits then, so the credit check holds only
  // while the link is up.
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_check_out
    `GD_ASSERT(a_one_grant_per_output, $onehot0(out_grant[o]))
    `GD_ASSERT(a_grant_output_open,
               debit_d[o].valid |-> (room_i[o] && out_up_i[o] && !tok_hold_i[o] && out_free[o]))
    `GD_ASSERT(a_credit_not_negative,
               (debit_o[o].valid && out_up_i[o]) |-> (32'(debit_o[o].vl) < NUM_VLS &&
                                     debit_o[o].num_units <= avail_i[o][debit_o[o].vl[VL_IDX_W-1:0]]))
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_check_in
    `GD_ASSERT(a_granted_head_valid, deq_o[i].valid |-> head_i[i][deq_o[i].q].valid)
    `GD_ASSERT(a_mc_grant_within_mask,
               (accept[i].kind == ACC_MC) |-> (accept[i].mask != '0 &&
                                               (accept[i].mask & ~granted[i].mask) == '0))
    `GD_ASSERT(
        a_discard_from_slot,
        (accept[i].kind == ACC_DISC) |-> (granted[i].discard || hoq_discard_i[i][deq_o[i].q]))
    `GD_ASSERT(a_data_not_marked, data_grant[i] |-> !hoq_discard_i[i][deq_o[i].q])
    `GD_ASSERT_KNOWN(a_grant_known, grant_o[i].valid)

    for (genvar q = 0; q < NUM_UCQ; q++) begin : g_queue
      `GD_ASSERT(a_third_behind_next, third_i[i][q].valid |-> next_i[i][q].valid)
    end
  end

endmodule

// Allocator with the old port list for the unit testbench: one request stage per input, as voq
// holds it, and gd_alloc. The testbench drives queue heads without an output VL, so we fill it in
// for every unicast entry from the SL-to-VL map of the entry's bank, as route does when it routes
// the packet, and the copy VLs of every multicast head, as voq does when the packet becomes head.
// The testbench writes no map entry of a queued packet, so the live map gives the same VLs that
// route and voq would have stored. The grant's descriptor is taken from the heads in the
// cycle of the dequeue, as voq does. The testbench takes a copy off a split head's mask when the
// request stage keeps the head, as voq does, and the harness shows it the keep bit, the committed
// set and the split heads.

module gd_alloc_harness
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  cfg_t                                   cfg_i,
    input  rc_state_t                              rc_i,
    input  sl2vl_t                                 sl2vl_i,
    input  qhead_t    [NUM_PORTS-1:0][  NUM_Q-1:0] head_i,
    input  qhead_t    [NUM_PORTS-1:0][  NUM_Q-1:0] next_i,
    input  qhead_t    [NUM_PORTS-1:0][  NUM_Q-1:0] third_i,
    input  logic      [NUM_PORTS-1:0][NUM_UCQ-1:0] fourth_i,
    input  logic      [NUM_PORTS-1:0][  NUM_Q-1:0] hoq_discard_i,
    input  logic      [NUM_PORTS-1:0][  NUM_Q-1:0] starve_i,
    input  units_t    [NUM_PORTS-1:0][NUM_VLS-1:0] avail_i,
    input  flits_t    [NUM_PORTS-1:0][NUM_VLS-1:0] reach_i,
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
    output pmask_t                                 late_old_o,
    output uc_hold_t  [NUM_PORTS-1:0]              hold_o,
    output pmask_t                                 keep_o,
    output pmask_t    [NUM_PORTS-1:0]              commit_mask_o,
    output vmask_t    [NUM_PORTS-1:0]              split_o
);

  qhead_t   [NUM_PORTS-1:0][  NUM_Q-1:0] head;
  qhead_t   [NUM_PORTS-1:0][  NUM_Q-1:0] next;
  qhead_t   [NUM_PORTS-1:0][  NUM_Q-1:0] third;
  copy_vl_t [NUM_PORTS-1:0][NUM_VLS-1:0] copy_vl;

  function automatic qhead_t with_outvl(qhead_t entry, sl2vl_t sl2vl, int unsigned q);
    qhead_t result;
    result = entry;
    result.desc.outvl = '0;
    if (q < NUM_UCQ) begin
      result.desc.outvl = sl2vl[entry.desc.bank][q/NUM_VLS][entry.desc.sl];
    end
    return result;
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned q = 0; q < NUM_Q; q++) begin
        head[i][q]  = with_outvl(head_i[i][q], sl2vl_i, q);
        next[i][q]  = with_outvl(next_i[i][q], sl2vl_i, q);
        third[i][q] = with_outvl(third_i[i][q], sl2vl_i, q);
      end
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        for (int unsigned o = 0; o < NUM_PORTS; o++) begin
          copy_vl[i][v][o] =
              sl2vl_i[head_i[i][MCQ_BASE+v].desc.bank][o][head_i[i][MCQ_BASE+v].desc.sl];
        end
      end
    end
  end

  // Broadcasts of alloc, and what the request stages give it
  seen_t        [NUM_PORTS-1:0][  NUM_VLS-1:0] credit;
  pmask_t                                      up;
  vl_t          [NUM_PORTS-1:0]                chosen_vl;
  uc_hold_t     [NUM_PORTS-1:0]                hold;
  mc_res_t                                     res;
  slot_t                                       res_ptr;
  mc_pend_t                                    pend;
  uc_req_t      [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_req;
  mc_ask_t      [NUM_PORTS-1:0]                mc_req;
  disc_req_t    [NUM_PORTS-1:0]                disc_req;
  vmask_t       [NUM_PORTS-1:0][NUM_PORTS-1:0] vl_req;
  pmask_t       [NUM_PORTS-1:0]                starve;
  uc_short_t    [NUM_PORTS-1:0]                short_report;
  mc_cand_t     [NUM_PORTS-1:0]                mc_cand;
  pmask_t       [NUM_PORTS-1:0]                uc_mark;
  pmask_t       [NUM_PORTS-1:0]                uc_old_mark;
  pmask_t                                      mc_mark;
  pmask_t                                      mc_old_mark;
  pmask_t       [NUM_PORTS-1:0]                wanted;
  avail_t       [NUM_PORTS-1:0][  NUM_VLS-1:0] avail;
  alloc_grant_t [NUM_PORTS-1:0]                alloc_grant;
  pmask_t                                      debit_free;
  pmask_t                                      slot_busy;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
    desc_t granted;
    desc_t granted_q;
    logic  keep_q;

    gd_voq_req #(
        .PORT_INDEX(i)
    ) u_req (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .cur_bank_i   (rc_i.cur_bank),
        .faulty_i     (cfg_i.faulty),
        .copy_vl_i    (copy_vl[i]),
        .tok_gate_i   (tok_gate_i),
        .head_i       (head[i]),
        .next_i       (next[i]),
        .third_i      (third[i]),
        .fourth_i     (fourth_i[i]),
        .hoq_discard_i(hoq_discard_i[i]),
        .starve_i     (starve_i[i]),
        .credit_i     (credit),
        .debit_i      (debit_o),
        .debit_free_i (debit_free),
        .slot_busy_i  (slot_busy),
        .deq_i        (deq_o[i]),
        .grant_mask_i (alloc_grant[i].mask),
        .up_i         (up),
        .chosen_vl_i  (chosen_vl),
        .hold_i       (hold),
        .reach_i      (reach_i),
        .res_i        (res),
        .res_ptr_i    (res_ptr),
        .pend_i       (pend),
        .uc_req_o     (uc_req[i]),
        .mc_req_o     (mc_req[i]),
        .disc_req_o   (disc_req[i]),
        .vl_req_o     (vl_req[i]),
        .starve_o     (starve[i]),
        .short_o      (short_report[i]),
        .mc_cand_o    (mc_cand[i]),
        .uc_mark_o    (uc_mark[i]),
        .uc_old_mark_o(uc_old_mark[i]),
        .mc_mark_o    (mc_mark[i]),
        .mc_old_mark_o(mc_old_mark[i]),
        .wanted_o     (wanted[i]),
        .hol_wait_o   (hol_wait_o[i]),
        .keep_o       (keep_o[i]),
        .sent_o       ()
    );

    assign commit_mask_o[i] = alloc_grant[i].mask;
    assign split_o[i] = vmask_t'(u_req.split_q) << u_req.split_vl_q;

    always_comb begin
      granted = '0;
      for (int unsigned q = 0; q < NUM_Q; q++) begin
        if (deq_o[i].valid && deq_o[i].q == qidx_t'(q)) begin
          granted |= head[i][q].desc;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        granted_q <= '0;
        keep_q    <= 1'b0;
      end else if (deq_o[i].valid) begin
        granted_q <= granted;
        keep_q    <= keep_o[i];
      end
    end

    always_comb begin
      desc_t desc;
      desc = deq_o[i].valid ? granted : granted_q;
      grant_o[i] = '0;
      grant_o[i].valid = alloc_grant[i].valid;
      grant_o[i].discard = alloc_grant[i].discard;
      grant_o[i].keep = deq_o[i].valid ? keep_o[i] : keep_q;
      grant_o[i].mask = alloc_grant[i].mask;
      grant_o[i].hcell = desc.hcell;
      grant_o[i].length = desc.length;
      grant_o[i].vl = desc.vl;
      grant_o[i].bank = desc.bank;
    end

    for (genvar v = 0; v < NUM_VLS; v++) begin : g_avail
      assign avail[i][v] = avail_clamp(avail_i[i][v]);
    end
  end

  gd_alloc u_alloc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .vl_high_i    (cfg_i.vl_high),
      .vl_weight_i  (cfg_i.vl_weight),
      .high_limit_i (cfg_i.high_limit),
      .rc_active_i  (rc_i.active),
      .cur_bank_i   (rc_i.cur_bank),
      .avail_i      (avail),
      .room_i       (room_i),
      .out_up_i     (out_up_i),
      .tok_gate_i   (tok_gate_i),
      .tok_hold_i   (tok_hold_i),
      .done_i       (done_i),
      .uc_req_i     (uc_req),
      .mc_req_i     (mc_req),
      .disc_req_i   (disc_req),
      .vl_req_i     (vl_req),
      .starve_i     (starve),
      .short_i      (short_report),
      .mc_cand_i    (mc_cand),
      .uc_mark_i    (uc_mark),
      .uc_old_mark_i(uc_old_mark),
      .mc_mark_i    (mc_mark),
      .mc_old_mark_i(mc_old_mark),
      .wanted_i     (wanted),
      .credit_o     (credit),
      .up_o         (up),
      .chosen_vl_o  (chosen_vl),
      .hold_o       (hold),
      .res_o        (res),
      .res_ptr_o    (res_ptr),
      .pend_o       (pend),
      .grant_o      (alloc_grant),
      .deq_o        (deq_o),
      .debit_o      (debit_o),
      .debit_free_o (debit_free),
      .busy_o       (busy_o),
      .slot_busy_o  (slot_busy),
      .occupancy_o  (occupancy_o),
      .late_old_o   (late_old_o)
  );

  assign hold_o = hold;

endmodule

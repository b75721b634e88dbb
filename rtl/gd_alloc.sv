// Packet-granular allocator in six stages. C registers the credit and output state, V the output
// VL choice and R the multicast reservation, all from registered values. E judges the queue heads
// and registers one request per input and output, M1 runs the first round on them and M2 the
// second round one cycle later beside the next M1. Both rounds commit into the pending grant,
// dequeue and debit registers, so deq_o and debit_o leave from flops a cycle after the commit.
// grant_o is the pending grant, whose valid alone waits on done_i.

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
    input  qhead_t    [NUM_PORTS-1:0][  NUM_Q-1:0] third_i,
    input  logic      [NUM_PORTS-1:0][  NUM_Q-1:0] hoq_discard_i,
    input  logic      [NUM_PORTS-1:0][  NUM_Q-1:0] starve_i,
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

  // The second round runs beside the next allocation's first, and a third has no stage
  if (ALLOC_ITERS != 2) begin : g_iters
    $error("gd_alloc runs exactly two rounds, ALLOC_ITERS is %0d", ALLOC_ITERS);
  end

  deq_t   [NUM_PORTS-1:0]              deq_q;
  debit_t [NUM_PORTS-1:0]              debit_q;

  // Stage C
  seen_t  [NUM_PORTS-1:0][VL_SPAN-1:0] credit_q;
  pmask_t                              room_q;
  pmask_t                              up_q;
  pmask_t                              tok_hold_q;
  pmask_t                              out_open;

  function automatic units_t less_debit(units_t amount, logic valid, units_t charge);
    if (!valid) return amount;
    return (amount > charge) ? amount - charge : '0;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q   <= '0;
      room_q     <= '0;
      up_q       <= '0;
      tok_hold_q <= '0;
    end else begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        for (int unsigned v = 0; v < NUM_VLS; v++) begin
          units_t left;
          left = less_debit(avail_i[o][v], debit_q[o].valid, debit_q[o].num_units);
          credit_q[o][v] <= (left > units_t'(SEEN_MAX)) ? seen_t'(SEEN_MAX) : seen_t'(left);
        end
      end
      room_q     <= room_i;
      up_q       <= out_up_i;
      tok_hold_q <= tok_hold_i;
    end
  end

  assign out_open = room_q & up_q & ~tok_hold_q;

  // Stage E: the debit leaving now is taken off once more
  seen_map_t credit_e;
  logic [NUM_PORTS-1:0][VL_SPAN-1:0] tok_gate_wide;

  always_comb begin
    tok_gate_wide = '0;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      tok_gate_wide[o][NUM_VLS-1:0] = tok_gate_i[o*NUM_VLS+:NUM_VLS];
    end
  end

  always_comb begin
    credit_e = '0;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        credit_e[o][v] =
            seen_t'(less_debit(units_t'(credit_q[o][v]), debit_q[o].valid, debit_q[o].num_units));
      end
    end
  end

  // Credit and gate by bank and SL for the multicast heads, shared by every input. A copy's SL then
  // selects its credit directly, and its output VL is looked up beside the compare.
  sl_seen_map_t sl_credit;
  sl_open_map_t sl_open;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        for (int unsigned s = 0; s < NUM_SLS; s++) begin
          vl_t outvl;
          outvl = sl2vl_i[b][o][s];
          sl_credit[o][b][s] = credit_e[o][outvl];
          sl_open[o][b][s] = (b == 32'(rc_i.cur_bank)) || tok_gate_wide[o][outvl];
        end
      end
    end
  end

  uc_eval_t  [NUM_PORTS-1:0][NUM_UCQ-1:0] uc_head;
  uc_eval_t  [NUM_PORTS-1:0][NUM_UCQ-1:0] uc_next;
  mc_eval_t  [NUM_PORTS-1:0][NUM_VLS-1:0] mc_head;
  disc_req_t [NUM_PORTS-1:0]              disc;
  logic      [NUM_PORTS-1:0][  NUM_Q-1:0] waiting;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_elig
    gd_alloc_elig u_elig (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .cur_bank_i   (rc_i.cur_bank),
        .faulty_i     (cfg_i.faulty),
        .sl2vl_i      (sl2vl_i),
        .sl_open_i    (sl_open),
        .out_up_i     (up_q),
        .sl_credit_i  (sl_credit),
        .credit_i     (credit_e),
        .gate_i       (tok_gate_wide),
        .head_i       (head_i[i]),
        .next_i       (next_i[i]),
        .third_i      (third_i[i]),
        .hoq_discard_i(hoq_discard_i[i]),
        .deq_i        (deq_q[i]),
        .uc_head_o    (uc_head[i]),
        .uc_next_o    (uc_next[i]),
        .mc_head_o    (mc_head[i]),
        .disc_o       (disc[i]),
        .wait_o       (waiting[i])
    );
  end

  // VL requests of each output, registered for V; VLs past NUM_VLS fall off with the upper bits
  logic   [NUM_PORTS-1:0][VL_SPAN-1:0] vl_req_wide;
  vmask_t [NUM_PORTS-1:0]              vl_req_q;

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
  end

  // Stage V
  vl_t     [NUM_PORTS-1:0] chosen_vl_q;
  mc_res_t                 res;
  vl_t     [NUM_PORTS-1:0] res_vl;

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
        .vl_q_o      (chosen_vl_q[o]),
        .grant_i     (debit_q[o].valid),
        .grant_vl_i  (debit_q[o].vl),
        .units_i     (debit_q[o].num_units)
    );
  end

  // Output holds (R) for starving heads, from E's registered judgement. The multicast and discard
  // flags of drop are always low. E and R both drop the flag of the queue in deq_q, because it
  // belongs to the head that has just left.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [NUM_PORTS-1:0][  NUM_Q-1:0] starve_all;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [NUM_PORTS-1:0][NUM_UCQ-1:0] uc_flag;
  logic     [NUM_PORTS-1:0][NUM_UCQ-1:0] uc_ready_q;
  logic     [NUM_PORTS-1:0][NUM_UCQ-1:0] uc_fit_q;
  uc_hold_t [NUM_PORTS-1:0]              uc_hold;
  uc_hold_t [NUM_PORTS-1:0]              hold_stage_q;
  pmask_t   [NUM_PORTS-1:0]              uc_hold_mine;

  assign starve_all = starve_i;

  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned q = 0; q < NUM_UCQ; q++) begin
        uc_flag[i][q] = starve_all[i][q] && !(deq_q[i].valid && 32'(deq_q[i].q) == q);
      end
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        uc_hold_mine[i][o] = uc_hold[o].valid && uc_hold[o].port == port_t'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uc_ready_q   <= '0;
      uc_fit_q     <= '0;
      hold_stage_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        for (int unsigned q = 0; q < NUM_UCQ; q++) begin
          uc_ready_q[i][q] <= uc_head[i][q].ready;
          uc_fit_q[i][q]   <= uc_head[i][q].fit;
        end
      end
      hold_stage_q <= uc_hold;
    end
  end

  gd_alloc_ucres u_ucres (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .starve_i(uc_flag),
      .ready_i (uc_ready_q),
      .fit_i   (uc_fit_q),
      .deq_i   (deq_q),
      .hold_o  (uc_hold)
  );

  // Requests of E, and a copy one cycle older for M2
  uc_req_t   [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_req;
  mc_req_t   [NUM_PORTS-1:0]                mc_req;
  disc_req_t [NUM_PORTS-1:0]                disc_req;
  uc_req_t   [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_old_q;
  mc_req_t   [NUM_PORTS-1:0]                mc_old_q;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_req
    gd_alloc_req u_req (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .uc_head_i  (uc_head[i]),
        .uc_next_i  (uc_next[i]),
        .mc_head_i  (mc_head[i]),
        .disc_i     (disc[i]),
        .chosen_vl_i(chosen_vl_q),
        .starve_i   (uc_flag[i]),
        .hold_i     (uc_hold_mine[i]),
        .holder_i   (res.valid && res.port == port_t'(i)),
        .holder_vl_i(res.vl),
        .deq_i      (deq_q[i]),
        .uc_req_o   (uc_req[i]),
        .mc_req_o   (mc_req[i]),
        .disc_req_o (disc_req[i])
    );
  end

  // Stage R, from registered readiness and the registered dequeue. A head whose copy set has
  // emptied since its readiness was registered is not a candidate.
  logic     [NUM_PORTS-1:0][NUM_VLS-1:0] mc_ready_q;
  mc_eval_t [NUM_PORTS-1:0][NUM_VLS-1:0] mc_res_view;
  mc_res_t                               res_stage_q;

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
      .deq_i    (deq_q),
      .res_o    (res),
      .res_vl_o (res_vl)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mc_ready_q  <= '0;
      vl_req_q    <= '0;
      res_stage_q <= '0;
      uc_old_q    <= '0;
      mc_old_q    <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        for (int unsigned v = 0; v < NUM_VLS; v++) begin
          mc_ready_q[i][v] <= mc_head[i][v].ready;
        end
      end
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        vl_req_q[o] <= vl_req_wide[o][NUM_VLS-1:0];
      end
      res_stage_q <= res;
      uc_old_q    <= uc_req;
      mc_old_q    <= mc_req;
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
  pmask_t                  use_next;
  pmask_t                  from_old;
  pmask_t  [NUM_PORTS-1:0] killed;
  vl_t     [NUM_PORTS-1:0] commit_outvl;
  pmask_t                  in_offer;
  pmask_t  [NUM_PORTS-1:0] out_offer;
  pmask_t                  in_late;

  pmask_t                  last_out;

  always_comb begin
    last_out = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      old_in_busy[i] = old_in_q[i] || deq_q[i].valid;
      last_out |= last_mask_q[i];
    end
    old_out_busy = old_out_q | last_out;
  end

  gd_alloc_match u_match (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .uc_req_i      (uc_req),
      .mc_req_i      (mc_req),
      .disc_req_i    (disc_req),
      .uc_old_i      (uc_old_q),
      .mc_old_i      (mc_old_q),
      .last_deq_i    (deq_q),
      .last_mask_i   (last_mask_q),
      .last_one_i    (last_one_q),
      .old_in_busy_i (old_in_busy),
      .old_out_busy_i(old_out_busy),
      .old_killed_i  (killed_q),
      .res_i         (res_stage_q),
      .hold_i        (hold_stage_q),
      .in_offer_i    (in_offer),
      .out_offer_i   (out_offer),
      .in_late_i     (in_late),
      .out_open_i    (out_open),
      .out_up_i      (out_up_i),
      .hoq_discard_i (hoq_discard_i),
      .want_o        (want),
      .commit_o      (commit),
      .use_next_o    (use_next),
      .from_old_o    (from_old),
      .killed_o      (killed),
      .outvl_o       (commit_outvl)
  );

  // Descriptors of the commits, from the live heads, which reflect the commits up to two cycles
  // back. A queue committed in the cycle before gives its next entry. Every request's descriptor
  // is selected from registered fields beside the rounds, so that the accept only picks one of
  // them.
  desc_t  [NUM_PORTS-1:0]                uc_desc1;
  desc_t  [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_desc2;
  desc_t  [NUM_PORTS-1:0]                mc_desc1;
  desc_t  [NUM_PORTS-1:0]                mc_desc2;
  desc_t  [NUM_PORTS-1:0]                disc_desc;
  desc_t  [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_desc_new;
  desc_t  [NUM_PORTS-1:0]                granted;
  grant_t [NUM_PORTS-1:0]                commit_grant;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_desc
    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
      qidx_t q_new;
      qidx_t q_old;
      logic  repeated;
      assign q_new = uc_queue(o, uc_req[i][o].vl);
      assign q_old = uc_queue(o, uc_old_q[i][o].vl);
      assign repeated = deq_q[i].valid && deq_q[i].q == q_new;
      assign uc_desc_new[i][o] = repeated ? next_i[i][q_new].desc : head_i[i][q_new].desc;
      assign uc_desc2[i][o] = head_i[i][q_old].desc;
    end

    assign mc_desc1[i]  = head_i[i][qidx_t'(MCQ_BASE)+qidx_t'(mc_req[i].vl)].desc;
    assign mc_desc2[i]  = head_i[i][qidx_t'(MCQ_BASE)+qidx_t'(mc_old_q[i].vl)].desc;
    assign disc_desc[i] = head_i[i][disc_req[i].q].desc;

    always_comb begin
      uc_desc1[i] = '0;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        if (commit[i].mask[o]) begin
          uc_desc1[i] |= from_old[i] ? uc_desc2[i][o] : uc_desc_new[i][o];
        end
      end
      case (commit[i].kind)
        ACC_DISC: granted[i] = disc_desc[i];
        ACC_MC:   granted[i] = from_old[i] ? mc_desc2[i] : mc_desc1[i];
        ACC_UC:   granted[i] = uc_desc1[i];
        ACC_NONE: granted[i] = '0;
        default:  granted[i] = '0;
      endcase
    end

    always_comb begin
      commit_grant[i] = '0;
      commit_grant[i].valid = commit[i].kind != ACC_NONE;
      commit_grant[i].discard = commit[i].kind == ACC_DISC;
      commit_grant[i].hcell = granted[i].hcell;
      commit_grant[i].length = granted[i].length;
      commit_grant[i].vl = granted[i].vl;
      commit_grant[i].bank = granted[i].bank;
      commit_grant[i].mask = commit[i].mask;
    end
  end

  // One-flit flags of every request, beside the rounds like the descriptors
  pmask_t [NUM_PORTS-1:0] uc_one_new;
  pmask_t [NUM_PORTS-1:0] uc_one_old;
  pmask_t                 mc_one_new;
  pmask_t                 mc_one_old;
  pmask_t                 commit_one;

  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        uc_one_new[i][o] = pkt_flits(uc_desc_new[i][o].length) == flits_t'(1);
        uc_one_old[i][o] = pkt_flits(uc_desc2[i][o].length) == flits_t'(1);
      end
      mc_one_new[i] = pkt_flits(mc_desc1[i].length) == flits_t'(1);
      mc_one_old[i] = pkt_flits(mc_desc2[i].length) == flits_t'(1);
    end
  end

  // A discard holds no output, so it counts as one flit here
  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      logic uc_one;
      uc_one = 1'b0;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        uc_one |= commit[i].mask[o] && (from_old[i] ? uc_one_old[i][o] : uc_one_new[i][o]);
      end
      case (commit[i].kind)
        ACC_DISC: commit_one[i] = 1'b1;
        ACC_MC:   commit_one[i] = from_old[i] ? mc_one_old[i] : mc_one_new[i];
        ACC_UC:   commit_one[i] = uc_one;
        ACC_NONE: commit_one[i] = 1'b0;
        default:  commit_one[i] = 1'b0;
      endcase
    end
  end

  gd_alloc_hold u_hold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .commit_i    (commit_grant),
      .commit_one_i(commit_one),
      .want_i      (want),
      .done_i      (done_i),
      .room_i      (room_i),
      .grant_o     (grant_o),
      .in_offer_o  (in_offer),
      .out_offer_o (out_offer),
      .in_late_o   (in_late),
      .busy_o      (busy_o)
  );

  // Dequeue, debit and the commit history that the next stages read
  deq_t   [NUM_PORTS-1:0]                deq_d;
  debit_t [NUM_PORTS-1:0]                debit_d;
  pmask_t [NUM_PORTS-1:0]                last_mask_d;
  pmask_t                                last_one_d;
  pmask_t                                late_old_d;

  // Charges of every request, beside the rounds like the descriptors
  units_t [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_units_new;
  units_t [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_units_old;
  units_t [NUM_PORTS-1:0]                mc_units_new;
  units_t [NUM_PORTS-1:0]                mc_units_old;

  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        uc_units_new[i][o] = pkt_units(uc_desc_new[i][o].length);
        uc_units_old[i][o] = pkt_units(uc_desc2[i][o].length);
      end
      mc_units_new[i] = pkt_units(mc_desc1[i].length);
      mc_units_old[i] = pkt_units(mc_desc2[i].length);
    end
  end

  always_comb begin
    late_old_d = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      logic data;
      data = commit[i].kind == ACC_UC || commit[i].kind == ACC_MC;
      deq_d[i].valid = commit[i].kind != ACC_NONE;
      deq_d[i].discard = commit[i].kind == ACC_DISC;
      deq_d[i].q = commit[i].q;
      last_mask_d[i] = data ? commit[i].mask : '0;
      last_one_d[i] = 1'b0;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        units_t charge;
        charge = from_old[i] ? uc_units_old[i][o] : uc_units_new[i][o];
        last_one_d[i] |= commit[i].kind == ACC_UC && commit[i].mask[o] &&
            charge == units_t'(CELL_UNITS);
      end
    end
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      debit_d[o] = '0;
      debit_d[o].vl = commit_outvl[o];
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if (last_mask_d[i][o]) begin
          debit_d[o].valid = 1'b1;
          if (commit[i].kind == ACC_MC) begin
            debit_d[o].num_units |= from_old[i] ? mc_units_old[i] : mc_units_new[i];
          end else begin
            debit_d[o].num_units |= from_old[i] ? uc_units_old[i][o] : uc_units_new[i][o];
          end
          if (rc_i.active && granted[i].bank == rc_i.cur_bank && tok_gate_i[ch_index(
                  port_t'(o), commit_outvl[o]
              )]) begin
            late_old_d[o] = 1'b1;
          end
        end
      end
    end
  end

  // Load figure and head-of-line wait
  logic   [NUM_PORTS-1:0][      1:0] occupancy_d;
  logic   [NUM_PORTS-1:0][      1:0] occupancy_q;
  logic   [NUM_PORTS-1:0][NUM_Q-1:0] hol_wait_q;
  pmask_t                            late_old_q;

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
      occupancy_d[o] = (!up_q[o] || count >= 4) ? 2'd3 : (count >= 2) ? 2'd2 : 2'(count);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deq_q       <= '0;
      debit_q     <= '0;
      last_mask_q <= '0;
      last_one_q  <= '0;
      old_in_q    <= '0;
      old_out_q   <= '0;
      killed_q    <= '0;
      late_old_q  <= '0;
      occupancy_q <= '0;
      hol_wait_q  <= '0;
    end else begin
      deq_q       <= deq_d;
      debit_q     <= debit_d;
      last_mask_q <= last_mask_d;
      last_one_q  <= last_one_d;
      killed_q    <= killed;
      late_old_q  <= late_old_d;
      occupancy_q <= occupancy_d;
      hol_wait_q  <= waiting;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        old_in_q[i] <= deq_q[i].valid;
      end
      old_out_q <= last_out;
    end
  end

  assign deq_o       = deq_q;
  assign debit_o     = debit_q;
  assign late_old_o  = late_old_q;
  assign occupancy_o = occupancy_q;
  assign hol_wait_o  = hol_wait_q;

  // Commits only where allowed, no credit below zero. tx clears its counters while the link is
  // down and ignores debits then, so the credit check holds only while the link is up.
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_check_out
    `GD_ASSERT(a_commit_output_open,
               debit_d[o].valid |-> (room_q[o] && up_q[o] && out_up_i[o] && !tok_hold_q[o]))
    `GD_ASSERT(a_credit_not_negative,
               (debit_o[o].valid && out_up_i[o]) |-> (32'(debit_o[o].vl) < NUM_VLS &&
                                     debit_o[o].num_units <= avail_i[o][debit_o[o].vl[VL_IDX_W-1:0]]))
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_check_in
    `GD_ASSERT(a_committed_entry_valid,
               deq_d[i].valid |-> (use_next[i] ? next_i[i][deq_d[i].q].valid :
                                                 head_i[i][deq_d[i].q].valid))
    `GD_ASSERT(a_mc_commit_within_mask,
               (commit[i].kind == ACC_MC) |-> (commit[i].mask != '0 &&
                                               (commit[i].mask & ~granted[i].mask) == '0))
    `GD_ASSERT(
        a_discard_from_slot,
        (commit[i].kind == ACC_DISC) |-> (granted[i].discard || hoq_discard_i[i][commit[i].q]))
    `GD_ASSERT(a_data_not_marked,
               (commit[i].kind inside {ACC_UC, ACC_MC}) |-> !hoq_discard_i[i][commit[i].q])
    `GD_ASSERT_KNOWN(a_grant_known, grant_o[i].valid)
  end

endmodule

// The one-cycle matching loop. Each output grants one requesting input round robin, and each
// input accepts a multicast only when every output of its mask granted it, otherwise one unicast
// grant round robin. A queue granted in the previous cycle requests with its second entry, and an
// output granted in the previous cycle needs room for one more cell of credit. When that queue has
// no second entry ready, the head of the request's stand-in queue is offered instead. An output
// takes a request off its chosen VL only when no request on that VL reaches it.

`include "gd_assert.svh"

module gd_alloc_match
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  uc_req_t   [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_req_i,
    input  mc_req_t   [NUM_PORTS-1:0]                mc_req_i,
    input  disc_req_t [NUM_PORTS-1:0]                disc_req_i,
    input  pmask_t    [NUM_PORTS-1:0]                uc_stop_i,
    input  pmask_t                                   mc_stop_i,
    input  mc_res_t                                  res_i,
    input  pmask_t                                   in_free_i,
    input  pmask_t                                   out_open_i,
    input  pmask_t                                   out_last_i,
    input  deq_t      [NUM_PORTS-1:0]                last_deq_i,
    output accept_t   [NUM_PORTS-1:0]                accept_o,
    output vl_t       [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_outvl_o,
    output vl_t       [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_qvl_o
);

  typedef logic [PORT_W-1:0] ptr_t;

  ptr_t   [NUM_PORTS-1:0] out_ptr_q;
  ptr_t   [NUM_PORTS-1:0] out_ptr_d;
  ptr_t   [NUM_PORTS-1:0] in_ptr_q;
  ptr_t   [NUM_PORTS-1:0] in_ptr_d;

  pmask_t [NUM_PORTS-1:0] uc_live;
  pmask_t [NUM_PORTS-1:0] uc_chosen;
  pmask_t                 mc_live;
  pmask_t                 disc_live;

  // Bypass of the previous cycle's grants
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_bypass
    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
      uc_req_t req;
      logic    repeat_q;
      logic    use_alt;
      logic    fit;
      assign req = uc_req_i[i][o];
      assign repeat_q = last_deq_i[i].valid && (last_deq_i[i].q == uc_queue(o, req.vl));
      assign use_alt = repeat_q && !req.next;
      assign fit = !repeat_q ? req.head_fit_after : use_alt ? req.alt_fit_after : req.next_fit_after;
      assign uc_live[i][o] = in_free_i[i] && out_open_i[o] && !res_i.mask[o] && !uc_stop_i[i][o] &&
          (!repeat_q ? req.head : use_alt ? req.alt : req.next) && (!out_last_i[o] || fit);
      assign uc_chosen[i][o] = (repeat_q && !use_alt) ? req.next_chosen : req.head_chosen;
      assign uc_outvl_o[i][o] = !repeat_q ? req.head_outvl :
          use_alt ? req.alt_outvl : req.next_outvl;
      assign uc_qvl_o[i][o] = use_alt ? req.alt_vl : req.vl;
    end

    mc_req_t mc;
    logic    mc_repeat;
    logic    mc_allowed;
    assign mc = mc_req_i[i];
    assign mc_repeat = last_deq_i[i].valid && (last_deq_i[i].q == qidx_t'(MCQ_BASE) + qidx_t'(mc.vl));
    assign mc_allowed = ((mc.mask & res_i.mask) == '0) ||
        (res_i.valid && res_i.port == port_t'(i) && res_i.vl == mc.vl);
    assign mc_live[i] = mc.valid && !mc_repeat && !mc_stop_i[i] && in_free_i[i] && mc_allowed &&
        ((mc.mask & ~(out_open_i & (~out_last_i | mc.fit_after))) == '0);

    assign disc_live[i] = disc_req_i[i].valid && in_free_i[i] &&
        !(last_deq_i[i].valid && last_deq_i[i].q == disc_req_i[i].q);
  end

  // Matching rounds
  pmask_t                 in_open  [ALLOC_ITERS+1];
  pmask_t                 out_open [ALLOC_ITERS+1];
  pmask_t                 mc_take  [  ALLOC_ITERS];
  pmask_t [NUM_PORTS-1:0] uc_take  [  ALLOC_ITERS];
  pmask_t [NUM_PORTS-1:0] out_grant[  ALLOC_ITERS];

  assign in_open[0]  = in_free_i & ~disc_live;
  assign out_open[0] = out_open_i;

  for (genvar r = 0; r < ALLOC_ITERS; r++) begin : g_round
    pmask_t                 mc_round;
    pmask_t [NUM_PORTS-1:0] request;
    pmask_t [NUM_PORTS-1:0] on_vl;
    pmask_t [NUM_PORTS-1:0] off_vl;
    pmask_t [NUM_PORTS-1:0] granted_to;
    pmask_t                 out_taken;

    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_mc
      assign mc_round[i] = mc_live[i] && in_open[r][i] && ((mc_req_i[i].mask & ~out_open[r]) == '0);
    end

    // Output side
    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
      for (genvar i = 0; i < NUM_PORTS; i++) begin : g_from
        assign on_vl[o][i] = in_open[r][i] && out_open[r][o] &&
            ((uc_live[i][o] && uc_chosen[i][o]) || (mc_round[i] && mc_req_i[i].mask[o]));
        assign off_vl[o][i] = in_open[r][i] && out_open[r][o] && uc_live[i][o];
        assign granted_to[i][o] = out_grant[r][o][i];
      end

      assign request[o] = (on_vl[o] != '0) ? on_vl[o] : off_vl[o];

      gd_alloc_rr #(
          .N(NUM_PORTS)
      ) u_out_rr (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .req_i (request[o]),
          .ptr_i (out_ptr_q[o]),
          .gnt_o (out_grant[r][o])
      );
    end

    // Input side
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
      pmask_t uc_cand;
      pmask_t uc_pick;

      assign mc_take[r][i] = mc_round[i] && ((mc_req_i[i].mask & ~granted_to[i]) == '0);
      assign uc_cand = granted_to[i] & uc_live[i];

      gd_alloc_rr #(
          .N(NUM_PORTS)
      ) u_in_rr (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .req_i (uc_cand),
          .ptr_i (in_ptr_q[i]),
          .gnt_o (uc_pick)
      );

      assign uc_take[r][i] = mc_take[r][i] ? '0 : uc_pick;
    end

    always_comb begin
      out_taken = '0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        out_taken |= uc_take[r][i] | (mc_take[r][i] ? mc_req_i[i].mask : '0);
      end
    end

    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_close
      assign in_open[r+1][i] = in_open[r][i] && !mc_take[r][i] && (uc_take[r][i] == '0);
    end
    assign out_open[r+1] = out_open[r] & ~out_taken;
  end

  // Result per input; at most one of the takes is set
  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      logic   mc_any;
      pmask_t uc_any;
      mc_any = 1'b0;
      uc_any = '0;
      for (int unsigned r = 0; r < ALLOC_ITERS; r++) begin
        mc_any |= mc_take[r][i];
        uc_any |= uc_take[r][i];
      end
      accept_o[i] = '0;
      if (disc_live[i]) begin
        accept_o[i].kind = ACC_DISC;
        accept_o[i].q = disc_req_i[i].q;
      end else if (mc_any) begin
        accept_o[i].kind = ACC_MC;
        accept_o[i].mask = mc_req_i[i].mask;
        accept_o[i].q = qidx_t'(MCQ_BASE) + qidx_t'(mc_req_i[i].vl);
      end else if (uc_any != '0) begin
        accept_o[i].kind = ACC_UC;
        accept_o[i].mask = uc_any;
        for (int unsigned o = 0; o < NUM_PORTS; o++) begin
          accept_o[i].q |= uc_any[o] ? uc_queue(o, uc_qvl_o[i][o]) : '0;
        end
      end
    end
  end

  // Pointers move on first-round accepts only
  always_comb begin
    out_ptr_d = out_ptr_q;
    in_ptr_d  = in_ptr_q;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      pmask_t taker;
      ptr_t   next_ptr;
      next_ptr = '0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        taker[i] = uc_take[0][i][o] || (mc_take[0][i] && mc_req_i[i].mask[o]);
        next_ptr |= taker[i] ? ((i == NUM_PORTS - 1) ? '0 : ptr_t'(i + 1)) : '0;
      end
      if (taker != '0) begin
        out_ptr_d[o] = next_ptr;
      end
    end
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      ptr_t next_ptr;
      next_ptr = '0;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        next_ptr |= uc_take[0][i][o] ? ((o == NUM_PORTS - 1) ? '0 : ptr_t'(o + 1)) : '0;
      end
      if (uc_take[0][i] != '0) begin
        in_ptr_d[i] = next_ptr;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_ptr_q <= '0;
      in_ptr_q  <= '0;
    end else begin
      out_ptr_q <= out_ptr_d;
      in_ptr_q  <= in_ptr_d;
    end
  end

  // Each input takes one unicast output or one whole multicast, and the rounds commit disjoint
  // inputs and outputs
  pmask_t [ALLOC_ITERS-1:0] in_taken;
  pmask_t [ALLOC_ITERS-1:0] out_taken_by;

  always_comb begin
    for (int unsigned r = 0; r < ALLOC_ITERS; r++) begin
      out_taken_by[r] = '0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        in_taken[r][i] = mc_take[r][i] || (uc_take[r][i] != '0);
        out_taken_by[r] |= uc_take[r][i] | (mc_take[r][i] ? mc_req_i[i].mask : '0);
      end
    end
  end

  for (genvar r = 0; r < ALLOC_ITERS; r++) begin : g_check_round
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
      `GD_ASSERT(a_uc_take_onehot, $onehot0(uc_take[r][i]))
      `GD_ASSERT(a_uc_take_granted, (uc_take[r][i] & ~g_round[r].granted_to[i]) == '0)
      `GD_ASSERT(a_mc_take_whole,
                 mc_take[r][i] |-> ((mc_req_i[i].mask & ~g_round[r].granted_to[i]) == '0))
      `GD_ASSERT(a_take_on_open_input, in_taken[r][i] |-> in_open[r][i])
    end
    `GD_ASSERT(a_take_on_open_output, (out_taken_by[r] & ~out_open[r]) == '0)
    for (genvar q = r + 1; q < ALLOC_ITERS; q++) begin : g_later
      `GD_ASSERT(a_rounds_disjoint_inputs, (in_taken[r] & in_taken[q]) == '0)
      `GD_ASSERT(a_rounds_disjoint_outputs, (out_taken_by[r] & out_taken_by[q]) == '0)
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_check_in
    `GD_ASSERT(a_in_ptr_in_range, 32'(in_ptr_q[i]) < NUM_PORTS)
    `GD_ASSERT(a_out_ptr_in_range, 32'(out_ptr_q[i]) < NUM_PORTS)
    `GD_ASSERT(a_discard_on_free_input, disc_live[i] |-> in_free_i[i])
    `GD_ASSERT(a_uc_accept_one_output, (accept_o[i].kind == ACC_UC) |-> $onehot(accept_o[i].mask))
    `GD_ASSERT(a_no_accept_on_held_input, (accept_o[i].kind != ACC_NONE) |-> in_free_i[i])
  end

endmodule

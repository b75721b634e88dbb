// One round of separable matching. Each output grants one requesting input round robin, taking a
// request off its chosen VL only when no request on that VL reaches it, and each input accepts a
// multicast only when every output of its mask granted it, otherwise one unicast grant round robin.

`include "gd_assert.svh"

module gd_alloc_round
  import gd_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  pmask_t [NUM_PORTS-1:0]             uc_live_i,
    input  pmask_t [NUM_PORTS-1:0]             uc_chosen_i,
    input  pmask_t                             mc_live_i,
    input  pmask_t [NUM_PORTS-1:0]             mc_mask_i,
    input  logic   [NUM_PORTS-1:0][PORT_W-1:0] out_ptr_i,
    input  logic   [NUM_PORTS-1:0][PORT_W-1:0] in_ptr_i,
    output pmask_t [NUM_PORTS-1:0]             uc_take_o,
    output pmask_t                             mc_take_o
);

  pmask_t [NUM_PORTS-1:0] on_vl;
  pmask_t [NUM_PORTS-1:0] off_vl;
  pmask_t [NUM_PORTS-1:0] on_grant;
  pmask_t [NUM_PORTS-1:0] off_grant;
  pmask_t [NUM_PORTS-1:0] out_grant;
  pmask_t [NUM_PORTS-1:0] granted_to;

  // Output side
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_from
      assign on_vl[o][i] = (uc_live_i[i][o] && uc_chosen_i[i][o]) ||
          (mc_live_i[i] && mc_mask_i[i][o]);
      assign off_vl[o][i] = uc_live_i[i][o];
      assign granted_to[i][o] = out_grant[o][i];
    end

    // Both searches run at once and the chosen VL's requests pick the result, so the choice
    // between them does not wait in front of the search
    gd_alloc_rr #(
        .N(NUM_PORTS)
    ) u_on_rr (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (on_vl[o]),
        .ptr_i (out_ptr_i[o]),
        .gnt_o (on_grant[o])
    );

    gd_alloc_rr #(
        .N(NUM_PORTS)
    ) u_off_rr (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (off_vl[o]),
        .ptr_i (out_ptr_i[o]),
        .gnt_o (off_grant[o])
    );

    assign out_grant[o] = (on_vl[o] != '0) ? on_grant[o] : off_grant[o];
  end

  // Input side
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
    pmask_t uc_cand;
    pmask_t uc_pick;

    assign mc_take_o[i] = mc_live_i[i] && ((mc_mask_i[i] & ~granted_to[i]) == '0);
    assign uc_cand = granted_to[i] & uc_live_i[i];

    gd_alloc_rr #(
        .N(NUM_PORTS)
    ) u_in_rr (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (uc_cand),
        .ptr_i (in_ptr_i[i]),
        .gnt_o (uc_pick)
    );

    assign uc_take_o[i] = mc_take_o[i] ? '0 : uc_pick;

    `GD_ASSERT(a_uc_take_onehot, $onehot0(uc_take_o[i]))
    `GD_ASSERT(a_uc_take_granted, (uc_take_o[i] & ~granted_to[i]) == '0)
    `GD_ASSERT(a_mc_live_has_mask, mc_live_i[i] |-> (mc_mask_i[i] != '0))
  end

  // Every output is taken by one input at most
  pmask_t taken_by_all;
  logic   overlap;

  always_comb begin
    taken_by_all = '0;
    overlap = 1'b0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      pmask_t mine;
      mine = uc_take_o[i] | (mc_take_o[i] ? mc_mask_i[i] : '0);
      overlap |= (mine & taken_by_all) != '0;
      taken_by_all |= mine;
    end
  end

  `GD_ASSERT(a_outputs_disjoint, !overlap)

endmodule

// Multicast reservation. A multicast head that has been ready on every output of its mask for
// MC_WAIT_CYCLES becomes a candidate, and one candidate in the whole switch, chosen round robin,
// reserves its outputs so that they go idle for it as they free. The holder lets go when it is
// dequeued or the moment it is no longer ready everywhere, because a reservation kept by a gated
// new packet could block the old packet whose departure releases the gate.

`include "gd_assert.svh"

module gd_alloc_mcres
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  mc_eval_t [NUM_PORTS-1:0][NUM_VLS-1:0] mc_head_i,
    input  deq_t     [NUM_PORTS-1:0]              deq_i,
    output mc_res_t                               res_o,
    output vl_t      [NUM_PORTS-1:0]              res_vl_o
);

  localparam int unsigned SLOT_W = (NUM_MCQ_ALL > 1) ? $clog2(NUM_MCQ_ALL) : 1;

  typedef logic [MC_WAIT_W-1:0] wait_t;
  typedef logic [NUM_MCQ_ALL-1:0] slot_mask_t;
  typedef logic [SLOT_W-1:0] slot_t;

  wait_t      [NUM_MCQ_ALL-1:0] wait_q;
  wait_t      [NUM_MCQ_ALL-1:0] wait_d;
  slot_mask_t                   ready;
  slot_mask_t                   popped;
  slot_mask_t                   cand;
  slot_mask_t                   pick;
  slot_t                        ptr_q;
  slot_t                        ptr_d;
  mc_res_t                      res_q;
  mc_res_t                      res_d;
  vl_t        [  NUM_PORTS-1:0] res_vl_q;
  vl_t        [  NUM_PORTS-1:0] res_vl_d;

  // Wait counters per multicast queue
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
    for (genvar v = 0; v < NUM_VLS; v++) begin : g_vl
      localparam int unsigned S = i * NUM_VLS + v;
      assign ready[S] = mc_head_i[i][v].ready;
      assign popped[S] = deq_i[i].valid && (deq_i[i].q == qidx_t'(MCQ_BASE + v));
      assign wait_d[S] = (popped[S] || !ready[S]) ? '0 :
          (wait_q[S] == wait_t'(MC_WAIT_CYCLES)) ? wait_q[S] : wait_q[S] + wait_t'(1);
      assign cand[S] = ready[S] && !popped[S] && (wait_q[S] == wait_t'(MC_WAIT_CYCLES));
    end
  end

  gd_alloc_rr #(
      .N(NUM_MCQ_ALL)
  ) u_rr (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (cand),
      .ptr_i (ptr_q),
      .gnt_o (pick)
  );

  // Holder
  always_comb begin
    slot_t held;
    held = slot_t'(32'(res_q.port) * NUM_VLS + 32'(res_q.vl));
    res_d = res_q;
    res_vl_d = res_vl_q;
    ptr_d = ptr_q;
    if (res_q.valid) begin
      if (popped[held] || !ready[held]) begin
        res_d = '0;
      end
    end else if (cand != '0) begin
      res_d = '0;
      res_vl_d = '0;
      ptr_d = '0;
      res_d.valid = 1'b1;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        for (int unsigned v = 0; v < NUM_VLS; v++) begin
          if (pick[i*NUM_VLS+v]) begin
            res_d.port |= port_t'(i);
            res_d.vl |= vl_t'(v);
            res_d.mask |= mc_head_i[i][v].mask;
            res_vl_d |= mc_head_i[i][v].outvl;
            ptr_d |= (i * NUM_VLS + v == NUM_MCQ_ALL - 1) ? '0 : slot_t'(i * NUM_VLS + v + 1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      ptr_q <= '0;
      res_q <= '0;
      res_vl_q <= '0;
    end else begin
      wait_q <= wait_d;
      ptr_q <= ptr_d;
      res_q <= res_d;
      res_vl_q <= res_vl_d;
    end
  end

  assign res_o = res_q;
  assign res_vl_o = res_vl_q;

  `GD_ASSERT(a_res_mask_only_when_valid, !res_q.valid |-> (res_q.mask == '0))

  // The holder is a real multicast queue with a mask, taken only when there was none, and kept
  // while its head stays ready and is not dequeued
  slot_t held_slot;
  assign held_slot = slot_t'(32'(res_q.port) * NUM_VLS + 32'(res_q.vl));

  `GD_ASSERT(
      a_holder_in_range,
      res_q.valid |-> (32'(res_q.port) < NUM_PORTS && 32'(res_q.vl) < NUM_VLS && res_q.mask != '0))
  `GD_ASSERT(a_holder_ready_when_taken,
             (!res_q.valid && res_d.valid) |-> cand[slot_t'(32'(res_d.port)*NUM_VLS+32'(res_d.vl))])
  `GD_ASSERT(a_holder_kept,
             (res_q.valid && ready[held_slot] && !popped[held_slot]) |-> (res_d == res_q))
  `GD_ASSERT(a_holder_released,
             (res_q.valid && (!ready[held_slot] || popped[held_slot])) |-> !res_d.valid)
  `GD_ASSERT(a_res_ptr_in_range, 32'(ptr_q) < NUM_MCQ_ALL)

endmodule

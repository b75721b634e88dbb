// Multicast reservation. A multicast head that has been ready on every output of its mask for
// MC_WAIT_CYCLES becomes a candidate, and one candidate in the whole switch, chosen round robin,
// reserves its outputs so that they go idle for it as they free. The holder lets go when it is
// dequeued or the moment it is no longer ready everywhere, because a reservation kept by a gated
// new packet could block the old packet whose departure releases the gate. The wait counters sit
// in each input's request stage, which offers its lowest candidate at or past the pointer, or else
// its lowest one, so the pick here is the same as over every multicast queue. A candidate with an
// output under a credit hold is passed over until that hold ends. The candidates are one cycle
// old. When the round robin reaches one that has since left, lost its readiness or met a new
// unicast hold, we take no holder in that cycle and keep the pointer, and the input offers its
// next queue a cycle later. A candidate that waits only for other inputs' credit holds on channels
// of its set is never reserved. The first such one is recorded instead, with the lowest output
// whose channel a credit hold bars, and its input splits it. The record ends when its copy there
// has the output's claim or leaves, when that copy stops being ready apart from the claim, or
// when the head leaves. No record is made on an output whose claim came from a record.

`include "gd_assert.svh"

module gd_alloc_mcres
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  mc_cand_t [NUM_PORTS-1:0] mc_cand_i,
    input  deq_t     [NUM_PORTS-1:0] deq_i,
    input  pmask_t   [NUM_PORTS-1:0] uc_out_i,
    input  uc_hold_t [NUM_PORTS-1:0] hold_i,
    input  pmask_t                   rec_claim_i,
    output mc_pend_t                 pend_o,
    output mc_res_t                  res_o,
    output vl_t      [NUM_PORTS-1:0] res_vl_o,
    output slot_t                    ptr_o
);

  slot_t                   ptr_q;
  slot_t                   ptr_d;
  mc_res_t                 res_q;
  mc_res_t                 res_d;
  vl_t     [NUM_PORTS-1:0] res_vl_q;
  vl_t     [NUM_PORTS-1:0] res_vl_d;
  logic                    fresh_q;
  logic                    fresh_d;
  pmask_t                  cand;
  pmask_t                  past;
  pmask_t                  late;
  pmask_t                  first;
  pmask_t                  pick;
  slot_t   [NUM_PORTS-1:0] slot;
  logic                    held_left;

  // Outputs under a credit hold
  pmask_t                  credit_held;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      credit_held[o] = hold_i[o].valid && hold_i[o].credit;
    end
  end

  // Lowest input with a candidate at or past the pointer, else the lowest input with one
  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      pmask_t claimed;
      cand[i] = mc_cand_i[i].valid && !mc_cand_i[i].pend && (mc_cand_i[i].mask & credit_held) == '0;
      past[i] = cand[i] && mc_cand_i[i].past;
      slot[i] = slot_t'(i * NUM_VLS) + slot_t'(mc_cand_i[i].vl);
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        claimed[o] = hold_i[o].valid && hold_i[o].port != port_t'(i);
      end
      late[i] = !mc_cand_i[i].ready || ((mc_cand_i[i].mask & claimed) != '0) ||
          (deq_i[i].valid && deq_i[i].q == qidx_t'(MCQ_BASE) + qidx_t'(mc_cand_i[i].vl));
    end
    first = (past != '0) ? (past & (~past + 1'b1)) : (cand & (~cand + 1'b1));
    pick  = ((first & late) != '0) ? '0 : first;
  end

  // Holder. The keep bit of the first cycle was formed before the hold, so only a commit or
  // discard of the held queue ends the hold then.
  assign held_left = deq_i[res_q.port].valid &&
      deq_i[res_q.port].q == qidx_t'(MCQ_BASE) + qidx_t'(res_q.vl);

  always_comb begin
    res_d = res_q;
    res_vl_d = res_vl_q;
    ptr_d = ptr_q;
    fresh_d = 1'b0;
    if (res_q.valid) begin
      if (held_left || (!fresh_q && !mc_cand_i[res_q.port].keep)) begin
        res_d = '0;
      end
    end else if (pick != '0) begin
      fresh_d = 1'b1;
      res_d = '0;
      res_vl_d = '0;
      ptr_d = '0;
      res_d.valid = 1'b1;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if (pick[i]) begin
          res_d.port |= port_t'(i);
          res_d.vl |= mc_cand_i[i].vl;
          res_d.mask |= mc_cand_i[i].mask;
          res_vl_d |= mc_cand_i[i].outvl;
          ptr_d |= (32'(slot[i]) == NUM_MCQ_ALL - 1) ? '0 : slot[i] + slot_t'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
      res_q <= '0;
      res_vl_q <= '0;
      fresh_q <= 1'b0;
    end else begin
      ptr_q <= ptr_d;
      res_q <= res_d;
      res_vl_q <= res_vl_d;
      fresh_q <= fresh_d;
    end
  end

  assign res_o = res_q;
  assign res_vl_o = res_vl_q;
  assign ptr_o = ptr_q;

  // Pending record
  mc_pend_t                 pend_q;
  mc_pend_t                 pend_d;
  logic                     pend_fresh_q;
  pmask_t                   pend_cand;
  pmask_t                   pend_past;
  pmask_t                   pend_first;
  pmask_t   [NUM_PORTS-1:0] barred;
  logic                     pend_ends;

  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        barred[i][o] = mc_cand_i[i].mask[o] && hold_i[o].valid && hold_i[o].credit &&
            hold_i[o].port != port_t'(i) && hold_i[o].vl == mc_cand_i[i].outvl[o] &&
            !rec_claim_i[o];
      end
      pend_cand[i] = mc_cand_i[i].valid && mc_cand_i[i].pend && mc_cand_i[i].ready &&
          barred[i] != '0 &&
          !(deq_i[i].valid && deq_i[i].q == qidx_t'(MCQ_BASE) + qidx_t'(mc_cand_i[i].vl));
      pend_past[i] = pend_cand[i] && mc_cand_i[i].past;
    end
    pend_first = (pend_past != '0) ? (pend_past & (~pend_past + 1'b1)) :
        (pend_cand & (~pend_cand + 1'b1));
  end

  // The keep bit of the first cycle was formed before the record
  always_comb begin
    deq_t   left;
    pmask_t sent;
    left = deq_i[pend_q.port];
    sent = uc_out_i[pend_q.port];
    pend_ends = (hold_i[pend_q.out].valid && hold_i[pend_q.out].port == pend_q.port) ||
        (left.valid && left.q == qidx_t'(MCQ_BASE) + qidx_t'(pend_q.vl) &&
         (left.discard || sent[pend_q.out])) ||
        (!pend_fresh_q && !mc_cand_i[pend_q.port].pend_keep);
  end

  pmask_t lowest_barred;

  always_comb begin
    lowest_barred = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      if (pend_first[i]) begin
        lowest_barred = barred[i] & (~barred[i] + 1'b1);
      end
    end
  end

  always_comb begin
    pend_d = pend_q;
    if (pend_q.valid) begin
      if (pend_ends) begin
        pend_d = '0;
      end
    end else if (pend_first != '0) begin
      pend_d = '0;
      pend_d.valid = 1'b1;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if (pend_first[i]) begin
          pend_d.port |= port_t'(i);
          pend_d.vl |= mc_cand_i[i].vl;
        end
      end
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        pend_d.out |= lowest_barred[o] ? port_t'(o) : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q       <= '0;
      pend_fresh_q <= 1'b0;
    end else begin
      pend_q       <= pend_d;
      pend_fresh_q <= pend_d.valid && !pend_q.valid;
    end
  end

  assign pend_o = pend_q;

  `GD_ASSERT(a_pend_empty_when_off, !pend_q.valid |-> (pend_q == '0))
  `GD_ASSERT(a_pend_in_range,
             pend_q.valid |-> (32'(pend_q.vl) < NUM_VLS && 32'(pend_q.out) < NUM_PORTS))
  `GD_ASSERT(a_pend_barred_when_taken,
             (!pend_q.valid && pend_d.valid) |-> barred[pend_d.port][pend_d.out])
  `GD_ASSERT(a_pend_onehot, $onehot0(pend_first))

  `GD_ASSERT(a_res_mask_only_when_valid, !res_q.valid |-> (res_q.mask == '0))

  // The holder is a real multicast queue with a mask, taken only when there was none, and kept
  // while its head stays ready and is not dequeued
  `GD_ASSERT(
      a_holder_in_range,
      res_q.valid |-> (32'(res_q.port) < NUM_PORTS && 32'(res_q.vl) < NUM_VLS && res_q.mask != '0))
  `GD_ASSERT(a_holder_ready_when_taken,
             (!res_q.valid && res_d.valid) |-> (cand[res_d.port] && !late[res_d.port]))
  `GD_ASSERT(
      a_holder_kept,
      (res_q.valid && !held_left && (fresh_q || mc_cand_i[res_q.port].keep)) |-> (res_d == res_q))
  `GD_ASSERT(
      a_holder_released,
      (res_q.valid && (held_left || (!fresh_q && !mc_cand_i[res_q.port].keep))) |-> !res_d.valid)
  `GD_ASSERT(a_late_pick_waits,
             (!res_q.valid && (first & late) != '0) |-> (ptr_d == ptr_q && !res_d.valid))
  `GD_ASSERT(a_res_ptr_in_range, 32'(ptr_q) < NUM_MCQ_ALL)
  `GD_ASSERT(a_pick_onehot, $onehot0(pick))

endmodule

// Judges every queue head of one input, and the entry behind it, against credit, token gate and
// link state. The queue committed in the cycle before is judged one entry further on, since voq
// pops it only now. Each entry takes its output VL from the SL-to-VL map of the bank it was routed
// with, and a head on the discard queue or marked by drop goes to the discard slot instead.

`include "gd_assert.svh"

module gd_alloc_elig
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
    // Clock and reset serve the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                       clk_i,
    input  logic                       rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       cur_bank_i,
    input  pmask_t                     faulty_i,
    input  sl2vl_t                     sl2vl_i,
    input  sl_open_map_t               sl_open_i,
    input  pmask_t                     out_up_i,
    input  sl_seen_map_t               sl_credit_i,
    input  qhead_t       [  NUM_Q-1:0] head_i,
    // Second and third entries matter for unicast queues only
    /* verilator lint_off UNUSEDSIGNAL */
    input  qhead_t       [  NUM_Q-1:0] next_i,
    input  qhead_t       [  NUM_Q-1:0] third_i,
    input  logic         [  NUM_Q-1:0] hoq_discard_i,
    // A discard pops its queue like any other commit
    input  deq_t                       deq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output uc_eval_t     [NUM_UCQ-1:0] uc_head_o,
    output uc_eval_t     [NUM_UCQ-1:0] uc_next_o,
    output mc_eval_t     [NUM_VLS-1:0] mc_head_o,
    output disc_req_t                  disc_o,
    output logic         [  NUM_Q-1:0] wait_o
);

  typedef vl_t [1:0][NUM_SLS-1:0] map_t;
  typedef logic [NUM_Q-1:0] qmask_t;

  map_t   [NUM_PORTS-1:0] map;
  qmask_t                 popped;

  // SL-to-VL map sliced per output, so that each lookup sees only its own 32 entries
  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      map[o][0] = sl2vl_i[0][o];
      map[o][1] = sl2vl_i[1][o];
    end
  end

  // Queue committed in the cycle before
  always_comb begin
    popped = '0;
    popped[deq_i.q] = deq_i.valid;
  end

  // The credit and gate come already selected by the entry's bank and SL
  function automatic uc_eval_t judge(units_t ahead, len_t length, logic valid, logic open,
                                     vl_t outvl, seen_t credit);
    uc_eval_t result;
    units_t   charge;
    charge = ahead + pkt_units(length);
    result.outvl = outvl;
    result.ready = valid && open;
    result.fit = charge <= units_t'(credit);
    result.fit_after = charge + units_t'(CELL_UNITS) <= units_t'(credit);
    return result;
  endfunction

  // Unicast queues
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_uc_out
    for (genvar v = 0; v < NUM_VLS; v++) begin : g_uc_vl
      localparam int unsigned Q = o * NUM_VLS + v;
      // Cell, input VL and mask follow from the queue itself
      /* verilator lint_off UNUSEDSIGNAL */
      qhead_t head;
      qhead_t next;
      logic   marked;
      /* verilator lint_on UNUSEDSIGNAL */

      // A mark belongs to the live head, which leaves when the queue was committed
      assign head = popped[Q] ? next_i[Q] : head_i[Q];
      assign next = popped[Q] ? third_i[Q] : next_i[Q];
      assign marked = !popped[Q] && hoq_discard_i[Q];

      assign uc_head_o[Q] = judge(
          '0,
          head.desc.length,
          head.valid && !marked && !head.desc.discard,
          sl_open_i[o][head.desc.bank][head.desc.sl],
          map[o][head.desc.bank][head.desc.sl],
          sl_credit_i[o][head.desc.bank][head.desc.sl]
      );
      assign uc_next_o[Q] = judge(
          pkt_units(
              head.desc.length
          ),
          next.desc.length,
          next.valid && !next.desc.discard,
          sl_open_i[o][next.desc.bank][next.desc.sl],
          map[o][next.desc.bank][next.desc.sl],
          sl_credit_i[o][next.desc.bank][next.desc.sl]
      );
      assign wait_o[Q] = uc_head_o[Q].ready;

      `GD_ASSERT(a_ready_head_valid,
                 uc_head_o[Q].ready |-> (head.valid && !marked && !head.desc.discard))
      `GD_ASSERT(a_fit_after_implies_fit, uc_head_o[Q].fit_after |-> uc_head_o[Q].fit)
      `GD_ASSERT(a_third_behind_next, third_i[Q].valid |-> next_i[Q].valid)
    end
  end

  // Multicast queues, judged on every output of the mask, and not in the cycle after a commit
  for (genvar v = 0; v < NUM_VLS; v++) begin : g_mc
    localparam int unsigned Q = MCQ_BASE + v;
    /* verilator lint_off UNUSEDSIGNAL */
    desc_t                    desc;
    /* verilator lint_on UNUSEDSIGNAL */
    uc_eval_t [NUM_PORTS-1:0] per_out;
    pmask_t                   ready_out;
    pmask_t                   fit_out;
    pmask_t                   gated_out;
    pmask_t                   copies;
    logic                     live;

    assign desc   = head_i[Q].desc;
    assign copies = desc.mask & out_up_i & ((desc.bank == cur_bank_i) ? ~faulty_i : '1);
    assign live   = head_i[Q].valid && !hoq_discard_i[Q] && !desc.discard && (copies != '0);

    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
      assign per_out[o] = judge(
          '0,
          desc.length,
          1'b1,
          sl_open_i[o][desc.bank][desc.sl],
          map[o][desc.bank][desc.sl],
          sl_credit_i[o][desc.bank][desc.sl]
      );
      assign ready_out[o] = per_out[o].ready;
      assign fit_out[o] = per_out[o].fit;
      assign gated_out[o] = per_out[o].ready;
      assign mc_head_o[v].outvl[o] = per_out[o].outvl;
    end

    assign mc_head_o[v].mask = copies;
    assign mc_head_o[v].ready = live && !popped[Q] && ((copies & ~(ready_out & fit_out)) == '0);
    assign wait_o[Q] = live && ((copies & ~gated_out) == '0);

    // A ready multicast copies only to live outputs of its own mask
    `GD_ASSERT(a_mc_copies_in_mask,
               mc_head_o[v].ready |-> (mc_head_o[v].mask != '0 &&
                                       (mc_head_o[v].mask & ~(desc.mask & out_up_i)) == '0))
  end

  // Discard slot: the discard queue first, then the lowest marked head, never the queue committed
  // in the cycle before
  assign wait_o[DISCQ] = 1'b0;

  qmask_t flagged;
  qmask_t lowest;

  always_comb begin
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      flagged[q] = head_i[q].valid && hoq_discard_i[q];
    end
    flagged[DISCQ] = head_i[DISCQ].valid;
    flagged = flagged & ~popped;
    lowest = flagged & (~flagged + qmask_t'(1'b1));
    disc_o = '0;
    disc_o.valid = flagged != '0;
    if (flagged[DISCQ]) begin
      disc_o.q = qidx_t'(DISCQ);
    end else begin
      for (int unsigned q = 0; q < NUM_Q; q++) begin
        disc_o.q |= lowest[q] ? qidx_t'(q) : '0;
      end
    end
  end

  `GD_ASSERT(a_discard_pick_valid, disc_o.valid |-> head_i[disc_o.q].valid)
  `GD_ASSERT(a_discard_pick_marked,
             disc_o.valid |-> (disc_o.q == qidx_t'(DISCQ) || hoq_discard_i[disc_o.q]))
  `GD_ASSERT(a_discard_not_popped, disc_o.valid |-> !popped[disc_o.q])

endmodule

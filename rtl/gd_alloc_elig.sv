// Judges every queue head of one input, and the entry behind it, against credit, token gate and
// link state. The queue committed in the cycle before is judged one entry further on, since voq
// pops it only now. A unicast entry carries its output VL in the descriptor, which selects its
// credit and gate. A multicast head comes with the output VL of each copy, which voq read when the
// packet became head, and each copy is judged by the same select. The copies of the input's split
// multicast head are judged apart, from the charge, bank and copy VLs that the request stage keeps
// for it. A head on the discard queue or marked by drop goes to the discard slot instead.

`include "gd_assert.svh"

module gd_alloc_elig
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
    // Clock and reset serve the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   cur_bank_i,
    input  pmask_t                                 faulty_i,
    input  pmask_t                                 out_up_i,
    input  copy_vl_t  [  NUM_VLS-1:0]              copy_vl_i,
    input  seen_map_t                              credit_i,
    input  logic      [NUM_PORTS-1:0][VL_SPAN-1:0] gate_i,
    input  qhead_t    [    NUM_Q-1:0]              head_i,
    // Second and third entries matter for unicast queues only
    /* verilator lint_off UNUSEDSIGNAL */
    input  qhead_t    [    NUM_Q-1:0]              next_i,
    input  qhead_t    [    NUM_Q-1:0]              third_i,
    input  logic      [    NUM_Q-1:0]              hoq_discard_i,
    // A discard pops its queue like any other commit
    input  deq_t                                   deq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  flits_t                                 split_cells_i,
    input  logic                                   split_bank_i,
    input  copy_vl_t                               split_vl_i,
    output uc_eval_t  [NUM_PORTS-1:0]              split_o,
    output uc_eval_t  [  NUM_UCQ-1:0]              uc_head_o,
    output uc_eval_t  [  NUM_UCQ-1:0]              uc_next_o,
    output mc_eval_t  [  NUM_VLS-1:0]              mc_head_o,
    output disc_req_t                              disc_o,
    output logic      [    NUM_Q-1:0]              wait_o
);

  typedef logic [NUM_Q-1:0] qmask_t;

  // A head takes at most 2^FLITS_W - 1 cells and a head with its next entry twice that, so
  // credit past those figures is folded into one flag ahead of the lookups, which keeps them
  // narrow.
  localparam int unsigned CELLS_W = SEEN_W;
  localparam int unsigned PAIR_FLITS_W = FLITS_W + 1;
  localparam int unsigned HEAD_W = (CELLS_W > FLITS_W) ? FLITS_W : CELLS_W;
  localparam int unsigned PAIR_W = (CELLS_W > PAIR_FLITS_W) ? PAIR_FLITS_W : CELLS_W;

  if ((1 << CELL_SHIFT) != CELL_UNITS) begin : g_cell_units
    $error("credit is broadcast in cells, CELL_UNITS must be a power of two");
  end

  typedef logic [CELLS_W-1:0] cells_t;
  typedef logic [PAIR_FLITS_W-1:0] pair_flits_t;

  // What a lookup by output VL returns
  typedef struct packed {
    logic              open;
    logic              big;
    logic [HEAD_W-1:0] cells;
  } head_look_t;

  typedef struct packed {
    logic              open;
    logic              big;
    logic [PAIR_W-1:0] cells;
  } pair_look_t;

  typedef logic [VL_SPAN-1:0] vl_sel_t;

  head_look_t [NUM_PORTS-1:0][VL_SPAN-1:0] head_vl_table;
  pair_look_t [NUM_PORTS-1:0][VL_SPAN-1:0] pair_vl_table;
  qmask_t                                  popped;

  // Tables per output, entry by output VL. open is the gate of a packet on the bank not in force,
  // a packet on the current bank always passes.
  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      for (int unsigned u = 0; u < VL_SPAN; u++) begin
        cells_t cells;
        cells = cells_t'(credit_i[o][u]);
        head_vl_table[o][u].open = gate_i[o][u];
        head_vl_table[o][u].big = (cells >> HEAD_W) != '0;
        head_vl_table[o][u].cells = cells[HEAD_W-1:0];
        pair_vl_table[o][u].open = gate_i[o][u];
        pair_vl_table[o][u].big = (cells >> PAIR_W) != '0;
        pair_vl_table[o][u].cells = cells[PAIR_W-1:0];
      end
    end
  end

  // Queue committed in the cycle before
  always_comb begin
    popped = '0;
    popped[deq_i.q] = deq_i.valid;
  end

  // Lookups are AND-OR over a decoded VL, so that each VL bit drives only the decoder
  function automatic head_look_t head_vl_lookup(head_look_t [VL_SPAN-1:0] table_in, vl_t outvl,
                                                logic current);
    head_look_t result;
    vl_sel_t    select;
    result = '0;
    select = vl_sel_t'(1) << outvl;
    for (int unsigned u = 0; u < VL_SPAN; u++) begin
      if (select[u]) result |= table_in[u];
    end
    result.open |= current;
    return result;
  endfunction

  function automatic pair_look_t pair_vl_lookup(pair_look_t [VL_SPAN-1:0] table_in, vl_t outvl,
                                                logic current);
    pair_look_t result;
    vl_sel_t    select;
    result = '0;
    select = vl_sel_t'(1) << outvl;
    for (int unsigned u = 0; u < VL_SPAN; u++) begin
      if (select[u]) result |= table_in[u];
    end
    result.open |= current;
    return result;
  endfunction

  // Head alone, or the next entry behind the head's charge
  function automatic uc_eval_t judge_head(flits_t flits, logic valid, logic bank, vl_t outvl,
                                          head_look_t look);
    uc_eval_t result;
    result.outvl = outvl;
    result.cells = flits;
    result.bank = bank;
    result.ready = valid && look.open;
    result.fit = look.big || (flits <= flits_t'(look.cells));
    result.fit_after = look.big || (flits < flits_t'(look.cells));
    return result;
  endfunction

  function automatic uc_eval_t judge_pair(pair_flits_t flits, flits_t cells, logic valid,
                                          logic bank, vl_t outvl, pair_look_t look);
    uc_eval_t result;
    result.outvl = outvl;
    result.cells = cells;
    result.bank = bank;
    result.ready = valid && look.open;
    result.fit = look.big || (flits <= pair_flits_t'(look.cells));
    result.fit_after = look.big || (flits < pair_flits_t'(look.cells));
    return result;
  endfunction

  // Unicast queues
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_uc_out
    for (genvar v = 0; v < NUM_VLS; v++) begin : g_uc_vl
      localparam int unsigned Q = o * NUM_VLS + v;
      // Cell, input VL and mask follow from the queue itself
      /* verilator lint_off UNUSEDSIGNAL */
      qhead_t      head;
      qhead_t      next;
      logic        marked;
      /* verilator lint_on UNUSEDSIGNAL */
      flits_t      head_flits;
      flits_t      next_flits;
      pair_flits_t pair_flits;
      flits_t      flits_one;
      flits_t      flits_two;
      flits_t      flits_three;
      logic        head_live;
      logic        next_live;

      // A mark belongs to the live head, which leaves when the queue was committed
      assign head = popped[Q] ? next_i[Q] : head_i[Q];
      assign next = popped[Q] ? third_i[Q] : next_i[Q];
      assign marked = !popped[Q] && hoq_discard_i[Q];

      // Liveness of both candidates is formed ahead of the select as well
      assign head_live = popped[Q] ? (next_i[Q].valid && !next_i[Q].desc.discard) :
          (head_i[Q].valid && !hoq_discard_i[Q] && !head_i[Q].desc.discard);
      assign next_live = popped[Q] ? (third_i[Q].valid && !third_i[Q].desc.discard) :
          (next_i[Q].valid && !next_i[Q].desc.discard);

      // Charges of the three entries and both pairs are formed ahead of the select, which
      // takes deq_i off the rounding and the add.
      assign flits_one = pkt_flits(head_i[Q].desc.length);
      assign flits_two = pkt_flits(next_i[Q].desc.length);
      assign flits_three = pkt_flits(third_i[Q].desc.length);
      assign head_flits = popped[Q] ? flits_two : flits_one;
      assign next_flits = popped[Q] ? flits_three : flits_two;
      assign pair_flits = popped[Q] ? pair_flits_t'(flits_two) + pair_flits_t'(flits_three) :
          pair_flits_t'(flits_one) + pair_flits_t'(flits_two);

      assign uc_head_o[Q] = judge_head(
          head_flits,
          head_live,
          head.desc.bank,
          head.desc.outvl,
          head_vl_lookup(
              head_vl_table[o], head.desc.outvl, head.desc.bank == cur_bank_i)
      );
      assign uc_next_o[Q] = judge_pair(
          pair_flits,
          next_flits,
          next_live,
          next.desc.bank,
          next.desc.outvl,
          pair_vl_lookup(
              pair_vl_table[o], next.desc.outvl, next.desc.bank == cur_bank_i)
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
    flits_t                   flits;

    assign desc   = head_i[Q].desc;
    assign copies = desc.mask & out_up_i & ((desc.bank == cur_bank_i) ? ~faulty_i : '1);
    assign live   = head_i[Q].valid && !hoq_discard_i[Q] && !desc.discard && (copies != '0);

    assign flits  = pkt_flits(desc.length);

    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
      assign per_out[o] = judge_head(
          flits,
          1'b1,
          desc.bank,
          copy_vl_i[v][o],
          head_vl_lookup(
              head_vl_table[o], copy_vl_i[v][o], desc.bank == cur_bank_i)
      );
      assign ready_out[o] = per_out[o].ready;
      assign fit_out[o] = per_out[o].fit;
      assign gated_out[o] = per_out[o].ready;
      assign mc_head_o[v].outvl[o] = per_out[o].outvl;
    end

    assign mc_head_o[v].mask = copies;
    assign mc_head_o[v].cells = flits;
    assign mc_head_o[v].bank = desc.bank;
    assign mc_head_o[v].ready = live && !popped[Q] && ((copies & ~(ready_out & fit_out)) == '0);
    assign wait_o[Q] = live && ((copies & ~gated_out) == '0);

    // A ready multicast copies only to live outputs of its own mask
    `GD_ASSERT(a_mc_copies_in_mask,
               mc_head_o[v].ready |-> (mc_head_o[v].mask != '0 &&
                                       (mc_head_o[v].mask & ~(desc.mask & out_up_i)) == '0))
  end

  // Copies of the split head, ready where their own channel's gate is open. The request stage adds
  // the remaining set, the links and the gates of the other copies.
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_split
    assign split_o[o] = judge_head(
        split_cells_i,
        1'b1,
        split_bank_i,
        split_vl_i[o],
        head_vl_lookup(
            head_vl_table[o], split_vl_i[o], split_bank_i == cur_bank_i)
    );
  end

  // Discard slot: the discard queue first, then the lowest marked head, never the queue committed
  // in the cycle before
  assign wait_o[DISCQ] = 1'b0;

  // The lowest marked queue is found by a tree of pairwise picks (node n over 2n and 2n+1, the
  // queues as leaves) rather than by a carry chain over every queue, because the marks arrive
  // late from drop. A side with no mark never wins, so no mark at all gives queue 0.
  localparam int unsigned SPAN = 1 << Q_W;

  qmask_t              flagged;
  logic   [  SPAN-1:0] leaves;
  logic   [2*SPAN-1:1] found;
  qidx_t  [2*SPAN-1:1] lowest;

  always_comb begin
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      flagged[q] = head_i[q].valid && hoq_discard_i[q];
    end
    flagged[DISCQ] = head_i[DISCQ].valid;
    flagged = flagged & ~popped;
    leaves = SPAN'(flagged);

    for (int unsigned q = 0; q < SPAN; q++) begin
      found[SPAN+q]  = leaves[q];
      lowest[SPAN+q] = qidx_t'(q);
    end
    for (int unsigned n = SPAN - 1; n >= 1; n--) begin
      found[n]  = found[2*n] || found[2*n+1];
      lowest[n] = (found[2*n] || !found[2*n+1]) ? lowest[2*n] : lowest[2*n+1];
    end

    disc_o = '0;
    disc_o.valid = found[1];
    disc_o.q = flagged[DISCQ] ? qidx_t'(DISCQ) : lowest[1];
  end

  `GD_ASSERT(a_discard_pick_valid, disc_o.valid |-> head_i[disc_o.q].valid)
  `GD_ASSERT(a_discard_pick_marked,
             disc_o.valid |-> (disc_o.q == qidx_t'(DISCQ) || hoq_discard_i[disc_o.q]))
  `GD_ASSERT(a_discard_not_popped, disc_o.valid |-> !popped[disc_o.q])

endmodule

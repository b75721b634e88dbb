// Claims of outputs for starving unicast heads. Free outputs and inputs that hold no output are
// matched in one separable round, each output picking round robin among the inputs with a flagged
// ready head for it, as each input's request stage reports per output. The holder lets go when no
// such head is left or after NUM_VLS data commits on the output, and the rounds decide from its
// requests whether it closes. The holder's report turns the claim into a credit hold on the VL of
// its short head, which the request stages bar to every other head. The flags and reports are one
// cycle old, so the commit or discard in deq_i is the one thing they cannot show, and we cover it
// here. The pending record's copy takes the next claim of its output ahead of the round robin.

`include "gd_assert.svh"

module gd_alloc_ucres
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  pmask_t    [NUM_PORTS-1:0] starve_i,
    input  deq_t      [NUM_PORTS-1:0] deq_i,
    input  pmask_t    [NUM_PORTS-1:0] uc_out_i,
    input  uc_short_t [NUM_PORTS-1:0] short_i,
    input  pmask_t                    res_mask_i,
    input  mc_cand_t  [NUM_PORTS-1:0] mc_cand_i,
    // The record's VL is for the request stages
    /* verilator lint_off UNUSEDSIGNAL */
    input  mc_pend_t                  pend_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output uc_hold_t  [NUM_PORTS-1:0] hold_o,
    output pmask_t    [NUM_PORTS-1:0] holder_o,
    output pmask_t                    rec_claim_o,
    output uc_hold_t  [NUM_PORTS-1:0] hold_next_o,
    output pmask_t                    next_credit_o,
    output vl_t       [NUM_PORTS-1:0] next_vl_o,
    output pmask_t                    pass_o
);

  localparam int unsigned COUNT_W = $clog2(NUM_VLS + 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [PORT_W-1:0] ptr_t;

  uc_hold_t [NUM_PORTS-1:0] hold_q;
  uc_hold_t [NUM_PORTS-1:0] hold_d;
  count_t   [NUM_PORTS-1:0] count_q;
  count_t   [NUM_PORTS-1:0] count_d;
  ptr_t     [NUM_PORTS-1:0] ptr_q;
  ptr_t     [NUM_PORTS-1:0] ptr_d;
  ptr_t     [NUM_PORTS-1:0] in_ptr_q;
  ptr_t     [NUM_PORTS-1:0] in_ptr_d;
  pmask_t                   fresh_q;
  pmask_t                   fresh_d;

  // Holder of each claim as a one-hot mask, empty without a claim, so that the holder's flags,
  // commits and report are picked by an AND-OR instead of a decoded index
  pmask_t   [NUM_PORTS-1:0] holder_q;
  pmask_t   [NUM_PORTS-1:0] holder_d;

  // Inputs whose claim is a credit hold, which an output does not wait for, and the outputs that
  // a reservation or a multicast candidate may take, where no credit kind starts
  pmask_t                   credit_busy;
  pmask_t                   blocked;

  always_comb begin
    credit_busy = '0;
    blocked = res_mask_i;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      if (hold_q[o].credit) begin
        credit_busy |= holder_q[o];
      end
    end
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      blocked |= (mc_cand_i[i].valid && !mc_cand_i[i].pend) ? mc_cand_i[i].mask : '0;
    end
  end

  pmask_t                 pass_q;
  pmask_t                 pass_d;
  pmask_t                 skip_q;
  pmask_t                 skip_d;

  // Output of each input's unicast commit or discard in deq_i. A split multicast copy commits as a
  // unicast head, but its queue does not name its output, so data commits come from uc_out_i.
  pmask_t [NUM_PORTS-1:0] left_out;

  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      left_out[i] = '0;
      if (deq_i[i].valid && !deq_i[i].discard) begin
        left_out[i] = uc_out_i[i];
      end else if (deq_i[i].valid && 32'(deq_i[i].q) < NUM_UCQ) begin
        left_out[i][32'(deq_i[i].q)/NUM_VLS] = 1'b1;
      end
    end
  end

  pmask_t [NUM_PORTS-1:0] uc_out_col;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        uc_out_col[o][i] = uc_out_i[i][o];
      end
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_uc_out_check
    `GD_ASSERT(a_uc_out_data_commit, (uc_out_i[i] != '0) |-> (deq_i[i].valid && !deq_i[i].discard))
  end

  // Release, and each free output's round-robin pick among its candidates
  uc_hold_t [NUM_PORTS-1:0] kept;
  pmask_t   [NUM_PORTS-1:0] cand;
  pmask_t   [NUM_PORTS-1:0] stale;
  pmask_t   [NUM_PORTS-1:0] first;
  pmask_t   [NUM_PORTS-1:0] rr_first;
  pmask_t   [NUM_PORTS-1:0] pick;
  pmask_t   [NUM_PORTS-1:0] wait_stale;
  pmask_t                   ahead;
  pmask_t                   ahead_free;

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    pmask_t next_cand;
    logic   counted;
    logic   touched;

    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
      assign cand[o][i]  = starve_i[i][o];
      assign stale[o][i] = left_out[i][o];
    end

    // Data commits of the holder on this output. A unicast commit is the only one that marks an
    // output in uc_out_i, so the dequeue itself need not be read here.
    always_comb begin
      counted = (holder_q[o] & uc_out_col[o]) != '0;
      touched = (holder_q[o] & stale[o]) != '0;
    end

    // The holder's flag for the head in deq_i still shows next cycle, so we shut the output for
    // that cycle when another input waits for it, as at a handover.
    always_comb begin
      pass_d[o] = touched && (cand[o] & ~holder_q[o]) != '0;
    end

    always_comb begin
      kept[o]    = hold_q[o];
      count_d[o] = counted ? count_q[o] + count_t'(1) : count_q[o];
      if (hold_q[o].valid &&
          ((cand[o] & holder_q[o]) == '0 || (counted && 32'(count_q[o]) + 1 >= NUM_VLS))) begin
        kept[o]    = '0;
        count_d[o] = '0;
      end
    end

    // A holder that lets go hands the output straight to the next candidate. A credit hold can
    // last as long as the downstream takes to return a packet's charge, so its input is passed
    // over and keeps its turn for when the pointer comes round. The pick runs whether or not the
    // holder lets go, and the release only masks it at the end, because both wait on the flags.
    assign next_cand = cand[o] & ~credit_busy & ~holder_q[o];

    gd_alloc_rr #(
        .N(NUM_PORTS)
    ) u_rr (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (next_cand),
        .ptr_i (ptr_q[o]),
        .gnt_o (rr_first[o])
    );

    // The recorded input goes first when it flags the output, unless it waits for credit
    // elsewhere
    assign ahead_free[o] = pend_i.valid && pend_i.out == port_t'(o) &&
        next_cand[pend_i.port] && !credit_busy[pend_i.port];
    assign ahead[o] = ahead_free[o] && !kept[o].valid;
    assign first[o] = ahead_free[o] ? (pmask_t'(1) << pend_i.port) : rr_first[o];

    // An input whose flag may belong to the head in deq_i is judged again next cycle. When the
    // round robin reaches it first, the output waits and the pointer stays, so that input keeps
    // its turn. The output waits one cycle at most, because an input that commits on it in every
    // cycle would otherwise keep it without a holder for as long as its stream lasts. The first
    // pick is one-hot, so masking it bit by bit drops it exactly when the output waits.
    assign wait_stale[o] = skip_q[o] ? '0 : stale[o];
    assign skip_d[o] = !kept[o].valid && ((first[o] & wait_stale[o]) != '0);
    assign pick[o] = kept[o].valid ? '0 : (first[o] & ~wait_stale[o]);

    `GD_ASSERT(a_pick_as_skip, pick[o] == ((kept[o].valid || skip_d[o]) ? '0 : first[o]))

    `GD_ASSERT(a_hold_ptr_in_range, 32'(ptr_q[o]) < NUM_PORTS)
    `GD_ASSERT(a_hold_count_bound, 32'(count_q[o]) < NUM_VLS)
    `GD_ASSERT(a_hold_taken_by_candidate,
               (hold_d[o].valid && !(hold_q[o].valid && hold_q[o].port == hold_d[o].port)) |->
               (cand[o][hold_d[o].port] && (!stale[o][hold_d[o].port] || skip_q[o])))
    `GD_ASSERT(a_hold_waits_for_stale, skip_d[o] |-> (ptr_d[o] == ptr_q[o]))
    `GD_ASSERT(a_hold_ends_without_head,
               (hold_q[o].valid && !cand[o][hold_q[o].port]) |->
               (!hold_d[o].valid || hold_d[o].port != hold_q[o].port))
    `GD_ASSERT(a_hold_count_clear, !hold_q[o].valid |-> (count_q[o] == '0))
    `GD_ASSERT(a_no_wait_on_credit, (pick[o] & credit_busy) == '0)
  end

  // An input holds one output at most. An input that still holds one is not taken by another
  // output, and an output that picked it keeps its pointer there and waits without a holder.
  pmask_t                 busy;
  pmask_t [NUM_PORTS-1:0] offer;
  pmask_t [NUM_PORTS-1:0] accept;

  always_comb begin
    busy = '0;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      busy |= kept[o].valid ? holder_q[o] : '0;
    end
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        offer[i][o] = pick[o][i] && !busy[i];
      end
    end
  end

  pmask_t [NUM_PORTS-1:0] picked_by;
  pmask_t [NUM_PORTS-1:0] rr_accept;
  pmask_t                 by_record;

  // An input's own hold only masks its accept at the end, as it waits on the flags too
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in_pick
    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_pick_out
      assign picked_by[i][o] = pick[o][i];
    end

    gd_alloc_rr #(
        .N(NUM_PORTS)
    ) u_rr (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (picked_by[i]),
        .ptr_i (in_ptr_q[i]),
        .gnt_o (rr_accept[i])
    );
  end

  // The recorded input takes the recorded output when that picked it. An output that puts the
  // record ahead picks the recorded input whenever it does not wait, so the override is known
  // from the flags and registers alone, beside the searches.
  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      accept[i] = busy[i] ? '0 : rr_accept[i];
    end
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      by_record[o] = ahead[o] && !wait_stale[o][pend_i.port] && !busy[pend_i.port];
    end
    if (by_record[pend_i.out]) begin
      accept[pend_i.port] = pmask_t'(1) << pend_i.out;
    end
  end

  `GD_ASSERT(
      a_record_as_offer,
      by_record == ((pend_i.valid && ahead[pend_i.out] && offer[pend_i.port][pend_i.out]) ? (pmask_t'(1) << pend_i.out) : '0))

  uc_hold_t [NUM_PORTS-1:0] taken;

  always_comb begin
    taken    = '0;
    ptr_d    = ptr_q;
    in_ptr_d = in_ptr_q;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      holder_d[o] = holder_q[o];
      if (!kept[o].valid) begin
        for (int unsigned i = 0; i < NUM_PORTS; i++) begin
          holder_d[o][i] = accept[i][o];
        end
      end
    end
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        if (accept[i][o]) begin
          taken[o].valid = 1'b1;
          taken[o].port = port_t'(i);
          ptr_d[o] = (i == NUM_PORTS - 1) ? '0 : ptr_t'(i + 1);
          in_ptr_d[i] = (o == NUM_PORTS - 1) ? '0 : ptr_t'(o + 1);
        end
      end
    end
  end

  // Kind of each claim. A kept claim follows its holder's report, except in the cycle after it
  // was taken, when the report still belongs to the input's earlier state. A new holder keeps a
  // credit hold that ends in the same cycle until its own report is read, so the channel stays
  // barred between two credit holds. The credit kind never starts or carries over where a
  // multicast reservation or candidate may take the output, because the bar would keep the copy
  // from ever being ready.
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_kind
    uc_short_t report;

    always_comb begin
      logic [$bits(uc_short_t)-1:0] bits;
      bits = '0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        bits |= holder_q[o][i] ? $bits(uc_short_t)'(short_i[i]) : '0;
      end
      report = uc_short_t'(bits);
    end

    always_comb begin
      hold_d[o]  = '0;
      fresh_d[o] = 1'b0;
      if (kept[o].valid) begin
        hold_d[o] = kept[o];
        if (!fresh_q[o]) begin
          hold_d[o].credit = report.valid && (hold_q[o].credit || !blocked[o]);
          hold_d[o].room = hold_d[o].credit && report.room;
          hold_d[o].vl = hold_d[o].credit ? report.vl : '0;
        end
      end else if (taken[o].valid) begin
        hold_d[o] = taken[o];
        hold_d[o].credit = hold_q[o].valid && hold_q[o].credit && !blocked[o];
        hold_d[o].room = hold_d[o].credit && hold_q[o].room;
        hold_d[o].vl = hold_d[o].credit ? hold_q[o].vl : '0;
        fresh_d[o] = 1'b1;
      end
    end

    // Kind and VL of the claim written now, apart from whether it has a holder. A new holder
    // only carries the old claim's kind over, so neither depends on the rounds that pick it, and
    // the debit marks can compare VLs ahead of the pick.
    always_comb begin
      if (kept[o].valid) begin
        next_credit_o[o] = fresh_q[o] ? hold_q[o].credit :
            report.valid && (hold_q[o].credit || !blocked[o]);
        next_vl_o[o] = fresh_q[o] ? hold_q[o].vl : report.vl;
      end else begin
        next_credit_o[o] = hold_q[o].valid && hold_q[o].credit && !blocked[o];
        next_vl_o[o] = hold_q[o].vl;
      end
    end

    `GD_ASSERT(a_next_credit, hold_d[o].credit == (hold_d[o].valid && next_credit_o[o]))
    `GD_ASSERT(a_next_vl, hold_d[o].credit |-> (hold_d[o].vl == next_vl_o[o]))
    `GD_ASSERT(a_credit_kind_valid,
               (!hold_q[o].credit || hold_q[o].valid) &&
               (!(hold_d[o].credit && !(hold_q[o].credit && hold_q[o].port == hold_d[o].port)) ||
                !blocked[o]))
    `GD_ASSERT(a_credit_from_report,
               (hold_d[o].valid && hold_q[o].valid && hold_d[o].port == hold_q[o].port &&
                {hold_d[o].credit, hold_d[o].room, hold_d[o].vl} !=
                {hold_q[o].credit, hold_q[o].room, hold_q[o].vl}) |->
               (!fresh_q[o] && hold_d[o].credit == report.valid &&
                (!hold_d[o].credit || (hold_d[o].vl == report.vl && hold_d[o].room == report.room))))
    `GD_ASSERT(a_credit_carried_over,
               (hold_d[o].credit && !(hold_q[o].valid && hold_d[o].port == hold_q[o].port)) |->
               (hold_q[o].credit && hold_d[o].vl == hold_q[o].vl && hold_d[o].room == hold_q[o].room))
  end

  // Claims that came from the record, until they end or change holder
  pmask_t rec_claim_q;
  pmask_t rec_claim_d;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      rec_claim_d[o] = kept[o].valid ? rec_claim_q[o] : (taken[o].valid && by_record[o]);
    end
  end

  assign rec_claim_o = rec_claim_q;

  pmask_t hold_valid;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      hold_valid[o] = hold_q[o].valid;
    end
  end

  `GD_ASSERT(a_rec_claim_held, (rec_claim_q & ~hold_valid) == '0)

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_holder_check
    `GD_ASSERT(a_holder_one_hot,
               holder_q[o] == (hold_q[o].valid ? (pmask_t'(1) << hold_q[o].port) : '0))
  end
  `GD_ASSERT(a_record_first, (by_record & ~ahead) == '0)

  // One hold per input
  logic one_per_input;

  always_comb begin
    pmask_t holders;
    holders = '0;
    one_per_input = 1'b1;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      if (hold_q[o].valid) begin
        one_per_input &= !holders[hold_q[o].port];
        holders[hold_q[o].port] = 1'b1;
      end
    end
  end

  `GD_ASSERT(a_one_hold_per_input, one_per_input)

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q   <= '0;
      count_q  <= '0;
      ptr_q    <= '0;
      in_ptr_q <= '0;
      fresh_q  <= '0;
      holder_q <= '0;
      pass_q   <= '0;
      skip_q   <= '0;
      rec_claim_q <= '0;
    end else begin
      hold_q   <= hold_d;
      count_q  <= count_d;
      ptr_q    <= ptr_d;
      in_ptr_q <= in_ptr_d;
      fresh_q  <= fresh_d;
      holder_q <= holder_d;
      pass_q   <= pass_d;
      skip_q   <= skip_d;
      rec_claim_q <= rec_claim_d;
    end
  end

  assign hold_o = hold_q;
  assign holder_o = holder_q;
  assign hold_next_o = hold_d;
  assign pass_o = pass_q;

endmodule

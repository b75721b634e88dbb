// Request stage (E) of one input. For each output we pick one unicast queue whose head is ready,
// fits the credit and maps to the output's registered VL choice, or any ready head when none
// does, and we register the head's and the next entry's state so that the first round can step
// past a commit of the cycle before. A head that the request now in M1 takes, with nothing
// behind it, is passed over while another head is ready. The copy of the input's split multicast
// head takes a ninth place beside the unicast queues of its output. One multicast head and one
// discard are picked alongside, and a waiting discard holds back the rest.

`include "gd_assert.svh"

module gd_alloc_req
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  uc_eval_t  [  NUM_UCQ-1:0] uc_head_i,
    input  uc_eval_t  [  NUM_UCQ-1:0] uc_next_i,
    input  mc_eval_t  [  NUM_VLS-1:0] mc_head_i,
    input  uc_eval_t  [NUM_PORTS-1:0] split_i,
    input  vl_t                       split_vl_i,
    input  disc_req_t                 disc_i,
    input  vl_t       [NUM_PORTS-1:0] chosen_vl_i,
    input  logic      [  NUM_UCQ-1:0] starve_i,
    input  logic      [  NUM_UCQ-1:0] taken_i,
    input  pmask_t                    hold_i,
    input  logic                      holder_i,
    input  vl_t                       holder_vl_i,
    input  deq_t                      deq_i,
    input  pmask_t                    grant_mask_i,
    output uc_req_t   [NUM_PORTS-1:0] uc_req_o,
    output vmask_t    [NUM_PORTS-1:0] uc_pick_o,
    output mc_req_t                   mc_req_o,
    output disc_req_t                 disc_req_o
);

  localparam uc_eval_t NO_EVAL = '0;

  // Places per output: the unicast queues by input VL, then the split copy
  localparam int unsigned PLACES = NUM_VLS + 1;
  localparam int unsigned SPLIT = NUM_VLS;
  localparam int unsigned PLACE_W = $clog2(PLACES);

  typedef logic [PLACES-1:0] place_mask_t;
  typedef logic [PLACE_W-1:0] place_t;

  function automatic place_t next_place(int unsigned place);
    return (place >= PLACES - 1) ? place_t'(0) : place_t'(place + 1);
  endfunction

  uc_req_t   [NUM_PORTS-1:0] uc_req_d;
  uc_req_t   [NUM_PORTS-1:0] uc_req_q;
  mc_req_t                   mc_req_d;
  mc_req_t                   mc_req_q;
  disc_req_t                 disc_req_q;
  place_t    [NUM_PORTS-1:0] uc_ptr_q;
  place_t    [NUM_PORTS-1:0] uc_ptr_d;
  vl_idx_t                   mc_ptr_q;
  vl_idx_t                   mc_ptr_d;

  // Unicast pick per output
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_uc
    uc_eval_t    [PLACES-1:0] heads;
    uc_eval_t    [PLACES-1:0] nexts;
    place_mask_t              flagged;
    place_mask_t              any;
    place_mask_t              chosen;
    place_mask_t              cand;
    place_mask_t              pick;
    place_mask_t              starving;
    place_mask_t              rest;
    place_mask_t              taken;
    place_mask_t              open_any;
    place_mask_t              open_chosen;
    place_mask_t              plain;
    place_t                   in_m1;

    // Place of the request now in M1
    assign in_m1 = uc_req_q[o].mc ? place_t'(SPLIT) : place_t'(uc_req_q[o].vl);

    for (genvar v = 0; v < PLACES; v++) begin : g_cand
      if (v < NUM_VLS) begin : g_queue
        assign heads[v]   = uc_head_i[o*NUM_VLS+v];
        assign nexts[v]   = uc_next_i[o*NUM_VLS+v];
        assign flagged[v] = starve_i[o*NUM_VLS+v];
        assign taken[v]   = taken_i[o*NUM_VLS+v];
      end else begin : g_split
        assign heads[v]   = split_i[o];
        assign nexts[v]   = NO_EVAL;
        assign flagged[v] = 1'b1;
        assign taken[v]   = 1'b0;
      end
      assign any[v] = heads[v].ready && heads[v].fit;
      assign chosen[v] = any[v] && (heads[v].outvl == chosen_vl_i[o]);
      assign starving[v] = any[v] && flagged[v];
      assign rest[v] = starving[v] && !(uc_req_q[o].starving && in_m1 == place_t'(v));
      assign open_any[v] = any[v] && !taken[v];
      assign open_chosen[v] = chosen[v] && !taken[v];
    end

    // A head that M1 takes now leaves an empty queue, and a request for it would be void, so
    // we ask for another ready head first. Only when none is left do we still ask for it, since
    // it commits if M1 passes it by.
    assign plain = (open_chosen != '0) ? open_chosen : (open_any != '0) ? open_any :
        (chosen != '0) ? chosen : any;

    // On a held output only the starving heads are asked for. The queue of the starving request
    // now in M1 is left out while another one waits, because if it commits now its next entry is
    // not flagged and the request formed here would be void. M1 voids a request that passed an
    // uncommitted one, so the commits still follow the pointer.
    assign cand = (hold_i[o] && rest != '0) ? rest :
        (hold_i[o] && starving != '0) ? starving : plain;

    `GD_ASSERT(a_uc_held_asks_starving,
               (hold_i[o] && starving != '0) |-> ((pick & ~starving) == '0))

    gd_alloc_rr #(
        .N(PLACES)
    ) u_rr (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (cand),
        .ptr_i (uc_ptr_q[o]),
        .gnt_o (pick)
    );

    assign uc_pick_o[o] = pick[NUM_VLS-1:0];

    always_comb begin
      uc_eval_t head;
      uc_eval_t next;
      head = '0;
      next = '0;
      uc_req_d[o] = '0;
      for (int unsigned v = 0; v < PLACES; v++) begin
        head |= pick[v] ? heads[v] : NO_EVAL;
        next |= pick[v] ? nexts[v] : NO_EVAL;
      end
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        uc_req_d[o].vl |= pick[v] ? vl_t'(v) : '0;
      end
      uc_req_d[o].mc = pick[SPLIT];
      if (pick[SPLIT]) begin
        uc_req_d[o].vl = split_vl_i;
      end
      uc_req_d[o].head = (cand != '0) && !disc_i.valid;
      uc_req_d[o].starving = uc_req_d[o].head && hold_i[o] && (starving != '0);
      uc_req_d[o].head_chosen = (pick & chosen) != '0;
      uc_req_d[o].head_fit_after = head.fit_after;
      uc_req_d[o].head_outvl = head.outvl;
      uc_req_d[o].next = uc_req_d[o].head && next.ready && next.fit && !hold_i[o];
      uc_req_d[o].next_outvl = next.outvl;
      uc_req_d[o].head_cells = head.cells;
      uc_req_d[o].next_cells = next.cells;
      uc_req_d[o].head_bank = head.bank;
      uc_req_d[o].next_bank = next.bank;
    end
  end

  // Multicast pick, fixed to the reserved queue while this input holds the reservation
  vmask_t mc_cand;
  vmask_t mc_pick;

  always_comb begin
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      mc_cand[v] = mc_head_i[v].ready;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        if (mc_head_i[v].mask[o] && mc_head_i[v].outvl[o] != chosen_vl_i[o]) begin
          mc_cand[v] = 1'b0;
        end
      end
      if (holder_i && holder_vl_i != vl_t'(v)) begin
        mc_cand[v] = 1'b0;
      end
    end
  end

  gd_alloc_rr #(
      .N(NUM_VLS)
  ) u_mc_rr (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (mc_cand),
      .ptr_i (mc_ptr_q),
      .gnt_o (mc_pick)
  );

  always_comb begin
    mc_req_d = '0;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      mc_req_d.vl |= mc_pick[v] ? vl_t'(v) : '0;
      mc_req_d.mask |= mc_pick[v] ? mc_head_i[v].mask : '0;
      mc_req_d.cells |= mc_pick[v] ? mc_head_i[v].cells : '0;
      mc_req_d.bank |= mc_pick[v] && mc_head_i[v].bank;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        mc_req_d.outvl[o] |= mc_pick[v] ? mc_head_i[v].outvl[o] : '0;
      end
    end
    mc_req_d.valid = (mc_cand != '0) && !disc_i.valid;
  end

  // Pointers move past the queue committed in the cycle before. A multicast commit moves the
  // pointers of its outputs past the split copy, and grant_mask_i holds those outputs in the cycle
  // of the dequeue.
  always_comb begin
    uc_ptr_d = uc_ptr_q;
    mc_ptr_d = mc_ptr_q;
    if (deq_i.valid && !deq_i.discard) begin
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        for (int unsigned o = 0; o < NUM_PORTS; o++) begin
          if (deq_i.q == uc_queue(o, vl_t'(v))) begin
            uc_ptr_d[o] = next_place(v);
          end
        end
        if (deq_i.q == qidx_t'(MCQ_BASE + v)) begin
          mc_ptr_d = vl_idx_t'(next_vl(vl_t'(v)));
          for (int unsigned o = 0; o < NUM_PORTS; o++) begin
            if (grant_mask_i[o]) begin
              uc_ptr_d[o] = next_place(SPLIT);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uc_req_q   <= '0;
      mc_req_q   <= '0;
      disc_req_q <= '0;
      uc_ptr_q   <= '0;
      mc_ptr_q   <= '0;
    end else begin
      uc_req_q   <= uc_req_d;
      mc_req_q   <= mc_req_d;
      disc_req_q <= disc_i;
      uc_ptr_q   <= uc_ptr_d;
      mc_ptr_q   <= mc_ptr_d;
    end
  end

  assign uc_req_o   = uc_req_q;
  assign mc_req_o   = mc_req_q;
  assign disc_req_o = disc_req_q;

  // Pointers in range, the holder asks only for its reserved queue, a discard holds back the rest
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_check
    `GD_ASSERT(a_uc_ptr_in_range, 32'(uc_ptr_q[o]) < PLACES)
    logic picked_ready;
    logic picked_fit;
    assign picked_ready = uc_req_d[o].mc ? split_i[o].ready : uc_head_i[uc_queue(
        o, uc_req_d[o].vl
    )].ready;
    assign picked_fit = uc_req_d[o].mc ? split_i[o].fit : uc_head_i[uc_queue(
        o, uc_req_d[o].vl
    )].fit;
    `GD_ASSERT(a_uc_pick_ready, uc_req_d[o].head |-> (picked_ready && picked_fit))
    `GD_ASSERT(a_uc_none_with_discard, disc_i.valid |-> !uc_req_d[o].head)
    `GD_ASSERT(a_split_no_next, uc_req_d[o].mc |-> !uc_req_d[o].next)
  end

  // The split head asks for one copy at a time
  pmask_t split_asks;
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_split_asks
    assign split_asks[o] = uc_req_d[o].head && uc_req_d[o].mc;
  end
  `GD_ASSERT(a_split_one_copy, $onehot0(split_asks))

  `GD_ASSERT(a_mc_ptr_in_range, 32'(mc_ptr_q) < NUM_VLS)
  `GD_ASSERT(a_holder_asks_reserved, (holder_i && mc_req_d.valid) |-> (mc_req_d.vl == holder_vl_i))
  `GD_ASSERT(a_mc_none_with_discard, disc_i.valid |-> !mc_req_d.valid)
  `GD_ASSERT(a_mc_pick_ready, mc_req_d.valid |-> mc_head_i[mc_req_d.vl[VL_IDX_W-1:0]].ready)

endmodule

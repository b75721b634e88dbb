// First and second rounds (M1 and M2) with their late checks and the commit. M1 runs on the newest
// requests and steps past the commit of the cycle before, on the same queue with the next entry
// and on another queue of the same input only behind a one-cell packet. M2 runs on the requests of
// the allocation before, over ports with no commit in the last two cycles, and its accepts commit
// only where M1's accepts and discard slot leave their input and outputs alone.

`include "gd_assert.svh"

module gd_alloc_match
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Newest requests, for M1
    input  uc_req_t   [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_req_i,
    input  mc_req_t   [NUM_PORTS-1:0]                mc_req_i,
    input  disc_req_t [NUM_PORTS-1:0]                disc_req_i,
    // Requests of the allocation before, for M2
    input  uc_req_t   [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_old_i,
    input  mc_req_t   [NUM_PORTS-1:0]                mc_old_i,
    // Commits of the cycle before and of the one before that
    input  deq_t      [NUM_PORTS-1:0]                last_deq_i,
    input  pmask_t    [NUM_PORTS-1:0]                last_out_i,
    input  pmask_t                                   last_mcq_i,
    input  vmask_t    [NUM_PORTS-1:0]                last_vl_i,
    input  pmask_t    [NUM_PORTS-1:0]                last_mask_i,
    input  pmask_t                                   last_one_i,
    input  pmask_t                                   old_in_busy_i,
    input  pmask_t                                   old_out_busy_i,
    input  pmask_t    [NUM_PORTS-1:0]                old_killed_i,
    input  mc_res_t                                  res_i,
    input  uc_hold_t  [NUM_PORTS-1:0]                hold_i,
    input  pmask_t    [NUM_PORTS-1:0]                holder_i,
    input  uc_hold_t  [NUM_PORTS-1:0]                hold_next_i,
    input  pmask_t                                   pass_i,
    // Hold state and live checks
    input  pmask_t                                   in_offer_i,
    input  pmask_t    [NUM_PORTS-1:0]                out_offer_i,
    input  pmask_t    [NUM_PORTS-1:0]                own_i,
    input  pmask_t    [NUM_PORTS-1:0]                kept_out_i,
    input  pmask_t    [NUM_PORTS-1:0]                out_base_i,
    input  vl_t       [NUM_PORTS-1:0]                out_last_vl_i,
    input  pmask_t                                   in_late_i,
    input  pmask_t                                   out_late_i,
    input  pmask_t                                   out_after_one_i,
    input  vl_t       [NUM_PORTS-1:0]                chosen_vl_i,
    input  pmask_t    [NUM_PORTS-1:0]                lead_i,
    input  pmask_t                                   out_open_i,
    input  pmask_t                                   out_up_i,
    input  pmask_t    [NUM_PORTS-1:0]                uc_mark_i,
    input  pmask_t    [NUM_PORTS-1:0]                uc_old_mark_i,
    input  pmask_t                                   mc_mark_i,
    input  pmask_t                                   mc_old_mark_i,
    output pmask_t    [NUM_PORTS-1:0]                want_o,
    output pmask_t    [NUM_PORTS-1:0]                deferred_o,
    output accept_t   [NUM_PORTS-1:0]                commit_o,
    output pmask_t                                   from_old_o,
    output pmask_t    [NUM_PORTS-1:0]                killed_o,
    output vl_t       [NUM_PORTS-1:0]                outvl_o,
    output pmask_t    [NUM_PORTS-1:0]                uc_commit1_o,
    output pmask_t    [NUM_PORTS-1:0]                uc_commit2_o,
    output pmask_t                                   mc_commit1_o,
    output pmask_t                                   mc_commit2_o,
    output pmask_t    [NUM_PORTS-1:0]                repeat_o
);

  typedef logic [PORT_W-1:0] ptr_t;

  // Whether the dequeue of the cycle before took the queue that a request toward output o names,
  // from the dequeue decoded into its output, multicast and VL flags
  function automatic logic took(pmask_t out, logic mcq, vmask_t vls, port_t o, logic mc, vl_t vl);
    return (mc ? mcq : out[o]) && 32'(vl) < NUM_VLS && vls[vl[VL_IDX_W-1:0]];
  endfunction

  // Each output keeps one grant pointer per VL and grants from the one of its chosen VL, so the
  // inputs that stream on one VL take turns however the other VLs moved the output's pointer
  ptr_t   [NUM_PORTS-1:0][  NUM_VLS-1:0] out_ptr_q;
  ptr_t   [NUM_PORTS-1:0][  NUM_VLS-1:0] out_ptr_d;
  ptr_t   [NUM_PORTS-1:0]                out_ptr;
  ptr_t   [NUM_PORTS-1:0]                in_ptr_q;
  ptr_t   [NUM_PORTS-1:0]                in_ptr_d;

  // M1 requests after the bypass
  pmask_t [NUM_PORTS-1:0]                uc_want;
  pmask_t [NUM_PORTS-1:0]                uc_live1;
  pmask_t [NUM_PORTS-1:0]                uc_chosen1;
  pmask_t [NUM_PORTS-1:0]                repeat1;
  pmask_t [NUM_PORTS-1:0]                pass1;
  pmask_t [NUM_PORTS-1:0]                passed_q;
  pmask_t [NUM_PORTS-1:0]                repeated_q;
  vl_t    [NUM_PORTS-1:0][NUM_PORTS-1:0] outvl1;
  pmask_t                                mc_live1;
  pmask_t [NUM_PORTS-1:0]                mc_mask1;
  pmask_t                                disc_live;
  pmask_t                                in_open1;

  // Output holds. A held output is closed in a round only when the round has the holder's
  // request for a starving head on it, so a holder busy with discards or a multicast, or left
  // with ordinary heads, leaves it to the others.
  pmask_t [NUM_PORTS-1:0]                held;
  pmask_t                                closed1;
  pmask_t                                closed2;
  pmask_t                                handover1;
  pmask_t                                handover2;
  pmask_t                                prev_held_q;
  port_t  [NUM_PORTS-1:0]                prev_holder_q;
  pmask_t [NUM_PORTS-1:0]                shut1;
  pmask_t [NUM_PORTS-1:0]                shut2;

  // R has already given the output to a new holder whose requests do not reach this round yet,
  // so the output stays shut to all but the old holder's starving request. M2 runs requests one
  // cycle older than M1's, so it also waits out the cycle after the change of its own hold.
  // pass_i shuts the output for the cycle in which R still keeps a hold on the holder's stale
  // flag.
  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      closed1[o] = 1'b0;
      closed2[o] = 1'b0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        closed1[o] |= holder_i[o][i] && uc_req_i[i][o].starving;
        closed2[o] |= holder_i[o][i] && uc_old_i[i][o].starving;
      end
      handover1[o] = hold_next_i[o].valid &&
          !(hold_i[o].valid && hold_next_i[o].port == hold_i[o].port);
      handover2[o] = handover1[o] ||
          (hold_i[o].valid && !(prev_held_q[o] && prev_holder_q[o] == hold_i[o].port));
    end
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        held[i][o]  = holder_i[o][i];
        shut1[i][o] = (closed1[o] || handover1[o] || pass_i[o]) && !(held[i][o] && closed1[o]);
        shut2[i][o] = (closed2[o] || handover2[o] || pass_i[o]) && !(held[i][o] && closed2[o]);
      end
    end
  end

  // Outputs committed in the cycle before, by any input
  pmask_t old_out_now;

  always_comb begin
    old_out_now = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      old_out_now |= last_mask_i[i];
    end
  end

  // An input with a held output live in the round offers only its held outputs
  pmask_t [NUM_PORTS-1:0] uc_base1;
  pmask_t [NUM_PORTS-1:0] uc_keep1;
  pmask_t [NUM_PORTS-1:0] held_keep1;
  pmask_t [NUM_PORTS-1:0] held_start1;
  pmask_t                 held_live1;

  // An output whose single-flit grant leaves now stays with that grant's input while the input
  // asks for it again on the chosen VL with a packet of more than one cell, which E judged to fit
  // behind its own commit and which any one-cell commit of another input could leave short. The
  // inputs it defers set refused_q, so they are offered in the cycle after. One-cell packets of
  // several inputs take the output in turn, and no input buffer is read in two cycles running.
  pmask_t [NUM_PORTS-1:0] defer1;
  pmask_t                 lead_asks;
  pmask_t [NUM_PORTS-1:0] long1;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      lead_asks[o] = 1'b0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        long1[i][o] = (repeat1[i][o] ? uc_req_i[i][o].next_cells : uc_req_i[i][o].head_cells) >
            flits_t'(1);
        lead_asks[o] |= lead_i[o][i] && uc_base1[i][o] && uc_chosen1[i][o] && long1[i][o];
      end
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        defer1[i][o] = lead_asks[o] && !lead_i[o][i];
      end
    end
  end

  // Turn offer. While the chosen VL differs from the VL of the output's last commit, the holder's
  // unicast request on the chosen VL is offered over the refusal and the record. M2 takes the
  // comparison of its own allocation's cycle, because its requests were judged against that
  // choice. The holder gets no turn offer in M1 where its long request would keep the output
  // behind its own single-flit grant, as the keep would then defer every other input on the VL.
  pmask_t                 off_turn;
  pmask_t                 off_turn_q;
  pmask_t [NUM_PORTS-1:0] turn1;
  pmask_t [NUM_PORTS-1:0] turn2;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      off_turn[o] = chosen_vl_i[o] != out_last_vl_i[o];
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_m1
    assign disc_live[i] = disc_req_i[i].valid && in_offer_i[i] &&
        !(last_deq_i[i].valid && last_deq_i[i].q == disc_req_i[i].q);
    assign in_open1[i] = in_offer_i[i] && !disc_live[i];

    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
      // The starving bit of the request is read by the holds above
      /* verilator lint_off UNUSEDSIGNAL */
      uc_req_t req;
      /* verilator lint_on UNUSEDSIGNAL */
      logic    own_before;
      logic    other_before;
      logic    ask;
      logic    open;
      logic    open_free;
      assign req = uc_req_i[i][o];
      // A split copy has no next entry, so a request whose multicast queue was committed in the
      // cycle before is void, whichever copy that commit took
      assign repeat1[i][o] = took(
          last_out_i[i], last_mcq_i[i], last_vl_i[i], port_t'(o), req.mc, req.vl
      );
      assign own_before = last_mask_i[i][o];
      assign other_before = old_out_now[o] && !own_before;

      // A starving request that left out the queue of the one before it waits while that one
      // is still queued, unless that one was itself void for the same reason or was for a queue
      // committed two cycles before. It still keeps the input's other requests out, or the input
      // could take a long packet elsewhere first.
      assign pass1[i][o] = req.starving && uc_old_i[i][o].starving && req_queue(
          o, uc_old_i[i][o].mc, uc_old_i[i][o].vl
      ) != req_queue(
          o, req.mc, req.vl
      ) && !passed_q[i][o] && !repeated_q[i][o] && !took(
          last_out_i[i],
          last_mcq_i[i],
          last_vl_i[i],
          port_t'(o),
          uc_old_i[i][o].mc,
          uc_old_i[i][o].vl
      );

      // E has not seen the commit of the cycle before on this output. Behind a one-cell packet,
      // of this input or another, the head must fit after one more cell.
      assign ask = repeat1[i][o] ? req.next :
          own_before ? (req.head && last_one_i[i] && req.head_fit_after) :
          other_before ? (req.head && out_after_one_i[o] && req.head_fit_after) : req.head;
      assign turn1[i][o] = own_i[i][o] && off_turn[o] && uc_chosen1[i][o] &&
          !(lead_i[o][i] && long1[i][o]);
      assign open_free = in_open1[i] && out_open_i[o] && !res_i.mask[o] &&
          (out_base_i[i][o] || turn1[i][o]) && !kept_out_i[i][o];
      assign open = open_free && !shut1[i][o];
      assign uc_want[i][o] = ask && !pass1[i][o];
      assign uc_chosen1[i][o] = repeat1[i][o] ? (req.next_outvl == chosen_vl_i[o]) : req.head_chosen;
      assign outvl1[i][o] = repeat1[i][o] ? req.next_outvl : req.head_outvl;
      assign uc_base1[i][o] = uc_want[i][o] && open;
      assign uc_keep1[i][o] = ask && open;

      // The holder's own starving request alone closes its held output, and the output is never
      // shut to it then, so the input's hold is judged from its own request and not from the
      // output's close
      assign held_start1[i][o] = held[i][o] && req.starving;
      assign held_keep1[i][o] = held_start1[i][o] && ask && open_free;
      assign uc_live1[i][o] = uc_base1[i][o] && (!held_live1[i] || held_start1[i][o]) &&
          !defer1[i][o];
      assign deferred_o[i][o] = defer1[i][o] && uc_base1[i][o] && uc_chosen1[i][o] && !shut1[i][o];
    end

    assign held_live1[i] = held_keep1[i] != '0;

    `GD_ASSERT(a_held_live1_direct,
               held_live1[i] == ((uc_keep1[i] & held[i] & closed1) != '0) &&
               (held_start1[i] == (held[i] & closed1)))

    // The VL and outputs of the multicast are read through mc, its output VLs elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    mc_req_t mc;
    /* verilator lint_on UNUSEDSIGNAL */
    logic    mc_allowed;
    logic    mc_holder;
    logic    mc_repeat;
    assign mc = mc_req_i[i];
    assign mc_repeat = took(last_out_i[i], last_mcq_i[i], last_vl_i[i], '0, 1'b1, mc.vl);
    assign mc_holder = res_i.valid && res_i.port == port_t'(i) && res_i.vl == mc.vl;
    assign mc_allowed = ((mc.mask & (res_i.mask | shut1[i])) == '0) || mc_holder;
    assign mc_mask1[i] = mc.mask;
    assign mc_live1[i] = mc.valid && in_open1[i] && mc_allowed && (!held_live1[i] || mc_holder) &&
        !mc_repeat && ((mc.mask & old_out_now) == '0) &&
        ((mc.mask & ~(out_offer_i[i] & out_open_i)) == '0);

    assign want_o[i] = ((uc_want[i] & uc_chosen1[i]) | (mc.valid ? mc.mask : '0)) & ~shut1[i];
  end

  // M2 requests, on ports without a commit in the last two cycles. A request that M1 voided for
  // passing a queued head stays void here.
  pmask_t [NUM_PORTS-1:0] uc_live2;
  pmask_t [NUM_PORTS-1:0] uc_chosen2;
  pmask_t                 mc_live2;
  pmask_t [NUM_PORTS-1:0] mc_mask2;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_m2
    pmask_t open2;
    pmask_t open2_free;
    pmask_t keep2_free;
    pmask_t held_start2;
    pmask_t base2;
    pmask_t keep2;
    logic   held_live2;
    assign turn2[i] = own_i[i] & off_turn_q & uc_chosen2[i];
    assign open2 = open2_free & ~shut2[i];
    assign open2_free = out_open_i & ~old_out_busy_i & ~old_killed_i[i] & ~res_i.mask &
        (out_base_i[i] | turn2[i]) & ~kept_out_i[i];

    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
      assign keep2[o] = uc_old_i[i][o].head && !old_in_busy_i[i] && in_offer_i[i] && open2[o];
      assign keep2_free[o] = uc_old_i[i][o].head && !old_in_busy_i[i] && in_offer_i[i] &&
          open2_free[o];
      assign held_start2[o] = held[i][o] && uc_old_i[i][o].starving;
      assign base2[o] = keep2[o] && !passed_q[i][o];
      assign uc_live2[i][o] = base2[o] && (!held_live2 || held_start2[o]);
      assign uc_chosen2[i][o] = uc_old_i[i][o].head_chosen;
    end

    assign held_live2 = (keep2_free & held_start2) != '0;

    `GD_ASSERT(
        a_held_live2_direct,
        held_live2 == ((keep2 & held[i] & closed2) != '0) && (held_start2 == (held[i] & closed2)))

    // The VL and outputs of the multicast are read through mc, its output VLs elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    mc_req_t mc;
    /* verilator lint_on UNUSEDSIGNAL */
    logic    mc_allowed;
    logic    mc_holder;
    assign mc = mc_old_i[i];
    assign mc_holder = res_i.valid && res_i.port == port_t'(i) && res_i.vl == mc.vl;
    assign mc_allowed = ((mc.mask & (res_i.mask | shut2[i])) == '0) || mc_holder;
    assign mc_mask2[i] = mc.mask;
    assign mc_live2[i] = mc.valid && !old_in_busy_i[i] && in_offer_i[i] && mc_allowed &&
        (!held_live2 || mc_holder) &&
        ((mc.mask & ~(out_offer_i[i] & out_open_i & ~old_out_busy_i & ~old_killed_i[i])) == '0);
  end

  // Rounds
  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      out_ptr[o] = out_ptr_q[o][chosen_vl_i[o][VL_IDX_W-1:0]];
    end
  end

  pmask_t [NUM_PORTS-1:0] uc_take1;
  pmask_t                 mc_take1;
  pmask_t [NUM_PORTS-1:0] uc_take2;
  pmask_t                 mc_take2;

  gd_alloc_round u_round1 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .uc_live_i  (uc_live1),
      .uc_chosen_i(uc_chosen1),
      .mc_live_i  (mc_live1),
      .mc_mask_i  (mc_mask1),
      .out_ptr_i  (out_ptr),
      .in_ptr_i   (in_ptr_q),
      .uc_take_o  (uc_take1),
      .mc_take_o  (mc_take1)
  );

  gd_alloc_round u_round2 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .uc_live_i  (uc_live2),
      .uc_chosen_i(uc_chosen2),
      .mc_live_i  (mc_live2),
      .mc_mask_i  (mc_mask2),
      .out_ptr_i  (out_ptr),
      .in_ptr_i   (in_ptr_q),
      .uc_take_o  (uc_take2),
      .mc_take_o  (mc_take2)
  );

  // Accepts of round 1. An input with a live discard takes part in neither round's takes, so
  // its accept holds no output.
  pmask_t [NUM_PORTS-1:0] acc1_mask;
  pmask_t                 acc1_any;
  pmask_t                 out_used1;
  pmask_t                 from_old;

  always_comb begin
    out_used1 = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      acc1_mask[i] = mc_take1[i] ? mc_req_i[i].mask : uc_take1[i];
      acc1_any[i]  = disc_live[i] || mc_take1[i] || (uc_take1[i] != '0);
      out_used1 |= acc1_mask[i];
    end
  end

  // Late checks, then the commit. The M2 filter uses M1's accepts before their checks.
  //
  // The checks are folded into each output's take ahead of the rounds' results, so that a
  // commit is one AND past the take and the charges, VLs and pointers below select by it
  // directly. A unicast take is one-hot, so its checks are those of its own output.
  pmask_t [NUM_PORTS-1:0] uc_ok1;
  pmask_t [NUM_PORTS-1:0] uc_ok2;
  pmask_t                 mc_ok1;
  pmask_t                 mc_ok2;
  pmask_t [NUM_PORTS-1:0] uc_commit1;
  pmask_t [NUM_PORTS-1:0] uc_commit2;
  pmask_t                 mc_commit1;
  pmask_t                 mc_commit2;
  pmask_t                 disc_commit;
  pmask_t                 m1_any;

  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        uc_ok1[i][o] = !in_late_i[i] && out_up_i[o] && !out_late_i[o] && !uc_mark_i[i][o];
        uc_ok2[i][o] = !in_late_i[i] && out_up_i[o] && !out_late_i[o] && !uc_old_mark_i[i][o];
      end
      mc_ok1[i] = !in_late_i[i] && !mc_mark_i[i] &&
          ((mc_req_i[i].mask & (~out_up_i | out_late_i)) == '0);
      mc_ok2[i] = !in_late_i[i] && !mc_old_mark_i[i] &&
          ((mc_old_i[i].mask & (~out_up_i | out_late_i)) == '0);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      disc_commit[i] = disc_live[i] && !in_late_i[i];
      uc_commit1[i] = uc_take1[i] & uc_ok1[i];
      mc_commit1[i] = mc_take1[i] && mc_ok1[i];
      m1_any[i] = disc_commit[i] || mc_commit1[i] || (uc_commit1[i] != '0);
      uc_commit2[i] = acc1_any[i] ? '0 : (uc_take2[i] & uc_ok2[i] & ~out_used1);
      mc_commit2[i] = mc_take2[i] && mc_ok2[i] && !acc1_any[i] &&
          ((mc_old_i[i].mask & out_used1) == '0);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      commit_o[i] = '0;
      if (disc_commit[i]) begin
        commit_o[i].kind = ACC_DISC;
      end else if (mc_commit1[i] || mc_commit2[i]) begin
        commit_o[i].kind = ACC_MC;
      end else if ((uc_commit1[i] | uc_commit2[i]) != '0) begin
        commit_o[i].kind = ACC_UC;
      end
      commit_o[i].mask = uc_commit1[i] | uc_commit2[i] | (mc_commit1[i] ? mc_req_i[i].mask : '0) |
          (mc_commit2[i] ? mc_old_i[i].mask : '0);
      commit_o[i].q = (disc_commit[i] ? disc_req_i[i].q : '0) |
          (mc_commit1[i] ? qidx_t'(MCQ_BASE) + qidx_t'(mc_req_i[i].vl) : '0) |
          (mc_commit2[i] ? qidx_t'(MCQ_BASE) + qidx_t'(mc_old_i[i].vl) : '0);
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        commit_o[i].q |= uc_commit1[i][o] ? req_queue(o, uc_req_i[i][o].mc, uc_req_i[i][o].vl) : '0;
        commit_o[i].q |= uc_commit2[i][o] ? req_queue(o, uc_old_i[i][o].mc, uc_old_i[i][o].vl) : '0;
      end
      from_old[i] = mc_commit2[i] || (uc_commit2[i] != '0);
      killed_o[i] = m1_any[i] ? '0 : acc1_mask[i];
    end
  end

  assign uc_commit1_o = uc_commit1;
  assign uc_commit2_o = uc_commit2;
  assign mc_commit1_o = mc_commit1;
  assign mc_commit2_o = mc_commit2;
  assign repeat_o     = repeat1;

  // Output VL of each output's commit
  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      outvl_o[o] = '0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        outvl_o[o] |= uc_commit1[i][o] ? outvl1[i][o] : '0;
        outvl_o[o] |= uc_commit2[i][o] ? uc_old_i[i][o].head_outvl : '0;
        outvl_o[o] |= (mc_commit1[i] && mc_req_i[i].mask[o]) ? mc_req_i[i].outvl[o] : '0;
        outvl_o[o] |= (mc_commit2[i] && mc_old_i[i].mask[o]) ? mc_old_i[i].outvl[o] : '0;
      end
    end
  end

  // Pointers move on M1 commits only. Each output and input has one take of round 1 at most, so
  // the next pointer and the VLs that it moves are decoded from the takes, and the late checks
  // only decide whether it loads.
  pmask_t [NUM_PORTS-1:0] taker1;

  always_comb begin
    out_ptr_d = out_ptr_q;
    in_ptr_d  = in_ptr_q;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      logic   landed;
      ptr_t   next_ptr;
      vmask_t moved;
      landed = 1'b0;
      next_ptr = '0;
      moved = '0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        taker1[o][i] = uc_take1[i][o] || (mc_take1[i] && mc_req_i[i].mask[o]);
        landed |= uc_commit1[i][o] || (mc_commit1[i] && mc_req_i[i].mask[o]);
        next_ptr |= taker1[o][i] ? ((i == NUM_PORTS - 1) ? '0 : ptr_t'(i + 1)) : '0;
        for (int unsigned v = 0; v < NUM_VLS; v++) begin
          moved[v] |= uc_take1[i][o] && outvl1[i][o][VL_IDX_W-1:0] == vl_idx_t'(v);
          moved[v] |= mc_take1[i] && mc_req_i[i].mask[o] &&
              mc_req_i[i].outvl[o][VL_IDX_W-1:0] == vl_idx_t'(v);
        end
      end
      // The chosen VL's pointer moves too, where it granted a request of another VL
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        if (landed && (moved[v] || chosen_vl_i[o][VL_IDX_W-1:0] == vl_idx_t'(v))) begin
          out_ptr_d[o][v] = next_ptr;
        end
      end
    end
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      ptr_t next_ptr;
      next_ptr = '0;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        next_ptr |= uc_take1[i][o] ? ((o == NUM_PORTS - 1) ? '0 : ptr_t'(o + 1)) : '0;
      end
      if (uc_commit1[i] != '0) begin
        in_ptr_d[i] = next_ptr;
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_taker_check
    `GD_ASSERT(a_one_taker, $onehot0(taker1[o]))
  end

  assign from_old_o = from_old;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_ptr_q     <= '0;
      in_ptr_q      <= '0;
      prev_held_q   <= '0;
      prev_holder_q <= '0;
      passed_q      <= '0;
      repeated_q    <= '0;
      off_turn_q    <= '0;
    end else begin
      out_ptr_q  <= out_ptr_d;
      in_ptr_q   <= in_ptr_d;
      passed_q   <= pass1;
      repeated_q <= repeat1;
      off_turn_q <= off_turn;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        prev_held_q[o]   <= hold_i[o].valid;
        prev_holder_q[o] <= hold_i[o].port;
      end
    end
  end

  // Commits of one cycle are disjoint in outputs, and each lands on an offered port
  pmask_t out_committed;
  logic   out_overlap;

  always_comb begin
    out_committed = '0;
    out_overlap   = 1'b0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      out_overlap |= (commit_o[i].mask & out_committed) != '0;
      out_committed |= commit_o[i].mask;
    end
  end

  `GD_ASSERT(a_commits_disjoint, !out_overlap)

  // The decoded dequeue names the same queue as the dequeue itself, for requests on a VL that
  // exists, which the request stages only ever form
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_took_check
    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
      `GD_ASSERT(a_req_vl_in_range, 32'(uc_req_i[i][o].vl) < NUM_VLS)
      `GD_ASSERT(a_took_decoded,
                 repeat1[i][o] == (last_deq_i[i].valid && last_deq_i[i].q == req_queue(
                 o, uc_req_i[i][o].mc, uc_req_i[i][o].vl)))
    end
    `GD_ASSERT(a_mc_vl_in_range, 32'(mc_req_i[i].vl) < NUM_VLS)
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_check
    `GD_ASSERT(a_in_ptr_in_range, 32'(in_ptr_q[i]) < NUM_PORTS)
    `GD_ASSERT(a_out_ptr_in_range, 32'(out_ptr[i]) < NUM_PORTS)
    `GD_ASSERT(a_commit_on_offered_input, (commit_o[i].kind != ACC_NONE) |-> in_offer_i[i])
    `GD_ASSERT(a_commit_on_offered_outputs,
               (commit_o[i].mask & ~out_offer_i[i] & ~(from_old[i] ? turn2[i] : turn1[i])) == '0)
    `GD_ASSERT(a_uc_commit_one_output, (commit_o[i].kind == ACC_UC) |-> $onehot(commit_o[i].mask))
    `GD_ASSERT(a_old_commit_on_quiet_input, from_old[i] |-> !old_in_busy_i[i])
    `GD_ASSERT(a_old_commit_on_quiet_outputs,
               from_old[i] |-> ((commit_o[i].mask & old_out_busy_i) == '0))
  end

  // A commit that only the turn offer opened is a unicast on the chosen VL, off the VL of the
  // output's last commit, and never takes the output while the keep defers another input there
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_turn_check
    pmask_t deferred_col;
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
      logic by_turn;
      assign deferred_col[i] = deferred_o[i][o];
      assign by_turn = commit_o[i].mask[o] && !out_offer_i[i][o];
      `GD_ASSERT(a_turn_commit_unicast, by_turn |-> commit_o[i].kind == ACC_UC)
      `GD_ASSERT(a_turn_commit_new_vl, by_turn |-> outvl_o[o] != out_last_vl_i[o])
      `GD_ASSERT(a_turn_commit_chosen_vl,
                 (by_turn && !from_old[i]) |-> outvl_o[o] == chosen_vl_i[o])
      `GD_ASSERT(a_turn_commit_not_kept, by_turn |-> ((deferred_col & ~(pmask_t'(1) << i)) == '0))
    end
  end

  // A held output goes only to its holder, or to the multicast holder's multicast, in a round
  // that has the holder's request for it
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_hold_check
    `GD_ASSERT(a_holder_one_hot,
               holder_i[o] == (hold_i[o].valid ? (pmask_t'(1) << hold_i[o].port) : '0))
    pmask_t taken;
    pmask_t excused;
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
      assign taken[i] = commit_o[i].mask[o] && hold_i[o].valid && hold_i[o].port != port_t'(i) &&
          (from_old[i] ? uc_old_i[hold_i[o].port][o].starving :
           uc_req_i[hold_i[o].port][o].starving);
      assign excused[i] = commit_o[i].kind == ACC_MC && res_i.valid && res_i.port == port_t'(i);
    end
    `GD_ASSERT(a_held_output_to_holder, (taken & ~excused) == '0)
    pmask_t handed;
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_handed
      assign handed[i] = commit_o[i].mask[o] &&
          (pass_i[o] || (from_old[i] ? handover2[o] : handover1[o])) &&
          !(held[i][o] && (from_old[i] ? closed2[o] : closed1[o]));
    end
    `GD_ASSERT(a_no_commit_at_handover, (handed & ~excused) == '0)
  end

`ifndef SYNTHESIS
  // Age of each credit hold as R writes it. The bar reaches the requests of E in the cycle after
  // R writes the hold, and M2 runs them one cycle later still, so from the third cycle on only
  // the holder's starving requests reach the channel.
  typedef logic [1:0] age_t;

  age_t     [NUM_PORTS-1:0] credit_age_q;
  uc_hold_t [NUM_PORTS-1:0] hold_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_age_q <= '0;
      hold_seen_q  <= '0;
    end else begin
      hold_seen_q <= hold_next_i;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        if (!(hold_next_i[o].valid && hold_next_i[o].credit)) begin
          credit_age_q[o] <= '0;
        end else if (hold_next_i[o] != hold_seen_q[o]) begin
          credit_age_q[o] <= age_t'(1);
        end else if (credit_age_q[o] != age_t'(3)) begin
          credit_age_q[o] <= credit_age_q[o] + age_t'(1);
        end
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_credit_check
    logic   steady;
    pmask_t foreign;
    assign steady = credit_age_q[o] >= age_t'(2) && hold_next_i[o] == hold_seen_q[o] &&
        hold_next_i[o].valid && hold_next_i[o].credit;
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
      assign foreign[i] = commit_o[i].mask[o] && outvl_o[o] == hold_next_i[o].vl &&
          !(commit_o[i].kind == ACC_UC && hold_next_i[o].port == port_t'(i) &&
            (from_old[i] ? uc_old_i[i][o].starving : uc_req_i[i][o].starving));
    end
    `GD_ASSERT(a_credit_hold_channel, steady |-> (foreign == '0))
  end
`endif

endmodule

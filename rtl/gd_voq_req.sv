// Request stage (E) of one input, beside its queue heads. We judge every head against the credit
// that alloc broadcasts, less the debit in flight, and register one request per output, the VL
// requests for alloc's VL choice, the starving and load flags and the multicast wait counters
// from which this input offers one reservation candidate. A VL request looks past the entries
// that the requests in flight take where their output is free. Everything that alloc reads comes
// from registers here, but for the discard marks, which follow drop in the cycle of the round.
// The starving flags and the candidate are one cycle old when alloc reads them, and alloc makes
// up for that from its own dequeue register. One multicast head that drop flags is split: we keep
// its remaining set, charge and copy VLs here and offer one copy at a time as a flagged unicast
// head of that copy's output, and a dequeue of it keeps the head while copies remain.

`include "gd_assert.svh"

module gd_voq_req
  import gd_pkg::*;
  import gd_alloc_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   cur_bank_i,
    input  pmask_t                                 faulty_i,
    input  copy_vl_t  [  NUM_VLS-1:0]              copy_vl_i,
    input  chmask_t                                tok_gate_i,
    input  qhead_t    [    NUM_Q-1:0]              head_i,
    // Only the multicast heads' length, bank and mask set up a split
    input  qhead_t    [    NUM_Q-1:0]              next_i,
    input  qhead_t    [    NUM_Q-1:0]              third_i,
    input  logic      [  NUM_UCQ-1:0]              fourth_i,
    input  logic      [    NUM_Q-1:0]              hoq_discard_i,
    // The discard queue is never flagged
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [    NUM_Q-1:0]              starve_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  seen_t     [NUM_PORTS-1:0][NUM_VLS-1:0] credit_i,
    input  debit_t    [NUM_PORTS-1:0]              debit_i,
    input  pmask_t                                 slot_busy_i,
    input  pmask_t                                 debit_free_i,
    input  deq_t                                   deq_i,
    input  pmask_t                                 grant_mask_i,
    input  pmask_t                                 up_i,
    input  vl_t       [NUM_PORTS-1:0]              chosen_vl_i,
    input  uc_hold_t  [NUM_PORTS-1:0]              hold_i,
    input  flits_t    [NUM_PORTS-1:0][NUM_VLS-1:0] reach_i,
    // The reservation's mask is for alloc
    /* verilator lint_off UNUSEDSIGNAL */
    input  mc_res_t                                res_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slot_t                                  res_ptr_i,
    input  mc_pend_t                               pend_i,
    output uc_req_t   [NUM_PORTS-1:0]              uc_req_o,
    output mc_ask_t                                mc_req_o,
    output disc_req_t                              disc_req_o,
    output vmask_t    [NUM_PORTS-1:0]              vl_req_o,
    output pmask_t                                 starve_o,
    output uc_short_t                              short_o,
    output mc_cand_t                               mc_cand_o,
    output pmask_t                                 uc_mark_o,
    output pmask_t                                 uc_old_mark_o,
    output logic                                   mc_mark_o,
    output logic                                   mc_old_mark_o,
    output pmask_t                                 wanted_o,
    output logic      [    NUM_Q-1:0]              hol_wait_o,
    output logic                                   keep_o,
    output vmask_t                                 sent_o
);

  // Credit less the debit leaving now, and the gates, padded to every VL value. A debit that alloc
  // marks free of a credit hold's VL is not taken off that VL.
  seen_map_t                              credit_e;
  logic      [NUM_PORTS-1:0][VL_SPAN-1:0] tok_gate_wide;

  // VL of each claim, decoded once for the credit
  logic      [NUM_PORTS-1:0][VL_SPAN-1:0] hold_vl;

  always_comb begin
    credit_e = '0;
    tok_gate_wide = '0;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      hold_vl[o] = VL_SPAN'(1'b1) << hold_i[o].vl;
      tok_gate_wide[o][NUM_VLS-1:0] = tok_gate_i[o*NUM_VLS+:NUM_VLS];
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        credit_e[o][v] = seen_t'(less_debit(
          avail_t'(credit_i[o][v]),
          debit_i[o].valid && !(debit_free_i[o] && hold_vl[o][v]),
          debit_i[o].num_units
        ));
      end
    end
  end

  // Judgement
  uc_eval_t  [  NUM_UCQ-1:0] uc_head;
  uc_eval_t  [  NUM_UCQ-1:0] uc_next;
  mc_eval_t  [  NUM_VLS-1:0] mc_judged;
  mc_eval_t  [  NUM_VLS-1:0] mc_head;
  disc_req_t                 disc;
  logic      [    NUM_Q-1:0] waiting;
  uc_eval_t  [NUM_PORTS-1:0] split_eval;

  // Split head: its queue, remaining set, charge, bank and copy VLs, and whether a copy has left
  logic                      split_q;
  vl_t                       split_vl_q;
  pmask_t                    split_rem_q;
  flits_t                    split_cells_q;
  logic                      split_bank_q;
  copy_vl_t                  split_outvl_q;
  vmask_t                    sent_q;

  gd_alloc_elig u_elig (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cur_bank_i   (cur_bank_i),
      .faulty_i     (faulty_i),
      .out_up_i     (up_i),
      .copy_vl_i    (copy_vl_i),
      .credit_i     (credit_e),
      .gate_i       (tok_gate_wide),
      .head_i       (head_i),
      .next_i       (next_i),
      .third_i      (third_i),
      .hoq_discard_i(hoq_discard_i),
      .deq_i        (deq_i),
      .uc_head_o    (uc_head),
      .uc_next_o    (uc_next),
      .split_cells_i(split_cells_q),
      .split_bank_i (split_bank_q),
      .split_vl_i   (split_outvl_q),
      .split_o      (split_eval),
      .mc_head_o    (mc_judged),
      .disc_o       (disc),
      .wait_o       (waiting)
  );

  // The split head is served copy by copy, so it is never judged as a whole
  always_comb begin
    mc_head = mc_judged;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      if (split_q && split_vl_q == vl_t'(v)) begin
        mc_head[v].ready = 1'b0;
      end
    end
  end

  // Starving flags. The flag of the queue in deq_i belongs to the head that has just left.
  logic   [NUM_UCQ-1:0] uc_flag;
  pmask_t               hold_mine;
  pmask_t               hold_other;
  pmask_t               held;

  always_comb begin
    for (int unsigned q = 0; q < NUM_UCQ; q++) begin
      uc_flag[q] = starve_i[q] && !(deq_i.valid && 32'(deq_i.q) == q);
    end
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      hold_mine[o]  = hold_i[o].valid && hold_i[o].port == port_t'(PORT_INDEX);
      hold_other[o] = hold_i[o].valid && hold_i[o].port != port_t'(PORT_INDEX);
      held[o]       = hold_i[o].valid && hold_i[o].credit;
    end
  end

  // Split head. A dequeue of its queue keeps it while a copy is left that is live once the committed
  // copy is taken off, and that copy stays to be sent. Otherwise the commit was the last copy, or a
  // discard, and the head leaves. The decision uses the same links and FAULTY as the judgement
  // of this cycle, so a trim in the cycle of a commit is applied after the commit and never leaves
  // an empty set behind a kept head.
  qidx_t  split_queue;
  logic   split_deq;
  logic   keep;
  logic   split_leaves;
  logic   split_live;
  pmask_t split_faulty;
  pmask_t split_rem;
  pmask_t split_set;
  pmask_t split_gated;
  pmask_t copy_ok;
  pmask_t copy_free;
  pmask_t copy_held;
  pmask_t copy_now;
  pmask_t claimed;

  always_comb begin
    split_queue = qidx_t'(MCQ_BASE) + qidx_t'(split_vl_q);
    split_deq = split_q && deq_i.valid && deq_i.q == split_queue;
    split_faulty = (split_bank_q == cur_bank_i) ? faulty_i : '0;
    keep = split_deq && !deq_i.discard &&
        ((split_rem_q & up_i & ~split_faulty & ~grant_mask_i) != '0);
    split_leaves = split_deq && !keep;
    split_rem = keep ? (split_rem_q & ~grant_mask_i) : split_rem_q;
    split_live = split_q && !split_leaves && head_i[split_queue].valid &&
        !hoq_discard_i[split_queue] && !head_i[split_queue].desc.discard;
    split_set = split_rem & up_i & ~split_faulty;

    // A new packet's copy waits until every channel of the remaining set has sent its token
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      split_gated[o] = split_eval[o].ready;
      claimed[o] = hold_other[o] || (res_i.valid && res_i.port != port_t'(PORT_INDEX) && res_i.mask[o]);
    end
    copy_ok   = (split_live && (split_set & ~split_gated) == '0) ? split_set : '0;
    copy_free = copy_ok & ~claimed;
    copy_held = copy_ok & hold_mine;

    // One copy at a time: the one whose output this input holds, else the lowest free one
    copy_now  = (copy_held != '0) ? copy_held : (copy_free & (~copy_free + 1'b1));
  end

  assign keep_o = keep;
  assign sent_o = sent_q;

  // A multicast head is split when drop flags it or the pending record names it, and no other
  // head of the input is split. The record splits the head it names once, ahead of the flags.
  logic   recorded;
  logic   record_used_q;
  vmask_t split_start;
  vmask_t split_pick;
  vmask_t record_hit;
  logic   record_split;

  assign recorded = pend_i.valid && pend_i.port == port_t'(PORT_INDEX);

  always_comb begin
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      logic live;
      live = !split_q && head_i[MCQ_BASE+v].valid && !head_i[MCQ_BASE+v].desc.discard &&
          !hoq_discard_i[MCQ_BASE+v] && !(deq_i.valid && deq_i.q == qidx_t'(MCQ_BASE + v));
      record_hit[v] = live && recorded && !record_used_q && pend_i.vl == vl_t'(v);
      split_start[v] = live && (starve_i[MCQ_BASE+v] || record_hit[v]);
    end
    record_split = record_hit != '0;
    split_pick   = record_split ? record_hit : (split_start & (~split_start + 1'b1));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_used_q <= 1'b0;
    end else begin
      record_used_q <= recorded && (record_used_q || record_split);
    end
  end

  // The recorded copy, ready but for the claim it waits for, flags its output so that it can take
  // the claim when that ends
  pmask_t copy_recorded;
  logic   record_keep;

  always_comb begin
    copy_recorded = '0;
    if (recorded && split_vl_q == pend_i.vl) begin
      copy_recorded = copy_ok & (pmask_t'(1) << pend_i.out);
    end
    record_keep = recorded && (record_split || (copy_recorded != '0));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_q       <= 1'b0;
      split_vl_q    <= '0;
      split_rem_q   <= '0;
      split_cells_q <= '0;
      split_bank_q  <= 1'b0;
      split_outvl_q <= '0;
      sent_q        <= '0;
    end else if (split_q) begin
      if (split_leaves) begin
        split_q <= 1'b0;
        sent_q  <= '0;
      end else if (keep) begin
        split_rem_q <= split_rem;
        sent_q[split_vl_q[VL_IDX_W-1:0]] <= 1'b1;
      end
    end else if (split_start != '0) begin
      split_q <= 1'b1;
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        if (split_pick[v]) begin
          split_vl_q    <= vl_t'(v);
          split_rem_q   <= head_i[MCQ_BASE+v].desc.mask;
          split_cells_q <= pkt_flits(head_i[MCQ_BASE+v].desc.length);
          split_bank_q  <= head_i[MCQ_BASE+v].desc.bank;
          split_outvl_q <= copy_vl_i[v];
        end
      end
    end
  end

  // Requests and VL requests leave out a unicast entry whose output link is down, and an entry
  // on a channel that a credit hold bars: every entry of other inputs there, and the holder's own
  // entries there but its flagged heads. The load flags, the starving flags and the head-of-queue
  // timer still see the head as waiting, so a head behind a dead link ages out as before and a
  // barred flagged head is a candidate for the claim once the credit hold ends.
  uc_eval_t [NUM_UCQ-1:0] uc_head_up;
  uc_eval_t [NUM_UCQ-1:0] uc_next_up;

  always_comb begin
    uc_head_up = uc_head;
    uc_next_up = uc_next;
    for (int unsigned q = 0; q < NUM_UCQ; q++) begin
      int unsigned o;
      logic head_barred;
      logic next_barred;
      o = q / NUM_VLS;
      head_barred = held[o] && uc_head[q].outvl == hold_i[o].vl && !(hold_mine[o] && uc_flag[q]);
      next_barred = held[o] && uc_next[q].outvl == hold_i[o].vl;
      uc_head_up[q].ready = uc_head[q].ready && up_i[o] && !head_barred;
      uc_next_up[q].ready = uc_next[q].ready && up_i[o] && !next_barred;
    end
  end

  // A multicast head with a copy on a barred channel forms no request, but its wait counter runs
  // on its readiness apart from the bar, so that it can take the reservation once the credit hold
  // ends
  mc_eval_t [NUM_VLS-1:0] mc_head_open;

  always_comb begin
    mc_head_open = mc_head;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        if (mc_head[v].mask[o] && held[o] && mc_head[v].outvl[o] == hold_i[o].vl) begin
          mc_head_open[v].ready = 1'b0;
        end
      end
    end
  end

  // Slots in which an output can take a commit of this input: the slot of M1 now, for the request
  // registered in the cycle before, and the next one, for the request formed now. alloc's figure
  // covers the packets committed up to two cycles before, and the commit of the cycle before is
  // on debit_i. A one-cell packet frees its output for its own input at once and for the others
  // a cycle later, and a longer one holds it past both slots.
  logic   [NUM_Q-1:0] popped;
  pmask_t             own_before;
  pmask_t             one_before;
  pmask_t             free_now;
  pmask_t             free_next;

  always_comb begin
    popped = '0;
    popped[deq_i.q] = deq_i.valid;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      own_before[o] = !deq_i.discard && popped[o*NUM_VLS+:NUM_VLS] != '0;
      one_before[o] = debit_i[o].num_units == units_t'(CELL_UNITS);
      free_now[o]   = !slot_busy_i[o] && !(debit_i[o].valid && !(own_before[o] && one_before[o]));
      free_next[o]  = !slot_busy_i[o] && !(debit_i[o].valid && !one_before[o]);
    end
  end

  // Entries that the requests in flight take from each queue, as the first round will read them.
  // The request in M1 now takes the queue's head as we see it, and the request formed now its
  // head or, behind the other, its next entry. A request counts only where its output is free
  // for its slot and it is on the output's chosen VL, because one off that VL commits only when
  // no other input asks on it. A head waiting on a busy output thus keeps its VL counted. A split
  // copy's request names a multicast queue and takes no unicast entry.
  uc_req_t [NUM_PORTS-1:0] uc_req;
  vmask_t  [NUM_PORTS-1:0] uc_pick;
  pmask_t                  ask_now;
  pmask_t                  on_chosen_now;
  pmask_t                  one_now;
  logic    [  NUM_UCQ-1:0] taken_now;
  logic    [  NUM_UCQ-1:0] past_head;
  vl_t     [NUM_PORTS-1:0] chosen_was_q;

  // The choice that the request now in M1 was formed on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_was_q <= '0;
    end else begin
      chosen_was_q <= chosen_vl_i;
    end
  end

  always_comb begin
    taken_now = '0;
    past_head = '0;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      qidx_t q_now;
      q_now = req_queue(o, uc_req[o].mc, uc_req[o].vl);
      ask_now[o] = free_now[o] && (popped[q_now] ? uc_req[o].next : own_before[o] ?
          (uc_req[o].head && one_before[o] && uc_req[o].head_fit_after) : uc_req[o].head);
      on_chosen_now[o] = popped[q_now] ? (uc_req[o].next_outvl == chosen_was_q[o]) :
          uc_req[o].head_chosen;
      one_now[o] = (popped[q_now] ? uc_req[o].next_cells : uc_req[o].head_cells) == flits_t'(1);
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        int unsigned q;
        q = o * NUM_VLS + v;
        taken_now[q] = ask_now[o] && on_chosen_now[o] && q_now == qidx_t'(q);
        past_head[q] = ask_now[o] && q_now == qidx_t'(q) &&
            !(uc_next_up[q].ready && uc_next_up[q].fit && !hold_mine[o]);
      end
    end
  end

  // The request formed now, behind a one-cell commit of another queue, is asked for only when its
  // head fits after one more cell, and behind a longer one it meets a busy output. We find for
  // every queue whether a request for it would count, so that the pick only selects the result.
  logic [NUM_UCQ-1:0] counts_if_picked;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      qidx_t q_now;
      q_now = req_queue(o, uc_req[o].mc, uc_req[o].vl);
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        int unsigned q;
        logic        same;
        q = o * NUM_VLS + v;
        same = ask_now[o] && q_now == qidx_t'(q);
        counts_if_picked[q] = !disc.valid && free_next[o] && (same ?
            (uc_next_up[q].ready && uc_next_up[q].fit && !hold_mine[o] &&
             uc_next_up[q].outvl == chosen_vl_i[o]) :
            (uc_head_up[q].outvl == chosen_vl_i[o] &&
             (!ask_now[o] || (one_now[o] && uc_head_up[q].fit_after))));
      end
    end
  end

  // VL requests of each output for V. A queue with an eligible head counts on the VL of its first
  // entry past those taken: its head, its next entry, or the live third entry behind a ready next
  // entry, which counts on the next entry's VL. The only queue of the input with an eligible head
  // for the output counts on its head, as there is no other head of ours to move the output to,
  // and dropping it would only tell the VL choice that a backlogged VL has gone idle. VLs past
  // NUM_VLS fall off with the upper bits.
  logic   [NUM_PORTS-1:0][VL_SPAN-1:0] vl_req_wide;
  pmask_t                              wanted;

  always_comb begin
    vl_req_wide = '0;
    wanted = '0;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      vmask_t                            head_ok;
      logic   [NUM_VLS-1:0][VL_SPAN-1:0] place_bits;
      logic   [NUM_VLS-1:0][VL_SPAN-1:0] mc_bits;
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        head_ok[v] = uc_head_up[o*NUM_VLS+v].ready && uc_head_up[o*NUM_VLS+v].fit;
      end
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        int unsigned               q;
        logic                      sole;
        logic                      next_ok;
        logic                      third_ok;
        logic        [VL_SPAN-1:0] head_bit;
        logic        [VL_SPAN-1:0] next_bit;
        logic        [VL_SPAN-1:0] one_taken;
        logic        [VL_SPAN-1:0] two_taken;
        logic        [VL_SPAN-1:0] unpicked_bits;
        logic        [VL_SPAN-1:0] picked_bits;
        q = o * NUM_VLS + v;
        sole = (head_ok & ~(vmask_t'(1) << v)) == '0;
        next_ok = uc_next_up[q].ready && uc_next_up[q].fit;
        third_ok = next_ok && (popped[q] ? fourth_i[q] :
                               (third_i[q].valid && !third_i[q].desc.discard));
        head_bit = head_ok[v] ? (VL_SPAN'(1) << uc_head_up[q].outvl) : '0;
        next_bit = (head_ok[v] && next_ok) ? (VL_SPAN'(1) << uc_next_up[q].outvl) : '0;
        one_taken = sole ? head_bit : next_bit;
        two_taken = sole ? head_bit : third_ok ? next_bit : '0;
        // The pick selects last, between results formed beside it
        unpicked_bits = taken_now[q] ? one_taken : head_bit;
        picked_bits = !counts_if_picked[q] ? unpicked_bits : taken_now[q] ? two_taken : one_taken;
        place_bits[v] = uc_pick[o][v] ? picked_bits : unpicked_bits;
        mc_bits[v] = (mc_head_open[v].ready && mc_head[v].mask[o]) ?
            (VL_SPAN'(1) << mc_head[v].outvl[o]) : '0;
        wanted[o] |= uc_head[q].ready;
      end

      // Every source is ORed in as a decoded VL, so that no bit written by index chains the
      // sources one after another
      vl_req_wide[o] = (copy_now[o] && split_eval[o].fit) ? (VL_SPAN'(1) << split_outvl_q[o]) : '0;
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        vl_req_wide[o] |= place_bits[v] | mc_bits[v];
      end
    end
  end

  // Heads that count toward a claim: ready with the link up, and either fitting or short by no
  // more than their channel can ever return (tx's reach figure). A head beyond its reach would
  // keep a credit hold until its lifetime ends, so it counts only while it fits, as an output hold
  // needs.
  logic   [NUM_UCQ-1:0] uc_counts;
  pmask_t               split_counts;

  function automatic logic reaches(flits_t [NUM_VLS-1:0] reach, vl_t vl, flits_t cells);
    return 32'(vl) < NUM_VLS && cells <= reach[vl[VL_IDX_W-1:0]];
  endfunction

  always_comb begin
    for (int unsigned q = 0; q < NUM_UCQ; q++) begin
      int unsigned o;
      o = q / NUM_VLS;
      uc_counts[q] = uc_head[q].ready && up_i[o] &&
          (uc_head[q].fit || reaches(reach_i[o], uc_head[q].outvl, uc_head[q].cells));
    end
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      split_counts[o] = (copy_now[o] || copy_recorded[o]) &&
          (split_eval[o].fit || reaches(reach_i[o], split_outvl_q[o], split_cells_q));
    end
  end

  // Per-output flags for R: a flagged head that counts, short of credit or not. They leave from a
  // register, so R reads them one cycle old.
  logic   [NUM_UCQ-1:0] uc_ready_q;
  pmask_t               split_ready_q;
  pmask_t               starve_d;
  pmask_t               starve_q;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      starve_d[o] = split_ready_q[o] && split_live;
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        starve_d[o] |= uc_flag[o*NUM_VLS+v] && uc_ready_q[o*NUM_VLS+v];
      end
    end
  end

  // Report on the output this input holds. A credit hold stays on its VL while a flagged head
  // there is ready. Once that head has gone, the other VLs' figures are tx's room, not their
  // credit, so the report keeps the bar alone until plain figures reach the judgement, which is
  // HELD_LAG + 2 cycles after the room was last asked for. Then, when no flagged ready head fits
  // and one is short, the report names the lowest output VL among the short ones.
  uc_short_t                 short_d;
  uc_short_t [NUM_PORTS-1:0] report;
  pmask_t                    report_set;
  pmask_t                    report_after;
  uc_short_t                 short_q;
  logic                      asked_q;
  logic                      room_now;
  logic      [ HELD_LAG+1:0] room_seen_q;
  logic                      plain;
  logic                      short_reach;

  always_comb begin
    room_now = 1'b0;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      room_now |= hold_mine[o] && held[o] && hold_i[o].room;
    end
  end

  assign plain = room_seen_q == '0 && !asked_q;

  always_comb begin
    short_d = '0;
    short_reach = 1'b1;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      logic                    stays;
      logic                    left;
      logic                    fits;
      logic                    in_reach;
      logic      [VL_SPAN-1:0] short_vls;
      logic      [VL_SPAN-1:0] lowest_vl;
      logic      [VL_SPAN-1:0] below;
      uc_short_t               lowest;
      stays = 1'b0;
      left = 1'b0;
      fits = 1'b0;
      in_reach = 1'b1;
      short_vls = '0;

      // Output VLs of the short heads, the lowest taken as a one-hot pick
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        int unsigned q;
        logic        ready;
        q = o * NUM_VLS + v;
        ready = uc_flag[q] && uc_counts[q];
        stays |= ready && held[o] && uc_head[q].outvl == hold_i[o].vl;
        left |= ready;
        fits |= ready && uc_head[q].fit;
        if (ready && !uc_head[q].fit) begin
          short_vls |= VL_SPAN'(1'b1) << uc_head[q].outvl;
          in_reach &= reaches(reach_i[o], uc_head[q].outvl, uc_head[q].cells);
        end
      end
      begin
        logic ready;
        ready = split_counts[o];
        stays |= ready && held[o] && split_outvl_q[o] == hold_i[o].vl;
        left |= ready;
        fits |= ready && split_eval[o].fit;
        if (ready && !split_eval[o].fit) begin
          short_vls |= VL_SPAN'(1'b1) << split_outvl_q[o];
          in_reach &= reaches(reach_i[o], split_outvl_q[o], split_cells_q);
        end
      end
      for (int unsigned u = 0; u < VL_SPAN; u++) begin
        below = (VL_SPAN'(1'b1) << u) - VL_SPAN'(1'b1);
        lowest_vl[u] = short_vls[u] && (short_vls & below) == '0;
      end
      lowest = '0;
      lowest.valid = short_vls != '0;
      lowest.room = short_vls != '0;
      for (int unsigned u = 0; u < VL_SPAN; u++) begin
        if (lowest_vl[u]) begin
          lowest.vl |= vl_t'(u);
        end
      end

      report_set[o] = 1'b1;
      if (stays) begin
        report[o] = '{valid: 1'b1, room: 1'b1, vl: hold_i[o].vl};
      end else if (held[o] && left && !(plain && !room_now)) begin
        report[o] = '{valid: 1'b1, room: 1'b0, vl: hold_i[o].vl};
      end else if (plain && !room_now && !fits) begin
        report[o] = lowest;
        short_reach &= !hold_mine[o] || in_reach;
      end else begin
        report[o] = '0;
        report_set[o] = 1'b0;
      end
    end

    // The last held output with a report wins, picked one-hot so that no chain runs across the
    // outputs
    report_set = report_set & hold_mine;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      report_after[o] = (report_set & ~((pmask_t'(2) << o) - pmask_t'(1))) != '0;
    end
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      if (report_set[o] && !report_after[o]) begin
        short_d |= report[o];
      end
    end
  end

  assign short_o  = short_q;
  assign starve_o = starve_q;

  // Requests. The split head asks for its one copy only.
  uc_eval_t [NUM_PORTS-1:0] split_request;

  always_comb begin
    split_request = split_eval;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      split_request[o].ready = copy_now[o];
    end
  end

  // The copy VLs of the multicast request stay here, alloc restores them
  /* verilator lint_off UNUSEDSIGNAL */
  mc_req_t mc_req;
  /* verilator lint_on UNUSEDSIGNAL */

  gd_alloc_req u_req (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .uc_head_i   (uc_head_up),
      .uc_next_i   (uc_next_up),
      .mc_head_i   (mc_head_open),
      .split_i     (split_request),
      .split_vl_i  (split_vl_q),
      .disc_i      (disc),
      .chosen_vl_i (chosen_vl_i),
      .starve_i    (uc_flag),
      .taken_i     (past_head),
      .hold_i      (hold_mine),
      .holder_i    (res_i.valid && res_i.port == port_t'(PORT_INDEX)),
      .holder_vl_i (res_i.vl),
      .deq_i       (deq_i),
      .grant_mask_i(grant_mask_i),
      .uc_req_o    (uc_req),
      .uc_pick_o   (uc_pick),
      .mc_req_o    (mc_req),
      .disc_req_o  (disc_req_o)
  );

  assign uc_req_o       = uc_req;
  assign mc_req_o.valid = mc_req.valid;
  assign mc_req_o.vl    = mc_req.vl;
  assign mc_req_o.mask  = mc_req.mask;
  assign mc_req_o.cells = mc_req.cells;
  assign mc_req_o.bank  = mc_req.bank;

  // Discard marks of the requested queues in the cycle of the round, for the late checks. The
  // second round reads the requests of the cycle before, so we keep their VLs.
  logic   [ (1<<Q_W)-1:0] marks;
  vl_t    [NUM_PORTS-1:0] uc_old_vl_q;
  pmask_t                 uc_old_mc_q;
  vl_t                    mc_old_vl_q;

  always_comb begin
    marks = '0;
    marks[NUM_Q-1:0] = hoq_discard_i;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      uc_mark_o[o] = marks[req_queue(o, uc_req[o].mc, uc_req[o].vl)];
      uc_old_mark_o[o] = marks[req_queue(o, uc_old_mc_q[o], uc_old_vl_q[o])];
    end
    mc_mark_o = marks[qidx_t'(MCQ_BASE)+qidx_t'(mc_req.vl)];
    mc_old_mark_o = marks[qidx_t'(MCQ_BASE)+qidx_t'(mc_old_vl_q)];
  end

  // Multicast wait counters. A head whose copy set has emptied since its readiness was
  // registered is not a candidate, and neither is one whose copy set meets another input's
  // unicast hold, because that claim arose first.
  typedef logic [MC_WAIT_W-1:0] wait_t;

  logic   [NUM_VLS-1:0] mc_ready_q;
  logic   [NUM_VLS-1:0] mc_ready;
  logic   [NUM_VLS-1:0] mc_popped;
  logic   [NUM_VLS-1:0] mc_cand;
  logic   [NUM_VLS-1:0] mc_pendable;
  logic   [NUM_VLS-1:0] mc_past;
  pmask_t               credit_other;
  wait_t  [NUM_VLS-1:0] wait_q;
  wait_t  [NUM_VLS-1:0] wait_d;

  assign credit_other = hold_other & held;

  for (genvar v = 0; v < NUM_VLS; v++) begin : g_wait
    localparam int unsigned SLOT = PORT_INDEX * NUM_VLS + v;
    pmask_t barred;
    assign mc_ready[v] = mc_ready_q[v] && (mc_head[v].mask != '0);
    assign mc_popped[v] = deq_i.valid && (deq_i.q == qidx_t'(MCQ_BASE + v));
    assign wait_d[v] = (mc_popped[v] || !mc_ready[v]) ? '0 :
        (wait_q[v] == wait_t'(MC_WAIT_CYCLES)) ? wait_q[v] : wait_q[v] + wait_t'(1);
    assign mc_cand[v] = mc_ready[v] && !mc_popped[v] && (wait_q[v] == wait_t'(MC_WAIT_CYCLES)) &&
        ((mc_head[v].mask & hold_other) == '0);
    assign mc_past[v] = SLOT >= 32'(res_ptr_i);

    // Ready and fitting everywhere, and waits only because other inputs' credit holds bar
    // channels of its set, while no head of the input is split. It needs no wait threshold,
    // because the record reserves nothing and its copies are judged as flagged unicast heads.
    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_barred
      assign barred[o] = credit_other[o] && mc_head[v].outvl[o] == hold_i[o].vl;
    end
    assign mc_pendable[v] = mc_ready[v] && !mc_popped[v] && !split_q &&
        ((mc_head[v].mask & barred) != '0) &&
        ((mc_head[v].mask & hold_other & ~barred) == '0);
  end

  // Candidate for the switch-wide round robin, which takes the lowest slot at or past its pointer
  // and else the lowest slot. Slots are numbered input by input, so the lowest one of this input
  // in either group is all that alloc needs.
  vmask_t   mc_offer;
  vmask_t   mc_upper;
  vmask_t   mc_pick;
  mc_cand_t mc_cand_d;
  mc_cand_t mc_cand_q;

  always_comb begin
    mc_offer = (mc_cand != '0) ? mc_cand : mc_pendable;
    mc_upper = mc_offer & mc_past;
    mc_pick = (mc_upper != '0) ? (mc_upper & (~mc_upper + 1'b1)) : (mc_offer & (~mc_offer + 1'b1));
    mc_cand_d = '0;
    mc_cand_d.valid = mc_offer != '0;
    mc_cand_d.pend = (mc_cand == '0) && (mc_pendable != '0);
    mc_cand_d.pend_keep = record_keep;
    mc_cand_d.past = mc_upper != '0;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      if (mc_pick[v]) begin
        mc_cand_d.vl |= vl_t'(v);
        mc_cand_d.mask |= mc_head[v].mask;
        mc_cand_d.outvl |= mc_head[v].outvl;
      end
      if (res_i.valid && res_i.port == port_t'(PORT_INDEX) && res_i.vl == vl_t'(v)) begin
        mc_cand_d.keep = mc_ready[v] && !mc_popped[v];
      end
    end
  end

  // The ready bit is read from this cycle's registered readiness, so alloc never takes a holder
  // whose readiness fell after its candidate was registered.
  always_comb begin
    mc_cand_o = mc_cand_q;
    mc_cand_o.ready = mc_cand_q.valid && mc_ready_q[mc_cand_q.vl[VL_IDX_W-1:0]];
  end

  // A multicast head that drop flags while another head of the input is split waits to be split,
  // and its head-of-queue timer pauses meanwhile
  logic [NUM_Q-1:0] waiting_paused;

  always_comb begin
    waiting_paused = waiting;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      if (split_q && split_vl_q != vl_t'(v) && starve_i[MCQ_BASE+v]) begin
        waiting_paused[MCQ_BASE+v] = 1'b0;
      end
    end
  end

  // Registers
  vmask_t [NUM_PORTS-1:0] vl_req_q;
  pmask_t                 wanted_q;
  logic   [    NUM_Q-1:0] hol_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vl_req_q      <= '0;
      uc_ready_q    <= '0;
      short_q       <= '0;
      asked_q       <= 1'b0;
      room_seen_q   <= '0;
      mc_ready_q    <= '0;
      wait_q        <= '0;
      uc_old_vl_q   <= '0;
      uc_old_mc_q   <= '0;
      split_ready_q <= '0;
      mc_old_vl_q   <= '0;
      wanted_q      <= '0;
      hol_wait_q    <= '0;
      starve_q      <= '0;
      mc_cand_q     <= '0;
    end else begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        vl_req_q[o] <= vl_req_wide[o][NUM_VLS-1:0];
        uc_old_vl_q[o] <= uc_req[o].vl;
        uc_old_mc_q[o] <= uc_req[o].mc;
      end
      for (int unsigned q = 0; q < NUM_UCQ; q++) begin
        uc_ready_q[q] <= uc_counts[q];
      end
      split_ready_q <= split_counts;
      short_q       <= short_d;
      asked_q       <= short_q.valid && short_q.room;
      room_seen_q   <= {room_seen_q[HELD_LAG:0], room_now};
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        mc_ready_q[v] <= mc_head[v].ready;
      end
      wait_q      <= wait_d;
      mc_old_vl_q <= mc_req.vl;
      wanted_q    <= wanted;
      hol_wait_q  <= waiting_paused;
      starve_q    <= starve_d;
      mc_cand_q   <= mc_cand_d;
    end
  end

  assign vl_req_o   = vl_req_q;
  assign wanted_o   = wanted_q;
  assign hol_wait_o = hol_wait_q;

  // A discard commit takes a head of the discard queue or one marked when it was committed, and a
  // data commit never takes a marked head. The head of the dequeued queue is the committed one.
  `GD_ASSERT(a_committed_entry_valid, deq_i.valid |-> head_i[deq_i.q].valid)
  for (genvar q = 0; q < NUM_Q; q++) begin : g_check_deq
    `GD_ASSERT(a_discard_from_slot,
               (popped[q] && deq_i.discard) |-> (head_i[q].desc.discard || $past(hoq_discard_i[q])))
    `GD_ASSERT(a_data_not_marked, (popped[q] && !deq_i.discard) |-> !$past(hoq_discard_i[q]))
  end

  // A report that asks for a new credit hold comes from short heads that are all within reach
  `GD_ASSERT(a_short_has_reach, short_reach)

  // The split head's remaining set only shrinks, matches its head's mask, and a kept dequeue takes
  // copies of it only
  logic   split_was_q;
  pmask_t split_rem_was_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_was_q     <= 1'b0;
      split_rem_was_q <= '0;
    end else begin
      split_was_q     <= split_q && !split_leaves;
      split_rem_was_q <= split_rem_q;
    end
  end

  `GD_ASSERT(a_split_rem_shrinks,
             (split_q && split_was_q) |-> ((split_rem_q & ~split_rem_was_q) == '0))
  `GD_ASSERT(
      a_split_is_head,
      split_q |-> (head_i[split_queue].valid && head_i[split_queue].desc.mc && head_i[split_queue].desc.mask == split_rem_q))
  `GD_ASSERT(a_keep_within_rem, keep |-> ((grant_mask_i & ~split_rem_q) == '0))
  `GD_ASSERT(a_keep_leaves_copies, keep |-> (split_rem != '0))
  `GD_ASSERT(a_one_copy, $onehot0(copy_now))
  `GD_ASSERT(a_sent_only_split, (sent_q & ~(vmask_t'(split_q) << split_vl_q)) == '0)

  `GD_ASSERT(a_mc_pick_onehot, $onehot0(mc_pick))
  `GD_ASSERT(a_mc_cand_waited, mc_cand_d.valid |-> (mc_pick & (mc_cand | mc_pendable)) != '0)
  `GD_ASSERT(a_pend_unsplit, mc_cand_d.pend |-> !split_q)
  `GD_ASSERT(a_mc_keep_only_holder,
             mc_cand_d.keep |-> (res_i.valid && res_i.port == port_t'(PORT_INDEX)))

endmodule

// Virtual output queues of one input. Every packet is put on one queue (unicast by output and
// input VL, multicast by input VL, or the discard queue) as a linked list threaded through two
// arrays indexed by the packet's head cell, while the first three entries of every queue sit in
// flops. The allocator's request stage for this input runs beside those flops, and the granted
// descriptor goes from them to the read engine. A dequeue of a split multicast head that leaves
// copies to send takes the copy off the head's mask and keeps the head. The input also keeps, per
// input channel, the count of packets still in the switch for each table bank and the token state
// from which reconf learns that the channel is processed.

`include "gd_assert.svh"

module gd_voq
  import gd_pkg::*;
  import gd_alloc_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Broadcast structs, of which only the VL count and current bank are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                   cfg_i,
    input  rc_state_t                              rc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   swap_i,
    input  rt_t                                    rt_i,
    input  hcell_t                                 hcell_i,
    input  deq_t                                   deq_i,
    input  depart_t                                depart_i,
    output deq_t                                   pop_o,
    output qhead_t    [    NUM_Q-1:0]              head_o,
    output qhead_t    [    NUM_Q-1:0]              next_o,
    output vmask_t                                 processed_o,
    output vmask_t                                 tok_ret_o,
    // Request stage
    input  sl2vl_t                                 sl2vl_i,
    input  chmask_t                                tok_gate_i,
    input  logic      [    NUM_Q-1:0]              hoq_discard_i,
    input  logic      [    NUM_Q-1:0]              starve_i,
    input  seen_t     [NUM_PORTS-1:0][NUM_VLS-1:0] credit_i,
    input  debit_t    [NUM_PORTS-1:0]              debit_i,
    input  pmask_t                                 debit_free_i,
    input  pmask_t                                 slot_busy_i,
    input  pmask_t                                 up_i,
    input  vl_t       [NUM_PORTS-1:0]              chosen_vl_i,
    input  uc_hold_t  [NUM_PORTS-1:0]              hold_i,
    input  flits_t    [NUM_PORTS-1:0][NUM_VLS-1:0] reach_i,
    input  mc_res_t                                res_i,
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
    output desc_t                                  grant_desc_o,
    output logic                                   grant_keep_o,
    input  pmask_t                                 grant_mask_i,
    output vmask_t                                 sent_o,
    input  vmask_t                                 trim_i,
    output pmask_t                                 dead_o,
    output logic                                   empty_o
);

  localparam int unsigned RT_DEPTH = 8;
  localparam int unsigned HC_DEPTH = 8;
  localparam int unsigned DEP_DEPTH = 4;
  localparam int unsigned RT_PTR_W = $clog2(RT_DEPTH);
  localparam int unsigned HC_PTR_W = $clog2(HC_DEPTH);
  localparam int unsigned DEP_PTR_W = $clog2(DEP_DEPTH);
  localparam int unsigned DESC_W = $bits(desc_t);
  localparam int unsigned BODY_W = DESC_W - CELL_W;
  localparam int unsigned CNT_W = CELL_W + 1;

  typedef logic [CNT_W-1:0] count_t;

  // Pairing of route results with head cells

  // Route results and head cells arrive on their own schedules, so each side waits in a small
  // FIFO. Markers travel in the route FIFO and take effect only when they reach its head, after
  // every earlier packet of the port has been counted. A packet shows on head_o in the cycle
  // after both of its halves are in, so a late head cell is the one case where it lags rt_i.
  rt_t                  rt_mem_q      [RT_DEPTH];
  logic  [RT_PTR_W-1:0] rt_rd_q;
  logic  [RT_PTR_W-1:0] rt_wr_q;
  logic  [  RT_PTR_W:0] rt_cnt_q;
  cell_t                hc_mem_q      [HC_DEPTH];
  logic  [HC_PTR_W-1:0] hc_rd_q;
  logic  [HC_PTR_W-1:0] hc_wr_q;
  logic  [  HC_PTR_W:0] hc_cnt_q;

  logic                 hc_head_valid;
  cell_t                hc_head;
  logic                 take;
  logic                 take_cell;
  logic                 rt_push;
  logic                 rt_pop;
  logic                 hc_push;
  logic                 hc_pop;

  // The hit and epoch fields were used upstream
  /* verilator lint_off UNUSEDSIGNAL */
  rt_t                  rt_head;
  /* verilator lint_on UNUSEDSIGNAL */

  // Heads fall through from the inputs when the FIFOs are empty
  always_comb begin
    rt_head       = (rt_cnt_q != '0) ? rt_mem_q[rt_rd_q] : rt_i;
    hc_head_valid = (hc_cnt_q != '0) || hcell_i.valid;
    hc_head       = (hc_cnt_q != '0) ? hc_mem_q[hc_rd_q] : hcell_i.idx;

    take          = rt_head.valid && ((rt_head.what != HP_PKT) || hc_head_valid);
    take_cell     = take && (rt_head.what == HP_PKT);

    rt_pop        = take && (rt_cnt_q != '0);
    rt_push       = rt_i.valid && !(take && (rt_cnt_q == '0));
    hc_pop        = take_cell && (hc_cnt_q != '0);
    hc_push       = hcell_i.valid && !(take_cell && (hc_cnt_q == '0));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rt_rd_q  <= '0;
      rt_wr_q  <= '0;
      rt_cnt_q <= '0;
      hc_rd_q  <= '0;
      hc_wr_q  <= '0;
      hc_cnt_q <= '0;
    end else begin
      if (rt_push) begin
        rt_wr_q <= rt_wr_q + 1'b1;
      end
      if (rt_pop) begin
        rt_rd_q <= rt_rd_q + 1'b1;
      end
      rt_cnt_q <= rt_cnt_q + (RT_PTR_W + 1)'(rt_push) - (RT_PTR_W + 1)'(rt_pop);

      if (hc_push) begin
        hc_wr_q <= hc_wr_q + 1'b1;
      end
      if (hc_pop) begin
        hc_rd_q <= hc_rd_q + 1'b1;
      end
      hc_cnt_q <= hc_cnt_q + (HC_PTR_W + 1)'(hc_push) - (HC_PTR_W + 1)'(hc_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rt_push) begin
      rt_mem_q[rt_wr_q] <= rt_i;
    end
    if (hc_push) begin
      hc_mem_q[hc_wr_q] <= hcell_i.idx;
    end
  end

  // Enqueue

  logic               enq_valid;
  qidx_t              enq_q;
  desc_t              enq_desc;
  logic  [BODY_W-1:0] enq_body;
  port_t              enq_port;

  always_comb begin
    enq_port = '0;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      if (rt_head.mask[o]) begin
        enq_port = enq_port | port_t'(o);
      end
    end

    enq_valid        = take_cell;
    enq_desc.hcell   = hc_head;
    enq_desc.length  = rt_head.length;
    enq_desc.vl      = rt_head.vl;
    enq_desc.sl      = rt_head.sl;
    enq_desc.bank    = rt_head.bank;
    enq_desc.mc      = rt_head.mc;
    enq_desc.discard = rt_head.discard;
    enq_desc.mask    = rt_head.mask;
    enq_desc.outvl   = rt_head.outvl;
    enq_body         = enq_desc[BODY_W-1:0];

    if (rt_head.discard) begin
      enq_q = qidx_t'(DISCQ);
    end else if (rt_head.mc) begin
      enq_q = qidx_t'(MCQ_BASE) + qidx_t'(rt_head.vl);
    end else begin
      enq_q = qidx_t'(enq_port) * qidx_t'(NUM_VLS) + qidx_t'(rt_head.vl);
    end
  end

  // Queue state

  // Per queue: first three descriptors, the head cell of the fourth entry and the tail cell. The
  // arrays hold every descriptor by head cell and, for every entry with a successor, the
  // successor's head cell.
  qhead_t [ NUM_Q-1:0] head_q;
  qhead_t [ NUM_Q-1:0] head_d;
  qhead_t [ NUM_Q-1:0] next_q;
  qhead_t [ NUM_Q-1:0] next_d;
  qhead_t [ NUM_Q-1:0] third_q;
  qhead_t [ NUM_Q-1:0] third_d;
  logic   [ NUM_Q-1:0] fourth_valid_q;
  logic   [ NUM_Q-1:0] fourth_valid_d;
  cell_t  [ NUM_Q-1:0] fourth_q;
  cell_t  [ NUM_Q-1:0] fourth_d;
  cell_t  [ NUM_Q-1:0] tail_q;
  cell_t  [ NUM_Q-1:0] tail_d;

  // Refill of the queue popped in the previous cycle. The arrays were read at its fourth entry,
  // so this cycle the read data are its third descriptor and, when a fifth entry existed, the
  // head cell of its new fourth entry. The valid bits in the flops are already right. Note that
  // head_o and the second entries always come from flops and never lag a pop, while the third entry
  // of that one queue comes from the descriptor array's read port for the cycle after the pop.
  logic                refill_valid_q;
  qidx_t               refill_q_q;
  logic   [ NUM_Q-1:0] refill_at_q;
  cell_t               refill_cell_q;
  logic                refill_link_q;

  logic   [BODY_W-1:0] ram_body;
  cell_t               ram_link;
  desc_t               refill_desc;

  assign refill_desc = desc_t'({refill_cell_q, ram_body});

  // Effective third and fourth entries. A queue has a fifth entry exactly when its fourth entry
  // is not its tail, which we compare per queue so that deq_i only selects the result.
  qhead_t [NUM_Q-1:0] third_eff;
  cell_t  [NUM_Q-1:0] fourth_eff;
  logic   [NUM_Q-1:0] more;
  logic   [NUM_Q-1:0] sel;
  logic   [NUM_Q-1:0] push;

  // The pops are kept as nets of their own, and so is the request stage's keep, so that the
  // dequeue decode drives one gate per queue. Synthesis otherwise finds a pop equal to the
  // request stage's decode of deq_i, as only a multicast head is kept, and loads that decode with
  // every mux of the queue's entries.
  (* keep = "true" *)
  logic   [NUM_Q-1:0] pop;
  (* keep = "true" *)
  logic               keep;

  always_comb begin
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      third_eff[q]  = third_q[q];
      fourth_eff[q] = fourth_q[q];
      if (refill_at_q[q]) begin
        third_eff[q].desc = refill_desc;
        if (refill_link_q) begin
          fourth_eff[q] = ram_link;
        end
      end
      more[q] = fourth_eff[q] != tail_q[q];
      sel[q]  = deq_i.valid && (deq_i.q == qidx_t'(q));
      pop[q]  = sel[q] && !keep;
      push[q] = enq_valid && (enq_q == qidx_t'(q));
    end
  end

  // The read address follows deq_i in its own cycle, and for a queue popped twice in a row it is
  // the link read data of the previous cycle. This is the path that lets one queue pop every
  // cycle, so it is kept to a one-hot select of flops with the array data added last.
  logic  pop_refill_hit;
  cell_t pop_fourth_flop;
  cell_t pop_fourth;
  logic  pop_more;
  logic  refill;

  always_comb begin
    pop_fourth_flop = '0;
    pop_more        = 1'b0;
    refill          = 1'b0;
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      if (pop[q]) begin
        pop_fourth_flop = pop_fourth_flop | fourth_q[q];
        pop_more        = pop_more | more[q];
        refill          = refill | fourth_valid_q[q];
      end
    end
    pop_refill_hit = refill_valid_q && refill_link_q && (refill_q_q == deq_i.q) && !keep;
    pop_fourth     = pop_refill_hit ? ram_link : pop_fourth_flop;
  end

  // The refilled queue is also kept one-hot, so that each queue's third entry selects the read
  // data on a flop of its own rather than on a decode of refill_q_q driving every queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_valid_q <= 1'b0;
      refill_q_q     <= '0;
      refill_at_q    <= '0;
      refill_cell_q  <= '0;
      refill_link_q  <= 1'b0;
    end else begin
      refill_valid_q <= refill;
      refill_at_q    <= pop & fourth_valid_q;
      if (refill) begin
        refill_q_q    <= deq_i.q;
        refill_cell_q <= pop_fourth;
        refill_link_q <= pop_more;
      end
    end
  end

  // Pop, then push. After a pop with a fourth entry the new third entry comes from the arrays in
  // the next cycle, so the flop values written here for it are placeholders.
  always_comb begin
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      tail_d[q] = tail_q[q];
      if (pop[q]) begin
        head_d[q]         = next_q[q];
        next_d[q]         = third_eff[q];
        third_d[q]        = third_eff[q];
        third_d[q].valid  = fourth_valid_q[q];
        fourth_valid_d[q] = fourth_valid_q[q] && more[q];
        fourth_d[q]       = fourth_eff[q];
      end else begin
        head_d[q]         = head_q[q];
        next_d[q]         = next_q[q];
        third_d[q]        = third_eff[q];
        fourth_valid_d[q] = fourth_valid_q[q];
        fourth_d[q]       = fourth_eff[q];
        // A dequeue keeps only a split multicast head, so only those queues take the mask
        if (q >= MCQ_BASE && q < DISCQ && sel[q]) begin
          head_d[q].desc.mask = head_q[q].desc.mask & ~grant_mask_i;
        end
      end

      if (push[q]) begin
        tail_d[q] = enq_desc.hcell;
        if (!head_d[q].valid) begin
          head_d[q].valid = 1'b1;
          head_d[q].desc  = enq_desc;
        end else if (!next_d[q].valid) begin
          next_d[q].valid = 1'b1;
          next_d[q].desc  = enq_desc;
        end else if (!third_d[q].valid) begin
          third_d[q].valid = 1'b1;
          third_d[q].desc  = enq_desc;
        end else if (!fourth_valid_d[q]) begin
          fourth_valid_d[q] = 1'b1;
          fourth_d[q]       = enq_desc.hcell;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q         <= '0;
      next_q         <= '0;
      third_q        <= '0;
      fourth_valid_q <= '0;
    end else begin
      head_q         <= head_d;
      next_q         <= next_d;
      third_q        <= third_d;
      fourth_valid_q <= fourth_valid_d;
    end
  end

  // Cell pointers are used only while the matching valid bit is set
  always_ff @(posedge clk_i) begin
    fourth_q <= fourth_d;
    tail_q   <= tail_d;
  end

  assign head_o = head_q;
  assign next_o = next_q;

  // Copy VLs of the multicast heads

  // A multicast packet reads the output VL of its copies once, as it becomes head. The new head
  // is the popped queue's second entry or the packet being enqueued, so two lookups serve every
  // queue. The pop side selects its entry by deq_i from flops and ends at the load mux.
  copy_vl_t [NUM_VLS-1:0] copy_vl_q;
  copy_vl_t               enq_copy_vl;
  copy_vl_t               pop_copy_vl;
  logic                   pop_bank;
  sl_t                    pop_sl;
  logic     [NUM_VLS-1:0] copy_load;
  logic     [NUM_VLS-1:0] copy_from_enq;

  function automatic copy_vl_t copy_lookup(sl2vl_t map, logic bank, sl_t sl);
    copy_vl_t result;
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      result[o] = map[bank][o][sl];
    end
    return result;
  endfunction

  always_comb begin
    pop_bank = 1'b0;
    pop_sl   = '0;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      if (pop[MCQ_BASE+v]) begin
        pop_bank = pop_bank | next_q[MCQ_BASE+v].desc.bank;
        pop_sl   = pop_sl | next_q[MCQ_BASE+v].desc.sl;
      end
    end
    pop_copy_vl = copy_lookup(sl2vl_i, pop_bank, pop_sl);
    enq_copy_vl = copy_lookup(sl2vl_i, enq_desc.bank, enq_desc.sl);

    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      copy_load[v] = head_d[MCQ_BASE+v].valid && (pop[MCQ_BASE+v] || !head_q[MCQ_BASE+v].valid);
      copy_from_enq[v] = pop[MCQ_BASE+v] ? !next_q[MCQ_BASE+v].valid : !head_q[MCQ_BASE+v].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_vl_q <= '0;
    end else begin
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        if (copy_load[v]) begin
          copy_vl_q[v] <= copy_from_enq[v] ? enq_copy_vl : pop_copy_vl;
        end
      end
    end
  end

  // Request stage
  gd_voq_req #(
      .PORT_INDEX(PORT_INDEX)
  ) u_req (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cur_bank_i   (rc_i.cur_bank),
      .faulty_i     (cfg_i.faulty),
      .copy_vl_i    (copy_vl_q),
      .tok_gate_i   (tok_gate_i),
      .head_i       (head_q),
      .next_i       (next_q),
      .third_i      (third_eff),
      .fourth_i     (fourth_valid_q[NUM_UCQ-1:0]),
      .hoq_discard_i(hoq_discard_i),
      .starve_i     (starve_i),
      .credit_i     (credit_i),
      .debit_i      (debit_i),
      .debit_free_i (debit_free_i),
      .slot_busy_i  (slot_busy_i),
      .deq_i        (deq_i),
      .grant_mask_i (grant_mask_i),
      .up_i         (up_i),
      .chosen_vl_i  (chosen_vl_i),
      .hold_i       (hold_i),
      .reach_i      (reach_i),
      .res_i        (res_i),
      .res_ptr_i    (res_ptr_i),
      .pend_i       (pend_i),
      .uc_req_o     (uc_req_o),
      .mc_req_o     (mc_req_o),
      .disc_req_o   (disc_req_o),
      .vl_req_o     (vl_req_o),
      .starve_o     (starve_o),
      .short_o      (short_o),
      .mc_cand_o    (mc_cand_o),
      .uc_mark_o    (uc_mark_o),
      .uc_old_mark_o(uc_old_mark_o),
      .mc_mark_o    (mc_mark_o),
      .mc_old_mark_o(mc_old_mark_o),
      .wanted_o     (wanted_o),
      .hol_wait_o   (hol_wait_o),
      .keep_o       (keep),
      .sent_o       (sent_o)
  );

  // drop sees the dequeues that take a head off its queue
  always_comb begin
    pop_o = deq_i;
    pop_o.valid = deq_i.valid && !keep;
  end

  // Granted descriptor. A commit is on deq_i one cycle later, and voq pops the queue one cycle after
  // that, so in the cycle of deq_i the head of the dequeued queue is the granted packet. We keep it
  // while the grant waits in alloc.
  //
  // This path is a crossing to ibuf within the cycle of deq_i. Each queue's select is decoded from
  // deq_i.q alone on gates of its own, because synthesis otherwise shares that decode with the
  // request stage's decode of deq_i and loads both with every descriptor bit. The valid bit picks
  // the held descriptor last. Under dont_touch a select gets no buffers, so it drives every
  // descriptor bit of its queue directly.
  (* dont_touch = "true" *)
  logic  [NUM_Q-1:0] desc_sel;
  desc_t             grant_desc;
  desc_t             grant_desc_q;
  logic              grant_keep_q;

  always_comb begin
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      desc_sel[q] = deq_i.q == qidx_t'(q);
    end
  end

  always_comb begin
    grant_desc = '0;
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      if (desc_sel[q]) begin
        grant_desc = grant_desc | head_q[q].desc;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_desc_q <= '0;
      grant_keep_q <= 1'b0;
    end else if (deq_i.valid) begin
      grant_desc_q <= grant_desc;
      grant_keep_q <= keep;
    end
  end

  assign grant_desc_o = deq_i.valid ? grant_desc : grant_desc_q;
  assign grant_keep_o = deq_i.valid ? keep : grant_keep_q;

  // Copies left out of a multicast grant. In the cycle of deq_i, grant_mask_i still holds alloc's
  // pending grant, which is the committed set. An output of the descriptor's set that the grant
  // leaves out lost its link after arrival, unless FAULTY took it off an old packet, and csr
  // counts it as DEAD_LINK. A split head keeps such copies until its last copy, and its mask is
  // then its remaining set. A discard counts on this input instead, but for a split head that
  // drop marks because its links fell after a copy had left, whose lost copies count here.
  pmask_t faulty_out;
  pmask_t dead_d;
  pmask_t dead_q;
  logic   trimmed;

  always_comb begin
    trimmed = 1'b0;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      trimmed |= sel[MCQ_BASE+v] && trim_i[v];
    end
  end

  assign faulty_out = (grant_desc.bank == rc_i.cur_bank) ? cfg_i.faulty : '0;
  assign dead_d = (deq_i.valid && !keep && grant_desc.mc && (!deq_i.discard || trimmed)) ?
      (grant_desc.mask & ~(deq_i.discard ? '0 : grant_mask_i) & ~faulty_out) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q <= '0;
    end else begin
      dead_q <= dead_d;
    end
  end

  assign dead_o = dead_q;

  // Descriptor and link arrays, written at every push. A push behind a fourth entry also links
  // the old tail to the new packet. We do that even when a pop in the same cycle leaves the new
  // packet as the fourth entry in flops, because the link is true and never read then, and the
  // write enable stays off the dequeue path.
  logic  link_we;
  cell_t link_waddr;

  always_comb begin
    link_we    = 1'b0;
    link_waddr = '0;
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      if (push[q]) begin
        link_we    = link_we | fourth_valid_q[q];
        link_waddr = link_waddr | tail_q[q];
      end
    end
  end

  gd_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(BODY_W)
  ) u_desc_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (refill),
      .raddr_i(pop_fourth),
      .rdata_o(ram_body),
      .we_i   (enq_valid),
      .waddr_i(enq_desc.hcell),
      .wdata_i(enq_body)
  );

  gd_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(CELL_W)
  ) u_link_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (refill),
      .raddr_i(pop_fourth),
      .rdata_o(ram_link),
      .we_i   (link_we),
      .waddr_i(link_waddr),
      .wdata_i(enq_desc.hcell)
  );

  // Channel accounting

  // Departures come back in grant order, one per grant, so a small FIFO of the grants tells
  // whether a departure belongs to a counted packet. Discard-queue packets were never counted.
  typedef struct packed {
    logic counted;
    vl_t  vl;
    logic bank;
  } dep_entry_t;

  dep_entry_t                 dep_mem_q [DEP_DEPTH];
  logic       [DEP_PTR_W-1:0] dep_rd_q;
  logic       [DEP_PTR_W-1:0] dep_wr_q;
  logic       [  DEP_PTR_W:0] dep_cnt_q;
  dep_entry_t                 dep_in;
  dep_entry_t                 dep_head;

  always_comb begin
    dep_in.counted = deq_i.q != qidx_t'(DISCQ);
    dep_in.vl      = '0;
    dep_in.bank    = 1'b0;
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      if (pop[q]) begin
        dep_in.vl   = dep_in.vl | head_q[q].desc.vl;
        dep_in.bank = dep_in.bank | head_q[q].desc.bank;
      end
    end
    dep_head = dep_mem_q[dep_rd_q];
  end

  // A kept dequeue has no departure, because its read leaves the packet in the buffer
  logic dep_push;
  assign dep_push = deq_i.valid && !keep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dep_rd_q  <= '0;
      dep_wr_q  <= '0;
      dep_cnt_q <= '0;
    end else begin
      if (dep_push) begin
        dep_wr_q <= dep_wr_q + 1'b1;
      end
      if (depart_i.valid) begin
        dep_rd_q <= dep_rd_q + 1'b1;
      end
      dep_cnt_q <= dep_cnt_q + (DEP_PTR_W + 1)'(dep_push) - (DEP_PTR_W + 1)'(depart_i.valid);
    end
  end

  always_ff @(posedge clk_i) begin
    if (dep_push) begin
      dep_mem_q[dep_wr_q] <= dep_in;
    end
  end

  // Packet counts per input VL and bank
  count_t [NUM_VLS-1:0][1:0] count_q;
  logic                      count_inc;
  logic                      count_dec;

  assign count_inc = enq_valid && !enq_desc.discard;
  assign count_dec = depart_i.valid && dep_head.counted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        for (int unsigned b = 0; b < 2; b++) begin
          count_q[v][b] <= count_q[v][b]
              + count_t'(count_inc && (enq_desc.vl == vl_t'(v)) && (enq_desc.bank == 1'(b)))
              - count_t'(count_dec && (depart_i.vl == vl_t'(v)) && (depart_i.bank == 1'(b)));
        end
      end
    end
  end

  // Token and link markers
  logic   mark_token;
  logic   mark_down;
  logic   mark_up;
  vmask_t token_arrived_q;
  vmask_t token_returned_q;
  logic   down_q;
  vmask_t inactive;

  assign mark_token = take && (rt_head.what == HP_TOKEN);
  assign mark_down  = take && (rt_head.what == HP_LINK_DOWN);
  assign mark_up    = take && (rt_head.what == HP_LINK_UP);

  // A marker taken in the swap cycle belongs to the next reconfiguration, so it wins over the clear.
  // The link counts as down from reset until rx reports it up, because a link that never comes up
  // gets no down marker.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_arrived_q  <= '0;
      token_returned_q <= '0;
      down_q           <= 1'b1;
    end else begin
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        token_arrived_q[v] <= (token_arrived_q[v] && !swap_i)
            || (mark_token && (rt_head.vl == vl_t'(v)));
        token_returned_q[v] <= (token_returned_q[v] || tok_ret_o[v]) && !swap_i;
      end
      if (mark_down) begin
        down_q <= 1'b1;
      end else if (mark_up) begin
        down_q <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      inactive[v] = down_q || (VLCNT_W'(v) >= cfg_i.active_vls);
      processed_o[v] = (token_arrived_q[v] || inactive[v]) && (count_q[v][rc_i.cur_bank] == '0);
      tok_ret_o[v] = token_arrived_q[v] && !token_returned_q[v]
          && (count_q[v][rc_i.cur_bank] == '0);
    end
  end

  // No queued packet, none waiting to be paired with its head cell, and no grant short of its
  // departure
  logic queued;
  logic counted;
  logic empty_q;

  always_comb begin
    queued  = 1'b0;
    counted = 1'b0;
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      queued = queued || head_q[q].valid;
    end
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      counted = counted || (count_q[v] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= 1'b1;
    end else begin
      empty_q <= !queued && !counted && (rt_cnt_q == '0) && (hc_cnt_q == '0) && !rt_i.valid &&
          !hcell_i.valid && (dep_cnt_q == '0) && !deq_i.valid;
    end
  end

  assign empty_o = empty_q;

  // Checks
  logic enq_unicast;
  assign enq_unicast = enq_valid && !enq_desc.discard && !enq_desc.mc;

  `GD_ASSERT(a_rt_fifo_no_overflow, rt_push |-> ((rt_cnt_q < (RT_PTR_W + 1)'(RT_DEPTH)) || rt_pop))
  `GD_ASSERT(a_hc_fifo_no_overflow, hc_push |-> ((hc_cnt_q < (HC_PTR_W + 1)'(HC_DEPTH)) || hc_pop))
  `GD_ASSERT(a_dep_fifo_no_overflow,
             dep_push |-> ((dep_cnt_q < (DEP_PTR_W + 1)'(DEP_DEPTH)) || depart_i.valid))
  `GD_ASSERT(a_refill_at_queue, refill_at_q == (refill_valid_q ? (NUM_Q'(1'b1) << refill_q_q) : '0))
  `GD_ASSERT(a_keep_data_copy, keep |-> (deq_i.valid && !deq_i.discard && grant_desc.mc))
  `GD_ASSERT(a_depart_after_grant, depart_i.valid |-> (dep_cnt_q != '0))
  `GD_ASSERT(a_depart_in_grant_order,
             depart_i.valid |-> ((depart_i.vl == dep_head.vl) && (depart_i.bank == dep_head.bank)))
  `GD_ASSERT(a_deq_in_range, deq_i.valid |-> (32'(deq_i.q) < NUM_Q))
  `GD_ASSERT(a_deq_nonempty, deq_i.valid |-> head_q[deq_i.q].valid)
  `GD_ASSERT(a_grant_within_set,
             (deq_i.valid && !deq_i.discard) |-> (grant_mask_i & ~grant_desc.mask) == '0)
  `GD_ASSERT(a_enq_vl_in_range, enq_valid |-> (32'(enq_desc.vl) < NUM_VLS))
  `GD_ASSERT(a_marker_vl_in_range, mark_token |-> (32'(rt_head.vl) < NUM_VLS))
  `GD_ASSERT(a_enq_unicast_one_hot, enq_unicast |-> $onehot(enq_desc.mask))
  `GD_ASSERT(a_count_no_underflow, count_dec |-> (count_q[depart_i.vl][depart_i.bank] != '0))
  `GD_ASSERT(a_count_no_overflow, count_inc |-> (count_q[enq_desc.vl][enq_desc.bank] != '1))
  `GD_ASSERT_KNOWN(a_deq_known, deq_i.valid)
  `GD_ASSERT_KNOWN(a_rt_known, rt_i.valid)
  `GD_ASSERT_KNOWN(a_hcell_known, hcell_i.valid)

  for (genvar q = 0; q < NUM_Q; q++) begin : g_queue_check
    `GD_ASSERT(a_next_needs_head, next_q[q].valid |-> head_q[q].valid)
    `GD_ASSERT(a_third_needs_next, third_q[q].valid |-> next_q[q].valid)
    `GD_ASSERT(a_fourth_needs_third, fourth_valid_q[q] |-> third_q[q].valid)
  end

  // Copy VLs change exactly when a multicast packet becomes head, and then hold the map entries
  // of its bank and SL as they were in that cycle
  for (genvar v = 0; v < NUM_VLS; v++) begin : g_copy_check
    localparam int unsigned Q = MCQ_BASE + v;
    logic     became_head;
    copy_vl_t expected;
    assign became_head = head_d[Q].valid
        && (!head_q[Q].valid || head_d[Q].desc.hcell != head_q[Q].desc.hcell);
    assign expected = copy_lookup(sl2vl_i, head_d[Q].desc.bank, head_d[Q].desc.sl);

    // The load and the expected entries are registered here rather than taken through $past,
    // which Verilator evaluated differently from Poppy for this check and failed on correct loads.
    logic     loaded_q;
    copy_vl_t expected_q;
    copy_vl_t before_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        loaded_q   <= 1'b0;
        expected_q <= '0;
        before_q   <= '0;
      end else begin
        loaded_q   <= copy_load[v];
        expected_q <= expected;
        before_q   <= copy_vl_q[v];
      end
    end

    `GD_ASSERT(a_copy_load_new_head, copy_load[v] == became_head)
    `GD_ASSERT(a_copy_vl_read, loaded_q |-> (copy_vl_q[v] == expected_q))
    `GD_ASSERT(a_copy_vl_held, !loaded_q |-> (copy_vl_q[v] == before_q))
  end

  `GD_COVER(c_pop_same_queue_back_to_back, refill && pop_refill_hit)
  `GD_COVER(c_pop_and_push_same_queue, deq_i.valid && enq_valid && (deq_i.q == enq_q))
  `GD_COVER(c_marker_waits_for_cell, rt_head.valid && (rt_head.what == HP_PKT) && !hc_head_valid)

endmodule

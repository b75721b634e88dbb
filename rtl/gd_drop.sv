// Drop decisions of one input port. At arrival it trims each routed packet's output set (faulty
// outputs of old packets, outputs whose link is down) and marks for discard a packet left with no
// output or no route. At the head of every queue it marks a packet whose outputs have since died
// or become faulty, or that has waited past the head-of-queue lifetime, until alloc dequeues it.
// In the cycle a head is dequeued we judge the entry behind it instead, so that a queue granted
// in back-to-back cycles is stopped as soon as a waiting head would be. Each drop is counted once
// on this port, a head discard in the cycle after it is dequeued with the discard bit. A marked
// head that leaves as data is not counted, and a copy that tx loses after its grant is counted
// there. A split multicast head is popped only with its last copy, so deq_i carries only the
// dequeues that take a head off its queue. When the links of a split head's remaining copies all
// fall after one copy has left, its discard counts nothing here, and voq counts the lost copies.

`include "gd_assert.svh"

module gd_drop
  import gd_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Broadcast structs, of which only a few fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                   cfg_i,
    input  rc_state_t              rc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pmask_t                 out_up_i,
    input  rt_t                    rt_i,
    output rt_t                    rt_o,
    // Only the bank, mask and discard bit of a head are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  qhead_t     [NUM_Q-1:0] head_i,
    input  qhead_t     [NUM_Q-1:0] next_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  deq_t                   deq_i,
    input  logic       [NUM_Q-1:0] hol_wait_i,
    input  vmask_t                 sent_i,
    output logic       [NUM_Q-1:0] hoq_discard_o,
    output vmask_t                 trim_o,
    output logic       [NUM_Q-1:0] starve_o,
    output cause_vec_t             cause_o
);

  localparam int unsigned HOQ_LIMIT_W = $bits(cfg_i.hoq_limit);
  localparam int unsigned TIMER_W = HOQ_LIMIT_W + 1;
  localparam int unsigned TICK_W = 8;
  localparam int unsigned BACKLOG_W = CELL_W + 2;

  typedef logic [TIMER_W-1:0] timer_t;
  typedef logic [BACKLOG_W-1:0] backlog_t;

  typedef enum logic [1:0] {
    HEAD_FAULTY,
    HEAD_DEAD,
    HEAD_HOQ,
    HEAD_TRIM
  } head_cause_e;

  // Arrival filter
  logic   old;
  pmask_t kept_mask;
  pmask_t live_mask;
  logic   is_pkt;
  logic   no_route;
  logic   all_faulty;
  logic   all_dead;
  logic   epoch_bad;
  rt_t    rt_d;

  assign is_pkt = rt_i.valid && rt_i.what == HP_PKT;
  assign old = (rt_i.bank == rc_i.cur_bank);
  assign kept_mask = old ? (rt_i.mask & ~cfg_i.faulty) : rt_i.mask;
  assign live_mask = kept_mask & out_up_i;
  assign no_route = !rt_i.hit;
  assign all_faulty = !no_route && (kept_mask == '0);
  assign all_dead = !no_route && !all_faulty && (live_mask == '0);
  assign epoch_bad = old ? (rt_i.epoch != rc_i.cur_epoch) : (rt_i.epoch != rc_i.target_epoch);

  always_comb begin
    rt_d = rt_i;
    if (is_pkt) begin
      rt_d.discard = no_route || all_faulty || all_dead;
      rt_d.mask    = rt_d.discard ? '0 : live_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rt_o <= '0;
    end else begin
      rt_o <= rt_d;
    end
  end

  // Lifetime tick, one every 256 cycles
  logic   [TICK_W-1:0] tick_count_q;
  logic                tick;
  logic                hoq_on;
  timer_t              hoq_limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
    end else begin
      tick_count_q <= tick_count_q + TICK_W'(1'b1);
    end
  end

  assign tick = (tick_count_q == '1);
  assign hoq_on = (cfg_i.hoq_limit != '0);
  assign hoq_limit = {1'b0, cfg_i.hoq_limit};

  // Starving from three quarters of the lifetime, and never before two ticks. Below a limit of 4
  // the flag comes with the mark or one tick before it, too late to help.
  timer_t starve_at;
  assign starve_at = (hoq_limit > timer_t'(2)) ? (hoq_limit - (hoq_limit >> 2)) : timer_t'(2);

  // Head checks
  logic        [NUM_Q-1:0] left_marked_q;
  logic        [NUM_Q-1:0] mark_q;
  head_cause_e [NUM_Q-1:0] mark_cause_q;
  timer_t      [NUM_Q-1:0] timer_q;
  logic        [DISCQ-1:0] starve_q;
  vmask_t                  trim_q;

  for (genvar q = 0; q < NUM_Q; q++) begin : g_head
    qhead_t live;
    logic   checked;
    logic   head_old;
    pmask_t head_up;
    pmask_t head_live;
    logic   outs_gone;
    logic   expired;
    logic   popped;

    assign popped = deq_i.valid && (32'(deq_i.q) == q);
    assign live = popped ? next_i[q] : head_i[q];

    // A discard-queue head is already on its way out
    assign checked = live.valid && !live.desc.discard && (q != DISCQ);
    assign head_old = (live.desc.bank == rc_i.cur_bank);
    assign head_up = live.desc.mask & out_up_i;
    assign head_live = head_old ? (head_up & ~cfg_i.faulty) : head_up;
    assign outs_gone = checked && (head_live == '0);
    assign expired = checked && !popped && hoq_on && (timer_q[q] > hoq_limit);

    // A mark set in the cycle of a pop belongs to the entry behind the popped head. That entry
    // can be granted in the same cycle, and the mark then only holds off the next grant of the
    // queue for one cycle.
    // A split head that has sent a copy, whose mark counts nothing here. The sent bit belongs to
    // the head that a pop takes off.
    logic sent;
    if (q >= MCQ_BASE && q < DISCQ) begin : g_sent
      assign sent = sent_i[q-MCQ_BASE] && !popped;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          trim_q[q-MCQ_BASE] <= 1'b0;
        end else if (!live.valid || (popped && !outs_gone)) begin
          trim_q[q-MCQ_BASE] <= 1'b0;
        end else if ((popped || !mark_q[q]) && (outs_gone || expired)) begin
          trim_q[q-MCQ_BASE] <= outs_gone && sent;
        end
      end
    end else begin : g_unsent
      assign sent = 1'b0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mark_q[q]       <= 1'b0;
        mark_cause_q[q] <= HEAD_FAULTY;
      end else if (!live.valid) begin
        mark_q[q] <= 1'b0;
      end else if (popped && !outs_gone) begin
        mark_q[q] <= 1'b0;
      end else if ((popped || !mark_q[q]) && (outs_gone || expired)) begin
        mark_q[q] <= 1'b1;
        if (!outs_gone) begin
          mark_cause_q[q] <= HEAD_HOQ;
        end else if (sent) begin
          mark_cause_q[q] <= HEAD_TRIM;
        end else if (head_up == '0) begin
          mark_cause_q[q] <= HEAD_DEAD;
        end else begin
          mark_cause_q[q] <= HEAD_FAULTY;
        end
      end
    end

    // A marked head discarded by alloc is counted from this flop in the next cycle, which keeps
    // the dequeue out of the cause logic. Its cause goes to left_cause_q at the pop, because the
    // queue can take a new mark in that cycle. A head can be marked in the cycle its data grant
    // commits, and then it leaves uncounted.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        left_marked_q[q] <= 1'b0;
      end else begin
        left_marked_q[q] <= popped && deq_i.discard && mark_q[q];
      end
    end

    // The timer runs only while alloc reports the head waiting for credit or arbitration
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        timer_q[q] <= '0;
      end else if (popped || !head_i[q].valid || !hoq_on) begin
        timer_q[q] <= '0;
      end else if (hol_wait_i[q] && tick && timer_q[q] != '1) begin
        timer_q[q] <= timer_q[q] + timer_t'(1);
      end
    end

    // Starving flag of a unicast or multicast head, cleared with its timer
    if (q < DISCQ) begin : g_starve
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          starve_q[q] <= 1'b0;
        end else if (popped || !head_i[q].valid || !hoq_on) begin
          starve_q[q] <= 1'b0;
        end else begin
          starve_q[q] <= checked && (timer_q[q] >= starve_at);
        end
      end
      `GD_ASSERT(a_starve_has_timer, starve_q[q] |-> (timer_q[q] != '0))
      // Coverage runs in Verilator 5.052, which reports this property failed where the register
      // meets it, as it does on a small case of the same shape (a flag cleared after a pop,
      // inside a generate loop), so only the event simulator checks it.
`ifndef VERILATOR
      `GD_ASSERT(a_starve_clear_after_pop, popped |=> !starve_q[q])
`endif
    end

    `GD_ASSERT(a_mark_has_head, mark_q[q] |-> head_i[q].valid)
    `GD_ASSERT(a_hoq_counted,
               (popped && deq_i.discard && mark_q[q] && (mark_cause_q[q] == HEAD_HOQ)) |->
               ##2 cause_o[CAUSE_HOQ])
  end

  assign hoq_discard_o = mark_q;
  assign starve_o = NUM_Q'(starve_q);
  assign trim_o = trim_q;

  // Head discards are counted in the cycle after they leave, at most one per cycle
  logic        head_counted;
  head_cause_e head_cause;
  head_cause_e pop_cause;
  head_cause_e left_cause_q;

  always_comb begin
    pop_cause = HEAD_FAULTY;
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      if (deq_i.valid && 32'(deq_i.q) == q) begin
        pop_cause = mark_cause_q[q];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_cause_q <= HEAD_FAULTY;
    end else if (deq_i.valid) begin
      left_cause_q <= pop_cause;
    end
  end

  assign head_counted = (left_marked_q != '0);
  assign head_cause   = left_cause_q;

  // A FAULTY or DEAD_OUT pulse can come from the arrival filter and from a head in one cycle, so
  // the second is held back and sent in a later free cycle.
  logic     [1:0] event_arrival;
  logic     [1:0] event_head;
  backlog_t [1:0] backlog_q;
  logic     [1:0] merged;

  assign event_arrival[0] = is_pkt && all_faulty;
  assign event_arrival[1] = is_pkt && all_dead;
  assign event_head[0] = head_counted && head_cause == HEAD_FAULTY;
  assign event_head[1] = head_counted && head_cause == HEAD_DEAD;

  for (genvar c = 0; c < 2; c++) begin : g_merge
    backlog_t total;

    assign total = backlog_q[c] + backlog_t'(event_arrival[c]) + backlog_t'(event_head[c]);
    assign merged[c] = (total != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        backlog_q[c] <= '0;
      end else begin
        backlog_q[c] <= total - backlog_t'(merged[c]);
      end
    end

    `GD_ASSERT(a_backlog_room, backlog_q[c] != '1)
  end

  // Cause pulses
  cause_vec_t cause_d;

  always_comb begin
    cause_d = '0;
    cause_d[CAUSE_NO_ROUTE] = is_pkt && no_route;
    cause_d[CAUSE_FAULTY] = merged[0];
    cause_d[CAUSE_DEAD_OUT] = merged[1];
    cause_d[CAUSE_HOQ] = head_counted && head_cause == HEAD_HOQ;
    cause_d[CAUSE_EPOCH_MISMATCH] = is_pkt && !rt_d.discard && epoch_bad;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_o <= '0;
    end else begin
      cause_o <= cause_d;
    end
  end

  `GD_ASSERT(a_one_cycle, rt_o.valid == $past(rt_i.valid))
  `GD_ASSERT(a_what_kept, rt_o.valid |-> (rt_o.what == $past(rt_i.what)))
  `GD_ASSERT(a_discard_empty, (rt_o.valid && rt_o.discard) |-> (rt_o.mask == '0))
  `GD_ASSERT(a_kept_live,
             (rt_o.valid && rt_o.what == HP_PKT && !rt_o.discard) |-> ((rt_o.mask & ~$past
             (out_up_i)) == '0 && rt_o.mask != '0))
  `GD_ASSERT(a_no_mark_discq, !mark_q[DISCQ])
  `GD_ASSERT(a_deq_valid_head, deq_i.valid |-> head_i[deq_i.q].valid)
  `GD_ASSERT(a_one_left_marked, $onehot0(left_marked_q))
  `GD_ASSERT_KNOWN(a_rt_valid_known, rt_o.valid)
  `GD_COVER(c_head_hoq, cause_o[CAUSE_HOQ])
  `GD_COVER(c_merge_held, backlog_q[0] != '0 || backlog_q[1] != '0)

endmodule

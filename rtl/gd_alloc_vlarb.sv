// Output VL choice for one output (stage V), registered for the request stage. High VLs go first
// until they have sent more than high_limit units while a low VL waits, and within each class a VL
// keeps its turn until it has sent its weight in units. A reserved output is forced onto the
// multicast's VL. Every commit from the debit register counts toward its own VL, and the choice
// ends a turn on that count advanced by the commits that may land before its own.

`include "gd_assert.svh"

module gd_alloc_vlarb
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  vmask_t                    vl_high_i,
    input  logic   [NUM_VLS-1:0][7:0] weight_i,
    input  logic   [        7:0]      high_limit_i,
    input  vmask_t                    req_i,
    input  logic                      open_i,
    input  logic                      force_i,
    input  vl_t                       force_vl_i,
    output vl_t                       vl_q_o,
    input  logic                      grant_i,
    // Builds with fewer VLs index by the low bits only
    /* verilator lint_off UNUSEDSIGNAL */
    input  vl_t                       grant_vl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  units_t                    units_i
);

  // Units per VL saturate well above the largest weight and packet. After a turn ends its count
  // can go below zero by the two choices counted ahead.
  localparam int unsigned SENT_W = 10;
  localparam int unsigned RUN_W = 9;
  typedef logic signed [SENT_W-1:0] sent_t;
  typedef logic [RUN_W-1:0] run_t;
  localparam sent_t SENT_MAX = sent_t'((1 << (SENT_W - 1)) - 1);
  localparam sent_t SENT_MIN = -sent_t'(2 * CELL_UNITS);

  // Turn of each class (0 low, 1 high), units of each VL toward its turn, and the high units
  // since the last low packet
  vl_idx_t [        1:0] turn_q;
  vl_idx_t [        1:0] turn_d;
  sent_t   [NUM_VLS-1:0] sent_q;
  sent_t   [NUM_VLS-1:0] sent_d;
  run_t                  high_run_q;
  vl_t                   vl_q;
  logic                  vl_live_q;
  vl_idx_t               vl_old_q;
  logic                  vl_old_live_q;
  logic                  refund_near_q;
  vl_idx_t               refund_near_vl_q;
  logic                  refund_far_q;
  vl_idx_t               refund_far_vl_q;
  logic                  refund_near_d;
  vl_idx_t               refund_near_vl_d;
  logic                  refund_now;

  sent_t   [NUM_VLS-1:0] seen;
  sent_t   [NUM_VLS-1:0] ahead;
  run_t                  high_run_seen;
  run_t                  high_run_ahead;
  logic                  streaming;
  logic                  high_streaming;
  flits_t                busy_q;
  flits_t                busy_d;
  vl_idx_t               grant_vl;
  sent_t                 charge;

  vmask_t                high_req;
  vmask_t                low_req;
  logic                  use_high;
  vmask_t                class_req;
  vl_idx_t               turn_vl;
  logic                  stay;
  vmask_t                in_flight;
  logic                  keep;
  logic                  leave;
  vmask_t                rotated;
  vl_idx_t               rotate_ptr;
  vl_idx_t               pick;
  vmask_t                fill_rotated;
  vl_idx_t               fill_ptr;
  vl_idx_t               fill;
  logic                  ahead_old;
  logic                  ahead_new;
  vl_t                   choice;
  logic                  choice_live;

  // Each count takes everything added to it in a cycle through one adder and saturates once.
  // Nothing added is negative, so this gives the same figure as adding one at a time.
  function automatic sent_t sent_sum(sent_t a, sent_t b, sent_t c);
    logic signed [SENT_W+1:0] sum;
    sum = (SENT_W + 2)'(a) + (SENT_W + 2)'(b) + (SENT_W + 2)'(c);
    return (sum > (SENT_W + 2)'(SENT_MAX)) ? SENT_MAX : sent_t'(sum[SENT_W-1:0]);
  endfunction

  function automatic run_t run_sum(run_t a, run_t b, run_t c);
    logic [RUN_W+1:0] sum;
    sum = {2'b0, a} + {2'b0, b} + {2'b0, c};
    return (sum[RUN_W+1:RUN_W] != '0) ? '1 : sum[RUN_W-1:0];
  endfunction

  assign grant_vl = grant_vl_i[VL_IDX_W-1:0];
  assign charge = (units_i > units_t'(SENT_MAX)) ? SENT_MAX : sent_t'(units_i);

  // Every commit counts toward the VL that sent it, whether or not that VL holds its turn. The
  // counts include every commit up to the cycle before, from the debit register.
  // A turn that ended took the two choices counted ahead off its count. Where the slot of such a
  // choice passes without a commit of that VL, the cell goes back, so a choice that found no packet
  // does not lengthen the VL's next turn.
  assign refund_now = refund_near_q && !(grant_i && grant_vl == refund_near_vl_q);

  sent_t [NUM_VLS-1:0] granted;
  sent_t [NUM_VLS-1:0] refunded;
  run_t                run_base;
  run_t                run_charge;

  always_comb begin
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      granted[v] = (grant_i && 32'(grant_vl) == v) ? charge : sent_t'(0);
      refunded[v] = (refund_now && 32'(refund_near_vl_q) == v) ? sent_t'(CELL_UNITS) : sent_t'(0);
      seen[v] = sent_sum(sent_q[v], granted[v], refunded[v]);
    end
    run_base = (grant_i && !vl_high_i[grant_vl]) ? '0 : high_run_q;
    run_charge = (grant_i && vl_high_i[grant_vl]) ? run_t'(charge) : '0;
    high_run_seen = run_sum(run_base, run_charge, '0);
  end

  // Commits of this cycle and the next, ahead of the choice's own. Once the last packet has ended,
  // the output can take a commit in each of them, so we count the two choices that feed them as
  // one cell each. While a longer packet holds the output at most one commit can land in the two
  // cycles, and we leave it out. It then counts toward its VL's next turn when it lands.
  always_comb begin
    busy_d = (busy_q != '0) ? busy_q - 1'b1 : '0;
    if (grant_i) begin
      busy_d = flits_t'(units_i >> CELL_SHIFT) - 1'b1;
    end
  end

  assign streaming = open_i && (grant_i ? (units_i == units_t'(CELL_UNITS)) : (busy_q == '0));

  // The high units count the two choices only right after a one-cell commit
  assign high_streaming = open_i && grant_i && (units_i == units_t'(CELL_UNITS));

  assign ahead_old = streaming && vl_old_live_q;
  assign ahead_new = streaming && vl_live_q;

  // The two choices ahead, as cells on top of this cycle's commit and refund. A low choice clears
  // the high units, and only the high choices after the last low one count.
  logic old_high;
  logic new_high;
  run_t run_ahead;

  always_comb begin
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      sent_t extra;
      extra = refunded[v];
      if (ahead_old && 32'(vl_old_q) == v) begin
        extra += sent_t'(CELL_UNITS);
      end
      if (ahead_new && 32'(vl_q[VL_IDX_W-1:0]) == v) begin
        extra += sent_t'(CELL_UNITS);
      end
      ahead[v] = sent_sum(sent_q[v], granted[v], extra);
    end
    old_high  = high_streaming && vl_old_live_q;
    new_high  = high_streaming && vl_live_q;
    run_ahead = '0;
    if (old_high && vl_high_i[vl_old_q]) begin
      run_ahead += run_t'(CELL_UNITS);
    end
    if (new_high && vl_high_i[vl_q[VL_IDX_W-1:0]]) begin
      run_ahead += run_t'(CELL_UNITS);
    end
    high_run_ahead = run_sum(run_base, run_charge, run_ahead);
    if (old_high && !vl_high_i[vl_old_q]) begin
      high_run_ahead = (new_high && vl_high_i[vl_q[VL_IDX_W-1:0]]) ? run_t'(CELL_UNITS) : '0;
    end
    if (new_high && !vl_high_i[vl_q[VL_IDX_W-1:0]]) begin
      high_run_ahead = '0;
    end
  end

  // Choice
  assign high_req = req_i & vl_high_i;
  assign low_req = req_i & ~vl_high_i;
  assign use_high = (high_req != '0) &&
      ((low_req == '0) || (high_run_ahead <= run_t'(high_limit_i)));
  assign class_req = use_high ? high_req : low_req;
  assign turn_vl = turn_q[use_high];

  // The end of each class's turn and the counts it leaves are worked out for both classes, and
  // the class is chosen after, because use_high settles late behind the high units
  sent_t [1:0]              class_ahead;
  logic  [1:0]              class_under;
  logic  [1:0]              class_stay;
  logic  [1:0]              class_keep;
  logic  [1:0]              class_leave;
  sent_t [1:0][NUM_VLS-1:0] class_sent;

  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      vmask_t  req;
      vl_idx_t vl;
      req = (c == 1) ? high_req : low_req;
      vl = turn_q[c];
      class_ahead[c] = ahead[vl];
      class_under[c] = class_ahead[c] < sent_t'({1'b0, weight_i[vl]});
      class_stay[c] = req[vl] && class_under[c];
      class_keep[c] = (vl_high_i[vl] == 1'(c)) && !req[vl] && in_flight[vl] && class_under[c];
      class_leave[c] = !force_i && (req != '0) && !class_stay[c] && !class_keep[c];
      class_sent[c] = seen;
      if (class_leave[c]) begin
        class_sent[c][vl] = seen[vl] - class_ahead[c];
      end
    end
  end

  assign stay = class_stay[use_high];

  assign rotate_ptr = (32'(turn_vl) >= NUM_VLS - 1) ? '0 : turn_vl + vl_idx_t'(1);

  gd_alloc_rr #(
      .N(NUM_VLS)
  ) u_rr (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (class_req),
      .ptr_i (rotate_ptr),
      .gnt_o (rotated)
  );

  always_comb begin
    pick = turn_vl;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      if (rotated[v]) begin
        pick = vl_idx_t'(v);
      end
    end
  end

  // A slot that a kept turn cannot use goes round robin from the last choice, so the other VLs
  // share such slots instead of the one after the turn taking them all
  assign fill_ptr = (32'(vl_q[VL_IDX_W-1:0]) >= NUM_VLS - 1) ? '0 :
      vl_q[VL_IDX_W-1:0] + vl_idx_t'(1);

  gd_alloc_rr #(
      .N(NUM_VLS)
  ) u_fill_rr (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (class_req),
      .ptr_i (fill_ptr),
      .gnt_o (fill_rotated)
  );

  always_comb begin
    fill = turn_vl;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      if (fill_rotated[v]) begin
        fill = vl_idx_t'(v);
      end
    end
  end

  always_comb begin
    choice = stay ? vl_t'(turn_vl) : keep ? vl_t'(fill) : vl_t'(pick);
    choice_live = req_i != '0;
    if (force_i) begin
      choice = force_vl_i;
      choice_live = 1'b1;
    end
  end

  // A turn ends at its weight, or when its VL asks no more, and passes to the pick. A VL whose
  // request drops while a choice or commit of it is still in flight keeps its turn, because its
  // next heads only show once the request stage has seen those commits. The ending VL's count
  // drops by what we counted ahead, so the two choices in flight bring it back to zero when they
  // commit on it, and any other late commit counts toward its next turn.
  always_comb begin
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      in_flight[v] = (vl_old_live_q && 32'(vl_old_q) == v) ||
          (vl_live_q && 32'(vl_q[VL_IDX_W-1:0]) == v) || (grant_i && 32'(grant_vl) == v);
    end
  end

  assign keep  = class_keep[use_high];
  assign leave = class_leave[use_high];

  always_comb begin
    turn_d = turn_q;
    sent_d = class_sent[use_high];
    if (leave) begin
      turn_d[use_high] = pick;
    end
  end

  // Choices taken off the ending turn's count, by the slot whose commit shows next
  always_comb begin
    refund_near_d = refund_far_q;
    refund_near_vl_d = refund_far_vl_q;
    if (leave && ahead_old && vl_old_q == turn_vl) begin
      refund_near_d = 1'b1;
      refund_near_vl_d = turn_vl;
    end
  end

  assign vl_q_o = vl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
      sent_q <= '0;
      busy_q <= '0;
      high_run_q <= '0;
      vl_q <= '0;
      vl_live_q <= 1'b0;
      vl_old_q <= '0;
      vl_old_live_q <= 1'b0;
      refund_near_q <= 1'b0;
      refund_near_vl_q <= '0;
      refund_far_q <= 1'b0;
      refund_far_vl_q <= '0;
    end else begin
      turn_q <= turn_d;
      sent_q <= sent_d;
      busy_q <= busy_d;
      high_run_q <= high_run_seen;
      vl_q <= choice;
      vl_live_q <= choice_live;
      vl_old_q <= vl_q[VL_IDX_W-1:0];
      vl_old_live_q <= vl_live_q;
      refund_near_q <= refund_near_d;
      refund_near_vl_q <= refund_near_vl_d;
      refund_far_q <= leave && ahead_new && vl_q[VL_IDX_W-1:0] == turn_vl;
      refund_far_vl_q <= turn_vl;
    end
  end

  // Choice in range, forced onto the reservation, on a requested VL when there is one
  `GD_ASSERT(a_vl_in_range, 32'(choice) < NUM_VLS)
  `GD_ASSERT(a_turn_in_range, 32'(turn_q[0]) < NUM_VLS && 32'(turn_q[1]) < NUM_VLS)
  `GD_ASSERT(a_forced_vl, force_i |-> (choice == force_vl_i))
  `GD_ASSERT(a_vl_requested, (!force_i && req_i != '0) |-> req_i[choice[VL_IDX_W-1:0]])

  // No count runs below the two cells counted ahead
  for (genvar v = 0; v < NUM_VLS; v++) begin : g_sent_check
    `GD_ASSERT(a_sent_floor, sent_q[v] >= SENT_MIN)
  end

endmodule

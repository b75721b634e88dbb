// Output VL choice for one output (stage V), registered for the request stage. High VLs go first
// until they have sent more than high_limit units while a low VL waits, and within each class a VL
// keeps its turn until it has sent its weight in units. A reserved output is forced onto the
// multicast's VL. The turn state follows the commits from the debit register, and the choice is
// made on that state advanced by the commits that may land before its own.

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

  // Turn counters saturate just above the largest weight or limit
  localparam int unsigned TURN_W = 9;
  typedef logic [TURN_W-1:0] turn_t;

  // Turn of each class (0 low, 1 high) and the high units since the last low packet
  typedef struct packed {
    vl_idx_t [1:0] vl;
    turn_t [1:0]   used;
    turn_t         high_run;
  } turn_state_t;

  turn_state_t state_q;
  vl_t         vl_q;
  logic        vl_live_q;
  vl_idx_t     vl_old_q;
  logic        vl_old_live_q;

  turn_state_t seen;
  turn_state_t ahead;
  logic        streaming;
  turn_t       charge;

  vmask_t      high_req;
  vmask_t      low_req;
  logic        use_high;
  vmask_t      class_req;
  vl_idx_t     turn_vl;
  turn_t       turn_used;
  logic        stay;
  vmask_t      rotated;
  vl_idx_t     rotate_ptr;
  vl_idx_t     pick;
  vl_t         choice;
  logic        choice_live;

  function automatic turn_t sat_add(turn_t a, turn_t b);
    logic [TURN_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[TURN_W] ? '1 : sum[TURN_W-1:0];
  endfunction

  // One packet of the given charge on a VL, by the rule. A VL that has sent its weight starts a
  // new turn with its next packet, which is what the rotation gives when it is the only requester.
  function automatic turn_state_t send(turn_state_t s, vl_idx_t vl, turn_t amount);
    logic high;
    high = vl_high_i[vl];
    if (s.vl[high] != vl || s.used[high] >= turn_t'(weight_i[vl])) begin
      s.vl[high]   = vl;
      s.used[high] = amount;
    end else begin
      s.used[high] = sat_add(s.used[high], amount);
    end
    s.high_run = high ? sat_add(s.high_run, amount) : '0;
    return s;
  endfunction

  assign charge = (units_i > units_t'({TURN_W{1'b1}})) ? '1 : turn_t'(units_i);

  // State after every commit up to the cycle before, from the debit register
  always_comb begin
    seen = state_q;
    if (grant_i) begin
      seen = send(state_q, grant_vl_i[VL_IDX_W-1:0], charge);
    end
  end

  // Commits of this cycle and the next, ahead of the choice's own. After a one-cell commit in the
  // cycle before, the output can take a commit in each of them, so we count the two choices that
  // feed them as one cell each. After a longer packet at most one commit can land in the two
  // cycles, and we leave it out, so such a turn can run one packet past its weight.
  assign streaming = open_i && grant_i && (units_i == units_t'(CELL_UNITS));

  always_comb begin
    ahead = seen;
    if (streaming && vl_old_live_q) begin
      ahead = send(ahead, vl_old_q, turn_t'(CELL_UNITS));
    end
    if (streaming && vl_live_q) begin
      ahead = send(ahead, vl_q[VL_IDX_W-1:0], turn_t'(CELL_UNITS));
    end
  end

  // Choice
  assign high_req = req_i & vl_high_i;
  assign low_req = req_i & ~vl_high_i;
  assign use_high = (high_req != '0) &&
      ((low_req == '0) || (ahead.high_run <= turn_t'(high_limit_i)));
  assign class_req = use_high ? high_req : low_req;
  assign turn_vl = ahead.vl[use_high];
  assign turn_used = ahead.used[use_high];
  assign stay = class_req[turn_vl] && (turn_used < turn_t'(weight_i[turn_vl]));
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

  always_comb begin
    choice = stay ? vl_t'(turn_vl) : vl_t'(pick);
    choice_live = req_i != '0;
    if (force_i) begin
      choice = force_vl_i;
      choice_live = 1'b1;
    end
  end

  assign vl_q_o = vl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      vl_q <= '0;
      vl_live_q <= 1'b0;
      vl_old_q <= '0;
      vl_old_live_q <= 1'b0;
    end else begin
      state_q <= seen;
      vl_q <= choice;
      vl_live_q <= choice_live;
      vl_old_q <= vl_q[VL_IDX_W-1:0];
      vl_old_live_q <= vl_live_q;
    end
  end

  // Choice in range, forced onto the reservation, on a requested VL when there is one
  `GD_ASSERT(a_vl_in_range, 32'(choice) < NUM_VLS)
  `GD_ASSERT(a_turn_in_range, 32'(state_q.vl[0]) < NUM_VLS && 32'(state_q.vl[1]) < NUM_VLS)
  `GD_ASSERT(a_forced_vl, force_i |-> (choice == force_vl_i))
  `GD_ASSERT(a_vl_requested, (!force_i && req_i != '0) |-> req_i[choice[VL_IDX_W-1:0]])

  // A commit leaves its VL holding its class's turn
  vl_idx_t took_vl;
  logic    took_high;
  assign took_vl   = grant_vl_i[VL_IDX_W-1:0];
  assign took_high = vl_high_i[took_vl];
  `GD_ASSERT(a_commit_takes_turn, grant_i |=> (state_q.vl[$past(took_high)] == $past(took_vl)))

endmodule

// Output VL choice for one output (stage V), registered for the request stage. High VLs go first
// until they have sent more than high_limit units while a low VL waits, and within each class a VL
// keeps its turn until it has sent its weight in units. A reserved output is forced onto the
// multicast's VL. The turn state learns of a commit from the debit a cycle later, so it counts the
// grant of the previous choice ahead as one cell whenever the output is open.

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

  // Turn state per class, 0 low and 1 high
  vl_idx_t [1:0] turn_vl_q;
  vl_idx_t [1:0] turn_vl_d;
  turn_t   [1:0] used_q;
  turn_t   [1:0] used_d;
  turn_t   [1:0] used_cell_q;
  turn_t   [1:0] used_cell_d;
  turn_t         high_run_q;
  turn_t         high_run_d;
  turn_t         high_run_cell_q;
  turn_t         high_run_cell_d;
  vl_t           vl_q;
  logic          new_turn_q;
  vl_idx_t [1:0] ahead_vl;
  turn_t   [1:0] ahead_used;
  turn_t         ahead_run;
  turn_t         charge;

  vmask_t        high_req;
  vmask_t        low_req;
  logic          use_high;
  vmask_t        class_req;
  vl_idx_t       turn_vl;
  turn_t         turn_used;
  logic          stay;
  vmask_t        rotated;
  vl_idx_t       rotate_ptr;
  vl_idx_t       pick;
  vl_t           choice;
  logic          choice_new_turn;

  function automatic turn_t sat_add(turn_t a, turn_t b);
    logic [TURN_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[TURN_W] ? '1 : sum[TURN_W-1:0];
  endfunction

  // Turn state once the grant in flight is counted as one cell. The sums with one more cell are
  // kept in registers to keep adders off this path.
  always_comb begin
    logic    high;
    vl_idx_t last;
    ahead_vl = turn_vl_q;
    ahead_used = used_q;
    ahead_run = high_run_q;
    last = vl_q[VL_IDX_W-1:0];
    high = vl_high_i[last];
    if (open_i) begin
      if (new_turn_q || turn_vl_q[high] != last) begin
        ahead_vl[high]   = last;
        ahead_used[high] = turn_t'(CELL_UNITS);
      end else begin
        ahead_used[high] = used_cell_q[high];
      end
      ahead_run = high ? high_run_cell_q : '0;
    end
  end

  assign high_req = req_i & vl_high_i;
  assign low_req = req_i & ~vl_high_i;
  assign use_high = (high_req != '0) && ((low_req == '0) || (ahead_run <= turn_t'(high_limit_i)));
  assign class_req = use_high ? high_req : low_req;
  assign turn_vl = ahead_vl[use_high];
  assign turn_used = ahead_used[use_high];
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
    choice_new_turn = !stay;
    if (force_i) begin
      choice = force_vl_i;
      choice_new_turn = (force_vl_i != vl_t'(ahead_vl[vl_high_i[force_vl_i[VL_IDX_W-1:0]]]));
    end
  end

  assign vl_q_o = vl_q;

  // Turn accounting on the VL actually granted, which is the registered choice unless the output
  // had no request on it
  assign charge = (units_i > units_t'({TURN_W{1'b1}})) ? '1 : turn_t'(units_i);

  always_comb begin
    logic    high;
    vl_idx_t granted;
    turn_vl_d = turn_vl_q;
    used_d = used_q;
    high_run_d = high_run_q;
    granted = grant_vl_i[VL_IDX_W-1:0];
    high = vl_high_i[granted];
    if (grant_i) begin
      if (new_turn_q || turn_vl_q[high] != granted) begin
        turn_vl_d[high] = granted;
        used_d[high] = charge;
      end else begin
        used_d[high] = sat_add(used_q[high], charge);
      end
      high_run_d = high ? sat_add(high_run_q, charge) : '0;
    end
    for (int unsigned c = 0; c < 2; c++) begin
      used_cell_d[c] = sat_add(used_d[c], turn_t'(CELL_UNITS));
    end
    high_run_cell_d = sat_add(high_run_d, turn_t'(CELL_UNITS));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_vl_q <= '0;
      used_q <= '0;
      used_cell_q <= '0;
      high_run_q <= '0;
      high_run_cell_q <= '0;
      vl_q <= '0;
      new_turn_q <= 1'b1;
    end else begin
      turn_vl_q <= turn_vl_d;
      used_q <= used_d;
      used_cell_q <= used_cell_d;
      high_run_q <= high_run_d;
      high_run_cell_q <= high_run_cell_d;
      vl_q <= choice;
      new_turn_q <= choice_new_turn;
    end
  end

  // Choice in range, forced onto the reservation, on a requested VL when there is one
  `GD_ASSERT(a_vl_in_range, 32'(choice) < NUM_VLS)
  `GD_ASSERT(a_turn_in_range, 32'(turn_vl_q[0]) < NUM_VLS && 32'(turn_vl_q[1]) < NUM_VLS)
  `GD_ASSERT(a_forced_vl, force_i |-> (choice == force_vl_i))
  `GD_ASSERT(a_vl_requested, (!force_i && req_i != '0) |-> req_i[choice[VL_IDX_W-1:0]])

endmodule

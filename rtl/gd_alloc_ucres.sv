// Output holds for starving unicast heads. Each output is held for one input at a time, picked
// round robin among the inputs with a flagged head for it that is ready and fits. The holder lets
// go when no such head is left or after NUM_VLS data commits on the output, and the output passes
// in the same cycle to the next candidate. Whether a hold closes the output is decided by the
// rounds, from the holder's requests.

`include "gd_assert.svh"

module gd_alloc_ucres
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic     [NUM_PORTS-1:0][NUM_UCQ-1:0] starve_i,
    input  logic     [NUM_PORTS-1:0][NUM_UCQ-1:0] ready_i,
    input  logic     [NUM_PORTS-1:0][NUM_UCQ-1:0] fit_i,
    input  deq_t     [NUM_PORTS-1:0]              deq_i,
    output uc_hold_t [NUM_PORTS-1:0]              hold_o
);

  localparam int unsigned COUNT_W = $clog2(NUM_VLS + 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [PORT_W-1:0] ptr_t;

  uc_hold_t [NUM_PORTS-1:0]              hold_q;
  uc_hold_t [NUM_PORTS-1:0]              hold_d;
  count_t   [NUM_PORTS-1:0]              count_q;
  count_t   [NUM_PORTS-1:0]              count_d;
  ptr_t     [NUM_PORTS-1:0]              ptr_q;
  ptr_t     [NUM_PORTS-1:0]              ptr_d;

  // Flags of the queue committed in the cycle before belong to the head that has left
  logic     [NUM_PORTS-1:0][NUM_UCQ-1:0] popped;

  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned q = 0; q < NUM_UCQ; q++) begin
        popped[i][q] = deq_i[i].valid && (32'(deq_i[i].q) == q);
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    pmask_t cand;
    pmask_t next_cand;
    pmask_t pick;
    logic   counted;

    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
      logic [NUM_VLS-1:0] starving;
      for (genvar v = 0; v < NUM_VLS; v++) begin : g_vl
        localparam int unsigned Q = o * NUM_VLS + v;
        assign starving[v] = starve_i[i][Q] && ready_i[i][Q] && fit_i[i][Q] && !popped[i][Q];
      end
      assign cand[i] = starving != '0;
    end

    // A holder that lets go hands the output straight to the next candidate
    always_comb begin
      next_cand = cand;
      if (hold_q[o].valid) begin
        next_cand[hold_q[o].port] = 1'b0;
      end
    end

    gd_alloc_rr #(
        .N(NUM_PORTS)
    ) u_rr (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (next_cand),
        .ptr_i (ptr_q[o]),
        .gnt_o (pick)
    );

    // Data commits of the holder on this output
    always_comb begin
      counted = 1'b0;
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        counted |= deq_i[hold_q[o].port].q == uc_queue(o, vl_t'(v));
      end
      counted &= hold_q[o].valid && deq_i[hold_q[o].port].valid && !deq_i[hold_q[o].port].discard;
    end

    always_comb begin
      hold_d[o]  = hold_q[o];
      count_d[o] = count_q[o];
      ptr_d[o]   = ptr_q[o];

      // Count and release
      if (counted) begin
        count_d[o] = count_q[o] + count_t'(1);
      end
      if (hold_q[o].valid && (!cand[hold_q[o].port] || (counted && 32'(count_q[o]) + 1 >= NUM_VLS)))
      begin
        hold_d[o]  = '0;
        count_d[o] = '0;
      end

      // Next holder
      if (!hold_d[o].valid && next_cand != '0) begin
        hold_d[o].valid = 1'b1;
        for (int unsigned i = 0; i < NUM_PORTS; i++) begin
          if (pick[i]) begin
            hold_d[o].port = port_t'(i);
            ptr_d[o] = (i == NUM_PORTS - 1) ? '0 : ptr_t'(i + 1);
          end
        end
      end
    end

    `GD_ASSERT(a_hold_ptr_in_range, 32'(ptr_q[o]) < NUM_PORTS)
    `GD_ASSERT(a_hold_count_bound, 32'(count_q[o]) < NUM_VLS)
    `GD_ASSERT(a_hold_taken_by_candidate,
               (hold_d[o].valid && hold_d[o] != hold_q[o]) |-> cand[hold_d[o].port])
    `GD_ASSERT(a_hold_ends_without_head,
               (hold_q[o].valid && !cand[hold_q[o].port]) |->
               (!hold_d[o].valid || hold_d[o].port != hold_q[o].port))
    `GD_ASSERT(a_hold_count_clear, !hold_q[o].valid |-> (count_q[o] == '0))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q  <= '0;
      count_q <= '0;
      ptr_q   <= '0;
    end else begin
      hold_q  <= hold_d;
      count_q <= count_d;
      ptr_q   <= ptr_d;
    end
  end

  assign hold_o = hold_q;

endmodule

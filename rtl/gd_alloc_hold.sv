// Holds on inputs and outputs between a grant and the end of its packet. A data packet of any
// length holds its input and outputs until done_i, and a discard holds only its input. done_i frees
// them for the matching of the same cycle, so a queue of one-cell packets can be granted every
// cycle while the read engine stays free to delay an issue.

`include "gd_assert.svh"

module gd_alloc_hold
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  accept_t [NUM_PORTS-1:0] accept_i,
    input  logic    [NUM_PORTS-1:0] done_i,
    output pmask_t                  in_free_o,
    output pmask_t                  out_free_o,
    output pmask_t                  out_last_o,
    output pmask_t                  busy_o,
    output deq_t    [NUM_PORTS-1:0] last_deq_o
);

  pmask_t                 in_hold_q;
  pmask_t                 in_hold_d;
  pmask_t [NUM_PORTS-1:0] conn_q;
  pmask_t [NUM_PORTS-1:0] conn_d;
  pmask_t                 out_hold_q;
  pmask_t                 out_hold_d;
  pmask_t                 out_last_q;
  pmask_t                 out_last_d;
  deq_t   [NUM_PORTS-1:0] last_deq_q;
  deq_t   [NUM_PORTS-1:0] last_deq_d;

  pmask_t                 in_ending;
  pmask_t                 out_ending;

  // Connections ending in this cycle
  always_comb begin
    out_ending = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      in_ending[i] = in_hold_q[i] && done_i[i];
      out_ending |= in_ending[i] ? conn_q[i] : '0;
    end
  end

  always_comb begin
    pmask_t taken;
    taken = '0;
    out_last_d = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      logic data;
      logic held;
      data = (accept_i[i].kind == ACC_UC) || (accept_i[i].kind == ACC_MC);
      held = (accept_i[i].kind == ACC_DISC) || data;
      in_hold_d[i] = in_hold_q[i];
      conn_d[i] = conn_q[i];
      if (in_ending[i]) begin
        in_hold_d[i] = 1'b0;
        conn_d[i] = '0;
      end
      if (held) begin
        in_hold_d[i] = 1'b1;
        conn_d[i] = data ? accept_i[i].mask : '0;
        taken |= conn_d[i];
      end
      if (data) begin
        out_last_d |= accept_i[i].mask;
      end
      last_deq_d[i].valid = accept_i[i].kind != ACC_NONE;
      last_deq_d[i].discard = accept_i[i].kind == ACC_DISC;
      last_deq_d[i].q = accept_i[i].q;
    end
    out_hold_d = (out_hold_q & ~out_ending) | taken;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_hold_q <= '0;
      conn_q <= '0;
      out_hold_q <= '0;
      out_last_q <= '0;
      last_deq_q <= '0;
    end else begin
      in_hold_q <= in_hold_d;
      conn_q <= conn_d;
      out_hold_q <= out_hold_d;
      out_last_q <= out_last_d;
      last_deq_q <= last_deq_d;
    end
  end

  assign in_free_o = ~in_hold_q | in_ending;
  assign out_free_o = ~out_hold_q | out_ending;
  assign out_last_o = out_last_q;
  assign busy_o = out_hold_q | out_last_q;
  assign last_deq_o = last_deq_q;

  // A done belongs to a held packet
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_check
    `GD_ASSERT(a_done_expected, done_i[i] |-> in_hold_q[i])
    `GD_ASSERT(a_no_grant_on_held_input, (accept_i[i].kind != ACC_NONE) |-> in_free_o[i])
    `GD_ASSERT(a_no_grant_on_held_output, ((accept_i[i].mask & ~out_free_o) == '0))
  end

  // Outputs held by one input at a time
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_owner
    for (genvar j = i + 1; j < NUM_PORTS; j++) begin : g_other
      `GD_ASSERT(a_output_single_owner, ((conn_q[i] & conn_q[j]) == '0))
    end
    `GD_ASSERT(a_conn_matches_hold, ((conn_q[i] & ~out_hold_q) == '0))
  end

endmodule

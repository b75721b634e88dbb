// Start and reconfiguration token requests to tx, the sent state of every output channel and the
// token gate for alloc. A port that is down at the start, or goes down while ACTIVE, is held out
// of service until IDLE and its output channels count as sent. A channel asks for its token once
// its mask test passes and its port's start token has gone, and keeps asking until tx sends it.

`include "gd_assert.svh"

module gd_reconf_token
  import gd_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic    [  VLCNT_W-1:0] active_vls_i,
    input  logic                    active_i,
    input  logic                    starting_i,
    input  logic                    complete_i,
    input  pmask_t                  link_up_i,
    input  chmask_t                 ready_i,
    input  logic                    ready_valid_i,
    input  pmask_t                  start_sent_i,
    input  vmask_t  [NUM_PORTS-1:0] tok_sent_i,
    output vmask_t  [NUM_PORTS-1:0] tok_req_o,
    output pmask_t                  start_req_o,
    output chmask_t                 gate_o,
    output pmask_t                  port_hold_o,
    output chmask_t                 out_done_o
);

  chmask_t tok_req_q;
  chmask_t tok_req_d;
  chmask_t sent_q;
  chmask_t sent_d;
  chmask_t gate_q;
  chmask_t gate_d;
  pmask_t  start_req_q;
  pmask_t  start_req_d;
  pmask_t  port_hold_q;
  pmask_t  port_hold_d;

  logic    running;
  logic    active_next;
  chmask_t inactive;
  chmask_t sent_now;
  chmask_t start_gone;
  chmask_t asked;

  assign running = active_i && !complete_i;
  assign active_next = starting_i || running;
  assign sent_now = chmask_t'(tok_sent_i);

  // Channel state per output
  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        inactive[o*NUM_VLS+v]   = !link_up_i[o] || port_hold_q[o] || (v >= active_vls_i);
        start_gone[o*NUM_VLS+v] = !start_req_q[o];
      end
    end
  end

  // Ports
  always_comb begin
    if (starting_i) begin
      start_req_d = link_up_i;
      port_hold_d = ~link_up_i;
    end else if (running) begin
      start_req_d = start_req_q & ~start_sent_i & link_up_i & ~port_hold_q;
      port_hold_d = port_hold_q | ~link_up_i;
    end else begin
      start_req_d = '0;
      port_hold_d = '0;
    end
  end

  // Token requests and sent state
  always_comb begin
    if (starting_i) begin
      sent_d = '0;
    end else begin
      sent_d = sent_q | (running ? sent_now : '0);
    end

    asked = ready_valid_i ? (ready_i & ~sent_q & start_gone) : '0;
    tok_req_d = running ? ((tok_req_q | asked) & ~inactive & ~sent_now) : '0;

    gate_d = active_next ? (sent_d | inactive) : '1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_req_q <= '0;
      sent_q <= '0;
      gate_q <= '1;
      start_req_q <= '0;
      port_hold_q <= '0;
    end else begin
      tok_req_q <= tok_req_d;
      sent_q <= sent_d;
      gate_q <= gate_d;
      start_req_q <= start_req_d;
      port_hold_q <= port_hold_d;
    end
  end

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      tok_req_o[o] = tok_req_q[o*NUM_VLS+:NUM_VLS];
    end
  end

  assign start_req_o = start_req_q;
  assign gate_o = gate_q;
  assign port_hold_o = port_hold_q;
  assign out_done_o = sent_q | inactive;

  // tx reports sent start and reconfiguration tokens from a register, so a request withdrawn in
  // the cycle before (its link just went down) can still see its report
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_port_check
    `GD_ASSERT(a_req_after_start_token, (tok_req_o[o] != '0) |-> !start_req_q[o])
    `GD_ASSERT(a_start_sent_requested, start_sent_i[o] |-> start_req_q[o] || $past(start_req_q[o]))
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_channel_check
    `GD_ASSERT(a_gate_after_sent, active_i && !sent_q[c] && !inactive[c] |-> !gate_q[c])
    `GD_ASSERT(a_tok_sent_requested, sent_now[c] |-> tok_req_q[c] || $past(tok_req_q[c]))
    `GD_ASSERT(a_req_held, tok_req_q[c] && running && !inactive[c] && !sent_now[c] |=> tok_req_q[c])
    `GD_ASSERT(a_req_only_active, tok_req_q[c] |-> active_i)
  end

endmodule

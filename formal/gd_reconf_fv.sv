// Formal harness of reconf: a legal environment built from free inputs, a shadow of the start
// table and the properties of token gating, completion and epoch state

`include "gd_fv.svh"

module gd_reconf_fv
  import gd_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic    [  VLCNT_W-1:0]   vls_i,
    input logic    [           31:0] wdog_limit_i,
    input chmask_t [   NUM_CH-1:0]   dep_mask_i,
    input start_t  [NUM_PORTS-1:0]   start_i,
    input start_t                    csr_start_i,
    input logic                      csr_swap_i,
    input start_t                    epoch_set_i,
    input chmask_t                   processed_i,
    input pmask_t                    link_up_i,
    input chmask_t                   tok_sent_i,
    input pmask_t                    start_sent_i
);

  localparam int unsigned WAIT_W = 3;

  // Environment state
  logic       [  VLCNT_W-1:0] vls_q;
  chmask_t    [   NUM_CH-1:0] dep_q;
  chmask_t                    proc_q;
  pmask_t                     link_q;

  // Unit under test
  cfg_t                       cfg;
  start_t     [NUM_PORTS-1:0] start;
  chmask_t                    tok_sent;
  pmask_t                     start_sent;
  rc_state_t                  state;
  logic                       swap;
  vmask_t     [NUM_PORTS-1:0] tok_req;
  chmask_t                    tok_req_flat;
  pmask_t                     start_req;
  chmask_t                    gate;
  pmask_t                     port_hold;
  rc_evt_t                    evt;
  chmask_t                    stuck_in;
  chmask_t                    stuck_out;

  // Shadow state
  start_t                     first;
  logic                       token_start;
  logic                       exp_start;
  logic                       exp_dup;
  logic                       exp_stale;
  logic                       exp_overlap;
  logic                       exp_dup_q;
  logic                       exp_stale_q;
  logic                       exp_overlap_q;
  logic                       running;
  logic                       model_active_q;
  logic                       model_bank_q;
  epoch_t                     model_cur_q;
  logic                       active_prev_q;
  logic                       done_seen_q;
  pmask_t                     link_at_start_q;
  pmask_t                     start_gone_q;
  chmask_t                    tok_done_q;
  chmask_t                    live;
  chmask_t                    mask_met;
  chmask_t                    out_closed;
  logic                       all_closed;
  logic       [   WAIT_W-1:0] done_wait_q;
  logic       [   WAIT_W-1:0] req_wait_q  [NUM_CH];

  // Configuration
  always_comb begin
    cfg             = '0;
    cfg.active_vls  = vls_q;
    cfg.wdog_limit  = wdog_limit_i;
  end

  // Start judged from the ports first, the register last, except that a reconfiguration token of
  // the next epoch starts an IDLE switch whatever else comes
  always_comb begin
    first = csr_start_i;
    token_start = 1'b0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (start[p].valid) begin
        first = start[p];
      end
      if (start[p].valid && start[p].token && (start[p].epoch == model_cur_q + epoch_t'(1))) begin
        token_start = 1'b1;
      end
    end
    exp_start   = !model_active_q && (token_start ||
        (first.valid && (first.epoch == model_cur_q + epoch_t'(1))));
    exp_dup     = first.valid && !exp_start && (model_active_q ?
        (first.epoch == model_cur_q + epoch_t'(1)) : (first.epoch == model_cur_q));
    exp_stale   = first.valid && !model_active_q && !exp_start && !exp_dup;
    exp_overlap = first.valid && model_active_q && !exp_dup;
  end

  assign running = model_active_q && !evt.done;

  // Ports and channels as the environment sees them
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      start[p].valid = start_i[p].valid && link_q[p];
      start[p].token = start_i[p].token;
      start[p].epoch = start_i[p].epoch;
      start_sent[p]  = start_sent_i[p] && start_req[p] && link_q[p];
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        live[p*NUM_VLS+v] = link_q[p] && !port_hold[p] && (v < 32'(vls_q));
        tok_req_flat[p*NUM_VLS+v] = tok_req[p][v];
        tok_sent[p*NUM_VLS+v] = tok_sent_i[p*NUM_VLS+v] && tok_req[p][v] && link_q[p];
      end
    end
    for (int unsigned c = 0; c < NUM_CH; c++) begin
      mask_met[c] = (dep_q[c] & ~proc_q) == '0;
    end
    out_closed = tok_done_q | ~live;
    all_closed = (&proc_q) && (&out_closed);
  end

  gd_reconf u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg),
      .dep_mask_i  (dep_q),
      .start_i     (start),
      .csr_start_i (csr_start_i),
      .csr_swap_i  (csr_swap_i),
      .epoch_set_i (epoch_set_i),
      .processed_i (proc_q),
      .link_up_i   (link_q),
      .tok_sent_i  (tok_sent),
      .start_sent_i(start_sent),
      .state_o     (state),
      .swap_o      (swap),
      .tok_req_o   (tok_req),
      .start_req_o (start_req),
      .gate_o      (gate),
      .port_hold_o (port_hold),
      .evt_o       (evt),
      .stuck_in_o  (stuck_in),
      .stuck_out_o (stuck_out)
  );

  // Environment. Masks and the VL count change only while IDLE, a processed channel stays
  // processed until the completion, and no link comes up while ACTIVE.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vls_q  <= VLCNT_W'(NUM_VLS);
      dep_q  <= '0;
      proc_q <= '0;
      link_q <= '0;
    end else begin
      if (!model_active_q && !exp_start && (vls_i != '0) && (32'(vls_i) <= NUM_VLS)) begin
        vls_q <= vls_i;
      end
      if (!model_active_q) begin
        dep_q <= dep_mask_i;
      end
      if (running || exp_start) begin
        proc_q <= proc_q | processed_i;
        link_q <= link_q & link_up_i;
      end else begin
        proc_q <= processed_i;
        link_q <= link_up_i;
      end
    end
  end

  // Shadow of the start table and of the sent state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_dup_q       <= 1'b0;
      exp_stale_q     <= 1'b0;
      exp_overlap_q   <= 1'b0;
      model_active_q  <= 1'b0;
      model_bank_q    <= 1'b0;
      model_cur_q     <= '0;
      active_prev_q   <= 1'b0;
      done_seen_q     <= 1'b0;
      link_at_start_q <= '0;
      start_gone_q    <= '0;
      tok_done_q      <= '0;
      done_wait_q     <= '0;
      for (int unsigned c = 0; c < NUM_CH; c++) begin
        req_wait_q[c] <= '0;
      end
    end else begin
      exp_dup_q     <= exp_dup;
      exp_stale_q   <= exp_stale;
      exp_overlap_q <= exp_overlap;
      active_prev_q <= state.active;

      if (evt.done) begin
        model_active_q <= 1'b0;
        model_cur_q    <= model_cur_q + epoch_t'(1);
        model_bank_q   <= !model_bank_q;
      end else if (!model_active_q) begin
        if (exp_start) begin
          model_active_q <= 1'b1;
        end else if (epoch_set_i.valid) begin
          model_cur_q <= epoch_set_i.epoch;
        end
        if (csr_swap_i) begin
          model_bank_q <= !model_bank_q;
        end
      end

      if (exp_start) begin
        done_seen_q     <= 1'b0;
        link_at_start_q <= link_q;
        start_gone_q    <= '0;
        tok_done_q      <= '0;
      end else begin
        done_seen_q  <= done_seen_q || evt.done;
        start_gone_q <= start_gone_q | (running ? start_sent : '0);
        tok_done_q   <= tok_done_q | (running ? tok_sent : '0);
      end

      // waiting times of the completion and of every token request
      if (running && all_closed) begin
        done_wait_q <= done_wait_q + WAIT_W'(1);
      end else begin
        done_wait_q <= '0;
      end
      for (int unsigned c = 0; c < NUM_CH; c++) begin
        if (running && live[c] && !tok_done_q[c] && mask_met[c] &&
            start_gone_q[c/NUM_VLS] && !tok_req_flat[c] && !exp_start) begin
          req_wait_q[c] <= req_wait_q[c] + WAIT_W'(1);
        end else begin
          req_wait_q[c] <= '0;
        end
      end
    end
  end

`ifdef FORMAL
  // Reset in the first cycle only
  logic reset_done_q = 1'b0;
  always_ff @(posedge clk_i) begin
    reset_done_q <= 1'b1;
  end
  m_reset: assume property (@(posedge clk_i) rst_ni == reset_done_q);
`endif

  // Epoch state and the start table
  `GD_FV_CHECK(a_target_follows_cur, 1'b1, state.target_epoch == state.cur_epoch + epoch_t'(1))
  `GD_FV_CHECK(a_state_matches, 1'b1,
               state.active == model_active_q && state.cur_epoch == model_cur_q &&
               state.cur_bank == model_bank_q)
  `GD_FV_CHECK(a_swap_when, 1'b1, swap == (evt.done || (csr_swap_i && !model_active_q)))
  `GD_FV_CHECK(a_start_events, 1'b1,
               evt.start_dup == exp_dup_q && evt.start_stale == exp_stale_q &&
               evt.start_overlap == exp_overlap_q)

  // Completion
  `GD_FV_CHECK(a_done_once, evt.done, model_active_q && !done_seen_q)
  `GD_FV_CHECK(a_done_when_closed, evt.done, all_closed)
  `GD_FV_CHECK(a_done_in_time, 1'b1, done_wait_q <= WAIT_W'(2))

  // Start tokens and held ports
  `GD_FV_CHECK(a_start_flood, state.active && !active_prev_q, start_req == link_at_start_q)
  `GD_FV_CHECK(a_start_req_active, start_req != '0, state.active)
  `GD_FV_CHECK(a_down_held, state.active, (port_hold & ~link_at_start_q) == (~link_at_start_q))
  `GD_FV_CHECK(a_idle_released, !state.active, port_hold == '0)

  // Token requests and the gate
  for (genvar c = 0; c < NUM_CH; c++) begin : g_channel
    `GD_FV_CHECK(a_req_mask_processed, tok_req_flat[c], mask_met[c])
    `GD_FV_CHECK(a_req_start_gone, tok_req_flat[c], start_gone_q[c/NUM_VLS])
    `GD_FV_CHECK(a_req_once, tok_req_flat[c], state.active && !tok_done_q[c])
    `GD_FV_CHECK(a_req_in_time, 1'b1, req_wait_q[c] <= WAIT_W'(2))
    `GD_FV_CHECK(a_gate_after_token, state.active && gate[c] && live[c], tok_done_q[c])
    `GD_FV_CHECK(a_gate_opens, state.active && tok_done_q[c], gate[c])
    `GD_FV_CHECK(a_gate_open_idle, !state.active, gate[c])
  end

endmodule

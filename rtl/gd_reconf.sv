// Token engine of the switch. A start makes it ACTIVE and floods start tokens, and each output
// channel then sends its reconfiguration token once every input channel of its dependency mask is
// processed, with new packets gated per output channel until then. When every channel is done
// the banks swap roles. A processed input reaches the token request two cycles later (input
// register, then the mask test into the request register).

`include "gd_assert.svh"

module gd_reconf
  import gd_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Only the VL count and the watchdog limit are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                        cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  chmask_t   [     NUM_CH-1:0] dep_mask_i,
    input  start_t    [  NUM_PORTS-1:0] start_i,
    input  start_t                      csr_start_i,
    input  logic                        csr_swap_i,
    input  start_t                      epoch_set_i,
    input  vmask_t    [  NUM_PORTS-1:0] processed_i,
    input  pmask_t                      link_up_i,
    input  vmask_t    [  NUM_PORTS-1:0] tok_sent_i,
    input  pmask_t                      start_sent_i,
    output rc_state_t                   state_o,
    output logic      [BANK_COPIES-1:0] bank_o,
    output logic                        swap_o,
    output vmask_t    [  NUM_PORTS-1:0] tok_req_o,
    output pmask_t                      start_req_o,
    output chmask_t                     gate_o,
    output pmask_t                      port_hold_o,
    output rc_evt_t                     evt_o,
    output chmask_t                     stuck_in_o,
    output chmask_t                     stuck_out_o
);

  rc_state_t state;
  logic      starting;
  logic      complete;
  logic      sample;
  chmask_t   processed;
  logic      processed_valid;
  chmask_t   ready;
  logic      ready_valid;
  chmask_t   out_done;

  gd_reconf_start u_start (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .csr_start_i  (csr_start_i),
      .csr_swap_i   (csr_swap_i),
      .epoch_set_i  (epoch_set_i),
      .complete_i   (complete),
      .state_o      (state),
      .bank_o       (bank_o),
      .starting_o   (starting),
      .swap_o       (swap_o),
      .evt_dup_o    (evt_o.start_dup),
      .evt_stale_o  (evt_o.start_stale),
      .evt_overlap_o(evt_o.start_overlap)
  );

  // Samples taken in the start cycle and while ACTIVE, up to the completion
  assign sample = starting || (state.active && !complete);

  gd_reconf_mask u_mask (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .dep_mask_i       (dep_mask_i),
      .processed_i      (processed_i),
      .sample_i         (sample),
      .processed_o      (processed),
      .processed_valid_o(processed_valid),
      .ready_o          (ready),
      .ready_valid_o    (ready_valid)
  );

  gd_reconf_token u_token (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .active_vls_i (cfg_i.active_vls),
      .active_i     (state.active),
      .starting_i   (starting),
      .complete_i   (complete),
      .link_up_i    (link_up_i),
      .ready_i      (ready),
      .ready_valid_i(ready_valid),
      .start_sent_i (start_sent_i),
      .tok_sent_i   (tok_sent_i),
      .tok_req_o    (tok_req_o),
      .start_req_o  (start_req_o),
      .gate_o       (gate_o),
      .port_hold_o  (port_hold_o),
      .out_done_o   (out_done)
  );

  gd_reconf_done u_done (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wdog_limit_i     (cfg_i.wdog_limit),
      .active_i         (state.active),
      .starting_i       (starting),
      .processed_i      (processed),
      .processed_valid_i(processed_valid),
      .out_done_i       (out_done),
      .complete_o       (complete),
      .evt_watchdog_o   (evt_o.watchdog),
      .stuck_in_o       (stuck_in_o),
      .stuck_out_o      (stuck_out_o)
  );

  assign evt_o.done = complete;
  assign state_o = state;

  // Token requests against the unit inputs
  for (genvar c = 0; c < NUM_CH; c++) begin : g_mask_check
    `GD_ASSERT(
        a_req_masked_processed,
        tok_req_o[c/NUM_VLS][c%NUM_VLS] |-> ((dep_mask_i[c] & ~chmask_t'(processed_i)) == '0))
  end

endmodule

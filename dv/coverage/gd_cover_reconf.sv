// Test plan cover points of the token engine, bound into gd_reconf for coverage builds only

module gd_cover_reconf
  import gd_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input cfg_t                           cfg_i,
    input chmask_t    [   NUM_CH-1:0]     dep_mask_i,
    input start_t     [NUM_PORTS-1:0]     start_i,
    input start_t                         csr_start_i,
    input pmask_t                         link_up_i,
    input vmask_t     [NUM_PORTS-1:0]     tok_sent_i,
    input pmask_t                         start_sent_i,
    input rc_state_t                      state_o,
    input logic                           swap_o,
    input pmask_t                         port_hold_o,
    input rc_evt_t                        evt_o
);

  logic [NUM_PORTS-1:0] port_start;
  logic token_empty_mask;
  pmask_t link_up_q;

  always_comb begin
    token_empty_mask = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_start[p] = start_i[p].valid;
      for (int v = 0; v < NUM_VLS; v++) begin
        token_empty_mask |= state_o.active && tok_sent_i[p][v] && link_up_i[p] &&
            v < int'(cfg_i.active_vls) && dep_mask_i[p*NUM_VLS+v] == '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    link_up_q <= link_up_i;
  end

  // Starts
  c_start_register: cover property (@(posedge clk_i) disable iff (!rst_ni)
      !state_o.active && csr_start_i.valid &&
      csr_start_i.epoch == state_o.cur_epoch + epoch_t'(1) && port_start == '0);
  c_start_two_ports: cover property (@(posedge clk_i) disable iff (!rst_ni)
      $countones(port_start) > 1);
  c_start_port_and_register: cover property (@(posedge clk_i) disable iff (!rst_ni)
      port_start != '0 && csr_start_i.valid);
  c_start_duplicate: cover property (@(posedge clk_i) disable iff (!rst_ni) evt_o.start_dup);
  c_start_stale: cover property (@(posedge clk_i) disable iff (!rst_ni) evt_o.start_stale);
  c_start_overlap: cover property (@(posedge clk_i) disable iff (!rst_ni) evt_o.start_overlap);

  // Tokens
  c_start_token_sent: cover property (@(posedge clk_i) disable iff (!rst_ni) start_sent_i != '0);
  c_token_sent: cover property (@(posedge clk_i) disable iff (!rst_ni) tok_sent_i != '0);
  c_token_empty_mask: cover property (@(posedge clk_i) disable iff (!rst_ni) token_empty_mask);

  // Links while ACTIVE
  c_link_down_active: cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_o.active && (link_up_q & ~link_up_i) != '0);
  c_port_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_o.active && port_hold_o != '0);

  // Completion, watchdog and bank swaps
  c_reconf_done: cover property (@(posedge clk_i) disable iff (!rst_ni) evt_o.done);
  c_watchdog: cover property (@(posedge clk_i) disable iff (!rst_ni) evt_o.watchdog);
  c_swap_completion: cover property (@(posedge clk_i) disable iff (!rst_ni) swap_o && state_o.active);
  c_swap_register: cover property (@(posedge clk_i) disable iff (!rst_ni) swap_o && !state_o.active);

endmodule

bind gd_reconf gd_cover_reconf u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cfg_i       (cfg_i),
    .dep_mask_i  (dep_mask_i),
    .start_i     (start_i),
    .csr_start_i (csr_start_i),
    .link_up_i   (link_up_i),
    .tok_sent_i  (tok_sent_i),
    .start_sent_i(start_sent_i),
    .state_o     (state_o),
    .swap_o      (swap_o),
    .port_hold_o (port_hold_o),
    .evt_o       (evt_o)
);

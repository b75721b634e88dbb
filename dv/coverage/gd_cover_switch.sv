// Test plan cover points of the switch, bound into gd_switch for coverage builds only

module gd_cover_switch
  import gd_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           rst_n,
    input flit_t      [NUM_PORTS-1:0]     rx_flit_i,
    input credit_t    [NUM_PORTS-1:0]     rx_credit_o,
    input flit_t      [NUM_PORTS-1:0]     tx_flit_o,
    input logic                           s_axi_awvalid_i,
    input logic                           s_axi_arvalid_i,
    input cause_vec_t [NUM_PORTS-1:0]     cause,
    input rc_state_t                      rc_state,
    input start_t                         csr_start,
    input start_t     [NUM_PORTS-1:0]     rx_start,
    input hp_t        [NUM_PORTS-1:0]     hp,
    input grant_t     [NUM_PORTS-1:0]     grant,
    input logic       [NUM_PORTS-1:0]     read_take,
    input pmask_t                         out_busy,
    input vmask_t     [NUM_PORTS-1:0]     tok_req
);

  cause_vec_t cause_any;
  logic [NUM_PORTS-1:0] port_start;
  logic [NUM_PORTS-1:0] token_start;
  logic next_epoch_start;
  logic granted_new;
  logic granted_new_mc;
  logic granted_mc;
  logic token_behind_packet;
  logic [NUM_PORTS-1:0] credit_reserve;
  logic [NUM_PORTS-1:0] credit_pool;
  logic [NUM_PORTS-1:0] credit_token;
  logic rst_ni_q;
  logic traffic;

  always_comb begin
    cause_any = '0;
    traffic = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cause_any |= cause[p];
      port_start[p] = rx_start[p].valid;
      token_start[p] = rx_start[p].valid && hp[p].valid && hp[p].what == HP_TOKEN;
      credit_reserve[p] = rx_credit_o[p].valid && rx_credit_o[p].op == CR_RESERVE;
      credit_pool[p] = rx_credit_o[p].valid && rx_credit_o[p].op == CR_POOL;
      credit_token[p] = rx_credit_o[p].valid && rx_credit_o[p].op == CR_RETURN &&
          rx_credit_o[p].token;
      traffic |= rx_flit_i[p].valid || tx_flit_o[p].valid;
    end
  end

  assign next_epoch_start = !rc_state.active &&
      (csr_start.valid && csr_start.epoch == rc_state.cur_epoch + epoch_t'(1) ||
       port_start != '0);

  // Grants the read engines take, by function and copy count
  always_comb begin
    granted_new = 1'b0;
    granted_new_mc = 1'b0;
    granted_mc = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (read_take[p] && !grant[p].discard) begin
        granted_mc |= $countones(grant[p].mask) > 1;
        if (rc_state.active && grant[p].bank != rc_state.cur_bank) begin
          granted_new = 1'b1;
          granted_new_mc |= $countones(grant[p].mask) > 1;
        end
      end
    end
  end

  // Token requests against outputs still sending
  always_comb begin
    token_behind_packet = 1'b0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      token_behind_packet |= rc_state.active && tok_req[o] != '0 && out_busy[o];
    end
  end

  always_ff @(posedge clk_i) begin
    rst_ni_q <= rst_ni;
  end

  // Drop and error causes
  c_cause_mtu: cover property (@(posedge clk_i) disable iff (!rst_n) cause_any[CAUSE_MTU]);
  c_cause_early_eop: cover property (@(posedge clk_i) disable iff (!rst_n) cause_any[CAUSE_EARLY_EOP]);
  c_cause_late_eop: cover property (@(posedge clk_i) disable iff (!rst_n) cause_any[CAUSE_LATE_EOP]);
  c_cause_link_trunc: cover property (@(posedge clk_i) disable iff (!rst_n) cause_any[CAUSE_LINK_TRUNC]);
  c_cause_no_route: cover property (@(posedge clk_i) disable iff (!rst_n) cause_any[CAUSE_NO_ROUTE]);
  c_cause_faulty: cover property (@(posedge clk_i) disable iff (!rst_n) cause_any[CAUSE_FAULTY]);
  c_cause_dead_out: cover property (@(posedge clk_i) disable iff (!rst_n) cause_any[CAUSE_DEAD_OUT]);
  c_cause_hoq: cover property (@(posedge clk_i) disable iff (!rst_n) cause_any[CAUSE_HOQ]);
  c_cause_token_epoch: cover property (@(posedge clk_i) disable iff (!rst_n) cause_any[CAUSE_TOKEN_EPOCH]);
  c_cause_late_old: cover property (@(posedge clk_i) disable iff (!rst_n) cause_any[CAUSE_LATE_OLD]);
  c_cause_epoch_mismatch: cover property (@(posedge clk_i) disable iff (!rst_n) cause_any[CAUSE_EPOCH_MISMATCH]);
  c_cause_overrun: cover property (@(posedge clk_i) disable iff (!rst_n) cause_any[CAUSE_OVERRUN]);

  // Reconfiguration starts
  c_start_token: cover property (@(posedge clk_i) disable iff (!rst_n)
      next_epoch_start && (port_start & ~token_start) != '0);
  c_start_reconf_token: cover property (@(posedge clk_i) disable iff (!rst_n)
      next_epoch_start && token_start != '0);

  // Tokens and the gate
  c_token_behind_packet: cover property (@(posedge clk_i) disable iff (!rst_n) token_behind_packet);
  c_new_packet_after_token: cover property (@(posedge clk_i) disable iff (!rst_n) granted_new);
  c_new_multicast_after_tokens: cover property (@(posedge clk_i) disable iff (!rst_n) granted_new_mc);
  c_multicast_grant: cover property (@(posedge clk_i) disable iff (!rst_n) granted_mc);

  // Credit advertisement
  c_credit_reserve: cover property (@(posedge clk_i) disable iff (!rst_n) credit_reserve != '0);
  c_credit_pool: cover property (@(posedge clk_i) disable iff (!rst_n) credit_pool != '0);
  c_credit_token_return: cover property (@(posedge clk_i) disable iff (!rst_n) credit_token != '0);

  // Reset under traffic and the first cycle after it; these watch the reset pin itself
  c_reset_in_traffic: cover property (@(posedge clk_i) rst_ni_q && !rst_ni && traffic);
  c_access_after_reset: cover property (@(posedge clk_i)
      rst_ni && !rst_ni_q && (s_axi_awvalid_i || s_axi_arvalid_i));

endmodule

bind gd_switch gd_cover_switch u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rst_n          (rst_n),
    .rx_flit_i      (rx_flit_i),
    .rx_credit_o    (rx_credit_o),
    .tx_flit_o      (tx_flit_o),
    .s_axi_awvalid_i(s_axi_awvalid_i),
    .s_axi_arvalid_i(s_axi_arvalid_i),
    .cause          (cause),
    .rc_state       (rc_state),
    .csr_start      (csr_start),
    .rx_start       (rx_start),
    .hp             (hp),
    .grant          (grant),
    .read_take      (read_take),
    .out_busy       (out_busy),
    .tok_req        (tok_req)
);

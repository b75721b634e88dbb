// Gaida-SW top level. Every packet is stored once in the buffer of its input port and moved
// by a packet-granular allocator through a pipelined crossbar. The routing function is
// replaced under traffic by the token method, with reconf driving the gates in alloc and the
// token insertion in tx.

`include "gd_assert.svh"

module gd_switch
  import gd_pkg::*;
  import gd_alloc_pkg::*;
#(
    parameter int unsigned AXI_ADDR_W = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Link side, one entry per port
    input  flit_t   [NUM_PORTS-1:0] rx_flit_i,
    output credit_t [NUM_PORTS-1:0] rx_credit_o,
    output flit_t   [NUM_PORTS-1:0] tx_flit_o,
    input  logic    [NUM_PORTS-1:0] tx_ready_i,
    input  credit_t [NUM_PORTS-1:0] tx_credit_i,
    input  logic    [NUM_PORTS-1:0] link_up_i,
    output logic    [NUM_PORTS-1:0] port_en_o,

    // AXI4-Lite register port
    input  logic                  s_axi_awvalid_i,
    output logic                  s_axi_awready_o,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [           2:0] s_axi_awprot_i,
    input  logic                  s_axi_wvalid_i,
    output logic                  s_axi_wready_o,
    input  logic [          31:0] s_axi_wdata_i,
    input  logic [           3:0] s_axi_wstrb_i,
    output logic                  s_axi_bvalid_o,
    input  logic                  s_axi_bready_i,
    output logic [           1:0] s_axi_bresp_o,
    input  logic                  s_axi_arvalid_i,
    output logic                  s_axi_arready_o,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [           2:0] s_axi_arprot_i,
    output logic                  s_axi_rvalid_o,
    input  logic                  s_axi_rready_i,
    output logic [          31:0] s_axi_rdata_o,
    output logic [           1:0] s_axi_rresp_o,

    output logic irq_o
);

  logic rst_n;

  // Configuration and reconfiguration state
  cfg_t cfg;
  sl2vl_t sl2vl;
  chmask_t [NUM_CH-1:0] dep_mask;
  rc_state_t rc_state;
  logic [BANK_COPIES-1:0] rc_bank;
  rc_state_t [NUM_PORTS-1:0] rc_port;
  rc_state_t rc_csr;
  logic rc_swap;
  start_t csr_start;
  start_t epoch_set;
  logic csr_swap;
  rc_evt_t rc_evt;
  chmask_t stuck_in;
  chmask_t stuck_out;
  tbl_req_t tbl_req;
  // Every route replica answers table reads, and csr listens to replica 0 only
  /* verilator lint_off UNUSEDSIGNAL */
  tbl_rsp_t [NUM_PORTS-1:0] tbl_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  // Per-port wiring
  wr_t [NUM_PORTS-1:0] ib_wr;
  ret_t [NUM_PORTS-1:0] rx_ret;
  units_t [NUM_PORTS-1:0][NUM_VLS-1:0] rx_room;
  units_t [NUM_PORTS-1:0][NUM_VLS-1:0] rx_spare;
  hp_t [NUM_PORTS-1:0] hp;
  start_t [NUM_PORTS-1:0] rx_start;
  cnt_evt_t [NUM_PORTS-1:0] cnt_in;
  cnt_evt_t [NUM_PORTS-1:0] cnt_out;
  rt_t [NUM_PORTS-1:0] rt;
  rt_t [NUM_PORTS-1:0] rt_filtered;
  hcell_t [NUM_PORTS-1:0] ib_hcell;
  depart_t [NUM_PORTS-1:0] ib_depart;
  qhead_t [NUM_PORTS-1:0][NUM_Q-1:0] voq_head;
  qhead_t [NUM_PORTS-1:0][NUM_Q-1:0] voq_next;
  logic [NUM_PORTS-1:0][NUM_Q-1:0] hoq_discard;
  logic [NUM_PORTS-1:0][NUM_Q-1:0] hol_wait;
  logic [NUM_PORTS-1:0][NUM_Q-1:0] starve;
  vmask_t [NUM_PORTS-1:0] processed;
  vmask_t [NUM_PORTS-1:0] tok_ret;
  vmask_t [NUM_PORTS-1:0] rx_tok_take;
  vmask_t [NUM_PORTS-1:0] rx_tok_ret;
  grant_t [NUM_PORTS-1:0] grant;
  alloc_grant_t [NUM_PORTS-1:0] alloc_grant;
  desc_t [NUM_PORTS-1:0] grant_desc;
  deq_t [NUM_PORTS-1:0] deq;
  deq_t [NUM_PORTS-1:0] voq_pop;
  logic [NUM_PORTS-1:0] grant_keep;
  vmask_t [NUM_PORTS-1:0] voq_sent;
  vmask_t [NUM_PORTS-1:0] drop_trim;
  pmask_t [NUM_PORTS-1:0] voq_dead;
  logic [NUM_PORTS-1:0] rd_done;
  pmask_t [NUM_PORTS-1:0] rd_serv;
  rd_flit_t [NUM_PORTS-1:0] rd_flit;
  rd_issue_t [NUM_PORTS-1:0] rd_issue;
  xb_flit_t [NUM_PORTS-1:0] xb_flit;
  xb_issue_t [NUM_PORTS-1:0] xb_issue;
  pmask_t tx_dead_link;
  pmask_t tx_room;
  units_t [NUM_PORTS-1:0][NUM_VLS-1:0] tx_avail;
  flits_t [NUM_PORTS-1:0][NUM_VLS-1:0] tx_reach;
  debit_t [NUM_PORTS-1:0] debit;
  pmask_t debit_free;
  pmask_t slot_busy;
  pmask_t late_old;
  pmask_t out_busy;
  logic [NUM_PORTS-1:0][1:0] occupancy;
  avail_t [NUM_PORTS-1:0][NUM_VLS-1:0] alloc_avail;

  // Between the request stages and alloc
  uc_req_t [NUM_PORTS-1:0][NUM_PORTS-1:0] uc_req;
  mc_ask_t [NUM_PORTS-1:0] mc_req;
  disc_req_t [NUM_PORTS-1:0] disc_req;
  vmask_t [NUM_PORTS-1:0][NUM_PORTS-1:0] vl_req;
  pmask_t [NUM_PORTS-1:0] req_starve;
  uc_short_t [NUM_PORTS-1:0] req_short;
  mc_cand_t [NUM_PORTS-1:0] mc_cand;
  pmask_t [NUM_PORTS-1:0] uc_mark;
  pmask_t [NUM_PORTS-1:0] uc_old_mark;
  pmask_t mc_mark;
  pmask_t mc_old_mark;
  pmask_t [NUM_PORTS-1:0] wanted;
  seen_t [NUM_PORTS-1:0][NUM_VLS-1:0] alloc_credit;
  pmask_t alloc_up;
  vl_t [NUM_PORTS-1:0] chosen_vl;
  uc_hold_t [NUM_PORTS-1:0] uc_hold;
  mc_res_t mc_res;
  slot_t res_ptr;
  mc_pend_t mc_pend;
  vmask_t [NUM_PORTS-1:0] tok_req;
  vmask_t [NUM_PORTS-1:0] tok_sent;
  pmask_t start_req;
  pmask_t start_sent;
  chmask_t tok_gate;
  pmask_t port_hold;
  cause_vec_t [NUM_PORTS-1:0] rx_cause;
  cause_vec_t [NUM_PORTS-1:0] drop_cause;
  cause_vec_t [NUM_PORTS-1:0] ib_cause;
  cause_vec_t [NUM_PORTS-1:0] cause;
  logic [NUM_PORTS-1:0] route_init_done;
  logic [NUM_PORTS-1:0] ibuf_init_done;
  logic init_done;
  empty_t unit_empty;

  gd_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  assign init_done = &route_init_done & &ibuf_init_done;

  // csr takes the end of the sweep a cycle late, which holds only while it never falls again
  `GD_ASSERT(a_init_done_stays, init_done |=> init_done)

  // Input side, one slice per port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in

    // Reconfiguration state with this port's copy of the bank
    assign rc_port[p] = '{
            active: rc_state.active,
            cur_bank: rc_bank[p],
            cur_epoch: rc_state.cur_epoch,
            target_epoch: rc_state.target_epoch
        };

    gd_rx u_rx (
        .clk_i     (clk_i),
        .rst_ni    (rst_n),
        .cfg_i     (cfg),
        .rc_i      (rc_port[p]),
        .flit_i    (rx_flit_i[p]),
        .link_up_i (link_up_i[p]),
        .room_i    (rx_room[p]),
        .spare_i   (rx_spare[p]),
        .wr_o      (ib_wr[p]),
        .ret_o     (rx_ret[p]),
        .hp_o      (hp[p]),
        .start_o   (rx_start[p]),
        .tok_take_o(rx_tok_take[p]),
        .tok_ret_o (rx_tok_ret[p]),
        .cnt_o     (cnt_in[p]),
        .cause_o   (rx_cause[p]),
        .empty_o   (unit_empty.rx[p])
    );

    gd_route #(
        .PORT_INDEX(p)
    ) u_route (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .cfg_i      (cfg),
        .rc_i       (rc_port[p]),
        .swap_i     (rc_swap),
        .occupancy_i(occupancy),
        .up_i       (alloc_up),
        .sl2vl_i    (sl2vl),
        .tbl_i      (tbl_req),
        .tbl_o      (tbl_rsp[p]),
        .hp_i       (hp[p]),
        .rt_o       (rt[p]),
        .init_done_o(route_init_done[p])
    );

    gd_drop u_drop (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .cfg_i        (cfg),
        .rc_i         (rc_port[p]),
        .out_up_i     (link_up_i),
        .rt_i         (rt[p]),
        .rt_o         (rt_filtered[p]),
        .head_i       (voq_head[p]),
        .next_i       (voq_next[p]),
        .deq_i        (voq_pop[p]),
        .hol_wait_i   (hol_wait[p]),
        .sent_i       (voq_sent[p]),
        .hoq_discard_o(hoq_discard[p]),
        .trim_o       (drop_trim[p]),
        .starve_o     (starve[p]),
        .cause_o      (drop_cause[p])
    );

    gd_voq #(
        .PORT_INDEX(p)
    ) u_voq (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .cfg_i        (cfg),
        .rc_i         (rc_port[p]),
        .swap_i       (rc_swap),
        .rt_i         (rt_filtered[p]),
        .hcell_i      (ib_hcell[p]),
        .deq_i        (deq[p]),
        .depart_i     (ib_depart[p]),
        .pop_o        (voq_pop[p]),
        .head_o       (voq_head[p]),
        .next_o       (voq_next[p]),
        .processed_o  (processed[p]),
        .tok_ret_o    (tok_ret[p]),
        .sl2vl_i      (sl2vl),
        .tok_gate_i   (tok_gate),
        .hoq_discard_i(hoq_discard[p]),
        .starve_i     (starve[p]),
        .credit_i     (alloc_credit),
        .debit_i      (debit),
        .debit_free_i (debit_free),
        .slot_busy_i  (slot_busy),
        .up_i         (alloc_up),
        .chosen_vl_i  (chosen_vl),
        .hold_i       (uc_hold),
        .reach_i      (tx_reach),
        .res_i        (mc_res),
        .res_ptr_i    (res_ptr),
        .pend_i       (mc_pend),
        .uc_req_o     (uc_req[p]),
        .mc_req_o     (mc_req[p]),
        .disc_req_o   (disc_req[p]),
        .vl_req_o     (vl_req[p]),
        .starve_o     (req_starve[p]),
        .short_o      (req_short[p]),
        .mc_cand_o    (mc_cand[p]),
        .uc_mark_o    (uc_mark[p]),
        .uc_old_mark_o(uc_old_mark[p]),
        .mc_mark_o    (mc_mark[p]),
        .mc_old_mark_o(mc_old_mark[p]),
        .wanted_o     (wanted[p]),
        .hol_wait_o   (hol_wait[p]),
        .grant_desc_o (grant_desc[p]),
        .grant_keep_o (grant_keep[p]),
        .grant_mask_i (alloc_grant[p].mask),
        .sent_o       (voq_sent[p]),
        .trim_i       (drop_trim[p]),
        .dead_o       (voq_dead[p]),
        .empty_o      (unit_empty.voq[p])
    );

    // Read engine grant, the descriptor from this input's voq
    always_comb begin
      grant[p]         = '0;
      grant[p].valid   = alloc_grant[p].valid;
      grant[p].discard = alloc_grant[p].discard;
      grant[p].keep    = grant_keep[p];
      grant[p].mask    = alloc_grant[p].mask;
      grant[p].hcell   = grant_desc[p].hcell;
      grant[p].length  = grant_desc[p].length;
      grant[p].vl      = grant_desc[p].vl;
      grant[p].bank    = grant_desc[p].bank;
    end

    for (genvar v = 0; v < NUM_VLS; v++) begin : g_avail
      assign alloc_avail[p][v] = avail_clamp(tx_avail[p][v]);
    end

    gd_ibuf u_ibuf (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .cfg_i      (cfg),
        .link_up_i  (link_up_i[p]),
        .wr_i       (ib_wr[p]),
        .ret_i      (rx_ret[p]),
        .cnt_i      (cnt_in[p]),
        .tok_take_i (rx_tok_take[p]),
        .tok_ret_i  (tok_ret[p] | rx_tok_ret[p]),
        .hcell_o    (ib_hcell[p]),
        .grant_i    (grant[p]),
        .peer_serv_i(rd_serv),
        .peer_done_i(rd_done),
        .room_i     (tx_room),
        .rd_o       (rd_flit[p]),
        .issue_o    (rd_issue[p]),
        .done_o     (rd_done[p]),
        .serv_o     (rd_serv[p]),
        .depart_o   (ib_depart[p]),
        .credit_o   (rx_credit_o[p]),
        .cause_o    (ib_cause[p]),
        .room_o     (rx_room[p]),
        .spare_o    (rx_spare[p]),
        .init_done_o(ibuf_init_done[p]),
        .empty_o    (unit_empty.ibuf[p])
    );

    assign cause[p] = rx_cause[p] | drop_cause[p] | ib_cause[p] |
        (cause_vec_t'(late_old[p]) << CAUSE_LATE_OLD) |
        (cause_vec_t'(tx_dead_link[p]) << CAUSE_DEAD_LINK);
  end

  gd_alloc u_alloc (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .vl_high_i    (cfg.vl_high),
      .vl_weight_i  (cfg.vl_weight),
      .high_limit_i (cfg.high_limit),
      .rc_active_i  (rc_state.active),
      .cur_bank_i   (rc_state.cur_bank),
      .avail_i      (alloc_avail),
      .room_i       (tx_room),
      .out_up_i     (link_up_i),
      .tok_gate_i   (tok_gate),
      .tok_hold_i   ('0),
      .done_i       (rd_done),
      .uc_req_i     (uc_req),
      .mc_req_i     (mc_req),
      .disc_req_i   (disc_req),
      .vl_req_i     (vl_req),
      .starve_i     (req_starve),
      .short_i      (req_short),
      .mc_cand_i    (mc_cand),
      .uc_mark_i    (uc_mark),
      .uc_old_mark_i(uc_old_mark),
      .mc_mark_i    (mc_mark),
      .mc_old_mark_i(mc_old_mark),
      .wanted_i     (wanted),
      .credit_o     (alloc_credit),
      .up_o         (alloc_up),
      .chosen_vl_o  (chosen_vl),
      .hold_o       (uc_hold),
      .res_o        (mc_res),
      .res_ptr_o    (res_ptr),
      .pend_o       (mc_pend),
      .grant_o      (alloc_grant),
      .deq_o        (deq),
      .debit_o      (debit),
      .debit_free_o (debit_free),
      .busy_o       (out_busy),
      .slot_busy_o  (slot_busy),
      .occupancy_o  (occupancy),
      .late_old_o   (late_old)
  );

  gd_xbar u_xbar (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .rd_i   (rd_flit),
      .issue_i(rd_issue),
      .flit_o (xb_flit),
      .issue_o(xb_issue),
      .empty_o(unit_empty.xbar)
  );

  // Output side, one slice per port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_out
    gd_tx u_tx (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .cfg_i       (cfg),
        .port_en_i   (cfg.port_en[p] & init_done),
        .hold_i      (port_hold[p]),
        .sl2vl_i     ({sl2vl[1][p], sl2vl[0][p]}),
        .epoch_i     (rc_state.target_epoch),
        .flit_i      (xb_flit[p]),
        .issue_i     (xb_issue[p]),
        .room_o      (tx_room[p]),
        .debit_i     (debit[p]),
        .held_i      (uc_hold[p].valid && uc_hold[p].credit && uc_hold[p].room),
        .held_vl_i   (uc_hold[p].vl),
        .avail_o     (tx_avail[p]),
        .reach_o     (tx_reach[p]),
        .tok_req_i   (tok_req[p]),
        .tok_sent_o  (tok_sent[p]),
        .start_req_i (start_req[p]),
        .start_sent_o(start_sent[p]),
        .link_up_i   (link_up_i[p]),
        .tx_ready_i  (tx_ready_i[p]),
        .tx_credit_i (tx_credit_i[p]),
        .tx_flit_o   (tx_flit_o[p]),
        .port_en_o   (port_en_o[p]),
        .dead_link_o (tx_dead_link[p]),
        .cnt_o       (cnt_out[p]),
        .empty_o     (unit_empty.tx[p])
    );
  end

  gd_reconf u_reconf (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .dep_mask_i  (dep_mask),
      .start_i     (rx_start),
      .csr_start_i (csr_start),
      .csr_swap_i  (csr_swap),
      .epoch_set_i (epoch_set),
      .processed_i (processed),
      .link_up_i   (link_up_i),
      .tok_sent_i  (tok_sent),
      .start_sent_i(start_sent),
      .state_o     (rc_state),
      .bank_o      (rc_bank),
      .swap_o      (rc_swap),
      .tok_req_o   (tok_req),
      .start_req_o (start_req),
      .gate_o      (tok_gate),
      .port_hold_o (port_hold),
      .evt_o       (rc_evt),
      .stuck_in_o  (stuck_in),
      .stuck_out_o (stuck_out)
  );

  assign rc_csr = '{
          active: rc_state.active,
          cur_bank: rc_bank[BANK_CSR],
          cur_epoch: rc_state.cur_epoch,
          target_epoch: rc_state.target_epoch
      };

  gd_csr #(
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_csr (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_awprot_i (s_axi_awprot_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_arprot_i (s_axi_arprot_i),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .irq_o          (irq_o),
      .init_done_i    (init_done),
      .empty_i        (unit_empty),
      .link_up_i      (link_up_i),
      .cfg_o          (cfg),
      .sl2vl_o        (sl2vl),
      .dep_mask_o     (dep_mask),
      .tbl_o          (tbl_req),
      .tbl_i          (tbl_rsp[0]),
      .start_o        (csr_start),
      .epoch_set_o    (epoch_set),
      .swap_o         (csr_swap),
      .rc_i           (rc_csr),
      .rc_evt_i       (rc_evt),
      .stuck_in_i     (stuck_in),
      .stuck_out_i    (stuck_out),
      .cnt_in_i       (cnt_in),
      .cnt_out_i      (cnt_out),
      .cause_i        (cause),
      .dead_i         (voq_dead)
  );

  // tx tags each issued flit with the output VL of its packet's debit, which holds only while
  // issues to an output come from the packets that hold it. The crossbar hands each issue on a
  // cycle late.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    `GD_ASSERT(a_issue_in_connection, xb_issue[p].valid |-> $past(out_busy[p]))
  end

`ifndef SYNTHESIS
  // The read engines and the allocator each take a pending grant by the same rule, from the same
  // registers and done_o, and must agree in every cycle. The testbenches count the grants that the
  // read engines take from read_take.
  logic [NUM_PORTS-1:0] read_take;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_take
    assign read_take[p] = g_in[p].u_ibuf.u_read.take;
  end

  `GD_ASSERT(a_takes_agree, read_take == u_alloc.u_hold.take)
`endif

endmodule

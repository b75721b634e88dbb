// Control and status registers. The AXI4-Lite slave hands each access to four blocks (register
// file, table port, interrupt, counters) that decode their own addresses. A write gets SLVERR
// when its strobes are partial, when no block claims its address, or when the claiming block
// refuses it. A read gets SLVERR when no block claims its address.

`include "gd_assert.svh"

module gd_csr
  import gd_pkg::*;
  import gd_csr_pkg::*;
#(
    parameter int unsigned AXI_ADDR_W = 16
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        s_axi_awvalid_i,
    output logic                        s_axi_awready_o,
    input  logic       [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic       [           2:0] s_axi_awprot_i,
    input  logic                        s_axi_wvalid_i,
    output logic                        s_axi_wready_o,
    input  logic       [          31:0] s_axi_wdata_i,
    input  logic       [           3:0] s_axi_wstrb_i,
    output logic                        s_axi_bvalid_o,
    input  logic                        s_axi_bready_i,
    output logic       [           1:0] s_axi_bresp_o,
    input  logic                        s_axi_arvalid_i,
    output logic                        s_axi_arready_o,
    input  logic       [AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic       [           2:0] s_axi_arprot_i,
    output logic                        s_axi_rvalid_o,
    input  logic                        s_axi_rready_i,
    output logic       [          31:0] s_axi_rdata_o,
    output logic       [           1:0] s_axi_rresp_o,
    output logic                        irq_o,
    input  logic                        init_done_i,
    input  empty_t                      empty_i,
    input  pmask_t                      link_up_i,
    output cfg_t                        cfg_o,
    output sl2vl_t                      sl2vl_o,
    output chmask_t    [    NUM_CH-1:0] dep_mask_o,
    output tbl_req_t                    tbl_o,
    input  tbl_rsp_t                    tbl_i,
    output start_t                      start_o,
    output start_t                      epoch_set_o,
    output logic                        swap_o,
    input  rc_state_t                   rc_i,
    input  rc_evt_t                     rc_evt_i,
    input  chmask_t                     stuck_in_i,
    input  chmask_t                     stuck_out_i,
    input  cnt_evt_t   [ NUM_PORTS-1:0] cnt_in_i,
    input  cnt_evt_t   [ NUM_PORTS-1:0] cnt_out_i,
    input  cause_vec_t [ NUM_PORTS-1:0] cause_i,
    input  pmask_t     [ NUM_PORTS-1:0] dead_i
);

  reg_wreq_t wreq;
  logic wreq_partial;
  reg_wreq_t block_wreq;
  reg_wrsp_t wrsp;
  reg_rreq_t rreq;
  reg_rrsp_t rrsp;
  logic read_pending_q;

  logic regs_wr_hit;
  logic regs_wr_error;
  logic tbl_wr_hit;
  logic tbl_wr_error;
  logic tbl_wr_defer;
  reg_wrsp_t tbl_done;
  logic irq_wr_hit;

  logic regs_rd_hit;
  logic [31:0] regs_rd_data;
  logic tbl_rd_hit;
  logic [31:0] tbl_rd_data;
  logic irq_rd_hit;
  logic [31:0] irq_rd_data;
  logic cnt_rd_hit;
  logic [31:0] cnt_rd_data;

  logic tbl_busy;
  logic irq;

  gd_csr_axi #(
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_awaddr_i (s_axi_awaddr_i),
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
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .wreq_o         (wreq),
      .wreq_partial_o (wreq_partial),
      .wrsp_i         (wrsp),
      .rreq_o         (rreq),
      .rrsp_i         (rrsp)
  );

  // Write routing and response
  always_comb begin
    block_wreq = wreq;
    block_wreq.valid = wreq.valid && !wreq_partial;
  end

  always_comb begin
    wrsp.valid = (wreq.valid && !tbl_wr_defer) || tbl_done.valid;
    wrsp.error = tbl_done.valid ? tbl_done.error :
        (wreq_partial || !(regs_wr_hit || tbl_wr_hit || irq_wr_hit) ||
         (regs_wr_hit && regs_wr_error) || (tbl_wr_hit && tbl_wr_error));
  end

  gd_csr_regs u_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wreq_i     (block_wreq),
      .wr_hit_o   (regs_wr_hit),
      .wr_error_o (regs_wr_error),
      .rreq_i     (rreq),
      .rd_hit_o   (regs_rd_hit),
      .rd_data_o  (regs_rd_data),
      .init_done_i(init_done_i),
      .empty_i    (empty_i),
      .link_up_i  (link_up_i),
      .rc_i       (rc_i),
      .stuck_in_i (stuck_in_i),
      .stuck_out_i(stuck_out_i),
      .tbl_busy_i (tbl_busy),
      .irq_i      (irq),
      .cfg_o      (cfg_o),
      .dep_mask_o (dep_mask_o),
      .start_o    (start_o),
      .epoch_set_o(epoch_set_o),
      .swap_o     (swap_o)
  );

  gd_csr_tbl u_tbl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wreq_i     (block_wreq),
      .wr_hit_o   (tbl_wr_hit),
      .wr_error_o (tbl_wr_error),
      .wr_defer_o (tbl_wr_defer),
      .done_o     (tbl_done),
      .rreq_i     (rreq),
      .rd_hit_o   (tbl_rd_hit),
      .rd_data_o  (tbl_rd_data),
      .init_done_i(init_done_i),
      .rc_i       (rc_i),
      .busy_o     (tbl_busy),
      .sl2vl_o    (sl2vl_o),
      .tbl_o      (tbl_o),
      .tbl_i      (tbl_i)
  );

  gd_csr_irq u_irq (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wreq_i   (block_wreq),
      .wr_hit_o (irq_wr_hit),
      .rreq_i   (rreq),
      .rd_hit_o (irq_rd_hit),
      .rd_data_o(irq_rd_data),
      .rc_evt_i (rc_evt_i),
      .irq_o    (irq)
  );

  gd_csr_cnt u_cnt (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rreq_i   (rreq),
      .rd_hit_o (cnt_rd_hit),
      .rd_data_o(cnt_rd_data),
      .rc_evt_i (rc_evt_i),
      .cnt_in_i (cnt_in_i),
      .cnt_out_i(cnt_out_i),
      .cause_i  (cause_i),
      .dead_i   (dead_i)
  );

  assign irq_o = irq;

  // Read response, one cycle after the blocks have registered their data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= rreq.valid;
    end
  end

  always_comb begin
    rrsp.valid = read_pending_q;
    rrsp.error = !(regs_rd_hit || tbl_rd_hit || irq_rd_hit || cnt_rd_hit);
    rrsp.data  = regs_rd_data | tbl_rd_data | irq_rd_data | cnt_rd_data;
  end

  // Protection bits carry no meaning here and are only checked to be driven
  `GD_ASSERT(a_awprot_known, s_axi_awvalid_i |-> !$isunknown(s_axi_awprot_i))
  `GD_ASSERT(a_arprot_known, s_axi_arvalid_i |-> !$isunknown(s_axi_arprot_i))
  `GD_ASSERT(a_one_write_owner, wreq.valid |-> $onehot0({regs_wr_hit, tbl_wr_hit, irq_wr_hit}))
  `GD_ASSERT(a_one_read_owner, read_pending_q |-> $onehot0({regs_rd_hit, tbl_rd_hit, irq_rd_hit,
                                                            cnt_rd_hit}))
  `GD_ASSERT(a_defer_alone, tbl_wr_defer |-> !tbl_done.valid)
  `GD_ASSERT(a_late_response_alone, tbl_done.valid |-> !wreq.valid)
  `GD_ASSERT(a_start_pulse, start_o.valid |=> !start_o.valid)
  `GD_ASSERT(a_epoch_set_pulse, epoch_set_o.valid |=> !epoch_set_o.valid)
  `GD_ASSERT(a_swap_pulse, swap_o |=> !swap_o)

endmodule

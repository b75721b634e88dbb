// AXI4-Lite slave of the csr block. It takes one write (address and data together) and one
// read at a time, hands each to the register blocks as a one-cycle request in the cycle after
// the handshake, and holds the response until the master takes it. No ready is raised before
// the first clock edge after reset, so nothing is accepted while the block is in reset.

`include "gd_assert.svh"

module gd_csr_axi
  import gd_csr_pkg::*;
#(
    parameter int unsigned AXI_ADDR_W = 16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       s_axi_awvalid_i,
    output logic                       s_axi_awready_o,
    input  logic      [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic                       s_axi_wvalid_i,
    output logic                       s_axi_wready_o,
    input  logic      [          31:0] s_axi_wdata_i,
    input  logic      [           3:0] s_axi_wstrb_i,
    output logic                       s_axi_bvalid_o,
    input  logic                       s_axi_bready_i,
    output logic      [           1:0] s_axi_bresp_o,
    input  logic                       s_axi_arvalid_i,
    output logic                       s_axi_arready_o,
    input  logic      [AXI_ADDR_W-1:0] s_axi_araddr_i,
    output logic                       s_axi_rvalid_o,
    input  logic                       s_axi_rready_i,
    output logic      [          31:0] s_axi_rdata_o,
    output logic      [           1:0] s_axi_rresp_o,
    output reg_wreq_t                  wreq_o,
    output logic                       wreq_partial_o,
    input  reg_wrsp_t                  wrsp_i,
    output reg_rreq_t                  rreq_o,
    input  reg_rrsp_t                  rrsp_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic alive_q;
  logic write_busy_q;
  logic read_busy_q;
  logic write_accept;
  logic read_accept;
  reg_wreq_t wreq_q;
  logic partial_q;
  reg_rreq_t rreq_q;
  logic bvalid_q;
  logic [1:0] bresp_q;
  logic rvalid_q;
  logic [1:0] rresp_q;
  logic [31:0] rdata_q;

  // An address above the 64 KB map is made unaligned, so every block refuses it rather than
  // answering for an alias
  function automatic reg_addr_t map_addr(logic [AXI_ADDR_W-1:0] addr);
    reg_addr_t result;
    if (AXI_ADDR_W > MAP_ADDR_W) begin
      result = reg_addr_t'(addr);
      if ((addr >> MAP_ADDR_W) != '0) begin
        result[1:0] = 2'b11;
      end
    end else begin
      result = reg_addr_t'(addr);
    end
    return result;
  endfunction

  // Handshakes
  assign write_accept = alive_q && !write_busy_q && s_axi_awvalid_i && s_axi_wvalid_i;
  assign read_accept = alive_q && !read_busy_q && s_axi_arvalid_i;

  assign s_axi_awready_o = write_accept;
  assign s_axi_wready_o = write_accept;
  assign s_axi_arready_o = alive_q && !read_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Write channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_busy_q <= 1'b0;
      wreq_q <= '0;
      partial_q <= 1'b0;
      bvalid_q <= 1'b0;
      bresp_q <= RESP_OKAY;
    end else begin
      wreq_q.valid <= write_accept;
      if (write_accept) begin
        write_busy_q <= 1'b1;
        wreq_q.addr <= map_addr(s_axi_awaddr_i);
        wreq_q.data <= s_axi_wdata_i;
        partial_q <= (s_axi_wstrb_i != 4'hF);
      end
      if (wrsp_i.valid) begin
        bvalid_q <= 1'b1;
        bresp_q  <= wrsp_i.error ? RESP_SLVERR : RESP_OKAY;
      end else if (bvalid_q && s_axi_bready_i) begin
        bvalid_q <= 1'b0;
        write_busy_q <= 1'b0;
      end
    end
  end

  assign wreq_o = wreq_q;
  assign wreq_partial_o = partial_q;
  assign s_axi_bvalid_o = bvalid_q;
  assign s_axi_bresp_o = bresp_q;

  // Read channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= 1'b0;
      rreq_q <= '0;
      rvalid_q <= 1'b0;
      rresp_q <= RESP_OKAY;
      rdata_q <= '0;
    end else begin
      rreq_q.valid <= read_accept;
      if (read_accept) begin
        read_busy_q <= 1'b1;
        rreq_q.addr <= map_addr(s_axi_araddr_i);
      end
      if (rrsp_i.valid) begin
        rvalid_q <= 1'b1;
        rresp_q  <= rrsp_i.error ? RESP_SLVERR : RESP_OKAY;
        rdata_q  <= rrsp_i.error ? '0 : rrsp_i.data;
      end else if (rvalid_q && s_axi_rready_i) begin
        rvalid_q <= 1'b0;
        read_busy_q <= 1'b0;
      end
    end
  end

  assign rreq_o = rreq_q;
  assign s_axi_rvalid_o = rvalid_q;
  assign s_axi_rresp_o = rresp_q;
  assign s_axi_rdata_o = rdata_q;

  // Master side of the handshakes
  `GD_ASSERT(a_awvalid_held, s_axi_awvalid_i && !s_axi_awready_o |=> s_axi_awvalid_i)
  `GD_ASSERT(a_awaddr_stable, s_axi_awvalid_i && !s_axi_awready_o |=> $stable(s_axi_awaddr_i))
  `GD_ASSERT(a_wvalid_held, s_axi_wvalid_i && !s_axi_wready_o |=> s_axi_wvalid_i)
  `GD_ASSERT(a_wdata_stable, s_axi_wvalid_i && !s_axi_wready_o |=> $stable(s_axi_wdata_i)
                             && $stable(s_axi_wstrb_i))
  `GD_ASSERT(a_arvalid_held, s_axi_arvalid_i && !s_axi_arready_o |=> s_axi_arvalid_i)
  `GD_ASSERT(a_araddr_stable, s_axi_arvalid_i && !s_axi_arready_o |=> $stable(s_axi_araddr_i))

  // Slave side of the handshakes
  `GD_ASSERT(a_bvalid_held, s_axi_bvalid_o && !s_axi_bready_i |=> s_axi_bvalid_o)
  `GD_ASSERT(a_bresp_stable, s_axi_bvalid_o && !s_axi_bready_i |=> $stable(s_axi_bresp_o))
  `GD_ASSERT(a_rvalid_held, s_axi_rvalid_o && !s_axi_rready_i |=> s_axi_rvalid_o)
  `GD_ASSERT(a_rpayload_stable, s_axi_rvalid_o && !s_axi_rready_i |=> $stable(s_axi_rdata_o)
                                && $stable(s_axi_rresp_o))

  // One transaction per channel
  `GD_ASSERT(a_wrsp_when_busy, wrsp_i.valid |-> write_busy_q && !bvalid_q)
  `GD_ASSERT(a_rrsp_when_busy, rrsp_i.valid |-> read_busy_q && !rvalid_q)
  `GD_ASSERT(a_awaddr_known, s_axi_awvalid_i |-> !$isunknown(s_axi_awaddr_i))
  `GD_ASSERT(a_wdata_known, s_axi_wvalid_i |-> !$isunknown({s_axi_wdata_i, s_axi_wstrb_i}))
  `GD_ASSERT(a_araddr_known, s_axi_arvalid_i |-> !$isunknown(s_axi_araddr_i))
  `GD_ASSERT_KNOWN(a_awvalid_known, s_axi_awvalid_i)
  `GD_ASSERT_KNOWN(a_wvalid_known, s_axi_wvalid_i)
  `GD_ASSERT_KNOWN(a_arvalid_known, s_axi_arvalid_i)
  `GD_ASSERT_KNOWN(a_bready_known, s_axi_bready_i)
  `GD_ASSERT_KNOWN(a_rready_known, s_axi_rready_i)

endmodule

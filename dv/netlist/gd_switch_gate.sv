// Shell that gives the synthesized netlist of the switch the parameter and port types of the RTL

module gd_switch
  import gd_pkg::*;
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

  gd_switch_netlist u_netlist (.*);

endmodule

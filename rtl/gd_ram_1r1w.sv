// Two-port RAM wrapper with one read and one write port, read data one cycle after the read and
// valid for that cycle only; a read of the address being written in the same cycle returns the
// old contents

`include "gd_assert.svh"

module gd_ram_1r1w #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i
);

  // Arrays over 4,096 bits go to register file macros in the macro build
`ifdef GD_MACROS
  localparam bit USE_MACROS = (DEPTH * WIDTH) > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macro
`ifdef GD_MACROS
    gd_ram_1r1w_tiles #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiles (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i)
    );
`endif
  end else begin : g_flop
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `GD_ASSERT(a_raddr_in_range, re_i |-> (32'(raddr_i) < DEPTH))
  `GD_ASSERT(a_waddr_in_range, we_i |-> (32'(waddr_i) < DEPTH))
  `GD_ASSERT_KNOWN(a_we_known, we_i)

endmodule

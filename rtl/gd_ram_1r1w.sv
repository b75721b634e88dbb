// Two-port RAM wrapper with one read and one write port; a read of the address being written
// in the same cycle returns the old contents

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

  `GD_ASSERT(a_raddr_in_range, re_i |-> (32'(raddr_i) < DEPTH))
  `GD_ASSERT(a_waddr_in_range, we_i |-> (32'(waddr_i) < DEPTH))
  `GD_ASSERT_KNOWN(a_we_known, we_i)

endmodule

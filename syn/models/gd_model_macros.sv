// Named macro shells over the parameterized SRAM and register file models

// The netlist and the tile wrappers instantiate each macro by its PDK name, so every size needs a
// module of its own, and we stamp them out here rather than keep a file per size.
`define GD_SRAM_SP_SHELL(name, words, bits) \
module name ( \
    input  logic                       clk, \
    input  logic                       ce_in, \
    input  logic                       we_in, \
    input  logic [$clog2(words)-1:0]   addr_in, \
    input  logic [bits-1:0]            wd_in, \
    output logic [bits-1:0]            rd_out \
); \
  gd_model_sram_sp #( \
      .DEPTH(words), \
      .WIDTH(bits) \
  ) u_array ( \
      .clk    (clk), \
      .ce_in  (ce_in), \
      .we_in  (we_in), \
      .addr_in(addr_in), \
      .wd_in  (wd_in), \
      .rd_out (rd_out) \
  ); \
endmodule

`define GD_REGFILE_SHELL(name, words, bits) \
module name ( \
    input  logic                       rclk, \
    input  logic                       ren_in, \
    input  logic [$clog2(words)-1:0]   raddr_in, \
    output logic [bits-1:0]            rdata_out, \
    input  logic                       wclk, \
    input  logic                       wen_in, \
    input  logic [$clog2(words)-1:0]   waddr_in, \
    input  logic [bits-1:0]            wdata_in, \
    input  logic [bits-1:0]            wmask_in \
); \
  gd_model_regfile #( \
      .DEPTH(words), \
      .WIDTH(bits) \
  ) u_array ( \
      .rclk     (rclk), \
      .ren_in   (ren_in), \
      .raddr_in (raddr_in), \
      .rdata_out(rdata_out), \
      .wclk     (wclk), \
      .wen_in   (wen_in), \
      .waddr_in (waddr_in), \
      .wdata_in (wdata_in), \
      .wmask_in (wmask_in) \
  ); \
endmodule

// One-port SRAMs
`GD_SRAM_SP_SHELL(fakeram7_256x256, 256, 256)
`GD_SRAM_SP_SHELL(fakeram7_64x256, 64, 256)
`GD_SRAM_SP_SHELL(fakeram7_2048x39, 2048, 39)
`GD_SRAM_SP_SHELL(fakeram7_256x32, 256, 32)
`GD_SRAM_SP_SHELL(fakeram7_128x64, 128, 64)

// One-read one-write register files
`GD_REGFILE_SHELL(fakeregfile_32x46, 32, 46)
`GD_REGFILE_SHELL(fakeregfile_64x64, 64, 64)
`GD_REGFILE_SHELL(fakeregfile_128x64, 128, 64)

`undef GD_SRAM_SP_SHELL
`undef GD_REGFILE_SHELL

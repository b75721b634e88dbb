// Two-port RAM tiled from the PDK's one-read one-write register file macros

`include "gd_assert.svh"

module gd_ram_1r1w_tiles
  import gd_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 512,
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

  // Macro choice, in the order of the instances below
  localparam macro_table_t MACROS = '{
      0: '{depth: 32, width: 46, area: 82},
      1: '{depth: 64, width: 64, area: 229},
      2: '{depth: 128, width: 64, area: 275},
      default: '0
  };

  localparam int unsigned KIND = best_macro(MACROS, DEPTH, WIDTH);
  localparam int unsigned M_DEPTH = MACROS[KIND].depth;
  localparam int unsigned M_WIDTH = MACROS[KIND].width;
  localparam int unsigned M_ADDR_W = $clog2(M_DEPTH);
  localparam int unsigned ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
  localparam int unsigned COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * M_WIDTH;
  localparam int unsigned SLOTS = 1 << ROW_W;

  // Address split
  logic [M_ADDR_W-1:0] macro_raddr;
  logic [M_ADDR_W-1:0] macro_waddr;
  logic [   ROW_W-1:0] rrow;
  logic [   ROW_W-1:0] wrow;
  logic [   ROW_W-1:0] rrow_q;
  logic [   PAD_W-1:0] wdata_pad;
  logic [    ROWS-1:0] row_re;
  logic [    ROWS-1:0] row_we;
  logic [   PAD_W-1:0] row_rdata   [SLOTS];

  if (ROWS > 1) begin : g_rows
    assign macro_raddr = raddr_i[M_ADDR_W-1:0];
    assign macro_waddr = waddr_i[M_ADDR_W-1:0];
    assign rrow = raddr_i[ADDR_W-1:M_ADDR_W];
    assign wrow = waddr_i[ADDR_W-1:M_ADDR_W];
  end else begin : g_one_row
    always_comb begin
      macro_raddr = '0;
      macro_raddr[ADDR_W-1:0] = raddr_i;
    end
    always_comb begin
      macro_waddr = '0;
      macro_waddr[ADDR_W-1:0] = waddr_i;
    end
    assign rrow = '0;
    assign wrow = '0;
  end

  always_comb begin
    wdata_pad = '0;
    wdata_pad[WIDTH-1:0] = wdata_i;
  end

  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      row_re[r] = re_i && (32'(rrow) == r);
      row_we[r] = we_i && (32'(wrow) == r);
    end
  end

  // Read row select
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rrow_q <= '0;
    end else if (re_i) begin
      rrow_q <= rrow;
    end
  end

  assign rdata_o = row_rdata[rrow_q][WIDTH-1:0];

  // Spare read slots past the last row read as zero
  for (genvar r = ROWS; r < SLOTS; r++) begin : g_spare
    assign row_rdata[r] = '0;
  end

  // Macro array
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (KIND == 0) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .ren_in   (row_re[r]),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*M_WIDTH+:M_WIDTH]),
            .wclk     (clk_i),
            .wen_in   (row_we[r]),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*M_WIDTH+:M_WIDTH]),
            .wmask_in ({M_WIDTH{1'b1}})
        );
      end else if (KIND == 1) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (row_re[r]),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*M_WIDTH+:M_WIDTH]),
            .wclk     (clk_i),
            .wen_in   (row_we[r]),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*M_WIDTH+:M_WIDTH]),
            .wmask_in ({M_WIDTH{1'b1}})
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (row_re[r]),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*M_WIDTH+:M_WIDTH]),
            .wclk     (clk_i),
            .wen_in   (row_we[r]),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*M_WIDTH+:M_WIDTH]),
            .wmask_in ({M_WIDTH{1'b1}})
        );
      end
    end
  end

`ifndef SYNTHESIS
  // Words last written with known data. A read of one of them must give known data in the next
  // cycle, which fails when the wrong row is enabled or selected. A read of the word written in
  // the same cycle sees the record before the write, as it sees the old data. Reset clears the
  // record only.
  logic [DEPTH-1:0] known_q;
  logic             expect_known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q        <= '0;
      expect_known_q <= 1'b0;
    end else begin
      expect_known_q <= re_i && known_q[raddr_i];
      if (we_i) begin
        known_q[waddr_i] <= !$isunknown(wdata_i);
      end
    end
  end
`endif

  `GD_ASSERT_KNOWN(a_re_known, re_i)
  `GD_ASSERT_KNOWN(a_we_known, we_i)
  `GD_ASSERT(a_raddr_in_range, re_i |-> (32'(raddr_i) < DEPTH))
  `GD_ASSERT(a_waddr_in_range, we_i |-> (32'(waddr_i) < DEPTH))
  `GD_ASSERT(a_one_read_row, re_i |-> $onehot(row_re))
  `GD_ASSERT(a_one_write_row, we_i |-> $onehot(row_we))
  `GD_ASSERT(a_idle_rows, (re_i || row_re == '0) && (we_i || row_we == '0))
  `GD_ASSERT(a_read_row_kept, re_i |=> (rrow_q == $past(rrow)))
  `GD_ASSERT(a_read_row_in_range, 32'(rrow_q) < ROWS)
  `GD_ASSERT(a_read_data_known, expect_known_q |-> !$isunknown(rdata_o))

endmodule

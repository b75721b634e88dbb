// Single-port RAM tiled from the PDK's one-port SRAM macros

`include "gd_assert.svh"

module gd_ram_sp_tiles
  import gd_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 4096,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Macro choice, in the order of the instances below
  localparam macro_table_t MACROS = '{
      0: '{depth: 256, width: 256, area: 2752},
      1: '{depth: 64, width: 256, area: 1517},
      2: '{depth: 2048, width: 39, area: 3354},
      3: '{depth: 256, width: 32, area: 344},
      4: '{depth: 128, width: 64, area: 344},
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
  logic [M_ADDR_W-1:0] macro_addr;
  logic [   ROW_W-1:0] row;
  logic [   ROW_W-1:0] row_q;
  logic [   PAD_W-1:0] wdata_pad;
  logic [    ROWS-1:0] row_ce;
  logic [   PAD_W-1:0] row_rdata  [SLOTS];

  if (ROWS > 1) begin : g_rows
    assign macro_addr = addr_i[M_ADDR_W-1:0];
    assign row = addr_i[ADDR_W-1:M_ADDR_W];
  end else begin : g_one_row
    always_comb begin
      macro_addr = '0;
      macro_addr[ADDR_W-1:0] = addr_i;
    end
    assign row = '0;
  end

  always_comb begin
    wdata_pad = '0;
    wdata_pad[WIDTH-1:0] = wdata_i;
  end

  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      row_ce[r] = req_i && (32'(row) == r);
    end
  end

  // Read row select
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
    end else if (req_i && !we_i) begin
      row_q <= row;
    end
  end

  assign rdata_o = row_rdata[row_q][WIDTH-1:0];

  // Spare read slots past the last row read as zero
  for (genvar r = ROWS; r < SLOTS; r++) begin : g_spare
    assign row_rdata[r] = '0;
  end

  // Macro array
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (KIND == 0) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce[r]),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*M_WIDTH+:M_WIDTH]),
            .rd_out (row_rdata[r][c*M_WIDTH+:M_WIDTH])
        );
      end else if (KIND == 1) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce[r]),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*M_WIDTH+:M_WIDTH]),
            .rd_out (row_rdata[r][c*M_WIDTH+:M_WIDTH])
        );
      end else if (KIND == 2) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce[r]),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*M_WIDTH+:M_WIDTH]),
            .rd_out (row_rdata[r][c*M_WIDTH+:M_WIDTH])
        );
      end else if (KIND == 3) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce[r]),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*M_WIDTH+:M_WIDTH]),
            .rd_out (row_rdata[r][c*M_WIDTH+:M_WIDTH])
        );
      end else begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce[r]),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*M_WIDTH+:M_WIDTH]),
            .rd_out (row_rdata[r][c*M_WIDTH+:M_WIDTH])
        );
      end
    end
  end

`ifndef SYNTHESIS
  // Words last written with known data. A read of one of them must give known data in the next
  // cycle, which fails when the wrong row is enabled or selected. Reset clears the record only.
  logic [DEPTH-1:0] known_q;
  logic             expect_known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q        <= '0;
      expect_known_q <= 1'b0;
    end else begin
      expect_known_q <= req_i && !we_i && known_q[addr_i];
      if (req_i && we_i) begin
        known_q[addr_i] <= !$isunknown(wdata_i);
      end
    end
  end
`endif

  `GD_ASSERT_KNOWN(a_req_known, req_i)
  `GD_ASSERT(a_we_known, req_i |-> !$isunknown(we_i))
  `GD_ASSERT(a_addr_in_range, req_i |-> (32'(addr_i) < DEPTH))
  `GD_ASSERT(a_one_row, req_i |-> $onehot(row_ce))
  `GD_ASSERT(a_idle_rows, !req_i |-> (row_ce == '0))
  `GD_ASSERT(a_read_row_kept, (req_i && !we_i) |=> (row_q == $past(row)))
  `GD_ASSERT(a_read_row_in_range, 32'(row_q) < ROWS)
  `GD_ASSERT(a_read_data_known, expect_known_q |-> !$isunknown(rdata_o))

endmodule

// Crossbar from the read engines to the tx units. Each output takes the flit of the one input
// whose read mask names it, so a multicast flit simply feeds several outputs. The flit path has
// three register stages (input, after the select, output) to cover the wire run across the die.
// The issue path is the same AND-OR select with one register behind it, so tx counts each issue
// a cycle after the read engine made it.

`include "gd_assert.svh"

module gd_xbar
  import gd_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  rd_flit_t  [NUM_PORTS-1:0] rd_i,
    input  rd_issue_t [NUM_PORTS-1:0] issue_i,
    output xb_flit_t  [NUM_PORTS-1:0] flit_o,
    output xb_issue_t [NUM_PORTS-1:0] issue_o,
    output logic                      empty_o
);

  // Per-stage flit fields; only the valid bits are reset
  logic       [NUM_PORTS-1:0]                in_valid_q;
  pmask_t     [NUM_PORTS-1:0]                in_mask_q;
  logic       [NUM_PORTS-1:0]                in_sop_q;
  logic       [NUM_PORTS-1:0]                in_eop_q;
  logic       [NUM_PORTS-1:0]                in_bank_q;
  flit_data_t [NUM_PORTS-1:0]                in_data_q;

  xb_flit_t   [NUM_PORTS-1:0]                mux_d;
  logic       [NUM_PORTS-1:0]                mux_valid_q;
  logic       [NUM_PORTS-1:0]                mux_sop_q;
  logic       [NUM_PORTS-1:0]                mux_eop_q;
  logic       [NUM_PORTS-1:0]                mux_bank_q;
  flit_data_t [NUM_PORTS-1:0]                mux_data_q;

  logic       [NUM_PORTS-1:0]                out_valid_q;
  logic       [NUM_PORTS-1:0]                out_sop_q;
  logic       [NUM_PORTS-1:0]                out_eop_q;
  logic       [NUM_PORTS-1:0]                out_bank_q;
  flit_data_t [NUM_PORTS-1:0]                out_data_q;

  xb_issue_t  [NUM_PORTS-1:0]                issue_d;
  logic       [NUM_PORTS-1:0]                issue_valid_q;
  logic       [NUM_PORTS-1:0]                issue_sop_q;
  fbytes_t    [NUM_PORTS-1:0]                issue_bytes_q;

  // Output selects, one-hot over inputs
  logic       [NUM_PORTS-1:0][NUM_PORTS-1:0] sel_in;
  logic       [NUM_PORTS-1:0][NUM_PORTS-1:0] sel_rd;
  logic       [NUM_PORTS-1:0][NUM_PORTS-1:0] sel_issue;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        sel_in[o][i]    = in_valid_q[i] & in_mask_q[i][o];
        sel_rd[o][i]    = rd_i[i].valid & rd_i[i].mask[o];
        sel_issue[o][i] = issue_i[i].valid & issue_i[i].mask[o];
      end
    end
  end

  // Stage 1: input registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        in_valid_q[i] <= rd_i[i].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      in_mask_q[i] <= rd_i[i].mask;
      in_sop_q[i]  <= rd_i[i].sop;
      in_eop_q[i]  <= rd_i[i].eop;
      in_bank_q[i] <= rd_i[i].bank;
      in_data_q[i] <= rd_i[i].data;
    end
  end

  // Stage 2: AND-OR select per output
  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      mux_d[o] = '0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if (sel_in[o][i]) begin
          mux_d[o].valid = 1'b1;
          mux_d[o].sop   = mux_d[o].sop | in_sop_q[i];
          mux_d[o].eop   = mux_d[o].eop | in_eop_q[i];
          mux_d[o].bank  = mux_d[o].bank | in_bank_q[i];
          mux_d[o].data  = mux_d[o].data | in_data_q[i];
        end
      end
    end
  end

  // Stages 2 and 3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mux_valid_q <= '0;
      out_valid_q <= '0;
    end else begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        mux_valid_q[o] <= mux_d[o].valid;
      end
      out_valid_q <= mux_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      mux_sop_q[o]  <= mux_d[o].sop;
      mux_eop_q[o]  <= mux_d[o].eop;
      mux_bank_q[o] <= mux_d[o].bank;
      mux_data_q[o] <= mux_d[o].data;
    end
    out_sop_q  <= mux_sop_q;
    out_eop_q  <= mux_eop_q;
    out_bank_q <= mux_bank_q;
    out_data_q <= mux_data_q;
  end

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      flit_o[o].valid = out_valid_q[o];
      flit_o[o].sop   = out_sop_q[o];
      flit_o[o].eop   = out_eop_q[o];
      flit_o[o].bank  = out_bank_q[o];
      flit_o[o].data  = out_data_q[o];
    end
  end

  // Issue path. The register ends the path from ibuf here, because a path on into tx would cross
  // two combinational borders in one cycle. tx allows in its room for the issue it cannot see yet.
  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      issue_d[o] = '0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if (sel_issue[o][i]) begin
          issue_d[o].valid = 1'b1;
          issue_d[o].sop   = issue_d[o].sop | issue_i[i].sop;
          issue_d[o].bytes = issue_d[o].bytes | issue_i[i].bytes;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= '0;
    end else begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        issue_valid_q[o] <= issue_d[o].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      issue_sop_q[o]   <= issue_d[o].sop;
      issue_bytes_q[o] <= issue_d[o].bytes;
    end
  end

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      issue_o[o].valid = issue_valid_q[o];
      issue_o[o].sop   = issue_sop_q[o];
      issue_o[o].bytes = issue_bytes_q[o];
    end
  end

  // No flit in any stage
  logic rd_any;
  logic empty_q;

  always_comb begin
    rd_any = 1'b0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      rd_any = rd_any || rd_i[i].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= 1'b1;
    end else begin
      empty_q <= !rd_any && (in_valid_q == '0) && (mux_valid_q == '0) && (out_valid_q == '0) &&
          (issue_valid_q == '0);
    end
  end

  assign empty_o = empty_q;

  // At most one input per output
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_check
    `GD_ASSERT(a_one_rd_per_output, $onehot0(sel_rd[o]))
    `GD_ASSERT(a_one_issue_per_output, $onehot0(sel_issue[o]))
  end

endmodule

// Dependency mask test of every output channel. The processed vector is registered at the input,
// and each mask is reduced against it in the next cycle, in groups of 16 input channels that are
// ANDed on the way out, so the result feeds the token request register directly. A valid bit
// rides along so that nothing sampled before the start, or at a completion, is ever used.

`include "gd_assert.svh"

module gd_reconf_mask
  import gd_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  chmask_t [   NUM_CH-1:0] dep_mask_i,
    input  vmask_t  [NUM_PORTS-1:0] processed_i,
    input  logic                    sample_i,
    output chmask_t                 processed_o,
    output logic                    processed_valid_o,
    output chmask_t                 ready_o,
    output logic                    ready_valid_o
);

  localparam int unsigned GROUP_W = 16;
  localparam int unsigned NUM_GROUPS = (NUM_CH + GROUP_W - 1) / GROUP_W;
  localparam int unsigned PAD_W = NUM_GROUPS * GROUP_W;

  typedef logic [NUM_GROUPS-1:0] groups_t;

  chmask_t              processed_q;
  logic                 processed_valid_q;
  groups_t [NUM_CH-1:0] part;

  // Partial AND per group
  always_comb begin
    for (int unsigned c = 0; c < NUM_CH; c++) begin
      logic [PAD_W-1:0] met;
      met = '1;
      met[NUM_CH-1:0] = ~dep_mask_i[c] | processed_q;
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        part[c][g] = &met[g*GROUP_W+:GROUP_W];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      processed_q <= '0;
      processed_valid_q <= 1'b0;
    end else begin
      processed_q <= chmask_t'(processed_i);
      processed_valid_q <= sample_i;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CH; c++) begin
      ready_o[c] = &part[c];
    end
  end

  assign processed_o = processed_q;
  assign processed_valid_o = processed_valid_q;
  assign ready_valid_o = processed_valid_q;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_check
    `GD_ASSERT(a_ready_exact, ready_o[c] == ((dep_mask_i[c] & ~processed_q) == '0))
  end

endmodule

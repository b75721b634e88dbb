// Dependency mask test of every output channel, in two register stages. The processed vector is
// registered first, because each bit fans out to every mask, then each mask is reduced to one
// bit per group of input channels, and the groups are ANDed on the way out. A valid bit rides
// along so that nothing sampled before the start, or at a completion, is ever used.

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
  groups_t [NUM_CH-1:0] part_q;
  groups_t [NUM_CH-1:0] part_d;
  logic                 part_valid_q;

  // Partial AND per group
  always_comb begin
    for (int unsigned c = 0; c < NUM_CH; c++) begin
      logic [PAD_W-1:0] met;
      met = '1;
      met[NUM_CH-1:0] = ~dep_mask_i[c] | processed_q;
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        part_d[c][g] = &met[g*GROUP_W+:GROUP_W];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      processed_q <= '0;
      processed_valid_q <= 1'b0;
      part_q <= '0;
      part_valid_q <= 1'b0;
    end else begin
      processed_q <= chmask_t'(processed_i);
      processed_valid_q <= sample_i;
      part_q <= part_d;
      part_valid_q <= processed_valid_q && sample_i;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CH; c++) begin
      ready_o[c] = &part_q[c];
    end
  end

  assign processed_o = processed_q;
  assign processed_valid_o = processed_valid_q;
  assign ready_valid_o = part_valid_q;

  `GD_ASSERT(a_ready_from_valid_sample, part_valid_q |-> $past(processed_valid_q))

endmodule

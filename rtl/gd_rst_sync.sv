// Reset synchronizer: asynchronous assertion, release two clock edges after rst_ni rises

module gd_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

`ifndef SYNTHESIS
  // These checks have to run while rst_ni is low, so they are written out here rather than
  // through the assertion macros, which disable every check in reset.
  a_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no)
  else $error("%m: reset output high while rst_ni is low");

  a_release_after_two_edges :
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni, 1) && $past(rst_ni, 2))
  else $error("%m: reset released before rst_ni was high for two clock edges");

  a_release_in_two_edges :
  assert property (@(posedge clk_i) $rose(rst_ni) ##1 rst_ni ##1 rst_ni |-> rst_no)
  else $error("%m: reset not released two clock edges after rst_ni rose");

  a_release_known :
  assert property (@(posedge clk_i) rst_ni |-> !$isunknown(rst_no))
  else $error("%m: reset output unknown");

  // The release must come from a flop on clk_i, so it can only rise just after a rising edge,
  // while the clock is still high
  always @(posedge rst_no) begin
    a_release_synchronous :
    assert (clk_i === 1'b1)
    else $error("%m: reset output released while the clock is low");
  end
`endif

endmodule

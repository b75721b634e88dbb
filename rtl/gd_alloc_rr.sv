// Round-robin pick of one request, searching upward from the pointer

`include "gd_assert.svh"

module gd_alloc_rr #(
    parameter  int unsigned N     = 4,
    localparam int unsigned PTR_W = (N > 1) ? $clog2(N) : 1
) (
    // Clock and reset serve the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             clk_i,
    input  logic             rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [    N-1:0] req_i,
    input  logic [PTR_W-1:0] ptr_i,
    output logic [    N-1:0] gnt_o
);

  logic [N-1:0] upper;

  always_comb begin
    for (int unsigned k = 0; k < N; k++) begin
      upper[k] = req_i[k] && (k >= 32'(ptr_i));
    end
    if (|upper) begin
      gnt_o = upper & (~upper + N'(1'b1));
    end else begin
      gnt_o = req_i & (~req_i + N'(1'b1));
    end
  end

  // One grant, to a requester, whenever anyone requests
  `GD_ASSERT(a_grant_onehot, $onehot0(gnt_o))
  `GD_ASSERT(a_grant_requested, (gnt_o & ~req_i) == '0)
  `GD_ASSERT(a_grant_when_requested, (req_i != '0) |-> (gnt_o != '0))
  `GD_ASSERT(a_ptr_in_range, 32'(ptr_i) < N)

endmodule

// Round-robin pick of one request, searching upward from the pointer

module gd_alloc_rr #(
    parameter  int unsigned N     = 4,
    localparam int unsigned PTR_W = (N > 1) ? $clog2(N) : 1
) (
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

endmodule

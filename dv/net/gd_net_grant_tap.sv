// Grant monitor bound into every switch of the network bench, on the grants the read engines take

module gd_net_grant_tap
  import gd_pkg::*;
#(
    parameter int unsigned W = 1,
    parameter int unsigned N = 1
) (
    input logic         clk_i,
    input logic [W-1:0] grant_i,
    input logic [N-1:0] take_i
);
  localparam int unsigned G = $bits(grant_t);

  int sw;

  // The switch index comes from the bench's generate block in our own path
  initial begin
    string path;
    path = $sformatf("%m");
    sw = -1;
    for (int i = 0; i + 9 <= path.len() && sw < 0; i++)
      if (path.substr(i, i + 8) == "g_switch[") sw = path.substr(i + 9, path.len() - 1).atoi();
    if (sw < 0 || W != N * G)
      $fatal(1, "grant monitor %s: no switch index, or %0d bits are not %0d whole grants", path, W,
             N);
  end

  // Values before the edge, so every grant is stamped with the cycle it was taken in
  always @(posedge clk_i) begin
    for (int i = 0; i < N; i++) begin
      grant_t g;
      g = grant_t'(grant_i[i*G+:G]);
      if (take_i[i] && !g.discard && gd_net_pkg::grant_watch.exists(sw) &&
          (g.mask & gd_net_pkg::grant_watch[sw]) != '0)
        gd_net_pkg::grants[sw].push_back('{t: $realtime, input_port: i, mask: g.mask,
                                          length: g.length});
    end
  end
endmodule

// Known-value check of the switch's control outputs, bound into the netlist for its simulation

module gd_known_check
  import gd_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input credit_t [NUM_PORTS-1:0] rx_credit_o,
    input flit_t   [NUM_PORTS-1:0] tx_flit_o,
    input logic    [NUM_PORTS-1:0] port_en_o,
    input logic                    s_axi_awready_o,
    input logic                    s_axi_wready_o,
    input logic                    s_axi_bvalid_o,
    input logic    [          1:0] s_axi_bresp_o,
    input logic                    s_axi_arready_o,
    input logic                    s_axi_rvalid_o,
    input logic    [          1:0] s_axi_rresp_o,
    input logic                    irq_o
);

  // We start checking at the first edge with rst_ni low, because every control flop has an
  // asynchronous reset and must be known from then on. Only the first 20 failures are printed.
  bit          armed = 0;
  bit          released = 0;
  longint      checked = 0;
  int unsigned failures = 0;

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) $error("known check: %s is unknown at %0t", what, $time);
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni === 1'b0) armed = 1;
    if (rst_ni === 1'b1 && armed) released = 1;
    if (armed) begin
      checked++;
      if ($isunknown(port_en_o)) fail("port_en_o");
      if ($isunknown(
              {s_axi_awready_o, s_axi_wready_o, s_axi_bvalid_o, s_axi_arready_o, s_axi_rvalid_o}
          ))
        fail("an AXI ready or valid");
      if (s_axi_bvalid_o === 1'b1 && $isunknown(s_axi_bresp_o)) fail("s_axi_bresp_o");
      if (s_axi_rvalid_o === 1'b1 && $isunknown(s_axi_rresp_o)) fail("s_axi_rresp_o");
      if ($isunknown(irq_o)) fail("irq_o");
      for (int p = 0; p < NUM_PORTS; p++) begin
        if ($isunknown(rx_credit_o[p].valid)) fail($sformatf("rx_credit_o[%0d].valid", p));
        else if (rx_credit_o[p].valid && $isunknown(
                {rx_credit_o[p].op, rx_credit_o[p].vl,
                                                     rx_credit_o[p].num_units,
                                                     rx_credit_o[p].token}
            ))
          fail($sformatf("a field of rx_credit_o[%0d]", p));
        if ($isunknown(tx_flit_o[p].valid)) fail($sformatf("tx_flit_o[%0d].valid", p));
        else if (tx_flit_o[p].valid && $isunknown({tx_flit_o[p].sop, tx_flit_o[p].eop}))
          fail($sformatf("tx_flit_o[%0d] sop or eop", p));
      end
    end
  end

  final begin
    if (!released) $error("known check: reset was never asserted and released");
    $display("known check: %0d cycles from reset, %0d with an unknown control output", checked,
             failures);
  end

endmodule

bind gd_switch gd_known_check u_known_check (.*);

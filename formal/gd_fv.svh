// Property macro of the formal harnesses

`ifndef GD_FV_SVH
`define GD_FV_SVH

// The prover reads only a clocked assert of one expression, so under FORMAL the implication is
// folded into that expression. Simulation gets the same property as concurrent SVA.
`ifdef FORMAL
`define GD_FV_CHECK(name, ante, cons) \
  name: assert property (@(posedge clk_i) !rst_ni || !(ante) || (cons));
`else
`define GD_FV_CHECK(name, ante, cons) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (ante) |-> (cons)) \
    else $error("%m: %s failed", `"name`");
`endif

`endif

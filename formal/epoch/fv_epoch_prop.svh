// Property macros: immediate assertions for the proofs, concurrent SVA for simulation
`ifndef FV_EPOCH_PROP_SVH
`define FV_EPOCH_PROP_SVH

`ifdef FORMAL
`define FV_CHECK(name, cond) \
  always_comb begin \
    if (rst_ni) begin \
      name: assert (cond); \
    end \
  end
`else
`define FV_CHECK(name, cond) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (cond)) \
    else $error("%m: %s failed", `"name`");
`endif

`endif

// Property macros: immediate assertions for the proofs, concurrent SVA for simulation
`ifndef FV_PROP_SVH
`define FV_PROP_SVH

`ifdef FORMAL
`define FV_ASSERT(name, cond) \
  always_comb begin \
    if (rst_ni) begin \
      name: assert (cond); \
    end \
  end
`define FV_ASSUME(name, cond) \
  always_comb begin \
    name: assume (cond); \
  end
`else
`define FV_ASSERT(name, cond) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (cond)) \
    else $error("%m: %s failed", `"name`");
`define FV_ASSUME(name, cond) \
  name: assume property (@(posedge clk_i) disable iff (!rst_ni) (cond)) \
    else $error("%m: stimulus broke %s", `"name`");
`endif

// A lemma is proved by one task and assumed by the tasks that define FV_LEMMAS_ASSUMED
`ifdef FV_LEMMAS_ASSUMED
`define FV_LEMMA(name, cond) \
  always_comb begin \
    if (rst_ni) begin \
      name: assume (cond); \
    end \
  end
`else
`define FV_LEMMA(name, cond) `FV_ASSERT(name, cond)
`endif

`define FV_ONEHOT(x) (((x) != '0) && (((x) & ((x) - 1'b1)) == '0))

`endif

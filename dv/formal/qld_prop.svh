// =============================================================================
// qld_prop.svh : property macros for proofs and simulation
// =============================================================================

`ifndef QLD_PROP_SVH
`define QLD_PROP_SVH

// SymbiYosys takes an immediate check in a clocked block, Verilator the
// concurrent form. Both are off while rst_ni is low.
`ifdef FORMAL
`define QLD_PROVE(name, prop) \
  always_ff @(posedge clk_i) if (rst_ni) name : assert (prop);
`define QLD_REQUIRE(name, prop) \
  always_ff @(posedge clk_i) if (rst_ni) name : assume (prop);
`define QLD_REACH(name, prop) \
  always_ff @(posedge clk_i) if (rst_ni) name : cover (prop);
`else
`define QLD_PROVE(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: property failed");
`define QLD_REQUIRE(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: input contract broken");
`define QLD_REACH(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

// Every proof starts in reset
`ifdef FORMAL
`define QLD_START_IN_RESET \
  logic init_q = 1'b1; \
  always_ff @(posedge clk_i) init_q <= 1'b0; \
  always_comb if (init_q) assume (!rst_ni);
`else
`define QLD_START_IN_RESET
`endif

`endif

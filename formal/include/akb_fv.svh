// Proof properties in two forms: immediate for the formal flow, which takes
// no sequence operators, and concurrent for the simulator
`ifndef AKB_FV_SVH
`define AKB_FV_SVH

`ifdef FORMAL

`define AKB_FV_ASSERT(name, en, prop, clk, rst_n) \
  always_comb if ((rst_n) && (en)) name: assert (prop);

`define AKB_FV_ASSUME(name, en, prop, clk, rst_n) \
  always_comb if ((rst_n) && (en)) name: assume (prop);

`define AKB_FV_COVER(name, prop, clk, rst_n) \
  always_comb if (rst_n) name: cover (prop);

`else

`define AKB_FV_ASSERT(name, en, prop, clk, rst_n) \
  name: assert property (@(posedge (clk)) disable iff (!(rst_n)) (en) |-> (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define AKB_FV_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge (clk)) disable iff (!(rst_n)) (prop));

// an assumption of the proof is checked as an assertion in simulation
`define AKB_FV_ASSUME(name, en, prop, clk, rst_n) \
  `AKB_FV_ASSERT(name, en, prop, clk, rst_n)

`endif

`endif

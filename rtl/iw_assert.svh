`ifndef IW_ASSERT_SVH
`define IW_ASSERT_SVH

// concurrent checks on clk_i, quiet while rst_ni is low
`ifndef IW_NO_ASSERT

`define IW_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");

`define IW_ASSUME(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`define IW_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`define IW_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
    else $error("%m: %s unknown", `"sig`");

`else

`define IW_ASSERT(name, prop)
`define IW_ASSUME(name, prop)
`define IW_COVER(name, prop)
`define IW_ASSERT_KNOWN(name, sig)

`endif

// one-expression form for the proofs, read by yosys through slang
`ifdef IW_FORMAL
`define IW_PROVE(name, expr) \
  name : assert property (@(posedge clk_i) (!rst_ni || (expr)));
`else
`define IW_PROVE(name, expr)
`endif

`endif

`ifndef IW_FORMAL_SVH
`define IW_FORMAL_SVH

// concurrent form of a harness property, run in simulation with the unit assertions off
`ifndef IW_FORMAL

`define IW_CHECK(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) prop) \
    else $error("%m: %s", `"name`");

`else

`define IW_CHECK(name, prop)

`endif

`endif

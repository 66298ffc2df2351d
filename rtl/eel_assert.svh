`ifndef EEL_ASSERT_SVH
`define EEL_ASSERT_SVH

`ifndef SYNTHESIS

`define EEL_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed in %m", `"name`");

`define EEL_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (!$isunknown(sig))) \
    else $error("assertion %s failed in %m", `"name`");

`define EEL_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// for modules without a clock, checked on the settled values of every time step
`define EEL_ASSERT_COMB(name, prop) \
  name : assert final (prop) \
    else $error("assertion %s failed in %m", `"name`");

`else

`define EEL_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define EEL_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define EEL_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define EEL_ASSERT_COMB(name, prop)

`endif

`endif

// Assertion macros shared by every module
`ifndef HS_ASSERT_SVH
`define HS_ASSERT_SVH

// Synthesis and lint builds define HS_NO_ASSERT.
`ifndef HS_NO_ASSERT

`define HS_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

`define HS_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"sig`");

`define HS_ASSERT_INIT(name, prop) \
  initial begin : name \
    assert (prop) else $fatal(1, "%m: %s", `"name`"); \
  end

`define HS_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define HS_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define HS_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define HS_ASSERT_INIT(name, prop)
`define HS_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif

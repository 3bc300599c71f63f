// Assertion macros shared by every module of the block.

`ifndef HDC_ASSERT_SVH
`define HDC_ASSERT_SVH

`ifndef SYNTHESIS

// CONCURRENT CHECKS
`define HDC_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

`define HDC_ASSERT_NEVER(name, cond, clk = clk_i, rst_n = rst_ni) \
  `HDC_ASSERT(name, !(cond), clk, rst_n)

`define HDC_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `HDC_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Payload must hold while valid waits for ready
`define HDC_ASSERT_STABLE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  `HDC_ASSERT(name, ((valid) && !(ready)) |=> ((valid) && $stable(payload)), clk, rst_n)

`define HDC_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// ELABORATION CHECKS
`define HDC_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: %s", `"name`"); \
  end

`else

`define HDC_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define HDC_ASSERT_NEVER(name, cond, clk = clk_i, rst_n = rst_ni)
`define HDC_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define HDC_ASSERT_STABLE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define HDC_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define HDC_ASSERT_INIT(name, cond)

`endif

`endif

// Assertion macros

`ifndef DTX_ASSERT_SVH
`define DTX_ASSERT_SVH

`ifndef SYNTHESIS

// Check a property on every clock edge outside reset
`define DTX_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

// Check that a signal is never X or Z outside reset
`define DTX_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `DTX_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Check that a payload holds while valid waits for ready
`define DTX_ASSERT_STABLE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  `DTX_ASSERT(name, ((valid) && !(ready)) |=> ((valid) && $stable(payload)), clk, rst_n)

// Check that valid is never withdrawn before ready
`define DTX_ASSERT_HOLD(name, valid, ready, clk = clk_i, rst_n = rst_ni) \
  `DTX_ASSERT(name, ((valid) && !(ready)) |=> (valid), clk, rst_n)

// Count a cover point
`define DTX_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define DTX_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define DTX_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define DTX_ASSERT_STABLE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define DTX_ASSERT_HOLD(name, valid, ready, clk = clk_i, rst_n = rst_ni)
`define DTX_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif

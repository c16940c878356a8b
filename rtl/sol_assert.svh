`ifndef SOL_ASSERT_SVH
`define SOL_ASSERT_SVH

`ifdef SYNTHESIS
`define SOL_ASSERT_OFF
`elsif SOL_NO_ASSERT
`define SOL_ASSERT_OFF
`endif

`ifdef SOL_ASSERT_OFF

`define SOL_ASSERT(name, prop, clk, rst_n)
`define SOL_ASSERT_KNOWN(name, sig, clk, rst_n)
`define SOL_ASSUME(name, prop, clk, rst_n)
`define SOL_COVER(name, prop, clk, rst_n)
`define SOL_ASSERT_INIT(name, cond)

`else

`define SOL_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
  else $error("assertion %s failed in %m", `"name`");

`define SOL_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
  else $error("assertion %s failed in %m: unknown value", `"name`");

`define SOL_ASSUME(name, prop, clk, rst_n) \
  name : assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
  else $error("assumption %s failed in %m", `"name`");

`define SOL_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// parameter check, stops elaboration when cond is false
`define SOL_ASSERT_INIT(name, cond) \
  if (!(cond)) begin : name \
    $fatal(1, "parameter check %s failed in %m", `"name`"); \
  end

`endif

`endif

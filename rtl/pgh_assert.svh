// Assertion macros

`ifndef PGH_ASSERT_SVH
`define PGH_ASSERT_SVH

`ifndef SYNTHESIS
`define PGH_ASSERT(name, expression, clock = clk_i, reset_n = rst_ni) \
  name : assert property (@(posedge clock) disable iff (!(reset_n)) (expression)) \
    else $error("assertion %s failed", `"name`");
`define PGH_ASSERT_KNOWN(name, signal, clock = clk_i, reset_n = rst_ni) \
  name : assert property (@(posedge clock) disable iff (!(reset_n)) !$isunknown(signal)) \
    else $error("assertion %s failed", `"name`");
`define PGH_ASSERT_STABLE(name, valid, ready, payload, clock = clk_i, reset_n = rst_ni) \
  name : assert property (@(posedge clock) disable iff (!(reset_n)) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("assertion %s failed", `"name`");
`define PGH_COVER(name, expression, clock = clk_i, reset_n = rst_ni) \
  name : cover property (@(posedge clock) disable iff (!(reset_n)) (expression));
`else
`define PGH_ASSERT(name, expression, clock = clk_i, reset_n = rst_ni)
`define PGH_ASSERT_KNOWN(name, signal, clock = clk_i, reset_n = rst_ni)
`define PGH_ASSERT_STABLE(name, valid, ready, payload, clock = clk_i, reset_n = rst_ni)
`define PGH_COVER(name, expression, clock = clk_i, reset_n = rst_ni)
`endif

`endif

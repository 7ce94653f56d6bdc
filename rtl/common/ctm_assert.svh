// =============================================================================
// ctm_assert.svh : assertion macros
// =============================================================================

`ifndef CTM_ASSERT_SVH
`define CTM_ASSERT_SVH

`ifndef SYNTHESIS
`define CTM_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");
`define CTM_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");
`define CTM_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define CTM_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define CTM_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define CTM_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif

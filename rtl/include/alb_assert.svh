// =============================================================================
// alb_assert.svh : assertion macros used by every module
// =============================================================================

`ifndef ALB_ASSERT_SVH
`define ALB_ASSERT_SVH

`ifndef SYNTHESIS

// concurrent property on clk_i, disabled in reset
`define ALB_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assertion %m failed");

// concurrent property that must hold in and out of reset
`define ALB_ASSERT_ALWAYS(name, prop) \
  name: assert property (@(posedge clk_i) (prop)) \
    else $error("assertion %m failed");

// elaboration-time check on parameters
`define ALB_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "parameter check %m failed"); \
  end

// cover point on clk_i
`define ALB_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`else

`define ALB_ASSERT(name, prop)
`define ALB_ASSERT_ALWAYS(name, prop)
`define ALB_ASSERT_INIT(name, cond)
`define ALB_COVER(name, prop)

`endif

`endif

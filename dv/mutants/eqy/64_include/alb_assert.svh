// =============================================================================
// alb_assert.svh : empty assertion macros for the row 64 proof
// =============================================================================

// The proof reads the checker logic that SYNTHESIS leaves out, but not the
// concurrent properties, which the reader cannot take.

`ifndef ALB_ASSERT_SVH
`define ALB_ASSERT_SVH

`define ALB_ASSERT(name, prop)
`define ALB_ASSERT_ALWAYS(name, prop)
`define ALB_ASSERT_INIT(name, cond)
`define ALB_COVER(name, prop)

`endif

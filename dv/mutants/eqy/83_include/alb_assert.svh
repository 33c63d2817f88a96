// =============================================================================
// alb_assert.svh : empty assertion macros for the row 83 proof
// =============================================================================

// The proof reads the RTL without SYNTHESIS, so that the RAM wrapper keeps
// its behavioral array in place of the kit's macros, and drops the
// concurrent properties and cover points, which the reader cannot take.

`ifndef ALB_ASSERT_SVH
`define ALB_ASSERT_SVH

`define ALB_ASSERT(name, prop)
`define ALB_ASSERT_ALWAYS(name, prop)
`define ALB_ASSERT_INIT(name, cond)
`define ALB_COVER(name, prop)

`endif

// =============================================================================
// alb_sync.sv : multi-flop synchronizer for asynchronous inputs
// =============================================================================

`include "alb_assert.svh"

module alb_sync #(
    parameter int   STAGES      = 2,
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  logic [STAGES-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {STAGES{RESET_VALUE}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], d_i};
    end
  end

  assign q_o = stage_q[STAGES-1];

  `ALB_ASSERT_INIT(stages_a, STAGES >= 2)

endmodule

// =============================================================================
// alb_regfile_divider.sv : sequential ramp increment divider
// =============================================================================

`include "alb_assert.svh"

module alb_regfile_divider
  import alb_pkg::*;
(
    input  logic                clk_i,
    // The assertion macros read rst_ni in disable iff, beside the async reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                start_i,
    input  logic [  RAMP_W-1:0] length_i,
    output logic                busy_o,
    output logic                done_o,
    output logic [WEIGHT_W-1:0] quotient_o
);

  localparam int STEP_W = $clog2(WEIGHT_W);
  localparam int LAST_STEP = WEIGHT_W - 1;

  logic                busy_q;
  logic                done_q;
  logic [  STEP_W-1:0] step_q;
  logic [  RAMP_W-1:0] length_q;
  logic [  RAMP_W-1:0] remainder_q;
  logic [WEIGHT_W-1:0] quotient_q;

  // ---------------------------------------------------------------------------
  // Restoring step
  // ---------------------------------------------------------------------------
  // The dividend is WEIGHT_ONE, so only its top bit is set.
  logic                dividend_bit;
  logic [    RAMP_W:0] trial;
  logic                fits;
  logic [  RAMP_W-1:0] remainder_d;

  assign dividend_bit = (step_q == STEP_W'(LAST_STEP));
  assign trial        = {remainder_q, dividend_bit};
  assign fits         = (trial >= {1'b0, length_q});
  assign remainder_d  = fits ? RAMP_W'(trial - {1'b0, length_q}) : RAMP_W'(trial);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      done_q      <= 1'b0;
      step_q      <= '0;
      length_q    <= '0;
      remainder_q <= '0;
      quotient_q  <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        // A zero length has no ramp and takes increment 0 at once.
        busy_q      <= (length_i != '0);
        done_q      <= (length_i == '0);
        step_q      <= STEP_W'(LAST_STEP);
        length_q    <= length_i;
        remainder_q <= '0;
        quotient_q  <= '0;
      end else if (busy_q) begin
        remainder_q <= remainder_d;
        quotient_q  <= {quotient_q[WEIGHT_W-2:0], fits};
        step_q      <= step_q - 1'b1;
        if (step_q == '0) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign busy_o     = busy_q;
  assign done_o     = done_q;
  assign quotient_o = quotient_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(width_a, (1 << (WEIGHT_W - 1)) == WEIGHT_ONE)
  `ALB_ASSERT(start_idle_a, start_i |-> !busy_q)
  `ALB_ASSERT(remainder_below_length_a, busy_q |-> remainder_q < length_q)

endmodule

// =============================================================================
// alb_doppler_norm.sv : range gate and block floating point
// =============================================================================

`include "alb_assert.svh"

module alb_doppler_norm
  import alb_pkg::*;
  import alb_doppler_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic      [   GATE_W-1:0]                gate_i,
    input  dop_ctl_t                                 ctl_i,
    input  dop_sums_t                                sums_i,
    output dop_ctl_t                                 ctl_o,
    output logic      [   CELL_W-1:0]                group_o,
    output logic      [DOP_WORDS-1:0][PAYLOAD_W-1:0] words_o
);

  // verilog_format: off
  localparam int SUMS      = 3;                    // R0, Re R1, Im R1
  localparam int UPPER_W   = GATED_W - GATED_LOW;
  localparam int SCALED_W  = MANT_W + 2;           // one fraction bit kept for the rounding
  localparam int ROUND_W   = SCALED_W + 1;
  localparam int SQUARE_W  = 2 * GATED_W;
  // verilog_format: on

  typedef logic signed [GATED_W-1:0] gated_t;
  typedef logic signed [SUM_W-GATED_LOW-1:0] cell_upper_t;
  typedef logic signed [UPPER_W-1:0] upper_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [ROUND_W-1:0] round_t;

  localparam scaled_t SCALED_EDGE = scaled_t'((1 << (MANT_W + 1)) - 1);

  // ===========================================================================
  // Control
  // ===========================================================================
  // Only the last member's cells enter the gate, and only the last cell of a
  // gate leaves it.
  dop_ctl_t ctl_q[NORM_STAGES];
  dop_ctl_t gate_ctl;
  dop_ctl_t out_ctl;

  always_comb begin
    gate_ctl       = ctl_i;
    gate_ctl.valid = ctl_i.valid && ctl_i.last_member;
    out_ctl        = ctl_q[0];
    out_ctl.valid  = ctl_q[0].valid && ctl_q[0].group_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NORM_STAGES; s++) begin
        ctl_q[s] <= '0;
      end
    end else begin
      ctl_q[0] <= gate_ctl;
      ctl_q[1] <= out_ctl;
      for (int s = 2; s < NORM_STAGES; s++) begin
        ctl_q[s] <= ctl_q[s-1];
      end
    end
  end

  assign ctl_o = ctl_q[NORM_STAGES-1];

  // ===========================================================================
  // Range gate, low half
  // ===========================================================================
  logic signed [SUM_W-1:0]              cell_sum    [SUMS];
  logic        [ SUMS-1:0][GATED_LOW:0] lower_q;
  cell_upper_t                          cell_upper_q[SUMS];

  assign cell_sum[0] = sums_i.r0;
  assign cell_sum[1] = sums_i.re;
  assign cell_sum[2] = sums_i.im;

  always_ff @(posedge clk_i) begin
    if (gate_ctl.valid) begin
      for (int k = 0; k < SUMS; k++) begin
        lower_q[k] <= (gate_ctl.group_first ? '0 : {1'b0, lower_q[k][GATED_LOW-1:0]})
                    + {1'b0, cell_sum[k][GATED_LOW-1:0]};
        cell_upper_q[k] <= cell_sum[k][SUM_W-1:GATED_LOW];
      end
    end
  end

  // ===========================================================================
  // Range gate, high half
  // ===========================================================================
  // The low half's carry of a cell joins its high half one clock later
  upper_t                           upper_q      [SUMS];
  logic   [SUMS-1:0][GATED_LOW-1:0] lower_done_q;
  gated_t                           gated        [SUMS];

  always_ff @(posedge clk_i) begin
    if (ctl_q[0].valid) begin
      for (int k = 0; k < SUMS; k++) begin
        upper_q[k] <= (ctl_q[0].group_first ? '0 : upper_q[k])
                    + UPPER_W'(cell_upper_q[k]) + UPPER_W'(lower_q[k][GATED_LOW]);
        lower_done_q[k] <= lower_q[k][GATED_LOW-1:0];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < SUMS; k++) begin
      gated[k] = {upper_q[k], lower_done_q[k]};
    end
  end

  // ===========================================================================
  // Leading one of R0
  // ===========================================================================
  // The search gives the smallest shift that brings R0 below 2^MANT_W before
  // rounding. The rounding can still carry to 2^MANT_W, which the next but
  // one stage catches.
  function automatic logic [EXP_W-1:0] lead_shift(gated_t power);
    logic [EXP_W-1:0] shift = '0;
    for (int b = MANT_W; b < GATED_W - 1; b++) begin
      if (power[b]) begin
        shift = EXP_W'(b - MANT_W + 1);
      end
    end
    return shift;
  endfunction

  gated_t             lead_q  [SUMS];
  logic   [EXP_W-1:0] shift_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < SUMS; k++) begin
      lead_q[k] <= gated[k];
    end
    shift_q <= lead_shift(gated[0]);
  end

  // ===========================================================================
  // Shift
  // ===========================================================================
  // Each value is shifted by one less than the exponent, so its last bit is
  // the rounding half. |R1| <= R0 keeps the R1 values within SCALED_W bits.
  logic signed [GATED_W:0] doubled   [SUMS];
  scaled_t                 scaled_q  [SUMS];
  logic        [EXP_W-1:0] shift_2_q;

  always_comb begin
    for (int k = 0; k < SUMS; k++) begin
      doubled[k] = {lead_q[k], 1'b0};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < SUMS; k++) begin
      scaled_q[k] <= scaled_t'(doubled[k] >>> shift_q);
    end
    shift_2_q <= shift_q;
  end

  // ===========================================================================
  // Rounding carry
  // ===========================================================================
  // R0 at 2^(MANT_W + 1) - 1 after the shift would round up to 2^MANT_W, which
  // reads as a negative word, so the exponent takes one more in that case.
  logic                bump;
  scaled_t             picked_q[SUMS];
  logic    [EXP_W-1:0] exp_q;

  assign bump = scaled_q[0] == SCALED_EDGE;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < SUMS; k++) begin
      picked_q[k] <= bump ? scaled_q[k] >>> 1 : scaled_q[k];
    end
    exp_q <= shift_2_q + EXP_W'(bump);
  end

  // ===========================================================================
  // Rounded words
  // ===========================================================================
  round_t rounded[SUMS];

  always_comb begin
    for (int k = 0; k < SUMS; k++) begin
      rounded[k] = (round_t'(picked_q[k]) + round_t'(1)) >>> 1;
    end
  end

  // The output cell index is taken from a register, so that no path runs
  // from the configuration to the packer through the shift
  always_ff @(posedge clk_i) begin
    group_o    <= ctl_q[NORM_STAGES-2].cell_index >> gate_i;
    words_o[0] <= PAYLOAD_W'(exp_q);
    for (int k = 0; k < SUMS; k++) begin
      words_o[k+1] <= PAYLOAD_W'(rounded[k]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ALB_ASSERT_INIT(words_a, DOP_WORDS == SUMS + 1)
  `ALB_ASSERT_INIT(stages_a, NORM_STAGES == 6)
  `ALB_ASSERT_INIT(exp_fits_a, GATED_W - MANT_W < (1 << EXP_W))

`ifndef SYNTHESIS
  logic signed [SQUARE_W:0] r0_square;
  logic signed [SQUARE_W:0] r1_square;

  assign r0_square = (SQUARE_W + 1)'(gated[0]) * (SQUARE_W + 1)'(gated[0]);
  assign r1_square = (SQUARE_W + 1)'(gated[1]) * (SQUARE_W + 1)'(gated[1])
                   + (SQUARE_W + 1)'(gated[2]) * (SQUARE_W + 1)'(gated[2]);

  `ALB_ASSERT(power_sign_a, ctl_q[1].valid |-> !gated[0][GATED_W-1])
  `ALB_ASSERT(r1_within_r0_a, ctl_q[1].valid |-> r1_square <= r0_square)
  `ALB_ASSERT(r0_word_a, ctl_o.valid |-> words_o[1] < PAYLOAD_W'(1 << MANT_W))
`endif

  // Cover points
  `ALB_COVER(cov_exp_zero, ctl_o.valid && words_o[0] == '0)
  `ALB_COVER(cov_exp_max, ctl_o.valid && words_o[0] == PAYLOAD_W'(EXP_MAX))
  `ALB_COVER(cov_round_carry, ctl_q[3].valid && bump)

endmodule

// =============================================================================
// alb_doppler_wall.sv : state field rule and slow-time wall filter
// =============================================================================

`include "alb_assert.svh"

module alb_doppler_wall
  import alb_pkg::*;
  import alb_doppler_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic        [   WALL_W-1:0]                  wall_i,
    input  logic        [WALL_TAPS-1:0][WALL_COEF_W-1:0] taps_i,
    input  dop_ctl_t                                     ctl_i,
    input  dop_sample_t                                  x_i,
    input  dop_state_t                                   state_i,
    output dop_ctl_t                                     ctl_o,
    output dop_y_t                                       y_o,
    output dop_y_t                                       prev_o,
    output dop_sums_t                                    sums_o,
    output dop_sample_t [  HISTORY-1:0]                  history_o
);

  // verilog_format: off
  localparam int PART_W     = BEAM_W + COEF_HIGH;
  localparam int TREE_W     = PART_W + 2;
  localparam int ROUND_HALF = 1 << (WALL_SHIFT - 1);
  localparam int TAIL_SHIFT = WALL_SHIFT - COEF_LOW;
  localparam int HOLD       = WALL_STAGES - 2;  // field stage to the y stage
  // verilog_format: on

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [TREE_W-1:0] tree_t;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  // A line's configuration settles long before its first pair gets here, so
  // the taps and K are taken from flops to keep the ports off the multiplies.
  logic [   WALL_W-1:0]                  wall_q;
  logic [WALL_TAPS-1:0][WALL_COEF_W-1:0] taps_q;

  always_ff @(posedge clk_i) begin
    wall_q <= wall_i;
    taps_q <= taps_i;
  end

  // ===========================================================================
  // Control and input sample
  // ===========================================================================
  dop_ctl_t    ctl_q[WALL_STAGES];
  dop_sample_t x_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < WALL_STAGES; s++) begin
        ctl_q[s] <= '0;
      end
    end else begin
      ctl_q[0] <= ctl_i;
      for (int s = 1; s < WALL_STAGES; s++) begin
        ctl_q[s] <= ctl_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    x_q <= x_i;
  end

  assign ctl_o = ctl_q[WALL_STAGES-1];

  // ===========================================================================
  // Field rule
  // ===========================================================================
  // The memory is never cleared, so every field a member may not use is forced
  // to zero here. History slot j holds x_(m-1-j), written only if j < m. The
  // wall filter reads slot j - 1 for tap j <= K, and the sums and y only count
  // above member K, which starts them afresh.
  logic        [ MEMBER_W-1:0] member;
  logic                        state_live;
  dop_sample_t [WALL_TAPS-1:0] operand;
  dop_sample_t [  HISTORY-1:0] history;
  dop_sample_t [WALL_TAPS-1:0] operand_q;
  dop_sample_t [  HISTORY-1:0] history_q  [HOLD+1];
  dop_y_t                      prev_q     [HOLD+1];
  dop_sums_t                   sums_q     [HOLD+1];

  assign member     = ctl_q[0].member;
  assign state_live = member > MEMBER_W'(wall_q);

  always_comb begin
    operand[0] = x_q;
    history[0] = x_q;
    for (int j = 1; j < WALL_TAPS; j++) begin
      operand[j] = '0;
      if ((j <= int'(wall_q)) && (j <= int'(member))) begin
        operand[j] = state_i.history[j-1];
      end
    end
    for (int j = 1; j < HISTORY; j++) begin
      history[j] = '0;
      if (j <= int'(member)) begin
        history[j] = state_i.history[j-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    operand_q    <= operand;
    history_q[0] <= history;
    prev_q[0]    <= state_live ? state_i.y : '0;
    sums_q[0]    <= state_live ? state_i.sums : '0;
    for (int s = 1; s <= HOLD; s++) begin
      history_q[s] <= history_q[s-1];
      prev_q[s]    <= prev_q[s-1];
      sums_q[s]    <= sums_q[s-1];
    end
  end

  assign history_o = history_q[HOLD];
  assign prev_o    = prev_q[HOLD];
  assign sums_o    = sums_q[HOLD];

  // ===========================================================================
  // Partial products
  // ===========================================================================
  // Each 18x16 product is split over the coefficient halves, and the halves
  // meet after their own adder trees.
  part_t high_i_q[WALL_TAPS];
  part_t high_q_q[WALL_TAPS];
  part_t low_i_q [WALL_TAPS];
  part_t low_q_q [WALL_TAPS];

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < WALL_TAPS; j++) begin
      high_i_q[j] <= PART_W'(operand_q[j].i * $signed(taps_q[j][WALL_COEF_W-1:COEF_LOW]));
      high_q_q[j] <= PART_W'(operand_q[j].q * $signed(taps_q[j][WALL_COEF_W-1:COEF_LOW]));
      low_i_q[j]  <= PART_W'(operand_q[j].i * $signed({1'b0, taps_q[j][COEF_LOW-1:0]}));
      low_q_q[j]  <= PART_W'(operand_q[j].q * $signed({1'b0, taps_q[j][COEF_LOW-1:0]}));
    end
  end

  // ===========================================================================
  // Half sums
  // ===========================================================================
  // The rounding half of the final shift rides in the low tree
  tree_t high_i_sum_q;
  tree_t high_q_sum_q;
  tree_t low_i_sum_q;
  tree_t low_q_sum_q;

  always_ff @(posedge clk_i) begin
    high_i_sum_q <= (tree_t'(high_i_q[0]) + tree_t'(high_i_q[1]))
                  + (tree_t'(high_i_q[2]) + tree_t'(high_i_q[3]));
    high_q_sum_q <= (tree_t'(high_q_q[0]) + tree_t'(high_q_q[1]))
                  + (tree_t'(high_q_q[2]) + tree_t'(high_q_q[3]));
    low_i_sum_q  <= (tree_t'(low_i_q[0]) + tree_t'(low_i_q[1]))
                  + (tree_t'(low_i_q[2]) + tree_t'(low_i_q[3])) + tree_t'(ROUND_HALF);
    low_q_sum_q  <= (tree_t'(low_q_q[0]) + tree_t'(low_q_q[1]))
                  + (tree_t'(low_q_q[2]) + tree_t'(low_q_q[3])) + tree_t'(ROUND_HALF);
  end

  // ===========================================================================
  // Rounded output
  // ===========================================================================
  // (256 H + L) >> 14 equals (H + (L >> 8)) >> 6, so the low byte of the low
  // tree never enters a carry chain.
  always_ff @(posedge clk_i) begin
    y_o.i <= WALL_Y_W'((high_i_sum_q + (low_i_sum_q >>> COEF_LOW)) >>> TAIL_SHIFT);
    y_o.q <= WALL_Y_W'((high_q_sum_q + (low_q_sum_q >>> COEF_LOW)) >>> TAIL_SHIFT);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ALB_ASSERT_INIT(taps_a, WALL_TAPS == 4)
  `ALB_ASSERT_INIT(y_width_a, TREE_W - TAIL_SHIFT == WALL_Y_W)
  `ALB_ASSERT_INIT(stages_a, HOLD >= 1)

endmodule

// =============================================================================
// alb_comp_filter.sv : sixteen-tap chip filter over every lane
// =============================================================================

`include "alb_assert.svh"

module alb_comp_filter
  import alb_pkg::*;
#(
    parameter int SPC = 4
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      shift_i,
    input  logic                                      clear_i,
    input  logic signed [      SPC-1:0][  BEAM_W-1:0] data_i,
    input  coef_t       [CHIP_TAPS-1:0]               coef_i,
    output logic signed [      SPC-1:0][CHIP_F_W-1:0] data_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int WIN_SAMPLES = SPC + CHIP_TAPS - 1;
  localparam int HISTORY     = WIN_SAMPLES - SPC;
  localparam int LOW_W       = COEF_W / 2;
  localparam int HIGH_W      = COEF_W - LOW_W;
  localparam int PART_W      = BEAM_W + HIGH_W;
  localparam int QUAD_W      = PART_W + 2;
  localparam int HALF_W      = PART_W + 4;
  localparam int ACC_W       = BEAM_W + COEF_W + 4;
  localparam int QUADS       = CHIP_TAPS / 4;

  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(1) <<< (CHIP_SHIFT - 1);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Sample window
  // ---------------------------------------------------------------------------
  // Sample i holds x[SPC v - 15 + i] after beam word v, so lane l of the
  // filter reads samples l to l + 15.
  logic signed [BEAM_W-1:0] sample_q[WIN_SAMPLES];

  always_ff @(posedge clk_i) begin
    if (shift_i) begin
      for (int i = 0; i < HISTORY; i++) begin
        sample_q[i] <= clear_i ? '0 : sample_q[i+SPC];
      end
      for (int l = 0; l < SPC; l++) begin
        sample_q[HISTORY+l] <= data_i[l];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: partial products
  // ---------------------------------------------------------------------------
  // The 18x16 multiply is split over the coefficient halves to meet the slow
  // corner. Each half has its own adder tree, and the halves meet in stage 4.
  logic signed [PART_W-1:0] high_q[SPC][CHIP_TAPS];
  logic signed [PART_W-1:0] low_q [SPC][CHIP_TAPS];

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < SPC; l++) begin
      for (int t = 0; t < CHIP_TAPS; t++) begin
        high_q[l][t] <= PART_W'(sample_q[l+t] * $signed(coef_i[t][COEF_W-1:LOW_W]));
        low_q[l][t]  <= PART_W'(sample_q[l+t] * $signed({1'b0, coef_i[t][LOW_W-1:0]}));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: first two tree levels
  // ---------------------------------------------------------------------------
  logic signed [QUAD_W-1:0] high_quad_q[SPC][QUADS];
  logic signed [QUAD_W-1:0] low_quad_q [SPC][QUADS];

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < SPC; l++) begin
      for (int i = 0; i < QUADS; i++) begin
        high_quad_q[l][i] <= (QUAD_W'(high_q[l][4*i]) + QUAD_W'(high_q[l][4*i+1]))
                           + (QUAD_W'(high_q[l][4*i+2]) + QUAD_W'(high_q[l][4*i+3]));
        low_quad_q[l][i]  <= (QUAD_W'(low_q[l][4*i]) + QUAD_W'(low_q[l][4*i+1]))
                           + (QUAD_W'(low_q[l][4*i+2]) + QUAD_W'(low_q[l][4*i+3]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: last two tree levels
  // ---------------------------------------------------------------------------
  logic signed [HALF_W-1:0] high_sum_q[SPC];
  logic signed [HALF_W-1:0] low_sum_q [SPC];

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < SPC; l++) begin
      high_sum_q[l] <= (HALF_W'(high_quad_q[l][0]) + HALF_W'(high_quad_q[l][1]))
                     + (HALF_W'(high_quad_q[l][2]) + HALF_W'(high_quad_q[l][3]));
      low_sum_q[l]  <= (HALF_W'(low_quad_q[l][0]) + HALF_W'(low_quad_q[l][1]))
                     + (HALF_W'(low_quad_q[l][2]) + HALF_W'(low_quad_q[l][3]));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: recombined halves
  // ---------------------------------------------------------------------------
  logic signed [ACC_W-1:0] acc_q[SPC];

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < SPC; l++) begin
      acc_q[l] <= (ACC_W'(high_sum_q[l]) <<< LOW_W) + ACC_W'(low_sum_q[l]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: rounding
  // ---------------------------------------------------------------------------
  // The sum of sixteen products stays within 2^36, so the rounded value is
  // exact in CHIP_F_W bits and needs no limit.
  logic signed [ACC_W-1:0] rounded[SPC];

  always_comb begin
    for (int l = 0; l < SPC; l++) begin
      rounded[l] = acc_q[l] + ROUND_HALF;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < SPC; l++) begin
      data_o[l] <= rounded[l][ACC_W-1:CHIP_SHIFT];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(taps_a, (CHIP_TAPS == 16) && (QUADS == 4))
  `ALB_ASSERT_INIT(width_a, ACC_W - CHIP_SHIFT == CHIP_F_W)
  `ALB_ASSERT(clear_with_shift_a, clear_i |-> shift_i)

endmodule

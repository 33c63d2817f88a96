// =============================================================================
// alb_fir_lane.sv : eight-tap fractional-delay filter for one lane
// =============================================================================

`include "alb_assert.svh"

module alb_fir_lane
  import alb_pkg::*;
#(
    parameter int WIN = 16
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  coef_t       [   PHASES-1:0][ TAPS-1:0] coef_i,
    input  logic        [      WIN-1:0][ADC_W-1:0] win_data_i,
    input  logic        [WIN_OFF_W-1:0]            offset_i,
    input  logic        [  PHASE_W-1:0]            phase_i,
    output logic signed [    FIR_W-1:0]            data_o,
    output logic                                   sat_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int MAX_OFFSET = WIN - TAPS;
  localparam int LOW_W      = COEF_W / 2;
  localparam int HIGH_W     = COEF_W - LOW_W;
  localparam int PART_W     = ADC_W + HIGH_W;
  localparam int PAIR_W     = PART_W + 2;
  localparam int HALF_W     = PART_W + 3;
  localparam int ACC_W      = COEF_W + ADC_W + 3;
  localparam int ROUND_W    = ACC_W + 1;
  localparam int SHIFTED_W  = ROUND_W - FIR_SHIFT;

  localparam logic signed [  ROUND_W-1:0] ROUND_HALF = ROUND_W'(1) <<< (FIR_SHIFT - 1);
  localparam logic signed [SHIFTED_W-1:0] FIR_MAX    = SHIFTED_W'((1 << (FIR_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] FIR_MIN    = -SHIFTED_W'(1 << (FIR_W - 1));
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Stage 1: tap select and phase multiplexer
  // ---------------------------------------------------------------------------
  logic signed [TAPS-1:0][ADC_W-1:0] tap_d;
  logic signed [TAPS-1:0][ADC_W-1:0] tap_q;
  coef_t       [TAPS-1:0]            coef_q;

  always_comb begin
    tap_d = '0;
    for (int t = 0; t < TAPS; t++) begin
      for (int o = 0; o <= MAX_OFFSET; o++) begin
        if (offset_i == WIN_OFF_W'(o)) begin
          tap_d[t] = win_data_i[o+t];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    tap_q  <= tap_d;
    coef_q <= coef_i[phase_i];
  end

  // ---------------------------------------------------------------------------
  // Stage 2: partial products
  // ---------------------------------------------------------------------------
  // The 12x16 multiply is split over the coefficient halves to meet the slow
  // corner. Each half has its own adder tree, and the halves meet in stage 4.
  logic signed [PART_W-1:0] high_q[TAPS];
  logic signed [PART_W-1:0] low_q [TAPS];

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < TAPS; t++) begin
      high_q[t] <= PART_W'($signed(tap_q[t]) * $signed(coef_q[t][COEF_W-1:LOW_W]));
      low_q[t]  <= PART_W'($signed(tap_q[t]) * $signed({1'b0, coef_q[t][LOW_W-1:0]}));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: first two tree levels
  // ---------------------------------------------------------------------------
  logic signed [PAIR_W-1:0] high_pair_q[TAPS/4];
  logic signed [PAIR_W-1:0] low_pair_q [TAPS/4];

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < TAPS / 4; i++) begin
      high_pair_q[i] <= (PAIR_W'(high_q[4*i]) + PAIR_W'(high_q[4*i+1]))
                      + (PAIR_W'(high_q[4*i+2]) + PAIR_W'(high_q[4*i+3]));
      low_pair_q[i]  <= (PAIR_W'(low_q[4*i]) + PAIR_W'(low_q[4*i+1]))
                      + (PAIR_W'(low_q[4*i+2]) + PAIR_W'(low_q[4*i+3]));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: last tree level and recombined halves
  // ---------------------------------------------------------------------------
  logic signed [HALF_W-1:0] high_sum;
  logic signed [HALF_W-1:0] low_sum;
  logic signed [ ACC_W-1:0] acc_q;

  always_comb begin
    high_sum = HALF_W'(high_pair_q[0]) + HALF_W'(high_pair_q[1]);
    low_sum  = HALF_W'(low_pair_q[0]) + HALF_W'(low_pair_q[1]);
  end

  always_ff @(posedge clk_i) begin
    acc_q <= (ACC_W'(high_sum) <<< LOW_W) + ACC_W'(low_sum);
  end

  // ---------------------------------------------------------------------------
  // Stage 5: rounding
  // ---------------------------------------------------------------------------
  logic signed [ROUND_W-1:0] rounded_q;

  always_ff @(posedge clk_i) begin
    rounded_q <= ROUND_W'(acc_q) + ROUND_HALF;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: saturation
  // ---------------------------------------------------------------------------
  logic signed [SHIFTED_W-1:0] shifted;
  logic signed [    FIR_W-1:0] data_d;
  logic                        sat_d;

  always_comb begin
    shifted = SHIFTED_W'(rounded_q >>> FIR_SHIFT);
    sat_d   = 1'b1;
    if (shifted > FIR_MAX) begin
      data_d = FIR_MAX[FIR_W-1:0];
    end else if (shifted < FIR_MIN) begin
      data_d = FIR_MIN[FIR_W-1:0];
    end else begin
      data_d = shifted[FIR_W-1:0];
      sat_d  = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    data_o <= data_d;
    sat_o  <= sat_d;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(taps_a, TAPS == 8)
  `ALB_ASSERT_INIT(window_a, (MAX_OFFSET >= 0) && (MAX_OFFSET < (1 << WIN_OFF_W)))
  `ALB_ASSERT(sat_at_limit_a,
              sat_o |-> (data_o == FIR_MAX[FIR_W-1:0]) || (data_o == FIR_MIN[FIR_W-1:0]))

endmodule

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
  localparam int PROD_W     = COEF_W + ADC_W;
  localparam int LEVEL1_W   = PROD_W + 1;
  localparam int LEVEL2_W   = PROD_W + 2;
  localparam int ACC_W      = PROD_W + 3;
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
  // Stage 2: products
  // ---------------------------------------------------------------------------
  logic signed [PROD_W-1:0] prod_q[TAPS];

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < TAPS; t++) begin
      prod_q[t] <= PROD_W'($signed(tap_q[t]) * $signed(coef_q[t]));
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 3 to 5: adder tree
  // ---------------------------------------------------------------------------
  logic signed [LEVEL1_W-1:0] level1_q[TAPS/2];
  logic signed [LEVEL2_W-1:0] level2_q[TAPS/4];
  logic signed [   ACC_W-1:0] acc_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < TAPS / 2; i++) begin
      level1_q[i] <= LEVEL1_W'(prod_q[2*i]) + LEVEL1_W'(prod_q[2*i+1]);
    end
    for (int i = 0; i < TAPS / 4; i++) begin
      level2_q[i] <= LEVEL2_W'(level1_q[2*i]) + LEVEL2_W'(level1_q[2*i+1]);
    end
    acc_q <= ACC_W'(level2_q[0]) + ACC_W'(level2_q[1]);
  end

  // ---------------------------------------------------------------------------
  // Stage 6: rounding and saturation
  // ---------------------------------------------------------------------------
  logic signed [  ROUND_W-1:0] rounded;
  logic signed [SHIFTED_W-1:0] shifted;
  logic signed [    FIR_W-1:0] data_d;
  logic                        sat_d;

  always_comb begin
    rounded = ROUND_W'(acc_q) + ROUND_HALF;
    shifted = SHIFTED_W'(rounded >>> FIR_SHIFT);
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

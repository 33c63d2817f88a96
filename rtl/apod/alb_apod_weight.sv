// =============================================================================
// alb_apod_weight.sv : ramp weight of one ring for one lane
// =============================================================================

`include "alb_assert.svh"

module alb_apod_weight
  import alb_pkg::*;
#(
    parameter int SPC  = 4,
    parameter int LANE = 0
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                valid_i,
    input  logic [  WORD_W-1:0] word_i,
    input  logic [  RAMP_W-1:0] join_depth_i,
    input  logic [  RAMP_W-1:0] ramp_len_i,
    input  logic [WEIGHT_W-1:0] ramp_inc_i,
    output logic [WEIGHT_W-1:0] weight_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int LANE_W   = $clog2(MAX_SPC);
  localparam int SAMPLE_W = WORD_W + LANE_W;
  localparam int DIST_W   = SAMPLE_W + 1;
  localparam int PROD_W   = RAMP_W + WEIGHT_W;

  localparam logic [WEIGHT_W-1:0] WEIGHT_FULL = WEIGHT_W'(WEIGHT_ONE);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Stage 1: distance into the ramp
  // ---------------------------------------------------------------------------
  logic        [SAMPLE_W-1:0] sample;
  logic signed [  DIST_W-1:0] distance;
  logic                       before_d;
  logic                       after_d;
  logic                       before_q;
  logic                       after_q;
  logic        [  RAMP_W-1:0] step_q;

  always_comb begin
    sample   = SAMPLE_W'(word_i) * SAMPLE_W'(SPC) + SAMPLE_W'(LANE);
    distance = $signed({1'b0, sample}) - $signed(DIST_W'(join_depth_i));
    before_d = distance < 0;
    after_d  = !before_d && (distance >= $signed(DIST_W'(ramp_len_i)));
  end

  always_ff @(posedge clk_i) begin
    before_q <= before_d;
    after_q  <= after_d;
    step_q   <= distance[RAMP_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Stage 2: weight
  // ---------------------------------------------------------------------------
  // Inside the ramp the product stays below WEIGHT_ONE because ramp_inc is
  // floor(32768 / ramp_len), so only its low bits are kept.
  logic [  PROD_W-1:0] product;
  logic [WEIGHT_W-1:0] weight_d;

  always_comb begin
    product = PROD_W'(step_q) * PROD_W'(ramp_inc_i);
    if (before_q) begin
      weight_d = '0;
    end else if (after_q) begin
      weight_d = WEIGHT_FULL;
    end else begin
      weight_d = product[WEIGHT_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    weight_o <= weight_d;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(lane_a, (LANE >= 0) && (LANE < SPC) && (SPC <= MAX_SPC))
  `ALB_ASSERT_INIT(sample_width_a, BEAM_MAX <= (1 << SAMPLE_W) && SAMPLE_W >= DEPTH_W)
  `ALB_ASSERT(sample_in_beam_a, valid_i |-> int'(sample) < BEAM_MAX)
  `ALB_ASSERT(ramp_product_a, $past(valid_i)
                              && !before_q && !after_q |-> product < PROD_W'(WEIGHT_ONE))

endmodule

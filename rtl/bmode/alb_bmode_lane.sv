// =============================================================================
// alb_bmode_lane.sv : detected byte of one IQ pair
// =============================================================================

`include "alb_assert.svh"

module alb_bmode_lane
  import alb_pkg::*;
  import alb_bmode_pkg::*;
(
    input  logic                                        clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                        valid_i,
    input  logic signed [       BEAM_W-1:0]             i_i,
    input  logic signed [       BEAM_W-1:0]             q_i,
    input  logic        [          K_W-1:0]             depth_i,
    input  logic        [BMODE_SLOPE_W-1:0]             slope_i,
    input  logic        [BMODE_FLOOR_W-1:0]             floor_i,
    input  logic        [  GAIN_POINTS-1:0][GAIN_W-1:0] gain_i,
    output logic        [       BYTE_W-1:0]             byte_o
);

  // verilog_format: off
  localparam int POWER_HIGH    = POWER_W - POWER_LOW;
  localparam int SEG_TOP       = POWER_W - 2;                // x[34] is the top bit of s
  localparam int MANTISSA_W    = SEG_W + SEG_POS_W;
  localparam int SEG_POS_HIGH  = SEG_POS_W - SEG_POS_LOW;
  localparam int INTERP_LOW_W  = STEP_W + SEG_POS_LOW;
  localparam int INTERP_HIGH_W = STEP_W + SEG_POS_HIGH;
  localparam int LOG_ROUND     = 1 << (LOG_FRAC_W - 1);
  localparam int GAIN_ROUND    = 1 << (GAIN_SEG_SHIFT - 1);
  localparam int LOW_CARRY_W   = 2;                          // three terms of BYTE_SHIFT bits
  localparam int LOW_SUM_W     = BYTE_SHIFT + LOW_CARRY_W;
  localparam int BYTE_ROUND    = 1 << (BYTE_SHIFT - 1);
  localparam int LAMBDA_MAX    = 35 * 1024;
  localparam int LEVEL_MIN     = -98303;
  localparam int LEVEL_MAX     = 68607;
  localparam int BYTE_MAX      = (1 << BYTE_W) - 1;
  // verilog_format: on

  typedef logic signed [BEAM_W-1:0] sample_t;
  typedef logic signed [HALF_W:0] half_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic signed [GAIN_W-1:0] gain_t;
  typedef logic signed [GAIN_STEP_W-1:0] gain_step_t;
  typedef logic signed [GAIN_PROD_W-1:0] gain_prod_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [SLOPE_PART_W-1:0] slope_part_t;
  typedef logic signed [CODE_W-1:0] code_t;

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================
  // Only the checks read it, and the datapath runs on every cycle
  logic [LANE_STAGES-2:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LANE_STAGES-3:0], valid_i};
    end
  end

  // ===========================================================================
  // Partial squares
  // ===========================================================================
  // Each sample is cut into a signed high half and an unsigned low half of
  // HALF_W bits, so every multiply is 10 x 10
  typedef struct packed {
    part_t high;
    part_t mixed;
    part_t low;
  } square_parts_t;

  function automatic square_parts_t square_parts(sample_t value);
    half_t         high;
    half_t         low;
    square_parts_t parts;
    high        = half_t'(value >>> HALF_W);
    low         = half_t'({1'b0, value[HALF_W-1:0]});
    parts.high  = PART_W'(high * high);
    parts.mixed = PART_W'(high * low);
    parts.low   = PART_W'(low * low);
    return parts;
  endfunction

  square_parts_t i_parts_q;
  square_parts_t q_parts_q;
  logic          zero_q    [LANE_STAGES-1];

  always_ff @(posedge clk_i) begin
    i_parts_q <= square_parts(i_i);
    q_parts_q <= square_parts(q_i);
    zero_q[0] <= i_i == '0 && q_i == '0;
    for (int s = 1; s < LANE_STAGES - 1; s++) begin
      zero_q[s] <= zero_q[s-1];
    end
  end

  // ===========================================================================
  // Squares
  // ===========================================================================
  // The high and low squares do not overlap, so they join without an adder
  function automatic power_t square_of(square_parts_t parts);
    logic signed [POWER_W-1:0] mixed;
    mixed = POWER_W'(parts.mixed);
    return {parts.high[2*HALF_W-1:0], parts.low[2*HALF_W-1:0]} + power_t'(mixed <<< (HALF_W + 1));
  endfunction

  power_t i_square_q;
  power_t q_square_q;

  always_ff @(posedge clk_i) begin
    i_square_q <= square_of(i_parts_q);
    q_square_q <= square_of(q_parts_q);
  end

  // ===========================================================================
  // Power, split sum
  // ===========================================================================
  logic [POWER_LOW:0]    power_low_q;
  logic [POWER_HIGH-1:0] power_high_q;

  always_ff @(posedge clk_i) begin
    power_low_q  <= (POWER_LOW + 1)'(i_square_q[POWER_LOW-1:0])
                  + (POWER_LOW + 1)'(q_square_q[POWER_LOW-1:0]);
    power_high_q <= i_square_q[POWER_W-1:POWER_LOW] + q_square_q[POWER_W-1:POWER_LOW];
  end

  // ===========================================================================
  // Power, carry into the high half
  // ===========================================================================
  power_t power_q;

  always_ff @(posedge clk_i) begin
    power_q <= {power_high_q + POWER_HIGH'(power_low_q[POWER_LOW]), power_low_q[POWER_LOW-1:0]};
  end

  // ===========================================================================
  // Leading one
  // ===========================================================================
  // The search gives e and the left shift 35 - e that sets bit 35. p = 0
  // gives e = 0 and a zero mantissa, and its byte is forced to 0 later.
  typedef struct packed {
    logic [EXP_W-1:0] exponent;
    logic [EXP_W-1:0] shift;
  } lead_t;

  function automatic lead_t lead_one(power_t power);
    lead_t lead;
    lead.exponent = '0;
    lead.shift    = EXP_W'(POWER_W - 1);
    for (int b = 0; b < POWER_W; b++) begin
      if (power[b]) begin
        lead.exponent = EXP_W'(b);
        lead.shift    = EXP_W'(POWER_W - 1 - b);
      end
    end
    return lead;
  endfunction

  power_t lead_power_q;
  lead_t  lead_q;

  always_ff @(posedge clk_i) begin
    lead_power_q <= power_q;
    lead_q       <= lead_one(power_q);
  end

  // ===========================================================================
  // Normalising shift
  // ===========================================================================
  function automatic logic [MANTISSA_W-1:0] mantissa_of(power_t power, logic [EXP_W-1:0] shift);
    return MANTISSA_W'((power << shift) >> (SEG_TOP + 1 - MANTISSA_W));
  endfunction

  logic [MANTISSA_W-1:0] mantissa;
  logic [     SEG_W-1:0] segment_q;
  logic [ SEG_POS_W-1:0] position_q[2];
  logic [     EXP_W-1:0] exp_q     [4];

  assign mantissa = mantissa_of(lead_power_q, lead_q.shift);

  always_ff @(posedge clk_i) begin
    segment_q     <= mantissa[MANTISSA_W-1:SEG_POS_W];
    position_q[0] <= mantissa[SEG_POS_W-1:0];
    position_q[1] <= position_q[0];
    exp_q[0]      <= lead_q.exponent;
    for (int s = 1; s < 4; s++) begin
      exp_q[s] <= exp_q[s-1];
    end
  end

  // ===========================================================================
  // Table look-up
  // ===========================================================================
  logic [TABLE_W-1:0] base_q [3];
  logic [ STEP_W-1:0] step_q;

  always_ff @(posedge clk_i) begin
    base_q[0] <= LOG_TABLE[(SEG_W+1)'(segment_q)];
    step_q    <= LOG_STEP[segment_q];
    base_q[1] <= base_q[0];
    base_q[2] <= base_q[1];
  end

  // ===========================================================================
  // Interpolation, partial products
  // ===========================================================================
  logic [ INTERP_LOW_W-1:0] interp_low_q;
  logic [INTERP_HIGH_W-1:0] interp_high_q;

  always_ff @(posedge clk_i) begin
    interp_low_q  <= INTERP_LOW_W'(step_q * position_q[1][SEG_POS_LOW-1:0]);
    interp_high_q <= INTERP_HIGH_W'(step_q * position_q[1][SEG_POS_W-1:SEG_POS_LOW]);
  end

  // ===========================================================================
  // Interpolation, rounded step
  // ===========================================================================
  logic [INTERP_W-1:0] interp;
  logic [  STEP_W-1:0] fraction_q;

  assign interp = (INTERP_W'(interp_high_q) << SEG_POS_LOW) + INTERP_W'(interp_low_q)
                + INTERP_W'(LOG_ROUND);

  always_ff @(posedge clk_i) begin
    fraction_q <= STEP_W'(interp >> LOG_FRAC_W);
  end

  // ===========================================================================
  // Logarithm
  // ===========================================================================
  logic [LOG_W-1:0] lambda_q;

  always_ff @(posedge clk_i) begin
    lambda_q <= {exp_q[3], LOG_FRAC_W'(0)} + LOG_W'(base_q[2]) + LOG_W'(fraction_q);
  end

  // ===========================================================================
  // Depth gain, segment
  // ===========================================================================
  logic [SEGMENT_W-1:0] gain_segment_q;
  logic [ OFFSET_W-1:0] offset_q       [3];

  always_ff @(posedge clk_i) begin
    gain_segment_q <= depth_i[K_W-1:GAIN_SEG_SHIFT];
    offset_q[0]    <= depth_i[GAIN_SEG_SHIFT-1:0];
    offset_q[1]    <= offset_q[0];
    offset_q[2]    <= offset_q[1];
  end

  // ===========================================================================
  // Depth gain, table points
  // ===========================================================================
  // Point j + 1 is read from the table shifted by one, so both reads take
  // the 5-bit segment and never pass the end of the table
  logic  [GAIN_POINTS-2:0][GAIN_W-1:0] gain_lower;
  logic  [GAIN_POINTS-2:0][GAIN_W-1:0] gain_upper;
  gain_t                               gain_low_q  [4];
  gain_t                               gain_high_q;

  assign gain_lower = gain_i[GAIN_POINTS-2:0];
  assign gain_upper = gain_i[GAIN_POINTS-1:1];

  always_ff @(posedge clk_i) begin
    gain_low_q[0] <= gain_lower[gain_segment_q];
    gain_high_q   <= gain_upper[gain_segment_q];
    for (int s = 1; s < 4; s++) begin
      gain_low_q[s] <= gain_low_q[s-1];
    end
  end

  // ===========================================================================
  // Depth gain, slope of the segment
  // ===========================================================================
  gain_step_t gain_step_q;

  always_ff @(posedge clk_i) begin
    gain_step_q <= GAIN_STEP_W'(gain_high_q) - GAIN_STEP_W'(gain_low_q[0]);
  end

  // ===========================================================================
  // Depth gain, partial products
  // ===========================================================================
  gain_prod_t gain_part_low_q;
  gain_prod_t gain_part_high_q;

  always_ff @(posedge clk_i) begin
    gain_part_low_q <= GAIN_PROD_W'(gain_step_q * $signed({1'b0, offset_q[2][OFFSET_LOW-1:0]}));
    gain_part_high_q <= GAIN_PROD_W'(gain_step_q * $signed(
        {1'b0, offset_q[2][OFFSET_W-1:OFFSET_LOW]}
    ));
  end

  // ===========================================================================
  // Depth gain, rounded step
  // ===========================================================================
  gain_prod_t gain_prod;
  gain_step_t gain_term_q;

  assign gain_prod = (gain_part_high_q <<< OFFSET_LOW) + gain_part_low_q + GAIN_PROD_W'(GAIN_ROUND);

  always_ff @(posedge clk_i) begin
    gain_term_q <= GAIN_STEP_W'(gain_prod >>> GAIN_SEG_SHIFT);
  end

  // ===========================================================================
  // Depth gain and floor
  // ===========================================================================
  gain_step_t gain_q;
  level_t     offset_level_q[4];

  always_ff @(posedge clk_i) begin
    gain_q            <= GAIN_STEP_W'(gain_low_q[3]) + gain_term_q;
    offset_level_q[0] <= LEVEL_W'(gain_q) - LEVEL_W'({1'b0, floor_i});
    for (int s = 1; s < 4; s++) begin
      offset_level_q[s] <= offset_level_q[s-1];
    end
  end

  // ===========================================================================
  // Level
  // ===========================================================================
  level_t level_q;

  always_ff @(posedge clk_i) begin
    level_q <= $signed({2'b00, lambda_q}) + offset_level_q[3];
  end

  // ===========================================================================
  // Slope, partial products
  // ===========================================================================
  slope_part_t slope_low_q;
  slope_part_t slope_high_q;

  always_ff @(posedge clk_i) begin
    slope_low_q  <= SLOPE_PART_W'(level_q * $signed({1'b0, slope_i[SLOPE_LOW-1:0]}));
    slope_high_q <= SLOPE_PART_W'(level_q * $signed({1'b0, slope_i[BMODE_SLOPE_W-1:SLOPE_LOW]}));
  end

  // ===========================================================================
  // Slope, split sum
  // ===========================================================================
  // Both partial products and the rounding half are cut at BYTE_SHIFT. The
  // low sum's carry joins the high sum one stage later.
  logic  [  LOW_SUM_W-1:0] scaled_low;
  logic  [LOW_CARRY_W-1:0] scaled_carry_q;
  code_t                   scaled_high_q;

  assign scaled_low = LOW_SUM_W'({slope_high_q[BYTE_SHIFT-SLOPE_LOW-1:0], SLOPE_LOW'(0)})
                    + LOW_SUM_W'(slope_low_q[BYTE_SHIFT-1:0]) + LOW_SUM_W'(BYTE_ROUND);

  always_ff @(posedge clk_i) begin
    scaled_carry_q <= LOW_CARRY_W'(scaled_low >> BYTE_SHIFT);
    scaled_high_q  <= CODE_W'(slope_high_q >>> (BYTE_SHIFT - SLOPE_LOW))
                    + CODE_W'(slope_low_q >>> BYTE_SHIFT);
  end

  // ===========================================================================
  // Byte
  // ===========================================================================
  code_t code;
  logic  clamp_low;
  logic  clamp_high;

  assign code       = scaled_high_q + CODE_W'(scaled_carry_q);
  assign clamp_low  = code[CODE_W-1];
  assign clamp_high = !code[CODE_W-1] && code[CODE_W-2:BYTE_W] != '0;

  always_ff @(posedge clk_i) begin
    if (zero_q[LANE_STAGES-2] || clamp_low) begin
      byte_o <= '0;
    end else if (clamp_high) begin
      byte_o <= BYTE_W'(BYTE_MAX);
    end else begin
      byte_o <= code[BYTE_W-1:0];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ALB_ASSERT_INIT(stages_a, LANE_STAGES == 14)
  `ALB_ASSERT_INIT(halves_a, 2 * HALF_W == BEAM_W && 4 * HALF_W == POWER_W)
  `ALB_ASSERT_INIT(table_a, LOG_SEGMENTS == (1 << SEG_W) && MANTISSA_W + 1 < POWER_W)
  `ALB_ASSERT_INIT(depth_a, (1 << K_W) == LINE_MAX && GAIN_POINTS == (1 << SEGMENT_W) + 1)

`ifndef SYNTHESIS
  power_t power_check;

  assign power_check = POWER_W'(i_i * i_i) + POWER_W'(q_i * q_i);

  // p, e, lambda and v stay inside the ranges of the rule
  `ALB_ASSERT(power_exact_a, valid_i |-> ##4 power_q == $past(power_check, 4))
  `ALB_ASSERT(power_range_a, valid_q[3] |-> power_q <= power_t'(1) << (POWER_W - 1))
  `ALB_ASSERT(lead_a,
              valid_q[4] && lead_power_q != '0 |-> lead_power_q >> lead_q.exponent == power_t'(1))
  `ALB_ASSERT(lambda_range_a, valid_q[9] |-> 32'(lambda_q) <= LAMBDA_MAX)
  `ALB_ASSERT(level_range_a, valid_q[10] |-> 32'(level_q) >= LEVEL_MIN && 32'(level_q) <= LEVEL_MAX)
`endif

  // Cover points
  `ALB_COVER(cov_power_zero, valid_q[0] && zero_q[0])
  `ALB_COVER(cov_power_max, valid_q[4] && lead_q.exponent == EXP_W'(POWER_W - 1))
  `ALB_COVER(cov_segment_last, valid_q[0] && gain_segment_q == '1)
  `ALB_COVER(cov_depth_zero, valid_q[0] && gain_segment_q == '0 && offset_q[0] == '0)
  `ALB_COVER(cov_slope_zero, valid_q[10] && slope_i == '0)
  `ALB_COVER(cov_slope_max, valid_q[10] && slope_i == '1)
  `ALB_COVER(cov_clamp_low, valid_q[12] && !zero_q[LANE_STAGES-2] && clamp_low)
  `ALB_COVER(cov_clamp_high, valid_q[12] && !zero_q[LANE_STAGES-2] && clamp_high)

endmodule

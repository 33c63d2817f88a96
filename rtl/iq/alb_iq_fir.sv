// =============================================================================
// alb_iq_fir.sv : symmetric decimation filter of one IQ channel
// =============================================================================

`include "alb_assert.svh"

module alb_iq_fir
  import alb_pkg::*;
  import alb_iq_pkg::*;
#(
    parameter  int SPC   = 4,
    localparam int SLOTS = SPC / 2
) (
    input  logic                                         clk_i,
    input  decim_e                                       decim_i,
    input  logic signed [IQ_HISTORY-1:0][    BEAM_W-1:0] window_i,
    output logic signed [     SLOTS-1:0][IQ_ROUND_W-1:0] sum_o
);

  // verilog_format: off
  localparam int FACTORS = 3;
  localparam int LEVEL_2 = IQ_TAPS / 4;
  localparam int LEVEL_3 = IQ_TAPS / 8;
  localparam int LEVEL_4 = IQ_TAPS / 16;
  localparam int GROUP_2 = 8;   // products per pair, by 2
  localparam int GROUP_4 = 16;  // products per pair, by 4
  // verilog_format: on

  typedef logic signed [BEAM_W-1:0] sample_t;
  typedef logic signed [IQ_PRE_W-1:0] pre_t;
  typedef logic signed [IQ_COEF_W-1:0] coef_t;
  typedef logic signed [IQ_PRODUCT_W-1:0] product_t;
  typedef logic signed [IQ_SUM_W-1:0] sum_t;

  // ===========================================================================
  // Tap geometry
  // ===========================================================================
  typedef struct packed {
    logic  active;
    logic  pair;
    int    newer;
    int    older;
    coef_t coef;
  } tap_t;

  // Multiplier k serves slot k / 4D at offset k mod 4D from its centre
  function automatic tap_t tap_of(int factor, int k);
    tap_t tap;
    int   slot = k / (4 * factor);
    int   offset = k % (4 * factor);
    int   centre = iq_centre_age(factor, SPC, slot);
    tap.active = slot < iq_slots(factor, SPC);
    tap.pair   = offset != 0;
    tap.newer  = tap.active ? centre - offset : 0;
    tap.older  = tap.active ? centre + offset : 0;
    tap.coef   = tap.active ? iq_coef(factor, offset) : '0;
    return tap;
  endfunction

  function automatic int factor_of_code(int code);
    return 2 << code;
  endfunction

  // ===========================================================================
  // Pre-add of the symmetric taps
  // ===========================================================================
  // The coefficients follow the factor of the line, which holds for the
  // whole line, so they feed the multipliers without a register
  pre_t  [IQ_TAPS-1:0] pre_q;
  coef_t [IQ_TAPS-1:0] coef;

  for (genvar k = 0; k < IQ_TAPS; k++) begin : g_tap
    sample_t [FACTORS-1:0] newer;
    sample_t [FACTORS-1:0] older;
    coef_t   [FACTORS-1:0] factor_coef;
    pre_t                  pre;

    for (genvar code = 0; code < FACTORS; code++) begin : g_factor
      localparam tap_t TAP = tap_of(factor_of_code(code), k);

      if (TAP.active) begin : g_active
        assign newer[code] = window_i[TAP.newer];
        assign older[code] = TAP.pair ? window_i[TAP.older] : '0;
      end else begin : g_idle
        assign newer[code] = '0;
        assign older[code] = '0;
      end
      assign factor_coef[code] = TAP.coef;
    end

    always_comb begin
      unique case (decim_i)
        DECIM_2: pre = pre_t'(newer[0]) + pre_t'(older[0]);
        DECIM_4: pre = pre_t'(newer[1]) + pre_t'(older[1]);
        default: pre = pre_t'(newer[2]) + pre_t'(older[2]);
      endcase
    end

    always_comb begin
      unique case (decim_i)
        DECIM_2: coef[k] = factor_coef[0];
        DECIM_4: coef[k] = factor_coef[1];
        default: coef[k] = factor_coef[2];
      endcase
    end

    always_ff @(posedge clk_i) begin
      pre_q[k] <= pre;
    end
  end

  // ===========================================================================
  // Products
  // ===========================================================================
  product_t [IQ_TAPS-1:0] product_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < IQ_TAPS; k++) begin
      product_q[k] <= product_t'(pre_q[k]) * product_t'(coef[k]);
    end
  end

  // ===========================================================================
  // Adder tree
  // ===========================================================================
  sum_t [LEVEL_2-1:0] level_2;
  sum_t [LEVEL_2-1:0] level_2_q;
  sum_t [LEVEL_3-1:0] level_3;
  sum_t [LEVEL_3-1:0] level_3_q;
  sum_t [LEVEL_4-1:0] level_4;
  sum_t [LEVEL_4-1:0] level_4_q;

  always_comb begin
    for (int n = 0; n < LEVEL_2; n++) begin
      level_2[n] = (sum_t'(product_q[4*n]) + sum_t'(product_q[4*n+1])) +
          (sum_t'(product_q[4*n+2]) + sum_t'(product_q[4*n+3]));
    end
    for (int n = 0; n < LEVEL_3; n++) begin
      level_3[n] = level_2_q[2*n] + level_2_q[2*n+1];
    end
    for (int n = 0; n < LEVEL_4; n++) begin
      level_4[n] = level_3[2*n] + level_3[2*n+1];
    end
  end

  always_ff @(posedge clk_i) begin
    level_2_q <= level_2;
    level_3_q <= level_3;
    level_4_q <= level_4;
  end

  // ===========================================================================
  // Pair sums and rounding
  // ===========================================================================
  sum_t [SLOTS-1:0] total;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      unique case (decim_i)
        DECIM_2: total[slot] = level_3_q[slot];
        DECIM_4: total[slot] = level_4_q[0];
        default: total[slot] = level_4_q[0] + level_4_q[1];
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      sum_o[slot] <= IQ_ROUND_W'((total[slot] + sum_t'(1 << (IQ_SHIFT - 1))) >>> IQ_SHIFT);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ALB_ASSERT_INIT(taps_cover_largest_a, IQ_TAPS == 4 * iq_factor(DECIM_8))
  `ALB_ASSERT_INIT(slots_fit_groups_a, SLOTS * GROUP_2 <= IQ_TAPS && GROUP_4 <= IQ_TAPS)
  `ALB_ASSERT_INIT(window_covers_taps_a, iq_centre_age(2, SPC, 0) + 7 < IQ_HISTORY && iq_centre_age(
                   4, SPC, 0) + 15 < IQ_HISTORY && iq_centre_age(8, SPC, 0) + 31 < IQ_HISTORY)

endmodule

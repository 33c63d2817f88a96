// =============================================================================
// alb_comp_corr.sv : code correlator, output shift and saturation
// =============================================================================

`include "alb_assert.svh"

module alb_comp_corr
  import alb_pkg::*;
#(
    parameter int SPC = 4
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic signed [         SPC-1:0][CHIP_F_W-1:0] data_i,
    input  logic        [  CHIP_LEN_W-2:0]               len_sel_i,
    input  logic        [   CHIPS_MAX-1:0]               chip_on_i,
    input  logic        [   CHIPS_MAX-1:0]               chip_neg_i,
    input  logic        [COMP_SHIFT_W-1:0]               shift_i,
    output logic signed [         SPC-1:0][  BEAM_W-1:0] data_o,
    output logic        [         SPC-1:0]               sat_o
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int SPAN      = (CHIPS_MAX - 1) * CHIP_LEN_MAX;
  localparam int TAPS_ALL  = SPAN + SPC;
  localparam int PAIR_W    = CHIP_F_W + 1;
  localparam int QUAD_W    = CHIP_F_W + 2;
  localparam int OCTET_W   = CHIP_F_W + 3;

  localparam logic signed [CORR_W-1:0] OUT_MAX = CORR_W'((1 << (BEAM_W - 1)) - 1);
  localparam logic signed [CORR_W-1:0] OUT_MIN = -CORR_W'(1 << (BEAM_W - 1));
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  // Entry i holds f[SPC w + i] while output word w is at the tap stage. The
  // newest word is the filter's own output register.
  logic signed [CHIP_F_W-1:0] history_q[SPAN];
  logic signed [CHIP_F_W-1:0] history[TAPS_ALL];

  always_comb begin
    for (int i = 0; i < SPAN; i++) begin
      history[i] = history_q[i];
    end
    for (int l = 0; l < SPC; l++) begin
      history[SPAN+l] = data_i[l];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SPAN; i++) begin
      history_q[i] <= history[i+SPC];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: tap select on L and chip sign
  // ---------------------------------------------------------------------------
  logic signed [CHIP_F_W-1:0] pick [SPC][CHIPS_MAX];
  logic signed [CHIP_F_W-1:0] tap_q[SPC][CHIPS_MAX];

  always_comb begin
    for (int l = 0; l < SPC; l++) begin
      for (int j = 0; j < CHIPS_MAX; j++) begin
        pick[l][j] = '0;
        for (int len = 1; len <= CHIP_LEN_MAX; len++) begin
          if (len_sel_i == (CHIP_LEN_W - 1)'(len - 1)) begin
            pick[l][j] = history[l+j*len];
          end
        end
      end
    end
  end

  // f lies within +-2^21, so its negation still fits CHIP_F_W bits.
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < SPC; l++) begin
      for (int j = 0; j < CHIPS_MAX; j++) begin
        if (!chip_on_i[j]) begin
          tap_q[l][j] <= '0;
        end else if (chip_neg_i[j]) begin
          tap_q[l][j] <= -pick[l][j];
        end else begin
          tap_q[l][j] <= pick[l][j];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 5: adder tree
  // ---------------------------------------------------------------------------
  logic signed [ PAIR_W-1:0] pair_q [SPC] [CHIPS_MAX/2];
  logic signed [ QUAD_W-1:0] quad_q [SPC] [CHIPS_MAX/4];
  logic signed [OCTET_W-1:0] octet_q[SPC] [CHIPS_MAX/8];
  logic signed [ CORR_W-1:0] sum_q  [SPC];

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < SPC; l++) begin
      for (int i = 0; i < CHIPS_MAX / 2; i++) begin
        pair_q[l][i] <= PAIR_W'(tap_q[l][2*i]) + PAIR_W'(tap_q[l][2*i+1]);
      end
      for (int i = 0; i < CHIPS_MAX / 4; i++) begin
        quad_q[l][i] <= QUAD_W'(pair_q[l][2*i]) + QUAD_W'(pair_q[l][2*i+1]);
      end
      for (int i = 0; i < CHIPS_MAX / 8; i++) begin
        octet_q[l][i] <= OCTET_W'(quad_q[l][2*i]) + OCTET_W'(quad_q[l][2*i+1]);
      end
      sum_q[l] <= CORR_W'(octet_q[l][0]) + CORR_W'(octet_q[l][1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: rounding
  // ---------------------------------------------------------------------------
  logic signed [CORR_W-1:0] round_half;
  logic signed [CORR_W-1:0] rounded_q  [SPC];

  assign round_half = (shift_i == '0) ? '0 : CORR_W'(1) <<< (shift_i - 1'b1);

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < SPC; l++) begin
      rounded_q[l] <= sum_q[l] + round_half;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: shift and saturation
  // ---------------------------------------------------------------------------
  logic signed [CORR_W-1:0]             shifted[SPC];
  logic signed [   SPC-1:0][BEAM_W-1:0] data_d;
  logic        [   SPC-1:0]             sat_d;

  always_comb begin
    for (int l = 0; l < SPC; l++) begin
      shifted[l] = rounded_q[l] >>> shift_i;
      sat_d[l]   = 1'b1;
      if (shifted[l] > OUT_MAX) begin
        data_d[l] = OUT_MAX[BEAM_W-1:0];
      end else if (shifted[l] < OUT_MIN) begin
        data_d[l] = OUT_MIN[BEAM_W-1:0];
      end else begin
        data_d[l] = shifted[l][BEAM_W-1:0];
        sat_d[l]  = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    data_o <= data_d;
    sat_o  <= sat_d;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic limits_ok;

  always_comb begin
    limits_ok = 1'b1;
    for (int l = 0; l < SPC; l++) begin
      if (sat_o[l] && (data_o[l] != OUT_MAX[BEAM_W-1:0]) && (data_o[l] != OUT_MIN[BEAM_W-1:0])) begin
        limits_ok = 1'b0;
      end
    end
  end

  `ALB_ASSERT_INIT(chips_a, CHIPS_MAX == 16)
  `ALB_ASSERT_INIT(width_a, OCTET_W + 1 == CORR_W)
  `ALB_ASSERT(sat_at_limit_a, limits_ok)

endmodule

// =============================================================================
// alb_fir_bank.sv : fractional-delay FIR for every ring and lane
// =============================================================================

`include "alb_assert.svh"

module alb_fir_bank
  import alb_pkg::*;
#(
    parameter  int NUM_RINGS = 8,
    parameter  int SPC       = 4,
    localparam int WIN       = win_samples(SPC)
) (
    input  logic                                                   clk_i,
    // The assertion macros read rst_ni in disable iff, which is no synchronous flop use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the strobe, the zone and the word count of the firing matter here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  fire_t                                                  fire_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  coef_t       [    BANKS-1:0][PHASES-1:0][     TAPS-1:0] fir_coef_i,
    input  word_tag_t                                              win_tag_i,
    input  logic        [NUM_RINGS-1:0][   WIN-1:0][    ADC_W-1:0] win_data_i,
    input  logic        [NUM_RINGS-1:0][   SPC-1:0][WIN_OFF_W-1:0] win_offset_i,
    input  logic        [NUM_RINGS-1:0][   SPC-1:0][  PHASE_W-1:0] win_phase_i,
    input  logic        [NUM_RINGS-1:0][   SPC-1:0]                win_clamp_i,
    output word_tag_t                                              fir_tag_o,
    output logic signed [NUM_RINGS-1:0][   SPC-1:0][    FIR_W-1:0] fir_data_o,
    output logic        [NUM_RINGS-1:0][   SPC-1:0]                fir_clamp_o,
    output logic                                                   fir_sat_o
);

  localparam int LANE_STAGES = 6;

  // ---------------------------------------------------------------------------
  // Bank select
  // ---------------------------------------------------------------------------
  logic  [ZONE_W-1:0]           bank_q;
  coef_t [PHASES-1:0][TAPS-1:0] bank_coef;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
    end else if (fire_i.valid) begin
      bank_q <= fire_i.zone;
    end
  end

  // The bank only changes between firings, so this path is static while words flow.
  assign bank_coef = fir_coef_i[bank_q];

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic [NUM_RINGS-1:0][SPC-1:0] lane_sat;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    for (genvar l = 0; l < SPC; l++) begin : g_lane
      alb_fir_lane #(
          .WIN(WIN)
      ) u_lane (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .coef_i    (bank_coef),
          .win_data_i(win_data_i[r]),
          .offset_i  (win_offset_i[r][l]),
          .phase_i   (win_phase_i[r][l]),
          .data_o    (fir_data_o[r][l]),
          .sat_o     (lane_sat[r][l])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Tag and clamp pipeline
  // ---------------------------------------------------------------------------
  word_tag_t                          tag_q  [LANE_STAGES];
  logic      [NUM_RINGS-1:0][SPC-1:0] clamp_q[LANE_STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < LANE_STAGES; s++) begin
        tag_q[s] <= '0;
      end
    end else begin
      tag_q[0] <= win_tag_i;
      for (int s = 1; s < LANE_STAGES; s++) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    clamp_q[0] <= win_clamp_i;
    for (int s = 1; s < LANE_STAGES; s++) begin
      clamp_q[s] <= clamp_q[s-1];
    end
  end

  assign fir_tag_o   = tag_q[LANE_STAGES-1];
  assign fir_clamp_o = clamp_q[LANE_STAGES-1];
  assign fir_sat_o   = fir_tag_o.valid && (|lane_sat);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic offsets_ok;
  logic pipe_busy;

  always_comb begin
    offsets_ok = 1'b1;
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int l = 0; l < SPC; l++) begin
        if (int'(win_offset_i[r][l]) > WIN - TAPS) begin
          offsets_ok = 1'b0;
        end
      end
    end
    pipe_busy = win_tag_i.valid;
    for (int s = 0; s < LANE_STAGES; s++) begin
      pipe_busy |= tag_q[s].valid;
    end
  end

  `ALB_ASSERT_INIT(build_a, build_ok(NUM_RINGS, SPC))
  `ALB_ASSERT_INIT(latency_a, LANE_STAGES == FIR_LATENCY)
  `ALB_ASSERT(offset_range_a, win_tag_i.valid |-> offsets_ok)
  `ALB_ASSERT(first_word_a, win_tag_i.valid && win_tag_i.first |-> win_tag_i.word == '0)
  `ALB_ASSERT(word_per_clock_a, win_tag_i.valid && !win_tag_i.first |-> $past(win_tag_i.valid)
                                && (win_tag_i.word == $past(win_tag_i.word) + 1'b1))
`ifndef SYNTHESIS
  // A reset empties the pipeline, so words taken in before it never come out
  logic [FIR_LATENCY-1:0] settled_q;
  logic [     WORD_W-1:0] beam_words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q    <= '0;
      beam_words_q <= '0;
    end else begin
      settled_q <= {settled_q[FIR_LATENCY-2:0], 1'b1};
      if (fire_i.valid) begin
        beam_words_q <= fire_i.beam_words;
      end
    end
  end
`endif

  `ALB_ASSERT_INIT(word_width_a, BEAM_MAX / SPC <= (1 << WORD_W))
  `ALB_ASSERT(word_in_firing_a, win_tag_i.valid |-> win_tag_i.word < beam_words_q)
  `ALB_ASSERT(sample_in_beam_a, win_tag_i.valid |-> int'(win_tag_i.word) * SPC + SPC - 1 < BEAM_MAX)
  `ALB_ASSERT(last_word_a,
              win_tag_i.valid |-> win_tag_i.last == (win_tag_i.word == beam_words_q - WORD_W'(1)))

  // An unknown history before the first clocks counts as no word.
  `ALB_ASSERT(tag_latency_a, &settled_q |-> fir_tag_o.valid == ($past(win_tag_i.valid, FIR_LATENCY)
                             === 1'b1))
  `ALB_ASSERT(tag_match_a, fir_tag_o.valid |-> fir_tag_o == $past(win_tag_i, FIR_LATENCY))
  `ALB_ASSERT(bank_idle_a, fire_i.valid |-> !pipe_busy)

  // Cover points
  `ALB_COVER(cov_word_past_line, fir_tag_o.valid && int'(fir_tag_o.word) * SPC >= LINE_MAX)

endmodule

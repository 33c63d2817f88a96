// =============================================================================
// alb_adc_ingest.sv : ADC capture, deskew, blanking and ramp check
// =============================================================================

`include "alb_assert.svh"

module alb_adc_ingest
  import alb_pkg::*;
#(
    parameter int NUM_RINGS = 8,
    parameter int SPC       = 4
) (
    input  logic                                               clk_i,
    // The assertions sample rst_ni through disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic      [NUM_RINGS-1:0][     SPC-1:0][ADC_W-1:0] adc_data_i,
    input  logic      [NUM_RINGS-1:0][     SPC-1:0]            adc_ovr_i,
    // Only the strobe, zone, line_first, coded and STA flags and beam words of
    // a firing are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  fire_t                                              fire_i,
    input  line_cfg_t                                          line_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  zone_cfg_t [    ZONES-1:0]                          zone_cfg_i,
    // Only the chip count and length are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  code_cfg_t [    ZONES-1:0]                          code_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pattern_t  [ PATTERNS-1:0]                          pattern_i,
    input  logic      [NUM_RINGS-1:0][DESKEW_W-1:0]            deskew_i,
    input  logic                                               tp_enable_i,
    output word_tag_t                                          acq_tag_o,
    output logic      [NUM_RINGS-1:0][     SPC-1:0][ADC_W-1:0] acq_data_o,
    output logic                                               rx_start_o,
    output logic      [NUM_RINGS-1:0]                          line_overrange_o,
    output logic      [NUM_RINGS-1:0]                          tp_error_o
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int SPC_SHIFT = $clog2(SPC);
  localparam int ACQ_LATENCY = acq_latency(SPC);
  localparam int EXTRA_WORDS = acq_extra_words(SPC);
  localparam int PRE_WORDS = PRE_ROLL / SPC;
  localparam int AHEAD_WORDS = ACQ_LATENCY - 3;
  localparam int HIST_WORDS = AHEAD_WORDS + PRE_WORDS + 2;
  localparam int HIST_SAMPLES = HIST_WORDS * SPC;
  localparam int SHIFT_W = $clog2(HIST_SAMPLES);
  localparam int SHIFT_MAX = SPC - 1 + DESKEW_MAX;
  localparam int INDEX_W = ACQ_W + 1;
  localparam int WAIT_W = WORD_W;
  localparam int RX_WORD_W = RX_ORIGIN_W - SPC_SHIFT;
  localparam int TOTAL_MAX = BEAM_MAX / SPC + EXTRA_WORDS;

  typedef logic signed [INDEX_W-1:0] pos_t;

  typedef enum logic [1:0] {
    ACQ_IDLE,
    ACQ_WAIT,
    ACQ_RUN
  } acq_state_e;

  // ---------------------------------------------------------------------------
  // Pin history
  // ---------------------------------------------------------------------------
  // Index 0 is the oldest sample, so acquisition lane l of ring r is element
  // shift[r] + l. The top word holds the pins sampled at the last edge. It is
  // one word newer than any acquisition needs and only feeds the ramp checker.
  logic [NUM_RINGS-1:0][HIST_SAMPLES-1:0][ADC_W-1:0] hist_data_q;
  logic [NUM_RINGS-1:0][HIST_SAMPLES-1:0]            hist_ovr_q;

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      hist_data_q[r] <= {adc_data_i[r], hist_data_q[r][HIST_SAMPLES-1:SPC]};
      hist_ovr_q[r]  <= {adc_ovr_i[r], hist_ovr_q[r][HIST_SAMPLES-1:SPC]};
    end
  end

  // ---------------------------------------------------------------------------
  // Firing set-up
  // ---------------------------------------------------------------------------
  // Only the receive fields of the firing zone are used
  /* verilator lint_off UNUSEDSIGNAL */
  zone_cfg_t                                    fire_zone;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [CHIP_COUNT_W-1:0]                 fire_chips;
  logic      [  CHIP_LEN_W-1:0]                 fire_chip_len;
  logic      [ CODE_SPAN_W-1:0]                 fire_length;

  logic      [ RX_ORIGIN_W-1:0]                 rx_origin_q;
  logic      [   NUM_RINGS-1:0][TX_DELAY_W-1:0] tx_delay_q;
  logic      [ CODE_SPAN_W-1:0]                 length_q;
  logic      [     GUARD_W-1:0]                 guard_q;
  logic      [   NUM_RINGS-1:0][  DESKEW_W-1:0] deskew_q;
  logic      [      WORD_W-1:0]                 total_q;

  assign fire_zone = zone_cfg_i[fire_i.zone];

  // A stored length above 64 plays 64 samples, and the blanking follows the
  // samples actually played. A coded zone blanks its n L code samples, with
  // both factors held to 16 so the window never passes 256 samples.
  always_comb begin
    fire_chips    = code_cfg_i[fire_i.zone].chips;
    fire_chip_len = code_cfg_i[fire_i.zone].chip_len;
    if (fire_chips > CHIP_COUNT_W'(CHIPS_MAX)) begin
      fire_chips = CHIP_COUNT_W'(CHIPS_MAX);
    end
    if (fire_chip_len > CHIP_LEN_W'(CHIP_LEN_MAX)) begin
      fire_chip_len = CHIP_LEN_W'(CHIP_LEN_MAX);
    end

    if (fire_i.coded) begin
      fire_length = CODE_SPAN_W'(fire_chips) * CODE_SPAN_W'(fire_chip_len);
    end else if (pattern_i[fire_zone.pattern].length > PATTERN_LEN_W'(PATTERN_LEN_MAX)) begin
      fire_length = CODE_SPAN_W'(PATTERN_LEN_MAX);
    end else begin
      fire_length = CODE_SPAN_W'(pattern_i[fire_zone.pattern].length);
    end
  end

  // The pulse of an STA firing leaves its one ring at T0 and reaches every
  // receiver, so every ring blanks as if its transmit delay were zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_origin_q <= '0;
      tx_delay_q  <= '0;
      length_q    <= '0;
      guard_q     <= '0;
      deskew_q    <= '0;
      total_q     <= '0;
    end else if (fire_i.valid) begin
      rx_origin_q <= fire_zone.rx_origin;
      for (int r = 0; r < NUM_RINGS; r++) begin
        tx_delay_q[r] <= fire_i.sta ? '0 : fire_zone.tx_delay[r];
      end
      length_q <= fire_length;
      guard_q  <= line_cfg_i.blank_guard;
      deskew_q <= deskew_i;
      total_q  <= fire_i.beam_words + WORD_W'(EXTRA_WORDS);
    end
  end

  // Blanking window in acquisition positions j = SPC a + lane (index + 8)
  pos_t [NUM_RINGS-1:0] blank_lo_q;
  pos_t [NUM_RINGS-1:0] blank_hi_q;
  logic [NUM_RINGS-1:0][SHIFT_W-1:0] shift_q;

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      blank_lo_q[r] <= pos_t'(tx_delay_q[r]) - pos_t'(rx_origin_q) + pos_t'(PRE_ROLL);
      blank_hi_q[r] <= pos_t'(tx_delay_q[r]) - pos_t'(rx_origin_q) + pos_t'(PRE_ROLL) +
          pos_t'(length_q) + pos_t'(guard_q);
      shift_q[r] <= SHIFT_W'(rx_origin_q[SPC_SHIFT-1:0]) + SHIFT_W'(deskew_q[r]);
    end
  end

  // ---------------------------------------------------------------------------
  // Acquisition sequencer
  // ---------------------------------------------------------------------------
  acq_state_e state_d, state_q;
  logic [WAIT_W-1:0] wait_d, wait_q;
  logic [WORD_W-1:0] word_d, word_q;
  word_tag_t run_tag;

  always_comb begin
    state_d = state_q;
    wait_d  = wait_q;
    word_d  = word_q;

    unique case (state_q)
      ACQ_IDLE: ;
      ACQ_WAIT: begin
        if (wait_q == '0) begin
          state_d = ACQ_RUN;
          word_d  = '0;
        end else begin
          wait_d = wait_q - 1'b1;
        end
      end
      ACQ_RUN: begin
        word_d = word_q + 1'b1;
        if (word_q == total_q - 1'b1) begin
          state_d = ACQ_IDLE;
        end
      end
      default:  state_d = ACQ_IDLE;
    endcase

    // The selection stage takes word 0 two clocks before R
    if (fire_i.valid) begin
      state_d = ACQ_WAIT;
      wait_d  = WAIT_W'(fire_zone.rx_origin[RX_ORIGIN_W-1:SPC_SHIFT]) +
          WAIT_W'(ACQ_LATENCY + FIRE_TO_T0 - 4);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ACQ_IDLE;
      wait_q  <= '0;
      word_q  <= '0;
    end else begin
      state_q <= state_d;
      wait_q  <= wait_d;
      word_q  <= word_d;
    end
  end

  always_comb begin
    run_tag       = '0;
    run_tag.valid = (state_q == ACQ_RUN);
    run_tag.first = (state_q == ACQ_RUN) && (word_q == '0);
    run_tag.last  = (state_q == ACQ_RUN) && (word_q == total_q - 1'b1);
    run_tag.word  = word_q;
  end

  // ---------------------------------------------------------------------------
  // Lane selection and blanking flags
  // ---------------------------------------------------------------------------
  word_tag_t                                     sel_tag_q;
  logic      [NUM_RINGS-1:0][SPC-1:0][ADC_W-1:0] sel_data_q;
  logic      [NUM_RINGS-1:0][SPC-1:0]            sel_ovr_q;
  logic      [NUM_RINGS-1:0][SPC-1:0]            sel_blank_q;
  pos_t                                          word_pos;

  assign word_pos = pos_t'({word_q, {SPC_SHIFT{1'b0}}});

  logic [NUM_RINGS-1:0][SPC-1:0][ADC_W-1:0] sel_data;
  logic [NUM_RINGS-1:0][SPC-1:0]            sel_ovr;

  // The multiplexer only decodes the reachable shifts, so no select value
  // can read past the end of the history.
  always_comb begin
    sel_data = '0;
    sel_ovr  = '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int s = 0; s <= SHIFT_MAX; s++) begin
        if (shift_q[r] == SHIFT_W'(s)) begin
          for (int l = 0; l < SPC; l++) begin
            sel_data[r][l] = hist_data_q[r][s+l];
            sel_ovr[r][l]  = hist_ovr_q[r][s+l];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sel_data_q <= sel_data;
    sel_ovr_q  <= sel_ovr;
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int l = 0; l < SPC; l++) begin
        sel_blank_q[r][l] <= (word_pos + pos_t'(l) >= blank_lo_q[r]) &&
            (word_pos + pos_t'(l) < blank_hi_q[r]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_tag_q <= '0;
    end else begin
      sel_tag_q <= run_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Acquisition output
  // ---------------------------------------------------------------------------
  word_tag_t                                     acq_tag_q;
  logic      [NUM_RINGS-1:0][SPC-1:0][ADC_W-1:0] acq_data_q;
  logic      [NUM_RINGS-1:0]                     word_ovr;
  logic      [NUM_RINGS-1:0]                     overrange_q;

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int l = 0; l < SPC; l++) begin
        acq_data_q[r][l] <= sel_blank_q[r][l] ? '0 : sel_data_q[r][l];
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      word_ovr[r] = sel_tag_q.valid && |(sel_ovr_q[r] & ~sel_blank_q[r]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_tag_q   <= '0;
      overrange_q <= '0;
    end else begin
      acq_tag_q <= sel_tag_q;
      if (fire_i.valid && fire_i.line_first) begin
        overrange_q <= '0;
      end else begin
        overrange_q <= overrange_q | word_ovr;
      end
    end
  end

  assign acq_tag_o        = acq_tag_q;
  assign acq_data_o       = acq_data_q;
  assign rx_start_o       = acq_tag_q.valid && acq_tag_q.first;
  assign line_overrange_o = overrange_q;

  // ---------------------------------------------------------------------------
  // Ramp test-pattern checker
  // ---------------------------------------------------------------------------
  // tp_armed_q[0] is high when the newest history word was taken with the
  // enable set, tp_armed_q[1] when the word before it was. The first word
  // after a rising enable is not checked, because its predecessor predates it.
  logic [          1:0] tp_armed_q;
  logic [NUM_RINGS-1:0] tp_mismatch;
  logic [NUM_RINGS-1:0] tp_error_q;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      tp_mismatch[r] = 1'b0;
      for (int l = 0; l < SPC; l++) begin
        logic [ADC_W-1:0] previous;
        previous = hist_data_q[r][HIST_SAMPLES-SPC+l-1];
        if (hist_data_q[r][HIST_SAMPLES-SPC+l] != previous + ADC_W'(1)) begin
          tp_mismatch[r] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tp_armed_q <= '0;
      tp_error_q <= '0;
    end else begin
      tp_armed_q <= {tp_armed_q[0], tp_enable_i};
      tp_error_q <= (&tp_armed_q) ? tp_mismatch : '0;
    end
  end

  assign tp_error_o = tp_error_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(build_legal_a, build_ok(NUM_RINGS, SPC))
  `ALB_ASSERT_INIT(history_depth_a, SHIFT_MAX + SPC <= HIST_SAMPLES)
  `ALB_ASSERT_INIT(pre_roll_whole_a, PRE_WORDS * SPC == PRE_ROLL)
  `ALB_ASSERT_INIT(ahead_depth_a,
                   (AHEAD_WORDS + 1) * SPC - 1 >= 2 * SPC - 2 + DESKEW_MAX - PRE_ROLL)
  `ALB_ASSERT_INIT(wait_width_a, (1 << RX_WORD_W) + ACQ_LATENCY < (1 << WAIT_W))
  `ALB_ASSERT_INIT(total_width_a, TOTAL_MAX < (1 << WORD_W))
  `ALB_ASSERT_INIT(position_width_a, TOTAL_MAX * SPC < (1 << (INDEX_W - 1)))
  `ALB_ASSERT_INIT(
      blank_width_a,
      (1 << TX_DELAY_W) + PRE_ROLL + CODE_SPAN_MAX + (1 << GUARD_W) < (1 << (INDEX_W - 1)))
  `ALB_ASSERT_INIT(span_width_a, CODE_SPAN_MAX < (1 << CODE_SPAN_W))

  `ALB_ASSERT(beam_words_range_a,
              fire_i.valid |-> fire_i.beam_words != '0 && int'(fire_i.beam_words) * SPC <= BEAM_MAX)
  `ALB_ASSERT(total_range_a, state_q != ACQ_IDLE |-> total_q <= WORD_W'(TOTAL_MAX))
  `ALB_ASSERT(length_range_a, length_q <= CODE_SPAN_W'(CODE_SPAN_MAX))
  `ALB_ASSERT(fire_when_idle_a, fire_i.valid |-> state_q == ACQ_IDLE && !sel_tag_q.valid)
  `ALB_ASSERT(run_words_a, run_tag.valid && !run_tag.last |=> run_tag.valid && run_tag.word == $past
                           (run_tag.word) + 1'b1)
  `ALB_ASSERT(run_ends_a, run_tag.valid && run_tag.last |=> !run_tag.valid)
  `ALB_ASSERT(acq_first_a, acq_tag_o.valid |-> acq_tag_o.first == (acq_tag_o.word == '0))
  `ALB_ASSERT(rx_start_once_a, rx_start_o |=> !rx_start_o)
  `ALB_ASSERT(tp_needs_enable_a, |tp_error_o |-> $past(tp_armed_q[1]))

`ifndef SYNTHESIS
  logic sta_q;
  pos_t sta_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sta_q <= 1'b0;
    end else if (fire_i.valid) begin
      sta_q <= fire_i.sta;
    end
  end

  assign sta_start = pos_t'(PRE_ROLL) - pos_t'(rx_origin_q);
`endif

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring_check
    `ALB_ASSERT(shift_range_a, state_q == ACQ_RUN |-> shift_q[r] <= SHIFT_W'(SHIFT_MAX))
    `ALB_ASSERT(sta_shared_window_a,
                sta_q && state_q == ACQ_RUN |-> blank_lo_q[r] == sta_start &&
                                                blank_hi_q[r] == blank_hi_q[0])
  end

  `ALB_ASSERT(sta_uncoded_a, fire_i.valid && fire_i.sta |-> !fire_i.coded)

  // Cover points
  `ALB_COVER(cov_overrange_seen, |word_ovr)
  `ALB_COVER(cov_overrange_blanked, sel_tag_q.valid && |(sel_ovr_q & sel_blank_q))
  `ALB_COVER(cov_test_pattern_mismatch, |tp_error_q)
  `ALB_COVER(cov_coded_blank_beyond_pattern,
             fire_i.valid && fire_i.coded && fire_length > CODE_SPAN_W'(PATTERN_LEN_MAX))
  `ALB_COVER(cov_sta_blank_late_ring, sel_tag_q.valid && sta_q && sel_blank_q[NUM_RINGS-1] != '0)
  `ALB_COVER(cov_sta_overrange_blanked, sel_tag_q.valid && sta_q && |(sel_ovr_q & sel_blank_q))
  `ALB_COVER(cov_overrange_kept_by_member,
             fire_i.valid && fire_i.first && !fire_i.line_first && |overrange_q)

endmodule

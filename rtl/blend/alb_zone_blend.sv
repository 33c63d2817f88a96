// =============================================================================
// alb_zone_blend.sv : zone crossfades in the line buffer
// =============================================================================

`include "alb_assert.svh"

module alb_zone_blend
  import alb_pkg::*;
#(
    parameter int NUM_RINGS = 8,
    parameter int SPC       = 4
) (
    input  logic                                    clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // beam_words only matters ahead of the compressor
    /* verilator lint_off UNUSEDSIGNAL */
    input  fire_t                                   fire_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  zone_cfg_t   [    ZONES-1:0]             zone_cfg_i,
    // Only the ramp fields of the ring entries are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ring_cfg_t   [NUM_RINGS-1:0]             ring_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_tag_t                               beam_tag_i,
    input  logic signed [      SPC-1:0][BEAM_W-1:0] beam_data_i,
    input  logic                                    beam_range_i,
    input  logic                                    beam_sat_i,
    output word_tag_t                               line_tag_o,
    output logic signed [      SPC-1:0][BEAM_W-1:0] line_data_o,
    output logic                                    line_range_o,
    output logic                                    line_sat_o,
    output logic                                    firing_done_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int LANE_W = $clog2(SPC);
  localparam int BUF_WORDS = LINE_MAX / SPC;
  localparam int ADDR_W = $clog2(BUF_WORDS);
  localparam int SAMPLE_W = WORD_W + LANE_W;
  localparam int SCALED_W = BEAM_W + BLEND_FRAC;
  localparam int WEIGHT_SHIFT = $clog2(WEIGHT_ONE);
  localparam int SCALE_W = WEIGHT_W + 1;
  localparam int RAMP_PROD_W = RAMP_W + WEIGHT_W;
  localparam int DIFF_W = BLEND_W + 1;
  localparam int PROD_W = DIFF_W + SCALE_W;
  localparam int SCALE_LOW_W = SCALE_W / 2;
  localparam int SCALE_HIGH_W = SCALE_W - SCALE_LOW_W;
  localparam int PART_W = DIFF_W + SCALE_HIGH_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int OUT_SHIFT = WEIGHT_SHIFT + BLEND_FRAC;
  localparam int RAM_W = SPC * BLEND_W;
  localparam int RAMP_END_W = RAMP_W + 1;
  localparam int REACH_W = (SAMPLE_W > RAMP_END_W) ? SAMPLE_W : RAMP_END_W;
  localparam int LINE_WIDE_W = SUM_W - OUT_SHIFT;
  localparam int WRITE_WIDE_W = SUM_W - WEIGHT_SHIFT;

  localparam logic [WEIGHT_SHIFT-1:0] HALF_WEIGHT = WEIGHT_SHIFT'(WEIGHT_ONE / 2);
  localparam logic signed [DIFF_W-1:0] HALF_OUT = DIFF_W'(1 << (BLEND_FRAC - 1));
  localparam logic signed [SCALE_W-1:0] FULL_SCALE = SCALE_W'(WEIGHT_ONE);
  localparam logic signed [BEAM_W-1:0] BEAM_HIGH = {1'b0, {(BEAM_W - 1) {1'b1}}};
  localparam logic signed [BEAM_W-1:0] BEAM_LOW = {1'b1, {(BEAM_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Firing descriptor
  // ---------------------------------------------------------------------------
  logic                   first_q;
  logic                   last_q;
  logic [   MEMBER_W-1:0] member_q;
  logic                   last_member_q;
  logic [    DEPTH_W-1:0] prev_end_q;
  logic [     WORD_W-1:0] out_words_q;
  logic [     RAMP_W-1:0] start_q;
  logic [   WEIGHT_W-1:0] ramp_inc_q;
  logic [ RAMP_END_W-1:0] ramp_end_q;
  logic                   shot_b_q;
  logic                   full_weight_q;
  logic                   sta_q;
  logic                   accumulate_q;
  logic [STA_SHIFT_W-1:0] out_shift_q;
  logic [ RAMP_END_W-1:0] fire_ramp_end;

  // An STA firing ramps with the transmitting ring's apodization
  logic [     RAMP_W-1:0] fire_start;
  logic [     RAMP_W-1:0] fire_ramp_len;
  logic [   WEIGHT_W-1:0] fire_ramp_inc;

  always_comb begin
    fire_start    = zone_cfg_i[fire_i.zone].start_depth;
    fire_ramp_len = zone_cfg_i[fire_i.zone].blend_len;
    fire_ramp_inc = zone_cfg_i[fire_i.zone].blend_inc;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (fire_i.sta && fire_i.tx_ring == RING_W'(r)) begin
        fire_start    = ring_cfg_i[r].join_depth;
        fire_ramp_len = ring_cfg_i[r].ramp_len;
        fire_ramp_inc = ring_cfg_i[r].ramp_inc;
      end
    end
  end

  assign fire_ramp_end = RAMP_END_W'(fire_start) + RAMP_END_W'(fire_ramp_len);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q       <= 1'b0;
      last_q        <= 1'b0;
      member_q      <= '0;
      last_member_q <= 1'b0;
      prev_end_q    <= '0;
      out_words_q   <= '0;
      start_q       <= '0;
      ramp_inc_q    <= '0;
      ramp_end_q    <= '0;
      shot_b_q      <= 1'b0;
      full_weight_q <= 1'b0;
      sta_q         <= 1'b0;
      accumulate_q  <= 1'b0;
      out_shift_q   <= '0;
    end else if (fire_i.valid) begin
      first_q       <= fire_i.first;
      last_q        <= fire_i.last;
      member_q      <= fire_i.member;
      last_member_q <= fire_i.last_member;
      prev_end_q    <= fire_i.prev_end;
      out_words_q   <= fire_i.out_words;
      start_q       <= fire_start;
      ramp_inc_q    <= fire_ramp_inc;
      ramp_end_q    <= fire_ramp_end;
      shot_b_q      <= fire_i.shot == SHOT_B;
      full_weight_q <= fire_i.shot == SHOT_B && fire_i.first_zone;
      sta_q         <= fire_i.sta;
      accumulate_q  <= fire_i.shot == SHOT_B || fire_i.sta;
      out_shift_q   <= fire_i.sta ? fire_i.sta_shift : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 0: sample positions and buffer read
  // ---------------------------------------------------------------------------
  logic [   SPC-1:0][SAMPLE_W-1:0] sample;
  logic [   SPC-1:0]               uses_buffer;
  logic [   SPC-1:0]               before_ramp;
  logic [   SPC-1:0]               past_ramp;
  logic [   SPC-1:0][  RAMP_W-1:0] ramp_pos;
  logic                            rd_en;
  logic [ADDR_W-1:0]               rd_addr;
  logic [ RAM_W-1:0]               rd_data;

  for (genvar lane = 0; lane < SPC; lane++) begin : g_position
    assign sample[lane]      = {beam_tag_i.word, LANE_W'(lane)};
    assign uses_buffer[lane] = !first_q && (sample[lane] < SAMPLE_W'(prev_end_q));
    assign before_ramp[lane] = sample[lane] < SAMPLE_W'(start_q);
    assign past_ramp[lane]   = REACH_W'(sample[lane]) >= REACH_W'(ramp_end_q);
    assign ramp_pos[lane]    = RAMP_W'(sample[lane] - SAMPLE_W'(start_q));
  end

  // Lane 0 holds the lowest sample and decides whether the word is read
  assign rd_en   = beam_tag_i.valid && uses_buffer[0];
  assign rd_addr = ADDR_W'(beam_tag_i.word);

  // ---------------------------------------------------------------------------
  // Stage 1: crossfade weight
  // ---------------------------------------------------------------------------
  logic                                s1_valid_q;
  word_tag_t                           s1_tag_q;
  logic                                s1_write_q;
  logic                                s1_emit_q;
  logic                                s1_range_q;
  logic                                s1_sat_q;
  logic signed [SPC-1:0][SCALED_W-1:0] s1_scaled_q;
  logic        [SPC-1:0]               s1_uses_buffer_q;
  logic        [SPC-1:0]               s1_before_q;
  logic        [SPC-1:0]               s1_past_q;
  logic        [SPC-1:0][  RAMP_W-1:0] s1_ramp_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= beam_tag_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_tag_q             <= beam_tag_i;
    s1_tag_q.member      <= member_q;
    s1_tag_q.last_member <= last_member_q;
    s1_write_q           <= !last_q;
    s1_emit_q            <= last_q;
    s1_range_q           <= beam_range_i;
    s1_sat_q             <= beam_sat_i;
    s1_uses_buffer_q     <= uses_buffer;
    s1_before_q          <= before_ramp;
    s1_past_q            <= past_ramp;
    s1_ramp_pos_q        <= ramp_pos;
    for (int lane = 0; lane < SPC; lane++) begin
      s1_scaled_q[lane] <= {beam_data_i[lane], BLEND_FRAC'(0)};
    end
  end

  logic        [SPC-1:0][RAMP_PROD_W-1:0] ramp_product;
  logic signed [SPC-1:0][    SCALE_W-1:0] weight;
  logic signed [SPC-1:0][    BLEND_W-1:0] stored;

  for (genvar lane = 0; lane < SPC; lane++) begin : g_weight
    assign ramp_product[lane] = RAMP_PROD_W'(s1_ramp_pos_q[lane]) * RAMP_PROD_W'(ramp_inc_q);

    // Lanes that may not use the buffer take b = 0 at full weight, which gives
    // b' = v and keeps unwritten RAM contents out of the arithmetic. Only a
    // shot B or an STA firing reads the buffer past the ramp, because any
    // other firing after the first ends its reads at S + B. An STA firing
    // weighs every lane with its ramp, with b = 0 where it reads nothing.
    always_comb begin
      if (!sta_q && (!s1_uses_buffer_q[lane] || full_weight_q)) begin
        weight[lane] = FULL_SCALE;
      end else if (s1_before_q[lane]) begin
        weight[lane] = '0;
      end else if (s1_past_q[lane]) begin
        weight[lane] = FULL_SCALE;
      end else begin
        weight[lane] = SCALE_W'(ramp_product[lane]);
      end
    end

    assign stored[lane] = s1_uses_buffer_q[lane] ? rd_data[lane*BLEND_W+:BLEND_W] : '0;

    // blend_inc = floor(32768 / B) keeps every ramp weight below full scale
    `ALB_ASSERT(ramp_below_full_a,
                s1_valid_q && s1_uses_buffer_q[lane] && !full_weight_q && !s1_before_q[lane] &&
                !s1_past_q[lane] |-> ramp_product[lane] < RAMP_PROD_W'(WEIGHT_ONE))
    `ALB_ASSERT(shot_a_inside_ramp_a,
                s1_valid_q && s1_uses_buffer_q[lane] && !shot_b_q && !sta_q |-> !s1_past_q[lane])
    `ALB_ASSERT(sta_ramp_below_full_a,
                s1_valid_q && sta_q && !s1_before_q[lane] && !s1_past_q[lane] |->
                ramp_product[lane] < RAMP_PROD_W'(WEIGHT_ONE))
  end

  // ---------------------------------------------------------------------------
  // Stage 2: difference to the stored value
  // ---------------------------------------------------------------------------
  logic                                s2_valid_q;
  word_tag_t                           s2_tag_q;
  logic                                s2_write_q;
  logic                                s2_emit_q;
  logic                                s2_range_q;
  logic                                s2_sat_q;
  logic signed [SPC-1:0][SCALED_W-1:0] s2_scaled_q;
  logic signed [SPC-1:0][ BLEND_W-1:0] s2_stored_q;
  logic signed [SPC-1:0][ SCALE_W-1:0] s2_weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_tag_q    <= s1_tag_q;
    s2_write_q  <= s1_write_q;
    s2_emit_q   <= s1_emit_q;
    s2_range_q  <= s1_range_q;
    s2_sat_q    <= s1_sat_q;
    s2_scaled_q <= s1_scaled_q;
    s2_stored_q <= stored;
    s2_weight_q <= weight;
  end

  logic signed [SPC-1:0][DIFF_W-1:0] difference;
  logic signed [SPC-1:0][DIFF_W-1:0] stored_rounded;

  // A shot B or an STA firing adds its weighted sample to the stored value
  // instead of moving the stored value towards it
  for (genvar lane = 0; lane < SPC; lane++) begin : g_difference
    logic signed [SCALED_W-1:0] scaled;
    logic signed [ BLEND_W-1:0] stored_value;
    logic signed [ BLEND_W-1:0] subtrahend;

    assign scaled               = s2_scaled_q[lane];
    assign stored_value         = s2_stored_q[lane];
    assign subtrahend           = accumulate_q ? '0 : stored_value;
    assign difference[lane]     = DIFF_W'(scaled) - DIFF_W'(subtrahend);
    assign stored_rounded[lane] = DIFF_W'(stored_value) + (HALF_OUT <<< out_shift_q);
  end

  // ---------------------------------------------------------------------------
  // Stage 3: weighting
  // ---------------------------------------------------------------------------
  logic                               s3_valid_q;
  word_tag_t                          s3_tag_q;
  logic                               s3_write_q;
  logic                               s3_emit_q;
  logic                               s3_range_q;
  logic                               s3_sat_q;
  logic signed [SPC-1:0][ DIFF_W-1:0] s3_difference_q;
  logic signed [SPC-1:0][BLEND_W-1:0] s3_stored_q;
  logic signed [SPC-1:0][ DIFF_W-1:0] s3_stored_rounded_q;
  logic signed [SPC-1:0][SCALE_W-1:0] s3_weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_tag_q            <= s2_tag_q;
    s3_write_q          <= s2_write_q;
    s3_emit_q           <= s2_emit_q;
    s3_range_q          <= s2_range_q;
    s3_sat_q            <= s2_sat_q;
    s3_difference_q     <= difference;
    s3_stored_q         <= s2_stored_q;
    s3_stored_rounded_q <= stored_rounded;
    s3_weight_q         <= s2_weight_q;
  end

  // The weight is split into a signed high part and an unsigned low part, and
  // the two partial products are added in stage 4, to keep the multiply of
  // one stage short.
  logic signed [SPC-1:0][PART_W-1:0] part_low;
  logic signed [SPC-1:0][PART_W-1:0] part_high;

  for (genvar lane = 0; lane < SPC; lane++) begin : g_product
    logic signed [      DIFF_W-1:0] factor;
    logic signed [SCALE_HIGH_W-1:0] scale_low;
    logic signed [SCALE_HIGH_W-1:0] scale_high;

    assign factor          = s3_difference_q[lane];
    assign scale_low       = SCALE_HIGH_W'({1'b0, s3_weight_q[lane][SCALE_LOW_W-1:0]});
    assign scale_high      = s3_weight_q[lane][SCALE_W-1:SCALE_LOW_W];
    assign part_low[lane]  = PART_W'(factor) * PART_W'(scale_low);
    assign part_high[lane] = PART_W'(factor) * PART_W'(scale_high);
  end

  // ---------------------------------------------------------------------------
  // Stage 4: rounding, write-back value and line sample
  // ---------------------------------------------------------------------------
  logic                               s4_valid_q;
  word_tag_t                          s4_tag_q;
  logic                               s4_write_q;
  logic                               s4_emit_q;
  logic                               s4_range_q;
  logic                               s4_sat_q;
  logic signed [SPC-1:0][ PART_W-1:0] s4_part_low_q;
  logic signed [SPC-1:0][ PART_W-1:0] s4_part_high_q;
  logic signed [SPC-1:0][BLEND_W-1:0] s4_stored_q;
  logic signed [SPC-1:0][ DIFF_W-1:0] s4_stored_rounded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_tag_q            <= s3_tag_q;
    s4_write_q          <= s3_write_q;
    s4_emit_q           <= s3_emit_q;
    s4_range_q          <= s3_range_q;
    s4_sat_q            <= s3_sat_q;
    s4_part_low_q       <= part_low;
    s4_part_high_q      <= part_high;
    s4_stored_q         <= s3_stored_q;
    s4_stored_rounded_q <= s3_stored_rounded_q;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the bits above the rounding point and inside the result range are kept
  logic signed [SPC-1:0][  SUM_W-1:0] sum_write;
  logic signed [SPC-1:0][  SUM_W-1:0] sum_line;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SPC-1:0][BLEND_W-1:0] blended;
  logic signed [SPC-1:0][ BEAM_W-1:0] line_sample;
  logic        [SPC-1:0]              line_clipped;

  for (genvar lane = 0; lane < SPC; lane++) begin : g_round
    logic signed [PART_W-1:0] part_high_value;
    logic signed [PART_W-1:0] part_low_value;
    logic signed [PROD_W-1:0] weighted;
    logic signed [BLEND_W-1:0] stored_value;
    logic signed [DIFF_W-1:0] stored_rounded_value;
    logic signed [BLEND_W+WEIGHT_SHIFT-1:0] write_bias;
    logic signed [DIFF_W+WEIGHT_SHIFT-1:0] line_bias;
    logic signed [BEAM_W-1:0] line_value;
    logic signed [LINE_WIDE_W-1:0] line_wide;
    logic signed [WRITE_WIDE_W-1:0] write_wide;
    logic signed [BLEND_W-1:0] blended_value;

    // The rounding half sits below the stored value, and b' + 2^(h+1) with
    // the shift by h + 2 is folded into the second sum and the output shift
    assign part_high_value = s4_part_high_q[lane];
    assign part_low_value = s4_part_low_q[lane];
    assign weighted = (PROD_W'(part_high_value) <<< SCALE_LOW_W) + PROD_W'(part_low_value);
    assign stored_value = s4_stored_q[lane];
    assign stored_rounded_value = s4_stored_rounded_q[lane];
    assign write_bias = {stored_value, HALF_WEIGHT};
    assign line_bias = {stored_rounded_value, HALF_WEIGHT};
    assign sum_write[lane] = SUM_W'(weighted) + SUM_W'(write_bias);
    assign sum_line[lane] = SUM_W'(weighted) + SUM_W'(line_bias);
    assign write_wide = sum_write[lane][SUM_W-1:WEIGHT_SHIFT];
    assign blended_value = write_wide[BLEND_W-1:0];
    assign blended[lane] = blended_value;
    assign line_wide = $signed(sum_line[lane][SUM_W-1:OUT_SHIFT]) >>> out_shift_q;
    assign line_value = line_wide[BEAM_W-1:0];
    assign line_clipped[lane] = line_wide != LINE_WIDE_W'(line_value);

    always_comb begin
      if (!line_clipped[lane]) begin
        line_sample[lane] = line_value;
      end else if (line_wide[LINE_WIDE_W-1]) begin
        line_sample[lane] = BEAM_LOW;
      end else begin
        line_sample[lane] = BEAM_HIGH;
      end
    end

    // A pair sums two 20-bit values weighted by at most one, and a crossfade
    // stays between its ends, so the guard bit holds every stored value
    `ALB_ASSERT(blend_fits_buffer_a,
                s4_valid_q && s4_write_q |-> write_wide == WRITE_WIDE_W'(blended_value))

    // Up to eight STA firings of at most 2^19 each, the last one included
    `ALB_ASSERT(sta_sum_fits_a, s4_valid_q && sta_q |-> write_wide == WRITE_WIDE_W'(blended_value))
  end

  // ---------------------------------------------------------------------------
  // Stage 5: line output, buffer write-back and line flags
  // ---------------------------------------------------------------------------
  logic              wr_en_q;
  logic [ADDR_W-1:0] wr_addr_q;
  logic [ RAM_W-1:0] wr_data_q;
  logic              range_q;
  logic              sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_tag_o    <= '0;
      firing_done_o <= 1'b0;
      wr_en_q       <= 1'b0;
      range_q       <= 1'b0;
      sat_q         <= 1'b0;
    end else begin
      line_tag_o       <= s4_tag_q;
      line_tag_o.valid <= s4_valid_q && s4_emit_q;
      firing_done_o    <= s4_valid_q && s4_tag_q.last;
      wr_en_q          <= s4_valid_q && s4_write_q;
      if (fire_i.valid && fire_i.line_first) begin
        range_q <= 1'b0;
        sat_q   <= 1'b0;
      end else if (s4_valid_q) begin
        range_q <= range_q || s4_range_q;
        sat_q   <= sat_q || s4_sat_q || (s4_emit_q && |line_clipped);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    line_data_o <= line_sample;
    wr_addr_q   <= ADDR_W'(s4_tag_q.word);
    wr_data_q   <= blended;
  end

  assign line_range_o = range_q;
  assign line_sat_o   = sat_q;

  // ---------------------------------------------------------------------------
  // Line buffer
  // ---------------------------------------------------------------------------
  alb_ram_2p #(
      .DEPTH(BUF_WORDS),
      .WIDTH(RAM_W)
  ) u_line_buffer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_en_q),
      .wr_addr_i(wr_addr_q),
      .wr_data_i(wr_data_q),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(build_legal_a, build_ok(NUM_RINGS, SPC))
  `ALB_ASSERT_INIT(buffer_fits_a, BUF_WORDS * SPC == LINE_MAX)

  logic                pipe_busy;
  logic [SAMPLE_W-1:0] fire_span;
  logic [SAMPLE_W-1:0] fire_end;
  logic                crossfade_fire;

  assign pipe_busy = beam_tag_i.valid || s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q;
  assign fire_span = SAMPLE_W'(fire_i.out_words) * SAMPLE_W'(SPC);
  assign fire_end = SAMPLE_W'(fire_i.end_sample);
  assign crossfade_fire = fire_i.valid && !fire_i.first && fire_i.shot == SHOT_A && !fire_i.sta;

  `ALB_ASSERT(fire_when_idle_a, fire_i.valid |-> !pipe_busy)
  `ALB_ASSERT(out_words_nonzero_a, fire_i.valid |-> fire_i.out_words != '0)
  `ALB_ASSERT(first_in_first_zone_a, fire_i.valid && fire_i.first |-> fire_i.first_zone)
  `ALB_ASSERT(shot_b_after_shot_a_a, fire_i.valid && fire_i.shot == SHOT_B |-> !fire_i.first)
  `ALB_ASSERT(line_first_member_a,
              fire_i.valid |-> fire_i.line_first == (fire_i.first && fire_i.member == '0))
  `ALB_ASSERT(
      shot_b_second_a,
      fire_i.valid && fire_i.shot == SHOT_B |-> (fire_i.coded && fire_i.paired) || fire_i.invert)
  `ALB_ASSERT(invert_only_shot_b_a, fire_i.valid && fire_i.invert |-> fire_i.shot == SHOT_B)
  `ALB_ASSERT(shot_b_reads_span_a,
              fire_i.valid && fire_i.shot == SHOT_B |-> fire_i.prev_end == fire_i.end_sample)
  `ALB_ASSERT(out_words_cover_end_a,
              fire_i.valid |-> fire_span >= fire_end && fire_span < fire_end + SAMPLE_W'(SPC))
  `ALB_ASSERT(word_in_firing_a, beam_tag_i.valid |-> beam_tag_i.word < out_words_q)
  `ALB_ASSERT(first_flag_a, beam_tag_i.valid |-> beam_tag_i.first == (beam_tag_i.word == '0))
  `ALB_ASSERT(last_flag_a,
              beam_tag_i.valid |-> beam_tag_i.last == (beam_tag_i.word == out_words_q - 1'b1))
  `ALB_ASSERT(words_in_order_a, beam_tag_i.valid && !beam_tag_i.first |-> $past(beam_tag_i.valid)
                                && beam_tag_i.word == $past(beam_tag_i.word) + 1'b1)
  `ALB_ASSERT(first_firing_never_reads_a, rd_en |-> !first_q)
  `ALB_ASSERT(prev_end_within_ramp_a, crossfade_fire |-> 32'(fire_i.prev_end) <= 32'(fire_ramp_end))
  `ALB_ASSERT(read_below_prev_end_a,
              rd_en |-> SAMPLE_W'(beam_tag_i.word) * SAMPLE_W'(SPC) < SAMPLE_W'(prev_end_q))
  `ALB_ASSERT(no_buffer_collision_a, rd_en && wr_en_q |-> rd_addr != wr_addr_q)
  `ALB_ASSERT(last_firing_never_writes_a, wr_en_q |-> !line_tag_o.valid)
  `ALB_ASSERT(done_with_last_word_a, firing_done_o |-> line_tag_o.last)

  // STA firings
  `ALB_ASSERT(tx_ring_in_build_a, fire_i.valid && fire_i.sta |-> int'(fire_i.tx_ring) < NUM_RINGS)
  `ALB_ASSERT(sta_shift_zero_a, fire_i.valid && !fire_i.sta |-> fire_i.sta_shift == '0)
  `ALB_ASSERT(
      sta_single_shot_a,
      fire_i.valid && fire_i.sta |-> fire_i.shot == SHOT_A && !fire_i.coded && !fire_i.invert)
  `ALB_ASSERT(sta_one_member_a,
              fire_i.valid && fire_i.sta |-> fire_i.member == '0 && fire_i.last_member)
  `ALB_ASSERT(sta_first_zone_a, fire_i.valid && fire_i.sta |-> fire_i.first_zone)
  `ALB_ASSERT(sta_whole_line_a, fire_i.valid && fire_i.sta |-> fire_span == fire_end)
  `ALB_ASSERT(sta_reads_whole_line_a,
              fire_i.valid && fire_i.sta && !fire_i.first |-> fire_i.prev_end == fire_i.end_sample)
  `ALB_ASSERT(sta_kept_in_line_a, fire_i.valid && !fire_i.first |-> fire_i.sta == sta_q)
  `ALB_ASSERT(sta_shift_kept_a,
              fire_i.valid && fire_i.sta && !fire_i.first |-> fire_i.sta_shift == out_shift_q)

  // Cover points
`ifndef SYNTHESIS
  logic [2:0] zones_q;
  logic [2:0] line_zones;
  logic       fade_ends_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zones_q <= '0;
    end else if (fire_i.valid) begin
      zones_q <= line_zones;
    end
  end

  // A shot B fires the zone of the shot A before it
  assign line_zones = fire_i.first ? 3'd1 : zones_q + 3'(fire_i.shot == SHOT_A);
  assign fade_ends_line = zone_cfg_i[fire_i.zone].blend_len != '0 &&
      (DEPTH_W + 1)'(fire_ramp_end) == (DEPTH_W + 1)'(fire_i.end_sample);
`endif

  `ALB_COVER(cov_crossfade_at_line_end,
             fire_i.valid && fire_i.last && !fire_i.first && fade_ends_line)
  `ALB_COVER(cov_zones_1, fire_i.valid && fire_i.last && line_zones == 3'd1)
  `ALB_COVER(cov_zones_2, fire_i.valid && fire_i.last && line_zones == 3'd2)
  `ALB_COVER(cov_zones_3, fire_i.valid && fire_i.last && line_zones == 3'd3)
  `ALB_COVER(cov_zones_4, fire_i.valid && fire_i.last && line_zones == 3'd4)
  `ALB_COVER(cov_shot_b, fire_i.valid && fire_i.shot == SHOT_B)
  `ALB_COVER(cov_shot_b_first_zone, fire_i.valid && fire_i.shot == SHOT_B && fire_i.first_zone)
  `ALB_COVER(cov_invert_shot_b, fire_i.valid && fire_i.invert)
  `ALB_COVER(cov_invert_first_zone, fire_i.valid && fire_i.invert && fire_i.first_zone)
  `ALB_COVER(cov_invert_later_zone, fire_i.valid && fire_i.invert && !fire_i.first_zone)
  `ALB_COVER(cov_shot_b_past_ramp, s1_valid_q && shot_b_q && !full_weight_q && |s1_past_q)
  `ALB_COVER(cov_line_saturation, s4_valid_q && s4_emit_q && |line_clipped)
  `ALB_COVER(cov_sta_single_firing, fire_i.valid && fire_i.sta && fire_i.first && fire_i.last)
  `ALB_COVER(cov_sta_later_firing, fire_i.valid && fire_i.sta && !fire_i.first)
  `ALB_COVER(cov_sta_shift_3, fire_i.valid && fire_i.sta && fire_i.sta_shift == '1)
  `ALB_COVER(cov_sta_saturation, s4_valid_q && s4_emit_q && sta_q && |line_clipped)
  `ALB_COVER(cov_flags_kept_by_member,
             fire_i.valid && fire_i.first && !fire_i.line_first && (range_q || sat_q))

endmodule

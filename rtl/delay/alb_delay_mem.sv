// =============================================================================
// alb_delay_mem.sv : coarse delay ring buffer and read window
// =============================================================================

`include "alb_assert.svh"

module alb_delay_mem
  import alb_pkg::*;
#(
    parameter  int NUM_RINGS = 8,
    parameter  int SPC       = 4,
    localparam int WIN       = win_samples(SPC)
) (
    input  logic                                              clk_i,
    // The assertions sample rst_ni through disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // The last flag of an acquisition word is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_tag_t                                         acq_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [NUM_RINGS-1:0][SPC-1:0][    ADC_W-1:0] acq_data_i,
    input  word_tag_t                                         delay_tag_i,
    input  delay_t    [NUM_RINGS-1:0][SPC-1:0]                delay_i,
    output word_tag_t                                         win_tag_o,
    output logic      [NUM_RINGS-1:0][WIN-1:0][    ADC_W-1:0] win_data_o,
    output logic      [NUM_RINGS-1:0][SPC-1:0][WIN_OFF_W-1:0] win_offset_o,
    output logic      [NUM_RINGS-1:0][SPC-1:0][  PHASE_W-1:0] win_phase_o,
    output logic      [NUM_RINGS-1:0][SPC-1:0]                win_clamp_o
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int SPC_SHIFT = $clog2(SPC);
  localparam int DEPTH = DM_SAMPLES / SPC;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int RAM_W = SPC * ADC_W;
  localparam int WIN_WORDS = WIN / SPC;
  localparam int TAPS_BEFORE = TAPS / 2 - 1;
  localparam int TAPS_AFTER = TAPS / 2;
  localparam int CLAMP_HIGH = WIN_HIGH - TAPS_AFTER;
  localparam int CLAMP_LOW = WIN_LOW - TAPS_BEFORE;
  localparam int OFFSET_MAX = WIN - TAPS;
  localparam int TAP_WORDS = (TAPS + 2 * SPC - 3) / SPC + 1;
  localparam int PRELOAD_WORDS = (TAP_WORDS < WIN_WORDS) ? TAP_WORDS : WIN_WORDS;
  localparam int READ_STAGE = DM_LATENCY - 2;
  localparam int FIRST_PRELOAD = READ_STAGE - PRELOAD_WORDS + 1;
  localparam int LAST_STAGE = DM_LATENCY - 1;
  localparam int CALC_W = DINT_W + 2;
  localparam int LAST_W = DINT_W;
  localparam int OFFSET_BASE = PRE_ROLL - TAPS_BEFORE + SPC * (WIN_WORDS - 1);
  localparam int LAST_HIGH = (CLAMP_HIGH + SPC - 1 + TAPS_AFTER + PRE_ROLL) / SPC;
  localparam int LAST_LOW_BACK = (CLAMP_LOW - TAPS_AFTER - PRE_ROLL) / SPC;

  typedef logic signed [CALC_W-1:0] calc_t;
  typedef logic [LAST_W-1:0] last_t;
  typedef logic [DINT_W-1:0] index_t;

  // ---------------------------------------------------------------------------
  // Ring buffers
  // ---------------------------------------------------------------------------
  logic                             rd_en;
  last_t [NUM_RINGS-1:0]            rd_word;
  logic  [NUM_RINGS-1:0]            rd_advance;
  logic  [NUM_RINGS-1:0][RAM_W-1:0] rd_data;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ram
    alb_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(RAM_W)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (acq_tag_i.valid),
        .wr_addr_i(acq_tag_i.word[ADDR_W-1:0]),
        .wr_data_i(acq_data_i[r]),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_word[r][ADDR_W-1:0]),
        .rd_data_o(rd_data[r])
    );
  end

  // ---------------------------------------------------------------------------
  // Running maximum
  // ---------------------------------------------------------------------------
  // The prefix maximum over the lanes is formed from the ports, so the loop
  // from word to word closes through one compare against the top lane of the
  // word before, which run_index_q still holds because the delay words of a
  // firing arrive on consecutive clocks.
  index_t [NUM_RINGS-1:0][SPC-1:0] lane_max;
  index_t [NUM_RINGS-1:0][SPC-1:0] run_index;
  index_t [NUM_RINGS-1:0][SPC-1:0] run_index_q;
  logic   [NUM_RINGS-1:0][SPC-1:0] held;
  logic   [NUM_RINGS-1:0][SPC-1:0] at_high;
  calc_t                           port_base;

  assign port_base = calc_t'({delay_tag_i.word, {SPC_SHIFT{1'b0}}});

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      index_t [SPC-1:0] level;

      for (int l = 0; l < SPC; l++) begin
        level[l] = delay_i[r][l].index;
      end
      for (int d = 1; d < SPC; d *= 2) begin
        for (int l = SPC - 1; l >= d; l--) begin
          if (level[l-d] > level[l]) begin
            level[l] = level[l-d];
          end
        end
      end
      lane_max[r] = level;
    end
  end

  // A held sample whose own index sits exactly on the upper limit is not
  // clamped, because the limit then gives back that index. at_high marks it.
  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int l = 0; l < SPC; l++) begin
        if (!delay_tag_i.first && run_index_q[r][SPC-1] > lane_max[r][l]) begin
          run_index[r][l] = run_index_q[r][SPC-1];
        end else begin
          run_index[r][l] = lane_max[r][l];
        end
        held[r][l] = run_index[r][l] != delay_i[r][l].index;
        at_high[r][l] = calc_t'(delay_i[r][l].index) - port_base == calc_t'(CLAMP_HIGH + l);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  word_tag_t                                       tag_q     [1:LAST_STAGE];
  logic      [NUM_RINGS-1:0][SPC-1:0][PHASE_W-1:0] phase_q   [1:LAST_STAGE];
  logic      [NUM_RINGS-1:0][SPC-1:0]              held_q;
  logic      [NUM_RINGS-1:0][SPC-1:0]              at_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 1; s <= LAST_STAGE; s++) begin
        tag_q[s] <= '0;
      end
    end else begin
      tag_q[1] <= delay_tag_i;
      for (int s = 2; s <= LAST_STAGE; s++) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    run_index_q <= run_index;
    held_q      <= held;
    at_high_q   <= at_high;
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int l = 0; l < SPC; l++) begin
        phase_q[1][r][l] <= delay_i[r][l].phase;
      end
    end
    for (int s = 2; s <= LAST_STAGE; s++) begin
      phase_q[s] <= phase_q[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Clamp and newest window word
  // ---------------------------------------------------------------------------
  // last is the word holding the highest tap of the top lane, which is the
  // newest word of the window. It is picked from three sums formed beside the
  // clamp compare instead of after the clamp, to keep the path to the preload
  // read address short.
  calc_t                                      word_base;
  logic  [NUM_RINGS-1:0][SPC-1:0]             above;
  logic  [NUM_RINGS-1:0][SPC-1:0]             below;
  logic  [NUM_RINGS-1:0][SPC-1:0]             clamp_flag;
  logic  [NUM_RINGS-1:0][SPC-1:0][DINT_W-1:0] clamped_index;
  last_t [NUM_RINGS-1:0]                      clamped_last;

  assign word_base = calc_t'({tag_q[1].word, {SPC_SHIFT{1'b0}}});

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int l = 0; l < SPC; l++) begin
        calc_t distance;

        distance    = calc_t'(run_index_q[r][l]) - word_base;
        above[r][l] = distance > calc_t'(CLAMP_HIGH + l);
        below[r][l] = distance < calc_t'(l - CLAMP_LOW);

        if (above[r][l]) begin
          clamped_index[r][l] = DINT_W'(word_base + calc_t'(CLAMP_HIGH + l));
        end else if (below[r][l]) begin
          clamped_index[r][l] = DINT_W'(word_base + calc_t'(l - CLAMP_LOW));
        end else begin
          clamped_index[r][l] = run_index_q[r][l];
        end

        clamp_flag[r][l] = below[r][l] || (above[r][l] ? !at_high_q[r][l] : held_q[r][l]);
      end

      if (above[r][SPC-1]) begin
        clamped_last[r] = LAST_W'(tag_q[1].word) + LAST_W'(LAST_HIGH);
      end else if (below[r][SPC-1]) begin
        clamped_last[r] = LAST_W'(tag_q[1].word) - LAST_W'(LAST_LOW_BACK);
      end else begin
        clamped_last[r] = LAST_W'((run_index_q[r][SPC-1] + DINT_W'(TAPS_AFTER + PRE_ROLL)) >>
                                  SPC_SHIFT);
      end
    end
  end

  // Word 0 needs no lower clamp and its top lane holds the maximum of the
  // word, so its newest word is cheap enough to form from the ports for a
  // preload read at stage 0.
  last_t [NUM_RINGS-1:0] first_last;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (lane_max[r][SPC-1] > DINT_W'(CLAMP_HIGH + SPC - 1)) begin
        first_last[r] = LAST_W'(LAST_HIGH);
      end else begin
        first_last[r] = LAST_W'((lane_max[r][SPC-1] + DINT_W'(TAPS_AFTER + PRE_ROLL)) >> SPC_SHIFT);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Delay pipeline
  // ---------------------------------------------------------------------------
  last_t [NUM_RINGS-1:0]                         last_q      [2:LAST_STAGE];
  logic  [NUM_RINGS-1:0][SPC-1:0]                clamp_q     [2:LAST_STAGE];
  logic  [NUM_RINGS-1:0][SPC-1:0][WIN_OFF_W-1:0] offset_q    [3:LAST_STAGE];
  logic  [NUM_RINGS-1:0][SPC-1:0][   DINT_W-1:0] index_q;
  calc_t [NUM_RINGS-1:0][SPC-1:0]                offset_calc;

  always_ff @(posedge clk_i) begin
    last_q[2]  <= clamped_last;
    clamp_q[2] <= clamp_flag;
    index_q    <= clamped_index;
    for (int s = 3; s <= LAST_STAGE; s++) begin
      last_q[s]  <= last_q[s-1];
      clamp_q[s] <= clamp_q[s-1];
    end

    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int l = 0; l < SPC; l++) begin
        offset_q[3][r][l] <= WIN_OFF_W'(offset_calc[r][l]);
      end
    end
    for (int s = 4; s <= LAST_STAGE; s++) begin
      offset_q[s] <= offset_q[s-1];
    end
  end

  // Tap 0 position inside the window that ends with word last
  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int l = 0; l < SPC; l++) begin
        offset_calc[r][l] = calc_t'(index_q[r][l]) + calc_t'(OFFSET_BASE) -
            calc_t'({last_q[2][r], {SPC_SHIFT{1'b0}}});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read schedule
  // ---------------------------------------------------------------------------
  // Steady state reads the newest window word of each delay word at stage
  // READ_STAGE. The first word of a firing also preloads the words below it
  // from the earlier stages, oldest first, and the first of those reads runs
  // from the unregistered delays in the small build.
  word_tag_t                 tag_at     [0:READ_STAGE];
  last_t     [NUM_RINGS-1:0] last_at    [0:READ_STAGE];
  logic      [ READ_STAGE:0] rd_request;

  always_comb begin
    tag_at[0]  = delay_tag_i;
    last_at[0] = first_last;
    tag_at[1]  = tag_q[1];
    last_at[1] = clamped_last;
    for (int s = 2; s <= READ_STAGE; s++) begin
      tag_at[s]  = tag_q[s];
      last_at[s] = last_q[s];
    end
  end

  always_comb begin
    rd_en      = 1'b0;
    rd_word    = '0;
    rd_advance = '0;
    rd_request = '0;

    for (int s = FIRST_PRELOAD; s < READ_STAGE; s++) begin
      if (tag_at[s].valid && tag_at[s].first) begin
        rd_request[s] = 1'b1;
        rd_en         = 1'b1;
        rd_advance    = '1;
        for (int r = 0; r < NUM_RINGS; r++) begin
          rd_word[r] = last_at[s][r] - LAST_W'(READ_STAGE - s);
        end
      end
    end

    if (tag_at[READ_STAGE].valid) begin
      rd_request[READ_STAGE] = 1'b1;
      rd_en                  = 1'b1;
      for (int r = 0; r < NUM_RINGS; r++) begin
        rd_word[r] = last_at[READ_STAGE][r];
        rd_advance[r] = tag_at[READ_STAGE].first ||
            (last_at[READ_STAGE][r] != last_q[READ_STAGE+1][r]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  logic                                           return_valid_q;
  logic [NUM_RINGS-1:0]                           return_advance_q;
  logic [NUM_RINGS-1:0][WIN_WORDS-1:0][RAM_W-1:0] window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_q   <= 1'b0;
      return_advance_q <= '0;
    end else begin
      return_valid_q   <= rd_en;
      return_advance_q <= rd_advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (return_valid_q) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (return_advance_q[r]) begin
          window_q[r] <= {rd_data[r], window_q[r][WIN_WORDS-1:1]};
        end else begin
          window_q[r][WIN_WORDS-1] <= rd_data[r];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  word_tag_t                                         out_tag_q;
  logic      [NUM_RINGS-1:0][SPC-1:0][WIN_OFF_W-1:0] out_offset_q;
  logic      [NUM_RINGS-1:0][SPC-1:0][  PHASE_W-1:0] out_phase_q;
  logic      [NUM_RINGS-1:0][SPC-1:0]                out_clamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_tag_q <= '0;
    end else begin
      out_tag_q <= tag_q[LAST_STAGE];
    end
  end

  always_ff @(posedge clk_i) begin
    out_offset_q <= offset_q[LAST_STAGE];
    out_phase_q  <= phase_q[LAST_STAGE];
    out_clamp_q  <= clamp_q[LAST_STAGE];
  end

  assign win_tag_o    = out_tag_q;
  assign win_data_o   = window_q;
  assign win_offset_o = out_offset_q;
  assign win_phase_o  = out_phase_q;
  assign win_clamp_o  = out_clamp_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(build_legal_a, build_ok(NUM_RINGS, SPC))
  `ALB_ASSERT_INIT(window_whole_words_a, WIN_WORDS * SPC == WIN)
  `ALB_ASSERT_INIT(preload_in_time_a, FIRST_PRELOAD >= 0)
  `ALB_ASSERT_INIT(offset_width_a, OFFSET_MAX < (1 << WIN_OFF_W))
  `ALB_ASSERT_INIT(
      index_width_a,
      BEAM_MAX + CLAMP_HIGH + TAPS_AFTER + PRE_ROLL < (1 << LAST_W) && LAST_W >= WORD_W)
  `ALB_ASSERT_INIT(calc_width_a, BEAM_MAX + (1 << DINT_W) < (1 << (CALC_W - 1)))

`ifndef SYNTHESIS
  // Words written in the current firing, and the slots of the window that
  // hold words read for it
  logic [     WORD_W:0]                written_q;
  logic [NUM_RINGS-1:0][WIN_WORDS-1:0] loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (acq_tag_i.valid) begin
      written_q <= acq_tag_i.word + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= '0;
    end else if (delay_tag_i.valid && delay_tag_i.first) begin
      loaded_q <= '0;
    end else if (return_valid_q) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (return_advance_q[r]) begin
          loaded_q[r] <= {1'b1, loaded_q[r][WIN_WORDS-1:1]};
        end
      end
    end
  end

  // Incoming index before the running maximum
  index_t [NUM_RINGS-1:0][SPC-1:0] raw_index_q;

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int l = 0; l < SPC; l++) begin
        raw_index_q[r][l] <= delay_i[r][l].index;
      end
    end
  end

  function automatic index_t max_index(index_t a, index_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic taps_loaded(logic [WIN_WORDS-1:0] loaded, logic [WIN_OFF_W-1:0] offset);
    logic ok;
    ok = 1'b1;
    for (int t = 0; t < TAPS; t++) begin
      if (!loaded[(int'(offset)+t)/SPC]) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  `ALB_ASSERT(one_read_source_a, $onehot0(rd_request))
  `ALB_ASSERT(acq_in_order_a,
              acq_tag_i.valid && !acq_tag_i.first |-> {1'b0, acq_tag_i.word} == written_q)
  `ALB_ASSERT(acq_first_a, acq_tag_i.valid |-> acq_tag_i.first == (acq_tag_i.word == '0))
  `ALB_ASSERT(delay_first_a, delay_tag_i.valid |-> delay_tag_i.first == (delay_tag_i.word == '0))
  `ALB_ASSERT(
      delay_in_order_a,
      delay_tag_i.valid && !delay_tag_i.last |=> delay_tag_i.valid && delay_tag_i.word == $past
      (delay_tag_i.word) + 1'b1)
  `ALB_ASSERT(delay_word_range_a, delay_tag_i.valid |-> int'(delay_tag_i.word) < BEAM_MAX / SPC)
  `ALB_ASSERT(acq_word_range_a,
              acq_tag_i.valid |-> int'(acq_tag_i.word) < BEAM_MAX / SPC + acq_extra_words(SPC))

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring_check
    `ALB_ASSERT(
        read_written_a,
        rd_en |-> int'(rd_word[r]) < int'(written_q) && int'(rd_word[r]) + DEPTH >= int'(written_q))
    `ALB_ASSERT(read_not_write_a,
                rd_en && acq_tag_i.valid |-> rd_word[r][ADDR_W-1:0] != acq_tag_i.word[ADDR_W-1:0])
    `ALB_ASSERT(last_sums_a,
                tag_q[1].valid |-> clamped_last[r] == LAST_W'(
                (clamped_index[r][SPC-1] + DINT_W'(TAPS_AFTER + PRE_ROLL)) >> SPC_SHIFT))
    `ALB_ASSERT(first_last_a,
                delay_tag_i.valid && delay_tag_i.first |=> clamped_last[r] == $past(first_last[r]))
    `ALB_ASSERT(advance_one_word_a,
                tag_at[READ_STAGE].valid && !tag_at[READ_STAGE].first |->
                last_at[READ_STAGE][r] - last_q[READ_STAGE+1][r] <= LAST_W'(1))
    `ALB_ASSERT(run_first_word_a,
                tag_q[1].valid && tag_q[1].first |-> run_index_q[r][0] == raw_index_q[r][0])
    `ALB_ASSERT(run_next_word_a,
                tag_q[1].valid && !tag_q[1].first |-> run_index_q[r][0] == max_index(
                    raw_index_q[r][0], $past(run_index_q[r][SPC-1])
                ))
    `ALB_ASSERT(
        index_rises_word_a,
        tag_q[1].valid && !tag_q[1].first |-> run_index_q[r][0] >= $past(run_index_q[r][SPC-1]))

    for (genvar l = 0; l < SPC; l++) begin : g_lane_check
      `ALB_ASSERT(
          taps_in_window_a,
          tag_q[2].valid |-> offset_calc[r][l] >= 0 && offset_calc[r][l] <= calc_t'(OFFSET_MAX))
      `ALB_ASSERT(taps_loaded_a, win_tag_o.valid |-> taps_loaded(loaded_q[r], win_offset_o[r][l]))
      `ALB_ASSERT(clamp_exact_a,
                  tag_q[1].valid |-> clamp_flag[r][l] == (clamped_index[r][l] != raw_index_q[r][l]))

      if (l > 0) begin : g_upper_lane
        `ALB_ASSERT(run_lane_a,
                    tag_q[1].valid |-> run_index_q[r][l] == max_index(
                        raw_index_q[r][l], run_index_q[r][l-1]
                    ))
        `ALB_ASSERT(index_rises_lane_a, tag_q[1].valid |-> run_index_q[r][l] >= run_index_q[r][l-1])
      end
    end
  end

  // Cover points
  // The word of the lowest tap is compared between neighbouring samples,
  // lane 0 against the top lane of the word before it
  localparam int TAP_FIRST = PRE_ROLL - TAPS_BEFORE;

  logic  [      SPC-1:0] word_crossed;
  logic                  index_stepped;
  last_t [NUM_RINGS-1:0] top_tap_word_q;

  function automatic last_t tap_word(logic [DINT_W-1:0] index);
    return LAST_W'((index + DINT_W'(TAP_FIRST)) >> SPC_SHIFT);
  endfunction

  always_comb begin
    word_crossed = '0;
    if (tag_q[1].valid) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (!tag_q[1].first && tap_word(clamped_index[r][0]) != top_tap_word_q[r]) begin
          word_crossed[0] = 1'b1;
        end
        for (int l = 1; l < SPC; l++) begin
          if (tap_word(clamped_index[r][l]) != tap_word(clamped_index[r][l-1])) begin
            word_crossed[l] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_tap_word_q <= '0;
    end else if (tag_q[1].valid) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        top_tap_word_q[r] <= tap_word(clamped_index[r][SPC-1]);
      end
    end
  end

  always_comb begin
    index_stepped = 1'b0;
    if (delay_tag_i.valid) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        for (int l = 1; l < SPC; l++) begin
          if (delay_i[r][l].index != delay_i[r][l-1].index) begin
            index_stepped = 1'b1;
          end
        end
      end
    end
  end

  `ALB_COVER(cov_word_cross_lane0, word_crossed[0])
  `ALB_COVER(cov_word_cross_lane1, word_crossed[1])
  if (SPC > 2) begin : g_wide_cover
    `ALB_COVER(cov_word_cross_lane2, word_crossed[2])
    `ALB_COVER(cov_word_cross_lane3, word_crossed[3])
  end
  `ALB_COVER(cov_index_step_mid_word, index_stepped)

  // Held indices, and a held index whose own value sits on the upper limit
  `ALB_COVER(cov_index_held, tag_q[1].valid && (|held_q))
  `ALB_COVER(cov_held_at_high, tag_q[1].valid && (|(held_q & at_high_q & above)))
  `ALB_COVER(cov_held_below, tag_q[1].valid && (|(held_q & below)))

  // Clamps in the look-ahead of a coded firing
  logic beyond_line;

  assign beyond_line = tag_q[1].valid && int'(tag_q[1].word) * SPC >= LINE_MAX;

  `ALB_COVER(cov_clamp_high_past_line, beyond_line && (|above))
  `ALB_COVER(cov_clamp_low_past_line, beyond_line && (|below))
`endif

endmodule

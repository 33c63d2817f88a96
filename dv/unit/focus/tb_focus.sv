// =============================================================================
// tb_focus.sv : focus-law engine unit testbench
// =============================================================================

`include "alb_assert.svh"

module tb_focus;

  import alb_pkg::*;

  parameter build_e BUILD = BUILD_LARGE;

  // verilog_format: off
  localparam int    NUM_RINGS        = rings_of(BUILD);
  localparam int    SPC              = spc_of(BUILD);
  localparam int    LEAD             = delay_lead(SPC);
  localparam int    MAX_WORDS        = LINE_MAX / SPC;
  localparam int    EXTRA_WORDS      = comp_extra_words(SPC);
  localparam int    WORDS_PER_SET    = ANCHOR_INTERVAL / SPC;
  localparam int    RX_MIN           = FIRE_TO_T0 + acq_latency(SPC);
  localparam int    RX_MAX           = RX_MIN + (1 << RX_ORIGIN_W) / SPC - 1;
  localparam int    LEGAL_GEOMETRIES = 24;
  localparam int    WATCHDOG         = 2_000_000;
  localparam real   TARGET_EXACT     = 99.9;
  localparam int    TARGET_ERROR     = 1;
  localparam string BUILD_NAME       = (BUILD == BUILD_LARGE) ? "LARGE" : "SMALL";
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Clock, reset and device under test
  // ---------------------------------------------------------------------------
  logic                               clk;
  logic                               rst_n;
  fire_t                              fire;
  ring_cfg_t [NUM_RINGS-1:0]          ring_cfg;
  logic                               rx_start;
  word_tag_t                          delay_tag;
  delay_t    [NUM_RINGS-1:0][SPC-1:0] delay;
  logic                               focus_error;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  alb_focus_law #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .fire_i       (fire),
      .ring_cfg_i   (ring_cfg),
      .rx_start_i   (rx_start),
      .delay_tag_o  (delay_tag),
      .delay_o      (delay),
      .focus_error_o(focus_error)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int     passed;
  int     failed;
  int     cycle;
  longint samples;
  longint exact;
  longint beyond_line;
  int     anchors_past_line;
  int     max_error;
  int     error_pulses;
  bit     legal_firing;
  bit     expect_start;
  int     word0_cycle;
  int     firing_words;
  int     firing_index;
  bit     model_legal       [NUM_RINGS];
  int     model_rho_sq      [NUM_RINGS];
  int     model_sag         [NUM_RINGS];

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_focus: %s (BUILD=%s, firing %0d, cycle %0d)", what, BUILD.name(), firing_index,
             cycle);
    end
  endtask

  // Exact law of the programmed values, with Q held exactly in a double
  function automatic int law(input int rho_sq, input int sag, input int k);
    real distance;
    real radicand;
    distance = 8.0 * k - sag;
    radicand = real'(rho_sq) + distance * distance;
    return 8 * k + int'($floor($sqrt(radicand) + 0.5));
  endfunction

  function automatic bit legal_geometry(input int rho_sq, input int sag);
    return sag >= SAG_MIN && sag <= SAG_MAX && ((rho_sq == 0 && sag <= 0) || rho_sq >= RHO_SQ_MIN);
  endfunction

  // Output monitor, sampled on every rising edge
  initial begin
    forever begin
      @(posedge clk);
      if (cycle > WATCHDOG) begin
        $fatal(1, "tb_focus: watchdog expired after %0d cycles (BUILD=%s)", WATCHDOG, BUILD.name());
      end
      monitor();
      cycle++;
    end
  end

  task automatic monitor();
    if (rst_n) begin
      bit want_valid;
      int offset;

      if (rx_start) begin
        check(expect_start, "rx_start outside a firing");
        expect_start = 1'b0;
        word0_cycle  = cycle + LEAD;
      end

      offset     = cycle - word0_cycle;
      want_valid = word0_cycle >= 0 && offset >= 0 && offset < firing_words;

      if (want_valid) begin
        check(
            delay_tag.valid && delay_tag.word == WORD_W'(offset)
              && delay_tag.first == (offset == 0) && delay_tag.last == (offset == firing_words - 1),
            $sformatf(
            "tag: expected word %0d of %0d, seen valid %0b word %0d first %0b last %0b",
            offset,
            firing_words,
            delay_tag.valid,
            delay_tag.word,
            delay_tag.first,
            delay_tag.last
            ));
        for (int r = 0; r < NUM_RINGS; r++) begin
          if (model_legal[r]) begin
            for (int l = 0; l < SPC; l++) begin
              int k;
              int want;
              int seen;
              int error;
              k     = SPC * int'(offset) + l;
              want  = law(model_rho_sq[r], model_sag[r], k);
              seen  = int'({delay[r][l].index, delay[r][l].phase});
              error = (want > seen) ? want - seen : seen - want;
              samples++;
              if (k >= LINE_MAX) beyond_line++;
              if (k == LINE_MAX + l) anchors_past_line++;
              if (error == 0) exact++;
              if (error > max_error) max_error = error;
              check(error == 0, $sformatf(
                    "delay ring %0d lane %0d k %0d (rho_sq %0d sag %0d): expected %0d, seen %0d",
                    r,
                    l,
                    k,
                    model_rho_sq[r],
                    model_sag[r],
                    want,
                    seen
                    ));
            end
          end
        end
      end else begin
        check(!delay_tag.valid, $sformatf("tag valid outside a firing, word %0d", delay_tag.word));
      end

      if (focus_error) begin
        error_pulses++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  longint unsigned rng_state;

  // xorshift64, so both simulators see the same stimulus for one seed
  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int pick(input int low, input int high);
    return low + int'(next_random() % $unsigned(high - low + 1));
  endfunction

  task automatic set_ring(input int r, input int rho_sq, input int sag);
    ring_cfg[r].rho_sq = RHO_SQ_W'(rho_sq);
    ring_cfg[r].sag    = SAG_W'(sag);
    model_rho_sq[r]    = rho_sq;
    model_sag[r]       = sag;
    model_legal[r]     = legal_geometry(rho_sq, sag);
  endtask

  // Ring kinds on the register grid
  //   0 centre disc on the axis, 1 centre disc with negative sag,
  //   2 high sag near the lowest rho_sq, 3 high sag near the largest rho_sq,
  //   4 lowest rho_sq (largest curvature), 5 anywhere in the legal range,
  //   6 deep focus, 7 shallow focus, 8 lowest sag
  task automatic draw_ring(input int r, input int kind);
    int rho_sq;
    int sag;
    unique case (kind)
      0: begin
        rho_sq = 0;
        sag    = 0;
      end
      1: begin
        rho_sq = 0;
        sag    = -pick(1, -SAG_MIN);
      end
      2: begin
        rho_sq = RHO_SQ_MIN + pick(0, 4095);
        sag    = SAG_MAX - pick(0, 31);
      end
      3: begin
        rho_sq = (1 << RHO_SQ_W) - 1 - pick(0, 4095);
        sag    = SAG_MAX - pick(0, 31);
      end
      4: begin
        rho_sq = RHO_SQ_MIN;
        sag    = pick(SAG_MIN, SAG_MAX);
      end
      6: begin
        rho_sq = pick(RHO_SQ_MIN, (1 << RHO_SQ_W) - 1);
        sag    = pick(-64, 64);
      end
      7: begin
        rho_sq = pick(RHO_SQ_MIN, 4 * RHO_SQ_MIN);
        sag    = pick(2048, SAG_MAX);
      end
      8: begin
        rho_sq = pick(RHO_SQ_MIN, (1 << RHO_SQ_W) - 1);
        sag    = SAG_MIN;
      end
      default: begin
        rho_sq = pick(RHO_SQ_MIN, (1 << RHO_SQ_W) - 1);
        sag    = pick(SAG_MIN, SAG_MAX);
      end
    endcase
    set_ring(r, rho_sq, sag);
  endtask

  function automatic int pick_words();
    int choice;
    choice = pick(0, 7);
    unique case (choice)
      0: return MAX_WORDS;
      1: return MAX_WORDS - pick(0, 3);
      2: return 1;
      3: return WORDS_PER_SET + pick(-1, 1);
      4: return 2 * WORDS_PER_SET + pick(-1, 1);
      default: return pick(1, MAX_WORDS);
    endcase
  endfunction

  function automatic int pick_rx_delay();
    int choice;
    choice = pick(0, 3);
    unique case (choice)
      0: return RX_MIN;
      1: return RX_MIN + pick(0, 8);
      2: return pick(RX_MIN, RX_MAX);
      default: return pick(RX_MIN, RX_MIN + 200);
    endcase
  endfunction

  // A reset in the middle of a firing ends it, and nothing is valid afterwards
  task automatic reset_during_firing(input int words, input bit coded, input int stop_after);
    firing_index++;

    @(negedge clk);
    fire.valid      = 1'b1;
    fire.coded      = coded;
    fire.out_words  = WORD_W'(words);
    fire.beam_words = WORD_W'(beam_words(words, coded));
    firing_words    = beam_words(words, coded);
    word0_cycle     = -1;
    expect_start    = 1'b1;
    @(negedge clk);
    fire.valid = 1'b0;
    repeat (RX_MIN - 1) @(negedge clk);
    rx_start = 1'b1;
    @(negedge clk);
    rx_start = 1'b0;
    repeat (stop_after) @(negedge clk);

    rst_n        = 1'b0;
    word0_cycle  = -1;
    expect_start = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (LEAD + firing_words) @(negedge clk);
  endtask

  // A coded firing runs the law over its look-ahead words too
  function automatic int beam_words(input int words, input bit coded);
    return coded ? words + EXTRA_WORDS : words;
  endfunction

  // One firing: fire strobe, rx_start after rx_delay clocks, then the words
  task automatic run_firing(input int words, input bit coded, input int rx_delay,
                            input int dead_time);
    int pulses_before;
    firing_index++;
    pulses_before = error_pulses;

    @(negedge clk);
    fire.valid      = 1'b1;
    fire.coded      = coded;
    fire.out_words  = WORD_W'(words);
    fire.beam_words = WORD_W'(beam_words(words, coded));
    fire.end_sample = DEPTH_W'(words * SPC);
    firing_words    = beam_words(words, coded);
    word0_cycle     = -1;
    expect_start    = 1'b1;
    @(negedge clk);
    fire.valid = 1'b0;
    repeat (rx_delay - 1) @(negedge clk);
    rx_start = 1'b1;
    @(negedge clk);
    rx_start = 1'b0;

    // Last word, receive chain and dead time before the next strobe
    repeat (LEAD + firing_words + CHAIN_LATENCY + 1 + dead_time) @(negedge clk);

    if (legal_firing) begin
      check(error_pulses == pulses_before, $sformatf(
            "focus_error pulsed %0d times with a legal geometry", error_pulses - pulses_before));
    end else begin
      check(error_pulses > pulses_before, "no focus_error with an illegal geometry");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;

    passed            = 0;
    failed            = 0;
    cycle             = 0;
    samples           = 0;
    exact             = 0;
    beyond_line       = 0;
    anchors_past_line = 0;
    max_error         = 0;
    error_pulses      = 0;
    legal_firing      = 1'b1;
    expect_start      = 1'b0;
    word0_cycle       = -1;
    firing_words      = 0;
    firing_index      = 0;
    rst_n             = 1'b0;

    seed              = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);

    fire      = '0;
    ring_cfg  = '0;
    rx_start  = 1'b0;
    for (int r = 0; r < NUM_RINGS; r++) set_ring(r, 0, 0);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // Legal geometries: ring 0 takes the centre-disc kinds in turn, the
    // others sweep the kinds so every kind meets every ring. The first firing
    // of each is coded, and in the sweep it runs the longest line, so every
    // kind reaches beam sample BEAM_MAX - 1 and the anchors past LINE_MAX.
    for (int g = 0; g < LEGAL_GEOMETRIES; g++) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (r == 0) begin
          draw_ring(r, (g % 3 == 2) ? 5 : g % 3);
        end else if (g < 9) begin
          draw_ring(r, (g + r) % 9);
        end else begin
          draw_ring(r, pick(1, 8));
        end
      end
      legal_firing = 1'b1;
      run_firing((g < 9 || g % 4 == 0) ? MAX_WORDS : pick_words(), 1'b1,
                 (g == 1) ? RX_MIN : pick_rx_delay(), pick(0, 40));
      run_firing((g == 0) ? MAX_WORDS : pick_words(), 1'b0, (g == 1) ? RX_MIN : pick_rx_delay(),
                 pick(0, 40));
    end

    // Illegal rings next to legal ones: the legal rings must stay exact
    draw_ring(0, 5);
    set_ring(1, 0, 2000);
    set_ring(2, 1000, 1000);
    set_ring(3, 1 << 22, 20000);
    for (int r = 4; r < NUM_RINGS; r++) draw_ring(r, 5);
    legal_firing = 1'b0;
    run_firing(MAX_WORDS, 1'b0, RX_MIN, 10);
    run_firing(MAX_WORDS, 1'b1, RX_MIN, 10);

    // Back to a legal geometry after the error
    for (int r = 0; r < NUM_RINGS; r++) draw_ring(r, 5);
    legal_firing = 1'b1;
    run_firing(3 * WORDS_PER_SET + 5, 1'b0, RX_MIN, 0);

    // Reset while the anchors of set 0 are computed, while words flow, and
    // in the look-ahead of a coded firing
    reset_during_firing(MAX_WORDS, 1'b0, 2);
    run_firing(2 * WORDS_PER_SET, 1'b0, RX_MIN, 0);
    reset_during_firing(MAX_WORDS, 1'b0, LEAD + WORDS_PER_SET + 7);
    run_firing(MAX_WORDS, 1'b0, pick_rx_delay(), 0);
    reset_during_firing(MAX_WORDS, 1'b1, LEAD + MAX_WORDS + 3);
    run_firing(1, 1'b1, RX_MIN, 0);
    run_firing(MAX_WORDS - EXTRA_WORDS + 1, 1'b1, pick_rx_delay(), 0);

    // Accuracy
    begin
      real exact_share;
      exact_share = (samples == 0) ? 0.0 : 100.0 * real'(exact) / real'(samples);
      $display(
          "focus accuracy %s: exact %.4f%% of %0d samples (%0d past sample %0d), max error %0d steps, target >= 99.9%% and <= 1",
          BUILD_NAME, exact_share, samples, beyond_line, LINE_MAX - 1, max_error);
      check(samples > 0 && exact_share >= TARGET_EXACT && max_error <= TARGET_ERROR,
            "accuracy below target");
      check(anchors_past_line > 0 && beyond_line >= longint'(LEGAL_GEOMETRIES) * SPC * EXTRA_WORDS,
            $sformatf(
            "%0d samples past the line, %0d at its first anchor", beyond_line, anchors_past_line));
    end

    $display("tb_focus: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule

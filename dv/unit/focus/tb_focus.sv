// =============================================================================
// tb_focus.sv : focus-law engine unit testbench
// =============================================================================

`include "alb_assert.svh"

module tb_focus;

  import alb_pkg::*;

  parameter build_e BUILD = BUILD_LARGE;

  // verilog_format: off
  localparam int    MAX_ERRORS       = 50;
  localparam int    NUM_RINGS        = rings_of(BUILD);
  localparam int    SPC              = spc_of(BUILD);
  localparam int    LEAD             = delay_lead(SPC);
  localparam int    MAX_WORDS        = LINE_MAX / SPC;
  localparam int    EXTRA_WORDS      = comp_extra_words(SPC);
  localparam int    WORDS_PER_SET    = ANCHOR_INTERVAL / SPC;
  localparam int    RX_MIN           = FIRE_TO_T0 + acq_latency(SPC);
  localparam int    RX_MAX           = RX_MIN + (1 << RX_ORIGIN_W) / SPC - 1;
  localparam int    LEGAL_GEOMETRIES = 24;
  localparam int    STA_GEOMETRIES   = 24;
  localparam int    EDGE_GEOMETRIES  = 6;
  localparam int    REAL_GEOMETRIES  = 24;
  localparam int    PITCH_MIN        = (BUILD == BUILD_LARGE) ? 17 : 20;
  localparam int    PITCH_MAX        = (BUILD == BUILD_LARGE) ? 24 : 31;
  localparam real   INNER_RADIUS     = 64.0;
  localparam real   CURVATURE_MIN    = 600.0;
  localparam real   CURVATURE_MAX    = 2000.0;
  localparam int    FAR_SAG_SUM      = 3536;
  localparam int    WORKED_SAMPLE    = 32;
  localparam int    WORKED_DELAY     = 2111;
  localparam int    WATCHDOG         = 2_000_000;
  localparam real   TARGET_EXACT     = 99.9;
  localparam int    TARGET_ERROR     = 1;
  localparam int    MIN_GEOMETRIES   = 20;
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
  typedef struct {
    longint samples;
    longint exact;
    int     max_error;
  } tally_t;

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
  bit     model_sta;
  int     model_tx;
  bit     far_field;
  bit     worked_firing;
  int     worked_checks;
  int     sta_geometries;
  longint sta_samples;
  longint sta_exact;
  int     sta_max_error;
  longint sta_all_samples;
  longint sta_all_exact;
  int     sta_all_max_error;
  bit     geometry_pass;
  int     geometries;
  real    ring_radius       [NUM_RINGS];
  real    ring_sag          [NUM_RINGS];
  tally_t receive_geometry;
  tally_t sta_geometry;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_focus: %s (BUILD=%s, firing %0d, cycle %0d)", what, BUILD.name(), firing_index,
             cycle);
      if (failed >= MAX_ERRORS) begin
        $display("tb_focus: %0d passed, %0d failed", passed, failed);
        $fatal(1, "tb_focus: stopped after %0d failures", failed);
      end
    end
  endtask

  // One sample of a real-geometry figure
  task automatic tally(inout tally_t figure, input int want, input int seen);
    int error;
    error = (want > seen) ? want - seen : seen - want;
    figure.samples++;
    if (error == 0) figure.exact++;
    if (error > figure.max_error) figure.max_error = error;
  endtask

  // Exact law of the programmed values, with Q held exactly in a double
  function automatic int law(input int rho_sq, input int sag, input int k);
    real distance;
    real radicand;
    distance = 8.0 * k - sag;
    radicand = real'(rho_sq) + distance * distance;
    return 8 * k + int'($floor($sqrt(radicand) + 0.5));
  endfunction

  function automatic longint radicand_of(input int r, input int k);
    longint distance;
    distance = 8 * longint'(k) - longint'(model_sag[r]);
    return longint'(model_rho_sq[r]) + distance * distance;
  endfunction

  // Rounded root s and residual e = Q - s^2, from the exact integer root
  function automatic void exact_leg(input longint radicand, output longint root,
                                    output longint residual);
    longint floor_root;
    floor_root = longint'($sqrt(real'(radicand)));
    while (floor_root * floor_root > radicand) floor_root--;
    while ((floor_root + 1) * (floor_root + 1) <= radicand) floor_root++;
    root     = (radicand - floor_root * floor_root > floor_root) ? floor_root + 1 : floor_root;
    residual = radicand - root * root;
  endfunction

  // Two-way law of transmitting ring t and receiving ring r
  function automatic int sta_law(input int t, input int r, input int k);
    longint root_t;
    longint root_r;
    longint residual_t;
    longint residual_r;
    int     correction;
    exact_leg(radicand_of(t, k), root_t, residual_t);
    exact_leg(radicand_of(r, k), root_r, residual_r);
    correction = 0;
    if (residual_r > 0 && residual_t * root_r + root_t * (residual_r - root_r) > 0) begin
      correction = 1;
    end else if (residual_r < 0 && residual_t * root_r + root_t * (residual_r + root_r) < 0) begin
      correction = -1;
    end
    return int'(root_t + root_r) + correction;
  endfunction

  // Exact two-way delay rounded once, in doubles
  function automatic int two_way(input int t, input int r, input int k);
    return int'($floor($sqrt(real'(radicand_of(t, k))) + $sqrt(real'(radicand_of(r, k))) + 0.5));
  endfunction

  // Path from ring r to the point of the axis at the given depth, in samples
  function automatic real path(input int r, input real depth);
    real axial;
    axial = depth - ring_sag[r];
    return $sqrt(ring_radius[r] * ring_radius[r] + axial * axial);
  endfunction

  // Receive delay of the real geometry, rounded to 1/16 sample
  function automatic int geometric_delay(input int r, input int k);
    return int'($floor(16.0 * (0.5 * k + path(r, 0.5 * k)) + 0.5));
  endfunction

  // Two-way delay of the real geometry, rounded once
  function automatic int geometric_two_way(input int t, input int r, input int k);
    return int'($floor(16.0 * (path(t, 0.5 * k) + path(r, 0.5 * k)) + 0.5));
  endfunction

  function automatic bit legal_geometry(input int rho_sq, input int sag);
    return sag >= SAG_MIN && sag <= SAG_MAX && ((rho_sq == 0 && sag <= 0) || rho_sq >= RHO_SQ_MIN);
  endfunction

  // One STA delay against the law bit for bit, and against the exact
  // two-way delay for the figure
  task automatic check_sta(input int r, input int l, input int k);
    int want;
    int ideal;
    int seen;
    int error;
    want  = sta_law(model_tx, r, k);
    ideal = two_way(model_tx, r, k);
    seen  = int'({delay[r][l].index, delay[r][l].phase});
    error = (ideal > seen) ? ideal - seen : seen - ideal;
    sta_all_samples++;
    if (error == 0) sta_all_exact++;
    if (error > sta_all_max_error) sta_all_max_error = error;
    if (far_field) begin
      sta_samples++;
      if (error == 0) sta_exact++;
      if (error > sta_max_error) sta_max_error = error;
    end
    if (geometry_pass) tally(sta_geometry, geometric_two_way(model_tx, r, k), seen);
    if (seen == want) begin
      passed++;
    end else begin
      check(1'b0, $sformatf(
            "STA delay t %0d ring %0d lane %0d k %0d (rho_sq %0d, %0d sag %0d, %0d): expected %0d, seen %0d",
            model_tx,
            r,
            l,
            k,
            model_rho_sq[model_tx],
            model_rho_sq[r],
            model_sag[model_tx],
            model_sag[r],
            want,
            seen
            ));
    end
    if (worked_firing && r == model_tx && k == WORKED_SAMPLE) begin
      worked_checks++;
      check(want == WORKED_DELAY && seen == WORKED_DELAY, $sformatf(
            "worked case R = 2^20, S = 0, t = r, k = 32: model %0d, seen %0d", want, seen));
    end
  endtask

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
          if (model_legal[r] && !model_sta) begin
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
              if (geometry_pass) tally(receive_geometry, geometric_delay(r, k), seen);
            end
          end else if (model_legal[r] && model_legal[model_tx]) begin
            for (int l = 0; l < SPC; l++) begin
              check_sta(r, l, SPC * int'(offset) + l);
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

  function automatic real uniform(input real low, input real high);
    return low + (high - low) * real'(next_random()) / 4294967296.0;
  endfunction

  // Random spherically curved array
  task automatic draw_real_geometry(input int g);
    int  pitch;
    real curvature;
    pitch     = pick(PITCH_MIN, PITCH_MAX);
    curvature = uniform(CURVATURE_MIN, CURVATURE_MAX);
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (r == 0) begin
        ring_radius[r] = 0.0;
      end else begin
        ring_radius[r] = INNER_RADIUS + pitch * r + uniform(0.0, 0.5 * pitch);
      end
      ring_sag[r] = ring_radius[r] * ring_radius[r] / (2.0 * curvature);
      set_ring(r, int'($floor(256.0 * ring_radius[r] * ring_radius[r] + 0.5)),
               int'($floor(16.0 * ring_sag[r] + 0.5)));
      check(model_legal[r], $sformatf("real geometry %0d ring %0d outside the legal range", g, r));
      $display("tb_focus: geometry %0d ring %0d radius %.17g sag %.17g RHO_SQ %0d SAG %0d", g, r,
               ring_radius[r], ring_sag[r], model_rho_sq[r], model_sag[r]);
    end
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

  // An STA firing covers a whole line of N samples, N a multiple of LINE_STEP
  function automatic int pick_sta_words();
    if (pick(0, 2) == 0) begin
      return pick(LINE_MIN / LINE_STEP, LINE_MAX / LINE_STEP) * LINE_STEP / SPC;
    end
    return MAX_WORDS;
  endfunction

  // Keep every pair of sags inside the far-field window condition
  task automatic limit_sag(input int r);
    if (2 * model_sag[r] > FAR_SAG_SUM) begin
      set_ring(r, model_rho_sq[r], FAR_SAG_SUM / 2 - pick(0, 31));
    end
  endtask

  // Every ring transmits once in ascending order, with receive-law and coded
  // firings of the same geometry slipped in between
  task automatic run_sta_geometry();
    for (int t = 0; t < NUM_RINGS; t++) begin
      run_firing(pick_sta_words(), 1'b0, pick_rx_delay(), pick(0, 40), 1'b1, t);
      if (pick(0, 3) == 0) begin
        run_firing(pick_words(), pick(0, 1) == 1, pick_rx_delay(), pick(0, 40));
      end
    end
    run_firing(MAX_WORDS, 1'b1, pick_rx_delay(), pick(0, 40));
  endtask

  // A reset in the middle of a firing ends it, and nothing is valid afterwards
  task automatic reset_during_firing(input int words, input bit coded, input int stop_after,
                                     input bit sta = 1'b0);
    firing_index++;

    @(negedge clk);
    fire.valid      = 1'b1;
    fire.coded      = coded;
    fire.sta        = sta;
    fire.tx_ring    = '0;
    model_sta       = sta;
    model_tx        = 0;
    fire.out_words  = WORD_W'(words);
    fire.beam_words = WORD_W'(beam_words(words, coded));
    firing_words    = beam_words(words, coded);
    word0_cycle     = -1;
    expect_start    = 1'b1;
    @(negedge clk);
    fire.valid = 1'b0;

    // The descriptor means nothing outside its strobe
    fire.sta     = 1'($urandom);
    fire.tx_ring = RING_W'($urandom);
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

  // One firing: fire strobe, rx_start after rx_delay clocks, then the words.
  // An STA firing transmits from ring tx.
  task automatic run_firing(input int words, input bit coded, input int rx_delay,
                            input int dead_time, input bit sta = 1'b0, input int tx = 0);
    int pulses_before;
    firing_index++;
    pulses_before = error_pulses;

    @(negedge clk);
    fire.valid      = 1'b1;
    fire.coded      = coded;
    fire.sta        = sta;
    fire.tx_ring    = RING_W'(tx);
    model_sta       = sta;
    model_tx        = tx;
    fire.out_words  = WORD_W'(words);
    fire.beam_words = WORD_W'(beam_words(words, coded));
    fire.end_sample = DEPTH_W'(words * SPC);
    firing_words    = beam_words(words, coded);
    word0_cycle     = -1;
    expect_start    = 1'b1;
    @(negedge clk);
    fire.valid = 1'b0;

    // The descriptor means nothing outside its strobe
    fire.sta     = 1'($urandom);
    fire.tx_ring = RING_W'($urandom);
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
    model_sta         = 1'b0;
    model_tx          = 0;
    far_field         = 1'b0;
    worked_firing     = 1'b0;
    worked_checks     = 0;
    sta_geometries    = 0;
    sta_samples       = 0;
    sta_exact         = 0;
    sta_max_error     = 0;
    sta_all_samples   = 0;
    sta_all_exact     = 0;
    sta_all_max_error = 0;
    geometry_pass     = 1'b0;
    geometries        = 0;
    receive_geometry  = '{default: 0};
    sta_geometry      = '{default: 0};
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

    // STA geometries inside the far-field condition, for the figure. Ring 0
    // and the kinds are swept as above.
    far_field = 1'b1;
    for (int g = 0; g < STA_GEOMETRIES; g++) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (r == 0) begin
          draw_ring(r, (g % 3 == 2) ? 5 : g % 3);
        end else begin
          draw_ring(r, (g < 9) ? (g + r) % 9 : pick(1, 8));
        end
        limit_sag(r);
      end
      run_sta_geometry();
      sta_geometries++;
    end
    far_field = 1'b0;

    // STA geometries with sags up to SAG_MAX, outside the far-field condition
    for (int g = 0; g < EDGE_GEOMETRIES; g++) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        draw_ring(r, (r % 2 == 0) ? 2 + g % 2 : (g + r) % 9);
      end
      run_sta_geometry();
    end

    // Worked case of the two-way law on a transmitting ring picked at random
    begin
      int t;
      t = pick(0, NUM_RINGS - 1);
      for (int r = 0; r < NUM_RINGS; r++) draw_ring(r, 5);
      set_ring(t, RHO_SQ_MIN, 0);
      worked_firing = 1'b1;
      run_firing(WORDS_PER_SET, 1'b0, RX_MIN, 0, 1'b1, t);
      worked_firing = 1'b0;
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
    run_firing(MAX_WORDS, 1'b0, RX_MIN, 10, 1'b1, 0);
    run_firing(MAX_WORDS, 1'b0, RX_MIN, 10, 1'b1, 3);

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
    reset_during_firing(MAX_WORDS, 1'b0, LEAD + 9, 1'b1);
    run_firing(WORDS_PER_SET + 3, 1'b0, RX_MIN, 0);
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

    // STA accuracy against the exact two-way delay rounded once, the figure
    // over the far-field geometries and the bound over every STA firing
    begin
      real exact_share;
      real all_share;
      exact_share = (sta_samples == 0) ? 0.0 : 100.0 * real'(sta_exact) / real'(sta_samples);
      all_share   = (sta_all_samples == 0) ? 0.0
                    : 100.0 * real'(sta_all_exact) / real'(sta_all_samples);
      $display(
          "focus accuracy sta %s: exact %.4f%% of %0d samples (%0d geometries, every ring transmitting), max error %0d steps, target >= 99.9%% and <= 1",
          BUILD_NAME, exact_share, sta_samples, sta_geometries, sta_max_error);
      $display("tb_focus: STA delays over every geometry exact %.4f%% of %0d, max error %0d steps",
               all_share, sta_all_samples, sta_all_max_error);
      check(sta_geometries >= 20 && exact_share >= TARGET_EXACT && sta_max_error <= TARGET_ERROR,
            "STA accuracy below target");
      check(
          sta_all_samples > sta_samples && all_share >= TARGET_EXACT
              && sta_all_max_error <= TARGET_ERROR,
          "STA accuracy below target outside the far field");
      check(worked_checks == 1, $sformatf("worked case checked %0d times", worked_checks));
    end

    // Real curved arrays, only under +real_geometry. They run after the law
    // figures, which therefore count the same samples as the regression run.
    if ($test$plusargs("real_geometry")) begin
      geometry_pass = 1'b1;
      legal_firing  = 1'b1;
      for (int g = 0; g < REAL_GEOMETRIES; g++) begin
        draw_real_geometry(g);
        run_firing(MAX_WORDS, 1'b0, pick_rx_delay(), pick(0, 40));
        for (int t = 0; t < NUM_RINGS; t++) begin
          run_firing(MAX_WORDS, 1'b0, pick_rx_delay(), pick(0, 40), 1'b1, t);
        end
        geometries++;
      end
      geometry_pass = 1'b0;
    end

    // Accuracy against the real geometry. The figures carry their own
    // verdict, which make delay-accuracy enforces, so the law checks above
    // keep theirs.
    if (geometries > 0) begin
      real share;
      real sta_share;
      bit  met;
      bit  sta_met;
      share     = (receive_geometry.samples == 0) ? 0.0
                  : 100.0 * real'(receive_geometry.exact) / real'(receive_geometry.samples);
      sta_share = (sta_geometry.samples == 0) ? 0.0
                  : 100.0 * real'(sta_geometry.exact) / real'(sta_geometry.samples);
      met       = geometries >= MIN_GEOMETRIES && share >= TARGET_EXACT
                  && receive_geometry.max_error <= TARGET_ERROR;
      sta_met   = geometries >= MIN_GEOMETRIES && sta_share >= TARGET_EXACT
                  && sta_geometry.max_error <= TARGET_ERROR;
      $display(
          "focus accuracy geometry %s: exact %.4f%% of %0d samples (%0d real geometries, k = 0 .. %0d), max error %0d steps, target >= 99.9%% and <= 1, %s",
          BUILD_NAME, share, receive_geometry.samples, geometries, LINE_MAX - 1,
          receive_geometry.max_error, met ? "met" : "missed");
      $display(
          "focus accuracy geometry sta %s: exact %.4f%% of %0d samples (%0d real geometries, every ring transmitting), max error %0d steps, target >= 99.9%% and <= 1, %s",
          BUILD_NAME, sta_share, sta_geometry.samples, geometries, sta_geometry.max_error,
          sta_met ? "met" : "missed");
      check(receive_geometry.samples == longint'(geometries) * NUM_RINGS * LINE_MAX, $sformatf(
            "%0d receive samples over %0d real geometries", receive_geometry.samples, geometries));
      check(sta_geometry.samples == longint'(geometries) * NUM_RINGS * NUM_RINGS * LINE_MAX,
            $sformatf("%0d STA samples over %0d real geometries", sta_geometry.samples,
                      geometries));
    end

    $display("tb_focus: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule

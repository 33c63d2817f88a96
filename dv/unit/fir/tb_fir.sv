// =============================================================================
// tb_fir.sv : unit testbench of the fractional-delay FIR bank
// =============================================================================

module tb_fir #(
    parameter alb_pkg::build_e BUILD = alb_pkg::BUILD_LARGE
);
  import alb_pkg::*;

  // ---------------------------------------------------------------------------
  // Build and run constants
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int NUM_RINGS  = rings_of(BUILD);
  localparam int SPC        = spc_of(BUILD);
  localparam int WIN        = win_samples(SPC);
  localparam int MAX_OFFSET = WIN - TAPS;
  localparam int WATCHDOG   = 400_000;
  localparam int ADC_MAX    = (1 << (ADC_W - 1)) - 1;
  localparam int ADC_MIN    = -(1 << (ADC_W - 1));
  localparam int COEF_MAX   = (1 << (COEF_W - 1)) - 1;
  localparam int COEF_MIN   = -(1 << (COEF_W - 1));
  localparam int FIR_MAX    = (1 << (FIR_W - 1)) - 1;
  localparam int FIR_MIN    = -(1 << (FIR_W - 1));
  localparam int LOOKAHEAD  = comp_extra_words(SPC);
  localparam int LONGEST    = LINE_MAX / SPC + LOOKAHEAD;

  localparam int  TONE_SAMPLES = 256;
  localparam int  TONE_WORDS   = TONE_SAMPLES / SPC;
  localparam int  TONE_COUNT   = 8;
  localparam int  TONE_BANK    = 2;
  localparam real TONE_PEAK    = 0.99;
  localparam real PI           = 3.14159265358979323846;
  // verilog_format: on

  typedef enum int {
    DATA_RANDOM,
    DATA_FULL_SCALE,
    DATA_OFFSET_SWEEP,
    DATA_MONOTONE,
    DATA_BOUNDARY,
    DATA_TONE
  } data_mode_e;

  typedef logic signed [NUM_RINGS-1:0][SPC-1:0][FIR_W-1:0] fir_word_t;
  typedef logic [NUM_RINGS-1:0][SPC-1:0] lane_flags_t;

  typedef struct packed {
    longint      due;
    word_tag_t   tag;
    fir_word_t   data;
    lane_flags_t clamp;
    logic        sat;
  } expect_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                                   clk;
  logic                                                   rst_n;
  fire_t                                                  fire;
  coef_t       [    BANKS-1:0][PHASES-1:0][     TAPS-1:0] fir_coef;
  word_tag_t                                              win_tag;
  logic        [NUM_RINGS-1:0][   WIN-1:0][    ADC_W-1:0] win_data;
  logic        [NUM_RINGS-1:0][   SPC-1:0][WIN_OFF_W-1:0] win_offset;
  logic        [NUM_RINGS-1:0][   SPC-1:0][  PHASE_W-1:0] win_phase;
  lane_flags_t                                            win_clamp;
  word_tag_t                                              fir_tag;
  fir_word_t                                              fir_data;
  lane_flags_t                                            fir_clamp;
  logic                                                   fir_sat;

  alb_fir_bank #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .fire_i      (fire),
      .fir_coef_i  (fir_coef),
      .win_tag_i   (win_tag),
      .win_data_i  (win_data),
      .win_offset_i(win_offset),
      .win_phase_i (win_phase),
      .win_clamp_i (win_clamp),
      .fir_tag_o   (fir_tag),
      .fir_data_o  (fir_data),
      .fir_clamp_o (fir_clamp),
      .fir_sat_o   (fir_sat)
  );

  // ---------------------------------------------------------------------------
  // Clock, counters and random source
  // ---------------------------------------------------------------------------
  longint cycle = 0;
  int     passed = 0;
  int     failed = 0;
  int     saturated_words = 0;
  int     words_past_line = 0;
  bit     tone_saturated = 1'b0;
  longint rng_state;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "tb_fir: watchdog expired after %0d cycles (BUILD=%s)", WATCHDOG, BUILD.name());
  end

  // xorshift64, so both simulators see the same stimulus for one seed
  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(next_random() % $unsigned(high - low + 1));
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_fir BUILD=%s cycle %0d: %s", BUILD.name(), cycle, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  int bank_model = 0;

  function automatic void model_lane(input int bank, input int phase, input int offset,
                                     input logic [WIN-1:0][ADC_W-1:0] window, output int y,
                                     output bit sat);
    longint acc = 0;
    longint shifted;
    for (int t = 0; t < TAPS; t++) begin
      acc += longint'(fir_coef[bank][phase][t]) * longint'($signed(window[offset+t]));
    end
    shifted = (acc + (64'sd1 <<< (FIR_SHIFT - 1))) >>> FIR_SHIFT;
    sat = 1'b1;
    if (shifted > longint'(FIR_MAX)) begin
      y = FIR_MAX;
    end else if (shifted < longint'(FIR_MIN)) begin
      y = FIR_MIN;
    end else begin
      y   = int'(shifted);
      sat = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  expect_t expected            [        $];
  bit      capture_tone = 1'b0;
  int      tone_output         [NUM_RINGS] [TONE_SAMPLES];

  always @(posedge clk) begin : scoreboard
    expect_t entry;
    int      y;
    bit      sat;
    if (rst_n) begin
      if (win_tag.valid) begin
        entry.due   = cycle + longint'(FIR_LATENCY);
        entry.tag   = win_tag;
        entry.clamp = win_clamp;
        entry.sat   = 1'b0;
        for (int r = 0; r < NUM_RINGS; r++) begin
          for (int l = 0; l < SPC; l++) begin
            model_lane(bank_model, int'(win_phase[r][l]), int'(win_offset[r][l]), win_data[r], y,
                       sat);
            entry.data[r][l] = FIR_W'(y);
            entry.sat |= sat;
          end
        end
        expected.push_back(entry);
      end
      if (fire.valid) begin
        bank_model = int'(fire.zone);
      end

      if (expected.size() > 0 && expected[0].due == cycle) begin
        entry = expected.pop_front();
        check(fir_tag == entry.tag, $sformatf(
              "tag of word %0d after %0d cycles: expected %p, seen %p",
              entry.tag.word,
              FIR_LATENCY,
              entry.tag,
              fir_tag
              ));
        for (int r = 0; r < NUM_RINGS; r++) begin
          for (int l = 0; l < SPC; l++) begin
            check(fir_data[r][l] == entry.data[r][l], $sformatf(
                  "word %0d ring %0d lane %0d bank %0d: expected %0d, seen %0d",
                  entry.tag.word,
                  r,
                  l,
                  bank_model,
                  $signed(
                      entry.data[r][l]
                  ),
                  $signed(
                      fir_data[r][l]
                  )
                  ));
            if (capture_tone) begin
              tone_output[r][SPC*int'(entry.tag.word)+l] = int'($signed(fir_data[r][l]));
            end
          end
        end
        check(
            fir_clamp == entry.clamp, $sformatf(
            "clamp flags of word %0d: expected %h, seen %h", entry.tag.word, entry.clamp, fir_clamp
            ));
        check(fir_sat == entry.sat, $sformatf(
              "saturation flag of word %0d: expected %0b, seen %0b",
              entry.tag.word,
              entry.sat,
              fir_sat
              ));
        if (entry.sat) saturated_words++;
        if (SPC * int'(entry.tag.word) >= LINE_MAX) words_past_line++;
        if (capture_tone && fir_sat) tone_saturated = 1'b1;
      end else begin
        check(!fir_tag.valid, $sformatf("unexpected output word %0d", fir_tag.word));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficient sets
  // ---------------------------------------------------------------------------
  function automatic void coefs_random();
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < PHASES; p++) begin
        for (int t = 0; t < TAPS; t++) begin
          fir_coef[b][p][t] = coef_t'(next_random());
        end
      end
    end
  endfunction

  function automatic void coefs_extreme();
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < PHASES; p++) begin
        for (int t = 0; t < TAPS; t++) begin
          int pick = random_range(0, 3);
          case (pick)
            0: fir_coef[b][p][t] = coef_t'(COEF_MAX);
            1: fir_coef[b][p][t] = coef_t'(COEF_MIN);
            2: fir_coef[b][p][t] = coef_t'(random_range(COEF_MAX - 4096, COEF_MAX));
            default: fir_coef[b][p][t] = coef_t'(next_random());
          endcase
        end
      end
    end
  endfunction

  // Tap "tap" of every phase and bank is 2^11, so each lane returns that one sample.
  function automatic void coefs_impulse(int tap);
    fir_coef = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < PHASES; p++) begin
        fir_coef[b][p][tap] = coef_t'(1 << FIR_SHIFT);
      end
    end
  endfunction

  // Taps 0 to 3 weigh 8, tap 4 weighs 1 and tap 5 a half, so DATA_BOUNDARY
  // can place a result on either side of each saturation limit and on a tie.
  function automatic void coefs_boundary();
    fir_coef = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < PHASES; p++) begin
        for (int t = 0; t < 4; t++) begin
          fir_coef[b][p][t] = coef_t'(1 << (FIR_SHIFT + 3));
        end
        fir_coef[b][p][4] = coef_t'(1 << FIR_SHIFT);
        fir_coef[b][p][5] = coef_t'(1 << (FIR_SHIFT - 1));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Windowed-sinc bank
  // ---------------------------------------------------------------------------
  real tone_freq[TONE_COUNT];

  function automatic real blackman(real u);
    localparam real HALF_SPAN = 4.5;
    if (u <= -HALF_SPAN || u >= HALF_SPAN) return 0.0;
    return 0.42 + 0.5 * $cos(PI * u / HALF_SPAN) + 0.08 * $cos(2.0 * PI * u / HALF_SPAN);
  endfunction

  function automatic real sinc(real u);
    if (u == 0.0) return 1.0;
    return $sin(PI * u) / (PI * u);
  endfunction

  // response of real coefficients c[t] / 2^15, centred on tap 3
  function automatic void response(input int bank, input int phase, input real freq, output real re,
                                   output real im);
    re = 0.0;
    im = 0.0;
    for (int t = 0; t < TAPS; t++) begin
      real c = real'(fir_coef[bank][phase][t]) / 32768.0;
      re += c * $cos(2.0 * PI * freq * real'(t - 3));
      im -= c * $sin(2.0 * PI * freq * real'(t - 3));
    end
  endfunction

  // Every phase is scaled so that its largest gain up to 0.3 of the sample rate
  // is TONE_PEAK, which keeps full-scale tones clear of saturation.
  function automatic void coefs_sinc(int bank);
    for (int p = 0; p < PHASES; p++) begin
      real h[TAPS];
      real peak = 0.0;
      real mu = real'(p) / real'(PHASES);
      for (int t = 0; t < TAPS; t++) begin
        real u = real'(t - 3) - mu;
        h[t] = sinc(u) * blackman(u);
      end
      for (int f = 0; f <= 60; f++) begin
        real re = 0.0;
        real im = 0.0;
        for (int t = 0; t < TAPS; t++) begin
          re += h[t] * $cos(2.0 * PI * 0.005 * f * real'(t - 3));
          im -= h[t] * $sin(2.0 * PI * 0.005 * f * real'(t - 3));
        end
        if ($sqrt(re * re + im * im) > peak) peak = $sqrt(re * re + im * im);
      end
      for (int t = 0; t < TAPS; t++) begin
        fir_coef[bank][p][t] = coef_t'(int'($floor(h[t] * TONE_PEAK / peak * 32768.0 + 0.5)));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int  tone_phase;
  real tone_ring_freq  [NUM_RINGS];
  real tone_ring_offset[NUM_RINGS];

  function automatic logic [ADC_W-1:0] tone_sample(int r, int index);
    real x = real'(ADC_MAX) * $cos(
        2.0 * PI * tone_ring_freq[r] * real'(index) + tone_ring_offset[r]
    );
    return ADC_W'(int'($floor(x + 0.5)));
  endfunction

  function automatic logic [ADC_W-1:0] full_scale_sample();
    int pick = random_range(0, 2);
    case (pick)
      0: return ADC_W'(ADC_MAX);
      1: return ADC_W'(ADC_MIN);
      default: return ADC_W'(next_random());
    endcase
  endfunction

  function automatic void fill_word(data_mode_e mode, int word);
    bit exact_limits = random_range(0, 2) == 0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      int offset = random_range(0, MAX_OFFSET);
      for (int i = 0; i < WIN; i++) begin
        case (mode)
          DATA_FULL_SCALE: win_data[r][i] = full_scale_sample();
          DATA_TONE:       win_data[r][i] = tone_sample(r, SPC * word - 4 + i);
          default:         win_data[r][i] = ADC_W'(next_random());
        endcase
      end
      if (mode == DATA_BOUNDARY) begin
        bit positive = random_range(0, 1) == 0;
        int quad_sum = (FIR_MAX + 1) / 8 * (positive ? 1 : -1) + random_range(-1, 0);
        int single = random_range(-4, 4);
        int half = random_range(-3, 3);
        // A whole word that lands exactly on the limits, ties included, must not saturate.
        if (exact_limits) begin
          quad_sum = positive ? FIR_MAX / 8 : FIR_MIN / 8;
          single   = positive ? FIR_MAX % 8 : 0;
          half     = -random_range(0, 1);
        end
        for (int t = 0; t < 4; t++) begin
          win_data[r][offset+t] = ADC_W'(quad_sum / 4);
        end
        win_data[r][offset]   = ADC_W'(quad_sum / 4 + quad_sum % 4);
        win_data[r][offset+4] = ADC_W'(single);
        win_data[r][offset+5] = ADC_W'(half);
      end
      for (int l = 0; l < SPC; l++) begin
        case (mode)
          DATA_BOUNDARY: begin
            win_offset[r][l] = WIN_OFF_W'(offset);
            win_phase[r][l]  = PHASE_W'(next_random());
          end
          DATA_OFFSET_SWEEP: begin
            win_offset[r][l] = WIN_OFF_W'((word + l + r) % (MAX_OFFSET + 1));
            win_phase[r][l]  = PHASE_W'(word + 5 * l + 3 * r);
          end
          DATA_MONOTONE: begin
            if (l > 0) offset = offset + random_range(0, 2);
            win_offset[r][l] = WIN_OFF_W'((offset > MAX_OFFSET) ? MAX_OFFSET : offset);
            win_phase[r][l]  = PHASE_W'(next_random());
          end
          DATA_TONE: begin
            win_offset[r][l] = WIN_OFF_W'(l + 1);
            win_phase[r][l]  = PHASE_W'(tone_phase);
          end
          default: begin
            win_offset[r][l] = WIN_OFF_W'(random_range(0, MAX_OFFSET));
            win_phase[r][l]  = PHASE_W'(next_random());
          end
        endcase
        win_clamp[r][l] = (mode == DATA_TONE) ? 1'b0 : next_random() % 4 == 0;
      end
    end
  endfunction

  // A coded firing has LOOKAHEAD beam words beyond its output words
  task automatic fire_zone(int zone, int words, bit coded);
    @(negedge clk);
    fire            = '0;
    fire.valid      = 1'b1;
    fire.zone       = ZONE_W'(zone);
    fire.first      = 1'b1;
    fire.last       = 1'b1;
    fire.coded      = coded;
    fire.beam_words = WORD_W'(words);
    fire.out_words  = WORD_W'(coded ? words - LOOKAHEAD : words);
    @(negedge clk);
    fire = '0;
    repeat (2) @(negedge clk);
  endtask

  task automatic run_firing(int zone, data_mode_e mode, int words, bit coded = 1'b0);
    fire_zone(zone, words, coded);
    for (int w = 0; w < words; w++) begin
      win_tag.valid = 1'b1;
      win_tag.first = (w == 0);
      win_tag.last  = (w == words - 1);
      win_tag.word  = WORD_W'(w);
      fill_word(mode, w);
      @(negedge clk);
    end
    win_tag = '0;
    repeat (FIR_LATENCY + 2) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Frequency response check
  // ---------------------------------------------------------------------------
  // Input rounding adds at most sum|c| / 2^12 and output rounding 1/2 to each
  // sample, and the fit over whole periods scales that bound by two.
  task automatic check_tone_response();
    for (int r = 0; r < NUM_RINGS; r++) begin
      real fit_re = 0.0;
      real fit_im = 0.0;
      real h_re;
      real h_im;
      real abs_sum = 0.0;
      real bound;
      real ideal_re;
      real ideal_im;
      real ideal_amp;
      real fit_amp;
      real phase_error;
      for (int n = 0; n < TONE_SAMPLES; n++) begin
        real angle = 2.0 * PI * tone_ring_freq[r] * real'(n) + tone_ring_offset[r];
        fit_re += 2.0 / TONE_SAMPLES * real'(tone_output[r][n]) * $cos(angle);
        fit_im -= 2.0 / TONE_SAMPLES * real'(tone_output[r][n]) * $sin(angle);
      end
      response(TONE_BANK, tone_phase, tone_ring_freq[r], h_re, h_im);
      for (int t = 0; t < TAPS; t++) begin
        abs_sum += (fir_coef[TONE_BANK][tone_phase][t] < 0) ?
            -real'(fir_coef[TONE_BANK][tone_phase][t]) : real'(fir_coef[TONE_BANK][tone_phase][t]);
      end
      bound = 2.0 * (0.5 * abs_sum / 2048.0 + 0.5);
      ideal_re = 16.0 * ADC_MAX * h_re;
      ideal_im = -16.0 * ADC_MAX * h_im;
      ideal_amp = $sqrt(ideal_re * ideal_re + ideal_im * ideal_im);
      fit_amp = $sqrt(fit_re * fit_re + fit_im * fit_im);
      phase_error =
          $atan2(fit_im * ideal_re - fit_re * ideal_im, fit_re * ideal_re + fit_im * ideal_im);
      check((fit_amp - ideal_amp <= bound) && (ideal_amp - fit_amp <= bound), $sformatf(
            "tone %.4f phase %0d ring %0d: amplitude %.2f, expected %.2f within %.2f",
            tone_ring_freq[r],
            tone_phase,
            r,
            fit_amp,
            ideal_amp,
            bound
            ));
      check((phase_error <= $asin(bound / ideal_amp)) && (-phase_error <= $asin(bound / ideal_amp)),
            $sformatf(
            "tone %.4f phase %0d ring %0d: phase error %.6f rad, limit %.6f rad",
            tone_ring_freq[r],
            tone_phase,
            r,
            phase_error,
            $asin(
                bound / ideal_amp
            )
            ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin : main
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    if (rng_state == 0) rng_state = 1;

    rst_n      = 1'b0;
    fire       = '0;
    win_tag    = '0;
    win_data   = '0;
    win_offset = '0;
    win_phase  = '0;
    win_clamp  = '0;
    fir_coef   = '0;
    tone_freq  = '{1.0, 9.0, 19.0, 30.0, 41.0, 52.0, 64.0, 76.0};
    for (int i = 0; i < TONE_COUNT; i++) tone_freq[i] = tone_freq[i] / TONE_SAMPLES;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // random coefficients, every bank
    for (int pass = 0; pass < 3; pass++) begin
      coefs_random();
      for (int b = 0; b < BANKS; b++) begin
        run_firing(b, DATA_RANDOM, random_range(1, 40));
        run_firing(b, DATA_OFFSET_SWEEP, 2 * PHASES);
        run_firing(b, DATA_MONOTONE, random_range(16, 64));
      end
    end

    // the longest coded firing, past the end of the line
    for (int b = 0; b < BANKS; b += 3) begin
      run_firing(b, DATA_RANDOM, LONGEST, 1'b1);
      run_firing(b, DATA_OFFSET_SWEEP, LOOKAHEAD + 1, 1'b1);
    end

    // one tap at a time, every offset
    for (int t = 0; t < TAPS; t++) begin
      coefs_impulse(t);
      run_firing(t % BANKS, DATA_OFFSET_SWEEP, 2 * PHASES);
    end

    // saturation
    for (int pass = 0; pass < 4; pass++) begin
      coefs_extreme();
      run_firing(pass % BANKS, DATA_FULL_SCALE, 48);
      coefs_random();
      run_firing(pass % BANKS, DATA_FULL_SCALE, 48);
    end
    coefs_boundary();
    for (int b = 0; b < BANKS; b++) begin
      run_firing(b, DATA_BOUNDARY, 64);
    end

    // frequency response of a windowed-sinc bank
    coefs_random();
    coefs_sinc(TONE_BANK);
    for (int p = 0; p < PHASES; p++) begin
      tone_phase = p;
      for (int first = 0; first < TONE_COUNT; first += NUM_RINGS) begin
        for (int r = 0; r < NUM_RINGS; r++) begin
          tone_ring_freq[r]   = tone_freq[(first+r)%TONE_COUNT];
          tone_ring_offset[r] = 2.0 * PI * real'(random_range(0, 999)) / 1000.0;
        end
        capture_tone = 1'b1;
        run_firing(TONE_BANK, DATA_TONE, TONE_WORDS);
        capture_tone = 1'b0;
        check(!tone_saturated, $sformatf("tone of phase %0d saturated", p));
        check_tone_response();
      end
    end

    check(expected.size() == 0, $sformatf("%0d words never left the bank", expected.size()));
    check(saturated_words > 0, "no saturated word was produced");
    check(words_past_line == 2 * LOOKAHEAD, $sformatf(
          "%0d words past the line, expected %0d", words_past_line, 2 * LOOKAHEAD));
    $display("tb_fir: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1);
    $finish;
  end

endmodule

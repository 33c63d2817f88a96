// =============================================================================
// tb_comp.sv : unit testbench of the pulse compressor
// =============================================================================

module tb_comp #(
    parameter alb_pkg::build_e BUILD = alb_pkg::BUILD_LARGE
);
  import alb_pkg::*;

  // ---------------------------------------------------------------------------
  // Build and run constants
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int NUM_RINGS = rings_of(BUILD);
  localparam int SPC       = spc_of(BUILD);
  localparam int LOOKAHEAD = comp_extra_words(SPC);
  localparam int MAX_WORDS = LINE_MAX / SPC;
  localparam int WATCHDOG  = 2_000_000;
  localparam int SAMPLE_MAX  = (1 << (BEAM_W - 1)) - 1;
  localparam int SAMPLE_MIN  = -(1 << (BEAM_W - 1));
  localparam int COEF_MAX  = (1 << (COEF_W - 1)) - 1;
  localparam int COEF_MIN  = -(1 << (COEF_W - 1));
  // verilog_format: on

  typedef enum int {
    DATA_RANDOM,
    DATA_SMALL,
    DATA_ECHOES,
    DATA_FULL_SCALE,
    DATA_NEGATIVE_FULL
  } data_mode_e;

  typedef enum int {
    FILTER_RANDOM,
    FILTER_SMALL,
    FILTER_PASS,
    FILTER_MATCHED,
    FILTER_NEGATIVE_FULL
  } filter_mode_e;

  typedef logic signed [SPC-1:0][BEAM_W-1:0] beam_word_t;

  typedef struct packed {
    longint     due;
    word_tag_t  tag;
    beam_word_t data;
    logic       range;
    logic       sat;
    logic       corr_sat;
  } expect_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                   clk;
  logic                   rst_n;
  fire_t                  fire;
  code_cfg_t  [ZONES-1:0] code_cfg;
  word_tag_t              beam_tag;
  beam_word_t             beam_data;
  logic                   beam_range;
  logic                   beam_sat;
  word_tag_t              comp_tag;
  beam_word_t             comp_data;
  logic                   comp_range;
  logic                   comp_sat;

  alb_pulse_comp #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .fire_i      (fire),
      .code_cfg_i  (code_cfg),
      .beam_tag_i  (beam_tag),
      .beam_data_i (beam_data),
      .beam_range_i(beam_range),
      .beam_sat_i  (beam_sat),
      .comp_tag_o  (comp_tag),
      .comp_data_o (comp_data),
      .comp_range_o(comp_range),
      .comp_sat_o  (comp_sat)
  );

  // ---------------------------------------------------------------------------
  // Clock, counters and random source
  // ---------------------------------------------------------------------------
  longint cycle = 0;
  int     passed = 0;
  int     failed = 0;
  int     coded_words = 0;
  int     bypass_words = 0;
  int     sat_words = 0;
  int     corr_sat_words = 0;
  int     range_words = 0;
  int     coded_firings = 0;
  int     shot_b_code_a = 0;
  int     shot_b_code_b = 0;
  int     inverted_firings = 0;
  int     inverted_words = 0;
  int     resets = 0;
  longint rng_state;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "tb_comp: watchdog expired after %0d cycles (BUILD=%s)", WATCHDOG, BUILD.name());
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
      $error("tb_comp BUILD=%s cycle %0d: %s", BUILD.name(), cycle, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Beam samples of the firing being driven, and the output words and their
  // saturation that section 4.13 of the interface specification gives
  longint     beam_x        [];
  beam_word_t model_out     [];
  bit         model_sat_word[];
  bit         model_sat_upto[];
  int         model_words;

  function automatic int chip_value(logic [PULSE_W-1:0] code);
    case (code)
      PULSE_POS: return 1;
      PULSE_NEG: return -1;
      default:   return 0;
    endcase
  endfunction

  function automatic longint beam_sample(int k);
    if (k < 0) return 0;
    return beam_x[k];
  endfunction

  function automatic void model_firing(code_cfg_t set, shot_e shot, int out_words);
    int         n = int'(set.chips);
    int         len = int'(set.chip_len);
    int         shift = int'(set.shift);
    int         samples = SPC * out_words;
    int         span = samples + (n - 1) * len;
    longint     f                              [];
    longint     y;
    longint     rounded;
    longint     limited;
    bit         any_sat;
    bit         word_sat;
    beam_word_t word;

    f = new[span];
    for (int k = 0; k < span; k++) begin
      longint acc = 0;
      for (int t = 0; t < CHIP_TAPS; t++) begin
        acc += longint'($signed(set.filter[t])) * beam_sample(k + t - CHIP_CENTRE);
      end
      f[k] = (acc + (64'sd1 <<< 14)) >>> CHIP_SHIFT;
    end

    model_out      = new[out_words];
    model_sat_word = new[out_words];
    model_sat_upto = new[out_words];
    model_words    = out_words;
    any_sat        = 1'b0;
    for (int w = 0; w < out_words; w++) begin
      word_sat = 1'b0;
      for (int l = 0; l < SPC; l++) begin
        int k = SPC * w + l;
        y = 0;
        for (int j = 0; j < n; j++) begin
          int c = chip_value((shot == SHOT_B && set.paired) ? set.code_b[j] : set.code_a[j]);
          y += longint'(c) * f[k+j*len];
        end
        rounded = (shift > 0) ? y + (64'sd1 <<< (shift - 1)) : y;
        limited = rounded >>> shift;
        if (limited > longint'(SAMPLE_MAX)) begin
          limited  = longint'(SAMPLE_MAX);
          word_sat = 1'b1;
        end else if (limited < longint'(SAMPLE_MIN)) begin
          limited  = longint'(SAMPLE_MIN);
          word_sat = 1'b1;
        end
        word[l] = BEAM_W'(limited);
      end
      any_sat           = any_sat || word_sat;
      model_out[w]      = word;
      model_sat_word[w] = word_sat;
      model_sat_upto[w] = any_sat;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  // Output word w is due COMP_LATENCY cycles after beam word w + 256 / SPC,
  // and its flags cover beam words 0 to w + 256 / SPC and output words 0 to w.
  expect_t expected            [$];
  bit      model_coded = 1'b0;
  bit      model_invert = 1'b0;
  bit      seen_range;
  bit      seen_sat;

  always @(posedge clk) begin : scoreboard
    expect_t entry;
    int      w;
    if (!rst_n) begin
      expected.delete();
      model_coded = 1'b0;
    end else begin
      if (expected.size() > 0 && expected[0].due == cycle) begin
        entry = expected.pop_front();
        check(comp_tag == entry.tag, $sformatf(
              "tag of output word %0d: expected %p, seen %p", entry.tag.word, entry.tag, comp_tag));
        for (int l = 0; l < SPC; l++) begin
          check(comp_data[l] == entry.data[l], $sformatf(
                "output word %0d lane %0d: expected %0d, seen %0d",
                entry.tag.word,
                l,
                $signed(
                    entry.data[l]
                ),
                $signed(
                    comp_data[l]
                )
                ));
        end
        check(comp_range == entry.range, $sformatf(
              "range flag of output word %0d: expected %0b, seen %0b",
              entry.tag.word,
              entry.range,
              comp_range
              ));
        check(comp_sat == entry.sat, $sformatf(
              "saturation flag of output word %0d: expected %0b, seen %0b",
              entry.tag.word,
              entry.sat,
              comp_sat
              ));
        coded_words++;
        if (entry.sat) sat_words++;
        if (entry.range) range_words++;
        if (entry.corr_sat) corr_sat_words++;
      end else if (model_coded) begin
        check(!comp_tag.valid, $sformatf("unexpected output word %0d", comp_tag.word));
      end

      // uncoded firings pass in the same cycle
      if (!model_coded) begin
        check(comp_tag == beam_tag, $sformatf("bypass tag: expected %p, seen %p", beam_tag, comp_tag
              ));
        check(comp_data == beam_data, "bypass data differ from the beam word");
        check(comp_range == beam_range && comp_sat == beam_sat, "bypass flags differ");
        if (beam_tag.valid) bypass_words++;
        if (beam_tag.valid && model_invert) inverted_words++;
      end

      if (model_coded && beam_tag.valid) begin
        seen_range = seen_range || beam_range;
        seen_sat   = seen_sat || beam_sat;
        if (int'(beam_tag.word) >= LOOKAHEAD) begin
          w               = int'(beam_tag.word) - LOOKAHEAD;
          entry.due       = cycle + longint'(COMP_LATENCY);
          entry.tag.valid = 1'b1;
          entry.tag.first = (w == 0);
          entry.tag.last  = (w == model_words - 1);
          entry.tag.member      = '0;
          entry.tag.last_member = 1'b0;
          entry.tag.word  = WORD_W'(w);
          entry.data      = model_out[w];
          entry.range     = seen_range;
          entry.sat       = seen_sat || model_sat_upto[w];
          entry.corr_sat  = model_sat_word[w];
          expected.push_back(entry);
        end
      end

      if (fire.valid) begin
        model_coded  = fire.coded;
        model_invert = fire.invert;
        seen_range  = 1'b0;
        seen_sat    = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Code sets
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int BARKER_13[13] = '{1, 1, 1, 1, 1, -1, -1, 1, 1, -1, 1, -1, 1};
  localparam int GOLAY_A_8[8]  = '{1, 1, 1, -1, 1, 1, -1, 1};
  localparam int GOLAY_B_8[8]  = '{1, 1, 1, -1, -1, -1, 1, -1};
  // verilog_format: on

  function automatic logic [PULSE_W-1:0] chip_code(int value);
    case (value)
      1: return PULSE_POS;
      -1: return PULSE_NEG;
      default: return PULSE_OFF;
    endcase
  endfunction

  // Chips beyond n carry any code, the reserved one included, and are unused.
  function automatic logic [CHIPS_MAX-1:0][PULSE_W-1:0] random_code(int n, bit with_zero);
    logic [CHIPS_MAX-1:0][PULSE_W-1:0] code;
    code = (CHIPS_MAX * PULSE_W)'(next_random());
    for (int j = 0; j < n; j++) begin
      code[j] = (next_random() % 2 == 0) ? PULSE_POS : PULSE_NEG;
      if (with_zero && random_range(0, 5) == 0) code[j] = PULSE_OFF;
    end
    return code;
  endfunction

  // Codes A and B that differ in a used chip tell the two apart
  function automatic bit code_differs(code_cfg_t set);
    for (int j = 0; j < int'(set.chips) && j < CHIPS_MAX; j++) begin
      if (chip_value(set.code_a[j]) != chip_value(set.code_b[j])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void set_filter(int zone, filter_mode_e mode, int len);
    for (int t = 0; t < CHIP_TAPS; t++) begin
      case (mode)
        FILTER_SMALL: code_cfg[zone].filter[t] = COEF_W'(random_range(-512, 512));
        FILTER_PASS: code_cfg[zone].filter[t] = COEF_W'((t == CHIP_CENTRE) ? COEF_MAX : 0);
        FILTER_MATCHED: begin
          // one chip of a carrier near a quarter of the sample rate, reversed
          int i = CHIP_TAPS - 1 - t;
          int phase = i % 4;
          int value = (phase == 0) ? 20000 : (phase == 2) ? -20000 : 0;
          code_cfg[zone].filter[t] = COEF_W'((i < len) ? value : 0);
        end
        FILTER_NEGATIVE_FULL: code_cfg[zone].filter[t] = COEF_W'(COEF_MIN);
        default: code_cfg[zone].filter[t] = COEF_W'(random_range(COEF_MIN, COEF_MAX));
      endcase
    end
  endfunction

  function automatic void set_code(int zone, int n, int len, int shift,
                                   logic [CHIPS_MAX-1:0][PULSE_W-1:0] code_a,
                                   logic [CHIPS_MAX-1:0][PULSE_W-1:0] code_b, bit paired);
    code_cfg[zone].coded    = 1'b1;
    code_cfg[zone].paired   = paired;
    code_cfg[zone].chips    = CHIP_COUNT_W'(n);
    code_cfg[zone].chip_len = CHIP_LEN_W'(len);
    code_cfg[zone].shift    = COMP_SHIFT_W'(shift);
    code_cfg[zone].code_a   = code_a;
    code_cfg[zone].code_b   = code_b;
  endfunction

  // Arguments are drawn one by one, because the order in which a simulator
  // evaluates them is not defined and the stimulus must not depend on it.
  function automatic void set_random_code(int zone, int n, int len);
    int                                        shift = random_range(0, 15);
    logic         [CHIPS_MAX-1:0][PULSE_W-1:0] code_a = random_code(n, 1'b1);
    logic         [CHIPS_MAX-1:0][PULSE_W-1:0] code_b = random_code(n, 1'b1);
    bit                                        paired = next_random() % 2 == 0;
    filter_mode_e                              mode = filter_mode_e'(random_range(0, 3));
    set_code(zone, n, len, shift, code_a, code_b, paired);
    set_filter(zone, mode, len);
  endfunction

  function automatic void set_any_code(int zone);
    int n = random_range(1, CHIPS_MAX);
    int len = random_range(1, CHIP_LEN_MAX);
    set_random_code(zone, n, len);
  endfunction

  function automatic void scramble_zones();
    for (int z = 0; z < ZONES; z++) begin
      code_cfg[z] = '0;
      for (int i = 0; i < $bits(code_cfg_t) / 32 + 1; i++) begin
        code_cfg[z] = (code_cfg[z] << 32) | $bits(code_cfg_t)'(next_random());
      end
      set_any_code(z);
      code_cfg[z].coded    = next_random() % 2 == 0;
      code_cfg[z].inverted = !code_cfg[z].coded && (next_random() % 2 == 0);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic longint beam_value(data_mode_e mode);
    case (mode)
      DATA_SMALL: return longint'(random_range(-2048, 2047));
      DATA_ECHOES:
      return (random_range(0, 63) == 0) ? longint'(random_range(SAMPLE_MIN, SAMPLE_MAX)) : 0;
      DATA_FULL_SCALE:
      return (next_random() % 2 == 0) ? longint'(SAMPLE_MAX) : longint'(SAMPLE_MIN);
      DATA_NEGATIVE_FULL: return longint'(SAMPLE_MIN);
      default: return longint'(random_range(SAMPLE_MIN, SAMPLE_MAX));
    endcase
  endfunction

  function automatic beam_word_t noise_word();
    beam_word_t word;
    for (int l = 0; l < SPC; l++) begin
      word[l] = BEAM_W'(next_random());
    end
    return word;
  endfunction

  // Drive one firing. A positive reset_at resets the unit in that cycle
  // after the strobe, before or after the last beam word. Shot B of an
  // uncoded zone is the inverted shot of an INVERT zone.
  task automatic run_firing(int zone, shot_e shot, bit coded, int out_words, data_mode_e mode,
                            int lead_gap, int range_rate, int sat_rate, int reset_at = 0);
    bit     invert = !coded && (shot == SHOT_B);
    int     beam_words = coded ? out_words + LOOKAHEAD : out_words;
    int     end_sample = SPC * (out_words - 1) + random_range(1, SPC);
    longint start;
    bit     cut = 1'b0;

    beam_x = new[SPC * beam_words];
    for (int k = 0; k < SPC * beam_words; k++) begin
      beam_x[k] = beam_value(mode);
    end
    code_cfg[zone].coded = coded;
    if (coded) code_cfg[zone].inverted = 1'b0;
    if (invert) code_cfg[zone].inverted = 1'b1;
    if (coded) begin
      model_firing(code_cfg[zone], shot, out_words);
      coded_firings++;
      if (shot == SHOT_B && code_differs(code_cfg[zone])) begin
        if (code_cfg[zone].paired) shot_b_code_b++;
        else shot_b_code_a++;
      end
    end
    if (invert) inverted_firings++;

    start           = cycle;
    fire            = '0;
    fire.valid      = 1'b1;
    fire.zone       = ZONE_W'(zone);
    fire.first      = next_random() % 2 == 0;
    fire.last       = next_random() % 2 == 0;
    fire.shot       = shot;
    fire.coded      = coded;
    fire.invert     = invert;
    fire.first_zone = next_random() % 2 == 0;
    fire.end_sample = DEPTH_W'(end_sample);
    fire.prev_end   = DEPTH_W'(random_range(0, end_sample));
    fire.out_words  = WORD_W'(out_words);
    fire.beam_words = WORD_W'(beam_words);
    @(negedge clk);
    fire = '0;

    for (int i = 0; i < lead_gap && !cut; i++) begin
      beam_data = noise_word();
      if (reset_at > 0 && cycle - start >= longint'(reset_at)) cut = 1'b1;
      else @(negedge clk);
    end

    for (int v = 0; v < beam_words && !cut; v++) begin
      if (reset_at > 0 && cycle - start >= longint'(reset_at)) begin
        cut = 1'b1;
      end else begin
        beam_tag.valid = 1'b1;
        beam_tag.first = (v == 0);
        beam_tag.last  = (v == beam_words - 1);
        beam_tag.member      = '0;
        beam_tag.last_member = 1'b0;
        beam_tag.word  = WORD_W'(v);
        for (int l = 0; l < SPC; l++) begin
          beam_data[l] = BEAM_W'(beam_x[SPC*v+l]);
        end
        beam_range = random_range(1, 1000) <= range_rate;
        beam_sat   = random_range(1, 1000) <= sat_rate;
        @(negedge clk);
      end
    end
    beam_tag   = '0;
    beam_range = 1'b0;
    beam_sat   = 1'b0;

    // outputs drain, or the reset cuts the firing short
    if (coded) begin
      for (int i = 0; i < COMP_LATENCY && !cut; i++) begin
        if (reset_at > 0 && cycle - start >= longint'(reset_at)) cut = 1'b1;
        else @(negedge clk);
      end
    end
    if (reset_at > 0) begin
      while (cycle - start < longint'(reset_at)) @(negedge clk);
      rst_n = 1'b0;
      resets++;
      repeat (random_range(1, 4)) @(negedge clk);
      rst_n = 1'b1;
      @(negedge clk);
    end
    check(expected.size() == 0, $sformatf("%0d output words of the firing missing", expected.size()
          ));
  endtask

  task automatic idle(int cycles);
    for (int i = 0; i < cycles; i++) begin
      beam_data  = noise_word();
      beam_range = 1'b0;
      beam_sat   = 1'b0;
      @(negedge clk);
    end
  endtask

  function automatic int random_out_words();
    case (random_range(
        0, 5
    ))
      0: return random_range(1, 4);
      1: return random_range(1, MAX_WORDS);
      default: return random_range(5, 160);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin : main
    int                                      seed;
    int                                      zone;
    int                                      n;
    int                                      len;
    int                                      words;
    int                                      gap;
    int                                      reset_at;
    bit                                      coded;
    shot_e                                   shot;
    data_mode_e                              mode;
    int                                      range_rate;
    int                                      sat_rate;
    logic       [CHIPS_MAX-1:0][PULSE_W-1:0] code_a;
    logic       [CHIPS_MAX-1:0][PULSE_W-1:0] code_b;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    if (rng_state == 0) rng_state = 1;

    rst_n      = 1'b0;
    fire       = '0;
    beam_tag   = '0;
    beam_data  = '0;
    beam_range = 1'b0;
    beam_sat   = 1'b0;
    scramble_zones();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    // Barker-13 with a matched chip filter, echoes and random beam
    for (int pass = 0; pass < 2; pass++) begin
      zone   = random_range(0, ZONES - 1);
      len    = random_range(2, 8);
      code_a = random_code(0, 1'b0);
      code_b = random_code(0, 1'b0);
      for (int j = 0; j < 13; j++) code_a[j] = chip_code(BARKER_13[j]);
      set_code(zone, 13, len, 4, code_a, code_b, 1'b0);
      set_filter(zone, FILTER_MATCHED, len);
      words = random_range(40, 200);
      gap   = random_range(0, 12);
      run_firing(zone, SHOT_A, 1'b1, words, (pass == 0) ? DATA_ECHOES : DATA_RANDOM, gap, 0, 0);
      idle(random_range(1, 6));
    end

    // Golay pairs, shot A then shot B
    for (int pass = 0; pass < 2; pass++) begin
      zone   = random_range(0, ZONES - 1);
      len    = (pass == 0) ? 4 : random_range(1, 16);
      code_a = random_code(0, 1'b0);
      code_b = random_code(0, 1'b0);
      for (int j = 0; j < 8; j++) begin
        code_a[j] = chip_code(GOLAY_A_8[j]);
        code_b[j] = chip_code(GOLAY_B_8[j]);
      end
      set_code(zone, 8, len, 3, code_a, code_b, 1'b1);
      set_filter(zone, (pass == 0) ? FILTER_MATCHED : FILTER_RANDOM, len);
      words = random_range(20, 120);
      run_firing(zone, SHOT_A, 1'b1, words, DATA_ECHOES, random_range(0, 8), 0, 0);
      idle(random_range(0, 3));
      run_firing(zone, SHOT_B, 1'b1, words, DATA_ECHOES, random_range(0, 8), 0, 0);
    end

    // Shot B of a coded zone without PAIR correlates with code A
    for (int pass = 0; pass < 2; pass++) begin
      zone   = random_range(0, ZONES - 1);
      n      = random_range(4, CHIPS_MAX);
      len    = random_range(1, CHIP_LEN_MAX);
      code_a = random_code(n, 1'b0);
      code_b = code_a;
      for (int j = 0; j < n; j += 2) code_b[j] = (code_a[j] == PULSE_POS) ? PULSE_NEG : PULSE_POS;
      set_code(zone, n, len, 4, code_a, code_b, 1'b0);
      set_filter(zone, (pass == 0) ? FILTER_PASS : FILTER_RANDOM, len);
      words = random_range(10, 80);
      run_firing(zone, SHOT_A, 1'b1, words, DATA_ECHOES, random_range(0, 4), 0, 0);
      run_firing(zone, SHOT_B, 1'b1, words, DATA_ECHOES, random_range(0, 4), 0, 0);
      code_cfg[zone].paired = 1'b1;
      run_firing(zone, SHOT_B, 1'b1, words, DATA_ECHOES, random_range(0, 4), 0, 0);
    end

    // Inverted shot B of an uncoded zone passes in the bypass, with the zone's
    // code set and PAIR left in place, between coded firings
    for (int pass = 0; pass < 4; pass++) begin
      zone = random_range(0, ZONES - 1);
      set_any_code(zone);
      code_cfg[zone].paired = pass % 2 == 0;
      words = random_out_words();
      run_firing(zone, SHOT_A, 1'b0, words, DATA_RANDOM, random_range(0, 4), 20, 20);
      run_firing(zone, SHOT_B, 1'b0, words, DATA_RANDOM, pass, 20, 20);
      set_any_code(3 - zone);
      run_firing(3 - zone, SHOT_A, 1'b1, random_range(1, 40), DATA_RANDOM, 0, 5, 5);
      set_any_code(zone);
      run_firing(zone, SHOT_B, 1'b0, random_range(1, 40), DATA_RANDOM, 0, 20, 20);
    end

    // extreme chip counts and lengths
    for (int corner = 0; corner < 4; corner++) begin
      zone = random_range(0, ZONES - 1);
      n    = (corner % 2 == 0) ? 1 : CHIPS_MAX;
      len  = (corner < 2) ? 1 : CHIP_LEN_MAX;
      set_random_code(zone, n, len);
      words = random_range(1, 96);
      gap   = random_range(0, 4);
      run_firing(zone, shot_e'(corner % 2), 1'b1, words, DATA_RANDOM, gap, 5, 5);
    end

    // full-scale beam and filter over the shifts, to force saturation
    for (int shift = 0; shift < 16; shift += 3) begin
      zone   = random_range(0, ZONES - 1);
      len    = random_range(1, CHIP_LEN_MAX);
      code_a = random_code(CHIPS_MAX, 1'b0);
      code_b = random_code(CHIPS_MAX, 1'b0);
      set_code(zone, CHIPS_MAX, len, shift, code_a, code_b, 1'b0);
      set_filter(zone, FILTER_NEGATIVE_FULL, 1);
      words = random_range(8, 64);
      run_firing(zone, SHOT_A, 1'b1, words, (shift % 2 == 0) ? DATA_NEGATIVE_FULL : DATA_FULL_SCALE,
                 1, 0, 0);
    end
    zone   = 0;
    code_a = random_code(0, 1'b0);
    for (int j = 0; j < CHIPS_MAX; j++) code_a[j] = PULSE_POS;
    set_code(zone, CHIPS_MAX, CHIP_LEN_MAX, 0, code_a, code_a, 1'b0);
    set_filter(zone, FILTER_NEGATIVE_FULL, 1);
    run_firing(zone, SHOT_A, 1'b1, 80, DATA_NEGATIVE_FULL, 0, 0, 0);
    set_code(zone, CHIPS_MAX, CHIP_LEN_MAX, 15, code_a, code_a, 1'b0);
    run_firing(zone, SHOT_B, 1'b1, 80, DATA_NEGATIVE_FULL, 0, 0, 0);

    // uncoded firings pass through
    for (int pass = 0; pass < 4; pass++) begin
      zone  = random_range(0, ZONES - 1);
      words = random_out_words();
      gap   = random_range(0, 10);
      run_firing(zone, SHOT_A, 1'b0, words, DATA_RANDOM, gap, 50, 50);
      idle(random_range(0, 5));
    end

    // random coded and uncoded firings, back to back and with gaps
    for (int pass = 0; pass < 40; pass++) begin
      scramble_zones();
      zone       = random_range(0, ZONES - 1);
      shot       = shot_e'(next_random() % 2);
      coded      = random_range(0, 3) != 0;
      words      = random_out_words();
      mode       = data_mode_e'(random_range(0, 2));
      gap        = random_range(0, 20);
      range_rate = random_range(0, 10);
      sat_rate   = random_range(0, 10);
      run_firing(zone, shot, coded, words, mode, gap, range_rate, sat_rate);
      if (next_random() % 2 == 0) idle(random_range(1, 40));
    end

    // the longest firing, coded
    set_any_code(1);
    run_firing(1, SHOT_A, 1'b1, MAX_WORDS, DATA_RANDOM, 3, 1, 1);

    // reset during beam words and during the drain, then a new firing
    for (int pass = 0; pass < 4; pass++) begin
      zone  = random_range(0, ZONES - 1);
      words = random_range(10, 100);
      set_any_code(zone);
      if (pass % 2 == 0) begin
        reset_at = random_range(3, words + LOOKAHEAD);
      end else begin
        reset_at = words + LOOKAHEAD + random_range(3, 12);
      end
      run_firing(zone, SHOT_A, 1'b1, words, DATA_RANDOM, 2, 5, 5, reset_at);
      set_any_code(zone);
      words = random_range(1, 100);
      run_firing(zone, SHOT_B, 1'b1, words, DATA_RANDOM, random_range(0, 3), 5, 5);
    end
    run_firing(0, SHOT_A, 1'b0, random_range(1, 50), DATA_RANDOM, 2, 10, 10, 20);
    run_firing(2, SHOT_A, 1'b0, random_range(1, 50), DATA_RANDOM, 2, 10, 10);
    idle(COMP_LATENCY + 4);

    check(expected.size() == 0, $sformatf("%0d words never left the unit", expected.size()));
    check(coded_words > 0, "no coded output word was checked");
    check(bypass_words > 0, "no uncoded word was checked");
    check(sat_words > 0, "no output word raised the saturation flag");
    check(corr_sat_words > 0, "no correlator output saturated");
    check(range_words > 0, "no output word raised the range flag");
    check(resets == 5, "not every reset ran");
    check(shot_b_code_a > 0, "no shot B of a coded zone without PAIR");
    check(shot_b_code_b > 0, "no shot B of a PAIR zone");
    check(inverted_words > 0, "no inverted shot B passed the bypass");
    $display("tb_comp: %0d coded firings, %0d coded and %0d uncoded words", coded_firings,
             coded_words, bypass_words);
    $display(
        "tb_comp: coded shot B with code A %0d, with code B %0d, %0d inverted firings of %0d words",
        shot_b_code_a, shot_b_code_b, inverted_firings, inverted_words);
    $display("tb_comp: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1);
    $finish;
  end

endmodule

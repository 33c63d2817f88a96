// =============================================================================
// tb_tx.sv : transmit generator testbench against a pattern model
// =============================================================================

module tb_tx
  import alb_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  localparam int NUM_RINGS = rings_of(BUILD);
  localparam int SPC = spc_of(BUILD);
  localparam int WATCHDOG = 200_000;
  localparam int FIRINGS = 400;
  localparam int STA_LINES = 60;
  localparam int MAX_ERRORS = 50;

  logic                                                        clk = 1'b0;
  logic                                                        rst_n = 1'b1;
  fire_t                                                       fire = '0;
  zone_cfg_t   [          ZONES-1:0]                           zone_cfg = '0;
  code_cfg_t   [          ZONES-1:0]                           code_cfg = '0;
  pattern_t    [       PATTERNS-1:0]                           pattern = '0;
  logic        [      NUM_RINGS-1:0][    SPC-1:0][PULSE_W-1:0] tx_pulse;

  int                                                          cycle = 0;
  int                                                          passed = 0;
  int                                                          failed = 0;
  int unsigned                                                 seed = 1;

  // model state of the firing that owns the pulser from its T0 word on
  int                                                          t0_cycle = -1;
  int                                                          play_len;
  logic        [PATTERN_LEN_MAX-1:0][PULSE_W-1:0]              play_code;
  int                                                          play_delay    [NUM_RINGS];
  bit                                                          play_coded;
  bit                                                          play_invert;
  int                                                          play_chips;
  int                                                          play_chip_len;
  logic        [      CHIPS_MAX-1:0][PULSE_W-1:0]              play_chip;
  bit                                                          play_sta;
  int                                                          play_ring;
  int                                                          play_end = -1;

  typedef struct {
    int                                      t0;
    int                                      length;
    logic [PATTERN_LEN_MAX-1:0][PULSE_W-1:0] code;
    int                                      delay[NUM_RINGS];
    bit                                      coded;
    bit                                      invert;
    int                                      chips;
    int                                      chip_len;
    logic [CHIPS_MAX-1:0][PULSE_W-1:0]       chip;
    bit                                      sta;
    int                                      ring;
  } firing_t;

  firing_t pending            [$];
  int      nonzero_words = 0;
  int      coded_words = 0;
  int      coded_end = -1;
  int      coded_cut = 0;
  int      shot_b_firings = 0;
  int      chip_len_one = 0;
  int      chip_len_short = 0;
  int      chip_len_max = 0;
  int      single_chip = 0;
  int      all_chips = 0;
  int      shot_b_code_a = 0;
  int      shot_b_code_b = 0;

  // pulse inversion
  typedef enum int {
    MODE_PLAIN,
    MODE_CODED,
    MODE_INVERT
  } mode_e;

  int inverted_firings = 0;
  int inverted_reserved = 0;
  int inverted_long = 0;
  int inverted_paired = 0;
  int inverted_seen                  [NUM_RINGS] [SPC][2];
  int plain_tail_before_inverted = 0;
  int inverted_tail_before_plain = 0;
  int plain_after_inverted = 0;
  bit after_inverted = 1'b0;

  // synthetic transmit aperture
  int sta_firings = 0;
  int sta_first_sample               [NUM_RINGS];
  int sta_delay_ignored              [NUM_RINGS];
  int sta_silent_words = 0;
  int zoned_cut_by_sta = 0;
  int sta_cut_by_sta = 0;
  int sta_cut_by_zoned = 0;
  int zoned_after_sta = 0;
  bit after_sta = 1'b0;

  always #8 clk = ~clk;

  alb_tx_gen #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .fire_i    (fire),
      .zone_cfg_i(zone_cfg),
      .code_cfg_i(code_cfg),
      .pattern_i (pattern),
      .tx_pulse_o(tx_pulse)
  );

  // ===========================================================================
  // Model
  // ===========================================================================
  function automatic logic [PULSE_W-1:0] pattern_sample(int i);
    if (i < 0 || i >= play_len || i >= PATTERN_LEN_MAX) return PULSE_OFF;
    if (play_code[i] == PULSE_RSVD) return PULSE_OFF;
    if (play_invert && play_code[i] == PULSE_POS) return PULSE_NEG;
    if (play_invert && play_code[i] == PULSE_NEG) return PULSE_POS;
    return play_code[i];
  endfunction

  // code sample s is chip s / L times pattern sample s mod L
  function automatic logic [PULSE_W-1:0] coded_sample(int s);
    logic [PULSE_W-1:0] sample;
    if (s < 0 || s >= play_chips * play_chip_len) return PULSE_OFF;
    sample = pattern_sample(s % play_chip_len);
    case (play_chip[s/play_chip_len])
      PULSE_POS: return sample;
      PULSE_NEG:
      case (sample)
        PULSE_POS: return PULSE_NEG;
        PULSE_NEG: return PULSE_POS;
        default:   return PULSE_OFF;
      endcase
      default: return PULSE_OFF;
    endcase
  endfunction

  function automatic logic [PULSE_W-1:0] expected_code(int ring, int lane, int at_cycle);
    int i;
    if (t0_cycle < 0 || at_cycle < t0_cycle) return PULSE_OFF;
    if (play_sta && ring != play_ring) return PULSE_OFF;
    i = SPC * (at_cycle - t0_cycle) + lane - play_delay[ring];
    return play_coded ? coded_sample(i) : pattern_sample(i);
  endfunction

  // words from T0 that hold every sample a firing can drive
  function automatic int firing_words(firing_t f);
    int latest = 0;
    int span;
    for (int r = 0; r < NUM_RINGS; r++) if (f.delay[r] > latest) latest = f.delay[r];
    span = f.coded ? f.chips * f.chip_len : f.length;
    return (latest + span + SPC - 1) / SPC + 1;
  endfunction

  // ===========================================================================
  // Monitor
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      if (pending.size() != 0 && pending[0].t0 == cycle) begin
        firing_t now;
        int      cut_words;
        now = pending.pop_front();

        // words of the firing that the new T0 cuts off
        cut_words = 0;
        for (int c = cycle; c < play_end; c++) begin
          for (int r = 0; r < NUM_RINGS; r++) begin
            for (int l = 0; l < SPC; l++) begin
              if (expected_code(r, l, c) != PULSE_OFF) cut_words++;
            end
          end
        end
        if (cut_words != 0 && now.sta && !play_sta) zoned_cut_by_sta++;
        if (cut_words != 0 && now.sta && play_sta) sta_cut_by_sta++;
        if (cut_words != 0 && !now.sta && play_sta) sta_cut_by_zoned++;
        play_end       = now.t0 + firing_words(now);
        after_sta      = play_sta && !now.sta;
        play_sta       = now.sta;
        play_ring      = now.ring;
        after_inverted = play_invert && !now.invert;
        t0_cycle       = now.t0;
        play_len       = now.length;
        play_code      = now.code;
        play_coded     = now.coded;
        play_invert    = now.invert;
        play_chips     = now.chips;
        play_chip_len  = now.chip_len;
        play_chip      = now.chip;
        for (int r = 0; r < NUM_RINGS; r++) play_delay[r] = now.delay[r];
      end
      for (int r = 0; r < NUM_RINGS; r++) begin
        logic [SPC-1:0][PULSE_W-1:0] want;
        for (int l = 0; l < SPC; l++) want[l] = expected_code(r, l, cycle);
        if (want != tx_pulse[r]) begin
          failed++;
          $error(
              "tb_tx: build %0d cycle %0d ring %0d (T0 cycle %0d, delay %0d, length %0d): expected %h, seen %h",
              BUILD, cycle, r, t0_cycle, play_delay[r], play_len, want, tx_pulse[r]);
          if (failed >= MAX_ERRORS) begin
            $display("tb_tx: %0d passed, %0d failed", passed, failed);
            $fatal(1, "tb_tx: stopped after %0d failures", failed);
          end
        end else begin
          passed++;
          if (want != '0) nonzero_words++;
          if (want != '0 && play_coded) coded_words++;
          if (want != '0 && play_invert) begin
            for (int l = 0; l < SPC; l++) begin
              if (want[l] == PULSE_POS) inverted_seen[r][l][0]++;
              if (want[l] == PULSE_NEG) inverted_seen[r][l][1]++;
            end
          end
          if (want != '0 && after_inverted) plain_after_inverted++;
          if (want != '0 && after_sta) zoned_after_sta++;
          if (play_sta && r != play_ring && cycle >= t0_cycle) sta_silent_words++;
          if (play_sta && r == play_ring && cycle == t0_cycle && want[0] != PULSE_OFF) begin
            sta_first_sample[r]++;
          end

          // the tail of a firing while the next one waits for its T0
          if (want != '0 && pending.size() != 0) begin
            if (!play_invert && pending[0].invert) plain_tail_before_inverted++;
            if (play_invert && !pending[0].invert) inverted_tail_before_plain++;
          end
        end
      end
    end else if (tx_pulse !== '0) begin
      failed++;
      $error("tb_tx: pulser not off in reset, seen %h", tx_pulse);
    end
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  task automatic randomize_config(bit long_delays);
    for (int p = 0; p < PATTERNS; p++) begin
      for (int w = 0; w < PATTERN_LEN_MAX; w++) pattern[p].code[w] = PULSE_W'($urandom);
      case ($urandom_range(
          0, 5
      ))
        0: pattern[p].length = '0;
        1: pattern[p].length = PATTERN_LEN_W'($urandom_range(65, 127));
        2: pattern[p].length = PATTERN_LEN_W'(PATTERN_LEN_MAX);
        default: pattern[p].length = PATTERN_LEN_W'($urandom_range(1, 63));
      endcase
    end
    for (int z = 0; z < ZONES; z++) begin
      zone_cfg[z] = '0;
      zone_cfg[z].pattern = PATTERN_IDX_W'($urandom);
      zone_cfg[z].start_depth = RAMP_W'($urandom);
      zone_cfg[z].rx_origin = RX_ORIGIN_W'($urandom);
      for (int r = 0; r < MAX_RINGS; r++) begin
        zone_cfg[z].tx_delay[r] = long_delays ? TX_DELAY_W'($urandom) :
            TX_DELAY_W'($urandom_range(0, 40));
      end
    end
    randomize_codes(MODE_PLAIN);
  endtask

  // Legal code sets, with chip codes of every value but the reserved one.
  // Only MODE_CODED and MODE_INVERT set the coded flag, and only MODE_INVERT
  // sets INVERT, on uncoded zones as the commit requires.
  task automatic randomize_codes(mode_e mode);
    for (int z = 0; z < ZONES; z++) begin
      logic [$bits(code_cfg_t)-1:0] bits;
      for (int b = 0; b < $bits(code_cfg_t); b++) bits[b] = 1'($urandom);
      code_cfg[z] = code_cfg_t'(bits);
      code_cfg[z].coded = (mode == MODE_CODED) ?
          ($urandom_range(0, 3) != 0) : (mode == MODE_INVERT) ? ($urandom_range(0, 3) == 0) : 1'b0;
      code_cfg[z].inverted = (mode == MODE_INVERT) && !code_cfg[z].coded &&
          ($urandom_range(0, 3) != 0);
      case ($urandom_range(
          0, 3
      ))
        0: code_cfg[z].chips = CHIP_COUNT_W'(1);
        1: code_cfg[z].chips = CHIP_COUNT_W'(CHIPS_MAX);
        default: code_cfg[z].chips = CHIP_COUNT_W'($urandom_range(1, CHIPS_MAX));
      endcase
      case ($urandom_range(
          0, 3
      ))
        0: code_cfg[z].chip_len = CHIP_LEN_W'(1);
        1: code_cfg[z].chip_len = CHIP_LEN_W'(CHIP_LEN_MAX);
        default: code_cfg[z].chip_len = CHIP_LEN_W'($urandom_range(1, CHIP_LEN_MAX));
      endcase
      for (int j = 0; j < CHIPS_MAX; j++) begin
        if (code_cfg[z].code_a[j] == PULSE_RSVD) code_cfg[z].code_a[j] = PULSE_NEG;
        if (code_cfg[z].code_b[j] == PULSE_RSVD) code_cfg[z].code_b[j] = PULSE_OFF;
      end
    end
  endtask

  // Drive one strobe in the current cycle and scribble over the configuration
  // after it. A ring of 0 or more makes an STA firing from that ring, whose
  // zone the commit keeps uncoded and not inverted.
  task automatic fire_zone(int zone, bit long_delays, mode_e mode, int sta_ring = -1);
    pattern_t selected;
    firing_t  next;
    int       latest;
    bit       second;
    if (sta_ring >= 0) begin
      code_cfg[zone].coded    = 1'b0;
      code_cfg[zone].paired   = 1'b0;
      code_cfg[zone].inverted = 1'b0;
    end
    selected = pattern[zone_cfg[zone].pattern];
    fire = '0;
    fire.valid = 1'b1;
    fire.zone = ZONE_W'(zone);
    fire.first = 1'b1;
    fire.last = 1'b1;
    fire.sta = sta_ring >= 0;
    fire.tx_ring = RING_W'((sta_ring >= 0) ? sta_ring : 0);
    fire.coded = code_cfg[zone].coded;
    second = (fire.coded || code_cfg[zone].inverted) && ($urandom_range(0, 1) != 0);
    fire.shot = second ? SHOT_B : SHOT_A;
    fire.invert = second && code_cfg[zone].inverted;
    next.t0 = cycle + FIRE_TO_T0;
    next.length = int'(selected.length);
    next.code = selected.code;
    for (int r = 0; r < NUM_RINGS; r++) begin
      next.delay[r] = fire.sta ? 0 : int'(zone_cfg[zone].tx_delay[r]);
    end
    next.sta = fire.sta;
    next.ring = sta_ring;
    next.coded = fire.coded;
    next.invert = second && code_cfg[zone].inverted;
    next.chips = int'(code_cfg[zone].chips);
    next.chip_len = int'(code_cfg[zone].chip_len);
    next.chip = (second && code_cfg[zone].paired) ? code_cfg[zone].code_b : code_cfg[zone].code_a;
    pending.push_back(next);

    if (next.sta) begin
      sta_firings++;
      if (zone_cfg[zone].tx_delay[sta_ring] != '0) sta_delay_ignored[sta_ring]++;
    end

    if (next.invert) begin
      inverted_firings++;
      if (next.length > PATTERN_LEN_MAX) inverted_long++;
      if (code_cfg[zone].paired) inverted_paired++;
      for (int i = 0; i < next.length && i < PATTERN_LEN_MAX; i++) begin
        if (next.code[i] == PULSE_RSVD) begin
          inverted_reserved++;
          break;
        end
      end
    end

    // shot B of a coded zone takes code B only with PAIR
    if (next.coded && second) begin
      bit differs = 1'b0;
      for (int j = 0; j < next.chips && j < CHIPS_MAX; j++) begin
        if (code_cfg[zone].code_a[j] != code_cfg[zone].code_b[j]) differs = 1'b1;
      end
      if (differs && code_cfg[zone].paired) shot_b_code_b++;
      if (differs && !code_cfg[zone].paired) shot_b_code_a++;
    end

    // the coded firing before this one is cut if its code is still playing at this T0
    if (coded_end > next.t0) coded_cut++;
    coded_end = -1;
    if (next.coded) begin
      latest = 0;
      for (int r = 0; r < NUM_RINGS; r++) if (next.delay[r] > latest) latest = next.delay[r];
      coded_end = next.t0 + (latest + next.chips * next.chip_len) / SPC;
      if (fire.shot == SHOT_B) shot_b_firings++;
      if (next.chip_len == 1) chip_len_one++;
      if (next.chip_len > 1 && next.chip_len < SPC) chip_len_short++;
      if (next.chip_len == CHIP_LEN_MAX) chip_len_max++;
      if (next.chips == 1) single_chip++;
      if (next.chips == CHIPS_MAX) all_chips++;
    end

    @(negedge clk);
    fire = '0;
    randomize_config(long_delays);
    randomize_codes(mode);
  endtask

  // short gaps cut the pattern that is still playing
  function automatic int random_gap(bit long_delays);
    case ($urandom_range(
        0, 3
    ))
      0: return $urandom_range(1, 12);
      1: return $urandom_range(13, 40);
      default: return long_delays ? $urandom_range(40, 600) : $urandom_range(40, 80);
    endcase
  endfunction

  // a zoned firing of any kind with long delays
  task automatic fire_any_zone(bit long_gap);
    mode_e mode;
    mode = mode_e'($urandom_range(0, 2));
    randomize_codes(mode);
    fire_zone($urandom_range(0, ZONES - 1), 1'b1, mode);
    repeat (random_gap(long_gap)) @(negedge clk);
  endtask

  initial begin : main

    // Reset falls after time 0 to give the generator an edge before the
    // first clock, because its start state is random
    #1 rst_n = 1'b0;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    randomize_config(1'b0);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // every lane offset and short delays, then full-range delays, then the
    // same with coded zones and with inverted zones among coded ones
    for (int n = 0; n < 3 * FIRINGS; n++) begin
      bit    long_delays;
      mode_e mode;
      mode        = mode_e'(n / FIRINGS);
      long_delays = (n % FIRINGS >= FIRINGS / 2);
      if (n % FIRINGS == 0) randomize_codes(mode);
      if (n % FIRINGS < 4 * SPC) begin
        for (int z = 0; z < ZONES; z++) begin
          for (int r = 0; r < MAX_RINGS; r++) begin
            zone_cfg[z].tx_delay[r] = TX_DELAY_W'(n % SPC + SPC * (r % 3) + r / 3);
          end
        end
      end

      // a chip longer than the pattern now and then
      if (mode != MODE_PLAIN && $urandom_range(0, 3) == 0) begin
        for (int p = 0; p < PATTERNS; p++) pattern[p].length = PATTERN_LEN_W'($urandom_range(0, 8));
      end
      fire_zone($urandom_range(0, ZONES - 1), long_delays, mode);
      repeat (random_gap(long_delays)) @(negedge clk);
    end

    // STA lines of every mask shape, each between zoned firings of every kind
    for (int n = 0; n < STA_LINES; n++) begin
      logic [NUM_RINGS-1:0] mask;
      int                   zone;
      case (n)
        0: mask = '1;
        1: mask = NUM_RINGS'(1) << (NUM_RINGS - 1);
        2: mask = NUM_RINGS'(8'b0101_0101);
        3: mask = NUM_RINGS'(1);
        default: mask = NUM_RINGS'($urandom_range(1, (1 << NUM_RINGS) - 1));
      endcase
      zone = $urandom_range(0, ZONES - 1);
      if ($urandom_range(0, 2) != 0) fire_any_zone(1'b0);
      for (int t = 0; t < NUM_RINGS; t++) begin
        if (!mask[t]) continue;
        fire_zone(zone, 1'b1, MODE_PLAIN, t);
        repeat (random_gap(1'b0)) @(negedge clk);
      end
      if ($urandom_range(0, 2) != 0) fire_any_zone(1'b1);
    end
    repeat (700) @(negedge clk);

    $display("tb_tx: %0d passed, %0d failed", passed, failed);
    $display(
        "tb_tx: %0d coded words, %0d cut codes, %0d shot B, L = 1 %0d, 1 < L < SPC %0d, L = 16 %0d, n = 1 %0d, n = 16 %0d",
        coded_words, coded_cut, shot_b_firings, chip_len_one, chip_len_short, chip_len_max,
        single_chip, all_chips);
    if (nonzero_words == 0) begin
      $fatal(1, "tb_tx: no pulse was ever driven");
    end
    if (coded_words == 0 || coded_cut == 0 || shot_b_firings == 0 || chip_len_one == 0 ||
        chip_len_max == 0 || single_chip == 0 || all_chips == 0 ||
        (SPC > 2 && chip_len_short == 0) || shot_b_code_a == 0 || shot_b_code_b == 0) begin
      $fatal(1, "tb_tx: a coded case was never exercised");
    end
    $display(
        "tb_tx: %0d inverted firings, %0d with a reserved code, %0d with LENGTH above 64, %0d of a PAIR zone",
        inverted_firings, inverted_reserved, inverted_long, inverted_paired);
    $display(
        "tb_tx: %0d plain tail words before an inverted T0, %0d inverted before a plain T0, %0d plain words after an inverted firing",
        plain_tail_before_inverted, inverted_tail_before_plain, plain_after_inverted);
    $display("tb_tx: coded shot B with code A %0d, with code B %0d", shot_b_code_a, shot_b_code_b);
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int l = 0; l < SPC; l++) begin
        if (inverted_seen[r][l][0] == 0 || inverted_seen[r][l][1] == 0) begin
          $fatal(1, "tb_tx: ring %0d lane %0d never drove both polarities in an inverted shot", r,
                 l);
        end
      end
    end
    if (inverted_reserved == 0 || inverted_long == 0 || inverted_paired == 0 ||
        plain_tail_before_inverted == 0 || inverted_tail_before_plain == 0 ||
        plain_after_inverted == 0) begin
      $fatal(1, "tb_tx: an inverted case was never exercised");
    end
    $display(
        "tb_tx: %0d STA firings, %0d silent ring words, cut zoned by STA %0d, STA by STA %0d, STA by zoned %0d, %0d zoned words after STA",
        sta_firings, sta_silent_words, zoned_cut_by_sta, sta_cut_by_sta, sta_cut_by_zoned,
        zoned_after_sta);
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (sta_first_sample[r] == 0 || sta_delay_ignored[r] == 0) begin
        $fatal(1, "tb_tx: ring %0d: %0d STA pulses at T0, %0d STA firings with a zone delay", r,
               sta_first_sample[r], sta_delay_ignored[r]);
      end
    end
    if (sta_silent_words == 0 || zoned_cut_by_sta == 0 || sta_cut_by_sta == 0 ||
        sta_cut_by_zoned == 0 || zoned_after_sta == 0) begin
      $fatal(1, "tb_tx: an STA case was never exercised");
    end
    if (failed != 0) $fatal(1);
    $finish;
  end

  initial begin : watchdog
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "tb_tx: watchdog expired at cycle %0d", cycle);
  end

endmodule

// =============================================================================
// tb_bmode.sv : B-mode detector unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_bmode
  import alb_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  // verilog_format: off
  localparam int     NUM_RINGS      = rings_of(BUILD);
  localparam int     SPC            = spc_of(BUILD);
  localparam int     LANES          = SPC / 2;
  localparam int     GROUP          = (SPC < DOP_WORDS) ? SPC : DOP_WORDS;
  localparam int     MAX_CYCLES     = 3_000_000;
  localparam int     RANDOM_RECORDS = 80;
  localparam int     SAMPLE_MAX     = (1 << (BEAM_W - 1)) - 1;
  localparam int     SAMPLE_MIN     = -(1 << (BEAM_W - 1));
  localparam int     GAIN_MAX       = (1 << (GAIN_W - 1)) - 1;
  localparam int     GAIN_MIN       = -(1 << (GAIN_W - 1));
  localparam int     SLOPE_MAX      = (1 << BMODE_SLOPE_W) - 1;
  localparam int     FLOOR_MAX      = (1 << BMODE_FLOOR_W) - 1;
  localparam int     BYTE_MAX       = (1 << BYTE_W) - 1;
  localparam int     BYTE_SHIFT     = 16;
  localparam int     EXPONENTS      = POWER_W;
  localparam longint POWER_TOP      = 64'sd1 <<< (POWER_W - 1);
  localparam int     SEGMENT_W      = $clog2(LOG_SEGMENTS);
  localparam int     LOG_ONE        = 1 << LOG_FRAC_W;
  localparam int     GAIN_SEGMENTS  = GAIN_POINTS - 1;
  localparam int     GAIN_STEP      = 1 << GAIN_SEG_SHIFT;
  localparam int     PHASE_MASK     = (1 << ANGLE_W) - 1;
  localparam int     WINDOW_HALF    = 2040;
  localparam int     WINDOW_STEP    = 4096;
  localparam int     WINDOWS        = 10;
  localparam int     POWER_LINE     = 2 * 16 * EXPONENTS;
  localparam real    LOG_ERROR_MAX  = 1.11;
  localparam real    PI             = 3.14159265358979323846;

  // A commit after the line done of a record is in effect this many cycles
  // after the record's last word reached the detector
  localparam int     CONFIG_HOLD    = BMODE_LATENCY + LINE_DONE_LATENCY + 2;

  localparam int     PRINTED_LOG [LOG_SEGMENTS+1] = '{
      0,   45,  90,  132, 174, 214, 254, 292, 330, 366, 402,
      436, 470, 504, 536, 568, 599, 629, 659, 689, 717, 745,
      773, 800, 827, 853, 879, 904, 929, 953, 977, 1001, 1024
  };
  // verilog_format: on

  typedef enum int {
    SHAPE_RF,
    SHAPE_IQ,
    SHAPE_DOPPLER,
    SHAPE_COMPOUND
  } shape_e;

  typedef enum int {
    PAIRS_UNIFORM,
    PAIRS_LOG,
    PAIRS_POWERS,
    PAIRS_BOUNDARY,
    PAIRS_SMALL,
    PAIRS_EXTREME,
    PAIRS_ZERO,
    PAIRS_FIXED,
    PAIRS_MIXED
  } pairs_e;

  typedef enum int {
    GAINS_ZERO,
    GAINS_RANDOM,
    GAINS_LOWEST,
    GAINS_HIGHEST,
    GAINS_ALTERNATE,
    GAINS_NARROW,
    GAINS_CONSTANT
  } gains_e;

  typedef enum int {
    BYTE_NONE,
    BYTE_PAIR,
    BYTE_PHASE
  } byte_e;

  // One input cycle and the output it must give BMODE_LATENCY cycles later
  typedef struct {
    int                         due;
    int                         record;
    word_tag_t                  tag;
    bit                         range;
    bit                         sat;
    bit                         bmode;
    int                         factor;
    int                         count;
    logic [SPC-1:0][BEAM_W-1:0] data;
    bmode_cfg_t                 cfg;
    byte_e                      kind[BMODE_BYTES];
    int                         value[BMODE_BYTES];
    int                         index[BMODE_BYTES];
    int                         depth[BMODE_BYTES];
    int                         pair_i[BMODE_BYTES];
    int                         pair_q[BMODE_BYTES];
  } expect_t;

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================
  logic                                      clk_i = 1'b0;
  logic                                      rst_ni;
  line_cfg_t                                 line_cfg_i;
  bmode_cfg_t                                bmode_cfg_i;
  word_tag_t                                 in_tag_i;
  logic signed [        SPC-1:0][BEAM_W-1:0] in_data_i;
  logic        [            2:0]             in_count_i;
  logic                                      in_range_i;
  logic                                      in_sat_i;
  word_tag_t                                 out_tag_o;
  logic signed [        SPC-1:0][BEAM_W-1:0] out_data_o;
  logic        [            2:0]             out_count_o;
  logic        [BMODE_BYTES-1:0][BYTE_W-1:0] out_byte_o;
  logic                                      out_range_o;
  logic                                      out_sat_o;

  always #5 clk_i = ~clk_i;

  alb_bmode #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .line_cfg_i (line_cfg_i),
      .bmode_cfg_i(bmode_cfg_i),
      .in_tag_i   (in_tag_i),
      .in_data_i  (in_data_i),
      .in_count_i (in_count_i),
      .in_range_i (in_range_i),
      .in_sat_i   (in_sat_i),
      .out_tag_o  (out_tag_o),
      .out_data_o (out_data_o),
      .out_count_o(out_count_o),
      .out_byte_o (out_byte_o),
      .out_range_o(out_range_o),
      .out_sat_o  (out_sat_o)
  );

  // ===========================================================================
  // Random numbers
  // ===========================================================================
  int unsigned seed;
  longint      rng_state;

  // xorshift64, so both simulators see the same stimulus for one seed
  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % $unsigned(high - low + 1));
  endfunction

  function automatic int rnd_sample();
    return int'($signed(BEAM_W'(rnd())));
  endfunction

  function automatic real rnd_unit();
    return real'(rnd() % 1_000_000) / 1_000_000.0;
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================
  int log_table[LOG_SEGMENTS+1];

  function automatic void build_log_table();
    foreach (log_table[i]) begin
      log_table[i] = int'($floor(LOG_ONE * $ln(1.0 + i / real'(LOG_SEGMENTS)) / $ln(2.0) + 0.5));
    end
  endfunction

  function automatic longint power_of(int i, int q);
    return longint'(i) * i + longint'(q) * q;
  endfunction

  function automatic int leading_one(longint p);
    int e = 0;
    for (int b = 0; b < POWER_W; b++) if (p[b]) e = b;
    return e;
  endfunction

  // lambda, for p >= 1
  function automatic int log_power(longint p);
    int     e = leading_one(p);
    longint x = p << (POWER_W - 1 - e);
    int     s = int'((x >> (POWER_W - 1 - SEGMENT_W)) % LOG_SEGMENTS);
    int     t = int'((x >> (POWER_W - 1 - SEGMENT_W - LOG_FRAC_W)) % LOG_ONE);
    int     step = log_table[s+1] - log_table[s];
    return LOG_ONE * e + log_table[s] + ((step * t + LOG_ONE / 2) >>> LOG_FRAC_W);
  endfunction

  function automatic int gain_point(bmode_cfg_t cfg, int j);
    return int'($signed(cfg.gain[j]));
  endfunction

  function automatic int depth_gain(bmode_cfg_t cfg, int depth);
    int j = depth >> GAIN_SEG_SHIFT;
    int r = depth % GAIN_STEP;
    int low = gain_point(cfg, j);
    int high = gain_point(cfg, j + 1);
    return low + (((high - low) * r + GAIN_STEP / 2) >>> GAIN_SEG_SHIFT);
  endfunction

  // The rounded level before the clamp, for p >= 1
  function automatic longint byte_level(longint p, int depth, bmode_cfg_t cfg);
    longint v = log_power(p) + depth_gain(cfg, depth) - int'(cfg.floor_level);
    return (longint'(cfg.slope) * v + (64'sd1 <<< (BYTE_SHIFT - 1))) >>> BYTE_SHIFT;
  endfunction

  function automatic int detect(int i, int q, int depth, bmode_cfg_t cfg);
    longint p = power_of(i, q);
    longint level;
    if (p == 0) return 0;
    level = byte_level(p, depth, cfg);
    if (level < 0) return 0;
    if (level > BYTE_MAX) return BYTE_MAX;
    return int'(level);
  endfunction

  // ===========================================================================
  // Checks and bookkeeping
  // ===========================================================================
  int      cycle = 0;
  int      passed = 0;
  int      failed = 0;
  string   record_text            [int];
  int      record_looks           [int];
  int      record_id = 0;
  expect_t expected               [            $];

  int      records_completed = 0;
  int      records_cut = 0;
  int      last_words_checked = 0;
  int      resets = 0;
  int      record_resets = 0;
  int      idle_after_reset = 0;
  int      flags_after_reset = 0;
  int      pass_words = 0;
  int      pair_bytes = 0;
  int      phase_bytes = 0;
  int      second_lane_bytes = 0;
  int      zero_power_bytes = 0;
  int      unit_power_bytes = 0;
  int      top_power_bytes = 0;
  int      low_clamp_bytes = 0;
  int      high_clamp_bytes = 0;
  int      last_gain_bytes = 0;
  int      slope_zero_bytes = 0;
  int      slope_top_bytes = 0;
  int      floor_zero_bytes = 0;
  int      floor_top_bytes = 0;
  int      close_switches = 0;
  int      exponent_bytes         [    EXPONENTS];
  int      exponent_open          [    EXPONENTS];
  int      mantissa_open          [ LOG_SEGMENTS];
  int      gain_segment_bytes     [GAIN_SEGMENTS];
  int      bmode_records          [            3];
  bit      looks_checked          [MEMBERS_MAX+1];
  int      last_end_cycle = -1000;
  bit      last_bmode = 1'b0;
  real     log_worst = 0.0;

  function automatic void fail(string what);
    failed++;
    $error("tb_bmode: %s (cycle %0d, build %s)", what, cycle,
           (BUILD == BUILD_LARGE) ? "LARGE" : "SMALL");
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else fail(what);
  endfunction

  always @(posedge clk_i) cycle <= cycle + 1;

  initial begin
    wait (cycle == MAX_CYCLES);
    $fatal(1, "tb_bmode: watchdog expired after %0d cycles", MAX_CYCLES);
  end

  // ===========================================================================
  // Model of the input port
  // ===========================================================================
  int next_pair = 0;
  int next_phase = 0;

  function automatic expect_t model_cycle();
    expect_t entry;
    entry.due    = cycle + BMODE_LATENCY;
    entry.record = record_id;
    entry.tag    = in_tag_i;
    entry.range  = in_range_i;
    entry.sat    = in_sat_i;
    entry.bmode  = line_cfg_i.bmode;
    entry.factor = 2 << line_cfg_i.decim;
    entry.cfg    = bmode_cfg_i;
    entry.data   = in_data_i;
    entry.count  = int'(in_count_i);
    for (int n = 0; n < BMODE_BYTES; n++) begin
      entry.kind[n]   = BYTE_NONE;
      entry.value[n]  = 0;
      entry.index[n]  = 0;
      entry.depth[n]  = 0;
      entry.pair_i[n] = 0;
      entry.pair_q[n] = 0;
    end
    if (!line_cfg_i.bmode) return entry;

    entry.data  = '0;
    entry.count = 0;
    if (in_tag_i.valid) begin
      int cells = line_cfg_i.compound ? int'(line_cfg_i.samples) / entry.factor : -1;
      int w = 0;
      if (in_tag_i.first) begin
        next_pair  = 0;
        next_phase = 0;
      end
      while (w < int'(in_count_i) && entry.count < BMODE_BYTES) begin
        int n = entry.count;
        if (cells < 0 || next_pair < cells) begin
          int i = int'($signed(in_data_i[w]));
          int q = int'($signed(in_data_i[w+1]));
          entry.kind[n]   = BYTE_PAIR;
          entry.index[n]  = next_pair;
          entry.depth[n]  = next_pair * entry.factor;
          entry.pair_i[n] = i;
          entry.pair_q[n] = q;
          entry.value[n]  = detect(i, q, entry.depth[n], bmode_cfg_i);
          entry.count++;
          next_pair++;
          w += 2;
        end else begin
          int word = int'(in_data_i[w]) & PHASE_MASK;
          entry.kind[n]    = BYTE_PHASE;
          entry.kind[n+1]  = BYTE_PHASE;
          entry.index[n]   = next_phase;
          entry.index[n+1] = next_phase;
          entry.value[n]   = word % 256;
          entry.value[n+1] = word / 256;
          entry.count += 2;
          next_phase++;
          w++;
        end
      end
    end
    return entry;
  endfunction

  always @(posedge clk_i) begin : input_model
    if (rst_ni !== 1'b1) begin
      expected.delete();
      next_pair  = 0;
      next_phase = 0;
    end else begin
      expected.push_back(model_cycle());
    end
  end

  // ===========================================================================
  // Output monitor
  // ===========================================================================
  function automatic string where_text(expect_t entry);
    return $sformatf(
        "input cycle %0d, %s",
        entry.due - BMODE_LATENCY,
        record_text.exists(
            entry.record
        ) ? record_text[entry.record] : "idle"
    );
  endfunction

  function automatic void count_pair_byte(expect_t entry, int n);
    longint p = power_of(entry.pair_i[n], entry.pair_q[n]);
    int     j = entry.depth[n] >> GAIN_SEG_SHIFT;
    longint level;
    int     e;
    int     s;

    pair_bytes++;
    gain_segment_bytes[j]++;
    if (n % 2 == 1 && entry.tag.valid && LANES > 1) second_lane_bytes++;
    if (p == 0) begin
      zero_power_bytes++;
      return;
    end

    e = leading_one(p);
    s = int'(((p << (POWER_W - 1 - e)) >> (POWER_W - 1 - SEGMENT_W)) % LOG_SEGMENTS);
    level = byte_level(p, entry.depth[n], entry.cfg);
    exponent_bytes[e]++;
    if (level >= 0 && level <= BYTE_MAX) begin
      exponent_open[e]++;
      mantissa_open[s]++;
    end
    if (level < 0) low_clamp_bytes++;
    if (level > BYTE_MAX) high_clamp_bytes++;
    if (p == 1) unit_power_bytes++;
    if (p == POWER_TOP) top_power_bytes++;
    if (j == GAIN_SEGMENTS - 1 && entry.depth[n] % GAIN_STEP != 0) last_gain_bytes++;
    if (entry.cfg.slope == 0) slope_zero_bytes++;
    if (entry.cfg.slope == SLOPE_MAX) slope_top_bytes++;
    if (entry.cfg.floor_level == 0) floor_zero_bytes++;
    if (entry.cfg.floor_level == FLOOR_MAX) floor_top_bytes++;
  endfunction

  function automatic void check_byte(expect_t entry, int n);
    int seen = int'(out_byte_o[n]);
    bit same = out_byte_o[n] === BYTE_W'(entry.value[n]);
    if (entry.kind[n] == BYTE_PHASE) begin
      if (same) passed++;
      else
        fail($sformatf(
             "byte %0d, %s byte of phase word %0d: expected %0d, seen %0d, %s",
             n,
             (n % 2 == 0) ? "low" : "high",
             entry.index[n] + 1,
             entry.value[n],
             seen,
             where_text(
                 entry
             )
             ));
      phase_bytes++;
    end else begin
      if (same) begin
        passed++;
      end else begin
        longint p = power_of(entry.pair_i[n], entry.pair_q[n]);
        fail($sformatf(
             "byte %0d, pair %0d (I %0d, Q %0d, p %0d, lambda %0d, depth %0d, G %0d, A %0d, F %0d): expected %0d, seen %0d, %s",
             n,
             entry.index[n],
             entry.pair_i[n],
             entry.pair_q[n],
             p,
             (p == 0) ? 0 : log_power(
                 p
             ),
             entry.depth[n],
             depth_gain(
                 entry.cfg, entry.depth[n]
             ),
             entry.cfg.slope,
             entry.cfg.floor_level,
             entry.value[n],
             seen,
             where_text(
                 entry
             )
             ));
      end
      count_pair_byte(entry, n);
    end
  endfunction

  function automatic void check_entry(expect_t entry);
    if (out_tag_o === entry.tag && out_range_o === entry.range && out_sat_o === entry.sat) begin
      passed++;
    end else begin
      fail($sformatf(
           "tag %p range %0b sat %0b, expected %p range %0b sat %0b, %s",
           out_tag_o,
           out_range_o,
           out_sat_o,
           entry.tag,
           entry.range,
           entry.sat,
           where_text(
               entry
           )
           ));
    end
    if (out_count_o === 3'(entry.count)) passed++;
    else
      fail($sformatf(
           "count %0d, expected %0d (%s), %s",
           out_count_o,
           entry.count,
           entry.bmode ? "bytes" : "words",
           where_text(
               entry
           )
           ));
    if (!entry.tag.valid) return;

    if (!entry.bmode) begin
      if (out_data_o === entry.data && out_byte_o === '0) passed++;
      else
        fail($sformatf(
             "words %h bytes %h, expected words %h and no bytes, %s",
             out_data_o,
             out_byte_o,
             entry.data,
             where_text(
                 entry
             )
             ));
      pass_words += entry.count;
    end else begin
      if (out_data_o === '0) passed++;
      else fail($sformatf("words %h on a B-mode line, %s", out_data_o, where_text(entry)));
      for (int n = 0; n < entry.count && n < BMODE_BYTES; n++) check_byte(entry, n);

      // unused byte lanes
      for (int n = entry.count; n < BMODE_BYTES; n++) begin
        if (out_byte_o[n] === '0) passed++;
        else fail($sformatf("byte lane %0d above count %0d holds %h, %s", n, entry.count,
                            out_byte_o[n], where_text(entry)));
      end
    end

    if (entry.tag.first) begin
      if (entry.bmode != last_bmode && entry.due - last_end_cycle <= BMODE_LATENCY) begin
        close_switches++;
      end
    end
    if (entry.tag.last) begin
      last_words_checked++;
      last_end_cycle = entry.due;
      last_bmode = entry.bmode;
      if (entry.bmode) begin
        bmode_records[$clog2(entry.factor)-1]++;
        if (record_looks.exists(entry.record)) looks_checked[record_looks[entry.record]] = 1'b1;
      end
    end
  endfunction

  function automatic void check_idle(string when);
    if (out_tag_o.valid === 1'b0 && out_count_o === '0) passed++;
    else fail($sformatf("output %s: valid %0b count %0d", when, out_tag_o.valid, out_count_o));
  endfunction

  always @(negedge clk_i) begin : output_monitor
    if (rst_ni !== 1'b1) begin
      check_idle("during reset");
    end else if (expected.size() != 0 && expected[0].due == cycle) begin
      check_entry(expected.pop_front());
    end else begin
      if (expected.size() != 0 && expected[0].due < cycle) begin
        fail($sformatf("input cycle %0d passed unchecked", expected[0].due - BMODE_LATENCY));
        void'(expected.pop_front());
      end
      check_idle("after reset");
      idle_after_reset++;
      if (out_range_o !== 1'b0 || out_sat_o !== 1'b0) flags_after_reset++;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  bmode_cfg_t next_cfg;
  string      gains_text = "zero";
  int         last_word_cycle = -CONFIG_HOLD;
  int         fixed_i = 0;
  int         fixed_q = 0;

  // Record under construction, one entry per input cycle
  int         slot_count                     [$];
  int         slot_word                      [$];

  // Last word cycles of whole records that may still be in the pipeline
  int         pending_ends                   [$];

  function automatic void idle_inputs();
    in_tag_i   = '0;
    in_count_i = '0;
    in_range_i = rnd() % 2 == 0;
    in_sat_i   = rnd() % 2 == 0;
    for (int l = 0; l < SPC; l++) in_data_i[l] = BEAM_W'(rnd());
  endfunction

  task automatic idle(int count);
    for (int n = 0; n < count; n++) begin
      idle_inputs();
      @(negedge clk_i);
    end
  endtask

  task automatic apply_reset(int cycles);
    forget_cut_records();
    #1 rst_ni = 1'b0;
    idle_inputs();
    repeat (cycles) @(negedge clk_i);
    #1 rst_ni = 1'b1;
    slot_count.delete();
    slot_word.delete();
    last_word_cycle = cycle - CONFIG_HOLD;
    resets++;
  endtask

  // A record whose last word had not left when the reset came is cut short
  function automatic void forget_cut_records();
    foreach (pending_ends[n]) begin
      if (pending_ends[n] + BMODE_LATENCY > cycle) begin
        records_completed--;
        records_cut++;
      end
    end
    pending_ends.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Pairs
  // ---------------------------------------------------------------------------
  function automatic longint isqrt(longint value);
    longint root = longint'($sqrt(real'(value)));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  function automatic int clamp_sample(longint value);
    if (value > SAMPLE_MAX) return SAMPLE_MAX;
    if (value < SAMPLE_MIN) return SAMPLE_MIN;
    return int'(value);
  endfunction

  // Magnitude 131,072 exists only as a negative value
  function automatic void random_signs(inout int i, inout int q);
    int swap;
    if (i != SAMPLE_MIN && rnd() % 2 == 0) i = -i;
    if (q != SAMPLE_MIN && rnd() % 2 == 0) q = -q;
    if (rnd() % 2 == 0) begin
      swap = i;
      i = q;
      q = swap;
    end
  endfunction

  function automatic int from_magnitude(longint magnitude);
    return (magnitude > SAMPLE_MAX) ? SAMPLE_MIN : int'(magnitude);
  endfunction

  // p = 2^e exactly
  function automatic void power_pair(int e, output int i, output int q);
    if (e == EXPONENTS - 1) begin
      i = SAMPLE_MIN;
      q = SAMPLE_MIN;
    end else if (e == EXPONENTS - 2) begin
      i = SAMPLE_MIN;
      q = 0;
    end else begin
      i = 1 << (e / 2);
      q = (e % 2 == 1) ? i : 0;
    end
    random_signs(i, q);
  endfunction

  // The pair of least power at or above target, or of largest power below it
  function automatic void near_power(longint target, bit above, output int i, output int q);
    longint best = above ? POWER_TOP + 1 : -1;
    longint root = isqrt(target);
    if (root > -SAMPLE_MIN) root = -SAMPLE_MIN;
    i = 0;
    q = 0;
    for (int n = 0; n < 64 && root - n >= 0; n++) begin
      longint a = root - n;
      longint rest = target - a * a;
      longint b = isqrt(rest);
      longint b_up = (b * b == rest) ? b : b + 1;
      longint b_down = (b * b == rest) ? b - 1 : b;
      if (above && b_up <= -SAMPLE_MIN && a * a + b_up * b_up < best) begin
        best = a * a + b_up * b_up;
        i = from_magnitude(a);
        q = from_magnitude(b_up);
      end
      if (!above && b_down >= 0 && a * a + b_down * b_down > best) begin
        best = a * a + b_down * b_down;
        i = from_magnitude(a);
        q = from_magnitude(b_down);
      end
    end
    random_signs(i, q);
  endfunction

  // A segment boundary of the mantissa, or the exponent boundary at s = 0
  function automatic void boundary_pair(output int i, output int q);
    int     e = rnd_range(SEGMENT_W, EXPONENTS - 2);
    int     s = rnd_range(0, LOG_SEGMENTS - 1);
    longint target = longint'(LOG_SEGMENTS + s) << (e - SEGMENT_W);
    near_power(target, rnd() % 2 == 0, i, q);
  endfunction

  function automatic void log_pair(output int i, output int q);
    real radius = $pow(2.0, 0.5 * (EXPONENTS - 1) * rnd_unit());
    real angle = 2.0 * PI * rnd_unit();
    i = clamp_sample(longint'($floor(radius * $cos(angle) + 0.5)));
    q = clamp_sample(longint'($floor(radius * $sin(angle) + 0.5)));
  endfunction

  function automatic int extreme_sample();
    case (rnd() % 6)
      0: return SAMPLE_MIN;
      1: return SAMPLE_MAX;
      2: return -SAMPLE_MAX;
      3: return 1;
      4: return -1;
      default: return 0;
    endcase
  endfunction

  function automatic void make_pair(pairs_e kind, int index, output int i, output int q);
    case (kind)
      PAIRS_LOG: log_pair(i, q);
      PAIRS_POWERS: power_pair(index % EXPONENTS, i, q);
      PAIRS_BOUNDARY: boundary_pair(i, q);
      PAIRS_SMALL: begin
        i = rnd_range(-20, 20);
        q = rnd_range(-20, 20);
      end
      PAIRS_EXTREME: begin
        i = extreme_sample();
        q = extreme_sample();
      end
      PAIRS_ZERO: begin
        i = 0;
        q = 0;
      end
      PAIRS_FIXED: begin
        i = fixed_i;
        q = fixed_q;
        random_signs(i, q);
      end
      PAIRS_MIXED: make_pair(pairs_e'(rnd_range(0, 6)), rnd_range(0, EXPONENTS - 1), i, q);
      default: begin
        i = rnd_sample();
        q = rnd_sample();
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  function automatic void set_gains(gains_e kind, int base = 0);
    for (int j = 0; j < GAIN_POINTS; j++) begin
      int value;
      case (kind)
        GAINS_ZERO: value = 0;
        GAINS_LOWEST: value = GAIN_MIN;
        GAINS_HIGHEST: value = GAIN_MAX;
        GAINS_ALTERNATE: value = (j % 2 == 0) ? GAIN_MIN : GAIN_MAX;
        GAINS_NARROW: value = base + rnd_range(-WINDOW_HALF, WINDOW_HALF);
        GAINS_CONSTANT: value = base;
        default: value = int'($signed(GAIN_W'(rnd())));
      endcase
      if (value > GAIN_MAX) value = GAIN_MAX;
      if (value < GAIN_MIN) value = GAIN_MIN;
      next_cfg.gain[j] = GAIN_W'(value);
    end
    gains_text = (kind == GAINS_NARROW || kind == GAINS_CONSTANT) ?
        $sformatf("%s at %0d", kind.name(), base) : kind.name();
  endfunction

  function automatic void set_window(int slope, int floor_level);
    if (floor_level < 0) floor_level = 0;
    if (floor_level > FLOOR_MAX) floor_level = FLOOR_MAX;
    next_cfg.slope       = BMODE_SLOPE_W'(slope);
    next_cfg.floor_level = BMODE_FLOOR_W'(floor_level);
  endfunction

  function automatic int random_slope();
    case (rnd() % 6)
      0: return SLOPE_MAX;
      1: return 818;
      2: return rnd_range(0, 16);
      default: return rnd_range(0, SLOPE_MAX);
    endcase
  endfunction

  function automatic void random_window();
    set_window(random_slope(), (rnd() % 8 == 0) ? FLOOR_MAX : rnd_range(0, 40000));
  endfunction

  function automatic line_cfg_t random_line_cfg();
    line_cfg_t cfg;
    cfg             = '0;
    cfg.nco         = NCO_W'(rnd());
    cfg.zone_mask   = ZONES'(rnd());
    cfg.min_period  = PERIOD_W'(rnd());
    cfg.dead_time   = DEAD_W'(rnd());
    cfg.blank_guard = GUARD_W'(rnd());
    cfg.sta_mask    = MAX_RINGS'(rnd());
    cfg.sta_shift   = STA_SHIFT_W'(rnd());
    return cfg;
  endfunction

  // ---------------------------------------------------------------------------
  // Input cycles of a record
  // ---------------------------------------------------------------------------
  function automatic int push_slot(int count);
    slot_count.push_back(count);
    for (int l = 0; l < SPC; l++) slot_word.push_back(rnd_sample());
    return slot_count.size() - 1;
  endfunction

  function automatic void push_gap(bit stretch);
    if (stretch && rnd() % 4 == 0) begin
      int count = rnd_range(1, 3);
      for (int n = 0; n < count; n++) void'(push_slot(0));
    end
  endfunction

  // Pair m arrives with the line word that holds sample m D + 4 D - 1. With
  // regroup set, pairs of D = 2 come one or two a cycle at random instead.
  function automatic void schedule_pairs(int factor, int pair_i[], int pair_q[], bit regroup,
                                         bit stretch);
    int lead = (4 * factor - 1) / SPC;
    int slot = 0;
    int lane = 0;
    int last_offset = 0;
    foreach (pair_i[m]) begin
      int offset = (m * factor + 4 * factor - 1) / SPC - lead;
      bit fresh = (m == 0) || (lane == LANES);
      if (regroup) fresh = fresh || (rnd() % 2 == 0);
      else fresh = fresh || (offset != last_offset);
      if (fresh) begin
        if (m > 0 && !regroup) begin
          for (int n = last_offset + 1; n < offset; n++) void'(push_slot(0));
        end
        if (m > 0) push_gap(stretch);
        slot = push_slot(0);
        lane = 0;
      end
      slot_word[SPC*slot+2*lane]   = pair_i[m];
      slot_word[SPC*slot+2*lane+1] = pair_q[m];
      slot_count[slot] += 2;
      lane++;
      last_offset = offset;
    end
  endfunction

  // Cells one pair a cycle, then the phase words two a cycle
  function automatic void schedule_compound(int pair_i[], int pair_q[], int phase[], bit stretch);
    int slot;
    foreach (pair_i[c]) begin
      if (c > 0) push_gap(stretch);
      slot = push_slot(2);
      slot_word[SPC*slot] = pair_i[c];
      slot_word[SPC*slot+1] = pair_q[c];
    end
    for (int j = 0; j < phase.size(); j += 2) begin
      push_gap(stretch);
      slot = push_slot((phase.size() - j >= 2) ? 2 : 1);
      slot_word[SPC*slot] = phase[j];
      if (slot_count[slot] == 2) slot_word[SPC*slot+1] = phase[j+1];
    end
  endfunction

  function automatic void schedule_words(int cycles, int count, bit stretch);
    for (int n = 0; n < cycles; n++) begin
      if (n > 0) push_gap(stretch);
      void'(push_slot(count));
    end
  endfunction

  function automatic int phase_word();
    case (rnd() % 8)
      0: return 0;
      1: return PHASE_MASK;
      2: return 'h00FF;
      3: return 'hFF00;
      default: return int'(rnd()) & PHASE_MASK;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Driving
  // ---------------------------------------------------------------------------
  // The active gain set changes only at a commit, after the line done of the
  // record before. line_cfg_i may change in any cycle of the gap.
  task automatic begin_record(line_cfg_t cfg, int gap);
    int change;
    if (next_cfg != bmode_cfg_i) begin
      while (cycle < last_word_cycle + CONFIG_HOLD) idle(1);
      bmode_cfg_i = next_cfg;
      if (gap < 1) gap = 1;
    end
    change = rnd_range(0, gap);
    for (int n = 0; n < gap; n++) begin
      if (n == change) line_cfg_i = cfg;
      idle(1);
    end
    line_cfg_i = cfg;
  endtask

  // A reset_slot of -1 drives the whole record, one below -1 counts from the end
  task automatic drive_record(word_tag_t base, int reset_slot);
    int words = 0;
    int word = 0;
    int range_onset;
    int sat_onset;
    if (reset_slot < -1) reset_slot += slot_count.size();
    foreach (slot_count[s]) if (slot_count[s] != 0) words++;
    range_onset = (rnd() % 3 == 0) ? rnd_range(0, words - 1) : words;
    sat_onset   = (rnd() % 3 == 0) ? rnd_range(0, words - 1) : words;

    foreach (slot_count[s]) begin
      if (s == reset_slot) begin
        apply_reset(rnd_range(1, 4));
        record_resets++;
        return;
      end
      if (slot_count[s] == 0) begin
        idle_inputs();
      end else begin
        in_tag_i       = base;
        in_tag_i.valid = 1'b1;
        in_tag_i.first = (word == 0);
        in_tag_i.last  = (word == words - 1);
        in_tag_i.word  = WORD_W'(word);
        in_count_i     = 3'(slot_count[s]);
        in_range_i     = word >= range_onset;
        in_sat_i       = word >= sat_onset;
        for (int l = 0; l < SPC; l++) in_data_i[l] = BEAM_W'(slot_word[SPC*s+l]);
        if (word == words - 1) last_word_cycle = cycle;
        word++;
      end
      @(negedge clk_i);
    end
    idle_inputs();
    slot_count.delete();
    slot_word.delete();
    records_completed++;
    while (pending_ends.size() != 0 && pending_ends[0] + BMODE_LATENCY < cycle) begin
      void'(pending_ends.pop_front());
    end
    pending_ends.push_back(last_word_cycle);
  endtask

  // One record as the Doppler processor hands it on
  task automatic run_record(shape_e shape, bit bmode, decim_e decim, int samples, int looks,
                            pairs_e pairs, int gap, bit regroup = 1'b0, bit stretch = 1'b0,
                            int reset_slot = -1);
    line_cfg_t cfg = random_line_cfg();
    word_tag_t base = '0;
    int        factor = 2 << decim;
    int        cells = samples / factor;
    int        pair_i                   [] = new[cells];
    int        pair_q                   [] = new[cells];
    int        phase                    [] = new[(looks > 1) ? looks - 1 : 0];

    cfg.samples = DEPTH_W'(samples);
    cfg.decim = decim;
    cfg.mode = MODE_IQ;
    cfg.bmode = bmode;
    base.last_member = 1'b1;
    foreach (pair_i[c]) make_pair(bmode ? pairs : PAIRS_UNIFORM, c, pair_i[c], pair_q[c]);
    foreach (phase[j]) phase[j] = phase_word();

    case (shape)
      SHAPE_RF: begin
        cfg.mode = MODE_RF;
        schedule_words(samples / SPC, SPC, stretch);
      end
      SHAPE_DOPPLER: begin
        cfg.doppler = 1'b1;
        base.member = MEMBER_W'(rnd());
        base.last_member = rnd() % 2 == 0;
        schedule_words(cells * DOP_WORDS / GROUP, GROUP, stretch);
      end
      SHAPE_COMPOUND: begin
        cfg.compound = 1'b1;
        schedule_compound(pair_i, pair_q, phase, stretch);
      end
      default: begin
        cfg.sta = rnd() % 4 == 0;
        regroup = regroup && factor == 2 && LANES > 1;
        schedule_pairs(factor, pair_i, pair_q, regroup, stretch);
      end
    endcase
    if (shape != SHAPE_IQ) regroup = 1'b0;

    record_id++;
    record_text[record_id] = $sformatf(
        "record %0d: %s%s, N %0d, D %0d, C %0d%s, pairs %s, A %0d, F %0d, gains %s%s%s%s",
        record_id,
        shape.name(),
        bmode ? " B-mode" : "",
        samples,
        factor,
        cells,
        (shape == SHAPE_COMPOUND) ? $sformatf(
            ", M %0d", looks
        ) : "",
        pairs.name(),
        next_cfg.slope,
        next_cfg.floor_level,
        gains_text,
        regroup ? ", regrouped" : "",
        stretch ? ", stretched" : "",
        (reset_slot != -1) ? ", cut by a reset" : ""
    );
    if (bmode && shape == SHAPE_COMPOUND) record_looks[record_id] = looks;

    begin_record(cfg, gap);
    drive_record(base, reset_slot);
  endtask

  function automatic int random_samples();
    case (rnd() % 4)
      0: return LINE_MIN;
      1: return LINE_MAX;
      default: return LINE_STEP * rnd_range(LINE_MIN / LINE_STEP, LINE_MAX / LINE_STEP);
    endcase
  endfunction

  // C = N / D is even and at most COMPOUND_CELLS
  function automatic int compound_samples(decim_e decim);
    int most = (decim == DECIM_4) ? LINE_MAX : COMPOUND_CELLS * 8;
    if (most > LINE_MAX) most = LINE_MAX;
    case (rnd() % 4)
      0: return LINE_MIN;
      1: return most;
      default: return LINE_STEP * rnd_range(LINE_MIN / LINE_STEP, most / LINE_STEP);
    endcase
  endfunction

  task automatic run_random_record(int gap, bit allow_reset);
    shape_e shape;
    bit     bmode;
    decim_e decim = decim_e'(rnd_range(0, 2));
    int     samples = random_samples();
    int     looks = 0;
    int     reset_slot = -1;
    int     pick = rnd() % 20;

    if (pick < 9) begin
      shape = SHAPE_IQ;
      bmode = 1'b1;
    end else if (pick < 12) begin
      shape = SHAPE_COMPOUND;
      bmode = 1'b1;
    end else begin
      shape = shape_e'(rnd_range(0, 3));
      bmode = 1'b0;
    end
    if (shape == SHAPE_DOPPLER || shape == SHAPE_COMPOUND) begin
      decim   = (rnd() % 2 == 0) ? DECIM_4 : DECIM_8;
      samples = (shape == SHAPE_COMPOUND) ? compound_samples(decim) : samples;
    end
    if (shape == SHAPE_RF) decim = decim_e'(rnd_range(0, 3));
    if (shape == SHAPE_COMPOUND) looks = rnd_range(2, MEMBERS_MAX);
    if (allow_reset && rnd() % 12 == 0) reset_slot = -rnd_range(2, 12);

    if (rnd() % 3 == 0) begin
      set_gains(gains_e'(rnd_range(0, 5)), rnd_range(-20000, 20000));
      random_window();
    end
    run_record(shape, bmode, decim, samples, looks, PAIRS_MIXED, gap, rnd() % 2 == 0,
               rnd() % 4 == 0, reset_slot);
  endtask

  // ===========================================================================
  // Model checks
  // ===========================================================================
  function automatic void check_log_table();
    foreach (log_table[i]) begin
      check(log_table[i] == PRINTED_LOG[i], $sformatf(
            "T[%0d] is %0d by its definition, %0d in the printed table",
            i,
            log_table[i],
            PRINTED_LOG[i]
            ));
    end
  endfunction

  function automatic void check_log_point(longint p);
    real exact = LOG_ONE * $ln(real'(p)) / $ln(2.0);
    int  nearest = int'($floor(exact + 0.5));
    int  lambda = log_power(p);
    real error = (lambda > exact) ? lambda - exact : exact - lambda;
    if (error > log_worst) log_worst = error;
    if (lambda >= nearest - 1 && lambda <= nearest + 1 && error <= LOG_ERROR_MAX) passed++;
    else fail($sformatf("model lambda %0d for p %0d, 1024 log2 p is %f", lambda, p, exact));
  endfunction

  function automatic void check_log_model();
    for (longint p = 1; p <= 65536; p++) check_log_point(p);
    for (int e = SEGMENT_W; e < EXPONENTS; e++) begin
      for (int s = 0; s <= LOG_SEGMENTS; s++) begin
        longint target = longint'(LOG_SEGMENTS + s) << (e - SEGMENT_W);
        for (longint p = target - 1; p <= target + 1; p++) begin
          if (p <= POWER_TOP) check_log_point(p);
        end
      end
    end
    for (int n = 0; n < 20000; n++) begin
      longint p = longint'($floor($pow(2.0, (EXPONENTS - 1) * rnd_unit())));
      check_log_point((p < 1) ? 1 : p);
    end
    check(log_power(1) == 0 && log_power(POWER_TOP) == LOG_ONE * (EXPONENTS - 1), $sformatf(
          "model lambda %0d at p = 1 and %0d at p = 2^35", log_power(1), log_power(POWER_TOP)));
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int lambda;
    int base;
    int gap;
    decim_e decim;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) * 64'h0000_0001_0000_01B3);
    if (rng_state == 0) rng_state = 1;
    build_log_table();
    next_cfg    = '0;
    bmode_cfg_i = '0;
    line_cfg_i  = '0;
    idle_inputs();

    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    repeat (4) @(negedge clk_i);
    #1 rst_ni = 1'b1;

    check_log_table();
    check_log_model();
    $display("tb_bmode: model lambda within %f units of 1024 log2 p", log_worst);

    // Lines without the flag
    set_gains(GAINS_RANDOM);
    random_window();
    run_record(SHAPE_RF, 1'b0, DECIM_2, LINE_MAX, 0, PAIRS_UNIFORM, 3);
    run_record(SHAPE_RF, 1'b0, DECIM_RSVD, LINE_MIN, 0, PAIRS_UNIFORM, 0, 1'b0, 1'b1);
    for (int code = 0; code < 3; code++) begin
      run_record(SHAPE_IQ, 1'b0, decim_e'(code), random_samples(), 0, PAIRS_UNIFORM, code);
    end
    run_record(SHAPE_DOPPLER, 1'b0, DECIM_4, 1024, 0, PAIRS_UNIFORM, 0, 1'b0, 1'b1);
    run_record(SHAPE_COMPOUND, 1'b0, DECIM_8, 1024, MEMBERS_MAX, PAIRS_UNIFORM, 0);

    // Exponent windows of 16 units a byte, so every exponent and segment is
    // seen inside the byte range
    for (int w = 0; w < WINDOWS; w++) begin
      set_gains(GAINS_CONSTANT, WINDOW_HALF);
      set_window(SLOPE_MAX, WINDOW_STEP * w);
      run_record(SHAPE_IQ, 1'b1, DECIM_2, POWER_LINE, 0, PAIRS_POWERS, 4);
      run_record(SHAPE_IQ, 1'b1, DECIM_2, 1024, 0, PAIRS_BOUNDARY, 0);
      run_record(SHAPE_IQ, 1'b1, DECIM_4, 1024, 0, PAIRS_LOG, 0);
      if (w == 0) run_record(SHAPE_IQ, 1'b1, DECIM_2, 512, 0, PAIRS_SMALL, 0);
    end

    // Every depth of the longest line under a gain table of small steps
    for (int code = 0; code < 3; code++) begin
      log_pair(fixed_i, fixed_q);
      while (power_of(fixed_i, fixed_q) < 1024) log_pair(fixed_i, fixed_q);
      lambda = log_power(power_of(fixed_i, fixed_q));
      base   = WINDOW_HALF - lambda;
      if (base < GAIN_MIN + WINDOW_HALF) base = GAIN_MIN + WINDOW_HALF;
      base = rnd_range(base, 20000);
      set_gains(GAINS_NARROW, base);
      set_window(SLOPE_MAX, lambda + base - WINDOW_HALF);
      run_record(SHAPE_IQ, 1'b1, decim_e'(code), LINE_MAX, 0, PAIRS_FIXED, 1);
    end

    // Random and extreme gain tables
    for (int kind = GAINS_RANDOM; kind <= GAINS_ALTERNATE; kind++) begin
      set_gains(gains_e'(kind));
      random_window();
      run_record(SHAPE_IQ, 1'b1, decim_e'(rnd_range(0, 2)), LINE_MAX, 0, PAIRS_MIXED, 2);
    end

    // Ends of the byte rule
    set_gains(GAINS_HIGHEST);
    set_window(SLOPE_MAX, 0);
    run_record(SHAPE_IQ, 1'b1, DECIM_2, POWER_LINE, 0, PAIRS_POWERS, 0);
    set_window(SLOPE_MAX, FLOOR_MAX);
    run_record(SHAPE_IQ, 1'b1, DECIM_2, POWER_LINE, 0, PAIRS_POWERS, 0);
    set_gains(GAINS_LOWEST);
    run_record(SHAPE_IQ, 1'b1, DECIM_4, POWER_LINE, 0, PAIRS_POWERS, 0);
    set_window(SLOPE_MAX, 0);
    run_record(SHAPE_IQ, 1'b1, DECIM_2, 1024, 0, PAIRS_EXTREME, 0);
    set_gains(GAINS_ALTERNATE);
    set_window(0, rnd_range(0, FLOOR_MAX));
    run_record(SHAPE_IQ, 1'b1, DECIM_2, 1024, 0, PAIRS_MIXED, 0);
    set_gains(GAINS_HIGHEST);
    set_window(0, 0);
    run_record(SHAPE_IQ, 1'b1, DECIM_8, 1024, 0, PAIRS_MIXED, 0);
    set_window(1, 0);
    run_record(SHAPE_IQ, 1'b1, DECIM_2, POWER_LINE, 0, PAIRS_POWERS, 0);
    set_gains(GAINS_ZERO);
    set_window(818, 0);
    run_record(SHAPE_IQ, 1'b1, DECIM_2, LINE_MAX, 0, PAIRS_LOG, 0);
    set_window(SLOPE_MAX, FLOOR_MAX);
    run_record(SHAPE_IQ, 1'b1, DECIM_4, LINE_MAX, 0, PAIRS_ZERO, 0);

    // Pair grouping, gaps and back-to-back lines
    set_gains(GAINS_RANDOM);
    set_window(SLOPE_MAX, rnd_range(16000, 30000));
    for (int code = 0; code < 3; code++) begin
      decim = decim_e'(code);
      run_record(SHAPE_IQ, 1'b1, decim, random_samples(), 0, PAIRS_MIXED, 0, 1'b1, 1'b0);
      run_record(SHAPE_IQ, 1'b1, decim, random_samples(), 0, PAIRS_MIXED, 0, 1'b0, 1'b1);
      run_record(SHAPE_IQ, 1'b1, decim, LINE_MIN, 0, PAIRS_LOG, 0);
    end

    // Compound B-mode records
    for (int code = 1; code < 3; code++) begin
      decim = decim_e'(code);
      run_record(SHAPE_COMPOUND, 1'b1, decim, LINE_MIN, 2, PAIRS_MIXED, 5);
      run_record(SHAPE_COMPOUND, 1'b1, decim, LINE_MIN, MEMBERS_MAX, PAIRS_LOG, 0);
      run_record(SHAPE_COMPOUND, 1'b1, decim, compound_samples(decim), 2, PAIRS_LOG, 0, 1'b0, 1'b1);
      run_record(SHAPE_COMPOUND, 1'b1, decim, compound_samples(decim), MEMBERS_MAX, PAIRS_MIXED, 0);
      run_record(SHAPE_COMPOUND, 1'b1, decim, compound_samples(decim), rnd_range(3, 15),
                 PAIRS_MIXED, 2);
    end
    run_record(SHAPE_COMPOUND, 1'b1, DECIM_4, LINE_MAX, MEMBERS_MAX, PAIRS_MIXED, 0);

    // Lines without the flag between B-mode lines
    for (int n = 0; n < 12; n++) begin
      gap = (n % 3 == 0) ? 0 : rnd_range(0, 2 * BMODE_LATENCY);
      run_record(SHAPE_IQ, 1'b1, decim_e'(rnd_range(0, 2)), random_samples(), 0, PAIRS_MIXED, gap);
      run_record(shape_e'(n % 4), 1'b0, (n % 4 == 0) ? DECIM_2 : DECIM_8, 1024, rnd_range(2, 16),
                 PAIRS_UNIFORM, gap);
      run_record(SHAPE_COMPOUND, 1'b1, DECIM_8, compound_samples(DECIM_8), rnd_range(2, 16),
                 PAIRS_MIXED, gap);
    end

    // Reset inside records, then the next record at once
    run_record(SHAPE_IQ, 1'b1, DECIM_2, LINE_MAX, 0, PAIRS_MIXED, 0, 1'b0, 1'b0, rnd_range(3, 500));
    run_record(SHAPE_IQ, 1'b1, DECIM_2, 1024, 0, PAIRS_MIXED, 0);
    run_record(SHAPE_COMPOUND, 1'b1, DECIM_4, 1024, MEMBERS_MAX, PAIRS_MIXED, 0, 1'b0, 1'b0,
               rnd_range(3, 200));
    run_record(SHAPE_COMPOUND, 1'b1, DECIM_8, 512, MEMBERS_MAX, PAIRS_MIXED, 0);
    run_record(SHAPE_COMPOUND, 1'b1, DECIM_4, 512, MEMBERS_MAX, PAIRS_MIXED, 0, 1'b0, 1'b0, -4);
    run_record(SHAPE_COMPOUND, 1'b1, DECIM_4, 512, 3, PAIRS_MIXED, 0);
    run_record(SHAPE_RF, 1'b0, DECIM_2, 1024, 0, PAIRS_UNIFORM, 0, 1'b0, 1'b0, rnd_range(3, 60));
    run_record(SHAPE_IQ, 1'b1, DECIM_8, 1024, 0, PAIRS_MIXED, 0);
    run_record(SHAPE_IQ, 1'b1, DECIM_4, 1024, 0, PAIRS_MIXED, 0, 1'b0, 1'b0, -2);
    run_record(SHAPE_IQ, 1'b0, DECIM_4, 1024, 0, PAIRS_MIXED, 0);
    for (int n = 0; n < 4; n++) begin
      run_record(SHAPE_IQ, 1'b1, DECIM_2, 1024, 0, PAIRS_MIXED, 0);
      idle(rnd_range(0, BMODE_LATENCY - 1));
      apply_reset(rnd_range(1, 3));
      record_resets++;
      idle(n);
      run_record((n % 2 == 0) ? SHAPE_IQ : SHAPE_COMPOUND, 1'b1, DECIM_8, 512, MEMBERS_MAX,
                 PAIRS_MIXED, 0);
    end

    // Random records
    for (int n = 0; n < RANDOM_RECORDS; n++) begin
      gap = (rnd() % 3 == 0) ? 0 : rnd_range(1, 40);
      run_random_record(gap, 1'b1);
    end
    idle(2 * BMODE_LATENCY);

    // Coverage
    for (int e = 0; e < EXPONENTS; e++) begin
      check(exponent_open[e] > 0, $sformatf(
            "coverage: exponent %0d of p never inside the byte range (%0d bytes)",
            e,
            exponent_bytes[e]
            ));
    end
    for (int s = 0; s < LOG_SEGMENTS; s++) begin
      check(mantissa_open[s] > 0, $sformatf(
            "coverage: mantissa segment %0d never inside the byte range", s));
    end
    for (int j = 0; j < GAIN_SEGMENTS; j++) begin
      check(gain_segment_bytes[j] > 0, $sformatf("coverage: gain segment %0d never used", j));
    end
    check(
        last_gain_bytes > 0 && zero_power_bytes > 0 && unit_power_bytes > 0 && top_power_bytes > 0,
        $sformatf(
        "coverage: %0d bytes with g_32, %0d with p = 0, %0d with p = 1, %0d with p = 2^35",
        last_gain_bytes,
        zero_power_bytes,
        unit_power_bytes,
        top_power_bytes
        ));
    check(low_clamp_bytes > 0 && high_clamp_bytes > 0, $sformatf(
          "coverage: %0d bytes clamped at 0, %0d at 255", low_clamp_bytes, high_clamp_bytes));
    check(
        slope_zero_bytes > 0 && slope_top_bytes > 0 && floor_zero_bytes > 0 && floor_top_bytes > 0,
        $sformatf(
        "coverage: bytes at A = 0 %0d, A = 4,095 %0d, F = 0 %0d, F = 65,535 %0d",
        slope_zero_bytes,
        slope_top_bytes,
        floor_zero_bytes,
        floor_top_bytes
        ));
    check(bmode_records[0] > 0 && bmode_records[1] > 0 && bmode_records[2] > 0, $sformatf(
          "coverage: B-mode records by D 2, 4, 8: %0d %0d %0d",
          bmode_records[0],
          bmode_records[1],
          bmode_records[2]
          ));
    check(looks_checked[2] && looks_checked[MEMBERS_MAX], "coverage: compound B-mode M 2 and 16");
    if (LANES > 1) check(second_lane_bytes > 0, "coverage: no byte from the second lane");
    check(phase_bytes > 0 && pass_words > 0 && close_switches > 0, $sformatf(
          "coverage: %0d phase bytes, %0d passed words, %0d close mode switches",
          phase_bytes,
          pass_words,
          close_switches
          ));
    check(record_resets >= 9 && idle_after_reset > 0, $sformatf(
          "coverage: %0d resets in records, %0d idle cycles checked after reset",
          record_resets,
          idle_after_reset
          ));
    check(last_words_checked == records_completed, $sformatf(
          "%0d records driven whole, %0d last words checked", records_completed, last_words_checked
          ));

    $display(
        "tb_bmode: %0d records, %0d cut by a reset, %0d pair bytes, %0d phase bytes, %0d passed words",
        records_completed, records_cut, pair_bytes, phase_bytes, pass_words);
    $display("tb_bmode: %0d clamped at 0, %0d at 255, %0d resets, %0d with a flag set after reset",
             low_clamp_bytes, high_clamp_bytes, resets, flags_after_reset);
    $display("tb_bmode: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule

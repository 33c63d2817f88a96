// =============================================================================
// tb_iq.sv : IQ demodulator unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_iq
  import alb_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  // verilog_format: off
  localparam int  NUM_RINGS    = rings_of(BUILD);
  localparam int  SPC          = spc_of(BUILD);
  localparam int  MAX_CYCLES   = 3_000_000;
  localparam int  RANDOM_LINES = 60;
  localparam int  RANDOM_ENSEMBLES = 12;
  localparam int  SAMPLE_MAX   = (1 << (BEAM_W - 1)) - 1;
  localparam int  SAMPLE_MIN   = -(1 << (BEAM_W - 1));
  localparam int  TABLE_SIZE   = 1024;
  localparam int  TABLE_PEAK   = 32767;
  localparam int  IQ_LATENCY   = 13;   // line word to the pairs its window completes
  localparam int  RF_LATENCY   = 2;    // line word to the same word at the output
  localparam int  SPARE_CYCLES = 200;  // wait past the bound before a line is given up
  localparam real PI           = 3.14159265358979323846;
  // verilog_format: on

  typedef enum int {
    DATA_RANDOM,
    DATA_FULL_SCALE,
    DATA_TONE,
    DATA_IMPULSE,
    DATA_WORST_CASE,
    DATA_SMALL
  } data_e;

  typedef struct {
    mode_e mode;
    int    factor;
    int    samples;
    int    total;
    int    emitted;
    int    out_cycles;
    int    last_in_cycle;
    int    bound;
    bit    range;
    bit    sat;
    int    member;
    bit    last_member;
  } line_t;

  typedef struct {
    int        in_cycle;
    word_tag_t tag;
    bit        range;
    bit        sat;
  } rf_word_t;

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================
  logic                              clk_i = 1'b0;
  logic                              rst_ni;
  line_cfg_t                         line_cfg_i;
  word_tag_t                         line_tag_i;
  logic signed [SPC-1:0][BEAM_W-1:0] line_data_i;
  logic                              line_range_i;
  logic                              line_sat_i;
  word_tag_t                         out_tag_o;
  logic signed [SPC-1:0][BEAM_W-1:0] out_data_o;
  logic        [    2:0]             out_count_o;
  logic                              out_range_o;
  logic                              out_sat_o;

  always #5 clk_i = ~clk_i;

  alb_iq_demod #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .line_cfg_i  (line_cfg_i),
      .line_tag_i  (line_tag_i),
      .line_data_i (line_data_i),
      .line_range_i(line_range_i),
      .line_sat_i  (line_sat_i),
      .out_tag_o   (out_tag_o),
      .out_data_o  (out_data_o),
      .out_count_o (out_count_o),
      .out_range_o (out_range_o),
      .out_sat_o   (out_sat_o)
  );

  // ===========================================================================
  // Random numbers
  // ===========================================================================
  int unsigned seed;
  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================
  int cos_tab[TABLE_SIZE];
  int sin_tab[TABLE_SIZE];

  function automatic int round_real(real value);
    return (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
  endfunction

  task automatic build_tables();
    for (int u = 0; u < TABLE_SIZE; u++) begin
      cos_tab[u] = round_real(TABLE_PEAK * $cos(2.0 * PI * u / TABLE_SIZE));
      sin_tab[u] = round_real(TABLE_PEAK * $sin(2.0 * PI * u / TABLE_SIZE));
    end
  endtask

  function automatic int filter_length(int factor);
    return 8 * factor - 1;
  endfunction

  // Tap t of the filter, t from -(L - 1) / 2 to (L - 1) / 2
  function automatic int filter_tap(int factor, int t);
    int centre = (filter_length(factor) - 1) / 2;
    case (factor)
      2: return int'(alb_iq_table_pkg::FILTER_2[centre+t]);
      4: return int'(alb_iq_table_pkg::FILTER_4[centre+t]);
      default: return int'(alb_iq_table_pkg::FILTER_8[centre+t]);
    endcase
  endfunction

  function automatic longint round_shift(longint value);
    return (value + 64'sd16384) >>> 15;
  endfunction

  function automatic int sat18(longint value, inout bit clipped);
    if (value > longint'(SAMPLE_MAX)) begin
      clipped = 1'b1;
      return SAMPLE_MAX;
    end
    if (value < longint'(SAMPLE_MIN)) begin
      clipped = 1'b1;
      return SAMPLE_MIN;
    end
    return int'(value);
  endfunction

  // Mixes and decimates one line, appends its payload and returns the
  // saturation of the line
  function automatic bit model_iq(int x[], int nco, int factor, ref int words[$]);
    int     samples = x.size();
    int     half = (filter_length(factor) - 1) / 2;
    longint i_mix                                  [] = new[samples];
    longint q_mix                                  [] = new[samples];
    bit     clipped = 1'b0;

    for (int k = 0; k < samples; k++) begin
      int phase = (k * nco) % 65536;
      int u = phase >> 6;
      i_mix[k] = round_shift(longint'(x[k]) * cos_tab[u]);
      q_mix[k] = round_shift(-longint'(x[k]) * sin_tab[u]);
    end

    for (int m = 0; m < samples / factor; m++) begin
      longint i_acc = 0;
      longint q_acc = 0;
      for (int t = -half; t <= half; t++) begin
        int k = m * factor + t;
        if (k >= 0 && k < samples) begin
          i_acc += filter_tap(factor, t) * i_mix[k];
          q_acc += filter_tap(factor, t) * q_mix[k];
        end
      end
      words.push_back(sat18(round_shift(i_acc), clipped));
      words.push_back(sat18(round_shift(q_acc), clipped));
    end
    return clipped;
  endfunction

  // ===========================================================================
  // Checks and bookkeeping
  // ===========================================================================
  int       cycle = 0;
  int       passed = 0;
  int       failed = 0;
  int       lines_done = 0;
  int       iq_clip_lines = 0;
  int       lines_of_factor                     [int];
  int       rf_lines = 0;
  string    line_text = "before the first line";
  line_t    lines                               [$];
  int       expected_words                      [$];
  int       pair_cycles                         [$];
  rf_word_t rf_words                            [$];
  int       ensembles = 0;
  int       tight_starts = 0;
  int       carried_sat_members = 0;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_iq: %s (cycle %0d, build %s, %s)", what, cycle,
             (BUILD == BUILD_LARGE) ? "LARGE" : "SMALL", line_text);
    end
  endtask

  always @(posedge clk_i) cycle <= cycle + 1;

  initial begin
    wait (cycle == MAX_CYCLES);
    $fatal(1, "tb_iq: watchdog expired after %0d cycles", MAX_CYCLES);
  end

  // ===========================================================================
  // Output monitor
  // ===========================================================================
  task automatic take_words(ref line_t line);
    for (int n = 0; n < int'(out_count_o); n++) begin
      int expected;
      int seen = int'($signed(out_data_o[n]));
      if (expected_words.size() == 0) begin
        check(1'b0, $sformatf("word %0d beyond the payload, seen %0d", line.emitted, seen));
        return;
      end
      expected = expected_words.pop_front();
      check(seen == expected, $sformatf(
            "word %0d of %0d: expected %0d, seen %0d", line.emitted, line.total, expected, seen));
      line.emitted++;
    end
  endtask

  task automatic monitor_word();
    line_t line;
    int    first_word;
    if (lines.size() == 0) begin
      check(1'b0, $sformatf("output word with no line, count %0d", out_count_o));
      return;
    end
    line = lines[0];
    first_word = line.emitted;

    if (line.mode == MODE_RF) begin
      rf_word_t word;
      if (rf_words.size() == 0) begin
        check(1'b0, "RF word with no input word");
        return;
      end
      word = rf_words.pop_front();
      check(out_count_o == 3'(SPC), $sformatf("RF count %0d", out_count_o));
      check(out_tag_o == word.tag && cycle - word.in_cycle == RF_LATENCY, $sformatf(
            "RF tag %p after %0d cycles, expected %p after %0d",
            out_tag_o,
            cycle - word.in_cycle,
            word.tag,
            RF_LATENCY
            ));
      check(out_range_o == word.range && out_sat_o == word.sat, $sformatf(
            "RF flags %0d %0d, expected %0d %0d", out_range_o, out_sat_o, word.range, word.sat));
    end else begin
      check(out_count_o != 0 && out_count_o <= 3'(SPC) && !out_count_o[0], $sformatf(
            "IQ count %0d", out_count_o));
      check(int'(out_tag_o.word) == line.out_cycles, $sformatf(
            "IQ output word index %0d, expected %0d", out_tag_o.word, line.out_cycles));
      check(int'(out_tag_o.member) == line.member && out_tag_o.last_member == line.last_member,
            $sformatf(
            "IQ member %0d last member %0d, expected %0d %0d",
            out_tag_o.member,
            out_tag_o.last_member,
            line.member,
            line.last_member
            ));
      for (int pair = 0; pair < int'(out_count_o) / 2; pair++) begin
        int due = (pair_cycles.size() != 0) ? pair_cycles.pop_front() : -1;
        check(cycle == due, $sformatf(
              "pair %0d at cycle %0d, due at %0d", line.emitted / 2 + pair, cycle, due));
      end
      line.out_cycles++;
    end

    take_words(line);
    check(out_tag_o.first == (first_word == 0), $sformatf(
          "first flag %0d at payload word %0d", out_tag_o.first, first_word));
    check(out_tag_o.last == (line.emitted >= line.total), $sformatf(
          "last flag %0d at payload word %0d of %0d", out_tag_o.last, line.emitted, line.total));

    if (line.emitted >= line.total) begin
      check(out_range_o == line.range && out_sat_o == line.sat, $sformatf(
            "line flags range %0d sat %0d, expected %0d %0d",
            out_range_o,
            out_sat_o,
            line.range,
            line.sat
            ));
      check(cycle - line.last_in_cycle <= line.bound, $sformatf(
            "last word %0d cycles after the last line word, bound %0d",
            cycle - line.last_in_cycle,
            line.bound
            ));
      void'(lines.pop_front());
      lines_done++;
    end else begin
      lines[0] = line;
    end
  endtask

  always @(negedge clk_i) begin : output_monitor
    if (rst_ni === 1'b1) begin
      if (out_tag_o.valid) begin
        monitor_word();
      end else if (out_count_o != '0) begin
        check(1'b0, $sformatf("count %0d without a valid word", out_count_o));
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  task automatic idle_inputs();
    line_tag_i   = '0;
    line_data_i  = '0;
    line_range_i = 1'b0;
    line_sat_i   = 1'b0;
  endtask

  task automatic clear_expectations();
    lines.delete();
    expected_words.delete();
    pair_cycles.delete();
    rf_words.delete();
  endtask

  task automatic apply_reset();
    rst_ni = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk_i);
    clear_expectations();
    rst_ni = 1'b1;
    @(negedge clk_i);
  endtask

  function automatic int clamp_sample(longint value);
    if (value > longint'(SAMPLE_MAX)) return SAMPLE_MAX;
    if (value < longint'(SAMPLE_MIN)) return SAMPLE_MIN;
    return int'(value);
  endfunction

  function automatic void make_samples(data_e kind, int factor, int nco, ref int x[]);
    int  samples = x.size();
    real cycles_per_sample = (nco + rnd_range(-400, 400)) / 65536.0;
    real amplitude = SAMPLE_MAX * (0.5 + (rnd() % 1000) / 2000.0);
    real start_phase = 2.0 * PI * (rnd() % 1000) / 1000.0;
    int  centre = factor * rnd_range(0, samples / factor - 1);
    int  middle = factor * (samples / factor / 2);
    int  half = (filter_length(factor) - 1) / 2;
    foreach (x[k]) begin
      case (kind)
        DATA_FULL_SCALE: x[k] = (rnd() % 2 == 0) ? SAMPLE_MAX : SAMPLE_MIN;
        DATA_TONE:
        x[k] = clamp_sample(
            longint'(round_real(amplitude * $cos(2.0 * PI * cycles_per_sample * k + start_phase))));
        DATA_IMPULSE: x[k] = (k == centre) ? ((rnd() % 2 == 0) ? SAMPLE_MAX : SAMPLE_MIN) : 0;
        DATA_WORST_CASE: begin
          // Full scale with the sign of the tap, so the pair at the centre clips
          int t = k - middle;
          x[k] = 0;
          if (t >= -half && t <= half) begin
            x[k] = (filter_tap(factor, t) < 0) ? SAMPLE_MIN : SAMPLE_MAX;
          end
        end
        DATA_SMALL: x[k] = rnd_range(-4, 4);
        default: x[k] = int'($signed(BEAM_W'(rnd())));
      endcase
    end
  endfunction

  // Pair m leaves IQ_LATENCY cycles after the word that holds sample
  // m D + 4 D - 1, counted from a first word in the current cycle. Words past
  // the line are the zero words that follow it without a gap.
  function automatic int pair_due(int first_cycle, int factor, int m);
    return first_cycle + (m * factor + 4 * factor - 1) / SPC + IQ_LATENCY;
  endfunction

  function automatic void expect_pair_cycles(int factor, int samples);
    for (int m = 0; m < samples / factor; m++) pair_cycles.push_back(pair_due(cycle, factor, m));
  endfunction

  // One line as the blender presents it, then a wait for its last output word
  task automatic run_line(mode_e mode, decim_e decim, int nco, int samples, data_e kind,
                          int gap = 0, int reset_word = -1);
    line_t     line;
    line_cfg_t cfg;
    int        x                        [];
    int        words = samples / SPC;
    int        range_onset;
    int        sat_onset;
    int        factor = 2 << decim;
    int        done_before = lines_done;
    int        waited = 0;

    repeat (gap) @(negedge clk_i);

    cfg = '0;
    cfg.samples = DEPTH_W'(samples);
    cfg.mode = mode;
    cfg.decim = decim;
    cfg.nco = NCO_W'(nco);
    cfg.zone_mask = ZONES'(rnd());
    cfg.min_period = PERIOD_W'(rnd());
    cfg.dead_time = DEAD_W'(rnd());
    cfg.blank_guard = GUARD_W'(rnd());
    line_cfg_i = cfg;

    x = new[samples];
    make_samples(kind, factor, nco, x);
    range_onset = (rnd() % 3 == 0) ? rnd_range(0, words - 1) : words;
    sat_onset = (rnd() % 3 == 0) ? rnd_range(0, words - 1) : words;

    line.mode = mode;
    line.factor = factor;
    line.samples = samples;
    line.emitted = 0;
    line.out_cycles = 0;
    line.range = range_onset < words;
    line.sat = sat_onset < words;
    line.member = 0;
    line.last_member = 1'b1;
    if (mode == MODE_RF) begin
      line.total = samples;
      line.bound = RF_LATENCY;
      foreach (x[k]) expected_words.push_back(x[k]);
      rf_lines++;
    end else begin
      bit clipped = model_iq(x, nco, factor, expected_words);
      line.total = 2 * samples / factor;
      line.bound = IQ_LATENCY + (3 * factor - 1) / SPC + 1;
      line.sat   = line.sat || clipped;
      if (clipped) iq_clip_lines++;
      lines_of_factor[factor]++;
    end
    line_text = $sformatf(
        "line %0d, %s, N %0d, NCO %0d, data %s",
        lines_done,
        (mode == MODE_IQ) ? $sformatf(
            "IQ by %0d", factor
        ) : "RF",
        samples,
        nco,
        kind.name()
    );

    for (int w = 0; w < words; w++) begin
      if (w == reset_word) begin
        apply_reset();
        return;
      end
      line_tag_i.valid = 1'b1;
      line_tag_i.first = (w == 0);
      line_tag_i.last = (w == words - 1);
      line_tag_i.last_member = 1'b1;
      line_tag_i.word = WORD_W'(w);
      line_range_i = w >= range_onset;
      line_sat_i = w >= sat_onset;
      for (int lane = 0; lane < SPC; lane++) line_data_i[lane] = BEAM_W'(x[SPC*w+lane]);
      if (mode == MODE_RF) begin
        rf_word_t word;
        word.in_cycle = cycle;
        word.tag = line_tag_i;
        word.range = line_range_i;
        word.sat = line_sat_i;
        rf_words.push_back(word);
      end
      if (w == 0) begin
        lines.push_back(line);
        if (mode == MODE_IQ) expect_pair_cycles(factor, samples);
      end
      if (w == words - 1) lines[lines.size()-1].last_in_cycle = cycle;
      @(negedge clk_i);
    end
    idle_inputs();
    line_data_i = {SPC{BEAM_W'(rnd())}};

    while (lines_done == done_before && waited < line.bound + SPARE_CYCLES) begin
      @(negedge clk_i);
      waited++;
    end
    if (lines_done == done_before) begin
      check(
          1'b0, $sformatf(
          "line incomplete, %0d of %0d words", lines.size() != 0 ? lines[0].emitted : 0, line.total
          ));
      clear_expectations();
    end
  endtask

  // A Doppler ensemble, each member a line of its own to the demodulator.
  // Member m + 1 starts in the cycle in which member m's last pair is due,
  // or up to three cycles later. Only the first member starts the saturation
  // flag afresh. With clip_member at -1 the data are drawn at random,
  // otherwise only that member clips.
  task automatic run_ensemble(decim_e decim, int nco, int samples, int members, int clip_member,
                              bit flag_inputs);
    line_cfg_t cfg;
    int        factor = 2 << decim;
    int        words = samples / SPC;
    int        range_onset = members * words;
    int        sat_onset = members * words;
    int        next_start = -1;
    int        last_due = 0;
    int        done_before = lines_done;
    int        waited = 0;
    int        bound = IQ_LATENCY + (3 * factor - 1) / SPC + 1;
    bit        clip_seen = 1'b0;

    cfg = '0;
    cfg.samples = DEPTH_W'(samples);
    cfg.mode = MODE_IQ;
    cfg.doppler = 1'b1;
    cfg.decim = decim;
    cfg.nco = NCO_W'(nco);
    line_cfg_i = cfg;

    if (flag_inputs && rnd() % 2 == 0) range_onset = rnd_range(0, members * words - 1);
    if (flag_inputs && rnd() % 2 == 0) sat_onset = rnd_range(0, members * words - 1);

    for (int m = 0; m < members; m++) begin
      line_t line;
      int    x                                [];
      bit    clipped;
      data_e kind;
      int    member_end = (m + 1) * words - 1;

      x = new[samples];
      if (clip_member < 0) begin
        kind = data_e'(rnd() % 6);
      end else begin
        kind = (m == clip_member) ? DATA_WORST_CASE : DATA_SMALL;
      end
      make_samples(kind, factor, nco, x);
      clipped = model_iq(x, nco, factor, expected_words);
      if (clip_seen && !clipped && member_end < sat_onset) carried_sat_members++;
      clip_seen = clip_seen || clipped;
      if (clipped) iq_clip_lines++;

      line.mode = MODE_IQ;
      line.factor = factor;
      line.samples = samples;
      line.total = 2 * samples / factor;
      line.emitted = 0;
      line.out_cycles = 0;
      line.bound = bound;
      line.range = member_end >= range_onset;
      line.sat = clip_seen || member_end >= sat_onset;
      line.member = m;
      line.last_member = (m == members - 1);
      line_text = $sformatf(
          "ensemble %0d member %0d of %0d, IQ by %0d, N %0d, NCO %0d, data %s",
          ensembles,
          m,
          members,
          factor,
          samples,
          nco,
          kind.name()
      );

      while (next_start >= 0 && cycle < next_start) @(negedge clk_i);
      if (next_start >= 0 && cycle == last_due) tight_starts++;

      for (int w = 0; w < words; w++) begin
        line_tag_i.valid = 1'b1;
        line_tag_i.first = (w == 0);
        line_tag_i.last = (w == words - 1);
        line_tag_i.member = MEMBER_W'(m);
        line_tag_i.last_member = (m == members - 1);
        line_tag_i.word = WORD_W'(w);
        line_range_i = m * words + w >= range_onset;
        line_sat_i = m * words + w >= sat_onset;
        for (int lane = 0; lane < SPC; lane++) line_data_i[lane] = BEAM_W'(x[SPC*w+lane]);
        if (w == 0) begin
          lines.push_back(line);
          expect_pair_cycles(factor, samples);
          last_due = pair_due(cycle, factor, samples / factor - 1);
        end
        if (w == words - 1) lines[lines.size()-1].last_in_cycle = cycle;
        @(negedge clk_i);
      end
      idle_inputs();
      line_data_i = {SPC{BEAM_W'(rnd())}};
      next_start  = last_due + ((rnd() % 4 == 0) ? rnd_range(1, 3) : 0);
    end

    while (lines_done < done_before + members && waited < bound + SPARE_CYCLES) begin
      @(negedge clk_i);
      waited++;
    end
    if (lines_done < done_before + members) begin
      check(1'b0, $sformatf(
            "ensemble incomplete, %0d of %0d members", lines_done - done_before, members));
      clear_expectations();
    end
    ensembles++;
  endtask

  function automatic int random_samples();
    case (rnd() % 4)
      0: return LINE_MIN;
      1: return LINE_MAX;
      default: return LINE_STEP * rnd_range(LINE_MIN / LINE_STEP, LINE_MAX / LINE_STEP);
    endcase
  endfunction

  function automatic int random_nco();
    case (rnd() % 6)
      0: return 0;
      1: return 32768;
      2: return 65535;
      default: return int'(rnd() % 65536);
    endcase
  endfunction

  // ===========================================================================
  // Table checks
  // ===========================================================================
  task automatic check_tables();
    for (int u = 0; u <= alb_iq_table_pkg::QUARTER; u++) begin
      check(int'(alb_iq_table_pkg::QUARTER_SINE[u]) == sin_tab[u], $sformatf(
            "QUARTER_SINE[%0d] %0d, expected %0d", u, alb_iq_table_pkg::QUARTER_SINE[u], sin_tab[u]
            ));
    end
    check(alb_iq_table_pkg::FILTER_2_LENGTH == filter_length(2
          ) && alb_iq_table_pkg::FILTER_4_LENGTH == filter_length(4
          ) && alb_iq_table_pkg::FILTER_8_LENGTH == filter_length(8), "filter lengths");
    for (int factor = 2; factor <= 8; factor *= 2) begin
      int half = (filter_length(factor) - 1) / 2;
      int gain = 0;
      for (int t = -half; t <= half; t++) begin
        gain += filter_tap(factor, t);
        check(filter_tap(factor, t) == filter_tap(factor, -t), $sformatf(
              "filter by %0d not symmetric at tap %0d", factor, t));
      end
      // Rounding each tap moves the DC gain by at most half a unit per tap
      check(gain >= 32768 - half - 1 && gain <= 32768 + half + 1, $sformatf(
            "filter by %0d DC gain %0d", factor, gain));
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    decim_e decim;
    mode_e  mode;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h2545_F491 ^ (seed * 32'h0001_0DCD);
    if (rng_state == 0) rng_state = 1;
    idle_inputs();
    line_cfg_i = '0;
    build_tables();

    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk_i);

    check_tables();

    // Shortest and longest lines of each mode and factor
    run_line(MODE_RF, DECIM_2, 0, LINE_MIN, DATA_RANDOM);
    for (int code = 0; code < 3; code++) begin
      decim = decim_e'(code);
      run_line(MODE_IQ, decim, random_nco(), LINE_MIN, DATA_RANDOM);
      run_line(MODE_IQ, decim, random_nco(), LINE_MAX, DATA_RANDOM);
      run_line(MODE_IQ, decim, 0, LINE_MIN, DATA_IMPULSE, 3);
      run_line(MODE_IQ, decim, 16384, LINE_MIN + LINE_STEP, DATA_IMPULSE);
    end
    run_line(MODE_RF, DECIM_RSVD, 1234, LINE_MAX, DATA_RANDOM);

    // Full scale, tones and clipping pairs
    for (int code = 0; code < 3; code++) begin
      decim = decim_e'(code);
      run_line(MODE_IQ, decim, random_nco(), random_samples(), DATA_FULL_SCALE);
      run_line(MODE_IQ, decim, 0, random_samples(), DATA_WORST_CASE);
      run_line(MODE_IQ, decim, 32768, random_samples(), DATA_WORST_CASE, 1);
      run_line(MODE_IQ, decim, random_nco(), random_samples(), DATA_TONE);
      run_line(MODE_IQ, decim, 4096 << code, 1024, DATA_TONE);
      run_line(MODE_IQ, decim, random_nco(), LINE_MIN, DATA_SMALL);
    end

    // Reset in the middle of an IQ line, then a clean line
    run_line(MODE_IQ, DECIM_8, random_nco(), 1024, DATA_RANDOM, 0, 100 / SPC);
    run_line(MODE_IQ, DECIM_8, random_nco(), 1024, DATA_RANDOM);

    // Doppler ensembles, with saturation carried from one member to the
    // next and cleared by the first member of the next ensemble
    run_ensemble(DECIM_4, random_nco(), 1024, 4, 0, 1'b0);
    run_ensemble(DECIM_8, random_nco(), LINE_MAX, 4, 2, 1'b0);
    run_ensemble(DECIM_8, 0, LINE_MIN, MEMBERS_MAX, 1, 1'b0);
    run_line(MODE_IQ, DECIM_4, random_nco(), LINE_MIN, DATA_SMALL);
    run_ensemble(DECIM_4, random_nco(), 2 * DOP_CELLS, 2, -1, 1'b1);
    for (int n = 0; n < RANDOM_ENSEMBLES; n++) begin
      int samples;
      int clip_member;
      clip_member = (rnd() % 2 == 0) ? -1 : rnd_range(0, 1);
      decim = (rnd() % 2 == 0) ? DECIM_4 : DECIM_8;
      samples = (decim == DECIM_4) ? LINE_MIN * rnd_range(1, 32) : random_samples();
      run_ensemble(decim, random_nco(), samples, rnd_range(2, MEMBERS_MAX), clip_member, 1'b1);
    end

    // Random lines back to back with mixed modes and factors
    for (int n = 0; n < RANDOM_LINES; n++) begin
      mode  = (rnd() % 3 == 0) ? MODE_RF : MODE_IQ;
      decim = decim_e'(rnd() % ((mode == MODE_RF) ? 4 : 3));
      run_line(mode, decim, random_nco(), random_samples(), data_e'(rnd() % 6),
               (rnd() % 2 == 0) ? 0 : rnd_range(1, 20));
    end
    repeat (50) @(negedge clk_i);

    check(lines.size() == 0 && expected_words.size() == 0, "every expected word was seen");
    check(
        iq_clip_lines > 0 && rf_lines > 0 && lines_of_factor[2] > 0 && lines_of_factor[4] > 0 &&
              lines_of_factor[8] > 0,
        $sformatf(
        "coverage: %0d clipping lines, %0d RF lines, by 2 %0d, by 4 %0d, by 8 %0d",
        iq_clip_lines,
        rf_lines,
        lines_of_factor[2],
        lines_of_factor[4],
        lines_of_factor[8]
        ));
    check(ensembles > 0 && tight_starts > 0 && carried_sat_members > 0, $sformatf(
          "coverage: %0d ensembles, %0d tight member starts, %0d members with carried saturation",
          ensembles,
          tight_starts,
          carried_sat_members
          ));
    $display("tb_iq: %0d lines, %0d RF, %0d IQ lines clipped", lines_done, rf_lines, iq_clip_lines);
    $display("tb_iq: %0d ensembles, %0d tight member starts, %0d members with carried saturation",
             ensembles, tight_starts, carried_sat_members);
    $display("tb_iq: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule

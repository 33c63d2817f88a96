// =============================================================================
// tb_tests_sta_data.svh : STA data path corner tests
// =============================================================================

// ---------------------------------------------------------------------------
// Shared steps
// ---------------------------------------------------------------------------
localparam int STA_DATA_RING_BITS   = (1 << NUM_RINGS) - 1;
localparam int STA_DATA_FIRING_BASE = (BUILD == BUILD_LARGE) ? 101 : 172;
localparam int STA_DATA_ECHO        = 150;

// cycles from one firing's C_T0 to the next, from the line time of an STA line
function automatic longint sta_data_firing_cycles(tb_config cfg);
  int zone = linedone_last_zone(cfg.zone_mask);
  return cfg.samples / SPC + cfg.rx_origin[zone] / SPC + STA_DATA_FIRING_BASE + cfg.dead_time;
endfunction

// Pulse runs at the pins from `first` on, one per firing of a single-pulse
// pattern, against the mask's ring count and the firing time.
function automatic void sta_data_check_firings(string what, tb_config cfg, int first = 0);
  int firings = $countones(cfg.sta_mask & STA_DATA_RING_BITS);
  longint period = sta_data_firing_cycles(cfg);
  int runs = u_pulser.on_cycles.size() - first;
  check(runs >= firings, $sformatf("%s: %0d pulse runs at the pins, expected %0d", what, runs,
                                   firings));
  for (int i = first + 1; i < first + firings && i < u_pulser.on_cycles.size(); i++)
    check(u_pulser.on_cycles[i] - u_pulser.on_cycles[i-1] == period, $sformatf(
          "%s: firing %0d starts %0d cycles after the one before, expected %0d", what, i - first,
          u_pulser.on_cycles[i] - u_pulser.on_cycles[i-1], period));
endfunction

// deterministic two-way echoes of the listed depths, single-pulse pattern
task automatic sta_data_echoes(real depths[$], real amplitude);
  sta_single_pulse();
  echo_transmit           = 1;
  u_front_end.two_way     = 1;
  u_front_end.random_data = 0;
  u_front_end.noise       = 0.0;
  clear_scatterers();
  foreach (depths[i]) add_scatterer(depths[i], amplitude);
endtask

task automatic sta_data_echoes_off();
  clear_seen();
  clear_scatterers();
  echo_transmit       = 0;
  u_front_end.two_way = 0;
  source_random();
endtask

// one committed STA line from the shadow, its words and trailer returned
task automatic sta_data_line(string what, output longint words[], output logic [63:0] trailer);
  int checked = lines_checked;
  u_pulser.on_cycles.delete();
  sta_run(1, what);
  check(lines_checked == checked + 1, $sformatf(
        "%s: %0d records checked against the model, expected 1", what, lines_checked - checked));
  check(u_pulser.on_cycles.size() == $countones(u_apb.shadow.sta_mask & STA_DATA_RING_BITS),
        $sformatf("%s: %0d pulse runs for one line of %0d firings", what,
                  u_pulser.on_cycles.size(), $countones(u_apb.shadow.sta_mask & STA_DATA_RING_BITS)));
  sta_data_check_firings(what, u_apb.shadow);
  words   = new[0];
  trailer = '0;
  if (seen_lines.size() == 1) begin
    words   = seen_words[0];
    trailer = seen_trailer[0];
  end
  clear_seen();
endtask

function automatic int sta_data_differ(string what, longint seen[], longint expected[]);
  int differ = 0;
  check(seen.size() == expected.size() && seen.size() > 0, $sformatf(
        "%s: %0d words against %0d", what, seen.size(), expected.size()));
  foreach (expected[k]) begin
    if (k >= seen.size() || seen[k] == expected[k]) continue;
    differ++;
    if (differ <= 4)
      check(0, $sformatf("%s: word %0d is %0d, expected %0d", what, k, seen[k], expected[k]));
  end
  check(differ == 0, $sformatf("%s: %0d words differ", what, differ));
  return differ;
endfunction

// IQ record against the reference demodulation of the RF record of the same set
function automatic void sta_data_check_iq(string what, longint iq_words[], longint rf_words[]);
  tb_config cfg = u_apb.shadow.copy();
  longint expected[];
  if (rf_words.size() != cfg.samples) begin
    check(0, $sformatf("%s: no RF record of %0d words to compare with", what, cfg.samples));
    return;
  end
  model.demodulate(cfg, rf_words, expected);
  void'(sta_data_differ(what, iq_words, expected));
endfunction

// ---------------------------------------------------------------------------
// Mask bits of rings the build does not have
// ---------------------------------------------------------------------------
// Every unused bit of LINE_STA is written as 1. The line that follows must
// fire the existing rings of the mask only, so a second line fires one cycle
// after its line done.
task automatic test_sta_data_mask_bits();
  int above = 'hFF & ~STA_DATA_RING_BITS;
  int masks[3];
  load_banks(1);
  random_rings();
  random_deskew();
  source_random();
  scan_table(8, 2, 32, 0);
  set_reverse_distance(3);

  // register read-back
  for (int shift = 0; shift < 4; shift++) begin
    int subset = sta_random_mask($urandom_range(NUM_RINGS, 1));
    logic [31:0] data = 32'hFFFF_FC00 | 32'(shift << STA_SHIFT) | 32'(above | subset);
    u_apb.write(REG_LINE_STA, data);
    void'(u_apb.shadow.register_write(REG_LINE_STA, data));
    u_apb.read_check(REG_LINE_STA, 32'(subset << STA_MASK) | 32'(shift << STA_SHIFT));
  end
  u_apb.write(REG_LINE_STA, 32'hFF, 4'b0001);
  void'(u_apb.shadow.register_write(REG_LINE_STA, 32'hFF, 4'b0001));
  u_apb.read_check(REG_LINE_STA, 32'(STA_DATA_RING_BITS << STA_MASK) | 32'(3 << STA_SHIFT));

  // lines
  masks[0] = 'hFF;
  masks[1] = above | (1 << $urandom_range(NUM_RINGS - 1));
  masks[2] = above | sta_random_mask($urandom_range(NUM_RINGS - 1, 2));
  foreach (masks[c]) begin
    int zone = $urandom_range(ZONES - 1);
    int shift = $urandom_range(3);
    logic [31:0] data = 32'hFFFF_FC00 | 32'(shift << STA_SHIFT) | 32'(masks[c]);
    string what = $sformatf("mask 0x%02h written", masks[c]);
    int first_line;
    int checked = lines_checked;
    set_scan(0);
    sta_line(random_samples(64, 256), zone, 1, masks[c], shift, $urandom_range(40),
             $urandom_range(8), $urandom_range(8), (c == 1) ? MODE_IQ : MODE_RF,
             $urandom_range(DECIM_8), $urandom);
    linedone_marker(1 << zone);
    u_apb.write(REG_LINE_STA, data);
    void'(u_apb.shadow.register_write(REG_LINE_STA, data));
    u_apb.read_check(REG_LINE_STA, 32'((masks[c] & STA_DATA_RING_BITS) << STA_MASK) |
                     32'(shift << STA_SHIFT));
    commit_now();
    u_apb.read_check(REG_CONFIG_CAUSE, 32'h0);
    travel(count_offset + 2, LINEDONE_PERIOD);
    sta_pin_clear();
    first_line = fired_log.size();
    set_scan(1);
    linedone_crossing(what, 0, 1);
    set_scan(0);

    // firings of both lines at the pins
    check(u_pulser.on_cycles.size() == 2 * $countones(masks[c] & STA_DATA_RING_BITS), $sformatf(
          "%s: %0d pulse runs for two lines, expected %0d", what, u_pulser.on_cycles.size(),
          2 * $countones(masks[c] & STA_DATA_RING_BITS)));
    sta_data_check_firings(what, u_apb.shadow, 0);
    sta_data_check_firings(what, u_apb.shadow, $countones(masks[c] & STA_DATA_RING_BITS));
    check(fired_log.size() - first_line == 2 && lines_checked - checked == 2, $sformatf(
          "%s: %0d lines fired, %0d records checked, expected 2", what,
          fired_log.size() - first_line, lines_checked - checked));
    for (int i = first_line; i < fired_log.size(); i++) sta_check_header(what, fired_log[i]);
  end
endtask

// ---------------------------------------------------------------------------
// Output shift in RF and IQ
// ---------------------------------------------------------------------------
// The echoes are exact, so every line acquires the same samples. With b the
// summed value, the RF words of h and h + 1 round b at two scales and differ
// from a factor of two by at most 1. Each IQ record is the demodulated RF
// record of the same h.
task automatic test_sta_data_shift();
  int samples = random_samples(192, 320);
  int zone = $urandom_range(ZONES - 1);
  int origin = $urandom_range(12);
  int dead_time = $urandom_range(8);
  int nco = $urandom_range(16'h3FFF, 16'h1000);
  real depths[$];
  longint rf_words[4][];
  logic [63:0] trailer;
  load_banks(0);
  sta_array_rings();
  random_deskew();
  scan_table(8, 4, 16, 0);
  set_reverse_distance(3);
  for (int i = 0; i < 4; i++)
    depths.push_back(real'(48 + $urandom_range(samples - 96)) + real'($urandom_range(15)) / 16.0);
  sta_data_echoes(depths, real'(STA_DATA_ECHO + $urandom_range(50)));

  for (int h = 0; h < 4; h++) begin
    sta_line(samples, zone, 1, STA_DATA_RING_BITS, h, origin, dead_time, 0, MODE_RF, DECIM_2, nco);
    sta_data_line($sformatf("RF h = %0d", h), rf_words[h], trailer);
  end

  for (int h = 0; h < 3; h++) begin
    int compared = 0;
    int outside = 0;
    longint peak = 0;
    if (rf_words[h].size() != samples || rf_words[h+1].size() != samples) continue;
    for (int k = 0; k < samples; k++) begin
      longint high = rf_words[h][k];
      longint low = rf_words[h+1][k];
      longint gap = 2 * low - high;
      if (high == STA_WORD_MAX || high == -STA_WORD_MAX - 1) continue;
      compared++;
      if (((high < 0) ? -high : high) > peak) peak = (high < 0) ? -high : high;
      if (gap < -1 || gap > 1) begin
        outside++;
        if (outside <= 4)
          check(0, $sformatf("sample %0d: h = %0d gives %0d, h = %0d gives %0d", k, h, high,
                             h + 1, low));
      end
    end
    check(outside == 0 && compared > samples / 2 && peak >= 64, $sformatf(
          "h = %0d against h = %0d: %0d of %0d samples apart, peak %0d", h, h + 1, outside,
          compared, peak));
  end

  for (int decim = DECIM_2; decim <= DECIM_8; decim++) begin
    for (int h = 0; h < 4; h++) begin
      string what = $sformatf("IQ D = %0d, h = %0d", 2 << decim, h);
      longint words[];
      sta_line(samples, zone, 1, STA_DATA_RING_BITS, h, origin, dead_time, 0, MODE_IQ, decim,
               nco);
      sta_data_line(what, words, trailer);
      sta_data_check_iq(what, words, rf_words[h]);
    end
  end
  sta_data_echoes_off();
endtask

// ---------------------------------------------------------------------------
// Shortest and longest lines
// ---------------------------------------------------------------------------
// N = 72 is a whole number of words in both builds but not a multiple of 16,
// and N = 4,112 is one step past the longest line. Both are refused for the
// length alone.
task automatic test_sta_data_length();
  int samples[5] = '{LINE_MIN, LINE_MIN, LINE_MIN + LINE_STEP, LINE_MAX, LINE_MAX};
  int modes[5] = '{MODE_RF, MODE_IQ, MODE_IQ, MODE_RF, MODE_IQ};
  int decims[5] = '{DECIM_2, DECIM_8, DECIM_4, DECIM_2, DECIM_2};
  int masks[5];
  masks[0] = STA_DATA_RING_BITS;
  masks[1] = sta_random_mask($urandom_range(NUM_RINGS, 1));
  masks[2] = sta_random_mask(2);
  masks[3] = STA_DATA_RING_BITS;
  masks[4] = sta_random_mask($urandom_range(NUM_RINGS - 1, 1));
  load_banks(1);
  sta_array_rings();
  random_deskew();
  sta_single_pulse();
  scan_table(8, 4, 16, 0);
  set_reverse_distance(3);
  source_random();

  foreach (samples[c]) begin
    string what = $sformatf("N %0d, %s, mask 0x%02h", samples[c],
                            (modes[c] == MODE_IQ) ? $sformatf("IQ D = %0d", 2 << decims[c]) :
                            "RF", masks[c]);
    longint words[];
    logic [63:0] trailer;
    sta_line(samples[c], $urandom_range(ZONES - 1), 1, masks[c], sta_shift_for(masks[c]),
             (c == 3) ? 0 : $urandom_range(40), (c == 3) ? 0 : $urandom_range(8),
             $urandom_range(8), modes[c], decims[c], $urandom);
    sta_data_line(what, words, trailer);
    check(words.size() == u_apb.shadow.words(), $sformatf(
          "%s: %0d payload words, expected %0d", what, words.size(), u_apb.shadow.words()));
  end

  // lengths the commit refuses, each after a legal set
  sta_applied = u_apb.shadow.copy();
  sta_line(72, 0, 1, STA_DATA_RING_BITS, 3, 0);
  sta_commit_case("N = 72", 0, 1 << CAUSE_LENGTH);
  sta_line(LINE_MAX, 1, 1, STA_DATA_RING_BITS, 3, 0);
  sta_commit_case("N = 4,096 again", 0);
  sta_line(LINE_MAX + LINE_STEP, 2, 1, STA_DATA_RING_BITS, 3, 0);
  sta_commit_case("N = 4,112", 0, 1 << CAUSE_LENGTH);
  sta_line(LINE_MIN, 3, 1, 1, 0, 0);
  sta_commit_case("N = 64 again", 0);
  clear_seen();
endtask

// ---------------------------------------------------------------------------
// Transmit weights at the line end and short ramps
// ---------------------------------------------------------------------------
// A transmitting ring whose weight is 0 over the whole line adds nothing, so
// the line equals the line without it, and alone it gives a line of zeros. A
// ramp of length 1 at A weighs as a step at A + 1.
task automatic test_sta_data_join_ramp();
  int samples = random_samples(128, 256);
  int zone = $urandom_range(ZONES - 1);
  int origin = $urandom_range(12);
  int t = $urandom_range(NUM_RINGS - 1);
  int others = sta_random_mask($urandom_range(NUM_RINGS - 1, 1)) & ~(1 << t);
  int joins[3] = '{0, samples - 1, samples - 1};
  int ramps[3] = '{0, 1, 0};
  string names[3] = '{"join beyond N", "join N - 1, ramp 1", "join N - 1, ramp 0"};
  int starts[MAX_RINGS];
  real depths[$];
  longint base_words[];
  longint words[];
  logic [63:0] trailer;
  joins[0] = samples + $urandom_range(LINE_MAX - 1 - samples);
  ramps[0] = $urandom_range(64);
  if (others == 0) others = 1 << ((t + 1) % NUM_RINGS);
  load_banks(0);
  sta_array_rings();
  random_deskew();
  scan_table(8, 4, 16, 0);
  set_reverse_distance(3);
  for (int i = 0; i < 3; i++)
    depths.push_back(real'(32 + $urandom_range(samples - 48)) + real'($urandom_range(15)) / 16.0);
  depths.push_back(real'(samples - 1));
  sta_data_echoes(depths, real'(STA_DATA_ECHO));

  // ring t weighs 0 as a receiver in the first two cases too
  u_apb.bf_ring(t, u_apb.shadow.rho_sq[t], u_apb.shadow.sag[t], joins[0], ramps[0]);
  sta_line(samples, zone, 1, others, 1, origin);
  sta_data_line("without the silent ring", base_words, trailer);
  foreach (joins[c]) begin
    string what = $sformatf("ring %0d %s", t, names[c]);
    longint alone[];
    bit last_only = ramps[c] == 0 && joins[c] == samples - 1;
    u_apb.bf_ring(t, u_apb.shadow.rho_sq[t], u_apb.shadow.sag[t], joins[c], ramps[c]);
    sta_line(samples, zone, 1, 1 << t, 1, origin);
    sta_data_line({what, ", alone"}, alone, trailer);
    if (alone.size() == samples) begin
      int nonzero = 0;
      for (int k = 0; k < samples - 1; k++) if (alone[k] != 0) nonzero++;
      if (!last_only && alone[samples-1] != 0) nonzero++;
      check(nonzero == 0, $sformatf("%s, alone: %0d words not 0", what, nonzero));
      check(last_only || trailer[8] == 1'b0, $sformatf(
            "%s, alone: delay-range flag with a transmit weight of 0", what));
    end
    if (last_only) continue;
    sta_line(samples, zone, 1, others | (1 << t), 1, origin);
    sta_data_line({what, ", with the others"}, words, trailer);
    if (base_words.size() == samples)
      void'(sta_data_differ({what, " against the line without it"}, words, base_words));
  end

  // ramp 1 at A against a step at A + 1 on every ring
  foreach (starts[r]) starts[r] = $urandom_range(samples - 2);
  for (int r = 0; r < NUM_RINGS; r++)
    u_apb.bf_ring(r, u_apb.shadow.rho_sq[r], u_apb.shadow.sag[r], starts[r], 1);
  sta_line(samples, zone, 1, STA_DATA_RING_BITS, 3, origin);
  sta_data_line("ramps of length 1", base_words, trailer);
  for (int r = 0; r < NUM_RINGS; r++)
    u_apb.bf_ring(r, u_apb.shadow.rho_sq[r], u_apb.shadow.sag[r], starts[r] + 1, 0);
  sta_line(samples, zone, 1, STA_DATA_RING_BITS, 3, origin);
  sta_data_line("steps one sample later", words, trailer);
  void'(sta_data_differ("steps against ramps of length 1", words, base_words));

  // longest ramp from 0
  for (int r = 0; r < NUM_RINGS; r++)
    u_apb.bf_ring(r, u_apb.shadow.rho_sq[r], u_apb.shadow.sag[r], 0, LINE_MAX - 1);
  sta_line(samples, zone, 1, STA_DATA_RING_BITS, 0, origin, 0, 0, MODE_IQ, DECIM_4, 16'h2000);
  sta_data_line("ramps of 4,095 from 0", words, trailer);
  sta_data_echoes_off();
endtask

// ---------------------------------------------------------------------------
// Word boundaries and joins inside a word
// ---------------------------------------------------------------------------
// Every ring joins inside a word. The two-way index of a weighted pair
// crosses a word boundary of its taps inside a word for every transmitting
// ring.
task automatic test_sta_data_word_corners();
  int samples[3] = '{64, 128, 192};
  int modes[3] = '{MODE_RF, MODE_RF, MODE_IQ};
  int masks[3];
  masks[0] = STA_DATA_RING_BITS;
  masks[1] = sta_random_mask($urandom_range(NUM_RINGS - 1, 2));
  masks[2] = STA_DATA_RING_BITS;
  load_banks(1);
  load_patterns();
  for (int r = 0; r < NUM_RINGS; r++) begin
    longint rho_sq, sag;
    random_geometry(r, rho_sq, sag);
    u_apb.bf_ring(r, rho_sq, sag, SPC * (2 + r) + 1 + (r % (SPC - 1)), r % 3);
  end
  random_deskew();
  scan_table(8, 4, 16, 0);
  set_reverse_distance(3);
  source_random();

  for (int r = 0; r < NUM_RINGS; r++)
    check(u_apb.shadow.join_depth[r] % SPC != 0, $sformatf(
          "ring %0d joins at %0d, on a word boundary", r, u_apb.shadow.join_depth[r]));

  foreach (samples[c]) begin
    string what = $sformatf("N %0d, mask 0x%02h", samples[c], masks[c]);
    longint words[];
    logic [63:0] trailer;
    sta_line(samples[c], $urandom_range(ZONES - 1), $urandom_range(PATTERNS - 1, 1), masks[c],
             sta_shift_for(masks[c]), $urandom_range(40), $urandom_range(8), $urandom_range(8),
             modes[c], DECIM_4, $urandom);

    // mid-word crossings of each transmitting ring
    for (int t = 0; t < NUM_RINGS; t++) begin
      int crossings = 0;
      if (!masks[c][t]) continue;
      for (int r = 0; r < NUM_RINGS; r++) begin
        for (int k = 1; k < samples[c]; k++) begin
          longint now = sta_two_way(u_apb.shadow, t, r, k) >>> 4;
          longint previous = sta_two_way(u_apb.shadow, t, r, k - 1) >>> 4;
          if ((k % SPC) != 0 && ((now - 3) >>> $clog2(SPC)) != ((previous - 3) >>> $clog2(SPC)) &&
              ramp_weight(k, u_apb.shadow.join_depth[t], u_apb.shadow.ramp_len[t]) != 0 &&
              ramp_weight(k, u_apb.shadow.join_depth[r], u_apb.shadow.ramp_len[r]) != 0)
            crossings++;
        end
      end
      check(crossings > 0, $sformatf("%s: no weighted mid-word crossing from ring %0d", what, t));
    end

    begin
      int checked = lines_checked;
      sta_run(2, what);
      check(lines_checked - checked == 2, $sformatf(
            "%s: %0d records checked, expected 2", what, lines_checked - checked));
    end
    clear_seen();
  end
endtask

// ---------------------------------------------------------------------------
// Echoes at the first and last sample
// ---------------------------------------------------------------------------
// Scatterers at depth 0 and N - 1 with every ring at full weight from 0, for
// every ring, the centre ring alone and the outermost ring alone. Each
// scatterer peaks at its focus, and the IQ record is the demodulated RF
// record.
task automatic test_sta_data_edge_echoes();
  int samples = random_samples(128, 320);
  int zone = $urandom_range(ZONES - 1);
  int masks[3] = '{STA_DATA_RING_BITS, 1, 1 << (NUM_RINGS - 1)};
  int shifts[3] = '{3, 0, 0};
  int coef[PHASES][TAPS];
  real gain = 0.0;
  real amplitude = 400.0;
  real depths[$];
  sinc_bank(coef, 0.97);
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  for (int t = 0; t < TAPS; t++) gain += real'(coef[0][t]) / 32768.0;
  sta_array_rings();
  for (int r = 0; r < NUM_RINGS; r++)
    u_apb.bf_ring(r, u_apb.shadow.rho_sq[r], u_apb.shadow.sag[r], 0, 0);
  random_deskew();
  scan_table(8, 4, 16, 0);
  set_reverse_distance(3);
  depths.push_back(0.0);
  depths.push_back(real'(samples - 1));
  sta_data_echoes(depths, amplitude);

  foreach (masks[c]) begin
    string what = $sformatf("mask 0x%02h", masks[c]);
    int decims[2] = '{DECIM_2, DECIM_8};
    longint rf_words[];
    longint iq_words[];
    logic [63:0] trailer;
    sta_line(samples, zone, 1, masks[c], shifts[c], 0, $urandom_range(8));
    sta_data_line({what, ", RF"}, rf_words, trailer);
    if (rf_words.size() == samples)
      sta_check_peaks(what, fired_log[fired_log.size()-1], rf_words, gain, amplitude);
    foreach (decims[i]) begin
      string iq_what = $sformatf("%s, IQ D = %0d", what, 2 << decims[i]);
      sta_line(samples, zone, 1, masks[c], shifts[c], 0, $urandom_range(8), 0, MODE_IQ,
               decims[i], 16'h2000);
      sta_data_line(iq_what, iq_words, trailer);
      sta_data_check_iq(iq_what, iq_words, rf_words);
    end
  end
  sta_data_echoes_off();
endtask

// ---------------------------------------------------------------------------
// Overrange in one firing
// ---------------------------------------------------------------------------
// An echo past full scale on one receiving ring of one firing. Its peak
// clips a few samples with the overrange flag, and the firing's other rings
// and the line's other firings stay far below full scale.
localparam real STA_DATA_CLIP = 3000.0;

// One STA line from the shadow with the echo placed at acquisition index
// `position` of ring `ring` in firing `firing` once the line has fired. The
// trailer mask, CNT_OVERRANGE and ERROR.OVERRANGE must show the ring alone
// when `flagged` is set and nothing otherwise, as the reference model does.
task automatic sta_data_clip_case(string what, int firing, int ring, int position, bit flagged);
  int fired, dropped, count_before, count_after, refused;
  int fired_before = fired_log.size();
  int model_before = overrange_lines;
  logic [31:0] error;
  longint words[];
  logic [63:0] trailer;
  u_apb.write(REG_ERROR, 32'(1 << ERR_BITS) - 1);
  u_apb.bf_status(fired, dropped, count_before, refused);
  fork
    begin
      tb_line line;
      tb_firing target;
      // A clocked poll, because Verilator evaluates a wait on a task's own
      // variables outside the task
      while (fired_log.size() <= fired_before) @(posedge clk);
      line   = fired_log[fired_before];
      target = line.firings[firing];
      check(target.sta && target.member == 0, $sformatf(
            "%s: firing %0d of line %0d is no STA firing", what, firing, line.number));
      u_front_end.add_echo(ring, target.t0_cycle, line.cfg.rx_origin[target.zone],
                           real'(position), STA_DATA_CLIP);
    end
  join_none
  sta_data_line(what, words, trailer);
  check(trailer[7:0] == (flagged ? 8'(1 << ring) : 8'h00), $sformatf(
        "%s: trailer overrange mask 0x%02h, expected 0x%02h", what, trailer[7:0],
        flagged ? 8'(1 << ring) : 8'h00));
  check(overrange_lines - model_before == int'(flagged), $sformatf(
        "%s: the reference model flags %0d lines, expected %0d", what,
        overrange_lines - model_before, flagged));
  u_apb.bf_status(fired, dropped, count_after, refused);
  check(count_after == count_before + int'(flagged), $sformatf(
        "%s: CNT_OVERRANGE %0d after %0d, expected %0d more", what, count_after, count_before,
        flagged));
  u_apb.read(REG_ERROR, error);
  check(error[ERR_OVERRANGE] == flagged, $sformatf(
        "%s: ERROR 0x%08h, OVERRANGE expected %0b", what, error, flagged));
  u_apb.write(REG_ERROR, 32'(1 << ERR_OVERRANGE));
  u_apb.read_check(REG_ERROR, 32'h0, 32'(1 << ERR_OVERRANGE));
endtask

// The first, a middle and the last firing of a line of every ring, each on a
// different receiving ring, then the middle firing of a sparse mask in IQ
// mode, and an echo inside the blanking, which flags nothing
task automatic test_sta_data_overrange();
  int samples = random_samples(256, 384);
  int all_rings = STA_DATA_RING_BITS;
  int firings[3];
  int rings[$];
  int sparse;
  load_banks(1);
  random_rings();
  random_deskew();
  sta_single_pulse();
  scan_table(8, 4, 16, 0);
  set_reverse_distance(3);
  u_front_end.random_data = 0;
  u_front_end.noise       = 2.0;
  echo_transmit           = 0;
  clear_scatterers();
  clear_seen();
  u_apb.read_check(REG_CNT_OVERRANGE, 32'(overrange_lines));

  for (int r = 0; r < NUM_RINGS; r++) rings.push_back(r);
  rings.shuffle();
  firings = '{0, $urandom_range(NUM_RINGS - 2, 1), NUM_RINGS - 1};
  foreach (firings[c]) begin
    string what = $sformatf("firing %0d of %0d, ring %0d", firings[c], NUM_RINGS, rings[c]);
    sta_line(samples, $urandom_range(ZONES - 1), 1, all_rings, 3, $urandom_range(12),
             $urandom_range(8), $urandom_range(8));
    sta_data_clip_case(what, firings[c], rings[c], $urandom_range(samples - 24, 80), 1);
  end

  // a sparse mask of three rings, IQ by 4, its second firing
  sparse = sta_random_mask(3);
  sta_line(samples, $urandom_range(ZONES - 1), 1, sparse, 2, $urandom_range(12), 0,
           $urandom_range(8), MODE_IQ, DECIM_4, 16'h2000);
  sta_data_clip_case($sformatf("second firing of mask 0x%02h, IQ, ring %0d", sparse, rings[3]), 1,
                     rings[3], $urandom_range(samples - 24, 80), 1);

  // blanked by a guard of 60 samples with the receive origin at 0
  sta_line(samples, $urandom_range(ZONES - 1), 1, all_rings, 3, 0, 0, 60);
  sta_data_clip_case($sformatf("inside the blanking, ring %0d", rings[4]), NUM_RINGS / 2, rings[4],
                     30, 0);
  u_apb.read_check(REG_CNT_OVERRANGE, 32'(overrange_lines));
  clear_seen();
endtask

// ---------------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------------
`TB_TEST("sta_data_mask_bits", test_sta_data_mask_bits())
`TB_TEST("sta_data_shift", test_sta_data_shift())
`TB_TEST("sta_data_length", test_sta_data_length())
`TB_TEST("sta_data_join_ramp", test_sta_data_join_ramp())
`TB_TEST("sta_data_word_corners", test_sta_data_word_corners())
`TB_TEST("sta_data_edge_echoes", test_sta_data_edge_echoes())
`TB_TEST("sta_data_overrange", test_sta_data_overrange())

function automatic bit known_sta_data_test(string name);
  string names[] = '{
      "sta_data_mask_bits",
      "sta_data_shift",
      "sta_data_length",
      "sta_data_join_ramp",
      "sta_data_word_corners",
      "sta_data_edge_echoes",
      "sta_data_overrange"
  };
  foreach (names[i]) if (names[i] == name) return 1;
  return 0;
endfunction

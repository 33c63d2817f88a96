// =============================================================================
// tb_tests_sta.svh : top-level tests of synthetic transmit aperture lines
// =============================================================================

// ---------------------------------------------------------------------------
// Shared steps
// ---------------------------------------------------------------------------
localparam int STA_PEAK_SPAN = 12;
localparam int STA_FAR_SUM = 3536;
localparam int STA_NEAR_SPAN = 1024;
localparam int STA_WORD_MAX = (1 << (BEAM_W - 1)) - 1;
localparam real STA_PI = 3.14159265358979;

// ADC peak of the echo in the saturation test, below the FIR's own limit
localparam real STA_FULL_ECHO = 1800.0;

// The monitor is instantiated without the ring count, so it is given here
defparam u_cover.NUM_RINGS = NUM_RINGS;

// Ring 0 is the centre disc, the others spread from 64 to 120 samples with a
// small sag. Outer rings join one after the other and are at full weight
// from depth 16 r + 32 on.
task automatic sta_array_rings();
  for (int r = 0; r < NUM_RINGS; r++) begin
    real    rho = (r == 0) ? 0.0 : 64.0 + 56.0 * real'(r - 1) / real'(NUM_RINGS - 2);
    longint sag = (r == 0) ? 0 : longint'($urandom_range(160));
    u_apb.bf_ring(r, longint'($floor(rho * rho * 256.0 + 0.5)), sag, (r == 0) ? 0 : 16 * r, 32);
  end
endtask

// pattern 1 is a single positive sample
task automatic sta_single_pulse();
  int code[PATTERN_LEN_MAX];
  foreach (code[i]) code[i] = (i == 0) ? PULSE_POS : PULSE_OFF;
  u_apb.bf_pattern(1, 1, code);
endtask

// largest positive sample of a record within STA_PEAK_SPAN of `centre`
function automatic int sta_peak(longint words[], int centre, output longint peak);
  int where = -1;
  peak = 0;
  for (int k = centre - STA_PEAK_SPAN; k <= centre + STA_PEAK_SPAN; k++) begin
    if (k < 0 || k >= words.size()) continue;
    if (words[k] > peak) begin
      peak  = words[k];
      where = k;
    end
  end
  return where;
endfunction

// echo of the front end's pulse `offset` samples from its centre
function automatic real sta_pulse(real offset);
  real ratio = offset / u_front_end.pulse_width;
  return $exp(-ratio * ratio) * $cos(2.0 * STA_PI * u_front_end.pulse_freq * offset);
endfunction

// one-way path from a ring to depth `depth` on the axis, in samples
function automatic real sta_path(tb_config cfg, int ring, real depth);
  real rho = $sqrt(real'(cfg.rho_sq[ring]) / 256.0);
  real axial = depth / 2.0 - real'(cfg.sag[ring]) / 16.0;
  return $sqrt(rho * rho + axial * axial);
endfunction

// The law is counted from acquisition index 0, at T0 + rx_origin, so the
// pair (t, r) meets the echo of depth D where its two paths are shorter than
// at D by the origin. Pairs of rings at different radii meet it at different
// samples unless the origin is 0, which moves the peak towards the probe and
// lowers it. This sums the weighted pulses of every pair at each sample near
// D, and gives the sample of the largest sum and that sum as a fraction of
// every pair at full weight.
function automatic int sta_focus(tb_line line, real depth, output real coherence);
  tb_config cfg = line.cfg;
  int origin = cfg.rx_origin[line.firings[0].zone];
  int centre = int'($floor(depth + 0.5));
  int where = -1;
  int pairs = $countones(cfg.sta_mask & ((1 << NUM_RINGS) - 1)) * NUM_RINGS;
  coherence = 0.0;
  for (int k = centre - 3 * origin - STA_PEAK_SPAN; k <= centre + STA_PEAK_SPAN; k++) begin
    real sum = 0.0;
    if (k < 0 || k >= cfg.samples) continue;
    for (int t = 0; t < NUM_RINGS; t++) begin
      real transmit_weight = real'(ramp_weight(k, cfg.join_depth[t], cfg.ramp_len[t])) /
          real'(WEIGHT_ONE);
      if (!cfg.sta_mask[t]) continue;
      for (int r = 0; r < NUM_RINGS; r++) begin
        real offset = sta_path(cfg, t, real'(k)) + sta_path(cfg, r, real'(k)) + real'(origin) -
            sta_path(cfg, t, depth) - sta_path(cfg, r, depth);
        real receive_weight = real'(ramp_weight(k, cfg.join_depth[r], cfg.ramp_len[r])) /
            real'(WEIGHT_ONE);
        sum += transmit_weight * receive_weight * sta_pulse(offset);
      end
    end
    if (where < 0 || sum / real'(pairs) > coherence) begin
      where     = k;
      coherence = sum / real'(pairs);
    end
  end
  return where;
endfunction

// Every scatterer peaks within one sample of its focus, at no less than 0.6
// of the estimate scaled by the coherence of the pairs
function automatic void sta_check_peaks(string what, tb_line line, longint words[], real gain,
                                        real amplitude);
  tb_config cfg = line.cfg;
  real estimate = 8.0 * gain * amplitude *
      real'(NUM_RINGS * $countones(cfg.sta_mask & ((1 << NUM_RINGS) - 1))) /
      real'(1 << cfg.sta_shift);
  foreach (scatter_depth[d]) begin
    real coherence;
    int expected = sta_focus(line, scatter_depth[d], coherence);
    longint peak;
    int where = sta_peak(words, expected, peak);
    check(where >= expected - 1 && where <= expected + 1 &&
            real'(peak) >= 0.6 * coherence * estimate,
          $sformatf("%s: line %0d, scatterer at %0.4f peaks at %0d (%0d), expected %0d near %0.0f",
                    what, line.number, scatter_depth[d], where, peak, expected,
                    coherence * estimate));
  end
endfunction

// ---------------------------------------------------------------------------
// Point targets through every ring
// ---------------------------------------------------------------------------
task automatic test_sta_point_targets();
  int coef[PHASES][TAPS];
  int samples[] = '{4096, 2048};
  int origins[] = '{0, 6};
  real amplitude = 400.0;
  real gain = 0.0;
  int all_rings = (1 << NUM_RINGS) - 1;
  int shift = 3;

  sinc_bank(coef, 0.97);
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  for (int t = 0; t < TAPS; t++) gain += real'(coef[0][t]) / 32768.0;
  sta_array_rings();
  random_deskew();
  sta_single_pulse();
  scan_table(8, 4, 16, 0);
  set_reverse_distance(3);

  echo_transmit           = 1;
  u_front_end.two_way     = 1;
  u_front_end.random_data = 0;
  u_front_end.noise       = 2.0;

  foreach (samples[c]) begin
    int zone = $urandom_range(ZONES - 1);
    int count = samples[c] / 400;

    sta_line(samples[c], zone, 1, all_rings, shift, origins[c], $urandom_range(8));
    commit_now();
    clear_scatterers();
    for (int i = 0; i < count; i++)
      add_scatterer(300.0 + 400.0 * real'(i) + real'($urandom_range(15)) / 16.0, amplitude);

    clear_seen();
    keep_seen = 1;
    u_pulser.on_cycles.delete();
    set_scan(1);
    run_lines(2, 4);
    wait_records();
    set_scan(0);
    keep_seen = 0;

    // one pulse per firing at the pins
    check(u_pulser.on_cycles.size() == 2 * NUM_RINGS, $sformatf(
          "N %0d: %0d pulses at the pins for two lines of %0d firings", samples[c],
          u_pulser.on_cycles.size(), NUM_RINGS));
    check(seen_lines.size() == 2, $sformatf(
          "N %0d: %0d STA lines kept, expected 2", samples[c], seen_lines.size()));
    foreach (seen_lines[i]) begin
      check(seen_header[i][6] && seen_header[i][11:8] == 4'(1 << zone), $sformatf(
            "N %0d: line %0d header 0x%016h", samples[c], seen_lines[i].number, seen_header[i]));

      // focused in transmit and receive, so every scatterer peaks at its focus
      sta_check_peaks($sformatf("N %0d", samples[c]), seen_lines[i], seen_words[i], gain,
                      amplitude);
    end
  end

  clear_seen();
  clear_scatterers();
  echo_transmit       = 0;
  u_front_end.two_way = 0;
  source_random();
endtask

// ---------------------------------------------------------------------------
// Record headers at the pins
// ---------------------------------------------------------------------------
// Beats 0 and 1 and the length of every record, line and drop alike, taken
// from the stream itself, so that a model and block that agree on a wrong
// field still fail. A record cut by a reset is discarded.
logic   [AXIS_W-1:0] sta_pin_head    [$];
logic   [AXIS_W-1:0] sta_pin_place   [$];
int                  sta_pin_beats   [$];
int                  sta_pin_count;

initial sta_pin_count = 0;

always @(negedge clk) begin
  if (rst_n !== 1'b1) begin
    if (sta_pin_count > 0) begin
      void'(sta_pin_head.pop_back());
      if (sta_pin_count > 1) void'(sta_pin_place.pop_back());
    end
    sta_pin_count = 0;
  end else if (tvalid === 1'b1 && tready === 1'b1) begin
    if (sta_pin_count == 0) sta_pin_head.push_back(tdata);
    if (sta_pin_count == 1) sta_pin_place.push_back(tdata);
    sta_pin_count++;
    if (tlast === 1'b1) begin
      sta_pin_beats.push_back(sta_pin_count);
      sta_pin_count = 0;
    end
  end
end

function automatic void sta_pin_clear();
  sta_pin_head.delete();
  sta_pin_place.delete();
  sta_pin_beats.delete();
endfunction

// index of the record of a line at the pins, or -1
function automatic int sta_pin_find(int number);
  foreach (sta_pin_beats[i]) if (sta_pin_head[i][63:32] == 32'(number)) return i;
  return -1;
endfunction

// Header fields of one fired line against its configuration. Beat 1 bits
// 31:24 carry the transmit mask of an STA line and the sign of the position
// otherwise.
function automatic void sta_check_header(string what, tb_line line);
  int i = sta_pin_find(line.number);
  tb_config cfg = line.cfg;
  logic [AXIS_W-1:0] head, place;
  logic [7:0] top;
  int words = line.dropped ? 0 : cfg.words();
  if (i < 0) begin
    check(0, $sformatf("%s: no record of line %0d at the pins", what, line.number));
    return;
  end
  head  = sta_pin_head[i];
  place = sta_pin_place[i];
  top   = cfg.sta ? 8'(cfg.sta_mask & ((1 << NUM_RINGS) - 1)) : {8{line.position[POS_W-1]}};
  check(head[3:0] == (line.dropped ? 4'(REC_DROP) : 4'(REC_LINE)) && head[4] == cfg.mode[0] &&
          head[5] == cfg.doppler && head[6] == cfg.sta && head[7] == 1'b0 &&
          head[11:8] == 4'(cfg.zone_mask) && head[12] == line.reverse && head[15:13] == 3'b0 &&
          head[31:16] == 16'(words),
        $sformatf("%s: line %0d header 0x%016h (STA %0b, zones 0x%0h, %0d words, %s)", what,
                  line.number, head, cfg.sta, cfg.zone_mask, words,
                  line.dropped ? "drop" : "line"));
  check(place[23:0] == 24'(line.position) && place[31:24] == top, $sformatf(
        "%s: line %0d beat 1 0x%016h, expected bits 31:24 0x%02h, position 0x%06h", what,
        line.number, place, top, 24'(line.position)));
  check(sta_pin_beats[i] == (line.dropped ? RECORD_HDR : cfg.record_beats()), $sformatf(
        "%s: line %0d record of %0d beats", what, line.number, sta_pin_beats[i]));
endfunction

// ---------------------------------------------------------------------------
// Two-way law and window, written from the specification
// ---------------------------------------------------------------------------
// rounded root s and residual e = Q - s^2 of one leg
function automatic void sta_leg(longint rho_sq, longint sag_value, longint k, output longint root,
                                output longint rest);
  longint axial = 8 * k - sag_value;
  longint square = rho_sq + axial * axial;
  root = isqrt(square);
  if (square - root * root > root) root++;
  rest = square - root * root;
endfunction

// The two residuals round the sum once: up when e_t / 2 s_t + e_r / 2 s_r
// exceeds one half, down when it falls below minus one half.
function automatic longint sta_two_way(tb_config cfg, int t, int r, longint k);
  longint s_t, e_t, s_r, e_r, product;
  sta_leg(cfg.rho_sq[t], cfg.sag[t], k, s_t, e_t);
  sta_leg(cfg.rho_sq[r], cfg.sag[r], k, s_r, e_r);
  product = e_t * s_r + e_r * s_t;
  if (e_r > 0 && product > s_t * s_r) return s_t + s_r + 1;
  if (e_r < 0 && product < -s_t * s_r) return s_t + s_r - 1;
  return s_t + s_r;
endfunction

// Index n, held index m and taps index n' of pair (t, r) on samples 0 to
// limit - 1. The index holds its running maximum within the firing before
// the clamp, and a sample counts as clamped where n' differs from n.
function automatic void sta_window(tb_config cfg, int t, int r, int limit, output longint index[],
                                   output longint held[], output longint used[]);
  index = new[limit];
  held  = new[limit];
  used  = new[limit];
  for (int k = 0; k < limit; k++) begin
    index[k] = sta_two_way(cfg, t, r, k) >>> 4;
    held[k]  = index[k];
    if (k > 0 && held[k-1] > index[k]) held[k] = held[k-1];
    used[k] = held[k];
    if (used[k] + 4 > k + WIN_HIGH) used[k] = k + WIN_HIGH - 4;
    if (used[k] - 3 < k - WIN_LOW) used[k] = k - WIN_LOW + 3;
  end
endfunction

function automatic void sta_clamps(tb_config cfg, int t, int r, int limit, output bit clamped[]);
  longint index[], held[], used[];
  sta_window(cfg, t, r, limit, index, held, used);
  clamped = new[limit];
  foreach (clamped[k]) clamped[k] = used[k] != index[k];
endfunction

// first sample from `from` on at which a weighted pair clamps, or -1
function automatic int sta_first_flag(tb_config cfg, int from, int limit);
  int first = -1;
  for (int t = 0; t < NUM_RINGS; t++) begin
    if (!cfg.sta_mask[t]) continue;
    for (int r = 0; r < NUM_RINGS; r++) begin
      bit clamped[];
      sta_clamps(cfg, t, r, limit, clamped);
      for (int k = from; k < limit && (first < 0 || k < first); k++)
        if (clamped[k] && ramp_weight(k, cfg.join_depth[t], cfg.ramp_len[t]) != 0 &&
            ramp_weight(k, cfg.join_depth[r], cfg.ramp_len[r]) != 0)
          first = k;
    end
  end
  return first;
endfunction

// One past the last near-field clamp of pair (t, t) or (t, r). Near the
// probe a sample is held or clamped down to k + 252, and in the far field it
// is raised to k - 221 above its held index.
function automatic int sta_near_end(int t, int r);
  int last = -1;
  int receivers[2] = '{t, r};
  foreach (receivers[i]) begin
    longint index[], held[], used[];
    sta_window(u_apb.shadow, t, receivers[i], STA_NEAR_SPAN, index, held, used);
    for (int k = 0; k < STA_NEAR_SPAN; k++)
      if (used[k] != index[k] && used[k] <= held[k] && k > last) last = k;
  end
  return last + 1;
endfunction

// ---------------------------------------------------------------------------
// Configuration steps
// ---------------------------------------------------------------------------
// random transmit mask with exactly `size` rings
function automatic int sta_random_mask(int size);
  int rings[$];
  int mask = 0;
  for (int r = 0; r < NUM_RINGS; r++) rings.push_back(r);
  rings.shuffle();
  for (int i = 0; i < size; i++) mask |= 1 << rings[i];
  return mask;
endfunction

// output shift near log2 F
function automatic int sta_shift_for(int mask);
  int count = $countones(mask);
  return (count >= 6) ? 3 : (count >= 3) ? 2 : (count == 2) ? 1 : 0;
endfunction

// rings whose weights are 0 through any line, with random geometry
task automatic sta_silent_rings();
  for (int r = 0; r < NUM_RINGS; r++) begin
    longint rho_sq, sag;
    random_geometry(r, rho_sq, sag);
    u_apb.bf_ring(r, rho_sq, sag, LINE_MAX - 1, 0);
  end
endtask

// the STA set of the shadow, committed, then `lines` lines kept and checked
task automatic sta_run(int lines, string what);
  commit_now();
  clear_seen();
  sta_pin_clear();
  keep_seen = 1;
  code_lines(lines);
  check(seen_lines.size() == lines, $sformatf(
        "%s: %0d lines kept, expected %0d", what, seen_lines.size(), lines));
  foreach (seen_lines[i]) sta_check_header(what, seen_lines[i]);
endtask

// ERROR bit read and cleared
task automatic sta_error_bit(int bit_index, output bit value);
  logic [31:0] error;
  u_apb.read(REG_ERROR, error);
  value = error[bit_index];
  u_apb.write(REG_ERROR, 32'(1 << bit_index));
endtask

// ---------------------------------------------------------------------------
// Sparse masks on point targets
// ---------------------------------------------------------------------------
task automatic test_sta_sparse_masks();
  int all_rings = (1 << NUM_RINGS) - 1;
  int samples = 512;
  int masks[$];
  int shifts[$];
  real amplitude = 400.0;
  real gain = 0.0;
  int coef[PHASES][TAPS];

  sinc_bank(coef, 0.97);
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  for (int t = 0; t < TAPS; t++) gain += real'(coef[0][t]) / 32768.0;
  sta_array_rings();
  random_deskew();
  sta_single_pulse();
  scan_table(8, 4, 16, 0);
  set_reverse_distance(3);
  echo_transmit           = 1;
  u_front_end.two_way     = 1;
  u_front_end.random_data = 0;
  u_front_end.noise       = 2.0;
  clear_scatterers();
  for (int i = 0; i < 3; i++)
    add_scatterer(160.0 + 120.0 * real'(i) + real'($urandom_range(15)) / 16.0, amplitude);

  // every ring alone, the innermost and outermost among them, then alternate rings
  for (int t = 0; t < NUM_RINGS; t++) begin
    masks.push_back(1 << t);
    shifts.push_back(t % 4);
  end
  masks.push_back(all_rings & 'h55);
  shifts.push_back(2);
  masks.push_back(all_rings & 'hAA);
  shifts.push_back(1);

  foreach (masks[c]) begin
    int zone = $urandom_range(ZONES - 1);
    int origin = $urandom_range(12);
    string what = $sformatf("mask 0x%02h", masks[c]);
    sta_line(samples, zone, 1, masks[c], shifts[c], origin, $urandom_range(8));
    u_pulser.on_cycles.delete();
    sta_run(1, what);
    check(u_pulser.on_cycles.size() == $countones(masks[c]), $sformatf(
          "%s: %0d pulses at the pins, expected %0d", what, u_pulser.on_cycles.size(),
          $countones(masks[c])));
    foreach (seen_lines[i]) begin
      // each scatterer peaks at its focus however few rings transmit
      sta_check_peaks(what, seen_lines[i], seen_words[i], gain, amplitude);
    end
  end
  clear_seen();
  clear_scatterers();
  echo_transmit       = 0;
  u_front_end.two_way = 0;
endtask

// ---------------------------------------------------------------------------
// IQ lines
// ---------------------------------------------------------------------------
// The echoes are exact and without noise, so every line acquires the same
// samples and each IQ record must be the demodulated RF record.
task automatic test_sta_iq();
  int all_rings = (1 << NUM_RINGS) - 1;
  int samples = random_samples(256, 768);
  int zone = $urandom_range(ZONES - 1);
  int mask = all_rings & ~(1 << $urandom_range(NUM_RINGS - 1));
  int origin = $urandom_range(20);
  int dead_time = $urandom_range(8);
  int nco = $urandom_range(16'h3FFF, 16'h1000);
  longint rf_words[];
  load_banks(0);
  sta_array_rings();
  random_deskew();
  sta_single_pulse();
  scan_table(8, 4, 16, 0);
  set_reverse_distance(3);
  echo_transmit           = 1;
  u_front_end.two_way     = 1;
  u_front_end.random_data = 0;
  u_front_end.noise       = 0.0;
  clear_scatterers();
  for (int i = 0; i < 4; i++)
    add_scatterer(real'(64 + $urandom_range(samples - 128)) + real'($urandom_range(15)) / 16.0,
                  300.0 + real'($urandom_range(300)));

  sta_line(samples, zone, 1, mask, 2, origin, dead_time, 0, MODE_RF, DECIM_2, nco);
  sta_run(1, "RF");
  if (seen_lines.size() > 0) rf_words = seen_words[0];

  for (int decim = DECIM_2; decim <= DECIM_8; decim++) begin
    string what = $sformatf("IQ D = %0d", 2 << decim);
    sta_line(samples, zone, 1, mask, 2, origin, dead_time, 0, MODE_IQ, decim, nco);
    sta_run(1, what);
    if (seen_lines.size() != 1 || rf_words.size() != samples) continue;
    begin
      longint expected[];
      int differ = 0;
      model.demodulate(seen_lines[0].cfg, rf_words, expected);
      check(expected.size() == seen_words[0].size(), $sformatf(
            "%s: %0d words, %0d from the RF record", what, seen_words[0].size(), expected.size()));
      foreach (expected[w]) begin
        if (w < seen_words[0].size() && seen_words[0][w] != expected[w]) begin
          differ++;
          if (differ <= 4)
            check(0, $sformatf("%s: word %0d is %0d, the RF record gives %0d", what, w,
                               seen_words[0][w], expected[w]));
        end
      end
      check(differ == 0, $sformatf("%s: %0d words differ from the demodulated RF record", what,
                                   differ));
    end
  end
  clear_seen();
  clear_scatterers();
  echo_transmit       = 0;
  u_front_end.two_way = 0;
endtask

// ---------------------------------------------------------------------------
// Window edge and far field
// ---------------------------------------------------------------------------
// One STA line of the shadow with the flag the test expects and its own
// computation of it, against the trailer and ERROR.DELAY_RANGE.
task automatic sta_flag_line(string what, bit expected);
  bit computed = sta_first_flag(u_apb.shadow, 0, u_apb.shadow.samples) >= 0;
  bit error_bit;
  check(computed == expected, $sformatf(
        "%s: the law clamps a weighted pair %0s, the case needs %0s", what,
        computed ? "inside the line" : "nowhere", expected ? "a clamp" : "none"));
  u_apb.write(REG_ERROR, 32'(1 << ERR_DELAY_RANGE));
  sta_run(1, what);
  foreach (seen_trailer[i])
    check(seen_trailer[i][8] == expected, $sformatf(
          "%s: line %0d delay-range flag %0b, expected %0b", what, seen_lines[i].number,
          seen_trailer[i][8], expected));
  sta_error_bit(ERR_DELAY_RANGE, error_bit);
  check(error_bit == expected, $sformatf(
        "%s: ERROR.DELAY_RANGE %0b, expected %0b", what, error_bit, expected));
  clear_seen();
endtask

// Rings t and r focus behind the array, so the two-way index runs past
// k + 252 near the probe and falls back inside the window at sample k1.
// Ring r has full weight from 0 on, so only the transmit weight decides.
task automatic test_sta_window_edge();
  int samples = 256;
  int t = $urandom_range(NUM_RINGS - 1);
  int r = (t + $urandom_range(NUM_RINGS - 1, 1)) % NUM_RINGS;
  int zone = $urandom_range(ZONES - 1);
  int k1 = -1;
  bit prefix = 1;
  bit own[];
  bit across[];
  load_banks(1);
  load_patterns();
  random_deskew();
  sta_silent_rings();
  u_apb.bf_ring(t, RHO_SQ_MIN + $urandom_range(RHO_SQ_MIN / 64), -1800 - int'($urandom_range(30)), 0, 0);
  u_apb.bf_ring(r, RHO_SQ_MIN + $urandom_range(RHO_SQ_MIN / 64), -1800 - int'($urandom_range(30)), 0, 0);
  scan_table(8, 4, 16, 0);
  set_reverse_distance(3);
  source_random();
  sta_line(samples, zone, $urandom_range(PATTERNS - 1), 1 << t, 0, $urandom_range(40),
           $urandom_range(8));

  // the clamped samples must be a prefix 0 .. k1 - 1 for both pairs
  sta_clamps(u_apb.shadow, t, t, samples, own);
  sta_clamps(u_apb.shadow, t, r, samples, across);
  for (int k = 0; k < samples; k++) begin
    bit clamp = own[k] || across[k];
    if (clamp && k1 >= 0) prefix = 0;
    if (!clamp && k1 < 0) k1 = k;
  end
  check(prefix && k1 >= 8 && k1 <= samples - 64, $sformatf(
        "rings %0d and %0d: clamped prefix ends at %0d (prefix %0b)", t, r, k1, prefix));
  if (!prefix || k1 < 8 || k1 > samples - 64) return;
  $display("tb_top sta_window_edge %s: transmit ring %0d, receive ring %0d, clamped below k1 = %0d",
           build_name, t, r, k1);

  // ring t joins at k1, one sample early at full weight, one early on a ramp
  u_apb.bf_ring(t, u_apb.shadow.rho_sq[t], u_apb.shadow.sag[t], k1, 0);
  sta_flag_line("transmit weight 0 over the clamp", 0);
  u_apb.bf_ring(t, u_apb.shadow.rho_sq[t], u_apb.shadow.sag[t], k1 - 1, 0);
  sta_flag_line("transmit weight full at k1 - 1", 1);
  u_apb.bf_ring(t, u_apb.shadow.rho_sq[t], u_apb.shadow.sag[t], k1 - 1, 16);
  sta_flag_line("transmit ramp starting at k1 - 1", 0);

  // the receive weight alone does not flag either
  u_apb.bf_ring(t, u_apb.shadow.rho_sq[t], u_apb.shadow.sag[t], LINE_MAX - 1, 0);
  sta_flag_line("transmit weight 0 over the line", 0);

  // Ring t now lies flat at the centre, so its own pair never clamps, while
  // the pair (t, r) sits above k + 252 on every sample. Only the receive
  // weight of r decides.
  u_apb.bf_ring(t, 0, 0, 0, 0);
  u_apb.bf_ring(r, RHO_SQ_MIN, SAG_MIN, LINE_MAX - 1, 0);
  sta_clamps(u_apb.shadow, t, t, samples, own);
  sta_clamps(u_apb.shadow, t, r, samples, across);
  prefix = 1;
  foreach (own[k]) if (own[k] || !across[k]) prefix = 0;
  check(prefix, $sformatf("rings %0d and %0d: the flat pair clamps or the far pair does not", t, r));
  sta_flag_line("receive weight 0 on a clamped pair", 0);
  u_apb.bf_ring(r, RHO_SQ_MIN, SAG_MIN, samples / 2, 0);
  sta_flag_line("receive weight full from the middle of a clamped pair", 1);
endtask

// Rings t and r with S_t + S_r well above 3,536 fall behind the window in
// the far field. Their weights start past the near-field clamp, and the
// line ends just before and just after the first far-field clamp.
//
// The sags are drawn from 1,900 to 2,000. Each leg falls until 8 k = S, and
// the index is held until the law is back at its value at k = 0, near
// k = S / 4. Past about S = 2,000 with R near 2^20 the far-field clamp starts
// before that, so no weighted sample of the pair (t, t) could stay unclamped.
task automatic test_sta_far_field();
  int t = $urandom_range(NUM_RINGS - 1);
  int r = (t + $urandom_range(NUM_RINGS - 1, 1)) % NUM_RINGS;
  int zone = $urandom_range(ZONES - 1);
  int join_depth = -1;
  int first;
  int below;
  load_banks(1);
  load_patterns();
  random_deskew();
  sta_silent_rings();
  scan_table(8, 4, 16, 0);
  set_reverse_distance(3);
  source_random();
  sta_line(256, zone, $urandom_range(PATTERNS - 1), 1 << t, 0, $urandom_range(40),
           $urandom_range(8));

  // inside the condition: S_t + S_r = 3,536 on every weighted pair
  u_apb.bf_ring(t, RHO_SQ_MIN + $urandom_range(RHO_SQ_MIN), STA_FAR_SUM / 2, 0, 0);
  u_apb.bf_ring(r, RHO_SQ_MIN + $urandom_range(RHO_SQ_MIN), STA_FAR_SUM / 2, 0, 0);
  join_depth = sta_near_end(t, r);
  u_apb.bf_ring(t, u_apb.shadow.rho_sq[t], u_apb.shadow.sag[t], join_depth, 0);
  u_apb.bf_ring(r, u_apb.shadow.rho_sq[r], u_apb.shadow.sag[r], join_depth, 0);
  u_apb.bf_line(2048, 1 << zone, 0, u_apb.shadow.dead_time, 0, MODE_RF, DECIM_2, 0);
  sta_flag_line("S_t + S_r = 3,536 over 2,048 samples", 0);

  // outside it
  u_apb.bf_ring(t, RHO_SQ_MIN + $urandom_range(RHO_SQ_MIN / 2), 1900 + $urandom_range(100), 0, 0);
  u_apb.bf_ring(r, RHO_SQ_MIN + $urandom_range(RHO_SQ_MIN / 2), 1900 + $urandom_range(100), 0, 0);
  join_depth = sta_near_end(t, r);
  u_apb.bf_ring(t, u_apb.shadow.rho_sq[t], u_apb.shadow.sag[t], join_depth, 0);
  u_apb.bf_ring(r, u_apb.shadow.rho_sq[r], u_apb.shadow.sag[r], join_depth, 0);
  first = sta_first_flag(u_apb.shadow, 0, LINE_MAX);
  below = LINE_STEP * (first / LINE_STEP);
  $display("tb_top sta_far_field %s: S %0d and %0d, weights from %0d, first far-field clamp at %0d",
           build_name, u_apb.shadow.sag[t], u_apb.shadow.sag[r], join_depth, first);
  check(below > join_depth && below >= LINE_MIN && below + LINE_STEP <= 2048, $sformatf(
        "S %0d and %0d: first far-field clamp at %0d, weights from %0d", u_apb.shadow.sag[t],
        u_apb.shadow.sag[r], first, join_depth));
  if (below <= join_depth || below < LINE_MIN || below + LINE_STEP > 2048) return;
  u_apb.bf_line(below, 1 << zone, 0, u_apb.shadow.dead_time, 0, MODE_RF, DECIM_2, 0);
  sta_flag_line($sformatf("line ending at %0d before the clamp at %0d", below, first), 0);
  u_apb.bf_line(below + LINE_STEP, 1 << zone, 0, u_apb.shadow.dead_time, 0, MODE_IQ, DECIM_4,
                16'h2000);
  sta_flag_line($sformatf("IQ line ending at %0d past the clamp at %0d", below + LINE_STEP, first), 1);
endtask

// The held index of the worked example: R = 2^20 and S = 1,768 on both
// rings, so n falls from 255 at k = 0 to 128 near k = 210 and is held at 255
// up to k = 441. Ring r shares the geometry of t, so the pair (t, r) holds over
// the same samples, and both rings join together.
localparam int STA_HOLD_SAG = 1768;
localparam int STA_HOLD_END = 441;

task automatic test_sta_near_hold();
  int samples = 1024;
  int t = $urandom_range(NUM_RINGS - 1);
  int r = (t + $urandom_range(NUM_RINGS - 1, 1)) % NUM_RINGS;
  int zone = $urandom_range(ZONES - 1);
  int lowest = 0;
  int last = -1;
  longint index[], held[], used[];
  int joins[4] = '{STA_HOLD_END + 1, STA_HOLD_END, STA_HOLD_END, 300};
  int ramps[4] = '{0, 0, 16, 0};
  bit flags[4] = '{0, 1, 0, 1};
  load_banks(1);
  load_patterns();
  random_deskew();
  sta_silent_rings();
  scan_table(8, 4, 16, 0);
  set_reverse_distance(3);
  source_random();
  u_apb.bf_ring(t, RHO_SQ_MIN, STA_HOLD_SAG, 0, 0);
  u_apb.bf_ring(r, RHO_SQ_MIN, STA_HOLD_SAG, 0, 0);
  sta_line(samples, zone, $urandom_range(PATTERNS - 1), 1 << t, 0, $urandom_range(40),
           $urandom_range(8));

  // the example against the law
  sta_window(u_apb.shadow, t, t, samples, index, held, used);
  foreach (index[k]) begin
    if (index[k] < index[lowest]) lowest = k;
    if (used[k] != index[k]) last = k;
  end
  check(index[0] == 255 && index[lowest] == 128 && lowest >= 200 && lowest <= 220 &&
          held[STA_HOLD_END] == 255 && last == STA_HOLD_END, $sformatf(
        "worked example: n(0) %0d, lowest %0d at k = %0d, held %0d at k = %0d, last clamp at %0d",
        index[0], index[lowest], lowest, held[STA_HOLD_END], STA_HOLD_END, last));
  $display("tb_top sta_near_hold %s: transmit ring %0d, receive ring %0d, lowest n %0d at k = %0d",
           build_name, t, r, index[lowest], lowest);

  // joins around the end of the hold
  foreach (joins[c]) begin
    u_apb.bf_ring(t, RHO_SQ_MIN, STA_HOLD_SAG, joins[c], ramps[c]);
    u_apb.bf_ring(r, RHO_SQ_MIN, STA_HOLD_SAG, joins[c], ramps[c]);
    sta_flag_line($sformatf("join %0d, ramp %0d", joins[c], ramps[c]), flags[c]);
  end
endtask

// ---------------------------------------------------------------------------
// Saturation
// ---------------------------------------------------------------------------
// Every ring transmits on one strong scatterer with no noise, so both lines
// acquire the same samples and differ only in h. With b the summed value,
// the h = 3 word is (b + 16) >> 5 and the h = 0 word sat18((b + 2) >> 2),
// so the h = 0 word lies within 4 of eight times the h = 3 word, clipped.
task automatic test_sta_saturation();
  int all_rings = (1 << NUM_RINGS) - 1;
  int samples = 512;
  int zone = $urandom_range(ZONES - 1);
  int origin = $urandom_range(12);
  int shifts[2] = '{3, 0};
  longint words[2][];
  bit error_bit;
  load_banks(0);
  sta_array_rings();
  random_deskew();
  sta_single_pulse();
  scan_table(8, 4, 16, 0);
  set_reverse_distance(3);
  echo_transmit           = 1;
  u_front_end.two_way     = 1;
  u_front_end.random_data = 0;
  u_front_end.noise       = 0.0;
  clear_scatterers();
  add_scatterer(real'(240 + $urandom_range(120)) + real'($urandom_range(15)) / 16.0, STA_FULL_ECHO);

  foreach (shifts[c]) begin
    string what = $sformatf("all rings, h = %0d", shifts[c]);
    bit saturates = shifts[c] == 0;
    u_apb.write(REG_ERROR, 32'(1 << ERR_SATURATION));
    sta_line(samples, zone, 1, all_rings, shifts[c], origin, $urandom_range(8));
    sta_run(1, what);
    if (seen_lines.size() != 1) continue;
    words[c] = seen_words[0];
    check(seen_trailer[0][9] == saturates, $sformatf(
          "%s: saturation flag %0b", what, seen_trailer[0][9]));
    sta_error_bit(ERR_SATURATION, error_bit);
    check(error_bit == saturates, $sformatf("%s: ERROR.SATURATION %0b", what, error_bit));
  end
  clear_seen();
  clear_scatterers();
  echo_transmit       = 0;
  u_front_end.two_way = 0;
  if (words[0].size() != samples || words[1].size() != samples) return;

  begin
    longint peak = 0;
    int clipped = 0;
    int outside = 0;
    for (int k = 0; k < samples; k++) begin
      longint low = sat(8 * words[0][k] - 4, BEAM_W);
      longint high = sat(8 * words[0][k] + 4, BEAM_W);
      longint magnitude = (words[0][k] < 0) ? -words[0][k] : words[0][k];
      if (magnitude > peak) peak = magnitude;
      if (words[1][k] == STA_WORD_MAX || words[1][k] == -STA_WORD_MAX - 1) clipped++;
      if (words[1][k] < low || words[1][k] > high) begin
        outside++;
        if (outside <= 4)
          check(0, $sformatf("sample %0d: h = 0 gives %0d, h = 3 gives %0d", k, words[1][k],
                             words[0][k]));
      end
    end
    check(outside == 0, $sformatf("%0d samples where h = 0 and h = 3 disagree", outside));
    check(8 * peak > STA_WORD_MAX && clipped > 0, $sformatf(
          "peak %0d at h = 3, %0d samples clipped at h = 0", peak, clipped));
  end
endtask

// Full-scale DC on every ring with flat rings at the centre, so n = k, the
// phase is 0 and every tap, ring and firing adds the same value. Tap 3 is
// 32767 and tap 4 is chosen so that the FIR output sits exactly on its rail
// (32767 for 2047, -32768 for -2048). Eight rings then reach the highest and
// lowest beam values that a sum can give, with no saturation on the way.
// Nothing is blanked, because pattern 0 is empty.
function automatic longint sta_full_word(int value, int extra, int firings, int shift,
                                         output bit saturated);
  longint focused = (longint'(value) * (32767 + extra) + (1 << (FIR_SHIFT - 1))) >>> FIR_SHIFT;
  longint beam, sum, word;
  saturated = is_sat(focused, FIR_W);
  focused   = sat(focused, FIR_W);
  beam      = (longint'(NUM_RINGS) * focused * WEIGHT_ONE + (1 << (SUM_SHIFT - 1))) >>> SUM_SHIFT;
  if (is_sat(beam, BEAM_W)) saturated = 1;
  beam = sat(beam, BEAM_W);
  sum  = longint'(firings) * ((4 * beam * WEIGHT_ONE + (1 << 14)) >>> 15);
  word = (sum + (longint'(1) << (shift + 1))) >>> (shift + 2);
  if (is_sat(word, BEAM_W)) saturated = 1;
  return sat(word, BEAM_W);
endfunction

task automatic test_sta_full_scale();
  int samples = 256;
  int none[PATTERN_LEN_MAX];
  int values[6] = '{2047, -2048, 2047, 2047, -2048, -2048};
  int sizes[6] = '{NUM_RINGS, NUM_RINGS, 1, 2, 2, 3};
  int shifts[6] = '{3, 3, 0, 0, 1, 0};
  foreach (none[i]) none[i] = PULSE_OFF;
  u_apb.bf_pattern(0, 0, none);
  for (int r = 0; r < NUM_RINGS; r++) begin
    u_apb.bf_ring(r, 0, 0, 0, 0);
    u_front_end.tone_phase[r] = STA_PI / 2.0;
  end
  random_deskew();
  scan_table(8, 4, 16, 0);
  set_reverse_distance(3);
  clear_scatterers();
  echo_transmit           = 0;
  u_front_end.two_way     = 0;
  u_front_end.random_data = 0;
  u_front_end.noise       = 0.0;
  u_front_end.tone_freq   = 0.0;

  foreach (values[c]) begin
    int extra = (values[c] > 0) ? 16 : 1;
    int mask = sta_random_mask(sizes[c]);
    int coef[PHASES][TAPS];
    string what = $sformatf("input %0d, %0d firings, h = %0d", values[c], sizes[c], shifts[c]);
    bit saturates, error_bit;
    longint expected;
    int differ = 0;
    expected = sta_full_word(values[c], extra, sizes[c], shifts[c], saturates);
    $display("tb_top sta_full_scale %s: %s, mask 0x%02h, every word %0d, saturation %0b",
             build_name, what, mask, expected, saturates);
    foreach (coef[p, t]) coef[p][t] = (t == 3) ? 32767 : (t == 4) ? extra : 0;
    for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
    u_front_end.tone_amplitude = real'(values[c]);
    u_apb.write(REG_ERROR, 32'(1 << ERR_SATURATION));
    sta_line(samples, $urandom_range(ZONES - 1), 0, mask, shifts[c], $urandom_range(40),
             $urandom_range(8));
    sta_run(1, what);
    if (seen_lines.size() != 1) continue;

    for (int k = 0; k < seen_words[0].size(); k++) if (seen_words[0][k] != expected) differ++;
    check(differ == 0, $sformatf("%s: %0d words differ from %0d (first %0d)", what, differ,
                                 expected, seen_words[0][0]));
    check(seen_trailer[0][9] == saturates && seen_trailer[0][8] == 1'b0, $sformatf(
          "%s: trailer 0x%016h, expected saturation %0b and no delay range", what,
          seen_trailer[0], saturates));
    sta_error_bit(ERR_SATURATION, error_bit);
    check(error_bit == saturates, $sformatf("%s: ERROR.SATURATION %0b", what, error_bit));
    clear_seen();
  end
  u_front_end.tone_amplitude = 0.0;
  for (int r = 0; r < NUM_RINGS; r++) u_front_end.tone_phase[r] = 0.0;
  source_random();
endtask

// ---------------------------------------------------------------------------
// Lines alternated by commits
// ---------------------------------------------------------------------------
localparam int STA_KIND_STA = 0;
localparam int STA_KIND_ZONED = 1;
localparam int STA_KIND_CODED = 2;
localparam int STA_KIND_DOPPLER = 3;

// shadow set of one kind of line, over the banks, patterns and rings loaded
task automatic sta_kind_set(int kind, int samples, int mode, int decim);
  int taps[WALL_TAPS];
  int mask;
  for (int z = 0; z < ZONES; z++) clear_code(z);
  doppler_random_taps(1, taps);
  set_doppler(3, 0, 1, 0, taps, 0);
  case (kind)
    STA_KIND_STA: begin
      int rings = sta_random_mask($urandom_range(NUM_RINGS, 1));
      sta_line(samples, $urandom_range(ZONES - 1), $urandom_range(PATTERNS - 1), rings,
               sta_shift_for(rings), $urandom_range(60), $urandom_range(8), $urandom_range(12),
               mode, decim, $urandom_range(16'hFFFF));
    end
    default: begin
      random_zones(samples, (kind == STA_KIND_DOPPLER) ? 1 : 2, mask);
      u_apb.bf_line(samples, mask, 0, $urandom_range(8), $urandom_range(12), mode, decim,
                    $urandom_range(16'hFFFF));
      set_sta(sta_random_mask(2), 1, 0);
      if (kind == STA_KIND_CODED) begin
        for (int z = ZONES - 1; z >= 0; z--) begin
          if (!mask[z]) continue;
          random_code_zone(z, 0);
          break;
        end
      end
      if (kind == STA_KIND_DOPPLER)
        set_doppler(3, 0, 1, int'(doppler_member_cycles(u_apb.shadow)) + $urandom_range(100), taps);
    end
  endcase
endtask

// Frames of STA, zoned, coded and Doppler lines, each switched by a commit at
// a frame end. The table holds negative and positive positions, so beat 1
// shows the mask against sign extensions of both values.
task automatic test_sta_alternate();
  int kinds[7] = '{STA_KIND_STA, STA_KIND_ZONED, STA_KIND_STA, STA_KIND_CODED, STA_KIND_STA,
                   STA_KIND_DOPPLER, STA_KIND_STA};
  int modes[7] = '{MODE_RF, MODE_RF, MODE_IQ, MODE_RF, MODE_RF, MODE_IQ, MODE_RF};
  int decims[7] = '{DECIM_2, DECIM_2, DECIM_8, DECIM_2, DECIM_2, DECIM_4, DECIM_2};
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  scan_table(-16, 4, 8, 0);
  source_random();
  sta_kind_set(kinds[0], 256, modes[0], decims[0]);
  commit_now();
  set_reverse_distance(3);
  clear_seen();
  sta_pin_clear();
  keep_seen = 1;
  set_scan(1);
  run_lines(2, 4);
  for (int i = 1; i < 7; i++) begin
    int applied = scan.commit_applied;
    int tries = 0;
    sta_kind_set(kinds[i], random_samples(128, 384), modes[i], decims[i]);
    commit_armed();
    repeat (scan.READY_BOUND + 200) @(posedge clk);
    #1;
    while (scan.commit_applied == applied && tries < 40) begin
      run_lines(1, 4);
      tries++;
    end
    check(scan.commit_applied == applied + 1, $sformatf(
          "commit %0d (kind %0d) not applied after %0d lines", i, kinds[i], tries));
    run_lines(2, 4);
    check(scan.last_fired.cfg.sta == (kinds[i] == STA_KIND_STA) &&
            scan.last_fired.cfg.doppler == (kinds[i] == STA_KIND_DOPPLER) &&
            (scan.last_fired.cfg.coded_mask() != 0) == (kinds[i] == STA_KIND_CODED),
          $sformatf("line %0d fired with STA %0b, Doppler %0b, coded 0x%0h, expected kind %0d",
                    scan.last_fired.number, scan.last_fired.cfg.sta, scan.last_fired.cfg.doppler,
                    scan.last_fired.cfg.coded_mask(), kinds[i]));
  end
  wait_records();
  set_scan(0);

  // every record's header from the pins, STA or not
  begin
    int sta_lines = 0;
    int negative = 0;
    foreach (fired_log[i]) begin
      sta_check_header("alternating lines", fired_log[i]);
      if (fired_log[i].cfg.sta) sta_lines++;
      if (fired_log[i].position < 0) negative++;
    end
    check(fired_log.size() >= 14 && sta_lines >= 8 && negative > 0, $sformatf(
          "%0d lines over seven frames, %0d STA lines, %0d at negative positions",
          fired_log.size(), sta_lines, negative));
  end
  clear_seen();
endtask

// ---------------------------------------------------------------------------
// Stalls, resets, refusals and commits
// ---------------------------------------------------------------------------
// With N = 1,024 in RF a record is 291 beats, so seven records fit the FIFO
// and the eighth line drops.
task automatic test_sta_stall_drop();
  int drops = 0;
  int fired, dropped, overranged, refused;
  int zone = $urandom_range(ZONES - 1);
  int first = $urandom_range(NUM_RINGS - 3);
  int mask = (1 << first) | (1 << (first + 2));
  logic [31:0] error;
  tb_line last;
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  scan_table(8, 4, 32, 0);
  set_reverse_distance(3);
  source_random();
  sta_line(1024, zone, $urandom_range(PATTERNS - 1), mask, 1, $urandom_range(40),
           $urandom_range(8));
  commit_now();
  sta_pin_clear();
  u_sink.stopped = 1;
  set_scan(1);
  run_lines(8, 3);
  last = scan.last_fired;
  while (cycle <= last.done_cycle + 20) @(posedge clk);
  #1;
  foreach (expected_lines[i]) if (expected_lines[i].dropped) drops++;
  check(drops == 1 && expected_lines[expected_lines.size()-1].dropped &&
          !expected_lines[expected_lines.size()-1].drop_unsure,
        $sformatf("stall set-up gives %0d drops, intended the last line alone", drops));
  u_apb.read(REG_ERROR, error);
  check(error[ERR_DROPPED] == 1'b1, $sformatf("ERROR 0x%08h without DROPPED", error));
  u_apb.read_check(REG_CNT_DROPPED, 32'd1);
  u_sink.stopped = 0;
  wait_records();
  check(drops_checked == 1, $sformatf("%0d drop records, expected 1", drops_checked));

  // the drop record's fields from its own bits
  begin
    int i = sta_pin_find(last.number);
    check(i >= 0 && sta_pin_beats[i] == RECORD_HDR && sta_pin_head[i][3:0] == 4'(REC_DROP) &&
            sta_pin_head[i][6] == 1'b1 && sta_pin_head[i][11:8] == 4'(1 << zone) &&
            sta_pin_head[i][31:16] == 16'd0 && sta_pin_place[i][31:24] == 8'(mask),
          $sformatf("drop record of line %0d: %0d beats, beat 0 0x%016h, beat 1 0x%016h",
                    last.number, (i >= 0) ? sta_pin_beats[i] : 0,
                    (i >= 0) ? sta_pin_head[i] : 64'h0, (i >= 0) ? sta_pin_place[i] : 64'h0));
  end
  foreach (fired_log[i]) sta_check_header("stalled lines", fired_log[i]);

  // IQ records behind random stalls
  set_scan(0);
  sta_line(512, zone, $urandom_range(PATTERNS - 1), sta_random_mask(3), 2, $urandom_range(40),
           $urandom_range(8), 0, MODE_IQ, DECIM_4, $urandom_range(16'hFFFF));
  commit_now();
  set_scan(1);
  u_sink.ready_percent = 20 + $urandom_range(40);
  for (int burst = 0; burst < 3; burst++) begin
    u_sink.stall($urandom_range(3000));
    run_lines(2, 3);
  end
  wait_records();
  set_scan(0);
  u_sink.ready_percent = 100;
  u_apb.bf_status(fired, dropped, overranged, refused);
  check(dropped == drops_checked, $sformatf(
        "CNT_DROPPED %0d, %0d drop records", dropped, drops_checked));
endtask

// reset in a later firing while the stream holds the record of the line before
task automatic test_sta_reset();
  int mask = sta_random_mask($urandom_range(NUM_RINGS, 3));
  int firing;
  longint reset_cycle;
  logic [31:0] first_value = $urandom;
  logic [31:0] sta_fields = (32'((1 << NUM_RINGS) - 1) << STA_MASK) | (32'(3) << STA_SHIFT);
  tb_line line;
  tb_firing start;
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  scan_table(8, 4, 32, 0);
  set_reverse_distance(3);
  source_random();
  sta_line(512, $urandom_range(ZONES - 1), $urandom_range(PATTERNS - 1), mask, 2,
           $urandom_range(40), $urandom_range(8));
  commit_now();
  u_sink.stopped = 1;
  set_scan(1);
  run_lines(2, 3);
  line        = scan.last_fired;
  firing      = $urandom_range(line.firings.size() - 1, 1);
  start       = line.firings[firing];
  reset_cycle = start.t0_cycle +
      longint'($urandom_range(start.last_word_cycle - start.t0_cycle, 2));
  check(cycle < reset_cycle, $sformatf("firing %0d already past at cycle %0d", firing, cycle));
  while (cycle < reset_cycle) @(posedge clk);
  check(scan.in_flight(cycle), "no line in flight at the reset");
  check(tvalid === 1'b1 && tready === 1'b0, $sformatf(
        "stream not stalled at the reset (tvalid %b, tready %b)", tvalid, tready));
  apply_reset(3 + $urandom_range(6));

  // setup phase in the first cycle after the release
  u_apb.write(REG_LINE_STA, first_value);
  void'(u_apb.shadow.register_write(REG_LINE_STA, first_value));
  check(u_apb.last_setup_cycle == scan.reset_cycle + 1 && !u_apb.last_aborted, $sformatf(
        "first access after reset: setup edge %0d, reset released after edge %0d",
        u_apb.last_setup_cycle, scan.reset_cycle));
  u_apb.read_check(REG_LINE_STA, first_value & sta_fields);
  u_apb.read_check(REG_LINE_STA, u_apb.shadow.register_value(REG_LINE_STA));
  u_apb.read_check(REG_LINE_MODE, 32'h0);
  u_apb.read_check(REG_LINE_ZONE_MASK, 32'h1);
  u_apb.read_check(REG_ERROR, 32'h0);
  u_apb.read_check(REG_CONFIG_CAUSE, 32'h0);
  u_apb.read_check(REG_LINE_NUMBER, 32'd0);
  u_apb.read_check(REG_CNT_FIRED, 32'd0);
  u_apb.read_check(REG_CNT_DROPPED, 32'd0);
  check(irq === 1'b0, "irq_o high after reset");

  // nothing of the cut line leaves the stream
  u_sink.stopped = 0;
  repeat (50) @(posedge clk);
  #1;
  check(u_sink.records.size() == 0 && u_sink.partial.size() == 0,
        "stream activity after reset with no line fired");

  // an STA line, then a zoned line, run normally
  u_encoder.move_to(u_encoder.position & ~longint'(3), 4);
  u_encoder.hold(40);
  preset_count(u_encoder.position);
  load_banks(1);
  load_patterns();
  random_rings();
  scan_table(8, 4, 32, 0);
  set_reverse_distance(3);
  random_deskew();
  sta_line(256, $urandom_range(ZONES - 1), $urandom_range(PATTERNS - 1), mask, 2,
           $urandom_range(40), $urandom_range(8));
  sta_run(2, "STA line after the reset");
  sta_kind_set(STA_KIND_ZONED, 256, MODE_RF, DECIM_2);
  sta_run(1, "zoned line after the reset");
  clear_seen();
endtask

// Crossings during an STA line are refused and counted. Steps keep 40
// cycles clear of a line done, where the model and the block could decide
// the same crossing differently.
task automatic test_sta_refused();
  int later = 0;
  int refused_before;
  logic [31:0] error;
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  source_random();
  sta_line(256, $urandom_range(ZONES - 1), $urandom_range(PATTERNS - 1),
           sta_random_mask($urandom_range(NUM_RINGS, 3)), 2, $urandom_range(40),
           $urandom_range(8));
  scan_table(8, 2, 400, 0);
  commit_now();
  set_reverse_distance(3);
  sta_pin_clear();
  set_scan(1);
  travel(4 + count_offset, 4);
  refused_before = scan.count_refused;
  for (int i = 0; i < 1000 && (scan.count_fired < 3 || i < 300); i++) begin
    int refused_now = scan.count_refused;
    if (next_step_crosses(1) && scan.last_fired != null) begin
      while (cycle + TX_TO_DECODE + 3 >= scan.last_fired.done_cycle - 40 &&
             cycle + TX_TO_DECODE + 3 <= scan.last_fired.done_cycle + 40)
      @(posedge clk);
    end
    u_encoder.step(1);
    u_encoder.hold(30 + $urandom_range(30));
    if (scan.count_refused > refused_now && scan.last_fired != null &&
        scan.last_fired.firings.size() > 1 && cycle > scan.last_fired.firings[1].t0_cycle + 30)
      later++;
  end
  u_encoder.hold(TX_TO_DECODE + 4);
  wait_records();
  set_scan(0);
  check(scan.count_refused - refused_before >= 20, $sformatf(
        "%0d crossings refused during STA lines", scan.count_refused - refused_before));
  check(later >= 5, $sformatf("%0d crossings refused after the second firing started", later));
  check(scan.count_fired >= 3, $sformatf("%0d lines fired", scan.count_fired));
  check(sta_pin_beats.size() == scan.count_fired && records_checked == scan.count_fired,
        $sformatf("%0d records at the pins and %0d checked for %0d lines fired",
                  sta_pin_beats.size(), records_checked, scan.count_fired));
  u_apb.read_check(REG_CNT_REFUSED, 32'(scan.count_refused));
  u_apb.read_check(REG_CNT_FIRED, 32'(scan.count_fired));
  u_apb.read(REG_ERROR, error);
  check(error[ERR_REFUSED] == 1'b1, $sformatf("ERROR 0x%08h without REFUSED", error));
endtask

// One commit, refused for the STA cause and any others given, or applied.
// The line that follows must still carry the set last applied, read from
// the record bits.
tb_config sta_applied;

task automatic sta_commit_case(string what, bit refused, int other_causes = 0);
  int applied = scan.commit_applied;
  int expected = (refused ? (1 << CAUSE_STA) : 0) | other_causes;
  int model_causes = u_apb.shadow.causes(NUM_RINGS);
  int i;
  check(model_causes == expected, $sformatf(
        "%s: model causes 0x%0h, expected 0x%0h", what, model_causes, expected));
  u_apb.write(REG_ERROR, 32'(1 << ERR_CONFIG));
  commit_now();
  u_apb.read_check(REG_CONFIG_CAUSE, 32'(expected));
  u_apb.read_check(REG_ERROR, (expected != 0) ? 32'(1 << ERR_CONFIG) : 32'h0,
                   32'(1 << ERR_CONFIG));
  u_apb.read_check(REG_LINE_STA, u_apb.shadow.line_sta_word());
  u_apb.read_check(REG_LINE_MODE, u_apb.shadow.line_mode_word());
  check(scan.commit_applied == applied + (expected == 0), $sformatf(
        "%s: %0d commits applied, expected %0d", what, scan.commit_applied - applied,
        expected == 0));
  if (expected == 0) sta_applied = u_apb.shadow.copy();
  sta_pin_clear();
  code_lines(1);
  i = sta_pin_beats.size() - 1;
  check(i >= 0 && sta_pin_head[i][6] == sta_applied.sta &&
          sta_pin_head[i][11:8] == 4'(sta_applied.zone_mask) &&
          (!sta_applied.sta || sta_pin_place[i][31:24] == 8'(sta_applied.sta_mask)),
        $sformatf("%s: record beat 0 0x%016h, beat 1 0x%016h, applied STA %0b mask 0x%02h zones 0x%0h",
                  what, (i >= 0) ? sta_pin_head[i] : 64'h0, (i >= 0) ? sta_pin_place[i] : 64'h0,
                  sta_applied.sta, sta_applied.sta_mask, sta_applied.zone_mask));
endtask

// legal STA set on zone 0, codes and Doppler cleared
task automatic sta_commit_base(int mask);
  int taps[WALL_TAPS];
  for (int z = 0; z < ZONES; z++) begin
    quiet_zone(z, 64 * z, 16, $urandom_range(40), 0);
    clear_code(z);
  end
  doppler_random_taps(1, taps);
  set_doppler(4, 0, 1, 0, taps, 0);
  u_apb.bf_line(256, 4'b0001, 0, 0, 0, MODE_RF, DECIM_2, 16'h2000);
  set_sta(mask, 1);
endtask

task automatic test_sta_commit();
  int taps[WALL_TAPS];
  int all_rings = (1 << NUM_RINGS) - 1;
  int mask = sta_random_mask(2);
  int code_a[CHIPS_MAX], code_b[CHIPS_MAX];
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  scan_table(8, 4, 32, 0);
  set_reverse_distance(3);
  source_random();
  random_code(13, code_a);
  random_code(13, code_b);
  doppler_random_taps(1, taps);
  sta_commit_base(mask);
  sta_commit_case("legal set", 0);

  // each cause alone, then its legal neighbour
  set_sta(0, 1);
  sta_commit_case("empty transmit mask", 1);
  set_sta(all_rings, 3);
  sta_commit_case("every ring", 0);
  set_sta('hE0, 0);
  sta_commit_case("mask of rings 5 to 7", ('hE0 & all_rings) == 0);
  sta_commit_base(mask);
  u_apb.write(REG_LINE_ZONE_MASK, 32'h0);
  u_apb.shadow.zone_mask = 0;
  sta_commit_case("no zone", 1, 1 << CAUSE_EMPTY_MASK);
  u_apb.write(REG_LINE_ZONE_MASK, 32'b0101);
  u_apb.shadow.zone_mask = 'b0101;
  sta_commit_case("two zones", 1);
  u_apb.write(REG_LINE_ZONE_MASK, 32'b1111);
  u_apb.shadow.zone_mask = 'b1111;
  sta_commit_case("four zones", 1);
  u_apb.write(REG_LINE_ZONE_MASK, 32'b1000);
  u_apb.shadow.zone_mask = 'b1000;
  sta_commit_case("zone 3 alone", 0);

  sta_commit_base(mask);
  set_code(0, 0, 13, 2, 1, code_a, code_b);
  sta_commit_case("CODED", 1);
  u_apb.bf_code_raw(0, u_apb.code_word(0, 1, 13, 2, 1), 32'h5555_5555, 32'h5555_5555);
  sta_commit_case("PAIR without CODED", 1);
  u_apb.bf_code_raw(0, u_apb.code_word(0, 0, 13, 2, 1, 1), 32'h5555_5555, 32'h5555_5555);
  sta_commit_case("INVERT", 1);
  clear_code(0);
  set_code(1, 1, 13, 2, 1, code_a, code_b);
  u_apb.bf_invert(2, 1);
  sta_commit_case("paired and inverted zones outside the mask", 0);

  sta_commit_base(mask);
  u_apb.bf_line(256, 4'b0001, 0, 0, 0, MODE_IQ, DECIM_4, 16'h2000);
  set_doppler(4, 0, 1, 0, taps);
  sta_commit_case("DOPPLER", 1);
  set_sta(mask, 1, 0);
  sta_commit_case("DOPPLER without STA", 0);

  // the STA fields are neither checked nor used without the flag
  sta_commit_base(0);
  set_sta(0, 0, 0);
  u_apb.write(REG_LINE_ZONE_MASK, 32'b0011);
  u_apb.shadow.zone_mask = 'b0011;
  set_code(1, 1, 13, 2, 1, code_a, code_b);
  sta_commit_case("zoned line, mask 0, two zones, a pair", 0);

  // other causes beside STA
  sta_commit_base(0);
  u_apb.bf_line(48, 4'b0001, 0, 0, 0, MODE_RF, DECIM_2, 0);
  sta_commit_case("empty mask with N = 48", 1, 1 << CAUSE_LENGTH);
  sta_commit_base(mask);
  quiet_zone(2, 0, 0, 0, 0);
  u_apb.write(REG_LINE_ZONE_MASK, 32'b0101);
  u_apb.shadow.zone_mask = 'b0101;
  sta_commit_case("two zones, the second at S = 0", 1, 1 << CAUSE_ZONE_ORDER);
  sta_commit_base(mask);
  u_apb.bf_code_raw(0, u_apb.code_word(1, 0, 13, 2, 1, 1), 32'h5555_5555, 32'h5555_5555);
  sta_commit_case("CODED with INVERT", 1, 1 << CAUSE_CODE);
  sta_commit_base(mask);
  u_apb.bf_code_raw(0, u_apb.code_word(1, 0, 0, 2, 1), 32'h5555_5555, 32'h5555_5555);
  sta_commit_case("CODED with no chips", 1, 1 << CAUSE_CODE);
  sta_commit_base(mask);
  set_doppler(4, 0, 1, 0, taps);
  sta_commit_case("DOPPLER on an RF line", 1, 1 << CAUSE_DOPPLER);
  sta_commit_base(mask);
  u_apb.bf_line(256, 4'b0001, 0, 0, 0, MODE_IQ, 3, 16'h2000);
  sta_commit_case("decimation code 3", 0, 1 << CAUSE_MODE);
  sta_commit_base(sta_random_mask(3));
  sta_commit_case("legal again", 0);
endtask

// ---------------------------------------------------------------------------
// Random STA sets
// ---------------------------------------------------------------------------
// Legal geometry with S_t + S_r at most 3,536 on every pair, or rings pushed
// past it
task automatic sta_random_rings(bit far_field, int samples);
  for (int r = 0; r < NUM_RINGS; r++) begin
    longint rho_sq, sag;
    random_geometry(r, rho_sq, sag);
    if (far_field && $urandom_range(1)) begin
      rho_sq = RHO_SQ_MIN + longint'($urandom_range(RHO_SQ_MIN));
      sag    = 1800 + longint'($urandom_range(400));
    end
    u_apb.bf_ring(r, rho_sq, sag, ($urandom_range(4) == 0) ? LINE_MAX - 1 :
                  $urandom_range(samples / 2), $urandom_range(samples / 4));
  end
endtask

// Set i transmits from i % NUM_RINGS + 1 rings, so the mask sizes are all
// met within NUM_RINGS sets.
task automatic test_sta_random();
  int sets = NUM_RINGS;
  bit stop = 0;
  void'($value$plusargs("sta_sets=%d", sets));
  u_apb.idle_max = 3;
  for (int i = 0; i < sets; i++) begin
    int samples = random_samples(64, ($urandom_range(3) == 0) ? 1536 : 512);
    int mode = $urandom_range(1);
    int mask = sta_random_mask(i % NUM_RINGS + 1);
    bit far_field = $urandom_range(2) == 0;
    int first_line;
    load_banks(1);
    load_patterns();
    sta_random_rings(far_field, samples);
    random_deskew();
    sta_line(samples, $urandom_range(ZONES - 1), $urandom_range(PATTERNS - 1), mask,
             $urandom_range(3), $urandom_range(400), $urandom_range(12), $urandom_range(12), mode,
             (mode == MODE_IQ) ? $urandom_range(DECIM_8) : DECIM_2, $urandom_range(16'hFFFF));
    scan_table(8, 4, 32, 0);
    commit_now();
    set_reverse_distance(3);
    source_random();
    sta_pin_clear();
    first_line = fired_log.size();

    u_sink.ready_percent = 30 + $urandom_range(70);
    stop = 0;
    set_scan(1);
    fork
      apb_traffic(stop);
      begin
        run_lines(2, 4, 0, 3);
        u_sink.stall($urandom_range(2000));
        run_lines(2, 4, 0, 3);
        stop = 1;
      end
    join
    wait_records();
    set_scan(0);
    for (int j = first_line; j < fired_log.size(); j++) sta_check_header("random set", fired_log[j]);
  end
  u_sink.ready_percent = 100;
  u_apb.idle_max = 0;
  check(lines_checked + drops_checked >= 4 * sets, $sformatf(
        "%0d records checked for %0d STA sets", lines_checked + drops_checked, sets));
endtask

// ---------------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------------
`TB_TEST("sta_point_targets", test_sta_point_targets())
`TB_TEST("sta_sparse_masks", test_sta_sparse_masks())
`TB_TEST("sta_iq", test_sta_iq())
`TB_TEST("sta_window_edge", test_sta_window_edge())
`TB_TEST("sta_far_field", test_sta_far_field())
`TB_TEST("sta_near_hold", test_sta_near_hold())
`TB_TEST("sta_saturation", test_sta_saturation())
`TB_TEST("sta_full_scale", test_sta_full_scale())
`TB_TEST("sta_alternate", test_sta_alternate())
`TB_TEST("sta_stall_drop", test_sta_stall_drop())
`TB_TEST("sta_reset", test_sta_reset())
`TB_TEST("sta_refused", test_sta_refused())
`TB_TEST("sta_commit", test_sta_commit())
`TB_TEST("sta_random", test_sta_random())

function automatic bit known_sta_test(string name);
  string names[] = '{
      "sta_point_targets",
      "sta_sparse_masks",
      "sta_iq",
      "sta_window_edge",
      "sta_far_field",
      "sta_near_hold",
      "sta_saturation",
      "sta_full_scale",
      "sta_alternate",
      "sta_stall_drop",
      "sta_reset",
      "sta_refused",
      "sta_commit",
      "sta_random"
  };
  foreach (names[i]) if (names[i] == name) return 1;
  return 0;
endfunction

// =============================================================================
// tb_tests_coded.svh : directed tests of coded lines
// =============================================================================

// ---------------------------------------------------------------------------
// Shared steps
// ---------------------------------------------------------------------------
// echoes of the front end end this far from their centre, in samples
localparam real CODED_PULSE_SPAN = 12.0;
localparam int CODED_FULL_SCALE = (1 << (BEAM_W - 1)) - 1;

// acquisition index that ring r focuses on at beam sample k, from the shadow set
function automatic longint coded_tap_index(int ring, longint k);
  return focus_delay(u_apb.shadow.rho_sq[ring], u_apb.shadow.sag[ring], k) >>> 4;
endfunction

function automatic real coded_arrival(int ring, real depth);
  real rho = $sqrt(real'(u_apb.shadow.rho_sq[ring]) / 256.0);
  real sag_value = real'(u_apb.shadow.sag[ring]) / 16.0;
  return u_front_end.arrival(depth, rho, sag_value);
endfunction

// echo pulse of one on-sample, as the front end draws it
function automatic real coded_pulse(real offset);
  real width = u_front_end.pulse_width;
  real phase = 2.0 * 3.14159265358979 * u_front_end.pulse_freq * offset;
  real envelope = $exp(-(offset / width) * (offset / width));
  if (offset < -CODED_PULSE_SPAN || offset > CODED_PULSE_SPAN) return 0.0;
  return envelope * $cos(phase);
endfunction

function automatic longint coded_magnitude(longint value);
  return (value < 0) ? -value : value;
endfunction

// largest magnitude of the kept payload words low .. high and its sample
function automatic longint coded_peak(longint words[], int low, int high, output int where);
  longint best = -1;
  where = -1;
  for (int k = low; k <= high; k++) begin
    if (k < 0 || k >= words.size()) continue;
    if (coded_magnitude(words[k]) > best) begin
      best  = coded_magnitude(words[k]);
      where = k;
    end
  end
  return best;
endfunction

// Smallest output shift that keeps one shot inside `limit` for any beam sample,
// with the rounding of the chip filter and of the shift.
function automatic int coded_shift(int filter[CHIP_TAPS], int code[CHIPS_MAX], int chips,
                                   longint limit);
  longint filter_sum = 0;
  longint code_sum = 0;
  longint bound;
  int shift = 0;
  foreach (filter[t]) filter_sum += coded_magnitude(filter[t]);
  for (int j = 0; j < chips; j++) code_sum += coded_magnitude(code[j]);
  bound = code_sum * ((filter_sum * (longint'(1) << (BEAM_W - 1)) + (1 << 14)) / (1 << 15) + 1);
  while (shift < 15) begin
    longint half = (shift > 0) ? longint'(1) << (shift - 1) : 0;
    if (((bound + half) >>> shift) <= limit) break;
    shift++;
  end
  return shift;
endfunction

// filter matched to one echo pulse, centred on tap 7
function automatic void coded_pulse_filter(output int filter[CHIP_TAPS]);
  foreach (filter[t]) filter[t] = int'($floor(32767.0 * coded_pulse(real'(t - CHIP_CENTRE)) + 0.5));
endfunction

task automatic coded_zone(int zone, int pattern, int start_depth, int blend_len, int rx_origin,
                          int first, int last);
  int delays[MAX_RINGS];
  foreach (delays[r]) delays[r] = rx_origin + $urandom_range(last, first);
  u_apb.bf_zone(zone, delays, pattern, start_depth, blend_len, rx_origin);
endtask

function automatic tb_firing coded_firing_copy(tb_firing firing);
  tb_firing twin = new();
  twin.zone            = firing.zone;
  twin.end_sample      = firing.end_sample;
  twin.prev_end        = firing.prev_end;
  twin.out_words       = firing.out_words;
  twin.beam_words      = firing.beam_words;
  twin.coded           = firing.coded;
  twin.shot_b          = firing.shot_b;
  twin.first_zone      = firing.first_zone;
  twin.t0_cycle        = firing.t0_cycle;
  twin.last_word_cycle = firing.last_word_cycle;
  return twin;
endfunction

// The line is computed again from the pin history, which must reproduce the
// record, so that the flags read next belong to the same data.
function automatic bit coded_recompute(string what, tb_line line, longint words[],
                                       ref longint out[]);
  int differ = 0;
  model.line_samples(line, out, 0);
  foreach (out[k]) if (k < words.size() && out[k] != words[k]) differ++;
  check(differ == 0 && words.size() == out.size(), $sformatf(
        "%s: line %0d computed again differs from its record in %0d samples",
        what,
        line.number,
        differ
        ));
  return differ == 0;
endfunction

// ---------------------------------------------------------------------------
// Blanking of patterns longer than 64 samples
// ---------------------------------------------------------------------------
// 100 mod 64 and 72 mod 64 lie inside the chip or window, 127 is the largest
// length the field holds and 65 is one past the limit
localparam int BLANK_LENGTHS[4] = '{100, 127, 72, 65};

task automatic blank_patterns();
  for (int i = 0; i < 4; i++) begin
    int code[PATTERN_LEN_MAX];
    foreach (code[s]) begin
      int pick = $urandom_range(2);
      code[s] = (pick == 0) ? PULSE_OFF : (pick == 1) ? PULSE_POS : PULSE_NEG;
    end
    code[0] = PULSE_POS;
    u_apb.bf_pattern(i + 1, BLANK_LENGTHS[i], code);
  end
endtask

task automatic blank_read_lengths(string what);
  for (int i = 0; i < 4; i++)
    u_apb.read_check(TBL_PATTERN + 16'(PATTERN_STRIDE * (i + 1)) + 16'(PATTERN_LENGTH),
                     32'(BLANK_LENGTHS[i]));
endtask

// Ring 0 sits on the axis, so its beam sample k reads acquisition k - 3 to k + 4.
// Every edge of the limited window, and the edges that the stored length or
// the length modulo 64 would give, must fall where the zone reaches the line.
function automatic void blank_edges_seen(string what, int zone, int first_seen, int end_seen);
  tb_config cfg = u_apb.shadow;
  int start = cfg.tx_delay[zone][0] - cfg.rx_origin[zone];
  int length = cfg.length[cfg.pattern[zone]];
  int limited = cfg.coded[zone] ? cfg.code_span(zone) : ((length > 64) ? 64 : length);
  int edges[4];
  edges[0] = start;
  edges[1] = start + limited + cfg.blank_guard;
  edges[2] = start + length + cfg.blank_guard;
  edges[3] = start + (length % 64) + cfg.blank_guard;
  check(cfg.rho_sq[0] == 0 && cfg.sag[0] == 0, $sformatf("%s: ring 0 off the axis", what));
  foreach (edges[e])
  check(edges[e] >= first_seen + 4 && edges[e] <= end_seen - 4, $sformatf(
        "%s: blanking edge %0d of zone %0d at %0d outside %0d .. %0d",
        what,
        e,
        zone,
        edges[e],
        first_seen + 4,
        end_seen - 4
        ));
endfunction

task automatic blank_lines(string what, int coded_mask, int lines = 2);
  code_lines(lines);
  check_masks(what, coded_mask, 0, lines);
  clear_seen();
  keep_seen = 1;
endtask

task automatic blank_code(int zone, int chips, int chip_len, bit barker);
  int code  [CHIPS_MAX];
  int filter[CHIP_TAPS];
  if (barker) barker_code(code);
  else random_code(chips, code);
  random_chip_filter(2000, filter);
  u_apb.bf_code(zone, 1, 0, chips, chip_len, coded_shift(filter, code, chips, CODED_FULL_SCALE),
                code, code, filter);
endtask

task automatic test_blank_long();
  int samples = 384;
  load_banks(1);
  gentle_rings(0);
  random_deskew();
  blank_patterns();
  blank_read_lengths("written");
  scan_table(8, 4, 16, 0);
  for (int z = 0; z < ZONES; z++) clear_code(z);
  source_random();
  keep_seen = 1;

  // plain zones of 100 and 127 samples
  for (int p = 1; p <= 2; p++) begin
    coded_zone(0, p, 0, 0, $urandom_range(40), 100, 140);
    u_apb.bf_line(samples, 4'b0001, 0, $urandom_range(8), $urandom_range(8));
    commit_now();
    blank_edges_seen($sformatf("plain length %0d", BLANK_LENGTHS[p-1]), 0, 0, samples);
    blank_lines($sformatf("plain zone of length %0d", BLANK_LENGTHS[p-1]), 0);
  end

  // coded zones of 127 and 72 samples, codes shorter than 64
  coded_zone(0, 2, 0, 0, $urandom_range(40), 100, 140);
  blank_code(0, 13, 2, 1);
  u_apb.bf_line(samples, 4'b0001, 0, $urandom_range(8), $urandom_range(8));
  commit_now();
  blank_edges_seen("coded length 127", 0, 0, samples);
  blank_lines("Barker zone of pattern length 127", 4'b0001);

  coded_zone(0, 3, 0, 0, $urandom_range(40), 100, 140);
  blank_code(0, 3, 16, 0);
  commit_now();
  blank_edges_seen("coded length 72", 0, 0, samples);
  blank_lines("16-sample chips of pattern length 72", 4'b0001);

  // plain zone of 65 ahead of a coded zone of 100
  clear_code(0);
  coded_zone(0, 4, 0, 0, $urandom_range(20), 40, 50);
  coded_zone(2, 1, 128, 32, $urandom_range(40), 200, 230);
  blank_code(2, 5, 3, 0);
  u_apb.bf_line(samples, 4'b0101, 0, $urandom_range(8), $urandom_range(4));
  commit_now();
  blank_edges_seen("plain length 65", 0, 0, 160);
  blank_edges_seen("coded length 100", 2, 129, samples);
  blank_lines("plain 65 then coded 100", 4'b0100);
  clear_code(2);

  blank_echoes(samples);
  blank_read_lengths("after the lines");
  clear_seen();
endtask

// Ring r's window of the plain zone of length 100 ends where the echo of depth
// 300 arrives. A scatterer 40 samples shallower lies inside the window on every
// ring and one 20 samples deeper lies past it, inside the stored length.
task automatic blank_echoes(int samples);
  real edge_depth = 300.0;
  real hidden = edge_depth - 40.0 + real'($urandom_range(15)) / 16.0;
  real visible = edge_depth + 20.0 + real'($urandom_range(15)) / 16.0;
  real amplitude = 500.0;
  int guard = $urandom_range(6);
  int rx_origin = $urandom_range(40);
  int delays[MAX_RINGS];
  real gain = 0.0;
  real expected;
  int where;
  longint peak;
  for (int r = 0; r < NUM_RINGS; r++)
    delays[r] = rx_origin + int'($floor(coded_arrival(r, edge_depth) + 0.5)) - 64 - guard;
  u_apb.bf_zone(0, delays, 1, 0, 0, rx_origin);
  u_apb.bf_line(samples, 4'b0001, 0, 0, guard);
  commit_now();

  // taps reach 4 samples either side of the focus
  for (int r = 0; r < NUM_RINGS; r++) begin
    real window_start = real'(delays[r] - rx_origin);
    real window_end = window_start + real'(64 + guard);
    real hidden_at = coded_arrival(r, hidden);
    real visible_at = coded_arrival(r, visible);
    bit  placed = hidden_at - CODED_PULSE_SPAN - 4.0 >= window_start;
    placed &= hidden_at + CODED_PULSE_SPAN + 4.0 < window_end;
    placed &= visible_at - 7.0 >= window_end && visible_at < window_end + 36.0;
    check(placed, $sformatf(
          "ring %0d: window %0.0f .. %0.0f, echoes at %0.2f and %0.2f",
          r,
          window_start,
          window_end,
          hidden_at,
          visible_at
          ));
  end

  // Every ring adds 8 g A at full weight for a bank of gain g, and the sampled
  // peak keeps at least 0.86 of the pulse.
  for (int b = 0; b < TAPS; b++) gain += real'(u_apb.shadow.coef[0][0][b]) / 32768.0;
  expected                = real'(NUM_RINGS) * 8.0 * gain * amplitude;
  u_front_end.random_data = 0;
  u_front_end.noise       = 4.0;
  clear_scatterers();
  add_scatterer(hidden, amplitude);
  add_scatterer(visible, amplitude);
  code_lines(2);
  foreach (seen_lines[i]) begin
    peak = coded_peak(seen_words[i], int'(visible) - 3, int'(visible) + 3, where);
    check(real'(peak) >= 0.4 * expected, $sformatf(
          "line %0d: echo at %0.2f past the 64-sample window peaks at |%0d|, expected near %0.0f",
          seen_lines[i].number,
          visible,
          peak,
          expected
          ));
    peak = coded_peak(seen_words[i], int'(hidden) - 6, int'(hidden) + 6, where);
    check(real'(peak) <= 0.05 * expected, $sformatf(
          "line %0d: blanked echo at %0.2f shows |%0d| at %0d",
          seen_lines[i].number,
          hidden,
          peak,
          where
          ));
  end
  check_masks("echoes around the window of a plain zone of length 100", 0, 0, 2);
  clear_scatterers();
  source_random();
endtask

// ---------------------------------------------------------------------------
// Saturation in the look-ahead words
// ---------------------------------------------------------------------------
// The two centre taps of every phase sit at full scale, so the focused sample
// is about 16 (x[n] + x[n + 1]). An echo of 1,900 drives it past 16 bits and
// one of 500 with noise of 3 stays below 16,200.
localparam real LOOKAHEAD_STRONG = 1900.0;
localparam real LOOKAHEAD_WEAK = 500.0;
localparam real LOOKAHEAD_NOISE = 3.0;

task automatic lookahead_banks(int loud_zone);
  int coef[PHASES][TAPS];
  for (int b = 0; b < BANKS; b++) begin
    if (b == loud_zone) foreach (coef[p, t]) coef[p][t] = (t == 3 || t == 4) ? 32767 : 0;
    else sinc_bank(coef, 0.6);
    u_apb.bf_load_fd(b, coef);
  end
endtask

// The ring sum cannot saturate (eight rings of 16 bits at full weight fit 18
// bits), so the other banks must keep every echo inside 16 bits as well.
function automatic void lookahead_quiet_banks(int loud_zone);
  for (int b = 0; b < BANKS; b++) begin
    real widest = 0.0;
    if (b == loud_zone) continue;
    for (int p = 0; p < PHASES; p++) begin
      real total = 0.0;
      for (int t = 0; t < TAPS; t++) total += real'(coded_magnitude(u_apb.shadow.coef[b][p][t]));
      if (total > widest) widest = total;
    end
    check(widest * (LOOKAHEAD_STRONG + LOOKAHEAD_NOISE + 1.0) / 2048.0 < 32767.0, $sformatf(
          "bank %0d can saturate on the strong echoes", b));
  end
endfunction

// first beam sample at which any ring's taps reach the echo of a depth
function automatic int lookahead_first_reach(real depth);
  int first = BEAM_MAX;
  for (int r = 0; r < NUM_RINGS; r++) begin
    real low = coded_arrival(r, depth) - CODED_PULSE_SPAN - 1.0;
    for (int k = 0; k < BEAM_MAX; k++) begin
      if (real'(coded_tap_index(r, k) + 4) >= low) begin
        if (k < first) first = k;
        break;
      end
    end
  end
  return first;
endfunction

// weak echoes spaced by 40 below `end_sample` and strong ones in its look-ahead
task automatic lookahead_scatterers(int end_sample);
  real depths[$];
  clear_scatterers();
  for (int depth = 40; depth <= end_sample - 40; depth += 40 + $urandom_range(20))
    add_scatterer(real'(depth) + real'($urandom_range(15)) / 16.0, LOOKAHEAD_WEAK);
  depths = '{real'(end_sample + 40), real'(end_sample + 120), real'(end_sample + 200)};
  foreach (depths[i]) begin
    real depth = depths[i] + real'($urandom_range(15)) / 16.0;
    int  first = lookahead_first_reach(depth);
    check(first >= end_sample && depth + 40.0 < real'(end_sample + COMP_LOOKAHEAD), $sformatf(
          "strong echo at %0.2f reached from beam sample %0d, zone ends at %0d",
          depth,
          first,
          end_sample
          ));
    add_scatterer(depth, LOOKAHEAD_STRONG);
  end
  u_front_end.random_data = 0;
  u_front_end.noise       = LOOKAHEAD_NOISE;
endtask

// Flags of the model for the beam samples below SPC O of every firing, which
// hold every output sample below E, and for all W beam words.
task automatic lookahead_model_flags(string what, tb_line line, longint words[], int loud_zone,
                                     bit expect_saturation);
  longint out[];
  if (!coded_recompute(what, line, words, out)) return;
  check(!model.flag_comp_sat, $sformatf("%s: line %0d saturates the compressor", what, line.number
        ));
  foreach (out[k])
    check(out[k] < CODED_FULL_SCALE && out[k] > -CODED_FULL_SCALE - 1, $sformatf(
          "%s: line %0d sample %0d at full scale (%0d)", what, line.number, k, out[k]));
  foreach (line.firings[j]) begin
    tb_firing firing = line.firings[j];
    tb_firing head = coded_firing_copy(firing);
    longint beam[];
    bit loud = expect_saturation && firing.coded && firing.zone == loud_zone;
    head.beam_words  = firing.out_words;
    model.flag_sat   = 0;
    model.flag_range = 0;
    model.beamform(line, head, beam, 0);
    check(!model.flag_sat && !model.flag_range, $sformatf(
          "%s: line %0d firing %0d (zone %0d) flags below beam sample %0d: saturation %0b range %0b",
          what,
          line.number,
          j,
          firing.zone,
          SPC * firing.out_words,
          model.flag_sat,
          model.flag_range
          ));
    model.flag_sat = 0;
    model.beamform(line, firing, beam, 0);
    check(model.flag_sat == loud, $sformatf(
          "%s: line %0d firing %0d (zone %0d, E %0d, %0d beam words) saturation %0b, expected %0b",
          what,
          line.number,
          j,
          firing.zone,
          firing.end_sample,
          firing.beam_words,
          model.flag_sat,
          loud
          ));
  end
endtask

task automatic lookahead_lines(string what, int loud_zone, bit expect_saturation, int coded_mask,
                               int paired_mask);
  int lines = 2;
  u_apb.write(REG_ERROR, 32'(1 << ERR_BITS) - 1);
  clear_seen();
  keep_seen = 1;
  code_lines(lines);
  check(seen_lines.size() == lines, $sformatf(
        "%s: %0d lines kept, expected %0d", what, seen_lines.size(), lines));
  foreach (seen_lines[i]) begin
    check(seen_trailer[i][9] == expect_saturation && seen_trailer[i][8] == 1'b0, $sformatf(
          "%s: line %0d trailer 0x%016h, expected saturation %0b and no delay-range flag",
          what,
          seen_lines[i].number,
          seen_trailer[i],
          expect_saturation
          ));
    lookahead_model_flags(what, seen_lines[i], seen_words[i], loud_zone, expect_saturation);
  end
  u_apb.read_check(REG_ERROR, 32'(expect_saturation) << ERR_SATURATION, 32'(1 << ERR_SATURATION));
  check_masks(what, coded_mask, paired_mask, lines);
  clear_seen();
endtask

task automatic test_lookahead_sat();
  int code_a[CHIPS_MAX], code_b[CHIPS_MAX];
  int filter  [CHIP_TAPS];
  int shift;
  int samples;
  load_patterns();
  gentle_rings(0);
  random_deskew();
  scan_table(8, 4, 16, 0);
  for (int z = 0; z < ZONES; z++) clear_code(z);
  coded_pulse_filter(filter);

  // one zone of 256, first uncoded and then Barker-coded
  samples = 256;
  lookahead_banks(0);
  lookahead_quiet_banks(0);
  coded_zone(0, 1 + $urandom_range(PATTERNS - 2), 0, 0, 100, 0, 40);
  u_apb.bf_line(samples, 4'b0001, 0, $urandom_range(8), 0);
  commit_now();
  lookahead_scatterers(samples);
  lookahead_lines("uncoded zone with echoes past its end", 0, 0, 0, 0);
  barker_code(code_a);
  shift = coded_shift(filter, code_a, 13, CODED_FULL_SCALE);
  u_apb.bf_code(0, 1, 0, 13, 4, shift, code_a, code_a, filter);
  commit_now();
  lookahead_lines("Barker zone with echoes in its look-ahead", 0, 1, 4'b0001, 0);

  // Golay pair on the middle zone of three, ending at 318 inside a word
  samples = 512;
  clear_code(0);
  lookahead_banks(1);
  lookahead_quiet_banks(1);
  coded_zone(0, 1 + $urandom_range(PATTERNS - 2), 0, 0, 40, 0, 40);
  coded_zone(1, 1 + $urandom_range(PATTERNS - 2), 128, 32, 100, 0, 40);
  coded_zone(2, 1 + $urandom_range(PATTERNS - 2), 300, 18, 60, 0, 40);
  golay_pair(8, code_a, code_b);
  shift = coded_shift(filter, code_a, 8, CODED_FULL_SCALE / 2);
  u_apb.bf_code(1, 1, 1, 8, 3, shift, code_a, code_b, filter);
  u_apb.bf_line(samples, 4'b0111, 0, $urandom_range(8), 0);
  commit_now();
  lookahead_scatterers(318);
  lookahead_lines("Golay pair ending at 318 with echoes in its look-ahead", 1, 1, 4'b0010, 4'b0010);

  clear_code(1);
  clear_scatterers();
  source_random();
endtask

// ---------------------------------------------------------------------------
// Compression peaks of point targets
// ---------------------------------------------------------------------------
// The chip is m equal on-samples, so the echo of chip j is the sum of m pulses
// and its acoustic centre lies (m - 1) / 2 after the chip's first sample.
task automatic point_pattern(int index, int on_samples);
  int code[PATTERN_LEN_MAX];
  foreach (code[i]) code[i] = (i < on_samples) ? PULSE_POS : PULSE_OFF;
  u_apb.bf_pattern(index, on_samples, code);
endtask

function automatic real point_chip(int on_samples, real offset);
  real value = 0.0;
  for (int i = 0; i < on_samples; i++) value += coded_pulse(offset - real'(i));
  return value;
endfunction

// filter matched to the chip as received, tap 7 on its acoustic centre
function automatic void point_filter(int on_samples, output int filter[CHIP_TAPS]);
  int centre = (on_samples - 1) / 2;
  real chip[CHIP_TAPS];
  real largest = 0.0;
  foreach (chip[t]) begin
    chip[t] = point_chip(on_samples, real'(t - CHIP_CENTRE + centre));
    if (chip[t] > largest) largest = chip[t];
    if (-chip[t] > largest) largest = -chip[t];
  end
  foreach (filter[t]) filter[t] = int'($floor(32767.0 * chip[t] / largest + 0.5));
endfunction

// Largest delay error of a bank's phases at frequency f. Phase p reads
// sum c[t] x[n + t - 3], which must stand for x at n + p / 16.
function automatic real point_delay_error(int bank, real freq);
  real pi = 3.14159265358979;
  real worst = 0.0;
  for (int p = 0; p < PHASES; p++) begin
    real re = 0.0;
    real im = 0.0;
    real error;
    for (int t = 0; t < TAPS; t++) begin
      real angle = 2.0 * pi * freq * real'(t - 3);
      re += real'(u_apb.shadow.coef[bank][p][t]) * $cos(angle);
      im += real'(u_apb.shadow.coef[bank][p][t]) * $sin(angle);
    end
    error = $atan2(im, re) / (2.0 * pi * freq) - real'(p) / 16.0;
    if (error < 0.0) error = -error;
    if (error > worst) worst = error;
  end
  return worst;
endfunction

// Ring r slows the receive law to (1 + cos theta) / 2 of the sample rate, so a
// chip centre `span` samples behind the depth lands span tan^2(theta / 2) late.
function automatic real point_stretch(real depth, real span);
  real worst = 0.0;
  for (int r = 0; r < NUM_RINGS; r++) begin
    real rho = $sqrt(real'(u_apb.shadow.rho_sq[r]) / 256.0);
    real axial = depth / 2.0 - real'(u_apb.shadow.sag[r]) / 16.0;
    real cosine = axial / $sqrt(rho * rho + axial * axial);
    real stretch = span * (1.0 - cosine) / (1.0 + cosine);
    longint weight = ramp_weight(
        longint'(depth), u_apb.shadow.join_depth[r], u_apb.shadow.ramp_len[r]
    );
    if (weight != 0 && stretch > worst) worst = stretch;
  end
  return worst;
endfunction

// The front end times every echo from the ring's first transmitted sample, and
// the filter puts tap 7 on the chip's acoustic centre, so the compressed peak
// of a scatterer at integer depth D is the sample D + (m - 1) / 2. Its error
// is bounded by the stretch of the last chip centre, the bank's delay error
// at the pulse frequency and 1/32 of rounding in the focus law. Half a sample
// is added for the peak search on the sample grid, and the sum must stay
// below one sample, so a peak one sample off always fails. Noise and the code's
// range sidelobes stay far below the main lobe, whose sign is positive.
task automatic point_line(string what, int code_a[CHIPS_MAX], int code_b[CHIPS_MAX], int chips,
                          bit paired, int on_samples, int chip_len, real depths[$], real amplitude);
  int filter[CHIP_TAPS];
  int centre = (on_samples - 1) / 2;
  real span = real'(centre + (chips - 1) * chip_len);
  real energy = 0.0;
  real gain = 0.0;
  real estimate;
  real delay_error;
  int shift = 0;
  point_pattern(1, on_samples);
  point_filter(on_samples, filter);

  // peak of every ring at full weight through bank 0 (8 g A per ring), the
  // filter and all chips of both shots added in phase
  foreach (filter[t])
    energy += real'(filter[t]) * point_chip(on_samples, real'(t - CHIP_CENTRE + centre)) / 32768.0;
  for (int t = 0; t < TAPS; t++) gain += real'(u_apb.shadow.coef[0][0][t]) / 32768.0;
  estimate = 8.0 * gain * real'(NUM_RINGS) * amplitude * energy * real'(chips) *
      (paired ? 2.0 : 1.0);
  while (shift < 15 && estimate / real'(longint'(1) << shift) > 0.35 * real'(CODED_FULL_SCALE))
    shift++;
  estimate = estimate / real'(longint'(1) << shift);
  u_apb.bf_code(0, 1, paired, chips, chip_len, shift, code_a, code_b, filter);
  commit_now();
  delay_error = point_delay_error(0, u_front_end.pulse_freq);

  clear_seen();
  keep_seen = 1;
  code_lines(2);
  check(seen_lines.size() == 2, $sformatf("%s: %0d lines kept, expected 2", what, seen_lines.size()
        ));
  foreach (seen_lines[i]) begin
    logic [63:0] trailer = seen_trailer[i];
    check(trailer[9:0] == 10'b0 && trailer[19:16] == 4'b0001 && trailer[23:20] == 4'(paired),
          $sformatf("%s: line %0d trailer 0x%016h", what, seen_lines[i].number, trailer));
    foreach (depths[d]) begin
      int expected = int'(depths[d]) + centre;
      real stretch = point_stretch(depths[d], span);
      real tolerance = 0.5 + stretch + delay_error + 1.0 / 32.0;
      int where;
      longint peak;
      bit on_depth;
      peak = coded_peak(seen_words[i], expected - 24, expected + 24, where);
      on_depth = where >= 0 && real'(coded_magnitude(where - expected)) <= tolerance;
      on_depth &= real'(peak) >= 0.5 * estimate && seen_words[i][where] > 0;
      check(
          tolerance < 1.0, $sformatf(
          "%s: peak tolerance %0.3f at depth %0.1f is a sample or more", what, tolerance, depths[d]
          ));
      check(on_depth, $sformatf(
            "%s: line %0d, scatterer at %0.1f peaks at %0d (%0d), expected %0d within %0.3f and near %0.0f",
            what,
            seen_lines[i].number,
            depths[d],
            where,
            (where >= 0) ? seen_words[i][where] : 0,
            expected,
            tolerance,
            estimate
            ));
    end
  end
  clear_seen();
endtask

task automatic test_coded_point_targets();
  int coef[PHASES][TAPS];
  int code_a[CHIPS_MAX], code_b[CHIPS_MAX];
  int delays[MAX_RINGS];
  real depths[$] = '{1200.0, 1800.0};
  real amplitude = 400.0;
  int samples = 2048;

  // ring 0 on the axis, the others flat and 64 to 72 samples off it
  sinc_bank(coef, 0.97);
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  for (int r = 0; r < NUM_RINGS; r++) begin
    real rho = (r == 0) ? 0.0 : 64.0 + 8.0 * real'(r - 1) / real'(NUM_RINGS - 2);
    u_apb.bf_ring(r, longint'($floor(rho * rho * 256.0 + 0.5)), 0, 0, 0);
    delays[r] = $urandom_range(40);
  end
  random_deskew();
  for (int z = 0; z < ZONES; z++) clear_code(z);
  u_apb.bf_zone(0, delays, 1, 0, 0, 64);
  u_apb.bf_line(samples, 4'b0001, 0, $urandom_range(8), 0);
  scan_table(8, 4, 16, 0);

  echo_transmit           = 1;
  u_front_end.random_data = 0;
  u_front_end.noise       = 2.0;
  clear_scatterers();
  foreach (depths[d]) add_scatterer(depths[d], amplitude);

  barker_code(code_a);
  point_line("Barker-13 of 4-sample chips", code_a, code_a, 13, 0, 3, 4, depths, amplitude);
  golay_pair(16, code_a, code_b);
  point_line("Golay-16 pair of 5-sample chips", code_a, code_b, 16, 1, 5, 5, depths, amplitude);

  echo_transmit = 0;
  clear_code(0);
  source_random();
endtask

// ---------------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------------
`TB_TEST("blank_long", test_blank_long())
`TB_TEST("lookahead_sat", test_lookahead_sat())
`TB_TEST("coded_point_targets", test_coded_point_targets())

function automatic bit known_coded_test(string name);
  string names[] = '{"blank_long", "lookahead_sat", "coded_point_targets"};
  foreach (names[i]) if (names[i] == name) return 1;
  return 0;
endfunction

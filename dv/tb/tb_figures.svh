// =============================================================================
// tb_figures.svh : measured-figure tests of tb_top
// =============================================================================

// ---------------------------------------------------------------------------
// Code sets
// ---------------------------------------------------------------------------
localparam int FIGURE_BARKER[13] = '{1, 1, 1, 1, 1, -1, -1, 1, 1, -1, 1, -1, 1};
localparam int FIGURE_FULL_SCALE = (1 << (BEAM_W - 1)) - 1;
localparam real FIGURE_PI = 3.14159265358979;

class figure_code;
  string name;
  bit    paired;
  int    chips;
  int    chip_len;
  int    shift;
  int    code_a  [CHIPS_MAX];
  int    code_b  [CHIPS_MAX];
  int    filter  [CHIP_TAPS];

  function new();
    name     = "none";
    paired   = 0;
    chips    = 1;
    chip_len = 1;
    shift    = 0;
    foreach (code_a[j]) begin
      code_a[j] = 0;
      code_b[j] = 0;
    end
    foreach (filter[t]) filter[t] = 0;
  endfunction

  function int abs_sum();
    int total = 0;
    for (int j = 0; j < chips; j++) total += (code_a[j] < 0) ? -code_a[j] : code_a[j];
    return total;
  endfunction
endclass

function automatic void figure_barker(figure_code code);
  code.name   = "barker13";
  code.paired = 0;
  code.chips  = 13;
  foreach (code.code_a[j]) code.code_a[j] = (j < 13) ? FIGURE_BARKER[j] : 0;
  foreach (code.code_b[j]) code.code_b[j] = 0;
endfunction

// pair of length 2^m, each step appends b to a and -b to a
function automatic void figure_golay(figure_code code, int length);
  int a[CHIPS_MAX];
  int b[CHIPS_MAX];
  int size = 1;
  foreach (a[j]) begin
    a[j] = 0;
    b[j] = 0;
  end
  a[0] = 1;
  b[0] = 1;
  while (size < length) begin
    for (int j = 0; j < size; j++) begin
      a[size+j] = b[j];
      b[size+j] = -b[j];
    end
    for (int j = 0; j < size; j++) b[j] = a[j];
    size *= 2;
  end
  code.name   = $sformatf("golay%0d", length);
  code.paired = 1;
  code.chips  = length;
  code.code_a = a;
  code.code_b = b;
endfunction

function automatic void figure_random(figure_code code, bit paired);
  code.name   = "random";
  code.paired = paired;
  code.chips  = $urandom_range(CHIPS_MAX, 1);
  foreach (code.code_a[j]) begin
    code.code_a[j] = (j < code.chips) ? int'($urandom_range(2)) - 1 : 0;
    code.code_b[j] = (j < code.chips && paired) ? int'($urandom_range(2)) - 1 : 0;
  end

  // chip 0 is never off, so the first pulser word of a firing is its T0
  code.code_a[0] = $urandom_range(1) ? 1 : -1;
  if (paired) code.code_b[0] = $urandom_range(1) ? 1 : -1;
endfunction

// echo pulse of the front end at offset t, in samples
function automatic real figure_pulse(real offset);
  real width = u_front_end.pulse_width;
  if (offset < -12.0 || offset > 12.0) return 0.0;
  return $cos(
      2.0 * FIGURE_PI * u_front_end.pulse_freq * offset
  ) * $exp(
      -(offset / width) * (offset / width)
  );
endfunction

// filter matched to one echo pulse, or a random, unit or box filter
function automatic void figure_filter(figure_code code, int kind);
  foreach (code.filter[t]) begin
    case (kind)
      0: code.filter[t] = int'($floor(32767.0 * figure_pulse(real'(t - CHIP_CENTRE)) + 0.5));
      1: code.filter[t] = int'($urandom_range(65535)) - 32768;
      2: code.filter[t] = (t == CHIP_CENTRE) ? 32767 : 0;
      default: code.filter[t] = (t >= CHIP_CENTRE && t < CHIP_CENTRE + code.chip_len) ? 16384 : 0;
    endcase
  end
endfunction

// Bound of one shot's compressed output for beam samples up to figure_beam_bound,
// through the code and chip filter taken as one kernel, with the rounding of f.
function automatic real figure_shot_bound(figure_code code, bit shot_b, real figure_beam_bound);
  real kernel = 0.0;
  for (int m = 0; m < (code.chips - 1) * code.chip_len + CHIP_TAPS; m++) begin
    longint tap = 0;
    for (int j = 0; j < code.chips; j++) begin
      int t = m - j * code.chip_len;
      int chip = shot_b ? code.code_b[j] : code.code_a[j];
      if (t >= 0 && t < CHIP_TAPS) tap += longint'(chip) * longint'(code.filter[t]);
    end
    kernel += (tap < 0) ? -real'(tap) : real'(tap);
  end
  return figure_beam_bound * kernel / 32768.0 + 0.5 * real'(code.abs_sum());
endfunction

// smallest shift that keeps the line, a pair's sum included, inside 18 bits
function automatic int figure_shift(figure_code code, real figure_beam_bound);
  real bound = figure_shot_bound(code, 0, figure_beam_bound);
  int  shift = 0;
  if (code.paired) bound += figure_shot_bound(code, 1, figure_beam_bound);
  while (shift < 15 && bound / real'(longint'(1) << shift) + 16.0 > real'(FIGURE_FULL_SCALE))
  shift++;
  return shift;
endfunction

// beam bound of an input of amplitude up to `amplitude` on every ring
function automatic real figure_beam_bound(int coef[PHASES][TAPS], real amplitude);
  real widest = 0.0;
  real ring_bound;
  for (int p = 0; p < PHASES; p++) begin
    real total = 0.0;
    for (int t = 0; t < TAPS; t++) total += (coef[p][t] < 0) ? -coef[p][t] : coef[p][t];
    if (total > widest) widest = total;
  end
  ring_bound = amplitude * widest / 2048.0 + 1.0;
  if (ring_bound > 32767.0) ring_bound = 32767.0;
  return real'(NUM_RINGS) * ring_bound / 2.0 + 1.0;
endfunction

task automatic figure_load(int zone, figure_code code);
  u_apb.bf_code(zone, 1, code.paired, code.chips, code.chip_len, code.shift, code.code_a,
                code.code_b, code.filter);
endtask

// ---------------------------------------------------------------------------
// Capture of single-zone lines for the float model
// ---------------------------------------------------------------------------
// Acquisitions are read from the pin history with the blanking of the zone,
// for every shot of the line's single zone. The scatterers of tb_top are
// written with the line when there are any. Without acquisitions only the
// firing times and the output are written.
task automatic figure_capture(string file_name, tb_line line, longint words[], real tone,
                              bit acquisitions = 1);
  tb_config cfg = line.cfg;
  int z = line.firings[0].zone;
  int count = line.firings[0].beam_words * SPC;
  int played = cfg.played_length(cfg.pattern[z]);
  int file = $fopen(file_name, "w");
  string text;
  if (file == 0) begin
    check(0, $sformatf("cannot open %s", file_name));
    return;
  end
  $fwrite(file, "{\n  \"build\": \"%s\",\n  \"rings\": %0d,\n  \"spc\": %0d,\n", build_name,
          NUM_RINGS, SPC);
  $fwrite(file, "  \"samples\": %0d,\n  \"acq_first\": %0d,\n", cfg.samples, ACQ_FIRST);
  if (tone >= 0.0)
    $fwrite(file, "  \"tone_freq\": %0.6f,\n  \"tone_amplitude\": %0.6f,\n", tone,
            u_front_end.tone_amplitude);
  if (scatter_depth.size() > 0) begin
    $fwrite(file, "  \"pulse_freq\": %0.6f,\n  \"pulse_width\": %0.6f,\n", u_front_end.pulse_freq,
            u_front_end.pulse_width);
    $fwrite(file, "  \"echo_transmit\": %0d,\n  \"two_way\": %0d,\n", echo_transmit,
            u_front_end.two_way);
    $fwrite(file, "  \"shot_motion\": %0.6f,\n", shot_motion);
    $fwrite(file, "  \"scatterers\": [%s],\n", figure_join_real(scatter_depth));
    $fwrite(file, "  \"amplitudes\": [%s],\n", figure_join_real(scatter_amp));
    $fwrite(file, "  \"harmonics\": [%s],\n", figure_join_real(scatter_harm));
    $fwrite(file, "  \"laterals\": [%s],\n", figure_join_real(scatter_lateral));
    $fwrite(file, "  \"axial_speeds\": [%s],\n", figure_join_exp(scatter_axial));
    $fwrite(file, "  \"lateral_speeds\": [%s],\n", figure_join_exp(scatter_drift));
  end
  $fwrite(file, "  \"mode\": %0d,\n  \"decim\": %0d,\n  \"nco\": %0d,\n", cfg.mode, cfg.decim,
          cfg.nco);
  if (cfg.doppler)
    $fwrite(file,
            "  \"doppler\": {\"ensemble\": %0d, \"gate\": %0d, \"wall\": %0d, \"pri\": %0d, \"taps\": [%0d, %0d, %0d, %0d]},\n",
            cfg.ensemble, cfg.gate, cfg.wall, cfg.pri, cfg.wall_tap[0], cfg.wall_tap[1],
            cfg.wall_tap[2], cfg.wall_tap[3]);
  if (cfg.compound)
    $fwrite(file,
            "  \"compound\": {\"looks\": %0d, \"pri\": %0d, \"w0\": %0d, \"w1\": %0d, \"shift\": %0d, \"rotate_off\": %0d},\n",
            cfg.ensemble, cfg.pri, cfg.window_start, cfg.window_end, cfg.compound_shift,
            cfg.rotate_off);
  if (cfg.bmode)
    $fwrite(file, "  \"bmode\": {\"slope\": %0d, \"floor\": %0d, \"gain\": [%s]},\n",
            cfg.bmode_slope, cfg.bmode_floor, figure_join_gain(cfg.gain));
  $fwrite(file, "  \"rho_sq\": [%s],\n  \"sag\": [%s],\n", join_ring(cfg.rho_sq), join_ring(cfg.sag
          ));
  $fwrite(file, "  \"join\": [%s],\n  \"ramp\": [%s],\n", join_ring_int(cfg.join_depth, 0),
          join_ring_int(cfg.ramp_len, 0));
  $fwrite(file, "  \"tx_delay\": [%s],\n  \"rx_origin\": %0d,\n  \"blank_guard\": %0d,\n",
          join_ring_int(cfg.tx_delay[z], 0), cfg.rx_origin[z], cfg.blank_guard);
  text = "";
  for (int i = 0; i < played; i++)
    text = {text, $sformatf("%0d%s", cfg.code[cfg.pattern[z]][i], (i < played - 1) ? ", " : "")};
  $fwrite(file, "  \"pattern\": [%s],\n", text);
  $fwrite(file, "  \"coef\": [\n");
  for (int p = 0; p < PHASES; p++) begin
    string row = "";
    for (int t = 0; t < TAPS; t++)
    row = {row, $sformatf("%0d%s", cfg.coef[z][p][t], (t < TAPS - 1) ? ", " : "")};
    $fwrite(file, "    [%s]%s\n", row, (p < PHASES - 1) ? "," : "");
  end
  $fwrite(file, "  ],\n  \"coded\": %0d,\n  \"paired\": %0d,\n  \"inverted\": %0d,\n",
          cfg.coded[z], cfg.paired[z], cfg.inverted[z]);
  $fwrite(file, "  \"sta\": %0d,\n  \"sta_mask\": %0d,\n  \"sta_shift\": %0d,\n", cfg.sta,
          cfg.sta_mask, cfg.sta_shift);
  $fwrite(file, "  \"chips\": %0d,\n  \"chip_len\": %0d,\n  \"shift\": %0d,\n", cfg.chips[z],
          cfg.chip_len[z], cfg.comp_shift[z]);
  $fwrite(file, "  \"code_a\": [%s],\n  \"code_b\": [%s],\n", figure_join(
          cfg.code_a[z], cfg.chips[z]), figure_join(cfg.code_b[z], cfg.chips[z]));
  $fwrite(file, "  \"filter\": [%s],\n", figure_join(cfg.chip_filter[z], CHIP_TAPS));
  $fwrite(file, "  \"beam_samples\": %0d,\n  \"shots\": [\n", count);
  foreach (line.firings[s]) begin
    tb_firing firing = line.firings[s];
    $fwrite(file, "    {\"t0_cycle\": %0d, \"member\": %0d, \"tx_ring\": %0d, \"acq\": [%s",
            firing.t0_cycle, firing.member, cfg.sta ? firing.tx_ring : -1,
            acquisitions ? "\n" : "");
    for (int r = 0; r < (acquisitions ? NUM_RINGS : 0); r++) begin
      // an STA firing blanks every ring over the window of its one pulse
      int blank_start = cfg.sta ? 0 : cfg.tx_delay[z][r];
      int blank_end = blank_start + cfg.blank_guard +
          (cfg.coded[z] ? cfg.chips[z] * cfg.chip_len[z] : played);
      $fwrite(file, "      [");
      for (int a = ACQ_FIRST; a < count + WIN_HIGH; a++) begin
        int relative = cfg.rx_origin[z] + a;
        int value = model.history.sample(r, SPC * firing.t0_cycle + relative + cfg.deskew[r]);
        if (relative >= blank_start && relative < blank_end) value = 0;
        $fwrite(file, "%0d%s", value, (a < count + WIN_HIGH - 1) ? ", " : "");
      end
      $fwrite(file, "]%s\n", (r < NUM_RINGS - 1) ? "," : "");
    end
    $fwrite(file, "%s]}%s\n", acquisitions ? "    " : "", (s < line.firings.size() - 1) ? "," : "");
  end
  $fwrite(file, "  ],\n  \"out\": [");
  foreach (words[i]) $fwrite(file, "%0d%s", words[i], (i < words.size() - 1) ? ", " : "");
  $fwrite(file, "]\n}\n");
  $fclose(file);
endtask

function automatic string figure_join(int values[CHIPS_MAX], int count);
  string text = "";
  for (int i = 0; i < count; i++)
  text = {text, $sformatf("%0d%s", values[i], (i < count - 1) ? ", " : "")};
  return text;
endfunction

function automatic string figure_join_gain(int values[GAIN_POINTS]);
  string text = "";
  foreach (values[j]) text = {text, $sformatf("%0d%s", values[j], (j < GAIN_POINTS - 1) ? ", " : "")};
  return text;
endfunction

function automatic string figure_join_real(real values[$]);
  string text = "";
  foreach (values[i])
  text = {text, $sformatf("%0.6f%s", values[i], (i < values.size() - 1) ? ", " : "")};
  return text;
endfunction

function automatic string figure_join_exp(real values[$]);
  string text = "";
  foreach (values[i])
  text = {text, $sformatf("%0.12e%s", values[i], (i < values.size() - 1) ? ", " : "")};
  return text;
endfunction

function automatic string figure_code_fields(figure_code code);
  return $sformatf(
      "\"paired\": %0d, \"chips\": %0d, \"chip_len\": %0d, \"shift\": %0d, \"code_a\": [%s], \"code_b\": [%s], \"filter\": [%s]",
      code.paired,
      code.chips,
      code.chip_len,
      code.shift,
      figure_join(
          code.code_a, code.chips
      ),
      figure_join(
          code.code_b, code.chips
      ),
      figure_join(
          code.filter, CHIP_TAPS
      )
  );
endfunction

// one line of a single zone, with its record kept and its trailer masks checked
task automatic figure_line(string what, int coded_mask, int paired_mask, int inverted_mask,
                           int firings, output tb_line line, output longint words[]);
  logic [63:0] trailer;
  int fired_before = fired_log.size();
  clear_seen();
  keep_seen = 1;
  set_scan(1);
  run_lines(1, 4);
  wait_records();
  set_scan(0);
  keep_seen = 0;
  line = null;
  check(seen_lines.size() == 1 && fired_log.size() == fired_before + 1, $sformatf(
        "%s: %0d records kept, %0d lines fired, expected 1",
        what,
        seen_lines.size(),
        fired_log.size() - fired_before
        ));
  if (seen_lines.size() != 1) return;
  line = seen_lines[0];
  words = seen_words[0];
  trailer = seen_trailer[0];
  check(trailer[9] == 1'b0, $sformatf("%s: saturation flag set, the set-up must avoid it", what));
  check(trailer[8] == 1'b0, $sformatf("%s: delay-range flag set", what));
  check(
      trailer[19:16] == 4'(coded_mask) && trailer[23:20] == 4'(paired_mask) &&
            trailer[27:24] == 4'(inverted_mask),
      $sformatf(
      "%s: trailer coded mask 0x%0h paired mask 0x%0h inverted mask 0x%0h, expected 0x%0h 0x%0h 0x%0h",
      what,
      trailer[19:16],
      trailer[23:20],
      trailer[27:24],
      coded_mask,
      paired_mask,
      inverted_mask
      ));
  check(line.firings.size() == firings, $sformatf(
        "%s: %0d firings in the line, expected %0d", what, line.firings.size(), firings));
endtask

// one line of a single coded zone
task automatic figure_coded_line(string what, figure_code code, output tb_line line,
                                 output longint words[]);
  int mask = u_apb.shadow.zone_mask;
  figure_line(what, mask, code.paired ? mask : 0, 0, code.paired ? 2 : 1, line, words);
endtask

// ---------------------------------------------------------------------------
// Accuracy of coded and paired lines
// ---------------------------------------------------------------------------
// 0.25 dB below full scale, and the lowest line peak accepted from a draw
localparam real FIGURE_FULL_TARGET = 0.971628 * real'(FIGURE_FULL_SCALE);
localparam real FIGURE_FULL_LOW = 0.9 * real'(FIGURE_FULL_SCALE);
localparam int FIGURE_FULL_DRAWS = 6;

// chip filter scaled to its largest tap at the top of the Q1.15 range
function automatic void figure_normalise(figure_code code);
  int peak = 0;
  foreach (code.filter[t]) begin
    int magnitude = (code.filter[t] < 0) ? -code.filter[t] : code.filter[t];
    if (magnitude > peak) peak = magnitude;
  end
  if (peak == 0) return;
  foreach (code.filter[t])
  code.filter[t] = int'($floor(real'(code.filter[t]) * 32767.0 / real'(peak) + 0.5));
endfunction

// Peak of the compressed line, largest peak of one shot's compressed samples
// and envelope peak, all before the shift, from the float model run on the
// captured acquisitions of a dry run.
task automatic figure_predict(string capture_name, output bit ok, output real line_peak,
                              output real shot_peak, output real envelope);
  string out_name = {capture_dir, "/", capture_name, ".predict"};
  int status;
  int file;
  int items = 0;
  line_peak = 0.0;
  shot_peak = 0.0;
  envelope = 0.0;
  status = $system(
      $sformatf(
          "python3 \"$ALB_ROOT/dv/model/float_das.py\" --predict \"%s/%s\" > \"%s\"",
          capture_dir,
          capture_name,
          out_name
      )
  );
  check(status == 0, $sformatf("float model prediction exit status %0d on %s", status, capture_name
        ));
  file = $fopen(out_name, "r");
  check(file != 0, $sformatf("cannot read %s", out_name));
  if (file != 0) begin
    items = $fscanf(file, "%f %f %f", line_peak, shot_peak, envelope);
    $fclose(file);
  end
  ok = status == 0 && items == 3 && line_peak > 0.0 && shot_peak > 0.0;
  check(ok, $sformatf(
        "%s: prediction %0.1f %0.1f %0.1f unreadable", capture_name, line_peak, shot_peak, envelope
        ));
endtask

// Tone phases held to the firing: every shot of a line, and of its dry run,
// acquires the same tone samples counted from its own T0. The phase of a
// later shot is set half-way between the acquisitions, where none is read.
// With a step, shot j acquires the tone turned back by j steps, as a target
// moving away by the same delay each shot.
task automatic figure_hold_phase(ref bit stop, input real phases[MAX_RINGS], input real step = 0.0);
  int seen = fired_log.size();
  tb_line line;
  while (!stop && fired_log.size() == seen) @(posedge clk);
  if (fired_log.size() == seen) return;
  line = fired_log[seen];
  foreach (line.firings[j]) begin
    tb_firing firing = line.firings[j];
    int origin = line.cfg.rx_origin[firing.zone];
    real turns = u_front_end.tone_freq * real'(SPC) * real'(firing.t0_cycle);
    if (j > 0) begin
      tb_firing previous = line.firings[j-1];
      longint last = (SPC * previous.t0_cycle + origin + SPC * previous.beam_words + WIN_HIGH) / SPC;
      longint first = (SPC * firing.t0_cycle + origin + ACQ_FIRST) / SPC;
      check(first - last > 8, $sformatf(
            "line %0d: shot %0d acquires %0d cycles after shot %0d",
            line.number,
            j,
            first - last,
            j - 1
            ));
      while (cycle < (last + first) / 2) @(posedge clk);
    end
    turns -= $floor(turns);
    for (int r = 0; r < NUM_RINGS; r++)
    u_front_end.tone_phase[r] = phases[r] - 2.0 * FIGURE_PI * turns - real'(j) * step;
  end
endtask

// One coded line with its tone phases held to the firings. Without a code
// the line is an STA line of the given number of firings.
task automatic figure_held_line(string what, figure_code code, real phases[MAX_RINGS],
                                output tb_line line, output longint words[],
                                input int sta_firings = 0);
  bit stop = 0;
  fork
    figure_hold_phase(stop, phases);
    begin
      if (code != null) figure_coded_line(what, code, line, words);
      else figure_sta_line(what, sta_firings, line, words);
      stop = 1;
    end
  join
endtask

// shift and chip-filter gain that put the predicted limit at the target
function automatic real figure_full_scale(figure_code code, real limit);
  real gain;
  code.shift = 0;
  while (code.shift < 15 && limit / real'(longint'(1) << (code.shift + 1)) >= FIGURE_FULL_TARGET)
  code.shift++;
  gain = FIGURE_FULL_TARGET * real'(longint'(1) << code.shift) / limit;
  if (gain > 1.0) gain = 1.0;
  foreach (code.filter[t]) code.filter[t] = int'($floor(real'(code.filter[t]) * gain + 0.5));
  return gain;
endfunction

// code, chip length and filter of a line, coded as in the accuracy plan
function automatic void figure_draw_code(figure_code code, int c, bit full_scale);
  case (c)
    0, 4: figure_barker(code);
    1, 5: figure_golay(code, 2 << $urandom_range(3));
    2: figure_random(code, 0);
    default: figure_random(code, 1);
  endcase
  code.chip_len = $urandom_range(CHIP_LEN_MAX, 1);
  figure_filter(code, full_scale ? 3 * $urandom_range(1) : $urandom_range(3));
  if (full_scale) figure_normalise(code);
endfunction

task automatic test_accuracy_coded();
  int full = 0;
  int geometries;
  int samples;
  int coef[PHASES][TAPS];
  real freqs[] = '{0.03, 0.1, 0.17, 0.23, 0.3};
  int codes = 6;
  int rx_origin = 400;
  int plan;
  int entries = 0;
  int captures = 0;
  int dry_runs = 0;
  int status;
  real bound;

  void'($value$plusargs("accuracy_full=%d", full));
  geometries = full ? 6 : 1;
  samples = full ? LINE_MAX : 512;

  sinc_bank(coef, 0.97);
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  load_patterns();
  for (int r = 0; r < NUM_RINGS; r++) begin
    u_apb.bf_deskew(r, 0);
    u_front_end.latency[r] = 0;
  end

  // The origin keeps the longest code and its guard clear of the pre-roll,
  // because a blanked sample is no tone.
  quiet_zone(0, 0, 0, rx_origin, 0);
  check(rx_origin + ACQ_FIRST >= 8 * (NUM_RINGS - 1) + CODE_SPAN_MAX,
        "acquisition of the accuracy zone reaches the blanking");
  u_apb.bf_line(samples, 1, 0, 0, 0);
  scan_table(8, 4, 16, 0);
  u_front_end.random_data = 0;
  u_front_end.noise = 0.0;
  u_front_end.tone_amplitude = 2040.0;
  clear_scatterers();
  bound = figure_beam_bound(coef, 2040.0);

  plan  = $fopen({capture_dir, "/accuracy_plan.json"}, "w");
  check(plan != 0, $sformatf("cannot open %s/accuracy_plan.json", capture_dir));
  if (plan == 0) return;
  $fwrite(plan, "{\n  \"kind\": \"coded\",\n  \"build\": \"%s\",\n  \"rings\": %0d,\n", build_name,
          NUM_RINGS);
  $fwrite(plan, "  \"spc\": %0d,\n  \"samples\": %0d,\n  \"seed\": %0d,\n", SPC, samples, seed);
  $fwrite(plan, "  \"geometries\": %0d,\n  \"codes\": %0d,\n  \"lines\": [", geometries, codes);

  for (int g = 0; g < geometries; g++) begin
    longint rho_sq[MAX_RINGS];
    longint sag[MAX_RINGS];
    int join_depth[MAX_RINGS];
    int ramp_len[MAX_RINGS];

    // every beam sample of the coded firing stays inside the delay window
    accuracy_geometry(samples + COMP_LOOKAHEAD, rho_sq, sag, join_depth, ramp_len);
    for (int c = 0; c < codes; c++) begin
      figure_code code = new();
      tb_line line;
      longint words[];
      real tone;
      string file_name = $sformatf("line_%s_%04d.json", build_name, captures);
      bit full_scale = c >= 4;
      bit found = !full_scale;
      real line_peak = 0.0;
      real shot_peak = 0.0;
      real envelope = 0.0;
      real limit = 0.0;
      real gain = 1.0;
      real phases[MAX_RINGS];

      // Near full scale each draw first runs as a dry run, whose captured
      // input the float model turns into the gain and shift of the line. A
      // draw whose line cannot reach the target, because the tone meets a
      // weak part of the code and filter or one shot of a pair peaks above
      // the pair, is drawn again.
      for (
          int draw = 0; draw < (full_scale ? FIGURE_FULL_DRAWS : 1) && (draw == 0 || !found); draw++
      ) begin
        figure_draw_code(code, c, full_scale);
        code.shift = figure_shift(code, bound);
        tone = freqs[$urandom_range(freqs.size()-1)];
        u_front_end.tone_freq = tone;
        for (int r = 0; r < NUM_RINGS; r++) begin
          phases[r] = 2.0 * FIGURE_PI * real'($urandom_range(65535)) / 65536.0;
          u_front_end.tone_phase[r] = phases[r];
        end
        if (full_scale) begin
          string dry_name = $sformatf("dry_%s_%04d.json", build_name, dry_runs++);
          bit ok;
          figure_load(0, code);
          commit_now();
          figure_held_line($sformatf("geometry %0d code %0d dry run %0d", g, c, draw), code, phases,
                           line, words);
          if (line == null) continue;
          figure_capture({capture_dir, "/", dry_name}, line, words, tone);
          figure_predict(dry_name, ok, line_peak, shot_peak, envelope);
          limit = (shot_peak > line_peak) ? shot_peak : line_peak;
          found = ok && limit >= FIGURE_FULL_TARGET &&
              line_peak * FIGURE_FULL_TARGET / limit >= FIGURE_FULL_LOW;
        end
      end
      check(found, $sformatf(
            "geometry %0d code %0d: no draw of %0d reaches full scale", g, c, FIGURE_FULL_DRAWS));
      if (!found) continue;
      if (full_scale) gain = figure_full_scale(code, limit);

      figure_load(0, code);
      commit_now();
      if (full_scale)
        figure_held_line($sformatf("geometry %0d code %0d", g, c), code, phases, line, words);
      else figure_coded_line($sformatf("geometry %0d code %0d", g, c), code, line, words);
      if (line == null) continue;
      figure_capture({capture_dir, "/", file_name}, line, words, tone);
      captures++;
      $fwrite(plan, "%s\n    {\"file\": \"%s\", \"geometry\": %0d, \"code\": %0d,",
              (entries > 0) ? "," : "", file_name, g, c);
      $fwrite(plan, " \"name\": \"%s\", \"tone\": %0.6f, %s,", code.name, tone, figure_code_fields(
              code));
      $fwrite(
          plan,
          " \"full_scale\": %0d, \"predicted_peak\": %0.3f, \"predicted_shot\": %0.3f, \"predicted_envelope\": %0.3f,",
          full_scale, line_peak * gain / real'(longint'(1) << code.shift),
          shot_peak * gain / real'(longint'(1) << code.shift),
          envelope * gain / real'(longint'(1) << code.shift));
      $fwrite(plan, " \"rho_sq\": [%s], \"sag\": [%s],", join_ring(rho_sq), join_ring(sag));
      $fwrite(plan, " \"join\": [%s], \"ramp\": [%s]}", join_ring_int(join_depth, 0),
              join_ring_int(ramp_len, 0));
      entries++;
    end
  end
  u_front_end.tone_amplitude = 0.0;
  $fwrite(plan, "\n  ]\n}\n");
  $fclose(plan);

  status = $system($sformatf("python3 \"$ALB_ROOT/dv/model/float_das.py\" \"%s\"", capture_dir));
  check(status == 0, $sformatf("float model exit status %0d on %s", status, capture_dir));
endtask

// ---------------------------------------------------------------------------
// Output latency of coded and uncoded last firings
// ---------------------------------------------------------------------------
// first beat of each record, and whether the stream was idle in the cycle before
bit     figure_stream_watch;
bit     figure_record_open;
bit     figure_valid_before;
longint figure_first_beat   [int];
bit     figure_first_idle   [int];

always @(negedge clk) begin
  if (!figure_stream_watch || rst_n !== 1'b1) begin
    figure_record_open  = 0;
    figure_valid_before = 0;
  end else begin
    if (tvalid === 1'b1 && !figure_record_open) begin
      figure_record_open = 1;
      figure_first_beat[int'(tdata[63:32])] = cycle;
      figure_first_idle[int'(tdata[63:32])] = !figure_valid_before;
    end
    if (tvalid === 1'b1 && tready === 1'b1 && tlast === 1'b1) figure_record_open = 0;
    figure_valid_before = tvalid === 1'b1;
  end
end

// zones of a short line, the last one coded or not, every chip 0 on
task automatic figure_zones(bit last_coded);
  int mask;
  int last;
  random_zones(64, $urandom_range(3, 1), mask);
  pulse_marker();
  for (int z = 0; z < ZONES; z++) if (mask[z]) last = z;
  for (int z = 0; z < ZONES; z++) begin
    figure_code code = new();
    bit coded = (z == last) ? last_coded : $urandom_range(1);
    figure_random(code, $urandom_range(1));
    code.chip_len = $urandom_range(CHIP_LEN_MAX, 1);
    code.shift = $urandom_range(15);
    figure_filter(code, 1);
    u_apb.bf_code(z, coded, code.paired, code.chips, code.chip_len, code.shift, code.code_a,
                  code.code_b, code.filter);
  end
  u_apb.bf_line(64, mask, 0, $urandom_range(8), $urandom_range(12));
  commit_now();
endtask

task automatic test_latency_coded(int lines);
  int chunk_size = 50;
  longint low[2][2], high[2][2];
  int counted[2][2];
  int busy_stream = 0;
  int lead = (BUILD == BUILD_LARGE) ? 80 : 144;
  int configs = 0;
  void'($value$plusargs("lines=%d", lines));
  watchdog_limit = 2_000_000 + 3000 * longint'(lines);
  base_setup(64, 1, 16, 2, 1);
  source_random();
  u_sink.ready_percent = 70;
  u_apb.idle_max = 3;
  u_pulser.on_cycles.delete();
  fired_log.delete();
  figure_first_beat.delete();
  figure_first_idle.delete();
  figure_stream_watch = 1;

  // a new code set every chunk, with traffic stopped while it is written
  for (int done = 0; done < lines; done += chunk_size) begin
    bit stop = 0;
    int chunk = (lines - done > chunk_size) ? chunk_size : lines - done;
    set_scan(0);
    figure_zones(configs % 2);
    configs++;
    set_scan(1);
    fork
      apb_traffic(stop);
      begin
        run_lines(chunk, 20 + $urandom_range(10), 1, 4);
        u_encoder.trim(64);
        glitch_burst();
        stop = 1;
      end
    join
  end
  wait_records();
  figure_stream_watch = 0;

  // transmit latency by direction, output latency by the last firing's code
  foreach (counted[i, j]) counted[i][j] = 0;
  foreach (fired_log[i]) begin
    tb_line line = fired_log[i];
    tb_firing last = line.firings[$];
    longint edge_cycle = line.decode_cycle - TX_TO_DECODE;
    longint t0 = observed_t0(line);
    longint origin = last.t0_cycle + line.cfg.rx_origin[last.zone] / SPC;
    longint value;
    int group;
    if (t0 < 0) begin
      check(0, $sformatf("line %0d: no pulse after encoder edge %0d", line.number, edge_cycle));
      break;
    end
    value = t0 - edge_cycle;
    check(value == TX_LATENCY, $sformatf(
          "line %0d (%s, %0d firings): encoder edge %0d to T0 %0d cycles, expected %0d",
          line.number,
          line.reverse ? "reverse" : "forward",
          line.firings.size(),
          edge_cycle,
          value,
          TX_LATENCY
          ));
    group = line.reverse;
    if (counted[0][group] == 0 || value < low[0][group]) low[0][group] = value;
    if (counted[0][group] == 0 || value > high[0][group]) high[0][group] = value;
    counted[0][group]++;

    if (!figure_first_beat.exists(line.number)) begin
      check(0, $sformatf("line %0d: no record seen on the stream", line.number));
      continue;
    end
    if (!figure_first_idle[line.number]) begin
      busy_stream++;
      continue;
    end
    value = figure_first_beat[line.number] - origin;
    group = last.coded;
    if (counted[1][group] == 0 || value < low[1][group]) low[1][group] = value;
    if (counted[1][group] == 0 || value > high[1][group]) high[1][group] = value;
    counted[1][group]++;
  end
  check(counted[0][0] > 0 && counted[0][1] > 0, "lines missing in one direction");
  check(counted[1][0] > 0 && counted[1][1] > 0,
        "lines missing with a coded or an uncoded last firing");
  for (int g = 0; g < 2; g++) begin
    check(counted[1][g] == 0 || low[1][g] == high[1][g], $sformatf(
          "output latency of a %s last firing varies, %0d..%0d cycles",
          g ? "coded" : "uncoded",
          low[1][g],
          high[1][g]
          ));
  end
  check(counted[1][0] == 0 || counted[1][1] == 0 || low[1][1] - low[1][0] == lead, $sformatf(
        "coded last firing %0d cycles later than uncoded, expected the compressor lead %0d",
        low[1][1] - low[1][0],
        lead
        ));
  $display(
      "tb_top latency_coded %s: %0d configurations, transmit forward %0d lines %0d..%0d cycles, reverse %0d lines %0d..%0d cycles",
      build_name, configs, counted[0][0], low[0][0], high[0][0], counted[0][1], low[0][1],
      high[0][1]);
  $display(
      "tb_top latency_coded %s: first record beat after C_T0 + floor(rx_origin / SPC) of the last firing, uncoded %0d lines %0d..%0d cycles, coded %0d lines %0d..%0d cycles, difference %0d (compressor lead %0d), %0d records behind a busy stream not timed",
      build_name, counted[1][0], low[1][0], high[1][0], counted[1][1], low[1][1], high[1][1],
      low[1][1] - low[1][0], lead, busy_stream);
  u_sink.ready_percent = 100;
  u_apb.idle_max = 0;
endtask

// ---------------------------------------------------------------------------
// Line rate of a coded line and of a coded pair line
// ---------------------------------------------------------------------------
// Cycles with STATUS.IN_FLIGHT set for one more line, the shortest period the
// block can follow
task automatic figure_busy_time(output longint busy);
  logic [31:0] status;
  longint rise = -1, fall = -1;
  fork
    begin
      u_encoder.hold(50);
      u_encoder.step(1);
    end
    begin
      while (fall < 0) begin
        u_apb.read(REG_STATUS, status);
        if (status[STATUS_IN_FLIGHT] && rise < 0) rise = cycle;
        if (!status[STATUS_IN_FLIGHT] && rise >= 0) fall = cycle;
      end
    end
  join
  wait_records();
  busy = fall - rise;
endtask

task automatic test_line_rate_coded();
  int lines = 16;
  void'($value$plusargs("lines=%d", lines));
  for (int kind = 0; kind < 2; kind++) begin
    figure_code code = new();
    int fired[2], dropped[2], overranged[2], refused[2];
    int model_fired[2], model_refused[2];
    longint busy = 0;
    int zone;
    int delays[MAX_RINGS];
    base_setup(4096, 1);
    pulse_marker();
    source_random();
    if (kind == 0) figure_barker(code);
    else figure_golay(code, 16);
    code.chip_len = 4;
    code.shift = 8;
    figure_filter(code, 1);
    for (int z = 0; z < ZONES; z++) if (u_apb.shadow.zone_mask[z]) zone = z;
    figure_load(zone, code);

    // the best rate, with no receive origin and no dead time
    for (int r = 0; r < MAX_RINGS; r++) delays[r] = u_apb.shadow.tx_delay[zone][r];
    u_apb.bf_zone(zone, delays, 1, 0, 0, 0);
    u_apb.bf_line(4096, 1 << zone, 0, 0, 0);
    scan_table(8, 1, 400, 0);
    commit_now();
    fired_log.delete();
    u_sink.ready_percent = 60;

    // forward from below the table, so that the scan arms going forward
    u_encoder.move_to(0, 4);
    u_encoder.move_to(7, 4);
    set_scan(1);
    u_encoder.hold(100);
    u_apb.bf_status(fired[0], dropped[0], overranged[0], refused[0]);
    model_fired[0]   = scan.count_fired;
    model_refused[0] = scan.count_refused;

    // one crossing every 2,000 cycles
    for (int i = 0; i < lines; i++) begin
      u_encoder.step(1);
      u_encoder.hold(2000 - 1);
    end
    wait_records();
    u_apb.bf_status(fired[1], dropped[1], overranged[1], refused[1]);
    model_fired[1]   = scan.count_fired;
    model_refused[1] = scan.count_refused;

    figure_busy_time(busy);
    check(
        fired[1] - fired[0] == model_fired[1] - model_fired[0], $sformatf(
        "%0d lines fired, the model fired %0d", fired[1] - fired[0], model_fired[1] - model_fired[0]
        ));
    check(refused[1] - refused[0] == model_refused[1] - model_refused[0], $sformatf(
          "%0d crossings refused, the model refused %0d",
          refused[1] - refused[0],
          model_refused[1] - model_refused[0]
          ));
    check(fired[1] - fired[0] + refused[1] - refused[0] == lines, $sformatf(
          "%0d crossings, %0d fired and %0d refused",
          lines,
          fired[1] - fired[0],
          refused[1] - refused[0]
          ));
    check(busy > 0, "no line in flight seen");
    $display(
        "tb_top line_rate_coded %s: %s %s %0dx%0d, rx_origin 0, dead time 0, %0d crossings at 32 kHz, %0d fired, %0d refused, %0d dropped, line in flight %0d cycles, best rate %0.1f kHz",
        build_name, code.name, code.paired ? "pair line" : "line", code.chips, code.chip_len,
        lines, fired[1] - fired[0], refused[1] - refused[0], dropped[1] - dropped[0], busy,
        64000.0 / real'(busy));
    set_scan(0);
    u_sink.ready_percent = 100;
  end
endtask

// ---------------------------------------------------------------------------
// Point-target sidelobes of Barker and Golay lines
// ---------------------------------------------------------------------------
// pattern of one positive sample, so that a chip is one transducer pulse
task automatic figure_single_pulse(int index);
  int code[PATTERN_LEN_MAX];
  foreach (code[i]) code[i] = (i == 0) ? PULSE_POS : PULSE_OFF;
  u_apb.bf_pattern(index, 1, code);
endtask

// Ring 0 sits on the axis and the others are flat up to 250 samples off it,
// so the outer rings see the widest angles the registers allow.
task automatic figure_wide_rings();
  for (int r = 0; r < NUM_RINGS; r++) begin
    real rho = (r == 0) ? 0.0 : 64.0 + 186.0 * real'(r - 1) / real'(NUM_RINGS - 2);
    u_apb.bf_ring(r, (r == 0) ? 0 : longint'(rho * rho * 256.0 + 0.5), 0, 0, 0);
    u_apb.bf_deskew(r, 0);
    u_front_end.latency[r] = 0;
  end
endtask

// Transmit delays that focus every ring on the axis at `depth`, with the
// acoustic origin at the receive origin. The delays are whole samples, so
// each ring's pulse reaches the focus up to half a sample off.
task automatic figure_focus(int zone, int pattern, real depth, int rx_origin, int start_depth = 0,
                            int blend_len = 0);
  int delays[MAX_RINGS];
  foreach (delays[r]) begin
    real rho = $sqrt(real'(u_apb.shadow.rho_sq[r]) / 256.0);
    real axial = depth / 2.0 - real'(u_apb.shadow.sag[r]) / 16.0;
    delays[r] = (r < NUM_RINGS) ?
        int'($floor(real'(rx_origin) + depth / 2.0 - $sqrt(rho * rho + axial * axial) + 0.5)) : 0;
    check(delays[r] >= 0 && delays[r] < (1 << TX_DELAY_W), $sformatf(
          "focus at %0.2f: ring %0d delay %0d outside the register", depth, r, delays[r]));
  end
  u_apb.bf_zone(zone, delays, pattern, start_depth, blend_len, rx_origin);
endtask

// echo of one chip as the zone's pattern sends it, at offset t in samples
function automatic real figure_chip_echo(int pattern, int chip_len, real offset);
  real value = 0.0;
  int  played = u_apb.shadow.played_length(pattern);
  for (int i = 0; i < played && i < chip_len; i++)
  value += real'(chip_value(u_apb.shadow.code[pattern][i])) * figure_pulse(offset - real'(i));
  return value;
endfunction

task automatic test_sidelobes();
  int coef[PHASES][TAPS];
  int chip_lengths[] = '{4, CHIP_LEN_MAX};
  real depths[] = '{1000.3125, 2000.5, 3000.75};
  real amplitude = 500.0;
  int rx_origin = 64;
  int plan;
  int entries = 0;
  int status;

  sinc_bank(coef, 0.97);
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  load_patterns();
  figure_single_pulse(1);
  figure_wide_rings();
  scan_table(8, 4, 16, 0);
  u_front_end.random_data = 0;
  u_front_end.noise = 0.0;
  u_front_end.tone_amplitude = 0.0;

  // the echoes follow the chips each shot sends, from every ring
  echo_transmit = 1;
  u_front_end.two_way = 1;

  plan = $fopen({capture_dir, "/sidelobes_plan.json"}, "w");
  check(plan != 0, $sformatf("cannot open %s/sidelobes_plan.json", capture_dir));
  if (plan == 0) return;
  $fwrite(plan, "{\n  \"build\": \"%s\",\n  \"rings\": %0d,\n  \"spc\": %0d,\n", build_name,
          NUM_RINGS, SPC);
  $fwrite(plan, "  \"seed\": %0d,\n  \"lines\": [", seed);

  // one line per code, chip length and depth, with the transmit focused there
  for (int kind = 0; kind < 2; kind++) begin
    foreach (chip_lengths[c]) begin
      foreach (depths[d]) begin
        figure_code code = new();
        tb_line line;
        longint words[];
        real peak;
        int samples = LINE_STEP * int'($ceil((depths[d] + 768.0) / real'(LINE_STEP)));
        string file_name = $sformatf("sidelobes_%s_%0d.json", build_name, entries);
        if (samples > LINE_MAX) samples = LINE_MAX;
        if (kind == 0) figure_barker(code);
        else figure_golay(code, 16);
        code.chip_len = chip_lengths[c];

        // filter matched to the echo of one chip as sent
        foreach (code.filter[t])
        code.filter[t] = int'($floor(
            32767.0 * figure_chip_echo(1, code.chip_len, real'(CHIP_CENTRE - t)) + 0.5
        ));

        // expected peak of the compressed line, about 40% of full scale
        peak = 0.0;
        for (int t = 0; t < CHIP_TAPS; t++)
        peak += real'(code.filter[t]) * figure_chip_echo(
            1, code.chip_len, real'(t - CHIP_CENTRE)
        ) / 32768.0;
        peak *= real'(NUM_RINGS) * amplitude * 16.0 * 0.97 / 2.0 * real'(code.abs_sum());
        if (code.paired) peak *= 2.0;
        code.shift = 0;
        while (peak / real'(longint'(1) << code.shift) > 0.4 * real'(FIGURE_FULL_SCALE))
          code.shift++;
        figure_load(0, code);
        figure_focus(0, 1, depths[d], rx_origin);
        u_apb.bf_line(samples, 1, 0, 0, 0);
        commit_now();
        clear_scatterers();
        add_scatterer(depths[d], amplitude);
        figure_coded_line($sformatf(
                          "%s chip length %0d depth %0.1f", code.name, code.chip_len, depths[d]),
                          code, line, words);
        if (line == null) continue;
        figure_capture({capture_dir, "/", file_name}, line, words, -1.0);
        $fwrite(plan, "%s\n    {\"file\": \"%s\", \"name\": \"%s\", \"paired\": %0d,",
                (entries > 0) ? "," : "", file_name, code.name, code.paired);
        $fwrite(plan, " \"chips\": %0d, \"chip_len\": %0d, \"shift\": %0d, \"samples\": %0d,",
                code.chips, code.chip_len, code.shift, samples);
        $fwrite(plan, " \"scatterers\": [%0.6f]}", depths[d]);
        entries++;
      end
    end
  end
  $fwrite(plan, "\n  ]\n}\n");
  $fclose(plan);
  clear_scatterers();
  echo_transmit = 0;
  u_front_end.two_way = 0;
  check(entries == 12, $sformatf("%0d sidelobe lines captured, expected 12", entries));

  status = $system($sformatf("python3 \"$ALB_ROOT/dv/model/sidelobes.py\" \"%s\"", capture_dir));
  check(status == 0, $sformatf("sidelobe figures exit status %0d on %s", status, capture_dir));
endtask

// ---------------------------------------------------------------------------
// Inverted pairs
// ---------------------------------------------------------------------------
// Transducer pulse of the harmonic runs. Its second harmonic, centred on
// 0.31 fs, falls inside the band of the harmonic-band FIR bank.
localparam real FIGURE_HARMONIC_FREQ = 0.155;
localparam real FIGURE_HARMONIC_WIDTH = 5.0;

// The harmonic-band bank has a tap magnitude sum of up to 2.33, so inputs
// below this bound never saturate the FIR.
localparam real FIGURE_HARMONIC_INPUT = 860.0;

// harmonic-band bank from its case file, copied beside the run
task automatic figure_harmonic_bank(output int coef[PHASES][TAPS]);
  string copy = {capture_dir, "/fir_harmonic_band.hex"};
  logic [COEF_W-1:0] words[PHASES*TAPS];
  int status;
  int nonzero = 0;
  foreach (words[i]) words[i] = 'x;
  status = $system($sformatf("cp \"$ALB_ROOT/dv/tests/cases/fir_harmonic_band.hex\" \"%s\"", copy));
  check(status == 0, $sformatf("cannot copy the harmonic-band bank to %s", copy));
  $readmemh(copy, words);
  foreach (coef[p, t]) begin
    logic [COEF_W-1:0] word = words[TAPS*p+t];
    check(!$isunknown(word), $sformatf("harmonic-band bank: phase %0d tap %0d not read", p, t));
    coef[p][t] = int'(sign_extend(longint'(word), COEF_W));
    if (coef[p][t] != 0) nonzero++;
  end
  check(nonzero > PHASES, $sformatf("harmonic-band bank: %0d non-zero taps", nonzero));
endtask

task automatic figure_harmonic_source();
  u_front_end.random_data = 0;
  u_front_end.noise = 0.0;
  u_front_end.tone_amplitude = 0.0;
  u_front_end.pulse_freq = FIGURE_HARMONIC_FREQ;
  u_front_end.pulse_width = FIGURE_HARMONIC_WIDTH;
  echo_transmit = 1;
  shot_motion = 0.0;
  clear_scatterers();
endtask

// Pattern with every code: positive, reserved (played as off), negative and
// off. The two pulses two samples apart add at the fundamental.
task automatic figure_short_pattern(int index, output int on_count);
  int code[PATTERN_LEN_MAX];
  foreach (code[i]) code[i] = PULSE_OFF;
  code[0]  = PULSE_POS;
  code[1]  = PULSE_RSVD;
  code[2]  = PULSE_NEG;
  on_count = 2;
  u_apb.bf_pattern(index, 4, code);
endtask

// Spaced point targets along the line, clear of each other's echoes. The
// harmonic amplitude grows with depth, as nonlinear propagation builds it up.
// A pattern of several on-samples can add their echoes, so the amplitude is
// shared out among them.
task automatic figure_targets(int samples, bit harmonic, int on_count);
  int count = samples / 128;
  clear_scatterers();
  for (int i = 0; i < count; i++) begin
    int  sixteenths = $urandom_range(15);
    real depth = 48.0 + real'(i) * real'(samples - 96) / real'(count) + real'(sixteenths) / 16.0;
    real amplitude = (300.0 + real'($urandom_range(280))) / real'(on_count);
    real growth = harmonic ? 0.1 + 0.3 * depth / real'(samples) : 0.0;
    check(real'(on_count) * amplitude + growth * amplitude <= FIGURE_HARMONIC_INPUT, $sformatf(
          "target %0d: echo peak up to %0.1f, above the input bound",
          i,
          real'(on_count) * amplitude + growth * amplitude
          ));
    add_scatterer(depth, amplitude, growth * amplitude);
  end
endtask

task automatic figure_write_geometry(int plan, longint rho_sq[MAX_RINGS], longint sag[MAX_RINGS],
                                     int join_depth[MAX_RINGS], int ramp_len[MAX_RINGS]);
  $fwrite(plan, " \"rho_sq\": [%s], \"sag\": [%s],", join_ring(rho_sq), join_ring(sag));
  $fwrite(plan, " \"join\": [%s], \"ramp\": [%s]}", join_ring_int(join_depth, 0), join_ring_int(
          ramp_len, 0));
endtask

// ---------------------------------------------------------------------------
// Accuracy of inverted lines in the harmonic band
// ---------------------------------------------------------------------------
task automatic test_accuracy_invert();
  int full = 0;
  int geometries;
  int samples;
  int coef[PHASES][TAPS];
  int zero_chips[CHIPS_MAX];
  int zero_filter[CHIP_TAPS];
  string targets[] = '{"harmonic", "linear"};
  int plan;
  int entries = 0;
  int captures = 0;
  int status;

  void'($value$plusargs("accuracy_full=%d", full));
  geometries = full ? 6 : 1;
  samples = full ? LINE_MAX : 512;
  foreach (zero_chips[j]) zero_chips[j] = 0;
  foreach (zero_filter[t]) zero_filter[t] = 0;

  figure_harmonic_bank(coef);
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  load_patterns();
  figure_single_pulse(1);
  random_deskew();
  figure_harmonic_source();
  u_apb.bf_code(0, 0, 0, 0, 0, 0, zero_chips, zero_chips, zero_filter, 1);
  u_apb.bf_line(samples, 1, 0, 0, $urandom_range(4));
  scan_table(8, 4, 16, 0);

  plan = $fopen({capture_dir, "/accuracy_plan.json"}, "w");
  check(plan != 0, $sformatf("cannot open %s/accuracy_plan.json", capture_dir));
  if (plan == 0) return;
  $fwrite(plan, "{\n  \"kind\": \"inverted\",\n  \"build\": \"%s\",\n  \"rings\": %0d,\n",
          build_name, NUM_RINGS);
  $fwrite(plan, "  \"spc\": %0d,\n  \"samples\": %0d,\n  \"seed\": %0d,\n", SPC, samples, seed);
  $fwrite(plan, "  \"bank\": \"fir_harmonic_band.hex\",\n");
  $fwrite(plan, "  \"geometries\": %0d,\n  \"targets\": %0d,\n  \"lines\": [", geometries,
          targets.size());

  for (int g = 0; g < geometries; g++) begin
    longint rho_sq[MAX_RINGS];
    longint sag[MAX_RINGS];
    int join_depth[MAX_RINGS];
    int ramp_len[MAX_RINGS];
    int delays[MAX_RINGS];
    int pattern = 1 + g % 2;
    int on_count = 1;
    accuracy_geometry(samples, rho_sq, sag, join_depth, ramp_len);
    if (pattern == 2) figure_short_pattern(2, on_count);
    foreach (delays[r]) delays[r] = 8 * r;
    u_apb.bf_zone(0, delays, pattern, 0, 0, 64);
    commit_now();

    foreach (targets[t]) begin
      tb_line line;
      longint words[];
      string file_name = $sformatf("line_%s_%04d.json", build_name, captures);
      figure_targets(samples, t == 0, on_count);
      figure_line($sformatf("geometry %0d %s target", g, targets[t]), 0, 0, 1, 2, line, words);
      if (line == null) continue;
      figure_capture({capture_dir, "/", file_name}, line, words, -1.0);
      captures++;
      $fwrite(plan, "%s\n    {\"file\": \"%s\", \"geometry\": %0d, \"target\": \"%s\",",
              (entries > 0) ? "," : "", file_name, g, targets[t]);
      $fwrite(plan, " \"pattern\": %0d,", pattern);
      figure_write_geometry(plan, rho_sq, sag, join_depth, ramp_len);
      entries++;
    end
  end
  $fwrite(plan, "\n  ]\n}\n");
  $fclose(plan);
  clear_scatterers();
  echo_transmit = 0;

  status = $system($sformatf("python3 \"$ALB_ROOT/dv/model/float_das.py\" \"%s\"", capture_dir));
  check(status == 0, $sformatf("float model exit status %0d on %s", status, capture_dir));
endtask

// ---------------------------------------------------------------------------
// Output latency with inverted zones
// ---------------------------------------------------------------------------
localparam int FIGURE_PLAIN = 0;
localparam int FIGURE_CODED = 1;
localparam int FIGURE_INVERTED = 2;

// Zones of a short line, each plain, coded or inverted, the last one of the
// given kind. An inverted zone may keep PAIR set, which has no effect.
task automatic figure_invert_zones(int last_kind);
  int mask;
  int last;
  random_zones(64, $urandom_range(3, 1), mask);
  pulse_marker();
  for (int z = 0; z < ZONES; z++) if (mask[z]) last = z;
  for (int z = 0; z < ZONES; z++) begin
    figure_code code = new();
    int kind = (z == last) ? last_kind : $urandom_range(2);
    figure_random(code, $urandom_range(1));
    code.chip_len = $urandom_range(CHIP_LEN_MAX, 1);
    code.shift = $urandom_range(15);
    figure_filter(code, 1);
    u_apb.bf_code(z, kind == FIGURE_CODED, code.paired, code.chips, code.chip_len, code.shift,
                  code.code_a, code.code_b, code.filter, kind == FIGURE_INVERTED);
  end
  u_apb.bf_line(64, mask, 0, $urandom_range(8), $urandom_range(12));
  commit_now();
endtask

// first active pulser word after a cycle, -1 if none
function automatic longint figure_first_on(longint after);
  int low = 0;
  int high = u_pulser.on_cycles.size();
  while (low < high) begin
    int middle = (low + high) / 2;
    if (u_pulser.on_cycles[middle] > after) high = middle;
    else low = middle + 1;
  end
  return (low < u_pulser.on_cycles.size()) ? u_pulser.on_cycles[low] : -1;
endfunction

// C_T0 of shot B after C_T0 of shot A, from the timing counts of the specification
function automatic longint figure_shot_gap(tb_config cfg, int zone);
  int end_sample = cfg.samples;
  for (int z = zone + 1; z < ZONES; z++) begin
    if (!cfg.zone_mask[z]) continue;
    end_sample = cfg.start_depth[z] + cfg.blend_len[z];
    if (end_sample > cfg.samples) end_sample = cfg.samples;
    break;
  end
  return cfg.rx_origin[zone] / SPC + (end_sample + SPC - 1) / SPC + cfg.dead_time +
      ((BUILD == BUILD_LARGE) ? 101 : 172);
endfunction

task automatic test_latency_invert(int lines);
  int chunk_size = 50;
  longint low[2][3], high[2][3];
  int counted[2][3];
  longint gap_low = 0, gap_high = 0;
  int gaps = 0;
  int busy_stream = 0;
  int lead = (BUILD == BUILD_LARGE) ? 80 : 144;
  int configs = 0;
  string kinds[] = '{"plain", "coded", "inverted"};
  bit stop;
  void'($value$plusargs("lines=%d", lines));
  watchdog_limit = 2_000_000 + 4000 * longint'(lines);
  base_setup(64, 1, 16, 2, 1);
  source_random();
  u_sink.ready_percent = 70;
  u_apb.idle_max = 3;
  u_pulser.on_cycles.delete();
  fired_log.delete();
  figure_first_beat.delete();
  figure_first_idle.delete();
  figure_stream_watch = 1;

  // a new zone set every chunk, with traffic stopped while it is written
  for (int done = 0; done < lines; done += chunk_size) begin
    int chunk = (lines - done > chunk_size) ? chunk_size : lines - done;
    stop = 0;
    set_scan(0);
    figure_invert_zones(configs % 3);
    configs++;
    set_scan(1);
    fork
      apb_traffic(stop);
      begin
        run_lines(chunk, 20 + $urandom_range(10), 1, 4);
        u_encoder.trim(64);
        glitch_burst();
        stop = 1;
      end
    join
  end
  wait_records();
  figure_stream_watch = 0;

  // transmit latency by direction, output latency by the kind of the last firing
  foreach (counted[i, j]) counted[i][j] = 0;
  foreach (fired_log[i]) begin
    tb_line line = fired_log[i];
    tb_firing first = line.firings[0];
    tb_firing last = line.firings[$];
    longint edge_cycle = line.decode_cycle - TX_TO_DECODE;
    longint t0 = observed_t0(line);
    longint origin = last.t0_cycle + line.cfg.rx_origin[last.zone] / SPC;
    longint value;
    int group;
    if (t0 < 0) begin
      check(0, $sformatf("line %0d: no pulse after encoder edge %0d", line.number, edge_cycle));
      break;
    end
    value = t0 - edge_cycle;
    check(value == TX_LATENCY, $sformatf(
          "line %0d (%s, %0d firings): encoder edge %0d to T0 %0d cycles, expected %0d",
          line.number,
          line.reverse ? "reverse" : "forward",
          line.firings.size(),
          edge_cycle,
          value,
          TX_LATENCY
          ));
    group = line.reverse;
    if (counted[0][group] == 0 || value < low[0][group]) low[0][group] = value;
    if (counted[0][group] == 0 || value > high[0][group]) high[0][group] = value;
    counted[0][group]++;

    // Shot B of an inverted first zone starts its pattern on ring 0, whose
    // delay is 0, after every ring of shot A has finished its 4 samples.
    if (line.cfg.inverted[first.zone]) begin
      longint shot_b = figure_first_on(t0 + (68 + 4) / SPC + 1);
      longint gap = shot_b - t0 - figure_shot_gap(line.cfg, first.zone);
      check(shot_b >= 0 && gap == 0, $sformatf(
            "line %0d: shot B of inverted zone %0d at cycle %0d, %0d cycles off the count",
            line.number,
            first.zone,
            shot_b,
            gap
            ));
      if (gaps == 0 || gap < gap_low) gap_low = gap;
      if (gaps == 0 || gap > gap_high) gap_high = gap;
      gaps++;
    end

    if (!figure_first_beat.exists(line.number)) begin
      check(0, $sformatf("line %0d: no record seen on the stream", line.number));
      continue;
    end
    if (!figure_first_idle[line.number]) begin
      busy_stream++;
      continue;
    end
    value = figure_first_beat[line.number] - origin;
    group = last.coded ? FIGURE_CODED : (line.cfg.inverted[last.zone] ? FIGURE_INVERTED :
        FIGURE_PLAIN);
    if (counted[1][group] == 0 || value < low[1][group]) low[1][group] = value;
    if (counted[1][group] == 0 || value > high[1][group]) high[1][group] = value;
    counted[1][group]++;
  end
  check(counted[0][0] > 0 && counted[0][1] > 0, "lines missing in one direction");
  foreach (kinds[g]) begin
    check(counted[1][g] > 0, $sformatf("no timed line with a %s last zone", kinds[g]));
    check(
        counted[1][g] == 0 || low[1][g] == high[1][g], $sformatf(
        "output latency of a %s last zone varies, %0d..%0d cycles", kinds[g], low[1][g], high[1][g]
        ));
  end
  check(gaps > 0, "no line with an inverted first zone");
  check(low[1][FIGURE_INVERTED] == low[1][FIGURE_PLAIN], $sformatf(
        "shot B of an inverted last zone %0d cycles, a plain last zone %0d cycles",
        low[1][FIGURE_INVERTED],
        low[1][FIGURE_PLAIN]
        ));
  check(low[1][FIGURE_CODED] - low[1][FIGURE_PLAIN] == lead, $sformatf(
        "coded last firing %0d cycles later than uncoded, expected the compressor lead %0d",
        low[1][FIGURE_CODED] - low[1][FIGURE_PLAIN],
        lead
        ));
  $display(
      "tb_top latency_invert %s: %0d configurations, transmit forward %0d lines %0d..%0d cycles, reverse %0d lines %0d..%0d cycles",
      build_name, configs, counted[0][0], low[0][0], high[0][0], counted[0][1], low[0][1],
      high[0][1]);
  $display(
      "tb_top latency_invert %s: first record beat after C_T0 + floor(rx_origin / SPC) of the last firing, plain %0d lines %0d..%0d cycles, inverted %0d lines %0d..%0d cycles, coded %0d lines %0d..%0d cycles, %0d records behind a busy stream not timed",
      build_name, counted[1][FIGURE_PLAIN], low[1][FIGURE_PLAIN], high[1][FIGURE_PLAIN],
      counted[1][FIGURE_INVERTED], low[1][FIGURE_INVERTED], high[1][FIGURE_INVERTED],
      counted[1][FIGURE_CODED], low[1][FIGURE_CODED], high[1][FIGURE_CODED], busy_stream);
  $display(
      "tb_top latency_invert %s: shot B after shot A of an inverted first zone, %0d lines, %0d..%0d cycles off floor(rx_origin / SPC) + O + LINE_DEAD_TIME + %0d",
      build_name, gaps, gap_low, gap_high, (BUILD == BUILD_LARGE) ? 101 : 172);
  u_sink.ready_percent = 100;
  u_apb.idle_max = 0;
endtask

// ---------------------------------------------------------------------------
// Line rate of a plain inverted line
// ---------------------------------------------------------------------------
task automatic test_line_rate_invert();
  int lines = 16;
  int fired[2], dropped[2], overranged[2], refused[2];
  int model_fired[2], model_refused[2];
  longint busy = 0;
  int zone;
  int delays[MAX_RINGS];
  int zero_chips[CHIPS_MAX];
  int zero_filter[CHIP_TAPS];
  void'($value$plusargs("lines=%d", lines));
  foreach (zero_chips[j]) zero_chips[j] = 0;
  foreach (zero_filter[t]) zero_filter[t] = 0;
  base_setup(4096, 1);
  pulse_marker();
  source_random();
  for (int z = 0; z < ZONES; z++) if (u_apb.shadow.zone_mask[z]) zone = z;
  u_apb.bf_code(zone, 0, 0, 0, 0, 0, zero_chips, zero_chips, zero_filter, 1);

  // the best rate, with no receive origin and no dead time
  for (int r = 0; r < MAX_RINGS; r++) delays[r] = u_apb.shadow.tx_delay[zone][r];
  u_apb.bf_zone(zone, delays, 1, 0, 0, 0);
  u_apb.bf_line(4096, 1 << zone, 0, 0, 0);
  scan_table(8, 1, 400, 0);
  commit_now();
  fired_log.delete();
  u_sink.ready_percent = 60;

  // forward from below the table, so that the scan arms going forward
  u_encoder.move_to(0, 4);
  u_encoder.move_to(7, 4);
  set_scan(1);
  u_encoder.hold(100);
  u_apb.bf_status(fired[0], dropped[0], overranged[0], refused[0]);
  model_fired[0]   = scan.count_fired;
  model_refused[0] = scan.count_refused;

  // one crossing every 2,000 cycles
  for (int i = 0; i < lines; i++) begin
    u_encoder.step(1);
    u_encoder.hold(2000 - 1);
  end
  wait_records();
  u_apb.bf_status(fired[1], dropped[1], overranged[1], refused[1]);
  model_fired[1]   = scan.count_fired;
  model_refused[1] = scan.count_refused;

  figure_busy_time(busy);
  check(fired_log.size() > 0 && fired_log[0].firings.size() == 2,
        "the inverted line fires no shot B");
  check(fired[1] - fired[0] == model_fired[1] - model_fired[0], $sformatf(
        "%0d lines fired, the model fired %0d", fired[1] - fired[0], model_fired[1] - model_fired[0]
        ));
  check(refused[1] - refused[0] == model_refused[1] - model_refused[0], $sformatf(
        "%0d crossings refused, the model refused %0d",
        refused[1] - refused[0],
        model_refused[1] - model_refused[0]
        ));
  check(fired[1] - fired[0] + refused[1] - refused[0] == lines, $sformatf(
        "%0d crossings, %0d fired and %0d refused",
        lines,
        fired[1] - fired[0],
        refused[1] - refused[0]
        ));
  check(busy > 0, "no line in flight seen");
  $display(
      "tb_top line_rate_invert %s: inverted pair line 4096 samples, rx_origin 0, dead time 0, %0d crossings at 32 kHz, %0d fired, %0d refused, %0d dropped, line in flight %0d cycles, best rate %0.1f kHz",
      build_name, lines, fired[1] - fired[0], refused[1] - refused[0], dropped[1] - dropped[0],
      busy, 64000.0 / real'(busy));
  set_scan(0);
  u_sink.ready_percent = 100;
endtask

// ---------------------------------------------------------------------------
// Harmonic figures of a point target
// ---------------------------------------------------------------------------
string figure_harmonic_entries[$];

// one line of the harmonic target, captured and entered in the plan
task automatic figure_harmonic_line(string kind, bit inverted, real depth, real amplitude,
                                    real harmonic, real lateral, real motion);
  tb_line line;
  longint words[];
  string file_name = $sformatf("harmonic_%s_%02d.json", build_name, figure_harmonic_entries.size());
  clear_scatterers();
  add_scatterer(depth, amplitude, harmonic, lateral);
  shot_motion = motion;
  u_apb.bf_invert(0, inverted);
  commit_now();
  figure_line($sformatf("%s line, lateral %0.3f motion %0.3f", kind, lateral, motion), 0, 0,
              inverted, inverted ? 2 : 1, line, words);
  if (line != null) figure_capture({capture_dir, "/", file_name}, line, words, -1.0);
  shot_motion = 0.0;
  if (line == null) return;
  figure_harmonic_entries.push_back($sformatf(
                                    "{\"file\": \"%s\", \"kind\": \"%s\", \"inverted\": %0d, \"lateral\": %0.6f, \"motion\": %0.6f, \"harmonic\": %0.6f}",
                                    file_name,
                                    kind,
                                    inverted,
                                    lateral,
                                    motion,
                                    harmonic
                                    ));
endtask

task automatic figure_harmonic_plan(real depth, real amplitude, int samples);
  int plan = $fopen({capture_dir, "/harmonic_plan.json"}, "w");
  check(plan != 0, $sformatf("cannot open %s/harmonic_plan.json", capture_dir));
  if (plan == 0) return;
  $fwrite(plan, "{\n  \"build\": \"%s\",\n  \"rings\": %0d,\n  \"spc\": %0d,\n", build_name,
          NUM_RINGS, SPC);
  $fwrite(plan, "  \"samples\": %0d,\n  \"seed\": %0d,\n  \"depth\": %0.6f,\n", samples, seed,
          depth);
  $fwrite(plan, "  \"amplitude\": %0.6f,\n  \"bank\": \"fir_harmonic_band.hex\",\n", amplitude);
  $fwrite(plan, "  \"lines\": [\n");
  foreach (figure_harmonic_entries[i])
    $fwrite(
        plan,
        "    %s%s\n",
        figure_harmonic_entries[i],
        (i < figure_harmonic_entries.size() - 1) ? "," : ""
    );
  $fwrite(plan, "  ]\n}\n");
  $fclose(plan);
endtask

task automatic test_harmonic();
  int coef[PHASES][TAPS];
  int samples = 2048;
  real depth = 1000.3125;
  real amplitude = 600.0;
  real harmonic = 60.0;
  real fractions[] = '{1.0 / 17.0, 1.0 / 8.0, 1.0 / 4.0};
  real width = 0.0;
  int status;
  int file;

  // wide rings, as in the sidelobe figures, with the transmit focused on the target
  figure_harmonic_bank(coef);
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  load_patterns();
  figure_single_pulse(1);
  figure_wide_rings();
  figure_focus(0, 1, depth, 64);
  u_apb.bf_line(samples, 1, 0, 0, 0);
  scan_table(8, 4, 16, 0);
  figure_harmonic_source();
  u_front_end.two_way = 1;
  figure_harmonic_entries.delete();

  // still target, one shot and both shots, then the lateral profile of one shot
  figure_harmonic_line("plain", 0, depth, amplitude, 0.0, 0.0, 0.0);
  figure_harmonic_line("linear", 1, depth, amplitude, 0.0, 0.0, 0.0);
  figure_harmonic_line("harmonic", 1, depth, amplitude, harmonic, 0.0, 0.0);
  for (int x = 1; x <= 16; x++)
    figure_harmonic_line("profile", 0, depth, amplitude, 0.0, 0.5 * real'(x), 0.0);
  figure_harmonic_plan(depth, amplitude, samples);

  // beam width from the profile, for the shifts between the shots
  status = $system(
      $sformatf(
          "python3 \"$ALB_ROOT/dv/model/harmonic.py\" width \"%s\" > \"%s/beam_width.txt\"",
          capture_dir,
          capture_dir
      )
  );
  check(status == 0, $sformatf("beam width exit status %0d on %s", status, capture_dir));
  file = $fopen({capture_dir, "/beam_width.txt"}, "r");
  if (file != 0) begin
    void'($fscanf(file, "%f", width));
    $fclose(file);
  end
  check(width > 0.0, $sformatf("no beam width read from %s/beam_width.txt", capture_dir));
  if (width <= 0.0) return;

  // motion between the shots, on the axis and on the flank of the beam
  foreach (fractions[f])
    figure_harmonic_line("motion", 1, depth, amplitude, 0.0, 0.0, fractions[f] * width);
  figure_harmonic_line("motion_harmonic", 1, depth, amplitude, harmonic, 0.0, width / 17.0);
  figure_harmonic_line("flank", 1, depth, amplitude, 0.0, width / 2.0, 0.0);
  foreach (fractions[f])
    figure_harmonic_line("flank_motion", 1, depth, amplitude, 0.0, width / 2.0,
                         fractions[f] * width);
  figure_harmonic_plan(depth, amplitude, samples);
  clear_scatterers();
  echo_transmit = 0;
  u_front_end.two_way = 0;

  status =
      $system($sformatf("python3 \"$ALB_ROOT/dv/model/harmonic.py\" report \"%s\"", capture_dir));
  check(status == 0, $sformatf("harmonic figures exit status %0d on %s", status, capture_dir));
endtask

// ---------------------------------------------------------------------------
// Doppler figures
// ---------------------------------------------------------------------------
localparam real FIGURE_DOPPLER_FREQ = 0.15;
localparam real FIGURE_DOPPLER_WIDTH = 4.0;
localparam int FIGURE_DOPPLER_MEMBERS = 8;

// axial velocities in units of the aliasing limit c PRF / (4 f0)
localparam real FIGURE_DOPPLER_SWEEP[14] = '{
    -1.5, -1.2, -0.9, -0.7, -0.5, -0.3, -0.1, 0.1, 0.3, 0.5, 0.7, 0.9, 1.2, 1.5
};

// lateral probe motion a PRI, in receive beam widths
localparam real FIGURE_DOPPLER_MOTION[4] = '{1.0 / 64.0, 1.0 / 17.0, 1.0 / 8.0, 1.0 / 4.0};
localparam int FIGURE_CLUTTER_COUNT = 12;
localparam int FIGURE_WALL_ONE = 1 << WALL_SHIFT;

string figure_doppler_entries[$];

// binomial high-pass [1, -1], [1, -2, 1] / 2, [1, -3, 3, -1] / 4 in Q2.14, [1] for K = 0
function automatic void figure_wall_taps(input int wall, output int taps[WALL_TAPS]);
  int scale = (wall <= 1) ? FIGURE_WALL_ONE : FIGURE_WALL_ONE >> (wall - 1);
  int choose = 1;
  foreach (taps[j]) taps[j] = 0;
  for (int j = 0; j <= wall; j++) begin
    taps[j] = ((j % 2) ? -choose : choose) * scale;
    choose = choose * (wall - j) / (j + 1);
  end
endfunction

// one line of the Doppler figures, captured and entered in the plan
task automatic figure_doppler_line(string kind, string fields);
  tb_line line;
  longint words[];
  string file_name = $sformatf("doppler_%s_%03d.json", build_name, figure_doppler_entries.size());
  figure_line($sformatf("%s line (%s)", kind, fields), 0, 0, 0, u_apb.shadow.members(), line,
              words);
  if (line == null) return;
  check(!line.pri_late && seen_trailer[0][10] == 1'b0, $sformatf(
        "%s line (%s): a member started late with T %0d", kind, fields, line.cfg.pri));
  figure_capture({capture_dir, "/", file_name}, line, words, -1.0);
  figure_doppler_entries.push_back($sformatf(
                                   "{\"file\": \"%s\", \"kind\": \"%s\", %s}",
                                   file_name,
                                   kind,
                                   fields
                                   ));
endtask

task automatic figure_doppler_plan(real depth, int samples);
  int plan = $fopen({capture_dir, "/doppler_plan.json"}, "w");
  check(plan != 0, $sformatf("cannot open %s/doppler_plan.json", capture_dir));
  if (plan == 0) return;
  $fwrite(plan, "{\n  \"build\": \"%s\",\n  \"rings\": %0d,\n  \"spc\": %0d,\n", build_name,
          NUM_RINGS, SPC);
  $fwrite(plan, "  \"samples\": %0d,\n  \"seed\": %0d,\n  \"depth\": %0.6f,\n", samples, seed,
          depth);
  $fwrite(plan, "  \"pulse_freq\": %0.6f,\n  \"lines\": [\n", FIGURE_DOPPLER_FREQ);
  foreach (figure_doppler_entries[i])
    $fwrite(plan, "    %s%s\n", figure_doppler_entries[i],
            (i < figure_doppler_entries.size() - 1) ? "," : "");
  $fwrite(plan, "  ]\n}\n");
  $fclose(plan);
endtask

task automatic test_doppler_figures();
  int coef[PHASES][TAPS];
  int samples = 1024;
  real depth = 800.3125;
  real amplitude = 600.0;
  int nco = int'($floor(FIGURE_DOPPLER_FREQ * 65536.0 + 0.5));
  int sweep_walls[] = '{0, 1};
  real clutter_depth[FIGURE_CLUTTER_COUNT];
  real clutter_lateral[FIGURE_CLUTTER_COUNT];
  real clutter_amp[FIGURE_CLUTTER_COUNT];
  real width = 0.0;
  int taps[WALL_TAPS];
  int pri;
  int status;
  int file;

  // wide rings focused on the target, and echoes of what every ring sent
  sinc_bank(coef, 0.97);
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  load_patterns();
  figure_single_pulse(1);
  figure_wide_rings();
  figure_focus(0, 1, depth, 96);
  scan_table(8, 4, 16, 0);
  u_front_end.random_data = 0;
  u_front_end.noise = 0.0;
  u_front_end.tone_amplitude = 0.0;
  u_front_end.pulse_freq = FIGURE_DOPPLER_FREQ;
  u_front_end.pulse_width = FIGURE_DOPPLER_WIDTH;
  echo_transmit = 1;
  u_front_end.two_way = 1;
  figure_doppler_entries.delete();

  // beam width from the lateral profile of one RF firing
  u_apb.bf_line(samples, 1, 0, 0, 0);
  commit_now();
  for (int x = 0; x <= 16; x++) begin
    clear_scatterers();
    add_scatterer(depth, amplitude, 0.0, 0.5 * real'(x));
    figure_doppler_line("profile", $sformatf("\"lateral\": %0.6f", 0.5 * real'(x)));
  end
  figure_doppler_plan(depth, samples);
  status = $system($sformatf(
                   "python3 \"$ALB_ROOT/dv/model/doppler.py\" width \"%s\" > \"%s/beam_width.txt\"",
                   capture_dir,
                   capture_dir
                   ));
  check(status == 0, $sformatf("beam width exit status %0d on %s", status, capture_dir));
  file = $fopen({capture_dir, "/beam_width.txt"}, "r");
  if (file != 0) begin
    void'($fscanf(file, "%f", width));
    $fclose(file);
  end
  check(width > 0.0, $sformatf("no beam width read from %s/beam_width.txt", capture_dir));
  if (width <= 0.0) return;

  // ensembles of 8 members at D = 4, T a little above a member's duration
  u_apb.bf_line(samples, 1, 0, 0, 0, MODE_IQ, DECIM_4, nco);
  pri = int'(model.member_duration(u_apb.shadow)) + 16;

  // one target on the axis, centred on the focus over the ensemble
  foreach (sweep_walls[k]) begin
    figure_wall_taps(sweep_walls[k], taps);
    set_doppler(FIGURE_DOPPLER_MEMBERS, 0, sweep_walls[k], pri, taps);
    commit_now();
    foreach (FIGURE_DOPPLER_SWEEP[v]) begin
      real shift = FIGURE_DOPPLER_SWEEP[v] / (2.0 * FIGURE_DOPPLER_FREQ);
      clear_scatterers();
      add_mover(depth - shift * real'(FIGURE_DOPPLER_MEMBERS - 1) / 2.0, amplitude,
                shift / real'(pri));
      figure_doppler_line("sweep", $sformatf(
                          "\"wall\": %0d, \"velocity\": %0.6f, \"shift\": %0.6f",
                          sweep_walls[k],
                          FIGURE_DOPPLER_SWEEP[v],
                          shift
                          ));
    end
  end

  // Still clutter spread across the beam, then the same clutter with the
  // probe moving laterally during the ensemble
  foreach (clutter_depth[i]) begin
    clutter_depth[i] = 200.0 + real'($urandom_range(samples - 400)) +
        real'($urandom_range(15)) / 16.0;
    clutter_lateral[i] = width * (real'($urandom_range(2000)) / 1000.0 - 1.0);
    clutter_amp[i] = real'(200 + $urandom_range(300));
  end
  for (int wall = 1; wall <= 3; wall++) begin
    figure_wall_taps(wall, taps);
    set_doppler(FIGURE_DOPPLER_MEMBERS, 1, wall, pri, taps);
    commit_now();
    for (int f = -1; f < 4; f++) begin
      real motion = (f < 0) ? 0.0 : FIGURE_DOPPLER_MOTION[f] * width;
      clear_scatterers();
      foreach (clutter_depth[i])
        add_mover(clutter_depth[i], clutter_amp[i], 0.0, clutter_lateral[i], motion / real'(pri));
      figure_doppler_line("clutter", $sformatf(
                          "\"wall\": %0d, \"motion\": %0.6f, \"fraction\": %0.6f",
                          wall,
                          motion,
                          (f < 0) ? 0.0 : FIGURE_DOPPLER_MOTION[f]
                          ));
    end
  end
  figure_doppler_plan(depth, samples);
  clear_scatterers();
  echo_transmit = 0;
  u_front_end.two_way = 0;

  status = $system($sformatf("python3 \"$ALB_ROOT/dv/model/doppler.py\" report \"%s\"",
                             capture_dir));
  check(status == 0, $sformatf("Doppler figures exit status %0d on %s", status, capture_dir));
endtask

// ---------------------------------------------------------------------------
// Timing of Doppler lines
// ---------------------------------------------------------------------------
// Zones of a short line, plain, coded or inverted. Every ring plays 4
// positive samples from T0 and a code spans at most 16 samples, so the
// first active pulser word after a firing's start is its C_T0.
task automatic figure_marker_zones(output int mask);
  int code[PATTERN_LEN_MAX];
  int delays[MAX_RINGS];
  random_zones(64, $urandom_range(3, 1), mask);
  foreach (code[i]) code[i] = (i < 4) ? PULSE_POS : PULSE_OFF;
  u_apb.bf_pattern(1, 4, code);
  foreach (delays[r]) delays[r] = 0;
  for (int z = 0; z < ZONES; z++) begin
    figure_code chips = new();
    int kind = $urandom_range(2);
    u_apb.bf_zone(z, delays, 1, u_apb.shadow.start_depth[z], u_apb.shadow.blend_len[z],
                  u_apb.shadow.rx_origin[z]);
    figure_random(chips, $urandom_range(1));
    chips.chips = $urandom_range(4, 1);
    chips.chip_len = $urandom_range(4, 1);
    chips.shift = $urandom_range(15);
    figure_filter(chips, 1);
    u_apb.bf_code(z, kind == FIGURE_CODED, chips.paired, chips.chips, chips.chip_len, chips.shift,
                  chips.code_a, chips.code_b, chips.filter, kind == FIGURE_INVERTED);
  end
endtask

// A Doppler line of 64 samples with a random ensemble whose T is at least a
// member's duration, or an RF line of the same zones. The ensemble is kept
// short enough for the pin history that the model reads at the record.
task automatic figure_doppler_timing_set(bit doppler);
  int mask;
  int taps[WALL_TAPS];
  int decim = $urandom_range(DECIM_8, DECIM_4);
  int cells = 64 / (2 << decim);
  int gate = $urandom_range(3);
  int pri, longest, ensemble, wall;
  figure_marker_zones(mask);
  while (cells % (1 << gate) != 0) gate--;
  foreach (taps[j]) taps[j] = int'($urandom_range(2 * FIGURE_WALL_ONE)) - FIGURE_WALL_ONE;
  if (doppler) begin
    u_apb.bf_line(64, mask, 0, $urandom_range(8), $urandom_range(12), MODE_IQ, decim,
                  $urandom_range(16'hFFFF));
    pri = int'(model.member_duration(u_apb.shadow)) + $urandom_range(40);
    longest = (HISTORY_DEPTH / 2) / pri;
    if (longest > MEMBERS_MAX) longest = MEMBERS_MAX;
    if (longest < 2) longest = 2;
    ensemble = $urandom_range(longest, 2);
    wall = $urandom_range((ensemble - 2 < 3) ? ensemble - 2 : 3);
    set_doppler(ensemble, gate, wall, pri, taps);
  end else begin
    u_apb.bf_line(64, mask, 0, $urandom_range(8), $urandom_range(12));
    set_doppler(2, 0, 0, 0, taps, 0);
  end
  commit_now();
endtask

task automatic test_latency_doppler(int lines);
  int chunk_size = 25;
  longint low[4], high[4];
  int counted[4];
  longint tx_low[2], tx_high[2];
  int tx_counted[2];
  int members = 0;
  int firings = 0;
  int busy_stream = 0;
  int configs = 0;
  int doppler_lines = 0;
  bit stop;
  void'($value$plusargs("lines=%d", lines));
  watchdog_limit = 2_000_000 + 6000 * longint'(lines);
  base_setup(64, 1, 16, 2, 1);
  source_random();
  u_sink.ready_percent = 70;
  u_apb.idle_max = 3;
  u_pulser.on_cycles.delete();
  fired_log.delete();
  figure_first_beat.delete();
  figure_first_idle.delete();
  figure_stream_watch = 1;

  // every fourth set is an RF line, the reference of the stream timing
  for (int done = 0; done < lines; done += chunk_size) begin
    int chunk = (lines - done > chunk_size) ? chunk_size : lines - done;
    stop = 0;
    set_scan(0);
    figure_doppler_timing_set(configs % 4 != 3);
    configs++;
    set_scan(1);
    fork
      apb_traffic(stop);
      begin
        run_lines(chunk, 20 + $urandom_range(10), 1, 4);
        u_encoder.trim(64);
        glitch_burst();
        stop = 1;
      end
    join
  end
  wait_records();
  figure_stream_watch = 0;

  // groups: 0 firing T0 off the counts, 1 member spacing off m T,
  // 2 first beat of a Doppler record, 3 first beat of an RF record
  foreach (counted[g]) counted[g] = 0;
  foreach (tx_counted[g]) tx_counted[g] = 0;
  foreach (fired_log[i]) begin
    tb_line line = fired_log[i];
    tb_config cfg = line.cfg;
    longint edge_cycle = line.decode_cycle - TX_TO_DECODE;
    longint t0 = observed_t0(line);
    longint member_zero = -1;
    longint seen_t0[$];
    longint value;
    int group;
    if (t0 < 0) begin
      check(0, $sformatf("line %0d: no pulse after encoder edge %0d", line.number, edge_cycle));
      break;
    end
    value = t0 - edge_cycle;
    check(value == TX_LATENCY, $sformatf(
          "line %0d (%s, %0d firings): encoder edge %0d to T0 %0d cycles, expected %0d",
          line.number, line.reverse ? "reverse" : "forward", line.firings.size(), edge_cycle,
          value, TX_LATENCY));
    group = line.reverse;
    if (tx_counted[group] == 0 || value < tx_low[group]) tx_low[group] = value;
    if (tx_counted[group] == 0 || value > tx_high[group]) tx_high[group] = value;
    tx_counted[group]++;
    if (cfg.doppler) doppler_lines++;

    // every firing from the pins, against the timing counts
    foreach (line.firings[j]) begin
      tb_firing firing = line.firings[j];
      longint seen = figure_first_on(firing.t0_cycle - 32);
      seen_t0.push_back(seen);
      value = seen - firing.t0_cycle;
      check(seen >= 0 && value == 0, $sformatf(
            "line %0d firing %0d (member %0d): T0 at cycle %0d, %0d cycles off the counts",
            line.number, j, firing.member, seen, value));
      if (counted[0] == 0 || value < low[0]) low[0] = value;
      if (counted[0] == 0 || value > high[0]) high[0] = value;
      counted[0]++;
      firings++;
      if (!firing.member_first) continue;
      if (firing.member == 0) member_zero = seen;
      else begin
        value = seen - member_zero - longint'(firing.member) * cfg.pri;
        check(value == 0, $sformatf(
              "line %0d: member %0d T0 %0d cycles after member 0, expected %0d T = %0d",
              line.number, firing.member, seen - member_zero, firing.member,
              longint'(firing.member) * cfg.pri));
        if (counted[1] == 0 || value < low[1]) low[1] = value;
        if (counted[1] == 0 || value > high[1]) high[1] = value;
        counted[1]++;
        members++;
      end
    end

    // first beat after pair G - 1 of the last member, or after the first RF word
    if (!figure_first_beat.exists(line.number)) begin
      check(0, $sformatf("line %0d: no record seen on the stream", line.number));
      continue;
    end
    if (!figure_first_idle[line.number]) begin
      busy_stream++;
      continue;
    end
    if (cfg.doppler) begin
      value = figure_first_beat[line.number] - model.pair_cycle(line, cfg.gate_cells() - 1);
      group = 2;
    end else begin
      value = figure_first_beat[line.number] - model.first_word_cycle(line) - IQ_RF_LATENCY;
      group = 3;
    end
    if (counted[group] == 0 || value < low[group]) low[group] = value;
    if (counted[group] == 0 || value > high[group]) high[group] = value;
    counted[group]++;
  end
  check(tx_counted[0] > 0 && tx_counted[1] > 0, "lines missing in one direction");
  check(counted[1] > 0, "no member after the first seen");
  check(counted[2] > 0 && counted[3] > 0, "no timed Doppler or RF record");
  for (int g = 2; g < 4; g++)
    check(counted[g] == 0 || low[g] == high[g], $sformatf(
          "first record beat of %s lines varies, %0d..%0d cycles", (g == 2) ? "Doppler" : "RF",
          low[g], high[g]));
  check(low[2] - low[3] == DOPPLER_LATENCY, $sformatf(
        "Doppler records %0d cycles later than RF records from their first payload word, expected the Doppler latency %0d",
        low[2] - low[3], DOPPLER_LATENCY));
  $display(
      "tb_top latency_doppler %s: %0d configurations, %0d Doppler lines, transmit forward %0d lines %0d..%0d cycles, reverse %0d lines %0d..%0d cycles",
      build_name, configs, doppler_lines, tx_counted[0], tx_low[0], tx_high[0], tx_counted[1],
      tx_low[1], tx_high[1]);
  $display(
      "tb_top latency_doppler %s: %0d firings against the timing counts, %0d..%0d cycles off, member spacing m T on %0d members, %0d..%0d cycles off",
      build_name, firings, low[0], high[0], members, low[1], high[1]);
  $display(
      "tb_top latency_doppler %s: first record beat after the last IQ pair of output cell 0 at the Doppler processor, %0d lines %0d..%0d cycles, RF first beat after the first payload word %0d lines %0d..%0d cycles, Doppler latency %0d (specified %0d), %0d records behind a busy stream not timed",
      build_name, counted[2], low[2], high[2], counted[3], low[3], high[3], low[2] - low[3],
      DOPPLER_LATENCY, busy_stream);
  u_sink.ready_percent = 100;
  u_apb.idle_max = 0;
endtask

// ---------------------------------------------------------------------------
// Line rate of a Doppler line
// ---------------------------------------------------------------------------
task automatic test_line_rate_doppler();
  int lines = 16;
  int fired[2], dropped[2], overranged[2], refused[2];
  int model_fired[2], model_refused[2];
  longint busy = 0;
  int zone;
  int delays[MAX_RINGS];
  int taps[WALL_TAPS];
  int pri;
  tb_line line;
  longint words[];
  void'($value$plusargs("lines=%d", lines));
  base_setup(4096, 1);
  pulse_marker();
  for (int z = 0; z < ZONES; z++) if (u_apb.shadow.zone_mask[z]) zone = z;

  // noise well below full scale, which no member saturates
  clear_scatterers();
  u_front_end.random_data = 0;
  u_front_end.noise = 300.0;

  // the best rate, with no receive origin and no dead time
  for (int r = 0; r < MAX_RINGS; r++) delays[r] = u_apb.shadow.tx_delay[zone][r];
  u_apb.bf_zone(zone, delays, 1, 0, 0, 0);
  u_apb.bf_line(4096, 1 << zone, 0, 0, 0, MODE_IQ, DECIM_8, $urandom_range(16'hFFFF));
  figure_wall_taps(1, taps);
  pri = int'(model.member_duration(u_apb.shadow));
  scan_table(8, 1, 400, 0);

  // one cycle short of a member's duration, every member after the first is late
  set_doppler(FIGURE_DOPPLER_MEMBERS, 0, 1, pri - 1, taps);
  commit_now();
  figure_line("Doppler line one cycle short", 0, 0, 0, FIGURE_DOPPLER_MEMBERS, line, words);
  check(line != null && line.pri_late && seen_trailer[0][10] == 1'b1,
        $sformatf("T %0d, one cycle short of a member: no member late", pri - 1));
  set_doppler(FIGURE_DOPPLER_MEMBERS, 0, 1, pri, taps);
  commit_now();
  figure_line("Doppler line at the member's duration", 0, 0, 0, FIGURE_DOPPLER_MEMBERS, line,
              words);
  check(line != null && !line.pri_late && seen_trailer[0][10] == 1'b0,
        $sformatf("T %0d, a member's duration: a member late", pri));
  fired_log.delete();
  u_sink.ready_percent = 60;

  // forward from below the table, so that the scan arms going forward
  u_encoder.move_to(0, 4);
  u_encoder.move_to(7, 4);
  set_scan(1);
  u_encoder.hold(100);
  u_apb.bf_status(fired[0], dropped[0], overranged[0], refused[0]);
  model_fired[0]   = scan.count_fired;
  model_refused[0] = scan.count_refused;

  // one crossing every 2,000 cycles
  for (int i = 0; i < lines; i++) begin
    u_encoder.step(1);
    u_encoder.hold(2000 - 1);
  end
  wait_records();
  u_apb.bf_status(fired[1], dropped[1], overranged[1], refused[1]);
  model_fired[1]   = scan.count_fired;
  model_refused[1] = scan.count_refused;

  figure_busy_time(busy);
  check(fired_log.size() > 0 && fired_log[0].firings.size() == FIGURE_DOPPLER_MEMBERS,
        "the Doppler line fires too few members");
  foreach (fired_log[i])
    check(!fired_log[i].pri_late, $sformatf("line %0d: a member started late", fired_log[i].number));
  check(fired[1] - fired[0] == model_fired[1] - model_fired[0], $sformatf(
        "%0d lines fired, the model fired %0d", fired[1] - fired[0], model_fired[1] - model_fired[0]
        ));
  check(refused[1] - refused[0] == model_refused[1] - model_refused[0], $sformatf(
        "%0d crossings refused, the model refused %0d", refused[1] - refused[0],
        model_refused[1] - model_refused[0]));
  check(fired[1] - fired[0] + refused[1] - refused[0] == lines, $sformatf(
        "%0d crossings, %0d fired and %0d refused", lines, fired[1] - fired[0],
        refused[1] - refused[0]));
  check(busy > 0, "no line in flight seen");
  $display(
      "tb_top line_rate_doppler %s: Doppler line M %0d N 4096 D 8 G 1 K 1, rx_origin 0, dead time 0, T %0d cycles (a member's duration, one cycle less is late), %0d crossings at 32 kHz, %0d fired, %0d refused, %0d dropped, line in flight %0d cycles, best rate %0.2f kHz",
      build_name, FIGURE_DOPPLER_MEMBERS, pri, lines, fired[1] - fired[0], refused[1] - refused[0],
      dropped[1] - dropped[0], busy, 64000.0 / real'(busy));
  set_scan(0);
  u_sink.ready_percent = 100;
endtask

// ---------------------------------------------------------------------------
// Synthetic transmit aperture lines
// ---------------------------------------------------------------------------
// Output shift that keeps the sum of F coherent full-scale firings inside 18 bits
function automatic int figure_sta_shift(int mask);
  int firings = $countones(mask);
  int shift = 0;
  while ((1 << shift) < firings) shift++;
  return shift;
endfunction

task automatic figure_sta_mode(int mask);
  set_sta(mask, figure_sta_shift(mask));
endtask

// Smallest shift at which F coherent firings of every ring at full scale stay
// below the rails. The beam sum of R rings peaks at R / 8 of full scale, so the
// small build takes a shift one lower than ceil(log2 F) to reach full scale.
function automatic int figure_sta_full_shift(int mask);
  int load = $countones(mask) * NUM_RINGS;
  int shift = 0;
  while ((8 << shift) < load) shift++;
  return shift;
endfunction

// one STA line, with its header's STA bit checked as well
task automatic figure_sta_line(string what, int firings, output tb_line line,
                               output longint words[]);
  figure_line(what, 0, 0, 0, firings, line, words);
  if (line == null) return;
  check(seen_header[0][6] == 1'b1, $sformatf("%s: STA bit of header beat 0 clear", what));
endtask

// Two-way delay in samples from the exact roots, for choosing geometries. The
// float model applies the law itself and refuses a weighted tap outside the
// window.
function automatic real figure_two_way(longint rho_sq[MAX_RINGS], longint sag[MAX_RINGS], int t,
                                       int r, int k);
  real leg_t = $sqrt(real'(rho_sq[t]) + (8.0 * real'(k) - real'(sag[t])) ** 2);
  real leg_r = $sqrt(real'(rho_sq[r]) + (8.0 * real'(k) - real'(sag[r])) ** 2);
  return (leg_t + leg_r) / 16.0;
endfunction

// n - k never rises with k, so the ends of the span where both weights are
// live bound it. One sample of margin covers the rounding of the law. The
// delay is convex in k, so it stays above the index that the firing held
// before the span when it starts one sample above n(0) and rising by at least
// one phase step a sample.
function automatic bit figure_sta_pair_fits(longint rho_sq[MAX_RINGS], longint sag[MAX_RINGS],
                                            int join_depth[MAX_RINGS], int t, int r, int samples);
  int first = (join_depth[t] > join_depth[r]) ? join_depth[t] : join_depth[r];
  int last = samples - 1;
  real start;
  if (sag[t] + sag[r] > 3536) return 0;
  if (first > last) return 1;
  start = figure_two_way(rho_sq, sag, t, r, first);
  return start + 5.0 <= real'(first + WIN_HIGH) &&
      figure_two_way(rho_sq, sag, t, r, last) - 4.0 >= real'(last - WIN_LOW) &&
      start >= figure_two_way(rho_sq, sag, t, r, 0) + 1.0 &&
      figure_two_way(rho_sq, sag, t, r, first + 1) - start >= 1.0 / 16.0;
endfunction

// Legal geometry on the register grid with joins and ramps inside the line,
// inside the far-field condition and the delay window for every ring pair.
task automatic figure_sta_geometry(input int samples, output longint rho_sq[MAX_RINGS],
                                   output longint sag[MAX_RINGS],
                                   output int join_depth[MAX_RINGS],
                                   output int ramp_len[MAX_RINGS]);
  int draw_limit = 10000;
  foreach (rho_sq[r]) begin
    rho_sq[r] = 0;
    sag[r] = 0;
    join_depth[r] = 0;
    ramp_len[r] = 0;
  end
  for (int r = 0; r < NUM_RINGS; r++) begin
    int draws = 0;
    bit found = 0;
    join_depth[r] = $urandom_range(samples / 2, SPC);
    if (r > 0 && join_depth[r] % SPC == 0) join_depth[r] += 1 + $urandom_range(SPC - 2);
    ramp_len[r] = ($urandom_range(7) == 0) ? 0 : $urandom_range(samples / 4, 1);
    while (!found && draws < draw_limit) begin
      if ($urandom_range(3) == 0) begin
        rho_sq[r] = 0;
        sag[r] = -longint'($urandom_range(-SAG_MIN));
      end else begin
        rho_sq[r] = RHO_SQ_MIN + longint'($urandom_range((1 << RHO_SQ_W) - 1 - RHO_SQ_MIN));
        sag[r] = SAG_MIN + longint'($urandom_range(SAG_MAX - SAG_MIN));
      end
      found = 1;
      for (int t = 0; t <= r; t++)
        found &= figure_sta_pair_fits(rho_sq, sag, join_depth, t, r, samples);
      draws++;
    end
    check(found && geometry_legal(rho_sq[r], sag[r]), $sformatf(
          "ring %0d: no STA geometry inside the window after %0d draws", r, draws));
    u_apb.bf_ring(r, rho_sq[r], sag[r], join_depth[r], ramp_len[r]);
  end
endtask

// ---------------------------------------------------------------------------
// Accuracy of STA lines
// ---------------------------------------------------------------------------
// Transmit masks of the six lines of a geometry: every ring twice, alternate
// rings, the outermost ring alone, a random sparse mask and every ring again
function automatic int figure_sta_accuracy_mask(int variant);
  int every = (1 << NUM_RINGS) - 1;
  int mask;
  case (variant)
    0, 1, 5: return every;
    2: return every & 'h55;
    3: return 1 << (NUM_RINGS - 1);
    default: begin
      do mask = $urandom_range(every - 1, 1); while ($countones(mask) < 2);
      return mask;
    end
  endcase
endfunction

task automatic test_accuracy_sta();
  int full = 0;
  int geometries;
  int samples;
  int coef[PHASES][TAPS];
  real freqs[] = '{0.03, 0.1, 0.17, 0.23, 0.3};
  int variants = 6;
  int plan;
  int entries = 0;
  int captures = 0;
  int status;

  void'($value$plusargs("accuracy_full=%d", full));
  geometries = full ? 4 : 1;
  samples = full ? LINE_MAX : 512;

  sinc_bank(coef, 0.97);
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  load_patterns();
  for (int r = 0; r < NUM_RINGS; r++) begin
    u_apb.bf_deskew(r, 0);
    u_front_end.latency[r] = 0;
  end

  // pattern 0 sends nothing, so no sample of the tone is blanked
  quiet_zone(0, 0, 0, 100, 0);
  u_apb.bf_line(samples, 1, 0, 0, 0);
  scan_table(8, 4, 16, 0);
  u_front_end.random_data = 0;
  u_front_end.noise = 0.0;
  u_front_end.tone_amplitude = 2040.0;
  clear_scatterers();

  plan = $fopen({capture_dir, "/accuracy_plan.json"}, "w");
  check(plan != 0, $sformatf("cannot open %s/accuracy_plan.json", capture_dir));
  if (plan == 0) return;
  $fwrite(plan, "{\n  \"kind\": \"sta\",\n  \"build\": \"%s\",\n  \"rings\": %0d,\n", build_name,
          NUM_RINGS);
  $fwrite(plan, "  \"spc\": %0d,\n  \"samples\": %0d,\n  \"seed\": %0d,\n", SPC, samples, seed);
  $fwrite(plan, "  \"geometries\": %0d,\n  \"variants\": %0d,\n  \"lines\": [", geometries,
          variants);

  // Every firing acquires the same tone samples from its own T0. The two-way
  // law still differs from ring to ring, so the firings add with the phases of
  // their delays. The last line of a geometry gives every ring the geometry of
  // ring 0 and one tone phase, so its rings and firings add coherently and
  // drive the line buffer and the output towards full scale.
  for (int g = 0; g < geometries; g++) begin
    longint rho_sq[MAX_RINGS];
    longint sag[MAX_RINGS];
    int join_depth[MAX_RINGS];
    int ramp_len[MAX_RINGS];
    figure_sta_geometry(samples, rho_sq, sag, join_depth, ramp_len);
    for (int v = 0; v < variants; v++) begin
      tb_line line;
      longint words[];
      real phases[MAX_RINGS];
      string file_name = $sformatf("line_%s_%04d.json", build_name, captures);
      int mask = figure_sta_accuracy_mask(v);
      real tone = freqs[(v + g) % freqs.size()];
      bit coherent = v == variants - 1;
      int shift;
      u_front_end.tone_freq = tone;
      foreach (phases[r]) phases[r] = 2.0 * FIGURE_PI * real'($urandom_range(65535)) / 65536.0;
      if (coherent) begin
        for (int r = 1; r < NUM_RINGS; r++) begin
          rho_sq[r] = rho_sq[0];
          sag[r] = sag[0];
          join_depth[r] = join_depth[0];
          ramp_len[r] = ramp_len[0];
          phases[r] = phases[0];
          u_apb.bf_ring(r, rho_sq[r], sag[r], join_depth[r], ramp_len[r]);
        end
      end
      shift = coherent ? figure_sta_full_shift(mask) : figure_sta_shift(mask);
      set_sta(mask, shift);
      commit_now();
      figure_held_line($sformatf("geometry %0d mask 0x%0h", g, mask), null, phases, line, words,
                       $countones(mask));
      if (line == null) continue;
      figure_capture({capture_dir, "/", file_name}, line, words, tone);
      captures++;
      $fwrite(plan, "%s\n    {\"file\": \"%s\", \"geometry\": %0d, \"variant\": %0d,",
              (entries > 0) ? "," : "", file_name, g, v);
      $fwrite(plan, " \"tone\": %0.6f, \"sta_mask\": %0d, \"sta_shift\": %0d, \"coherent\": %0d,",
              tone, mask, shift, coherent);
      figure_write_geometry(plan, rho_sq, sag, join_depth, ramp_len);
      entries++;
    end
  end
  u_front_end.tone_amplitude = 0.0;
  $fwrite(plan, "\n  ]\n}\n");
  $fclose(plan);

  status = $system($sformatf("python3 \"$ALB_ROOT/dv/model/float_das.py\" \"%s\"", capture_dir));
  check(status == 0, $sformatf("float model exit status %0d on %s", status, capture_dir));
endtask

// ---------------------------------------------------------------------------
// Timing of STA lines
// ---------------------------------------------------------------------------
// C_T0 of an STA firing after that of the firing before, from the timing counts
function automatic longint figure_sta_spacing(tb_config cfg);
  return cfg.rx_origin[figure_only_zone(cfg)] / SPC + cfg.samples / SPC + cfg.dead_time +
      ((BUILD == BUILD_LARGE) ? 101 : 172);
endfunction

function automatic int figure_only_zone(tb_config cfg);
  for (int z = 0; z < ZONES; z++) if (cfg.zone_mask[z]) return z;
  return 0;
endfunction

// A short STA line with a random mask and shift on one random zone, or a
// plain line of the same marker pattern. Every firing pulses from its T0.
task automatic figure_sta_timing_set(bit sta);
  int mask;
  int zone;
  figure_marker_zones(mask);
  for (int z = 0; z < ZONES; z++) clear_code(z);
  if (sta) begin
    int every = (1 << NUM_RINGS) - 1;
    int rings = ($urandom_range(3) == 0) ? every : $urandom_range(every, 1);
    zone = $urandom_range(ZONES - 1);
    u_apb.bf_line(random_samples(64, 256), 1 << zone, 0, $urandom_range(8), $urandom_range(12));
    set_sta(rings, $urandom_range(3));
  end else begin
    u_apb.bf_line(64, mask, 0, $urandom_range(8), $urandom_range(12));
    set_sta(0, 0, 0);
  end
  commit_now();
endtask

task automatic test_latency_sta(int lines);
  int chunk_size = 25;
  longint low[4], high[4];
  int counted[4];
  longint tx_low[2], tx_high[2];
  int tx_counted[2];
  int busy_stream = 0;
  int configs = 0;
  int sta_lines = 0;
  bit stop;
  void'($value$plusargs("lines=%d", lines));
  watchdog_limit = 2_000_000 + 3000 * longint'(lines);
  base_setup(64, 1, 16, 2, 1);
  figure_sta_rings();
  source_random();
  u_sink.ready_percent = 70;
  u_apb.idle_max = 3;
  u_pulser.on_cycles.delete();
  fired_log.delete();
  figure_first_beat.delete();
  figure_first_idle.delete();
  figure_stream_watch = 1;

  // every fourth set is a plain line, the reference of the stream timing
  for (int done = 0; done < lines; done += chunk_size) begin
    int chunk = (lines - done > chunk_size) ? chunk_size : lines - done;
    stop = 0;
    set_scan(0);
    figure_sta_timing_set(configs % 4 != 3);
    configs++;
    set_scan(1);
    fork
      apb_traffic(stop);
      begin
        run_lines(chunk, 20 + $urandom_range(10), 1, 4);
        u_encoder.trim(64);
        glitch_burst();
        stop = 1;
      end
    join
  end
  wait_records();
  figure_stream_watch = 0;

  // groups: 0 firing T0 off the reference model, 1 firing spacing off the
  // count, 2 first beat of an STA record, 3 first beat of a plain record
  foreach (counted[g]) counted[g] = 0;
  foreach (tx_counted[g]) tx_counted[g] = 0;
  foreach (fired_log[i]) begin
    tb_line line = fired_log[i];
    tb_config cfg = line.cfg;
    tb_firing last = line.firings[$];
    longint edge_cycle = line.decode_cycle - TX_TO_DECODE;
    longint t0 = observed_t0(line);
    longint previous = -1;
    longint value;
    int group;
    if (t0 < 0) begin
      check(0, $sformatf("line %0d: no pulse after encoder edge %0d", line.number, edge_cycle));
      break;
    end
    value = t0 - edge_cycle;
    check(value == TX_LATENCY, $sformatf(
          "line %0d (%s, %0d firings): encoder edge %0d to T0 %0d cycles, expected %0d",
          line.number, line.reverse ? "reverse" : "forward", line.firings.size(), edge_cycle,
          value, TX_LATENCY));
    group = line.reverse;
    if (tx_counted[group] == 0 || value < tx_low[group]) tx_low[group] = value;
    if (tx_counted[group] == 0 || value > tx_high[group]) tx_high[group] = value;
    tx_counted[group]++;

    // every firing of an STA line from the pins, and its spacing from the count
    if (cfg.sta) begin
      sta_lines++;
      check(line.firings.size() == $countones(cfg.sta_mask), $sformatf(
            "line %0d: %0d firings, mask 0x%0h", line.number, line.firings.size(), cfg.sta_mask));
      foreach (line.firings[j]) begin
        tb_firing firing = line.firings[j];
        longint seen = figure_first_on(firing.t0_cycle - 32);
        value = seen - firing.t0_cycle;
        check(seen >= 0 && value == 0, $sformatf(
              "line %0d firing %0d (ring %0d): T0 at cycle %0d, %0d cycles off the model",
              line.number, j, firing.tx_ring, seen, value));
        if (counted[0] == 0 || value < low[0]) low[0] = value;
        if (counted[0] == 0 || value > high[0]) high[0] = value;
        counted[0]++;
        if (previous >= 0) begin
          value = seen - previous - figure_sta_spacing(cfg);
          check(value == 0, $sformatf(
                "line %0d firing %0d: T0 %0d cycles after the firing before, expected %0d",
                line.number, j, seen - previous, figure_sta_spacing(cfg)));
          if (counted[1] == 0 || value < low[1]) low[1] = value;
          if (counted[1] == 0 || value > high[1]) high[1] = value;
          counted[1]++;
        end
        previous = seen;
      end
    end

    if (!figure_first_beat.exists(line.number)) begin
      check(0, $sformatf("line %0d: no record seen on the stream", line.number));
      continue;
    end
    if (!figure_first_idle[line.number]) begin
      busy_stream++;
      continue;
    end
    value = figure_first_beat[line.number] - last.t0_cycle - cfg.rx_origin[last.zone] / SPC;
    group = cfg.sta ? 2 : 3;
    if (counted[group] == 0 || value < low[group]) low[group] = value;
    if (counted[group] == 0 || value > high[group]) high[group] = value;
    counted[group]++;
  end
  check(tx_counted[0] > 0 && tx_counted[1] > 0, "lines missing in one direction");
  check(counted[1] > 0, "no STA firing after the first seen");
  check(counted[2] > 0 && counted[3] > 0, "no timed STA or plain record");
  for (int g = 2; g < 4; g++)
    check(counted[g] == 0 || low[g] == high[g], $sformatf(
          "first record beat of %s lines varies, %0d..%0d cycles", (g == 2) ? "STA" : "plain",
          low[g], high[g]));
  check(low[2] == low[3], $sformatf(
        "first record beat of an STA line %0d cycles after its last firing, of a plain line %0d",
        low[2], low[3]));
  $display(
      "tb_top latency_sta %s: %0d configurations, %0d STA lines, transmit forward %0d lines %0d..%0d cycles, reverse %0d lines %0d..%0d cycles",
      build_name, configs, sta_lines, tx_counted[0], tx_low[0], tx_high[0], tx_counted[1],
      tx_low[1], tx_high[1]);
  $display(
      "tb_top latency_sta %s: %0d STA firings against the reference model, %0d..%0d cycles off, spacing floor(rx_origin / SPC) + O + LINE_DEAD_TIME + %0d on %0d firings, %0d..%0d cycles off",
      build_name, counted[0], low[0], high[0], (BUILD == BUILD_LARGE) ? 101 : 172, counted[1],
      low[1], high[1]);
  $display(
      "tb_top latency_sta %s: first record beat after C_T0 + floor(rx_origin / SPC) of the last firing, STA %0d lines %0d..%0d cycles, plain %0d lines %0d..%0d cycles, %0d records behind a busy stream not timed",
      build_name, counted[2], low[2], high[2], counted[3], low[3], high[3], busy_stream);
  u_sink.ready_percent = 100;
  u_apb.idle_max = 0;
endtask

// ---------------------------------------------------------------------------
// Line rate of an STA line
// ---------------------------------------------------------------------------
task automatic test_line_rate_sta();
  int lines = 16;
  int fired[2], dropped[2], overranged[2], refused[2];
  int model_fired[2], model_refused[2];
  longint busy = 0;
  int zone;
  int delays[MAX_RINGS];
  int every = (1 << NUM_RINGS) - 1;
  void'($value$plusargs("lines=%d", lines));
  base_setup(4096, 1);
  figure_sta_rings();
  pulse_marker();
  source_random();
  for (int z = 0; z < ZONES; z++) if (u_apb.shadow.zone_mask[z]) zone = z;
  clear_code(zone);

  // the best rate, with no receive origin and no dead time
  foreach (delays[r]) delays[r] = 0;
  u_apb.bf_zone(zone, delays, 1, 0, 0, 0);
  u_apb.bf_line(4096, 1 << zone, 0, 0, 0);
  figure_sta_mode(every);
  scan_table(8, 1, 400, 0);
  commit_now();
  fired_log.delete();
  u_sink.ready_percent = 60;

  // forward from below the table, so that the scan arms going forward
  u_encoder.move_to(0, 4);
  u_encoder.move_to(7, 4);
  set_scan(1);
  u_encoder.hold(100);
  u_apb.bf_status(fired[0], dropped[0], overranged[0], refused[0]);
  model_fired[0]   = scan.count_fired;
  model_refused[0] = scan.count_refused;

  // one crossing every 2,000 cycles
  for (int i = 0; i < lines; i++) begin
    u_encoder.step(1);
    u_encoder.hold(2000 - 1);
  end
  wait_records();
  u_apb.bf_status(fired[1], dropped[1], overranged[1], refused[1]);
  model_fired[1]   = scan.count_fired;
  model_refused[1] = scan.count_refused;
  figure_busy_time(busy);

  check(fired_log.size() > 0 && fired_log[0].firings.size() == NUM_RINGS,
        "the STA line fires fewer firings than rings");
  check(fired[1] - fired[0] == model_fired[1] - model_fired[0], $sformatf(
        "%0d lines fired, the model fired %0d", fired[1] - fired[0], model_fired[1] - model_fired[0]
        ));
  check(refused[1] - refused[0] == model_refused[1] - model_refused[0], $sformatf(
        "%0d crossings refused, the model refused %0d", refused[1] - refused[0],
        model_refused[1] - model_refused[0]));
  check(fired[1] - fired[0] + refused[1] - refused[0] == lines, $sformatf(
        "%0d crossings, %0d fired and %0d refused", lines, fired[1] - fired[0],
        refused[1] - refused[0]));
  check(dropped[1] == dropped[0], $sformatf("%0d STA lines dropped", dropped[1] - dropped[0]));
  check(busy > 0, "no line in flight seen");
  $display(
      "tb_top line_rate_sta %s: STA line mask 0x%0h h %0d N 4096, rx_origin 0, dead time 0, firing spacing %0d cycles, %0d crossings at 32 kHz, %0d fired, %0d refused, %0d dropped, line in flight %0d cycles, best rate %0.2f kHz",
      build_name, every, figure_sta_shift(every), figure_sta_spacing(u_apb.shadow), lines,
      fired[1] - fired[0], refused[1] - refused[0], dropped[1] - dropped[0], busy,
      64000.0 / real'(busy));
  set_scan(0);
  u_sink.ready_percent = 100;
endtask

// ---------------------------------------------------------------------------
// Point-target figures of STA and zoned lines
// ---------------------------------------------------------------------------
localparam real FIGURE_STA_FREQ = 0.15;
localparam real FIGURE_STA_WIDTH = 4.0;
localparam real FIGURE_STA_AMPLITUDE = 800.0;
localparam int FIGURE_STA_SAMPLES = 4096;
localparam int FIGURE_STA_ORIGIN = 96;
localparam real FIGURE_STA_DEPTHS[7] = '{
    500.3125, 1000.3125, 1500.3125, 2000.3125, 2500.3125, 3000.3125, 3500.3125
};

// transmit focus of the single zone, and focus, start and blend of the four zones
localparam real FIGURE_STA_SINGLE_FOCUS = 2000.0;
localparam real FIGURE_STA_ZONE_FOCUS[ZONES] = '{750.0, 1500.0, 2250.0, 3250.0};
localparam int FIGURE_STA_ZONE_START[ZONES] = '{0, 1100, 1850, 2700};
localparam int FIGURE_STA_ZONE_BLEND = 128;

// lateral shift between the first and the last firing, in STA beam widths
localparam real FIGURE_STA_MOTION[5] = '{1.0 / 8.0, 1.0 / 4.0, 1.0 / 2.0, 1.0, 2.0};

string figure_sta_entries[$];

// Lateral offsets of the profile in units of a nominal beam width: steps of
// 1/8 through the main lobe, then of 1/4 out to six widths.
function automatic real figure_sta_offset(int step);
  return (step <= 8) ? real'(step) / 8.0 : 1.0 + real'(step - 8) / 4.0;
endfunction

// Nominal two-way width at a depth, from the wavelength and the aperture that
// the joins leave live there. It only scales the lateral offsets.
function automatic real figure_sta_nominal(real depth);
  real aperture = depth / 4.0;
  if (aperture > 250.0) aperture = 250.0;
  return 1.2 * (depth / 2.0) / (2.0 * aperture * FIGURE_STA_FREQ);
endfunction

// Rings flat up to 250 samples off the axis, each joining at the depth of
// F-number 1, so that no weighted pair of the two-way law leaves the window
task automatic figure_sta_rings();
  figure_wide_rings();
  for (int r = 0; r < NUM_RINGS; r++) begin
    real rho = $sqrt(real'(u_apb.shadow.rho_sq[r]) / 256.0);
    u_apb.bf_ring(r, u_apb.shadow.rho_sq[r], 0, int'(4.0 * rho), 64);
  end
endtask

// one line of the figures, captured and entered in the plan
task automatic figure_sta_figure_line(string kind, real laterals[], real speeds[],
                                      bit acquisitions);
  tb_line line;
  longint words[];
  string file_name = $sformatf("sta_%s_%03d.json", build_name, figure_sta_entries.size());
  int firings = (kind == "zones") ? ZONES : (kind == "single") ? 1 : NUM_RINGS;
  clear_scatterers();
  foreach (FIGURE_STA_DEPTHS[d])
    add_mover(FIGURE_STA_DEPTHS[d], FIGURE_STA_AMPLITUDE, 0.0, laterals[d], speeds[d]);
  if (kind == "sta" || kind == "motion")
    figure_sta_line($sformatf("%s line, offset %0.3f", kind, laterals[0]), firings, line, words);
  else figure_line($sformatf("%s line, offset %0.3f", kind, laterals[0]), 0, 0, 0, firings, line,
                   words);
  if (line == null) return;
  figure_capture({capture_dir, "/", file_name}, line, words, -1.0, acquisitions);
  figure_sta_entries.push_back($sformatf(
                               "{\"file\": \"%s\", \"kind\": \"%s\", \"acquisitions\": %0d}",
                               file_name, kind, acquisitions));
endtask

task automatic figure_sta_plan();
  int plan = $fopen({capture_dir, "/sta_plan.json"}, "w");
  string depths = "";
  check(plan != 0, $sformatf("cannot open %s/sta_plan.json", capture_dir));
  if (plan == 0) return;
  foreach (FIGURE_STA_DEPTHS[d])
    depths = {depths, $sformatf("%0.6f%s", FIGURE_STA_DEPTHS[d], (d < 6) ? ", " : "")};
  $fwrite(plan, "{\n  \"build\": \"%s\",\n  \"rings\": %0d,\n  \"spc\": %0d,\n", build_name,
          NUM_RINGS, SPC);
  $fwrite(plan, "  \"samples\": %0d,\n  \"seed\": %0d,\n  \"depths\": [%s],\n",
          FIGURE_STA_SAMPLES, seed, depths);
  $fwrite(plan, "  \"sta_mask\": %0d,\n  \"lines\": [\n", (1 << NUM_RINGS) - 1);
  foreach (figure_sta_entries[i])
    $fwrite(plan, "    %s%s\n", figure_sta_entries[i],
            (i < figure_sta_entries.size() - 1) ? "," : "");
  $fwrite(plan, "  ]\n}\n");
  $fclose(plan);
endtask

// the lines of one mode across the lateral profile
task automatic figure_sta_profile(string kind);
  for (int step = 0; step <= 28; step++) begin
    real laterals[] = new[7];
    real speeds[] = new[7];
    foreach (laterals[d]) begin
      laterals[d] = figure_sta_offset(step) * figure_sta_nominal(FIGURE_STA_DEPTHS[d]);
      speeds[d] = 0.0;
    end
    figure_sta_figure_line(kind, laterals, speeds, step == 0 && kind != "zones");
  end
endtask

task automatic test_sta_figures();
  int coef[PHASES][TAPS];
  int zero[MAX_RINGS];
  int every = (1 << NUM_RINGS) - 1;
  real widths[7];
  int read_count = 0;
  longint spacing;
  int status;
  int file;

  sinc_bank(coef, 0.97);
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  load_patterns();
  figure_single_pulse(1);
  figure_sta_rings();
  scan_table(8, 4, 16, 0);
  u_front_end.random_data = 0;
  u_front_end.noise = 0.0;
  u_front_end.tone_amplitude = 0.0;
  u_front_end.pulse_freq = FIGURE_STA_FREQ;
  u_front_end.pulse_width = FIGURE_STA_WIDTH;
  echo_transmit = 1;
  u_front_end.two_way = 1;
  figure_sta_entries.delete();
  foreach (zero[r]) zero[r] = 0;

  // STA with every ring, the acoustic origin at T0 because no ring is delayed
  u_apb.bf_zone(0, zero, 1, 0, 0, 0);
  u_apb.bf_line(FIGURE_STA_SAMPLES, 1, 0, 0, 0);
  figure_sta_mode(every);
  commit_now();
  figure_sta_profile("sta");

  // one zone focused in the middle of the depths, then four zones
  set_sta(0, 0, 0);
  figure_focus(0, 1, FIGURE_STA_SINGLE_FOCUS, FIGURE_STA_ORIGIN);
  commit_now();
  figure_sta_profile("single");
  for (int z = 0; z < ZONES; z++)
    figure_focus(z, 1, FIGURE_STA_ZONE_FOCUS[z], FIGURE_STA_ORIGIN, FIGURE_STA_ZONE_START[z],
                 (z == 0) ? 0 : FIGURE_STA_ZONE_BLEND);
  u_apb.bf_line(FIGURE_STA_SAMPLES, (1 << ZONES) - 1, 0, 0, 0);
  commit_now();
  figure_sta_profile("zones");
  figure_sta_plan();

  // STA widths at every depth, for the shifts of the motion lines
  status = $system($sformatf(
                   "python3 \"$ALB_ROOT/dv/model/sta_figures.py\" width \"%s\" > \"%s/sta_width.txt\"",
                   capture_dir, capture_dir));
  check(status == 0, $sformatf("STA width exit status %0d on %s", status, capture_dir));
  file = $fopen({capture_dir, "/sta_width.txt"}, "r");
  if (file != 0) begin
    foreach (widths[d]) read_count += $fscanf(file, "%f", widths[d]);
    $fclose(file);
  end
  check(read_count == 7, $sformatf("%0d STA widths read from %s/sta_width.txt, expected 7",
                                   read_count, capture_dir));
  if (read_count != 7) return;

  // Targets drift across the beam during the line, centred on the axis, by
  // the planned share of their own depth's width between the first and the
  // last firing. The firing spacing is that of the timing counts.
  u_apb.bf_zone(0, zero, 1, 0, 0, 0);
  u_apb.bf_line(FIGURE_STA_SAMPLES, 1, 0, 0, 0);
  figure_sta_mode(every);
  commit_now();
  spacing = figure_sta_spacing(u_apb.shadow) * (NUM_RINGS - 1);
  foreach (FIGURE_STA_MOTION[f]) begin
    real laterals[] = new[7];
    real speeds[] = new[7];
    foreach (laterals[d]) begin
      real shift = FIGURE_STA_MOTION[f] * widths[d];
      laterals[d] = -shift / 2.0;
      speeds[d] = shift / real'(spacing);
    end
    figure_sta_figure_line("motion", laterals, speeds, 1);
  end
  figure_sta_plan();
  clear_scatterers();
  echo_transmit = 0;
  u_front_end.two_way = 0;

  status = $system($sformatf("python3 \"$ALB_ROOT/dv/model/sta_figures.py\" report \"%s\"",
                             capture_dir));
  check(status == 0, $sformatf("STA figures exit status %0d on %s", status, capture_dir));
endtask

// ---------------------------------------------------------------------------
// Compound lines
// ---------------------------------------------------------------------------
localparam real FIGURE_COMPOUND_FREQ = 0.15;
localparam real FIGURE_COMPOUND_WIDTH = 4.0;
localparam int FIGURE_COMPOUND_LOOKS[4] = '{2, 4, 8, 16};

// axial motion a look, in quarter wavelengths
localparam real FIGURE_COMPOUND_AXIAL[10] = '{
    0.03125, 0.0625, 0.09375, 0.125, 0.1875, 0.25, 0.375, 0.5, 0.75, 1.0
};

// lateral probe motion over the line, in receive beam widths
localparam real FIGURE_COMPOUND_LATERAL[7] = '{0.125, 0.25, 0.5, 0.75, 1.0, 1.5, 2.0};
localparam int FIGURE_COMPOUND_LATERAL_LOOKS[2] = '{4, 16};

localparam int FIGURE_COMPOUND_NOISE_LINES = 6;
localparam real FIGURE_COMPOUND_NOISE = 150.0;

// cells on each side of the target in the estimate window
localparam int FIGURE_COMPOUND_WINDOW = 16;

string figure_compound_entries[$];

// h = ceil(log2 M), which no sum of M looks can saturate
function automatic int figure_compound_shift(int looks);
  int shift = 0;
  while ((1 << shift) < looks) shift++;
  return shift;
endfunction

// A look of every ring on one geometry and tone phase peaks at about R / 16
// of full scale, so M looks at h = 1 peak at M R / 32. M is the most looks
// that keep that below 0.875 of full scale.
function automatic int figure_compound_full_looks();
  return 28 / NUM_RINGS;
endfunction

// one line, with the compound bit of its header and its look times checked
task automatic figure_compound_line(string what, output tb_line line, output longint words[]);
  bit compound = u_apb.shadow.compound;
  figure_line(what, 0, 0, 0, compound ? u_apb.shadow.ensemble : 1, line, words);
  if (line == null) return;
  check(seen_header[0][7] == compound, $sformatf(
        "%s: compound bit of header beat 0 is %0b, expected %0b", what, seen_header[0][7], compound
        ));
  check(!line.pri_late && seen_trailer[0][10] == 1'b0, $sformatf(
        "%s: a look started late with T %0d", what, line.cfg.pri));
endtask

// one line of the compound figures, captured and entered in the plan
task automatic figure_compound_entry(string kind, string fields);
  tb_line line;
  longint words[];
  string file_name = $sformatf("compound_%s_%03d.json", build_name, figure_compound_entries.size());
  figure_compound_line($sformatf("%s line (%s)", kind, fields), line, words);
  if (line == null) return;
  figure_capture({capture_dir, "/", file_name}, line, words, -1.0);
  figure_compound_entries.push_back(
      $sformatf("{\"file\": \"%s\", \"kind\": \"%s\", %s}", file_name, kind, fields));
endtask

task automatic figure_compound_plan(real depth, int samples);
  int plan = $fopen({capture_dir, "/compound_plan.json"}, "w");
  check(plan != 0, $sformatf("cannot open %s/compound_plan.json", capture_dir));
  if (plan == 0) return;
  $fwrite(plan, "{\n  \"build\": \"%s\",\n  \"rings\": %0d,\n  \"spc\": %0d,\n", build_name,
          NUM_RINGS, SPC);
  $fwrite(plan, "  \"samples\": %0d,\n  \"seed\": %0d,\n  \"depth\": %0.6f,\n", samples, seed,
          depth);
  $fwrite(plan, "  \"pulse_freq\": %0.6f,\n  \"pulse_width\": %0.6f,\n  \"lines\": [\n",
          FIGURE_COMPOUND_FREQ, FIGURE_COMPOUND_WIDTH);
  foreach (figure_compound_entries[i])
    $fwrite(
        plan,
        "    %s%s\n",
        figure_compound_entries[i],
        (i < figure_compound_entries.size() - 1) ? "," : ""
    );
  $fwrite(plan, "  ]\n}\n");
  $fclose(plan);
endtask

// Wide rings focused on a target on the axis at depth, and echoes of what
// every ring sent, a pulse at f0 under the figure's window
task automatic figure_compound_bench(real depth);
  int coef[PHASES][TAPS];
  sinc_bank(coef, 0.97);
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  load_patterns();
  figure_single_pulse(1);
  figure_wide_rings();
  figure_focus(0, 1, depth, 96);
  scan_table(8, 4, 16, 0);
  u_front_end.random_data = 0;
  u_front_end.noise = 0.0;
  u_front_end.tone_amplitude = 0.0;
  u_front_end.pulse_freq = FIGURE_COMPOUND_FREQ;
  u_front_end.pulse_width = FIGURE_COMPOUND_WIDTH;
  echo_transmit = 1;
  u_front_end.two_way = 1;
endtask

// IQ line of the bench at D = 4 mixed at f0, T a little above a look's duration
task automatic figure_compound_iq_line(int samples, output int pri);
  u_apb.bf_line(samples, 1, 0, 0, 0, MODE_IQ, DECIM_4, int'($floor(
                FIGURE_COMPOUND_FREQ * 65536.0 + 0.5)));
  pri = int'(model.member_duration(u_apb.shadow)) + 16;
endtask

task automatic test_compound_figures();
  int samples = 1024;
  real depth = 800.3125;
  real amplitude = 600.0;
  real quarter = 1.0 / (2.0 * FIGURE_COMPOUND_FREQ);
  int target = int'($floor(depth)) / 4;
  int first = target - FIGURE_COMPOUND_WINDOW;
  int last = target + FIGURE_COMPOUND_WINDOW;
  real width = 0.0;
  int pri;
  int status;
  int file;

  figure_compound_bench(depth);
  figure_compound_entries.delete();

  // beam width from the lateral profile of one RF firing
  u_apb.bf_line(samples, 1, 0, 0, 0);
  commit_now();
  for (int x = 0; x <= 16; x++) begin
    clear_scatterers();
    add_scatterer(depth, amplitude, 0.0, 0.5 * real'(x));
    figure_compound_entry("profile", $sformatf("\"lateral\": %0.6f", 0.5 * real'(x)));
  end
  figure_compound_plan(depth, samples);
  status = $system(
      $sformatf(
          "python3 \"$ALB_ROOT/dv/model/compound.py\" width \"%s\" > \"%s/beam_width.txt\"",
          capture_dir,
          capture_dir
      )
  );
  check(status == 0, $sformatf("beam width exit status %0d on %s", status, capture_dir));
  file = $fopen({capture_dir, "/beam_width.txt"}, "r");
  if (file != 0) begin
    void'($fscanf(file, "%f", width));
    $fclose(file);
  end
  check(width > 0.0, $sformatf("no beam width read from %s/beam_width.txt", capture_dir));
  if (width <= 0.0) return;

  figure_compound_iq_line(samples, pri);

  // Axial motion of one target on the axis, centred on the focus over the
  // line. The still line is the reference of its M.
  foreach (FIGURE_COMPOUND_LOOKS[i]) begin
    int looks = FIGURE_COMPOUND_LOOKS[i];
    for (int rotate_off = 0; rotate_off < 2; rotate_off++) begin
      set_compound(looks, pri, first, last, figure_compound_shift(looks), rotate_off);
      commit_now();
      for (int q = rotate_off ? 0 : -1; q < $size(FIGURE_COMPOUND_AXIAL); q++) begin
        real fraction = (q < 0) ? 0.0 : FIGURE_COMPOUND_AXIAL[q];
        real motion = fraction * quarter;
        clear_scatterers();
        add_mover(depth - motion * real'(looks - 1) / 2.0, amplitude, motion / real'(pri));
        figure_compound_entry("axial", $sformatf(
                              "\"looks\": %0d, \"rotate_off\": %0d, \"fraction\": %0.6f, \"shift\": %0.6f",
                              looks,
                              rotate_off,
                              fraction,
                              motion
                              ));
      end
    end
  end

  // lateral probe motion, centred on the axis over the line
  foreach (FIGURE_COMPOUND_LATERAL_LOOKS[i]) begin
    int looks = FIGURE_COMPOUND_LATERAL_LOOKS[i];
    set_compound(looks, pri, first, last, figure_compound_shift(looks), 0);
    commit_now();
    foreach (FIGURE_COMPOUND_LATERAL[f]) begin
      real motion = FIGURE_COMPOUND_LATERAL[f] * width;
      clear_scatterers();
      add_mover(depth, amplitude, 0.0, -motion / 2.0, motion / real'((looks - 1) * pri));
      figure_compound_entry("lateral", $sformatf(
                            "\"looks\": %0d, \"fraction\": %0.6f, \"motion\": %0.6f",
                            looks,
                            FIGURE_COMPOUND_LATERAL[f],
                            motion
                            ));
    end
  end

  // still target in noise, one look against M looks
  u_front_end.noise = FIGURE_COMPOUND_NOISE;
  clear_scatterers();
  add_scatterer(depth, amplitude);
  set_compound(2, pri, first, last, 1, 0, 0);
  commit_now();
  for (int n = 0; n < FIGURE_COMPOUND_NOISE_LINES; n++)
    figure_compound_entry("noise_plain", "\"looks\": 1");
  foreach (FIGURE_COMPOUND_LOOKS[i]) begin
    int looks = FIGURE_COMPOUND_LOOKS[i];
    set_compound(looks, pri, first, last, figure_compound_shift(looks), 0);
    commit_now();
    for (int n = 0; n < FIGURE_COMPOUND_NOISE_LINES; n++) begin
      figure_compound_entry("noise", $sformatf("\"looks\": %0d", looks));
    end
  end
  u_front_end.noise = 0.0;
  figure_compound_plan(depth, samples);
  clear_scatterers();
  echo_transmit = 0;
  u_front_end.two_way = 0;

  status =
      $system($sformatf("python3 \"$ALB_ROOT/dv/model/compound.py\" report \"%s\"", capture_dir));
  check(status == 0, $sformatf("compound figures exit status %0d on %s", status, capture_dir));
endtask

// ---------------------------------------------------------------------------
// Accuracy of compound lines
// ---------------------------------------------------------------------------
// Looks of the lines of a geometry. The third sums without rotation, and the
// last is coherent towards full scale with the looks of the build.
localparam int FIGURE_COMPOUND_VARIANTS[5] = '{2, 3, 8, 16, 0};

// one compound line with its tone phases held to the looks, stepped a look
task automatic figure_held_compound(string what, real phases[MAX_RINGS], real step,
                                    output tb_line line, output longint words[]);
  bit stop = 0;
  fork
    figure_hold_phase(stop, phases, step);
    begin
      figure_compound_line(what, line, words);
      stop = 1;
    end
  join
endtask

task automatic test_accuracy_compound();
  int full = 0;
  int geometries;
  int samples;
  int cells;
  int coef[PHASES][TAPS];
  real freqs[] = '{0.03, 0.1, 0.17, 0.23, 0.3};
  int variants = $size(FIGURE_COMPOUND_VARIANTS);
  int plan;
  int entries = 0;
  int captures = 0;
  int status;

  void'($value$plusargs("accuracy_full=%d", full));
  geometries = full ? 4 : 1;
  samples = full ? LINE_MAX : 512;
  cells = samples / 4;

  sinc_bank(coef, 0.97);
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  load_patterns();
  for (int r = 0; r < NUM_RINGS; r++) begin
    u_apb.bf_deskew(r, 0);
    u_front_end.latency[r] = 0;
  end

  // pattern 0 sends nothing, so no sample of the tone is blanked
  quiet_zone(0, 0, 0, 100, 0);
  scan_table(8, 4, 16, 0);
  u_front_end.random_data = 0;
  u_front_end.noise = 0.0;
  u_front_end.tone_amplitude = 2040.0;
  clear_scatterers();

  plan = $fopen({capture_dir, "/accuracy_plan.json"}, "w");
  check(plan != 0, $sformatf("cannot open %s/accuracy_plan.json", capture_dir));
  if (plan == 0) return;
  $fwrite(plan, "{\n  \"kind\": \"compound\",\n  \"build\": \"%s\",\n  \"rings\": %0d,\n",
          build_name, NUM_RINGS);
  $fwrite(plan, "  \"spc\": %0d,\n  \"samples\": %0d,\n  \"seed\": %0d,\n", SPC, samples, seed);
  $fwrite(plan, "  \"geometries\": %0d,\n  \"variants\": %0d,\n  \"lines\": [", geometries,
          variants);

  // Each look acquires the tone from its own T0, turned back by the phase of
  // the motion a look. The NCO sits within 0.02 fs of the tone. The coherent
  // line gives every ring the geometry of ring 0 and one tone phase, and takes
  // a tone whose image at twice the tone the filter removes.
  for (int g = 0; g < geometries; g++) begin
    longint rho_sq[MAX_RINGS];
    longint sag[MAX_RINGS];
    int join_depth[MAX_RINGS];
    int ramp_len[MAX_RINGS];
    accuracy_geometry(samples, rho_sq, sag, join_depth, ramp_len);
    for (int v = 0; v < variants; v++) begin
      tb_line line;
      longint words[];
      real phases[MAX_RINGS];
      string file_name = $sformatf("line_%s_%04d.json", build_name, captures);
      bit coherent = v == variants - 1;
      int looks = coherent ? figure_compound_full_looks() : FIGURE_COMPOUND_VARIANTS[v];
      bit rotate_off = v == 2;
      real tone = coherent ? freqs[1+g%4] : freqs[(v+g)%freqs.size()];
      real offset = real'($urandom_range(400)) / 10000.0 - 0.02;
      int nco = int'($floor((tone + offset) * 65536.0 + 0.5));
      real fraction = 0.9 * real'($urandom_range(1000)) / 1000.0;
      int live = 0;
      int first;
      int last;
      int shift = coherent ? 1 : figure_compound_shift(looks);
      int pri;
      u_front_end.tone_freq = tone;
      foreach (phases[r]) phases[r] = 2.0 * FIGURE_PI * real'($urandom_range(65535)) / 65536.0;
      if (coherent) begin
        for (int r = 1; r < NUM_RINGS; r++) begin
          rho_sq[r] = rho_sq[0];
          sag[r] = sag[0];
          join_depth[r] = join_depth[0];
          ramp_len[r] = ramp_len[0];
          phases[r] = phases[0];
          u_apb.bf_ring(r, rho_sq[r], sag[r], join_depth[r], ramp_len[r]);
        end
      end

      // the window starts where every ring has its full weight
      for (int r = 0; r < NUM_RINGS; r++)
      if ((join_depth[r] + ramp_len[r]) / 4 + 1 > live) live = (join_depth[r] + ramp_len[r]) / 4 + 1;
      first = $urandom_range(cells - 2, live);
      last  = $urandom_range(cells, first + 1);
      u_apb.bf_line(samples, 1, 0, 0, 0, MODE_IQ, DECIM_4, nco);
      pri = int'(model.member_duration(u_apb.shadow)) + 16 + $urandom_range(64);
      set_compound(looks, pri, first, last, shift, rotate_off);
      commit_now();
      figure_held_compound($sformatf("geometry %0d looks %0d", g, looks), phases,
                           FIGURE_PI * fraction, line, words);
      if (line == null) continue;
      figure_capture({capture_dir, "/", file_name}, line, words, tone);
      captures++;
      $fwrite(plan, "%s\n    {\"file\": \"%s\", \"geometry\": %0d, \"variant\": %0d,",
              (entries > 0) ? "," : "", file_name, g, v);
      $fwrite(
          plan,
          " \"tone\": %0.6f, \"nco\": %0d, \"looks\": %0d, \"shift\": %0d, \"rotate_off\": %0d,",
          tone, nco, looks, shift, rotate_off);
      $fwrite(plan, " \"fraction\": %0.6f, \"coherent\": %0d,", fraction, coherent);
      figure_write_geometry(plan, rho_sq, sag, join_depth, ramp_len);
      entries++;
    end
  end
  u_front_end.tone_amplitude = 0.0;
  $fwrite(plan, "\n  ]\n}\n");
  $fclose(plan);

  status = $system($sformatf("python3 \"$ALB_ROOT/dv/model/float_das.py\" \"%s\"", capture_dir));
  check(status == 0, $sformatf("float model exit status %0d on %s", status, capture_dir));
endtask

// ---------------------------------------------------------------------------
// Timing of compound lines
// ---------------------------------------------------------------------------
// Cycle P of a compound line from the timing counts, with the C_T0 of its last
// look at the pins. The last firing of a look covers every sample.
function automatic longint figure_compound_p(tb_config cfg, longint last_t0);
  int zone = linedone_last_zone(cfg.zone_mask);
  int factor = 2 << cfg.decim;
  return last_t0 + cfg.rx_origin[zone] / SPC + linedone_blender(
      cfg.coded[zone]
  ) + cfg.samples / SPC - 1 + LINEDONE_IQ_TAIL + (3 * factor - 1) / SPC;
endfunction

// Line done from the timing counts, with the C_T0 of the line's last firing
// at the pins: L + 22 for an RF line, L + 34 + floor((3 D - 1) / SPC) for an
// IQ or B-mode line, P + 44 (large) or P + 45 (small) for a Doppler line and
// P + 83 + C + ceil((M - 1) / 2) for a compound line.
localparam int FIGURE_DONE_RF = 22;
localparam int FIGURE_DONE_IQ = 34;
localparam int FIGURE_DONE_COMPOUND = 83;

function automatic longint figure_done_by_counts(tb_config cfg, longint last_t0);
  int zone = linedone_last_zone(cfg.zone_mask);
  int factor = 2 << cfg.decim;
  longint last_word = last_t0 + cfg.rx_origin[zone] / SPC + linedone_blender(
      cfg.coded[zone]
  ) + cfg.samples / SPC - 1;
  if (cfg.compound)
    return figure_compound_p(cfg, last_t0) + FIGURE_DONE_COMPOUND + cfg.cells() + cfg.ensemble / 2;
  if (cfg.doppler)
    return figure_compound_p(cfg, last_t0) + ((BUILD == BUILD_LARGE) ? 44 : 45);
  if (cfg.mode == MODE_IQ) return last_word + FIGURE_DONE_IQ + (3 * factor - 1) / SPC;
  return last_word + FIGURE_DONE_RF;
endfunction

// A compound line of 64 samples with random looks whose T is at least a
// look's duration, or an RF line of the same zones. Plain zones fire once
// each and make one run of pulser words a firing.
task automatic figure_compound_timing_set(bit compound, bit plain = 0);
  int mask;
  int decim = $urandom_range(DECIM_8, DECIM_4);
  int cells = 64 / (2 << decim);
  int first = $urandom_range(cells - 1);
  int pri, longest;
  if (plain) begin
    random_zones(64, $urandom_range(3, 1), mask);
    linedone_marker(mask);
  end else figure_marker_zones(mask);
  if (compound) begin
    u_apb.bf_line(64, mask, 0, $urandom_range(8), $urandom_range(12), MODE_IQ, decim,
                  $urandom_range(16'hFFFF));
    pri = int'(model.member_duration(u_apb.shadow)) + $urandom_range(40);
    longest = (HISTORY_DEPTH / 2) / pri;
    if (longest > MEMBERS_MAX) longest = MEMBERS_MAX;
    if (longest < 2) longest = 2;
    set_compound($urandom_range(longest, 2), pri, first, $urandom_range(cells, first + 1),
                 $urandom_range(COMPOUND_SHIFT_MAX), $urandom_range(1));
  end else begin
    u_apb.bf_line(64, mask, 0, $urandom_range(8), $urandom_range(12));
    set_compound(2, 0, 0, 1, 0, 0, 0);
  end
  commit_now();
endtask

// Fires a line at the entry, then places the step onto the next entry so
// that it is decided `offset` cycles after the line done that the counts
// give from the C_T0 of the last firing at the pins. The step is refused at
// offset 0 and fires a line at offset 1. Every firing must make one run of
// pulser words.
task automatic figure_done_crossing(string what, int entry, int offset,
                                    output longint seen_offset);
  tb_config cfg = u_apb.shadow;
  int firings = cfg.sta ? $countones(cfg.sta_mask & cfg.ring_mask()) :
      doppler_firings(cfg) * cfg.members();
  int fired_before = scan.count_fired;
  int model_refused = scan.count_refused;
  logic [31:0] fired_count, refused_count;
  longint last_t0, done, sampling_edge;
  tb_line line;
  seen_offset = -1;

  u_pulser.on_cycles.delete();
  travel(scan.active.scan[entry] - 1 + count_offset, LINEDONE_PERIOD);
  u_encoder.step(1);
  u_encoder.hold(TX_TO_DECODE + 4);
  if (scan.count_fired != fired_before + 1) begin
    check(0, $sformatf("%s: the line did not fire", what));
    return;
  end
  line = scan.last_fired;
  u_encoder.step(1);
  u_encoder.hold(LINEDONE_PERIOD);
  u_apb.read(REG_CNT_FIRED, fired_count);
  u_apb.read(REG_CNT_REFUSED, refused_count);

  while (u_pulser.on_cycles.size() < firings && cycle < line.done_cycle) @(posedge clk);
  if (u_pulser.on_cycles.size() < firings) begin
    check(0, $sformatf(
          "%s: %0d of %0d firings seen at the pins", what, u_pulser.on_cycles.size(), firings));
    return;
  end
  last_t0 = u_pulser.on_cycles[firings-1];
  done = figure_done_by_counts(cfg, last_t0);
  sampling_edge = done + offset - LINEDONE_STEP;
  check(line.done_cycle == done, $sformatf(
        "%s: line %0d done in cycle %0d by the model, %0d by the counts",
        what,
        line.number,
        line.done_cycle,
        done
        ));
  if (cycle >= sampling_edge - 2) begin
    check(0, $sformatf("%s: cycle %0d is past the sampling edge %0d", what, cycle, sampling_edge));
    return;
  end

  while (cycle < sampling_edge - 2) @(posedge clk);
  u_encoder.step(1);
  u_encoder.hold(TX_TO_DECODE + 8);
  u_apb.read_check(REG_CNT_FIRED, fired_count + 32'(offset));
  u_apb.read_check(REG_CNT_REFUSED, refused_count + 32'(1 - offset));
  check(
      scan.count_fired == fired_before + 1 + offset && scan.count_refused ==
          model_refused + 1 - offset,
      $sformatf(
      "%s: the model fired %0d and refused %0d",
      what,
      scan.count_fired - fired_before - 1,
      scan.count_refused - model_refused
      ));
  seen_offset = done - line.done_cycle;
  wait_records();
endtask

task automatic test_latency_compound(int lines);
  int chunk_size = 25;
  int probes = 8;
  longint low[5], high[5];
  int counted[5];
  longint tx_low[2], tx_high[2];
  int tx_counted[2];
  int looks = 0;
  int firings = 0;
  int busy_stream = 0;
  int configs = 0;
  int compound_lines = 0;
  bit stop;
  void'($value$plusargs("lines=%d", lines));
  watchdog_limit = 2_000_000 + 6000 * longint'(lines);
  base_setup(64, 1, 16, 2, 1);
  source_random();
  u_sink.ready_percent = 70;
  u_apb.idle_max = 3;
  u_pulser.on_cycles.delete();
  fired_log.delete();
  figure_first_beat.delete();
  figure_first_idle.delete();
  figure_stream_watch = 1;

  // every fourth set is an RF line, the reference of the stream timing
  for (int done = 0; done < lines; done += chunk_size) begin
    int chunk = (lines - done > chunk_size) ? chunk_size : lines - done;
    stop = 0;
    set_scan(0);
    figure_compound_timing_set(configs % 4 != 3);
    configs++;
    set_scan(1);
    fork
      apb_traffic(stop);
      begin
        run_lines(chunk, 20 + $urandom_range(10), 1, 4);
        u_encoder.trim(64);
        glitch_burst();
        stop = 1;
      end
    join
  end
  wait_records();
  figure_stream_watch = 0;

  // groups: 0 firing T0 off the counts, 1 look spacing off m T, 2 first beat
  // of a compound record after P + 64, 3 first beat of an RF record after its
  // first payload word, 4 line done off the counts
  foreach (counted[g]) counted[g] = 0;
  foreach (tx_counted[g]) tx_counted[g] = 0;
  foreach (fired_log[i]) begin
    tb_line line = fired_log[i];
    tb_config cfg = line.cfg;
    longint edge_cycle = line.decode_cycle - TX_TO_DECODE;
    longint t0 = observed_t0(line);
    longint look_zero = -1;
    longint last_look = -1;
    longint value;
    int group;
    if (t0 < 0) begin
      check(0, $sformatf("line %0d: no pulse after encoder edge %0d", line.number, edge_cycle));
      break;
    end
    value = t0 - edge_cycle;
    check(value == TX_LATENCY, $sformatf(
          "line %0d (%s, %0d firings): encoder edge %0d to T0 %0d cycles, expected %0d",
          line.number,
          line.reverse ? "reverse" : "forward",
          line.firings.size(),
          edge_cycle,
          value,
          TX_LATENCY
          ));
    group = line.reverse;
    if (tx_counted[group] == 0 || value < tx_low[group]) tx_low[group] = value;
    if (tx_counted[group] == 0 || value > tx_high[group]) tx_high[group] = value;
    tx_counted[group]++;
    if (cfg.compound) compound_lines++;

    // every firing from the pins, against the timing counts
    foreach (line.firings[j]) begin
      tb_firing firing = line.firings[j];
      longint   seen = figure_first_on(firing.t0_cycle - 32);
      value = seen - firing.t0_cycle;
      check(seen >= 0 && value == 0, $sformatf(
            "line %0d firing %0d (look %0d): T0 at cycle %0d, %0d cycles off the counts",
            line.number,
            j,
            firing.member,
            seen,
            value
            ));
      if (counted[0] == 0 || value < low[0]) low[0] = value;
      if (counted[0] == 0 || value > high[0]) high[0] = value;
      counted[0]++;
      firings++;
      last_look = seen;
      if (!firing.member_first) continue;
      if (firing.member == 0) look_zero = seen;
      else begin
        value = seen - look_zero - longint'(firing.member) * cfg.pri;
        check(value == 0, $sformatf(
              "line %0d: look %0d T0 %0d cycles after look 0, expected %0d T = %0d",
              line.number,
              firing.member,
              seen - look_zero,
              firing.member,
              longint'(firing.member) * cfg.pri
              ));
        if (counted[1] == 0 || value < low[1]) low[1] = value;
        if (counted[1] == 0 || value > high[1]) high[1] = value;
        counted[1]++;
        looks++;
      end
    end

    // first beat after P + 64, or after the first RF word
    if (!figure_first_beat.exists(line.number)) begin
      check(0, $sformatf("line %0d: no record seen on the stream", line.number));
      continue;
    end
    if (!figure_first_idle[line.number]) begin
      busy_stream++;
      continue;
    end
    if (cfg.compound) begin
      longint p = figure_compound_p(cfg, last_look);
      check(p == model.pair_cycle(line, cfg.cells() - 1), $sformatf(
            "line %0d: P in cycle %0d by the counts, %0d by the model",
            line.number,
            p,
            model.pair_cycle(
                line, cfg.cells() - 1
            )
            ));
      value = figure_first_beat[line.number] - p - COMPOUND_LATENCY;
      group = 2;
    end else begin
      value = figure_first_beat[line.number] - model.first_word_cycle(line) - IQ_RF_LATENCY;
      group = 3;
    end
    if (counted[group] == 0 || value < low[group]) low[group] = value;
    if (counted[group] == 0 || value > high[group]) high[group] = value;
    counted[group]++;
  end
  check(tx_counted[0] > 0 && tx_counted[1] > 0, "lines missing in one direction");
  check(counted[1] > 0, "no look after the first seen");
  check(counted[2] > 0 && counted[3] > 0, "no timed compound or RF record");
  for (int g = 2; g < 4; g++)
    check(counted[g] == 0 || low[g] == high[g], $sformatf(
          "first record beat of %s lines varies, %0d..%0d cycles",
          (g == 2) ? "compound" : "RF",
          low[g],
          high[g]
          ));
  check(low[2] == low[3], $sformatf(
        "compound records %0d cycles after P + 64, RF records %0d cycles after their first payload word",
        low[2],
        low[3]
        ));

  // line done against the counts, by crossings decided in its cycle and the next
  u_sink.ready_percent = 100;
  u_apb.idle_max = 0;
  set_scan(0);
  scan_table(8, 2, 32, 0);
  for (int probe = 0; probe < probes; probe++) begin
    longint seen_offset;
    set_scan(0);
    travel(count_offset + 2, LINEDONE_PERIOD);
    figure_compound_timing_set(1, 1);
    set_scan(1);
    figure_done_crossing($sformatf("line done probe %0d", probe), 0, probe % 2, seen_offset);
    if (seen_offset < 0) continue;
    if (counted[4] == 0 || seen_offset < low[4]) low[4] = seen_offset;
    if (counted[4] == 0 || seen_offset > high[4]) high[4] = seen_offset;
    counted[4]++;
  end
  set_scan(0);
  check(counted[4] == probes, $sformatf("%0d of %0d line done probes completed", counted[4], probes
        ));

  $display(
      "tb_top latency_compound %s: %0d configurations, %0d compound lines, transmit forward %0d lines %0d..%0d cycles, reverse %0d lines %0d..%0d cycles",
      build_name, configs, compound_lines, tx_counted[0], tx_low[0], tx_high[0], tx_counted[1],
      tx_low[1], tx_high[1]);
  $display(
      "tb_top latency_compound %s: %0d firings against the timing counts, %0d..%0d cycles off, look spacing m T on %0d looks, %0d..%0d cycles off",
      build_name, firings, low[0], high[0], looks, low[1], high[1]);
  $display(
      "tb_top latency_compound %s: first record beat after P + 64, %0d lines %0d..%0d cycles, RF first beat after the first payload word %0d lines %0d..%0d cycles, %0d records behind a busy stream not timed",
      build_name, counted[2], low[2], high[2], counted[3], low[3], high[3], busy_stream);
  $display(
      "tb_top latency_compound %s: line done at P + 83 + C + ceil((M - 1) / 2), %0d probes, model %0d..%0d cycles off the counts, crossings refused in its cycle and fired in the next",
      build_name, counted[4], low[4], high[4]);
endtask

// ---------------------------------------------------------------------------
// Line rate of a compound line
// ---------------------------------------------------------------------------
task automatic figure_line_rate_compound(int looks, int lines);
  int fired[2], dropped[2], overranged[2], refused[2];
  int model_fired[2], model_refused[2];
  longint busy = 0;
  int pri;
  int cells = 4096 / 4;
  tb_line line;
  longint words[];
  u_sink.ready_percent = 100;
  u_apb.bf_line(4096, u_apb.shadow.zone_mask, 0, 0, 0, MODE_IQ, DECIM_4, $urandom_range(16'hFFFF));
  pri = int'(model.member_duration(u_apb.shadow));
  scan_table(8, 1, 400, 0);

  // one cycle short of a look's duration, every look after the first is late
  set_compound(looks, pri - 1, 0, cells, figure_compound_shift(looks), 0);
  commit_now();
  figure_line("compound line one cycle short", 0, 0, 0, looks, line, words);
  check(line != null && line.pri_late && seen_trailer[0][10] == 1'b1, $sformatf(
        "M %0d, T %0d, one cycle short of a look: no look late", looks, pri - 1));
  set_compound(looks, pri, 0, cells, figure_compound_shift(looks), 0);
  commit_now();
  figure_line("compound line at the look's duration", 0, 0, 0, looks, line, words);
  check(line != null && !line.pri_late && seen_trailer[0][10] == 1'b0, $sformatf(
        "M %0d, T %0d, a look's duration: a look late", looks, pri));
  fired_log.delete();
  u_sink.ready_percent = 60;

  // forward from below the table, so that the scan arms going forward
  u_encoder.move_to(0, 4);
  u_encoder.move_to(7, 4);
  set_scan(1);
  u_encoder.hold(100);
  u_apb.bf_status(fired[0], dropped[0], overranged[0], refused[0]);
  model_fired[0]   = scan.count_fired;
  model_refused[0] = scan.count_refused;

  // one crossing every 2,000 cycles
  for (int i = 0; i < lines; i++) begin
    u_encoder.step(1);
    u_encoder.hold(2000 - 1);
  end
  wait_records();
  u_apb.bf_status(fired[1], dropped[1], overranged[1], refused[1]);
  model_fired[1]   = scan.count_fired;
  model_refused[1] = scan.count_refused;

  figure_busy_time(busy);
  check(fired_log.size() > 0 && fired_log[0].firings.size() == looks,
        "the compound line fires too few looks");
  foreach (fired_log[i])
    check(!fired_log[i].pri_late, $sformatf("line %0d: a look started late", fired_log[i].number));
  check(fired[1] - fired[0] == model_fired[1] - model_fired[0], $sformatf(
        "%0d lines fired, the model fired %0d", fired[1] - fired[0], model_fired[1] - model_fired[0]
        ));
  check(refused[1] - refused[0] == model_refused[1] - model_refused[0], $sformatf(
        "%0d crossings refused, the model refused %0d",
        refused[1] - refused[0],
        model_refused[1] - model_refused[0]
        ));
  check(fired[1] - fired[0] + refused[1] - refused[0] == lines, $sformatf(
        "%0d crossings, %0d fired and %0d refused",
        lines,
        fired[1] - fired[0],
        refused[1] - refused[0]
        ));
  check(busy > 0, "no line in flight seen");
  $display(
      "tb_top line_rate_compound %s: compound line M %0d N 4096 D 4, rx_origin 0, dead time 0, T %0d cycles (a look's duration, one cycle less is late), %0d crossings at 32 kHz, %0d fired, %0d refused, %0d dropped, line in flight %0d cycles, best rate %0.2f kHz",
      build_name, looks, pri, lines, fired[1] - fired[0], refused[1] - refused[0],
      dropped[1] - dropped[0], busy, 64000.0 / real'(busy));
  set_scan(0);
  u_sink.ready_percent = 100;
endtask

task automatic test_line_rate_compound();
  int lines = 16;
  int zone;
  int delays[MAX_RINGS];
  void'($value$plusargs("lines=%d", lines));
  base_setup(4096, 1);
  pulse_marker();
  for (int z = 0; z < ZONES; z++) if (u_apb.shadow.zone_mask[z]) zone = z;

  // noise well below full scale, which no look saturates
  clear_scatterers();
  u_front_end.random_data = 0;
  u_front_end.noise = 300.0;

  // the best rate, with no receive origin and no dead time
  for (int r = 0; r < MAX_RINGS; r++) delays[r] = u_apb.shadow.tx_delay[zone][r];
  u_apb.bf_zone(zone, delays, 1, 0, 0, 0);
  u_apb.bf_line(4096, 1 << zone, 0, 0, 0);
  figure_line_rate_compound(4, lines);
  figure_line_rate_compound(16, lines);
endtask

// ---------------------------------------------------------------------------
// B-mode lines
// ---------------------------------------------------------------------------
// Counts of the timing table, kept apart from the model
localparam int FIGURE_TRANSMIT = 26;
localparam int FIGURE_PAIR = 13;
localparam int FIGURE_RF = 2;
localparam int FIGURE_DOPPLER = 24;
localparam int FIGURE_COMPOUND = 64;
localparam int FIGURE_DETECTOR = 16;

localparam int FIGURE_BMODE_SAMPLES = 4096;
localparam int FIGURE_BMODE_ECHOES = 300;
localparam int FIGURE_BMODE_GEOMETRIES = 3;
localparam int FIGURE_BMODE_KINDS = 10;
localparam int FIGURE_BMODE_DRAWS = 20;
localparam int FIGURE_BMODE_COMPOUND_DRAWS = 8;
localparam int FIGURE_BMODE_LOOKS = 4;
localparam real FIGURE_BMODE_FREQ = 0.15;
localparam real FIGURE_BMODE_WIDTH = 3.0;
localparam real FIGURE_BMODE_TONES[5] = '{0.03, 0.1, 0.17, 0.23, 0.3};
localparam real FIGURE_BMODE_TONE_LEVELS[5] = '{2040.0, 700.0, 200.0, 60.0, 20.0};
localparam int FIGURE_BMODE_TONE_DECIM[5] = '{DECIM_2, DECIM_4, DECIM_8, DECIM_2, DECIM_4};

// Echo amplitudes span 2 to 1,000 LSB. No three strong echoes meet often
// enough to saturate the 18-bit chain, which the figure lines check.
localparam real FIGURE_BMODE_ECHO_MIN = 2.0;
localparam real FIGURE_BMODE_ECHO_DECADES = 2.7;

// axial motion of the compound set a look, in quarter wavelengths
localparam real FIGURE_BMODE_MOTION = 0.3;

string figure_bmode_entries[$];

// beats of each record by line number, counted at the handshake
bit figure_beat_watch;
bit figure_beat_open;
int figure_beat_line;
int figure_record_beats[int];

always @(negedge clk) begin
  if (!figure_beat_watch || rst_n !== 1'b1) figure_beat_open = 0;
  else if (tvalid === 1'b1 && tready === 1'b1) begin
    if (!figure_beat_open) begin
      figure_beat_open = 1;
      figure_beat_line = int'(tdata[63:32]);
      figure_record_beats[figure_beat_line] = 0;
    end
    figure_record_beats[figure_beat_line]++;
    if (tlast === 1'b1) figure_beat_open = 0;
  end
end

function automatic int figure_clamp(longint value, longint low, longint high);
  if (value < low) return int'(low);
  if (value > high) return int'(high);
  return int'(value);
endfunction

// count field, B-mode bit and beats of a kept record
class figure_bmode_record;
  int count;
  int flag;
  int beats;
endclass

// One line of a single zone, or of the looks of a compound line, with its
// tone phases held to the firings when `held` is set
task automatic figure_bmode_fire(string what, bit held, real phases[MAX_RINGS], output tb_line line,
                                 output longint words[], output figure_bmode_record record);
  bit stop = 0;
  int firings = u_apb.shadow.compound ? u_apb.shadow.ensemble : 1;
  record = new();
  figure_beat_watch = 1;
  figure_record_beats.delete();
  if (held) begin
    fork
      figure_hold_phase(stop, phases);
      begin
        figure_line(what, 0, 0, 0, firings, line, words);
        stop = 1;
      end
    join
  end else figure_line(what, 0, 0, 0, firings, line, words);
  figure_beat_watch = 0;
  if (line == null) return;
  record.count = int'(seen_header[0][31:16]);
  record.flag  = int'(seen_header[0][13]);
  record.beats = figure_record_beats.exists(line.number) ? figure_record_beats[line.number] : 0;
  check(record.beats > 0, $sformatf("%s: no beat of line %0d counted", what, line.number));
endtask

// real levels 1024 log2 p of the line's pairs with p > 0, sorted
function automatic void figure_bmode_levels(longint words[], int cells, ref real levels[$]);
  levels.delete();
  for (int c = 0; c < cells; c++) begin
    longint power = words[2*c] * words[2*c] + words[2*c+1] * words[2*c+1];
    if (power > 0) levels.push_back(1024.0 * $ln(real'(power)) / $ln(2.0));
  end
  levels.sort();
endfunction

// Random walk of the gain table from g_0 with steps up to `step`
function automatic void figure_gain_walk(output int gains[GAIN_POINTS], input int start, int step);
  longint value = start;
  foreach (gains[j]) begin
    gains[j] = figure_clamp(value, -32768, 32767);
    value = gains[j] + longint'($urandom_range(2 * step)) - step;
  end
endfunction

function automatic int figure_gain_mean(int gains[GAIN_POINTS]);
  longint total = 0;
  foreach (gains[j]) total += gains[j];
  return int'(total / GAIN_POINTS);
endfunction

// A, F and the gain table of a B-mode line, by the kind of draw, set against
// the levels of the line's pairs so that most draws leave bytes between the
// clamps. A byte of 127 needs v = 127 x 2^16 / A.
function automatic string figure_bmode_draw(int kind, real levels[$], output int slope,
                                            output int floor_level, output int gains[GAIN_POINTS]);
  int size = levels.size();
  longint low = (size > 0) ? longint'(levels[size*5/100]) : 0;
  longint high = (size > 0) ? longint'(levels[size*99/100]) : 0;
  longint middle = (size > 0) ? longint'(levels[size/2]) : 0;
  longint span = (high - low > 1) ? high - low : 1;
  int fitted = figure_clamp(255 * 65536 / span, 1, 4095);
  case (kind)
    0: begin
      slope = 4095;
      gains[0] = int'($urandom_range(4000)) - 2000;
      for (int j = 1; j < GAIN_POINTS; j++) gains[j] = gains[j-1] + ($urandom_range(1) ? 1 : -1);
      floor_level = figure_clamp(middle + gains[0] - 127 * 65536 / slope, 0, 65535);
      return "A 4095 with gain steps of one unit";
    end
    1, 3: begin
      slope = $urandom_range(4095, 1);
      figure_gain_walk(gains, int'($urandom_range(8000)) - 4000, 3000);
      floor_level = figure_clamp(low + longint'($urandom_range(int'(span))) + figure_gain_mean(gains
                                 ) - 127 * 65536 / slope, 0, 65535);
      return "random A with a gain walk";
    end
    2: begin
      slope = fitted;
      figure_gain_walk(gains, int'($urandom_range(600)) - 300, 300);
      floor_level = figure_clamp(low + figure_gain_mean(gains), 0, 65535);
      return "A fitted to the levels";
    end
    4: begin
      int top = int'($urandom_range(40000)) - 20000;
      slope = figure_clamp(fitted / 2, 1, 4095);
      foreach (gains[j]) gains[j] = top * j / (GAIN_POINTS - 1);
      floor_level = figure_clamp(low + figure_gain_mean(gains), 0, 65535);
      return "A fitted with a steep gain ramp";
    end
    5: begin
      slope = 0;
      foreach (gains[j]) gains[j] = int'($urandom_range(65535)) - 32768;
      floor_level = $urandom_range(65535);
      return "A 0";
    end
    6: begin
      slope = $urandom_range(4095);
      foreach (gains[j]) gains[j] = int'($urandom_range(65535)) - 32768;
      floor_level = $urandom_range(65535);
      return "every field random";
    end
    7: begin
      slope = $urandom_range(4095);
      foreach (gains[j]) gains[j] = $urandom_range(32767);
      floor_level = 0;
      return "F 0";
    end
    8: begin
      slope = $urandom_range(4095);
      foreach (gains[j]) gains[j] = -int'($urandom_range(32768));
      floor_level = 65535;
      return "F 65535";
    end
    default: begin
      slope = 4095;
      foreach (gains[j]) gains[j] = (j % 2) ? 32767 : -32768;
      floor_level = figure_clamp(middle - 127 * 65536 / slope, 0, 65535);
      return "A 4095 with the largest gain steps";
    end
  endcase
endfunction

function automatic string figure_join_long(longint values[]);
  string text = "";
  foreach (values[i]) text = {text, $sformatf("%0d%s", values[i], (i < values.size() - 1) ? ", " : "")};
  return text;
endfunction

function automatic string figure_record_text(figure_bmode_record record);
  return $sformatf("{\"count\": %0d, \"flag\": %0d, \"beats\": %0d}", record.count, record.flag,
                   record.beats);
endfunction

// pairs of the IQ line and bytes of the B-mode line, with both records
task automatic figure_bmode_write(string file_name, tb_config cfg, longint pairs[],
                                  figure_bmode_record iq, longint bytes[],
                                  figure_bmode_record bmode);
  int file = $fopen(file_name, "w");
  if (file == 0) begin
    check(0, $sformatf("cannot open %s", file_name));
    return;
  end
  $fwrite(file, "{\n  \"build\": \"%s\",\n  \"rings\": %0d,\n  \"spc\": %0d,\n", build_name,
          NUM_RINGS, SPC);
  $fwrite(file, "  \"samples\": %0d,\n  \"decim\": %0d,\n  \"nco\": %0d,\n  \"looks\": %0d,\n",
          cfg.samples, cfg.decim, cfg.nco, cfg.compound ? cfg.ensemble : 0);
  $fwrite(file, "  \"slope\": %0d,\n  \"floor\": %0d,\n  \"gain\": [%s],\n", cfg.bmode_slope,
          cfg.bmode_floor, figure_join_gain(cfg.gain));
  $fwrite(file, "  \"iq_record\": %s,\n  \"bmode_record\": %s,\n", figure_record_text(iq),
          figure_record_text(bmode));
  $fwrite(file, "  \"words\": [%s],\n", figure_join_long(pairs));
  $fwrite(file, "  \"bytes\": [%s]\n}\n", figure_join_long(bytes));
  $fclose(file);
endtask

task automatic figure_bmode_plan();
  int plan = $fopen({capture_dir, "/bmode_plan.json"}, "w");
  check(plan != 0, $sformatf("cannot open %s/bmode_plan.json", capture_dir));
  if (plan == 0) return;
  $fwrite(plan, "{\n  \"build\": \"%s\",\n  \"rings\": %0d,\n  \"spc\": %0d,\n  \"seed\": %0d,\n",
          build_name, NUM_RINGS, SPC, seed);
  $fwrite(plan, "  \"lines\": [\n");
  foreach (figure_bmode_entries[i])
    $fwrite(plan, "    %s%s\n", figure_bmode_entries[i],
            (i < figure_bmode_entries.size() - 1) ? "," : "");
  $fwrite(plan, "  ]\n}\n");
  $fclose(plan);
endtask

// One IQ line and B-mode lines of the same input with the draws of `kinds`.
// The first B-mode line of a tone set is also captured with its
// acquisitions for the float delay-and-sum chain.
task automatic figure_bmode_set(string what, bit held, real phases[MAX_RINGS], int kinds[$]);
  tb_line line;
  longint pairs[], bytes[];
  figure_bmode_record iq, record;
  real levels[$];
  int cells = u_apb.shadow.cells();
  int gains[GAIN_POINTS];
  foreach (gains[j]) gains[j] = 0;
  set_bmode(0, 0, gains, 0);
  commit_now();
  figure_bmode_fire({what, " IQ line"}, held, phases, line, pairs, iq);
  if (line == null) return;
  figure_bmode_levels(pairs, cells, levels);
  check(levels.size() > cells / 4, $sformatf(
        "%s: %0d of %0d pairs with p > 0, too few to draw the settings", what, levels.size(), cells));
  foreach (kinds[b]) begin
    int slope, floor_level;
    string draw = figure_bmode_draw(kinds[b], levels, slope, floor_level, gains);
    string file_name = $sformatf("bmode_%s_%03d.json", build_name, figure_bmode_entries.size());
    string chain = "";
    set_bmode(slope, floor_level, gains, 1);
    commit_now();
    figure_bmode_fire($sformatf("%s B-mode line, %s", what, draw), held, phases, line, bytes,
                      record);
    if (line == null) continue;
    figure_bmode_write({capture_dir, "/", file_name}, line.cfg, pairs, iq, bytes, record);
    if (held && b == 0) begin
      chain = $sformatf("tone_%s_%03d.json", build_name, figure_bmode_entries.size());
      figure_capture({capture_dir, "/", chain}, line, bytes, u_front_end.tone_freq);
      chain = $sformatf(", \"chain\": \"%s\"", chain);
    end
    figure_bmode_entries.push_back(
        $sformatf("{\"file\": \"%s\", \"draw\": \"%s\"%s}", file_name, draw, chain));
  end
endtask

// Quiet zone and echoes of scatterers on every ring, pulses at 0.15 fs
task automatic figure_bmode_echoes(int samples);
  int coef[PHASES][TAPS];
  sinc_bank(coef, 0.97);
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  load_patterns();
  random_rings();
  for (int r = 0; r < NUM_RINGS; r++) begin
    u_apb.bf_deskew(r, 0);
    u_front_end.latency[r] = 0;
  end
  quiet_zone(0, 0, 0, $urandom_range(100), 0);
  scan_table(8, 4, 16, 0);
  u_front_end.random_data = 0;
  u_front_end.noise = 0.0;
  u_front_end.tone_amplitude = 0.0;
  u_front_end.pulse_freq = FIGURE_BMODE_FREQ;
  u_front_end.pulse_width = FIGURE_BMODE_WIDTH;
  echo_transmit = 0;
  u_front_end.two_way = 0;
  clear_scatterers();
  for (int i = 0; i < FIGURE_BMODE_ECHOES; i++) begin
    real depth = real'($urandom_range(samples - 32, 16)) + real'($urandom_range(15)) / 16.0;
    real decades = FIGURE_BMODE_ECHO_DECADES * real'($urandom_range(1000)) / 1000.0;
    add_scatterer(depth, FIGURE_BMODE_ECHO_MIN * (10.0 ** decades));
  end
endtask

task automatic test_bmode_figures();
  int samples = FIGURE_BMODE_SAMPLES;
  int nco = int'($floor(FIGURE_BMODE_FREQ * 65536.0 + 0.5));
  real phases[MAX_RINGS];
  int kinds[$];
  int status;
  foreach (phases[r]) phases[r] = 0.0;
  figure_bmode_entries.delete();

  // still echoes at D = 2, 4 and 8, every kind of draw twice
  for (int b = 0; b < FIGURE_BMODE_DRAWS; b++) kinds.push_back(b % FIGURE_BMODE_KINDS);
  for (int g = 0; g < FIGURE_BMODE_GEOMETRIES; g++) begin
    figure_bmode_echoes(samples);
    for (int decim = DECIM_2; decim <= DECIM_8; decim++) begin
      u_apb.bf_line(samples, 1, 0, 0, 0, MODE_IQ, decim, nco);
      figure_bmode_set($sformatf("geometry %0d echoes D %0d", g, 2 << decim), 0, phases, kinds);
    end
  end

  // The same echoes moving away by a share of a quarter wavelength a look,
  // so that the compound line carries phase words other than 0
  begin
    real quarter = 1.0 / (2.0 * FIGURE_BMODE_FREQ);
    real depths[$] = scatter_depth;
    real amplitudes[$] = scatter_amp;
    int pri;
    u_apb.bf_line(samples, 1, 0, 0, 0, MODE_IQ, DECIM_4, nco);
    pri = int'(model.member_duration(u_apb.shadow)) + 16;
    clear_scatterers();
    foreach (depths[i])
      add_mover(depths[i], amplitudes[i], FIGURE_BMODE_MOTION * quarter / real'(pri));
    set_compound(FIGURE_BMODE_LOOKS, pri, 0, samples / 4, figure_compound_shift(FIGURE_BMODE_LOOKS));
    kinds.delete();
    for (int b = 0; b < FIGURE_BMODE_COMPOUND_DRAWS; b++) kinds.push_back(b % FIGURE_BMODE_KINDS);
    figure_bmode_set("compound echoes", 0, phases, kinds);
    set_compound(2, 0, 0, 1, 0, 0, 0);
  end
  clear_scatterers();

  // Tones held to the firings for the float delay-and-sum chain, on rings
  // whose weighted taps stay inside the delay window
  begin
    longint rho_sq[MAX_RINGS];
    longint sag[MAX_RINGS];
    int join_depth[MAX_RINGS];
    int ramp_len[MAX_RINGS];
    accuracy_geometry(samples, rho_sq, sag, join_depth, ramp_len);
    quiet_zone(0, 0, 0, 100, 0);
    kinds = '{2, 0};
    foreach (FIGURE_BMODE_TONES[t]) begin
      real tone = FIGURE_BMODE_TONES[t];
      u_front_end.tone_freq = tone;
      u_front_end.tone_amplitude = FIGURE_BMODE_TONE_LEVELS[t];
      foreach (phases[r]) phases[r] = 2.0 * FIGURE_PI * real'($urandom_range(65535)) / 65536.0;
      u_apb.bf_line(samples, 1, 0, 0, 0, MODE_IQ, FIGURE_BMODE_TONE_DECIM[t], int'($floor(
                    tone * 65536.0 + 0.5)));
      figure_bmode_set($sformatf("tone %0.2f fs", tone), 1, phases, kinds);
    end
    u_front_end.tone_amplitude = 0.0;
  end
  figure_bmode_plan();

  status = $system($sformatf("python3 \"$ALB_ROOT/dv/model/bmode.py\" report \"%s\"", capture_dir));
  check(status == 0, $sformatf("B-mode figures exit status %0d on %s", status, capture_dir));
endtask

// ---------------------------------------------------------------------------
// Timing of B-mode lines
// ---------------------------------------------------------------------------
localparam int FIGURE_TIMING_KINDS = 8;

function automatic string figure_timing_name(int kind);
  case (kind)
    0, 2: return "B-mode";
    1: return "RF";
    3: return "IQ";
    4: return "B-mode compound";
    5: return "Doppler";
    6: return "B-mode STA";
    default: return "compound";
  endcase
endfunction

// A short line of the kind, written to the shadow and not committed. Even
// kinds are B-mode lines, so every change of kind toggles BMODE. With `plain`
// every zone is uncoded and fires once, one run of pulser words a firing.
task automatic figure_bmode_timing_set(int kind, bit plain = 0);
  int mask;
  int taps[WALL_TAPS];
  int gains[GAIN_POINTS];
  int decim = $urandom_range(DECIM_8, DECIM_2);
  int nco = $urandom_range(16'hFFFF);
  int dead_time = $urandom_range(8);
  int blank_guard = $urandom_range(12);
  int samples = 64;
  int pri, longest;
  if (plain) begin
    random_zones(samples, $urandom_range(3, 1), mask);
    linedone_marker(mask);
  end else figure_marker_zones(mask);
  foreach (taps[j]) taps[j] = int'($urandom_range(2 * FIGURE_WALL_ONE)) - FIGURE_WALL_ONE;
  set_doppler(2, 0, 0, 0, taps, 0);
  set_compound(2, 0, 0, 1, 0, 0, 0);
  set_sta(0, 0, 0);
  if (kind == 4 || kind == 5 || kind == 7) decim = $urandom_range(DECIM_8, DECIM_4);
  case (kind)
    1: u_apb.bf_line(samples, mask, 0, dead_time, blank_guard);
    4, 5, 7: begin
      int cells = samples / (2 << decim);
      u_apb.bf_line(samples, mask, 0, dead_time, blank_guard, MODE_IQ, decim, nco);
      pri = int'(model.member_duration(u_apb.shadow)) + $urandom_range(40);
      longest = (HISTORY_DEPTH / 2) / pri;
      if (longest > MEMBERS_MAX) longest = MEMBERS_MAX;
      if (longest < 2) longest = 2;
      if (kind == 5) begin
        int ensemble = $urandom_range(longest, 2);
        int gate = $urandom_range(3);
        while (cells % (1 << gate) != 0) gate--;
        set_doppler(ensemble, gate, $urandom_range((ensemble - 2 < 3) ? ensemble - 2 : 3), pri,
                    taps);
      end else begin
        int first = $urandom_range(cells - 1);
        set_compound($urandom_range(longest, 2), pri, first, $urandom_range(cells, first + 1),
                     $urandom_range(COMPOUND_SHIFT_MAX), $urandom_range(1));
      end
    end
    6: begin
      int zone = linedone_last_zone(mask);
      int every = (1 << NUM_RINGS) - 1;
      for (int z = 0; z < ZONES; z++) clear_code(z);
      samples = random_samples(64, 256);
      u_apb.bf_line(samples, 1 << zone, 0, dead_time, blank_guard, MODE_IQ, decim, nco);
      set_sta(($urandom_range(3) == 0) ? every : $urandom_range(every, 1), $urandom_range(3));
    end
    default: u_apb.bf_line(samples, mask, 0, dead_time, blank_guard, MODE_IQ, decim, nco);
  endcase
  foreach (gains[j]) gains[j] = int'($urandom_range(65535)) - 32768;
  set_bmode($urandom_range(4095), $urandom_range(65535), gains, kind % 2 == 0);
  check(u_apb.shadow.causes(NUM_RINGS) == 0, $sformatf(
        "%s set is refused by the model, causes 0x%0h", figure_timing_name(kind),
        u_apb.shadow.causes(NUM_RINGS)));
endtask

// First payload word, or byte, of a record at the line packer by the
// timing counts, from the C_T0 of the line's last firing at the pins
function automatic longint figure_first_payload(tb_line line, longint last_t0);
  tb_config cfg = line.cfg;
  tb_firing last = line.firings[$];
  int factor = cfg.factor();
  longint word0 = last_t0 + cfg.rx_origin[last.zone] / SPC + linedone_blender(last.coded);
  if (cfg.compound) return figure_compound_p(cfg, last_t0) + FIGURE_COMPOUND + FIGURE_DETECTOR;
  if (cfg.doppler)
    return word0 + ((cfg.gate_cells() - 1) * factor + 4 * factor - 1) / SPC + FIGURE_PAIR +
        FIGURE_DOPPLER + FIGURE_DETECTOR;
  if (cfg.mode == MODE_IQ) return word0 + (4 * factor - 1) / SPC + FIGURE_PAIR + FIGURE_DETECTOR;
  return word0 + FIGURE_RF + FIGURE_DETECTOR;
endfunction

task automatic test_latency_bmode(int lines);
  int chunk_size = 10;
  int probes = 3 * FIGURE_TIMING_KINDS;
  longint low[4], high[4];
  int counted[4];
  longint tx_low[2], tx_high[2];
  int tx_counted[2];
  int firings = 0;
  int busy_stream = 0;
  int configs = 0;
  int armed = 0;
  int bmode_lines = 0;
  int bmode_probes = 0;
  int kind_lines[FIGURE_TIMING_KINDS];
  bit stop;
  void'($value$plusargs("lines=%d", lines));
  watchdog_limit = 2_000_000 + 6000 * longint'(lines);
  base_setup(64, 1, 16, 2, 1);
  source_random();
  u_sink.ready_percent = 70;
  u_apb.idle_max = 3;
  u_pulser.on_cycles.delete();
  fired_log.delete();
  figure_first_beat.delete();
  figure_first_idle.delete();
  figure_stream_watch = 1;
  foreach (kind_lines[k]) kind_lines[k] = 0;

  // Odd sets are armed while the scan runs and applied by the sequencer at
  // the next frame end, between two lines. An armed set must be applied
  // before the next one is written, because the shadow is locked until then.
  set_scan(1);
  for (int done = 0; done < lines; done += chunk_size) begin
    int chunk = (lines - done > chunk_size) ? chunk_size : lines - done;
    int kind = configs % FIGURE_TIMING_KINDS;
    stop = 0;
    if (configs % 2 == 0) begin
      set_scan(0);
      figure_bmode_timing_set(kind);
      commit_now();
      set_scan(1);
    end else begin
      int applied = scan.commit_applied;
      int tries = 0;
      figure_bmode_timing_set(kind);
      commit_armed();
      armed++;
      repeat (scan.READY_BOUND + 200) @(posedge clk);
      #1;
      while (scan.commit_applied == applied && tries < 40) begin
        run_lines(1, 20 + $urandom_range(10), 1, 4);
        tries++;
      end
      check(scan.commit_applied == applied + 1, $sformatf(
            "armed %s set not applied after %0d lines", figure_timing_name(kind), tries));
    end
    configs++;
    fork
      apb_traffic(stop);
      begin
        run_lines(chunk, 20 + $urandom_range(10), 1, 4);
        u_encoder.trim(64);
        glitch_burst();
        stop = 1;
      end
    join
  end
  wait_records();
  figure_stream_watch = 0;

  // groups: 0 firing T0 off the counts, 1 first beat after the first payload
  // word of a B-mode record, 2 of any other record, 3 line done probes
  foreach (counted[g]) counted[g] = 0;
  foreach (tx_counted[g]) tx_counted[g] = 0;
  foreach (fired_log[i]) begin
    tb_line line = fired_log[i];
    tb_config cfg = line.cfg;
    longint edge_cycle = line.decode_cycle - TX_TO_DECODE;
    longint t0 = observed_t0(line);
    longint last_t0 = -1;
    longint first_payload;
    longint value;
    int group;
    if (t0 < 0) begin
      check(0, $sformatf("line %0d: no pulse after encoder edge %0d", line.number, edge_cycle));
      break;
    end
    value = t0 - edge_cycle;
    check(value == FIGURE_TRANSMIT, $sformatf(
          "line %0d (%s, %0d firings): encoder edge %0d to T0 %0d cycles, expected %0d",
          line.number, line.reverse ? "reverse" : "forward", line.firings.size(), edge_cycle,
          value, FIGURE_TRANSMIT));
    group = line.reverse;
    if (tx_counted[group] == 0 || value < tx_low[group]) tx_low[group] = value;
    if (tx_counted[group] == 0 || value > tx_high[group]) tx_high[group] = value;
    tx_counted[group]++;
    if (cfg.bmode) bmode_lines++;
    if (cfg.sta) kind_lines[6]++;
    else if (cfg.compound) kind_lines[cfg.bmode ? 4 : 7]++;
    else if (cfg.doppler) kind_lines[5]++;
    else if (cfg.bmode) kind_lines[0]++;
    else kind_lines[(cfg.mode == MODE_IQ) ? 3 : 1]++;

    // every firing from the pins, against the model's schedule
    foreach (line.firings[j]) begin
      tb_firing firing = line.firings[j];
      longint seen = figure_first_on(firing.t0_cycle - 32);
      value = seen - firing.t0_cycle;
      check(seen >= 0 && value == 0, $sformatf(
            "line %0d firing %0d: T0 at cycle %0d, %0d cycles off the counts", line.number, j,
            seen, value));
      if (counted[0] == 0 || value < low[0]) low[0] = value;
      if (counted[0] == 0 || value > high[0]) high[0] = value;
      counted[0]++;
      firings++;
      last_t0 = seen;
    end

    // first beat after the first payload word at the line packer
    first_payload = figure_first_payload(line, last_t0);
    check(line.admit_cycle == first_payload, $sformatf(
          "line %0d (%s): first payload word at the line packer in cycle %0d by the counts, %0d by the model",
          line.number, cfg.bmode ? "B-mode" : "no B-mode", first_payload, line.admit_cycle));
    if (!figure_first_beat.exists(line.number)) begin
      check(0, $sformatf("line %0d: no record seen on the stream", line.number));
      continue;
    end
    if (!figure_first_idle[line.number]) begin
      busy_stream++;
      continue;
    end
    value = figure_first_beat[line.number] - first_payload;
    group = cfg.bmode ? 1 : 2;
    if (counted[group] == 0 || value < low[group]) low[group] = value;
    if (counted[group] == 0 || value > high[group]) high[group] = value;
    counted[group]++;
  end
  check(tx_counted[0] > 0 && tx_counted[1] > 0, "lines missing in one direction");
  check(counted[1] > 0 && counted[2] > 0, "no timed B-mode record or no other timed record");
  foreach (kind_lines[k])
    check(kind_lines[k] > 0 || k == 2, $sformatf("no %s line fired", figure_timing_name(k)));
  check(low[1] == high[1] && low[2] == high[2] && low[1] == low[2], $sformatf(
        "first record beat after the first payload word: B-mode %0d..%0d cycles, other lines %0d..%0d cycles",
        low[1], high[1], low[2], high[2]));

  // line done of every kind against the counts, by crossings decided in its
  // cycle and in the next
  u_sink.ready_percent = 100;
  u_apb.idle_max = 0;
  set_scan(0);
  scan_table(8, 2, 32, 0);
  for (int probe = 0; probe < probes; probe++) begin
    longint seen_offset;
    int kind = probe % FIGURE_TIMING_KINDS;
    set_scan(0);
    travel(count_offset + 2, LINEDONE_PERIOD);
    figure_bmode_timing_set(kind, 1);
    commit_now();
    set_scan(1);
    figure_done_crossing($sformatf("line done probe %0d (%s)", probe, figure_timing_name(kind)), 0,
                         (probe / FIGURE_TIMING_KINDS) % 2, seen_offset);
    if (seen_offset < 0) continue;
    if (kind % 2 == 0) bmode_probes++;
    if (counted[3] == 0 || seen_offset < low[3]) low[3] = seen_offset;
    if (counted[3] == 0 || seen_offset > high[3]) high[3] = seen_offset;
    counted[3]++;
  end
  set_scan(0);
  check(counted[3] == probes, $sformatf("%0d of %0d line done probes completed", counted[3], probes));

  $display(
      "tb_top latency_bmode %s: %0d configurations, %0d committed with the scan stopped and %0d armed and applied at a frame end, %0d lines (%0d B-mode), transmit forward %0d lines %0d..%0d cycles, reverse %0d lines %0d..%0d cycles",
      build_name, configs, configs - armed, armed, tx_counted[0] + tx_counted[1], bmode_lines,
      tx_counted[0],
      tx_low[0], tx_high[0], tx_counted[1], tx_low[1], tx_high[1]);
  $display(
      "tb_top latency_bmode %s: lines by kind: B-mode %0d, B-mode compound %0d, B-mode STA %0d, RF %0d, IQ %0d, Doppler %0d, compound %0d",
      build_name, kind_lines[0], kind_lines[4], kind_lines[6], kind_lines[1], kind_lines[3],
      kind_lines[5], kind_lines[7]);
  $display(
      "tb_top latency_bmode %s: %0d firings against the timing counts, %0d..%0d cycles off",
      build_name, firings, low[0], high[0]);
  $display(
      "tb_top latency_bmode %s: first record beat after the first payload word at the line packer by the counts (detector latency %0d), B-mode %0d lines %0d..%0d cycles, other lines %0d lines %0d..%0d cycles, %0d records behind a busy stream not timed",
      build_name, FIGURE_DETECTOR, counted[1], low[1], high[1], counted[2], low[2], high[2],
      busy_stream);
  $display(
      "tb_top latency_bmode %s: line done at L + 22 (RF), L + 34 + floor((3 D - 1) / SPC) (IQ and B-mode), P + %0d (Doppler), P + 83 + C + ceil((M - 1) / 2) (compound), %0d probes (%0d B-mode), model %0d..%0d cycles off the counts, crossings refused in its cycle and fired in the next",
      build_name, (BUILD == BUILD_LARGE) ? 44 : 45, counted[3], bmode_probes, low[3], high[3]);
endtask

// ---------------------------------------------------------------------------
// Line rate of a B-mode line
// ---------------------------------------------------------------------------
// Crossings of a 4,096-sample line at D = 2 every `spacing` cycles with 60%
// random ready, and the line in flight
task automatic figure_line_rate_bmode(bit bmode, int lines, int spacing, output int lost,
                                      output longint busy);
  int fired[2], dropped[2], overranged[2], refused[2];
  int model_fired[2], model_refused[2];
  int gains[GAIN_POINTS];
  busy = 0;
  u_sink.ready_percent = 100;
  foreach (gains[j]) gains[j] = int'($urandom_range(4000)) - 2000;
  set_bmode($urandom_range(4095, 1), $urandom_range(40000), gains, bmode);
  commit_now();
  fired_log.delete();
  u_sink.ready_percent = 60;

  // forward from below the table, so that the scan arms going forward
  u_encoder.move_to(0, 4);
  u_encoder.move_to(7, 4);
  set_scan(1);
  u_encoder.hold(100);
  u_apb.bf_status(fired[0], dropped[0], overranged[0], refused[0]);
  model_fired[0]   = scan.count_fired;
  model_refused[0] = scan.count_refused;

  for (int i = 0; i < lines; i++) begin
    u_encoder.step(1);
    u_encoder.hold(spacing - 1);
  end
  wait_records();
  u_apb.bf_status(fired[1], dropped[1], overranged[1], refused[1]);
  model_fired[1]   = scan.count_fired;
  model_refused[1] = scan.count_refused;

  figure_busy_time(busy);
  check(fired[1] - fired[0] == model_fired[1] - model_fired[0], $sformatf(
        "%0d lines fired, the model fired %0d", fired[1] - fired[0], model_fired[1] - model_fired[0]
        ));
  check(refused[1] - refused[0] == model_refused[1] - model_refused[0], $sformatf(
        "%0d crossings refused, the model refused %0d",
        refused[1] - refused[0],
        model_refused[1] - model_refused[0]
        ));
  check(fired[1] - fired[0] + refused[1] - refused[0] == lines, $sformatf(
        "%0d crossings, %0d fired and %0d refused", lines, fired[1] - fired[0],
        refused[1] - refused[0]));
  check(busy > 0, "no line in flight seen");
  lost = refused[1] - refused[0] + dropped[1] - dropped[0];
  $display(
      "tb_top line_rate_bmode %s: %s line N 4096 D 2, record of %0d beats, rx_origin 0, dead time 0, 60%% random ready, %0d crossings at %0.1f kHz, %0d fired, %0d refused, %0d dropped, line in flight %0d cycles, best rate %0.1f kHz",
      build_name, bmode ? "B-mode" : "IQ", u_apb.shadow.record_beats(), lines,
      64000.0 / real'(spacing), fired[1] - fired[0], refused[1] - refused[0],
      dropped[1] - dropped[0], busy, 64000.0 / real'(busy));
  set_scan(0);
  u_sink.ready_percent = 100;
endtask

task automatic test_line_rate_bmode();
  int lines = 16;
  int zone;
  int delays[MAX_RINGS];
  int lost;
  int spacing;
  longint busy;
  void'($value$plusargs("lines=%d", lines));
  base_setup(4096, 1);
  pulse_marker();
  source_random();
  for (int z = 0; z < ZONES; z++) if (u_apb.shadow.zone_mask[z]) zone = z;

  // the best rate, with no receive origin and no dead time
  for (int r = 0; r < MAX_RINGS; r++) delays[r] = u_apb.shadow.tx_delay[zone][r];
  u_apb.bf_zone(zone, delays, 1, 0, 0, 0);
  u_apb.bf_line(4096, 1 << zone, 0, 0, 0, MODE_IQ, DECIM_2, $urandom_range(16'hFFFF));
  scan_table(8, 1, 400, 0);
  figure_line_rate_bmode(1, lines, 2000, lost, busy);

  // The small build cannot follow 32 kHz with 4,096-sample lines of any
  // kind, so only the large build must lose none.
  if (BUILD == BUILD_LARGE)
    check(lost == 0, $sformatf("%0d B-mode lines refused or dropped at 32 kHz", lost));

  // The IQ line of the same set at 32 kHz, then both lines at the best rate,
  // where 60% ready drains a record of 1,155 beats in about 1,925 cycles
  figure_line_rate_bmode(0, lines, 2000, lost, busy);
  spacing = int'((busy + 99) / 100) * 100 + 100;
  figure_line_rate_bmode(1, 2 * lines, spacing, lost, busy);
  figure_line_rate_bmode(0, 2 * lines, spacing, lost, busy);
endtask

// ---------------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------------
`TB_TEST("accuracy_coded", test_accuracy_coded())
`TB_TEST("latency_coded", test_latency_coded(10000))
`TB_TEST("line_rate_coded", test_line_rate_coded())
`TB_TEST("sidelobes", test_sidelobes())
`TB_TEST("accuracy_invert", test_accuracy_invert())
`TB_TEST("latency_invert", test_latency_invert(10000))
`TB_TEST("line_rate_invert", test_line_rate_invert())
`TB_TEST("harmonic", test_harmonic())
`TB_TEST("doppler", test_doppler_figures())
`TB_TEST("latency_doppler", test_latency_doppler(1000))
`TB_TEST("line_rate_doppler", test_line_rate_doppler())
`TB_TEST("accuracy_sta", test_accuracy_sta())
`TB_TEST("latency_sta", test_latency_sta(2000))
`TB_TEST("line_rate_sta", test_line_rate_sta())
`TB_TEST("sta_figures", test_sta_figures())
`TB_TEST("compound", test_compound_figures())
`TB_TEST("accuracy_compound", test_accuracy_compound())
`TB_TEST("latency_compound", test_latency_compound(1000))
`TB_TEST("line_rate_compound", test_line_rate_compound())
`TB_TEST("bmode", test_bmode_figures())
`TB_TEST("latency_bmode", test_latency_bmode(10000))
`TB_TEST("line_rate_bmode", test_line_rate_bmode())

function automatic bit known_figure_test(string name);
  string names[] = '{
      "accuracy_coded",
      "latency_coded",
      "line_rate_coded",
      "sidelobes",
      "accuracy_invert",
      "latency_invert",
      "line_rate_invert",
      "harmonic",
      "doppler",
      "latency_doppler",
      "line_rate_doppler",
      "accuracy_sta",
      "latency_sta",
      "line_rate_sta",
      "sta_figures",
      "compound",
      "accuracy_compound",
      "latency_compound",
      "line_rate_compound",
      "bmode",
      "latency_bmode",
      "line_rate_bmode"
  };
  foreach (names[i]) if (names[i] == name) return 1;
  return 0;
endfunction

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
// Capture of coded lines for the float model
// ---------------------------------------------------------------------------
// Acquisitions are read from the pin history with the blanking of a coded
// zone, for every shot of the line's single zone.
task automatic figure_capture(string file_name, tb_line line, longint words[], real tone,
                              real depths[$]);
  tb_config cfg = line.cfg;
  int z = line.firings[0].zone;
  int count = line.firings[0].beam_words * SPC;
  int file = $fopen(file_name, "w");
  if (file == 0) begin
    check(0, $sformatf("cannot open %s", file_name));
    return;
  end
  $fwrite(file, "{\n  \"build\": \"%s\",\n  \"rings\": %0d,\n  \"spc\": %0d,\n", build_name,
          NUM_RINGS, SPC);
  $fwrite(file, "  \"samples\": %0d,\n  \"acq_first\": %0d,\n", cfg.samples, ACQ_FIRST);
  if (tone >= 0.0) $fwrite(file, "  \"tone_freq\": %0.6f,\n", tone);
  if (depths.size() > 0) begin
    string text = "";
    $fwrite(file, "  \"pulse_freq\": %0.6f,\n  \"pulse_width\": %0.6f,\n", u_front_end.pulse_freq,
            u_front_end.pulse_width);
    foreach (depths[i])
    text = {text, $sformatf("%0.4f%s", depths[i], (i < depths.size() - 1) ? ", " : "")};
    $fwrite(file, "  \"scatterers\": [%s],\n", text);
  end
  $fwrite(file, "  \"rho_sq\": [%s],\n  \"sag\": [%s],\n", join_ring(cfg.rho_sq), join_ring(cfg.sag
          ));
  $fwrite(file, "  \"join\": [%s],\n  \"ramp\": [%s],\n", join_ring_int(cfg.join_depth, 0),
          join_ring_int(cfg.ramp_len, 0));
  $fwrite(file, "  \"coef\": [\n");
  for (int p = 0; p < PHASES; p++) begin
    string row = "";
    for (int t = 0; t < TAPS; t++)
    row = {row, $sformatf("%0d%s", cfg.coef[z][p][t], (t < TAPS - 1) ? ", " : "")};
    $fwrite(file, "    [%s]%s\n", row, (p < PHASES - 1) ? "," : "");
  end
  $fwrite(file, "  ],\n  \"coded\": %0d,\n  \"paired\": %0d,\n", cfg.coded[z], cfg.paired[z]);
  $fwrite(file, "  \"chips\": %0d,\n  \"chip_len\": %0d,\n  \"shift\": %0d,\n", cfg.chips[z],
          cfg.chip_len[z], cfg.comp_shift[z]);
  $fwrite(file, "  \"code_a\": [%s],\n  \"code_b\": [%s],\n", figure_join(
          cfg.code_a[z], cfg.chips[z]), figure_join(cfg.code_b[z], cfg.chips[z]));
  $fwrite(file, "  \"filter\": [%s],\n", figure_join(cfg.chip_filter[z], CHIP_TAPS));
  $fwrite(file, "  \"beam_samples\": %0d,\n  \"shots\": [\n", count);
  foreach (line.firings[s]) begin
    tb_firing firing = line.firings[s];
    $fwrite(file, "    {\"t0_cycle\": %0d, \"acq\": [\n", firing.t0_cycle);
    for (int r = 0; r < NUM_RINGS; r++) begin
      $fwrite(file, "      [");
      for (int a = ACQ_FIRST; a < count + WIN_HIGH; a++) begin
        int relative = cfg.rx_origin[z] + a;
        int blank_end = cfg.tx_delay[z][r] + cfg.chips[z] * cfg.chip_len[z] + cfg.blank_guard;
        int value = model.history.sample(r, SPC * firing.t0_cycle + relative + cfg.deskew[r]);
        if (relative >= cfg.tx_delay[z][r] && relative < blank_end) value = 0;
        $fwrite(file, "%0d%s", value, (a < count + WIN_HIGH - 1) ? ", " : "");
      end
      $fwrite(file, "]%s\n", (r < NUM_RINGS - 1) ? "," : "");
    end
    $fwrite(file, "    ]}%s\n", (s < line.firings.size() - 1) ? "," : "");
  end
  $fwrite(file, "  ],\n  \"out\": [");
  for (int i = 0; i < cfg.samples; i++)
    $fwrite(file, "%0d%s", words[i], (i < cfg.samples - 1) ? ", " : "");
  $fwrite(file, "]\n}\n");
  $fclose(file);
endtask

function automatic string figure_join(int values[CHIPS_MAX], int count);
  string text = "";
  for (int i = 0; i < count; i++)
  text = {text, $sformatf("%0d%s", values[i], (i < count - 1) ? ", " : "")};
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

// one line of a single coded zone, with its record kept
task automatic figure_line(string what, figure_code code, output tb_line line,
                           output longint words[]);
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
  check(trailer[9] == 1'b0, $sformatf("%s: saturation flag set, the shift must avoid it", what));
  check(trailer[8] == 1'b0, $sformatf("%s: delay-range flag set", what));
  check(
      trailer[19:16] == 4'(line.cfg.zone_mask) && trailer[23:20] ==
            (code.paired ? 4'(line.cfg.zone_mask) : 4'h0),
      $sformatf(
      "%s: trailer coded mask 0x%0h paired mask 0x%0h", what, trailer[19:16], trailer[23:20]));
  check(line.firings.size() == (code.paired ? 2 : 1), $sformatf(
        "%s: %0d firings in the line", what, line.firings.size()));
endtask

// ---------------------------------------------------------------------------
// Accuracy of coded and paired lines
// ---------------------------------------------------------------------------
task automatic test_accuracy_coded();
  int full = 0;
  int geometries;
  int samples;
  int coef[PHASES][TAPS];
  real freqs[] = '{0.03, 0.1, 0.17, 0.23, 0.3};
  int codes = 4;
  int rx_origin = 400;
  int plan;
  int entries = 0;
  int captures = 0;
  int status;
  real bound;
  real no_depths[$];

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
  scatter_depth.delete();
  scatter_amp.delete();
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
      real tone = freqs[$urandom_range(freqs.size()-1)];
      string file_name = $sformatf("line_%s_%04d.json", build_name, captures);
      case (c)
        0: figure_barker(code);
        1: figure_golay(code, 2 << $urandom_range(3));
        2: figure_random(code, 0);
        default: figure_random(code, 1);
      endcase
      code.chip_len = $urandom_range(CHIP_LEN_MAX, 1);
      figure_filter(code, $urandom_range(3));
      code.shift = figure_shift(code, bound);
      figure_load(0, code);
      commit_now();
      u_front_end.tone_freq = tone;
      for (int r = 0; r < NUM_RINGS; r++)
      u_front_end.tone_phase[r] = 2.0 * FIGURE_PI * real'($urandom_range(65535)) / 65536.0;
      figure_line($sformatf("geometry %0d code %0d", g, c), code, line, words);
      if (line == null) continue;
      figure_capture({capture_dir, "/", file_name}, line, words, tone, no_depths);
      captures++;
      $fwrite(plan, "%s\n    {\"file\": \"%s\", \"geometry\": %0d, \"code\": %0d,",
              (entries > 0) ? "," : "", file_name, g, c);
      $fwrite(plan, " \"name\": \"%s\", \"tone\": %0.6f, %s,", code.name, tone, figure_code_fields(
              code));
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

    // busy time of one line, the shortest period the block can follow
    begin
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
    end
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
// echoes of every chip of every shot, placed when the line fires
task automatic figure_echoes(ref bit stop, input real depths[$], input real amplitude);
  int placed = fired_log.size();
  while (!stop) begin
    @(posedge clk);
    while (placed < fired_log.size()) begin
      tb_line   line = fired_log[placed++];
      tb_config cfg = line.cfg;
      foreach (line.firings[s]) begin
        tb_firing firing = line.firings[s];
        int z = firing.zone;
        for (int r = 0; r < NUM_RINGS; r++) begin
          real rho = $sqrt(real'(cfg.rho_sq[r]) / 256.0);
          real sag_value = real'(cfg.sag[r]) / 16.0;
          foreach (depths[i]) begin
            real position = u_front_end.arrival(depths[i], rho, sag_value);
            for (int j = 0; j < cfg.chips[z]; j++) begin
              int chip = firing.shot_b ? cfg.code_b[z][j] : cfg.code_a[z][j];
              if (chip != 0)
                u_front_end.add_echo(r, firing.t0_cycle, cfg.rx_origin[z],
                                     position + real'(j * cfg.chip_len[z]),
                                     amplitude * real'(chip));
            end
          end
        end
      end
    end
  end
endtask

task automatic test_sidelobes();
  int coef[PHASES][TAPS];
  int chip_lengths[] = '{4, CHIP_LEN_MAX};
  real depths[$] = '{1000.3125, 2000.5, 3000.75};
  real amplitude = 500.0;
  int samples = LINE_MAX;
  int delays[MAX_RINGS];
  int plan;
  int entries = 0;
  int status;

  // Ring 0 sits on the axis, the others are flat and reach 250 samples off
  // it, so the outer rings see the widest angles the registers allow.
  sinc_bank(coef, 0.97);
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  load_patterns();
  for (int r = 0; r < NUM_RINGS; r++) begin
    real rho = (r == 0) ? 0.0 : 64.0 + 186.0 * real'(r - 1) / real'(NUM_RINGS - 2);
    u_apb.bf_ring(r, (r == 0) ? 0 : longint'(rho * rho * 256.0 + 0.5), 0, 0, 0);
    u_apb.bf_deskew(r, 0);
    u_front_end.latency[r] = 0;
    delays[r] = 0;
  end
  u_apb.bf_zone(0, delays, 1, 0, 0, 64);
  u_apb.bf_line(samples, 1, 0, 0, 0);
  scan_table(8, 4, 16, 0);
  u_front_end.random_data = 0;
  u_front_end.noise = 0.0;
  u_front_end.tone_amplitude = 0.0;
  scatter_depth.delete();
  scatter_amp.delete();

  plan = $fopen({capture_dir, "/sidelobes_plan.json"}, "w");
  check(plan != 0, $sformatf("cannot open %s/sidelobes_plan.json", capture_dir));
  if (plan == 0) return;
  $fwrite(plan, "{\n  \"build\": \"%s\",\n  \"rings\": %0d,\n  \"spc\": %0d,\n", build_name,
          NUM_RINGS, SPC);
  $fwrite(plan, "  \"samples\": %0d,\n  \"seed\": %0d,\n  \"lines\": [", samples, seed);

  for (int kind = 0; kind < 2; kind++) begin
    foreach (chip_lengths[c]) begin
      figure_code code = new();
      tb_line line;
      longint words[];
      bit stop = 0;
      real peak;
      string file_name = $sformatf("sidelobes_%s_%0d.json", build_name, entries);
      string depth_text = "";
      if (kind == 0) figure_barker(code);
      else figure_golay(code, 16);
      code.chip_len = chip_lengths[c];
      figure_filter(code, 0);

      // expected peak of the compressed line, about 40% of full scale
      peak = 0.0;
      for (int t = 0; t < CHIP_TAPS; t++)
      peak += real'(code.filter[t]) * figure_pulse(real'(t - CHIP_CENTRE)) / 32768.0;
      peak *= real'(NUM_RINGS) * amplitude * 16.0 * 0.97 / 2.0 * real'(code.abs_sum());
      if (code.paired) peak *= 2.0;
      code.shift = 0;
      while (peak / real'(longint'(1) << code.shift) > 0.4 * real'(FIGURE_FULL_SCALE)) code.shift++;
      figure_load(0, code);
      commit_now();
      fork
        figure_echoes(stop, depths, amplitude);
        begin
          figure_line($sformatf("%s chip length %0d", code.name, code.chip_len), code, line, words);
          stop = 1;
        end
      join
      if (line == null) continue;
      figure_capture({capture_dir, "/", file_name}, line, words, -1.0, depths);
      foreach (depths[i])
      depth_text = {
        depth_text, $sformatf("%0.4f%s", depths[i], (i < depths.size() - 1) ? ", " : "")
      };
      $fwrite(plan, "%s\n    {\"file\": \"%s\", \"name\": \"%s\", \"paired\": %0d,",
              (entries > 0) ? "," : "", file_name, code.name, code.paired);
      $fwrite(plan, " \"chips\": %0d, \"chip_len\": %0d, \"shift\": %0d, \"scatterers\": [%s]}",
              code.chips, code.chip_len, code.shift, depth_text);
      entries++;
    end
  end
  $fwrite(plan, "\n  ]\n}\n");
  $fclose(plan);
  check(entries == 4, $sformatf("%0d sidelobe lines captured, expected 4", entries));

  status = $system($sformatf("python3 \"$ALB_ROOT/dv/model/sidelobes.py\" \"%s\"", capture_dir));
  check(status == 0, $sformatf("sidelobe figures exit status %0d on %s", status, capture_dir));
endtask

// ---------------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------------
`TB_TEST("accuracy_coded", test_accuracy_coded())
`TB_TEST("latency_coded", test_latency_coded(10000))
`TB_TEST("line_rate_coded", test_line_rate_coded())
`TB_TEST("sidelobes", test_sidelobes())

function automatic bit known_figure_test(string name);
  string names[] = '{"accuracy_coded", "latency_coded", "line_rate_coded", "sidelobes"};
  foreach (names[i]) if (names[i] == name) return 1;
  return 0;
endfunction

// =============================================================================
// tb_tests_linedone.svh : crossings decided at and after line done
// =============================================================================

// ---------------------------------------------------------------------------
// Line done from the timing counts
// ---------------------------------------------------------------------------
// Counts of the specification's timing table, kept apart from the model's.
// Every line done includes the detector latency of the B-mode detector.
localparam int LINEDONE_STEP          = 19;
localparam int LINEDONE_RF            = 6 + DETECTOR_LATENCY;
localparam int LINEDONE_IQ            = 18 + DETECTOR_LATENCY;
localparam int LINEDONE_IQ_TAIL       = 14;
localparam int LINEDONE_DOPPLER_LARGE = 28 + DETECTOR_LATENCY;
localparam int LINEDONE_DOPPLER_SMALL = 29 + DETECTOR_LATENCY;
localparam int LINEDONE_PERIOD        = 20;

localparam int LINEDONE_ZONED   = 0;
localparam int LINEDONE_PAIR    = 1;
localparam int LINEDONE_IQ_LINE = 2;
localparam int LINEDONE_DOPPLER = 3;
localparam int LINEDONE_STA     = 4;

// cycle of output word 0 at the blender, from C_T0 + floor(rx_origin / SPC)
function automatic int linedone_blender(bit coded);
  if (BUILD == BUILD_LARGE) return coded ? 177 : 97;
  return coded ? 312 : 168;
endfunction

// The last firing of a line covers every sample, so it has N / SPC words.
function automatic longint linedone_cycle(tb_config cfg, int zone, longint last_t0);
  int factor = 2 << cfg.decim;
  longint last_word = last_t0 + cfg.rx_origin[zone] / SPC + linedone_blender(cfg.coded[zone]) +
      cfg.samples / SPC - 1;
  longint tail = LINEDONE_IQ_TAIL + (3 * factor - 1) / SPC;
  if (cfg.doppler)
    return last_word + tail + ((BUILD == BUILD_LARGE) ? LINEDONE_DOPPLER_LARGE :
                               LINEDONE_DOPPLER_SMALL);
  if (cfg.mode == MODE_IQ) return last_word + LINEDONE_IQ + (3 * factor - 1) / SPC;
  return last_word + LINEDONE_RF;
endfunction

function automatic int linedone_last_zone(int mask);
  for (int z = ZONES - 1; z >= 0; z--) if (mask[z]) return z;
  return -1;
endfunction

// ---------------------------------------------------------------------------
// Set-up
// ---------------------------------------------------------------------------
// Every ring plays four positive samples from T0 with no delay, and a coded
// zone has chips of four samples that are never 0, so each firing makes
// exactly one run of pulser words and the run starts in its C_T0.
task automatic linedone_marker(int mask);
  int code[PATTERN_LEN_MAX];
  int delays[MAX_RINGS];
  foreach (code[i]) code[i] = (i < 4) ? PULSE_POS : PULSE_OFF;
  u_apb.bf_pattern(1, 4, code);
  foreach (delays[r]) delays[r] = 0;
  for (int z = 0; z < ZONES; z++) begin
    if (mask[z])
      u_apb.bf_zone(z, delays, 1, u_apb.shadow.start_depth[z], u_apb.shadow.blend_len[z],
                    u_apb.shadow.rx_origin[z]);
    clear_code(z);
  end
endtask

task automatic linedone_pair_code(int zone);
  int code_a[CHIPS_MAX], code_b[CHIPS_MAX];
  int chips = $urandom_range(CHIPS_MAX, 1);
  foreach (code_a[j]) begin
    code_a[j] = $urandom_range(1) ? 1 : -1;
    code_b[j] = $urandom_range(1) ? 1 : -1;
  end
  set_code(zone, 1, chips, 4, $urandom_range(4, 1), code_a, code_b);
endtask

// One line of the kind, committed with scanning disabled. An STA line is an
// RF line in even rounds and an IQ line in odd rounds.
task automatic linedone_configure(int kind, int round = 0);
  int taps[WALL_TAPS];
  int samples = random_samples(64, 256);
  int zone_count = (kind == LINEDONE_ZONED) ? $urandom_range(ZONES, 2) :
      (kind == LINEDONE_STA) ? 1 : $urandom_range(2, 1);
  int mode = (kind == LINEDONE_IQ_LINE || kind == LINEDONE_DOPPLER ||
              (kind == LINEDONE_STA && round % 2 == 1)) ? MODE_IQ : MODE_RF;
  int decim = (kind == LINEDONE_DOPPLER) ? $urandom_range(DECIM_8, DECIM_4) :
      $urandom_range(DECIM_8, DECIM_2);
  int mask;
  random_zones(samples, zone_count, mask);
  linedone_marker(mask);
  if (kind == LINEDONE_PAIR) linedone_pair_code(linedone_last_zone(mask));
  u_apb.bf_line(samples, mask, 0, $urandom_range(12), $urandom_range(12), mode, decim,
                $urandom_range(16'hFFFF));
  doppler_random_taps(1, taps);
  if (kind == LINEDONE_DOPPLER) begin
    int ensemble = $urandom_range(4, 2);
    int pick = $urandom_range(3);
    int duration = int'(doppler_member_cycles(u_apb.shadow));
    set_doppler(ensemble, doppler_gate(doppler_cells(samples, decim)),
                $urandom_range(ensemble - 2), (pick == 0) ? 0 : duration + $urandom_range(200),
                taps);
  end else set_doppler(2, 0, 0, 0, taps, 0);
  if (kind == LINEDONE_STA) begin
    int rings = sta_random_mask($urandom_range(NUM_RINGS, 2));
    set_sta(rings, sta_shift_for(rings));
  end
  commit_now();
endtask

// ---------------------------------------------------------------------------
// One crossing against the line done of the line before
// ---------------------------------------------------------------------------
// Fires a line at entry `entry`, then places the step onto the next entry so
// that it is decided `offset` cycles after the line done that the counts give
// from the C_T0 of the line's last firing at the pins. The step is refused at
// offset 0 and fires a line at offset 1.
task automatic linedone_crossing(string what, int entry, int offset);
  tb_config cfg = u_apb.shadow;
  int last_zone = linedone_last_zone(cfg.zone_mask);
  int firings = cfg.sta ? $countones(cfg.sta_mask) :
      doppler_firings(cfg) * (cfg.doppler ? cfg.ensemble : 1);
  int fired_before = scan.count_fired;
  int model_refused = scan.count_refused;
  logic [31:0] fired_count, refused_count, error;
  longint first_edge, last_t0, done, sampling_edge;
  tb_line line;

  // the line before
  u_pulser.on_cycles.delete();
  travel(scan.active.scan[entry] - 1 + count_offset, LINEDONE_PERIOD);
  u_encoder.step(1);
  first_edge = u_encoder.last_step_cycle;
  u_encoder.hold(TX_TO_DECODE + 4);
  if (scan.count_fired != fired_before + 1) begin
    check(0, $sformatf("%s: the line before did not fire", what));
    return;
  end
  line = scan.last_fired;
  u_encoder.step(1);
  u_encoder.hold(LINEDONE_PERIOD);
  u_apb.read(REG_CNT_FIRED, fired_count);
  u_apb.read(REG_CNT_REFUSED, refused_count);
  u_apb.write(REG_ERROR, 32'(1 << ERR_REFUSED));

  // C_T0 of its last firing
  while (u_pulser.on_cycles.size() < firings && cycle < line.done_cycle) @(posedge clk);
  if (u_pulser.on_cycles.size() < firings) begin
    check(0, $sformatf("%s: %0d of %0d firings seen at the pins", what,
                       u_pulser.on_cycles.size(), firings));
    return;
  end
  last_t0 = u_pulser.on_cycles[firings-1];
  done = linedone_cycle(cfg, last_zone, last_t0);
  sampling_edge = done + offset - LINEDONE_STEP;
  check(u_pulser.on_cycles[0] == first_edge + TX_LATENCY, $sformatf(
        "%s: first C_T0 in cycle %0d, %0d cycles after the first sampling edge", what,
        u_pulser.on_cycles[0], u_pulser.on_cycles[0] - first_edge));
  check(line.done_cycle == done, $sformatf(
        "%s: line %0d done in cycle %0d by the model, %0d by the counts", what, line.number,
        line.done_cycle, done));
  if (cycle >= sampling_edge - 2) begin
    check(0, $sformatf("%s: cycle %0d is past the sampling edge %0d", what, cycle, sampling_edge));
    return;
  end

  // the crossing
  while (cycle < sampling_edge - 2) @(posedge clk);
  u_encoder.step(1);
  check(u_encoder.last_step_cycle == sampling_edge, $sformatf(
        "%s: step sampled first in cycle %0d, intended %0d", what, u_encoder.last_step_cycle,
        sampling_edge));
  u_encoder.hold(TX_TO_DECODE + 8);
  check(scan.count_fired == fired_before + 1 + offset && scan.count_refused ==
          model_refused + 1 - offset, $sformatf(
        "%s: the model fired %0d and refused %0d", what, scan.count_fired - fired_before - 1,
        scan.count_refused - model_refused));
  u_apb.read_check(REG_CNT_FIRED, fired_count + 32'(offset));
  u_apb.read_check(REG_CNT_REFUSED, refused_count + 32'(1 - offset));
  u_apb.read(REG_ERROR, error);
  check(error[ERR_REFUSED] == (offset == 0), $sformatf(
        "%s: step decided in cycle %0d, line done in %0d: ERROR 0x%08h", what,
        sampling_edge + LINEDONE_STEP, done, error));
  wait_records();
endtask

// Each round takes four entries, with the encoder brought back below the
// table between rounds so that the scan arms again.
task automatic linedone_test(int kind, string name);
  int rounds = 2;
  void'($value$plusargs("linedone_rounds=%d", rounds));
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  scan_table(8, 2, 32, 0);
  set_reverse_distance(3);
  set_filter($urandom_range(15));
  source_random();
  for (int round = 0; round < rounds; round++) begin
    set_scan(0);
    travel(count_offset + 2, LINEDONE_PERIOD);
    linedone_configure(kind, round);
    set_scan(1);
    linedone_crossing($sformatf("%s round %0d, at line done", name, round), 0, 0);
    linedone_crossing($sformatf("%s round %0d, one cycle after", name, round), 2, 1);
    check(lines_checked >= 3 * (round + 1), $sformatf(
          "%s: %0d records checked after round %0d", name, lines_checked, round));
  end
  set_scan(0);
endtask

// ---------------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------------
`TB_TEST("linedone_zoned", linedone_test(LINEDONE_ZONED, "zoned RF line"))
`TB_TEST("linedone_pair", linedone_test(LINEDONE_PAIR, "coded pair line"))
`TB_TEST("linedone_iq", linedone_test(LINEDONE_IQ_LINE, "IQ line"))
`TB_TEST("linedone_doppler", linedone_test(LINEDONE_DOPPLER, "Doppler ensemble"))
`TB_TEST("linedone_sta", linedone_test(LINEDONE_STA, "STA line"))

function automatic bit known_linedone_test(string name);
  string names[] = '{"linedone_zoned", "linedone_pair", "linedone_iq", "linedone_doppler",
                     "linedone_sta"};
  foreach (names[i]) if (names[i] == name) return 1;
  return 0;
endfunction

// =============================================================================
// tb_tests_doppler.svh : top-level tests of Doppler ensembles
// =============================================================================

// ---------------------------------------------------------------------------
// Shared steps
// ---------------------------------------------------------------------------
localparam real DOPPLER_PI = 3.14159265358979;
localparam int DOPPLER_ONE = 1 << WALL_SHIFT;
localparam int DOPPLER_TAP_MAX = (1 << (WALL_COEF_W - 1)) - 1;
localparam int DOPPLER_WORD_LIMIT = 1 << (PAYLOAD_W - 1);

// fixed cycles of one firing, and the compressor lead of a coded one
function automatic int doppler_firing_fixed();
  return (BUILD == BUILD_LARGE) ? 101 : 172;
endfunction

function automatic int doppler_coded_extra();
  return (BUILD == BUILD_LARGE) ? 80 : 144;
endfunction

function automatic longint doppler_abs(longint value);
  return (value < 0) ? -value : value;
endfunction

function automatic real doppler_wrap(real angle);
  while (angle > DOPPLER_PI) angle -= 2.0 * DOPPLER_PI;
  while (angle <= -DOPPLER_PI) angle += 2.0 * DOPPLER_PI;
  return angle;
endfunction

// Duration of one member, summed over its firings from the zone ends
function automatic longint doppler_member_cycles(tb_config cfg);
  int zones[$];
  longint total = 0;
  for (int z = 0; z < ZONES; z++) if (cfg.zone_mask[z]) zones.push_back(z);
  foreach (zones[j]) begin
    int z = zones[j];
    int end_sample = cfg.samples;
    int shots = ((cfg.coded[z] && cfg.paired[z]) || cfg.inverted[z]) ? 2 : 1;
    longint firing;
    if (j < zones.size() - 1) begin
      end_sample = cfg.start_depth[zones[j+1]] + cfg.blend_len[zones[j+1]];
      if (end_sample > cfg.samples) end_sample = cfg.samples;
    end
    firing = (end_sample + SPC - 1) / SPC + cfg.rx_origin[z] / SPC + doppler_firing_fixed() +
        cfg.dead_time + (cfg.coded[z] ? doppler_coded_extra() : 0);
    total += shots * firing;
  end
  return total;
endfunction

function automatic int doppler_firings(tb_config cfg);
  int count = 0;
  for (int z = 0; z < ZONES; z++)
  if (cfg.zone_mask[z]) count += ((cfg.coded[z] && cfg.paired[z]) || cfg.inverted[z]) ? 2 : 1;
  return count;
endfunction

// IQ pairs of a line, C = N / D
function automatic int doppler_cells(int samples, int decim);
  return samples / (2 << decim);
endfunction

// random gate code whose G divides C
function automatic int doppler_gate(int cells);
  int gate = $urandom_range(3);
  while (cells % (1 << gate) != 0) gate--;
  return gate;
endfunction

// taps past K are random, because the block must ignore them
function automatic void doppler_random_taps(input int wall, output int taps[WALL_TAPS]);
  foreach (taps[j]) taps[j] = $urandom_range(2 * DOPPLER_TAP_MAX) - DOPPLER_TAP_MAX;
  if (taps[0] == 0) taps[0] = DOPPLER_ONE;
endfunction

// zero-sum filter of K + 1 taps, each within 1.0, the first never 0
function automatic void doppler_zero_sum(input int wall, output int taps[WALL_TAPS]);
  int total;
  doppler_random_taps(wall, taps);
  do begin
    total = 0;
    for (int j = 0; j < wall; j++) begin
      taps[j] = $urandom_range(2 * DOPPLER_ONE) - DOPPLER_ONE;
      total += taps[j];
    end
  end while (taps[0] == 0 || total > DOPPLER_TAP_MAX || total < -DOPPLER_TAP_MAX);
  taps[wall] = -total;
endfunction

// binomial high-pass [1, -1], [1, -2, 1] / 2, [1, -3, 3, -1] / 4
function automatic void doppler_binomial(input int wall, output int taps[WALL_TAPS]);
  int scale = (wall == 0) ? DOPPLER_ONE : DOPPLER_ONE >> (wall - 1);
  int choose = 1;
  doppler_random_taps(wall, taps);
  for (int j = 0; j <= wall; j++) begin
    taps[j] = ((j % 2) ? -choose : choose) * scale;
    choose = choose * (wall - j) / (j + 1);
  end
endfunction

// IQ line of random zones with its ensemble, T the member duration plus slack
task automatic doppler_setup(int samples, int zone_count, int decim, int ensemble, int gate,
                             int wall, int taps[WALL_TAPS], int slack, int dead_time = -1,
                             int nco = -1);
  int mask;
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  random_zones(samples, zone_count, mask);
  if (dead_time < 0) dead_time = $urandom_range(8);
  if (nco < 0) nco = $urandom_range(16'hFFFF);
  u_apb.bf_line(samples, mask, 0, dead_time, $urandom_range(12), MODE_IQ, decim, nco);
  set_doppler(ensemble, gate, wall, int'(doppler_member_cycles(u_apb.shadow)) + slack, taps);
  scan_table(8, 4, 32, 0);
  commit_now();
  set_reverse_distance(3);
endtask

// still echoes with no noise, which every member acquires alike
task automatic doppler_still_echoes(int samples, int count, real amplitude);
  u_front_end.random_data = 0;
  u_front_end.noise       = 0.0;
  echo_transmit           = 0;
  clear_scatterers();
  for (int i = 0; i < count; i++)
  add_scatterer(real'(16 + $urandom_range(samples - 32)) + real'($urandom_range(15)) / 16.0,
                amplitude * (0.3 + 0.007 * real'($urandom_range(100))));
endtask

// strong still clutter and weak scatterers moving up to `shift` samples a PRI
task automatic doppler_mixed_echoes(int samples, real shift, int pri, real noise);
  u_front_end.random_data = 0;
  u_front_end.noise       = noise;
  clear_scatterers();
  for (int i = 0; i < 3; i++)
  add_scatterer(real'(24 + $urandom_range(samples - 48)) + real'($urandom_range(15)) / 16.0,
                real'(700 + $urandom_range(500)));
  for (int i = 0; i < 3; i++) begin
    real speed = (real'($urandom_range(2000)) / 1000.0 - 1.0) * shift / real'((pri > 0) ? pri : 1);
    add_mover(real'(samples / 4 + $urandom_range(samples / 2)) + real'($urandom_range(15)) / 16.0,
              real'(60 + $urandom_range(150)), speed, real'($urandom_range(4)) / 2.0 - 1.0,
              real'($urandom_range(200)) / 1.0e5 - 1.0e-3);
  end
endtask

// e, R0, Re R1 and Im R1 of output cell q of a record
function automatic void doppler_cell(longint words[], int q, output longint e, output longint r0,
                                     output longint re, output longint im);
  e  = words[4*q];
  r0 = words[4*q+1];
  re = words[4*q+2];
  im = words[4*q+3];
endfunction

// Header and trailer of every kept record from the record bits, apart from
// the model. A `late` of -1 leaves the PRI-late flag unchecked.
task automatic doppler_check_fields(string what, int late);
  foreach (seen_lines[i]) begin
    logic [63:0] head = seen_header[i];
    logic [63:0] tail = seen_trailer[i];
    tb_line line = seen_lines[i];
    tb_config cfg = line.cfg;
    int words = 4 * doppler_cells(cfg.samples, cfg.decim) / (1 << cfg.gate);
    check(head[3:0] == 4'(REC_LINE) && head[4] == 1'b1 && head[5] == 1'b1 &&
            head[7:6] == 2'b00 && head[11:8] == 4'(cfg.zone_mask) && head[15:13] == 3'b000 &&
            head[31:16] == 16'(words) && head[63:32] == 32'(line.number),
          $sformatf("%s: line %0d header 0x%016h, expected %0d words", what, line.number, head,
                    words));
    check(tail[15:11] == 5'b0 && tail[19:16] == 4'(cfg.coded_mask()) &&
            tail[23:20] == 4'(cfg.paired_mask()) && tail[27:24] == 4'(cfg.inverted_mask()) &&
            tail[31:28] == 4'b0 && tail[63:32] == 32'(line.number),
          $sformatf("%s: line %0d trailer 0x%016h", what, line.number, tail));
    if (late >= 0)
      check(tail[10] == late[0], $sformatf(
            "%s: line %0d PRI-late flag %0b, expected %0d", what, line.number, tail[10], late));
  end
endtask

// Every output cell keeps abs(R1) <= R0 after rounding, and a non-zero
// exponent leaves R0 at 2^16 or more.
task automatic doppler_check_ranges(string what);
  foreach (seen_lines[i]) begin
    for (int q = 0; q < seen_words[i].size() / 4; q++) begin
      longint e, r0, re, im;
      doppler_cell(seen_words[i], q, e, r0, re, im);
      check(e >= 0 && r0 >= 0 && r0 < DOPPLER_WORD_LIMIT && doppler_abs(re) <= r0 &&
              doppler_abs(im) <= r0 && (e == 0 || r0 >= DOPPLER_WORD_LIMIT / 2),
            $sformatf("%s: line %0d cell %0d: e %0d, R0 %0d, R1 (%0d, %0d)", what,
                      seen_lines[i].number, q, e, r0, re, im));
    end
  end
endtask

// ---------------------------------------------------------------------------
// Still targets
// ---------------------------------------------------------------------------
// The first line of the run meets the state memory as it powered up.
task automatic test_doppler_still();
  int taps[WALL_TAPS];
  int samples = random_samples(256, 512);
  int decim = $urandom_range(DECIM_8, DECIM_4);
  int cells = doppler_cells(samples, decim);
  int ensemble;
  longint energy = 0;
  doppler_still_echoes(samples, 6, 1500.0);
  keep_seen = 1;

  // zero-sum filters remove the target exactly
  for (int wall = 1; wall <= 3; wall++) begin
    ensemble = $urandom_range(MEMBERS_MAX, wall + 2);
    doppler_zero_sum(wall, taps);
    doppler_setup(samples, (wall == 3) ? 2 : 1, decim, ensemble, doppler_gate(cells), wall, taps,
                  $urandom_range(200), 64);
    code_lines(2);
    check(seen_lines.size() == 2, $sformatf("K = %0d: %0d lines kept", wall, seen_lines.size()));
    doppler_check_fields($sformatf("still target, K = %0d", wall), 0);
    foreach (seen_words[i]) begin
      int nonzero = 0;
      foreach (seen_words[i, w]) if (seen_words[i][w] != 0) nonzero++;
      check(nonzero == 0, $sformatf(
            "still target, K = %0d, taps %0d %0d %0d %0d, M %0d: line %0d has %0d non-zero words",
            wall, taps[0], taps[1], taps[2], taps[3], ensemble, seen_lines[i].number, nonzero));
    end
    clear_seen();
    keep_seen = 1;
  end

  // Without a wall filter M Re R1 = (M - 1) R0 exactly, so the rounded words
  // differ by less than M.
  ensemble = $urandom_range(MEMBERS_MAX, 2);
  doppler_random_taps(0, taps);
  doppler_setup(samples, 1, decim, ensemble, doppler_gate(cells), 0, taps, $urandom_range(200), 64);
  code_lines(2);
  doppler_check_fields("still target, K = 0", 0);
  foreach (seen_lines[i]) begin
    for (int q = 0; q < seen_words[i].size() / 4; q++) begin
      longint e, r0, re, im;
      doppler_cell(seen_words[i], q, e, r0, re, im);
      energy += r0;
      check(im == 0 && re >= 0 && doppler_abs(ensemble * re - (ensemble - 1) * r0) < ensemble,
            $sformatf("still target, K = 0, M %0d: line %0d cell %0d: e %0d, R0 %0d, R1 (%0d, %0d)",
                      ensemble, seen_lines[i].number, q, e, r0, re, im));
    end
  end
  check(energy > 0, "still target, K = 0: every output cell is 0");
  clear_seen();
endtask

// ---------------------------------------------------------------------------
// Moving targets
// ---------------------------------------------------------------------------
// A target moving delta samples a member turns each component f of its echo
// by -2 pi f delta between members, and the wall filter weighs that component
// by |H(2 pi f delta)|^2. R1 summed over the line is the mean of those turns
// over the echo's power spectrum, a Gaussian around f0 of deviation
// 1 / (2 pi w) for the pulse width w. With K = 0 it is -2 pi f0 delta, which
// is the velocity formula in samples.
function automatic real doppler_expected_arg(real delta, int wall, int taps[WALL_TAPS]);
  real f0 = u_front_end.pulse_freq;
  real sigma = 1.0 / (2.0 * DOPPLER_PI * u_front_end.pulse_width);
  real re = 0.0;
  real im = 0.0;
  for (int s = -600; s <= 600; s++) begin
    real f = f0 + sigma * real'(s) / 100.0;
    real omega = 2.0 * DOPPLER_PI * f * delta;
    real weight = $exp(-0.5 * (real'(s) / 100.0) * (real'(s) / 100.0));
    real hr = 0.0;
    real hi = 0.0;
    for (int j = 0; j <= wall; j++) begin
      hr += real'(taps[j]) * $cos(omega * real'(j));
      hi += real'(taps[j]) * $sin(omega * real'(j));
    end
    weight = weight * (hr * hr + hi * hi);
    re += weight * $cos(omega);
    im -= weight * $sin(omega);
  end
  return $atan2(im, re);
endfunction

// phase of R1 summed over the record, and the summed R0
function automatic real doppler_record_arg(longint words[], output real power);
  real re = 0.0;
  real im = 0.0;
  power = 0.0;
  for (int q = 0; q < words.size() / 4; q++) begin
    real scale = 2.0 ** real'(words[4*q]);
    power += real'(words[4*q+1]) * scale;
    re += real'(words[4*q+2]) * scale;
    im += real'(words[4*q+3]) * scale;
  end
  return $atan2(im, re);
endfunction

// Ring 0 on the axis carries the beam alone, so every echo arrives at its
// depth exactly and keeps the front end's carrier.
task automatic doppler_axis_rings();
  for (int r = 0; r < NUM_RINGS; r++) begin
    longint rho_sq, sag;
    random_geometry(r, rho_sq, sag);
    if (r == 0) u_apb.bf_ring(0, 0, 0, 0, 0);
    else u_apb.bf_ring(r, rho_sq, sag, 4095, 0);
  end
endtask

// Phase turns of the target per member, in units of pi, up to and past the
// aliasing limit at 1
localparam real DOPPLER_TURNS[6] = '{0.2, -0.45, 0.7, -0.9, 1.25, -1.6};

// The tolerance covers rounding of the ADC, IQ and wall-filter words (below
// 0.01 rad over the cells of one echo), and the tilt of the fractional-delay
// bank and decimation filter across the echo band with the leakage of the
// truncated pulse (below 1% of the phase).
task automatic test_doppler_moving();
  int walls[4] = '{0, 1, 2, 3};
  int members[4] = '{8, 8, 10, 12};
  int samples = 512;
  real centre = 256.0;
  int worst_line = -1;
  real worst = 0.0;
  u_front_end.pulse_freq  = 0.15;
  u_front_end.pulse_width = 6.0;
  u_front_end.random_data = 0;
  u_front_end.noise       = 0.0;
  echo_transmit           = 0;
  load_banks(0);
  load_patterns();
  doppler_axis_rings();
  random_deskew();
  quiet_zone(0, 0, 0, $urandom_range(64), 0);
  u_apb.bf_line(samples, 4'b0001, 0, $urandom_range(8), 0, MODE_IQ, DECIM_4,
                int'($floor(u_front_end.pulse_freq * 65536.0 + 0.5)));
  scan_table(8, 4, 32, 0);
  foreach (walls[c]) begin
    int taps[WALL_TAPS];
    int pri;
    doppler_binomial(walls[c], taps);
    pri = int'(doppler_member_cycles(u_apb.shadow)) + $urandom_range(300);
    set_doppler(members[c], $urandom_range(3), walls[c], pri, taps);
    commit_now();
    foreach (DOPPLER_TURNS[v]) begin
      real delta = DOPPLER_TURNS[v] / (2.0 * u_front_end.pulse_freq);
      real start = centre - delta * real'(members[c] - 1) / 2.0;
      real expected = doppler_expected_arg(delta, walls[c], taps);
      real power, seen_arg, error, tolerance;
      clear_scatterers();
      add_mover(start + real'($urandom_range(15)) / 16.0, (walls[c] == 0) ? 600.0 : 300.0,
                delta / real'(pri));
      if (walls[c] > 0) begin
        add_scatterer(start + 3.5, 1200.0);
        add_scatterer(centre - 90.0 - real'($urandom_range(20)), 1200.0);
        add_scatterer(centre + 90.0 + real'($urandom_range(20)), 1200.0);
      end
      clear_seen();
      keep_seen = 1;
      code_lines(1);
      check(seen_lines.size() == 1, $sformatf("moving target: %0d lines kept", seen_lines.size()));
      if (seen_lines.size() != 1) continue;
      doppler_check_fields("moving target", 0);
      seen_arg  = doppler_record_arg(seen_words[0], power);
      error     = doppler_wrap(seen_arg - expected);
      tolerance = 0.02 + 0.01 * ((expected < 0.0) ? -expected : expected);
      $display("tb_top doppler_moving %s: K %0d M %0d, %0.3f samples a member (%0.2f pi), arg R1 %0.4f, expected %0.4f, formula %0.4f",
               build_name, walls[c], members[c], delta, DOPPLER_TURNS[v], seen_arg, expected,
               doppler_wrap(-2.0 * DOPPLER_PI * u_front_end.pulse_freq * delta));
      check(power > 0.0 && (error < 0.0 ? -error : error) <= tolerance, $sformatf(
            "moving target, K %0d, %0.3f samples a member: arg R1 %0.4f, expected %0.4f within %0.3f (R0 %0.3g)",
            walls[c], delta, seen_arg, expected, tolerance, power));
      if ((error < 0.0 ? -error : error) > worst) begin
        worst = (error < 0.0) ? -error : error;
        worst_line = seen_lines[0].number;
      end
    end
  end
  $display("tb_top doppler_moving %s: largest phase error %0.4f rad (line %0d)", build_name, worst,
           worst_line);
  clear_seen();
  clear_scatterers();
  u_front_end.pulse_width = 3.0;
endtask

// ---------------------------------------------------------------------------
// Ensemble shapes
// ---------------------------------------------------------------------------
typedef struct {
  int samples;
  int decim;
  int ensemble;
  int gate;
} doppler_shape_t;

task automatic test_doppler_shapes();
  doppler_shape_t shapes[$];
  shapes.push_back('{256, DECIM_4, 2, 0});
  shapes.push_back('{64, DECIM_8, 16, 3});
  shapes.push_back('{2048, DECIM_4, 16, 1});
  shapes.push_back('{4096, DECIM_8, 2, 2});
  shapes.push_back('{128, DECIM_4, 7, 3});
  shapes.push_back('{64, DECIM_8, 16, 0});
  shapes.push_back('{2048, DECIM_4, 3, 3});
  shapes.push_back('{4096, DECIM_8, 2, 0});
  shapes.push_back('{64, DECIM_8, 2, 1});
  foreach (shapes[i]) begin
    int taps[WALL_TAPS];
    int wall = $urandom_range((shapes[i].ensemble - 2 > 3) ? 3 : shapes[i].ensemble - 2);
    int zone_count = (shapes[i].samples >= 256 && shapes[i].samples < 1024) ?
        $urandom_range(2, 1) : 1;
    if ($urandom_range(1)) doppler_zero_sum(wall, taps);
    else doppler_random_taps(wall, taps);
    doppler_setup(shapes[i].samples, zone_count, shapes[i].decim, shapes[i].ensemble,
                  shapes[i].gate, wall, taps, $urandom_range(100));
    if (i % 3 == 2) source_random();
    else doppler_mixed_echoes(shapes[i].samples, 2.5, u_apb.shadow.pri, 3.0);
    clear_seen();
    keep_seen = 1;
    code_lines((shapes[i].samples >= 2048) ? 1 : 2);
    doppler_check_fields($sformatf(
                         "N %0d, D %0d, M %0d, G %0d",
                         shapes[i].samples,
                         2 << shapes[i].decim,
                         shapes[i].ensemble,
                         1 << shapes[i].gate
                         ), 0);
    doppler_check_ranges("shapes");
  end
  clear_seen();
  clear_scatterers();
endtask

// ---------------------------------------------------------------------------
// Zones of a member
// ---------------------------------------------------------------------------
// Each set gives its zones plain, coded, paired and inverted transmits with
// crossfades, and the echoes follow what each shot sent.
task automatic test_doppler_zones();
  int kinds[ZONES] = '{KIND_PLAIN, KIND_CODED, KIND_PAIRED, KIND_INVERTED};
  int counts[3] = '{4, 3, 2};
  foreach (counts[s]) begin
    int taps[WALL_TAPS];
    int samples = random_samples(256, 512);
    int decim = $urandom_range(DECIM_8, DECIM_4);
    int ensemble = $urandom_range(6, 3);
    int wall = $urandom_range(ensemble - 2 > 3 ? 3 : ensemble - 2);
    int mask = invert_random_mask(counts[s]);
    doppler_zero_sum(wall, taps);
    load_banks(1);
    invert_patterns();
    gentle_rings($urandom_range(40));
    random_deskew();
    invert_shuffle(kinds, ZONES);
    invert_zone_fields(samples, mask);
    for (int z = 0; z < ZONES; z++) invert_kind(z, kinds[z]);
    u_apb.bf_line(samples, mask, 0, $urandom_range(8), $urandom_range(6), MODE_IQ, decim,
                  int'($floor(0.15 * 65536.0 + 0.5)));
    set_doppler(ensemble, doppler_gate(doppler_cells(samples, decim)), wall,
                int'(doppler_member_cycles(u_apb.shadow)) + $urandom_range(150), taps);
    scan_table(8, 4, 32, 0);
    commit_now();
    check(doppler_firings(u_apb.shadow) >= counts[s], "zone set fires too few firings");

    if (s == 2) source_random();
    else begin
      invert_pulse(0.15, 3.0);
      u_front_end.noise = 2.0;
      clear_scatterers();
      add_scatterer(real'(samples / 3), 500.0);

      // Lateral offsets stay within a sample or two, which keeps the path
      // spread of the front end to a few azimuths.
      for (int i = 0; i < 3; i++)
      add_mover(real'(100 + $urandom_range(samples - 132)) + real'($urandom_range(15)) / 16.0,
                real'(80 + $urandom_range(120)),
                (real'($urandom_range(400)) / 100.0 - 2.0) / real'(u_apb.shadow.pri),
                real'($urandom_range(2)) / 2.0 - 0.5,
                (real'($urandom_range(40)) / 100.0 - 0.2) / real'(u_apb.shadow.pri));
    end
    clear_seen();
    keep_seen = 1;
    code_lines(2);
    check(seen_lines.size() == 2, $sformatf("zone set %0d: %0d lines kept", s, seen_lines.size()));
    doppler_check_fields($sformatf("zone set %0d (mask 0x%0h)", s, mask), 0);
    doppler_check_ranges("zones");
  end
  echo_transmit = 0;
  clear_seen();
  clear_scatterers();
endtask

// ---------------------------------------------------------------------------
// Member timing
// ---------------------------------------------------------------------------
// Every ring pulses four samples from T0 with no delay, and a coded zone plays
// chips of that pattern back to back, so each firing is one run of active
// pulser words that starts in its C_T0.
task automatic doppler_marker_zones(int mask, int coded_zone, int inverted_zone, int rx_origin);
  int code[PATTERN_LEN_MAX];
  int delays[MAX_RINGS];
  int chips[CHIPS_MAX];
  int filter[CHIP_TAPS];
  foreach (code[i]) code[i] = (i < 4) ? PULSE_POS : PULSE_OFF;
  u_apb.bf_pattern(1, 4, code);
  foreach (delays[r]) delays[r] = 0;
  foreach (chips[j]) chips[j] = $urandom_range(1) ? 1 : -1;
  random_chip_filter(1000, filter);
  for (int z = 0; z < ZONES; z++) begin
    u_apb.bf_zone(z, delays, 1, (z == 0) ? 0 : 64 * z, (z == 0) ? 0 : 16, rx_origin);
    if (z == coded_zone) u_apb.bf_code(z, 1, 0, 3, 4, 2, chips, chips, filter);
    else clear_code(z);
    if (z == inverted_zone) u_apb.bf_invert(z, 1);
  end
endtask

// C_T0 of the first firing of each member of the last line, from the pins
function automatic void doppler_member_t0(tb_line line, int firings, ref longint starts[$]);
  longint edge_cycle = line.decode_cycle - TX_TO_DECODE;
  int index = 0;
  starts.delete();
  foreach (u_pulser.on_cycles[i]) begin
    if (u_pulser.on_cycles[i] <= edge_cycle) continue;
    if (index % firings == 0) starts.push_back(u_pulser.on_cycles[i]);
    index++;
  end
endfunction

task automatic doppler_pri_case(string what, longint pri, bit late);
  int taps[WALL_TAPS];
  int ensemble = $urandom_range(6, 3);
  int firings = doppler_firings(u_apb.shadow);
  longint duration = doppler_member_cycles(u_apb.shadow);
  longint spacing = late ? duration : pri;
  longint starts[$];
  logic [31:0] error;
  doppler_random_taps(1, taps);
  set_doppler(ensemble, 0, 1, int'(pri), taps);
  commit_now();
  u_apb.write(REG_ERROR, 32'(1 << ERR_BITS) - 1);
  u_apb.write(REG_IRQ_ENABLE, 32'(1 << ERR_PRI_LATE));
  u_pulser.on_cycles.delete();
  clear_seen();
  keep_seen = 1;
  code_lines(1);
  check(seen_lines.size() == 1, $sformatf("%s: %0d lines kept", what, seen_lines.size()));
  doppler_check_fields(what, late);
  if (scan.last_fired != null) doppler_member_t0(scan.last_fired, firings, starts);
  check(starts.size() == ensemble, $sformatf(
        "%s: %0d member starts on the pins, expected %0d (%0d firings a member)", what,
        starts.size(), ensemble, firings));
  for (int m = 1; m < starts.size(); m++)
  check(starts[m] - starts[m-1] == spacing, $sformatf(
        "%s: member %0d T0 at %0d, %0d cycles after member %0d, expected %0d (T %0d, member %0d cycles)",
        what, m, starts[m], starts[m] - starts[m-1], m - 1, spacing, pri, duration));
  u_apb.read(REG_ERROR, error);
  check(error[ERR_PRI_LATE] == late, $sformatf("%s: ERROR 0x%08h, PRI_LATE expected %0b", what,
                                                error, late));
  check(irq === late, $sformatf("%s: irq_o %b with PRI_LATE enabled", what, irq));
  u_apb.write(REG_ERROR, 32'(1 << ERR_PRI_LATE));
  u_apb.read_check(REG_ERROR, 32'h0, 32'(1 << ERR_PRI_LATE));
  u_apb.write(REG_IRQ_ENABLE, 32'h0);
  clear_seen();
endtask

task automatic test_doppler_pri();
  int samples = random_samples(256, 512);
  load_banks(1);
  random_rings();
  random_deskew();
  scan_table(8, 4, 32, 0);
  source_random();

  // one plain zone, then a plain, an inverted and a coded zone
  for (int set_index = 0; set_index < 2; set_index++) begin
    longint duration;
    if (set_index == 0) begin
      doppler_marker_zones(4'b0001, -1, -1, $urandom_range(200));
      u_apb.bf_line(samples, 4'b0001, 0, $urandom_range(20), 0, MODE_IQ, DECIM_4, 16'h2000);
    end else begin
      doppler_marker_zones(4'b0111, 2, 1, $urandom_range(200));
      u_apb.bf_line(samples, 4'b0111, 0, $urandom_range(20), 0, MODE_IQ, DECIM_8, 16'h2000);
    end
    duration = doppler_member_cycles(u_apb.shadow);
    doppler_pri_case($sformatf("set %0d, T = member duration", set_index), duration, 0);
    doppler_pri_case($sformatf("set %0d, T one cycle short", set_index), duration - 1, 1);
    doppler_pri_case($sformatf("set %0d, T = 0", set_index), 0, 1);
    doppler_pri_case($sformatf("set %0d, T well above", set_index),
                     duration + 1 + $urandom_range(800), 0);
  end
  for (int z = 0; z < ZONES; z++) clear_code(z);
endtask

// ---------------------------------------------------------------------------
// Flags of member 0
// ---------------------------------------------------------------------------
// Echo strong enough for a flag, heard by member 0 alone (or by every member
// when `every` is set), over weak echoes
task automatic doppler_member_zero_echo(int samples, real amplitude, bit every = 0);
  u_front_end.random_data = 0;
  u_front_end.noise       = 2.0;
  echo_transmit           = 0;
  clear_scatterers();
  for (int i = 0; i < 4; i++)
  add_scatterer(real'(24 + $urandom_range(samples - 48)) + real'($urandom_range(15)) / 16.0,
                20.0);
  add_mover(real'(samples / 2) + real'($urandom_range(15)) / 16.0, amplitude, 0.0, 0.0, 0.0,
            every ? -1 : 0);
endtask

// One line, then its trailer flags from the record, the sticky ERROR bits and
// CNT_OVERRANGE, which counts the line once whatever its members saw.
task automatic doppler_flag_case(string what, bit overrange, bit range, bit saturation);
  int fired, dropped, count_before, count_after, refused;
  logic [31:0] error;
  logic [31:0] flags = (32'(overrange) << ERR_OVERRANGE) | (32'(range) << ERR_DELAY_RANGE) |
      (32'(saturation) << ERR_SATURATION);
  logic [31:0] mask = 32'(1 << ERR_OVERRANGE) | 32'(1 << ERR_DELAY_RANGE) |
      32'(1 << ERR_SATURATION) | 32'(1 << ERR_PRI_LATE);
  u_apb.write(REG_ERROR, 32'(1 << ERR_BITS) - 1);
  u_apb.bf_status(fired, dropped, count_before, refused);
  clear_seen();
  keep_seen = 1;
  code_lines(1);
  check(seen_lines.size() == 1, $sformatf("%s: %0d lines kept", what, seen_lines.size()));
  doppler_check_fields(what, 0);
  foreach (seen_trailer[i])
  check((seen_trailer[i][7:0] != 0) == overrange && seen_trailer[i][8] == range &&
          seen_trailer[i][9] == saturation, $sformatf(
        "%s: trailer 0x%016h, expected overrange %0b, delay range %0b, saturation %0b",
        what, seen_trailer[i], overrange, range, saturation));
  u_apb.bf_status(fired, dropped, count_after, refused);
  check(count_after == count_before + overrange, $sformatf(
        "%s: CNT_OVERRANGE %0d after %0d, expected one more for a line with the flag", what,
        count_after, count_before));
  u_apb.read(REG_ERROR, error);
  check((error & mask) == flags, $sformatf("%s: ERROR 0x%08h, expected 0x%08h under 0x%08h", what,
                                           error, flags, mask));

  // the bits stay until written with 1
  repeat (50) @(posedge clk);
  #1;
  u_apb.read_check(REG_ERROR, flags, mask);
  u_apb.write(REG_ERROR, flags);
  u_apb.read_check(REG_ERROR, 32'h0, mask);
  clear_seen();
endtask

// Echoes at 0.03 of the sample rate pass the FIR banks almost whole. Delay
// range belongs to the geometry, which every member shares, so no stimulus
// can hold it to member 0.
task automatic test_doppler_flags();
  int taps[WALL_TAPS];
  int coef[PHASES][TAPS];
  int samples = random_samples(256, 384);
  int ensemble = $urandom_range(6, 3);
  u_front_end.pulse_freq = 0.03;
  load_banks(0);
  load_patterns();
  gentle_rings(0);
  random_deskew();
  quiet_zone(0, 0, 0, $urandom_range(100), 0);
  u_apb.bf_line(samples, 4'b0001, 0, $urandom_range(8), 0, MODE_IQ, DECIM_4, 16'h07AE);
  doppler_random_taps(1, taps);
  set_doppler(ensemble, 1, 1, int'(doppler_member_cycles(u_apb.shadow)), taps);
  scan_table(8, 4, 32, 0);
  commit_now();

  // An echo of 2,200 clips with the overrange flag, and the bank's gain of
  // 0.9 keeps the FIR below full scale.
  doppler_member_zero_echo(samples, 2200.0);
  doppler_flag_case("overrange in member 0", 1, 0, 0);
  doppler_member_zero_echo(samples, 2200.0, 1);
  doppler_flag_case("overrange in every member", 1, 0, 0);

  // With every tap at full scale the FIR gives 16 times the sum of its eight
  // samples, which only the strong echo of member 0 takes past 32,767.
  foreach (coef[p, t]) coef[p][t] = 32767;
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  commit_now();
  doppler_member_zero_echo(samples, 1500.0);
  doppler_flag_case("FIR saturation in member 0", 0, 0, 1);
  doppler_member_zero_echo(samples, 2200.0);
  doppler_flag_case("overrange and saturation in member 0", 1, 0, 1);

  // rings 0 and 1 clamp at either end of the window with their weights on
  load_banks(0);
  for (int r = 0; r < NUM_RINGS; r++) begin
    longint sag = (r % 2) ? SAG_MAX : SAG_MIN;
    u_apb.bf_ring(r, (r < 2) ? (1 << RHO_SQ_W) - 1 : RHO_SQ_MIN, (r < 2) ? sag : 0, 0, 0);
  end
  commit_now();
  doppler_member_zero_echo(samples, 2200.0);
  doppler_flag_case("delay range, overrange in member 0", 1, 1, 0);
  clear_scatterers();
  u_front_end.pulse_freq = 0.15;
endtask

// ---------------------------------------------------------------------------
// Block floating point
// ---------------------------------------------------------------------------
// rnd and the exponent rule, written here apart from the model
function automatic longint doppler_round(longint value, int shift);
  if (shift == 0) return value;
  return (value + (longint'(1) << (shift - 1))) >>> shift;
endfunction

function automatic int doppler_exponent(longint r0);
  int shift = 0;
  while (doppler_round(r0, shift) >= DOPPLER_WORD_LIMIT) shift++;
  return shift;
endfunction

// gated sums of output cell q from the IQ pairs of every member
function automatic void doppler_sums(longint pairs[][], int ensemble, int wall,
                                     int taps[WALL_TAPS], int gate_cells, int q, output longint r0,
                                     output longint re, output longint im);
  r0 = 0;
  re = 0;
  im = 0;
  for (int c = q * gate_cells; c < (q + 1) * gate_cells; c++) begin
    longint last_i = 0;
    longint last_q = 0;
    for (int m = wall; m < ensemble; m++) begin
      longint acc_i = 0;
      longint acc_q = 0;
      longint y_i, y_q;
      for (int j = 0; j <= wall; j++) begin
        acc_i += longint'(taps[j]) * pairs[m-j][2*c];
        acc_q += longint'(taps[j]) * pairs[m-j][2*c+1];
      end
      y_i = (acc_i + (1 << (WALL_SHIFT - 1))) >>> WALL_SHIFT;
      y_q = (acc_q + (1 << (WALL_SHIFT - 1))) >>> WALL_SHIFT;
      r0 += y_i * y_i + y_q * y_q;
      if (m > wall) begin
        re += y_i * last_i + y_q * last_q;
        im += y_q * last_i - y_i * last_q;
      end
      last_i = y_i;
      last_q = y_q;
    end
  end
endfunction

// R0 of cell q for taps (h0, h1), K = 1
function automatic longint doppler_r0(longint pairs[][], int ensemble, int gate_cells, int q,
                                      int first, int second);
  int taps[WALL_TAPS] = '{first, second, 0, 0};
  longint r0, re, im;
  doppler_sums(pairs, ensemble, 1, taps, gate_cells, q, r0, re, im);
  return r0;
endfunction

// Search h0 for a cell whose R0 lies in low .. high. R0 grows with h0 once h0
// passes the size of h1, so a bisection finds where it crosses low and the
// few taps around that are tried.
function automatic bit doppler_find_taps(longint pairs[][], int ensemble, int gate_cells,
                                         int outputs, longint low_target, longint high_target,
                                         output int first, output int second,
                                         output int found_cell);
  for (int trial = 0; trial < 192; trial++) begin
    int h1 = -3 * DOPPLER_ONE / 4 + trial * 83;
    for (int q = 0; q < outputs; q++) begin
      int low = (h1 < 0) ? -h1 : h1;
      int high = DOPPLER_TAP_MAX;
      if (doppler_r0(pairs, ensemble, gate_cells, q, high, h1) < low_target) continue;
      if (doppler_r0(pairs, ensemble, gate_cells, q, low, h1) > high_target) continue;
      while (high - low > 1) begin
        int middle = (low + high) / 2;
        if (doppler_r0(pairs, ensemble, gate_cells, q, middle, h1) < low_target) low = middle;
        else high = middle;
      end
      for (int h0 = low - 3; h0 <= high + 3; h0++) begin
        longint r0;
        if (h0 < 0 || h0 > DOPPLER_TAP_MAX) continue;
        r0 = doppler_r0(pairs, ensemble, gate_cells, q, h0, h1);
        if (r0 >= low_target && r0 <= high_target) begin
          first  = h0;
          second = h1;
          found_cell = q;
          return 1;
        end
      end
    end
  end
  return 0;
endfunction

function automatic bit doppler_same_pairs(longint a[][], longint b[][]);
  if (a.size() != b.size()) return 0;
  foreach (a[m]) begin
    if (a[m].size() != b[m].size()) return 0;
    foreach (a[m, i]) if (a[m][i] != b[m][i]) return 0;
  end
  return 1;
endfunction

// One line with taps that put a cell's R0 in low .. high, and that cell's
// words against the sums computed here
task automatic doppler_exponent_case(string what, longint pairs[][], int ensemble, int gate,
                                     int outputs, longint low_target, longint high_target,
                                     output bit found);
  int taps[WALL_TAPS];
  int h0, h1, q;
  int e_expected;
  longint r0, re, im;
  longint e, word_r0, word_re, word_im;
  found = doppler_find_taps(pairs, ensemble, 1 << gate, outputs, low_target, high_target, h0, h1,
                            q);
  if (!found) begin
    $display("tb_top doppler_exponent %s: %s, no taps put R0 in %0d .. %0d", build_name, what,
             low_target, high_target);
    return;
  end
  doppler_random_taps(1, taps);
  taps[0] = h0;
  taps[1] = h1;
  set_doppler(ensemble, gate, 1, u_apb.shadow.pri, taps);
  commit_now();
  clear_seen();
  keep_seen = 1;
  code_lines(1);
  check(seen_lines.size() == 1, $sformatf("%s: %0d lines kept", what, seen_lines.size()));
  if (seen_lines.size() != 1) return;
  check(doppler_same_pairs(model.member_iq, pairs), $sformatf(
        "%s: line %0d has other pairs than the probe line", what, seen_lines[0].number));
  doppler_sums(pairs, ensemble, 1, taps, 1 << gate, q, r0, re, im);
  e_expected = doppler_exponent(r0);
  doppler_cell(seen_words[0], q, e, word_r0, word_re, word_im);
  check(e == e_expected && word_r0 == doppler_round(r0, e_expected) &&
          word_re == doppler_round(re, e_expected) && word_im == doppler_round(im, e_expected),
        $sformatf(
        "%s: taps (%0d, %0d), cell %0d, R0 %0d, R1 (%0d, %0d): words e %0d, R0 %0d, R1 (%0d, %0d), expected e %0d, R0 %0d",
        what, h0, h1, q, r0, re, im, e, word_r0, word_re, word_im, e_expected,
        doppler_round(r0, e_expected)));
  $display("tb_top doppler_exponent %s: %s, cell %0d R0 %0d, |R1| / R0 %0.4f, e %0d, R0 word %0d",
           build_name, what, q, r0, $sqrt(real'(re) * real'(re) + real'(im) * real'(im)) /
           real'(r0), e, word_r0);
  clear_seen();
endtask

// A still target and a slow mover without noise repeat exactly from line to
// line, so the pairs of a first line are searched for taps that put a cell's
// R0 where wanted, and the next line must carry that cell as computed here.
// Around 2^(17 + e) the cases are R0 just below the rounding carry, in the
// carry (2^(17 + e) - 2^(e - 1) up to 2^(17 + e) - 1, which rounds to 2^17
// and takes the next exponent) and just above.
task automatic test_doppler_exponent();
  int taps[WALL_TAPS];
  int samples = 256;
  int ensemble = MEMBERS_MAX;
  int gate = 1;
  int outputs = doppler_cells(samples, DECIM_4) >> gate;
  int exact = 0;
  int ranges = 0;
  bit found;
  longint pairs[][];
  int exponents[6] = '{0, 1, 2, 4, 7, 10};
  real weak_depths[6] = '{24.5, 44.0, 64.25, 128.0, 228.75, 244.5};
  real weak_amplitudes[6] = '{2.0, 3.0, 5.0, 8.0, 12.0, 20.0};
  load_banks(0);
  load_patterns();
  gentle_rings(0);
  random_deskew();
  quiet_zone(0, 0, 0, $urandom_range(64), 0);
  u_apb.bf_line(samples, 4'b0001, 0, 4, 0, MODE_IQ, DECIM_4, 16'h2666);
  doppler_binomial(1, taps);
  set_doppler(ensemble, gate, 1, int'(doppler_member_cycles(u_apb.shadow)) + 16, taps);
  scan_table(8, 4, 32, 0);
  commit_now();
  u_front_end.random_data = 0;
  u_front_end.noise       = 0.0;
  echo_transmit           = 0;
  clear_scatterers();
  add_scatterer(100.25, 1500.0);
  add_mover(160.5, 900.0, 0.05 / real'(u_apb.shadow.pri));
  add_scatterer(200.75, 300.0);

  // Weak echoes give cells whose R0 moves in small steps with the taps,
  // where the exact values near 2^17 can be met.
  foreach (weak_depths[i])
  add_mover(weak_depths[i], weak_amplitudes[i], 0.02 / real'(u_apb.shadow.pri));

  // pairs of the probe line
  clear_seen();
  keep_seen = 1;
  code_lines(1);
  pairs = model.member_iq;
  clear_seen();
  check(pairs.size() == ensemble, $sformatf("probe line: %0d members of pairs", pairs.size()));
  if (pairs.size() != ensemble) return;

  foreach (exponents[x]) begin
    int e = exponents[x];
    longint boundary = longint'(1) << (PAYLOAD_W - 1 + e);
    longint half = (e > 0) ? longint'(1) << (e - 1) : 0;
    longint step = longint'(1) << e;
    if (e <= 2) begin
      doppler_exponent_case($sformatf("R0 = 2^%0d - 1", 17 + e), pairs, ensemble, gate, outputs,
                            boundary - 1, boundary - 1, found);
      exact += found;
    end
    if (e > 0) begin
      doppler_exponent_case($sformatf("R0 in the carry below 2^%0d", 17 + e), pairs, ensemble,
                            gate, outputs, boundary - half, boundary - 1, found);
      ranges += found;
    end
    doppler_exponent_case($sformatf("R0 just below the carry of 2^%0d", 17 + e), pairs, ensemble,
                          gate, outputs, boundary - half - 2 * step, boundary - half - 1, found);
    ranges += found;
    doppler_exponent_case($sformatf("R0 just above 2^%0d", 17 + e), pairs, ensemble, gate,
                          outputs, boundary, boundary + 2 * step, found);
    ranges += found;
  end
  check(exact == 3 && ranges >= 14, $sformatf(
        "%0d of 3 exact R0 targets and %0d of 17 ranges reached", exact, ranges));
  clear_scatterers();
endtask

// ---------------------------------------------------------------------------
// Stalls, resets, refusals and commits
// ---------------------------------------------------------------------------
// With N = 1,024, D = 4 and G = 1 a record is 1,024 words in 291 beats, so
// seven records fit and the eighth line drops.
task automatic test_doppler_stall_drop();
  int taps[WALL_TAPS];
  int drops = 0;
  int fired, dropped, overranged, refused;
  logic [31:0] error;
  doppler_zero_sum(1, taps);
  doppler_setup(1024, 1, DECIM_4, 3, 0, 1, taps, $urandom_range(50));
  source_random();
  u_sink.stopped = 1;
  set_scan(1);
  run_lines(8, 3);
  while (cycle <= scan.last_fired.done_cycle + 20) @(posedge clk);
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

  // shorter records of a wider gate behind random stalls
  set_scan(0);
  doppler_random_taps(2, taps);
  set_doppler(5, 2, 2, u_apb.shadow.pri, taps);
  commit_now();
  set_scan(1);
  u_sink.ready_percent = 20 + $urandom_range(40);
  for (int burst = 0; burst < 3; burst++) begin
    u_sink.stall($urandom_range(4000));
    run_lines(2, 3);
  end
  wait_records();
  set_scan(0);
  u_sink.ready_percent = 100;
  u_apb.bf_status(fired, dropped, overranged, refused);
  check(dropped == drops_checked, $sformatf(
        "CNT_DROPPED %0d, %0d drop records", dropped, drops_checked));
endtask

// reset in a later member while the stream holds the record of the line before
task automatic test_doppler_reset();
  int taps[WALL_TAPS];
  int ensemble = $urandom_range(8, 4);
  int member;
  int first_firing = -1;
  longint reset_cycle;
  logic [31:0] first_value = $urandom;
  tb_line line;
  tb_firing start;
  doppler_random_taps(2, taps);
  doppler_setup(512, $urandom_range(2, 1), DECIM_4, ensemble, 1, 2, taps, $urandom_range(100));
  source_random();
  u_sink.stopped = 1;
  set_scan(1);
  run_lines(2, 3);
  line   = scan.last_fired;
  member = $urandom_range(ensemble - 1, 1);
  foreach (line.firings[j])
  if (first_firing < 0 && line.firings[j].member == member) first_firing = j;
  start       = line.firings[first_firing];
  reset_cycle = start.t0_cycle +
      longint'($urandom_range(start.last_word_cycle - start.t0_cycle, 2));
  while (cycle < reset_cycle) @(posedge clk);
  check(scan.in_flight(cycle), "no line in flight at the reset");
  check(tvalid === 1'b1 && tready === 1'b0, $sformatf(
        "stream not stalled at the reset (tvalid %b, tready %b)", tvalid, tready));
  apply_reset(3 + $urandom_range(6));

  // setup phase in the first cycle after the release
  u_apb.write(REG_DOPPLER_CONFIG, first_value);
  void'(u_apb.shadow.register_write(REG_DOPPLER_CONFIG, first_value));
  check(u_apb.last_setup_cycle == scan.reset_cycle + 1 && !u_apb.last_aborted, $sformatf(
        "first access after reset: setup edge %0d, reset released after edge %0d",
        u_apb.last_setup_cycle, scan.reset_cycle));
  u_apb.read_check(REG_DOPPLER_CONFIG, u_apb.shadow.register_value(REG_DOPPLER_CONFIG));
  u_apb.read_check(REG_DOPPLER_CONFIG, first_value & 32'h0000_331F);
  u_apb.read_check(REG_LINE_MODE, 32'h0);
  u_apb.read_check(REG_DOPPLER_PRI, 32'h0);
  for (int j = 0; j < WALL_TAPS; j++) u_apb.read_check(REG_DOPPLER_TAP + 16'(4 * j), 32'h0);
  u_apb.read_check(REG_ERROR, 32'h0);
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

  // Doppler lines run normally again
  u_encoder.move_to(u_encoder.position & ~longint'(3), 4);
  u_encoder.hold(40);
  preset_count(u_encoder.position);
  doppler_zero_sum(1, taps);
  doppler_setup(256, 1, DECIM_8, 4, 0, 1, taps, 0);
  clear_seen();
  keep_seen = 1;
  code_lines(2);
  check(seen_lines.size() == 2, $sformatf(
        "%0d clean Doppler records after reset", seen_lines.size()));
  doppler_check_fields("after the reset", 0);
  clear_seen();
endtask

// Crossings in any member of an ensemble are refused and counted
task automatic test_doppler_refused();
  int taps[WALL_TAPS];
  int later = 0;
  int refused_before;
  logic [31:0] error;
  doppler_random_taps(1, taps);
  doppler_setup(256, 2, DECIM_4, 8, 2, 1, taps, $urandom_range(300));
  source_random();
  scan_table(8, 2, 400, 0);
  commit_now();
  set_scan(1);
  travel(4 + count_offset, 4);
  refused_before = scan.count_refused;
  for (int i = 0; i < 1000 && (scan.count_fired < 3 || i < 300); i++) begin
    int refused_now = scan.count_refused;
    u_encoder.step(1);
    u_encoder.hold(30 + $urandom_range(30));
    if (scan.count_refused > refused_now && scan.last_fired != null &&
        scan.last_fired.member_start.size() > 1 && cycle > scan.last_fired.member_start[1] + 30)
      later++;
  end
  u_encoder.hold(TX_TO_DECODE + 4);
  wait_records();
  set_scan(0);
  check(scan.count_refused - refused_before >= 20, $sformatf(
        "%0d crossings refused during ensembles", scan.count_refused - refused_before));
  check(later >= 5, $sformatf("%0d crossings refused after member 1 started", later));
  check(scan.count_fired >= 3, $sformatf("%0d lines fired", scan.count_fired));
  u_apb.read_check(REG_CNT_REFUSED, 32'(scan.count_refused));
  u_apb.read_check(REG_CNT_FIRED, 32'(scan.count_fired));
  u_apb.read(REG_ERROR, error);
  check(error[ERR_REFUSED] == 1'b1, $sformatf("ERROR 0x%08h without REFUSED", error));
endtask

// One commit of line and ensemble fields on zone 0 alone, refused for the
// DOPPLER cause or applied. A line with the active set follows.
task automatic doppler_commit_case(string what, bit refused, int samples, int mode, int decim,
                                   int ensemble, int gate, int wall, bit doppler = 1,
                                   int other_causes = 0);
  int taps[WALL_TAPS];
  int applied = scan.commit_applied;
  int expected = (refused ? (1 << CAUSE_DOPPLER) : 0) | other_causes;
  int model_causes;
  u_apb.write(REG_ERROR, 32'(1 << ERR_CONFIG));
  u_apb.bf_line(samples, (other_causes & (1 << CAUSE_EMPTY_MASK)) ? 0 : 4'b0001, 0, 0, 0, mode,
                decim, 16'h2000);
  doppler_random_taps(wall, taps);
  set_doppler(ensemble, gate, wall, int'(doppler_member_cycles(u_apb.shadow)), taps, doppler);
  model_causes = u_apb.shadow.causes(NUM_RINGS);
  check(model_causes == expected, $sformatf(
        "%s: model causes 0x%0h, expected 0x%0h", what, model_causes, expected));
  commit_now();
  u_apb.read_check(REG_CONFIG_CAUSE, 32'(expected));
  u_apb.read_check(REG_ERROR, (expected != 0) ? 32'(1 << ERR_CONFIG) : 32'h0,
                   32'(1 << ERR_CONFIG));
  u_apb.read_check(REG_DOPPLER_CONFIG, u_apb.shadow.doppler_config_word());
  u_apb.read_check(REG_LINE_MODE, u_apb.shadow.line_mode_word());
  check(scan.commit_applied == applied + (expected == 0), $sformatf(
        "%s: %0d commits applied, expected %0d", what, scan.commit_applied - applied,
        expected == 0));
  code_lines(1);
endtask

task automatic test_doppler_commit();
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  quiet_zone(0, 0, 0, $urandom_range(40), 0);
  scan_table(8, 4, 32, 0);
  source_random();
  doppler_commit_case("legal set", 0, 256, MODE_IQ, DECIM_4, 6, 1, 2);

  // each cause alone, then its legal neighbour
  doppler_commit_case("RF mode", 1, 256, MODE_RF, DECIM_4, 6, 1, 2);
  doppler_commit_case("D = 2", 1, 256, MODE_IQ, DECIM_2, 6, 1, 2);
  doppler_commit_case("D = 8", 0, 256, MODE_IQ, DECIM_8, 6, 1, 2);
  doppler_commit_case("C = 516", 1, 2064, MODE_IQ, DECIM_4, 4, 0, 1);
  doppler_commit_case("C = 1,024", 1, 4096, MODE_IQ, DECIM_4, 2, 0, 0);
  doppler_commit_case("C = 512 with D = 4", 0, 2048, MODE_IQ, DECIM_4, 2, 0, 0);
  doppler_commit_case("C = 10, G = 4", 1, 80, MODE_IQ, DECIM_8, 5, 2, 1);
  doppler_commit_case("C = 10, G = 8", 1, 80, MODE_IQ, DECIM_8, 5, 3, 1);
  doppler_commit_case("C = 10, G = 2", 0, 80, MODE_IQ, DECIM_8, 5, 1, 1);
  doppler_commit_case("M = 4, K = 3", 1, 128, MODE_IQ, DECIM_4, 4, 0, 3);
  doppler_commit_case("M = 5, K = 3", 0, 128, MODE_IQ, DECIM_4, 5, 0, 3);
  doppler_commit_case("M = 1, K = 0", 1, 128, MODE_IQ, DECIM_4, 1, 0, 0);
  doppler_commit_case("M = 0, K = 0", 1, 128, MODE_IQ, DECIM_4, 0, 0, 0);
  doppler_commit_case("M = 2, K = 0", 0, 128, MODE_IQ, DECIM_4, 2, 0, 0);
  doppler_commit_case("M = 17", 1, 128, MODE_IQ, DECIM_8, 17, 0, 1);
  doppler_commit_case("M = 31", 1, 128, MODE_IQ, DECIM_8, 31, 0, 1);
  doppler_commit_case("M = 16", 0, 128, MODE_IQ, DECIM_8, 16, 0, 1);

  // the fields are neither checked nor used without DOPPLER
  doppler_commit_case("RF line, M = 0, C = 10, G = 8", 0, 80, MODE_RF, DECIM_2, 0, 3, 3, 0);
  doppler_commit_case("IQ line, D = 2, M = 31", 0, 128, MODE_IQ, DECIM_2, 31, 0, 3, 0);

  // a second cause shows beside DOPPLER
  doppler_commit_case("M = 17 with no zone", 1, 128, MODE_IQ, DECIM_8, 17, 0, 1, 1,
                      1 << CAUSE_EMPTY_MASK);
  doppler_commit_case("legal again", 0, 256, MODE_IQ, DECIM_8, 3, 2, 0);
endtask

// Frames of Doppler, RF and IQ lines, each switched by a commit at a frame end
task automatic test_doppler_bmode();
  int modes[5] = '{MODE_IQ, MODE_RF, MODE_IQ, MODE_IQ, MODE_RF};
  int decims[5] = '{DECIM_4, DECIM_4, DECIM_2, DECIM_8, DECIM_8};
  bit dopplers[5] = '{1, 0, 0, 1, 0};
  int taps[WALL_TAPS];
  int mask;
  doppler_zero_sum(2, taps);
  doppler_setup(256, 1, DECIM_4, 6, 1, 2, taps, 0);
  mask = scan.active.zone_mask;
  doppler_mixed_echoes(256, 1.5, u_apb.shadow.pri, 2.0);
  clear_seen();
  keep_seen = 1;
  set_scan(1);
  run_lines(2, 4);
  for (int i = 1; i < 5; i++) begin
    int applied = scan.commit_applied;
    int tries = 0;
    int samples = random_samples(128, 384);
    u_apb.bf_line(samples, mask, 0, $urandom_range(8), $urandom_range(12), modes[i], decims[i],
                  16'h2666);
    doppler_random_taps(1, taps);
    set_doppler($urandom_range(9, 3), doppler_gate(doppler_cells(samples, decims[i])), 1,
                int'(doppler_member_cycles(u_apb.shadow)) + $urandom_range(100), taps,
                dopplers[i]);
    commit_armed();
    repeat (scan.READY_BOUND + 200) @(posedge clk);
    #1;
    while (scan.commit_applied == applied && tries < 40) begin
      run_lines(1, 4);
      tries++;
    end
    check(scan.commit_applied == applied + 1, $sformatf(
          "commit %0d (mode %0d, Doppler %0b) not applied after %0d lines", i, modes[i],
          dopplers[i], tries));
    run_lines(2, 4);
    check(scan.last_fired.cfg.doppler == dopplers[i] && scan.last_fired.cfg.mode == modes[i],
          $sformatf("line %0d fired with mode %0d, Doppler %0b, expected %0d, %0b",
                    scan.last_fired.number, scan.last_fired.cfg.mode, scan.last_fired.cfg.doppler,
                    modes[i], dopplers[i]));
  end
  wait_records();
  set_scan(0);

  // header bits from the records, apart from the model
  foreach (seen_lines[i]) begin
    tb_config cfg = seen_lines[i].cfg;
    logic [63:0] head = seen_header[i];
    int words = cfg.doppler ? 4 * doppler_cells(cfg.samples, cfg.decim) / (1 << cfg.gate) :
        (cfg.mode == MODE_IQ) ? 2 * doppler_cells(cfg.samples, cfg.decim) : cfg.samples;
    check(head[4] == cfg.mode[0] && head[5] == cfg.doppler && head[31:16] == 16'(words) &&
            seen_trailer[i][10] == 1'b0,
          $sformatf("line %0d (mode %0d, Doppler %0b): header 0x%016h, trailer 0x%016h",
                    seen_lines[i].number, cfg.mode, cfg.doppler, head, seen_trailer[i]));
  end
  check(seen_lines.size() >= 10, $sformatf("%0d records kept over five frames", seen_lines.size()));
  clear_seen();
  clear_scatterers();
endtask

// ---------------------------------------------------------------------------
// Random ensembles
// ---------------------------------------------------------------------------
task automatic test_doppler_random();
  int sets = 4;
  bit stop = 0;
  void'($value$plusargs("doppler_sets=%d", sets));
  u_apb.idle_max = 3;
  for (int i = 0; i < sets; i++) begin
    int taps[WALL_TAPS];
    int samples = random_samples(64, ($urandom_range(3) == 0) ? 1024 : 384);
    int decim = $urandom_range(DECIM_8, DECIM_4);
    int ensemble = (i == 0) ? MEMBERS_MAX : $urandom_range(MEMBERS_MAX, 2);
    int wall = $urandom_range((ensemble - 2 > 3) ? 3 : ensemble - 2);
    int zone_count = (i == 0) ? $urandom_range(ZONES, 2) : $urandom_range(ZONES, 1);
    int mask;
    int pick;
    longint duration;
    int pri;
    if ($urandom_range(1)) doppler_zero_sum(wall, taps);
    else doppler_random_taps(wall, taps);
    load_banks(1);
    invert_patterns();
    random_rings();
    random_deskew();
    mask = invert_random_mask(zone_count);
    invert_zone_fields(samples, mask);
    for (int z = 0; z < ZONES; z++) begin
      int kind_pick = $urandom_range(5);
      invert_kind(z, (kind_pick < 3) ? KIND_PLAIN : (kind_pick == 3) ? KIND_CODED :
                  (kind_pick == 4) ? KIND_PAIRED : KIND_INVERTED);
    end
    u_apb.bf_line(samples, mask, 0, $urandom_range(12), $urandom_range(12), MODE_IQ, decim,
                  $urandom_range(16'hFFFF));
    duration = doppler_member_cycles(u_apb.shadow);
    pick = $urandom_range(7);
    pri = (pick == 0) ? 0 : (pick == 1) ? int'(duration) - 1 - $urandom_range(30) :
        int'(duration) + $urandom_range(400);
    set_doppler(ensemble, doppler_gate(doppler_cells(samples, decim)), wall, pri, taps);
    scan_table(8, 4, 32, 0);

    // four lines of M members, with room for the stalls and the travel
    watchdog_limit = cycle + 1_000_000 +
        4 * longint'(ensemble) * ((pri > duration) ? pri : duration);
    commit_now();
    if ($urandom_range(2) == 0) source_random();
    else doppler_mixed_echoes(samples, 4.0, pri, real'($urandom_range(4)));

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
  end
  u_sink.ready_percent = 100;
  u_apb.idle_max = 0;
  clear_scatterers();
  check(lines_checked + drops_checked >= 4 * sets, $sformatf(
        "%0d records checked for %0d Doppler sets", lines_checked + drops_checked, sets));
endtask

// ---------------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------------
`TB_TEST("doppler_still", test_doppler_still())
`TB_TEST("doppler_moving", test_doppler_moving())
`TB_TEST("doppler_shapes", test_doppler_shapes())
`TB_TEST("doppler_zones", test_doppler_zones())
`TB_TEST("doppler_pri", test_doppler_pri())
`TB_TEST("doppler_flags", test_doppler_flags())
`TB_TEST("doppler_exponent", test_doppler_exponent())
`TB_TEST("doppler_stall_drop", test_doppler_stall_drop())
`TB_TEST("doppler_reset", test_doppler_reset())
`TB_TEST("doppler_refused", test_doppler_refused())
`TB_TEST("doppler_commit", test_doppler_commit())
`TB_TEST("doppler_bmode", test_doppler_bmode())
`TB_TEST("doppler_random", test_doppler_random())

function automatic bit known_doppler_test(string name);
  string names[] = '{
      "doppler_still",
      "doppler_moving",
      "doppler_shapes",
      "doppler_zones",
      "doppler_pri",
      "doppler_flags",
      "doppler_exponent",
      "doppler_stall_drop",
      "doppler_reset",
      "doppler_refused",
      "doppler_commit",
      "doppler_bmode",
      "doppler_random"
  };
  foreach (names[i]) if (names[i] == name) return 1;
  return 0;
endfunction

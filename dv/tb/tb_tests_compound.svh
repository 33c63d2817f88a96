// =============================================================================
// tb_tests_compound.svh : top-level tests of compound lines
// =============================================================================

// ---------------------------------------------------------------------------
// Shared steps
// ---------------------------------------------------------------------------
localparam int COMPOUND_PHASE_WORDS = 1 << ANGLE_W;
localparam int COMPOUND_FULL = 1 << (PAYLOAD_W - 1);

// LINE_MODE keeps the shadow's mode and decimation, so call this after bf_line.
// GATE and WALL are random unless kept, because a compound line must ignore them.
task automatic set_compound(int looks, int pri, int window_start, int window_end, int shift,
                            bit rotate_off = 0, bit enable = 1, bit keep_unused = 0);
  tb_config shadow = u_apb.shadow;
  shadow.compound = enable;
  shadow.ensemble = looks & 'h1F;
  if (!keep_unused) begin
    shadow.gate = $urandom_range(3);
    shadow.wall = $urandom_range(3);
  end
  shadow.pri            = pri & ((1 << PRI_W) - 1);
  shadow.window_start   = window_start & ((1 << CCELL_W) - 1);
  shadow.window_end     = window_end & ((1 << CCELL_COUNT_W) - 1);
  shadow.compound_shift = shift & ((1 << COMPOUND_SHIFT_W) - 1);
  shadow.rotate_off     = rotate_off;
  u_apb.write(REG_LINE_MODE, shadow.line_mode_word());
  u_apb.write(REG_DOPPLER_CONFIG, shadow.doppler_config_word());
  u_apb.write(REG_DOPPLER_PRI, shadow.register_value(REG_DOPPLER_PRI));
  u_apb.write(REG_COMPOUND, shadow.compound_word());
endtask

// IQ line of random zones with its looks, T the look duration plus slack. A
// window end of -1 stands for C.
task automatic compound_setup(int samples, int zone_count, int decim, int looks, int shift,
                              int slack, int window_start = 0, int window_end = -1,
                              bit rotate_off = 0, int nco = -1);
  int mask;
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  random_zones(samples, zone_count, mask);
  if (nco < 0) nco = $urandom_range(16'hFFFF);
  if (window_end < 0) window_end = doppler_cells(samples, decim);
  u_apb.bf_line(samples, mask, 0, $urandom_range(8), $urandom_range(12), MODE_IQ, decim, nco);
  set_compound(looks, int'(doppler_member_cycles(u_apb.shadow)) + slack, window_start, window_end,
               shift, rotate_off);
  scan_table(8, 4, 32, 0);
  commit_now();
  set_reverse_distance(3);
endtask

// random window inside the line, one cell at least
function automatic void compound_random_window(int cells, output int window_start,
                                               output int window_end);
  window_start = $urandom_range(cells - 1);
  window_end   = $urandom_range(cells, window_start + 1);
endfunction

// phase word of look m of a kept record
function automatic longint compound_theta(int index, int look);
  tb_config cfg = seen_lines[index].cfg;
  return seen_words[index][2*cfg.cells()+look-1];
endfunction

function automatic real compound_radians(longint word);
  return doppler_wrap(2.0 * DOPPLER_PI * real'(word) / real'(COMPOUND_PHASE_WORDS));
endfunction

// Header, beat 1 and trailer of every kept record from the record bits, apart
// from the model. A `late` of -1 leaves the PRI-late flag unchecked.
task automatic compound_check_fields(string what, int late);
  foreach (seen_lines[i]) begin
    logic [63:0] head = seen_header[i];
    logic [63:0] place = seen_place[i];
    logic [63:0] tail = seen_trailer[i];
    tb_line line = seen_lines[i];
    tb_config cfg = line.cfg;
    int cells = doppler_cells(cfg.samples, cfg.decim);
    int words = 2 * cells + cfg.ensemble - 1;
    check(
        head[3:0] == 4'(REC_LINE) && head[7:4] == 4'b1001 && head[11:8] == 4'(cfg.zone_mask) &&
            head[15:13] == 3'b000 && head[31:16] == 16'(words) && head[63:32] == 32'(line.number),
        $sformatf("%s: line %0d header 0x%016h, expected %0d words", what, line.number, head, words
        ));
    check(place[23:0] == 24'(line.position) && place[31:24] == 8'(cfg.ensemble), $sformatf(
          "%s: line %0d beat 1 0x%016h, expected position %0d and M %0d",
          what,
          line.number,
          place,
          line.position,
          cfg.ensemble
          ));
    check(
        tail[15:11] == 5'b0 && tail[19:16] == 4'(cfg.coded_mask()) &&
            tail[23:20] == 4'(cfg.paired_mask()) && tail[27:24] == 4'(cfg.inverted_mask()) &&
            tail[31:28] == 4'b0 && tail[63:32] == 32'(line.number),
        $sformatf("%s: line %0d trailer 0x%016h", what, line.number, tail));
    if (late >= 0)
      check(tail[10] == late[0], $sformatf(
            "%s: line %0d PRI-late flag %0b, expected %0d", what, line.number, tail[10], late));

    // phase words hold 16 bits
    for (int m = 1; m < cfg.ensemble; m++) begin
      longint theta = compound_theta(i, m);
      check(theta >= 0 && theta < COMPOUND_PHASE_WORDS, $sformatf(
            "%s: line %0d Theta %0d word %0d has bits 17:16 set", what, line.number, m, theta));
    end
  end
endtask

// largest magnitude of the IQ pairs of cells first .. last - 1
function automatic real compound_peak(longint words[], int first, int last);
  real best = 0.0;
  for (int c = first; c < last; c++) begin
    real value = $sqrt(
        real'(words[2*c]) * real'(words[2*c]) + real'(words[2*c+1]) * real'(words[2*c+1])
    );
    if (value > best) best = value;
  end
  return best;
endfunction

// One line of the active set kept, then the same set without COMPOUND for a
// plain IQ line, whose pairs are look 0 of the compound line
task automatic compound_and_plain(string what, output longint compound_words[],
                                  output longint plain_words[]);
  tb_config shadow = u_apb.shadow;
  compound_words = new[0];
  plain_words    = new[0];
  clear_seen();
  keep_seen = 1;
  code_lines(1);
  check(seen_lines.size() == 1, $sformatf("%s: %0d compound lines kept", what, seen_lines.size()));
  if (seen_lines.size() == 1) compound_words = seen_words[0];
  compound_check_fields(what, -1);
  set_compound(shadow.ensemble, shadow.pri, shadow.window_start, shadow.window_end,
               shadow.compound_shift, shadow.rotate_off, 0);
  commit_now();
  clear_seen();
  keep_seen = 1;
  code_lines(1);
  check(seen_lines.size() == 1, $sformatf("%s: %0d plain lines kept", what, seen_lines.size()));
  if (seen_lines.size() == 1) plain_words = seen_words[0];
  clear_seen();
  set_compound(shadow.ensemble, shadow.pri, shadow.window_start, shadow.window_end,
               shadow.compound_shift, shadow.rotate_off, 1);
  commit_now();
endtask

// compound output of a still target against look 0, phase words 0
task automatic compound_expect_look0(string what, longint compound_words[], longint plain_words[],
                                     int cells, int looks);
  int wrong = 0;
  if (compound_words.size() != 2 * cells + looks - 1 || plain_words.size() != 2 * cells) begin
    check(0, $sformatf(
          "%s: %0d compound and %0d plain words", what, compound_words.size(), plain_words.size()));
    return;
  end
  for (int i = 0; i < 2 * cells; i++) begin
    if (compound_words[i] != plain_words[i]) begin
      wrong++;
      if (wrong <= 3)
        check(0, $sformatf(
              "%s: word %0d is %0d, look 0 has %0d", what, i, compound_words[i], plain_words[i]));
    end
  end
  check(wrong == 0, $sformatf("%s: %0d words differ from look 0", what, wrong));
  for (int m = 1; m < looks; m++)
    check(compound_words[2*cells+m-1] == 0, $sformatf(
          "%s: Theta %0d is %0d for a still target", what, m, compound_words[2*cells+m-1]));
endtask

// ---------------------------------------------------------------------------
// Still targets
// ---------------------------------------------------------------------------
// With M = 2^h the output of a still target is look 0 bit for bit, whatever
// the window and with the rotation on or off.
task automatic test_compound_still();
  for (int shift = 1; shift <= 4; shift++) begin
    int samples = random_samples(128, 256);
    int decim = $urandom_range(DECIM_8, DECIM_4);
    int cells = doppler_cells(samples, decim);
    int window_start, window_end;
    longint compound_words[], plain_words[];
    compound_random_window(cells, window_start, window_end);
    compound_setup(samples, $urandom_range(2, 1), decim, 1 << shift, shift, $urandom_range(200),
                   window_start, window_end, shift == 3);
    doppler_still_echoes(samples, 6, 1500.0);
    compound_and_plain($sformatf("still target, M = %0d", 1 << shift), compound_words, plain_words);
    compound_expect_look0($sformatf("still target, M = %0d, h = %0d", 1 << shift, shift),
                          compound_words, plain_words, cells, 1 << shift);
    check(compound_peak(plain_words, 0, cells) > 100.0, $sformatf(
          "still target, M = %0d: look 0 carries no echo", 1 << shift));
  end
  clear_scatterers();
endtask

// ---------------------------------------------------------------------------
// Moving targets
// ---------------------------------------------------------------------------
// A target moving delta samples a look turns P by about -2 pi f0 delta, the
// spread of the echo's band included as for a Doppler line without a wall
// filter. The mover is placed by the T0 of each firing, so the turn follows
// the actual look spacing. Past a turn of pi the phase words alias, and the
// rotation still lines the looks up because it works modulo 2 pi.
task automatic compound_motion_case(string what, real turn, int looks, output real gain);
  int taps[WALL_TAPS] = '{DOPPLER_ONE, 0, 0, 0};
  real centre = 128.0;
  real delta = turn / (2.0 * u_front_end.pulse_freq);
  real expected = doppler_expected_arg(delta, 0, taps);
  int pri = u_apb.shadow.pri;
  gain = 0.0;
  clear_scatterers();
  add_mover(centre - delta * real'(looks - 1) / 2.0 + real'($urandom_range(15)) / 16.0, 600.0,
            delta / real'(pri));
  clear_seen();
  keep_seen = 1;
  code_lines(1);
  check(seen_lines.size() == 1, $sformatf("%s: %0d lines kept", what, seen_lines.size()));
  if (seen_lines.size() != 1) return;
  compound_check_fields(what, 0);
  for (int m = 1; m < looks; m++) begin
    longint previous = (m > 1) ? compound_theta(0, m - 1) : 0;
    real step = compound_radians(compound_theta(0, m) - previous);
    real error = doppler_wrap(step - expected);
    real tolerance = 0.03 + 0.01 * ((expected < 0.0) ? -expected : expected);
    check((error < 0.0 ? -error : error) <= tolerance, $sformatf(
          "%s, %0.3f samples a look: theta %0d is %0.4f rad, expected %0.4f within %0.3f",
          what,
          delta,
          m,
          step,
          expected,
          tolerance
          ));
  end
  begin
    int  cells = seen_lines[0].cfg.cells();
    real look0 = compound_peak(model.member_iq[0], 0, cells);
    if (look0 > 0.0) gain = compound_peak(seen_words[0], 0, cells) / look0;
  end
  $display("tb_top compound %s %s: %0.2f pi a look, Theta 1 %0.4f rad, expected %0.4f, gain %0.3f",
           what, build_name, turn, compound_radians(compound_theta(0, 1)), expected, gain);
endtask

// Ring 0 carries the beam alone, so the echo keeps the front end's carrier
task automatic compound_axis_line(int looks, int shift, int slack, bit rotate_off);
  int samples = 256;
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
  u_apb.bf_line(samples, 4'b0001, 0, $urandom_range(8), 0, MODE_IQ, DECIM_4, int'($floor(
                u_front_end.pulse_freq * 65536.0 + 0.5)));
  set_compound(looks, int'(doppler_member_cycles(u_apb.shadow)) + slack, 0, doppler_cells(
               samples, DECIM_4), shift, rotate_off);
  scan_table(8, 4, 32, 0);
  commit_now();
endtask

// The turns run up to and past the aliasing limit at a turn of pi. The
// envelope walks (M - 1) delta samples over the line, so the gain is checked
// only where that stays within half the pulse width.
task automatic test_compound_moving();
  real turns[8] = '{0.0, 0.2, -0.45, 0.7, -0.9, 0.99, 1.25, -1.6};
  int looks = 4;
  compound_axis_line(looks, 2, $urandom_range(300), 0);
  foreach (turns[v]) begin
    real gain;
    real walk = real'(looks - 1) * turns[v] / (2.0 * u_front_end.pulse_freq);
    compound_motion_case("axial motion", turns[v], looks, gain);
    if ((walk < 0.0 ? -walk : walk) <= 3.0)
      check(gain >= 0.85 && gain <= 1.1, $sformatf(
            "axial motion, %0.2f pi a look: output peak %0.3f of look 0", turns[v], gain));
    clear_seen();
  end
  clear_scatterers();
  u_front_end.pulse_width = 3.0;
endtask

// With ROTATE_OFF the looks are summed as they are, while the phase words keep
// the estimates. The output is the plain sum formed here from the look pairs.
task automatic test_compound_rotate_off();
  real turns[3] = '{0.5, 1.0, -0.3};
  int looks = 4;
  int shift = 2;
  compound_axis_line(looks, shift, $urandom_range(300), 1);
  foreach (turns[v]) begin
    real gain;
    int  wrong = 0;
    compound_motion_case("rotation off", turns[v], looks, gain);
    if (seen_lines.size() != 1) continue;
    for (int c = 0; c < seen_lines[0].cfg.cells(); c++) begin
      for (int part = 0; part < 2; part++) begin
        longint sum = 0;
        longint out;
        for (int m = 0; m < looks; m++) sum += 4 * model.member_iq[m][2*c+part];
        out = (sum + (longint'(1) << (shift + 1))) >>> (shift + 2);
        if (seen_words[0][2*c+part] != out) begin
          wrong++;
          if (wrong <= 3)
            check(0, $sformatf(
                  "rotation off: cell %0d part %0d is %0d, plain sum gives %0d",
                  c,
                  part,
                  seen_words[0][2*c+part],
                  out
                  ));
        end
      end
    end
    check(wrong == 0, $sformatf(
          "rotation off, %0.2f pi a look: %0d words differ from the plain sum", turns[v], wrong));
    check(compound_theta(0, 1) != 0, $sformatf(
          "rotation off, %0.2f pi a look: Theta 1 is 0", turns[v]));
    clear_seen();
  end
  clear_scatterers();
  u_front_end.pulse_width = 3.0;
endtask

// ---------------------------------------------------------------------------
// Walk limit
// ---------------------------------------------------------------------------
// Looks and the envelope walk over the line at which the peak of the target
// loses 1 dB, in periods of f0, from the peak column of the table "Axial
// motion limits for a loss of 1 dB" of the Alaotra-BF Interface
// Specification, section 4.19
localparam int COMPOUND_WALK_LOOKS[3] = '{4, 16, 8};
localparam real COMPOUND_WALK_PERIODS[3] = '{0.56, 0.65, 0.62};

// The extra 0.05 dB covers the table's walk, interpolated between the sweep
// points of the figures and rounded to two digits.
localparam real COMPOUND_WALK_LOSS_DB = 1.05;

// cells on each side of the target searched for the peak
localparam int COMPOUND_WALK_CELLS = 16;

function automatic real compound_magnitude(longint words[], int index);
  return $sqrt(real'(words[2*index]) ** 2 + real'(words[2*index+1]) ** 2);
endfunction

// The largest cell alone reads up to 1 dB low, as the D = 4 grid falls on the
// echo. A parabola through the logs of the largest cell and its neighbours is
// exact for a Gaussian envelope and within 0.07 dB for this echo.
function automatic real compound_fitted_peak(longint words[], int first, int last);
  int at = first + 1;
  real lower, centre, upper, offset;
  for (int c = first + 1; c < last - 1; c++)
  if (compound_magnitude(words, c) > compound_magnitude(words, at)) at = c;
  lower  = compound_magnitude(words, at - 1);
  centre = compound_magnitude(words, at);
  upper  = compound_magnitude(words, at + 1);
  if (lower <= 0.0 || centre <= 0.0 || upper <= 0.0) return centre;
  lower  = $ln(lower);
  centre = $ln(centre);
  upper  = $ln(upper);
  offset = 0.5 * (lower - upper) / (lower - 2.0 * centre + upper);
  return $exp(centre - 0.25 * (lower - upper) * offset);
endfunction

// Loss in dB of the output peak against M times the peak of look 0, the target
// moving away by walk samples over the line. Look 0 comes from the model,
// which the record matched bit for bit.
task automatic compound_walk_line(string what, real depth, real walk, output real loss);
  tb_line line;
  longint words[];
  int looks = u_apb.shadow.ensemble;
  int target = int'($floor(depth)) / 4;
  int first = target - COMPOUND_WALK_CELLS;
  int last = target + COMPOUND_WALK_CELLS;
  real scale = real'(1 << u_apb.shadow.compound_shift) / real'(looks);
  real look0_peak, output_peak;
  real look0_energy = 0.0;
  real output_energy = 0.0;
  loss = 99.0;
  clear_scatterers();
  add_mover(depth - walk / 2.0, 600.0, walk / real'((looks - 1) * u_apb.shadow.pri));
  figure_compound_line(what, line, words);
  if (line == null) return;
  compound_check_fields(what, 0);

  look0_peak  = compound_fitted_peak(model.member_iq[0], first, last);
  output_peak = scale * compound_fitted_peak(words, first, last);
  check(look0_peak > 1000.0, $sformatf("%s: look 0 peaks at %0.1f", what, look0_peak));
  if (look0_peak <= 0.0 || output_peak <= 0.0) return;
  loss = 20.0 * $log10(look0_peak / output_peak);

  // energy of the same cells, the measure of the table, for the log
  for (int c = first; c < last; c++) begin
    look0_energy += compound_magnitude(model.member_iq[0], c) ** 2;
    output_energy += (scale * compound_magnitude(words, c)) ** 2;
  end
  $display(
      "tb_top compound_walk_limit %s: %s, walk %0.3f samples (%0.3f periods of f0), look 0 peak %0.1f, output peak %0.1f of M looks, loss %0.3f dB, energy loss %0.3f dB",
      build_name, what, walk, walk * u_front_end.pulse_freq, look0_peak, output_peak, loss,
      10.0 * $log10(look0_energy / output_energy));
endtask

// The bench and target of the compound figures, each M at its walk limit
// and at twice that walk, where the loss must pass 1 dB
task automatic test_compound_walk_limit();
  int  samples = 1024;
  real depth = 800.3125;
  int  target = int'($floor(depth)) / 4;
  int  pri;
  figure_compound_bench(depth);
  figure_compound_iq_line(samples, pri);
  foreach (COMPOUND_WALK_LOOKS[i]) begin
    int  looks = COMPOUND_WALK_LOOKS[i];
    real walk = COMPOUND_WALK_PERIODS[i] / u_front_end.pulse_freq;
    real loss;
    set_compound(looks, pri, target - COMPOUND_WALK_CELLS, target + COMPOUND_WALK_CELLS,
                 figure_compound_shift(looks), 0);
    commit_now();

    compound_walk_line($sformatf("M = %0d at the limit", looks), depth, walk, loss);
    check(loss <= COMPOUND_WALK_LOSS_DB, $sformatf(
          "M = %0d, walk %0.2f periods: output peak %0.3f dB below M times look 0, limit %0.2f dB",
          looks,
          COMPOUND_WALK_PERIODS[i],
          loss,
          COMPOUND_WALK_LOSS_DB
          ));

    compound_walk_line($sformatf("M = %0d at twice the limit", looks), depth, 2.0 * walk, loss);
    check(loss > 1.0, $sformatf(
          "M = %0d, walk %0.2f periods: output peak only %0.3f dB below M times look 0",
          looks,
          2.0 * COMPOUND_WALK_PERIODS[i],
          loss
          ));
  end
  clear_scatterers();
  echo_transmit = 0;
  u_front_end.two_way = 0;
endtask

// ---------------------------------------------------------------------------
// Windows
// ---------------------------------------------------------------------------
// The whole line, the first and last cells alone, a cell at the target, and
// cells without echo, where P = 0 leaves every phase word 0 and the output is
// the plain sum.
task automatic test_compound_windows();
  int looks = 4;
  int cells = doppler_cells(256, DECIM_4);
  int starts[6] = '{0, 0, cells - 1, 32, cells - 8, 0};
  int ends[6] = '{cells, 1, cells, 33, cells, 3};
  compound_axis_line(looks, 2, $urandom_range(300), 0);
  foreach (starts[i]) begin
    bit empty = starts[i] >= cells - 8 || ends[i] <= 3;
    set_compound(looks, u_apb.shadow.pri, starts[i], ends[i], 2);
    commit_now();
    clear_scatterers();

    // the target sits on cell 32, so the windows near either end see none of it
    add_mover(128.0 + real'($urandom_range(15)) / 16.0, 600.0, 1.2 / real'(u_apb.shadow.pri));
    clear_seen();
    keep_seen = 1;
    code_lines(1);
    check(seen_lines.size() == 1, $sformatf(
          "window %0d .. %0d: %0d lines kept", starts[i], ends[i], seen_lines.size()));
    if (seen_lines.size() != 1) continue;
    compound_check_fields($sformatf("window %0d .. %0d", starts[i], ends[i]), 0);
    for (int m = 1; m < looks; m++) begin
      longint theta = compound_theta(0, m);
      if (empty)
        check(theta == 0, $sformatf(
              "window %0d .. %0d without echo: Theta %0d is %0d", starts[i], ends[i], m, theta));
      else
        check(theta != 0, $sformatf(
              "window %0d .. %0d on the target: Theta %0d is 0", starts[i], ends[i], m));
    end
    clear_seen();
  end
  clear_scatterers();
  u_front_end.pulse_width = 3.0;
endtask

// ---------------------------------------------------------------------------
// Line shapes
// ---------------------------------------------------------------------------
typedef struct {
  int samples;
  int decim;
  int looks;
  int shift;
} compound_shape_t;

task automatic test_compound_sizes();
  compound_shape_t shapes[$];
  shapes.push_back('{256, DECIM_4, 2, 1});
  shapes.push_back('{128, DECIM_8, 16, 4});
  shapes.push_back('{256, DECIM_8, 16, 5});
  shapes.push_back('{64, DECIM_4, 16, 0});
  shapes.push_back('{4096, DECIM_4, 2, 0});
  shapes.push_back('{64, DECIM_8, 2, 5});
  shapes.push_back('{192, DECIM_4, 7, 3});
  foreach (shapes[i]) begin
    int cells = doppler_cells(shapes[i].samples, shapes[i].decim);
    int window_start, window_end;
    compound_random_window(cells, window_start, window_end);
    compound_setup(shapes[i].samples,
                   (shapes[i].samples >= 128 && shapes[i].samples < 1024) ? $urandom_range(2, 1
                   ) : 1, shapes[i].decim, shapes[i].looks, shapes[i].shift, $urandom_range(100),
                   window_start, window_end, $urandom_range(4) == 0);
    if (i % 3 == 2) source_random();
    else doppler_mixed_echoes(shapes[i].samples, 2.5, u_apb.shadow.pri, 3.0);
    clear_seen();
    keep_seen = 1;
    code_lines((shapes[i].samples >= 2048) ? 1 : 2);
    compound_check_fields($sformatf(
                          "N %0d, D %0d, M %0d, h %0d",
                          shapes[i].samples,
                          2 << shapes[i].decim,
                          shapes[i].looks,
                          shapes[i].shift
                          ), 0);
  end
  clear_seen();
  clear_scatterers();
endtask

// Plain, coded, paired and inverted zones in every look, with crossfades
task automatic test_compound_zones();
  int kinds[ZONES] = '{KIND_PLAIN, KIND_CODED, KIND_PAIRED, KIND_INVERTED};
  int counts[3] = '{4, 3, 2};
  foreach (counts[s]) begin
    int samples = random_samples(256, 384);
    int decim = $urandom_range(DECIM_8, DECIM_4);
    int looks = $urandom_range(5, 2);
    int mask = invert_random_mask(counts[s]);
    int window_start, window_end;
    compound_random_window(doppler_cells(samples, decim), window_start, window_end);
    load_banks(1);
    invert_patterns();
    gentle_rings($urandom_range(40));
    random_deskew();
    invert_shuffle(kinds, ZONES);
    invert_zone_fields(samples, mask);
    for (int z = 0; z < ZONES; z++) invert_kind(z, kinds[z]);
    u_apb.bf_line(samples, mask, 0, $urandom_range(8), $urandom_range(6), MODE_IQ, decim,
                  int'($floor(0.15 * 65536.0 + 0.5)));
    set_compound(looks, int'(doppler_member_cycles(u_apb.shadow)) + $urandom_range(150),
                 window_start, window_end, $urandom_range(COMPOUND_SHIFT_MAX));
    scan_table(8, 4, 32, 0);
    commit_now();
    check(doppler_firings(u_apb.shadow) >= counts[s], "zone set fires too few firings");
    if (s == 2) source_random();
    else begin
      invert_pulse(0.15, 3.0);
      u_front_end.noise = 2.0;
      clear_scatterers();
      add_scatterer(real'(samples / 3), 500.0);
      for (int i = 0; i < 3; i++)
      add_mover(real'(100 + $urandom_range(samples - 132)) + real'($urandom_range(15)) / 16.0,
                real'(80 + $urandom_range(120)), (real'($urandom_range(400
                )) / 100.0 - 2.0) / real'(u_apb.shadow.pri), real'($urandom_range(2)) / 2.0 - 0.5,
                (real'($urandom_range(40)) / 100.0 - 0.2) / real'(u_apb.shadow.pri));
    end
    clear_seen();
    keep_seen = 1;
    code_lines(2);
    check(seen_lines.size() == 2, $sformatf("zone set %0d: %0d lines kept", s, seen_lines.size()));
    compound_check_fields($sformatf("zone set %0d (mask 0x%0h)", s, mask), 0);
  end
  echo_transmit = 0;
  clear_seen();
  clear_scatterers();
endtask

// ---------------------------------------------------------------------------
// Look timing
// ---------------------------------------------------------------------------
task automatic compound_pri_case(string what, longint pri, bit late);
  int looks = $urandom_range(6, 3);
  int firings = doppler_firings(u_apb.shadow);
  longint duration = doppler_member_cycles(u_apb.shadow);
  longint spacing = late ? duration : pri;
  int cells = doppler_cells(u_apb.shadow.samples, u_apb.shadow.decim);
  longint starts[$];
  logic [31:0] error;
  set_compound(looks, int'(pri), 0, cells, 2);
  commit_now();
  u_apb.write(REG_ERROR, 32'(1 << ERR_BITS) - 1);
  u_apb.write(REG_IRQ_ENABLE, 32'(1 << ERR_PRI_LATE));
  u_pulser.on_cycles.delete();
  clear_seen();
  keep_seen = 1;
  code_lines(1);
  check(seen_lines.size() == 1, $sformatf("%s: %0d lines kept", what, seen_lines.size()));
  compound_check_fields(what, late);
  if (scan.last_fired != null) doppler_member_t0(scan.last_fired, firings, starts);
  check(starts.size() == looks, $sformatf(
        "%s: %0d look starts on the pins, expected %0d (%0d firings a look)",
        what,
        starts.size(),
        looks,
        firings
        ));
  for (int m = 1; m < starts.size(); m++)
    check(starts[m] - starts[m-1] == spacing, $sformatf(
          "%s: look %0d T0 at %0d, %0d cycles after look %0d, expected %0d (T %0d, look %0d cycles)",
          what,
          m,
          starts[m],
          starts[m] - starts[m-1],
          m - 1,
          spacing,
          pri,
          duration
          ));
  u_apb.read(REG_ERROR, error);
  check(error[ERR_PRI_LATE] == late, $sformatf(
        "%s: ERROR 0x%08h, PRI_LATE expected %0b", what, error, late));
  check(irq === late, $sformatf("%s: irq_o %b with PRI_LATE enabled", what, irq));
  u_apb.write(REG_ERROR, 32'(1 << ERR_PRI_LATE));
  u_apb.write(REG_IRQ_ENABLE, 32'h0);
  clear_seen();
endtask

task automatic test_compound_pri();
  int samples = random_samples(128, 256);
  load_banks(1);
  random_rings();
  random_deskew();
  scan_table(8, 4, 32, 0);
  source_random();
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
    compound_pri_case($sformatf("set %0d, T = look duration", set_index), duration, 0);
    compound_pri_case($sformatf("set %0d, T one cycle short", set_index), duration - 1, 1);
    compound_pri_case($sformatf("set %0d, T = 0", set_index), 0, 1);
    compound_pri_case($sformatf("set %0d, T well above", set_index), duration + 1 + $urandom_range(
                      800), 0);
  end
  for (int z = 0; z < ZONES; z++) clear_code(z);
endtask

// ---------------------------------------------------------------------------
// Full scale
// ---------------------------------------------------------------------------
// Every ring sits at the centre with full weight and no deskew, so a
// continuous tone adds up in phase on every ring. The front end delays echoes
// by a ring's latency but not the tone, which a deskew would then misalign.
task automatic compound_flat_rings();
  for (int r = 0; r < NUM_RINGS; r++) begin
    u_apb.bf_ring(r, 0, 0, 0, 0);
    u_apb.bf_deskew(r, 0);
    u_front_end.latency[r] = 0;
  end
endtask

// A tone at the NCO frequency is demodulated to one pair per cell that the
// looks share except for its phase. The tone runs on in absolute time, so
// with T SPC f = k + 1/8 each look starts an eighth of a turn later and the
// estimate steps by pi / 4 (8,192). The tone sits at 5/32 of the sample rate,
// so the image that the mixer puts at twice that frequency falls in the
// stopband of the IQ filter, and the window leaves out eight cells at either
// end, where the filter is cut and the image leaks. A tone of 2,040 on every
// ring gives pairs of about 0.48 of 2^17 in the large build and 0.3 in the
// small one, because the IQ filter passes half of a tone's amplitude, and the
// rotated sum of 16 looks reaches about 0.17 of 2^24. Pairs of -2^17 in both
// parts cannot pass the IQ filter, and the model self-test covers that corner
// by hand.
task automatic compound_tone_line(int looks, int shift, real amplitude);
  int samples = 256;
  int nco = 16'h2800;
  int grid = 32 / SPC;
  longint duration;
  int pri;
  u_front_end.random_data    = 0;
  u_front_end.noise          = 0.0;
  u_front_end.tone_amplitude = 0.0;
  clear_scatterers();
  load_banks(0);
  load_patterns();
  compound_flat_rings();
  quiet_zone(0, 0, 0, 0, 0);
  u_apb.bf_line(samples, 4'b0001, 0, 0, 0, MODE_IQ, DECIM_4, nco);

  // at 5/32 cycle a sample an eighth of a turn needs 5 SPC T = 4 modulo 32
  duration = doppler_member_cycles(u_apb.shadow);
  pri = int'(grid * ((duration + grid - 1) / grid)) + 20 / SPC;
  set_compound(looks, pri, 8, doppler_cells(samples, DECIM_4) - 8, shift);
  scan_table(8, 4, 32, 0);
  commit_now();
  u_front_end.tone_freq      = real'(nco) / 65536.0;
  u_front_end.tone_amplitude = amplitude;
  foreach (u_front_end.tone_phase[r]) u_front_end.tone_phase[r] = 0.0;
endtask

task automatic compound_saturation_case(string what, bit saturated);
  longint step;
  logic [31:0] error;
  u_apb.write(REG_ERROR, 32'(1 << ERR_BITS) - 1);
  clear_seen();
  keep_seen = 1;
  code_lines(1);
  check(seen_lines.size() == 1, $sformatf("%s: %0d lines kept", what, seen_lines.size()));
  if (seen_lines.size() != 1) return;
  compound_check_fields(what, 0);
  step = compound_theta(0, 1);
  check(step >= 8192 - 3 && step <= 8192 + 3, $sformatf(
        "%s: Theta 1 is %0d, an eighth of a turn expected", what, step));
  check(seen_trailer[0][9] == saturated, $sformatf(
        "%s: trailer 0x%016h, saturation expected %0b", what, seen_trailer[0], saturated));
  u_apb.read(REG_ERROR, error);
  check(error[ERR_SATURATION] == saturated, $sformatf(
        "%s: ERROR 0x%08h, SATURATION expected %0b", what, error, saturated));
  begin
    int cells = seen_lines[0].cfg.cells();
    int looks = seen_lines[0].cfg.ensemble;
    longint largest = 0;
    longint sum_largest = 0;
    for (int i = 0; i < 2 * cells; i++) begin
      for (int m = 0; m < looks; m++)
      if (doppler_abs(model.member_iq[m][i]) > largest)
        largest = doppler_abs(model.member_iq[m][i]);
      if (doppler_abs(model.sum_i[i/2]) > sum_largest) sum_largest = doppler_abs(model.sum_i[i/2]);
      if (doppler_abs(model.sum_q[i/2]) > sum_largest) sum_largest = doppler_abs(model.sum_q[i/2]);
    end
    $display(
        "tb_top compound %s %s: largest look part %0d (%0.3f of 2^17), largest sum part %0d (%0.3f of 2^24), Theta 1 %0d",
        what, build_name, largest, real'(largest) / real'(COMPOUND_FULL), sum_largest,
        real'(sum_largest) / real'(longint'(1) << 24), compound_theta(0, 1));
  end
  clear_seen();
endtask

task automatic test_compound_full_scale();
  // h = 0 with eight looks in phase takes a pair of a quarter scale past 2^17
  compound_tone_line(8, 0, 2000.0);
  compound_saturation_case("h = 0, eight looks", 1);

  // DR-50: 16 looks at h = 5 never saturate
  compound_tone_line(16, 5, 2040.0);
  compound_saturation_case("h = 5, 16 looks", 0);
  compound_tone_line(16, 4, 2040.0);
  compound_saturation_case("h = 4, 16 looks", 0);
  u_front_end.tone_amplitude = 0.0;
endtask

// DR-51: a still line of 1,024 cells with M = 2 and h = 1 puts P at its
// largest. A DC level of -2,047 on every ring at full weight, with the NCO at
// 0, gives pairs of (I, 0). I reaches 0.9 of -2^17 in the large build
// and 0.56 in the small one, so P reaches about 2^43.7 and 2^42.3 against the
// bound of 2^45. Pairs at -2^17 in both parts cannot pass the IQ filter.
task automatic test_compound_dr51();
  int samples = 4096;
  int cells = doppler_cells(samples, DECIM_4);
  longint compound_words[], plain_words[];
  u_front_end.random_data = 0;
  u_front_end.noise       = 0.0;
  clear_scatterers();
  load_banks(0);
  load_patterns();
  gentle_rings(0);
  random_deskew();
  quiet_zone(0, 0, 0, 0, 0);
  u_apb.bf_line(samples, 4'b0001, 0, 0, 0, MODE_IQ, DECIM_4, 0);
  set_compound(2, int'(doppler_member_cycles(u_apb.shadow)), 0, cells, 1);
  scan_table(8, 4, 32, 0);
  commit_now();
  u_front_end.tone_freq      = 0.0;
  u_front_end.tone_amplitude = 2047.0;
  foreach (u_front_end.tone_phase[r]) u_front_end.tone_phase[r] = -DOPPLER_PI / 2.0;
  compound_and_plain("DR-51, 1,024 cells at full scale", compound_words, plain_words);
  compound_expect_look0("DR-51, 1,024 cells at full scale", compound_words, plain_words, cells, 2);
  if (plain_words.size() == 2 * cells)
    $display(
        "tb_top compound_dr51 %s: I of cell %0d is %0d (%0.3f of 2^17), P about 2^%0.2f",
        build_name,
        cells / 2,
        plain_words[cells],
        real'(plain_words[cells]) / real'(COMPOUND_FULL),
        $ln(
            real'(cells) * real'(plain_words[cells]) * real'(plain_words[cells]) + 1.0
        ) / $ln(
            2.0
        )
    );
  u_front_end.tone_amplitude = 0.0;
endtask

// ---------------------------------------------------------------------------
// Stalls, resets, refusals and flags
// ---------------------------------------------------------------------------
// With N = 2,048, D = 4 and M = 16 a record is 1,039 words in 296 beats, so
// six records fit and the seventh line drops. Its drop record keeps M.
task automatic test_compound_stall_drop();
  int drops = 0;
  logic [31:0] error;
  compound_setup(2048, 1, DECIM_4, 16, 4, $urandom_range(50));
  source_random();
  clear_seen();
  keep_seen = 1;
  u_sink.stopped = 1;
  set_scan(1);
  run_lines(7, 3);
  while (cycle <= scan.last_fired.done_cycle + 20) @(posedge clk);
  #1;
  foreach (expected_lines[i]) if (expected_lines[i].dropped) drops++;
  check(
      drops == 1 && expected_lines[expected_lines.size()-1].dropped &&
          !expected_lines[expected_lines.size()-1].drop_unsure,
      $sformatf("stall set-up gives %0d drops, intended the last line alone", drops));
  u_apb.read(REG_ERROR, error);
  check(error[ERR_DROPPED] == 1'b1, $sformatf("ERROR 0x%08h without DROPPED", error));
  u_apb.read_check(REG_CNT_DROPPED, 32'd1);
  u_sink.stopped = 0;
  wait_records();
  set_scan(0);
  check(drops_checked == 1 && drop_header.size() == 1, $sformatf(
        "%0d drop records, %0d kept, expected 1", drops_checked, drop_header.size()));
  foreach (drop_header[i])
    check(
        drop_header[i][3:0] == 4'(REC_DROP) && drop_header[i][7:4] == 4'b1001 &&
          drop_header[i][31:16] == 16'd0 && drop_header[i][63:32] == 32'd6 &&
          drop_place[i][31:24] == 8'd16,
        $sformatf("drop record header 0x%016h, beat 1 0x%016h", drop_header[i], drop_place[i]));
  compound_check_fields("behind a stall", -1);
  check(seen_lines.size() == 6, $sformatf("%0d compound records kept", seen_lines.size()));
  clear_seen();
endtask

// reset in the flush of a line while the stream holds the record before it
task automatic test_compound_reset();
  logic [31:0] first_value = $urandom;
  tb_line line;
  longint last_pair, reset_cycle;
  compound_setup(512, 1, DECIM_4, $urandom_range(8, 2), 3, $urandom_range(100));
  source_random();
  u_sink.stopped = 1;
  set_scan(1);
  run_lines(2, 3);
  line        = scan.last_fired;
  last_pair   = model.pair_cycle(line, line.cfg.cells() - 1);
  reset_cycle = last_pair + 1 + $urandom_range(line.done_cycle - last_pair - 2);
  while (cycle < reset_cycle) @(posedge clk);
  check(scan.in_flight(cycle) && cycle > last_pair, $sformatf(
        "reset at cycle %0d, not in the flush after %0d (line done %0d)",
        cycle,
        last_pair,
        line.done_cycle
        ));
  check(tvalid === 1'b1 && tready === 1'b0, $sformatf(
        "stream not stalled at the reset (tvalid %b, tready %b)", tvalid, tready));
  apply_reset(3 + $urandom_range(6));

  // setup phase in the first cycle after the release
  u_apb.write(REG_COMPOUND, first_value);
  void'(u_apb.shadow.register_write(REG_COMPOUND, first_value));
  check(u_apb.last_setup_cycle == scan.reset_cycle + 1 && !u_apb.last_aborted, $sformatf(
        "first access after reset: setup edge %0d, reset released after edge %0d",
        u_apb.last_setup_cycle,
        scan.reset_cycle
        ));
  u_apb.read_check(REG_COMPOUND, u_apb.shadow.register_value(REG_COMPOUND));
  u_apb.read_check(REG_COMPOUND, first_value & 32'hF7FF_03FF);
  u_apb.read_check(REG_LINE_MODE, 32'h0);
  u_apb.read_check(REG_DOPPLER_CONFIG, 32'h0);
  u_apb.read_check(REG_ERROR, 32'h0);
  u_apb.read_check(REG_LINE_NUMBER, 32'd0);
  u_apb.read_check(REG_CNT_FIRED, 32'd0);
  check(irq === 1'b0, "irq_o high after reset");

  // nothing of the cut line leaves the stream
  u_sink.stopped = 0;
  repeat (50) @(posedge clk);
  #1;
  check(u_sink.records.size() == 0 && u_sink.partial.size() == 0,
        "stream activity after reset with no line fired");

  // compound lines run normally again
  u_encoder.move_to(u_encoder.position & ~longint'(3), 4);
  u_encoder.hold(40);
  preset_count(u_encoder.position);
  compound_setup(256, 1, DECIM_8, 4, 2, 0);
  source_random();
  clear_seen();
  keep_seen = 1;
  code_lines(2);
  check(seen_lines.size() == 2, $sformatf(
        "%0d clean compound records after reset", seen_lines.size()));
  compound_check_fields("after the reset", 0);
  clear_seen();
endtask

// Crossings during the looks and during the flush are refused and counted
task automatic test_compound_refused();
  int in_flush = 0;
  int refused_before;
  logic [31:0] error;
  compound_setup(512, 1, DECIM_4, 3, 1, $urandom_range(100));
  source_random();
  scan_table(8, 2, 400, 0);
  commit_now();
  set_scan(1);
  travel(4 + count_offset, 4);
  refused_before = scan.count_refused;
  for (int i = 0; i < 1500 && (scan.count_fired < 3 || i < 300); i++) begin
    int refused_now = scan.count_refused;
    u_encoder.step(1);
    u_encoder.hold(6 + $urandom_range(10));
    if (scan.count_refused > refused_now && scan.last_fired != null && cycle > model.pair_cycle(
            scan.last_fired, scan.last_fired.cfg.cells() - 1
        ) && cycle <= scan.last_fired.done_cycle + TX_TO_DECODE + 4)
      in_flush++;
  end
  u_encoder.hold(TX_TO_DECODE + 4);
  wait_records();
  set_scan(0);
  check(scan.count_refused - refused_before >= 20, $sformatf(
        "%0d crossings refused during compound lines", scan.count_refused - refused_before));
  check(in_flush >= 3, $sformatf("%0d crossings refused in the flush", in_flush));
  check(scan.count_fired >= 3, $sformatf("%0d lines fired", scan.count_fired));
  u_apb.read_check(REG_CNT_REFUSED, 32'(scan.count_refused));
  u_apb.read_check(REG_CNT_FIRED, 32'(scan.count_fired));
  u_apb.read(REG_ERROR, error);
  check(error[ERR_REFUSED] == 1'b1, $sformatf("ERROR 0x%08h without REFUSED", error));
endtask

// Overrange heard by look 0 alone, then by every look. CNT_OVERRANGE counts
// the line once.
task automatic test_compound_overrange();
  int samples = random_samples(256, 384);
  u_front_end.pulse_freq = 0.03;
  load_banks(0);
  load_patterns();
  gentle_rings(0);
  random_deskew();
  quiet_zone(0, 0, 0, $urandom_range(100), 0);
  u_apb.bf_line(samples, 4'b0001, 0, $urandom_range(8), 0, MODE_IQ, DECIM_4, 16'h07AE);
  set_compound($urandom_range(6, 3), int'(doppler_member_cycles(u_apb.shadow)), 0, doppler_cells(
               samples, DECIM_4), COMPOUND_SHIFT_MAX);
  scan_table(8, 4, 32, 0);
  commit_now();
  doppler_member_zero_echo(samples, 2200.0);
  compound_flag_case("overrange in look 0", 1);
  doppler_member_zero_echo(samples, 2200.0, 1);
  compound_flag_case("overrange in every look", 1);
  doppler_member_zero_echo(samples, 1500.0);
  compound_flag_case("no overrange", 0);
  clear_scatterers();
  u_front_end.pulse_freq = 0.15;
endtask

task automatic compound_flag_case(string what, bit overrange);
  int fired, dropped, count_before, count_after, refused;
  logic [31:0] error;
  u_apb.write(REG_ERROR, 32'(1 << ERR_BITS) - 1);
  u_apb.bf_status(fired, dropped, count_before, refused);
  clear_seen();
  keep_seen = 1;
  code_lines(1);
  check(seen_lines.size() == 1, $sformatf("%s: %0d lines kept", what, seen_lines.size()));
  compound_check_fields(what, 0);
  foreach (seen_trailer[i])
    check((seen_trailer[i][7:0] != 0) == overrange && seen_trailer[i][9] == 1'b0, $sformatf(
          "%s: trailer 0x%016h, expected overrange %0b and no saturation",
          what,
          seen_trailer[i],
          overrange
          ));
  u_apb.bf_status(fired, dropped, count_after, refused);
  check(count_after == count_before + overrange, $sformatf(
        "%s: CNT_OVERRANGE %0d after %0d", what, count_after, count_before));
  u_apb.read(REG_ERROR, error);
  check(error[ERR_OVERRANGE] == overrange, $sformatf("%s: ERROR 0x%08h", what, error));
  clear_seen();
endtask

// ---------------------------------------------------------------------------
// Commits
// ---------------------------------------------------------------------------
// One commit of line, ensemble and compound fields on zone 0 alone, refused
// for the expected causes or applied. A line with the active set follows.
task automatic compound_commit_case(string what, int expected, int samples, int mode, int decim,
                                    int looks, int window_start, int window_end, int shift,
                                    bit compound = 1, bit doppler = 0, bit sta = 0);
  int applied = scan.commit_applied;
  int model_causes;
  int taps[WALL_TAPS];
  u_apb.write(REG_ERROR, 32'(1 << ERR_CONFIG));
  u_apb.bf_line(samples, 4'b0001, 0, 0, 0, mode, decim, 16'h2000);
  doppler_random_taps(0, taps);
  set_doppler(looks, 0, 0, int'(doppler_member_cycles(u_apb.shadow)), taps, doppler);
  set_sta(1, 0, sta);
  set_compound(looks, u_apb.shadow.pri, window_start, window_end, shift, $urandom_range(1),
               compound, 1);
  model_causes = u_apb.shadow.causes(NUM_RINGS);
  check(model_causes == expected, $sformatf(
        "%s: model causes 0x%0h, expected 0x%0h", what, model_causes, expected));
  commit_now();
  u_apb.read_check(REG_CONFIG_CAUSE, 32'(expected));
  u_apb.read_check(REG_ERROR, (expected != 0) ? 32'(1 << ERR_CONFIG) : 32'h0, 32'(1 << ERR_CONFIG));
  u_apb.read_check(REG_COMPOUND, u_apb.shadow.compound_word());
  u_apb.read_check(REG_LINE_MODE, u_apb.shadow.line_mode_word());
  check(scan.commit_applied == applied + (expected == 0), $sformatf(
        "%s: %0d commits applied, expected %0d", what, scan.commit_applied - applied, expected == 0
        ));
  code_lines(1);
endtask

task automatic test_compound_commit();
  int cause = 1 << CAUSE_COMPOUND;
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  quiet_zone(0, 0, 0, $urandom_range(40), 0);
  clear_code(0);
  scan_table(8, 4, 32, 0);
  source_random();
  compound_commit_case("legal set", 0, 256, MODE_IQ, DECIM_4, 4, 0, 64, 2);

  // each term alone, then its legal neighbour
  compound_commit_case("RF mode", cause, 256, MODE_RF, DECIM_4, 4, 0, 64, 2);
  compound_commit_case("D = 2", cause, 256, MODE_IQ, DECIM_2, 4, 0, 64, 2);
  compound_commit_case("D = 8", 0, 256, MODE_IQ, DECIM_8, 4, 0, 32, 2);
  compound_commit_case("M = 1", cause, 256, MODE_IQ, DECIM_4, 1, 0, 64, 0);
  compound_commit_case("M = 0", cause, 256, MODE_IQ, DECIM_4, 0, 0, 64, 0);
  compound_commit_case("M = 2", 0, 256, MODE_IQ, DECIM_4, 2, 0, 64, 1);
  compound_commit_case("M = 17", cause, 128, MODE_IQ, DECIM_8, 17, 0, 16, 5);
  compound_commit_case("M = 31", cause, 128, MODE_IQ, DECIM_8, 31, 0, 16, 5);
  compound_commit_case("M = 16", 0, 128, MODE_IQ, DECIM_8, 16, 0, 16, 5);
  compound_commit_case("W1 = W0", cause, 256, MODE_IQ, DECIM_4, 4, 20, 20, 2);
  compound_commit_case("W1 below W0", cause, 256, MODE_IQ, DECIM_4, 4, 21, 20, 2);
  compound_commit_case("W1 = W0 + 1", 0, 256, MODE_IQ, DECIM_4, 4, 20, 21, 2);
  compound_commit_case("W1 = C + 1", cause, 256, MODE_IQ, DECIM_4, 4, 0, 65, 2);
  compound_commit_case("W1 = 2,047", cause, 4096, MODE_IQ, DECIM_4, 2, 1023, 2047, 2);
  compound_commit_case("W0 = 1,023, W1 = C = 1,024", 0, 4096, MODE_IQ, DECIM_4, 2, 1023, 1024, 1);
  compound_commit_case("h = 6", cause, 256, MODE_IQ, DECIM_4, 4, 0, 64, 6);
  compound_commit_case("h = 7", cause, 256, MODE_IQ, DECIM_4, 4, 0, 64, 7);
  compound_commit_case("h = 5", 0, 256, MODE_IQ, DECIM_4, 4, 0, 64, 5);
  compound_commit_case("DOPPLER with COMPOUND", cause, 256, MODE_IQ, DECIM_4, 4, 0, 64, 2, 1, 1);
  compound_commit_case("STA with COMPOUND", cause, 256, MODE_IQ, DECIM_4, 4, 0, 64, 2, 1, 0, 1);

  // with decimation code 3 the MODE cause applies and W1 > C is not judged
  compound_commit_case("code 3, W1 above C", 1 << CAUSE_MODE, 256, MODE_IQ, DECIM_RSVD, 4, 0, 1000,
                       2);

  // the fields are neither checked nor used without COMPOUND
  compound_commit_case("RF line, M = 0, W1 = W0, h = 7", 0, 256, MODE_RF, DECIM_2, 0, 5, 5, 7, 0);
  compound_commit_case("legal again", 0, 256, MODE_IQ, DECIM_8, 3, 4, 9, 1);
endtask

// Frames of compound, Doppler, STA and zoned lines, each switched by a commit
// at a frame end
task automatic test_compound_alternate();
  string kinds[6] = '{"compound", "Doppler", "STA", "zoned", "compound", "zoned IQ"};
  int taps[WALL_TAPS];
  compound_setup(256, 1, DECIM_4, 4, 2, $urandom_range(100));
  source_random();
  clear_seen();
  keep_seen = 1;
  set_scan(1);
  run_lines(2, 4);
  for (int i = 1; i < 6; i++) begin
    int applied = scan.commit_applied;
    int tries = 0;
    int samples = random_samples(128, 256);
    int mask;
    set_compound(4, 0, 0, 1, 0, 0, 0);
    set_doppler(2, 0, 0, 0, taps, 0);
    set_sta(1, 0, 0);
    case (i)
      1: begin
        doppler_random_taps(1, taps);
        quiet_zone(0, 0, 0, $urandom_range(40), 0);
        clear_code(0);
        u_apb.bf_line(samples, 4'b0001, 0, $urandom_range(8), 0, MODE_IQ, DECIM_4, 16'h2666);
        set_doppler($urandom_range(6, 3), 0, 1, int'(doppler_member_cycles(u_apb.shadow
                    )) + $urandom_range(100), taps);
      end
      2:
      sta_line(samples, 0, 1, $urandom_range(u_apb.shadow.ring_mask(), 1), $urandom_range(3),
               $urandom_range(40));
      3: begin
        random_zones(samples, 3, mask);
        u_apb.bf_line(samples, mask, 0, $urandom_range(8), 0, MODE_RF, DECIM_2, 0);
      end
      4: begin
        random_zones(samples, 2, mask);
        u_apb.bf_line(samples, mask, 0, $urandom_range(8), 0, MODE_IQ, DECIM_8, 16'h2666);
        set_compound($urandom_range(5, 2), int'(doppler_member_cycles(u_apb.shadow)), 0,
                     doppler_cells(samples, DECIM_8), $urandom_range(5));
      end
      default: begin
        random_zones(samples, 2, mask);
        u_apb.bf_line(samples, mask, 0, $urandom_range(8), 0, MODE_IQ, DECIM_4, 16'h2666);
      end
    endcase
    check(u_apb.shadow.causes(NUM_RINGS) == 0, $sformatf("%s set is refused by the model", kinds[i]
          ));
    commit_armed();
    repeat (scan.READY_BOUND + 200) @(posedge clk);
    #1;
    while (scan.commit_applied == applied && tries < 40) begin
      run_lines(1, 4);
      tries++;
    end
    check(scan.commit_applied == applied + 1, $sformatf(
          "commit %0d (%s) not applied after %0d lines", i, kinds[i], tries));
    run_lines(2, 4);
  end
  wait_records();
  set_scan(0);

  // header bits from the records, apart from the model
  foreach (seen_lines[i]) begin
    tb_config cfg = seen_lines[i].cfg;
    logic [63:0] head = seen_header[i];
    int cells = doppler_cells(cfg.samples, cfg.decim);
    int words = cfg.compound ? 2 * cells + cfg.ensemble - 1 :
        cfg.doppler ? 4 * cells / (1 << cfg.gate) : (cfg.mode == MODE_IQ) ? 2 * cells :
        cfg.samples;
    check(
        head[4] == cfg.mode[0] && head[5] == cfg.doppler && head[6] == cfg.sta &&
            head[7] == cfg.compound && head[31:16] == 16'(words) &&
            (!cfg.compound || seen_place[i][31:24] == 8'(cfg.ensemble)),
        $sformatf(
        "line %0d (compound %0b, Doppler %0b, STA %0b): header 0x%016h, beat 1 0x%016h",
        seen_lines[i].number,
        cfg.compound,
        cfg.doppler,
        cfg.sta,
        head,
        seen_place[i]
        ));
  end
  check(seen_lines.size() >= 12, $sformatf("%0d records kept over six frames", seen_lines.size()));
  clear_seen();
endtask

// ---------------------------------------------------------------------------
// Random compound lines
// ---------------------------------------------------------------------------
task automatic test_compound_random();
  int sets = 4;
  bit stop = 0;
  void'($value$plusargs("compound_sets=%d", sets));
  u_apb.idle_max = 3;
  for (int i = 0; i < sets; i++) begin
    int samples = random_samples(64, ($urandom_range(3) == 0) ? 1024 : 320);
    int decim = $urandom_range(DECIM_8, DECIM_4);
    // The first two sets take 16 looks and 9 to 15, so both builds cover the
    // upper look counts whatever the seed
    int looks = (i == 0) ? MEMBERS_MAX :
        (i == 1) ? $urandom_range(MEMBERS_MAX - 1, 9) : $urandom_range(MEMBERS_MAX, 2);
    int zone_count = $urandom_range(ZONES, 1);
    int window_start, window_end;
    int mask;
    int pick;
    longint duration;
    int pri;
    compound_random_window(doppler_cells(samples, decim), window_start, window_end);
    load_banks(1);
    invert_patterns();
    random_rings();
    random_deskew();
    mask = invert_random_mask(zone_count);
    invert_zone_fields(samples, mask);
    for (int z = 0; z < ZONES; z++) begin
      int kind_pick = $urandom_range(5);
      invert_kind(z,
                  (kind_pick < 3) ? KIND_PLAIN : (kind_pick == 3) ? KIND_CODED :
                  (kind_pick == 4) ? KIND_PAIRED : KIND_INVERTED);
    end
    u_apb.bf_line(samples, mask, 0, $urandom_range(12), $urandom_range(12), MODE_IQ, decim,
                  $urandom_range(16'hFFFF));
    duration = doppler_member_cycles(u_apb.shadow);
    pick = $urandom_range(7);
    pri = (pick == 0) ? 0 : (pick == 1) ? int'(duration) - 1 - $urandom_range(30) :
        int'(duration) + $urandom_range(400);
    set_compound(looks, pri, window_start, window_end, $urandom_range(COMPOUND_SHIFT_MAX),
                 $urandom_range(5) == 0);
    scan_table(8, 4, 32, 0);
    watchdog_limit = cycle + 1_000_000 + 4 * longint'(looks) * ((pri > duration) ? pri : duration);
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
        "%0d records checked for %0d compound sets", lines_checked + drops_checked, sets));
endtask

// ---------------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------------
`TB_TEST("compound_still", test_compound_still())
`TB_TEST("compound_moving", test_compound_moving())
`TB_TEST("compound_walk_limit", test_compound_walk_limit())
`TB_TEST("compound_rotate_off", test_compound_rotate_off())
`TB_TEST("compound_windows", test_compound_windows())
`TB_TEST("compound_sizes", test_compound_sizes())
`TB_TEST("compound_zones", test_compound_zones())
`TB_TEST("compound_pri", test_compound_pri())
`TB_TEST("compound_full_scale", test_compound_full_scale())
`TB_TEST("compound_dr51", test_compound_dr51())
`TB_TEST("compound_stall_drop", test_compound_stall_drop())
`TB_TEST("compound_reset", test_compound_reset())
`TB_TEST("compound_refused", test_compound_refused())
`TB_TEST("compound_overrange", test_compound_overrange())
`TB_TEST("compound_commit", test_compound_commit())
`TB_TEST("compound_alternate", test_compound_alternate())
`TB_TEST("compound_random", test_compound_random())

function automatic bit known_compound_test(string name);
  string names[] = '{
      "compound_still",
      "compound_moving",
      "compound_walk_limit",
      "compound_rotate_off",
      "compound_windows",
      "compound_sizes",
      "compound_zones",
      "compound_pri",
      "compound_full_scale",
      "compound_dr51",
      "compound_stall_drop",
      "compound_reset",
      "compound_refused",
      "compound_overrange",
      "compound_commit",
      "compound_alternate",
      "compound_random"
  };
  foreach (names[i]) if (names[i] == name) return 1;
  return 0;
endfunction

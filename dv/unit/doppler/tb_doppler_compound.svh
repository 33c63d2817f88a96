// =============================================================================
// tb_doppler_compound.svh : compound line model and tests
// =============================================================================

// verilog_format: off
localparam int     ANGLE_STEPS    = 16;
localparam int     ANGLE_HALF     = 1 << 19;
localparam int     ANGLE_WORD     = 1 << ANGLE_W;
localparam int     PHASOR_ONE     = 1 << PHASOR_FRAC;
localparam int     PHASOR_START   = 636_751;
localparam int     PHASOR_LIMIT   = 65_540;
localparam int     ROT_SHIFT      = PHASOR_FRAC - ROT_FRAC;
localparam longint SUM_LIMIT      = 64'sd1 <<< (COMPOUND_SUM_W - 1);
localparam longint ESTIMATE_LIMIT = 64'sd1 <<< 45;
localparam int     COMPOUND_LINES = 40;
localparam real    TWO_PI         = 6.283185307179586;
// verilog_format: on

// Shortest gap from a look's last pair to the next look's first pair. The
// large build runs shorter than the 102 cycles that the timing counts give
// for one uncoded firing with D = 4, which leaves margin.
localparam int LOOK_GAP = (BUILD == BUILD_LARGE) ? 88 : 174;

typedef enum int {
  LOOKS_RANDOM,
  LOOKS_SMALL,
  LOOKS_STILL,
  LOOKS_DRIFT,
  LOOKS_LOWEST,
  LOOKS_HIGHEST,
  LOOKS_QUARTER,
  LOOKS_FLIP,
  LOOKS_DIAGONAL,
  LOOKS_SPARSE,
  LOOKS_CORNER
} looks_e;

typedef enum int {
  PACE_EVERY,
  PACE_SECOND,
  PACE_RANDOM,
  PACE_TIMED
} pace_e;

// ===========================================================================
// Compound line under test
// ===========================================================================
int window_start;
int window_end;
int out_shift;
bit rotate_off;
int look_gap;
real drift_step;
real drift_jitter;

// Model results
longint estimate_re[MEMBERS_MAX];
longint estimate_im[MEMBERS_MAX];
int step_angle[MEMBERS_MAX];
int look_phase[MEMBERS_MAX];
int phasor_c[MEMBERS_MAX];
int phasor_s[MEMBERS_MAX];
bit model_flush_sat;
bit model_wrapped;
longint model_peak_estimate;

// Coverage
int compound_lines = 0;
int compound_resets = 0;
int still_lines = 0;
int flush_sat_lines = 0;
int wrap_lines = 0;
int one_cell_lines = 0;
int zero_window_lines = 0;
int rotate_off_lines = 0;
int shortest_gap_lines = 0;
int coherent_lines = 0;
bit shifts_seen[COMPOUND_SHIFT_MAX+1];
bit looks_seen[MEMBERS_MAX+1];
bit quadrants_seen[4];
bit smallest_compound = 1'b0;
bit largest_compound = 1'b0;
longint peak_estimate = 0;

// ===========================================================================
// Angle and phasor steps
// ===========================================================================
function automatic longint angle_table(int i);
  case (i)
    0: return 131072;
    1: return 77376;
    2: return 40884;
    3: return 20753;
    4: return 10417;
    5: return 5213;
    6: return 2607;
    7: return 1304;
    8: return 652;
    9: return 326;
    10: return 163;
    11: return 81;
    12: return 41;
    13: return 20;
    14: return 10;
    default: return 5;
  endcase
endfunction

function automatic int bit_length(longint value);
  int length = 0;
  while (length < 63 && (value >>> length) != 0) length++;
  return length;
endfunction

function automatic int angle_of(longint re, longint im);
  longint u = (abs_of(re) > abs_of(im)) ? abs_of(re) : abs_of(im);
  longint a;
  longint b;
  longint x;
  longint y;
  longint z;
  int     s;
  if (u == 0) return 0;

  // Normalise to 18 bits
  s = bit_length(u) - 18;
  if (s > 0) begin
    a = re >>> s;
    b = im >>> s;
  end else begin
    a = re * (64'sd1 <<< (-s));
    b = im * (64'sd1 <<< (-s));
  end

  // Left half plane
  if (a < 0) begin
    x = -a;
    y = -b;
    z = ANGLE_HALF;
  end else begin
    x = a;
    y = b;
    z = 0;
  end

  // Vectoring
  for (int i = 0; i < ANGLE_STEPS; i++) begin
    longint next_x;
    longint next_y;
    if (y > 0) begin
      next_x = x + (y >>> i);
      next_y = y - (x >>> i);
      z += angle_table(i);
    end else if (y < 0) begin
      next_x = x - (y >>> i);
      next_y = y + (x >>> i);
      z -= angle_table(i);
    end else begin
      next_x = x;
      next_y = y;
    end
    x = next_x;
    y = next_y;
  end

  return ((int'(z & longint'((1 << 20) - 1)) + 8) >> 4) % ANGLE_WORD;
endfunction

function automatic void phasor_of(int phase, bit off, output int wc, output int ws);
  int     quarter = phase >> 14;
  int     rest = phase % (1 << 14);
  longint x = PHASOR_START;
  longint y = 0;
  longint z = 16 * rest;
  int     c;
  int     s;
  int     big_c;
  int     big_s;
  if (off) begin
    wc = PHASOR_ONE;
    ws = 0;
    return;
  end

  // Rotation
  if (rest == 0) begin
    c = PHASOR_ONE;
    s = 0;
  end else begin
    for (int i = 0; i < ANGLE_STEPS; i++) begin
      longint next_x;
      longint next_y;
      if (z >= 0) begin
        next_x = x - (y >>> i);
        next_y = y + (x >>> i);
        z -= angle_table(i);
      end else begin
        next_x = x + (y >>> i);
        next_y = y - (x >>> i);
        z += angle_table(i);
      end
      x = next_x;
      y = next_y;
    end
    c = int'((x + 8) >>> 4);
    s = int'((y + 8) >>> 4);
  end

  // Quadrant
  case (quarter)
    1: begin
      big_c = -s;
      big_s = c;
    end
    2: begin
      big_c = -c;
      big_s = -s;
    end
    3: begin
      big_c = s;
      big_s = -c;
    end
    default: begin
      big_c = c;
      big_s = s;
    end
  endcase
  wc = big_c;
  ws = -big_s;
endfunction

function automatic void rotate(int i, int q, int wc, int ws, output longint out_i,
                               output longint out_q);
  longint half = 64'sd1 <<< (ROT_SHIFT - 1);
  out_i = (longint'(i) * wc - longint'(q) * ws + half) >>> ROT_SHIFT;
  out_q = (longint'(i) * ws + longint'(q) * wc + half) >>> ROT_SHIFT;
endfunction

function automatic int saturate(longint value);
  if (value > longint'(SAMPLE_MAX)) begin
    model_flush_sat = 1'b1;
    return SAMPLE_MAX;
  end
  if (value < longint'(SAMPLE_MIN)) begin
    model_flush_sat = 1'b1;
    return SAMPLE_MIN;
  end
  return int'(value);
endfunction

// ===========================================================================
// Reference model
// ===========================================================================
function automatic void model_compound();
  longint half = 64'sd1 <<< (out_shift + 1);
  int     words = 2 * cells + members - 1;

  model_flush_sat     = 1'b0;
  model_wrapped       = 1'b0;
  model_peak_estimate = 0;

  // Estimates, angles and phasors
  look_phase[0]       = 0;
  phasor_of(0, rotate_off, phasor_c[0], phasor_s[0]);
  for (int m = 1; m < members; m++) begin
    longint re = 0;
    longint im = 0;
    for (int c = window_start; c < window_end; c++) begin
      longint now_i = pair_i[pair_index(m, c)];
      longint now_q = pair_q[pair_index(m, c)];
      longint before_i = pair_i[pair_index(m-1, c)];
      longint before_q = pair_q[pair_index(m-1, c)];
      re += now_i * before_i + now_q * before_q;
      im += now_q * before_i - now_i * before_q;
    end
    check(abs_of(re) <= ESTIMATE_LIMIT && abs_of(im) <= ESTIMATE_LIMIT, $sformatf(
          "model: estimate of look %0d (%0d, %0d) above 2^45", m, re, im));
    estimate_re[m] = re;
    estimate_im[m] = im;
    if (abs_of(re) > model_peak_estimate) model_peak_estimate = abs_of(re);
    if (abs_of(im) > model_peak_estimate) model_peak_estimate = abs_of(im);
    step_angle[m] = angle_of(re, im);
    if (look_phase[m-1] + step_angle[m] >= ANGLE_WORD) model_wrapped = 1'b1;
    look_phase[m] = (look_phase[m-1] + step_angle[m]) % ANGLE_WORD;
    phasor_of(look_phase[m], rotate_off, phasor_c[m], phasor_s[m]);
    quadrants_seen[((step_angle[m]+ANGLE_WORD/8)%ANGLE_WORD)/(ANGLE_WORD/4)] = 1'b1;
  end

  // Rotation, sum and output shift
  expect_word = new[words];
  for (int c = 0; c < cells; c++) begin
    longint sum_i = 0;
    longint sum_q = 0;
    for (int m = 0; m < members; m++) begin
      longint turned_i;
      longint turned_q;
      rotate(pair_i[pair_index(m, c)], pair_q[pair_index(m, c)], phasor_c[m], phasor_s[m], turned_i,
             turned_q);
      sum_i += turned_i;
      sum_q += turned_q;
    end
    check(sum_i >= -SUM_LIMIT && sum_i < SUM_LIMIT && sum_q >= -SUM_LIMIT && sum_q < SUM_LIMIT,
          $sformatf(
          "model: sum of cell %0d (%0d, %0d) leaves %0d bits", c, sum_i, sum_q, COMPOUND_SUM_W));
    expect_word[2*c]   = saturate((sum_i + half) >>> (out_shift + 2));
    expect_word[2*c+1] = saturate((sum_q + half) >>> (out_shift + 2));
  end

  // Phase words
  for (int m = 1; m < members; m++) expect_word[2*cells+m-1] = look_phase[m];
endfunction

// Fixed points of the steps and their accuracy against the exact functions
task automatic check_compound_rules();
  longint radius;
  int     worst;
  int     wc;
  int     ws;
  longint turned_i;
  longint turned_q;

  check(angle_of(0, 0) == 0 && angle_of(5, 0) == 0 && angle_of(ESTIMATE_LIMIT, 0) == 0,
        "model: angle 0 on the positive real axis");
  check(angle_of(-1, 0) == ANGLE_WORD / 2 && angle_of(-ESTIMATE_LIMIT, 0) == ANGLE_WORD / 2,
        "model: angle pi on the negative real axis");
  check(angle_of(0, 1000) == ANGLE_WORD / 4 && angle_of(0, -1000) == 3 * ANGLE_WORD / 4, $sformatf(
        "model: angles of the imaginary axis %0d and %0d", angle_of(0, 1000), angle_of(0, -1000)));

  worst = 0;
  for (int k = 0; k < 4096; k++) begin
    real    turn = TWO_PI * real'(k) / 4096.0 + 0.0001 * real'(k % 7);
    real    exact;
    int     error;
    longint re;
    longint im;
    radius = 64'sd1 <<< rnd_range(10, 44);
    re = longint'($floor(real'(radius) * $cos(turn) + 0.5));
    im = longint'($floor(real'(radius) * $sin(turn) + 0.5));
    exact = $atan2(real'(im), real'(re)) * real'(ANGLE_WORD) / TWO_PI;
    error = (angle_of(re, im) - int'($floor(exact + 0.5)) + 3 * ANGLE_WORD / 2) % ANGLE_WORD -
        ANGLE_WORD / 2;
    if (error < 0) error = -error;
    if (error > worst) worst = error;
  end
  check(worst <= 1, $sformatf("model: angle error up to %0d steps", worst));

  worst = 0;
  for (int phase = 0; phase < ANGLE_WORD; phase++) begin
    real turn = TWO_PI * real'(phase) / real'(ANGLE_WORD);
    int  error_c;
    int  error_s;
    phasor_of(phase, 1'b0, wc, ws);
    check(wc >= -PHASOR_LIMIT && wc <= PHASOR_LIMIT && ws >= -PHASOR_LIMIT && ws <= PHASOR_LIMIT,
          $sformatf("model: phasor of %0d (%0d, %0d) beyond %0d", phase, wc, ws, PHASOR_LIMIT));
    error_c = int'($floor(real'(wc) - real'(PHASOR_ONE) * $cos(turn) + 0.5));
    error_s = int'($floor(real'(ws) + real'(PHASOR_ONE) * $sin(turn) + 0.5));
    if (error_c < 0) error_c = -error_c;
    if (error_s < 0) error_s = -error_s;
    if (error_c > worst) worst = error_c;
    if (error_s > worst) worst = error_s;
  end
  check(worst <= 8, $sformatf("model: phasor error up to %0d", worst));

  phasor_of(0, 1'b0, wc, ws);
  check(wc == PHASOR_ONE && ws == 0, "model: phasor of phase 0");
  phasor_of(12345, 1'b1, wc, ws);
  check(wc == PHASOR_ONE && ws == 0, "model: phasor with the rotation off");
  rotate(SAMPLE_MIN, SAMPLE_MAX, PHASOR_ONE, 0, turned_i, turned_q);
  check(turned_i == 4 * SAMPLE_MIN && turned_q == 4 * SAMPLE_MAX, "model: rotation by w0");
endtask

// ===========================================================================
// Stimulus
// ===========================================================================
function automatic void set_compound(int line_samples, int line_factor, int looks, int start,
                                     int stop, int shift, bit off = 1'b0);
  set_line(line_samples, line_factor, 0, 0, looks);
  window_start = start;
  window_end   = stop;
  out_shift    = shift;
  rotate_off   = off;
  drift_step   = 0.0;
  drift_jitter = 0.0;
endfunction

function automatic void set_window(int kind);
  case (kind)
    0: begin
      window_start = 0;
      window_end   = cells;
    end
    1: begin
      window_start = rnd_range(0, cells - 1);
      window_end   = window_start + 1;
    end
    default: begin
      window_start = rnd_range(0, cells - 1);
      window_end   = rnd_range(window_start + 1, cells);
    end
  endcase
endfunction

function automatic void fill_looks(looks_e kind);
  int corner_i[MEMBERS_MAX];
  int corner_q[MEMBERS_MAX];
  for (int m = 0; m < members; m++) begin
    corner_i[m] = (rnd() % 2 == 0) ? SAMPLE_MIN : SAMPLE_MAX;
    corner_q[m] = (rnd() % 2 == 0) ? SAMPLE_MIN : SAMPLE_MAX;
  end

  for (int c = 0; c < cells; c++) begin
    real amplitude = real'(rnd_range(0, SAMPLE_MAX)) * ((rnd() % 4 == 0) ? 1.0 : 0.3);
    real phase = TWO_PI * real'(rnd() % 1000) / 1000.0;
    int  noise = int'(amplitude / 256.0);
    int  base_i = rnd_sample();
    int  base_q = rnd_sample();

    // Keep -2^17 out of the turned and negated looks
    if (kind == LOOKS_QUARTER || kind == LOOKS_FLIP) begin
      if (base_i == SAMPLE_MIN) base_i = SAMPLE_MAX;
      if (base_q == SAMPLE_MIN) base_q = SAMPLE_MAX;
    end
    for (int m = 0; m < members; m++) begin
      int p = pair_index(m, c);
      case (kind)
        LOOKS_SMALL: begin
          pair_i[p] = rnd_range(-40, 40);
          pair_q[p] = rnd_range(-40, 40);
        end
        LOOKS_STILL: begin
          pair_i[p] = base_i;
          pair_q[p] = base_q;
        end
        LOOKS_DRIFT: begin
          real turn = phase + drift_step * m + drift_jitter * real'(rnd_range(-100, 100)) / 100.0;
          pair_i[p] = limit_sample(amplitude * $cos(turn) + rnd_range(-noise, noise));
          pair_q[p] = limit_sample(amplitude * $sin(turn) + rnd_range(-noise, noise));
        end
        LOOKS_LOWEST: begin
          pair_i[p] = SAMPLE_MIN;
          pair_q[p] = SAMPLE_MIN;
        end
        LOOKS_HIGHEST: begin
          pair_i[p] = SAMPLE_MAX;
          pair_q[p] = SAMPLE_MAX;
        end
        LOOKS_QUARTER: begin
          int turned_i;
          int turned_q;
          turn_pair(base_i, base_q, m, turned_i, turned_q);
          pair_i[p] = turned_i;
          pair_q[p] = turned_q;
        end
        LOOKS_FLIP: begin
          pair_i[p] = (m % 2 == 0) ? base_i : -base_i;
          pair_q[p] = (m % 2 == 0) ? base_q : -base_q;
        end
        LOOKS_DIAGONAL: begin
          // Full scale clipped to the square, look 0 at (-2^17, -2^17)
          real turn = -0.375 * TWO_PI + drift_step * m;
          real reach = 1.4142135623730951 * real'(-SAMPLE_MIN);
          pair_i[p] = limit_sample($floor(reach * $cos(turn) + 0.5));
          pair_q[p] = limit_sample($floor(reach * $sin(turn) + 0.5));
        end
        LOOKS_SPARSE: begin
          pair_i[p] = (rnd() % 8 == 0) ? rnd_sample() : 0;
          pair_q[p] = (rnd() % 8 == 0) ? rnd_sample() : 0;
        end
        LOOKS_CORNER: begin
          pair_i[p] = corner_i[m];
          pair_q[p] = corner_q[m];
        end
        default: begin
          pair_i[p] = rnd_sample();
          pair_q[p] = rnd_sample();
        end
      endcase
    end
  end
endfunction

function automatic void clear_window();
  for (int m = 0; m < members; m++) begin
    for (int c = window_start; c < window_end; c++) begin
      pair_i[pair_index(m, c)] = 0;
      pair_q[pair_index(m, c)] = 0;
    end
  end
endfunction

// PACE_TIMED places the pairs of one uncoded firing with no receive origin or
// dead time as the timing counts give them, one member duration apart.
function automatic void set_pace(pace_e kind, int gap = LOOK_GAP);
  int due[] = new[cells];
  int duration = samples / SPC + MEMBER_BASE;
  look_gap = gap;
  for (int c = 0; c < cells; c++) begin
    int word = (c * factor + 4 * factor - 1) / SPC;
    if (word > samples / SPC - 1) word = samples / SPC - 1;
    due[c] = MEMBER_BASE + word + PAIR_LATENCY;
  end
  for (int m = 0; m < members; m++) begin
    for (int c = 0; c < cells; c++) begin
      int p = pair_index(m, c);
      if (c == 0) begin
        if (m == 0) pair_gap[p] = rnd_range(0, 20);
        else if (kind == PACE_TIMED) pair_gap[p] = duration + due[0] - due[cells-1] - 1;
        else if (kind == PACE_RANDOM)
          pair_gap[p] = gap - 1 + ((rnd() % 2 == 0) ? 0 : rnd_range(1, 200));
        else pair_gap[p] = gap - 1;
        continue;
      end
      case (kind)
        PACE_SECOND: pair_gap[p] = 1;
        PACE_TIMED: pair_gap[p] = due[c] - due[c-1] - 1;
        PACE_RANDOM: begin
          case (rnd() % 8)
            0, 1, 2: pair_gap[p] = rnd_range(1, 3);
            3: pair_gap[p] = rnd_range(4, 40);
            default: pair_gap[p] = 0;
          endcase
        end
        default: pair_gap[p] = 0;
      endcase
    end
  end
endfunction

// A reset_point below the pair count resets the block before that pair, a
// larger one that many cycles after the last pair.
task automatic drive_compound(int reset_point = -1);
  int            total = members * cells;
  int            beats = members / 2;  // ceil((M - 1) / 2)
  int            last_pair = 0;
  bit            range_seen = 1'b0;
  bit            sat_seen = 1'b0;
  int            waited = 0;
  line_cfg_t     line_cfg;
  doppler_cfg_t  doppler_cfg;
  compound_cfg_t compound_cfg;

  line_text = $sformatf(
      "compound line %0d, N %0d, D %0d, C %0d, M %0d, W0 %0d, W1 %0d, h %0d, rotate off %0b, look gap %0d",
      compound_lines,
      samples,
      factor,
      cells,
      members,
      window_start,
      window_end,
      out_shift,
      rotate_off,
      look_gap
  );
  model_compound();

  // Configuration, unused fields at random
  line_cfg    = '0;
  doppler_cfg = '0;
  for (int i = 0; i < $bits(line_cfg_t); i += 32)
    line_cfg = (line_cfg << 32) | $bits(line_cfg_t)'(rnd());
  line_cfg.samples  = DEPTH_W'(samples);
  line_cfg.mode     = MODE_IQ;
  line_cfg.doppler  = 1'b0;
  line_cfg.sta      = 1'b0;
  line_cfg.compound = 1'b1;
  line_cfg.decim    = (factor == 4) ? DECIM_4 : DECIM_8;
  for (int i = 0; i < $bits(doppler_cfg_t); i += 32)
    doppler_cfg = (doppler_cfg << 32) | $bits(doppler_cfg_t)'(rnd());
  doppler_cfg.ensemble    = ENSEMBLE_W'(members);
  compound_cfg            = '0;
  compound_cfg.rotate_off = rotate_off;
  compound_cfg.shift      = COMPOUND_SHIFT_W'(out_shift);
  compound_cfg.win_start  = CCELL_W'(window_start);
  compound_cfg.win_end    = CCELL_COUNT_W'(window_end);
  apply_config(line_cfg, doppler_cfg, compound_cfg);

  // Looks
  for (int p = 0; p < total; p++) begin
    int m = p / cells;
    int c = p % cells;
    if (p == reset_point) begin
      idle(rnd_range(0, pair_gap[p]));
      apply_reset();
      compound_resets++;
      return;
    end
    idle(pair_gap[p]);
    in_tag_i             = '0;
    in_tag_i.valid       = 1'b1;
    in_tag_i.first       = (c == 0);
    in_tag_i.last        = (c == cells - 1);
    in_tag_i.member      = MEMBER_W'(m);
    in_tag_i.last_member = (m == members - 1);
    in_tag_i.word        = WORD_W'(c);
    in_count_i           = 3'd2;
    in_data_i            = noise_word();
    in_data_i[0]         = BEAM_W'(pair_i[p]);
    in_data_i[1]         = BEAM_W'(pair_q[p]);
    in_range_i           = (p >= range_onset);
    in_sat_i             = (p >= sat_onset);
    range_seen           = range_seen || in_range_i;
    sat_seen             = sat_seen || in_sat_i;
    if (p == total - 1) last_pair = cycle;
    @(negedge clk_i);
  end
  idle_inputs();

  // Flush cells, then the phase words two a beat
  for (int c = 0; c < cells; c++) begin
    event_t entry;
    entry.due      = last_pair + COMPOUND_LATENCY + c;
    entry.index    = c;
    entry.part     = 0;
    entry.kind     = EVENT_CELL;
    entry.count    = 2;
    entry.first    = (c == 0);
    entry.last     = 1'b0;
    entry.range    = range_seen;
    entry.sat      = sat_seen || model_flush_sat;
    entry.words[0] = expect_word[2*c];
    entry.words[1] = expect_word[2*c+1];
    expected.push_back(entry);
  end
  for (int j = 0; j < beats; j++) begin
    event_t entry;
    entry.due      = last_pair + COMPOUND_LATENCY + cells + j;
    entry.index    = 2 * j + 1;
    entry.part     = 0;
    entry.kind     = EVENT_PHASE;
    entry.count    = (2 * j + 2 <= members - 1) ? 2 : 1;
    entry.first    = 1'b0;
    entry.last     = (j == beats - 1);
    entry.range    = range_seen;
    entry.sat      = sat_seen || model_flush_sat;
    entry.words[0] = expect_word[2*cells+2*j];
    entry.words[1] = (entry.count == 2) ? expect_word[2*cells+2*j+1] : 0;
    expected.push_back(entry);
  end

  if (reset_point >= total) begin
    idle(reset_point - total);
    apply_reset();
    compound_resets++;
    return;
  end
  while (expected.size() != 0 && waited < COMPOUND_LATENCY + cells + beats + 4) begin
    idle(1);
    waited++;
  end
  check(expected.size() == 0, $sformatf("%0d compound output beats still due", expected.size()));
  expected.delete();
  idle(SETTLE + 2);

  compound_lines++;
  looks_seen[members] = 1'b1;
  shifts_seen[out_shift] = 1'b1;
  if (cells == 8) smallest_compound = 1'b1;
  if (cells == COMPOUND_CELLS) largest_compound = 1'b1;
  if (model_flush_sat) flush_sat_lines++;
  if (model_wrapped) wrap_lines++;
  if (window_end == window_start + 1) one_cell_lines++;
  if (rotate_off) rotate_off_lines++;
  if (model_peak_estimate > peak_estimate) peak_estimate = model_peak_estimate;
endtask

// Output equal to look 0, bit for bit
task automatic check_still_output();
  bit same = 1'b1;
  for (int c = 0; c < cells; c++) begin
    if (expect_word[2*c] != pair_i[c] || expect_word[2*c+1] != pair_q[c]) same = 1'b0;
  end
  check(same, $sformatf("model: still target not equal to look 0 (%s)", line_text));
endtask

// Looks turned back onto look 0 add up in phase, so the output correlates
// with look 0 at a gain close to M / 2^h.
task automatic check_coherent_gain();
  real gain = real'(members) / real'(1 << out_shift);
  real power = 0.0;
  real along = 0.0;
  real across = 0.0;
  for (int c = 0; c < cells; c++) begin
    real now_i = real'(pair_i[c]);
    real now_q = real'(pair_q[c]);
    power += now_i * now_i + now_q * now_q;
    along += real'(expect_word[2*c]) * now_i + real'(expect_word[2*c+1]) * now_q;
    across += real'(expect_word[2*c+1]) * now_i - real'(expect_word[2*c]) * now_q;
  end
  if (power < 1.0e6 || model_flush_sat || rotate_off) return;
  check(
      along > 0.97 * gain * power && along < 1.03 * gain * power &&
            across < 0.03 * gain * power && across > -0.03 * gain * power,
      $sformatf(
      "model: drift not undone, gain %0.4f and %0.4f against %0.4f",
      along / power,
      across / power,
      gain
      ));
  coherent_lines++;
endtask

task automatic run_compound(int line_samples, int line_factor, int looks, int window_kind,
                            int shift, looks_e kind, pace_e pace, bit off = 1'b0,
                            int reset_point = -1);
  set_compound(line_samples, line_factor, looks, 0, 0, shift, off);
  set_window(window_kind);
  if (kind == LOOKS_DRIFT) begin
    drift_step   = TWO_PI * real'(rnd_range(-200, 200)) / 1000.0;
    drift_jitter = (rnd() % 2 == 0) ? 0.0 : 0.05;
  end
  fill_looks(kind);
  set_pace(pace);
  set_flags(30);
  drive_compound(reset_point);
endtask

task automatic run_still(int line_samples, int line_factor, int looks, int shift, pace_e pace);
  set_compound(line_samples, line_factor, looks, 0, 0, shift);
  set_window(rnd_range(0, 2));
  fill_looks(LOOKS_STILL);
  set_pace(pace);
  set_flags(30);
  drive_compound();
  if (looks == 1 << shift) check_still_output();
  still_lines++;
endtask

// Drift of step plus a few angle units near an axis
task automatic run_axis(int quarter, int offset, int line_samples, int looks);
  set_compound(line_samples, 4, looks, 0, 0, rnd_range($clog2(looks), COMPOUND_SHIFT_MAX));
  set_window(rnd_range(0, 2));
  drift_step   = TWO_PI * (real'(quarter) / 4.0 + real'(offset) / real'(ANGLE_WORD));
  drift_jitter = 0.0;
  fill_looks(LOOKS_DRIFT);
  set_pace(pace_e'(rnd_range(0, 2)));
  set_flags(30);
  drive_compound();
  check_coherent_gain();
endtask

// ===========================================================================
// Directed compound lines
// ===========================================================================
task automatic run_compound_directed();
  int     line_factor;
  longint corner_peak;

  // Still target after old data, M = 2^h
  for (int h = 1; h <= 4; h++) begin
    line_factor = (rnd() % 2 == 0) ? 4 : 8;
    run_compound(LINE_MAX, 4, MEMBERS_MAX, 0, 0, LOOKS_RANDOM, PACE_EVERY);
    run_still(LINE_MIN + LINE_STEP * rnd_range(0, 60), line_factor, 1 << h, h, pace_e'(h % 3));
  end
  run_line(LINE_MAX, 8, 0, 0, 2, DATA_EXTREME, TAPS_RANDOM, GAPS_NONE);
  run_still(LINE_MAX, 8, 8, 3, PACE_EVERY);
  run_plain_line(rnd_range(4, 20));
  run_still(1024, 4, 2, 1, PACE_SECOND);

  // Rotation off
  run_compound(1024, 4, 8, 0, 3, LOOKS_DRIFT, PACE_EVERY, 1'b1);
  run_compound(512, 8, MEMBERS_MAX, 2, 4, LOOKS_RANDOM, PACE_RANDOM, 1'b1);

  // Windows
  run_compound(2048, 4, 5, 0, 2, LOOKS_DRIFT, PACE_EVERY);
  run_compound(2048, 8, 6, 1, 2, LOOKS_DRIFT, PACE_RANDOM);
  set_compound(512, 4, 4, 127, 128, 2);
  drift_step = 0.3;
  fill_looks(LOOKS_DRIFT);
  set_pace(PACE_EVERY);
  drive_compound();
  set_compound(512, 4, 4, 0, 1, 2);
  fill_looks(LOOKS_RANDOM);
  set_pace(PACE_SECOND);
  drive_compound();
  set_compound(LINE_MAX, 8, 3, 511, 512, 1);
  fill_looks(LOOKS_RANDOM);
  set_pace(PACE_RANDOM);
  drive_compound();
  for (int k = 0; k < 2; k++) begin
    set_compound(1024, 8, 7, 0, 0, rnd_range(0, 5));
    set_window(2 * k);
    fill_looks(LOOKS_RANDOM);
    clear_window();
    set_pace(PACE_RANDOM);
    set_flags(30);
    drive_compound();
    check(step_angle[1] == 0 && look_phase[members-1] == 0, "model: a zero window gives angle 0");
    zero_window_lines++;
  end

  // Smallest and largest C
  run_compound(LINE_MIN, 8, 2, 0, 1, LOOKS_DRIFT, PACE_EVERY);
  run_compound(LINE_MIN, 8, MEMBERS_MAX, 2, 4, LOOKS_RANDOM, PACE_SECOND);
  run_compound(LINE_MAX, 4, MEMBERS_MAX, 0, 4, LOOKS_DRIFT, PACE_EVERY);
  run_compound(LINE_MAX, 4, 2, 2, 1, LOOKS_DRIFT, PACE_RANDOM);

  // Largest estimate, output equal to look 0
  set_compound(LINE_MAX, 4, 2, 0, COMPOUND_CELLS, 1);
  fill_looks(LOOKS_LOWEST);
  set_pace(PACE_EVERY);
  set_flags(0);
  drive_compound();
  check(estimate_re[1] == ESTIMATE_LIMIT && estimate_im[1] == 0, "model: P of 2^45");
  check_still_output();

  // Estimates near 2^45 of either sign on both axes
  corner_peak = 0;
  for (int k = 0; k < 4; k++) begin
    run_compound(LINE_MAX, 4, MEMBERS_MAX, 0, rnd_range(0, COMPOUND_SHIFT_MAX), LOOKS_CORNER,
                 pace_e'(k % 3));
    if (model_peak_estimate > corner_peak) corner_peak = model_peak_estimate;
  end
  check(corner_peak > ESTIMATE_LIMIT - (64'sd1 <<< 30), $sformatf(
        "coverage: largest estimate part %0d of corner looks", corner_peak));

  // Full scale with 16 looks
  set_compound(256, 4, MEMBERS_MAX, 0, 64, 0);
  fill_looks(LOOKS_LOWEST);
  set_pace(PACE_EVERY);
  set_flags(0);
  drive_compound();
  check(model_flush_sat, "model: 16 looks at -2^17 and h = 0 saturate");
  set_compound(256, 8, MEMBERS_MAX, 0, 32, 0);
  fill_looks(LOOKS_HIGHEST);
  set_pace(PACE_RANDOM);
  set_flags(0);
  drive_compound();
  check(model_flush_sat, "model: 16 looks at 2^17 - 1 and h = 0 saturate");
  set_compound(512, 4, MEMBERS_MAX, 0, 128, 5);
  drift_step = TWO_PI / 8.0;
  fill_looks(LOOKS_DIAGONAL);
  set_pace(PACE_EVERY);
  set_flags(0);
  drive_compound();
  check(!model_flush_sat, "model: 16 looks turning by pi / 4 at h = 5 do not saturate");
  set_compound(512, 4, MEMBERS_MAX, 0, 128, 4);
  fill_looks(LOOKS_LOWEST);
  set_pace(PACE_SECOND);
  set_flags(0);
  drive_compound();
  check(!model_flush_sat, "model: 16 still looks at -2^17 and h = 4 do not saturate");
  check_still_output();

  // Phases near the axes and across the wrap
  for (int quarter = 0; quarter < 4; quarter++) begin
    run_axis(quarter, 0, 256, rnd_range(2, MEMBERS_MAX));
    run_axis(quarter, rnd_range(1, 3), 256, rnd_range(2, MEMBERS_MAX));
    run_axis(quarter, -rnd_range(1, 3), 256, rnd_range(2, MEMBERS_MAX));
  end
  run_compound(512, 8, MEMBERS_MAX, 0, 3, LOOKS_QUARTER, PACE_EVERY);
  run_compound(512, 8, 9, 2, 3, LOOKS_FLIP, PACE_RANDOM);
  check(step_angle[1] == ANGLE_WORD / 2 || estimate_re[1] == 0, "model: a flip gives pi");
  for (int k = 0; k < 3; k++) begin
    set_compound(384, 4, MEMBERS_MAX, 0, 96, 4);
    drift_step   = TWO_PI * real'(-2 - 40 * k) / real'(ANGLE_WORD);
    drift_jitter = 0.0;
    fill_looks(LOOKS_DRIFT);
    set_pace(PACE_EVERY);
    set_flags(30);
    drive_compound();
    check_coherent_gain();
  end

  // Pace of the pairs and the shortest gap between looks
  run_compound(2048, 8, 4, 2, 2, LOOKS_DRIFT, PACE_EVERY);
  shortest_gap_lines++;
  run_compound(2048, 4, 4, 2, 2, LOOKS_DRIFT, PACE_SECOND);
  shortest_gap_lines++;
  run_compound(1024, 4, MEMBERS_MAX, 2, 4, LOOKS_RANDOM, PACE_TIMED);
  run_compound(4096, 8, 3, 0, 1, LOOKS_DRIFT, PACE_TIMED);
  run_compound(640, 4, 6, 2, 3, LOOKS_DRIFT, PACE_RANDOM);

  // Reset during the looks and the flush
  for (int point = 0; point < 3; point++) begin
    set_compound(512, 4, 5, 0, 0, 2);
    set_window(2);
    fill_looks(LOOKS_RANDOM);
    set_pace(PACE_RANDOM);
    set_flags(50);
    case (point)
      0: drive_compound(pair_index(rnd_range(1, members - 1), rnd_range(0, cells - 1)));
      1: drive_compound(pair_index(members - 1, rnd_range(1, cells - 1)));
      default: drive_compound(members * cells + rnd_range(0, COMPOUND_LATENCY + cells));
    endcase
    idle(rnd_range(0, 30));
    run_still(512, 4, 4, 2, PACE_EVERY);
  end
endtask

// ===========================================================================
// Random compound lines among Doppler and other lines
// ===========================================================================
task automatic run_compound_random();
  for (int n = 0; n < COMPOUND_LINES; n++) begin
    int     line_factor = (rnd() % 2 == 0) ? 4 : 8;
    int     line_samples = LINE_STEP * rnd_range(LINE_MIN / LINE_STEP, LINE_MAX / LINE_STEP);
    int     looks = (rnd() % 4 == 0) ? MEMBERS_MAX : rnd_range(2, MEMBERS_MAX);
    looks_e kind = looks_e'(rnd_range(0, 10));
    if (rnd() % 4 == 0) line_samples = LINE_STEP * rnd_range(LINE_MIN / LINE_STEP, 32);
    run_compound(line_samples, line_factor, looks, rnd_range(0, 2), rnd_range(0, COMPOUND_SHIFT_MAX
                 ), kind, pace_e'(rnd_range(0, 3)), (rnd() % 8 == 0));
    case (rnd() % 4)
      0: run_plain_line(rnd_range(1, 80));
      1: begin
        int gate = rnd_range(0, 3);
        run_line(pick_samples(4, gate, pick_kind()), 4, gate, 0, rnd_range(2, MEMBERS_MAX),
                 DATA_RANDOM, TAPS_RANDOM, GAPS_RANDOM);
      end
      default: ;
    endcase
  end
endtask

// ===========================================================================
// Coverage
// ===========================================================================
task automatic check_compound_coverage();
  check(looks_seen[2] && looks_seen[MEMBERS_MAX], "coverage: compound lines of 2 and 16 looks");
  for (int h = 0; h <= COMPOUND_SHIFT_MAX; h++) begin
    check(shifts_seen[h], $sformatf("coverage: no compound line with h %0d", h));
  end
  for (int k = 0; k < 4; k++) begin
    check(quadrants_seen[k], $sformatf("coverage: no look angle near %0d quarter turns", k));
  end
  check(smallest_compound && largest_compound, "coverage: C of 8 and of 1,024");
  check(peak_estimate == ESTIMATE_LIMIT, $sformatf(
        "coverage: largest estimate part %0d, expected 2^45", peak_estimate));
  check(
      still_lines >= 8 && flush_sat_lines >= 2 && wrap_lines > 0 && one_cell_lines > 0 &&
            zero_window_lines == 2 && rotate_off_lines >= 2 && shortest_gap_lines >= 2 &&
            compound_resets == 3 && coherent_lines >= 10,
      $sformatf(
      "coverage: %0d still, %0d saturated, %0d wrapped, %0d one-cell, %0d zero-window, %0d unrotated, %0d shortest-gap lines, %0d resets, %0d coherent",
      still_lines,
      flush_sat_lines,
      wrap_lines,
      one_cell_lines,
      zero_window_lines,
      rotate_off_lines,
      shortest_gap_lines,
      compound_resets,
      coherent_lines
      ));
  $display("tb_doppler: %0d compound lines, %0d compound cells", compound_lines,
           compound_cells_checked);
endtask

// =============================================================================
// tb_tests_bmode_data.svh : B-mode detector arithmetic corners from the pins
// =============================================================================

// ---------------------------------------------------------------------------
// Detector rule
// ---------------------------------------------------------------------------
localparam int BMODE_DATA_ORIGIN    = 64;
localparam int BMODE_DATA_PREROLL   = 8;
localparam int BMODE_DATA_BLOCK     = 2 * BMODE_SEGMENT;
localparam int BMODE_DATA_TARGETS   = LINE_MAX / BMODE_DATA_BLOCK;
localparam int BMODE_DATA_CENTRE    = 2048;
localparam int BMODE_DATA_SWEEP     = 48;
localparam int BMODE_DATA_ADC_MAX   = (1 << (ADC_W - 1)) - 1;
localparam int BMODE_DATA_ADC_MIN   = -(1 << (ADC_W - 1));
localparam int BMODE_DATA_FIR_UNIT  = 4096;
localparam int BMODE_DATA_FIR_MAX   = (1 << (COEF_W - 1)) - 1;
localparam int BMODE_DATA_QUARTER   = 16'h4000;
localparam int BMODE_DATA_FULL      = 32768;
localparam int BMODE_DATA_TOP_BIT   = POWER_W - 1;
localparam int BMODE_DATA_SEG_BITS  = 5;
localparam int BMODE_DATA_HALF_STEP = 1 << (LOG_FRAC_W - 1);

localparam real BMODE_DATA_PI = 3.14159265358979;

int bmode_data_log[LOG_SEGMENTS+1];
int bmode_data_cos[NCO_STEPS];
int bmode_data_sin[NCO_STEPS];

// log and NCO tables from their definitions
initial begin
  foreach (bmode_data_log[i])
  bmode_data_log[i] = int'($floor(1024.0 * $ln(1.0 + real'(i) / 32.0) / $ln(2.0) + 0.5));
  foreach (bmode_data_cos[u]) begin
    automatic real c = 32767.0 * $cos(2.0 * BMODE_DATA_PI * real'(u) / real'(NCO_STEPS));
    automatic real s = 32767.0 * $sin(2.0 * BMODE_DATA_PI * real'(u) / real'(NCO_STEPS));
    bmode_data_cos[u] = (c < 0.0) ? -int'($floor(-c + 0.5)) : int'($floor(c + 0.5));
    bmode_data_sin[u] = (s < 0.0) ? -int'($floor(-s + 0.5)) : int'($floor(s + 0.5));
  end
end

function automatic int bmode_data_lead(longint power);
  int lead = 0;
  for (int b = 0; b <= BMODE_DATA_TOP_BIT; b++) if (power[b]) lead = b;
  return lead;
endfunction

// exponent e, segment s and position t of p
function automatic void bmode_data_split(longint power, output int lead, output int segment,
                                         output int position);
  longint mantissa;
  lead     = bmode_data_lead(power);
  mantissa = power << (BMODE_DATA_TOP_BIT - lead);
  segment  = int'((mantissa >> (BMODE_DATA_TOP_BIT - BMODE_DATA_SEG_BITS)) & (LOG_SEGMENTS - 1));
  position = int'((mantissa >> (BMODE_DATA_TOP_BIT - BMODE_DATA_SEG_BITS - LOG_FRAC_W)) &
                  ((1 << LOG_FRAC_W) - 1));
endfunction

function automatic longint bmode_data_lambda(longint power);
  int lead, segment, position;
  longint step;
  if (power <= 0) return 0;
  bmode_data_split(power, lead, segment, position);
  step = bmode_data_log[segment+1] - bmode_data_log[segment];
  return (longint'(lead) << LOG_FRAC_W) + bmode_data_log[segment] +
      ((step * position + BMODE_DATA_HALF_STEP) >>> LOG_FRAC_W);
endfunction

function automatic longint bmode_data_gain(int gain[GAIN_POINTS], int depth);
  int point = depth >> GAIN_SEG_SHIFT;
  int rest = depth & (BMODE_SEGMENT - 1);
  longint step = longint'(gain[point+1]) - longint'(gain[point]);
  return longint'(gain[point]) + ((step * rest + BMODE_SEGMENT / 2) >>> GAIN_SEG_SHIFT);
endfunction

function automatic int bmode_data_level_byte(longint lambda, longint gain_value, int slope,
                                             int floor_level);
  longint level = lambda + gain_value - longint'(floor_level);
  longint raw = (longint'(slope) * level + (longint'(1) << 15)) >>> 16;
  if (raw < 0) return 0;
  if (raw > RULE_BYTE_MAX) return RULE_BYTE_MAX;
  return int'(raw);
endfunction

function automatic int bmode_data_byte(longint i_value, longint q_value, int depth, tb_config cfg);
  longint power = i_value * i_value + q_value * q_value;
  if (power == 0) return 0;
  return bmode_data_level_byte(bmode_data_lambda(power), bmode_data_gain(cfg.gain, depth),
                               cfg.bmode_slope, cfg.bmode_floor);
endfunction

// every byte of a record against the rule applied to the given pairs
function automatic void bmode_data_compare(string what, tb_config cfg, longint words[],
                                           int bytes[]);
  int cells = cfg.cells();
  int wrong = 0;
  if (words.size() != 2 * cells || bytes.size() != cfg.bytes()) begin
    check(0, $sformatf("%s: %0d words and %0d bytes for %0d pairs", what, words.size(),
                       bytes.size(), cells));
    return;
  end
  for (int c = 0; c < cells; c++) begin
    int expected = bmode_data_byte(words[2*c], words[2*c+1], c * cfg.factor(), cfg);
    if (bytes[c] == expected) continue;
    wrong++;
    if (wrong <= 4)
      check(0, $sformatf(
            "%s: pair %0d (depth %0d, I %0d, Q %0d, lambda %0d, G %0d): byte %0d, expected %0d",
            what, c, c * cfg.factor(), words[2*c], words[2*c+1],
            bmode_data_lambda(words[2*c] * words[2*c] + words[2*c+1] * words[2*c+1]),
            bmode_data_gain(cfg.gain, c * cfg.factor()), bytes[c], expected));
  end
  check(wrong == 0, $sformatf("%s: %0d of %0d bytes differ from the rule", what, wrong, cells));
endfunction

// ---------------------------------------------------------------------------
// Transparent chain
// ---------------------------------------------------------------------------
// Every ring has R = 0 and S = 0, so n = k and the phase is 0, and bank
// taps 3 and 4 alone are set. Ring r hears its share of a sum per
// acquisition index, placed at the pins when the line fires.
int  bmode_data_sums   [];
int  bmode_data_rings;
int  bmode_data_tap;
int  bmode_data_next_tap;
int  bmode_data_shots;
bit  bmode_data_on;
int  bmode_data_placed;

// interior pairs of a block, and the pattern sums that give them
longint bmode_data_part_i  [];
longint bmode_data_part_q  [];
int     bmode_data_q_sum   [longint];

function automatic int bmode_data_share(int total, int ring, int rings);
  int size = (total < 0) ? -total : total;
  int part = size / rings + ((ring < size % rings) ? 1 : 0);
  return (total < 0) ? -part : part;
endfunction

function automatic void bmode_data_place(tb_line line);
  foreach (line.firings[f]) begin
    tb_firing firing = line.firings[f];
    longint start = SPC * firing.t0_cycle + line.cfg.rx_origin[firing.zone] - BMODE_DATA_PREROLL;
    for (int r = 0; r < bmode_data_rings; r++) begin
      real values[] = new[bmode_data_sums.size()];
      foreach (values[a]) values[a] = real'(bmode_data_share(bmode_data_sums[a], r, bmode_data_rings));
      u_front_end.wave_ring.push_back(r);
      u_front_end.wave_start.push_back(start + u_front_end.latency[r]);
      u_front_end.wave_value.push_back(values);
    end
  end
endfunction

// The origin leaves more than ten cycles between the decision and the first
// acquired sample, so a line seen one negative edge late is still placed in time.
always @(negedge clk) begin
  if (bmode_data_on)
    while (bmode_data_placed < fired_log.size()) begin
      bmode_data_place(fired_log[bmode_data_placed]);
      bmode_data_placed++;
    end
end

// beam sample of the sums at indices n and n + 1 through FIR, weights and
// ring sum
function automatic longint bmode_data_beam(int total, int next_total);
  longint weighted = 0;
  for (int r = 0; r < bmode_data_rings; r++) begin
    longint acc = longint'(bmode_data_tap) * bmode_data_share(total, r, bmode_data_rings) +
        longint'(bmode_data_next_tap) * bmode_data_share(next_total, r, bmode_data_rings);
    weighted += sat((acc + (1 << 10)) >>> 11, FIR_W) * BMODE_DATA_FULL;
  end
  return sat((weighted + (1 << 15)) >>> 16, BEAM_W);
endfunction

// line sample after the blender, one shot or the sum of an inverted pair
function automatic longint bmode_data_sample(int total, int next_total = 0);
  longint beam = bmode_data_beam(total, next_total);
  return sat((longint'(bmode_data_shots) * 4 * beam + 2) >>> 2, BEAM_W);
endfunction

function automatic longint bmode_data_mix(longint value, int table_value);
  return (value * table_value + (1 << (MIX_SHIFT - 1))) >>> MIX_SHIFT;
endfunction

// pairs of the planned sums through the chain above
function automatic void bmode_data_forward(int samples, int factor, int nco, output longint words[]);
  int half = 4 * factor - 1;
  longint mixed_i[] = new[samples];
  longint mixed_q[] = new[samples];
  words = new[2 * samples / factor];
  for (int k = 0; k < samples; k++) begin
    int next = (k + 1 < samples) ? bmode_data_sums[k+BMODE_DATA_PREROLL+1] : 0;
    longint value = bmode_data_sample(bmode_data_sums[k+BMODE_DATA_PREROLL], next);
    int u = int'(((longint'(k) * nco) & 16'hFFFF) >> NCO_SHIFT);
    mixed_i[k] = bmode_data_mix(value, bmode_data_cos[u]);
    mixed_q[k] = bmode_data_mix(-value, bmode_data_sin[u]);
  end
  for (int m = 0; m < samples / factor; m++) begin
    longint sum_i = 0;
    longint sum_q = 0;
    for (int t = -half; t <= half; t++) begin
      int k = m * factor + t;
      if (k < 0 || k >= samples) continue;
      sum_i += longint'(model.filter_tap(factor, t + half)) * mixed_i[k];
      sum_q += longint'(model.filter_tap(factor, t + half)) * mixed_q[k];
    end
    words[2*m]   = sat((sum_i + (1 << (IQ_SHIFT - 1))) >>> IQ_SHIFT, BEAM_W);
    words[2*m+1] = sat((sum_q + (1 << (IQ_SHIFT - 1))) >>> IQ_SHIFT, BEAM_W);
  end
endfunction

// Interior I of the pattern (s, 0, -s, 0) and Q of (0, s, 0, -s) at the
// quarter-rate NCO. Filter taps at even and odd offsets meet the two halves.
function automatic void bmode_data_interior(int total, int factor, output longint i_value,
                                            output longint q_value);
  int half = 4 * factor - 1;
  longint ahead = bmode_data_sample(total);
  longint behind = bmode_data_sample(-total);
  longint sum_i = 0;
  longint sum_q = 0;
  for (int t = -half; t <= half; t++) begin
    int u = ((t % 4) + 4) % 4;
    longint tap = model.filter_tap(factor, t + half);
    case (u)
      0: sum_i += tap * bmode_data_mix(ahead, bmode_data_cos[0]);
      1: sum_q += tap * bmode_data_mix(-ahead, bmode_data_sin[NCO_STEPS/4]);
      2: sum_i += tap * bmode_data_mix(behind, bmode_data_cos[NCO_STEPS/2]);
      default: sum_q += tap * bmode_data_mix(-behind, bmode_data_sin[3*NCO_STEPS/4]);
    endcase
  end
  i_value = sat((sum_i + (1 << (IQ_SHIFT - 1))) >>> IQ_SHIFT, BEAM_W);
  q_value = sat((sum_q + (1 << (IQ_SHIFT - 1))) >>> IQ_SHIFT, BEAM_W);
endfunction

function automatic void bmode_data_tables(int factor);
  int limit = BMODE_DATA_ADC_MAX * bmode_data_rings;
  bmode_data_part_i = new[limit + 1];
  bmode_data_part_q = new[limit + 1];
  bmode_data_q_sum.delete();
  for (int total = 0; total <= limit; total++) begin
    longint i_value, q_value;
    bmode_data_interior(total, factor, i_value, q_value);
    bmode_data_part_i[total] = (i_value < 0) ? -i_value : i_value;
    bmode_data_part_q[total] = (q_value < 0) ? -q_value : q_value;
    if (!bmode_data_q_sum.exists(bmode_data_part_q[total]))
      bmode_data_q_sum[bmode_data_part_q[total]] = total;
  end
endfunction

// sums whose interior pair has low <= p < high, searched from either end
function automatic bit bmode_data_find(longint low, longint high, bit downward,
                                       output int sum_i, output int sum_q);
  int limit = bmode_data_part_i.size() - 1;
  for (int n = 0; n <= limit; n++) begin
    int total = downward ? limit - n : n;
    longint square = bmode_data_part_i[total] * bmode_data_part_i[total];
    longint rest = low - square;
    longint q_value = 0;
    if (square >= high) continue;
    if (rest > 0) begin
      q_value = isqrt(rest);
      if (q_value * q_value < rest) q_value++;
    end
    if (square + q_value * q_value < high && bmode_data_q_sum.exists(q_value)) begin
      sum_i = total;
      sum_q = bmode_data_q_sum[q_value];
      return 1;
    end
  end
  return 0;
endfunction

// ---------------------------------------------------------------------------
// Set-up and lines
// ---------------------------------------------------------------------------
task automatic bmode_data_bank(int tap, int second_tap = 0);
  int coef[PHASES][TAPS];
  foreach (coef[p, t]) coef[p][t] = 0;
  for (int p = 0; p < PHASES; p++) begin
    coef[p][3] = tap;
    coef[p][4] = second_tap;
  end
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  bmode_data_tap      = tap;
  bmode_data_next_tap = second_tap;
endtask

// Zone z of a line: no pulse, no delays and the given crossfade
task automatic bmode_data_zone(int zone, int start_depth, int blend_len);
  int delays[MAX_RINGS];
  foreach (delays[r]) delays[r] = 0;
  u_apb.bf_zone(zone, delays, 0, start_depth, blend_len, BMODE_DATA_ORIGIN);
  clear_code(zone);
endtask

// single plain zone over the transparent chain, scale s giving beam s x sum
task automatic bmode_data_chain(int samples, int decim, int scale, int nco, bit inverted = 0);
  int silent[PATTERN_LEN_MAX];
  foreach (silent[i]) silent[i] = PULSE_OFF;
  bmode_data_bank(BMODE_DATA_FIR_UNIT * scale);
  for (int r = 0; r < NUM_RINGS; r++) begin
    u_apb.bf_ring(r, 0, 0, 0, 0);
    u_apb.bf_deskew(r, 0);
    u_front_end.latency[r] = 0;
  end
  u_apb.bf_pattern(0, 0, silent);
  bmode_data_zone(0, 0, 0);
  if (inverted) u_apb.bf_invert(0, 1);
  u_apb.bf_line(samples, 4'b0001, 0, 0, 0, MODE_IQ, decim, nco);
  scan_table(8, 4, 32, 0);
  set_reverse_distance(3);
  u_front_end.random_data    = 0;
  u_front_end.noise          = 0.0;
  u_front_end.tone_amplitude = 0.0;
  echo_transmit              = 0;
  clear_scatterers();
  bmode_data_rings = NUM_RINGS;
  bmode_data_shots = inverted ? 2 : 1;
  bmode_data_sums  = new[samples + BMODE_DATA_PREROLL];
  foreach (bmode_data_sums[a]) bmode_data_sums[a] = 0;
endtask

// pattern of block b: (s_i, s_q, -s_i, -s_q) from sample 256 b on
function automatic void bmode_data_block(int block, int sum_i, int sum_q);
  for (int k = block * BMODE_DATA_BLOCK; k < (block + 1) * BMODE_DATA_BLOCK; k++) begin
    int value = (k % 2 == 0) ? sum_i : sum_q;
    if (k >= bmode_data_sums.size() - BMODE_DATA_PREROLL) break;
    bmode_data_sums[k+BMODE_DATA_PREROLL] = (k % 4 < 2) ? value : -value;
  end
endfunction

// One line of the shadow set, committed, with the planned sums at the pins.
// The record is checked against the model by the scoreboard, and the
// model's own pairs of the line are returned with the bytes at the pins.
task automatic bmode_data_line(string what, output tb_line line, output int bytes[],
                               output longint words[]);
  int checked = lines_checked;
  int index;
  longint pins_words[];
  commit_now();
  bmode_data_placed = fired_log.size();
  bmode_data_on     = 1;
  model.bmode_words = new[0];
  bmode_line(what, line, bytes, pins_words, index);
  bmode_data_on = 0;
  check(lines_checked == checked + 1, $sformatf(
        "%s: %0d records checked against the model, expected 1", what, lines_checked - checked));
  words = (line != null && line.cfg.bmode) ? model.bmode_words : pins_words;
  if (line != null && line.cfg.bmode) bmode_data_compare(what, line.cfg, words, bytes);
endtask

// the model's pairs against the chain computed here
function automatic void bmode_data_forward_check(string what, tb_config cfg, longint words[]);
  longint expected[];
  int wrong = 0;
  bmode_data_forward(cfg.samples, cfg.factor(), cfg.nco, expected);
  if (words.size() != expected.size()) begin
    check(0, $sformatf("%s: %0d words, the chain gives %0d", what, words.size(), expected.size()));
    return;
  end
  foreach (expected[n]) begin
    if (words[n] == expected[n]) continue;
    wrong++;
    if (wrong <= 4)
      check(0, $sformatf("%s: word %0d of the model is %0d, the chain gives %0d", what, n, words[n],
                         expected[n]));
  end
  check(wrong == 0, $sformatf("%s: %0d of %0d words differ from the chain", what, wrong,
                              expected.size()));
endfunction

task automatic bmode_data_detector(int slope, int floor_level, int gain[GAIN_POINTS]);
  bmode_gains(gain);
  bmode_fields(slope, floor_level);
endtask

// ---------------------------------------------------------------------------
// Power targets
// ---------------------------------------------------------------------------
typedef struct {
  string  name;
  longint low;
  longint high;
} bmode_data_target_t;

// p = 2^e (1 + i / 32) with t = 0, exact below e = 15
function automatic bmode_data_target_t bmode_data_boundary(int lead, int segment);
  bmode_data_target_t target;
  target.name = $sformatf("2^%0d (1 + %0d / 32)", lead, segment);
  target.low  = (longint'(1) << lead) + ((longint'(segment) << lead) >> BMODE_DATA_SEG_BITS);
  target.high = target.low + ((lead > 15) ? (longint'(1) << (lead - 15)) : 1);
  return target;
endfunction

// segment s at e with the exact half (T[s+1] - T[s]) t = 512 mod 1024
function automatic bit bmode_data_tie(int lead, int segment, output bmode_data_target_t target);
  int step = bmode_data_log[segment+1] - bmode_data_log[segment];
  for (int t = 0; t < (1 << LOG_FRAC_W); t++) begin
    if ((step * t) % (1 << LOG_FRAC_W) != BMODE_DATA_HALF_STEP) continue;
    target.name = $sformatf("2^%0d segment %0d t %0d", lead, segment, t);
    target.low = (longint'(1) << lead) + (longint'(segment) << (lead - BMODE_DATA_SEG_BITS)) +
        (longint'(t) << (lead - BMODE_DATA_SEG_BITS - LOG_FRAC_W));
    target.high = target.low + (longint'(1) << (lead - BMODE_DATA_SEG_BITS - LOG_FRAC_W));
    return 1;
  end
  return 0;
endfunction

// n is a sum of two squares when no prime 3 mod 4 divides it to an odd power
function automatic bit bmode_data_squares(longint value);
  for (longint f = 3; f <= value; f += 4) begin
    int power = 0;
    while (value % f == 0) begin
      value /= f;
      power++;
    end
    if (power % 2) return 0;
  end
  return 1;
endfunction

// s = 31 and t = 1,023 at e, whose lambda is that of 2^(e+1)
function automatic bmode_data_target_t bmode_data_below(int lead);
  bmode_data_target_t target;
  target.name = $sformatf("just below 2^%0d", lead + 1);
  target.high = longint'(1) << (lead + 1);
  target.low  = target.high - (longint'(1) << (lead - 15));
  return target;
endfunction

function automatic bmode_data_target_t bmode_data_exact(string name, longint value);
  bmode_data_target_t target;
  target.name = name;
  target.low  = value;
  target.high = value + 1;
  return target;
endfunction

// Lines of up to 16 targets at D = 2, one block of 256 samples each. The
// gain puts v at 2,048 at the start of each block and sweeps it by 48 over
// the first half, so that at A = 4,095 some pair of every target moves its
// byte when lambda moves by one either way.
task automatic bmode_data_targets(string what, bmode_data_target_t targets[$], int scale,
                                  int floor_level = 10000);
  int done = 0;
  bmode_data_chain(LINE_MAX, DECIM_2, scale, BMODE_DATA_QUARTER);
  bmode_data_tables(2);
  while (done < targets.size()) begin
    int count = targets.size() - done;
    int gain[GAIN_POINTS];
    longint planned[BMODE_DATA_TARGETS];
    int found[BMODE_DATA_TARGETS];
    string line_what = $sformatf("%s, line %0d", what, done / BMODE_DATA_TARGETS);
    tb_line line;
    int bytes[];
    longint words[];
    if (count > BMODE_DATA_TARGETS) count = BMODE_DATA_TARGETS;
    foreach (bmode_data_sums[a]) bmode_data_sums[a] = 0;
    for (int b = 0; b < BMODE_DATA_TARGETS; b++) begin
      int sum_i = 0;
      int sum_q = 0;
      longint lambda = 0;
      found[b]   = 0;
      planned[b] = -1;
      if (b < count) begin
        bmode_data_target_t target = targets[done+b];
        found[b] = bmode_data_find(target.low, target.high, b % 2, sum_i, sum_q);
        check(found[b], $sformatf("%s: no pair of scale %0d reaches %s", line_what, scale,
                                  target.name));
        if (found[b]) begin
          planned[b] = bmode_data_part_i[sum_i] * bmode_data_part_i[sum_i] +
              bmode_data_part_q[sum_q] * bmode_data_part_q[sum_q];
          lambda = bmode_data_lambda(planned[b]);
        end
      end
      bmode_data_block(b, sum_i, sum_q);
      gain[2*b] = int'(sat(longint'(floor_level) + BMODE_DATA_CENTRE - lambda, GAIN_W));
      gain[2*b+1] = int'(sat(longint'(gain[2*b]) + ((b % 2) ? -BMODE_DATA_SWEEP : BMODE_DATA_SWEEP),
                             GAIN_W));
    end
    gain[GAIN_POINTS-1] = gain[GAIN_POINTS-2];
    bmode_data_detector(BMODE_SLOPE_MAX, floor_level, gain);
    bmode_data_line(line_what, line, bytes, words);
    if (line == null || words.size() != LINE_MAX) begin
      done += count;
      continue;
    end
    bmode_data_forward_check(line_what, line.cfg, words);

    // each target reached inside its block, and its byte moved by lambda +-1
    for (int b = 0; b < count; b++) begin
      int reached = 0;
      int up = 0;
      int down = 0;
      for (int c = b * BMODE_DATA_BLOCK / 2; c < (b + 1) * BMODE_DATA_BLOCK / 2; c++) begin
        longint power = words[2*c] * words[2*c] + words[2*c+1] * words[2*c+1];
        longint lambda = bmode_data_lambda(power);
        longint gain_value = bmode_data_gain(line.cfg.gain, 2 * c);
        int here = bmode_data_level_byte(lambda, gain_value, BMODE_SLOPE_MAX, floor_level);
        if (!found[b] || power != planned[b]) continue;
        reached++;
        if (bmode_data_level_byte(lambda + 1, gain_value, BMODE_SLOPE_MAX, floor_level) != here) up++;
        if (bmode_data_level_byte(lambda - 1, gain_value, BMODE_SLOPE_MAX, floor_level) != here)
          down++;
      end
      check(reached > 0 && up > 0 && down > 0, $sformatf(
            "%s: target %s (p %0d) met by %0d pairs, %0d show lambda + 1 and %0d lambda - 1",
            line_what, targets[done+b].name, planned[b], reached, up, down));
      if (found[b])
        check(planned[b] >= targets[done+b].low && planned[b] < targets[done+b].high, $sformatf(
              "%s: planned p %0d outside %s", line_what, planned[b], targets[done+b].name));
    end
    done += count;
  end
endtask

// ---------------------------------------------------------------------------
// Logarithm segments
// ---------------------------------------------------------------------------
// p = 2^e for every e the quarter-rate pattern reaches, the smallest p, the
// first point of every segment at e = 12 and e = 29, and p just below 2^e
// from e = 19 up.
// Scale 1 resolves single units of I and Q, scale 7 reaches the top.
task automatic test_bmode_data_log_segments();
  bmode_data_target_t fine[$];
  bmode_data_target_t coarse[$];
  int fine_top = 25;
  int coarse_top = (BUILD == BUILD_LARGE) ? 32 : 31;
  int small_powers[4] = '{1, 2, 4, 5};
  foreach (small_powers[n])
  fine.push_back(bmode_data_exact($sformatf("p = %0d", small_powers[n]), small_powers[n]));
  for (int e = 3; e <= fine_top; e++) fine.push_back(bmode_data_boundary(e, 0));
  for (int i = 1; i < LOG_SEGMENTS; i++)
    if (bmode_data_squares(LOG_SEGMENTS + i)) fine.push_back(bmode_data_boundary(12, i));

  for (int e = 18; e < fine_top; e++) fine.push_back(bmode_data_below(e));
  bmode_data_targets("fine targets", fine, 1);

  for (int e = fine_top + 1; e <= coarse_top; e++) coarse.push_back(bmode_data_boundary(e, 0));
  for (int e = fine_top; e < coarse_top; e++) coarse.push_back(bmode_data_below(e));
  for (int i = 1; i < LOG_SEGMENTS; i++) coarse.push_back(bmode_data_boundary(29, i));
  bmode_data_targets("coarse targets", coarse, 7);
endtask

// ---------------------------------------------------------------------------
// Exact halves
// ---------------------------------------------------------------------------
// lambda's interpolation at (T[s+1] - T[s]) t = 512 mod 1024 for every
// segment that has such a t, at e = 20 and at e = 30
task automatic test_bmode_data_log_halves();
  bmode_data_target_t fine[$];
  bmode_data_target_t coarse[$];
  int coarse_lead = (BUILD == BUILD_LARGE) ? 30 : 29;
  for (int s = 0; s < LOG_SEGMENTS; s++) begin
    bmode_data_target_t target;
    if (bmode_data_tie(20, s, target)) fine.push_back(target);
    if (bmode_data_tie(coarse_lead, s, target)) coarse.push_back(target);
  end
  check(fine.size() >= 24, $sformatf("%0d segments with an exact half", fine.size()));
  bmode_data_targets("halves at e = 20", fine, 1);
  bmode_data_targets($sformatf("halves at e = %0d", coarse_lead), coarse, 7);
endtask

// ---------------------------------------------------------------------------
// Gain and byte rounding
// ---------------------------------------------------------------------------
// G at its exact halves, (step r + 64) >> 7 = step / 2 rounded up. Every
// block holds p = 2^20, and the pair at the tie has v = 32 m + 16 at
// A = 2,048, which is itself an exact half of (A v + 2^15) >> 16, so one
// unit less in G or in the rounding of the byte shows. The two steps of
// +-65,535 put G at 0 there and fix F. Two blocks sit at v = -16 and -48.
task automatic test_bmode_data_gain_halves();
  int steps[BMODE_DATA_TARGETS] = '{-1, -3, 1, 3, -65535, 65535, -2, 2, -5, -7, -6, 5, -1, -1,
                                    -127, -9};
  int levels[BMODE_DATA_TARGETS] = '{20, 33, 46, 59, 100, 100, 72, 85, 98, 111, 124, 137, 150,
                                     254, 0, 7};
  int slope = 2048;
  longint power = longint'(1) << 20;
  longint lambda = bmode_data_lambda(power);
  int floor_level = int'(lambda) - (32 * 100 + 16);
  int sum_i, sum_q;
  int gain[GAIN_POINTS];
  int ties[BMODE_DATA_TARGETS];
  int targets[BMODE_DATA_TARGETS];
  tb_line line;
  int bytes[];
  longint words[];
  bmode_data_chain(LINE_MAX, DECIM_2, 1, BMODE_DATA_QUARTER);
  bmode_data_tables(2);
  check(bmode_data_find(power, power + 1, 0, sum_i, sum_q), "no pair of scale 1 reaches 2^20");
  for (int b = 0; b < BMODE_DATA_TARGETS; b++) begin
    int rest = (steps[b] % 2 != 0) ? BMODE_SEGMENT / 2 : BMODE_SEGMENT / 4;
    int tie = int'((longint'(steps[b]) * rest + BMODE_SEGMENT / 2) >>> GAIN_SEG_SHIFT);
    int level = (b == 14) ? -16 : (b == 15) ? -48 : 32 * levels[b] + 16;
    bmode_data_block(b, sum_i, sum_q);
    ties[b] = 2 * b * BMODE_SEGMENT + rest;
    targets[b] = level;
    if (steps[b] == -65535) gain[2*b] = BMODE_GAIN_MAX;
    else if (steps[b] == 65535) gain[2*b] = BMODE_GAIN_MIN;
    else gain[2*b] = floor_level + level - int'(lambda) - tie;
    gain[2*b+1] = gain[2*b] + steps[b];
  end
  gain[GAIN_POINTS-1] = gain[GAIN_POINTS-2];
  foreach (gain[j])
    check(gain[j] >= BMODE_GAIN_MIN && gain[j] <= BMODE_GAIN_MAX, $sformatf(
          "gain point %0d is %0d", j, gain[j]));
  bmode_data_detector(slope, floor_level, gain);
  bmode_data_line("gain halves", line, bytes, words);
  if (line == null || words.size() != LINE_MAX) return;
  bmode_data_forward_check("gain halves", line.cfg, words);

  // each tie met by p = 2^20 with its v, and moved by one unit of G
  foreach (ties[b]) begin
    int c = ties[b] / 2;
    longint seen_power = words[2*c] * words[2*c] + words[2*c+1] * words[2*c+1];
    longint gain_value = bmode_data_gain(line.cfg.gain, ties[b]);
    int here = bmode_data_level_byte(lambda, gain_value, slope, floor_level);
    int lower = bmode_data_level_byte(lambda, gain_value - 1, slope, floor_level);
    check(seen_power == power && lambda + gain_value - floor_level == targets[b], $sformatf(
          "gain halves: tie %0d at depth %0d (step %0d) has p %0d and v %0d, planned %0d", b,
          ties[b], steps[b], seen_power, lambda + gain_value - floor_level, targets[b]));
    check(targets[b] < 0 || here != lower, $sformatf(
          "gain halves: byte %0d at the tie of step %0d does not show G - 1", here, steps[b]));
    check(targets[b] >= 0 || bytes[c] == 0, $sformatf(
          "gain halves: byte %0d at v = %0d", bytes[c], targets[b]));
  end
endtask

// ---------------------------------------------------------------------------
// Gain table
// ---------------------------------------------------------------------------
// The last segment with g_31 = -32,768 and g_32 = 32,767 over a level from
// an inverted pair. F puts the pair at r = 96 at v = 2,048, and some byte
// inside the displayed range must differ from the byte of g_31 alone.
task automatic bmode_data_last_segment(int samples, int decim, int scale);
  int factor = 2 << decim;
  int cells = samples / factor;
  int depth = LINE_MAX - BMODE_SEGMENT + 96;
  int last = cells - 1;
  int moved = 0;
  string what = $sformatf("last segment, N = %0d, D = %0d", samples, factor);
  int gain[GAIN_POINTS];
  int alone[GAIN_POINTS];
  longint planned[];
  longint power;
  int floor_level;
  tb_line line;
  int bytes[];
  longint words[];
  bmode_data_chain(samples, decim, scale, 0, 1);
  foreach (bmode_data_sums[a]) bmode_data_sums[a] = BMODE_DATA_ADC_MAX * bmode_data_rings;
  for (int j = 0; j < GAIN_POINTS; j++) gain[j] = BMODE_GAIN_MAX - 300 * j;
  gain[GAIN_POINTS-2] = BMODE_GAIN_MIN;
  gain[GAIN_POINTS-1] = BMODE_GAIN_MAX;
  alone = gain;
  alone[GAIN_POINTS-1] = gain[GAIN_POINTS-2];
  if (depth > last * factor) depth = last * factor;
  bmode_data_forward(samples, factor, 0, planned);
  power = planned[2*(depth/factor)] * planned[2*(depth/factor)] +
      planned[2*(depth/factor)+1] * planned[2*(depth/factor)+1];
  floor_level = int'(bmode_data_lambda(power) + bmode_data_gain(gain, depth) - BMODE_DATA_CENTRE);
  check(floor_level >= 0 && floor_level <= BMODE_FLOOR_MAX && last * factor >> GAIN_SEG_SHIFT ==
          GAIN_POINTS - 2, $sformatf("%s: F %0d, last pair at depth %0d", what, floor_level,
                                     last * factor));
  bmode_data_detector(BMODE_SLOPE_MAX, floor_level, gain);
  bmode_data_line(what, line, bytes, words);
  if (line == null || words.size() != 2 * cells) return;
  bmode_data_forward_check(what, line.cfg, words);
  for (int c = (LINE_MAX - BMODE_SEGMENT) / factor + 1; c < cells; c++) begin
    longint lambda = bmode_data_lambda(words[2*c] * words[2*c] + words[2*c+1] * words[2*c+1]);
    if (bytes[c] > 0 && bytes[c] < RULE_BYTE_MAX &&
        bytes[c] != bmode_data_level_byte(lambda, bmode_data_gain(alone, c * factor),
                                          BMODE_SLOPE_MAX, floor_level))
      moved++;
  end
  check(moved > 0, $sformatf("%s: no byte of the last segment shows g_32", what));
endtask

// A level of p near 2^34 from an inverted pair, at D = 2, 4 and 8. The
// table alternates 32,767 and -32,768, so at F = 65,535 the points of
// 32,767 and at F = 0 those of -32,768 sit inside the displayed range, on
// the pairs at depth 128 j exactly. A third line shows g_32, and so does
// a line of 3,984 samples.
task automatic test_bmode_data_gain_table();
  int decims[3] = '{DECIM_2, DECIM_4, DECIM_8};
  int scale = (BUILD == BUILD_LARGE) ? 4 : 6;
  foreach (decims[d]) begin
    int factor = 2 << decims[d];
    int cells = LINE_MAX / factor;
    int floors[2] = '{BMODE_FLOOR_MAX, 0};
    int gain[GAIN_POINTS];
    tb_line line;
    int bytes[];
    longint words[];
    bmode_data_chain(LINE_MAX, decims[d], scale, 0, 1);
    foreach (bmode_data_sums[a]) bmode_data_sums[a] = BMODE_DATA_ADC_MAX * bmode_data_rings;
    foreach (gain[j]) gain[j] = (j % 2) ? BMODE_GAIN_MIN : BMODE_GAIN_MAX;
    foreach (floors[f]) begin
      string what = $sformatf("extreme table, D = %0d, F = %0d", factor, floors[f]);
      int shown = 0;
      bmode_data_detector(BMODE_SLOPE_MAX, floors[f], gain);
      bmode_data_line(what, line, bytes, words);
      if (line == null || words.size() != 2 * cells) continue;
      bmode_data_forward_check(what, line.cfg, words);
      for (int j = 1; j < GAIN_POINTS - 2; j++) begin
        int c = j * BMODE_SEGMENT / factor;
        if ((gain[j] == BMODE_GAIN_MAX) == (floors[f] == BMODE_FLOOR_MAX) && bytes[c] > 0 &&
            bytes[c] < RULE_BYTE_MAX)
          shown++;
      end
      check(shown >= 12, $sformatf("%s: %0d table points inside the displayed range", what,
                                   shown));
    end

    bmode_data_last_segment(LINE_MAX, decims[d], scale);
  end

  // a line of 3,984 samples, whose last pair is at r = 14
  bmode_data_last_segment(LINE_MAX - BMODE_SEGMENT + 16, DECIM_2, scale);
endtask

// ---------------------------------------------------------------------------
// Slope and floor
// ---------------------------------------------------------------------------
// A = 0, A = 1 at v = 32,768 (byte 1) and 32,767 (byte 0), v at -98,303
// from p = 1 and F = 0 on targets. F = 65,535 needs p near 2^34, which the
// full-scale test reaches.
// For A = 1, F = 1,023 and p = 2 (lambda 1,024) give v = 32,767 under a
// gain of 32,766 and v = 32,768 under 32,767. Blocks 3 and 11 hold the
// lower gain, so the pairs of p = 2 meet both.
task automatic test_bmode_data_slope_floor();
  int gain[GAIN_POINTS];
  tb_line line;
  int bytes[];
  longint words[];
  int sum_i, sum_q, count;
  bmode_data_target_t targets[$];

  // A = 0 over every power of two to 2^15
  bmode_data_chain(LINE_MAX, DECIM_2, 1, BMODE_DATA_QUARTER);
  bmode_data_tables(2);
  for (int b = 0; b < BMODE_DATA_TARGETS; b++) begin
    check(bmode_data_find(longint'(1) << b, (longint'(1) << b) + 1, 0, sum_i, sum_q), $sformatf(
          "no pair reaches 2^%0d", b));
    bmode_data_block(b, sum_i, sum_q);
  end
  bmode_random_gain(gain, BMODE_GAIN_MAX);
  bmode_data_detector(0, $urandom_range(BMODE_FLOOR_MAX), gain);
  bmode_data_line("A = 0", line, bytes, words);
  count = 0;
  foreach (bytes[n]) if (bytes[n] != 0) count++;
  check(bytes.size() == LINE_MAX / 2 && count == 0, $sformatf(
        "A = 0: %0d of %0d bytes not 0", count, bytes.size()));

  // A = 1 and F = 1,023
  foreach (bmode_data_sums[a]) bmode_data_sums[a] = 0;
  for (int b = 0; b < BMODE_DATA_TARGETS; b++) begin
    longint power = (b % 4 == 1) ? 1 : (b % 4 == 3) ? 2 : (b % 4 == 2) ? 4 : 0;
    if (power > 0 && bmode_data_find(power, power + 1, 0, sum_i, sum_q))
      bmode_data_block(b, sum_i, sum_q);
  end
  foreach (gain[j]) gain[j] = BMODE_GAIN_MAX;
  foreach (gain[j]) if (j / 2 == 3 || j / 2 == 11) gain[j] = BMODE_GAIN_MAX - 1;
  bmode_data_detector(1, 1023, gain);
  bmode_data_line("A = 1", line, bytes, words);
  if (line != null && words.size() == LINE_MAX) begin
    int seen[3] = '{0, 0, 0};
    int below = 0;
    int above = 0;
    int wrong = 0;
    for (int c = 0; c < LINE_MAX / 2; c++) begin
      longint power = words[2*c] * words[2*c] + words[2*c+1] * words[2*c+1];
      longint level = bmode_data_lambda(power) + bmode_data_gain(line.cfg.gain, 2 * c) - 1023;
      if (power == 1 && bytes[c] == 0) seen[0]++;
      if (power == 2 && bytes[c] == 1) seen[1]++;
      if (power == 0 && bytes[c] == 0) seen[2]++;
      if (power == 0 || (level != 32767 && level != 32768)) continue;

      // byte = (v + 2^15) >> 16 at A = 1, 0 below the step and 1 on it
      if (level == 32767) below++;
      else above++;
      if (bytes[c] != int'((level + 32768) >>> 16)) begin
        wrong++;
        if (wrong <= 4)
          check(0, $sformatf("A = 1: pair %0d (p %0d) at v = %0d has byte %0d", c, power, level,
                             bytes[c]));
      end
    end
    check(seen[0] > 50 && seen[1] > 50 && seen[2] > 50, $sformatf(
          "A = 1: %0d pairs of p = 1 at 0, %0d of p = 2 at 1, %0d of p = 0 at 0", seen[0],
          seen[1], seen[2]));
    check(below > 50 && above > 50 && wrong == 0, $sformatf(
          "A = 1: %0d pairs at v = 32,767, %0d at v = 32,768, %0d of them with the wrong byte",
          below, above, wrong));
  end

  // v = -98,303 at p = 1, A = 4,095
  foreach (gain[j]) gain[j] = BMODE_GAIN_MIN;
  bmode_data_detector(BMODE_SLOPE_MAX, BMODE_FLOOR_MAX, gain);
  bmode_data_line("v at its lowest", line, bytes, words);
  count = 0;
  foreach (bytes[n]) if (bytes[n] != 0) count++;
  check(bytes.size() == LINE_MAX / 2 && count == 0, $sformatf(
        "v at its lowest: %0d of %0d bytes not 0", count, bytes.size()));
  count = 0;
  for (int c = 0; c < words.size() / 2; c++)
    if (words[2*c] * words[2*c] + words[2*c+1] * words[2*c+1] == 1) count++;
  check(count > 0, "v at its lowest: no pair of p = 1");

  // F = 0 on segment points at e = 8 and e = 16
  for (int i = 0; i < LOG_SEGMENTS; i++) begin
    if (!bmode_data_squares(LOG_SEGMENTS + i)) continue;
    targets.push_back(bmode_data_boundary((i % 2) ? 8 : 16, i));
  end
  bmode_data_targets("F = 0", targets, 1, 0);
endtask

// ---------------------------------------------------------------------------
// Zero power
// ---------------------------------------------------------------------------
// Blocks of p = 0 between blocks of p = 1 at D = 2 and 8. With A = 4,095,
// F = 0 and G = 32,767 a pair of p = 1 gives 255 and a pair of p = 0 gives
// 0, and the edges of the blocks put the two side by side.
task automatic test_bmode_data_zero_power();
  int decims[2] = '{DECIM_2, DECIM_8};
  foreach (decims[d]) begin
    int factor = 2 << decims[d];
    int cells = LINE_MAX / factor;
    string what = $sformatf("zero power, D = %0d", factor);
    int gain[GAIN_POINTS];
    int sum_i, sum_q;
    int zero = 0;
    int one = 0;
    int beside = 0;
    int wrong = 0;
    tb_line line;
    int bytes[];
    longint words[];
    bmode_data_chain(LINE_MAX, decims[d], 1, BMODE_DATA_QUARTER);
    bmode_data_tables(factor);
    for (int b = 1; b < BMODE_DATA_TARGETS; b += 2) begin
      check(bmode_data_find(1, 2, b % 4 == 3, sum_i, sum_q), $sformatf(
            "%s: no pair reaches p = 1", what));
      bmode_data_block(b, sum_i, sum_q);
    end
    foreach (gain[j]) gain[j] = BMODE_GAIN_MAX;
    bmode_data_detector(BMODE_SLOPE_MAX, 0, gain);
    bmode_data_line(what, line, bytes, words);
    if (line == null || words.size() != 2 * cells) continue;
    bmode_data_forward_check(what, line.cfg, words);
    for (int c = 0; c < cells; c++) begin
      longint power = words[2*c] * words[2*c] + words[2*c+1] * words[2*c+1];
      longint next = (c + 1 < cells) ?
          words[2*c+2] * words[2*c+2] + words[2*c+3] * words[2*c+3] : -1;
      if (power == 0) zero++;
      if (power == 1) one++;
      if ((power == 0 && next == 1) || (power == 1 && next == 0)) beside++;
      if (bytes[c] != ((power == 0) ? 0 : RULE_BYTE_MAX)) wrong++;
    end
    check(zero >= cells / 4 && one >= cells / 8 && beside >= 8 && wrong == 0, $sformatf(
          "%s: %0d pairs of p = 0, %0d of p = 1, %0d side by side, %0d bytes not 0 for p = 0 and 255 otherwise",
          what, zero, one, beside, wrong));
  end
endtask

// ---------------------------------------------------------------------------
// Full scale
// ---------------------------------------------------------------------------
// Pair centred on the given depth inside a line whose samples repeat the
// four values given, at the quarter-rate NCO
function automatic void bmode_data_periodic(longint pattern[4], int factor, int centre,
                                            output longint i_value, output longint q_value);
  int half = 4 * factor - 1;
  longint sum_i = 0;
  longint sum_q = 0;
  for (int t = -half; t <= half; t++) begin
    int u = (((centre + t) % 4) + 4) % 4;
    longint tap = model.filter_tap(factor, t + half);
    sum_i += tap * bmode_data_mix(pattern[u], bmode_data_cos[u*NCO_STEPS/4]);
    sum_q += tap * bmode_data_mix(-pattern[u], bmode_data_sin[u*NCO_STEPS/4]);
  end
  i_value = sat((sum_i + (1 << (IQ_SHIFT - 1))) >>> IQ_SHIFT, BEAM_W);
  q_value = sat((sum_q + (1 << (IQ_SHIFT - 1))) >>> IQ_SHIFT, BEAM_W);
endfunction

// Every ring at -2,048 through taps that saturate the FIR, and an inverted
// pair whose sum saturates the line buffer. The NCO at 0 leaves Q at 0 and
// the filter's overshoot at the line's ends carries I to -131,072, so
// p = 2^34 appears, and v reaches 34,816 + 32,767 - F.
// At the quarter-rate NCO every ring plays (-2,048, 0, 2,047, 0), because
// +2,048 is outside the ADC range. The two-tap FIR gives (s, -s, -s, s) and
// the pair sum drives every line sample to -131,072 or 131,071, the largest
// pairs with both parts set. The lower positive level is lost in that
// saturation, so the corner is the same as for +2,048.
task automatic test_bmode_data_full_scale();
  int settings[4][2] = '{'{BMODE_SLOPE_MAX, 0}, '{1, 0}, '{BMODE_SLOPE_MAX, BMODE_FLOOR_MAX},
                         '{818, 40000}};
  int ncos[2] = '{0, BMODE_DATA_QUARTER};
  longint top = longint'(1) << (POWER_W - 2);
  longint low = -(longint'(1) << (BEAM_W - 1));
  longint high = (longint'(1) << (BEAM_W - 1)) - 1;
  longint corner[4] = '{low, high, high, low};
  foreach (ncos[n]) begin
    bmode_data_chain(LINE_MAX, DECIM_2, 1, ncos[n], 1);
    bmode_data_bank(BMODE_DATA_FIR_MAX, BMODE_DATA_FIR_MAX);
    for (int k = 0; k < LINE_MAX; k++)
      bmode_data_sums[k+BMODE_DATA_PREROLL] = (ncos[n] == 0 || k % 4 == 0) ?
          BMODE_DATA_ADC_MIN * bmode_data_rings : (k % 4 == 2) ?
          BMODE_DATA_ADC_MAX * bmode_data_rings : 0;
    foreach (settings[s]) begin
      string what = $sformatf("full scale, NCO 0x%04h, A %0d, F %0d", ncos[n], settings[s][0],
                              settings[s][1]);
      int gain[GAIN_POINTS];
      int largest = 0;
      int at_top = 0;
      int shown = 0;
      int interior = 0;
      int cornered = 0;
      tb_line line;
      int bytes[];
      longint words[];
      logic [AXIS_W-1:0] trailer;
      int index;
      foreach (gain[j]) gain[j] = BMODE_GAIN_MAX - ((s == 2) ? 48 * (j % 2) : 0);
      bmode_data_detector(settings[s][0], settings[s][1], gain);
      bmode_data_line(what, line, bytes, words);
      if (line == null || words.size() != LINE_MAX) continue;
      bmode_data_forward_check(what, line.cfg, words);
      index = bmode_pin_find(line.number);
      trailer = bmode_pin_records[index][bmode_pin_records[index].size()-1];
      check(trailer[9] == 1'b1 && trailer[7:0] == 8'h00, $sformatf(
            "%s: trailer 0x%016h, expected the saturation flag and no overrange", what, trailer));
      for (int c = 0; c < LINE_MAX / 2; c++) begin
        longint power = words[2*c] * words[2*c] + words[2*c+1] * words[2*c+1];
        if (power > ((ncos[n] == 0) ? top / 2 : top / 4)) largest++;
        if (bytes[c] > 0 && bytes[c] < RULE_BYTE_MAX) shown++;
        if (power == top) begin
          at_top++;
          if (s == 0)
            check(bytes[c] == RULE_BYTE_MAX, $sformatf("%s: byte %0d at p = 2^34", what, bytes[c]));
          if (s == 1) check(bytes[c] == 1, $sformatf("%s: byte %0d at v = 67,583", what, bytes[c]));
        end

        // pairs whose filter sees the line inside, except its last sample
        if (ncos[n] != 0 && 2 * c >= 7 && 2 * c + 7 < LINE_MAX - 1) begin
          longint i_value, q_value;
          bmode_data_periodic(corner, 2, 2 * c, i_value, q_value);
          interior++;
          if (words[2*c] == i_value && words[2*c+1] == q_value) cornered++;
          else if (interior - cornered <= 4)
            check(0, $sformatf("%s: pair %0d is (%0d, %0d), the saturated line gives (%0d, %0d)",
                               what, c, words[2*c], words[2*c+1], i_value, q_value));
        end
      end
      check(largest >= LINE_MAX / 4, $sformatf("%s: %0d pairs above 2^%0d", what, largest,
                                                (ncos[n] == 0) ? 33 : 32));
      if (s == 2)
        check(shown >= LINE_MAX / 4, $sformatf("%s: %0d bytes inside the displayed range", what,
                                               shown));
      if (ncos[n] == 0)
        check(at_top > 0, $sformatf("%s: no pair at p = 2^34 (I = -131,072, Q = 0)", what));
      else
        check(interior > LINE_MAX / 4 && cornered == interior, $sformatf(
              "%s: %0d of %0d interior pairs at the saturated line's pair", what, cornered,
              interior));
    end
  end
endtask

// ---------------------------------------------------------------------------
// Zones
// ---------------------------------------------------------------------------
// Four plain zones with crossfades, whose identical firings leave the
// planned pairs unchanged, then coded, paired and inverted zones with a
// plain one, then an inverted and a coded zone. Each set runs without the
// flag and with it, and the bytes follow from the words of the line
// without the flag.
task automatic test_bmode_data_zones();
  int sets[3][ZONES] = '{
      '{KIND_PLAIN, KIND_PLAIN, KIND_PLAIN, KIND_PLAIN},
      '{KIND_CODED, KIND_PAIRED, KIND_INVERTED, KIND_PLAIN},
      '{KIND_INVERTED, KIND_CODED, -1, -1}
  };
  int starts[ZONES] = '{0, 256, 512, 768};
  int blends[ZONES] = '{0, 128, 100, 64};
  int samples = 1024;
  foreach (sets[s]) begin
    int decim = (s == 0) ? DECIM_2 : (s == 1) ? DECIM_4 : DECIM_8;
    int factor = 2 << decim;
    int cells = samples / factor;
    int mask = 0;
    int order[ZONES] = '{0, 1, 2, 3};
    int slope = 700;
    string what;
    int gain[GAIN_POINTS];
    int floor_level, sum_i, sum_q, same;
    tb_line line;
    int bytes[], unused[];
    longint words[], plain[];
    bmode_data_chain(samples, decim, 1, BMODE_DATA_QUARTER);
    bmode_data_tables(factor);
    if (s > 0) invert_shuffle(order, ZONES);
    for (int k = 0; k < ZONES; k++) begin
      int zone = order[k];
      if (sets[s][k] < 0) continue;
      mask |= 1 << zone;
    end
    begin
      int position = 0;
      for (int zone = 0; zone < ZONES; zone++) begin
        int kind = -1;
        if (!mask[zone]) continue;
        for (int k = 0; k < ZONES; k++) if (order[k] == zone) kind = sets[s][k];
        bmode_data_zone(zone, starts[position], blends[position]);
        if (kind == KIND_CODED || kind == KIND_PAIRED) random_code_zone(zone, kind == KIND_PAIRED);
        if (kind == KIND_INVERTED) u_apb.bf_invert(zone, 1);
        position++;
      end
    end
    u_apb.bf_line(samples, mask, 0, 0, 0, MODE_IQ, decim, BMODE_DATA_QUARTER);
    what = $sformatf("zones 0x%0h, D = %0d", mask, factor);
    for (int b = 0; b < samples / BMODE_DATA_BLOCK; b++) begin
      longint low = longint'(1) << (12 + 3 * b);
      check(bmode_data_find(low, low + 1, b % 2, sum_i, sum_q), $sformatf(
            "%s: no pair reaches %0d", what, low));
      bmode_data_block(b, sum_i, sum_q);
    end

    // without the flag, then with it
    bmode_fields(0, 0, 0);
    bmode_data_line($sformatf("%s, without the flag", what), line, unused, plain);
    if (line == null || plain.size() != 2 * cells) continue;
    if (s == 0) bmode_data_forward_check(what, line.cfg, plain);
    bmode_random_gain(gain, 2000);
    floor_level = bmode_centre_floor(bmode_median_lambda(cells, plain), bmode_gain_centre(gain),
                                     slope);
    bmode_data_detector(slope, floor_level, gain);
    bmode_data_line(what, line, bytes, words);
    if (line == null || words.size() != plain.size()) continue;
    same = 0;
    foreach (plain[n]) if (plain[n] == words[n]) same++;
    check(same == plain.size(), $sformatf(
          "%s: %0d of %0d words of the model's B-mode line equal the line without the flag",
          what, same, plain.size()));
    bmode_data_compare($sformatf("%s, from the words without the flag", what), line.cfg, plain,
                       bytes);
    check(line.cfg.coded_mask() != 0 || s == 0, $sformatf("%s: no coded zone", what));
    check(line.cfg.inverted_mask() != 0 || s == 0, $sformatf("%s: no inverted zone", what));
  end
endtask

// ---------------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------------
`TB_TEST("bmode_data_log_segments", test_bmode_data_log_segments())
`TB_TEST("bmode_data_log_halves", test_bmode_data_log_halves())
`TB_TEST("bmode_data_gain_halves", test_bmode_data_gain_halves())
`TB_TEST("bmode_data_gain_table", test_bmode_data_gain_table())
`TB_TEST("bmode_data_slope_floor", test_bmode_data_slope_floor())
`TB_TEST("bmode_data_zero_power", test_bmode_data_zero_power())
`TB_TEST("bmode_data_full_scale", test_bmode_data_full_scale())
`TB_TEST("bmode_data_zones", test_bmode_data_zones())

function automatic bit known_bmode_data_test(string name);
  string names[] = '{
      "bmode_data_log_segments",
      "bmode_data_log_halves",
      "bmode_data_gain_halves",
      "bmode_data_gain_table",
      "bmode_data_slope_floor",
      "bmode_data_zero_power",
      "bmode_data_full_scale",
      "bmode_data_zones"
  };
  foreach (names[i]) if (names[i] == name) return 1;
  return 0;
endfunction

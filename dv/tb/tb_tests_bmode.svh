// =============================================================================
// tb_tests_bmode.svh : top-level tests of B-mode lines
// =============================================================================

// ---------------------------------------------------------------------------
// Detector rule
// ---------------------------------------------------------------------------
localparam int BMODE_FLAG_BIT = 13;
localparam int RULE_BYTE_MAX = (1 << BYTE_W) - 1;
localparam int BMODE_SLOPE_MAX = (1 << BMODE_SLOPE_W) - 1;
localparam int BMODE_FLOOR_MAX = (1 << BMODE_FLOOR_W) - 1;
localparam int BMODE_GAIN_MAX = (1 << (GAIN_W - 1)) - 1;
localparam int BMODE_GAIN_MIN = -(1 << (GAIN_W - 1));
localparam int BMODE_SEGMENT = 1 << GAIN_SEG_SHIFT;
localparam int RULE_SEGMENT_BITS = $clog2(LOG_SEGMENTS);
localparam int RECORD_BEAT_BYTES = AXIS_W / BYTE_W;
localparam int BMODE_PRODUCT_SHIFT = 16;
localparam int BMODE_PHASE_BYTES = 2;
localparam logic [31:0] BMODE_REG_BITS = (32'(BMODE_SLOPE_MAX) << BMODE_SLOPE) |
    (32'(BMODE_FLOOR_MAX) << BMODE_FLOOR);
localparam logic [31:0] BMODE_GAIN_BITS = (32'h1 << GAIN_W) - 1;

// The DC level of the level lines is turned slowly by the NCO, so both parts
// of a pair carry it and the IQ filter passes it whole.
localparam int BMODE_SLOW_NCO = 16'h0100;

// Logarithm table of the Alaotra-BF Interface Specification, section 4.21
localparam int BMODE_LOG_TABLE[LOG_SEGMENTS+1] = '{
    0, 45, 90, 132, 174, 214, 254, 292, 330, 366, 402, 436, 470, 504, 536, 568, 599,
    629, 659, 689, 717, 745, 773, 800, 827, 853, 879, 904, 929, 953, 977, 1001, 1024
};

// the table against its definition, round(1024 log2(1 + i / 32))
function automatic void bmode_table_check();
  foreach (BMODE_LOG_TABLE[i]) begin
    real exact = 1024.0 * $ln(1.0 + real'(i) / real'(LOG_SEGMENTS)) / $ln(2.0);
    check(BMODE_LOG_TABLE[i] == int'($floor(exact + 0.5)), $sformatf(
          "log table entry %0d is %0d, its definition gives %0.3f", i, BMODE_LOG_TABLE[i], exact));
  end
endfunction

function automatic longint bmode_rule_lambda(longint power);
  int lead = 0;
  int segment, offset;
  longint mantissa, low, high;
  for (int b = 0; b < POWER_W; b++) if (power[b]) lead = b;
  mantissa = power << (POWER_W - 1 - lead);
  segment  = int'(mantissa[POWER_W-2-:RULE_SEGMENT_BITS]);
  offset   = int'(mantissa[POWER_W-2-RULE_SEGMENT_BITS-:LOG_FRAC_W]);
  low      = BMODE_LOG_TABLE[segment];
  high     = BMODE_LOG_TABLE[segment+1];
  return (longint'(lead) << LOG_FRAC_W) + low +
      (((high - low) * offset + (longint'(1) << (LOG_FRAC_W - 1))) >>> LOG_FRAC_W);
endfunction

function automatic longint bmode_rule_gain(int gain[GAIN_POINTS], int depth);
  int point = depth >> GAIN_SEG_SHIFT;
  int rest = depth % BMODE_SEGMENT;
  longint step = longint'(gain[point+1]) - longint'(gain[point]);
  return longint'(gain[point]) + ((step * rest + BMODE_SEGMENT / 2) >>> GAIN_SEG_SHIFT);
endfunction

// (A v + 2^15) >> 16 before the clamp
function automatic longint bmode_rule_raw(longint power, longint gain_value, int slope,
                                          int floor_level);
  longint level = bmode_rule_lambda(power) + gain_value - longint'(floor_level);
  return (longint'(slope) * level + (longint'(1) << (BMODE_PRODUCT_SHIFT - 1))) >>>
      BMODE_PRODUCT_SHIFT;
endfunction

function automatic int bmode_rule_clamp(longint power, longint raw);
  if (power == 0 || raw < 0) return 0;
  if (raw > RULE_BYTE_MAX) return RULE_BYTE_MAX;
  return int'(raw);
endfunction

function automatic longint bmode_power(longint words[], int pair);
  return words[2*pair] * words[2*pair] + words[2*pair+1] * words[2*pair+1];
endfunction

function automatic int bmode_rule_pair(longint words[], int pair, int depth, int slope,
                                       int floor_level, int gain[GAIN_POINTS]);
  longint power = bmode_power(words, pair);
  return bmode_rule_clamp(power, bmode_rule_raw(power, bmode_rule_gain(gain, depth), slope,
                                                floor_level));
endfunction

// Bytes of a B-mode record from the payload words of the same line without
// the flag, the phase words of a compound line low byte first
function automatic void bmode_rule_bytes(tb_config cfg, longint words[], int slope,
                                         int floor_level, int gain[GAIN_POINTS],
                                         output int bytes[]);
  int cells = cfg.cells();
  int phases = cfg.compound ? cfg.ensemble - 1 : 0;
  bytes = new[0];
  if (words.size() != 2 * cells + phases) return;
  bytes = new[cells + BMODE_PHASE_BYTES * phases];
  for (int c = 0; c < cells; c++)
    bytes[c] = bmode_rule_pair(words, c, c * cfg.factor(), slope, floor_level, gain);
  for (int m = 0; m < phases; m++) begin
    longint theta = words[2*cells+m];
    bytes[cells+BMODE_PHASE_BYTES*m]   = int'(theta & RULE_BYTE_MAX);
    bytes[cells+BMODE_PHASE_BYTES*m+1] = int'((theta >> BYTE_W) & RULE_BYTE_MAX);
  end
endfunction

// Every byte of a B-mode record against the rule applied to the pairs of the
// same line without the flag. The model's own byte function is held to the
// rule on the same pairs.
function automatic int bmode_compare(string what, tb_line line, longint words[], int seen[],
                                     int slope, int floor_level, int gain[GAIN_POINTS]);
  tb_config cfg = line.cfg;
  int expected[];
  int wrong = 0;
  int model_wrong = 0;
  bmode_rule_bytes(cfg, words, slope, floor_level, gain, expected);
  if (expected.size() == 0 || seen.size() != expected.size()) begin
    check(0, $sformatf("%s: line %0d has %0d bytes, the rule gives %0d from %0d words", what,
                       line.number, seen.size(), expected.size(), words.size()));
    return -1;
  end
  foreach (expected[n]) begin
    if (n < cfg.cells() &&
        int'(bmode_byte(words[2*n], words[2*n+1], n * cfg.factor(), cfg)) != expected[n])
      model_wrong++;
    if (seen[n] == expected[n]) continue;
    wrong++;
    if (wrong > 4) continue;
    if (n < cfg.cells()) begin
      longint power = bmode_power(words, n);
      int depth = n * cfg.factor();
      check(0, $sformatf(
            "%s: line %0d pair %0d (depth %0d, I %0d, Q %0d, p %0d, lambda %0d, model %0d, G %0d): byte %0d, expected %0d",
            what, line.number, n, depth, words[2*n], words[2*n+1], power,
            bmode_rule_lambda(power), bmode_lambda(power), bmode_rule_gain(gain, depth), seen[n],
            expected[n]));
    end else
      check(0, $sformatf("%s: line %0d phase byte %0d (Theta %0d): %0d, expected %0d", what,
                         line.number, n - cfg.cells(), (n - cfg.cells()) / BMODE_PHASE_BYTES + 1,
                         seen[n], expected[n]));
  end
  check(wrong == 0, $sformatf("%s: line %0d, %0d of %0d bytes differ from the rule", what,
                              line.number, wrong, expected.size()));
  check(model_wrong == 0, $sformatf(
        "%s: the model's byte differs from the rule on %0d of %0d pairs", what, model_wrong,
        cfg.cells()));
  return wrong;
endfunction

// ---------------------------------------------------------------------------
// Records at the pins
// ---------------------------------------------------------------------------
typedef logic [AXIS_W-1:0] bmode_beat_t;
typedef bmode_beat_t bmode_record_t[$];

bmode_record_t bmode_pin_records[$];
bmode_record_t bmode_pin_partial;

always @(negedge clk) begin
  if (rst_n !== 1'b1) bmode_pin_partial.delete();
  else if (tvalid === 1'b1 && tready === 1'b1) begin
    bmode_pin_partial.push_back(tdata);
    if (tlast === 1'b1) begin
      bmode_pin_records.push_back(bmode_pin_partial);
      bmode_pin_partial.delete();
    end
  end
end

function automatic void bmode_pin_clear();
  bmode_pin_records.delete();
endfunction

// latest record of a line number, or -1
function automatic int bmode_pin_find(int number);
  for (int i = bmode_pin_records.size() - 1; i >= 0; i--)
    if (bmode_pin_records[i].size() > 0 && bmode_pin_records[i][0][63:32] == 32'(number)) return i;
  return -1;
endfunction

// payload count field: bytes of a B-mode line, words of any other
function automatic int bmode_count(tb_config cfg);
  int cells = cfg.samples / (2 << cfg.decim);
  if (cfg.bmode) return cfg.compound ? cells + BMODE_PHASE_BYTES * (cfg.ensemble - 1) : cells;
  if (cfg.doppler) return DOP_WORDS * cells / (1 << cfg.gate);
  if (cfg.compound) return 2 * cells + cfg.ensemble - 1;
  return (cfg.mode == MODE_IQ) ? 2 * cells : cfg.samples;
endfunction

function automatic int bmode_payload_beats(tb_config cfg);
  int bits = (cfg.bmode ? BYTE_W : PAYLOAD_W) * bmode_count(cfg);
  return (bits + AXIS_W - 1) / AXIS_W;
endfunction

// Length, header, beat 1, trailer and padding of the record of a fired line,
// from its own bits. Returns the record's index, or -1.
function automatic int bmode_check_record(string what, tb_line line);
  tb_config cfg = line.cfg;
  int i = bmode_pin_find(line.number);
  int count = line.dropped ? 0 : bmode_count(cfg);
  int payload = line.dropped ? 0 : bmode_payload_beats(cfg);
  int beats = line.dropped ? RECORD_HDR : RECORD_HDR + payload + 1;
  bmode_record_t record;
  logic [AXIS_W-1:0] head, place, tail;
  logic [7:0] top;
  int padding = 0;
  if (i < 0) begin
    check(0, $sformatf("%s: no record of line %0d at the pins", what, line.number));
    return -1;
  end
  record = bmode_pin_records[i];
  check(record.size() == beats, $sformatf(
        "%s: line %0d (%s, B-mode %0b, %0d %s) has %0d beats, expected %0d", what, line.number,
        line.dropped ? "drop" : "line", cfg.bmode, count, cfg.bmode ? "bytes" : "words",
        record.size(), beats));
  head = record[0];
  check(head[3:0] == (line.dropped ? 4'(REC_DROP) : 4'(REC_LINE)) && head[4] == cfg.mode[0] &&
          head[5] == cfg.doppler && head[6] == cfg.sta && head[7] == cfg.compound &&
          head[11:8] == 4'(cfg.zone_mask) && head[12] == line.reverse &&
          head[BMODE_FLAG_BIT] == cfg.bmode && head[15:14] == 2'b00 && head[31:16] == 16'(count),
        $sformatf("%s: line %0d header 0x%016h (B-mode %0b, STA %0b, compound %0b, count %0d)",
                  what, line.number, head, cfg.bmode, cfg.sta, cfg.compound, count));
  if (record.size() < RECORD_HDR) return i;
  place = record[1];
  top = cfg.sta ? 8'(cfg.sta_mask & ((1 << NUM_RINGS) - 1)) :
      cfg.compound ? 8'(cfg.ensemble) : {8{line.position[POS_W-1]}};
  check(place[23:0] == 24'(line.position) && place[31:24] == top, $sformatf(
        "%s: line %0d beat 1 0x%016h, expected position 0x%06h and bits 31:24 0x%02h", what,
        line.number, place, 24'(line.position), top));
  if (line.dropped || record.size() != beats) return i;
  tail = record[beats-1];
  check(tail[15:11] == 5'b0 && tail[19:16] == 4'(cfg.coded_mask()) &&
          tail[23:20] == 4'(cfg.paired_mask()) && tail[27:24] == 4'(cfg.inverted_mask()) &&
          tail[31:28] == 4'b0 && tail[63:32] == 32'(line.number),
        $sformatf("%s: line %0d trailer 0x%016h", what, line.number, tail));
  if (cfg.bmode) begin
    for (int n = count; n < RECORD_BEAT_BYTES * payload; n++)
      if (record[RECORD_HDR+n/RECORD_BEAT_BYTES][BYTE_W*(n%RECORD_BEAT_BYTES)+:BYTE_W] != 0)
        padding++;
    check(padding == 0, $sformatf(
          "%s: line %0d has %0d padding bytes set after its %0d bytes", what, line.number, padding,
          count));
  end
  return i;
endfunction

function automatic void bmode_record_bytes(int index, int count, output int bytes[]);
  bmode_record_t record = bmode_pin_records[index];
  bytes = new[count];
  foreach (bytes[n]) begin
    int beat = RECORD_HDR + n / RECORD_BEAT_BYTES;
    bytes[n] = (beat < record.size()) ? int'(record[beat][BYTE_W*(n%RECORD_BEAT_BYTES)+:BYTE_W]) :
        -1;
  end
endfunction

function automatic void bmode_record_words(int index, int count, output longint words[]);
  bmode_record_t record = bmode_pin_records[index];
  payload_words(record, count, words);
endfunction

// ---------------------------------------------------------------------------
// Registers
// ---------------------------------------------------------------------------
function automatic logic [31:0] bmode_word(int slope, int floor_level);
  return (32'(slope & BMODE_SLOPE_MAX) << BMODE_SLOPE) |
      (32'(floor_level & BMODE_FLOOR_MAX) << BMODE_FLOOR);
endfunction

task automatic bmode_write(logic [APB_ADDR_W-1:0] address, logic [31:0] value);
  u_apb.write(address, value);
  check(u_apb.shadow.register_write(address, value), $sformatf(
        "the model takes no write to 0x%04h", address));
endtask

// LINE_MODE keeps the shadow's other fields, so call this after bf_line
task automatic bmode_fields(int slope, int floor_level, bit enable = 1);
  logic [31:0] mode_word = u_apb.shadow.line_mode_word();
  mode_word[BMODE_BIT] = enable;
  bmode_write(REG_LINE_MODE, mode_word);
  bmode_write(REG_BMODE, bmode_word(slope, floor_level));
  check(u_apb.shadow.bmode == enable && u_apb.shadow.bmode_slope == (slope & BMODE_SLOPE_MAX) &&
          u_apb.shadow.bmode_floor == (floor_level & BMODE_FLOOR_MAX) &&
          u_apb.shadow.line_mode_word() == mode_word,
        $sformatf("model shadow B-mode %0b, A %0d, F %0d, LINE_MODE 0x%08h after writing %0b, %0d, %0d",
                  u_apb.shadow.bmode, u_apb.shadow.bmode_slope, u_apb.shadow.bmode_floor,
                  u_apb.shadow.line_mode_word(), enable, slope, floor_level));
endtask

task automatic bmode_gains(int gain[GAIN_POINTS]);
  for (int j = 0; j < GAIN_POINTS; j++) begin
    bmode_write(TBL_GAIN + 16'(4 * j), 32'(gain[j]) & BMODE_GAIN_BITS);
    check(u_apb.shadow.gain[j] == gain[j], $sformatf(
          "model shadow g_%0d is %0d after writing %0d", j, u_apb.shadow.gain[j], gain[j]));
  end
endtask

// Random table within +-spread whose every step is at least min_step, up or down
function automatic void bmode_random_gain(output int gain[GAIN_POINTS], input int spread,
                                          input int min_step = 0);
  gain[0] = $urandom_range(2 * spread) - spread;
  for (int j = 1; j < GAIN_POINTS; j++) begin
    int value;
    do value = $urandom_range(2 * spread) - spread;
    while ((value - gain[j-1] < min_step) && (gain[j-1] - value < min_step));
    gain[j] = value;
  end
endfunction

function automatic int bmode_gain_centre(int gain[GAIN_POINTS]);
  longint total = 0;
  foreach (gain[j]) total += gain[j];
  return int'(total / GAIN_POINTS);
endfunction

function automatic int bmode_median_lambda(int cells, longint words[]);
  longint values[$];
  for (int c = 0; c < cells && 2 * c + 1 < words.size(); c++) begin
    longint power = bmode_power(words, c);
    if (power > 0) values.push_back(bmode_rule_lambda(power));
  end
  if (values.size() == 0) return 0;
  values.sort();
  return int'(values[values.size()/2]);
endfunction

// displayed range in units of lambda, 255 x 2^16 / A
function automatic int bmode_span(int slope);
  return (slope > 0) ? int'((longint'(RULE_BYTE_MAX) << BMODE_PRODUCT_SHIFT) / slope) : 0;
endfunction

// F that puts the median pair in the middle of the displayed range
function automatic int bmode_centre_floor(int median, int gain_centre, int slope);
  longint value = longint'(median) + gain_centre - bmode_span(slope) / 2;
  if (value < 0) return 0;
  if (value > BMODE_FLOOR_MAX) return BMODE_FLOOR_MAX;
  return int'(value);
endfunction

// ---------------------------------------------------------------------------
// Sources and sets
// ---------------------------------------------------------------------------
// Scatterers over about 40 dB and no noise, so every line of one set, and
// every look of a still set, acquires the same samples
task automatic bmode_speckle(int samples, int count);
  int spacing = (samples - 16) / count;
  u_front_end.random_data    = 0;
  u_front_end.noise          = 0.0;
  u_front_end.tone_amplitude = 0.0;
  echo_transmit              = 0;
  clear_scatterers();
  for (int i = 0; i < count; i++)
    add_scatterer(real'(8 + spacing * i + $urandom_range(spacing - 1)) +
                  real'($urandom_range(15)) / 16.0,
                  10.0 * (10.0 ** (real'($urandom_range(200)) / 100.0)));
endtask

// DC level on every ring, which every line acquires alike
task automatic bmode_dc_level(real amplitude);
  u_front_end.random_data    = 0;
  u_front_end.noise          = 0.0;
  echo_transmit              = 0;
  clear_scatterers();
  u_front_end.tone_freq      = 0.0;
  u_front_end.tone_amplitude = amplitude;
  foreach (u_front_end.tone_phase[r]) u_front_end.tone_phase[r] = -DOPPLER_PI / 2.0;
endtask

// Zone 0 alone over a DC level. With ramps, ring r > 0 joins at depth
// r N / R over N / R samples, so the level grows along the line and the pairs
// spread over about 20 log10 R dB.
task automatic bmode_level_line(int samples, int decim, real amplitude, bit ramps);
  load_banks(0);
  load_patterns();
  for (int r = 0; r < NUM_RINGS; r++) begin
    longint rho_sq = (r == 0) ? 0 : RHO_SQ_MIN + longint'($urandom_range(RHO_SQ_MIN));
    longint sag = (r == 0) ? 0 : longint'($urandom_range(800)) - 400;
    bit joins = ramps && r > 0;
    u_apb.bf_ring(r, rho_sq, sag, joins ? r * samples / NUM_RINGS : 0,
                  joins ? samples / NUM_RINGS : 0);
  end
  random_deskew();
  quiet_zone(0, 0, 0, $urandom_range(40), 0);
  u_apb.bf_line(samples, 4'b0001, 0, $urandom_range(8), 0, MODE_IQ, decim, BMODE_SLOW_NCO);
  scan_table(8, 4, 32, 0);
  set_reverse_distance(3);
  bmode_dc_level(amplitude);
endtask

// IQ line of random uncoded zones
task automatic bmode_zoned_line(int samples, int zone_count, int decim);
  int mask;
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  random_zones(samples, zone_count, mask);
  u_apb.bf_line(samples, mask, 0, $urandom_range(8), $urandom_range(12), MODE_IQ, decim,
                $urandom_range(16'hFFFF));
  scan_table(8, 4, 32, 0);
  set_reverse_distance(3);
endtask

// ---------------------------------------------------------------------------
// Lines with and without the flag
// ---------------------------------------------------------------------------
// One line of the active set with its record checked from the pins: the
// bytes of a B-mode record, the words of any other
task automatic bmode_line(string what, output tb_line line, output int bytes[],
                          output longint words[], output int index);
  int first = fired_log.size();
  line  = null;
  bytes = new[0];
  words = new[0];
  index = -1;
  code_lines(1);
  if (fired_log.size() != first + 1) begin
    check(0, $sformatf("%s: %0d lines fired, expected 1", what, fired_log.size() - first));
    return;
  end
  line  = fired_log[first];
  index = bmode_check_record(what, line);
  if (index < 0 || line.dropped) return;
  if (line.cfg.bmode) bmode_record_bytes(index, bmode_count(line.cfg), bytes);
  else bmode_record_words(index, bmode_count(line.cfg), words);
endtask

// the shadow set with the flag cleared, committed, and one line of it
task automatic bmode_plain(string what, output longint words[]);
  tb_line line;
  int bytes[];
  int index;
  bmode_fields(u_apb.shadow.bmode_slope, u_apb.shadow.bmode_floor, 0);
  commit_now();
  bmode_line($sformatf("%s, without the flag", what), line, bytes, words, index);
  check(words.size() > 0, $sformatf("%s: no words from the line without the flag", what));
endtask

// the shadow set with the flag and the given detector fields, and one line
task automatic bmode_detect(string what, int slope, int floor_level, int gain[GAIN_POINTS],
                            output tb_line line, output int bytes[]);
  longint words[];
  int index;
  bmode_gains(gain);
  bmode_fields(slope, floor_level);
  commit_now();
  bmode_line(what, line, bytes, words, index);
  check(line != null && bytes.size() == bmode_count(line.cfg), $sformatf(
        "%s: %0d bytes from the B-mode line", what, bytes.size()));
endtask

// a B-mode line of the fields given and its bytes against the rule
task automatic bmode_detect_compare(string what, longint words[], int slope, int floor_level,
                                    int gain[GAIN_POINTS], output int bytes[]);
  tb_line line;
  bmode_detect(what, slope, floor_level, gain, line, bytes);
  if (line != null) void'(bmode_compare(what, line, words, bytes, slope, floor_level, gain));
endtask

// pairs with p > 0 whose byte is clamped low, clamped high or in between
function automatic void bmode_clamps(tb_config cfg, longint words[], int slope, int floor_level,
                                     int gain[GAIN_POINTS], output int low, output int high,
                                     output int middle);
  low    = 0;
  high   = 0;
  middle = 0;
  for (int c = 0; c < cfg.cells(); c++) begin
    longint power = bmode_power(words, c);
    longint raw = bmode_rule_raw(power, bmode_rule_gain(gain, c * cfg.factor()), slope,
                                 floor_level);
    if (power == 0) continue;
    if (raw < 0) low++;
    else if (raw > RULE_BYTE_MAX) high++;
    else middle++;
  end
endfunction

// ---------------------------------------------------------------------------
// Decimation and record size
// ---------------------------------------------------------------------------
// D = 2 runs a full line over a level that the ring ramps spread, D = 4 and
// 8 speckle over random zones. Each B-mode line is repeated, and must repeat
// its bytes.
task automatic test_bmode_decim();
  int decims[3] = '{DECIM_2, DECIM_4, DECIM_8};
  bmode_table_check();
  foreach (decims[d]) begin
    int factor = 2 << decims[d];
    int samples = (decims[d] == DECIM_2) ? LINE_MAX : random_samples(512, 1024);
    int cells = samples / factor;
    int slope = 500 + $urandom_range(700);
    string what = $sformatf("D = %0d, N = %0d", factor, samples);
    int gain[GAIN_POINTS];
    int middle[2] = '{0, 0};
    int floor_level, index, repeated;
    longint words[], unused[];
    int bytes[], again[];
    tb_line line, next;
    if (decims[d] == DECIM_2) bmode_level_line(samples, decims[d], 900.0, 1);
    else begin
      bmode_zoned_line(samples, $urandom_range(2, 1), decims[d]);
      bmode_speckle(samples, samples / 12);
    end
    bmode_plain(what, words);
    bmode_random_gain(gain, 2500);
    floor_level = bmode_centre_floor(bmode_median_lambda(cells, words), bmode_gain_centre(gain),
                                     slope);
    bmode_detect(what, slope, floor_level, gain, line, bytes);
    if (line == null || bytes.size() != cells) continue;
    void'(bmode_compare(what, line, words, bytes, slope, floor_level, gain));
    index = bmode_pin_find(line.number);
    check(bmode_pin_records[index].size() == RECORD_HDR + (cells + RECORD_BEAT_BYTES - 1) /
            RECORD_BEAT_BYTES + 1 && bmode_pin_records[index][0][BMODE_FLAG_BIT] &&
            bmode_pin_records[index][0][31:16] == 16'(cells),
          $sformatf("%s: record of %0d beats, header 0x%016h, for %0d bytes", what,
                    bmode_pin_records[index].size(), bmode_pin_records[index][0], cells));

    // even and odd pairs, the two lanes of the large build at D = 2
    for (int c = 0; c < cells; c++) if (bytes[c] > 0 && bytes[c] < RULE_BYTE_MAX) middle[c%2]++;
    check(middle[0] >= cells / 8 && middle[1] >= cells / 8, $sformatf(
          "%s: %0d even and %0d odd pairs inside the displayed range", what, middle[0], middle[1]
          ));

    bmode_line($sformatf("%s, repeated", what), next, again, unused, index);
    repeated = 0;
    if (again.size() == bytes.size()) foreach (bytes[n]) if (again[n] == bytes[n]) repeated++;
    check(repeated == cells, $sformatf(
          "%s: the next line repeats %0d of %0d bytes", what, repeated, cells));
  end
  clear_scatterers();
  u_front_end.tone_amplitude = 0.0;
endtask

// ---------------------------------------------------------------------------
// Depth gain
// ---------------------------------------------------------------------------
// Full lines at D = 2 and 8 over a spread level. Each point of the table
// follows the level down the line, so the bytes stay inside the displayed
// range, and adds steps of at least 400 units at every boundary. One segment
// rises to 32,767 and the next falls to -32,768. g_0 and g_32 put the first
// and last pairs near the middle of the range.
task automatic test_bmode_gain();
  int decims[2] = '{DECIM_2, DECIM_8};
  int slope = 1024;
  foreach (decims[d]) begin
    int factor = 2 << decims[d];
    int cells = LINE_MAX / factor;
    int last = cells - 1;
    int steep = $urandom_range(GAIN_POINTS - 4, 1);
    int sign = $urandom_range(1) ? 1 : -1;
    string what = $sformatf("gain table at D = %0d", factor);
    int gain[GAIN_POINTS];
    longint words[];
    int bytes[];
    int median, floor_level, first_gain, last_gain;
    bmode_level_line(LINE_MAX, decims[d], 900.0, 1);
    bmode_plain(what, words);
    if (words.size() != 2 * cells) continue;
    median = bmode_median_lambda(cells, words);
    floor_level = bmode_centre_floor(median, 0, slope);
    check(bmode_power(words, 0) > 0 && bmode_power(words, last) > 0, $sformatf(
          "%s: the first or last pair has no power", what));
    first_gain = median - int'(bmode_rule_lambda(bmode_power(words, 0))) + $urandom_range(1000) -
        500;
    last_gain = median - int'(bmode_rule_lambda(bmode_power(words, last))) +
        $urandom_range(1000) - 500;

    gain[0] = first_gain;
    for (int j = 1; j < GAIN_POINTS; j++) begin
      int at = j * BMODE_SEGMENT / factor;
      int value = median - int'(bmode_rule_lambda(bmode_power(words, (at < last) ? at : last))) +
          $urandom_range(5000) - 2500;
      if (value - gain[j-1] < 400 && gain[j-1] - value < 400)
        value = gain[j-1] + ($urandom_range(1) ? 400 : -400);
      gain[j] = value;
    end
    gain[steep]   = BMODE_GAIN_MAX;
    gain[steep+1] = BMODE_GAIN_MIN;

    // the last pair sits at r = 128 - D, so g_32 weighs (128 - D) / 128 there
    gain[GAIN_POINTS-2] = last_gain + sign * 3000;
    if (gain[GAIN_POINTS-2] - gain[GAIN_POINTS-3] < 400 &&
        gain[GAIN_POINTS-3] - gain[GAIN_POINTS-2] < 400)
      gain[GAIN_POINTS-2] = last_gain - sign * 3000;
    gain[GAIN_POINTS-1] = gain[GAIN_POINTS-2] + (last_gain - gain[GAIN_POINTS-2]) * BMODE_SEGMENT /
        (BMODE_SEGMENT - factor);

    bmode_detect_compare(what, words, slope, floor_level, gain, bytes);
    if (bytes.size() != cells) continue;

    // every segment shows its interpolation against g_j alone
    for (int j = 0; j < GAIN_POINTS - 1; j++) begin
      int shown = 0;
      for (int c = j * BMODE_SEGMENT / factor; c < (j + 1) * BMODE_SEGMENT / factor; c++) begin
        longint power = bmode_power(words, c);
        if (bmode_rule_clamp(power, bmode_rule_raw(power, gain[j], slope, floor_level)) !=
            bytes[c])
          shown++;
      end
      check(shown > 0, $sformatf(
            "%s: every byte of segment %0d (g %0d to %0d) is that of g_%0d alone", what, j,
            gain[j], gain[j+1], j));
    end

    // depth 0 takes g_0, the last pair g_32
    begin
      longint power = bmode_power(words, 0);
      int moved = bmode_rule_clamp(power, bmode_rule_raw(power, gain[0] + 1024, slope, floor_level)
      );
      check(bytes[0] > 0 && bytes[0] < RULE_BYTE_MAX && moved != bytes[0], $sformatf(
            "%s: byte %0d at depth 0 does not show g_0 = %0d", what, bytes[0], gain[0]));
      power = bmode_power(words, last);
      moved = bmode_rule_clamp(power, bmode_rule_raw(power, gain[GAIN_POINTS-2], slope, floor_level
                               ));
      check(bytes[last] > 0 && bytes[last] < RULE_BYTE_MAX && moved != bytes[last], $sformatf(
            "%s: byte %0d of the last pair (G %0d) does not show g_32 = %0d against g_31 = %0d",
            what, bytes[last], bmode_rule_gain(gain, last * factor), gain[GAIN_POINTS-1],
            gain[GAIN_POINTS-2]));
    end
  end
  u_front_end.tone_amplitude = 0.0;
endtask

// ---------------------------------------------------------------------------
// Lines without echo
// ---------------------------------------------------------------------------
// Every pair is 0, and with A = 4,095, F = 0 and the largest gains any pair
// with p >= 1 would give 255.
task automatic test_bmode_silent();
  int decims[2] = '{DECIM_2, DECIM_8};
  int gain[GAIN_POINTS];
  foreach (gain[j]) gain[j] = BMODE_GAIN_MAX;
  foreach (decims[d]) begin
    int samples = random_samples(256, 1024);
    int cells = samples / (2 << decims[d]);
    string what = $sformatf("silent line, D = %0d", 2 << decims[d]);
    longint words[];
    int bytes[];
    int loud = 0;
    tb_line line;
    bmode_zoned_line(samples, $urandom_range(ZONES, 1), decims[d]);
    u_front_end.random_data    = 0;
    u_front_end.noise          = 0.0;
    u_front_end.tone_amplitude = 0.0;
    clear_scatterers();
    bmode_plain(what, words);
    foreach (words[i]) if (words[i] != 0) loud++;
    check(words.size() == 2 * cells && loud == 0, $sformatf(
          "%s: %0d of %0d words of the line without the flag are not 0", what, loud, words.size()));
    bmode_detect(what, BMODE_SLOPE_MAX, 0, gain, line, bytes);
    loud = 0;
    foreach (bytes[n]) if (bytes[n] != 0) loud++;
    check(bytes.size() == cells && loud == 0, $sformatf(
          "%s: %0d of %0d bytes are not 0", what, loud, bytes.size()));
  end
endtask

// ---------------------------------------------------------------------------
// Clamps
// ---------------------------------------------------------------------------
// A level line whose gain sits far below the floor near the probe and far
// above it deep, then speckle at A = 4,095, whose range of 12 dB it overfills
task automatic test_bmode_clamp();
  int samples = 2048;
  int cells = samples / 4;
  int slope = 1024;
  int gain[GAIN_POINTS];
  longint words[];
  int bytes[];
  int low, high, middle, floor_level;
  tb_line line;
  foreach (gain[j]) gain[j] = (j <= 4) ? -12000 : (j <= 10) ? 0 : 12000;
  bmode_level_line(samples, DECIM_4, 900.0, 1);
  bmode_plain("clamped level line", words);
  floor_level = bmode_centre_floor(bmode_median_lambda(cells, words), 0, slope);
  bmode_detect("clamped level line", slope, floor_level, gain, line, bytes);
  if (line != null) begin
    void'(bmode_compare("clamped level line", line, words, bytes, slope, floor_level, gain));
    bmode_clamps(line.cfg, words, slope, floor_level, gain, low, high, middle);
    check(low > 0 && high > 0 && middle > 0, $sformatf(
          "clamped level line: %0d pairs clamped at 0, %0d at 255, %0d between", low, high, middle
          ));
  end
  u_front_end.tone_amplitude = 0.0;

  samples = random_samples(512, 1024);
  bmode_zoned_line(samples, $urandom_range(3, 1), DECIM_2);
  bmode_speckle(samples, samples / 12);
  bmode_plain("clamped speckle", words);
  bmode_random_gain(gain, 1000);
  floor_level = bmode_centre_floor(bmode_median_lambda(samples / 2, words), 0, BMODE_SLOPE_MAX);
  bmode_detect("clamped speckle", BMODE_SLOPE_MAX, floor_level, gain, line, bytes);
  if (line != null) begin
    void'(bmode_compare("clamped speckle", line, words, bytes, BMODE_SLOPE_MAX, floor_level, gain)
          );
    bmode_clamps(line.cfg, words, BMODE_SLOPE_MAX, floor_level, gain, low, high, middle);
    check(low > 0 && high > 0 && middle > 0, $sformatf(
          "clamped speckle: %0d pairs clamped at 0, %0d at 255, %0d between", low, high, middle));
  end
  clear_scatterers();
endtask

// ---------------------------------------------------------------------------
// Slope and floor
// ---------------------------------------------------------------------------
// One level line serves every detector setting, because the detector does
// not change the pairs.
task automatic test_bmode_slope();
  int samples = LINE_MAX;
  int factor = 4;
  int cells = samples / factor;
  int gain[GAIN_POINTS];
  longint words[];
  int bytes[];
  int median, base, floor_level, count, middle, low, high;
  int shown[2] = '{0, 0};
  bmode_table_check();
  bmode_level_line(samples, DECIM_4, 900.0, 1);
  bmode_plain("level line", words);
  if (words.size() != 2 * cells) return;
  median = bmode_median_lambda(cells, words);

  // A = 0 maps every pair to 0
  bmode_random_gain(gain, BMODE_GAIN_MAX);
  bmode_detect_compare("A = 0", words, 0, $urandom_range(BMODE_FLOOR_MAX), gain, bytes);
  count = 0;
  foreach (bytes[n]) if (bytes[n] != 0) count++;
  bmode_clamps(u_apb.shadow, words, BMODE_SLOPE_MAX, 0, gain, low, high, middle);
  check(bytes.size() == cells && count == 0 && low + high + middle >= cells / 2, $sformatf(
        "A = 0: %0d of %0d bytes not 0, %0d pairs with p > 0", count, bytes.size(),
        low + high + middle));

  // A = 4,095 over steps of one unit, up at even j and down at odd j. The
  // rounding constant of G then moves a byte where A v is near a step of 2^16.
  base = $urandom_range(20000) - 10000;
  foreach (gain[j]) gain[j] = base + (j % 2);
  floor_level = bmode_centre_floor(median, base, BMODE_SLOPE_MAX);
  bmode_detect_compare("A = 4,095, steps of one unit", words, BMODE_SLOPE_MAX, floor_level, gain,
                       bytes);
  if (bytes.size() == cells) begin
    for (int c = 0; c < cells; c++) begin
      int depth = c * factor;
      int j = depth >> GAIN_SEG_SHIFT;
      longint step = gain[j+1] - gain[j];
      longint power = bmode_power(words, c);
      longint truncated = gain[j] + ((step * (depth % BMODE_SEGMENT)) >>> GAIN_SEG_SHIFT);
      if (bmode_rule_clamp(power, bmode_rule_raw(power, truncated, BMODE_SLOPE_MAX, floor_level)
          ) != bytes[c])
        shown[(step > 0) ? 0 : 1]++;
    end
    check(shown[0] > 0 && shown[1] > 0, $sformatf(
          "A = 4,095: the rounding of G shows in %0d bytes of rising and %0d of falling segments",
          shown[0], shown[1]));
  end

  // F = 0 with the gain taking the log down to the displayed range
  bmode_random_gain(gain, 300);
  foreach (gain[j]) gain[j] += bmode_span(2048) / 2 - median;
  bmode_detect_compare("F = 0", words, 2048, 0, gain, bytes);
  bmode_clamps(u_apb.shadow, words, 2048, 0, gain, low, high, middle);
  check(middle >= cells / 4, $sformatf(
        "F = 0: %0d pairs inside the displayed range, %0d below, %0d above", middle, low, high));
  u_front_end.tone_amplitude = 0.0;

  // F = 65,535 needs the strongest level and the largest gains, in unit steps
  samples = 1024;
  cells   = samples / factor;
  bmode_level_line(samples, DECIM_4, 2047.0, 0);
  bmode_plain("full level", words);
  foreach (gain[j]) gain[j] = BMODE_GAIN_MAX - (j % 2);
  bmode_detect_compare("F = 65,535", words, BMODE_SLOPE_MAX, BMODE_FLOOR_MAX, gain, bytes);
  count = 0;
  foreach (bytes[n]) if (bytes[n] > 0) count++;
  check(bytes.size() == cells && count >= cells / 2, $sformatf(
        "F = 65,535: %0d of %0d bytes above 0 (median lambda %0d)", count, cells,
        bmode_median_lambda(cells, words)));
  u_front_end.tone_amplitude = 0.0;
endtask

// ---------------------------------------------------------------------------
// Compound lines
// ---------------------------------------------------------------------------
// A target moving 0.3 pi a look turns every phase word, so both bytes of
// each word carry bits. Still scatterers fill other cells.
task automatic test_bmode_compound();
  int looks_list[4] = '{2, 16, 3, 9};
  int shifts[4] = '{1, 4, 1, 3};
  int slope = 818;
  foreach (looks_list[s]) begin
    int looks = looks_list[s];
    string what = $sformatf("compound M = %0d", looks);
    real delta = 0.3 / (2.0 * 0.15);
    int gain[GAIN_POINTS];
    int cells, floor_level, turned;
    longint words[];
    int bytes[];
    compound_axis_line(looks, shifts[s], $urandom_range(200), 0);
    cells = u_apb.shadow.cells();
    clear_scatterers();
    add_mover(128.0 - delta * real'(looks - 1) / 2.0 + real'($urandom_range(15)) / 16.0, 600.0,
              delta / real'(u_apb.shadow.pri));
    for (int i = 0; i < 3; i++)
      add_mover(real'(24 + 70 * i + $urandom_range(30)) + real'($urandom_range(15)) / 16.0,
                real'(100 + $urandom_range(200)), 0.0);
    bmode_plain(what, words);
    if (words.size() != 2 * cells + looks - 1) continue;
    turned = 0;
    for (int m = 1; m < looks; m++)
      if ((words[2*cells+m-1] & RULE_BYTE_MAX) != 0 && (words[2*cells+m-1] >> BYTE_W) != 0)
        turned++;
    check(turned > 0, $sformatf("%s: no phase word with both bytes set", what));
    bmode_random_gain(gain, 2000);
    floor_level = bmode_centre_floor(bmode_median_lambda(cells, words), bmode_gain_centre(gain),
                                     slope);
    bmode_detect_compare(what, words, slope, floor_level, gain, bytes);
    check(bytes.size() == cells + BMODE_PHASE_BYTES * (looks - 1), $sformatf(
          "%s: %0d bytes for %0d cells", what, bytes.size(), cells));
    if (bytes.size() != cells + BMODE_PHASE_BYTES * (looks - 1)) continue;
    for (int m = 1; m < looks; m++) begin
      longint theta = words[2*cells+m-1];
      int first = cells + BMODE_PHASE_BYTES * (m - 1);
      check(bytes[first] == (theta & RULE_BYTE_MAX) && bytes[first+1] == (theta >> BYTE_W),
            $sformatf("%s: Theta %0d is 0x%04h, its bytes 0x%02h 0x%02h", what, m, theta,
                      bytes[first], bytes[first+1]));
    end
  end
  clear_scatterers();
  u_front_end.pulse_width = 3.0;
endtask

// ---------------------------------------------------------------------------
// STA lines
// ---------------------------------------------------------------------------
task automatic test_bmode_sta();
  int all_rings = (1 << NUM_RINGS) - 1;
  int masks[2] = '{all_rings, sta_random_mask(3)};
  int decims[2] = '{DECIM_2, DECIM_8};
  int sizes[2] = '{384, 768};
  int slope = 700;
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  scan_table(8, 4, 32, 0);
  set_reverse_distance(3);
  foreach (masks[s]) begin
    int cells = sizes[s] / (2 << decims[s]);
    string what = $sformatf("STA mask 0x%02h, D = %0d", masks[s], 2 << decims[s]);
    int gain[GAIN_POINTS];
    longint words[];
    int bytes[];
    int floor_level;
    tb_line line;
    sta_line(sizes[s], $urandom_range(ZONES - 1), $urandom_range(PATTERNS - 1), masks[s],
             sta_shift_for(masks[s]), $urandom_range(40), $urandom_range(8), 0, MODE_IQ,
             decims[s], $urandom_range(16'hFFFF));
    bmode_speckle(sizes[s], 16);
    bmode_plain(what, words);
    bmode_random_gain(gain, 2000);
    floor_level = bmode_centre_floor(bmode_median_lambda(cells, words), bmode_gain_centre(gain),
                                     slope);
    bmode_detect(what, slope, floor_level, gain, line, bytes);
    if (line == null) continue;
    void'(bmode_compare(what, line, words, bytes, slope, floor_level, gain));
    check(line.cfg.sta && line.firings.size() == $countones(masks[s]), $sformatf(
          "%s: line of %0d firings, STA %0b", what, line.firings.size(), line.cfg.sta));
  end
  clear_scatterers();
endtask

// ---------------------------------------------------------------------------
// Zoned, coded and inverted lines
// ---------------------------------------------------------------------------
// Four zones of every kind, then a coded and an inverted zone, then a pair,
// an inverted and a plain zone, over echoes of the transmitted waveform
task automatic test_bmode_zones();
  int sets[3][ZONES] = '{
      '{KIND_PLAIN, KIND_CODED, KIND_PAIRED, KIND_INVERTED},
      '{KIND_CODED, KIND_INVERTED, -1, -1},
      '{KIND_PAIRED, KIND_INVERTED, KIND_PLAIN, -1}
  };
  int slope = 700;
  foreach (sets[s]) begin
    int samples = random_samples(256, 512);
    int decim = $urandom_range(DECIM_8);
    int cells = samples / (2 << decim);
    int kinds[ZONES] = '{KIND_PLAIN, KIND_PLAIN, KIND_PLAIN, KIND_PLAIN};
    int order[ZONES] = '{0, 1, 2, 3};
    int mask = 0;
    string what;
    int gain[GAIN_POINTS];
    longint words[];
    int bytes[];
    int floor_level;
    tb_line line;
    invert_shuffle(order, ZONES);
    for (int k = 0; k < ZONES; k++) begin
      if (sets[s][k] < 0) continue;
      kinds[order[k]] = sets[s][k];
      mask |= 1 << order[k];
    end
    what = $sformatf("zones 0x%0h", mask);
    load_banks(1);
    invert_patterns();
    gentle_rings($urandom_range(40));
    random_deskew();
    invert_zone_fields(samples, mask);
    for (int z = 0; z < ZONES; z++) invert_kind(z, kinds[z]);
    u_apb.bf_line(samples, mask, 0, $urandom_range(8), $urandom_range(6), MODE_IQ, decim,
                  int'($floor(0.15 * 65536.0 + 0.5)));
    scan_table(8, 4, 32, 0);
    set_reverse_distance(3);
    invert_pulse(0.15, 3.0);
    invert_scatterers(16, 24 + $urandom_range(16), samples, 300.0, 40.0);
    bmode_plain(what, words);
    bmode_random_gain(gain, 2000);
    floor_level = bmode_centre_floor(bmode_median_lambda(cells, words), bmode_gain_centre(gain),
                                     slope);
    bmode_detect(what, slope, floor_level, gain, line, bytes);
    if (line == null) continue;
    void'(bmode_compare(what, line, words, bytes, slope, floor_level, gain));
    check(line.cfg.coded_mask() != 0 || line.cfg.paired_mask() != 0, $sformatf(
          "%s: no coded zone in the line", what));
    check(line.cfg.inverted_mask() != 0, $sformatf("%s: no inverted zone in the line", what));
  end
  echo_transmit = 0;
  clear_scatterers();
endtask

// ---------------------------------------------------------------------------
// Stall and drop
// ---------------------------------------------------------------------------
// Full lines at D = 2 are 2,048 bytes in 259 beats, so seven records fit
// the FIFO and the eighth line drops.
task automatic test_bmode_stall_drop();
  int samples = LINE_MAX;
  int beats, fits, drops, index;
  int gain[GAIN_POINTS];
  logic [31:0] error;
  tb_line last, line;
  int bytes[];
  longint words[];
  bmode_zoned_line(samples, 1, DECIM_2);
  bmode_random_gain(gain, 3000);
  bmode_gains(gain);
  bmode_fields(400 + $urandom_range(800), 15000 + $urandom_range(10000));
  commit_now();
  source_random();
  beats = RECORD_HDR + bmode_payload_beats(u_apb.shadow) + 1;
  fits  = FIFO_BEATS / beats;
  check(beats == RECORD_HDR + LINE_MAX / 2 / RECORD_BEAT_BYTES + 1 && fits == 7, $sformatf(
        "%0d beats a record, %0d records fit", beats, fits));
  bmode_pin_clear();
  u_sink.stopped = 1;
  set_scan(1);
  run_lines(fits + 1, 3);
  last = scan.last_fired;
  while (cycle <= last.done_cycle + 20) @(posedge clk);
  #1;
  drops = 0;
  foreach (expected_lines[i]) if (expected_lines[i].dropped) drops++;
  check(drops == 1 && expected_lines[expected_lines.size()-1].dropped &&
          !expected_lines[expected_lines.size()-1].drop_unsure,
        $sformatf("stall set-up gives %0d drops, intended the last line alone", drops));
  u_apb.read(REG_ERROR, error);
  check(error[ERR_DROPPED] == 1'b1, $sformatf("ERROR 0x%08h without DROPPED", error));
  u_apb.read_check(REG_CNT_DROPPED, 32'd1);
  u_sink.stopped = 0;
  wait_records();
  set_scan(0);
  check(drops_checked == 1, $sformatf("%0d drop records, expected 1", drops_checked));

  // the drop record from its own bits
  index = bmode_pin_find(last.number);
  check(index >= 0 && bmode_pin_records[index].size() == RECORD_HDR &&
          bmode_pin_records[index][0][3:0] == 4'(REC_DROP) &&
          bmode_pin_records[index][0][4] == 1'b1 &&
          bmode_pin_records[index][0][BMODE_FLAG_BIT] == 1'b1 &&
          bmode_pin_records[index][0][31:16] == 16'd0 &&
          bmode_pin_records[index][0][63:32] == 32'(last.number),
        $sformatf("drop record of line %0d: %0d beats, beat 0 0x%016h", last.number,
                  (index >= 0) ? bmode_pin_records[index].size() : 0,
                  (index >= 0) ? bmode_pin_records[index][0] : 64'h0));
  foreach (fired_log[i]) void'(bmode_check_record("stalled lines", fired_log[i]));

  // the next line is admitted whole
  bmode_line("line after the drop", line, bytes, words, index);
  check(line != null && !line.dropped && bytes.size() == LINE_MAX / 2, $sformatf(
        "line after the drop: %0d bytes", bytes.size()));
  u_apb.read_check(REG_CNT_DROPPED, 32'd1);
endtask

// ---------------------------------------------------------------------------
// Reset
// ---------------------------------------------------------------------------
// reset while the pairs of a line pass the detector and the stream holds the
// record before it
task automatic test_bmode_reset();
  logic [31:0] first_value = $urandom;
  int gain[GAIN_POINTS];
  int samples = 512;
  int cells = samples / 4;
  tb_line line;
  longint reset_cycle, low, high;
  int fired_before;
  bmode_zoned_line(samples, 1, DECIM_4);
  bmode_random_gain(gain, 3000);
  bmode_gains(gain);
  bmode_fields(300 + $urandom_range(1000), 10000 + $urandom_range(20000));
  commit_now();
  source_random();
  u_sink.stopped = 1;
  set_scan(1);
  run_lines(2, 3);
  line        = scan.last_fired;
  low         = model.pair_cycle(line, cells / 4);
  high        = model.pair_cycle(line, 3 * cells / 4);
  reset_cycle = low + longint'($urandom_range(int'(high - low)));
  check(cycle < low, $sformatf("line %0d already past pair %0d at cycle %0d", line.number,
                               cells / 4, cycle));
  while (cycle < reset_cycle) @(posedge clk);
  check(scan.in_flight(cycle) && line.cfg.bmode, $sformatf(
        "reset at cycle %0d, no B-mode line in flight", cycle));
  check(tvalid === 1'b1 && tready === 1'b0, $sformatf(
        "stream not stalled at the reset (tvalid %b, tready %b)", tvalid, tready));
  apply_reset(3 + $urandom_range(6));
  bmode_pin_clear();

  // setup phase in the first cycle after the release
  u_apb.write(REG_BMODE, first_value);
  void'(u_apb.shadow.register_write(REG_BMODE, first_value));
  check(u_apb.last_setup_cycle == scan.reset_cycle + 1 && !u_apb.last_aborted, $sformatf(
        "first access after reset: setup edge %0d, reset released after edge %0d",
        u_apb.last_setup_cycle, scan.reset_cycle));
  u_apb.read_check(REG_BMODE, first_value & BMODE_REG_BITS);
  u_apb.read_check(REG_LINE_MODE, 32'h0);
  for (int j = 0; j < GAIN_POINTS; j++) u_apb.read_check(TBL_GAIN + 16'(4 * j), 32'h0);
  u_apb.read_check(REG_ERROR, 32'h0);
  u_apb.read_check(REG_CONFIG_CAUSE, 32'h0);
  u_apb.read_check(REG_LINE_NUMBER, 32'd0);
  u_apb.read_check(REG_CNT_FIRED, 32'd0);
  check(irq === 1'b0, "irq_o high after reset");

  // nothing of the cut line leaves the stream
  u_sink.stopped = 0;
  repeat (50) @(posedge clk);
  #1;
  check(u_sink.records.size() == 0 && u_sink.partial.size() == 0 && bmode_pin_records.size() == 0,
        "stream activity after reset with no line fired");

  // B-mode lines run normally again
  u_encoder.move_to(u_encoder.position & ~longint'(3), 4);
  u_encoder.hold(40);
  preset_count(u_encoder.position);
  bmode_zoned_line(256, 2, DECIM_8);
  bmode_random_gain(gain, 3000);
  bmode_gains(gain);
  bmode_fields(300 + $urandom_range(1000), 10000 + $urandom_range(20000));
  commit_now();
  source_random();
  fired_before = fired_log.size();
  code_lines(2);
  check(fired_log.size() == fired_before + 2, $sformatf(
        "%0d lines after the reset", fired_log.size() - fired_before));
  for (int i = fired_before; i < fired_log.size(); i++) begin
    void'(bmode_check_record("after the reset", fired_log[i]));
    check(fired_log[i].cfg.bmode && !fired_log[i].dropped, $sformatf(
          "line %0d after the reset: B-mode %0b, dropped %0b", fired_log[i].number,
          fired_log[i].cfg.bmode, fired_log[i].dropped));
  end
endtask

// ---------------------------------------------------------------------------
// Commits
// ---------------------------------------------------------------------------
tb_config bmode_applied;

// One commit on zone 0 alone, refused for the expected causes or applied. The
// line that follows must carry the set last applied, read from its bits.
task automatic bmode_commit_case(string what, int expected, int mode, int decim, bit bmode,
                                 bit doppler = 0, bit sta = 0, bit compound = 0,
                                 int samples = 256, int zone_mask = 1);
  int applied = scan.commit_applied;
  int cells = samples / (2 << decim);
  int taps[WALL_TAPS];
  int model_causes, index;
  logic [31:0] cause;
  logic [AXIS_W-1:0] head;
  tb_line line;
  int bytes[];
  longint words[];
  u_apb.write(REG_ERROR, 32'(1 << ERR_CONFIG));
  u_apb.bf_line(samples, zone_mask, 0, 0, 0, mode, decim, 16'h2000);
  doppler_random_taps(0, taps);
  set_doppler(3, 0, 0, int'(doppler_member_cycles(u_apb.shadow)), taps, doppler);
  set_sta(1, 0, sta);
  set_compound(4, u_apb.shadow.pri, 0, (cells > 0) ? cells : 1, 2, 0, compound, 1);
  bmode_fields($urandom_range(BMODE_SLOPE_MAX), $urandom_range(BMODE_FLOOR_MAX), bmode);
  model_causes = u_apb.shadow.causes(NUM_RINGS);
  check(model_causes == expected, $sformatf(
        "%s: model causes 0x%0h, expected 0x%0h", what, model_causes, expected));
  commit_now();
  u_apb.read(REG_CONFIG_CAUSE, cause);
  check(cause == 32'(expected) && cause[CAUSE_BMODE] == expected[CAUSE_BMODE], $sformatf(
        "%s: CONFIG_CAUSE 0x%03h, expected 0x%03h", what, cause, expected));
  u_apb.read_check(REG_ERROR, (expected != 0) ? 32'(1 << ERR_CONFIG) : 32'h0,
                   32'(1 << ERR_CONFIG));
  u_apb.read_check(REG_LINE_MODE, u_apb.shadow.line_mode_word());
  u_apb.read_check(REG_BMODE, bmode_word(u_apb.shadow.bmode_slope, u_apb.shadow.bmode_floor));
  check(scan.commit_applied == applied + (expected == 0), $sformatf(
        "%s: %0d commits applied, expected %0d", what, scan.commit_applied - applied,
        expected == 0));
  if (expected == 0) bmode_applied = u_apb.shadow.copy();

  bmode_line(what, line, bytes, words, index);
  if (index < 0) return;
  head = bmode_pin_records[index][0];
  check(head[BMODE_FLAG_BIT] == bmode_applied.bmode && head[4] == bmode_applied.mode[0] &&
          head[5] == bmode_applied.doppler && head[6] == bmode_applied.sta &&
          head[7] == bmode_applied.compound && head[31:16] == 16'(bmode_count(bmode_applied)),
        $sformatf("%s: record header 0x%016h, applied B-mode %0b, mode %0d, Doppler %0b, STA %0b, compound %0b",
                  what, head, bmode_applied.bmode, bmode_applied.mode, bmode_applied.doppler,
                  bmode_applied.sta, bmode_applied.compound));
endtask

task automatic test_bmode_commit();
  int cause = 1 << CAUSE_BMODE;
  int gain[GAIN_POINTS];
  logic [31:0] value;
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  quiet_zone(0, 0, 0, $urandom_range(40), 0);
  clear_code(0);
  scan_table(8, 4, 32, 0);
  set_reverse_distance(3);
  source_random();
  bmode_applied = u_apb.shadow.copy();

  // unused bits read as 0, and the table ends at g_32
  value = $urandom | ~BMODE_REG_BITS;
  bmode_write(REG_BMODE, value);
  u_apb.read_check(REG_BMODE, value & BMODE_REG_BITS);
  for (int j = 0; j < GAIN_POINTS; j++) begin
    value = $urandom;
    bmode_write(TBL_GAIN + 16'(4 * j), value);
    u_apb.read_check(TBL_GAIN + 16'(4 * j), value & BMODE_GAIN_BITS);
  end
  u_apb.read(TBL_GAIN + 16'(4 * GAIN_POINTS), value, 1);
  bmode_random_gain(gain, 4000);
  bmode_gains(gain);

  bmode_commit_case("legal set", 0, MODE_IQ, DECIM_4, 1);

  // each cause alone, then its legal neighbour
  bmode_commit_case("RF mode", cause, MODE_RF, DECIM_4, 1);
  bmode_commit_case("D = 2", 0, MODE_IQ, DECIM_2, 1);
  bmode_commit_case("DOPPLER", cause, MODE_IQ, DECIM_4, 1, 1);
  bmode_commit_case("DOPPLER without BMODE", 0, MODE_IQ, DECIM_4, 0, 1);
  bmode_commit_case("STA on an RF line", cause, MODE_RF, DECIM_2, 1, 0, 1);
  bmode_commit_case("STA on an IQ line", 0, MODE_IQ, DECIM_4, 1, 0, 1);
  bmode_commit_case("compound", 0, MODE_IQ, DECIM_8, 1, 0, 0, 1);

  // other causes beside BMODE
  bmode_commit_case("DOPPLER on an RF line", cause | (1 << CAUSE_DOPPLER), MODE_RF, DECIM_4, 1, 1);
  bmode_commit_case("RF line, N = 48", cause | (1 << CAUSE_LENGTH), MODE_RF, DECIM_2, 1, 0, 0, 0,
                    48);
  bmode_commit_case("RF line, no zone", cause | (1 << CAUSE_EMPTY_MASK), MODE_RF, DECIM_2, 1, 0,
                    0, 0, 256, 0);
  bmode_commit_case("RF compound line", cause | (1 << CAUSE_COMPOUND), MODE_RF, DECIM_4, 1, 0, 0,
                    1);
  bmode_commit_case("DOPPLER with STA", cause | (1 << CAUSE_STA), MODE_IQ, DECIM_4, 1, 1, 1);
  bmode_commit_case("DOPPLER with compound", cause | (1 << CAUSE_COMPOUND), MODE_IQ, DECIM_4, 1,
                    1, 0, 1);

  // with decimation code 3 the MODE cause applies alone
  bmode_commit_case("decimation code 3", 1 << CAUSE_MODE, MODE_IQ, DECIM_RSVD, 1);

  // the detector fields are neither checked nor used without the flag
  bmode_commit_case("RF line without BMODE", 0, MODE_RF, DECIM_2, 0);
  bmode_commit_case("legal again", 0, MODE_IQ, DECIM_8, 1);
endtask

// ---------------------------------------------------------------------------
// Alternating lines
// ---------------------------------------------------------------------------
localparam int BMODE_KIND_IQ = 0;
localparam int BMODE_KIND_RF = 1;
localparam int BMODE_KIND_STA = 2;
localparam int BMODE_KIND_DOPPLER = 3;
localparam int BMODE_KIND_COMPOUND = 4;

// shadow set of one kind over the rings, banks and zones loaded
task automatic bmode_kind_set(int kind, bit flag, int samples, int dead_time, int nco, int slope,
                              int floor_level);
  int taps[WALL_TAPS];
  doppler_random_taps(1, taps);
  set_compound(4, 0, 0, 1, 0, 0, 0);
  set_doppler(3, 0, 1, 0, taps, 0);
  set_sta(1, 0, 0);
  case (kind)
    BMODE_KIND_RF: u_apb.bf_line(samples, 4'b0011, 0, dead_time, 0, MODE_RF, DECIM_2, 0);
    BMODE_KIND_STA: begin
      u_apb.bf_line(samples, 4'b0001, 0, dead_time, 0, flag ? MODE_IQ : MODE_RF,
                    flag ? DECIM_8 : DECIM_2, nco);
      set_sta(sta_random_mask(3), 1);
    end
    BMODE_KIND_DOPPLER: begin
      u_apb.bf_line(samples, 4'b0001, 0, dead_time, 0, MODE_IQ, DECIM_4, nco);
      set_doppler(3, 0, 1, int'(doppler_member_cycles(u_apb.shadow)) + 50, taps);
    end
    BMODE_KIND_COMPOUND: begin
      u_apb.bf_line(samples, 4'b0011, 0, dead_time, 0, MODE_IQ, DECIM_4, nco);
      set_compound(4, int'(doppler_member_cycles(u_apb.shadow)) + 50, 0, samples / 4, 2);
    end
    default: u_apb.bf_line(samples, 4'b0011, 0, dead_time, 0, MODE_IQ, DECIM_4, nco);
  endcase
  bmode_fields(slope, floor_level, flag);
endtask

// Frames of a short scan table, switched by a commit at a frame end: a plain
// IQ set, the same set with the flag, the plain set again, then RF, STA,
// Doppler and compound frames around B-mode frames. The echoes never change,
// so the plain frames must give the same words, the B-mode frames of one set
// the same bytes, and those bytes follow from the words by the rule.
task automatic test_bmode_alternate();
  int kinds[10] = '{BMODE_KIND_IQ, BMODE_KIND_IQ, BMODE_KIND_IQ, BMODE_KIND_RF, BMODE_KIND_STA,
                    BMODE_KIND_DOPPLER, BMODE_KIND_COMPOUND, BMODE_KIND_COMPOUND, BMODE_KIND_STA,
                    BMODE_KIND_IQ};
  bit flags[10] = '{0, 1, 0, 0, 1, 0, 1, 0, 0, 1};
  int samples = 256;
  int dead_time = $urandom_range(8);
  int nco = $urandom_range(16'hFFFF);
  int slope = 700;
  int floor_level = 18000;
  int gain[GAIN_POINTS];
  tb_line frame_line[10];
  longint plain_words[10][];
  int frame_bytes[10][];
  int plain_records = 0;
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  quiet_zone(0, 0, 0, $urandom_range(40), 0);
  quiet_zone(1, 96 + $urandom_range(32), $urandom_range(32), $urandom_range(40), 0);
  scan_table(8, 4, 6, 0);
  set_reverse_distance(3);
  bmode_random_gain(gain, 2000);
  bmode_gains(gain);
  bmode_kind_set(kinds[0], flags[0], samples, dead_time, nco, slope, floor_level);
  commit_now();
  bmode_speckle(samples, 20);
  bmode_pin_clear();
  set_scan(1);
  run_lines(2, 4);
  frame_line[0] = scan.last_fired;
  for (int i = 1; i < 10; i++) begin
    int applied = scan.commit_applied;
    int tries = 0;
    bmode_kind_set(kinds[i], flags[i], samples, dead_time, nco, slope, floor_level);
    check(u_apb.shadow.causes(NUM_RINGS) == 0, $sformatf("set %0d is refused by the model", i));
    commit_armed();
    repeat (scan.READY_BOUND + 200) @(posedge clk);
    #1;
    while (scan.commit_applied == applied && tries < 40) begin
      run_lines(1, 4);
      tries++;
    end
    check(scan.commit_applied == applied + 1, $sformatf(
          "commit %0d (kind %0d, B-mode %0b) not applied after %0d lines", i, kinds[i], flags[i],
          tries));
    run_lines(2, 4);
    frame_line[i] = scan.last_fired;
    check(frame_line[i].cfg.bmode == flags[i], $sformatf(
          "line %0d of frame %0d fired with B-mode %0b", frame_line[i].number, i,
          frame_line[i].cfg.bmode));
  end
  wait_records();
  set_scan(0);

  // every record from its own bits, and each frame's last line decoded
  foreach (fired_log[i]) begin
    void'(bmode_check_record("alternating lines", fired_log[i]));
    if (!fired_log[i].cfg.bmode) plain_records++;
  end
  check(fired_log.size() >= 20 && plain_records >= 10, $sformatf(
        "%0d records over ten frames, %0d without the flag", fired_log.size(), plain_records));
  foreach (frame_line[i]) begin
    int index = bmode_pin_find(frame_line[i].number);
    plain_words[i] = new[0];
    frame_bytes[i] = new[0];
    if (index < 0 || frame_line[i].dropped) continue;
    if (flags[i]) bmode_record_bytes(index, bmode_count(frame_line[i].cfg), frame_bytes[i]);
    else bmode_record_words(index, bmode_count(frame_line[i].cfg), plain_words[i]);
  end

  // the plain set is unchanged by the B-mode frame between
  begin
    int same = 0;
    if (plain_words[2].size() == plain_words[0].size())
      for (int n = 0; n < plain_words[0].size(); n++)
        if (plain_words[2][n] == plain_words[0][n]) same++;
    check(plain_words[0].size() == 2 * samples / 4 && same == plain_words[0].size(), $sformatf(
          "IQ line after a B-mode frame: %0d of %0d words as before", same, plain_words[0].size()));
  end
  void'(bmode_compare("B-mode frame 1", frame_line[1], plain_words[0], frame_bytes[1], slope,
                      floor_level, gain));
  void'(bmode_compare("B-mode frame 9", frame_line[9], plain_words[2], frame_bytes[9], slope,
                      floor_level, gain));
  void'(bmode_compare("compound B-mode frame", frame_line[6], plain_words[7], frame_bytes[6], slope,
                      floor_level, gain));
  clear_scatterers();
endtask

// ---------------------------------------------------------------------------
// Random lines
// ---------------------------------------------------------------------------
// Background reads of the detector registers against the shadow, and writes
// to the shadow that the lines in flight must ignore
task automatic bmode_traffic(ref bit stop);
  logic [31:0] data;
  while (!stop) begin
    int j = $urandom_range(GAIN_POINTS - 1);
    logic [APB_ADDR_W-1:0] entry = TBL_GAIN + 16'(4 * j);
    case ($urandom_range(6))
      0: u_apb.write(REG_IRQ_ENABLE, 32'($urandom_range((1 << ERR_BITS) - 1)));
      1: u_apb.write(REG_ERROR, 32'((1 << ERR_BITS) - 1));
      2: u_apb.read_check(REG_BMODE, bmode_word(u_apb.shadow.bmode_slope, u_apb.shadow.bmode_floor));
      3: u_apb.read_check(entry, 32'(u_apb.shadow.gain[j]) & BMODE_GAIN_BITS);
      4: bmode_write(REG_BMODE, $urandom);
      5: bmode_write(entry, $urandom);
      default: u_apb.read(REG_STATUS, data);
    endcase
    repeat ($urandom_range(20)) @(posedge clk);
    #1;
  end
endtask

// Sets of plain, coded, paired and inverted zones, STA lines and compound
// lines in turn. The first set is at D = 2.
task automatic test_bmode_random();
  int sets = 6;
  bit stop = 0;
  void'($value$plusargs("bmode_sets=%d", sets));
  u_apb.idle_max = 3;
  for (int i = 0; i < sets; i++) begin
    int kind = i % 3;
    int decim = (i == 0) ? DECIM_2 : (kind == 2) ? $urandom_range(DECIM_8, DECIM_4) :
        $urandom_range(DECIM_8);
    int samples = random_samples(64, ($urandom_range(3) == 0) ? 2048 : 512);
    int pick = $urandom_range(5);
    int slope = (pick == 0) ? 0 : (pick == 1) ? BMODE_SLOPE_MAX : $urandom_range(BMODE_SLOPE_MAX);
    int floor_level = $urandom_range(3) ? 8000 + $urandom_range(20000) :
        $urandom_range(BMODE_FLOOR_MAX);
    int gain[GAIN_POINTS];
    int taps[WALL_TAPS];
    int first_line, mask, looks, pri;
    longint duration = 0;
    bmode_random_gain(gain, ($urandom_range(3) == 0) ? BMODE_GAIN_MAX : 4000);
    doppler_random_taps(1, taps);
    load_banks(1);
    invert_patterns();
    random_rings();
    random_deskew();
    set_compound(4, 0, 0, 1, 0, 0, 0);
    set_doppler(3, 0, 1, 0, taps, 0);
    set_sta(1, 0, 0);
    if (kind == 1) begin
      mask = sta_random_mask($urandom_range(NUM_RINGS, 1));
      sta_line(samples, $urandom_range(ZONES - 1), $urandom_range(PATTERNS - 1), mask,
               sta_shift_for(mask), $urandom_range(200), $urandom_range(12), $urandom_range(12),
               MODE_IQ, decim, $urandom_range(16'hFFFF));
    end else begin
      mask = invert_random_mask($urandom_range(ZONES, 1));
      invert_zone_fields(samples, mask);
      for (int z = 0; z < ZONES; z++) begin
        int kind_pick = $urandom_range(5);
        invert_kind(z, (kind_pick < 3) ? KIND_PLAIN : (kind_pick == 3) ? KIND_CODED :
                    (kind_pick == 4) ? KIND_PAIRED : KIND_INVERTED);
      end
      u_apb.bf_line(samples, mask, 0, $urandom_range(12), $urandom_range(12), MODE_IQ, decim,
                    $urandom_range(16'hFFFF));
    end
    if (kind == 2) begin
      int window_start, window_end;
      looks    = $urandom_range(MEMBERS_MAX, 2);
      duration = doppler_member_cycles(u_apb.shadow);
      pri      = int'(duration) + $urandom_range(300);
      compound_random_window(doppler_cells(samples, decim), window_start, window_end);
      set_compound(looks, pri, window_start, window_end, $urandom_range(COMPOUND_SHIFT_MAX),
                   $urandom_range(5) == 0);
    end
    watchdog_limit = cycle + 1_000_000 + ((kind == 2) ? 4 * longint'(looks) * pri : 0);
    bmode_gains(gain);
    bmode_fields(slope, floor_level);
    scan_table(8, 4, 32, 0);
    commit_now();
    set_reverse_distance(3);
    if ($urandom_range(1)) source_random();
    else bmode_speckle(samples, samples / 16 + 1);
    first_line = fired_log.size();
    u_sink.ready_percent = 30 + $urandom_range(70);
    stop = 0;
    set_scan(1);
    fork
      bmode_traffic(stop);
      begin
        run_lines(2, 4, 0, 3);
        u_sink.stall($urandom_range(2000));
        run_lines(2, 4, 0, 3);
        stop = 1;
      end
    join
    wait_records();
    set_scan(0);
    for (int j = first_line; j < fired_log.size(); j++) begin
      void'(bmode_check_record($sformatf("random set %0d", i), fired_log[j]));
      check(fired_log[j].cfg.bmode, $sformatf(
            "random set %0d: line %0d fired without the flag", i, fired_log[j].number));
    end
  end
  u_sink.ready_percent = 100;
  u_apb.idle_max = 0;
  clear_scatterers();
  check(lines_checked + drops_checked >= 4 * sets, $sformatf(
        "%0d records checked for %0d B-mode sets", lines_checked + drops_checked, sets));
endtask

// ---------------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------------
`TB_TEST("bmode_decim", test_bmode_decim())
`TB_TEST("bmode_gain", test_bmode_gain())
`TB_TEST("bmode_silent", test_bmode_silent())
`TB_TEST("bmode_clamp", test_bmode_clamp())
`TB_TEST("bmode_slope", test_bmode_slope())
`TB_TEST("bmode_compound", test_bmode_compound())
`TB_TEST("bmode_sta", test_bmode_sta())
`TB_TEST("bmode_zones", test_bmode_zones())
`TB_TEST("bmode_stall_drop", test_bmode_stall_drop())
`TB_TEST("bmode_reset", test_bmode_reset())
`TB_TEST("bmode_commit", test_bmode_commit())
`TB_TEST("bmode_alternate", test_bmode_alternate())
`TB_TEST("bmode_random", test_bmode_random())

function automatic bit known_bmode_test(string name);
  string names[] = '{
      "bmode_decim",
      "bmode_gain",
      "bmode_silent",
      "bmode_clamp",
      "bmode_slope",
      "bmode_compound",
      "bmode_sta",
      "bmode_zones",
      "bmode_stall_drop",
      "bmode_reset",
      "bmode_commit",
      "bmode_alternate",
      "bmode_random"
  };
  foreach (names[i]) if (names[i] == name) return 1;
  return 0;
endfunction

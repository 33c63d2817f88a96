// =============================================================================
// tb_tests_bmode_regs.svh : B-mode registers, commit checks and collisions
// =============================================================================

// ---------------------------------------------------------------------------
// Register bits of the specification
// ---------------------------------------------------------------------------
localparam logic [31:0] REGS_BMODE_BITS     = 32'hFFFF_0FFF;
localparam logic [31:0] REGS_GAIN_BITS      = 32'h0000_FFFF;
localparam logic [31:0] REGS_LINE_MODE_BITS = 32'h0011_1131;
localparam logic [31:0] REGS_STATUS_BITS    = 32'h0000_000F;
localparam logic [31:0] REGS_STATUS_LOW     = 32'h0000_0007;

localparam int REGS_SAMPLES = 256;
localparam int REGS_ENTRIES = 6;
localparam int REGS_MARGIN  = 40;
localparam int REGS_SLOPE   = 700;

// first access cycles after the decision D that the apply rounds probe
localparam int REGS_APPLIED = 2;
localparam int REGS_REARMED = 1;

typedef enum int {
  REGS_WRITE_BMODE,
  REGS_WRITE_GAIN,
  REGS_WRITE_MODE,
  REGS_READ_STATUS,
  REGS_READ_BMODE
} regs_access_e;

// ---------------------------------------------------------------------------
// Independent values
// ---------------------------------------------------------------------------
function automatic logic [31:0] regs_strobe_mask(logic [3:0] strobe);
  logic [31:0] mask = '0;
  for (int b = 0; b < 4; b++) if (strobe[b]) mask[8*b+:8] = 8'hFF;
  return mask;
endfunction

function automatic int regs_gain_value(logic [31:0] word);
  return word[15] ? int'(word[15:0]) - 65536 : int'(word[15:0]);
endfunction

function automatic logic [31:0] regs_mode_word(int mode, int decim, bit doppler, bit compound,
                                               bit bmode);
  return 32'(mode) | (32'(decim) << 4) | (32'(doppler) << 8) | (32'(compound) << 16) |
      (32'(bmode) << 20);
endfunction

function automatic int regs_differ(int first[], int second[]);
  int count = 0;
  if (first.size() != second.size()) return -1;
  foreach (first[n]) if (first[n] != second[n]) count++;
  return count;
endfunction

task automatic regs_write_strobed(logic [APB_ADDR_W-1:0] address, logic [31:0] value,
                                  logic [3:0] strobe);
  u_apb.write(address, value, strobe);
  check(u_apb.shadow.register_write(address, value, strobe), $sformatf(
        "the model takes no write to 0x%04h", address));
endtask

function automatic bit regs_same_detector(tb_config first, tb_config second);
  if (first.bmode != second.bmode || first.bmode_slope != second.bmode_slope ||
      first.bmode_floor != second.bmode_floor)
    return 0;
  foreach (first.gain[j]) if (first.gain[j] != second.gain[j]) return 0;
  return 1;
endfunction

// ---------------------------------------------------------------------------
// Bytes of a record against the rule
// ---------------------------------------------------------------------------
// The record must carry the bytes of `expected` from the words of the plain
// line, and `other` must give different bytes, or the check could not fail.
function automatic void regs_check_bytes(string what, tb_line line, longint words[],
                                         tb_config expected, tb_config other);
  int index;
  int seen[], wanted[], rival[];
  if (line == null) begin
    check(0, $sformatf("%s: no line", what));
    return;
  end
  index = bmode_check_record(what, line);
  if (index < 0 || line.dropped) begin
    check(0, $sformatf("%s: line %0d has no line record", what, line.number));
    return;
  end
  bmode_rule_bytes(expected, words, expected.bmode_slope, expected.bmode_floor, expected.gain,
                   wanted);
  bmode_rule_bytes(other, words, other.bmode_slope, other.bmode_floor, other.gain, rival);
  bmode_record_bytes(index, wanted.size(), seen);
  check(line.cfg.bmode && wanted.size() == bmode_count(line.cfg) && regs_differ(seen, wanted) == 0,
        $sformatf("%s: line %0d (B-mode %0b), %0d of %0d bytes differ from the set expected",
                  what, line.number, line.cfg.bmode, regs_differ(seen, wanted), wanted.size()));
  check(regs_differ(wanted, rival) > 0, $sformatf(
        "%s: line %0d, the old and new sets give the same bytes", what, line.number));
  check(regs_same_detector(line.cfg, expected), $sformatf(
        "%s: the model fired line %0d with A %0d, F %0d, g_0 %0d, expected A %0d, F %0d, g_0 %0d",
        what, line.number, line.cfg.bmode_slope, line.cfg.bmode_floor, line.cfg.gain[0],
        expected.bmode_slope, expected.bmode_floor, expected.gain[0]));
endfunction

// words of a plain record against the words of the plain line
function automatic void regs_check_plain(string what, tb_line line, longint plain[],
                                         longint seen[]);
  int wrong = 0;
  if (line == null) return;
  check(!line.cfg.bmode && seen.size() == plain.size(), $sformatf(
        "%s: line %0d (B-mode %0b) has %0d words, expected %0d plain words", what, line.number,
        line.cfg.bmode, seen.size(), plain.size()));
  if (seen.size() != plain.size()) return;
  foreach (plain[i]) if (seen[i] != plain[i]) wrong++;
  check(wrong == 0, $sformatf(
        "%s: line %0d, %0d of %0d words differ from the plain line", what, line.number, wrong,
        plain.size()));
endfunction

// ---------------------------------------------------------------------------
// Sets
// ---------------------------------------------------------------------------
// One uncoded zone over still scatterers with no noise, so every line of the
// test acquires the same samples. The plain line gives the words that every
// B-mode byte is computed from.
task automatic regs_setup(int reverse_distance, output longint words[]);
  int taps[WALL_TAPS];
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  quiet_zone(0, 0, 0, $urandom_range(40), 0);
  clear_code(0);
  u_apb.bf_line(REGS_SAMPLES, 4'b0001, 0, $urandom_range(8), 0, MODE_IQ, DECIM_4,
                $urandom_range(16'hFFFF));
  doppler_random_taps(1, taps);
  set_doppler(3, 0, 1, 0, taps, 0);
  scan_table(8, 4, REGS_ENTRIES, 1);
  set_reverse_distance(reverse_distance);
  bmode_speckle(REGS_SAMPLES, 20);
  bmode_plain("plain set", words);
endtask

// B-mode set whose median pair sits in the middle of the displayed range
task automatic regs_detector(longint words[]);
  int gain[GAIN_POINTS];
  int cells = REGS_SAMPLES / 4;
  int floor_level;
  bmode_random_gain(gain, 2000);
  floor_level = bmode_centre_floor(bmode_median_lambda(cells, words), bmode_gain_centre(gain),
                                   REGS_SLOPE);
  bmode_gains(gain);
  bmode_fields(REGS_SLOPE, floor_level);
endtask

// new GAIN entries, every one moved by 600 to 1,500 units
task automatic regs_new_gains();
  int gain[GAIN_POINTS];
  foreach (gain[j]) begin
    int step = 600 + $urandom_range(900);
    gain[j] = u_apb.shadow.gain[j] + ($urandom_range(1) ? step : -step);
    if (gain[j] > 32767 || gain[j] < -32768)
      gain[j] = u_apb.shadow.gain[j] - (gain[j] - u_apb.shadow.gain[j]);
  end
  bmode_gains(gain);
endtask

// BMODE word with SLOPE and FLOOR moved from those of `values`
function automatic logic [31:0] regs_moved_bmode(tb_config values);
  int slope = int'(values.bmode_slope);
  int floor_level = int'(values.bmode_floor);
  int step = 150 + $urandom_range(150);
  slope = (slope + step > 1400) ? slope - step : slope + step;
  step = 300 + $urandom_range(600);
  floor_level = (floor_level + step > 65535) ? floor_level - step : floor_level + step;
  return bmode_word(slope, floor_level);
endfunction

// new SLOPE and FLOOR, written to BMODE alone
task automatic regs_new_slope_floor();
  bmode_write(REG_BMODE, regs_moved_bmode(u_apb.shadow));
endtask

// LINE_MODE, BMODE and GAIN of the shadow back to the active set
task automatic regs_restore_shadow();
  tb_config active = scan.active;
  if (u_apb.shadow.line_mode_word() != active.line_mode_word())
    bmode_write(REG_LINE_MODE, active.line_mode_word());
  if (u_apb.shadow.bmode_word() != active.bmode_word()) bmode_write(REG_BMODE, active.bmode_word());
  for (int j = 0; j < GAIN_POINTS; j++)
    if (u_apb.shadow.gain[j] != active.gain[j])
      bmode_write(TBL_GAIN + 16'(4 * j), 32'(active.gain[j]) & REGS_GAIN_BITS);
endtask

task automatic regs_change(int change);
  if (change == 0) regs_new_gains();
  else regs_new_slope_floor();
endtask

// ---------------------------------------------------------------------------
// Fields, reserved bits, strobes and unmapped neighbours
// ---------------------------------------------------------------------------
task automatic regs_read_all(string what, logic [31:0] bmode_value, logic [31:0] gain_words[]);
  u_apb.read_check(REG_BMODE, bmode_value & REGS_BMODE_BITS);
  check_waits($sformatf("%s: BMODE read", what), REG_WAITS);
  for (int j = 0; j < GAIN_POINTS; j++) begin
    u_apb.read_check(TBL_GAIN + 16'(4 * j), gain_words[j] & REGS_GAIN_BITS);
    check_waits($sformatf("%s: GAIN[%0d] read", what, j), REG_WAITS);
  end
endtask

task automatic test_bmode_regs_fields();
  int slopes[4] = '{0, 1, 2048, 4095};
  int floors[4] = '{0, 1, 32768, 65535};
  logic [15:0] corners[6] = '{16'h0000, 16'h0001, 16'h7FFF, 16'h8000, 16'h8001, 16'hFFFF};
  logic [31:0] gain_words[] = new[GAIN_POINTS];
  logic [31:0] bmode_value, mode_value, value, data;
  logic [APB_ADDR_W-1:0] unmapped[$];

  // reset values
  foreach (gain_words[j]) gain_words[j] = '0;
  regs_read_all("reset", 32'h0, gain_words);
  u_apb.read_check(REG_LINE_MODE, 32'h0);
  u_apb.read_check(REG_CONFIG_CAUSE, 32'h0);

  // SLOPE and FLOOR at their ends, the reserved bits 15:12 set
  foreach (slopes[s])
    foreach (floors[f]) begin
      value = (32'(floors[f]) << 16) | 32'(slopes[s]) | (32'($urandom_range(15, 1)) << 12);
      bmode_write(REG_BMODE, value);
      check_waits("BMODE write", REG_WAITS);
      u_apb.read_check(REG_BMODE, (32'(floors[f]) << 16) | 32'(slopes[s]));
      check(u_apb.shadow.bmode_slope == slopes[s] && u_apb.shadow.bmode_floor == floors[f],
            $sformatf("model shadow A %0d, F %0d after writing 0x%08h", u_apb.shadow.bmode_slope,
                      u_apb.shadow.bmode_floor, value));
    end
  repeat (8) begin
    value = $urandom;
    bmode_write(REG_BMODE, value);
    u_apb.read_check(REG_BMODE, value & REGS_BMODE_BITS);
  end
  bmode_value = value;

  // every GAIN entry, its upper half never read back and never a sign
  for (int j = 0; j < GAIN_POINTS; j++) begin
    value = {16'($urandom), corners[j%6]};
    bmode_write(TBL_GAIN + 16'(4 * j), value);
    check_waits($sformatf("GAIN[%0d] write", j), REG_WAITS);
    u_apb.read_check(TBL_GAIN + 16'(4 * j), value & REGS_GAIN_BITS);
    check(u_apb.shadow.gain[j] == regs_gain_value(value), $sformatf(
          "model shadow g_%0d is %0d after writing 0x%08h, expected %0d", j, u_apb.shadow.gain[j],
          value, regs_gain_value(value)));
    gain_words[j] = value;
  end
  regs_read_all("every entry written", bmode_value, gain_words);

  // byte strobes
  for (int s = 0; s < 16; s++) begin
    int j = $urandom_range(GAIN_POINTS - 1);
    logic [APB_ADDR_W-1:0] entry = TBL_GAIN + 16'(4 * j);
    logic [31:0] mask = regs_strobe_mask(4'(s));
    value = $urandom;
    regs_write_strobed(REG_BMODE, value, 4'(s));
    bmode_value = ((bmode_value & ~mask) | (value & mask)) & REGS_BMODE_BITS;
    u_apb.read_check(REG_BMODE, bmode_value);
    check(u_apb.shadow.bmode_word() == bmode_value, $sformatf(
          "model BMODE 0x%08h after strobe %h, expected 0x%08h", u_apb.shadow.bmode_word(), s,
          bmode_value));
    value = $urandom;
    regs_write_strobed(entry, value, 4'(s));
    gain_words[j] = ((gain_words[j] & ~mask) | (value & mask)) & REGS_GAIN_BITS;
    u_apb.read_check(entry, gain_words[j]);
    check(u_apb.shadow.gain[j] == regs_gain_value(gain_words[j]), $sformatf(
          "model g_%0d is %0d after strobe %h, expected %0d", j, u_apb.shadow.gain[j], s,
          regs_gain_value(gain_words[j])));
  end

  // LINE_MODE, bit 20 in byte 2 beside COMPOUND
  mode_value = 32'h0;
  for (int s = 0; s < 16; s++) begin
    logic [31:0] mask = regs_strobe_mask(4'(s));
    value = $urandom;
    regs_write_strobed(REG_LINE_MODE, value, 4'(s));
    mode_value = ((mode_value & ~mask) | (value & mask)) & REGS_LINE_MODE_BITS;
    u_apb.read_check(REG_LINE_MODE, mode_value);
    check(u_apb.shadow.bmode == mode_value[20], $sformatf(
          "model BMODE flag %0b, LINE_MODE 0x%08h", u_apb.shadow.bmode, mode_value));
  end
  regs_write_strobed(REG_LINE_MODE, 32'hFFFF_FFFF, 4'b0100);
  u_apb.read_check(REG_LINE_MODE, (mode_value & 32'h0000_FFFF) | 32'h0011_0000);
  regs_write_strobed(REG_LINE_MODE, 32'h0001_0000, 4'b0100);
  u_apb.read_check(REG_LINE_MODE, (mode_value & 32'h0000_FFFF) | 32'h0001_0000);
  bmode_write(REG_LINE_MODE, 32'h0);
  u_apb.read_check(REG_LINE_MODE, 32'h0);

  // address bits 1:0 are ignored
  for (int offset = 1; offset < 4; offset++) begin
    int j = $urandom_range(GAIN_POINTS - 1);
    value = $urandom;
    u_apb.write(REG_BMODE + 16'(offset), value);
    void'(u_apb.shadow.register_write(REG_BMODE, value));
    bmode_value = value & REGS_BMODE_BITS;
    u_apb.read_check(REG_BMODE + 16'(4 - offset), bmode_value);
    value = $urandom;
    u_apb.write(TBL_GAIN + 16'(4 * j + offset), value);
    void'(u_apb.shadow.register_write(TBL_GAIN + 16'(4 * j), value));
    gain_words[j] = value & REGS_GAIN_BITS;
    u_apb.read_check(TBL_GAIN + 16'(4 * j + 3 - offset), gain_words[j]);
  end
  regs_read_all("aligned reads after unaligned writes", bmode_value, gain_words);

  // unmapped neighbours and aliases
  unmapped.push_back(TBL_GAIN + 16'(4 * GAIN_POINTS));
  unmapped.push_back(TBL_GAIN + 16'(4 * GAIN_POINTS + 4));
  unmapped.push_back(TBL_GAIN + 16'h00FC);
  unmapped.push_back(TBL_GAIN + 16'h0100);
  unmapped.push_back(TBL_GAIN + 16'h09FC);
  unmapped.push_back(REG_BMODE + 16'h4);
  unmapped.push_back(REG_BMODE + 16'h8);
  unmapped.push_back(REG_BMODE + 16'h9C);
  unmapped.push_back(REG_BMODE | 16'h8000);
  unmapped.push_back(TBL_GAIN | 16'h8000);
  unmapped.push_back(TBL_GAIN | 16'h4000);
  if (NUM_RINGS < MAX_RINGS) unmapped.push_back(REG_BMODE - 16'h4);
  u_apb.write(REG_ERROR, 32'((1 << ERR_BITS) - 1));
  foreach (unmapped[i]) begin
    u_apb.write(unmapped[i], $urandom, 4'hF, 1);
    check_waits($sformatf("unmapped write 0x%04h", unmapped[i]), REG_WAITS);
    u_apb.read(unmapped[i], data, 1);
    check_waits($sformatf("unmapped read 0x%04h", unmapped[i]), REG_WAITS);
  end
  regs_read_all("after the unmapped writes", bmode_value, gain_words);
  u_apb.read_check(REG_LINE_MODE, 32'h0);
  u_apb.read_check(REG_ERROR, 32'h0, 32'(1 << ERR_LOCKED) | 32'(1 << ERR_CONFIG));

  // In the large build the word below BMODE is DESKEW[7]
  if (NUM_RINGS == MAX_RINGS) begin
    value = 32'($urandom_range(31, 1));
    u_apb.bf_deskew(MAX_RINGS - 1, int'(value));
    u_apb.read_check(REG_BMODE - 16'h4, value);
    u_apb.read_check(REG_BMODE, bmode_value);
    u_apb.bf_deskew(MAX_RINGS - 1, 0);
  end
endtask

// ---------------------------------------------------------------------------
// Sign of the gain entries
// ---------------------------------------------------------------------------
// Entries written with junk in bits 31:16, every one negative, under a line
// of 4,096 samples at D = 4 whose pairs reach g_0 to g_32. Each entry but
// g_0 = -32,768 is placed from the line without the flag so that the pair at
// its own depth (the last pair for g_32) lies inside the displayed range.
// The unsigned reading, 65,536 higher, must then move some byte of the line
// for every entry on its own.
task automatic test_bmode_regs_gain_sign();
  int cells = LINE_MAX / 4;
  int span = bmode_span(REGS_SLOPE);
  longint words[];
  int gain[GAIN_POINTS];
  int unsigned_gain[GAIN_POINTS];
  int floor_level, index, negative;
  int bytes[], wanted[], rival[];
  tb_line line;
  longint unused[];
  bmode_level_line(LINE_MAX, DECIM_4, 900.0, 1);
  bmode_plain("signed gains", words);
  if (words.size() != 2 * cells) return;

  // entries placed against the level at their depth
  floor_level = bmode_centre_floor(bmode_median_lambda(cells, words), BMODE_GAIN_MIN / 2,
                                   REGS_SLOPE);
  gain[0] = BMODE_GAIN_MIN;
  for (int j = 1; j < GAIN_POINTS; j++) begin
    int pair = (j * BMODE_SEGMENT / 4 < cells) ? j * BMODE_SEGMENT / 4 : cells - 1;
    longint value = longint'(floor_level) + span / 2 + $urandom_range(4000) - 2000 -
        bmode_rule_lambda(bmode_power(words, pair));
    gain[j] = int'((value > -1) ? -1 : (value < BMODE_GAIN_MIN) ? BMODE_GAIN_MIN : value);
  end

  negative = 0;
  for (int j = 0; j < GAIN_POINTS; j++) begin
    logic [31:0] value = {16'($urandom), 16'(gain[j])};
    bmode_write(TBL_GAIN + 16'(4 * j), value);
    check(u_apb.shadow.gain[j] == gain[j], $sformatf(
          "model g_%0d is %0d after writing 0x%08h", j, u_apb.shadow.gain[j], value));
    unsigned_gain[j] = int'(value[15:0]);
    if (gain[j] < 0) negative++;
  end
  bmode_fields(REGS_SLOPE, floor_level);
  commit_now();
  bmode_line("signed gains", line, bytes, unused, index);
  if (line == null) return;
  bmode_rule_bytes(line.cfg, words, REGS_SLOPE, floor_level, gain, wanted);
  bmode_rule_bytes(line.cfg, words, REGS_SLOPE, floor_level, unsigned_gain, rival);
  check(wanted.size() == cells && regs_differ(bytes, wanted) == 0, $sformatf(
        "signed gains: %0d of %0d bytes differ from the rule", regs_differ(bytes, wanted),
        wanted.size()));
  check(negative == GAIN_POINTS && regs_differ(wanted, rival) > 0, $sformatf(
        "signed gains: %0d negative entries, the unsigned table gives the same bytes", negative));

  // each entry read unsigned on its own
  for (int j = 0; j < GAIN_POINTS; j++) begin
    int single[GAIN_POINTS] = gain;
    single[j] = unsigned_gain[j];
    bmode_rule_bytes(line.cfg, words, REGS_SLOPE, floor_level, single, rival);
    check(regs_differ(wanted, rival) > 0, $sformatf(
          "signed gains: g_%0d = %0d read as %0d gives the same bytes", j, gain[j], single[j]));
  end

  for (int j = 0; j < GAIN_POINTS; j++)
    u_apb.read_check(TBL_GAIN + 16'(4 * j), 32'(unsigned_gain[j]));
  u_front_end.tone_amplitude = 0.0;
endtask

// ---------------------------------------------------------------------------
// Refused commits
// ---------------------------------------------------------------------------
// One refused commit of the shadow set. CONFIG_CAUSE, ERROR.CONFIG and
// irq_o follow it, and the next line still carries the active set.
task automatic regs_refuse(string what, int expected, longint words[], tb_config active,
                           tb_config refused_set);
  int applied = scan.commit_applied;
  int model_causes = u_apb.shadow.causes(NUM_RINGS);
  logic [31:0] data;
  tb_line line;
  int bytes[], index;
  longint unused[];
  check(model_causes == expected, $sformatf(
        "%s: model causes 0x%03h, the specification gives 0x%03h", what, model_causes, expected));
  u_apb.write(REG_ERROR, 32'(1 << ERR_CONFIG));
  check(irq === 1'b0, $sformatf("%s: irq_o high before the commit", what));
  commit_now();
  u_apb.read_check(REG_CONFIG_CAUSE, 32'(expected));
  u_apb.read_check(REG_ERROR, 32'(1 << ERR_CONFIG), 32'(1 << ERR_CONFIG) | 32'(1 << ERR_LOCKED));
  u_apb.read_check(REG_STATUS, 32'h0, 32'(1 << STATUS_BUSY) | 32'(1 << STATUS_ARMED));
  check(irq === 1'b1, $sformatf("%s: irq_o low with ERROR.CONFIG enabled", what));
  check(scan.commit_applied == applied, $sformatf("%s: the model applied the set", what));

  // the shadow keeps the refused set
  u_apb.read_check(REG_LINE_MODE, u_apb.shadow.line_mode_word());
  u_apb.read_check(REG_BMODE, refused_set.bmode_word());
  u_apb.read_check(TBL_GAIN + 16'(4 * GAIN_POINTS - 4),
                   32'(refused_set.gain[GAIN_POINTS-1]) & REGS_GAIN_BITS);

  // the causes outlive a write to CONFIG_CAUSE, the clear of ERROR.CONFIG
  // and the next line
  u_apb.write(REG_CONFIG_CAUSE, 32'hFFFF_FFFF, 4'hF, 1);
  u_apb.read_check(REG_CONFIG_CAUSE, 32'(expected));
  u_apb.write(REG_ERROR, 32'(1 << ERR_CONFIG));
  u_apb.read_check(REG_ERROR, 32'h0, 32'(1 << ERR_CONFIG));
  check(irq === 1'b0, $sformatf("%s: irq_o high after ERROR.CONFIG was cleared", what));
  bmode_line(what, line, bytes, unused, index);
  regs_check_bytes(what, line, words, active, refused_set);
  u_apb.read_check(REG_CONFIG_CAUSE, 32'(expected));
endtask

task automatic regs_refuse_scanning(string what, int expected, longint words[],
                                    tb_config active, tb_config refused_set);
  int n = scan.active.scan_count;
  longint low = scan.active.scan[0] - 4 + count_offset;
  longint high = scan.active.scan[n-1] + 4 + count_offset;
  int applied = scan.commit_applied;
  int first;
  check(u_apb.shadow.causes(NUM_RINGS) == expected, $sformatf(
        "%s: model causes 0x%03h, the specification gives 0x%03h", what,
        u_apb.shadow.causes(NUM_RINGS), expected));
  set_scan(1);
  travel(low, 2);
  travel(scan.active.scan[n/2] + count_offset, 4);
  check(scan.last_fired != null && !scan.frame_ended, $sformatf(
        "%s: no line fired inside the sweep", what));
  first = fired_log.size();
  u_apb.write(REG_ERROR, 32'(1 << ERR_CONFIG) | 32'(1 << ERR_LOCKED));
  commit_armed();
  repeat (scan.READY_BOUND + 200) @(posedge clk);
  #1;
  u_apb.read_check(REG_STATUS, 32'h0, 32'(1 << STATUS_BUSY) | 32'(1 << STATUS_ARMED));
  u_apb.read_check(REG_CONFIG_CAUSE, 32'(expected));
  u_apb.read_check(REG_ERROR, 32'(1 << ERR_CONFIG), 32'(1 << ERR_CONFIG));
  check(irq === 1'b1, $sformatf("%s: irq_o low with ERROR.CONFIG enabled", what));
  check(!scan.commit_armed && scan.commit_applied == applied, $sformatf(
        "%s: the model still holds the commit (armed %0b, %0d applied)", what,
        scan.commit_armed, scan.commit_applied - applied));

  // shadow writes are taken again
  bmode_write(REG_BMODE, refused_set.bmode_word());
  bmode_write(TBL_GAIN, 32'(refused_set.gain[0]) & REGS_GAIN_BITS);
  u_apb.read_check(REG_ERROR, 32'h0, 32'(1 << ERR_LOCKED));

  travel(high, 4);
  travel(low, 4);
  wait_records();
  set_scan(0);
  check(scan.commit_applied == applied && fired_log.size() - first >= n, $sformatf(
        "%s: %0d commits applied, %0d lines after the refusal", what,
        scan.commit_applied - applied, fired_log.size() - first));
  for (int i = first; i < fired_log.size(); i++)
    regs_check_bytes($sformatf("%s, line %0d", what, i - first), fired_log[i], words, active,
                     refused_set);
  bmode_write(REG_LINE_MODE, active.line_mode_word());
endtask

task automatic test_bmode_regs_refused();
  int bmode_cause = 1 << CAUSE_BMODE;
  longint words[];
  tb_config active, refused_set;
  int taps[WALL_TAPS];
  int none[CHIPS_MAX];
  int filter[CHIP_TAPS];
  tb_line line;
  int bytes[], index;
  longint unused[];
  foreach (none[j]) none[j] = 0;
  foreach (filter[t]) filter[t] = 0;
  regs_setup(3, words);
  regs_detector(words);
  commit_now();
  active = u_apb.shadow.copy();
  bmode_line("active set", line, bytes, unused, index);

  // every refused set carries new detector values, so a line of it would show
  regs_new_gains();
  regs_new_slope_floor();
  refused_set = u_apb.shadow.copy();
  u_apb.write(REG_IRQ_ENABLE, 32'(1 << ERR_CONFIG));

  // each BMODE rule alone
  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_RF, DECIM_4, 0, 0, 1));
  regs_refuse("RF line", bmode_cause, words, active, refused_set);
  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_IQ, DECIM_4, 1, 0, 1));
  regs_refuse("Doppler line", bmode_cause, words, active, refused_set);

  // with causes of other kinds
  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_RF, DECIM_4, 1, 0, 1));
  regs_refuse("Doppler RF line", bmode_cause | (1 << CAUSE_DOPPLER), words, active, refused_set);
  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_IQ, DECIM_2, 1, 0, 1));
  regs_refuse("Doppler line at D = 2", bmode_cause | (1 << CAUSE_DOPPLER), words, active,
              refused_set);

  // a B-mode IQ line refused for its length alone
  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_IQ, DECIM_4, 0, 0, 1));
  u_apb.write(REG_LINE_SAMPLES, 32'd48);
  u_apb.shadow.samples = 48;
  regs_refuse("IQ line, N = 48", 1 << CAUSE_LENGTH, words, active, refused_set);
  u_apb.write(REG_LINE_SAMPLES, 32'(REGS_SAMPLES));
  u_apb.shadow.samples = REGS_SAMPLES;

  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_RF, DECIM_4, 0, 0, 1));
  u_apb.write(REG_LINE_ZONE_MASK, 32'h0);
  u_apb.shadow.zone_mask = 0;
  regs_refuse("RF line, no zone", bmode_cause | (1 << CAUSE_EMPTY_MASK), words, active,
              refused_set);

  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_IQ, DECIM_4, 1, 0, 1));
  quiet_zone(1, 0, 0, $urandom_range(40), 0);
  u_apb.write(REG_LINE_ZONE_MASK, 32'h3);
  u_apb.shadow.zone_mask = 3;
  regs_refuse("Doppler line, zone 1 at depth 0", bmode_cause | (1 << CAUSE_ZONE_ORDER), words,
              active, refused_set);

  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_RF, DECIM_4, 0, 0, 1));
  quiet_zone(1, 64, 64, $urandom_range(40), 0);
  quiet_zone(2, 100, 0, $urandom_range(40), 0);
  u_apb.write(REG_LINE_ZONE_MASK, 32'h7);
  u_apb.shadow.zone_mask = 7;
  regs_refuse("RF line, overlapping crossfades", bmode_cause | (1 << CAUSE_OVERLAP), words,
              active, refused_set);
  u_apb.write(REG_LINE_ZONE_MASK, 32'h1);
  u_apb.shadow.zone_mask = 1;

  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_IQ, DECIM_4, 1, 0, 1));
  u_apb.write(REG_SCAN_CONFIG, 32'(SCAN_ENTRIES + 1) | (32'h1 << SCAN_BIDIR));
  u_apb.shadow.scan_count = SCAN_ENTRIES + 1;
  regs_refuse("Doppler line, 513 scan entries", bmode_cause | (1 << CAUSE_SCAN), words, active,
              refused_set);
  u_apb.write(REG_SCAN_CONFIG, 32'(REGS_ENTRIES) | (32'h1 << SCAN_BIDIR));
  u_apb.shadow.scan_count = REGS_ENTRIES;

  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_RF, DECIM_4, 0, 0, 1));
  u_apb.bf_ring(0, 0, 16, active.join_depth[0], active.ramp_len[0]);
  regs_refuse("RF line, ring 0 with positive sag", bmode_cause | (1 << CAUSE_GEOMETRY), words,
              active, refused_set);
  u_apb.bf_ring(0, active.rho_sq[0], active.sag[0], active.join_depth[0], active.ramp_len[0]);

  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_IQ, DECIM_4, 1, 0, 1));
  u_apb.bf_code(0, 1, 0, 0, 4, 0, none, none, filter);
  regs_refuse("Doppler line, coded zone of no chips", bmode_cause | (1 << CAUSE_CODE), words,
              active, refused_set);
  clear_code(0);

  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_IQ, DECIM_RSVD, 1, 0, 1));
  regs_refuse("Doppler line, decimation code 3", bmode_cause | (1 << CAUSE_MODE), words, active,
              refused_set);

  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_RF, DECIM_4, 0, 1, 1));
  u_apb.write(REG_LINE_SAMPLES, 32'(LINE_MAX + LINE_STEP));
  u_apb.shadow.samples = LINE_MAX + LINE_STEP;
  regs_refuse("RF compound line, N = 4,112",
              bmode_cause | (1 << CAUSE_LENGTH) | (1 << CAUSE_COMPOUND), words, active,
              refused_set);

  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_RF, DECIM_4, 1, 0, 1));
  u_apb.write(REG_LINE_SAMPLES, 32'd48);
  u_apb.shadow.samples = 48;
  u_apb.write(REG_LINE_ZONE_MASK, 32'h0);
  u_apb.shadow.zone_mask = 0;
  u_apb.bf_ring(NUM_RINGS - 1, RHO_SQ_MIN - 1, 0, active.join_depth[NUM_RINGS-1],
                active.ramp_len[NUM_RINGS-1]);
  regs_refuse("Doppler RF line, N = 48, no zone, short ring",
              bmode_cause | (1 << CAUSE_DOPPLER) | (1 << CAUSE_LENGTH) |
                  (1 << CAUSE_EMPTY_MASK) | (1 << CAUSE_GEOMETRY), words, active, refused_set);
  u_apb.bf_ring(NUM_RINGS - 1, active.rho_sq[NUM_RINGS-1], active.sag[NUM_RINGS-1],
                active.join_depth[NUM_RINGS-1], active.ramp_len[NUM_RINGS-1]);
  u_apb.write(REG_LINE_SAMPLES, 32'(REGS_SAMPLES));
  u_apb.shadow.samples = REGS_SAMPLES;
  u_apb.write(REG_LINE_ZONE_MASK, 32'h1);
  u_apb.shadow.zone_mask = 1;

  // Refused inside a sweep, so the frame is still open. The check refuses
  // the set without waiting for a frame end, and the frame ends that follow
  // have nothing to apply.
  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_RF, DECIM_4, 0, 0, 1));
  regs_refuse_scanning("RF line armed inside a sweep", bmode_cause, words, active, refused_set);

  // the same detector values in a legal set are applied
  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_IQ, DECIM_4, 0, 0, 1));
  check(u_apb.shadow.causes(NUM_RINGS) == 0, "the legal set is refused by the model");
  u_apb.write(REG_ERROR, 32'(1 << ERR_CONFIG));
  commit_now();
  u_apb.read_check(REG_CONFIG_CAUSE, 32'h0);
  u_apb.read_check(REG_ERROR, 32'h0, 32'(1 << ERR_CONFIG));
  check(irq === 1'b0, "irq_o high after a legal commit");
  bmode_line("legal set", line, bytes, unused, index);
  regs_check_bytes("legal set", line, words, refused_set, active);
  u_apb.write(REG_IRQ_ENABLE, 32'h0);
endtask

// ---------------------------------------------------------------------------
// Commits applied at a frame end
// ---------------------------------------------------------------------------
// Writes while the commit is armed: every one is refused with PSLVERR and
// sets ERROR.LOCKED, and the shadow keeps the armed set.
task automatic regs_locked_writes(string what, tb_config armed_set);
  logic [31:0] value;
  u_apb.write(REG_ERROR, 32'(1 << ERR_LOCKED));
  u_apb.write(REG_IRQ_ENABLE, 32'(1 << ERR_LOCKED));
  check(irq === 1'b0, $sformatf("%s: irq_o high before a locked write", what));
  u_apb.read_check(REG_STATUS, 32'(1 << STATUS_BUSY) | 32'(1 << STATUS_ARMED),
                   32'(1 << STATUS_BUSY) | 32'(1 << STATUS_ARMED));

  u_apb.write(REG_BMODE, ~armed_set.bmode_word(), 4'hF, 1);
  check_waits($sformatf("%s: locked BMODE write", what), REG_WAITS);
  u_apb.read_check(REG_ERROR, 32'(1 << ERR_LOCKED), 32'(1 << ERR_LOCKED));
  check(irq === 1'b1, $sformatf("%s: irq_o low with ERROR.LOCKED enabled", what));
  for (int s = 1; s < 16; s++) u_apb.write(REG_BMODE, $urandom, 4'(s), 1);
  u_apb.read_check(REG_BMODE, armed_set.bmode_word());
  for (int j = 0; j < GAIN_POINTS; j++) begin
    value = $urandom;
    if (value[15:0] == 16'(armed_set.gain[j])) value[15:0] = ~value[15:0];
    u_apb.write(TBL_GAIN + 16'(4 * j), value, 4'hF, 1);
    check_waits($sformatf("%s: locked GAIN[%0d] write", what, j), REG_WAITS);
    u_apb.read_check(TBL_GAIN + 16'(4 * j), 32'(armed_set.gain[j]) & REGS_GAIN_BITS);
  end
  value = armed_set.line_mode_word() ^ (32'h1 << BMODE_BIT);
  u_apb.write(REG_LINE_MODE, value, 4'hF, 1);
  u_apb.write(REG_LINE_MODE, value, 4'b0100, 1);
  u_apb.read_check(REG_LINE_MODE, armed_set.line_mode_word());

  // LOCKED is set again by the next locked write after a clear
  u_apb.write(REG_ERROR, 32'(1 << ERR_LOCKED));
  u_apb.read_check(REG_ERROR, 32'h0, 32'(1 << ERR_LOCKED));
  check(irq === 1'b0, $sformatf("%s: irq_o high after ERROR.LOCKED was cleared", what));
  u_apb.write(TBL_GAIN + 16'(4 * $urandom_range(GAIN_POINTS - 1)), $urandom, 4'hF, 1);
  u_apb.read_check(REG_ERROR, 32'(1 << ERR_LOCKED), 32'(1 << ERR_LOCKED));

  // a second commit is no error and changes nothing
  u_apb.write(REG_CMD, 32'(1 << CMD_COMMIT));
  u_apb.read_check(REG_STATUS, 32'(1 << STATUS_BUSY) | 32'(1 << STATUS_ARMED),
                   32'(1 << STATUS_BUSY) | 32'(1 << STATUS_ARMED));
  u_apb.write(REG_IRQ_ENABLE, 32'h0);
  u_apb.write(REG_ERROR, 32'(1 << ERR_LOCKED));
endtask

// A commit armed inside a sweep, with the encoder run to the far end of the
// table and back. The lines of the sweep carry the old set and those of the
// sweep back the new one. The crossing of the last entry ends the frame while
// its line is in flight, so the apply is decided in the cycle after its line
// done and STATUS.ARMED clears two cycles later. STATUS is read in cycle
// done + 2 + late.
task automatic regs_sweep(string what, bit reverse_sweep, int change, bit locked, int late,
                          longint words[]);
  int n = scan.active.scan_count;
  longint low = scan.active.scan[0] - 4 + count_offset;
  longint high = scan.active.scan[n-1] + 4 + count_offset;
  longint middle = reverse_sweep ? scan.active.scan[n/2] - 1 + count_offset :
      scan.active.scan[n/2-1] + count_offset;
  int applied = scan.commit_applied;
  int last_entry = reverse_sweep ? 0 : n - 1;
  tb_config old_values, new_values;
  int first, turn;
  longint decision, done;
  tb_line last;

  travel(reverse_sweep ? high : low, 2);
  first = fired_log.size();
  travel(middle, 4);
  check(scan.last_fired != null && scan.last_fired.reverse == reverse_sweep && !scan.frame_ended,
        $sformatf("%s: no line fired inside the sweep", what));
  old_values = scan.active;
  check(regs_same_detector(old_values, u_apb.shadow), $sformatf(
        "%s: the shadow differs from the active set before the change", what));
  regs_change(change);
  new_values = u_apb.shadow.copy();
  commit_armed();
  if (locked) begin
    longint commit_edge = u_apb.last_done_cycle;

    // the write right behind CMD.COMMIT finds the commit armed
    u_apb.write(TBL_GAIN + 16'(4 * $urandom_range(2)), $urandom, 4'hF, 1);
    check(u_apb.last_setup_cycle == commit_edge + 1, $sformatf(
          "%s: first access cycle %0d, CMD.COMMIT took effect at edge %0d", what,
          u_apb.last_setup_cycle, commit_edge));
    regs_locked_writes(what, new_values);
  end
  repeat (scan.READY_BOUND + 200) @(posedge clk);
  u_apb.read_check(REG_STATUS, 32'(1 << STATUS_ARMED), 32'(1 << STATUS_ARMED));
  check(scan.commit_applied == applied, $sformatf("%s: applied inside the sweep", what));

  travel(reverse_sweep ? scan.active.scan[0] + count_offset :
         scan.active.scan[n-1] - 1 + count_offset, 4);
  sta_scan_step(what, reverse_sweep ? -1 : 1, 0, decision);
  u_encoder.hold(TX_TO_DECODE + 4);
  last = scan.last_fired;
  check(last != null && last.position == scan.active.scan[last_entry] &&
          last.decode_cycle + STEP_DECISION - TX_TO_DECODE == decision,
        $sformatf("%s: no line fired on the last entry in cycle %0d", what, decision));
  done = linedone_cycle(last.cfg, 0, decision + STA_SCAN_FIRST_T0);
  check(last.done_cycle == done, $sformatf(
        "%s: line done of the last line in cycle %0d, the model gives %0d", what, done,
        last.done_cycle));
  sta_scan_status_at(what, done + 2 + late, done + 1 + REGS_APPLIED, done);
  sta_scan_status_at(what, done + 5 + late, done + 1 + REGS_APPLIED, done);
  travel(reverse_sweep ? low : high, 4);
  turn = fired_log.size();
  travel(reverse_sweep ? high : low, 4);
  wait_records();
  u_apb.read_check(REG_STATUS, 32'h0, 32'(1 << STATUS_ARMED));
  check(scan.commit_applied == applied + 1, $sformatf(
        "%s: the model applied %0d commits", what, scan.commit_applied - applied));
  check(turn - first >= n / 2 + 1 && fired_log.size() - turn >= n, $sformatf(
        "%s: %0d lines before the frame end and %0d after it", what, turn - first,
        fired_log.size() - turn));
  for (int i = first; i < fired_log.size(); i++) begin
    tb_line line = fired_log[i];
    bit old_set = i < turn;
    check(line.reverse == (old_set ? reverse_sweep : !reverse_sweep), $sformatf(
          "%s: line %0d fired %s", what, line.number, line.reverse ? "in reverse" : "forward"));
    if (old_set)
      regs_check_bytes($sformatf("%s, old line %0d", what, i - first), line, words, old_values,
                       new_values);
    else
      regs_check_bytes($sformatf("%s, new line %0d", what, i - first), line, words, new_values,
                       old_values);
  end
  if (locked) begin
    u_apb.read_check(REG_BMODE, new_values.bmode_word());
    bmode_write(REG_BMODE, new_values.bmode_word());
    u_apb.read_check(REG_ERROR, 32'h0, 32'(1 << ERR_LOCKED));
  end
endtask

task automatic test_bmode_regs_locked();
  longint words[];
  regs_setup(3, words);
  regs_detector(words);
  commit_now();
  set_scan(1);
  regs_sweep("gains armed forward", 0, 0, 1, 0, words);
  regs_sweep("slope and floor armed in reverse", 1, 1, 1, 1, words);
  set_scan(0);
endtask

task automatic test_bmode_regs_frame_apply();
  longint words[];
  regs_setup(3, words);
  regs_detector(words);
  commit_now();
  set_scan(1);
  regs_sweep("gains alone, forward", 0, 0, 0, 0, words);
  regs_sweep("gains alone, reverse", 1, 0, 0, 1, words);
  regs_sweep("slope and floor alone, forward", 0, 1, 0, 1, words);
  regs_sweep("slope and floor alone, reverse", 1, 1, 0, 0, words);
  set_scan(0);
endtask

// ---------------------------------------------------------------------------
// Requests around an apply decided in D
// ---------------------------------------------------------------------------
// One transfer whose first access cycle is `target`
task automatic regs_access_at(string what, longint target, bit write,
                              logic [APB_ADDR_W-1:0] address, logic [31:0] value,
                              output logic [31:0] data, output bit error);
  if (cycle > target - 1)
    check(0, $sformatf("%s: cycle %0d is past the access in cycle %0d", what, cycle, target));
  while (cycle < target - 1) @(posedge clk);
  if ($time != u_apb.edge_time + 1) #1;
  u_apb.transfer(write, address, value, 4'hF, data, error);
  check(u_apb.last_setup_cycle == target, $sformatf(
        "%s: first access cycle %0d, intended %0d", what, u_apb.last_setup_cycle, target));
endtask

// The line fired on `entry` is followed by a commit, which the step back over
// the same entry applies in D. That step's crossing fires with the new set,
// and one access meets the apply in cycle D + offset.
task automatic regs_apply_round(string what, bit reverse_sweep, int change, regs_access_e access,
                                int offset, longint words[]);
  int n = scan.active.scan_count;
  int entry = 2 + $urandom_range(n - 4);
  int applied = scan.commit_applied;

  // Only g_0 to g_2 reach a line of 256 samples, so a gain write that the
  // apply took up by mistake shows in the crossing's bytes.
  int j = $urandom_range(REGS_SAMPLES >> GAIN_SEG_SHIFT);
  longint low = scan.active.scan[0] - 4 + count_offset;
  longint high = scan.active.scan[n-1] + 4 + count_offset;
  longint sample_edge, decision, step_decision;
  logic [APB_ADDR_W-1:0] address;
  logic [31:0] value, data;
  bit write, error;
  bit refused = offset < REGS_APPLIED;
  tb_config old_values, new_values;
  tb_line inner, crossing;

  regs_restore_shadow();
  travel(reverse_sweep ? high : low, 2);
  travel(reverse_sweep ? scan.active.scan[entry] - 1 + count_offset :
         scan.active.scan[entry] + count_offset, 4);
  inner = scan.last_fired;
  check(inner != null && inner.reverse == reverse_sweep &&
          inner.position == scan.active.scan[entry],
        $sformatf("%s: no line fired on entry %0d", what, entry));
  old_values = scan.active;
  check(regs_same_detector(old_values, u_apb.shadow), $sformatf(
        "%s: the shadow differs from the active set before the change", what));
  regs_change(change);
  new_values = u_apb.shadow.copy();
  commit_armed();
  repeat (scan.READY_BOUND + 200) @(posedge clk);
  while (cycle <= inner.done_cycle + REGS_MARGIN) @(posedge clk);
  u_apb.write(REG_ERROR, 32'(1 << ERR_LOCKED));
  u_apb.read_check(REG_STATUS, 32'(1 << STATUS_ARMED), 32'(1 << STATUS_ARMED));
  check(scan.commit_applied == applied, $sformatf("%s: applied before the step", what));

  case (access)
    REGS_WRITE_BMODE: begin
      write   = 1;
      address = REG_BMODE;
      value   = $urandom;
      if ((value & REGS_BMODE_BITS) == new_values.bmode_word()) value = ~value;
    end
    REGS_WRITE_GAIN: begin
      write   = 1;
      address = TBL_GAIN + 16'(4 * j);
      value   = $urandom;
      if (value[15:0] == 16'(new_values.gain[j])) value[15:0] = ~value[15:0];
    end
    REGS_WRITE_MODE: begin
      write   = 1;
      address = REG_LINE_MODE;
      value   = new_values.line_mode_word() ^ (32'h1 << BMODE_BIT);
    end
    REGS_READ_STATUS: begin
      write   = 0;
      address = REG_STATUS;
      value   = 0;
    end
    default: begin
      write   = 0;
      address = REG_BMODE;
      value   = 0;
    end
  endcase

  // the step back over the entry, and the access
  sample_edge = cycle + 40;
  decision = sample_edge + LINEDONE_STEP;
  fork
    sta_scan_step(what, reverse_sweep ? 1 : -1, sample_edge, step_decision);
    regs_access_at(what, decision + offset, write, address, value, data, error);
  join
  u_encoder.hold(TX_TO_DECODE + 4);
  crossing = scan.last_fired;
  check(scan.commit_applied == applied + 1 && crossing != inner && crossing != null &&
          crossing.decode_cycle + STEP_DECISION - TX_TO_DECODE == decision,
        $sformatf("%s: the model did not apply the set and fire the crossing in cycle %0d", what,
                  decision));

  // the access against the rule of its cycle
  if (write) begin
    check(error == refused, $sformatf(
          "%s: write 0x%04h = 0x%08h in cycle D + %0d, pslverr %0b, expected %0b", what, address,
          value, offset, error, refused));
    check(u_apb.last_wait == REG_WAITS, $sformatf(
          "%s: write in cycle D + %0d took %0d wait states", what, offset, u_apb.last_wait));
    if (!refused) check(u_apb.shadow.register_write(address, value), "the model takes no write");
    u_apb.read_check(REG_ERROR, refused ? 32'(1 << ERR_LOCKED) : 32'h0, 32'(1 << ERR_LOCKED));
    u_apb.read_check(address, u_apb.shadow.register_value(address));
    if (refused)
      check(u_apb.shadow.register_value(address) == new_values.register_value(address), $sformatf(
            "%s: the model shadow of 0x%04h moved", what, address));
  end else if (access == REGS_READ_STATUS) begin
    check(!error && (data & REGS_STATUS_BITS) ==
            (refused ? 32'(1 << STATUS_BUSY) | 32'(1 << STATUS_ARMED) : 32'h0),
          $sformatf("%s: STATUS 0x%08h (pslverr %0b) in cycle D + %0d", what, data, error, offset));
  end else begin
    check(!error && data == new_values.bmode_word(), $sformatf(
          "%s: BMODE 0x%08h (pslverr %0b) in cycle D + %0d, the shadow holds 0x%08h", what, data,
          error, offset, new_values.bmode_word()));
  end

  // the lines on either side of the apply
  wait_records();
  regs_check_bytes($sformatf("%s, line before D", what), inner, words, old_values, new_values);
  regs_check_bytes($sformatf("%s, crossing of D", what), crossing, words, new_values, old_values);
  check(crossing.reverse == !reverse_sweep && crossing.position == scan.active.scan[entry],
        $sformatf("%s: crossing of D fired at %0d %s", what, crossing.position,
                  crossing.reverse ? "in reverse" : "forward"));
endtask

task automatic test_bmode_regs_apply_cycle();
  longint words[];
  regs_setup(1, words);
  regs_detector(words);
  commit_now();
  set_scan(1);
  regs_apply_round("BMODE write in D + 1", 0, 0, REGS_WRITE_BMODE, 1, words);
  regs_apply_round("BMODE write in D + 2", 1, 1, REGS_WRITE_BMODE, 2, words);
  regs_apply_round("GAIN write in D", 0, 1, REGS_WRITE_GAIN, 0, words);
  regs_apply_round("GAIN write in D + 1", 1, 0, REGS_WRITE_GAIN, 1, words);
  regs_apply_round("GAIN write in D + 2", 0, 0, REGS_WRITE_GAIN, 2, words);
  regs_apply_round("LINE_MODE write in D + 1", 1, 1, REGS_WRITE_MODE, 1, words);
  regs_apply_round("LINE_MODE write in D + 2", 0, 0, REGS_WRITE_MODE, 2, words);
  regs_apply_round("STATUS read in D + 1", 1, 0, REGS_READ_STATUS, 1, words);
  regs_apply_round("STATUS read in D + 2", 0, 1, REGS_READ_STATUS, 2, words);
  regs_apply_round("BMODE read in D + 1", 1, 1, REGS_READ_BMODE, 1, words);
  regs_apply_round("BMODE read in D + 2", 0, 0, REGS_READ_BMODE, 2, words);
  set_scan(0);
endtask

// ---------------------------------------------------------------------------
// CMD.COMMIT around an apply decided in D
// ---------------------------------------------------------------------------
// As in the apply rounds, the step back over `entry` applies the armed set in
// D. A second CMD.COMMIT has its first access cycle in D + offset. From
// D + 1 on it arms the set just applied, which the next frame end applies
// again, and up to D it has no effect. A BMODE write right after it must then
// be locked or be taken, and no line may ever carry the value it wrote.
task automatic regs_commit_round(string what, bit reverse_sweep, int change, int offset,
                                 longint words[]);
  int n = scan.active.scan_count;
  int entry = 2 + $urandom_range(n - 4);
  int applied = scan.commit_applied;
  bit rearmed = offset >= REGS_REARMED;
  bit new_reverse = !reverse_sweep;
  int last_entry = new_reverse ? 0 : n - 1;
  int late = $urandom_range(1);
  logic [31:0] armed_bits = 32'(1 << STATUS_BUSY) | 32'(1 << STATUS_ARMED);
  longint low = scan.active.scan[0] - 4 + count_offset;
  longint high = scan.active.scan[n-1] + 4 + count_offset;
  longint sample_edge, decision, step_decision, armed_cycle, done;
  logic [31:0] data, moved;
  bit error;
  tb_config old_values, new_values, moved_values;
  tb_line inner, crossing, last;
  int first, turn;

  // a line of the old set inside the sweep, then the commit armed
  regs_restore_shadow();
  travel(reverse_sweep ? high : low, 2);
  travel(reverse_sweep ? scan.active.scan[entry] - 1 + count_offset :
         scan.active.scan[entry] + count_offset, 4);
  inner = scan.last_fired;
  check(inner != null && inner.reverse == reverse_sweep &&
          inner.position == scan.active.scan[entry],
        $sformatf("%s: no line fired on entry %0d", what, entry));
  old_values = scan.active;
  check(regs_same_detector(old_values, u_apb.shadow), $sformatf(
        "%s: the shadow differs from the active set before the change", what));
  regs_change(change);
  new_values = u_apb.shadow.copy();
  commit_armed();
  repeat (scan.READY_BOUND + 200) @(posedge clk);
  while (cycle <= inner.done_cycle + REGS_MARGIN) @(posedge clk);
  u_apb.write(REG_ERROR, 32'(1 << ERR_LOCKED));
  u_apb.read_check(REG_STATUS, armed_bits, armed_bits);
  check(scan.commit_applied == applied, $sformatf("%s: applied before the step", what));

  // the step back over the entry, and CMD.COMMIT
  sample_edge = cycle + 40;
  decision = sample_edge + LINEDONE_STEP;
  fork
    sta_scan_step(what, reverse_sweep ? 1 : -1, sample_edge, step_decision);
    regs_access_at(what, decision + offset, 1, REG_CMD, 32'(1 << CMD_COMMIT), data, error);
  join
  armed_cycle = u_apb.last_done_cycle;
  scan.arm_commit(u_apb.shadow, armed_cycle, u_apb.scan_dirty);
  u_apb.scan_dirty = 0;
  u_encoder.hold(TX_TO_DECODE + 4);
  crossing = scan.last_fired;
  first = fired_log.size() - 1;
  check(scan.commit_applied == applied + 1 && crossing != inner && crossing != null &&
          crossing.decode_cycle + STEP_DECISION - TX_TO_DECODE == decision,
        $sformatf("%s: the model did not apply the set and fire the crossing in cycle %0d", what,
                  decision));
  check(!error && u_apb.last_wait == REG_WAITS, $sformatf(
        "%s: CMD.COMMIT in cycle D + %0d, pslverr %0b after %0d wait states", what, offset, error,
        u_apb.last_wait));
  check(scan.commit_armed == rearmed, $sformatf(
        "%s: the model holds %0s commit after CMD.COMMIT in cycle D + %0d", what,
        scan.commit_armed ? "a" : "no", offset));

  // the commit of the write, and a BMODE write behind it
  u_apb.read_check(REG_STATUS, rearmed ? armed_bits : 32'h0, armed_bits);
  moved = regs_moved_bmode(new_values);
  moved_values = new_values.copy();
  void'(moved_values.register_write(REG_BMODE, moved));
  u_apb.write(REG_BMODE, moved, 4'hF, rearmed);
  if (!rearmed) void'(u_apb.shadow.register_write(REG_BMODE, moved));
  u_apb.read_check(REG_ERROR, rearmed ? 32'(1 << ERR_LOCKED) : 32'h0, 32'(1 << ERR_LOCKED));
  u_apb.read_check(REG_BMODE, rearmed ? new_values.bmode_word() : moved);

  // on to the last entry, still armed once the check has ended
  travel(new_reverse ? scan.active.scan[0] + count_offset :
         scan.active.scan[n-1] - 1 + count_offset, 4);
  while (cycle < armed_cycle + scan.READY_BOUND + 200) @(posedge clk);
  u_apb.read_check(REG_STATUS, rearmed ? armed_bits : 32'h0, armed_bits);
  check(scan.commit_applied == applied + 1 && scan.commit_armed == rearmed, $sformatf(
        "%s: the model applied %0d commits before the frame end, armed %0b", what,
        scan.commit_applied - applied, scan.commit_armed));

  // the frame end, and STATUS.ARMED either side of the second apply
  sta_scan_step(what, new_reverse ? -1 : 1, 0, decision);
  u_encoder.hold(TX_TO_DECODE + 4);
  last = scan.last_fired;
  check(last != null && last.position == scan.active.scan[last_entry] &&
          last.decode_cycle + STEP_DECISION - TX_TO_DECODE == decision,
        $sformatf("%s: no line fired on the last entry in cycle %0d", what, decision));
  if (last == null) return;
  done = linedone_cycle(last.cfg, 0, decision + STA_SCAN_FIRST_T0);
  check(last.done_cycle == done, $sformatf(
        "%s: line done of the last line in cycle %0d, the model gives %0d", what, done,
        last.done_cycle));
  sta_scan_status_at(what, done + 2 + late, rearmed ? done + 1 + REGS_APPLIED : 0, done);
  sta_scan_status_at(what, done + 5 + late, rearmed ? done + 1 + REGS_APPLIED : 0, done);

  // a sweep after the frame end
  travel(new_reverse ? low : high, 4);
  turn = fired_log.size();
  travel(new_reverse ? high : low, 4);
  wait_records();
  u_apb.read_check(REG_STATUS, 32'h0, armed_bits);
  check(scan.commit_applied == applied + 1 + int'(rearmed), $sformatf(
        "%s: the model applied %0d commits, expected %0d", what, scan.commit_applied - applied,
        1 + int'(rearmed)));
  check(turn - first >= 2 && fired_log.size() - turn >= n, $sformatf(
        "%s: %0d lines before the frame end and %0d after it", what, turn - first,
        fired_log.size() - turn));

  // every line against the set of its side
  regs_check_bytes($sformatf("%s, line before D", what), inner, words, old_values, new_values);
  for (int i = first; i < fired_log.size(); i++) begin
    tb_line line = fired_log[i];
    bit before_end = i < turn;
    check(line.reverse == (before_end ? new_reverse : reverse_sweep), $sformatf(
          "%s: line %0d fired %s", what, line.number, line.reverse ? "in reverse" : "forward"));
    if (before_end)
      regs_check_bytes($sformatf("%s, line %0d after D", what, i - first), line, words,
                       new_values, old_values);
    else
      regs_check_bytes($sformatf("%s, line %0d after the frame end", what, i - turn), line,
                       words, new_values, moved_values);
  end
endtask

task automatic test_bmode_regs_commit_cycle();
  longint words[];
  regs_setup(1, words);
  regs_detector(words);
  commit_now();
  set_scan(1);
  regs_commit_round("CMD.COMMIT in D - 1, forward", 0, 0, -1, words);
  regs_commit_round("CMD.COMMIT in D - 1, reverse", 1, 1, -1, words);
  regs_commit_round("CMD.COMMIT in D, forward", 0, 1, 0, words);
  regs_commit_round("CMD.COMMIT in D, reverse", 1, 0, 0, words);
  regs_commit_round("CMD.COMMIT in D + 1, forward", 0, 0, 1, words);
  regs_commit_round("CMD.COMMIT in D + 1, reverse", 1, 1, 1, words);
  regs_commit_round("CMD.COMMIT in D + 2, forward", 0, 1, 2, words);
  regs_commit_round("CMD.COMMIT in D + 2, reverse", 1, 0, 2, words);
  set_scan(0);
endtask

// ---------------------------------------------------------------------------
// CONFIG_CAUSE held until the next commit is armed
// ---------------------------------------------------------------------------
// The causes of a refused commit read 0 from the cycle in which the next
// commit arms, because they are held only until then. A read in the first
// access cycle after CMD.COMMIT cannot be past the end of that commit's check,
// and a read followed by ERROR with CONFIG still clear is not either.
task automatic regs_cause_armed(string what, int held, output longint armed_cycle);
  logic [31:0] data;
  u_apb.read_check(REG_CONFIG_CAUSE, 32'(held));
  u_apb.bf_commit(armed_cycle, 0);
  scan.arm_commit(u_apb.shadow, armed_cycle, u_apb.scan_dirty);
  u_apb.scan_dirty = 0;
  u_apb.read(REG_CONFIG_CAUSE, data);
  check(u_apb.last_setup_cycle == armed_cycle + 1 && data == 32'h0, $sformatf(
        "%s: CONFIG_CAUSE 0x%03h in cycle %0d, the commit armed in cycle %0d, expected 0", what,
        data, u_apb.last_setup_cycle, armed_cycle));
endtask

task automatic test_bmode_regs_cause_held();
  int bmode_cause = 1 << CAUSE_BMODE;
  int length_cause = 1 << CAUSE_LENGTH;
  int n, checking, applied, turn;
  longint words[];
  longint armed_cycle, low, high;
  logic [31:0] cause, error_bits;
  tb_config active, refused_set, next_set;
  tb_line line;
  int bytes[], index;
  longint unused[];
  regs_setup(3, words);
  regs_detector(words);
  commit_now();
  active = u_apb.shadow.copy();
  u_apb.write(REG_IRQ_ENABLE, 32'(1 << ERR_CONFIG));

  // first refusal, under BMODE
  regs_new_gains();
  regs_new_slope_floor();
  refused_set = u_apb.shadow.copy();
  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_RF, DECIM_4, 0, 0, 1));
  regs_refuse("RF line", bmode_cause, words, active, refused_set);

  // the next commit refused under LENGTH, CONFIG_CAUSE polled through its check
  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_IQ, DECIM_4, 0, 0, 1));
  u_apb.write(REG_LINE_SAMPLES, 32'd48);
  u_apb.shadow.samples = 48;
  check(u_apb.shadow.causes(NUM_RINGS) == length_cause, $sformatf(
        "N = 48: model causes 0x%03h, the specification gives 0x%03h",
        u_apb.shadow.causes(NUM_RINGS), length_cause));
  applied = scan.commit_applied;
  regs_cause_armed("N = 48", bmode_cause, armed_cycle);
  checking = 0;
  do begin
    u_apb.read(REG_CONFIG_CAUSE, cause);
    u_apb.read(REG_ERROR, error_bits);
    if (!error_bits[ERR_CONFIG]) begin
      checking++;
      check(cause == 32'h0, $sformatf(
            "N = 48: CONFIG_CAUSE 0x%03h in cycle %0d before the refusal, expected 0", cause,
            u_apb.last_setup_cycle - 3));
    end
  end while (!error_bits[ERR_CONFIG] && cycle < armed_cycle + scan.READY_BOUND + 200);
  $display("tb_top bmode_regs_cause_held %s: %0d reads before the refusal", build_name, checking);
  check(error_bits[ERR_CONFIG] && cycle <= armed_cycle + scan.READY_BOUND + 200, $sformatf(
        "N = 48: no refusal %0d cycles after the arm", cycle - armed_cycle));
  u_apb.read_check(REG_CONFIG_CAUSE, 32'(length_cause));
  u_apb.read_check(REG_STATUS, 32'h0, 32'(1 << STATUS_BUSY) | 32'(1 << STATUS_ARMED));
  repeat (scan.READY_BOUND + 200) @(posedge clk);
  check(!scan.commit_armed && scan.commit_applied == applied, $sformatf(
        "N = 48: the model still holds the commit (armed %0b, %0d applied)", scan.commit_armed,
        scan.commit_applied - applied));
  u_apb.write(REG_ERROR, 32'(1 << ERR_CONFIG));
  bmode_line("N = 48 refused", line, bytes, unused, index);
  regs_check_bytes("N = 48 refused", line, words, active, refused_set);
  u_apb.read_check(REG_CONFIG_CAUSE, 32'(length_cause));

  // a legal commit armed inside a sweep, applied at the frame end
  u_apb.write(REG_LINE_SAMPLES, 32'(REGS_SAMPLES));
  u_apb.shadow.samples = REGS_SAMPLES;
  regs_new_gains();
  next_set = u_apb.shadow.copy();
  check(next_set.causes(NUM_RINGS) == 0, "legal set: the model refuses it");
  n = scan.active.scan_count;
  low = scan.active.scan[0] - 4 + count_offset;
  high = scan.active.scan[n-1] + 4 + count_offset;
  set_scan(1);
  travel(low, 2);
  travel(scan.active.scan[n/2] + count_offset, 4);
  check(scan.last_fired != null && !scan.frame_ended, "legal set: no line fired inside the sweep");
  applied = scan.commit_applied;
  regs_cause_armed("legal set", length_cause, armed_cycle);
  repeat (scan.READY_BOUND + 200) @(posedge clk);
  u_apb.read_check(REG_STATUS, 32'(1 << STATUS_BUSY) | 32'(1 << STATUS_ARMED),
                   32'(1 << STATUS_BUSY) | 32'(1 << STATUS_ARMED));
  u_apb.read_check(REG_CONFIG_CAUSE, 32'h0);
  check(scan.commit_armed && scan.commit_applied == applied,
        "legal set: the model applied it inside the sweep");
  travel(high, 4);
  turn = fired_log.size();
  travel(low, 4);
  wait_records();
  set_scan(0);
  u_apb.read_check(REG_STATUS, 32'h0, 32'(1 << STATUS_BUSY) | 32'(1 << STATUS_ARMED));
  u_apb.read_check(REG_CONFIG_CAUSE, 32'h0);
  u_apb.read_check(REG_ERROR, 32'h0, 32'(1 << ERR_CONFIG));
  check(scan.commit_applied == applied + 1 && fired_log.size() - turn >= n, $sformatf(
        "legal set: %0d commits applied, %0d lines after the frame end",
        scan.commit_applied - applied, fired_log.size() - turn));
  for (int i = turn; i < fired_log.size(); i++)
    regs_check_bytes($sformatf("legal set, line %0d", i - turn), fired_log[i], words, next_set,
                     active);
  u_apb.write(REG_IRQ_ENABLE, 32'h0);
endtask

// ---------------------------------------------------------------------------
// Commits and writes during a scan refill
// ---------------------------------------------------------------------------
// A swap commit that also moves the gains starts a refill. Shadow writes in
// the refill are taken, and a commit armed in it is checked only after it.
task automatic test_bmode_regs_refill();
  longint words[];
  logic [31:0] status;
  tb_config first_set, second_set;
  tb_line line;
  int bytes[], index, polls, applied;
  longint unused[];
  longint armed_cycle, refill_seen, clear_seen;
  bit early;
  regs_setup(3, words);
  regs_detector(words);
  commit_now();

  // swap and gains in one commit, polled until applied
  scan_table(8, 4, REGS_ENTRIES, 1);
  regs_new_gains();
  first_set = u_apb.shadow.copy();
  applied = scan.commit_applied;
  u_apb.bf_commit(armed_cycle, 0);
  scan.arm_commit(u_apb.shadow, armed_cycle, u_apb.scan_dirty);
  u_apb.scan_dirty = 0;
  polls = 0;
  do begin
    u_apb.read(REG_STATUS, status);
    polls++;
  end while (status[STATUS_ARMED] && polls < 2000);
  check((status & REGS_STATUS_LOW) == (32'(1 << STATUS_BUSY) | 32'(1 << STATUS_REFILL)), $sformatf(
        "STATUS 0x%08h after the swap commit, expected BUSY and REFILL alone", status));
  scan.apply_now(cycle);
  check(scan.commit_applied == applied + 1, "the model did not apply the swap commit");

  // shadow writes in the refill, one wait state each
  regs_new_slope_floor();
  check_waits("BMODE write in the refill", REG_WAITS);
  regs_new_gains();
  check_waits("GAIN write in the refill", REG_WAITS);
  second_set = u_apb.shadow.copy();
  u_apb.read_check(TBL_GAIN + 16'(4 * (GAIN_POINTS - 1)),
                   32'(second_set.gain[GAIN_POINTS-1]) & REGS_GAIN_BITS);

  // a commit armed in the refill, locked at once, applied after the refill
  u_apb.bf_commit(armed_cycle, 0);
  scan.arm_commit(u_apb.shadow, armed_cycle, u_apb.scan_dirty);
  u_apb.write(TBL_GAIN, ~(32'(second_set.gain[0])), 4'hF, 1);
  u_apb.read_check(TBL_GAIN, 32'(second_set.gain[0]) & REGS_GAIN_BITS);
  refill_seen = 0;
  clear_seen = 0;
  early = 0;
  polls = 0;
  do begin
    u_apb.read(REG_STATUS, status);
    polls++;
    if (status[STATUS_REFILL]) begin
      refill_seen = u_apb.last_setup_cycle;
      if (!status[STATUS_ARMED]) early = 1;
    end else if (!status[STATUS_ARMED] && clear_seen == 0) clear_seen = u_apb.last_setup_cycle;
  end while (status[STATUS_BUSY] && polls < 4000);
  if (clear_seen == 0) clear_seen = u_apb.last_setup_cycle;
  $display("tb_top bmode_regs_refill %s: refill last seen in cycle %0d, commit applied by %0d",
           build_name, refill_seen, clear_seen);
  check(refill_seen > 0 && !early, $sformatf(
        "commit armed in the refill: refill last seen in cycle %0d, applied during it %0b",
        refill_seen, early));
  check(clear_seen > refill_seen && clear_seen <= refill_seen + 1024 + 12, $sformatf(
        "commit armed in the refill applied by cycle %0d, the refill last seen in cycle %0d",
        clear_seen, refill_seen));
  u_apb.read_check(REG_STATUS, 32'h0, REGS_STATUS_LOW);
  scan.apply_now(cycle);
  check(scan.commit_applied == applied + 2, "the model did not apply the commit of the refill");

  // a line of the second set
  bmode_line("after the refill", line, bytes, unused, index);
  regs_check_bytes("after the refill", line, words, second_set, first_set);
endtask

// ---------------------------------------------------------------------------
// LINE_MODE bit 20 without a commit
// ---------------------------------------------------------------------------
// Background writes that flip the shadow flag while lines fire
task automatic regs_flip_flag(ref bit stop);
  while (!stop) begin
    bmode_write(REG_LINE_MODE, u_apb.shadow.line_mode_word() ^ (32'h1 << BMODE_BIT));
    repeat ($urandom_range(60, 5)) @(posedge clk);
    #1;
  end
endtask

task automatic test_bmode_regs_mode_bit();
  longint words[], seen_words[];
  tb_config detector_set, changed_set;
  tb_line line;
  int bytes[], index, first;
  bit stop;
  regs_setup(3, words);
  regs_detector(words);
  commit_now();
  detector_set = u_apb.shadow.copy();

  // flag cleared and detector values changed in the shadow alone
  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_IQ, DECIM_4, 0, 0, 0));
  regs_new_gains();
  regs_new_slope_floor();
  changed_set = u_apb.shadow.copy();
  changed_set.bmode = 1;
  u_apb.read_check(REG_LINE_MODE, regs_mode_word(MODE_IQ, DECIM_4, 0, 0, 0));
  u_apb.read_check(REG_STATUS, 32'h0, 32'(1 << STATUS_BUSY) | 32'(1 << STATUS_ARMED));
  for (int i = 0; i < 2; i++) begin
    bmode_line("flag cleared without a commit", line, bytes, seen_words, index);
    regs_check_bytes("flag cleared without a commit", line, words, detector_set, changed_set);
  end

  // the commit makes the lines plain
  commit_now();
  bmode_line("flag cleared and committed", line, bytes, seen_words, index);
  regs_check_plain("flag cleared and committed", line, words, seen_words);

  // the flag set again without a commit leaves them plain
  bmode_write(REG_LINE_MODE, regs_mode_word(MODE_IQ, DECIM_4, 0, 0, 1));
  u_apb.read_check(REG_LINE_MODE, regs_mode_word(MODE_IQ, DECIM_4, 0, 0, 1));
  for (int i = 0; i < 2; i++) begin
    bmode_line("flag set without a commit", line, bytes, seen_words, index);
    regs_check_plain("flag set without a commit", line, words, seen_words);
  end

  // committed, the lines take the changed detector values
  commit_now();
  bmode_line("flag set and committed", line, bytes, seen_words, index);
  regs_check_bytes("flag set and committed", line, words, changed_set, detector_set);

  // the flag flipped in the shadow while lines fire in both directions
  first = fired_log.size();
  stop = 0;
  set_scan(1);
  fork
    regs_flip_flag(stop);
    begin
      run_lines(8, 4, 1);
      stop = 1;
    end
  join
  wait_records();
  set_scan(0);
  check(fired_log.size() - first >= 8, $sformatf(
        "%0d lines while the flag flipped", fired_log.size() - first));
  for (int i = first; i < fired_log.size(); i++)
    regs_check_bytes($sformatf("flag flipping, line %0d", i - first), fired_log[i], words,
                     changed_set, detector_set);
endtask

// ---------------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------------
`TB_TEST("bmode_regs_fields", test_bmode_regs_fields())
`TB_TEST("bmode_regs_gain_sign", test_bmode_regs_gain_sign())
`TB_TEST("bmode_regs_refused", test_bmode_regs_refused())
`TB_TEST("bmode_regs_locked", test_bmode_regs_locked())
`TB_TEST("bmode_regs_frame_apply", test_bmode_regs_frame_apply())
`TB_TEST("bmode_regs_apply_cycle", test_bmode_regs_apply_cycle())
`TB_TEST("bmode_regs_refill", test_bmode_regs_refill())
`TB_TEST("bmode_regs_mode_bit", test_bmode_regs_mode_bit())
`TB_TEST("bmode_regs_commit_cycle", test_bmode_regs_commit_cycle())
`TB_TEST("bmode_regs_cause_held", test_bmode_regs_cause_held())

function automatic bit known_bmode_regs_test(string name);
  string names[] = '{
      "bmode_regs_fields",
      "bmode_regs_gain_sign",
      "bmode_regs_refused",
      "bmode_regs_locked",
      "bmode_regs_frame_apply",
      "bmode_regs_apply_cycle",
      "bmode_regs_refill",
      "bmode_regs_mode_bit",
      "bmode_regs_commit_cycle",
      "bmode_regs_cause_held"
  };
  foreach (names[i]) if (names[i] == name) return 1;
  return 0;
endfunction

// =============================================================================
// tb_tests_bmode_reset.svh : resets in and around B-mode lines
// =============================================================================

// ---------------------------------------------------------------------------
// Counts of the specification
// ---------------------------------------------------------------------------
localparam int BMODE_RESET_DETECTOR      = 16;
localparam int BMODE_RESET_LINE_DONE     = 4;
localparam int BMODE_RESET_IQ_TAIL       = 14;
localparam int BMODE_RESET_IQ_DONE       = 34;
localparam int BMODE_RESET_COMPOUND_DONE = 83;
localparam int BMODE_RESET_GAIN_LAST     = GAIN_POINTS - 1;

// first accesses after a release
localparam int BMODE_RESET_READ_BMODE   = 0;
localparam int BMODE_RESET_WRITE_BMODE  = 1;
localparam int BMODE_RESET_READ_GAIN0   = 2;
localparam int BMODE_RESET_WRITE_GAIN0  = 3;
localparam int BMODE_RESET_READ_GAIN32  = 4;
localparam int BMODE_RESET_WRITE_GAIN32 = 5;
localparam int BMODE_RESET_READ_MODE    = 6;
localparam int BMODE_RESET_WRITE_MODE   = 7;
localparam int BMODE_RESET_READ_CAUSE   = 8;
localparam int BMODE_RESET_WRITE_CAUSE  = 9;
localparam int BMODE_RESET_ACCESSES     = 10;

// lines after a release
localparam int BMODE_RESET_NEXT_PLAIN    = 0;
localparam int BMODE_RESET_NEXT_COMPOUND = 1;
localparam int BMODE_RESET_NEXT_STA      = 2;
localparam int BMODE_RESET_NEXT_UNSET    = 3;

// the reads among the first accesses, in turn
function automatic int bmode_reset_read_kind(int round);
  return 2 * (round % (BMODE_RESET_ACCESSES / 2));
endfunction

function automatic logic [APB_ADDR_W-1:0] bmode_reset_address(int kind);
  case (kind / 2)
    0:       return REG_BMODE;
    1:       return TBL_GAIN;
    2:       return TBL_GAIN + 16'(4 * BMODE_RESET_GAIN_LAST);
    3:       return REG_LINE_MODE;
    default: return REG_CONFIG_CAUSE;
  endcase
endfunction

// readable bits of the registers of the first access
function automatic logic [31:0] bmode_reset_bits(int kind);
  case (kind / 2)
    0:       return BMODE_REG_BITS;
    1, 2:    return BMODE_GAIN_BITS;
    default: return 32'hFFFF_FFFF;
  endcase
endfunction

// last IQ pair at the Doppler processor, and line done
function automatic longint bmode_reset_last_pair(tb_line line);
  return line.firings[$].last_word_cycle + BMODE_RESET_IQ_TAIL + (3 * line.cfg.factor() - 1) / SPC;
endfunction

function automatic longint bmode_reset_done(tb_line line);
  tb_config cfg = line.cfg;
  if (cfg.compound)
    return bmode_reset_last_pair(line) + BMODE_RESET_COMPOUND_DONE + cfg.cells() +
        cfg.ensemble / 2;
  return line.firings[$].last_word_cycle + BMODE_RESET_IQ_DONE + (3 * cfg.factor() - 1) / SPC;
endfunction

// the model's line against the timing counts
function automatic void bmode_reset_timing(string what, tb_line line);
  check(line.cfg.bmode && line.firings[0].t0_cycle == sta_reset_decision(line) +
          STA_RESET_DECISION_TO_T0, $sformatf(
        "%s: line %0d, B-mode %0b, T0 in cycle %0d, decision in %0d", what, line.number,
        line.cfg.bmode, line.firings[0].t0_cycle, sta_reset_decision(line)));
  check(line.done_cycle == bmode_reset_done(line), $sformatf(
        "%s: line %0d done in cycle %0d in the model, %0d from the timing counts", what,
        line.number, line.done_cycle, bmode_reset_done(line)));
endfunction

// ---------------------------------------------------------------------------
// Configuration
// ---------------------------------------------------------------------------
// line registers of bf_line but LINE_MODE, which a first access wrote
task automatic bmode_reset_line_fields(int samples, int mask);
  int nco = $urandom_range(16'hFFFF);
  int dead_time = $urandom_range(8);
  int blank_guard = $urandom_range(12);
  u_apb.write(REG_LINE_SAMPLES, 32'(samples));
  u_apb.write(REG_LINE_NCO, 32'(nco));
  u_apb.write(REG_LINE_ZONE_MASK, 32'(mask));
  u_apb.write(REG_LINE_MIN_PERIOD, 32'h0);
  u_apb.write(REG_LINE_DEAD_TIME, 32'(dead_time));
  u_apb.write(REG_LINE_BLANK, 32'(blank_guard));
  u_apb.shadow.samples     = samples;
  u_apb.shadow.nco         = nco;
  u_apb.shadow.zone_mask   = mask;
  u_apb.shadow.min_period  = 0;
  u_apb.shadow.dead_time   = dead_time;
  u_apb.shadow.blank_guard = blank_guard;
endtask

// Detector fields of the shadow. The entry or register that a first access
// wrote keeps its value. Without `gains` no GAIN entry is written, and
// without `flag` BMODE is not written and LINE_MODE bit 20 is cleared.
task automatic bmode_reset_detector_fields(int skip, bit gains, bit flag);
  int gain[GAIN_POINTS];
  bmode_random_gain(gain, 3000);
  if (gains)
    for (int j = 0; j < GAIN_POINTS; j++) begin
      if (j == 0 && skip == BMODE_RESET_WRITE_GAIN0) continue;
      if (j == BMODE_RESET_GAIN_LAST && skip == BMODE_RESET_WRITE_GAIN32) continue;
      bmode_write(TBL_GAIN + 16'(4 * j), 32'(gain[j]) & BMODE_GAIN_BITS);
    end
  if (!flag) begin
    if (u_apb.shadow.bmode)
      bmode_write(REG_LINE_MODE, u_apb.shadow.line_mode_word() & ~(32'h1 << BMODE_BIT));
    return;
  end
  if (skip != BMODE_RESET_WRITE_BMODE)
    bmode_write(REG_BMODE, bmode_word(300 + $urandom_range(1000), 10000 + $urandom_range(20000)));
  if (skip != BMODE_RESET_WRITE_MODE)
    bmode_write(REG_LINE_MODE, u_apb.shadow.line_mode_word() | (32'h1 << BMODE_BIT));
endtask

// B-mode set of one or two uncoded zones in the shadow, not committed
task automatic bmode_reset_setup(int samples, int decim, int skip = -1, bit gains = 1,
                                 bit flag = 1);
  int mask;
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  random_zones(samples, $urandom_range(2, 1), mask);
  if (skip == BMODE_RESET_WRITE_MODE) bmode_reset_line_fields(samples, mask);
  else
    u_apb.bf_line(samples, mask, 0, $urandom_range(8), $urandom_range(12), MODE_IQ, decim,
                  $urandom_range(16'hFFFF));
  scan_table(8, 4, 32, 0);
  set_reverse_distance(3);
  bmode_reset_detector_fields(skip, gains, flag);
endtask

// compound B-mode set of M looks
task automatic bmode_reset_compound_setup(int samples, int looks, int skip = -1);
  int decim = $urandom_range(DECIM_8, DECIM_4);
  int mask, window_start, window_end;
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  random_zones(samples, $urandom_range(2, 1), mask);
  u_apb.bf_line(samples, mask, 0, $urandom_range(8), $urandom_range(12), MODE_IQ, decim,
                $urandom_range(16'hFFFF));
  compound_random_window(doppler_cells(samples, decim), window_start, window_end);
  set_compound(looks, int'(doppler_member_cycles(u_apb.shadow)) + $urandom_range(200),
               window_start, window_end, $urandom_range(COMPOUND_SHIFT_MAX));
  scan_table(8, 4, 32, 0);
  set_reverse_distance(3);
  bmode_reset_detector_fields(skip, 1, 1);
endtask

// STA B-mode set of a random transmit mask of two rings or more
task automatic bmode_reset_sta_setup(int samples, int mask, int skip = -1);
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  sta_line(samples, $urandom_range(ZONES - 1), $urandom_range(PATTERNS - 1, 1), mask,
           sta_shift_for(mask), $urandom_range(40), $urandom_range(8), $urandom_range(12),
           MODE_IQ, $urandom_range(DECIM_8), $urandom_range(16'hFFFF));
  scan_table(8, 4, 32, 0);
  set_reverse_distance(3);
  bmode_reset_detector_fields(skip, 1, 1);
endtask

// A commit refused under the BMODE cause, so that CONFIG_CAUSE, ERROR.CONFIG
// and irq_o hold a value for the reset to clear. The shadow is put back.
bit bmode_reset_irq_set;

initial bmode_reset_irq_set = 0;

task automatic bmode_reset_refused(string what);
  logic [31:0] legal = u_apb.shadow.line_mode_word();
  logic [31:0] wrong = legal;
  int causes;
  wrong[MODE_BIT] = 1'b0;
  u_apb.write(REG_IRQ_ENABLE, 32'(1 << ERR_CONFIG));
  bmode_write(REG_LINE_MODE, wrong);
  causes = u_apb.shadow.causes(NUM_RINGS);
  check(causes[CAUSE_BMODE], $sformatf(
        "%s: model causes 0x%03h of an RF B-mode set without BMODE", what, causes));
  commit_now();
  u_apb.read_check(REG_CONFIG_CAUSE, 32'(causes));
  u_apb.read_check(REG_ERROR, 32'(1 << ERR_CONFIG), 32'(1 << ERR_CONFIG));
  check(irq === 1'b1, $sformatf("%s: irq_o low with ERROR.CONFIG enabled", what));
  bmode_reset_irq_set = 1;
  bmode_write(REG_LINE_MODE, legal);
endtask

// the shadow committed, a refused commit after it, and two lines fired
task automatic bmode_reset_fire(string what, bit stalled, output tb_line line, input bit refuse = 1);
  commit_now();
  if (refuse) bmode_reset_refused(what);
  u_sink.stopped = stalled;
  set_scan(1);
  run_lines(2, 3);
  line = scan.last_fired;
  bmode_reset_timing(what, line);
endtask

// ---------------------------------------------------------------------------
// After the release
// ---------------------------------------------------------------------------
// One access set up in the first cycle after the release. A read returns the
// reset value, a write takes effect, and CONFIG_CAUSE, which is read-only,
// answers a write with PSLVERR and keeps 0.
task automatic bmode_reset_first_access(string what, int kind);
  logic [APB_ADDR_W-1:0] address = bmode_reset_address(kind);
  logic [31:0] bits = bmode_reset_bits(kind);
  logic [31:0] value = $urandom;
  longint release_edge = scan.reset_cycle;
  bit write = kind % 2;
  case (kind)
    BMODE_RESET_WRITE_BMODE: begin
      value[BMODE_SLOPE+:BMODE_SLOPE_W] = BMODE_SLOPE_W'(300 + $urandom_range(1000));
      value[BMODE_FLOOR+:BMODE_FLOOR_W] = BMODE_FLOOR_W'(10000 + $urandom_range(20000));
    end
    BMODE_RESET_WRITE_GAIN0, BMODE_RESET_WRITE_GAIN32:
    value[GAIN_W-1:0] = GAIN_W'($urandom_range(6000) - 3000);
    BMODE_RESET_WRITE_MODE: begin
      value = '0;
      value[MODE_BIT] = 1'b1;
      value[DECIM_LSB+:2] = 2'($urandom_range(DECIM_8));
      value[BMODE_BIT] = 1'b1;
    end
    default: ;
  endcase
  if (!write) u_apb.read_check(address, 32'h0);
  else if (kind == BMODE_RESET_WRITE_CAUSE) u_apb.write(address, value, 4'hF, 1);
  else begin
    u_apb.write(address, value);
    check(u_apb.shadow.register_write(address, value), $sformatf(
          "%s: the model takes no write to 0x%04h", what, address));
  end
  check(u_apb.last_setup_cycle == release_edge + 1 && !u_apb.last_aborted, $sformatf(
        "%s: first access set up at edge %0d, reset released after edge %0d", what,
        u_apb.last_setup_cycle, release_edge));
  check_waits($sformatf("%s: first access to 0x%04h", what, address), REG_WAITS);
  if (kind == BMODE_RESET_WRITE_CAUSE) u_apb.read_check(address, 32'h0);
  else if (write) u_apb.read_check(address, value & bits);
endtask

// registers, counters and flags after the release, but the one register that
// a first access wrote
task automatic bmode_reset_values(string what, int kind);
  logic [31:0] status;
  bit wrote = kind % 2 == 1 && kind != BMODE_RESET_WRITE_CAUSE;
  u_apb.read(REG_STATUS, status);
  check(status == 32'((1 << STATUS_BUSY) | (1 << STATUS_REFILL)) ||
          (status == 32'h0 && cycle > scan.reset_cycle + STA_RESET_CLEAR - 12), $sformatf(
        "%s: STATUS 0x%08h after the reset", what, status));
  u_apb.read_check(REG_ID, ID_VALUE);
  u_apb.read_check(REG_CTRL, 32'h0);
  u_apb.read_check(REG_ERROR, 32'h0);
  u_apb.read_check(REG_IRQ_ENABLE, 32'h0);
  u_apb.read_check(REG_CONFIG_CAUSE, 32'h0);
  u_apb.read_check(REG_LINE_SAMPLES, 32'd1024);
  u_apb.read_check(REG_LINE_ZONE_MASK, 32'h1);
  u_apb.read_check(REG_ENC_REVERSE, 32'h1);
  u_apb.read_check(REG_LINE_STA, 32'h0);
  u_apb.read_check(REG_COMPOUND, 32'h0);
  if (!(wrote && kind == BMODE_RESET_WRITE_MODE)) u_apb.read_check(REG_LINE_MODE, 32'h0);
  if (!(wrote && kind == BMODE_RESET_WRITE_BMODE)) u_apb.read_check(REG_BMODE, 32'h0);
  for (int j = 0; j < GAIN_POINTS; j++) begin
    if (wrote && j == 0 && kind == BMODE_RESET_WRITE_GAIN0) continue;
    if (wrote && j == BMODE_RESET_GAIN_LAST && kind == BMODE_RESET_WRITE_GAIN32) continue;
    u_apb.read_check(TBL_GAIN + 16'(4 * j), 32'h0);
  end
  u_apb.read_check(REG_LINE_NUMBER, 32'd0);
  u_apb.read_check(REG_CNT_FIRED, 32'd0);
  u_apb.read_check(REG_CNT_REFUSED, 32'd0);
  u_apb.read_check(REG_CNT_DROPPED, 32'd0);
  u_apb.read_check(REG_CNT_OVERRANGE, 32'd0);
  u_apb.read_check(REG_CNT_ILLEGAL, 32'd0);
  check(irq === 1'b0, $sformatf("%s: irq_o high after the reset", what));
endtask

// Nothing leaves the stream, and the reset set, whose scan table is empty,
// fires nothing over a sweep each way with scanning enabled.
task automatic bmode_reset_quiet(string what);
  longint start, beats;
  sta_reset_quiet_stream(what);
  check(bmode_pin_records.size() == 0 && bmode_pin_partial.size() == 0, $sformatf(
        "%s: %0d records and %0d beats at the pins after the reset", what,
        bmode_pin_records.size(), bmode_pin_partial.size()));
  sta_reset_realign();
  beats = u_sink.beats;
  start = u_encoder.position;
  set_scan(1);
  u_encoder.move_to(start + 160, 3);
  u_encoder.move_to(start, 3);
  u_encoder.hold(TX_TO_DECODE + 8);
  set_scan(0);
  check(scan.count_fired == 0 && u_sink.beats == beats && tvalid === 1'b0, $sformatf(
        "%s: the reset set fired %0d lines in the model, %0d beats on the stream", what,
        scan.count_fired, u_sink.beats - beats));
  u_apb.read_check(REG_CNT_FIRED, 32'd0);
  u_apb.read_check(REG_CNT_REFUSED, 32'd0);
  u_apb.read_check(REG_LINE_NUMBER, 32'd0);
endtask

// Lines fired since the reset: each record at the pins from its own bits and
// bit for bit in the scoreboard, numbered from 0. Lines from `flagged` on
// carry the flag.
task automatic bmode_reset_lines(string what, int lines, int flagged, int checked);
  check(fired_log.size() == lines && lines_checked - checked == lines &&
          bmode_pin_records.size() == lines, $sformatf(
        "%s: %0d lines fired, %0d checked, %0d records at the pins, expected %0d", what,
        fired_log.size(), lines_checked - checked, bmode_pin_records.size(), lines));
  foreach (fired_log[i]) begin
    bit flag = i >= flagged;
    int index = bmode_check_record(what, fired_log[i]);
    check(fired_log[i].number == i && !fired_log[i].dropped && fired_log[i].cfg.bmode == flag &&
            index == i, $sformatf(
          "%s: line %0d (record %0d) B-mode %0b, dropped %0b, expected number %0d, B-mode %0b",
          what, fired_log[i].number, index, fired_log[i].cfg.bmode, fired_log[i].dropped, i,
          flag));
    if (index >= 0)
      check(bmode_pin_records[index][0][BMODE_FLAG_BIT] == flag, $sformatf(
            "%s: line %0d header 0x%016h, B-mode flag expected %0b", what, fired_log[i].number,
            bmode_pin_records[index][0], flag));
  end
endtask

// The first access, unless a transfer across the reset took its place, the
// reset values, the quiet stream and the next lines with a fresh set. The
// unset kind writes no detector field before a line without the flag, then
// BMODE and the flag alone, so the B-mode line uses the gains of the reset.
task automatic bmode_reset_next(string what, int kind, int next = BMODE_RESET_NEXT_PLAIN,
                                bit first = 1);
  int checked = lines_checked;
  int samples = (kind == BMODE_RESET_WRITE_GAIN32) ? LINE_MAX : random_samples(256, 512);
  if (first) bmode_reset_first_access(what, kind);
  bmode_reset_values(what, kind);
  bmode_reset_quiet(what);
  bmode_pin_clear();
  u_sink.stopped = 0;
  case (next)
    BMODE_RESET_NEXT_COMPOUND:
    bmode_reset_compound_setup(random_samples(256, 384), $urandom_range(6, 2), kind);
    BMODE_RESET_NEXT_STA:
    bmode_reset_sta_setup(samples, sta_random_mask($urandom_range(NUM_RINGS, 2)), kind);
    BMODE_RESET_NEXT_UNSET: bmode_reset_setup(samples, $urandom_range(DECIM_8), kind, 0, 0);
    default: bmode_reset_setup(samples, $urandom_range(DECIM_8), kind);
  endcase
  commit_now();
  if (next == BMODE_RESET_NEXT_UNSET) begin
    code_lines(1);
    bmode_reset_lines($sformatf("%s, reset detector fields", what), 1, 1, checked);
    bmode_reset_detector_fields(kind, 0, 1);
    commit_now();
    code_lines(1);
    bmode_reset_lines($sformatf("%s, reset gains", what), 2, 1, checked);
  end else begin
    code_lines(2);
    bmode_reset_lines(what, 2, 0, checked);
  end
  final_counters();
endtask

// The reset is asserted after edge `at` for 2 to 10 edges, and the ports are
// checked in reset. It spans one falling edge at least, because the bus
// master and the monitors see a reset only there.
task automatic bmode_reset_cut(string what, longint at, bit traffic = 1);
  sta_reset_cut(what, at, 2 + $urandom_range(8), traffic);
  bmode_pin_clear();
  if (bmode_reset_irq_set)
    check(sta_reset_before_irq, $sformatf("%s: irq_o low before the reset", what));
  bmode_reset_irq_set = 0;
endtask

// ---------------------------------------------------------------------------
// Reset with the bytes of a line in the detector
// ---------------------------------------------------------------------------
// The reset is asserted after the edge at which the last pair reaches the
// detector or up to 15 edges later with the stream free, so the last byte
// never reaches the packer. With the stream stalled behind the record of the
// line before it may come up to 19 edges later, one before line done.
task automatic test_bmode_reset_detector();
  int decims[3] = '{DECIM_2, DECIM_4, DECIM_8};
  int offsets[8] = '{0, 19, 15, 16, -1, -1, -1, -1};
  for (int round = 0; round < 8; round++) begin
    bit stalled = round % 2;
    int decim = decims[round%3];
    int offset = (offsets[round] >= 0) ? offsets[round] :
        $urandom_range(stalled ? BMODE_RESET_DETECTOR + BMODE_RESET_LINE_DONE - 1 :
                       BMODE_RESET_DETECTOR - 1);
    string what = $sformatf("detector round %0d, D = %0d, %0d cycles after the last pair, stream %s",
                            round, 2 << decim, offset, stalled ? "stalled" : "free");
    tb_line line;
    longint at;
    source_random();
    bmode_reset_setup(random_samples(256, 768), decim);
    bmode_reset_fire(what, stalled, line);
    at = bmode_reset_last_pair(line) + offset;
    check(cycle < at - 2, $sformatf("%s: line %0d already at cycle %0d", what, line.number, cycle));
    while (cycle < at - 2) @(posedge clk);
    #1;
    if (stalled)
      check(tvalid === 1'b1 && tready === 1'b0, $sformatf(
            "%s: stream not stalled before the reset (tvalid %b, tready %b)", what, tvalid, tready
            ));
    else
      check(u_sink.partial.size() >= RECORD_HDR && expected_lines.size() == 1 &&
              expected_lines[0] == line, $sformatf(
            "%s: %0d beats of line %0d sent before the reset, %0d records outstanding", what,
            u_sink.partial.size(), line.number, expected_lines.size()));
    bmode_reset_cut(what, at);
    bmode_reset_next(what, bmode_reset_read_kind(round));
  end
endtask

// ---------------------------------------------------------------------------
// Reset with a B-mode record partly sent and the stream stalled
// ---------------------------------------------------------------------------
// The consumer stops after a random number of beats of the only record, and
// the reset falls while the line is in flight or after its line done. Then a
// reset follows a drop with the FIFO full.
task automatic test_bmode_reset_stalled();
  for (int round = 0; round < 6; round++) begin
    bit late = round % 2;
    int samples = (round < 2) ? LINE_MAX : random_samples(1024, 2048);
    int decim = (round < 2) ? DECIM_2 : $urandom_range(DECIM_4, DECIM_2);
    string what = $sformatf("stalled round %0d, %s line done", round, late ? "after" : "before");
    int beats, goal, sent;
    tb_line line;
    longint at;
    source_random();
    bmode_reset_setup(samples, decim);
    commit_now();
    bmode_reset_refused(what);
    u_sink.stopped = 0;
    set_scan(1);
    run_lines(1, 3);
    line = scan.last_fired;
    bmode_reset_timing(what, line);
    beats = line.cfg.record_beats();
    goal  = RECORD_HDR + $urandom_range(beats - RECORD_HDR - 3, 1);
    while (u_sink.partial.size() < goal && cycle < line.done_cycle + 200) @(posedge clk);
    u_sink.stopped = 1;
    repeat (4) @(posedge clk);
    #1;
    sent = u_sink.partial.size();
    check(sent >= goal && sent < beats && tready === 1'b0, $sformatf(
          "%s: %0d of %0d beats sent with the stream stopped after %0d (tready %b)", what, sent,
          beats, goal, tready));

    // the next beat of the record is written within 32 cycles, so it waits at the pins
    if (late || line.done_cycle - cycle < 80) at = line.done_cycle + 4 + $urandom_range(100);
    else at = cycle + 40 + $urandom_range(int'(line.done_cycle - cycle) - 60);
    bmode_reset_cut(what, at);
    check(sta_reset_before_valid, $sformatf("%s: stream not valid before the reset", what));
    bmode_reset_next(what, bmode_reset_read_kind(round + 1));
  end

  // Full lines at D = 2 are 259 beats, so seven records fill the FIFO and
  // the eighth line is dropped. The reset follows the drop.
  begin
    string what = "stalled with a drop recorded";
    logic [31:0] error;
    tb_line line;
    int drops = 0;
    source_random();
    bmode_reset_setup(LINE_MAX, DECIM_2);
    commit_now();
    bmode_reset_refused(what);
    u_sink.stopped = 1;
    set_scan(1);
    run_lines(FIFO_BEATS / u_apb.shadow.record_beats() + 1, 3);
    line = scan.last_fired;
    while (cycle <= line.done_cycle + 20) @(posedge clk);
    #1;
    foreach (expected_lines[i]) if (expected_lines[i].dropped) drops++;
    check(drops == 1 && line.dropped && !line.drop_unsure, $sformatf(
          "%s: %0d drops among %0d lines, last dropped %0b", what, drops, expected_lines.size(),
          line.dropped));
    u_apb.read(REG_ERROR, error);
    check(error[ERR_DROPPED] && error[ERR_CONFIG], $sformatf(
          "%s: ERROR 0x%08h before the reset", what, error));
    u_apb.read_check(REG_CNT_DROPPED, 32'd1);
    bmode_reset_cut(what, cycle + 4 + $urandom_range(50));
    check(sta_reset_before_valid, $sformatf("%s: stream not valid before the reset", what));
    bmode_reset_next(what, BMODE_RESET_READ_CAUSE);
  end
endtask

// ---------------------------------------------------------------------------
// Reset with a commit armed, and while GAIN entries are written
// ---------------------------------------------------------------------------
// new detector fields in the shadow, the flag turned or kept
task automatic bmode_reset_new_fields(bit flag);
  int gain[GAIN_POINTS];
  bmode_random_gain(gain, 6000, 50);
  bmode_gains(gain);
  bmode_fields(300 + $urandom_range(2000), 5000 + $urandom_range(30000), flag);
endtask

// GAIN writes back to back until a reset cuts one
bit bmode_reset_writing;
bit bmode_reset_writer_done;
int bmode_reset_written;

task automatic bmode_reset_gain_writer();
  int j = $urandom_range(BMODE_RESET_GAIN_LAST);
  bmode_reset_written = 0;
  while (bmode_reset_writing) begin
    u_apb.write(TBL_GAIN + 16'(4 * j), $urandom);
    if (u_apb.last_aborted) break;
    bmode_reset_written++;
    j = (j + 1) % GAIN_POINTS;
  end
  bmode_reset_writer_done = 1;
endtask

// The armed commit changes BMODE, every GAIN entry and, in odd rounds, clears
// the flag. It is cut in its check or while it waits for a frame end. GAIN
// writes run back to back in the last rounds of three. After every reset the
// detector fields are at 0, a shadow write is not locked, and the lines use
// the reset gains.
task automatic test_bmode_reset_commit();
  for (int round = 0; round < 6; round++) begin
    int phase = round % 3;
    bit stalled = round / 3;
    string what = $sformatf("commit round %0d, %s", round, (phase == 0) ? "commit in its check" :
                            (phase == 1) ? "commit waiting for a frame end" :
                            "GAIN writes");
    int kind = (round % 2) ? BMODE_RESET_WRITE_GAIN32 : BMODE_RESET_WRITE_GAIN0;
    tb_line line;
    longint at, armed_cycle;
    logic [31:0] status;
    source_random();
    bmode_reset_setup(random_samples(256, 512), $urandom_range(DECIM_8));
    bmode_reset_fire(what, stalled, line, phase == 2);
    if (phase < 2) begin
      bmode_reset_new_fields(round % 2 == 0);
      commit_armed();
      armed_cycle = u_apb.last_done_cycle;
      u_apb.read(REG_STATUS, status);
      check(status[STATUS_ARMED] && status[STATUS_BUSY], $sformatf(
            "%s: STATUS 0x%08h after the commit", what, status));

      // GAIN is locked while the commit is armed
      u_apb.write(TBL_GAIN + 16'(4 * $urandom_range(BMODE_RESET_GAIN_LAST)), $urandom, 4'hF, 1);
      u_apb.read_check(REG_ERROR, 32'(1 << ERR_LOCKED), 32'(1 << ERR_LOCKED));
      if (phase == 0) at = cycle + 4 + $urandom_range(200);
      else begin
        at = armed_cycle + scan.READY_BOUND + $urandom_range(200);
        while (cycle < at - 20) @(posedge clk);
        u_apb.read(REG_STATUS, status);
        check(status[STATUS_ARMED] && scan.commit_armed, $sformatf(
              "%s: STATUS 0x%08h, model armed %0b before the reset", what, status,
              scan.commit_armed));
      end
      bmode_reset_cut(what, at);
    end else begin
      at = cycle + 40 + $urandom_range(200);
      bmode_reset_writing     = 1;
      bmode_reset_writer_done = 0;
      fork
        bmode_reset_gain_writer();
      join_none
      bmode_reset_cut(what, at, 0);
      bmode_reset_writing = 0;
      wait (bmode_reset_writer_done);
      check(bmode_reset_written > 10 && u_apb.last_aborted, $sformatf(
            "%s: %0d GAIN writes before the reset, last cut %0b", what, bmode_reset_written,
            u_apb.last_aborted));
    end
    bmode_reset_next(what, kind, BMODE_RESET_NEXT_UNSET);
  end
endtask

// ---------------------------------------------------------------------------
// First access after the reset
// ---------------------------------------------------------------------------
// Each access kind once, after a reset in a B-mode line at a random point
// up to its line done
task automatic test_bmode_reset_first_access();
  for (int kind = 0; kind < BMODE_RESET_ACCESSES; kind++) begin
    bit stalled = kind % 3 == 0;
    string what = $sformatf("first access %0d to 0x%04h, %s", kind, bmode_reset_address(kind),
                            (kind % 2) ? "write" : "read");
    tb_line line;
    longint at;
    source_random();
    bmode_reset_setup(random_samples(256, 512), $urandom_range(DECIM_8));
    bmode_reset_fire(what, stalled, line);
    check(cycle + 4 < line.done_cycle, $sformatf("%s: line %0d already done", what, line.number));
    at = cycle + 4 + $urandom_range(int'(line.done_cycle - cycle) - 4);
    bmode_reset_cut(what, at);
    bmode_reset_next(what, kind);
  end

  // transfers with their setup phase in the reset
  for (int round = 0; round < 3; round++) begin
    int kind = (round == 0) ? BMODE_RESET_WRITE_GAIN32 : (round == 1) ?
        BMODE_RESET_WRITE_BMODE : BMODE_RESET_READ_MODE;
    logic [APB_ADDR_W-1:0] address = bmode_reset_address(kind);
    logic [31:0] value = $urandom;
    logic [31:0] data;
    bit write = kind % 2;
    int hold = 4 + $urandom_range(6);
    string what = $sformatf("transfer to 0x%04h across the reset, %s", address,
                            write ? "write" : "read");
    int waits;
    bit error;
    tb_line line;
    longint at, done;
    if (kind == BMODE_RESET_WRITE_BMODE)
      value[BMODE_SLOPE+:BMODE_SLOPE_W] = BMODE_SLOPE_W'(300 + $urandom_range(1000));
    source_random();
    bmode_reset_setup((kind == BMODE_RESET_WRITE_GAIN32) ? LINE_MAX : random_samples(256, 512),
                      $urandom_range(DECIM_8));
    bmode_reset_fire(what, round == 1, line);
    at = cycle + 4 + $urandom_range(int'(line.done_cycle - cycle) - 4);
    fork
      sta_reset_cut(what, at, hold, 0);
      begin
        wait (rst_n === 1'b0);
        sta_reset_pin_transfer(what, write, address, value, at + 2 + $urandom_range(hold - 2),
                               waits, data, error, done);
      end
    join
    bmode_pin_clear();
    check(sta_reset_before_irq, $sformatf("%s: irq_o low before the reset", what));
    bmode_reset_irq_set = 0;
    check(!error && waits == REG_WAITS + 1 && done == scan.reset_cycle + REG_WAITS + 2,
          $sformatf("%s: %0d wait states after the release, done %0d cycles after it, pslverr %b",
                    what, waits, done - scan.reset_cycle, error));
    if (write) begin
      check(u_apb.shadow.register_write(address, value), $sformatf(
            "%s: the model takes no write to 0x%04h", what, address));
      u_apb.read_check(address, value & bmode_reset_bits(kind));
    end else
      check(data == 32'h0, $sformatf("%s: read 0x%08h, reset value 0", what, data));
    bmode_reset_next(what, kind, BMODE_RESET_NEXT_PLAIN, 0);
  end
endtask

// ---------------------------------------------------------------------------
// Reset in compound and STA B-mode lines
// ---------------------------------------------------------------------------
// The cut falls in look 0, in a later look, between the last pair of the
// last look and line done, and while the bytes of the phase words pass the
// detector. The next lines carry C + 2 (M - 1) bytes.
task automatic test_bmode_reset_compound();
  string places[4] = '{"look 0", "later look", "flush", "phase words"};
  for (int round = 0; round < 8; round++) begin
    int looks = (round == 0) ? 2 : (round == 1) ? MEMBERS_MAX : $urandom_range(8, 3);
    int place = round % 4;
    bit stalled = (round / 4) == 1;
    string what = $sformatf("compound round %0d, M = %0d, %s", round, looks, places[place]);
    tb_line line;
    longint at, low, high;
    source_random();
    bmode_reset_compound_setup(random_samples(256, 384), looks);
    bmode_reset_fire(what, stalled, line);
    check(line.cfg.compound && line.member_start.size() == looks, $sformatf(
          "%s: compound %0b with %0d looks", what, line.cfg.compound, line.member_start.size()));
    case (place)
      0: begin
        low  = line.firings[0].t0_cycle;
        high = line.member_start[1];
      end
      1: begin
        low  = line.member_start[1];
        high = bmode_reset_last_pair(line);
      end
      3: begin
        high = line.done_cycle - BMODE_RESET_LINE_DONE;
        low  = high - BMODE_RESET_DETECTOR - looks / 2;
      end
      default: begin
        low  = bmode_reset_last_pair(line);
        high = line.done_cycle;
      end
    endcase
    if (low < cycle + 4) low = cycle + 4;
    check(high > low, $sformatf("%s: cycle %0d already past %0d", what, cycle, high));
    at = low + $urandom_range(int'(high - low) - 1);
    bmode_reset_cut(what, at);
    bmode_reset_next(what, bmode_reset_read_kind(round), BMODE_RESET_NEXT_COMPOUND);
  end
endtask

// The cut falls in the first, a middle or the last firing, and after the last
// output word. The next lines carry the transmit mask in beat 1.
task automatic test_bmode_reset_sta();
  int all_rings = (1 << NUM_RINGS) - 1;
  for (int round = 0; round < 8; round++) begin
    int mask = (round < 4) ? all_rings : sta_random_mask($urandom_range(NUM_RINGS, 2));
    int place = round % 4;
    bit stalled = (round % 3) == 1;
    string what = $sformatf("STA round %0d, mask 0x%02h, place %0d", round, mask, place);
    int firing;
    tb_line line;
    longint at, low, high;
    source_random();
    bmode_reset_sta_setup(random_samples(256, 384), mask);
    bmode_reset_fire(what, stalled, line);
    sta_reset_check_timing(what, line);
    firing = (place == 0) ? 0 : (place == 1) ? line.firings.size() / 2 : line.firings.size() - 1;
    if (place < 3) begin
      low  = line.firings[firing].t0_cycle;
      high = line.firings[firing].last_word_cycle;
    end else begin
      low  = line.firings[$].last_word_cycle + 1;
      high = line.done_cycle - 1;
    end
    if (low < cycle + 4) low = cycle + 4;
    check(high > low, $sformatf("%s: cycle %0d already past %0d", what, cycle, high));
    at = low + $urandom_range(int'(high - low));
    bmode_reset_cut(what, at);
    bmode_reset_next(what, bmode_reset_read_kind(round + 2), BMODE_RESET_NEXT_STA);
  end
endtask

// ---------------------------------------------------------------------------
// Reset after a B-mode commit was applied, before its first line
// ---------------------------------------------------------------------------
// Lines without the flag run first. The commit that sets the flag is applied
// at once with scanning disabled in even rounds, and by the frame end of a
// reversal with scanning enabled in odd rounds. The reset follows within a
// few cycles of STATUS.ARMED clearing.
task automatic test_bmode_reset_applied();
  for (int round = 0; round < 4; round++) begin
    bit scanning = round % 2;
    string what = $sformatf("applied round %0d, scanning %s", round,
                            scanning ? "enabled" : "disabled");
    int applied, fired;
    logic [31:0] status;
    longint armed_cycle, at;
    source_random();
    bmode_reset_setup(random_samples(256, 512), $urandom_range(DECIM_8), -1, 1, 0);
    commit_now();
    u_sink.stopped = 0;
    set_scan(1);
    run_lines(2, 3);
    check(!scan.last_fired.cfg.bmode, $sformatf("%s: line fired with the flag", what));
    applied = scan.commit_applied;
    fired   = scan.count_fired;
    bmode_reset_new_fields(1);
    if (!scanning) begin
      set_scan(0);
      commit_now();
    end else begin
      commit_armed();
      armed_cycle = u_apb.last_done_cycle;
      while (cycle < armed_cycle + scan.READY_BOUND || cycle <= scan.last_fired.done_cycle + 10)
        @(posedge clk);
      u_apb.read(REG_STATUS, status);
      check(status[STATUS_ARMED] && scan.commit_applied == applied, $sformatf(
            "%s: STATUS 0x%08h with the encoder standing in the frame", what, status));

      // the direction turns on the third step back and ends the frame
      for (int i = 0; i < 3; i++) begin
        u_encoder.step(-1);
        u_encoder.hold(6);
      end
      u_encoder.hold(TX_TO_DECODE + 8);
    end
    u_apb.read(REG_STATUS, status);
    check(!status[STATUS_ARMED] && scan.commit_applied == applied + 1 &&
            scan.active.bmode && scan.count_fired == fired, $sformatf(
          "%s: STATUS 0x%08h, %0d commits applied, %0d lines fired, active B-mode %0b", what,
          status, scan.commit_applied - applied, scan.count_fired - fired, scan.active.bmode));
    at = cycle + 2 + $urandom_range(10);
    bmode_reset_cut(what, at);
    bmode_reset_next(what, bmode_reset_read_kind(round), BMODE_RESET_NEXT_UNSET);
  end
endtask

// ---------------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------------
`TB_TEST("bmode_reset_detector", test_bmode_reset_detector())
`TB_TEST("bmode_reset_stalled", test_bmode_reset_stalled())
`TB_TEST("bmode_reset_commit", test_bmode_reset_commit())
`TB_TEST("bmode_reset_first_access", test_bmode_reset_first_access())
`TB_TEST("bmode_reset_compound", test_bmode_reset_compound())
`TB_TEST("bmode_reset_sta", test_bmode_reset_sta())
`TB_TEST("bmode_reset_applied", test_bmode_reset_applied())

function automatic bit known_bmode_reset_test(string name);
  string names[] = '{
      "bmode_reset_detector",
      "bmode_reset_stalled",
      "bmode_reset_commit",
      "bmode_reset_first_access",
      "bmode_reset_compound",
      "bmode_reset_sta",
      "bmode_reset_applied"
  };
  foreach (names[i]) if (names[i] == name) return 1;
  return 0;
endfunction

// =============================================================================
// tb_tests_sta_reset.svh : resets in and around STA lines
// =============================================================================

// ---------------------------------------------------------------------------
// Counts of the specification
// ---------------------------------------------------------------------------
localparam int STA_RESET_DECISION_TO_T0 = 7;
localparam int STA_RESET_FIRING_TO_T0   = 4;
localparam int STA_RESET_SETTLE         = 32;
localparam int STA_RESET_ENC_LATENCY    = 16;
localparam int STA_RESET_CLEAR          = 512;
localparam int STA_RESET_UNMAPPED       = 'h3C;
localparam int STA_RESET_BUILD_VERSION  = SPEC_VERSION;

// first accesses after a release
localparam int STA_RESET_READ_VALUE     = 0;
localparam int STA_RESET_WRITE_STA      = 1;
localparam int STA_RESET_READ_TIMESTAMP = 2;
localparam int STA_RESET_WRITE_SCAN     = 3;
localparam int STA_RESET_ACCESSES       = 4;

// fixed part of the firing time T_F of an STA line
function automatic int sta_reset_firing_lead();
  return (BUILD == BUILD_LARGE) ? 101 : 172;
endfunction

function automatic longint sta_reset_decision(tb_line line);
  return line.decode_cycle + STEP_DECISION - TX_TO_DECODE;
endfunction

function automatic longint sta_reset_t0(tb_line line, int firing);
  tb_config cfg = line.cfg;
  int zone = line.firings[0].zone;
  longint period = cfg.samples / SPC + cfg.rx_origin[zone] / SPC + sta_reset_firing_lead() +
      cfg.dead_time;
  return sta_reset_decision(line) + STA_RESET_DECISION_TO_T0 + firing * period;
endfunction

// last output word of a firing at the blender
function automatic longint sta_reset_last_word(tb_line line, int firing);
  tb_config cfg = line.cfg;
  int zone = line.firings[0].zone;
  return sta_reset_t0(line, firing) + cfg.rx_origin[zone] / SPC + linedone_blender(0) +
      cfg.samples / SPC - 1;
endfunction

// ---------------------------------------------------------------------------
// Ports while the reset is asserted
// ---------------------------------------------------------------------------
// Sampled one unit after the assertion and at every falling edge in reset.
// The levels of the last falling edge before the reset are kept, so that a
// test can tell that a port had something to drop.
time sta_reset_fall;
int sta_reset_samples;
int sta_reset_noisy;
string sta_reset_noise;
bit sta_reset_was_valid;
bit sta_reset_was_irq;
bit sta_reset_was_pulsing;
bit sta_reset_before_valid;
bit sta_reset_before_irq;
bit sta_reset_before_pulsing;

initial begin
  sta_reset_samples = 0;
  sta_reset_noisy   = 0;
  sta_reset_noise   = "";
end

function automatic void sta_reset_sample();
  bit quiet = pready === 1'b0 && pslverr === 1'b0 && tvalid === 1'b0 && irq === 1'b0 &&
      (tx_pulse & PULSE_ACTIVE_BITS) === '0;
  sta_reset_samples++;
  if (!quiet) begin
    sta_reset_noisy++;
    sta_reset_noise = $sformatf(
        "cycle %0d: pready %b pslverr %b tvalid %b irq %b tx_pulse 0x%0h",
        cycle, pready, pslverr, tvalid, irq, tx_pulse);
  end
endfunction

always @(negedge clk) begin
  if (rst_n === 1'b1) begin
    sta_reset_was_valid   = tvalid === 1'b1;
    sta_reset_was_irq     = irq === 1'b1;
    sta_reset_was_pulsing = (tx_pulse & PULSE_ACTIVE_BITS) !== '0;
  end else if ($time != sta_reset_fall) sta_reset_sample();
end

always @(negedge rst_n) begin
  sta_reset_fall           = $time;
  sta_reset_before_valid   = sta_reset_was_valid;
  sta_reset_before_irq     = sta_reset_was_irq;
  sta_reset_before_pulsing = sta_reset_was_pulsing;
  #1;
  if (rst_n === 1'b0) sta_reset_sample();
end

// ---------------------------------------------------------------------------
// Configuration
// ---------------------------------------------------------------------------
// Scan table of 32 entries from 8 in steps of 4. Entry 0 is left out when the
// first access after a reset has written it.
task automatic sta_reset_scan(bit skip_first);
  longint entries[$];
  for (int i = 0; i < 32; i++) entries.push_back(8 + 4 * i);
  if (!skip_first) begin
    u_apb.bf_scan(entries, 0);
    return;
  end
  for (int i = 1; i < 32; i++) begin
    u_apb.write(TBL_SCAN + 16'(4 * i), 32'(entries[i]));
    u_apb.shadow.scan[i] = entries[i];
  end
  u_apb.write(REG_SCAN_CONFIG, 32'd32);
  u_apb.shadow.scan_count    = 32;
  u_apb.shadow.bidirectional = 0;
  u_apb.scan_dirty           = 1;
endtask

// Random STA line in the shadow, not committed. LINE_STA and scan entry 0
// are left alone when a first access has written them.
task automatic sta_reset_setup(int samples, int mask, bit skip_sta = 0, bit skip_scan = 0,
                               int pattern = -1);
  int zone = $urandom_range(ZONES - 1);
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  sta_reset_scan(skip_scan);
  set_reverse_distance(3);
  sta_zone(zone, (pattern < 0) ? $urandom_range(PATTERNS - 1, 1) : pattern, $urandom_range(40));
  u_apb.bf_line(samples, 1 << zone, 0, $urandom_range(8), $urandom_range(12));
  u_apb.shadow.sta = 1;
  u_apb.write(REG_LINE_MODE, u_apb.shadow.line_mode_word());
  if (!skip_sta) begin
    u_apb.shadow.sta_mask  = mask & u_apb.shadow.ring_mask();
    u_apb.shadow.sta_shift = sta_shift_for(mask);
    u_apb.write(REG_LINE_STA, u_apb.shadow.line_sta_word());
  end
endtask

// a mask other than `other`, of one ring or of several
function automatic int sta_reset_other_mask(int other, bit single = 0);
  int mask;
  do mask = sta_random_mask(single ? 1 : $urandom_range(NUM_RINGS, 2));
  while (mask == other);
  return mask;
endfunction

// the lines the model fired for the aborted line's record, with their timing
function automatic void sta_reset_check_timing(string what, tb_line line);
  int firings = $countones(line.cfg.sta_mask);
  check(line.cfg.sta && line.firings.size() == firings, $sformatf(
        "%s: line %0d has %0d firings, mask 0x%02h", what, line.number, line.firings.size(),
        line.cfg.sta_mask));
  foreach (line.firings[i])
    check(line.firings[i].t0_cycle == sta_reset_t0(line, i), $sformatf(
          "%s: firing %0d T0 in cycle %0d in the model, %0d from the timing counts", what, i,
          line.firings[i].t0_cycle, sta_reset_t0(line, i)));
endfunction

// ---------------------------------------------------------------------------
// Reset and what follows it
// ---------------------------------------------------------------------------
// The reset is asserted 1 to 15 units after a rising edge, drawn in the
// caller's process. A draw of 8 puts it on the falling edge, where the pulser
// monitor samples the pins in the same time step and can see them before the
// reset has acted. Such a draw is skipped, and the state is put back so that
// the reset draws the next value itself.
task automatic sta_reset_off_edge();
  string state;
  forever begin
    state = process::self().get_randstate();
    if ($urandom_range(2 * HALF_PERIOD - 2) + 1 != HALF_PERIOD) break;
  end
  process::self().set_randstate(state);
endtask

// Asserts the reset inside the period after edge `at` and holds it for `hold`
// edges, with the bus busy, the encoder stepping and every ADC sample flagged
// as overrange. The ports are checked for every sample taken in reset.
task automatic sta_reset_cut(string what, longint at, int hold, bit traffic = 1);
  int samples_before = sta_reset_samples;
  int noisy_before = sta_reset_noisy;
  check(cycle < at - 1, $sformatf("%s: reset cycle %0d already past at %0d", what, at, cycle));
  while (cycle < at - 1) @(posedge clk);
  if (traffic) begin
    busy_stop = 0;
    fork
      busy_traffic();
    join_none
  end
  fork
    begin
      wait (rst_n === 1'b0);
      u_front_end.over_permille = 1000;
      u_encoder.step(1);
      u_encoder.step(1);
    end
  join_none
  sta_reset_off_edge();
  apply_reset(hold);
  u_front_end.over_permille = 0;
  busy_stop = 1;
  check(scan.reset_cycle == at + hold, $sformatf(
        "%s: reset asserted after edge %0d, released after edge %0d", what, at, scan.reset_cycle));
  check(sta_reset_noisy == noisy_before && sta_reset_samples - samples_before >= hold,
        $sformatf("%s: %0d of %0d samples in reset with a port active, last %s", what,
                  sta_reset_noisy - noisy_before, sta_reset_samples - samples_before,
                  sta_reset_noise));
endtask

// One access in the first cycle after the release, and what it must show
task automatic sta_reset_first_access(string what, int kind, int new_mask, output bit wrote_sta,
                                      output bit wrote_scan, output longint scan_first);
  logic [31:0] data;
  logic [31:0] value;
  longint release_edge = scan.reset_cycle;
  wrote_sta  = 0;
  wrote_scan = 0;
  scan_first = 0;
  case (kind)
    STA_RESET_READ_VALUE: begin
      case ($urandom_range(3))
        0: u_apb.read_check(REG_LINE_SAMPLES, 32'd1024);
        1: u_apb.read_check(REG_LINE_ZONE_MASK, 32'h1);
        2: u_apb.read_check(REG_ENC_REVERSE, 32'h1);
        default:
        u_apb.read_check(REG_BUILD, (32'(STA_RESET_BUILD_VERSION) << 16) | (32'(SPC) << 4) |
                                        32'(NUM_RINGS));
      endcase
    end
    STA_RESET_WRITE_STA: begin
      value = $urandom;
      value[MAX_RINGS-1:0] = 8'(new_mask) | (8'($urandom) & ~8'((1 << NUM_RINGS) - 1));
      value[9:8] = 2'(sta_shift_for(new_mask));
      u_apb.write(REG_LINE_STA, value);
      void'(u_apb.shadow.register_write(REG_LINE_STA, value));
      wrote_sta = 1;
    end
    STA_RESET_READ_TIMESTAMP: begin
      u_apb.read(REG_TIMESTAMP, data);
      check(data == 32'd1, $sformatf(
            "%s: TIMESTAMP %0d in the first access cycle after the reset, expected 1", what, data));
    end
    default: begin
      scan_first = $urandom_range(10, 2);
      u_apb.write(TBL_SCAN, 32'(scan_first));
      u_apb.shadow.scan[0] = scan_first;
      wrote_scan = 1;
      check(u_apb.last_done_cycle >= release_edge + STA_RESET_CLEAR &&
              u_apb.last_done_cycle <= release_edge + STA_RESET_CLEAR + 6, $sformatf(
            "%s: scan entry written in the first cycle ends %0d cycles after the reset", what,
            u_apb.last_done_cycle - release_edge));
    end
  endcase
  check(u_apb.last_setup_cycle == release_edge + 1 && !u_apb.last_aborted, $sformatf(
        "%s: first access set up at edge %0d, reset released after edge %0d", what,
        u_apb.last_setup_cycle, release_edge));
  if (kind != STA_RESET_WRITE_SCAN) check_waits($sformatf("%s: first access", what), REG_WAITS);
  if (wrote_sta)
    u_apb.read_check(REG_LINE_STA, (value & 32'h0000_0300) | 32'(new_mask));
  if (wrote_scan) u_apb.read_check(TBL_SCAN, 32'(scan_first));
endtask

// registers, counters and flags just after the release
task automatic sta_reset_values(string what);
  logic [31:0] status;
  u_apb.read(REG_STATUS, status);
  check(status == 32'((1 << STATUS_BUSY) | (1 << STATUS_REFILL)) ||
          (status == 32'h0 && cycle > scan.reset_cycle + STA_RESET_CLEAR - 12), $sformatf(
        "%s: STATUS 0x%08h after the reset", what, status));
  u_apb.read_check(REG_ID, ID_VALUE);
  u_apb.read_check(REG_CTRL, 32'h0);
  u_apb.read_check(REG_ERROR, 32'h0);
  u_apb.read_check(REG_IRQ_ENABLE, 32'h0);
  u_apb.read_check(REG_CONFIG_CAUSE, 32'h0);
  u_apb.read_check(REG_LINE_MODE, 32'h0);
  u_apb.read_check(REG_LINE_NUMBER, 32'd0);
  u_apb.read_check(REG_CNT_FIRED, 32'd0);
  u_apb.read_check(REG_CNT_REFUSED, 32'd0);
  u_apb.read_check(REG_CNT_DROPPED, 32'd0);
  u_apb.read_check(REG_CNT_OVERRANGE, 32'd0);
  u_apb.read_check(REG_CNT_ILLEGAL, 32'd0);
  for (int r = 0; r < NUM_RINGS; r++) u_apb.read_check(REG_TP_ERRORS + 16'(4 * r), 32'd0);
  check(irq === 1'b0, $sformatf("%s: irq_o high after the reset", what));
endtask

// the stream stays empty with the consumer ready
task automatic sta_reset_quiet_stream(string what);
  longint beats = u_sink.beats;
  u_sink.stopped = 0;
  u_sink.stop_until = 0;
  repeat (60) @(posedge clk);
  #1;
  check(u_sink.beats == beats && u_sink.partial.size() == 0 && tvalid === 1'b0, $sformatf(
        "%s: %0d beats on the stream after the reset with no line fired", what,
        u_sink.beats - beats));
endtask

// the encoder back on whole counts and the block's count loaded to 0
task automatic sta_reset_realign();
  while (cycle < scan.reset_cycle + STA_RESET_SETTLE + TX_TO_DECODE + 8) @(posedge clk);
  u_encoder.move_to(u_encoder.position & ~longint'(3), 4);
  u_encoder.hold(40);
  preset_count(0);
endtask

// The new line after a reset, with a mask other than the aborted line's.
// The scoreboard compares every beat with the model, and the counters
// are compared with the model's counts since the reset.
task automatic sta_reset_new_line(string what, int old_mask, int kind, bit single);
  bit wrote_sta, wrote_scan;
  longint scan_first;
  int mask = sta_reset_other_mask(old_mask, single);
  int checked = lines_checked;
  int samples = random_samples(128, 512);
  sta_reset_first_access(what, kind, mask, wrote_sta, wrote_scan, scan_first);
  sta_reset_values(what);
  sta_reset_quiet_stream(what);
  sta_reset_realign();
  sta_reset_setup(samples, mask, wrote_sta, wrote_scan);
  sta_run(2, what);
  check(lines_checked - checked == 2 && seen_lines.size() == 2 && seen_lines[0].number == 0 &&
          seen_lines[0].cfg.sta_mask == mask, $sformatf(
        "%s: %0d lines checked after the reset, first number %0d, mask 0x%02h expected 0x%02h",
        what, lines_checked - checked, (seen_lines.size() > 0) ? seen_lines[0].number : -1,
        (seen_lines.size() > 0) ? seen_lines[0].cfg.sta_mask : -1, mask));
  if (wrote_scan && seen_lines.size() > 0)
    check(seen_lines[0].position == scan_first, $sformatf(
          "%s: first line at entry %0d, expected the entry %0d written first", what,
          seen_lines[0].position, scan_first));
  final_counters();
  clear_seen();
endtask

// Configures and fires an STA line of every ring behind one other line,
// returning the aborted line
task automatic sta_reset_fire(string what, int samples, bit stalled, output tb_line line);
  int all_rings = (1 << NUM_RINGS) - 1;
  source_random();
  sta_reset_setup(samples, all_rings);
  commit_now();
  u_sink.stopped = stalled;
  set_scan(1);
  run_lines(2, 3);
  line = scan.last_fired;
  sta_reset_check_timing(what, line);
endtask

// ---------------------------------------------------------------------------
// Reset in every firing
// ---------------------------------------------------------------------------
// The firing of every ring is cut once with the stream stalled and once with
// it free, the first and the last among them.
task automatic test_sta_reset_firings();
  int all_rings = (1 << NUM_RINGS) - 1;
  int order[$] = '{0, 1, 2, 3};
  order.shuffle();
  for (int round = 0; round < 2 * NUM_RINGS; round++) begin
    int firing = round / 2;
    bit stalled = (round % 2) == (firing % 2);
    longint from, to, at;
    tb_line line;
    string what = $sformatf("firing %0d of %0d, stream %s", firing, NUM_RINGS,
                            stalled ? "stalled" : "free");
    sta_reset_fire(what, 512, stalled, line);
    from = sta_reset_t0(line, firing) - STA_RESET_FIRING_TO_T0;
    to   = sta_reset_last_word(line, firing);
    if (from < cycle + 3) from = cycle + 3;
    at = from + longint'($urandom_range(to - from));
    if (stalled)
      check(tvalid === 1'b1 && tready === 1'b0, $sformatf(
            "%s: stream not stalled before the reset (tvalid %b, tready %b)", what, tvalid, tready
            ));
    sta_reset_cut(what, at, 4 + $urandom_range(6));
    sta_reset_new_line(what, all_rings, order[round%STA_RESET_ACCESSES], (round % 3) == 0);
  end
endtask

// ---------------------------------------------------------------------------
// Reset between the last output word and line done
// ---------------------------------------------------------------------------
task automatic test_sta_reset_line_done();
  int all_rings = (1 << NUM_RINGS) - 1;
  for (int round = 0; round < 12; round++) begin
    int offset = (round / 2) * (LINEDONE_RF - 1) / 5;
    bit stalled = (round % 2) == 0;
    tb_line line;
    longint last_word, at;
    string what = $sformatf("%0d cycles after the last word, stream %s", offset,
                            stalled ? "stalled" : "free");
    sta_reset_fire(what, 256, stalled, line);
    last_word = sta_reset_last_word(line, NUM_RINGS - 1);
    at        = last_word + offset;
    check(line.firings[$].last_word_cycle == last_word, $sformatf(
          "%s: last word in cycle %0d in the model, %0d from the timing counts", what,
          line.firings[$].last_word_cycle, last_word));
    sta_reset_cut(what, at, 4 + $urandom_range(6));
    sta_reset_new_line(what, all_rings, round % STA_RESET_ACCESSES, (round % 3) == 1);
  end
endtask

// ---------------------------------------------------------------------------
// Transfers that meet the reset at the pins
// ---------------------------------------------------------------------------
// A transfer driven at the pins with its setup phase ending at edge `setup`.
// Waits are counted from the release: the cycles after it in which the
// transfer is in its access phase with pready_o low. In reset pready_o and
// pslverr_o must stay low.
task automatic sta_reset_pin_transfer(string what, bit write, logic [APB_ADDR_W-1:0] address,
                                      logic [31:0] data, longint setup, output int waits,
                                      output logic [31:0] read_data, output bit error,
                                      output longint done);
  int low_in_reset = 0;
  int bad_in_reset = 0;
  waits = 0;
  while (cycle < setup - 1) @(posedge clk);
  #1;
  u_apb.psel_o    = 1'b1;
  u_apb.penable_o = 1'b0;
  u_apb.pwrite_o  = write;
  u_apb.paddr_o   = address;
  u_apb.pwdata_o  = write ? data : 32'($urandom);
  u_apb.pstrb_o   = write ? 4'hF : 4'h0;
  @(posedge clk);
  #1;
  u_apb.penable_o = 1'b1;
  if (!write) u_apb.pwdata_o = u_apb.read_noise();
  forever begin
    @(negedge clk);
    if (rst_n !== 1'b1) begin
      low_in_reset++;
      if (pready !== 1'b0 || pslverr !== 1'b0) bad_in_reset++;
    end else if (pready === 1'b1) break;
    else waits++;
    if (waits > 2000) break;
    @(posedge clk);
    #1;
    if (!write) u_apb.pwdata_o = u_apb.read_noise();
  end
  read_data = prdata;
  error     = pslverr;
  @(posedge clk);
  done = cycle;
  #1;
  u_apb.idle();
  check(bad_in_reset == 0, $sformatf(
        "%s: pready_o or pslverr_o high in %0d of %0d access cycles in reset", what,
        bad_in_reset, low_in_reset));
endtask

// Each round holds the stream with a record, the interrupt and a pulse at the
// reset, and starts a transfer whose setup phase falls in the reset.
task automatic test_sta_reset_ports();
  int code[PATTERN_LEN_MAX];
  int active_valid = 0, active_irq = 0, active_pulse = 0;
  for (int round = 0; round < 4; round++) begin
    int all_rings = (1 << NUM_RINGS) - 1;
    int hold = 4 + $urandom_range(8);
    int firing = $urandom_range(NUM_RINGS - 1, 1);
    int waits;
    bit error;
    logic [31:0] data, value;
    longint at, setup, done, release_edge;
    tb_line line;
    string what = $sformatf("pins round %0d", round);

    // pattern 1 pulses for 64 samples on the transmitting ring
    source_random();
    sta_reset_setup(512, all_rings, 0, 0, 1);
    foreach (code[i]) code[i] = (i % 2) ? PULSE_NEG : PULSE_POS;
    u_apb.bf_pattern(1, PATTERN_LEN_MAX, code);
    commit_now();
    u_sink.stopped = 1;
    set_scan(1);
    run_lines(2, 3);
    line = scan.last_fired;
    sta_reset_check_timing(what, line);

    // test-pattern mismatches raise the interrupt
    u_apb.write(REG_IRQ_ENABLE, 32'(1 << ERR_TP_MISMATCH));
    u_apb.write(REG_CTRL, 32'(1 << CTRL_SCAN_ENABLE) | 32'(1 << CTRL_TP_ENABLE));

    // reset while the pattern plays
    at = sta_reset_t0(line, firing) + $urandom_range(PATTERN_LEN_MAX / SPC - 4, 1);
    setup = at + 2 + $urandom_range(hold - 2);
    fork
      sta_reset_cut(what, at, hold, 0);
      begin
        wait (rst_n === 1'b0);
        case (round)
          0: sta_reset_pin_transfer(what, 0, REG_LINE_SAMPLES, 0, setup, waits, data, error, done);
          1: begin
            value = 32'($urandom_range(16'hFFFF, 1));
            sta_reset_pin_transfer(what, 1, REG_LINE_NCO, value, setup, waits, data, error, done);
          end
          2: sta_reset_pin_transfer(what, 0, STA_RESET_UNMAPPED, 0, setup, waits, data, error,
                                    done);
          default: begin
            value = 32'($urandom_range(10, 2));
            sta_reset_pin_transfer(what, 1, TBL_SCAN, value, setup, waits, data, error, done);
          end
        endcase
      end
    join
    release_edge = scan.reset_cycle;
    active_valid += sta_reset_before_valid;
    active_irq += sta_reset_before_irq;
    active_pulse += sta_reset_before_pulsing;

    // taken up after the release with one more wait state
    case (round)
      0: begin
        check(!error && data == 32'd1024, $sformatf(
              "%s: LINE_SAMPLES read across the reset 0x%08h, pslverr %b", what, data, error));
        check(waits == REG_WAITS + 1 && done == release_edge + REG_WAITS + 2, $sformatf(
              "%s: read across the reset with %0d wait states, done %0d cycles after the release",
              what, waits, done - release_edge));
      end
      1: begin
        check(!error && waits == REG_WAITS + 1 && done == release_edge + REG_WAITS + 2, $sformatf(
              "%s: write across the reset with %0d wait states, done %0d cycles after, pslverr %b",
              what, waits, done - release_edge, error));
        u_apb.read_check(REG_LINE_NCO, value);
      end
      2: begin
        check(error && waits == REG_WAITS + 1 && done == release_edge + REG_WAITS + 2, $sformatf(
              "%s: unmapped read across the reset with %0d wait states, pslverr %b", what, waits,
              error));
      end
      default: begin
        check(!error && done >= release_edge + STA_RESET_CLEAR && done <= release_edge + STA_RESET_CLEAR + 6,
              $sformatf("%s: scan write across the reset done %0d cycles after the release",
                        what, done - release_edge));
        u_apb.read_check(TBL_SCAN, value);
      end
    endcase
    sta_reset_values(what);
    sta_reset_quiet_stream(what);
    sta_reset_realign();
    if (round == 3) begin
      sta_reset_setup(256, sta_reset_other_mask(all_rings), 0, 1);
      u_apb.shadow.scan[0] = value;
      sta_run(1, what);
      final_counters();
      clear_seen();
    end
  end

  // the checks in reset saw something to drop
  check(active_valid == 4 && active_irq == 4 && active_pulse == 4, $sformatf(
        "ports active before the reset: stream %0d, irq %0d, pulser %0d of 4 rounds",
        active_valid, active_irq, active_pulse));
endtask

// ---------------------------------------------------------------------------
// Encoder in the first cycles after a reset
// ---------------------------------------------------------------------------
// first rising edge that samples the step is `first`
task automatic sta_reset_step_at(longint first);
  while (cycle < first - 2) @(posedge clk);
  u_encoder.step(1);
endtask

// Steps, an illegal change and an index pulse while the decoder settles, then
// a step one edge before the last that it adopts, or steps at the last edge
// it adopts and at the first it counts. A level first sampled at edge X
// reaches the decoder at X + 16, and the decoder adopts levels up to 32 cycles
// after the release.
task automatic test_sta_reset_encoder();
  int last_adopted = STA_RESET_SETTLE - STA_RESET_ENC_LATENCY;
  for (int round = 0; round < 2; round++) begin
    int steps[$] = (round == 0) ? '{last_adopted - 1} :
        '{last_adopted, last_adopted + 1, last_adopted + 9};
    int all_rings = (1 << NUM_RINGS) - 1;
    int counted = 0;
    string edges = "";
    logic [31:0] data;
    longint release_edge, at;
    tb_line line;
    string what = $sformatf("encoder round %0d", round);
    sta_reset_fire(what, 256, round == 0, line);
    at = sta_reset_t0(line, 1) + $urandom_range(40);
    sta_reset_cut(what, at, 4 + $urandom_range(6));
    release_edge = scan.reset_cycle;
    fork
      u_apb.read_check(REG_ENC_POSITION, 32'h0);
      begin
        sta_reset_step_at(release_edge + 2);
        sta_reset_step_at(release_edge + 3);
        while (cycle < release_edge + 4) @(posedge clk);
        u_encoder.illegal_jump();
        while (cycle < release_edge + 8) @(posedge clk);
        u_encoder.index_pulse(3);
        foreach (steps[i]) begin
          sta_reset_step_at(release_edge + steps[i]);
          if (steps[i] > last_adopted) counted++;
        end
      end
    join
    foreach (steps[i]) edges = $sformatf("%s%s%0d", edges, (i > 0) ? ", " : "", steps[i]);
    check(u_encoder.edge_cycle[$] == release_edge + steps[$], $sformatf(
          "%s: last step first sampled at edge %0d, released after edge %0d", what,
          u_encoder.edge_cycle[$], release_edge));
    u_encoder.hold(TX_TO_DECODE + 20);
    u_apb.read(REG_ENC_POSITION, data);
    check(data == 32'(counted), $sformatf(
          "%s: ENC_POSITION %0d after steps first sampled at edges R + 2 and R + 3, an illegal change at R + 6, an index pulse at R + 10 and steps at R + %s, expected %0d",
          what, data, edges, counted));
    u_apb.read_check(REG_CNT_ILLEGAL, 32'd0);
    u_apb.read_check(REG_ENC_INDEX_POS, 32'h0);
    u_apb.read_check(REG_ERROR, 32'h0);
    check(scan.count == counted && scan.count_illegal == 0 && scan.index_position == 0, $sformatf(
          "%s: model count %0d, illegal %0d, index %0d, expected count %0d", what, scan.count,
          scan.count_illegal, scan.index_position, counted));

    // the count goes on from the adopted levels, and an STA line fires
    count_offset = u_encoder.position - counted;
    u_encoder.step(1);
    u_encoder.hold(TX_TO_DECODE + 8);
    u_apb.read_check(REG_ENC_POSITION, 32'(counted + 1));
    sta_reset_values(what);
    sta_reset_quiet_stream(what);
    sta_reset_realign();
    sta_reset_setup(256, sta_reset_other_mask(all_rings));
    sta_run(2, what);
    final_counters();
    clear_seen();
  end
endtask

// ---------------------------------------------------------------------------
// Counters across a reset
// ---------------------------------------------------------------------------
// Every counter is brought above 0 by STA lines, then a reset in a firing
// clears them all and they count again from 0.
task automatic sta_reset_counted(string what);
  logic [31:0] data;
  final_counters();
  u_apb.read(REG_CNT_FIRED, data);
  check(data >= 2, $sformatf("%s: CNT_FIRED %0d", what, data));
  u_apb.read(REG_CNT_REFUSED, data);
  check(data >= 1, $sformatf("%s: CNT_REFUSED %0d", what, data));
endtask

// crosses the next entry while the last line is in flight, so it is refused
task automatic sta_reset_refuse();
  int refused = scan.count_refused;
  for (int i = 0; i < 12 && scan.count_refused == refused; i++) begin
    u_encoder.step(1);
    u_encoder.hold(4);
  end
  u_encoder.hold(TX_TO_DECODE + 4);
  check(scan.count_refused > refused, "no crossing refused during the line");
endtask

task automatic test_sta_reset_counters();
  logic [31:0] data;
  int mask = sta_random_mask(2);
  int dropped;
  tb_line line;
  longint at;
  source_random();
  u_front_end.over_permille = 1;
  sta_reset_setup(4096, mask);
  commit_now();

  // a line held by the stream, the next one dropped, one refused
  u_sink.stopped = 1;
  set_scan(1);
  run_lines(1, 3);
  sta_reset_refuse();
  run_lines(1, 3);
  while (cycle <= scan.last_fired.done_cycle + 10) @(posedge clk);
  u_sink.stopped = 0;
  wait_records();
  set_scan(0);
  u_apb.read(REG_CNT_DROPPED, data);
  check(data == drops_since_reset && data >= 1, $sformatf(
        "CNT_DROPPED %0d, %0d drop records", data, drops_since_reset));

  // illegal steps and test-pattern mismatches
  u_encoder.illegal_jump();
  count_offset += 2;
  u_encoder.hold(40);
  u_apb.write(REG_CTRL, 32'(1 << CTRL_TP_ENABLE));
  repeat (20) @(posedge clk);
  u_apb.write(REG_CTRL, 32'h0);
  u_apb.read(REG_TP_ERRORS, data);
  check(data != 0, "TP_ERRORS[0] still 0 with random samples");
  u_apb.read(REG_CNT_OVERRANGE, data);
  check(data != 0, "CNT_OVERRANGE still 0 with overrange samples");
  sta_reset_counted("before the reset");
  u_apb.read_check(REG_CNT_ILLEGAL, 32'd1);

  // reset in a middle firing of a line between two refusals
  sta_reset_setup(512, (1 << NUM_RINGS) - 1);
  commit_now();
  set_scan(1);
  run_lines(1, 3);
  line = scan.last_fired;
  sta_reset_refuse();
  at = sta_reset_t0(line, NUM_RINGS / 2) + $urandom_range(80);
  sta_reset_cut("counters", at, 4 + $urandom_range(6));
  u_apb.read_check(REG_CNT_FIRED, 32'd0);
  sta_reset_values("counters");
  u_apb.read(REG_TIMESTAMP, data);
  check(data == 32'(u_apb.last_setup_cycle - scan.reset_cycle), $sformatf(
        "TIMESTAMP %0d, %0d cycles after the reset", data,
        u_apb.last_setup_cycle - scan.reset_cycle));

  // counted from 0 again
  sta_reset_realign();
  u_front_end.over_permille = 1;
  sta_reset_setup(4096, sta_reset_other_mask(mask));
  commit_now();
  u_sink.stopped = 1;
  set_scan(1);
  run_lines(1, 3);
  sta_reset_refuse();
  run_lines(1, 3);
  while (cycle <= scan.last_fired.done_cycle + 10) @(posedge clk);
  u_sink.stopped = 0;
  wait_records();
  set_scan(0);
  u_front_end.over_permille = 0;
  sta_reset_counted("after the reset");
  u_apb.read_check(REG_CNT_ILLEGAL, 32'd0);
  u_apb.read(REG_LINE_NUMBER, data);
  check(data == 32'(scan.count_fired), $sformatf(
        "LINE_NUMBER %0d after %0d lines since the reset", data, scan.count_fired));
endtask

// ---------------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------------
`TB_TEST("sta_reset_firings", test_sta_reset_firings())
`TB_TEST("sta_reset_line_done", test_sta_reset_line_done())
`TB_TEST("sta_reset_ports", test_sta_reset_ports())
`TB_TEST("sta_reset_encoder", test_sta_reset_encoder())
`TB_TEST("sta_reset_counters", test_sta_reset_counters())

function automatic bit known_sta_reset_test(string name);
  string names[] = '{
      "sta_reset_firings",
      "sta_reset_line_done",
      "sta_reset_ports",
      "sta_reset_encoder",
      "sta_reset_counters"
  };
  foreach (names[i]) if (names[i] == name) return 1;
  return 0;
endfunction

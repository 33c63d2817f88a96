// =============================================================================
// tb_tests_mode_mix.svh : every line mode in one random stream
// =============================================================================

// ---------------------------------------------------------------------------
// Mode classes
// ---------------------------------------------------------------------------
localparam int MIX_ZONED_RF       = 0;
localparam int MIX_ZONED_IQ       = 1;
localparam int MIX_CODED          = 2;
localparam int MIX_PAIRED         = 3;
localparam int MIX_INVERTED       = 4;
localparam int MIX_DOPPLER        = 5;
localparam int MIX_STA_RF         = 6;
localparam int MIX_STA_IQ         = 7;
localparam int MIX_COMPOUND       = 8;
localparam int MIX_BMODE          = 9;
localparam int MIX_BMODE_STA      = 10;
localparam int MIX_BMODE_COMPOUND = 11;
localparam int MIX_CLASSES        = 12;
localparam int MIX_ALL_CLASSES    = (1 << MIX_CLASSES) - 1;

// broken rules of an illegal set
localparam int MIX_BREAK_EMPTY    = 0;
localparam int MIX_BREAK_LENGTH   = 1;
localparam int MIX_BREAK_MODE     = 2;
localparam int MIX_BREAK_CODE     = 3;
localparam int MIX_BREAK_DOPPLER  = 4;
localparam int MIX_BREAK_STA      = 5;
localparam int MIX_BREAK_COMPOUND = 6;
localparam int MIX_BREAK_BMODE    = 7;
localparam int MIX_BREAK_ORDER    = 8;
localparam int MIX_BREAK_GEOMETRY = 9;
localparam int MIX_BREAKS         = 10;

// timing counts, kept apart from the model's
localparam int MIX_TX_LATENCY     = 26;
localparam int MIX_STEP_DECISION  = 19;
localparam int MIX_FIRING_TO_T0   = 4;
localparam int MIX_IN_FLIGHT_SET  = 4;
localparam int MIX_RF_LATENCY     = 2;
localparam int MIX_IQ_PAIR        = 13;
localparam int MIX_IQ_TAIL        = 14;
localparam int MIX_DOPPLER_OUT    = 24;
localparam int MIX_COMPOUND_OUT   = 64;
localparam int MIX_DETECTOR       = 16;
localparam int MIX_LINE_DONE      = 4;

// class names for messages
function automatic string mix_class_name(int kind);
  string names[MIX_CLASSES] = '{
      "zoned RF",
      "zoned IQ",
      "coded",
      "paired",
      "inverted",
      "Doppler",
      "STA RF",
      "STA IQ",
      "compound",
      "B-mode",
      "B-mode STA",
      "B-mode compound"
  };
  return names[kind];
endfunction

// every class that a line configuration belongs to
function automatic int mix_classes(tb_config cfg);
  int result = 0;
  if (cfg.doppler) result |= 1 << MIX_DOPPLER;
  if (cfg.sta)
    result |= 1 << (cfg.bmode ? MIX_BMODE_STA : (cfg.mode == MODE_IQ) ? MIX_STA_IQ : MIX_STA_RF);
  if (cfg.compound) result |= 1 << (cfg.bmode ? MIX_BMODE_COMPOUND : MIX_COMPOUND);
  if (!cfg.doppler && !cfg.sta && !cfg.compound)
    result |= 1 << (cfg.bmode ? MIX_BMODE : (cfg.mode == MODE_IQ) ? MIX_ZONED_IQ : MIX_ZONED_RF);
  if (!cfg.sta) begin
    if ((cfg.coded_mask() & ~cfg.paired_mask()) != 0) result |= 1 << MIX_CODED;
    if (cfg.paired_mask() != 0) result |= 1 << MIX_PAIRED;
    if (cfg.inverted_mask() != 0) result |= 1 << MIX_INVERTED;
  end
  return result;
endfunction

function automatic string mix_class_list(int mask);
  string text = "";
  for (int c = 0; c < MIX_CLASSES; c++)
    if (mask[c]) text = {text, (text == "") ? "" : ", ", mix_class_name(c)};
  return (text == "") ? "none" : text;
endfunction

// classes in random order, each once
function automatic void mix_order(output int order[MIX_CLASSES]);
  foreach (order[i]) order[i] = i;
  for (int i = MIX_CLASSES - 1; i > 0; i--) begin
    int j = $urandom_range(i);
    int swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  end
endfunction

// ---------------------------------------------------------------------------
// Sets
// ---------------------------------------------------------------------------
task automatic mix_write(logic [APB_ADDR_W-1:0] address, logic [31:0] value);
  u_apb.write(address, value);
  check(u_apb.shadow.register_write(address, value), $sformatf(
        "the model takes no write to 0x%04h", address));
endtask

// Zone kinds of a mask, with the wanted kind on one zone of it. With `marker`
// every code has chips of four samples that are never 0, so a coded firing
// plays one unbroken run from its C_T0.
task automatic mix_zone_kinds(int mask, int want, bit marker);
  int zones[$];
  int forced;
  for (int z = 0; z < ZONES; z++) if (mask[z]) zones.push_back(z);
  forced = zones[$urandom_range(zones.size() - 1)];
  for (int z = 0; z < ZONES; z++) begin
    int pick = $urandom_range(5);
    int kind = (pick < 3) ? KIND_PLAIN : (pick == 3) ? KIND_CODED : (pick == 4) ? KIND_PAIRED :
        KIND_INVERTED;
    if (z == forced && want >= 0) kind = want;
    if (!marker) invert_kind(z, kind);
    else if (!mask[z]) continue;
    else if (kind == KIND_CODED || kind == KIND_PAIRED) begin
      int code_a[CHIPS_MAX], code_b[CHIPS_MAX];
      foreach (code_a[j]) begin
        code_a[j] = $urandom_range(1) ? 1 : -1;
        code_b[j] = $urandom_range(1) ? 1 : -1;
      end
      set_code(z, kind == KIND_PAIRED, $urandom_range(CHIPS_MAX, 1), 4, $urandom_range(4, 1),
               code_a, code_b);
    end else if (kind == KIND_INVERTED) u_apb.bf_invert(z, 1);
  end
endtask

// Legal shadow set of one class over the loaded banks and patterns. With
// `large_records` every record holds at least 18 beats, and with `marker`
// each firing starts one pulser run in its C_T0.
task automatic mix_set(int kind, int samples_low, int samples_high, bit large_records = 0,
                       bit marker = 0);
  int taps[WALL_TAPS];
  int gain[GAIN_POINTS];
  int samples = random_samples(samples_low, samples_high);
  bit bmode = kind == MIX_BMODE || kind == MIX_BMODE_STA || kind == MIX_BMODE_COMPOUND;
  bit sta = kind == MIX_STA_RF || kind == MIX_STA_IQ || kind == MIX_BMODE_STA;
  bit compound = kind == MIX_COMPOUND || kind == MIX_BMODE_COMPOUND;
  bit doppler = kind == MIX_DOPPLER;
  int mode = (kind == MIX_ZONED_RF || kind == MIX_STA_RF) ? MODE_RF :
      (kind == MIX_CODED || kind == MIX_PAIRED || kind == MIX_INVERTED) ? $urandom_range(1) :
      MODE_IQ;
  int decim = (doppler || compound) ? $urandom_range(DECIM_8, DECIM_4) : $urandom_range(DECIM_8);
  int want = (kind == MIX_CODED) ? KIND_CODED : (kind == MIX_PAIRED) ? KIND_PAIRED :
      (kind == MIX_INVERTED) ? KIND_INVERTED : -1;
  int dead_time = $urandom_range(12);
  int blank_guard = $urandom_range(12);
  int nco = $urandom_range(16'hFFFF);
  int min_period = ($urandom_range(3) == 0) ? $urandom_range(600) : 0;
  int drawn;
  if (marker) min_period = 0;
  if (large_records) begin
    if (bmode) decim = compound ? DECIM_4 : DECIM_2;
    if (doppler) decim = DECIM_4;
    min_period = 0;
  end

  random_rings();
  doppler_random_taps(1, taps);
  set_compound(2, 0, 0, 1, 0, 0, 0);
  set_doppler(2, 0, 0, 0, taps, 0);
  set_sta(1, 0, 0);
  if (sta) begin
    int rings = sta_random_mask($urandom_range(NUM_RINGS, 1));
    int zone = $urandom_range(ZONES - 1);
    if (marker) linedone_marker(0);
    sta_line(samples, zone, marker ? 1 : $urandom_range(PATTERNS - 1), rings,
             sta_shift_for(rings), $urandom_range(200), dead_time, blank_guard, mode, decim, nco);
    if (min_period > 0)
      u_apb.bf_line(samples, 1 << zone, min_period, dead_time, blank_guard, mode, decim, nco);
  end else begin
    int mask = invert_random_mask($urandom_range(ZONES, 1));
    invert_zone_fields(samples, mask);
    if (marker) linedone_marker(mask);
    mix_zone_kinds(mask, want, marker);
    u_apb.bf_line(samples, mask, min_period, dead_time, blank_guard, mode, decim, nco);
  end

  if (doppler) begin
    int members = $urandom_range(4, 2);
    int wall = $urandom_range(members - 2);
    int cells = doppler_cells(samples, decim);
    int duration = int'(doppler_member_cycles(u_apb.shadow));
    int pick = $urandom_range(5);
    int pri = (pick == 0) ? 0 : (pick == 1) ? duration - 1 : duration + $urandom_range(200);
    doppler_random_taps(wall, taps);
    set_doppler(members, large_records ? 0 : doppler_gate(cells), wall, pri, taps);
  end
  if (compound) begin
    int looks = $urandom_range(4, 2);
    int duration = int'(doppler_member_cycles(u_apb.shadow));
    int pick = $urandom_range(5);
    int pri = (pick == 0) ? 0 : duration + $urandom_range(200);
    int window_start, window_end;
    compound_random_window(doppler_cells(samples, decim), window_start, window_end);
    set_compound(looks, pri, window_start, window_end, $urandom_range(COMPOUND_SHIFT_MAX),
                 $urandom_range(5) == 0);
  end
  bmode_random_gain(gain, 4000);
  bmode_gains(gain);
  bmode_fields($urandom_range(BMODE_SLOPE_MAX), $urandom_range(BMODE_FLOOR_MAX), bmode);
  check(u_apb.shadow.causes(NUM_RINGS) == 0, $sformatf(
        "%s set refused by the model, causes 0x%03h", mix_class_name(kind),
        u_apb.shadow.causes(NUM_RINGS)));
  drawn = mix_classes(u_apb.shadow);
  check(drawn[kind], $sformatf(
        "%s set drawn as %s", mix_class_name(kind), mix_class_list(drawn)));
endtask

// breaks one commit check in the shadow, and returns the cause it aims at
task automatic mix_break(output int cause);
  tb_config shadow = u_apb.shadow;
  logic [31:0] mode_word = shadow.line_mode_word();
  int zones[$];
  int rule = $urandom_range(MIX_BREAKS - 1);
  for (int z = 0; z < ZONES; z++) if (shadow.zone_mask[z]) zones.push_back(z);
  if (rule == MIX_BREAK_ORDER && zones.size() < 2) rule = MIX_BREAK_EMPTY;
  case (rule)
    MIX_BREAK_EMPTY: begin
      u_apb.write(REG_LINE_ZONE_MASK, 32'h0);
      u_apb.shadow.zone_mask = 0;
      cause = CAUSE_EMPTY_MASK;
    end
    MIX_BREAK_LENGTH: begin
      int pick = $urandom_range(2);
      int samples = (pick == 0) ? LINE_MAX + LINE_STEP : (pick == 1) ? LINE_MIN - LINE_STEP :
          shadow.samples + LINE_STEP / 2;
      u_apb.write(REG_LINE_SAMPLES, 32'(samples));
      u_apb.shadow.samples = samples;
      cause = CAUSE_LENGTH;
    end
    MIX_BREAK_MODE: begin
      mode_word[MODE_BIT] = 1'b1;
      mode_word[DECIM_LSB+:2] = DECIM_RSVD;
      mix_write(REG_LINE_MODE, mode_word);
      cause = CAUSE_MODE;
    end
    MIX_BREAK_CODE: begin
      logic [31:0] code = u_apb.code_word(1, $urandom_range(1), $urandom_range(CHIPS_MAX, 1),
                                          $urandom_range(CHIP_LEN_MAX, 1), $urandom_range(4), 1);
      u_apb.bf_code_raw(zones[0], code, 32'h5555_5555, 32'hFFFF_FFFF);
      cause = CAUSE_CODE;
    end
    MIX_BREAK_DOPPLER: begin
      mode_word[DOPPLER_BIT] = 1'b1;
      if ($urandom_range(1)) mode_word[MODE_BIT] = 1'b0;
      else begin
        mode_word[MODE_BIT] = 1'b1;
        mode_word[DECIM_LSB+:2] = DECIM_2;
      end
      mix_write(REG_LINE_MODE, mode_word);
      cause = CAUSE_DOPPLER;
    end
    MIX_BREAK_STA: begin
      mode_word[STA_BIT] = 1'b1;
      mix_write(REG_LINE_MODE, mode_word);
      mix_write(REG_LINE_STA, 32'h0);
      cause = CAUSE_STA;
    end
    MIX_BREAK_COMPOUND: begin
      mode_word[COMPOUND_BIT] = 1'b1;
      mode_word[MODE_BIT] = 1'b1;
      mode_word[DECIM_LSB+:2] = DECIM_2;
      mix_write(REG_LINE_MODE, mode_word);
      cause = CAUSE_COMPOUND;
    end
    MIX_BREAK_BMODE: begin
      mode_word[BMODE_BIT] = 1'b1;
      mode_word[MODE_BIT]  = 1'b0;
      mix_write(REG_LINE_MODE, mode_word);
      cause = CAUSE_BMODE;
    end
    MIX_BREAK_ORDER: begin
      u_apb.write(TBL_ZONE + 16'(ZONE_STRIDE * zones[1] + ZONE_START), 32'h0);
      u_apb.shadow.start_depth[zones[1]] = 0;
      cause = CAUSE_ZONE_ORDER;
    end
    default: begin
      int ring = $urandom_range(NUM_RINGS - 1);
      u_apb.bf_ring(ring, 1 + $urandom_range(RHO_SQ_MIN - 2), $urandom_range(400),
                    $urandom_range(60), $urandom_range(40));
      cause = CAUSE_GEOMETRY;
    end
  endcase
endtask

// shared set-up of the random tests: banks, patterns, deskew and a bidirectional table
task automatic mix_setup();
  load_banks(1);
  invert_patterns();
  random_deskew();
  scan_table(8, 4, 24, 1);
  set_reverse_distance(3);
  source_random();
  keep_seen = 1;
endtask

// ---------------------------------------------------------------------------
// Commits at frame ends
// ---------------------------------------------------------------------------
// A set that the model applied is in effect in the block three cycles later
// at most, so shadow writes wait a little longer than that.
localparam int MIX_APPLY_MARGIN = 12;

// shadow writes refused while armed, and taken after an apply
int mix_locked_writes = 0;
int mix_shadow_writes = 0;

// Arms the shadow set while the encoder stands. With no frame end since the
// last fired line the block must hold the commit, so a shadow write is then
// refused and locked out.
task automatic mix_arm(string what);
  logic [31:0] error;
  logic [31:0] bmode_word_armed = u_apb.shadow.register_value(REG_BMODE);
  mix_wait_lines();
  commit_armed();
  if (!scan.frame_ended && u_apb.shadow.causes(NUM_RINGS) == 0) begin
    u_apb.write(REG_ERROR, 32'(1 << ERR_LOCKED));
    u_apb.write(REG_BMODE, $urandom, 4'hF, 1);
    u_apb.read_check(REG_BMODE, bmode_word_armed);
    u_apb.read(REG_ERROR, error);
    check(error[ERR_LOCKED], $sformatf(
          "%s: shadow write while armed, ERROR 0x%08h without LOCKED", what, error));
    mix_locked_writes++;
  end
  repeat (scan.READY_BOUND + 200) @(posedge clk);
  #1;
endtask

// lines fired before this point are done, so the encoder may stand
task automatic mix_wait_lines();
  while (scan.last_fired != null && cycle <= scan.last_fired.done_cycle + 8) @(posedge clk);
  #1;
endtask

// Turns the encoder so that the step of the turn crosses an entry. The turn
// ends the frame, the armed set is applied in that step and the crossing
// fires the first line of the new set.
task automatic mix_turn_apply(string what, int applied, ref int turns);
  int n = scan.active.scan_count;
  longint count = u_encoder.position - count_offset;
  int fired_before;
  int entry = -1;
  for (int i = 1; i < n - 1 && entry < 0; i++) begin
    if (!scan.reverse && scan.active.scan[i] > count) entry = i;
    if (scan.reverse && scan.active.scan[n-1-i] < count) entry = n - 1 - i;
  end
  if (entry < 0) return;
  if (!scan.reverse) travel(scan.active.scan[entry] + 2 + count_offset, 4);
  else travel(scan.active.scan[entry] - 3 + count_offset, 4);
  fired_before = fired_log.size();

  // The armed set is applied in the step of the turn, so its own minimum
  // period already counts at the crossing, and travel only waits for the old one.
  if (scan.pending != null)
    while (scan.last_fired != null && cycle + TX_TO_DECODE - scan.last_fired.decode_cycle <=
           scan.pending.min_period + 40)
      @(posedge clk);
  if (scan.fifo_room < RECORD_HDR) begin
    bit stopped = u_sink.stopped;
    int ready_percent = u_sink.ready_percent;
    mix_fill_room(RECORD_HDR);
    u_sink.stopped       = stopped;
    u_sink.ready_percent = ready_percent;
  end
  if (!scan.reverse) travel(scan.active.scan[entry] - 1 + count_offset, 4);
  else travel(scan.active.scan[entry] + count_offset, 4);
  check(scan.commit_applied == applied + 1 && fired_log.size() == fired_before + 1 &&
          fired_log[$].cfg == scan.active, $sformatf(
        "%s: turn at entry %0d applied %0d commits and fired %0d lines, the last with the %s set",
        what, entry, scan.commit_applied - applied, fired_log.size() - fired_before,
        (fired_log[$].cfg == scan.active) ? "new" : "old"));
  turns++;
endtask

// lines until the model applies the armed set at a frame end
task automatic mix_apply(string what, int applied, bit keep_room = 0);
  int tries = 0;
  while (scan.commit_applied == applied && tries < 40) begin
    if (keep_room) mix_fill_room(RECORD_HDR + 4);
    run_lines(1, 4, 1, 3);
    tries++;
  end
  check(scan.commit_applied == applied + 1, $sformatf(
        "%s: commit not applied after %0d lines", what, tries));
  repeat (MIX_APPLY_MARGIN) @(posedge clk);
  #1;
endtask

// The block refuses the armed set when its check ends. The model would only
// drop it at the next decision, so it is dropped here once the block reports it.
// A second break can undo or mask the first one (a reserved decimation hides
// the compound check), but one of the two causes always remains.
task automatic mix_refused(string what, int cause, int second = -1);
  logic [31:0] status, causes, error;
  int expected = u_apb.shadow.causes(NUM_RINGS);
  u_apb.read(REG_STATUS, status);
  check(!status[STATUS_ARMED] && !status[STATUS_BUSY], $sformatf(
        "%s: STATUS 0x%08h after the check of an invalid set", what, status));
  u_apb.read(REG_CONFIG_CAUSE, causes);
  check((expected[cause] || (second >= 0 && expected[second])) && causes == 32'(expected),
        $sformatf("%s: CONFIG_CAUSE 0x%03h, expected 0x%03h with bit %0d%s", what, causes,
                  expected, cause, (second >= 0) ? $sformatf(" or %0d", second) : ""));
  u_apb.read(REG_ERROR, error);
  check(error[ERR_CONFIG], $sformatf("%s: ERROR 0x%08h without CONFIG", what, error));
  u_apb.write(REG_ERROR, 32'(1 << ERR_CONFIG));
  u_apb.read(REG_ERROR, error);
  check(!error[ERR_CONFIG], $sformatf("%s: ERROR 0x%08h after clearing CONFIG", what, error));
  scan.commit_armed = 0;
  scan.pending      = null;
endtask

// ---------------------------------------------------------------------------
// Stream and APB
// ---------------------------------------------------------------------------
// releases a stopped sink until every open admission is settled by its record
task automatic mix_settle_admissions();
  longint start = cycle;
  if (unsure_lines.size() == 0) return;
  u_sink.ready_percent = 100;
  u_sink.stopped = 0;
  while (unsure_lines.size() > 0 && cycle - start < 20000) @(posedge clk);
  u_sink.stopped = 1;
  #1;
endtask

// releases a stopped sink until the model sees the given room in the FIFO
task automatic mix_fill_room(int beats);
  longint start = cycle;
  if (scan.fifo_room >= beats) return;
  u_sink.ready_percent = 100;
  u_sink.stopped = 0;
  while (scan.fifo_room < beats && cycle - start < 20000) @(posedge clk);
  u_sink.stopped = 1;
  #1;
endtask

// The sink stands while lines fire until one is dropped. The FIFO keeps room
// for a drop record, so that every crossing fires.
task automatic mix_drop_burst(int max_lines);
  u_sink.stopped = 1;
  for (int n = 0; n < max_lines; n++) begin
    tb_line line;
    mix_fill_room(RECORD_HDR + 4);
    run_lines(1, 4, 1, 3);
    line = scan.last_fired;
    while (cycle <= line.admit_cycle + 2) @(posedge clk);
    #1;
    if (line.dropped) break;
  end
  u_sink.stopped = 0;
endtask

// Counter reads and shadow writes. A counter may trail the model by the few
// cycles between the model's step and the block's decision. A shadow write is
// refused while the model holds an armed commit, and taken once the model
// has applied it a margin ago.
task automatic mix_traffic(ref bit stop);
  longint clear_since = -1;
  int fired_seen = 0;
  int refused_seen = 0;
  int dropped_seen = 0;
  while (!stop) begin
    logic [31:0] data;
    int count_start;
    int j = $urandom_range(GAIN_POINTS - 1);
    logic [APB_ADDR_W-1:0] entry = TBL_GAIN + 16'(4 * j);
    if (scan.commit_armed) clear_since = -1;
    else if (clear_since < 0) clear_since = cycle;
    case ($urandom_range(9))
      0: begin
        count_start = scan.count_fired;
        u_apb.read(REG_CNT_FIRED, data);
        check(int'(data) >= count_start - 1 && int'(data) <= scan.count_fired && int'(data) >= fired_seen,
              $sformatf("CNT_FIRED %0d, model %0d to %0d", data, count_start, scan.count_fired));
        fired_seen = int'(data);
      end
      1: begin
        count_start = scan.count_refused;
        u_apb.read(REG_CNT_REFUSED, data);
        check(int'(data) >= count_start - 1 && int'(data) <= scan.count_refused &&
                int'(data) >= refused_seen, $sformatf(
              "CNT_REFUSED %0d, model %0d to %0d", data, count_start, scan.count_refused));
        refused_seen = int'(data);
      end
      2: begin
        u_apb.read(REG_CNT_DROPPED, data);
        check(int'(data) >= dropped_seen, $sformatf(
              "CNT_DROPPED %0d after %0d", data, dropped_seen));
        dropped_seen = int'(data);
      end
      3: begin
        count_start = scan.line_number;
        u_apb.read(REG_LINE_NUMBER, data);
        check(int'(data) >= count_start - 1 && int'(data) <= scan.line_number, $sformatf(
              "LINE_NUMBER %0d, model %0d to %0d", data, count_start, scan.line_number));
      end
      4: u_apb.read(REG_STATUS, data);
      5: u_apb.read_check(entry, 32'(u_apb.shadow.gain[j]) & BMODE_GAIN_BITS);
      6: u_apb.read_check(REG_BMODE, u_apb.shadow.register_value(REG_BMODE));
      7: u_apb.write(REG_ERROR, 32'((1 << ERR_BITS) - 1) & ~32'(1 << ERR_CONFIG));
      default: begin
        logic [APB_ADDR_W-1:0] address = $urandom_range(1) ? entry : REG_BMODE;
        logic [31:0] value = $urandom;
        if (scan.commit_armed) begin
          u_apb.write(address, value, 4'hF, 1);
          u_apb.read(REG_ERROR, data);
          check(data[ERR_LOCKED], $sformatf(
                "shadow write to 0x%04h while armed, ERROR 0x%08h without LOCKED", address, data));
          mix_locked_writes++;
        end else if (clear_since >= 0 && cycle - clear_since > MIX_APPLY_MARGIN) begin
          mix_write(address, value);
          mix_shadow_writes++;
        end
      end
    endcase
    repeat ($urandom_range(20)) @(posedge clk);
    #1;
  end
endtask

// Fast travel across the table with no wait for line done, so crossings meet
// lines in flight and are refused
task automatic mix_fast_sweep();
  int n = scan.active.scan_count;
  longint low = scan.active.scan[0] - 4 + count_offset;
  longint high = scan.active.scan[n-1] + 4 + count_offset;
  longint target = scan.reverse ? u_encoder.position - 24 : u_encoder.position + 24;
  if (target < low) target = low;
  if (target > high) target = high;
  u_encoder.move_to(target, 6, 2);
  u_encoder.hold(TX_TO_DECODE + 4);
endtask

// ---------------------------------------------------------------------------
// Drop records from their own bits
// ---------------------------------------------------------------------------
function automatic void mix_check_drop(tb_line line, logic [63:0] head, logic [63:0] place);
  tb_config cfg = line.cfg;
  logic [7:0] upper = cfg.sta ? 8'(cfg.sta_mask) : cfg.compound ? 8'(cfg.ensemble) :
      {8{line.position[23]}};
  logic [63:0] expected_head = 64'h2 | (64'(cfg.mode) << 4) | (64'(cfg.doppler) << 5) |
      (64'(cfg.sta) << 6) | (64'(cfg.compound) << 7) | (64'(cfg.zone_mask) << 8) |
      (64'(line.reverse) << 12) | (64'(cfg.bmode) << 13) | (64'(line.number) << 32);
  logic [63:0] expected_place = 64'(line.position & 24'hFF_FFFF) | (64'(upper) << 24) |
      (64'(line.timestamp) << 32);
  check(head == expected_head && place == expected_place, $sformatf(
        "drop record of line %0d (%s): 0x%016h 0x%016h, expected 0x%016h 0x%016h", line.number,
        mix_class_list(mix_classes(cfg)), head, place, expected_head, expected_place));
endfunction

function automatic int mix_check_drops();
  int k = 0;
  foreach (fired_log[i]) begin
    if (!fired_log[i].dropped) continue;
    if (k >= drop_header.size()) break;
    mix_check_drop(fired_log[i], drop_header[k], drop_place[k]);
    k++;
  end
  check(k == drop_header.size(), $sformatf(
        "%0d drop records kept, %0d dropped lines", drop_header.size(), k));
  return k;
endfunction

// counters against the test's own counts
task automatic mix_counters(string what, int refused_low);
  int dropped = 0;
  int records = lines_checked + drops_checked;
  foreach (fired_log[i]) if (fired_log[i].dropped) dropped++;
  check(records == fired_log.size() && expected_lines.size() == 0, $sformatf(
        "%s: %0d records for %0d fired lines", what, records, fired_log.size()));
  check(dropped == drops_checked, $sformatf(
        "%s: %0d drop records for %0d dropped lines", what, drops_checked, dropped));
  check(scan.count_refused >= refused_low, $sformatf(
        "%s: %0d crossings refused, at least %0d wanted", what, scan.count_refused, refused_low));
  u_apb.idle_max = 0;
  u_apb.read_check(REG_CNT_FIRED, 32'(fired_log.size()));
  u_apb.read_check(REG_LINE_NUMBER, 32'(fired_log.size()));
  u_apb.read_check(REG_CNT_DROPPED, 32'(dropped));
  u_apb.read_check(REG_CNT_REFUSED, 32'(scan.count_refused));
endtask

// ---------------------------------------------------------------------------
// Random mix
// ---------------------------------------------------------------------------
// Every class twice, in random order. An invalid set of a random class comes
// before a valid one in about one set of three.
task automatic test_mode_mix_random();
  int sets = 2 * MIX_CLASSES;
  int order[MIX_CLASSES];
  int fired_classes = 0;
  int refused_sets = 0;
  int long_stalls = 0;
  int reverse_applies = 0;
  int reverse_lines = 0;
  int turns = 0;
  bit stop = 0;
  void'($value$plusargs("mix_sets=%d", sets));
  mix_setup();
  mix_order(order);
  u_apb.idle_max = 3;
  mix_set(order[0], 128, 640);
  commit_now();
  set_scan(1);
  for (int i = 0; i < sets; i++) begin
    int kind = order[i % MIX_CLASSES];
    string what = $sformatf("set %0d (%s)", i, mix_class_name(kind));
    watchdog_limit = cycle + 2_000_000;
    if (i % MIX_CLASSES == 0 && i > 0) mix_order(order);

    // an invalid set that the old set outlives
    if (i > 0 && $urandom_range(2) == 0) begin
      int applied = scan.commit_applied;
      int cause;
      int second = -1;
      int first = fired_log.size();
      tb_config old_set = scan.active;
      string invalid = $sformatf("invalid set before set %0d", i);
      mix_set($urandom_range(MIX_CLASSES - 1), 128, 640);
      mix_break(cause);
      if ($urandom_range(2) == 0) mix_break(second);
      mix_arm(invalid);
      mix_refused(invalid, cause, second);
      refused_sets++;
      run_lines(2, 4, 1, 3);
      check(scan.commit_applied == applied && scan.active == old_set, $sformatf(
            "%s: the model applied the refused set", invalid));
      for (int j = first; j < fired_log.size(); j++)
        check(fired_log[j].cfg == old_set, $sformatf(
              "%s: line %0d fired without the old set", invalid, fired_log[j].number));
    end

    // the new set at a frame end
    if (i > 0) begin
      int applied = scan.commit_applied;
      mix_set(kind, 128, 640);
      mix_arm(what);
      if ($urandom_range(1)) mix_turn_apply(what, applied, turns);
      mix_apply(what, applied);
      if (scan.reverse) reverse_applies++;
    end

    // lines with traffic, stalls and refusals
    u_sink.ready_percent = 20 + $urandom_range(80);
    stop = 0;
    fork
      mix_traffic(stop);
      begin
        run_lines(2, 4, 1, 3);
        if ($urandom_range(1)) begin
          mix_drop_burst(30);
          long_stalls++;
        end else u_sink.stall($urandom_range(2000));
        mix_fast_sweep();
        run_lines(2 + $urandom_range(6), 4, 1, 3);
        stop = 1;
      end
    join
    u_sink.ready_percent = 100;
  end
  u_apb.idle_max = 0;
  wait_records();
  set_scan(0);

  foreach (fired_log[i]) begin
    fired_classes |= mix_classes(fired_log[i].cfg);
    if (fired_log[i].reverse) reverse_lines++;
  end
  check(fired_classes == MIX_ALL_CLASSES, $sformatf(
        "classes fired: %s", mix_class_list(fired_classes)));
  check(reverse_applies > 0 && reverse_applies < sets - 1 && reverse_lines > 0 &&
          reverse_lines < fired_log.size(), $sformatf(
        "%0d of %0d sets applied in reverse travel, %0d of %0d lines fired in reverse",
        reverse_applies, sets - 1, reverse_lines, fired_log.size()));
  check(turns > 0, "no set applied at a turn of the encoder");
  check(refused_sets > 0 && long_stalls > 0, $sformatf(
        "%0d invalid sets and %0d long stalls drawn", refused_sets, long_stalls));
  check(drops_checked > 0, "no line dropped");
  check(mix_locked_writes > 0 && mix_shadow_writes > 0, $sformatf(
        "%0d shadow writes refused while armed, %0d taken", mix_locked_writes, mix_shadow_writes));
  void'(mix_check_drops());
  mix_counters("random mix", 1);
endtask

// ---------------------------------------------------------------------------
// Long stalls
// ---------------------------------------------------------------------------
// The sink stands, so the FIFO stays nearly full from set to set. Each set
// fires until one of its lines is surely dropped, then gives the FIFO room for
// two whole records and fires two lines that must be admitted.
task automatic test_mode_mix_stall();
  int order[MIX_CLASSES];
  int dropped_classes = 0;
  int admitted_after = 0;
  mix_setup();
  mix_order(order);
  mix_set(order[0], 768, 1024, 1);
  commit_now();
  set_scan(1);
  u_sink.stopped = 1;
  for (int i = 0; i < MIX_CLASSES; i++) begin
    string what = $sformatf("set %0d (%s)", i, mix_class_name(order[i]));
    int size;
    int first;
    bit dropped = 0;
    watchdog_limit = cycle + 2_000_000;
    if (i > 0) begin
      int applied = scan.commit_applied;
      mix_set(order[i], 768, 1024, 1);
      mix_arm(what);
      mix_apply(what, applied, 1);
    end
    size = scan.active.record_beats();
    check(size >= 18, $sformatf("%s: records of %0d beats", what, size));

    // lines until one is surely dropped, an empty FIFO filled first
    mix_settle_admissions();
    for (int tries = 0; tries < FIFO_BEATS / size + 8 && !dropped; tries++) begin
      tb_line line;
      mix_fill_room(RECORD_HDR + 4);

      // A room this close to the record size leaves the admission open until
      // the record leaves the stopped sink, and every later line with it, so
      // the room is raised past that window first.
      if (scan.fifo_room >= size - 8 && scan.fifo_room < size + 8) mix_fill_room(size + 8);
      run_lines(1, 4, 1, 3);
      line = scan.last_fired;
      while (cycle <= line.admit_cycle + 2) @(posedge clk);
      #1;
      if (line.dropped && !line.drop_unsure) begin
        dropped = 1;
        dropped_classes |= mix_classes(line.cfg);
      end
    end
    check(dropped, $sformatf("%s: no line dropped", what));

    // two whole records fit
    mix_fill_room(2 * size + 8);
    first = fired_log.size();
    run_lines(2, 4, 1, 3);
    while (cycle <= scan.last_fired.admit_cycle + 2) @(posedge clk);
    #1;
    for (int j = first; j < fired_log.size(); j++) begin
      check(!fired_log[j].dropped, $sformatf(
            "%s: line %0d after the drop not admitted", what, fired_log[j].number));
      if (!fired_log[j].dropped) admitted_after++;
    end
  end
  u_sink.stopped = 0;
  u_sink.ready_percent = 100;
  wait_records();
  set_scan(0);

  check(dropped_classes == MIX_ALL_CLASSES, $sformatf(
        "classes dropped: %s", mix_class_list(dropped_classes)));
  check(admitted_after >= 2 * MIX_CLASSES, $sformatf(
        "%0d lines admitted after a drop", admitted_after));
  check(mix_check_drops() >= MIX_CLASSES, "fewer drop records than sets");
  mix_counters("long stalls", 0);
endtask

// ---------------------------------------------------------------------------
// Timing of every mode
// ---------------------------------------------------------------------------
// first and last beat of each record on the stream
bit     mix_stream_watch;
bit     mix_record_open;
longint mix_first_beat[int];
longint mix_last_beat [int];

always @(negedge clk) begin
  if (!mix_stream_watch || rst_n !== 1'b1) mix_record_open = 0;
  else begin
    if (tvalid === 1'b1 && !mix_record_open) begin
      mix_record_open = 1;
      mix_first_beat[int'(tdata[63:32])] = cycle;
    end
    if (tvalid === 1'b1 && tready === 1'b1 && tlast === 1'b1) begin
      mix_record_open = 0;
      mix_last_beat[int'(tdata[63:32])] = cycle;
    end
  end
end

// output word 0 at the blender, from C_T0 + floor(rx_origin / SPC)
function automatic int mix_blender_lead(bit coded);
  if (BUILD == BUILD_LARGE) return coded ? 177 : 97;
  return coded ? 312 : 168;
endfunction

// C_T0 of every firing, first payload word at the line packer and line done,
// from the first C_T0 of the line
function automatic void mix_counted_times(input tb_config cfg, input longint first_t0,
                                       output longint t0s[$], output longint admit,
                                       output longint done);
  int zones[$];
  int members = (cfg.doppler || cfg.compound) ? cfg.ensemble : 1;
  int factor = 2 << cfg.decim;
  longint first_start = first_t0 - MIX_FIRING_TO_T0;
  longint start = first_start;
  longint last_word = 0;
  longint word0 = 0;
  longint last_pair;
  t0s.delete();
  for (int z = 0; z < ZONES; z++) if (cfg.zone_mask[z]) zones.push_back(z);
  for (int m = 0; m < members; m++) begin
    if (m > 0 && first_start + longint'(m) * cfg.pri > start)
      start = first_start + longint'(m) * cfg.pri;
    if (cfg.sta) begin
      for (int t = 0; t < NUM_RINGS; t++) begin
        longint t0 = start + MIX_FIRING_TO_T0;
        if (!cfg.sta_mask[t]) continue;
        t0s.push_back(t0);
        word0 = t0 + cfg.rx_origin[zones[0]] / SPC + mix_blender_lead(0);
        last_word = word0 + cfg.samples / SPC - 1;
        start = last_word + cfg.dead_time + 1;
      end
      continue;
    end
    foreach (zones[j]) begin
      int z = zones[j];
      int end_sample = cfg.samples;
      bit coded = cfg.coded[z];
      int shots = ((coded && cfg.paired[z]) || cfg.inverted[z]) ? 2 : 1;
      if (j + 1 < zones.size()) begin
        end_sample = cfg.start_depth[zones[j+1]] + cfg.blend_len[zones[j+1]];
        if (end_sample > cfg.samples) end_sample = cfg.samples;
      end
      for (int shot = 0; shot < shots; shot++) begin
        longint t0 = start + MIX_FIRING_TO_T0;
        t0s.push_back(t0);
        word0 = t0 + cfg.rx_origin[z] / SPC + mix_blender_lead(coded);
        last_word = word0 + (end_sample + SPC - 1) / SPC - 1;
        start = last_word + cfg.dead_time + 1;
      end
    end
  end

  last_pair = last_word + MIX_IQ_TAIL + (3 * factor - 1) / SPC;
  if (cfg.doppler) begin
    longint first_cell = word0 + ((cfg.gate_cells() - 1) * factor + 4 * factor - 1) / SPC +
        MIX_IQ_PAIR;
    admit = first_cell + MIX_DOPPLER_OUT + MIX_DETECTOR;
    done  = last_pair + ((BUILD == BUILD_LARGE) ? 44 : 45);
  end else if (cfg.compound) begin
    admit = last_pair + MIX_COMPOUND_OUT + MIX_DETECTOR;
    done  = last_pair + 83 + cfg.cells() + cfg.ensemble / 2;
  end else if (cfg.mode == MODE_IQ) begin
    admit = word0 + (4 * factor - 1) / SPC + MIX_IQ_PAIR + MIX_DETECTOR;
    done  = last_word + 34 + (3 * factor - 1) / SPC;
  end else begin
    admit = word0 + MIX_RF_LATENCY + MIX_DETECTOR;
    done  = last_word + 22;
  end
endfunction

// STATUS read whose first access cycle is `target`
task automatic mix_in_flight_at(string what, longint target, bit expected);
  logic [31:0] status;
  if (cycle > target - 1) begin
    check(0, $sformatf("%s: cycle %0d is past the read in cycle %0d", what, cycle, target));
    return;
  end
  while (cycle < target - 1) @(posedge clk);
  if ($time != u_apb.edge_time + 1) #1;
  u_apb.read(REG_STATUS, status);
  check(u_apb.last_setup_cycle == target, $sformatf(
        "%s: STATUS read in cycle %0d, intended %0d", what, u_apb.last_setup_cycle, target));
  check(status[STATUS_IN_FLIGHT] == expected, $sformatf(
        "%s: STATUS 0x%08h in cycle %0d, IN_FLIGHT %0b expected", what, status, target,
        expected));
endtask

// Line at scan entry 0, fired by a step whose first sampling edge is known.
// Line 0 of a set is fired forward and reads STATUS in D + 3 and in its line
// done. Line 1 is fired in reverse after a turn of the encoder and reads it in
// D + 4 and one cycle after its line done.
task automatic mix_timed_line(string what, int index, ref longint offsets[$],
                              ref tb_line lines[$]);
  tb_config cfg = scan.active;
  longint sampling_edge, decision, admit, done;
  longint t0s[$];
  tb_line line;
  int fired_before = scan.count_fired;
  u_pulser.on_cycles.delete();
  if (index == 0) begin
    travel(scan.active.scan[0] - 1 + count_offset, 20);
    u_encoder.step(1);
  end else begin
    travel(scan.active.scan[0] + 4 + count_offset, 20);
    travel(scan.active.scan[0] + count_offset, 20);
    u_encoder.step(-1);
  end
  sampling_edge = u_encoder.last_step_cycle;
  decision = sampling_edge + MIX_STEP_DECISION;
  mix_counted_times(cfg, sampling_edge + MIX_TX_LATENCY, t0s, admit, done);
  mix_in_flight_at({what, " at the start"}, decision + MIX_IN_FLIGHT_SET - 1 + index, index == 1);
  if (scan.count_fired != fired_before + 1) begin
    check(0, $sformatf("%s: the line did not fire", what));
    return;
  end
  line = scan.last_fired;
  lines.push_back(line);
  check(line.reverse == (index == 1), $sformatf(
        "%s: line %0d fired in %s travel", what, line.number, line.reverse ? "reverse" : "forward"));
  mix_in_flight_at({what, " at line done"}, done + index, index == 0);
  while (cycle < done + 40) @(posedge clk);
  #1;

  // every C_T0 at the pins, and the model's own times
  check(u_pulser.on_cycles.size() == t0s.size(), $sformatf(
        "%s: %0d pulser runs for %0d firings", what, u_pulser.on_cycles.size(), t0s.size()));
  foreach (t0s[f])
    if (f < u_pulser.on_cycles.size())
      check(u_pulser.on_cycles[f] == t0s[f], $sformatf(
            "%s: firing %0d C_T0 in cycle %0d, expected %0d (sampling edge %0d)", what, f,
            u_pulser.on_cycles[f], t0s[f], sampling_edge));
  check(line.done_cycle == done && line.admit_cycle == admit, $sformatf(
        "%s: model line done %0d and admission %0d, counts give %0d and %0d", what,
        line.done_cycle, line.admit_cycle, done, admit));

  // the stream against the first payload word and the line done
  if (!mix_first_beat.exists(line.number) || !mix_last_beat.exists(line.number)) begin
    check(0, $sformatf("%s: line %0d has no record on the stream", what, line.number));
    return;
  end
  offsets.push_back(mix_first_beat[line.number] - admit);
  check(mix_first_beat[line.number] >= admit, $sformatf(
        "%s: first beat in cycle %0d, first payload word at the line packer in %0d", what,
        mix_first_beat[line.number], admit));
  check(mix_last_beat[line.number] > done - MIX_LINE_DONE, $sformatf(
        "%s: last beat in cycle %0d, last payload word at the line packer in %0d", what,
        mix_last_beat[line.number], done - MIX_LINE_DONE));
endtask

task automatic test_mode_mix_timing();
  longint offsets[$];
  tb_line lines[$];
  int classes = 0;
  load_banks(1);
  load_patterns();
  random_deskew();
  scan_table(8, 8, 8, 1);
  set_reverse_distance(3);
  source_random();
  u_sink.ready_percent = 100;
  mix_first_beat.delete();
  mix_last_beat.delete();
  mix_stream_watch = 1;
  for (int kind = 0; kind < MIX_CLASSES; kind++) begin
    string what = mix_class_name(kind);
    set_scan(0);
    travel(count_offset + 2, 20);
    mix_set(kind, 128, 512, 0, 1);
    commit_now();
    set_scan(1);
    u_encoder.hold(8);
    for (int index = 0; index < 2; index++)
      mix_timed_line($sformatf("%s line %0d", what, index), index, offsets, lines);
  end
  wait_records();
  set_scan(0);
  mix_stream_watch = 0;

  // The first beat keeps one latency behind the first payload word for every
  // mode. The last beat trails the line done by the backlog of the record.
  foreach (lines[i]) classes |= mix_classes(lines[i].cfg);
  check(classes == MIX_ALL_CLASSES, $sformatf("classes timed: %s", mix_class_list(classes)));
  foreach (offsets[i])
    check(offsets[i] == offsets[0], $sformatf(
          "line %0d (%s): first beat %0d cycles after the first payload word, line %0d %0d cycles",
          lines[i].number, mix_class_list(mix_classes(lines[i].cfg)), offsets[i],
          lines[0].number, offsets[0]));
  check(offsets.size() == 2 * MIX_CLASSES, $sformatf("%0d lines timed on the stream",
                                                     offsets.size()));
endtask

// ---------------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------------
`TB_TEST("mode_mix_random", test_mode_mix_random())
`TB_TEST("mode_mix_stall", test_mode_mix_stall())
`TB_TEST("mode_mix_timing", test_mode_mix_timing())

function automatic bit known_mode_mix_test(string name);
  string names[] = '{"mode_mix_random", "mode_mix_stall", "mode_mix_timing"};
  foreach (names[i]) if (names[i] == name) return 1;
  return 0;
endfunction

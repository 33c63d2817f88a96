// =============================================================================
// tb_tests.svh : top-level test bodies of tb_top
// =============================================================================

// ---------------------------------------------------------------------------
// Shared steps
// ---------------------------------------------------------------------------
// wait states of a register access and of a scan-table access with no refill
localparam int REG_WAITS = 1;
localparam int SCAN_WAITS = 2;

function automatic void check_waits(string what, int expected);
  check(u_apb.last_wait == expected, $sformatf(
        "%s: %0d wait states, expected %0d", what, u_apb.last_wait, expected));
endfunction

function automatic int random_samples(int low, int high);
  return LINE_STEP * $urandom_range(high / LINE_STEP, low / LINE_STEP);
endfunction

// background reads and harmless writes while lines run
task automatic apb_traffic(ref bit stop);
  logic [31:0] data;
  int choice;
  logic [APB_ADDR_W-1:0] reads[] = '{
      REG_ID,
      REG_STATUS,
      REG_ERROR,
      REG_TIMESTAMP,
      REG_LINE_NUMBER,
      REG_CNT_FIRED,
      REG_ENC_POSITION,
      REG_LINE_SAMPLES,
      TBL_RING,
      TBL_FIR
  };
  while (!stop) begin
    if (pending_filter >= 0) begin
      u_apb.write(REG_ENC_FILTER, 32'(pending_filter));
      scan.filter = pending_filter;
      pending_filter = -1;
    end
    choice = $urandom_range(3);
    case (choice)
      0: u_apb.write(REG_IRQ_ENABLE, 32'($urandom_range(1023)));
      1: u_apb.write(REG_ERROR, 32'h0000_03FF);
      default: u_apb.read(reads[$urandom_range(reads.size()-1)], data);
    endcase
    repeat ($urandom_range(20)) @(posedge clk);
    #1;
  end
endtask

// weights of every ring but one are kept at 0 for the whole line
task automatic solo_ring(int ring);
  for (int r = 0; r < NUM_RINGS; r++) begin
    longint rho_sq, sag;
    random_geometry(r, rho_sq, sag);
    u_apb.bf_ring(r, rho_sq, sag, (r == ring) ? $urandom_range(8) : 4095, $urandom_range(4));
  end
endtask

// the payload of a line peaks within a sample of every scatterer depth
task automatic check_peaks(string what);
  foreach (seen_lines[i]) begin
    foreach (scatter_depth[s]) begin
      int centre = int'($floor(scatter_depth[s] + 0.5));
      int best = -1;
      longint best_value = -1;
      if (centre < 12 || centre > seen_lines[i].cfg.samples - 12) continue;
      for (int k = centre - 8; k <= centre + 8; k++) begin
        longint magnitude = (seen_words[i][k] < 0) ? -seen_words[i][k] : seen_words[i][k];
        if (magnitude > best_value) begin
          best_value = magnitude;
          best = k;
        end
      end
      check(real'(best) >= scatter_depth[s] - 1.5 && real'(best) <= scatter_depth[s] + 1.5,
            $sformatf(
            "%s: line %0d zones 0x%0h, scatterer at %0.2f peaks at %0d (|%0d|)",
            what,
            seen_lines[i].number,
            seen_lines[i].cfg.zone_mask,
            scatter_depth[s],
            best,
            best_value
            ));
    end
  end
  seen_lines.delete();
  seen_words.delete();
  seen_trailer.delete();
endtask

function automatic void clear_seen();
  seen_lines.delete();
  seen_words.delete();
  seen_trailer.delete();
  seen_header.delete();
  seen_place.delete();
  drop_header.delete();
  drop_place.delete();
  keep_seen = 0;
endfunction

// spaced scatterers, clear of each other's pulses
task automatic place_scatterers(int samples, int count, real amplitude);
  clear_scatterers();
  for (int i = 0; i < count; i++) begin
    int  spacing = (samples - 48) / ((count > 1) ? count - 1 : 1);
    int  sixteenths = $urandom_range(15);
    real depth = real'(24 + spacing * i) + real'(sixteenths) / 16.0;
    scatter_depth.push_back(depth);
    scatter_amp.push_back(amplitude);
  end
  u_front_end.random_data = 0;
  u_front_end.noise       = 4.0;
endtask

// rings focused so that every scatterer depth stays inside the delay window
task automatic gentle_rings(int join_depth);
  for (int r = 0; r < NUM_RINGS; r++) begin
    longint rho_sq = (r == 0) ? 0 : RHO_SQ_MIN + longint'($urandom_range(RHO_SQ_MIN));
    longint sag = (r == 0) ? 0 : longint'($urandom_range(800)) - 400;
    u_apb.bf_ring(r, rho_sq, sag, join_depth, 0);
  end
endtask

task automatic quiet_zone(int zone, int start_depth, int blend_len, int rx_origin, int tx_base);
  int delays[MAX_RINGS];
  foreach (delays[r]) delays[r] = tx_base + 8 * r;
  u_apb.bf_zone(zone, delays, 0, start_depth, blend_len, rx_origin);
endtask

// ---------------------------------------------------------------------------
// Line tests
// ---------------------------------------------------------------------------
task automatic test_rf_single_zone();
  for (int config_index = 0; config_index < 3; config_index++) begin
    base_setup(random_samples(64, 192), 1);
    if (config_index == 1) source_echoes(6, 900.0, scan.active.samples);
    else source_random();
    u_front_end.over_permille = (config_index == 2) ? 2 : 0;
    set_scan(1);
    run_lines(3, 4);
    wait_records();
    set_scan(0);
  end
  u_front_end.over_permille = 0;

  // one ring at a time
  for (int ring = 0; ring < NUM_RINGS; ring++) begin
    int mask;
    solo_ring(ring);
    random_zones(64, 1, mask);
    u_apb.bf_line(64, mask, 0, 0, $urandom_range(8));
    commit_now();
    source_random();
    set_scan(1);
    run_lines(1, 4);
    wait_records();
    set_scan(0);
  end
endtask

task automatic test_multi_zone();
  for (int zones = 2; zones <= ZONES; zones++) begin
    for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
      base_setup(random_samples(96, 256), zones);
      if (repeat_index == 0) source_random();
      else source_echoes(5, 900.0, scan.active.samples);
      set_scan(1);
      run_lines(2, 4);
      wait_records();
      set_scan(0);
    end
  end
endtask

task automatic test_stall_traffic();
  bit stop = 0;
  base_setup(random_samples(128, 256), 2);
  source_random();
  u_apb.idle_max       = 4;
  u_sink.ready_percent = 40;
  set_scan(1);
  fork
    apb_traffic(stop);
    begin
      run_lines(4, 4, 0, 3);
      u_sink.stall(1500);
      run_lines(3, 4, 0, 3);
      stop = 1;
    end
  join
  wait_records();
  u_sink.ready_percent = 100;
  u_apb.idle_max       = 0;
endtask

task automatic test_long_stall_drop();
  int fired, dropped, overranged, refused;
  int expected_drops;
  logic [31:0] error;
  base_setup(512, 1);
  source_random();
  u_sink.stopped = 1;
  set_scan(1);
  run_lines(15, 3);
  repeat (3000) @(posedge clk);
  expected_drops = 0;
  foreach (expected_lines[i]) if (expected_lines[i].dropped) expected_drops++;
  check(expected_drops == 2, $sformatf("stall set-up gives %0d drops, intended 2", expected_drops));
  u_apb.read(REG_ERROR, error);
  check(error[ERR_DROPPED] == 1'b1, $sformatf("ERROR 0x%08h without DROPPED", error));
  #1;
  u_sink.stopped = 0;
  wait_records();
  run_lines(2, 3);
  wait_records();
  u_apb.bf_status(fired, dropped, overranged, refused);
  check(dropped == 2, $sformatf("CNT_DROPPED %0d, expected 2", dropped));
endtask

// ---------------------------------------------------------------------------
// Corner cases
// ---------------------------------------------------------------------------
task automatic test_corner_word_boundary();
  int crossings = 0;
  int mask;
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  random_zones(128, 1, mask);
  u_apb.bf_line(128, mask, 0, 0, 0);
  scan_table(8, 4, 16, 0);
  commit_now();

  // count mid-word steps of the coarse index
  for (int r = 0; r < NUM_RINGS; r++) begin
    for (int k = 1; k < 128; k++) begin
      longint now = focus_delay(scan.active.rho_sq[r], scan.active.sag[r], k) >>> 4;
      longint previous = focus_delay(scan.active.rho_sq[r], scan.active.sag[r], k - 1) >>> 4;
      if ((k % SPC) != 0 && ((now - 3) >>> $clog2(SPC)) != ((previous - 3) >>> $clog2(SPC)))
        crossings++;
    end
  end
  check(crossings > 0, "geometry has no mid-word crossing of a word boundary");
  source_random();
  set_scan(1);
  run_lines(3, 4);
  wait_records();
endtask

task automatic test_corner_join_mid_word();
  int mask;
  load_banks(1);
  load_patterns();
  for (int r = 0; r < NUM_RINGS; r++) begin
    longint rho_sq, sag;
    random_geometry(r, rho_sq, sag);
    u_apb.bf_ring(r, rho_sq, sag, SPC * (2 + r) + 1 + (r % (SPC - 1)), r % 3);
  end
  random_deskew();
  random_zones(64, 1, mask);
  u_apb.bf_line(64, mask, 0, 0, 0);
  scan_table(8, 4, 16, 0);
  commit_now();
  source_random();
  set_scan(1);
  run_lines(3, 4);
  wait_records();
endtask

task automatic test_corner_crossfade_end();
  int delays[MAX_RINGS];
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  foreach (delays[r]) delays[r] = $urandom_range(100);
  u_apb.bf_zone(0, delays, 1, 0, 0, $urandom_range(200));
  u_apb.bf_zone(2, delays, 2, 128 - 24, 24, $urandom_range(200));
  u_apb.bf_line(128, 4'b0101, 0, 3, 2);
  scan_table(8, 4, 16, 0);
  commit_now();
  source_random();
  set_scan(1);
  run_lines(3, 4);
  wait_records();
endtask

task automatic test_corner_reversal();
  base_setup(64, 1, 12, 4, 1);
  source_random();
  set_scan(1);
  run_lines(30, 4, 1);
  wait_records();

  // counters clear on request, the line number runs on
  u_apb.read_check(REG_CNT_FIRED, 32'(scan.count_fired));
  u_apb.write(REG_CNT_CLEAR, 32'(1 << CLEAR_FIRED) | 32'(1 << CLEAR_REFUSED));
  u_apb.read_check(REG_CNT_FIRED, 32'h0);
  u_apb.read_check(REG_LINE_NUMBER, 32'(scan.line_number));
  scan.count_fired   = 0;
  scan.count_refused = 0;
  run_lines(4, 4, 1);
  wait_records();
endtask

// back-to-back reads and writes, ended by a reset that cuts a transfer
bit busy_stop;

task automatic busy_traffic();
  logic [31:0] data;
  logic [APB_ADDR_W-1:0] reads[] = '{
      REG_STATUS,
      REG_ERROR,
      REG_TIMESTAMP,
      REG_CNT_FIRED,
      REG_LINE_SAMPLES,
      TBL_FIR,
      TBL_SCAN
  };
  int choice;
  while (!busy_stop) begin
    choice = $urandom_range(2);
    case (choice)
      0: u_apb.write(REG_IRQ_ENABLE, 32'h3FF);
      1: u_apb.write(REG_ENC_FILTER, 32'h0);
      default: u_apb.read(reads[$urandom_range(reads.size()-1)], data);
    endcase
    if (u_apb.last_aborted) break;
  end
endtask

task automatic test_reset_mid_line();
  bit first_write = $urandom_range(1);
  logic [31:0] first_value = 32'($urandom_range(16'hFFFF));
  int aborted_before;
  longint reset_cycle;
  base_setup(512, 2);
  source_random();
  u_sink.stopped = 1;
  set_scan(1);
  run_lines(2, 3);

  // a commit armed behind the fired lines, a locked write and its interrupt
  u_apb.write(REG_IRQ_ENABLE, 32'(1 << ERR_LOCKED));
  u_apb.write(REG_CMD, 32'(1 << CMD_COMMIT));
  scan.arm_commit(u_apb.shadow, u_apb.last_done_cycle, u_apb.scan_dirty);
  u_apb.write(REG_LINE_NCO, 32'h1, 4'hF, 1);
  u_apb.read_check(REG_ERROR, 32'(1 << ERR_LOCKED), 32'(1 << ERR_LOCKED));
  check(irq === 1'b1, "irq_o low with ERROR.LOCKED enabled");

  // reset near the end of the second line's first firing, with the first
  // record held by the stalled stream and the bus busy
  busy_stop = 0;
  fork
    busy_traffic();
  join_none
  reset_cycle = scan.last_fired.firings[0].last_word_cycle - 10 - longint'($urandom_range(40));
  while (cycle < reset_cycle) @(posedge clk);
  check(scan.in_flight(cycle), "no line in flight at the reset");
  check(tvalid === 1'b1 && tready === 1'b0, $sformatf(
        "stream not stalled at the reset (tvalid %b, tready %b)", tvalid, tready));
  aborted_before = u_apb.aborted;

  // encoder steps while in reset are ignored
  fork
    begin
      wait (rst_n === 1'b0);
      u_encoder.step(1);
      u_encoder.step(1);
    end
  join_none
  apply_reset(4 + $urandom_range(6));
  busy_stop = 1;

  // setup phase in the first cycle after the release
  if (first_write) u_apb.write(REG_LINE_NCO, first_value);
  else u_apb.read_check(REG_ID, ID_VALUE);
  check(u_apb.last_setup_cycle == scan.reset_cycle + 1 && !u_apb.last_aborted, $sformatf(
        "first access after reset: setup edge %0d, reset released after edge %0d",
        u_apb.last_setup_cycle,
        scan.reset_cycle
        ));
  check(u_apb.aborted == aborted_before + 1, $sformatf(
        "%0d transfers cut by the reset, expected 1", u_apb.aborted - aborted_before));

  // reset values, counters and flags
  u_apb.read_check(REG_STATUS, 32'(1 << STATUS_BUSY) | 32'(1 << STATUS_REFILL));
  u_apb.read_check(REG_LINE_NCO, first_write ? first_value : 32'h0);
  u_apb.read_check(REG_LINE_SAMPLES, 32'd1024);
  u_apb.read_check(REG_LINE_ZONE_MASK, 32'h1);
  u_apb.read_check(REG_SCAN_CONFIG, 32'h0);
  u_apb.read_check(REG_ENC_REVERSE, 32'h1);
  u_apb.read_check(REG_CTRL, 32'h0);
  u_apb.read_check(REG_IRQ_ENABLE, 32'h0);
  u_apb.read_check(REG_ERROR, 32'h0);
  u_apb.read_check(REG_CONFIG_CAUSE, 32'h0);
  u_apb.read_check(REG_CNT_FIRED, 32'd0);
  u_apb.read_check(REG_CNT_REFUSED, 32'd0);
  u_apb.read_check(REG_CNT_DROPPED, 32'd0);
  u_apb.read_check(REG_CNT_OVERRANGE, 32'd0);
  u_apb.read_check(REG_CNT_ILLEGAL, 32'd0);
  u_apb.read_check(REG_LINE_NUMBER, 32'd0);
  for (int r = 0; r < NUM_RINGS; r++) u_apb.read_check(REG_TP_ERRORS + 16'(4 * r), 32'd0);
  check(irq === 1'b0, "irq_o high after reset");
  while (cycle < scan.reset_cycle + DECODER_SETTLE + TX_TO_DECODE + 8) @(posedge clk);
  #1;
  u_apb.read_check(REG_ENC_POSITION, 32'h0);

  // nothing of the cut line leaves the stream
  u_sink.stopped = 0;
  repeat (50) @(posedge clk);
  #1;
  check(u_sink.records.size() == 0 && u_sink.partial.size() == 0,
        "stream activity after reset with no line fired");

  // the block works normally again
  u_encoder.move_to(u_encoder.position & ~longint'(3), 4);
  u_encoder.hold(40);
  preset_count(u_encoder.position);
  base_setup(128, 1);
  set_scan(1);
  run_lines(2, 4);
  wait_records();
  check(lines_checked >= 2, $sformatf("%0d clean records after reset", lines_checked));
endtask

// ---------------------------------------------------------------------------
// Design review cases
// ---------------------------------------------------------------------------
task automatic test_dr1_zone_origin();
  load_banks(0);
  load_patterns();
  gentle_rings(0);
  for (int r = 0; r < NUM_RINGS; r++) begin
    u_apb.bf_deskew(r, r);
    u_front_end.latency[r] = r;
  end
  quiet_zone(0, 0, 0, 219, 219);
  quiet_zone(1, 160, 48, 91, 91);
  scan_table(8, 4, 16, 0);
  place_scatterers(384, 6, 700.0);
  keep_seen = 1;
  for (int mask = 1; mask <= 3; mask++) begin
    u_apb.bf_line(384, mask, 0, 2, 0);
    commit_now();
    set_scan(1);
    run_lines(1, 4);
    wait_records();
    set_scan(0);
    check_peaks($sformatf("zone mask %0d", mask));
  end
  keep_seen = 0;
endtask

task automatic test_dr2_stale_buffer();
  base_setup(256, 2);
  source_random();
  u_apb.bf_zone(1, scan.active.tx_delay[1], 1, 230, 20, 100);
  u_apb.bf_zone(0, scan.active.tx_delay[0], 2, 0, 0, 150);
  u_apb.bf_line(256, 4'b0011, 0, 1, 0);
  commit_now();
  set_scan(1);
  run_lines(2, 4);
  wait_records();
  set_scan(0);

  // shallower start, so the buffer above 80 holds the earlier frame
  u_apb.bf_zone(1, scan.active.tx_delay[1], 1, 64, 16, 100);
  commit_now();
  set_scan(1);
  run_lines(3, 4);
  wait_records();
endtask

task automatic test_dr4_centre_ring();
  int mask;
  load_banks(1);
  load_patterns();
  for (int r = 0; r < NUM_RINGS; r++) begin
    longint rho_sq, sag;
    random_geometry(1, rho_sq, sag);
    if (r == 0) u_apb.bf_ring(0, 0, 0, 0, 0);
    else u_apb.bf_ring(r, rho_sq, sag, 4095, 0);
  end
  random_deskew();
  random_zones(64, 1, mask);
  u_apb.bf_line(64, mask, 0, 0, 0);
  scan_table(8, 4, 16, 0);
  commit_now();
  source_random();
  keep_seen = 1;
  set_scan(1);
  run_lines(3, 4);
  wait_records();
  foreach (seen_trailer[i])
    check(seen_trailer[i][8] == 1'b0, $sformatf(
          "line %0d: delay-range flag set", seen_lines[i].number));
  check(seen_lines.size() == 3, $sformatf("%0d centre-ring lines seen", seen_lines.size()));
  seen_lines.delete();
  seen_words.delete();
  seen_trailer.delete();
  keep_seen = 0;
endtask

task automatic test_dr6_disable_commit();
  logic [31:0] status;
  base_setup(1024, 2);
  source_random();
  set_scan(1);
  run_lines(1, 3);

  // mid-line: stop scanning, rewrite the set and commit it
  while (cycle < scan.last_fired.firings[0].t0_cycle + 20) @(posedge clk);
  #1;
  set_scan(0);
  u_apb.bf_line(1024, scan.active.zone_mask, 0, 5, 17);
  u_apb.bf_ring(0, 0, 0, 3, 30);
  commit_armed();
  u_apb.read(REG_STATUS, status);
  check(scan.in_flight(cycle) == 0 || status[STATUS_BUSY] == 1'b1, $sformatf(
        "STATUS 0x%08h: commit during a line not busy", status));
  check(scan.in_flight(cycle) == 1, "line ended before the commit was armed");
  u_apb.bf_wait_idle();
  check(cycle > scan.last_fired.firings[$].last_word_cycle, $sformatf(
        "commit applied at cycle %0d, before the last word of the line at %0d",
        cycle,
        scan.last_fired.firings[$].last_word_cycle
        ));
  scan.apply_now(cycle);
  set_scan(1);
  run_lines(1, 4);
  wait_records();
  check(scan.active.blank_guard == 17 && scan.commit_applied > 0, "new set not active");
endtask

task automatic test_dr11_full_line();
  base_setup(4096, 1);
  source_random();
  set_scan(1);
  run_lines(1, 4);
  wait_records();
  u_sink.ready_percent = 60;
  run_lines(1, 4);
  wait_records();
  u_sink.ready_percent = 100;
endtask

task automatic test_line_rate();
  int lines = 16;
  longint best = 0;
  longint busy = 0;
  longint previous = -1;
  int fired, dropped, overranged, refused;
  void'($value$plusargs("lines=%d", lines));
  base_setup(4096, 1);
  pulse_marker();
  source_random();
  scan_table(8, 1, 400, 0);
  commit_now();
  fired_log.delete();
  u_pulser.on_cycles.delete();
  u_sink.ready_percent = 60;
  set_scan(1);
  u_encoder.move_to(7, 4);
  u_encoder.hold(100);

  // one crossing every 2,000 cycles
  for (int i = 0; i < lines; i++) begin
    u_encoder.step(1);
    u_encoder.hold(2000 - 1);
  end
  wait_records();
  foreach (fired_log[i]) begin
    longint t0 = observed_t0(fired_log[i]);
    if (previous >= 0 && t0 >= 0 && (best == 0 || t0 - previous < best)) best = t0 - previous;
    previous = t0;
  end
  // busy time of one line, the shortest period the block can follow
  begin
    logic [31:0] status;
    longint rise = -1, fall = -1;
    fork
      begin
        u_encoder.hold(50);
        u_encoder.step(1);
      end
      begin
        while (fall < 0) begin
          u_apb.read(REG_STATUS, status);
          if (status[STATUS_IN_FLIGHT] && rise < 0) rise = cycle;
          if (!status[STATUS_IN_FLIGHT] && rise >= 0) fall = cycle;
        end
      end
    join
    wait_records();
    busy = fall - rise;
  end
  u_apb.bf_status(fired, dropped, overranged, refused);
  $display(
      "tb_top line_rate %s: zone %0d rx_origin %0d, dead time %0d, %0d crossings, %0d fired, %0d refused, %0d dropped, shortest fired interval %0d cycles, line in flight %0d cycles",
      build_name, scan.last_fired.firings[0].zone,
      scan.last_fired.cfg.rx_origin[scan.last_fired.firings[0].zone], scan.last_fired.cfg.dead_time,
      lines, fired, refused, dropped, best, busy);
  if (BUILD == BUILD_LARGE) begin
    check(refused == 0, $sformatf("%0d refusals at 32 kHz", refused));
    check(dropped == 0, $sformatf("%0d drops at 32 kHz", dropped));
  end
  u_sink.ready_percent = 100;
endtask

task automatic test_dr14_grid_geometry();
  int runs = 20;
  void'($value$plusargs("geometries=%d", runs));
  load_banks(0);
  load_patterns();
  scan_table(8, 4, 16, 0);
  keep_seen = 1;
  for (int g = 0; g < runs; g++) begin
    gentle_rings($urandom_range(4));
    for (int r = 0; r < NUM_RINGS; r++) begin
      longint rho_sq, sag;
      random_geometry(r, rho_sq, sag);
      u_apb.bf_ring(r, rho_sq, sag, 0, 0);
    end
    quiet_zone(0, 0, 0, $urandom_range(300), 0);
    u_apb.bf_line(128, 1, 0, 0, 0);
    commit_now();
    place_scatterers(128, 3, 600.0);
    set_scan(1);
    run_lines(1, 4);
    wait_records();
    set_scan(0);
    seen_lines.delete();
    seen_words.delete();
    seen_trailer.delete();
  end
  keep_seen = 0;
endtask

task automatic test_dither_commit();
  int applied;
  int entry_count;
  base_setup(64, 1, 12, 4, 1);
  set_reverse_distance(4);
  source_random();
  set_scan(1);

  // part of the forward sweep, then dither inside the table
  travel(scan.active.scan[5] + 1, 4);
  u_apb.bf_line(80, scan.active.zone_mask, 0, 2, 1);
  commit_armed();
  applied = scan.commit_applied;

  // the armed set is frozen
  u_apb.write(REG_LINE_SAMPLES, 32'd512, 4'hF, 1);
  u_apb.read_check(REG_LINE_SAMPLES, 32'd80);
  u_apb.read_check(REG_ERROR, 32'(1 << ERR_LOCKED), 32'(1 << ERR_LOCKED));
  u_apb.read_check(REG_STATUS, 32'(1 << STATUS_BUSY) | 32'(1 << STATUS_ARMED), 32'h3);
  u_apb.write(REG_CMD, 32'(1 << CMD_COMMIT));
  entry_count = scan.count_fired;
  for (int i = 0; i < 30; i++) begin
    travel(u_encoder.position - 3, 20);
    travel(u_encoder.position + 3, 20);
  end
  check(scan.commit_applied == applied, "dither ended the frame");
  check(scan.count_fired == entry_count, "dither fired an entry twice in a sweep");
  run_lines(8, 4, 1);
  wait_records();
  check(scan.commit_applied == applied + 1, "commit not applied at the frame end");
endtask

task automatic test_reversal_commit();
  int fired_before;
  base_setup(64, 1, 12, 4, 1);
  set_reverse_distance(2);
  source_random();
  set_scan(1);

  // forward to one past entry 4, then arm and let the check finish
  travel(scan.active.scan[4] + 1, 4);
  wait_records();
  u_apb.bf_line(96, scan.active.zone_mask, 0, 1, 0);
  commit_armed();
  repeat (scan.READY_BOUND + 200) @(posedge clk);
  #1;
  fired_before = scan.count_fired;

  // the step from entry 4 to below it is both the reversal and its crossing
  travel(scan.active.scan[4] - 1, 6);
  wait_records();
  check(scan.count_fired == fired_before + 1 && scan.last_fired.cfg.samples == 96,
        "reversal crossing did not fire with the new set");
endtask

// first active pulser word after the encoder edge of a line, -1 if none
function automatic longint observed_t0(tb_line line);
  longint edge_cycle = line.decode_cycle - TX_TO_DECODE;
  int low = 0;
  int high = u_pulser.on_cycles.size();
  while (low < high) begin
    int middle = (low + high) / 2;
    if (u_pulser.on_cycles[middle] > edge_cycle) high = middle;
    else low = middle + 1;
  end
  return (low < u_pulser.on_cycles.size()) ? u_pulser.on_cycles[low] : -1;
endfunction

// a new filter setting and pulses it must reject, with the encoder at rest
task automatic glitch_burst();
  int filter = 2 + $urandom_range(13);
  pending_filter = filter;
  while (pending_filter >= 0) @(posedge clk);
  u_encoder.hold(4);
  for (int i = 0; i < 4; i++) begin
    u_encoder.glitch($urandom_range(1), 1 + $urandom_range(filter - 1));
    u_encoder.hold(filter + 4);
  end
endtask

task automatic test_latency_constant(int lines);
  longint low[2], high[2];
  int counted  [2];
  bit stop = 0;
  void'($value$plusargs("lines=%d", lines));
  watchdog_limit = 2_000_000 + 600 * longint'(lines);
  base_setup(64, 1, 16, 2, 1);
  pulse_marker();
  commit_now();
  source_random();
  u_sink.ready_percent = 70;
  u_apb.idle_max = 3;
  u_pulser.on_cycles.delete();
  fired_log.delete();
  set_scan(1);
  fork
    apb_traffic(stop);
    begin
      int done = 0;
      while (done < lines) begin
        int chunk = (lines - done > 50) ? 50 : lines - done;
        run_lines(chunk, 20 + $urandom_range(10), 1, 4);
        done += chunk;
        u_encoder.trim(64);
        glitch_burst();
      end
      stop = 1;
    end
  join
  wait_records();

  // first active pulser word of each line against its encoder edge
  counted = '{0, 0};
  foreach (fired_log[i]) begin
    tb_line line = fired_log[i];
    longint edge_cycle = line.decode_cycle - TX_TO_DECODE;
    int direction = line.reverse;
    longint latency;
    longint t0 = observed_t0(line);
    if (t0 < 0) begin
      check(0, $sformatf("line %0d: no pulse after encoder edge %0d", line.number, edge_cycle));
      break;
    end
    latency = t0 - edge_cycle;
    if (counted[direction] == 0 || latency < low[direction]) low[direction] = latency;
    if (counted[direction] == 0 || latency > high[direction]) high[direction] = latency;
    counted[direction]++;
    check(latency == TX_LATENCY, $sformatf(
          "line %0d (%s, entry %0d): encoder edge %0d to T0 %0d cycles, expected %0d",
          line.number,
          line.reverse ? "reverse" : "forward",
          line.position,
          edge_cycle,
          latency,
          TX_LATENCY
          ));
  end
  check(counted[0] > 0 && counted[1] > 0, "lines missing in one direction");
  $display(
      "tb_top latency %s: forward %0d lines %0d..%0d cycles, reverse %0d lines %0d..%0d cycles",
      build_name, counted[0], low[0], high[0], counted[1], low[1], high[1]);
  u_sink.ready_percent = 100;
  u_apb.idle_max = 0;
endtask

task automatic test_accuracy();
  int full = 0;
  int geometries;
  int samples;
  int coef[PHASES][TAPS];
  real freqs[] = '{0.03, 0.1, 0.17, 0.23, 0.3};
  int plan;
  int entries = 0;
  int status;

  // the short line keeps the suite fast, the full set is for the figure
  void'($value$plusargs("accuracy_full=%d", full));
  geometries = full ? 8 : 1;
  samples = full ? LINE_MAX : 512;

  sinc_bank(coef, 0.97);
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  load_patterns();
  for (int r = 0; r < NUM_RINGS; r++) begin
    u_apb.bf_deskew(r, 0);
    u_front_end.latency[r] = 0;
  end
  quiet_zone(0, 0, 0, 100, 0);
  u_apb.bf_line(samples, 1, 0, 0, 0);
  scan_table(8, 4, 16, 0);
  u_front_end.random_data = 0;
  u_front_end.noise = 0.0;
  u_front_end.tone_amplitude = 2040.0;

  // plan of the expected captures
  plan = $fopen({capture_dir, "/accuracy_plan.json"}, "w");
  check(plan != 0, $sformatf("cannot open %s/accuracy_plan.json", capture_dir));
  if (plan == 0) return;
  $fwrite(plan, "{\n  \"build\": \"%s\",\n  \"rings\": %0d,\n  \"spc\": %0d,\n", build_name,
          NUM_RINGS, SPC);
  $fwrite(plan, "  \"samples\": %0d,\n  \"seed\": %0d,\n  \"geometries\": %0d,\n", samples, seed,
          geometries);
  $fwrite(plan, "  \"tones\": %0d,\n  \"lines\": [", freqs.size());

  capture_on = 1;
  for (int g = 0; g < geometries; g++) begin
    longint rho_sq[MAX_RINGS];
    longint sag[MAX_RINGS];
    int join_depth[MAX_RINGS];
    int ramp_len[MAX_RINGS];
    accuracy_geometry(samples, rho_sq, sag, join_depth, ramp_len);
    commit_now();
    foreach (freqs[f]) begin
      int first = capture_count;
      u_front_end.tone_freq = freqs[f];
      for (int r = 0; r < NUM_RINGS; r++)
      u_front_end.tone_phase[r] = 2.0 * 3.14159265358979 * real'($urandom_range(65535)) / 65536.0;
      set_scan(1);
      run_lines(1, 4);
      wait_records();
      set_scan(0);
      check(capture_count == first + 1, $sformatf(
            "geometry %0d tone %0.2f: %0d captures, expected 1", g, freqs[f], capture_count - first
            ));
      $fwrite(plan, "%s\n    {\"file\": \"line_%s_%04d.json\", \"geometry\": %0d, \"tone\": %0.6f,",
              (entries > 0) ? "," : "", build_name, first, g, freqs[f]);
      $fwrite(plan, " \"rho_sq\": [%s], \"sag\": [%s],", join_ring(rho_sq), join_ring(sag));
      $fwrite(plan, " \"join\": [%s], \"ramp\": [%s]}", join_ring_int(join_depth, 0),
              join_ring_int(ramp_len, 0));
      entries++;
    end
  end
  capture_on = 0;
  u_front_end.tone_amplitude = 0.0;
  $fwrite(plan, "\n  ]\n}\n");
  $fclose(plan);

  // The float model runs inside the test as well, so that the test fails with it.
  status = $system($sformatf("python3 \"$ALB_ROOT/dv/model/float_das.py\" \"%s\"", capture_dir));
  check(status == 0, $sformatf("float model exit status %0d on %s", status, capture_dir));
endtask

// legal geometry on the register grid, mid-word joins and ramps inside the line
task automatic accuracy_geometry(input int samples, output longint rho_sq[MAX_RINGS],
                                 output longint sag[MAX_RINGS], output int join_depth[MAX_RINGS],
                                 output int ramp_len[MAX_RINGS]);
  int draw_limit = 10000;
  for (int r = 0; r < MAX_RINGS; r++) begin
    rho_sq[r] = 0;
    sag[r] = 0;
    join_depth[r] = 0;
    ramp_len[r] = 0;
  end
  for (int r = 0; r < NUM_RINGS; r++) begin
    int draws = 0;
    bit found = 0;

    // ring 0 joins on a word boundary, every other ring inside a word
    join_depth[r] = $urandom_range(samples / 2, SPC);
    if (r == 0) join_depth[r] -= join_depth[r] % SPC;
    else if (join_depth[r] % SPC == 0) join_depth[r] += 1 + $urandom_range(SPC - 2);
    ramp_len[r] = ($urandom_range(7) == 0) ? 0 : $urandom_range(samples / 4, 1);

    // Draws whose weighted taps would leave the delay window are redrawn,
    // because the block clamps them and no delay-and-sum can match that.
    while (!found && draws < draw_limit) begin
      if ($urandom_range(3) == 0) begin
        rho_sq[r] = 0;
        sag[r] = -longint'($urandom_range(-SAG_MIN));
      end else begin
        rho_sq[r] = RHO_SQ_MIN + longint'($urandom_range((1 << RHO_SQ_W) - 1 - RHO_SQ_MIN));
        sag[r] = SAG_MIN + longint'($urandom_range(SAG_MAX - SAG_MIN));
      end
      found = accuracy_in_window(rho_sq[r], sag[r], join_depth[r], samples);
      draws++;
    end
    check(found && geometry_legal(rho_sq[r], sag[r]), $sformatf(
          "ring %0d: no legal geometry inside the delay window after %0d draws", r, draws));
    u_apb.bf_ring(r, rho_sq[r], sag[r], join_depth[r], ramp_len[r]);
  end
endtask

// n - k never rises with k, so its ends bound the whole weighted span
function automatic bit accuracy_in_window(longint rho_sq, longint sag, int join_depth, int samples);
  longint first = focus_delay(rho_sq, sag, join_depth) >>> 4;
  longint last = focus_delay(rho_sq, sag, samples - 1) >>> 4;
  return first + 4 <= join_depth + WIN_HIGH && last - 3 >= samples - 1 - WIN_LOW;
endfunction

// centre ring through a unit tap, fed with the ramp, shows the acquisition time
task automatic test_acq_timing();
  int coef[PHASES][TAPS];
  foreach (coef[p, t]) coef[p][t] = (t == 3) ? 16384 : 0;
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  load_patterns();
  for (int r = 0; r < NUM_RINGS; r++) u_apb.bf_ring(r, 0, 0, (r == 0) ? 0 : 4095, 0);
  for (int r = 0; r < NUM_RINGS; r++) begin
    u_apb.bf_deskew(r, (r == 0) ? 3 : 0);
    u_front_end.latency[r] = (r == 0) ? 3 : 0;
  end
  quiet_zone(0, 0, 0, 37, 0);
  u_apb.bf_line(64, 1, 0, 0, 0);
  scan_table(8, 4, 16, 0);
  commit_now();
  u_front_end.ramp_mode = 1;
  keep_seen = 1;
  set_scan(1);
  run_lines(2, 4);
  wait_records();
  foreach (seen_lines[i]) begin
    longint t0 = seen_lines[i].firings[0].t0_cycle;
    longint offset = seen_words[i][8] / 4 - (SPC * t0 + 37 + 8 + 3) % 4096;
    // The ramp wraps at 4,096, so the offset is taken modulo the ramp
    offset = ((offset % 4096) + 4096) % 4096;
    if (offset >= 2048) offset -= 4096;
    $display(
        "tb_top acq_timing %s: line %0d T0 cycle %0d, sample 8 = %0d, acquisition offset %0d samples",
        build_name, seen_lines[i].number, t0, seen_words[i][8], offset);
  end
  seen_lines.delete();
  seen_words.delete();
  seen_trailer.delete();
  keep_seen = 0;
  u_front_end.ramp_mode = 0;
endtask

// ---------------------------------------------------------------------------
// Clamp and saturation flags
// ---------------------------------------------------------------------------
task automatic test_delay_range_sat();
  int coef [PHASES][TAPS];
  int mask;
  load_banks(1);
  load_patterns();
  random_deskew();
  random_zones(128, 1, mask);
  u_apb.bf_line(128, mask, 0, 0, 0);
  scan_table(8, 4, 16, 0);
  source_random();

  // far and near clamps, first on rings with weight, then with none
  for (int weighted = 1; weighted >= 0; weighted--) begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      longint sag = (r % 2) ? SAG_MAX : SAG_MIN;
      u_apb.bf_ring(r, (r < 2) ? (1 << RHO_SQ_W) - 1 : RHO_SQ_MIN, (r < 2) ? sag : 0,
                    (r < 2 && weighted == 0) ? 4095 : 0, 0);
    end
    commit_now();
    keep_seen = 1;
    set_scan(1);
    run_lines(2, 4);
    wait_records();
    set_scan(0);
    foreach (seen_trailer[i])
    check(seen_trailer[i][8] == weighted, $sformatf(
          "line %0d: delay-range flag %0b with %s clamped rings",
          seen_lines[i].number,
          seen_trailer[i][8],
          weighted ? "weighted" : "unweighted"
          ));
    clear_seen();
  end

  // a bank with every tap at full scale saturates the FIR on random data
  foreach (coef[p, t]) coef[p][t] = 32767;
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  random_rings();
  commit_now();
  keep_seen = 1;
  set_scan(1);
  run_lines(2, 4);
  wait_records();
  set_scan(0);
  foreach (seen_trailer[i])
    check(seen_trailer[i][9] == 1'b1, $sformatf("line %0d: no saturation flag", seen_lines[i].number
          ));
  clear_seen();
endtask

// ---------------------------------------------------------------------------
// Encoder faults and the ramp checker
// ---------------------------------------------------------------------------
task automatic test_encoder_errors();
  logic [31:0] data;
  longint count_now;

  // a step seen while the decoder settles is not counted, one after it is
  u_encoder.step(1);
  count_offset += 1;
  while (cycle < scan.reset_cycle + DECODER_SETTLE + 8) @(posedge clk);
  #1;
  u_apb.read_check(REG_ENC_POSITION, 32'd0);
  check(scan.count == 0, $sformatf("model count %0d after a step during the settle", scan.count));
  u_encoder.step(1);
  u_encoder.hold(40);
  u_apb.read_check(REG_ENC_POSITION, 32'd1);
  check(scan.count == 1, $sformatf("model count %0d after one step", scan.count));

  // resynchronize, so the later checks stand alone
  preset_count(u_encoder.position);
  set_filter(3);
  u_encoder.move_to(6, 20);
  u_encoder.hold(40);
  count_now = u_encoder.position - count_offset;
  u_apb.read_check(REG_ENC_POSITION, 32'(count_now));

  // pulses no longer than the filter leave the count alone
  for (int i = 0; i < 6; i++) begin
    u_encoder.glitch(i % 2, 1 + $urandom_range(2));
    u_encoder.hold(10);
  end
  u_encoder.hold(40);
  u_apb.read_check(REG_ENC_POSITION, 32'(count_now));
  u_apb.read_check(REG_CNT_ILLEGAL, 32'(scan.count_illegal));

  // both channels at once is illegal and leaves the count
  u_encoder.illegal_jump();
  count_offset += 2;
  u_encoder.hold(40);
  u_apb.read_check(REG_ENC_POSITION, 32'(count_now));
  u_apb.read_check(REG_CNT_ILLEGAL, 32'd1);
  u_apb.read_check(REG_ERROR, 32'(1 << ERR_ILLEGAL), 32'(1 << ERR_ILLEGAL));
  check(scan.count_illegal == 1, $sformatf("model counted %0d illegal steps", scan.count_illegal));

  // the count moves on from the new levels
  u_encoder.move_to(u_encoder.position + 5, 20);
  u_encoder.hold(40);
  u_apb.read_check(REG_ENC_POSITION, 32'(count_now + 5));

  // index edge copies the count
  u_encoder.index_pulse(8);
  u_encoder.hold(40);
  u_apb.read_check(REG_ENC_INDEX_POS, 32'(count_now + 5));

  // negative counts read sign-extended
  u_encoder.move_to(u_encoder.position - 20, 20);
  u_encoder.hold(40);
  u_apb.read_check(REG_ENC_POSITION, 32'(count_now - 15));
  check(scan.count == count_now - 15, $sformatf("model count %0d", scan.count));
endtask

task automatic test_tp_ramp();
  int expected[MAX_RINGS];
  longint first_cycle, last_cycle;
  logic [31:0] data;
  u_front_end.ramp_mode = 1;
  for (int r = 0; r < NUM_RINGS; r++) u_front_end.ramp_offset[r] = $urandom_range(4095);
  repeat (10) @(posedge clk);
  #1;
  u_apb.write(REG_CTRL, 32'(1 << CTRL_TP_ENABLE));
  repeat (40) @(posedge clk);
  #1;
  first_cycle = cycle;
  u_front_end.ramp_errors = 6;
  repeat (4000) @(posedge clk);
  #1;
  u_front_end.ramp_errors = 0;
  repeat (40) @(posedge clk);
  #1;
  last_cycle = cycle;
  u_apb.write(REG_CTRL, 32'h0);

  // words of each ring with any sample off the ramp
  foreach (expected[r]) expected[r] = 0;
  for (longint c = first_cycle - 10; c <= last_cycle; c++) begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      bit bad = 0;
      for (int lane = 0; lane < SPC; lane++) begin
        longint t = SPC * c + lane;
        int now = u_front_end.history.sample(r, t) & 12'hFFF;
        int previous = u_front_end.history.sample(r, t - 1) & 12'hFFF;
        if (now != ((previous + 1) & 12'hFFF)) bad = 1;
      end
      expected[r] += bad;
    end
  end
  for (int r = 0; r < NUM_RINGS; r++)
    u_apb.read_check(REG_TP_ERRORS + 16'(4 * r), 32'(expected[r]));
  u_apb.read(REG_ERROR, data);
  check(data[ERR_TP_MISMATCH] == 1'b1, $sformatf("ERROR 0x%08h without TP_MISMATCH", data));
  u_apb.write(REG_CNT_CLEAR, 32'(1 << CLEAR_TP));
  for (int r = 0; r < NUM_RINGS; r++) u_apb.read_check(REG_TP_ERRORS + 16'(4 * r), 32'd0);
  u_front_end.ramp_mode = 0;
endtask

// ---------------------------------------------------------------------------
// Registers
// ---------------------------------------------------------------------------
task automatic test_regs();
  logic [31:0] data;
  longint held_until;

  // scan table clear after reset
  u_apb.read_check(REG_STATUS, 32'(1 << STATUS_BUSY) | 32'(1 << STATUS_REFILL));
  check_waits($sformatf(
              "STATUS read %0d cycles after reset", u_apb.last_done_cycle - scan.reset_cycle),
              REG_WAITS);
  u_apb.write(REG_LINE_NCO, 32'h0000_1234);
  check_waits("shadow register write during the scan clear", REG_WAITS);
  u_apb.read_check(TBL_SCAN + 16'(4 * 5), 32'h0);
  held_until = u_apb.last_done_cycle - scan.reset_cycle;
  check(held_until >= SCAN_CLEAR_CYCLES && held_until <= SCAN_CLEAR_CYCLES + 8, $sformatf(
        "scan-table read after reset completed %0d cycles after reset (%0d waits), expected %0d to %0d",
        held_until,
        u_apb.last_wait,
        SCAN_CLEAR_CYCLES,
        SCAN_CLEAR_CYCLES + 8
        ));
  u_apb.read_check(REG_STATUS, 32'h0);
  u_apb.read_check(TBL_SCAN + 16'(4 * 5), 32'h0);
  check_waits("scan-table read after the clear", SCAN_WAITS);

  // reset values
  u_apb.read_check(REG_ID, ID_VALUE);
  u_apb.read_check(REG_BUILD, 32'(NUM_RINGS) | (32'(SPC) << 4) | (32'(SPEC_VERSION) << 16));
  u_apb.read_check(REG_LINE_SAMPLES, 32'd1024);
  u_apb.read_check(REG_LINE_ZONE_MASK, 32'h1);
  u_apb.read_check(REG_ENC_REVERSE, 32'h1);
  u_apb.read_check(REG_LINE_NCO, 32'h0000_1234);

  // access errors
  u_apb.write(REG_ID, 32'h1234_5678, 4'hF, 1);
  u_apb.read_check(REG_ID, ID_VALUE);
  u_apb.write(16'h0FFC, 32'h1, 4'hF, 1);
  u_apb.read(16'h0FFC, data, 1);
  // In the large build the word after the last deskew entry is BMODE
  if (NUM_RINGS < MAX_RINGS) u_apb.write(REG_DESKEW + 16'(4 * NUM_RINGS), 32'h1, 4'hF, 1);
  u_apb.write(REG_BMODE + 16'h4, 32'h1, 4'hF, 1);
  u_apb.write(TBL_RING + 16'(RING_STRIDE * NUM_RINGS), 32'h1, 4'hF, 1);
  u_apb.read_check(REG_CMD, 32'h0);

  // strobes
  u_apb.write(REG_LINE_NCO, 32'h0000_0000);
  u_apb.write(REG_LINE_NCO, 32'hFFFF_FFFF, 4'b0010);
  u_apb.read_check(REG_LINE_NCO, 32'h0000_FF00);

  // a refused commit leaves the active set and shows its causes
  u_apb.bf_line(1000, 0);
  commit_now();
  u_apb.read_check(REG_CONFIG_CAUSE, 32'h0000_0009);
  u_apb.read(REG_ERROR, data);
  check(data[ERR_CONFIG] == 1'b1, $sformatf("ERROR 0x%08h without CONFIG", data));
  u_apb.write(REG_IRQ_ENABLE, 32'(1 << ERR_CONFIG));
  u_apb.read_check(REG_IRQ_ENABLE, 32'(1 << ERR_CONFIG));
  check(irq === 1'b1, "irq_o low with ERROR.CONFIG enabled");
  u_apb.write(REG_ERROR, 32'(1 << ERR_CONFIG));
  u_apb.read_check(REG_ERROR, 32'h0, 32'(1 << ERR_CONFIG));
  check(irq === 1'b0, "irq_o high after ERROR.CONFIG was cleared");
  u_apb.write(REG_IRQ_ENABLE, 32'h0);

  u_apb.bf_line(128, 1);
  commit_now();
  u_apb.read_check(REG_LINE_SAMPLES, 32'd128);
endtask

// ---------------------------------------------------------------------------
// APB wait states
// ---------------------------------------------------------------------------
// sequencer reads that may lengthen a refill with the encoder at rest
localparam int REFILL_READS_MAX = 8;
localparam int REFILL_CYCLES = 513;

typedef enum int {
  ACCESS_RO,
  ACCESS_RW,
  ACCESS_WO,
  ACCESS_W1C,
  ACCESS_SHADOW,
  ACCESS_TABLE,
  ACCESS_SCAN,
  ACCESS_UNMAPPED
} access_e;

// one access of a known type, checked for PSLVERR, wait states and read data
task automatic typed_access(logic [APB_ADDR_W-1:0] address, access_e kind, bit write);
  logic [31:0] data;
  bit error = (kind == ACCESS_UNMAPPED) || (kind == ACCESS_RO && write);
  int waits = (kind == ACCESS_SCAN) ? SCAN_WAITS : REG_WAITS;
  string what = $sformatf("%s %s 0x%04h", kind.name(), write ? "write" : "read", address);
  if (write) begin
    case (kind)
      ACCESS_RW: begin
        if (address == REG_CTRL) data = 32'(1 << CTRL_TP_ENABLE);
        else if (address == REG_ENC_FILTER) begin
          data = 32'($urandom_range(15));
          scan.filter = int'(data);
        end else if (address == REG_ENC_REVERSE) begin
          data = 32'($urandom_range(1, 255));
          scan.reverse_distance = int'(data);
        end else data = $urandom;
      end
      ACCESS_WO: data = (address == REG_CMD) ? 32'(1 << CMD_ENC_PRESET) : 32'h3F;
      default:   data = $urandom;
    endcase
    u_apb.write(address, data, 4'hF, error);
    check_waits(what, waits);
    if (address == REG_CMD) preset_model();
  end else begin
    u_apb.read(address, data, error);
    if (kind == ACCESS_WO)
      check(data == 32'h0, $sformatf("%s returned 0x%08h, expected 0", what, data));
    if (address == REG_ID) check(data == ID_VALUE, $sformatf("%s returned 0x%08h", what, data));
    check_waits(what, waits);
  end
endtask

// the model follows a count load from ENC_PRESET with the encoder at rest
task automatic preset_model();
  logic [31:0] preset;
  u_apb.read(REG_ENC_PRESET, preset);
  scan.load_count(sign_extend(longint'(preset), POS_W));
  count_offset = u_encoder.position - scan.count;
endtask

function automatic void access_list(ref logic [APB_ADDR_W-1:0] addresses[$], ref access_e kinds[$]);
  logic [APB_ADDR_W-1:0] ro[] = '{
      REG_ID,
      REG_BUILD,
      REG_STATUS,
      REG_CONFIG_CAUSE,
      REG_ENC_POSITION,
      REG_ENC_INDEX_POS,
      REG_TIMESTAMP,
      REG_LINE_NUMBER,
      REG_CNT_FIRED,
      REG_CNT_ILLEGAL
  };
  logic [APB_ADDR_W-1:0] rw[] = '{
      REG_CTRL,
      REG_IRQ_ENABLE,
      REG_ENC_PRESET,
      REG_ENC_FILTER,
      REG_ENC_REVERSE
  };
  logic [APB_ADDR_W-1:0] shadow[] = '{
      REG_LINE_SAMPLES,
      REG_LINE_MODE,
      REG_LINE_NCO,
      REG_LINE_BLANK,
      REG_SCAN_CONFIG
  };
  logic [APB_ADDR_W-1:0] unmapped[] = '{
      16'h003C,
      16'h0058,
      16'h0FFC,
      REG_BMODE + 16'h4,
      TBL_RING + 16'(RING_STRIDE * NUM_RINGS),
      REG_TP_ERRORS + 16'(4 * NUM_RINGS),
      TBL_ZONE + 16'h001C,
      TBL_PATTERN + 16'h0004
  };
  int ring = $urandom_range(NUM_RINGS - 1);
  int zone = $urandom_range(ZONES - 1);
  int pattern = $urandom_range(PATTERNS - 1);
  foreach (ro[i]) begin
    addresses.push_back(ro[i]);
    kinds.push_back(ACCESS_RO);
  end
  addresses.push_back(REG_TP_ERRORS + 16'(4 * ring));
  kinds.push_back(ACCESS_RO);
  foreach (rw[i]) begin
    addresses.push_back(rw[i]);
    kinds.push_back(ACCESS_RW);
  end
  addresses.push_back(REG_CMD);
  kinds.push_back(ACCESS_WO);
  addresses.push_back(REG_CNT_CLEAR);
  kinds.push_back(ACCESS_WO);
  addresses.push_back(REG_ERROR);
  kinds.push_back(ACCESS_W1C);
  foreach (shadow[i]) begin
    addresses.push_back(shadow[i]);
    kinds.push_back(ACCESS_SHADOW);
  end
  addresses.push_back(REG_DESKEW + 16'(4 * ring));
  addresses.push_back(TBL_RING + 16'(RING_STRIDE * ring) + 16'($urandom_range(3) * 4));
  addresses.push_back(TBL_ZONE + 16'(ZONE_STRIDE * zone) + 16'($urandom_range(3) * 4));
  addresses.push_back(TBL_ZONE + 16'(ZONE_STRIDE * zone) + 16'(ZONE_TX_DELAY + 4 * ring));
  addresses.push_back(TBL_PATTERN + 16'(PATTERN_STRIDE * pattern));
  addresses.push_back(
      TBL_PATTERN + 16'(PATTERN_STRIDE * pattern + PATTERN_CODE) + 16'(4 * $urandom_range(3)));
  addresses.push_back(TBL_FIR + 16'(4 * $urandom_range(BANKS * PHASES * TAPS - 1)));
  addresses.push_back(TBL_ZONE + 16'(ZONE_STRIDE * zone + ZONE_CODE + 4 * $urandom_range(2)));
  addresses.push_back(TBL_CHIP + 16'(CHIP_STRIDE * zone + 4 * $urandom_range(CHIP_TAPS - 1)));
  repeat (9) kinds.push_back(ACCESS_TABLE);
  addresses.push_back(TBL_SCAN + 16'(4 * $urandom_range(SCAN_ENTRIES - 1)));
  kinds.push_back(ACCESS_SCAN);
  foreach (unmapped[i]) begin
    addresses.push_back(unmapped[i]);
    kinds.push_back(ACCESS_UNMAPPED);
  end
  if (NUM_RINGS < MAX_RINGS) begin
    addresses.push_back(TBL_ZONE + 16'(ZONE_STRIDE * zone) + 16'(ZONE_TX_DELAY + 4 * NUM_RINGS));
    kinds.push_back(ACCESS_UNMAPPED);
    addresses.push_back(REG_DESKEW + 16'(4 * NUM_RINGS));
    kinds.push_back(ACCESS_UNMAPPED);
  end
endfunction

// Reads STATUS back to back until the bits of mask read as value. The change
// lies after the setup edge of the last read that did not show it and no later
// than the ready edge of the first read that did.
task automatic poll_status(logic [31:0] mask, logic [31:0] value, output longint low,
                           output longint high);
  logic [31:0] status;
  int polls = 0;
  low = cycle;
  do begin
    u_apb.read(REG_STATUS, status);
    check_waits("STATUS read", REG_WAITS);
    if ((status & mask) != value) low = u_apb.last_setup_cycle;
    polls++;
  end while ((status & mask) != value && polls < 2000);
  high = u_apb.last_done_cycle;
  check((status & mask) == value, $sformatf(
        "STATUS 0x%08h, bits 0x%08h never read as 0x%08h", status, mask, value));
endtask

// a written scan entry makes the commit swap the halves and start a refill
task automatic swap_commit(int entry, logic [31:0] value, output longint apply_low,
                           output longint apply_high);
  longint unused;
  u_apb.write(TBL_SCAN + 16'(4 * entry), value);
  check_waits("scan-table write", SCAN_WAITS);
  u_apb.read_check(TBL_SCAN + 16'(4 * entry), value);
  check_waits("scan-table read", SCAN_WAITS);
  u_apb.shadow.scan[entry] = sign_extend(longint'(value), POS_W);
  u_apb.write(REG_CMD, 32'(1 << CMD_COMMIT));
  check_waits("CMD.COMMIT write", REG_WAITS);
  scan.arm_commit(u_apb.shadow, u_apb.last_done_cycle, 1);
  poll_status(32'(1 << STATUS_ARMED) | 32'(1 << STATUS_REFILL), 32'(1 << STATUS_REFILL), apply_low,
              apply_high);
  scan.apply_now(cycle);
endtask

task automatic test_apb_waits();
  logic [APB_ADDR_W-1:0] addresses[$];
  access_e kinds[$];
  int entry = $urandom_range(SCAN_ENTRIES - 1);
  logic [31:0] value = 32'($urandom_range(24'hFF_FFFF));
  longint clear_low, clear_high, apply_low, apply_high, end_low, end_high;
  longint refill_low, refill_high, done_low, done_high;

  // register read with its setup phase in the first cycle after reset
  apply_reset(2 + $urandom_range(6));
  u_apb.read_check(REG_ID, ID_VALUE);
  check(u_apb.last_setup_cycle == scan.reset_cycle + 1, $sformatf(
        "first read after reset: setup edge %0d, reset released after edge %0d",
        u_apb.last_setup_cycle,
        scan.reset_cycle
        ));
  check_waits("ID read in the first cycle after reset", REG_WAITS);

  // end of the scan-table clear after reset, seen in STATUS.REFILL
  poll_status(32'(1 << STATUS_REFILL), 32'h0, clear_low, clear_high);
  clear_low -= scan.reset_cycle;
  clear_high -= scan.reset_cycle;
  $display("tb_top apb_waits %s: scan clear after reset ends %0d..%0d cycles after reset",
           build_name, clear_low, clear_high);
  check(clear_low <= SCAN_CLEAR_CYCLES && clear_high >= SCAN_CLEAR_CYCLES, $sformatf(
        "scan clear after reset ends %0d..%0d cycles after reset, expected %0d",
        clear_low,
        clear_high,
        SCAN_CLEAR_CYCLES
        ));

  // scan-table read in the first cycle after reset, held by the clear
  apply_reset(2 + $urandom_range(6));
  u_apb.read_check(TBL_SCAN + 16'(4 * entry), 32'h0);
  check(u_apb.last_setup_cycle == scan.reset_cycle + 1, $sformatf(
        "first scan read after reset: setup edge %0d, reset released after edge %0d",
        u_apb.last_setup_cycle,
        scan.reset_cycle
        ));
  $display(
      "tb_top apb_waits %s: scan read from the first cycle after reset, ready edge %0d after reset, %0d wait states",
      build_name, u_apb.last_done_cycle - scan.reset_cycle, u_apb.last_wait);
  check(u_apb.last_done_cycle - scan.reset_cycle == SCAN_CLEAR_CYCLES + SCAN_WAITS + 1, $sformatf(
        "scan read held by the clear after reset: ready edge %0d after reset, expected %0d",
        u_apb.last_done_cycle - scan.reset_cycle,
        SCAN_CLEAR_CYCLES + SCAN_WAITS + 1
        ));
  done_low  = clear_low + SCAN_WAITS;
  done_high = clear_high + SCAN_WAITS + 1;
  check(
      u_apb.last_done_cycle - scan.reset_cycle >= done_low &&
        u_apb.last_done_cycle - scan.reset_cycle <= done_high,
      $sformatf(
      "scan read held by the clear after reset: ready edge %0d after reset, the clear ends %0d..%0d, expected %0d..%0d",
      u_apb.last_done_cycle - scan.reset_cycle,
      clear_low,
      clear_high,
      done_low,
      done_high
      ));
  u_apb.read_check(REG_STATUS, 32'h0);
  check_waits("STATUS read after the clear", REG_WAITS);

  // length of a refill after a swap, with the encoder at rest
  swap_commit(entry, value, apply_low, apply_high);
  poll_status(32'(1 << STATUS_REFILL), 32'h0, end_low, end_high);
  refill_low  = end_low - apply_high;
  refill_high = end_high - apply_low;
  $display("tb_top apb_waits %s: refill after a swap lasts %0d..%0d cycles", build_name,
           refill_low, refill_high);
  check(refill_high >= REFILL_CYCLES && refill_low <= REFILL_CYCLES + REFILL_READS_MAX, $sformatf(
        "refill after a swap lasts %0d..%0d cycles, expected %0d plus the sequencer reads",
        refill_low,
        refill_high,
        REFILL_CYCLES
        ));
  u_apb.bf_wait_idle();

  // second swap, and a commit that waits for its refill, so the set stays locked
  value = 32'($urandom_range(24'hFF_FFFF));
  swap_commit(entry, value, apply_low, apply_high);
  u_apb.write(REG_CMD, 32'(1 << CMD_COMMIT));
  scan.arm_commit(u_apb.shadow, u_apb.last_done_cycle, 0);
  u_apb.read_check(REG_STATUS,
                   32'(1 << STATUS_BUSY) | 32'(1 << STATUS_ARMED) | 32'(1 << STATUS_REFILL), 32'h7);
  u_apb.write(REG_LINE_NCO, $urandom, 4'hF, 1);
  check_waits("locked shadow register write", REG_WAITS);
  u_apb.write(TBL_FIR + 16'(4 * $urandom_range(BANKS * PHASES * TAPS - 1)), $urandom, 4'hF, 1);
  check_waits("locked FIR table write", REG_WAITS);
  u_apb.write(TBL_RING + 16'(RING_STRIDE * $urandom_range(NUM_RINGS - 1)), $urandom, 4'hF, 1);
  check_waits("locked ring table write", REG_WAITS);
  u_apb.write(REG_IRQ_ENABLE, 32'h0);
  check_waits("IRQ_ENABLE write while a commit is armed", REG_WAITS);
  u_apb.read_check(REG_ERROR, 32'(1 << ERR_LOCKED), 32'(1 << ERR_LOCKED));

  // scan-table read held until the refill ends, then the usual wait
  u_apb.read_check(TBL_SCAN + 16'(4 * entry), value);
  done_low  = apply_low + refill_low + SCAN_WAITS;
  done_high = apply_high + refill_high + SCAN_WAITS + 1;
  $display(
      "tb_top apb_waits %s: scan read during a refill, swap at %0d..%0d, ready edge %0d, %0d wait states",
      build_name, apply_low, apply_high, u_apb.last_done_cycle, u_apb.last_wait);
  check(u_apb.last_done_cycle >= done_low && u_apb.last_done_cycle <= done_high, $sformatf(
        "scan read during a refill: ready edge %0d, expected %0d..%0d (swap at %0d..%0d)",
        u_apb.last_done_cycle,
        done_low,
        done_high,
        apply_low,
        apply_high
        ));
  check(u_apb.last_wait > SCAN_WAITS, $sformatf(
        "scan read during a refill not held (%0d wait states)", u_apb.last_wait));
  u_apb.read_check(REG_STATUS, 32'h0, 32'(1 << STATUS_REFILL));
  u_apb.bf_wait_idle();
  scan.apply_now(cycle);
  u_apb.read_check(TBL_SCAN + 16'(4 * entry), value);
  check_waits("scan-table read after the refill", SCAN_WAITS);

  // every access type, then the same in random order and direction, with no
  // refill and no commit armed; the shadow set is not committed after this
  access_list(addresses, kinds);
  foreach (addresses[i]) begin
    typed_access(addresses[i], kinds[i], 0);
    typed_access(addresses[i], kinds[i], 1);
  end
  for (int i = 0; i < 80; i++) begin
    int pick = $urandom_range(addresses.size() - 1);
    typed_access(addresses[pick], kinds[pick], $urandom_range(1));
  end
  u_apb.write(REG_IRQ_ENABLE, 32'h0);
  u_apb.write(REG_CTRL, 32'h0);
endtask

// ---------------------------------------------------------------------------
// IQ mode
// ---------------------------------------------------------------------------
task automatic test_iq_lines();
  int lines_before = lines_checked;
  int expected_lines_total = 0;
  longint peak = 0;
  keep_seen = 1;
  for (int decim = DECIM_2; decim <= DECIM_8; decim++) begin
    for (int zones = 1; zones <= ZONES; zones++) begin
      int nco = $urandom_range(16'hFFFF);
      int samples = random_samples((zones == 1) ? 64 : 96, 256);
      base_setup(samples, zones, 32, 4, 0, MODE_IQ, decim, nco);
      if (zones == 1) source_echoes(4, 900.0, samples);
      else source_random();
      u_sink.ready_percent = 30 + $urandom_range(60);
      set_scan(1);
      run_lines(2, 4);
      u_sink.stall(200 + $urandom_range(800));
      run_lines(1, 4);
      wait_records();
      set_scan(0);
      expected_lines_total += 3;
    end
  end
  u_sink.ready_percent = 100;

  // the comparison means little if every pair is near zero
  foreach (seen_words[i])
    foreach (seen_words[i][w])
      if (seen_words[i][w] > peak || -seen_words[i][w] > peak)
        peak = (seen_words[i][w] < 0) ? -seen_words[i][w] : seen_words[i][w];
  check(peak >= 1000, $sformatf("largest IQ word %0d, below 1000", peak));
  clear_seen();
  check(lines_checked - lines_before == expected_lines_total, $sformatf(
        "%0d IQ line records checked, expected %0d",
        lines_checked - lines_before,
        expected_lines_total
        ));
endtask

// commits applied at frame ends that change the mode or the factor
task automatic test_iq_rf_switch();
  int modes [] = '{MODE_IQ, MODE_IQ, MODE_RF, MODE_IQ, MODE_IQ};
  int decims[] = '{DECIM_4, DECIM_8, DECIM_RSVD, DECIM_2, DECIM_4};
  int mask;
  base_setup(128, 1, 16, 4, 0);
  mask = scan.active.zone_mask;
  source_random();
  set_scan(1);
  run_lines(2, 4);
  foreach (modes[i]) begin
    int applied = scan.commit_applied;
    int tries = 0;
    int samples = random_samples(64, 192);
    u_apb.bf_line(samples, mask, 0, $urandom_range(8), $urandom_range(12), modes[i], decims[i],
                  $urandom_range(16'hFFFF));
    commit_armed();
    repeat (scan.READY_BOUND + 200) @(posedge clk);
    #1;
    while (scan.commit_applied == applied && tries < 40) begin
      run_lines(1, 4);
      tries++;
    end
    check(scan.commit_applied == applied + 1, $sformatf(
          "commit %0d (mode %0d, decimation code %0d) not applied after %0d lines",
          i,
          modes[i],
          decims[i],
          tries
          ));
    run_lines(2, 4);
    check(scan.last_fired.cfg.mode == modes[i] && scan.last_fired.cfg.decim == decims[i], $sformatf(
          "line %0d fired with mode %0d code %0d, expected mode %0d code %0d",
          scan.last_fired.number,
          scan.last_fired.cfg.mode,
          scan.last_fired.cfg.decim,
          modes[i],
          decims[i]
          ));
  end
  wait_records();
  set_scan(0);

  // decimation code 3 is refused in IQ mode only
  u_apb.write(REG_ERROR, 32'(1 << ERR_CONFIG));
  u_apb.bf_line(128, mask, 0, 0, 0, MODE_IQ, DECIM_RSVD, 16'h1000);
  commit_now();
  u_apb.read_check(REG_CONFIG_CAUSE, 32'(1 << CAUSE_MODE));
  u_apb.read_check(REG_ERROR, 32'(1 << ERR_CONFIG), 32'(1 << ERR_CONFIG));
  check(scan.active.mode == modes[modes.size()-1] && scan.active.decim == decims[decims.size()-1],
        "refused commit changed the model's active set");
  set_scan(1);
  run_lines(2, 4);
  wait_records();
endtask

// ---------------------------------------------------------------------------
// FIFO room
// ---------------------------------------------------------------------------
// With N = 1024 a record is 291 beats, so seven records and five drop
// records leave one beat of room and every later crossing is refused.
task automatic test_fifo_refusal();
  logic [31:0] error;
  int drops = 0;
  int refused_before;
  int fired_before;
  int lines_before;
  base_setup(1024, 1, 32, 4, 0);
  source_random();
  u_sink.stopped = 1;
  set_scan(1);
  run_lines(12, 3);
  while (cycle <= scan.last_fired.done_cycle + 20) @(posedge clk);
  #1;
  foreach (expected_lines[i]) if (expected_lines[i].dropped) drops++;
  check(drops == 5, $sformatf("stall set-up gives %0d drops, intended 5", drops));

  // the rest of the sweep crosses entries with no room for a drop record
  refused_before = scan.count_refused;
  fired_before   = scan.count_fired;
  travel(scan.active.scan[scan.active.scan_count-1] + 4 + count_offset, 4);
  repeat (200) @(posedge clk);
  #1;
  check(scan.count_refused - refused_before >= 10, $sformatf(
        "%0d crossings refused with the FIFO full, expected 10 or more",
        scan.count_refused - refused_before
        ));
  check(scan.count_fired == fired_before, "model fired a line with the FIFO full");
  u_apb.read_check(REG_CNT_REFUSED, 32'(scan.count_refused));
  u_apb.read_check(REG_CNT_FIRED, 32'(scan.count_fired));
  u_apb.read(REG_ERROR, error);
  check(error[ERR_REFUSED] == 1'b1, $sformatf("ERROR 0x%08h without REFUSED", error));
  check(u_sink.records.size() == 0, "record delivered while the stream was stalled");

  // records resume once the FIFO drains
  lines_before   = lines_checked;
  u_sink.stopped = 0;
  wait_records();
  run_lines(3, 3);
  wait_records();
  check(lines_checked - lines_before == 10, $sformatf(
        "%0d line records after the stall, expected 10", lines_checked - lines_before));
endtask

// ---------------------------------------------------------------------------
// Coded excitation
// ---------------------------------------------------------------------------
localparam int BARKER_13[13] = '{1, 1, 1, 1, 1, -1, -1, 1, 1, -1, 1, -1, 1};

// Golay pair of a power-of-two length, by the doubling rule
function automatic void golay_pair(input int chips, output int code_a[CHIPS_MAX],
                                   output int code_b[CHIPS_MAX]);
  int a[$] = '{1};
  int b[$] = '{1};
  while (a.size() < chips) begin
    int next_a[$] = a;
    int next_b[$] = a;
    foreach (b[j]) begin
      next_a.push_back(b[j]);
      next_b.push_back(-b[j]);
    end
    a = next_a;
    b = next_b;
  end
  for (int j = 0; j < CHIPS_MAX; j++) begin
    code_a[j] = (j < chips) ? a[j] : 0;
    code_b[j] = (j < chips) ? b[j] : 0;
  end
endfunction

function automatic void barker_code(output int code[CHIPS_MAX]);
  for (int j = 0; j < CHIPS_MAX; j++) code[j] = (j < 13) ? BARKER_13[j] : 0;
endfunction

// chips past n are random as well, because the block must ignore them
function automatic void random_code(input int chips, output int code[CHIPS_MAX]);
  for (int j = 0; j < CHIPS_MAX; j++) begin
    int pick = $urandom_range(7);
    code[j] = (pick == 0) ? 0 : (pick < 4) ? -1 : 1;
    if (j < chips && pick == 0 && $urandom_range(1)) code[j] = 1;
  end
endfunction

function automatic void random_chip_filter(input int amplitude, output int filter[CHIP_TAPS]);
  for (int t = 0; t < CHIP_TAPS; t++) filter[t] = $urandom_range(2 * amplitude) - amplitude;
endfunction

task automatic set_code(int zone, bit paired, int chips, int chip_len, int shift,
                        int code_a[CHIPS_MAX], int code_b[CHIPS_MAX], int amplitude = 2000);
  int filter[CHIP_TAPS];
  random_chip_filter(amplitude, filter);
  u_apb.bf_code(zone, 1, paired, chips, chip_len, shift, code_a, code_b, filter);
endtask

// n and L drawn from 1 .. 16 when given as 0
task automatic random_code_zone(int zone, bit paired, int chips = 0, int chip_len = 0);
  int code_a[CHIPS_MAX], code_b[CHIPS_MAX];
  if (chips == 0) chips = $urandom_range(CHIPS_MAX, 1);
  if (chip_len == 0) chip_len = $urandom_range(CHIP_LEN_MAX, 1);
  random_code(chips, code_a);
  random_code(chips, code_b);
  set_code(zone, paired, chips, chip_len, $urandom_range(3) + paired, code_a, code_b);
endtask

task automatic clear_code(int zone);
  int none[CHIPS_MAX];
  int filter[CHIP_TAPS];
  foreach (none[j]) none[j] = 0;
  foreach (filter[t]) filter[t] = 0;
  u_apb.bf_code(zone, 0, 0, 0, 0, 0, none, none, filter);
endtask

// a zone that plays a pattern of at least one sample
task automatic coded_zone_fields(int zone, int start_depth, int blend_len);
  int delays[MAX_RINGS];
  foreach (delays[r]) delays[r] = $urandom_range(160);
  u_apb.bf_zone(zone, delays, $urandom_range(PATTERNS - 1, 1), start_depth, blend_len,
                $urandom_range(400));
endtask

// rings whose joins and ramps fall inside the line
task automatic joined_rings(int samples);
  for (int r = 0; r < NUM_RINGS; r++) begin
    longint rho_sq, sag;
    random_geometry(r, rho_sq, sag);
    u_apb.bf_ring(r, rho_sq, sag, $urandom_range(samples / 2, 1), $urandom_range(samples / 4));
  end
endtask

task automatic code_lines(int lines, int period = 4);
  set_scan(1);
  run_lines(lines, period);
  wait_records();
  set_scan(0);
endtask

// trailer masks of every kept line against the committed code set
task automatic check_masks(string what, int coded_mask, int paired_mask, int lines);
  check(seen_lines.size() == lines, $sformatf(
        "%s: %0d lines seen, expected %0d", what, seen_lines.size(), lines));
  foreach (seen_trailer[i]) begin
    check(seen_trailer[i][19:16] == 4'(coded_mask) && seen_trailer[i][23:20] == 4'(paired_mask),
          $sformatf(
          "%s: line %0d trailer 0x%016h, expected coded mask 0x%0h, paired mask 0x%0h",
          what,
          seen_lines[i].number,
          seen_trailer[i],
          coded_mask,
          paired_mask
          ));
  end
  clear_seen();
  keep_seen = 1;
endtask

task automatic test_coded_zones();
  int starts[ZONES] = '{0, 96, 192, 288};
  int blends[ZONES] = '{0, 32, 48, 40};
  int masks[3] = '{4'b1110, 4'b1010, 4'b0101};
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  scan_table(8, 4, 32, 0);
  u_apb.bf_line(384, 4'b1111, 0, $urandom_range(8), $urandom_range(12));
  for (int z = 0; z < ZONES; z++) coded_zone_fields(z, starts[z], blends[z]);
  keep_seen = 1;
  foreach (masks[m]) begin
    for (int z = 0; z < ZONES; z++) begin
      int code[CHIPS_MAX];
      if (!masks[m][z]) clear_code(z);
      else if (z == 1) begin
        barker_code(code);
        set_code(z, 0, 13, $urandom_range(8, 1), 2, code, code);
      end else if (m == 2 && z == 2) begin
        // full-scale filter, so the compressor saturates
        random_code(16, code);
        set_code(z, 0, 16, 4, 0, code, code, 32000);
      end else random_code_zone(z, 0);
    end
    commit_now();
    if (m == 1) source_echoes(6, 900.0, 384);
    else source_random();
    code_lines(3);
    check_masks($sformatf("code set %0d", m), masks[m], 0, 3);
  end
  check(comp_sat_lines > 0, "no line saturated the compressor");
  clear_seen();
endtask

task automatic test_golay_pairs();
  int code_a[CHIPS_MAX], code_b[CHIPS_MAX];
  int samples;
  load_banks(1);
  load_patterns();
  random_deskew();
  scan_table(8, 4, 32, 0);
  source_random();
  keep_seen = 1;
  foreach (code_a[i]) code_a[i] = 0;
  for (int chips = 8; chips <= 16; chips *= 2) begin
    golay_pair(chips, code_a, code_b);

    // one zone
    samples = random_samples(128, 320);
    joined_rings(samples);
    for (int z = 0; z < ZONES; z++) clear_code(z);
    coded_zone_fields(0, 0, 0);
    set_code(0, 1, chips, $urandom_range(CHIP_LEN_MAX, 1), 3, code_a, code_b);
    u_apb.bf_line(samples, 4'b0001, 0, $urandom_range(8), $urandom_range(12));
    commit_now();
    code_lines(2);
    check_masks($sformatf("Golay %0d on one zone", chips), 1, 1, 2);

    // the last of four zones
    samples = random_samples(256, 448);
    joined_rings(samples);
    coded_zone_fields(0, 0, 0);
    coded_zone_fields(1, samples / 4, 24);
    coded_zone_fields(2, samples / 2, 16);
    coded_zone_fields(3, 3 * samples / 4, 40);
    // with 16 chips the pair of zone 0 stays and zone 1 is coded as well
    if (chips == 16) random_code_zone(1, 0);
    else clear_code(0);
    set_code(3, 1, chips, $urandom_range(CHIP_LEN_MAX, 1), 3, code_a, code_b);
    u_apb.bf_line(samples, 4'b1111, 0, $urandom_range(8), $urandom_range(12));
    commit_now();
    code_lines(2);
    check_masks($sformatf("Golay %0d on zone 3", chips), (chips == 16) ? 4'b1011 : 4'b1000,
                (chips == 16) ? 4'b1001 : 4'b1000, 2);
  end
  clear_seen();
endtask

// beam samples up to N + 255 read focus anchors and weights past the line
task automatic test_coded_longest();
  int code_a[CHIPS_MAX], code_b[CHIPS_MAX];
  load_banks(1);
  load_patterns();
  random_deskew();
  for (int r = 0; r < NUM_RINGS; r++) begin
    longint rho_sq, sag;
    random_geometry(r, rho_sq, sag);
    u_apb.bf_ring(r, rho_sq, sag, $urandom_range(2000, 1), $urandom_range(1500));
  end
  scan_table(8, 4, 32, 0);
  coded_zone_fields(0, 0, 0);
  golay_pair(16, code_a, code_b);
  set_code(0, 0, 16, 16, 3, code_a, code_b);
  u_apb.bf_line(LINE_MAX, 4'b0001, 0, $urandom_range(8), $urandom_range(12));
  commit_now();
  source_random();
  keep_seen = 1;
  code_lines(1);
  check_masks("16 chips of 16 samples", 1, 0, 1);

  // and as a pair, behind an uncoded zone
  clear_code(0);
  coded_zone_fields(2, 2048, 256);
  set_code(2, 1, 16, 16, 4, code_a, code_b);
  u_apb.bf_line(LINE_MAX, 4'b0101, 0, $urandom_range(8), $urandom_range(12));
  commit_now();
  code_lines(1);
  check_masks("pair of 16 chips of 16 samples", 4'b0100, 4'b0100, 1);
  clear_seen();
  extra_word_flags();
endtask

// A ring whose taps leave the delay window from a depth k0 on, with its weight
// set from 1,024, and a line that ends just above k0, so only the extra beam
// words of a coded firing raise the delay-range flag.
task automatic extra_word_flags();
  longint rho_sq = (1 << RHO_SQ_W) - 1;
  longint sag = SAG_MAX;
  int first = -1;
  int samples;
  int code_a[CHIPS_MAX], code_b[CHIPS_MAX];
  for (int k = 1024; k < LINE_MAX && first < 0; k++) begin
    longint index = focus_delay(rho_sq, sag, k) >>> 4;
    if (index - 3 < k - WIN_LOW || index + 4 > k + WIN_HIGH) first = k;
  end
  check(first > 1024, $sformatf("delay window left from depth %0d", first));
  samples = LINE_STEP * (first / LINE_STEP);
  for (int r = 0; r < NUM_RINGS; r++) begin
    if (r == 0) u_apb.bf_ring(r, rho_sq, sag, 1024, 0);
    else u_apb.bf_ring(r, 0, 0, 0, 0);
  end
  clear_code(2);
  coded_zone_fields(0, 0, 0);
  u_apb.bf_line(samples, 4'b0001, 0, 0, 0);
  commit_now();
  keep_seen = 1;
  code_lines(1);
  foreach (seen_trailer[i])
    check(seen_trailer[i][8] == 1'b0, $sformatf(
          "uncoded line of %0d samples, window left at %0d: delay-range flag set", samples, first));
  check_masks("uncoded line ending at the window edge", 0, 0, 1);
  golay_pair(4, code_a, code_b);
  set_code(0, 0, 4, 2, 2, code_a, code_b);
  commit_now();
  code_lines(1);
  foreach (seen_trailer[i])
    check(seen_trailer[i][8] == 1'b1, $sformatf(
          "coded line of %0d samples, window left at %0d: no delay-range flag", samples, first));
  check_masks("coded line past the window edge", 1, 0, 1);
  clear_seen();
endtask

// ---------------------------------------------------------------------------
// Design review cases of coded excitation
// ---------------------------------------------------------------------------
task automatic test_dr29_pair_end();
  int code_a[CHIPS_MAX], code_b[CHIPS_MAX];
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  scan_table(8, 4, 32, 0);
  source_random();
  keep_seen = 1;

  // START and BLEND of zone 0 keep their reset values
  golay_pair(8, code_a, code_b);
  u_apb.write(TBL_ZONE + ZONE_PATTERN, 32'd2);
  u_apb.shadow.pattern[0] = 2;
  set_code(0, 1, 8, 4, 3, code_a, code_b);
  u_apb.bf_line(256, 4'b0001, 0, 0, 0);
  commit_now();
  code_lines(2);
  check_masks("single-zone pair with reset START and BLEND", 1, 1, 2);

  // zone 2 ends at N in the first set and at 3,064 in the second
  joined_rings(LINE_MAX);
  coded_zone_fields(0, 0, 0);
  coded_zone_fields(1, 1000, 100);
  coded_zone_fields(2, 2000, 200);
  clear_code(0);
  u_apb.bf_line(LINE_MAX, 4'b0111, 0, $urandom_range(8), $urandom_range(12));
  commit_now();
  code_lines(1);
  check_masks("zone 2 to the end of the line", 0, 0, 1);
  coded_zone_fields(3, 3000, 64);
  golay_pair(16, code_a, code_b);
  set_code(3, 1, 16, $urandom_range(CHIP_LEN_MAX, 1), 4, code_a, code_b);
  u_apb.bf_line(LINE_MAX, 4'b1111, 0, $urandom_range(8), $urandom_range(12));
  commit_now();
  code_lines(2);
  check_masks("pair on zone 3 from 3,000", 4'b1000, 4'b1000, 2);
  clear_seen();
endtask

task automatic test_dr30_pair_weight();
  int code_a[CHIPS_MAX], code_b[CHIPS_MAX];
  int zone = $urandom_range(ZONES - 1, 1);
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  scan_table(8, 4, 32, 0);
  source_random();
  keep_seen = 1;

  // alone on a later zone, shot B takes the full weight whatever START says
  golay_pair(8, code_a, code_b);
  coded_zone_fields(zone, $urandom_range(200, 40), $urandom_range(60, 8));
  set_code(zone, 1, 8, $urandom_range(CHIP_LEN_MAX, 1), 3, code_a, code_b);
  u_apb.bf_line(256, 1 << zone, 0, $urandom_range(8), $urandom_range(12));
  commit_now();
  code_lines(2);
  check_masks($sformatf("pair alone on zone %0d", zone), 1 << zone, 1 << zone, 2);

  // behind a crossfade, shot B takes the ramp of its shot A
  for (int z = 0; z < ZONES; z++) clear_code(z);
  coded_zone_fields(0, 0, 0);
  coded_zone_fields(2, 96, 64);
  golay_pair(16, code_a, code_b);
  set_code(2, 1, 16, $urandom_range(8, 1), 4, code_a, code_b);
  u_apb.bf_line(256, 4'b0101, 0, $urandom_range(8), $urandom_range(12));
  commit_now();
  code_lines(2);
  check_masks("pair behind a crossfade", 4'b0100, 4'b0100, 2);

  // and behind a coded zone
  random_code_zone(0, 0);
  commit_now();
  code_lines(2);
  check_masks("pair behind a coded crossfade", 4'b0101, 4'b0100, 2);
  clear_seen();
endtask

// Fields are checked from the record bits, apart from the model, so that a
// model and block that agree on a wrong layout still fail.
task automatic test_dr33_record_masks();
  int code_a[CHIPS_MAX], code_b[CHIPS_MAX];
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  scan_table(8, 4, 32, 0);
  source_random();

  // zone 0 has PAIR without CODED, zone 2 is coded but not fired
  coded_zone_fields(0, 0, 0);
  coded_zone_fields(1, 48, 16);
  coded_zone_fields(2, 80, 8);
  coded_zone_fields(3, 128, 32);
  golay_pair(8, code_a, code_b);
  u_apb.bf_code_raw(0, u_apb.code_word(0, 1, 8, 4, 2), 32'h5555_5555, 32'hFFFF_FFFF);
  set_code(1, 1, 8, $urandom_range(CHIP_LEN_MAX, 1), 3, code_a, code_b);
  set_code(2, 1, 8, 4, 3, code_a, code_b);
  random_code_zone(3, 0);
  u_apb.bf_line(256, 4'b1011, 0, $urandom_range(8), $urandom_range(12));
  commit_now();
  clear_seen();
  keep_seen = 1;
  set_scan(1);
  run_lines(3, 4, 1);
  wait_records();
  set_scan(0);
  check(seen_lines.size() == 3, $sformatf("%0d records of the mask line", seen_lines.size()));
  foreach (seen_lines[i]) begin
    logic [63:0] head = seen_header[i];
    logic [63:0] tail = seen_trailer[i];
    tb_line line = seen_lines[i];
    check(head[3:0] == 4'h1 && head[4] == 1'b0 && head[7:5] == 3'b000 && head[11:8] == 4'b1011 &&
          head[12] == line.reverse && head[15:13] == 3'b000 && head[31:16] == 16'd256 &&
          head[63:32] == 32'(line.number), $sformatf(
          "line %0d header 0x%016h", line.number, head));
    check(tail[15:10] == 6'b0 && tail[19:16] == 4'b1010 && tail[23:20] == 4'b0010 &&
          tail[31:24] == 8'h0 && tail[63:32] == 32'(line.number), $sformatf(
          "line %0d trailer 0x%016h, expected coded mask 0xa and paired mask 0x2",
          line.number,
          tail
          ));
  end
  check(seen_lines.size() == 0 || seen_lines[0].firings.size() == 4,
        "model fires more than zone 1 twice");
  clear_seen();
endtask

// ---------------------------------------------------------------------------
// Commits, stalls and resets with codes
// ---------------------------------------------------------------------------
task automatic test_coded_commit();
  int zone;
  int applied;
  int tries = 0;
  int fired_before;
  base_setup(192, 2, 16, 4, 0);
  source_random();
  for (zone = 0; !scan.active.zone_mask[zone]; zone++);
  keep_seen = 1;
  set_scan(1);
  run_lines(3, 4);
  wait_records();
  check_masks("uncoded frame", 0, 0, 3);

  // the zone turns coded at the next frame end
  applied = scan.commit_applied;
  random_code_zone(zone, $urandom_range(1));
  commit_armed();
  repeat (scan.READY_BOUND + 200) @(posedge clk);
  #1;
  fired_before = scan.count_fired;
  while (scan.commit_applied == applied && tries < 40) begin
    run_lines(1, 4);
    tries++;
  end
  check(scan.commit_applied == applied + 1, $sformatf(
        "coding commit not applied after %0d lines", tries));
  run_lines(3, 4);
  wait_records();
  set_scan(0);
  check(scan.last_fired.cfg.coded[zone] == 1'b1, "last line fired without the code");
  foreach (seen_lines[i]) begin
    bit coded = seen_lines[i].cfg.coded[zone];
    check(seen_trailer[i][16+zone] == coded, $sformatf(
          "line %0d trailer 0x%016h, zone %0d coded %0b", seen_lines[i].number, seen_trailer[i],
          zone, coded));
    check(coded || i < scan.count_fired - fired_before - 3, $sformatf(
          "line %0d fired after the frame end without the code", seen_lines[i].number));
  end
  clear_seen();
endtask

task automatic test_pair_stall_drop();
  int drops;
  logic [31:0] error;

  // With N = 512 a record is 147 beats, so thirteen records fit and two pairs drop
  base_setup(512, 1);
  for (int z = 0; z < ZONES; z++) random_code_zone(z, 1);
  commit_now();
  source_random();
  u_sink.stopped = 1;
  set_scan(1);
  run_lines(15, 3);
  while (cycle <= scan.last_fired.done_cycle + 20) @(posedge clk);
  #1;
  drops = 0;
  foreach (expected_lines[i]) if (expected_lines[i].dropped) drops++;
  check(drops == 2, $sformatf("one-zone stall set-up gives %0d drops, intended 2", drops));
  u_apb.read(REG_ERROR, error);
  check(error[ERR_DROPPED] == 1'b1, $sformatf("ERROR 0x%08h without DROPPED", error));
  u_sink.stopped = 0;
  wait_records();
  set_scan(0);

  // With N = 1024 and two paired zones seven records of 291 beats fit
  base_setup(1024, 2);
  for (int z = 0; z < ZONES; z++) random_code_zone(z, 1);
  commit_now();
  u_sink.stopped = 1;
  set_scan(1);
  run_lines(8, 3);
  while (cycle <= scan.last_fired.done_cycle + 20) @(posedge clk);
  #1;
  drops = 0;
  foreach (expected_lines[i]) if (expected_lines[i].dropped) drops++;
  check(drops == 1, $sformatf("two-zone stall set-up gives %0d drops, intended 1", drops));
  u_sink.stopped = 0;

  // random stalls on the way out and while more pairs run
  u_sink.ready_percent = 25 + $urandom_range(40);
  for (int burst = 0; burst < 3; burst++) begin
    u_sink.stall($urandom_range(2500));
    run_lines(2, 3);
  end
  wait_records();
  u_sink.ready_percent = 100;
  check(drops_checked >= 3, $sformatf("%0d drop records, expected 3 or more", drops_checked));
endtask

// reset while shot B runs and the stream holds an earlier record
task automatic test_reset_shot_b();
  longint reset_cycle;
  tb_firing shot;
  logic [31:0] code_fields = 32'h0F01_F1F7;
  logic [31:0] first_value = $urandom;
  base_setup(512, 1);
  random_code_zone(0, 1);
  for (int z = 1; z < ZONES; z++) random_code_zone(z, 1);
  commit_now();
  source_random();
  u_sink.stopped = 1;
  set_scan(1);
  run_lines(2, 3);
  shot = scan.last_fired.firings[$];
  check(shot.shot_b, "last firing of the line is no shot B");
  reset_cycle = shot.t0_cycle + longint'($urandom_range(
      shot.last_word_cycle - shot.t0_cycle - 2, 2));
  while (cycle < reset_cycle) @(posedge clk);
  check(scan.in_flight(cycle), "no line in flight at the reset");
  check(tvalid === 1'b1 && tready === 1'b0, $sformatf(
        "stream not stalled at the reset (tvalid %b, tready %b)", tvalid, tready));
  apply_reset(3 + $urandom_range(6));

  // setup phase in the first cycle after the release
  u_apb.write(TBL_ZONE + ZONE_CODE, first_value);
  check(u_apb.last_setup_cycle == scan.reset_cycle + 1 && !u_apb.last_aborted, $sformatf(
        "first access after reset: setup edge %0d, reset released after edge %0d",
        u_apb.last_setup_cycle,
        scan.reset_cycle
        ));
  u_apb.read_check(TBL_ZONE + ZONE_CODE, first_value & code_fields);
  u_apb.write(TBL_ZONE + ZONE_CODE, 32'h0);
  for (int z = 0; z < ZONES; z++) begin
    u_apb.read_check(TBL_ZONE + 16'(ZONE_STRIDE * z) + ZONE_CODE, 32'h0);
    u_apb.read_check(TBL_ZONE + 16'(ZONE_STRIDE * z) + ZONE_CODE_A, 32'h0);
    u_apb.read_check(TBL_ZONE + 16'(ZONE_STRIDE * z) + ZONE_CODE_B, 32'h0);
    u_apb.read_check(TBL_CHIP + 16'(CHIP_STRIDE * z + 4 * $urandom_range(CHIP_TAPS - 1)), 32'h0);
  end
  u_apb.read_check(REG_LINE_NUMBER, 32'd0);
  u_apb.read_check(REG_CNT_FIRED, 32'd0);
  check(irq === 1'b0, "irq_o high after reset");

  // nothing of the cut line leaves the stream
  u_sink.stopped = 0;
  repeat (50) @(posedge clk);
  #1;
  check(u_sink.records.size() == 0 && u_sink.partial.size() == 0,
        "stream activity after reset with no line fired");

  // pairs run normally again
  u_encoder.move_to(u_encoder.position & ~longint'(3), 4);
  u_encoder.hold(40);
  preset_count(u_encoder.position);
  base_setup(128, 2);
  for (int z = 0; z < ZONES; z++) random_code_zone(z, 1);
  commit_now();
  keep_seen = 1;
  code_lines(2);
  check_masks("pairs after the reset", scan.active.zone_mask, scan.active.zone_mask, 2);
  clear_seen();
endtask

// ---------------------------------------------------------------------------
// CODE commit check
// ---------------------------------------------------------------------------
// one commit of a raw code word on zone 2, checked against the intended outcome
task automatic code_commit_case(string what, bit refused, logic [31:0] code, logic [31:0] word_a,
                                logic [31:0] word_b, int zone = 2);
  int applied = scan.commit_applied;
  int model_causes;
  u_apb.write(REG_ERROR, 32'(1 << ERR_CONFIG));
  u_apb.bf_code_raw(zone, code, word_a, word_b);
  model_causes = u_apb.shadow.causes(NUM_RINGS);
  check(model_causes == (refused ? 32'(1 << CAUSE_CODE) : 0), $sformatf(
        "%s: model causes 0x%0h", what, model_causes));
  commit_now();
  u_apb.read_check(REG_CONFIG_CAUSE, refused ? 32'(1 << CAUSE_CODE) : 32'h0);
  u_apb.read_check(REG_ERROR, refused ? 32'(1 << ERR_CONFIG) : 32'h0, 32'(1 << ERR_CONFIG));
  check(scan.commit_applied == applied + !refused, $sformatf(
        "%s: %0d commits applied, expected %0d", what, scan.commit_applied - applied, !refused));

  // a line with the active set shows whether it changed
  code_lines(1);
endtask

task automatic test_code_refusals();
  logic [31:0] plus = 32'h5555_5555;
  logic [31:0] minus = 32'hFFFF_FFFF;
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  scan_table(8, 4, 32, 0);
  source_random();
  coded_zone_fields(0, 0, 0);
  coded_zone_fields(2, 64, 16);
  u_apb.bf_line(128, 4'b0101, 0, 0, 0);
  random_code_zone(2, 0, 5, 3);
  commit_now();
  code_lines(1);

  // n and L at and past their ends
  code_commit_case("n = 0", 1, u_apb.code_word(1, 0, 0, 3, 1), plus, plus);
  code_commit_case("n = 1", 0, u_apb.code_word(1, 0, 1, 3, 1), plus, plus);
  code_commit_case("n = 16", 0, u_apb.code_word(1, 0, 16, 3, 1), plus, minus);
  code_commit_case("n = 17", 1, u_apb.code_word(1, 0, 17, 3, 1), plus, plus);
  code_commit_case("n = 31", 1, u_apb.code_word(1, 1, 31, 3, 1), plus, plus);
  code_commit_case("L = 0", 1, u_apb.code_word(1, 0, 4, 0, 1), plus, plus);
  code_commit_case("L = 1", 0, u_apb.code_word(1, 0, 4, 1, 1), plus, plus);
  code_commit_case("L = 16", 0, u_apb.code_word(1, 0, 4, 16, 1), minus, plus);
  code_commit_case("L = 17", 1, u_apb.code_word(1, 0, 4, 17, 1), plus, plus);
  code_commit_case("L = 31", 1, u_apb.code_word(1, 0, 4, 31, 1), plus, plus);

  // reserved chips inside and outside chips 0 .. n - 1
  code_commit_case("code 10 at chip n - 1 of A", 1, u_apb.code_word(1, 0, 6, 2, 2),
                   plus ^ (32'h3 << 10), plus);
  code_commit_case("code 10 at chip n of A", 0, u_apb.code_word(1, 0, 6, 2, 2),
                   plus ^ (32'h3 << 12), plus);
  code_commit_case("code 10 at chip 0 of A", 1, u_apb.code_word(1, 0, 16, 2, 2), 32'h5555_5556,
                   plus);
  code_commit_case("code 10 in B with PAIR", 1, u_apb.code_word(1, 1, 6, 2, 2), plus,
                   plus ^ (32'h3 << 0));
  code_commit_case("code 10 in B without PAIR", 0, u_apb.code_word(1, 0, 6, 2, 2), plus,
                   32'hAAAA_AAAA);
  code_commit_case("code 10 in B past n with PAIR", 0, u_apb.code_word(1, 1, 6, 2, 2), minus,
                   plus ^ (32'h3 << 12));

  // zones that are uncoded or not fired are not checked
  code_commit_case("n = 0 without CODED", 0, u_apb.code_word(0, 1, 0, 0, 0), 32'hAAAA_AAAA,
                   32'hAAAA_AAAA);
  code_commit_case("n = 0 on a zone not fired", 0, u_apb.code_word(1, 1, 0, 17, 0), 32'hAAAA_AAAA,
                   32'hAAAA_AAAA, 1);
  code_commit_case("n = 0 on zone 0", 1, u_apb.code_word(1, 0, 0, 3, 0), plus, plus, 0);
  code_commit_case("zone 0 legal again", 0, u_apb.code_word(1, 0, 3, 3, 0), plus, plus, 0);

  // a code fault with a zone-order fault shows both causes
  u_apb.write(REG_ERROR, 32'(1 << ERR_CONFIG));
  u_apb.bf_code_raw(2, u_apb.code_word(1, 0, 17, 3, 1), plus, plus);
  u_apb.bf_zone(2, u_apb.shadow.tx_delay[2], u_apb.shadow.pattern[2], 0, 16, 0);
  commit_now();
  u_apb.read_check(REG_CONFIG_CAUSE, 32'(1 << CAUSE_CODE) | 32'(1 << CAUSE_ZONE_ORDER));
  u_apb.read_check(REG_ERROR, 32'(1 << ERR_CONFIG), 32'(1 << ERR_CONFIG));
  code_lines(1);
endtask

// ---------------------------------------------------------------------------
// Random code sets
// ---------------------------------------------------------------------------
task automatic test_coded_random();
  int sets = 6;
  bit stop = 0;
  void'($value$plusargs("code_sets=%d", sets));
  u_apb.idle_max = 3;
  for (int i = 0; i < sets; i++) begin
    int samples = random_samples(64, ($urandom_range(3) == 0) ? 1024 : 384);
    int mode = (i % 3 == 2) ? MODE_IQ : MODE_RF;
    base_setup(samples, $urandom_range(ZONES, 1), 32, 4, 0, mode, $urandom_range(DECIM_8),
               $urandom_range(16'hFFFF));
    for (int z = 0; z < ZONES; z++) begin
      if ($urandom_range(2) == 0) clear_code(z);
      else begin
        int code_a[CHIPS_MAX], code_b[CHIPS_MAX];
        int chips;
        bit paired;
        chips  = $urandom_range(CHIPS_MAX, 1);
        paired = $urandom_range(1);
        random_code(chips, code_a);
        random_code(chips, code_b);
        set_code(z, paired, chips, $urandom_range(CHIP_LEN_MAX, 1), $urandom_range(5),
                 code_a, code_b, ($urandom_range(4) == 0) ? 30000 : 500 + $urandom_range(4000));
      end
    end
    commit_now();
    if ($urandom_range(1)) source_echoes(5, 900.0, samples);
    else source_random();
    u_sink.ready_percent = 30 + $urandom_range(70);
    stop = 0;
    set_scan(1);
    fork
      apb_traffic(stop);
      begin
        run_lines(2, 4, 0, 3);
        u_sink.stall($urandom_range(1500));
        run_lines(2, 4, 0, 3);
        stop = 1;
      end
    join
    wait_records();
    set_scan(0);
  end
  u_sink.ready_percent = 100;
  u_apb.idle_max = 0;
  check(lines_checked + drops_checked >= 4 * sets, $sformatf(
        "%0d records checked for %0d code sets", lines_checked + drops_checked, sets));
endtask

// ---------------------------------------------------------------------------
// Pulse inversion
// ---------------------------------------------------------------------------
// largest line sample of a line of inverted zones whose shots acquired
// exactly negated samples
localparam int INVERT_RESIDUAL_LARGE = 6;
localparam int INVERT_RESIDUAL_SMALL = 4;
localparam real INVERT_FULL_SCALE = 131072.0;

// Fundamental of the harmonic tests in cycles per sample, whose harmonic at
// 0.31 falls inside the band of the harmonic-band bank (0.23 to 0.39). The
// front end cuts every pulse this far from its centre.
localparam real INVERT_F0 = 0.155;
localparam real INVERT_WIDTH = 6.0;
localparam real INVERT_PULSE_SPAN = 12.0;
localparam real INVERT_PI = 3.14159265358979;

// transmit of a zone
localparam int KIND_PLAIN = 0;
localparam int KIND_CODED = 1;
localparam int KIND_PAIRED = 2;
localparam int KIND_INVERTED = 3;

function automatic int invert_bound();
  return (BUILD == BUILD_LARGE) ? INVERT_RESIDUAL_LARGE : INVERT_RESIDUAL_SMALL;
endfunction

function automatic real invert_abs(real value);
  return (value < 0.0) ? -value : value;
endfunction

function automatic real invert_dbfs(real value);
  if (value <= 0.0) return -200.0;
  return 20.0 * $log10(value / INVERT_FULL_SCALE);
endfunction

// INVERT with random chip fields, which an uncoded zone never uses or checks
task automatic invert_code(int zone, bit inverted);
  logic [31:0] code = u_apb.code_word(
      0, 1'($urandom_range(1)), $urandom_range(31), $urandom_range(31), $urandom_range(15), inverted
  );
  u_apb.bf_code_raw(zone, code, $urandom, $urandom);
endtask

task automatic invert_kind(int zone, int kind);
  case (kind)
    KIND_CODED: random_code_zone(zone, 0);
    KIND_PAIRED: random_code_zone(zone, 1);
    KIND_INVERTED: invert_code(zone, 1);
    default: invert_code(zone, 0);
  endcase
endtask

// first `count` entries in random order
function automatic void invert_shuffle(ref int values[ZONES], input int count);
  for (int i = count - 1; i > 0; i--) begin
    int j = $urandom_range(i);
    int swap = values[i];
    values[i] = values[j];
    values[j] = swap;
  end
endfunction

function automatic int invert_firings(int kinds[ZONES], int mask);
  int count = 0;
  for (int z = 0; z < ZONES; z++)
  if (mask[z]) count += (kinds[z] == KIND_PAIRED || kinds[z] == KIND_INVERTED) ? 2 : 1;
  return count;
endfunction

// Patterns 1 to 7 start with a positive sample and may hold the reserved
// code, and pattern 7 always holds it inside its played samples.
task automatic invert_patterns();
  for (int p = 0; p < PATTERNS; p++) begin
    int code[PATTERN_LEN_MAX];
    int length = ($urandom_range(5) == 0) ? $urandom_range(127, 65) : $urandom_range(24, 1);
    int played = (length > PATTERN_LEN_MAX) ? PATTERN_LEN_MAX : length;
    for (int i = 0; i < PATTERN_LEN_MAX; i++) begin
      int choice = $urandom_range(7);
      code[i] = (choice == 0) ? PULSE_RSVD : (choice < 3) ? PULSE_OFF : (choice < 5) ? PULSE_POS :
          PULSE_NEG;
    end
    code[0] = PULSE_POS;
    if (p == PATTERNS - 1) begin
      int last = (played < 2) ? 1 : played - 1;
      if (played < 2) length = 2;
      code[$urandom_range(last, 1)] = PULSE_RSVD;
    end
    u_apb.bf_pattern(p, length, code);
  end
endtask

// pattern p plays one positive sample
task automatic invert_single_pattern(int p);
  int code[PATTERN_LEN_MAX];
  foreach (code[i]) code[i] = PULSE_OFF;
  code[0] = PULSE_POS;
  u_apb.bf_pattern(p, 1, code);
endtask

function automatic logic [31:0] invert_chip_word(int code[CHIPS_MAX]);
  logic [31:0] word = '0;
  for (int j = 0; j < CHIPS_MAX; j++) word[2*j+:2] = 2'(chip_code(code[j]));
  return word;
endfunction

function automatic int invert_random_mask(int count);
  int mask = 0;
  while ($countones(mask) < count) mask |= 1 << $urandom_range(ZONES - 1);
  return mask;
endfunction

// zones of the mask with ascending starts and crossfades that never overlap
task automatic invert_zone_fields(int samples, int mask);
  int zones[$];
  int previous_start = 0;
  int previous_blend = 0;
  for (int z = 0; z < ZONES; z++) if (mask[z]) zones.push_back(z);
  foreach (zones[j]) begin
    int start_depth = 0;
    int blend_len = 0;
    if (j > 0) begin
      int low = (j == 1) ? 1 : previous_start + previous_blend;
      int high = samples - (zones.size() - j) * 8;
      if (low <= previous_start) low = previous_start + 1;
      start_depth = $urandom_range(high, low);
      blend_len   = $urandom_range((samples - start_depth) / (zones.size() - j + 1) + 1);
    end
    coded_zone_fields(zones[j], start_depth, blend_len);
    previous_start = start_depth;
    previous_blend = blend_len;
  end
endtask

// Dead time after which the echoes of a firing have left the next firing's
// acquisition, for joins, sags and radii of random_rings and origins of up
// to 400 samples.
function automatic int invert_dead_time(int samples);
  return (samples + 1024) / SPC;
endfunction

task automatic invert_pulse(real freq, real width);
  u_front_end.pulse_freq  = freq;
  u_front_end.pulse_width = width;
  u_front_end.random_data = 0;
  u_front_end.noise       = 0.0;
  echo_transmit           = 1;
  shot_motion             = 0.0;
endtask

// scatterers on the axis from `first` on, `spacing` apart
task automatic invert_scatterers(int first, int spacing, int samples, real amplitude,
                                 real harmonic);
  clear_scatterers();
  for (int depth = first; depth < samples - 16; depth += spacing)
    add_scatterer(real'(depth) + real'($urandom_range(15)) / 16.0, amplitude, harmonic);
  u_front_end.random_data = 0;
endtask

function automatic longint invert_peak(longint words[]);
  longint peak = 0;
  foreach (words[k]) begin
    longint magnitude = (words[k] < 0) ? -words[k] : words[k];
    if (magnitude > peak) peak = magnitude;
  end
  return peak;
endfunction

// Header and trailer fields of every kept record, read from the record bits
// apart from the model, so that a model and block that agree on a wrong
// layout still fail.
task automatic invert_check_records(string what, int coded_mask, int paired_mask, int inverted_mask,
                                    int lines);
  check(seen_lines.size() == lines, $sformatf(
        "%s: %0d lines seen, expected %0d", what, seen_lines.size(), lines));
  foreach (seen_lines[i]) begin
    logic [63:0] head = seen_header[i];
    logic [63:0] tail = seen_trailer[i];
    tb_line line = seen_lines[i];
    check(
        head[3:0] == 4'(REC_LINE) && head[7:5] == 3'b000 && head[11:8] == 4'(line.cfg.zone_mask) &&
          head[15:13] == 3'b000 && head[31:16] == 16'(line.cfg.words()) &&
          head[63:32] == 32'(line.number),
        $sformatf("%s: line %0d header 0x%016h", what, line.number, head));
    check(
        tail[15:10] == 6'b0 && tail[19:16] == 4'(coded_mask) &&
          tail[23:20] == 4'(paired_mask) && tail[27:24] == 4'(inverted_mask) &&
          tail[31:28] == 4'b0 && tail[63:32] == 32'(line.number),
        $sformatf(
        "%s: line %0d trailer 0x%016h, expected coded 0x%0h, paired 0x%0h, inverted 0x%0h",
        what,
        line.number,
        tail,
        coded_mask,
        paired_mask,
        inverted_mask
        ));
  end
  clear_seen();
  keep_seen = 1;
endtask

// Shot B of every inverted zone must have acquired exactly the negated
// samples of its shot A, none of them -2048, for the residual bound to hold.
// The pins are read back from the history, which must still hold the line.
function automatic bit invert_negated(tb_line line, output string reason);
  int compared = 0;
  reason = "";
  if (model.history.newest - line.firings[0].t0_cycle > HISTORY_DEPTH - 2048) begin
    reason = "the pin history no longer holds the line";
    return 0;
  end
  foreach (line.firings[j]) begin
    tb_firing shot = line.firings[j];
    if (!shot.inverted) continue;
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int a = ACQ_FIRST; a < SPC * shot.beam_words + ACQ_TAIL; a++) begin
        int value_a, value_b;
        bit flag_a, flag_b;
        model.acquire(line, line.firings[j-1], r, a, value_a, flag_a);
        model.acquire(line, shot, r, a, value_b, flag_b);
        if (value_b != -value_a || value_a == -2048 || value_b == -2048) begin
          reason = $sformatf(
              "zone %0d ring %0d index %0d: shot A %0d, shot B %0d",
              shot.zone,
              r,
              a,
              value_a,
              value_b
          );
          return 0;
        end
        if (value_a != 0) compared++;
      end
    end
  end
  if (compared == 0) reason = "no echo acquired";
  return compared > 0;
endfunction

// ---------------------------------------------------------------------------
// Harmonic band
// ---------------------------------------------------------------------------
// harmonic-band bank of the case file, copied beside the run to be read
task automatic invert_harmonic_bank(output int coef[PHASES][TAPS]);
  string copy = {capture_dir, "/fir_harmonic_band.hex"};
  logic [COEF_W-1:0] words[PHASES*TAPS];
  int status;
  int nonzero = 0;
  foreach (words[i]) words[i] = 'x;
  status = $system($sformatf("cp \"$ALB_ROOT/dv/tests/cases/fir_harmonic_band.hex\" \"%s\"", copy));
  check(status == 0, $sformatf("cannot copy the harmonic-band bank to %s", copy));
  $readmemh(copy, words);
  foreach (coef[p, t]) begin
    logic [COEF_W-1:0] word = words[TAPS*p+t];
    check(!$isunknown(word), $sformatf("harmonic-band bank: phase %0d tap %0d not read", p, t));
    coef[p][t] = int'(sign_extend(longint'(word), COEF_W));
    if (coef[p][t] != 0) nonzero++;
  end
  check(nonzero > PHASES, $sformatf("harmonic-band bank: %0d non-zero taps", nonzero));
endtask

// harmonic echo of one on-sample, peak 1, as the front end draws it
function automatic real invert_harmonic_pulse(real offset);
  real envelope;
  if (offset < -INVERT_PULSE_SPAN || offset > INVERT_PULSE_SPAN) return 0.0;
  envelope = $exp(-(offset / u_front_end.pulse_width) * (offset / u_front_end.pulse_width));
  return envelope * envelope * $cos(4.0 * INVERT_PI * u_front_end.pulse_freq * offset);
endfunction

// envelope of the harmonic echo, peak 1
function automatic real invert_harmonic_envelope(real offset);
  real envelope = $exp(-(offset / u_front_end.pulse_width) * (offset / u_front_end.pulse_width));
  return envelope * envelope;
endfunction

// Largest error of the bank on the harmonic echo against the echo's peak,
// over every phase and 1/16-sample placement of the echo.
function automatic real invert_bank_error(int coef[PHASES][TAPS]);
  real worst = 0.0;
  int  reach = int'(INVERT_PULSE_SPAN) + 4;
  for (int p = 0; p < PHASES; p++) begin
    for (int place = 0; place < 16; place++) begin
      real centre = real'(place) / 16.0;
      for (int n = -reach; n <= reach; n++) begin
        real value = 0.0;
        real error;
        for (int t = 0; t < TAPS; t++)
        value += real'(coef[p][t]) / 32768.0 * invert_harmonic_pulse(real'(n + t - 3) - centre);
        error = invert_abs(value - invert_harmonic_pulse(real'(n) + real'(p) / 16.0 - centre));
        if (error > worst) worst = error;
      end
    end
  end
  return worst;
endfunction

// Distance from the scatterer within which the largest line sample must lie.
// Each ring's echo peaks at the depth, stretched in depth by its slope s <= 1.
// The sample nearest the depth is at most half a sample off, so it carries
// at least `floor_value` of the peak, and a sample at distance d at most
// envelope(d s) plus the errors, so no sample beyond the returned distance can
// be the largest.
function automatic real invert_peak_tolerance(real slope, real error, real residual,
                                              output real floor_value);
  real nearest = invert_harmonic_envelope(0.5) * $cos(2.0 * INVERT_PI * u_front_end.pulse_freq);
  floor_value = nearest - error - residual;
  for (int step = 32; step < 64 * 64; step++) begin
    real distance = real'(step) / 64.0;
    if (invert_harmonic_envelope(distance * slope) + error + residual < floor_value)
      return distance;
  end
  return 64.0;
endfunction

// slope of the arrival against depth, smallest over the rings of the build
function automatic real invert_slope(tb_config cfg, real depth);
  real slope = 1.0;
  for (int r = 0; r < NUM_RINGS; r++) begin
    real rho = $sqrt(real'(cfg.rho_sq[r]) / 256.0);
    real axial = depth / 2.0 - real'(cfg.sag[r]) / 16.0;
    real ring = 0.5 + 0.5 * axial / $sqrt(rho * rho + axial * axial);
    if (ring < slope) slope = ring;
  end
  return slope;
endfunction

// The slope grows with depth, so it is taken at the shallow end of the
// window. The summed line of a still target on rings of full weight is about
// 16 R b times the harmonic echo, 8 R for each shot, so its peak can exceed
// that only by the bank error. The allowance covers the linear residual and
// the roundings of both shots.
task automatic invert_check_harmonic(string what, tb_line line, longint words[], real bank_error,
                                     real spacing);
  real allowance = real'(invert_bound() + NUM_RINGS + 4);
  foreach (scatter_depth[s]) begin
    real depth = scatter_depth[s];
    real scale = 16.0 * real'(NUM_RINGS) * scatter_harm[s];
    real slope = invert_slope(line.cfg, depth - spacing / 2.0);
    real floor_value;
    real tolerance = invert_peak_tolerance(slope, bank_error, allowance / scale, floor_value);
    real ceiling = scale * (1.0 + bank_error) + allowance;
    int low = int'($ceil(depth - spacing / 2.0));
    int high = int'($floor(depth + spacing / 2.0));
    int best = -1;
    longint best_value = -1;
    if (low < 0) low = 0;
    if (high > line.cfg.samples - 1) high = line.cfg.samples - 1;
    for (int k = low; k <= high; k++) begin
      longint magnitude = (words[k] < 0) ? -words[k] : words[k];
      if (magnitude > best_value) begin
        best_value = magnitude;
        best = k;
      end
    end
    check(tolerance < spacing / 4.0, $sformatf(
          "%s: peak tolerance %0.2f samples is no bound (slope %0.3f, bank error %0.4f)",
          what,
          tolerance,
          slope,
          bank_error
          ));
    check(invert_abs(real'(best) - depth) <= tolerance && real'(best_value) >= floor_value * scale &&
          real'(best_value) <= ceiling, $sformatf(
          "%s: line %0d, harmonic of the scatterer at %0.4f peaks at %0d with %0d, expected within %0.2f samples and between %0.0f and %0.0f",
          what,
          line.number,
          depth,
          best,
          best_value,
          tolerance,
          floor_value * scale,
          ceiling
          ));
    $display(
        "tb_top invert_harmonic %s: %s line %0d, scatterer %0.4f, peak at %0d (%0.2f off, tolerance %0.2f), %0d LSB, bounds %0.0f to %0.0f",
        build_name, what, line.number, depth, best, real'(best) - depth, tolerance, best_value,
        floor_value * scale, ceiling);
  end
endtask

// Pair m of an IQ line is centred on depth m D, and the filters are
// symmetric, so the largest |I + jQ| is the pair nearest the scatterer. One
// sample of slack covers what the filter leaves of the image at 4 f0.
task automatic invert_check_envelope(string what, tb_line line, longint words[], real spacing);
  int factor = line.cfg.factor();
  int pairs = line.cfg.samples / factor;
  foreach (scatter_depth[s]) begin
    real depth = scatter_depth[s];
    int low = int'($ceil((depth - spacing / 2.0) / real'(factor)));
    int high = int'($floor((depth + spacing / 2.0) / real'(factor)));
    int best = -1;
    longint best_value = -1;
    if (low < 0) low = 0;
    if (high > pairs - 1) high = pairs - 1;
    for (int m = low; m <= high; m++) begin
      longint power = words[2*m] * words[2*m] + words[2*m+1] * words[2*m+1];
      if (power > best_value) begin
        best_value = power;
        best = m;
      end
    end
    check(invert_abs(real'(best * factor) - depth
          ) <= real'(factor) / 2.0 + 1.0 && best_value >= 1000 * 1000, $sformatf(
          "%s: line %0d, D %0d, envelope of the scatterer at %0.4f peaks at pair %0d (depth %0d, |IQ| %0.0f)",
          what,
          line.number,
          factor,
          depth,
          best,
          best * factor,
          $sqrt(
              real'(best_value)
          )
          ));
  end
endtask

// ---------------------------------------------------------------------------
// Inverted lines of a still linear target
// ---------------------------------------------------------------------------
// Each zone set runs plain and then inverted on the same echoes. The plain
// line shows the target's size, and the inverted line must hold every sample
// between 0 and the bound.
task automatic test_invert_linear();
  int bound = invert_bound();
  longint worst = 0;
  real energy = 0.0;
  longint counted = 0;
  load_banks(1);
  invert_patterns();
  random_deskew();
  scan_table(8, 4, 32, 0);
  invert_pulse(0.15, 3.0);
  for (int set_index = 0; set_index < 5; set_index++) begin
    int zones = (set_index < ZONES) ? set_index + 1 : $urandom_range(ZONES, 1);
    int samples = random_samples(128, 768);
    int mask = invert_random_mask(zones);
    longint plain_peak;
    longint line_worst = 0;
    real line_energy = 0.0;
    int nonzero = 0;
    longint words[];
    string reason;
    string what;
    random_rings();
    invert_zone_fields(samples, mask);
    u_apb.bf_line(samples, mask, 0, invert_dead_time(samples), $urandom_range(12));
    for (int z = 0; z < ZONES; z++) invert_code(z, 0);
    invert_scatterers(40 + $urandom_range(40), 128, samples, 150.0, 0.0);
    what = $sformatf("zones 0x%0h, N %0d", mask, samples);

    // plain
    commit_now();
    clear_seen();
    keep_seen = 1;
    code_lines(1);
    check(seen_lines.size() == 1, $sformatf("%s: %0d plain lines seen", what, seen_lines.size()));
    plain_peak = (seen_lines.size() > 0) ? invert_peak(seen_words[0]) : 0;
    check(plain_peak >= 2000, $sformatf(
          "%s: plain line peaks at %0d LSB, too weak to show the cancellation", what, plain_peak));
    clear_seen();

    // inverted
    for (int z = 0; z < ZONES; z++) invert_code(z, 1);
    commit_now();
    keep_seen = 1;
    code_lines(1);
    check(seen_lines.size() == 1, $sformatf("%s: %0d inverted lines seen", what, seen_lines.size()
          ));
    if (seen_lines.size() == 0) continue;
    check(invert_negated(seen_lines[0], reason), $sformatf(
          "%s: conditions of the residual bound not met, %s", what, reason));
    check(seen_trailer[0][9] == 1'b0, $sformatf(
          "%s: saturation flag set, conditions of the residual bound not met", what));
    check(seen_trailer[0][27:24] == 4'(mask), $sformatf(
          "%s: trailer 0x%016h without the inverted mask", what, seen_trailer[0]));
    words = seen_words[0];
    foreach (words[k]) begin
      longint value = words[k];
      check(value >= 0 && value <= bound, $sformatf(
            "%s: line %0d sample %0d is %0d, outside 0 .. %0d",
            what,
            seen_lines[0].number,
            k,
            value,
            bound
            ));
      if (value != 0) nonzero++;
      if (value > line_worst) line_worst = value;
      if (-value > line_worst) line_worst = -value;
      line_energy += real'(value) * real'(value);
    end
    $display(
        "tb_top invert_linear %s: %s, plain peak %0d LSB, inverted residual max %0d LSB (%0.1f dBFS), %0d of %0d samples non-zero, RMS %0.1f dBFS",
        build_name, what, plain_peak, line_worst, invert_dbfs(real'(line_worst)), nonzero, samples,
        invert_dbfs($sqrt(line_energy / real'(samples))));
    if (line_worst > worst) worst = line_worst;
    energy += line_energy;
    counted += samples;
    clear_seen();
  end
  $display("tb_top invert_linear %s: residual max %0d LSB against the bound %0d, RMS %0.1f dBFS",
           build_name, worst, bound, invert_dbfs($sqrt(energy / real'((counted > 0) ? counted : 1))
           ));
endtask

// ---------------------------------------------------------------------------
// Harmonic target
// ---------------------------------------------------------------------------
task automatic test_invert_harmonic();
  int coef[PHASES][TAPS];
  real bank_error;
  int spacing = 128;
  int samples = 768;
  invert_pulse(INVERT_F0, INVERT_WIDTH);
  invert_harmonic_bank(coef);
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  bank_error = invert_bank_error(coef);
  $display("tb_top invert_harmonic %s: harmonic-band bank error %0.1f dB of the echo peak",
           build_name, 20.0 * $log10(bank_error));
  invert_single_pattern(1);
  gentle_rings(0);
  random_deskew();
  scan_table(8, 4, 32, 0);
  for (int set_index = 0; set_index < 3; set_index++) begin
    int zones = (set_index == 0) ? 1 : (set_index == 1) ? 3 : ZONES;
    int mask = invert_random_mask(zones);
    int starts[ZONES] = '{0, 224, 416, 608};
    int blends[ZONES] = '{0, 32, 64, 24};
    int j = 0;
    string what = $sformatf("zones 0x%0h", mask);

    // every zone plays pattern 1 from behind its acquisition
    for (int z = 0; z < ZONES; z++) begin
      int delays[MAX_RINGS];
      foreach (delays[r]) delays[r] = $urandom_range(160);
      if (mask[z]) begin
        u_apb.bf_zone(z, delays, 1, starts[j], blends[j], 200 + $urandom_range(200));
        j++;
      end
      invert_code(z, 1);
    end
    u_apb.bf_line(samples, mask, 0, invert_dead_time(samples), 0);
    invert_scatterers(224, spacing, samples, 500.0, 250.0);
    commit_now();
    clear_seen();
    keep_seen = 1;
    code_lines(2);
    check(seen_lines.size() == 2, $sformatf("%s: %0d lines seen", what, seen_lines.size()));
    foreach (seen_lines[i]) begin
      check(seen_trailer[i][9] == 1'b0, $sformatf("%s: saturation flag set", what));
      invert_check_harmonic(what, seen_lines[i], seen_words[i], bank_error, real'(spacing));
    end
    clear_seen();
  end
endtask

// ---------------------------------------------------------------------------
// Inverted zones among plain, coded and paired zones
// ---------------------------------------------------------------------------
// Sets 0 to 3 give each zone another of the four transmits, with the inverted
// zone first, in the middle and last, and sets 4 and 5 fire every zone twice.
task automatic test_invert_mixed();
  load_banks(1);
  invert_patterns();
  random_deskew();
  scan_table(8, 4, 32, 0);
  for (int set_index = 0; set_index < 6; set_index++) begin
    int kinds[ZONES];
    int samples = random_samples(256, 512);
    int coded_mask = 0;
    int paired_mask = 0;
    int inverted_mask = 0;
    int expected_firings;
    int lines_before = lines_checked;
    string what;
    if (set_index < ZONES) begin
      int others[ZONES] = '{KIND_PLAIN, KIND_CODED, KIND_PAIRED, KIND_PLAIN};
      int next = 0;
      invert_shuffle(others, 3);
      for (int z = 0; z < ZONES; z++) begin
        if (z == set_index) kinds[z] = KIND_INVERTED;
        else begin
          kinds[z] = others[next];
          next++;
        end
      end
    end else begin
      kinds[0] = KIND_INVERTED;
      kinds[1] = KIND_PAIRED;
      for (int z = 2; z < ZONES; z++) kinds[z] = $urandom_range(1) ? KIND_INVERTED : KIND_PAIRED;
      invert_shuffle(kinds, ZONES);
    end
    random_rings();
    invert_zone_fields(samples, 4'b1111);
    for (int z = 0; z < ZONES; z++) begin
      invert_kind(z, kinds[z]);
      if (kinds[z] == KIND_CODED || kinds[z] == KIND_PAIRED) coded_mask |= 1 << z;
      if (kinds[z] == KIND_PAIRED) paired_mask |= 1 << z;
      if (kinds[z] == KIND_INVERTED) inverted_mask |= 1 << z;
    end
    expected_firings = invert_firings(kinds, 4'b1111);
    u_apb.bf_line(samples, 4'b1111, 0, $urandom_range(8), $urandom_range(12));
    commit_now();
    what = $sformatf("set %0d, kinds %0d %0d %0d %0d", set_index, kinds[0], kinds[1], kinds[2],
                     kinds[3]);
    if (set_index % 3 == 2) source_random();
    else begin
      invert_pulse(0.15, 3.0);
      u_front_end.noise = 2.0;
      invert_scatterers(24 + $urandom_range(24), 48 + $urandom_range(48), samples, 150.0, 80.0);
    end
    u_sink.ready_percent = 40 + $urandom_range(60);
    clear_seen();
    keep_seen = 1;
    code_lines(2);
    u_sink.ready_percent = 100;
    foreach (seen_lines[i])
    check(seen_lines[i].firings.size() == expected_firings, $sformatf(
          "%s: model fires %0d times, expected %0d",
          what,
          seen_lines[i].firings.size(),
          expected_firings
          ));
    invert_check_records(what, coded_mask, paired_mask, inverted_mask, 2);
    check(lines_checked - lines_before == 2, $sformatf(
          "%s: %0d line records checked", what, lines_checked - lines_before));
  end
  clear_seen();
endtask

// ---------------------------------------------------------------------------
// IQ at the harmonic
// ---------------------------------------------------------------------------
// Each factor runs a line of inverted zones, whose envelope must peak at the
// scatterers, and a line that mixes inverted and plain zones.
task automatic test_invert_iq();
  int harmonic[PHASES][TAPS];
  int plain[PHASES][TAPS];
  int nco = int'($floor(2.0 * INVERT_F0 * 65536.0 + 0.5));
  int spacing = 128;
  int samples = 640;
  invert_pulse(INVERT_F0, INVERT_WIDTH);
  invert_harmonic_bank(harmonic);
  sinc_bank(plain, 0.9);
  invert_single_pattern(1);
  gentle_rings(0);
  random_deskew();
  scan_table(8, 4, 32, 0);
  invert_scatterers(160, spacing, samples, 500.0, 250.0);
  for (int decim = DECIM_2; decim <= DECIM_8; decim++) begin
    for (int mixed = 0; mixed < 2; mixed++) begin
      int mask = mixed ? 4'b1111 : 4'b0011;
      int starts[ZONES] = '{0, 160, 320, 480};
      int blends[ZONES] = '{0, 48, 32, 64};
      int inverted_mask = mixed ? 0 : mask;
      string what;

      // the mixed line has the case of zone 0 inverted and zone 1 plain
      if (mixed) begin
        inverted_mask = 4'b0001 | ($urandom_range(3) << 2);
      end
      for (int z = 0; z < ZONES; z++) begin
        int delays[MAX_RINGS];
        foreach (delays[r]) delays[r] = $urandom_range(160);
        u_apb.bf_zone(z, delays, 1, starts[z], blends[z], 200 + $urandom_range(200));
        if (inverted_mask[z]) u_apb.bf_load_fd(z, harmonic);
        else u_apb.bf_load_fd(z, plain);
        invert_code(z, inverted_mask[z]);
      end
      u_apb.bf_line(samples, mask, 0, invert_dead_time(samples), 0, MODE_IQ, decim, nco);
      commit_now();
      what = $sformatf("D %0d, zones 0x%0h, inverted 0x%0h", 2 << decim, mask, inverted_mask);
      clear_seen();
      keep_seen = 1;
      code_lines(2);
      foreach (seen_lines[i])
      if (!mixed) invert_check_envelope(what, seen_lines[i], seen_words[i], real'(spacing));
      invert_check_records(what, 0, 0, inverted_mask, 2);
    end
  end
  clear_seen();
endtask

// ---------------------------------------------------------------------------
// Commit checks of INVERT
// ---------------------------------------------------------------------------
// one commit on a zone, then a line whose trailer shows the active masks
task automatic invert_commit_case(
    string what, bit refused, logic [31:0] code, int zone, int coded_mask, int paired_mask,
    int inverted_mask, logic [31:0] word_a = 32'h5555_5555, logic [31:0] word_b = 32'hFFFF_FFFF);
  clear_seen();
  keep_seen = 1;
  code_commit_case(what, refused, code, word_a, word_b, zone);
  invert_check_records(what, coded_mask, paired_mask, inverted_mask, 1);
  clear_seen();
endtask

task automatic test_invert_refusals();
  logic [31:0] plus = 32'h5555_5555;
  logic [31:0] minus = 32'hFFFF_FFFF;
  logic [31:0] reserved = 32'hAAAA_AAAA;
  load_banks(1);
  invert_patterns();
  random_rings();
  random_deskew();
  scan_table(8, 4, 32, 0);
  source_random();
  coded_zone_fields(0, 0, 0);
  coded_zone_fields(2, 64, 16);
  u_apb.bf_line(128, 4'b0101, 0, 0, 0);
  for (int z = 0; z < ZONES; z++) invert_code(z, 0);
  u_apb.bf_code_raw(2, u_apb.code_word(0, 0, 0, 0, 0, 1), 32'h0, 32'h0);
  commit_now();
  clear_seen();
  keep_seen = 1;
  code_lines(1);
  invert_check_records("zone 2 inverted", 0, 0, 4'b0100, 1);

  // INVERT with CODED is refused and leaves zone 2 inverted
  invert_commit_case("INVERT with CODED", 1, u_apb.code_word(1, 0, 5, 3, 1, 1), 2, 0, 0, 4'b0100);
  invert_commit_case("INVERT with CODED and PAIR", 1, u_apb.code_word(1, 1, 8, 4, 2, 1), 2, 0, 0,
                     4'b0100, plus, minus);
  invert_commit_case("INVERT with CODED and n = 0", 1, u_apb.code_word(1, 1, 0, 4, 2, 1), 2, 0, 0,
                     4'b0100);

  // a valid commit applies
  invert_commit_case("coded pair after the refusals", 0, u_apb.code_word(1, 1, 8, 4, 2, 0), 2,
                     4'b0100, 4'b0100, 0, plus, minus);
  invert_commit_case("INVERT with CODED and PAIR on the pair", 1, u_apb.code_word(1, 1, 8, 4, 2, 1),
                     2, 4'b0100, 4'b0100, 0, plus, minus);

  // the chip fields of an uncoded zone are ignored
  invert_commit_case("INVERT with PAIR alone", 0, u_apb.code_word(0, 1, 8, 4, 2, 1), 2, 0, 0,
                     4'b0100, plus, minus);
  invert_commit_case("INVERT with n = 0 and L = 0", 0, u_apb.code_word(0, 0, 0, 0, 0, 1), 2, 0, 0,
                     4'b0100, reserved, reserved);
  invert_commit_case("INVERT with n = 31, L = 31 and code 10", 0, u_apb.code_word(
                     0, 1, 31, 31, 15, 1), 2, 0, 0, 4'b0100, reserved, reserved);
  invert_commit_case("INVERT with n = 17 and L = 17", 0, u_apb.code_word(0, 0, 17, 17, 3, 1), 2, 0,
                     0, 4'b0100, plus ^ 32'h3, reserved);

  // only fired zones are checked
  invert_commit_case("INVERT with CODED on a zone not fired", 0, u_apb.code_word(1, 1, 8, 4, 2, 1),
                     1, 0, 0, 4'b0100, plus, minus);
  invert_commit_case("INVERT with CODED on zone 0", 1, u_apb.code_word(1, 0, 4, 4, 2, 1), 0, 0, 0,
                     4'b0100);
  invert_commit_case("zone 0 inverted as well", 0, u_apb.code_word(0, 0, 4, 4, 2, 1), 0, 0, 0,
                     4'b0101);

  // a zone-order fault beside INVERT with CODED shows both causes
  u_apb.write(REG_ERROR, 32'(1 << ERR_CONFIG));
  u_apb.bf_code_raw(2, u_apb.code_word(1, 0, 3, 3, 1, 1), plus, plus);
  u_apb.bf_zone(2, u_apb.shadow.tx_delay[2], u_apb.shadow.pattern[2], 0, 16, 0);
  check(u_apb.shadow.causes(NUM_RINGS) == (32'(1 << CAUSE_CODE) | 32'(1 << CAUSE_ZONE_ORDER)),
        $sformatf(
        "model causes 0x%0h of INVERT with CODED and a zone-order fault",
        u_apb.shadow.causes(
            NUM_RINGS
        )
        ));
  commit_now();
  u_apb.read_check(REG_CONFIG_CAUSE, 32'(1 << CAUSE_CODE) | 32'(1 << CAUSE_ZONE_ORDER));
  u_apb.read_check(REG_ERROR, 32'(1 << ERR_CONFIG), 32'(1 << ERR_CONFIG));
  clear_seen();
  keep_seen = 1;
  code_lines(1);
  invert_check_records("after the double refusal", 0, 0, 4'b0101, 1);
  clear_seen();
endtask

// ---------------------------------------------------------------------------
// Inverted zones without a code
// ---------------------------------------------------------------------------
// An inverted zone alone, after a coded pair line and beside a coded pair in
// one line. Pattern 7 holds the reserved code.
task automatic test_invert_alone();
  int zone = $urandom_range(ZONES - 1, 1);
  int code_a[CHIPS_MAX], code_b[CHIPS_MAX];
  int chip_len = $urandom_range(CHIP_LEN_MAX, 1);
  int delays[MAX_RINGS];
  load_banks(1);
  invert_patterns();
  random_rings();
  random_deskew();
  scan_table(8, 4, 32, 0);
  invert_pulse(0.15, 3.0);
  u_front_end.noise = 2.0;
  invert_scatterers(30, 60, 256, 150.0, 60.0);
  for (int z = 0; z < ZONES; z++) clear_code(z);
  foreach (delays[r]) delays[r] = $urandom_range(160);

  // zone 0 alone, START and BLEND at their reset values
  u_apb.bf_zone(0, delays, PATTERNS - 1, 0, 0, $urandom_range(400));
  invert_code(0, 1);
  u_apb.bf_line(256, 4'b0001, 0, $urandom_range(8), $urandom_range(12));
  commit_now();
  clear_seen();
  keep_seen = 1;
  code_lines(2);
  foreach (seen_lines[i])
    check(seen_lines[i].firings.size() == 2, $sformatf(
          "zone 0 alone: model fires %0d times", seen_lines[i].firings.size()));
  invert_check_records("zone 0 inverted alone", 0, 0, 4'b0001, 2);

  // a later zone alone with its crossfade fields set, PAIR and code B present
  u_apb.bf_zone(zone, delays, PATTERNS - 1, $urandom_range(200, 40), $urandom_range(60, 8),
                $urandom_range(400));
  golay_pair(8, code_a, code_b);
  u_apb.bf_code_raw(zone, u_apb.code_word(0, 1, 8, chip_len, 3, 1), 32'h5555_5555, 32'hFFFF_FFFF);
  u_apb.bf_line(256, 1 << zone, 0, $urandom_range(8), $urandom_range(12));
  commit_now();
  code_lines(2);
  invert_check_records($sformatf("zone %0d inverted alone with PAIR", zone), 0, 0, 1 << zone, 2);

  // a coded pair line, then the same zone inverted
  set_code(zone, 1, 8, chip_len, 3, code_a, code_b);
  commit_now();
  code_lines(1);
  invert_check_records($sformatf("zone %0d coded pair", zone), 1 << zone, 1 << zone, 0, 1);
  u_apb.bf_code_raw(zone, u_apb.code_word(0, 1, 8, chip_len, 3, 1), invert_chip_word(code_a),
                    invert_chip_word(code_b));
  commit_now();
  code_lines(1);
  invert_check_records($sformatf("zone %0d inverted after its pair", zone), 0, 0, 1 << zone, 1);

  // a coded pair and an inverted zone in one line, in both orders
  for (int order = 0; order < 2; order++) begin
    int pair_zone = order ? zone : 0;
    int inverted_zone = order ? 0 : zone;
    u_apb.bf_zone(0, delays, PATTERNS - 1, 0, 0, $urandom_range(400));
    set_code(pair_zone, 1, 8, chip_len, 3, code_a, code_b);
    invert_code(inverted_zone, 1);
    u_apb.bf_line(256, 1 | (1 << zone), 0, $urandom_range(8), $urandom_range(12));
    commit_now();
    code_lines(2);
    invert_check_records($sformatf("pair on zone %0d, inverted zone %0d", pair_zone, inverted_zone),
                         1 << pair_zone, 1 << pair_zone, 1 << inverted_zone, 2);
  end
  clear_seen();
endtask

// ---------------------------------------------------------------------------
// Reset, stalls and random lines
// ---------------------------------------------------------------------------
// reset while shot B of an inverted line runs and the stream holds a record
task automatic test_reset_invert_shot_b();
  longint reset_cycle;
  tb_firing shot;
  logic [31:0] code_fields = 32'h0F01_F1F7;
  logic [31:0] first_value = $urandom | 32'(1 << CODE_INVERT);
  int zone;
  base_setup(512, 1);
  invert_patterns();
  for (zone = 0; !scan.active.zone_mask[zone]; zone++);
  for (int z = 0; z < ZONES; z++) begin
    coded_zone_fields(z, u_apb.shadow.start_depth[z], u_apb.shadow.blend_len[z]);
    invert_code(z, 1);
  end
  commit_now();
  source_random();
  u_sink.stopped = 1;
  set_scan(1);
  run_lines(2, 3);
  shot = scan.last_fired.firings[$];
  check(shot.shot_b && shot.inverted, "last firing of the line is no inverted shot B");

  // half the resets fall while shot B transmits
  if ($urandom_range(1))
    reset_cycle = shot.t0_cycle + longint'($urandom_range(
        (u_apb.shadow.tx_delay[zone][0] + 64) / SPC, 1
    ));
  else
    reset_cycle = shot.t0_cycle + longint'($urandom_range(
        shot.last_word_cycle - shot.t0_cycle - 2, 2
    ));
  while (cycle < reset_cycle) @(posedge clk);
  check(scan.in_flight(cycle), "no line in flight at the reset");
  check(tvalid === 1'b1 && tready === 1'b0, $sformatf(
        "stream not stalled at the reset (tvalid %b, tready %b)", tvalid, tready));
  apply_reset(3 + $urandom_range(6));

  // setup phase in the first cycle after the release
  u_apb.write(TBL_ZONE + ZONE_CODE, first_value);
  check(u_apb.last_setup_cycle == scan.reset_cycle + 1 && !u_apb.last_aborted, $sformatf(
        "first access after reset: setup edge %0d, reset released after edge %0d",
        u_apb.last_setup_cycle,
        scan.reset_cycle
        ));
  u_apb.read_check(TBL_ZONE + ZONE_CODE, first_value & code_fields);
  u_apb.write(TBL_ZONE + ZONE_CODE, 32'h0);
  for (int z = 0; z < ZONES; z++)
    u_apb.read_check(TBL_ZONE + 16'(ZONE_STRIDE * z) + ZONE_CODE, 32'h0);
  u_apb.read_check(REG_BUILD, 32'(SPEC_VERSION) << 16, 32'h00FF_0000);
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

  // inverted lines run normally again
  u_encoder.move_to(u_encoder.position & ~longint'(3), 4);
  u_encoder.hold(40);
  preset_count(u_encoder.position);
  base_setup(128, 2);
  for (int z = 0; z < ZONES; z++) begin
    coded_zone_fields(z, u_apb.shadow.start_depth[z], u_apb.shadow.blend_len[z]);
    invert_code(z, 1);
  end
  commit_now();
  clear_seen();
  keep_seen = 1;
  code_lines(2);
  invert_check_records("inverted lines after the reset", 0, 0, scan.active.zone_mask, 2);
  clear_seen();
endtask

// With N = 512 a record is 147 beats, so thirteen records fit and the
// fourteenth inverted line drops.
task automatic test_invert_stall_drop();
  int drops = 0;
  int fired, dropped, overranged, refused;
  logic [31:0] error;
  base_setup(512, 1);
  for (int z = 0; z < ZONES; z++) invert_code(z, 1);
  commit_now();
  source_random();
  u_sink.stopped = 1;
  set_scan(1);
  run_lines(14, 3);
  while (cycle <= scan.last_fired.done_cycle + 20) @(posedge clk);
  #1;
  foreach (expected_lines[i]) if (expected_lines[i].dropped) drops++;
  check(
      drops == 1 && !expected_lines[expected_lines.size()-1].drop_unsure && expected_lines[expected_lines.size()-1].dropped,
      $sformatf("stall set-up gives %0d drops, intended the last line alone", drops));
  u_apb.read(REG_ERROR, error);
  check(error[ERR_DROPPED] == 1'b1, $sformatf("ERROR 0x%08h without DROPPED", error));
  u_apb.read_check(REG_CNT_DROPPED, 32'd1);
  u_sink.stopped = 0;
  wait_records();
  check(drops_checked == 1, $sformatf("%0d drop records, expected 1", drops_checked));

  // more inverted lines behind random stalls
  u_sink.ready_percent = 25 + $urandom_range(40);
  for (int burst = 0; burst < 2; burst++) begin
    u_sink.stall($urandom_range(1500));
    run_lines(2, 3);
  end
  wait_records();
  set_scan(0);
  u_sink.ready_percent = 100;
  u_apb.bf_status(fired, dropped, overranged, refused);
  check(dropped == drops_checked, $sformatf(
        "CNT_DROPPED %0d, %0d drop records", dropped, drops_checked));
endtask

task automatic test_invert_random();
  int sets = 6;
  bit stop = 0;
  void'($value$plusargs("invert_sets=%d", sets));
  u_apb.idle_max = 3;
  for (int i = 0; i < sets; i++) begin
    int samples = random_samples(64, ($urandom_range(3) == 0) ? 1024 : 384);
    int mode = (i % 3 == 2) ? MODE_IQ : MODE_RF;
    int nco = $urandom_range(
        1
    ) ? int'($floor(
        2.0 * INVERT_F0 * 65536.0 + 0.5
    )) : $urandom_range(
        16'hFFFF
    );
    int inverted = 0;
    base_setup(samples, $urandom_range(ZONES, 1), 32, 4, 0, mode, $urandom_range(DECIM_8), nco);
    invert_patterns();
    for (int z = 0; z < ZONES; z++) begin
      int pick = $urandom_range(5);
      int kind = (pick < 2) ? KIND_INVERTED : (pick == 2) ? KIND_PLAIN : (pick == 3) ? KIND_CODED :
          KIND_PAIRED;
      if (scan.active.zone_mask[z] && kind == KIND_INVERTED) inverted++;
      invert_kind(z, kind);
    end
    if (inverted == 0)
      for (int z = 0; z < ZONES; z++) if (scan.active.zone_mask[z]) invert_code(z, 1);
    commit_now();
    if ($urandom_range(2) == 0) source_random();
    else begin
      invert_pulse($urandom_range(1) ? INVERT_F0 : 0.15, 3.0 + real'($urandom_range(3)));
      u_front_end.noise = real'($urandom_range(4));
      clear_scatterers();
      for (int s = 0; s < 3; s++)
      add_scatterer(real'(16 + $urandom_range(samples - 32)) + real'($urandom_range(15)) / 16.0,
                    real'(100 + $urandom_range(200)), real'($urandom_range(150)),
                    real'($urandom_range(4)) / 2.0 - 1.0);
      shot_motion = real'($urandom_range(2)) / 4.0;
    end
    u_sink.ready_percent = 30 + $urandom_range(70);
    stop = 0;
    set_scan(1);
    fork
      apb_traffic(stop);
      begin
        run_lines(2, 4, 0, 3);
        u_sink.stall($urandom_range(1500));
        run_lines(2, 4, 0, 3);
        stop = 1;
      end
    join
    wait_records();
    set_scan(0);
  end
  echo_transmit = 0;
  u_sink.ready_percent = 100;
  u_apb.idle_max = 0;
  check(lines_checked + drops_checked >= 4 * sets, $sformatf(
        "%0d records checked for %0d inverted sets", lines_checked + drops_checked, sets));
endtask

// ---------------------------------------------------------------------------
// End of test
// ---------------------------------------------------------------------------
task automatic final_counters();
  logic [31:0] data;
  u_apb.idle_max = 0;
  u_apb.read_check(REG_CNT_FIRED, 32'(scan.count_fired));
  u_apb.read_check(REG_LINE_NUMBER, 32'(scan.line_number));
  u_apb.read_check(REG_CNT_REFUSED, 32'(scan.count_refused));
  u_apb.read_check(REG_CNT_DROPPED, 32'(drops_since_reset));
  u_apb.read_check(REG_CNT_ILLEGAL, 32'(scan.count_illegal));
  if (unsure_drops == 0 && drops_since_reset == 0)
    u_apb.read_check(REG_CNT_OVERRANGE, 32'(overrange_lines));
endtask

// ---------------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------------
// Each test runs in a process of its own, because one dispatcher task made
// the compiled model too large to build in reasonable time.
`define TB_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      seed_process(3); \
      CALL; \
      test_finished = 1; \
    end \
  end

`TB_TEST("regs", test_regs())
`TB_TEST("apb_waits", test_apb_waits())
`TB_TEST("rf_single_zone", test_rf_single_zone())
`TB_TEST("multi_zone", test_multi_zone())
`TB_TEST("stall_traffic", test_stall_traffic())
`TB_TEST("long_stall_drop", test_long_stall_drop())
`TB_TEST("corner_word_boundary", test_corner_word_boundary())
`TB_TEST("corner_join_mid_word", test_corner_join_mid_word())
`TB_TEST("corner_crossfade_end", test_corner_crossfade_end())
`TB_TEST("corner_reversal", test_corner_reversal())
`TB_TEST("reset_mid_line", test_reset_mid_line())
`TB_TEST("dr1_zone_origin", test_dr1_zone_origin())
`TB_TEST("dr2_stale_buffer", test_dr2_stale_buffer())
`TB_TEST("dr4_centre_ring", test_dr4_centre_ring())
`TB_TEST("dr6_disable_commit", test_dr6_disable_commit())
`TB_TEST("dr11_full_line", test_dr11_full_line())
`TB_TEST("line_rate", test_line_rate())
`TB_TEST("dr14_grid_geometry", test_dr14_grid_geometry())
`TB_TEST("dither_commit", test_dither_commit())
`TB_TEST("reversal_commit", test_reversal_commit())
`TB_TEST("latency_constant", test_latency_constant(60))
`TB_TEST("latency_long", test_latency_constant(10000))
`TB_TEST("accuracy", test_accuracy())
`TB_TEST("acq_timing", test_acq_timing())
`TB_TEST("encoder_errors", test_encoder_errors())
`TB_TEST("tp_ramp", test_tp_ramp())
`TB_TEST("delay_range_sat", test_delay_range_sat())
`TB_TEST("iq_lines", test_iq_lines())
`TB_TEST("iq_rf_switch", test_iq_rf_switch())
`TB_TEST("fifo_refusal", test_fifo_refusal())
`TB_TEST("coded_zones", test_coded_zones())
`TB_TEST("golay_pairs", test_golay_pairs())
`TB_TEST("coded_longest", test_coded_longest())
`TB_TEST("dr29_pair_end", test_dr29_pair_end())
`TB_TEST("dr30_pair_weight", test_dr30_pair_weight())
`TB_TEST("dr33_record_masks", test_dr33_record_masks())
`TB_TEST("coded_commit", test_coded_commit())
`TB_TEST("pair_stall_drop", test_pair_stall_drop())
`TB_TEST("reset_shot_b", test_reset_shot_b())
`TB_TEST("code_refusals", test_code_refusals())
`TB_TEST("coded_random", test_coded_random())
`TB_TEST("invert_linear", test_invert_linear())
`TB_TEST("invert_harmonic", test_invert_harmonic())
`TB_TEST("invert_mixed", test_invert_mixed())
`TB_TEST("invert_iq", test_invert_iq())
`TB_TEST("invert_refusals", test_invert_refusals())
`TB_TEST("invert_alone", test_invert_alone())
`TB_TEST("reset_invert_shot_b", test_reset_invert_shot_b())
`TB_TEST("invert_stall_drop", test_invert_stall_drop())
`TB_TEST("invert_random", test_invert_random())

function automatic bit known_test(string name);
  string names[] = '{
      "regs",
      "apb_waits",
      "rf_single_zone",
      "multi_zone",
      "stall_traffic",
      "long_stall_drop",
      "corner_word_boundary",
      "corner_join_mid_word",
      "corner_crossfade_end",
      "corner_reversal",
      "reset_mid_line",
      "dr1_zone_origin",
      "dr2_stale_buffer",
      "dr4_centre_ring",
      "dr6_disable_commit",
      "dr11_full_line",
      "line_rate",
      "dr14_grid_geometry",
      "dither_commit",
      "reversal_commit",
      "latency_constant",
      "latency_long",
      "accuracy",
      "acq_timing",
      "encoder_errors",
      "tp_ramp",
      "delay_range_sat",
      "iq_lines",
      "iq_rf_switch",
      "fifo_refusal",
      "coded_zones",
      "golay_pairs",
      "coded_longest",
      "dr29_pair_end",
      "dr30_pair_weight",
      "dr33_record_masks",
      "coded_commit",
      "pair_stall_drop",
      "reset_shot_b",
      "code_refusals",
      "coded_random",
      "invert_linear",
      "invert_harmonic",
      "invert_mixed",
      "invert_iq",
      "invert_refusals",
      "invert_alone",
      "reset_invert_shot_b",
      "invert_stall_drop",
      "invert_random"
  };
  foreach (names[i]) if (names[i] == name) return 1;
  return known_figure_test(name) || known_coded_test(name);
endfunction

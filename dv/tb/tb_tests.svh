// =============================================================================
// tb_tests.svh : top-level test bodies of tb_top
// =============================================================================

// ---------------------------------------------------------------------------
// Shared steps
// ---------------------------------------------------------------------------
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
  keep_seen = 0;
endfunction

// spaced scatterers, clear of each other's pulses
task automatic place_scatterers(int samples, int count, real amplitude);
  scatter_depth.delete();
  scatter_amp.delete();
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

task automatic test_reset_mid_line();
  logic [31:0] data;
  base_setup(512, 2);
  source_random();
  u_sink.stopped = 1;
  set_scan(1);
  run_lines(1, 3);
  while (cycle < scan.last_fired.firings[0].last_word_cycle - 20) @(posedge clk);

  // encoder rests on a multiple of four, so its pins read 00 after reset
  apply_reset(3 + $urandom_range(5));
  u_apb.read_check(REG_ID, ID_VALUE);
  u_apb.read_check(REG_LINE_SAMPLES, 32'd1024);
  u_apb.read_check(REG_CNT_FIRED, 32'd0);
  u_sink.stopped = 0;
  repeat (50) @(posedge clk);
  #1;
  check(u_sink.records.size() == 0 && u_sink.partial.size() == 0,
        "stream activity after reset with no line fired");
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
      "tb_top line_rate %s: %0d crossings, %0d fired, %0d refused, %0d dropped, shortest fired interval %0d cycles, line in flight %0d cycles",
      build_name, lines, fired, refused, dropped, best, busy);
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
  int mask;
  int coef[PHASES][TAPS];
  real freqs[] = '{0.03, 0.1, 0.17, 0.23, 0.3};
  sinc_bank(coef, 0.97);
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  load_patterns();
  gentle_rings(0);
  for (int r = 0; r < NUM_RINGS; r++) begin
    u_apb.bf_deskew(r, 0);
    u_front_end.latency[r] = 0;
  end
  quiet_zone(0, 0, 0, 100, 0);
  u_apb.bf_line(256, 1, 0, 0, 0);
  scan_table(8, 4, 16, 0);
  commit_now();
  u_front_end.random_data = 0;
  u_front_end.tone_amplitude = 2040.0;
  capture_on = 1;
  foreach (freqs[f]) begin
    u_front_end.tone_freq = freqs[f];
    for (int r = 0; r < NUM_RINGS; r++) u_front_end.tone_phase[r] = 0.7 * r;
    set_scan(1);
    run_lines(1, 4);
    wait_records();
    set_scan(0);
  end
  capture_on = 0;
  u_front_end.tone_amplitude = 0.0;
endtask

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
  check(u_apb.last_wait == 0, $sformatf(
        "STATUS read %0d cycles after reset took %0d wait states",
        u_apb.last_done_cycle - scan.reset_cycle,
        u_apb.last_wait
        ));
  u_apb.write(REG_LINE_NCO, 32'h0000_1234);
  check(u_apb.last_wait == 0, $sformatf(
        "shadow register write during the scan clear took %0d wait states", u_apb.last_wait));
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
  check(u_apb.last_wait == 1, $sformatf(
        "scan-table read after the clear took %0d wait states", u_apb.last_wait));

  // reset values
  u_apb.read_check(REG_ID, ID_VALUE);
  u_apb.read_check(REG_BUILD, 32'(NUM_RINGS) | (32'(SPC) << 4) | (32'(BLOCK_VERSION) << 16));
  u_apb.read_check(REG_LINE_SAMPLES, 32'd1024);
  u_apb.read_check(REG_LINE_ZONE_MASK, 32'h1);
  u_apb.read_check(REG_ENC_REVERSE, 32'h1);
  u_apb.read_check(REG_LINE_NCO, 32'h0000_1234);

  // access errors
  u_apb.write(REG_ID, 32'h1234_5678, 4'hF, 1);
  u_apb.read_check(REG_ID, ID_VALUE);
  u_apb.write(16'h0FFC, 32'h1, 4'hF, 1);
  u_apb.read(16'h0FFC, data, 1);
  u_apb.write(REG_DESKEW + 16'(4 * NUM_RINGS), 32'h1, 4'hF, 1);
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
// IQ mode
// ---------------------------------------------------------------------------
task automatic test_iq_lines();
  int lines_before = lines_checked;
  int expected_lines_total = 0;
  longint peak = 0;
  keep_seen = 1;
  for (int decim = DECIM_2; decim <= DECIM_8; decim++) begin
    for (int zones = 1; zones <= 3; zones += 2) begin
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
      CALL; \
      test_finished = 1; \
    end \
  end

`TB_TEST("regs", test_regs())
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

function automatic bit known_test(string name);
  string names[] = '{
      "regs",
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
      "fifo_refusal"
  };
  foreach (names[i]) if (names[i] == name) return 1;
  return 0;
endfunction

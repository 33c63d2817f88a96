// =============================================================================
// tb_tests_sta_scan.svh : STA lines against the scan sequencer
// =============================================================================

// ---------------------------------------------------------------------------
// Counts and bits of the specification
// ---------------------------------------------------------------------------
localparam int STA_SCAN_FIRST_T0     = 7;
localparam int STA_SCAN_APPLIED     = 2;
localparam int STA_SCAN_IN_FLIGHT   = 4;
localparam int STA_SCAN_BIT_ARMED   = 4;
localparam int STA_SCAN_BIT_REVERSE = 5;
localparam int STA_SCAN_MARGIN      = 40;

// with a commit armed this long before line done, its check has ended
localparam int STA_SCAN_CHECK_SPAN = 1100;

// cycles from the start of one firing of an STA line to the start of the next
function automatic longint sta_scan_firing(tb_config cfg);
  int zone = linedone_last_zone(cfg.zone_mask);
  int fixed = (BUILD == BUILD_LARGE) ? 101 : 172;
  return longint'(cfg.samples / SPC + cfg.rx_origin[zone] / SPC + fixed + cfg.dead_time);
endfunction

function automatic int sta_scan_rings(tb_config cfg);
  return $countones(cfg.sta_mask & ((1 << NUM_RINGS) - 1));
endfunction

// C_T0 of firing i of an STA line decided in cycle `decision`
function automatic longint sta_scan_t0(tb_config cfg, longint decision, int i);
  return decision + STA_SCAN_FIRST_T0 + longint'(i) * sta_scan_firing(cfg);
endfunction

function automatic longint sta_scan_done(tb_config cfg, longint decision);
  longint last_t0 = sta_scan_t0(cfg, decision, sta_scan_rings(cfg) - 1);
  return linedone_cycle(cfg, linedone_last_zone(cfg.zone_mask), last_t0);
endfunction

// firings of an uncoded line, zoned or STA
function automatic int sta_scan_firings(tb_config cfg);
  return cfg.sta ? sta_scan_rings(cfg) : $countones(cfg.zone_mask);
endfunction

// ---------------------------------------------------------------------------
// Encoder steps
// ---------------------------------------------------------------------------
// One step sampled first in cycle `sample_edge`, or as soon as the line
// before is done and its minimum period has passed when `sample_edge` is 0.
// Gives the decision cycle of the step.
task automatic sta_scan_step(string what, int direction, longint sample_edge,
                             output longint decision);
  if (sample_edge > 0) begin
    if (cycle > sample_edge - 2)
      check(0, $sformatf("%s: cycle %0d is past the sampling edge %0d", what, cycle, sample_edge));
    while (cycle < sample_edge - 2) @(posedge clk);
  end else begin
    while (scan.last_fired != null &&
           (cycle + TX_TO_DECODE <= scan.last_fired.done_cycle + STA_SCAN_MARGIN ||
            cycle + TX_TO_DECODE - scan.last_fired.decode_cycle <=
            scan.active.min_period + STA_SCAN_MARGIN))
    @(posedge clk);
  end
  u_encoder.step(direction);
  decision = u_encoder.last_step_cycle + LINEDONE_STEP;
  if (sample_edge > 0)
    check(u_encoder.last_step_cycle == sample_edge, $sformatf(
          "%s: step sampled first in cycle %0d, intended %0d", what, u_encoder.last_step_cycle,
          sample_edge));
endtask

// forward onto entry `entry` from just below it, the line expected to fire
task automatic sta_scan_fire(string what, int entry, output longint decision);
  int fired_before = scan.count_fired;
  travel(scan.active.scan[entry] - 1 + count_offset, 4);
  sta_scan_step(what, 1, 0, decision);
  u_encoder.hold(TX_TO_DECODE + 4);
  check(scan.count_fired == fired_before + 1, $sformatf(
        "%s: the model fired %0d lines at entry %0d", what, scan.count_fired - fired_before,
        entry));
endtask

// ---------------------------------------------------------------------------
// Records at the pins
// ---------------------------------------------------------------------------
// Header of line `number` against the set it must carry, independent of the
// set the model took for it.
function automatic void sta_scan_record(string what, int number, tb_config cfg, longint position,
                                        bit reverse);
  int i = sta_pin_find(number);
  logic [7:0] top = cfg.sta ? 8'(cfg.sta_mask & ((1 << NUM_RINGS) - 1)) : {8{position < 0}};
  if (i < 0) begin
    check(0, $sformatf("%s: no record of line %0d at the pins", what, number));
    return;
  end
  check(sta_pin_head[i][3:0] == 4'(REC_LINE) && sta_pin_head[i][6] == cfg.sta &&
          sta_pin_head[i][11:8] == 4'(cfg.zone_mask) && sta_pin_head[i][12] == reverse &&
          sta_pin_head[i][31:16] == 16'(cfg.words()),
        $sformatf("%s: line %0d beat 0 0x%016h, expected STA %0b zones 0x%0h %0s %0d words", what,
                  number, sta_pin_head[i], cfg.sta, cfg.zone_mask,
                  reverse ? "reverse" : "forward", cfg.words()));
  check(sta_pin_place[i][23:0] == 24'(position) && sta_pin_place[i][31:24] == top, $sformatf(
        "%s: line %0d beat 1 0x%016h, expected position %0d and bits 31:24 0x%02h", what, number,
        sta_pin_place[i], position, top));
  check(sta_pin_beats[i] == cfg.record_beats(), $sformatf(
        "%s: line %0d record of %0d beats, expected %0d", what, number, sta_pin_beats[i],
        cfg.record_beats()));
endfunction

function automatic bit sta_scan_pulse_seen(longint t0);
  foreach (u_pulser.on_cycles[i]) if (u_pulser.on_cycles[i] == t0) return 1;
  return 0;
endfunction

// every firing of an STA line at the C_T0 that its decision gives
function automatic void sta_scan_pulses(string what, tb_config cfg, longint decision, int number);
  for (int i = 0; i < sta_scan_rings(cfg); i++) begin
    longint t0 = sta_scan_t0(cfg, decision, i);
    check(sta_scan_pulse_seen(t0), $sformatf(
          "%s: line %0d firing %0d has no pulse at C_T0 %0d (decision %0d)", what, number, i, t0,
          decision));
  end
endfunction

// ---------------------------------------------------------------------------
// STATUS
// ---------------------------------------------------------------------------
// Reads STATUS until cycle `stop`. ARMED must read 1 throughout, and
// IN_FLIGHT 1 inside the flight of the line and 0 after it.
task automatic sta_scan_watch(string what, longint decision, longint done, longint stop);
  logic [31:0] status;
  int reads = 0;
  int in_line = 0;
  int past = 0;
  while (cycle < stop) begin
    u_apb.read(REG_STATUS, status);
    reads++;
    check(status[STATUS_ARMED] == 1'b1, $sformatf(
          "%s: STATUS 0x%08h read in cycles %0d to %0d, the commit is no longer armed", what,
          status, u_apb.last_setup_cycle, u_apb.last_done_cycle));
    if (u_apb.last_setup_cycle >= decision + STA_SCAN_IN_FLIGHT && u_apb.last_done_cycle <= done)
    begin
      in_line++;
      check(status[STATUS_IN_FLIGHT] == 1'b1, $sformatf(
            "%s: STATUS 0x%08h in cycles %0d to %0d, line done in %0d", what, status,
            u_apb.last_setup_cycle, u_apb.last_done_cycle, done));
    end
    if (u_apb.last_setup_cycle > done + 1) begin
      past++;
      check(status[STATUS_IN_FLIGHT] == 1'b0, $sformatf(
            "%s: STATUS 0x%08h in cycles %0d to %0d, line done in %0d", what, status,
            u_apb.last_setup_cycle, u_apb.last_done_cycle, done));
    end
  end
  check(in_line >= 10 && (past >= 1 || stop <= done + 1), $sformatf(
        "%s: %0d reads inside the line and %0d after it", what, in_line, past));
endtask

// STATUS read whose first access cycle is `target`, against the bits that
// the apply in cycle `applied` and the line done in cycle `done` give
task automatic sta_scan_status_at(string what, longint target, longint applied, longint done);
  logic [31:0] status;
  bit armed = target < applied;
  bit in_flight = target <= done;
  if (cycle > target - 1)
    check(0, $sformatf("%s: cycle %0d is past the read in cycle %0d", what, cycle, target));
  while (cycle < target - 1) @(posedge clk);

  // the driver may not have seen this edge yet
  if ($time != u_apb.edge_time + 1) #1;
  u_apb.read(REG_STATUS, status);
  check(u_apb.last_setup_cycle == target, $sformatf(
        "%s: STATUS read in cycle %0d, intended %0d", what, u_apb.last_setup_cycle, target));
  check(status[STATUS_ARMED] == armed && status[STATUS_IN_FLIGHT] == in_flight, $sformatf(
        "%s: STATUS 0x%08h in cycle %0d, expected ARMED %0b and IN_FLIGHT %0b (line done %0d)",
        what, status, target, armed, in_flight, done));
endtask

// STATUS.ARMED must hold through the line and clear two cycles after the
// decision that follows its line done. The two reads fall either side of the
// clear, at `early` and three cycles later.
task automatic sta_scan_applied(string what, longint decision, longint done, int early);
  longint applied = done + 1 + STA_SCAN_APPLIED;
  sta_scan_watch(what, decision, done, done - 150);
  sta_scan_status_at(what, applied + early, applied, done);
  sta_scan_status_at(what, applied + early + 3, applied, done);
endtask

// arms the shadow set at a random cycle inside the line, at least
// STA_SCAN_CHECK_SPAN cycles before its line done
task automatic sta_scan_arm_inside(string what, tb_config cfg, longint decision);
  longint done = sta_scan_done(cfg, decision);
  longint first = sta_scan_t0(cfg, decision, 0) + 1;
  longint last = done - STA_SCAN_CHECK_SPAN;
  longint target;
  if (last < first) begin
    check(0, $sformatf("%s: the line is too short to arm inside it", what));
    return;
  end
  target = first + longint'($urandom_range(int'(last - first)));
  while (cycle < target) @(posedge clk);
  commit_armed();
  check(u_apb.last_done_cycle > sta_scan_t0(cfg, decision, 0) &&
          u_apb.last_done_cycle < done - STA_SCAN_CHECK_SPAN + 8,
        $sformatf("%s: commit armed in cycle %0d, line decided in %0d and done in %0d", what,
                  u_apb.last_done_cycle, decision, done));
endtask

task automatic sta_scan_model_applied(string what, int applied);
  longint start = cycle;
  while (scan.commit_applied == applied && cycle < start + scan.READY_BOUND + 200) @(posedge clk);
  #1;
  check(scan.commit_applied == applied + 1, $sformatf(
        "%s: the model applied %0d commits", what, scan.commit_applied - applied));
endtask

// ---------------------------------------------------------------------------
// Set-up
// ---------------------------------------------------------------------------
// STA line with pattern 1 as the marker, so that each firing shows as one run
// of pulser words from its C_T0
task automatic sta_scan_line(int samples, int zone, int mask, int rx_origin, int dead_time,
                             int mode = MODE_RF, int decim = DECIM_2);
  sta_line(samples, zone, 1, mask, sta_shift_for(mask), rx_origin, dead_time,
           $urandom_range(12), mode, decim, $urandom_range(16'hFFFF));
  linedone_marker(1 << zone);
endtask

task automatic sta_scan_common();
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  source_random();
endtask

// ---------------------------------------------------------------------------
// Reversals over STA lines
// ---------------------------------------------------------------------------
// The scan rules of sections 6.2 to 6.5, followed step by step from reset.
// Every leg keeps clear of line done, so every candidate fires.
longint sta_scan_count;
bit     sta_scan_reverse;
longint sta_scan_extreme;
bit     sta_scan_armed;
bit     sta_scan_seen       [SCAN_ENTRIES];
longint sta_scan_positions  [$];
bit     sta_scan_directions [$];

function automatic void sta_scan_track_reset();
  sta_scan_count   = 0;
  sta_scan_reverse = 0;
  sta_scan_extreme = 0;
  sta_scan_armed   = 0;
  foreach (sta_scan_seen[i]) sta_scan_seen[i] = 0;
  sta_scan_positions.delete();
  sta_scan_directions.delete();
endfunction

// after a commit that swapped the table and the enable that follows it
function automatic void sta_scan_track_enable(tb_config cfg);
  int n = cfg.scan_count;
  sta_scan_armed = sta_scan_count < cfg.scan[0] || sta_scan_count >= cfg.scan[n-1];
endfunction

function automatic void sta_scan_track(tb_config cfg, int distance, longint target);
  int n = cfg.scan_count;
  if (distance == 0) distance = 1;
  while (sta_scan_count != target) begin
    int delta = (target > sta_scan_count) ? 1 : -1;
    longint previous_count = sta_scan_count;
    bit armed_before;
    sta_scan_count += delta;

    // direction
    if (!sta_scan_reverse) begin
      if (sta_scan_count > sta_scan_extreme) sta_scan_extreme = sta_scan_count;
      else if (sta_scan_count <= sta_scan_extreme - distance) begin
        sta_scan_reverse = 1;
        sta_scan_extreme = sta_scan_count;
        foreach (sta_scan_seen[i]) sta_scan_seen[i] = 0;
      end
    end else begin
      if (sta_scan_count < sta_scan_extreme) sta_scan_extreme = sta_scan_count;
      else if (sta_scan_count >= sta_scan_extreme + distance) begin
        sta_scan_reverse = 0;
        sta_scan_extreme = sta_scan_count;
        foreach (sta_scan_seen[i]) sta_scan_seen[i] = 0;
      end
    end

    // arming, then the crossing
    armed_before = sta_scan_armed;
    if (sta_scan_count < cfg.scan[0] || sta_scan_count >= cfg.scan[n-1]) sta_scan_armed = 1;
    for (int i = 0; i < n; i++) begin
      bit crossed = (delta > 0) ? sta_scan_count == cfg.scan[i] : previous_count == cfg.scan[i];
      if (!crossed || !armed_before || (delta < 0) != sta_scan_reverse) continue;
      if ((delta < 0 && !cfg.bidirectional) || sta_scan_seen[i]) continue;
      sta_scan_seen[i] = 1;
      sta_scan_positions.push_back(cfg.scan[i]);
      sta_scan_directions.push_back(delta < 0);
    end
  end
endfunction

// one leg, then STATUS.REVERSE and STATUS.SCAN_ARMED at rest
task automatic sta_scan_leg(string what, tb_config cfg, int distance, longint target);
  logic [31:0] status;
  sta_scan_track(cfg, distance, target);
  travel(target + count_offset, 4 + $urandom_range(4));
  u_apb.read(REG_STATUS, status);
  check(status[STA_SCAN_BIT_REVERSE] == sta_scan_reverse &&
          status[STA_SCAN_BIT_ARMED] == sta_scan_armed, $sformatf(
        "%s: STATUS 0x%08h at count %0d, expected %0s and scan armed %0b", what, status,
        sta_scan_count, sta_scan_reverse ? "reverse" : "forward", sta_scan_armed));
endtask

// Random legs over the table, from below it and back below it. A short leg
// is often dither within the reversal distance.
task automatic sta_scan_legs(string what, tb_config cfg, int distance, int legs);
  int n = cfg.scan_count;
  longint low = cfg.scan[0] - 6;
  longint high = cfg.scan[n-1] + 6;
  longint middle = cfg.scan[n/2];
  sta_scan_leg(what, cfg, distance, low);
  for (int i = 0; i < legs; i++) begin
    longint target;
    int pick = $urandom_range(3);
    if (pick == 0) target = sta_scan_count + longint'($urandom_range(5, 1)) *
        (($urandom_range(1) == 0) ? -1 : 1);
    else if (sta_scan_count < middle)
      target = middle + longint'($urandom_range(int'(high - middle)));
    else target = low + longint'($urandom_range(int'(middle - low)));
    if (target < low) target = low;
    if (target > high) target = high;
    if (target == sta_scan_count) target = high;
    sta_scan_leg($sformatf("%s leg %0d", what, i), cfg, distance, target);
  end
  sta_scan_leg(what, cfg, distance, high);
  sta_scan_leg(what, cfg, distance, low);
endtask

task automatic test_sta_scan_reversal();
  int first_record = 0;
  int reverse_lines = 0;
  sta_scan_common();
  sta_scan_track_reset();
  sta_pin_clear();
  u_pulser.on_cycles.delete();
  for (int phase = 0; phase < 2; phase++) begin
    bit bidirectional = phase == 1;
    int distance = $urandom_range(4);
    int mask = sta_random_mask($urandom_range(NUM_RINGS, 2));
    string what = bidirectional ? "bidirectional table" : "forward table";
    int first_line = sta_scan_positions.size();
    tb_config cfg;
    set_scan(0);
    sta_scan_line(random_samples(64, 192), $urandom_range(ZONES - 1), mask, $urandom_range(40),
                  $urandom_range(20));
    scan_table(bidirectional ? -13 - $urandom_range(4) : -10, 3 + phase, 6, bidirectional);
    set_reverse_distance(distance);
    commit_now();
    cfg = u_apb.shadow.copy();
    set_scan(1);
    sta_scan_track_enable(cfg);
    $display("tb_top sta_scan_reversal %s: %s, mask 0x%02h, entries %0d to %0d, ENC_REVERSE %0d",
             build_name, what, mask, cfg.scan[0], cfg.scan[cfg.scan_count-1], distance);
    sta_scan_legs(what, cfg, distance, 8);
    wait_records();

    // every record in firing order, from the rules and not from the model
    check(sta_pin_beats.size() == sta_scan_positions.size(), $sformatf(
          "%s: %0d records at the pins, %0d crossings fire by the rules", what,
          sta_pin_beats.size(), sta_scan_positions.size()));
    for (int i = first_line; i < sta_scan_positions.size(); i++) begin
      sta_scan_record(what, i, cfg, sta_scan_positions[i], sta_scan_directions[i]);
      if (sta_scan_directions[i]) reverse_lines++;
    end
    check(sta_scan_positions.size() - first_line >= 8, $sformatf(
          "%s: %0d lines fired", what, sta_scan_positions.size() - first_line));
  end
  set_scan(0);
  foreach (fired_log[i]) sta_check_header("reversals", fired_log[i]);
  check(reverse_lines >= 3, $sformatf("%0d reverse lines in the bidirectional table",
                                      reverse_lines));
  check(scan.count_refused == 0, $sformatf("the model refused %0d crossings", scan.count_refused));
endtask

// ---------------------------------------------------------------------------
// Commits armed during STA lines
// ---------------------------------------------------------------------------
tb_config sta_scan_sets      [$];
longint   sta_scan_places    [$];
longint   sta_scan_decisions [$];

task automatic sta_scan_fire_kept(string what, int entry, tb_config cfg);
  longint decision;
  sta_scan_fire(what, entry, decision);
  sta_scan_sets.push_back(cfg);
  sta_scan_places.push_back(scan.active.scan[entry]);
  sta_scan_decisions.push_back(decision);
endtask

// down below the table and forward over entries 0 and 1 with the new set
task automatic sta_scan_next_frame(string what, tb_config cfg);
  travel(scan.active.scan[0] - 4 + count_offset, 4);
  sta_scan_fire_kept(what, 0, cfg);
  sta_scan_fire_kept(what, 1, cfg);
endtask

task automatic test_sta_scan_commit();
  tb_config old_set, new_set;
  int all_rings = (1 << NUM_RINGS) - 1;
  int applied;
  int last = 4;
  int firings = 0;
  longint decision, done;
  sta_scan_common();
  scan_table(8, 8, last + 1, 0);
  set_reverse_distance(3);
  sta_pin_clear();
  u_pulser.on_cycles.delete();
  sta_scan_sets.delete();
  sta_scan_places.delete();
  sta_scan_decisions.delete();

  // armed inside a line in the middle of the frame
  sta_scan_line(1024, $urandom_range(ZONES - 1), all_rings, $urandom_range(40),
                $urandom_range(300, 100));
  commit_now();
  old_set = u_apb.shadow.copy();
  sta_scan_line(768, $urandom_range(ZONES - 1), sta_random_mask($urandom_range(NUM_RINGS - 1, 3)),
                $urandom_range(40), 700, MODE_IQ, DECIM_4);
  new_set = u_apb.shadow.copy();
  set_scan(1);
  travel(4 + count_offset, 4);
  sta_scan_fire_kept("mid-frame", 0, old_set);
  decision = sta_scan_decisions[$];
  applied = scan.commit_applied;
  sta_scan_arm_inside("mid-frame", old_set, decision);
  done = sta_scan_done(old_set, decision);
  sta_scan_watch("mid-frame", decision, done, done + 60);
  for (int entry = 1; entry <= last; entry++) begin
    logic [31:0] status;
    sta_scan_fire_kept("mid-frame", entry, old_set);
    u_apb.read(REG_STATUS, status);
    check(status[STATUS_ARMED] == 1'b1, $sformatf(
          "mid-frame: STATUS 0x%08h after entry %0d, the commit is no longer armed", status,
          entry));
  end
  sta_scan_applied("mid-frame, applied after the last entry", sta_scan_decisions[$],
                   sta_scan_done(old_set, sta_scan_decisions[$]), -1);
  sta_scan_model_applied("mid-frame", applied);
  sta_scan_next_frame("after the mid-frame commit", new_set);

  // armed inside the line of the last entry, after its frame has ended
  old_set = new_set;
  sta_scan_line(512, $urandom_range(ZONES - 1), sta_random_mask($urandom_range(NUM_RINGS, 3)),
                $urandom_range(40), 800);
  new_set = u_apb.shadow.copy();
  sta_scan_fire_kept("last entry", 2, old_set);
  sta_scan_fire_kept("last entry", 3, old_set);
  sta_scan_fire_kept("last entry", last, old_set);
  decision = sta_scan_decisions[$];
  applied = scan.commit_applied;
  sta_scan_arm_inside("last entry", old_set, decision);
  sta_scan_applied("last entry", decision, sta_scan_done(old_set, decision), -3);
  sta_scan_model_applied("last entry", applied);
  sta_scan_next_frame("after the last-entry commit", new_set);

  // armed inside a line whose frame a reversal ends, then a zoned set
  old_set = new_set;
  begin
    int mask;
    random_zones(512, 2, mask);
    u_apb.bf_line(512, mask, 0, $urandom_range(8), $urandom_range(12), MODE_RF, DECIM_2, 0);
    set_sta(0, 0, 0);
    linedone_marker(mask);
  end
  new_set = u_apb.shadow.copy();
  sta_scan_fire_kept("reversal", 2, old_set);
  decision = sta_scan_decisions[$];
  done = sta_scan_done(old_set, decision);
  applied = scan.commit_applied;
  sta_scan_arm_inside("reversal", old_set, decision);
  u_encoder.move_to(u_encoder.position - 3, 4);
  u_encoder.hold(TX_TO_DECODE + 4);
  begin
    logic [31:0] status;
    u_apb.read(REG_STATUS, status);
    check(status[STA_SCAN_BIT_REVERSE] && status[STATUS_IN_FLIGHT] && status[STATUS_ARMED] &&
            scan.reverse && u_apb.last_done_cycle < done, $sformatf(
          "reversal: STATUS 0x%08h in cycle %0d, model %0s, line done in %0d", status,
          u_apb.last_done_cycle, scan.reverse ? "reverse" : "forward", done));
  end
  sta_scan_applied("reversal", decision, done, -1 - 2 * $urandom_range(1));
  sta_scan_model_applied("reversal", applied);
  sta_scan_next_frame("after the reversal commit", new_set);
  wait_records();
  set_scan(0);

  // each line carries the set that was active when it fired
  check(sta_pin_beats.size() == sta_scan_sets.size() && fired_log.size() == sta_scan_sets.size(),
        $sformatf("%0d records at the pins and %0d lines in the model, %0d fired",
                  sta_pin_beats.size(), fired_log.size(), sta_scan_sets.size()));
  foreach (sta_scan_sets[i]) begin
    sta_scan_record("commit during STA lines", i, sta_scan_sets[i], sta_scan_places[i], 0);
    firings += sta_scan_firings(sta_scan_sets[i]);
    if (sta_scan_sets[i].sta)
      sta_scan_pulses("commit during STA lines", sta_scan_sets[i], sta_scan_decisions[i], i);
  end
  check(u_pulser.on_cycles.size() == firings, $sformatf(
        "%0d pulses at the pins for %0d firings", u_pulser.on_cycles.size(), firings));
  check(scan.commit_applied == 4, $sformatf("%0d commits applied", scan.commit_applied));
endtask

// ---------------------------------------------------------------------------
// Back-to-back STA lines
// ---------------------------------------------------------------------------
// Entry 0 fires the first line. Every later line has a pair of adjacent
// entries, the first crossed in the last cycle the rules refuse and the
// second in the next, which fires. Without `refuse` only the second is
// crossed. The last entry of the table fires the last line of the frame.
localparam int STA_SCAN_PAIR_GAP = 8;

task automatic sta_scan_pair_table(int lines);
  longint entries[$];
  entries.push_back(8);
  for (int j = 1; j < lines; j++) begin
    entries.push_back(8 + STA_SCAN_PAIR_GAP * j);
    entries.push_back(8 + STA_SCAN_PAIR_GAP * j + 1);
  end
  u_apb.bf_scan(entries, 0);
endtask

// set written and committed with scanning off, the encoder below the table
task automatic sta_scan_frame_set();
  set_scan(0);
  commit_now();
  set_scan(1);
endtask

task automatic sta_scan_burst(string what, int lines, bit refuse);
  tb_config cfg = scan.active;
  int fired_before = scan.count_fired;
  int refused_before = scan.count_refused;
  int line_before = fired_log.size();
  int pins_before = sta_pin_beats.size();
  longint expected_t0[$];
  longint decisions[$];
  longint previous, decision;
  logic [31:0] fired_count, refused_count;
  u_apb.read(REG_CNT_FIRED, fired_count);
  u_apb.read(REG_CNT_REFUSED, refused_count);
  u_pulser.on_cycles.delete();

  travel(cfg.scan[0] - 1 + count_offset, 4);
  sta_scan_step(what, 1, 0, previous);
  decisions.push_back(previous);
  for (int j = 1; j < lines; j++) begin
    longint length = sta_scan_done(cfg, previous) - previous + 1;
    longint due = previous + ((longint'(cfg.min_period) > length) ? longint'(cfg.min_period) :
        length);
    if (refuse) begin
      u_encoder.move_to(cfg.scan[2 * j - 1] - 1 + count_offset, 4);
      sta_scan_step(what, 1, due - 1 - LINEDONE_STEP, decision);
      u_encoder.step(1);
      decision = u_encoder.last_step_cycle + LINEDONE_STEP;
    end else begin
      u_encoder.move_to(cfg.scan[j] - 1 + count_offset, 4);
      sta_scan_step(what, 1, due - LINEDONE_STEP, decision);
    end

    // Both channels must keep their levels past the filter, because the
    // next move would otherwise end the first level as a glitch.
    u_encoder.hold(TX_TO_DECODE + 8);
    check(decision == due, $sformatf("%s: line %0d decided in cycle %0d, first allowed %0d",
                                     what, j, decision, due));
    decisions.push_back(decision);
    previous = decision;
  end
  u_encoder.hold(TX_TO_DECODE + 8);
  wait_records();

  // counts
  check(scan.count_fired - fired_before == lines && scan.count_refused - refused_before ==
          (refuse ? lines - 1 : 0), $sformatf(
        "%s: the model fired %0d and refused %0d", what, scan.count_fired - fired_before,
        scan.count_refused - refused_before));
  u_apb.read_check(REG_CNT_FIRED, fired_count + 32'(lines));
  u_apb.read_check(REG_CNT_REFUSED, refused_count + 32'(refuse ? lines - 1 : 0));

  // every firing at the pins where the decisions put it, and nothing else
  foreach (decisions[j])
    for (int i = 0; i < sta_scan_rings(cfg); i++)
      expected_t0.push_back(sta_scan_t0(cfg, decisions[j], i));
  check(u_pulser.on_cycles.size() == expected_t0.size(), $sformatf(
        "%s: %0d pulses at the pins for %0d firings", what, u_pulser.on_cycles.size(),
        expected_t0.size()));
  foreach (expected_t0[i])
    if (i < u_pulser.on_cycles.size())
      check(u_pulser.on_cycles[i] == expected_t0[i], $sformatf(
            "%s: firing %0d at the pins in cycle %0d, C_T0 from the counts %0d", what, i,
            u_pulser.on_cycles[i], expected_t0[i]));

  // records and line done
  check(sta_pin_beats.size() - pins_before == lines, $sformatf(
        "%s: %0d records at the pins for %0d lines", what, sta_pin_beats.size() - pins_before,
        lines));
  for (int j = 0; j < lines && line_before + j < fired_log.size(); j++) begin
    tb_line line = fired_log[line_before + j];
    int entry = (j == 0) ? 0 : (refuse ? 2 * j : j);
    longint done = sta_scan_done(cfg, decisions[j]);
    check(line.done_cycle == done, $sformatf(
          "%s: line %0d done in cycle %0d by the model, %0d by the counts", what, line.number,
          line.done_cycle, done));
    if (!line.dropped) sta_scan_record(what, line.number, cfg, cfg.scan[entry], 0);
    sta_check_header(what, line);
  end
endtask

// one frame of the given set, then back below the table
task automatic sta_scan_rate_frame(string what, int lines, int min_period);
  u_apb.write(REG_LINE_MIN_PERIOD, 32'(min_period));
  u_apb.shadow.min_period = min_period;
  sta_scan_frame_set();
  $display(
      "tb_top sta_scan_rate %s: %s, mask 0x%02h, N %0d, firing %0d cycles, LINE_MIN_PERIOD %0d",
      build_name, what, scan.active.sta_mask, scan.active.samples,
      sta_scan_firing(scan.active), min_period);
  sta_scan_burst(what, lines, 1);
  travel(2 + count_offset, 4);
endtask

task automatic test_sta_scan_rate();
  int lines = 4;
  int zone;
  tb_config cfg;
  longint length;
  sta_scan_common();
  set_reverse_distance(3);
  set_filter($urandom_range(3));
  sta_scan_pair_table(lines);
  sta_pin_clear();

  // line done binds
  zone = $urandom_range(ZONES - 1);
  sta_scan_line(random_samples(128, 512), zone, sta_random_mask($urandom_range(NUM_RINGS, 2)),
                $urandom_range(40), $urandom_range(20));
  travel(2 + count_offset, 4);
  sta_scan_rate_frame("RF, line done", lines, 0);

  // LINE_MIN_PERIOD equal to the line, IQ
  sta_scan_line(random_samples(128, 512), $urandom_range(ZONES - 1),
                sta_random_mask($urandom_range(NUM_RINGS, 2)), $urandom_range(40),
                $urandom_range(20), MODE_IQ, $urandom_range(DECIM_8, DECIM_2));
  cfg = u_apb.shadow.copy();
  length = sta_scan_done(cfg, 0) + 1;
  sta_scan_rate_frame("IQ, period equal to the line", lines, int'(length));

  // LINE_MIN_PERIOD past the line
  sta_scan_line(random_samples(128, 512), $urandom_range(ZONES - 1),
                sta_random_mask($urandom_range(NUM_RINGS, 2)), $urandom_range(40),
                $urandom_range(20));
  cfg = u_apb.shadow.copy();
  length = sta_scan_done(cfg, 0) + 1;
  sta_scan_rate_frame("RF, minimum period", lines, int'(length) + $urandom_range(400, 1));
  set_scan(0);
endtask

// ---------------------------------------------------------------------------
// Every ring behind a stalling stream
// ---------------------------------------------------------------------------
// Lines fire in the cycle after line done. With 60 % ready a record drains
// long before the next line's record starts, so no line may drop.
task automatic sta_scan_stream_frame(string what, int lines, int samples, int mask, int mode,
                                     int decim);
  sta_scan_line(samples, $urandom_range(ZONES - 1), mask, $urandom_range(40), $urandom_range(20),
                mode, decim);
  travel(2 + count_offset, 4);
  sta_scan_frame_set();
  sta_scan_burst(what, lines, 0);
  travel(2 + count_offset, 4);
endtask

task automatic test_sta_scan_stream();
  int all_rings = (1 << NUM_RINGS) - 1;
  int lines_before, drops_before, records_before;
  int fired_before;
  sta_scan_common();
  set_reverse_distance(3);
  scan_table(8, STA_SCAN_PAIR_GAP, 3, 0);
  sta_pin_clear();
  u_sink.ready_percent = 60;
  lines_before   = lines_checked;
  drops_before   = drops_checked;
  records_before = records_checked;
  fired_before   = scan.count_fired;

  sta_scan_stream_frame("every ring, RF", 3, 4096, all_rings, MODE_RF, DECIM_2);
  sta_scan_stream_frame("every ring, IQ", 3, 2048, all_rings, MODE_IQ, DECIM_2);
  for (int t = 0; t < NUM_RINGS; t++)
    sta_scan_stream_frame($sformatf("ring %0d alone", t), 2, 1024, 1 << t, MODE_RF, DECIM_2);
  set_scan(0);
  u_sink.ready_percent = 100;

  check(scan.count_fired - fired_before == 6 + 2 * NUM_RINGS, $sformatf(
        "%0d lines fired", scan.count_fired - fired_before));
  check(records_checked - records_before == scan.count_fired - fired_before &&
          lines_checked - lines_before == scan.count_fired - fired_before &&
          drops_checked == drops_before, $sformatf(
        "%0d records checked, %0d lines and %0d drops, for %0d lines fired",
        records_checked - records_before, lines_checked - lines_before,
        drops_checked - drops_before, scan.count_fired - fired_before));
  check(u_sink.partial.size() == 0, $sformatf("%0d beats of a cut record at the pins",
                                              u_sink.partial.size()));
  u_apb.read_check(REG_CNT_DROPPED, 32'h0);
endtask

// ---------------------------------------------------------------------------
// Counters and status after a run
// ---------------------------------------------------------------------------
// With N = 1,024 in RF a record is 291 beats, so seven records fill the
// stopped stream and lines eight and nine drop. Each line also meets one
// crossing in the middle of its flight, which is refused.
task automatic test_sta_scan_counters();
  int all_rings = (1 << NUM_RINGS) - 1;
  int lines = 9;
  int expected_fired = 0;
  int expected_refused = 0;
  int drops = 0;
  logic [31:0] status, error;
  logic [31:0] watched = 32'(1 << ERR_CONFIG) | 32'(1 << ERR_ILLEGAL) | 32'(1 << ERR_REFUSED) |
      32'(1 << ERR_DROPPED) | 32'(1 << ERR_LOCKED) | 32'(1 << ERR_PRI_LATE);
  tb_config cfg;
  sta_scan_common();
  set_reverse_distance(3);
  scan_table(8, 4, 2 * lines + 4, 0);
  sta_scan_line(1024, $urandom_range(ZONES - 1), all_rings, $urandom_range(40), $urandom_range(20));
  commit_now();
  cfg = u_apb.shadow.copy();
  sta_pin_clear();
  u_sink.stopped = 1;
  set_scan(1);
  travel(4 + count_offset, 4);

  for (int j = 0; j < lines; j++) begin
    longint decision, refused_decision, done;
    string what = $sformatf("line %0d", j);
    sta_scan_fire(what, 2 * j, decision);
    expected_fired++;
    done = sta_scan_done(cfg, decision);

    // one crossing between the first and second firings
    while (cycle < sta_scan_t0(cfg, decision, 0) + 20) @(posedge clk);
    u_apb.read(REG_STATUS, status);
    check(status[STATUS_IN_FLIGHT] == 1'b1, $sformatf(
          "%s: STATUS 0x%08h after the first firing", what, status));
    travel(cfg.scan[2 * j + 1] - 1 + count_offset, 4);
    u_encoder.step(1);
    refused_decision = u_encoder.last_step_cycle + LINEDONE_STEP;
    check(refused_decision < done - STA_SCAN_MARGIN, $sformatf(
          "%s: crossing decided in cycle %0d, line done in %0d", what, refused_decision, done));
    expected_refused++;
    u_encoder.hold(TX_TO_DECODE + 4);
  end
  while (cycle <= scan.last_fired.done_cycle + 20) @(posedge clk);
  #1;
  foreach (expected_lines[i]) if (expected_lines[i].dropped) drops++;
  check(drops == 2 && expected_lines.size() == lines &&
          expected_lines[lines-1].dropped && expected_lines[lines-2].dropped, $sformatf(
        "stopped stream: %0d drops among %0d lines, intended the last two", drops,
        expected_lines.size()));

  // the stream runs again at 60 % ready
  u_sink.stopped = 0;
  u_sink.ready_percent = 60;
  wait_records();
  u_sink.ready_percent = 100;

  // counters against the model and the run
  check(scan.count_fired == expected_fired && scan.count_refused == expected_refused &&
          drops_since_reset == 2, $sformatf(
        "the model fired %0d, refused %0d and dropped %0d, the run %0d, %0d and 2",
        scan.count_fired, scan.count_refused, drops_since_reset, expected_fired,
        expected_refused));
  u_apb.read_check(REG_CNT_FIRED, 32'(expected_fired));
  u_apb.read_check(REG_CNT_REFUSED, 32'(expected_refused));
  u_apb.read_check(REG_CNT_DROPPED, 32'd2);
  u_apb.read_check(REG_LINE_NUMBER, 32'(expected_fired));
  u_apb.read_check(REG_CNT_FIRED, 32'(scan.count_fired));
  u_apb.read_check(REG_CNT_REFUSED, 32'(scan.count_refused));
  u_apb.read_check(REG_CNT_DROPPED, 32'(drops_since_reset));
  u_apb.read_check(REG_ERROR, 32'(1 << ERR_REFUSED) | 32'(1 << ERR_DROPPED), watched);

  // scanning on and armed, forward, nothing in flight, armed or refilling
  u_apb.read(REG_STATUS, status);
  check(status == 32'(1 << STA_SCAN_BIT_ARMED) && scan.armed && !scan.reverse, $sformatf(
        "STATUS 0x%08h after the run, the model armed %0b reverse %0b", status, scan.armed,
        scan.reverse));

  // each flag reaches irq_o only through its enable
  u_apb.write(REG_IRQ_ENABLE, 32'(1 << ERR_REFUSED));
  repeat (2) @(posedge clk);
  #1;
  check(irq === 1'b1, "irq_o low with ERROR.REFUSED set and enabled");
  u_apb.write(REG_ERROR, 32'(1 << ERR_REFUSED));
  repeat (2) @(posedge clk);
  #1;
  check(irq === 1'b0, "irq_o high with only ERROR.DROPPED set and not enabled");
  u_apb.write(REG_IRQ_ENABLE, 32'(1 << ERR_DROPPED));
  repeat (2) @(posedge clk);
  #1;
  check(irq === 1'b1, "irq_o low with ERROR.DROPPED set and enabled");
  u_apb.write(REG_ERROR, 32'(1 << ERR_DROPPED));
  u_apb.write(REG_IRQ_ENABLE, 32'h0);
  u_apb.read_check(REG_ERROR, 32'h0, watched);

  // cleared counters count on from 0, the line number does not restart
  u_apb.write(REG_CNT_CLEAR, 32'h7);
  u_apb.read_check(REG_CNT_FIRED, 32'h0);
  u_apb.read_check(REG_CNT_REFUSED, 32'h0);
  u_apb.read_check(REG_CNT_DROPPED, 32'h0);
  u_apb.read_check(REG_LINE_NUMBER, 32'(expected_fired));
  scan.count_fired   = 0;
  scan.count_refused = 0;
  drops_since_reset  = 0;

  // the last entries once more, one crossing refused in the first line
  begin
    longint decision;
    int entry = 2 * lines;
    sta_scan_fire("after the clear", entry, decision);
    while (cycle < sta_scan_t0(cfg, decision, 0) + 20) @(posedge clk);
    travel(cfg.scan[entry + 1] - 1 + count_offset, 4);
    u_encoder.step(1);
    u_encoder.hold(TX_TO_DECODE + 4);
    sta_scan_fire("after the clear", entry + 2, decision);
    wait_records();
  end
  u_apb.read_check(REG_CNT_FIRED, 32'd2);
  u_apb.read_check(REG_CNT_REFUSED, 32'd1);
  u_apb.read_check(REG_CNT_DROPPED, 32'd0);
  u_apb.read_check(REG_LINE_NUMBER, 32'(expected_fired + 2));
  check(scan.count_fired == 2 && scan.count_refused == 1, $sformatf(
        "after the clear the model fired %0d and refused %0d", scan.count_fired,
        scan.count_refused));
  foreach (fired_log[i]) begin
    int entry = (i < lines) ? 2 * i : 2 * lines + 2 * (i - lines);
    if (!fired_log[i].dropped) sta_scan_record("counters", i, cfg, cfg.scan[entry], 0);
  end
  check(sta_pin_beats.size() == expected_fired + 2, $sformatf(
        "%0d records at the pins for %0d lines", sta_pin_beats.size(), expected_fired + 2));
  set_scan(0);
endtask

// ---------------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------------
`TB_TEST("sta_scan_reversal", test_sta_scan_reversal())
`TB_TEST("sta_scan_commit", test_sta_scan_commit())
`TB_TEST("sta_scan_rate", test_sta_scan_rate())
`TB_TEST("sta_scan_stream", test_sta_scan_stream())
`TB_TEST("sta_scan_counters", test_sta_scan_counters())

function automatic bit known_sta_scan_test(string name);
  string names[] = '{"sta_scan_reversal", "sta_scan_commit", "sta_scan_rate", "sta_scan_stream",
                     "sta_scan_counters"};
  foreach (names[i]) if (names[i] == name) return 1;
  return 0;
endfunction

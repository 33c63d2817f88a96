// =============================================================================
// tb_scan_compound.svh : compound line cases of the scan sequencer
// =============================================================================

// ---------------------------------------------------------------------------
// Compound lines
// ---------------------------------------------------------------------------
// An IQ line with the compound flag and M looks at the given PRI. The
// Doppler gate, wall and taps are random, because a compound line does not
// use them.
task automatic set_compound(int looks, int pri);
  shadow.line.mode        = MODE_IQ;
  shadow.line.decim       = ($urandom_range(0, 1) == 0) ? DECIM_4 : DECIM_8;
  shadow.line.doppler     = 1'b0;
  shadow.line.compound    = 1'b1;
  shadow.doppler.ensemble = ENSEMBLE_W'(looks);
  shadow.doppler.pri      = PRI_W'(pri);
  shadow.doppler.gate     = GATE_W'($urandom_range(0, 3));
  shadow.doppler.wall     = WALL_W'($urandom_range(0, 3));
  for (int j = 0; j < WALL_TAPS; j++) shadow.doppler.taps[j] = WALL_COEF_W'($urandom);
endtask

task automatic clear_compound();
  shadow.line.compound = 1'b0;
  clear_doppler();
endtask

// The last line fired must carry the compound flag and M, and no Doppler flag
function automatic void check_compound_meta(string what, int looks);
  check(
      last_meta.compound && !last_meta.doppler && last_meta.mode == MODE_IQ &&
            last_meta.ensemble == ENSEMBLE_W'(looks),
      $sformatf(
      "%s: metadata compound %0b, Doppler %0b, M %0d, expected a compound line of %0d looks",
      what,
      last_meta.compound,
      last_meta.doppler,
      last_meta.ensemble,
      looks
      ));
endfunction

// Looks of one zone at PRI above, equal to and one below the look duration,
// PRI 0, M = 2 and M = 16, and one slow look
task automatic case_compound_timing();
  int duration;
  int pris[4];
  $display("tb_scan: compound look timing");
  wait_idle();
  for (int z = 0; z < ZONES; z++) shadow.code[z] = '0;
  shadow.line.samples   = DEPTH_W'(64);
  shadow.line.dead_time = '0;
  set_zones(4'b0001);
  set_compound(4, 0);
  duration = member_duration(shadow);
  pris = '{duration + 23, duration, duration - 1, 0};
  foreach (pris[k]) begin
    set_compound(4, pris[k]);
    fire_lines(2);
    check_ensemble($sformatf("compound M = 4, PRI %0d, look duration %0d", pris[k], duration), 2);
    check_compound_meta($sformatf("compound M = 4, PRI %0d", pris[k]), 4);
  end

  shadow.line.samples   = DEPTH_W'(192);
  shadow.line.dead_time = DEAD_W'(2);
  set_zones(4'b1010);
  set_compound(2, 0);
  duration = member_duration(shadow);
  set_compound(2, duration + 3);
  fire_lines(2);
  check_ensemble("compound M = 2, two zones", 2);
  check_compound_meta("compound M = 2", 2);
  set_compound(MEMBERS_MAX, duration - 7);
  fire_lines(1);
  check_ensemble("compound M = 16, two zones, late", 1);
  check_compound_meta("compound M = 16", MEMBERS_MAX);

  // a slow look 1 makes look 2 late, and look 3 is due at F_0 + 3 PRI again
  shadow.line.samples   = DEPTH_W'(64);
  shadow.line.dead_time = '0;
  set_zones(4'b0001);
  set_compound(5, 0);
  duration = member_duration(shadow);
  set_compound(5, duration + 30);
  slow_member = 1;
  slow_extra  = 45;
  fire_lines(1);
  check_ensemble("compound, slow look 1", 1);
  check(seen_members.size() == 5 && seen_members[3] - seen_members[0] == 3 * (duration + 30),
        "look 3 must start at F_0 + 3 PRI after a late look");
  slow_member = -1;
  slow_extra  = 0;

  clear_compound();
  commit_disabled();
  checkpoint("compound timing");
endtask

// Looks with coded, paired and inverted zones
task automatic case_compound_shots();
  int duration;
  $display("tb_scan: compound looks with several zones and shots");
  wait_idle();
  shadow.line.samples   = DEPTH_W'(512);
  shadow.line.zone_mask = 4'b1111;
  shadow.line.dead_time = DEAD_W'(1);
  set_depth(1, 60, 12);
  set_depth(2, 180, 20);
  set_depth(3, 390, 8);
  set_code(0, 1'b1, 1'b1);
  set_code(1, 1'b0, 1'b0, 1'b1);
  set_code(2, 1'b0, 1'b0);
  set_code(3, 1'b1, 1'b0);
  set_compound(MEMBERS_MAX, 0);
  duration = member_duration(shadow);
  set_compound(MEMBERS_MAX, duration + 9);
  fire_lines(1);
  check_ensemble("compound M = 16, four zones", 1);
  set_compound(3, duration - 40);
  fire_lines(2);
  check_ensemble("compound M = 3, four zones, late", 2);
  check_compound_meta("compound M = 3, four zones", 3);

  for (int z = 0; z < ZONES; z++) shadow.code[z] = '0;
  shadow.line.dead_time = '0;
  shadow.line.samples   = DEPTH_W'(64);
  set_zones(4'b0001);
  clear_compound();
  commit_disabled();
  checkpoint("compound shots");
endtask

// The flush of a compound line follows its last look and ends with the line
// done. Crossings during the looks and during the flush are refused, a
// commit armed during the flush waits for the line done, and a step decided
// in the cycle of the line done is refused while one decided in the next
// cycle fires.
localparam int COMPOUND_FLUSH = 400;

// Drives one forward step so that it is decided in cycle `decide`
task automatic step_decided_at(int decide);
  while (cycle < decide - DECIDE - 1) tick(1);
  check(cycle == decide - DECIDE - 1, $sformatf(
        "step for decision %0d driven in cycle %0d, too late", decide, cycle));
  enc_step(1'b1, 1);
endtask

// Waits for the flush of the line in flight, the last firing done seen
task automatic wait_for_flush();
  for (
      int i = 0;
      i < 50_000 && !(plan.size() == 0 && done_at.size() == 0 && line_done_at > cycle);
      i++
  )
    tick(1);
  check(line_in_flight && plan.size() == 0 && line_done_at > cycle,
        "the compound line must be in its flush");
endtask

task automatic case_compound_flush();
  int offset;
  int refused;
  int lines;
  int applied;
  int done_cycle;
  $display("tb_scan: crossings and a commit during the flush of a compound line");
  wait_idle();
  for (int z = 0; z < ZONES; z++) shadow.code[z] = '0;
  shadow.line.samples   = DEPTH_W'(64);
  shadow.line.dead_time = '0;
  set_zones(4'b0001);
  set_compound(3, 0);
  shadow.doppler.pri = PRI_W'(member_duration(shadow) + 40);

  // crossings during the looks, then the flush
  line_done_delay = COMPOUND_FLUSH;
  enc_cfg.filter = FILTER_W'(2);
  enc_cfg.reverse_distance = REV_DIST_W'(2);
  offset = model_count - pin_position;
  shadow.line.min_period = '0;
  shadow.scan.bidirectional = 1'b0;
  set_table(100, 3, 3, 8);
  enc_goto(90 - offset, 6);
  commit_disabled();
  refused = model_refused;
  lines   = model_lines;
  seen_members.delete();
  late_mark = seen_late;
  enc_goto(shadow.positions[0] + 1 - offset, 6);
  tick(DECIDE + 10);
  enc_goto(shadow.positions[2] + 1 - offset, 6);
  tick(DECIDE + 2);
  check(seen_members.size() < 3 && model_refused - refused == 2, $sformatf(
        "crossings during the looks: %0d looks started, %0d refusals, expected 2",
        seen_members.size(),
        model_refused - refused
        ));
  wait_for_flush();
  check(seen_members.size() == 3, $sformatf(
        "%0d looks started before the flush, expected 3", seen_members.size()));
  enc_goto(shadow.positions[7] + 1 - offset, 6);
  tick(DECIDE + 2);
  check(line_in_flight && model_lines == lines + 1 && model_refused - refused == 7, $sformatf(
        "crossings during the flush: in flight %0b, %0d lines, %0d refusals, expected 1 and 7",
        line_in_flight,
        model_lines - lines,
        model_refused - refused
        ));

  // the frame has ended with the last entry, so a commit waits for the line done
  applied = commits_applied;
  done_cycle = line_done_at;
  set_zones(4'b0011);
  request_commit(3);
  while (cycle < done_cycle - 2) tick(1);
  check(line_in_flight && commit_ready && commits_applied == applied,
        "a commit armed during the flush must wait for the line done");
  wait_idle();
  check(commits_applied == applied + 1, "the commit must apply after the line done");
  checkpoint("compound flush");

  // a step decided in the cycle of the line done is refused, one in the next cycle fires
  set_zones(4'b0001);
  set_compound(2, 0);
  enc_goto(90 - offset, 6);
  commit_disabled();
  for (int next = 0; next < 2; next++) begin
    refused = model_refused;
    lines   = model_lines;
    enc_goto(shadow.positions[0] + 1 - offset, 6);
    wait_for_flush();
    enc_goto(shadow.positions[1] - 1 - offset, 6);
    step_decided_at(line_done_at + next);
    tick(DECIDE + 10);
    check(model_lines - lines == 1 + next && model_refused - refused == 1 - next, $sformatf(
          "step decided %0d cycles after the line done: %0d lines, %0d refusals",
          next,
          model_lines - lines,
          model_refused - refused
          ));
    wait_idle();
    enc_goto(shadow.positions[7] + 1 - offset, 6);
    enc_goto(90 - offset, 6);
    checkpoint($sformatf("step %0d cycles after the line done", next));
  end

  line_done_delay = LINE_DONE_LATENCY;
  clear_compound();
  enc_goto(60 - offset, 6);
  commit_disabled();
  checkpoint("compound flush, back below the table");
endtask

// Compound, Doppler and plain lines alternate, each switched by a commit
task automatic case_compound_alternate();
  int duration;
  $display("tb_scan: compound lines between Doppler and plain lines");
  wait_idle();
  for (int z = 0; z < ZONES; z++) shadow.code[z] = '0;
  shadow.line.samples = DEPTH_W'(128);
  set_zones(4'b0001);
  for (int round = 0; round < 3; round++) begin
    set_compound(round + 2, 0);
    duration = member_duration(shadow);
    set_compound(round + 2, duration + round);
    fire_lines(1);
    check_ensemble($sformatf("alternate round %0d, compound", round), 1);
    check_compound_meta($sformatf("alternate round %0d", round), round + 2);
    clear_compound();
    set_doppler(round + 2, duration + 5);
    fire_lines(1);
    check_ensemble($sformatf("alternate round %0d, Doppler", round), 1);
    check(!last_meta.compound && last_meta.doppler,
          "a Doppler line must not carry the compound flag");
    clear_doppler();
    fire_lines(1);
    check(!last_meta.compound && !last_meta.doppler && seen_members.size() == 1,
          "a plain line after a compound line must fire one member");
  end
  shadow.line.samples = DEPTH_W'(64);
  commit_disabled();
  checkpoint("compound alternate");
endtask

task automatic case_compound();
  case_compound_timing();
  case_compound_shots();
  case_compound_flush();
  case_compound_alternate();
endtask

// =============================================================================
// tb_scan_bmode.svh : B-mode line cases of the scan sequencer
// =============================================================================

// ---------------------------------------------------------------------------
// B-mode lines
// ---------------------------------------------------------------------------
// A B-mode line is an IQ line without the Doppler flag. Clearing the flag
// leaves the mode as it is.
task automatic set_bmode(bit on);
  shadow.line.bmode = on;
  if (on) begin
    shadow.line.mode    = MODE_IQ;
    shadow.line.decim   = decim_e'($urandom_range(0, 2));
    shadow.line.doppler = 1'b0;
  end
endtask

function automatic void check_bmode_meta(string what, bit on);
  check(last_meta.bmode == on, $sformatf(
        "%s: metadata B-mode flag %0b, expected %0b", what, last_meta.bmode, on));
endfunction

// Plain, zoned, STA and compound B-mode lines, each set brought by a commit
// with scanning off, and a plain line between them
task automatic case_bmode_sets();
  $display("tb_scan: B-mode lines brought by commits");
  wait_idle();
  for (int z = 0; z < ZONES; z++) shadow.code[z] = '0;
  shadow.line.samples   = DEPTH_W'(64);
  shadow.line.dead_time = '0;
  set_zones(4'b0001);
  set_bmode(1'b1);
  fire_lines(2);
  check_ensemble("B-mode line", 2);
  check_bmode_meta("B-mode line", 1'b1);
  set_bmode(1'b0);
  fire_lines(1);
  check_ensemble("line after a B-mode line", 1);
  check_bmode_meta("line after a B-mode line", 1'b0);

  shadow.line.samples   = DEPTH_W'(512);
  shadow.line.zone_mask = 4'b1111;
  shadow.line.dead_time = DEAD_W'(1);
  set_depth(1, 50, 10);
  set_depth(2, 200, 20);
  set_depth(3, 400, 16);
  set_code(0, 1'b0, 1'b1, 1'b1);
  set_code(1, 1'b1, 1'b1);
  set_code(2, 1'b1, 1'b0);
  set_code(3, 1'b0, 1'b0);
  set_bmode(1'b1);
  fire_lines(2);
  check_ensemble("zoned B-mode line", 2);
  check_bmode_meta("zoned B-mode line", 1'b1);

  shadow.line.samples   = DEPTH_W'(256);
  shadow.line.dead_time = DEAD_W'(2);
  set_sta(random_sta_mask(), $urandom_range(0, ZONES - 1));
  set_bmode(1'b1);
  fire_lines(1);
  check_sta("STA B-mode line", 1);
  check_bmode_meta("STA B-mode line", 1'b1);
  clear_sta();

  for (int z = 0; z < ZONES; z++) shadow.code[z] = '0;
  shadow.line.samples   = DEPTH_W'(64);
  shadow.line.dead_time = '0;
  set_zones(4'b0001);
  set_compound(3, 0);
  set_bmode(1'b1);
  fire_lines(1);
  check_ensemble("compound B-mode line", 1);
  check_compound_meta("compound B-mode line", 3);
  check_bmode_meta("compound B-mode line", 1'b1);
  clear_compound();

  set_bmode(1'b0);
  fire_lines(1);
  check_bmode_meta("line after the compound B-mode line", 1'b0);
  plain_lines("B-mode sets");
endtask

// A commit that toggles the flag is armed in the middle of a frame and
// waits for the next reversal, whose crossing already carries the new flag.
// The lines before it keep the old flag.
task automatic case_bmode_reversal();
  int offset;
  $display("tb_scan: B-mode flag toggled by commits at reversals");
  wait_idle();
  enc_cfg.filter = FILTER_W'(2);
  enc_cfg.reverse_distance = REV_DIST_W'(1);
  offset = model_count - pin_position;
  shadow.scan.bidirectional = 1'b1;
  shadow.line.min_period = '0;
  set_bmode(1'b0);
  set_table(100, 30, 30, 6);
  enc_goto(90 - offset, 6);
  commit_disabled();

  // forward up to entry 3 with the flag clear
  enc_goto(shadow.positions[3] - offset, 12);
  wait_idle();
  check(!last_meta.reverse && last_meta.position == POS_W'(shadow.positions[3]),
        "the forward crossing of entry 3 must fire");
  check_bmode_meta("forward line before the commit", 1'b0);
  set_bmode(1'b1);
  request_commit(3);
  tick(40);
  check(commit_ready, "the commit must wait for the frame end");
  enc_step(1'b0, 60);
  wait_idle();
  check(!commit_ready, "the reversal must apply the commit");
  check(last_meta.reverse && last_meta.position == POS_W'(shadow.positions[3]),
        "the reverse crossing of entry 3 must fire at the reversal");
  check_bmode_meta("reversal line after the commit", 1'b1);

  // Back down past entry 1 with the flag set, then clear it at the next turn.
  // The shadow flag is cleared first with no commit requested, so these
  // lines must take the active flag and not the shadow one.
  shadow.line.bmode = 1'b0;
  enc_goto(shadow.positions[1] - 1 - offset, 12);
  wait_idle();
  check(last_meta.reverse && last_meta.position == POS_W'(shadow.positions[1]),
        "the reverse crossing of entry 1 must fire");
  check_bmode_meta("reverse line before the second commit", 1'b1);
  set_bmode(1'b0);
  request_commit(3);
  tick(40);
  check(commit_ready, "the second commit must wait for the frame end");
  enc_step(1'b1, 60);
  wait_idle();
  check(!commit_ready, "the second reversal must apply the commit");
  check(!last_meta.reverse && last_meta.position == POS_W'(shadow.positions[1]),
        "the forward crossing of entry 1 must fire at the second reversal");
  check_bmode_meta("reversal line after the second commit", 1'b0);

  enc_goto(90 - offset, 12);
  shadow.scan.bidirectional = 1'b0;
  enc_cfg.reverse_distance  = REV_DIST_W'(2);
  commit_disabled();
  checkpoint("B-mode reversals");
endtask

task automatic case_bmode();
  case_bmode_sets();
  case_bmode_reversal();
endtask

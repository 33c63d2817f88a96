// =============================================================================
// tb_regfile_compound.svh : compound line register and check cases
// =============================================================================

localparam int MODE_COMPOUND = 1 << COMPOUND_MODE_BIT;
localparam logic [10:0] CAUSE_COMPOUND_ONLY = 11'h400;
localparam int COMPOUND_FIELD_COUNT = 5;

// Changes of the flag and of each COMPOUND field at the outputs
int          compound_changes     [COMPOUND_FIELD_COUNT];
int          compound_change_cycle[COMPOUND_FIELD_COUNT];
logic [10:0] compound_now         [COMPOUND_FIELD_COUNT];
logic [10:0] compound_prev        [COMPOUND_FIELD_COUNT];

always @(posedge clk) begin
  #1;
  compound_now = '{
      11'(line_cfg.compound),
      11'(compound_cfg.win_start),
      11'(compound_cfg.win_end),
      11'(compound_cfg.shift),
      11'(compound_cfg.rotate_off)
  };
  for (int f = 0; f < COMPOUND_FIELD_COUNT; f++) begin
    if (rst_n && compound_now[f] !== compound_prev[f]) begin
      compound_changes[f]++;
      compound_change_cycle[f] = cycle;
    end
  end
  compound_prev = compound_now;
end

function automatic logic [31:0] compound_word(int w0, int w1, int shift, bit rotate_off);
  return (32'(w0) & 32'h3FF) | ((32'(w1) & 32'h7FF) << 16) | ((32'(shift) & 32'h7) << 28) |
        (32'(rotate_off) << 31);
endfunction

// Unused bits of COMPOUND set at random, which no check may see
function automatic logic [31:0] compound_noise();
  return $urandom() & ~COMPOUND_FIELDS;
endfunction

// ---------------------------------------------------------------------------
// Reset values
// ---------------------------------------------------------------------------
task automatic compound_reset_checks();
  check(line_cfg.compound === 1'b0 && compound_cfg === '0,
        "compound flag or compound_cfg_o not 0 after reset");
  apb_read(COMPOUND_REG);
  check(last_rdata === 32'h0, $sformatf("COMPOUND reads %h after reset", last_rdata));
  apb_read('h104);
  check(last_rdata[COMPOUND_MODE_BIT] === 1'b0, "LINE_MODE.COMPOUND set after reset");
  apb_read('h0004);
  check(last_rdata[23:16] === 8'h16, $sformatf("BUILD reads %h, version 1.6 expected", last_rdata));
endtask

// ---------------------------------------------------------------------------
// Registers
// ---------------------------------------------------------------------------
// A legal compound set on zone 0 alone: IQ by 8, N = 1024 (C = 128), M = 4,
// no Doppler or STA flag
task automatic write_compound_base();
  write_valid_config(0, 0);
  for (int z = 0; z < ZONES; z++) write_code(z, 0, 0, 0);
  apb_write('h10C, 1);
  apb_write('h100, 1024);
  apb_write('h104, MODE_COMPOUND | MODE_IQ_BY_8);
  apb_write(DOPPLER_CONFIG, doppler_word(4, $urandom_range(3), $urandom_range(3)));
  apb_write(COMPOUND_REG, compound_word(10, 100, 2, $urandom_range(1)) | compound_noise());
endtask

task automatic test_compound_registers();
  int          cycles;
  int          changes    [COMPOUND_FIELD_COUNT];
  int          w0;
  int          w1;
  int          shift;
  bit          rotate_off;
  bit          flag;
  bit          refused;
  logic [31:0] data;
  logic [31:0] word;
  phase = "compound registers";
  write_valid_config(0, 0);
  for (int z = 0; z < ZONES; z++) write_code(z, 0, 0, 0);
  apb_write('h10C, 1);
  commit_and_apply(cycles);
  apb_write('h0014, ERROR_ALL);

  // Fields, unused bits and byte strobes
  apb_write(COMPOUND_REG, '1);
  apb_read(COMPOUND_REG);
  check(last_rdata === COMPOUND_FIELDS, $sformatf("COMPOUND written with ones reads %h", last_rdata
        ));
  check(last_err === 1'b0, "COMPOUND read with PSLVERR");
  apb_write(COMPOUND_REG, 0);
  apb_read(COMPOUND_REG);
  check(last_rdata === 32'h0, $sformatf("COMPOUND written with 0 reads %h", last_rdata));
  for (int b = 0; b < 4; b++) begin
    data = $urandom();
    apb_write(COMPOUND_REG, data, 4'(1 << b));
    apb_read(COMPOUND_REG);
    check(last_rdata[8*b+:8] === (data[8*b+:8] & 8'(COMPOUND_FIELDS >> (8 * b))), $sformatf(
          "COMPOUND byte %0d reads %h after %h", b, last_rdata, data));
  end
  apb_write(COMPOUND_REG, '1);
  apb_write(COMPOUND_REG, 0, 4'b0101);
  apb_read(COMPOUND_REG);
  check(last_rdata === 32'hF700_0300, $sformatf(
        "COMPOUND reads %h after a clear of bytes 2 and 0", last_rdata));
  for (int a = 1; a < 4; a++) apb_read(COMPOUND_REG | a);

  // Each field alone
  word = compound_word(1023, 0, 0, 0);
  apb_write(COMPOUND_REG, word);
  apb_read(COMPOUND_REG);
  check(last_rdata === 32'h3FF, $sformatf("W0 of 1023 reads %h", last_rdata));
  apb_write(COMPOUND_REG, compound_word(0, 2047, 0, 0));
  apb_read(COMPOUND_REG);
  check(last_rdata === 32'h07FF_0000, $sformatf("W1 of 2047 reads %h", last_rdata));
  apb_write(COMPOUND_REG, compound_word(0, 0, 7, 0));
  apb_read(COMPOUND_REG);
  check(last_rdata === 32'h7000_0000, $sformatf("SHIFT of 7 reads %h", last_rdata));
  apb_write(COMPOUND_REG, compound_word(0, 0, 0, 1));
  apb_read(COMPOUND_REG);
  check(last_rdata === 32'h8000_0000, $sformatf("ROTATE_OFF reads %h", last_rdata));

  // LINE_MODE.COMPOUND sits alone in byte 2
  apb_write('h104, 0);
  apb_write('h104, MODE_COMPOUND, 4'b0100);
  apb_read('h104);
  check(last_rdata === MODE_COMPOUND, $sformatf(
        "LINE_MODE reads %h after COMPOUND through byte 2", last_rdata));
  apb_write('h104, ~MODE_COMPOUND, 4'b1011);
  apb_read('h104);
  check(last_rdata === (MODE_COMPOUND | 32'h1131), $sformatf(
        "LINE_MODE reads %h after ones in bytes 3, 1 and 0", last_rdata));
  apb_write('h104, '1);
  apb_read('h104);
  check(last_rdata === LINE_MODE_FIELDS, $sformatf(
        "LINE_MODE written with ones reads %h", last_rdata));
  apb_write('h104, 32'hFFFE_FFFF, 4'b0100);
  apb_read('h104);
  check(last_rdata === (LINE_MODE_FIELDS & ~MODE_COMPOUND), $sformatf(
        "LINE_MODE reads %h after COMPOUND cleared through byte 2", last_rdata));
  apb_write('h104, 0);

  // Locked while armed, the shadow and the error bits as for any SH register
  write_compound_base();
  word = m.shadow_m[COMPOUND_REG/4];
  commit_and_wait(refused, cycles);
  check(!refused, "legal compound set for the lock refused");
  apb_write(COMPOUND_REG, ~word, 4'($urandom_range(15, 1)));
  check(last_err === 1'b1, "COMPOUND write while armed without PSLVERR");
  apb_write('h104, MODE_IQ_BY_4, 4'b0100);
  check(last_err === 1'b1, "LINE_MODE.COMPOUND write while armed without PSLVERR");
  apb_read(COMPOUND_REG);
  check(last_rdata === word, $sformatf(
        "COMPOUND reads %h after a locked write, expected %h", last_rdata, word));
  apb_read('h104);
  check(last_rdata[COMPOUND_MODE_BIT] === 1'b1, "LINE_MODE.COMPOUND cleared by a locked write");
  apb_read('h0014);
  check(last_rdata[ERR_LOCKED] === 1'b1, "ERROR.LOCKED not set by a locked COMPOUND write");
  changes = compound_changes;
  apply_at_frame_end();
  idle(2);
  check(line_cfg.compound === 1'b1 && compound_cfg === compound_of(m.shadow_m), $sformatf(
        "the armed compound set was not applied unchanged: flag %b, compound_cfg_o %h",
        line_cfg.compound,
        compound_cfg
        ));
  apb_write('h0014, ERROR_ALL);

  // Flag and fields turn together, one cycle after commit_apply_i, and stay
  // until the apply of the next set
  for (int round = 0; round < 6; round++) begin
    flag = !line_cfg.compound;
    w0   = (int'(compound_cfg.win_start) + $urandom_range(60, 1)) % 64;
    w1   = w0 + 1 + (int'(compound_cfg.win_end) + $urandom_range(60, 1)) % 64;
    if (w1 == int'(compound_cfg.win_end)) w1++;
    shift = (int'(compound_cfg.shift) + $urandom_range(5, 1)) % 6;
    rotate_off = !compound_cfg.rotate_off;
    apb_write(COMPOUND_REG, compound_word(w0, w1, shift, rotate_off) | compound_noise());
    apb_write('h104, flag ? (MODE_COMPOUND | MODE_IQ_BY_8) : MODE_IQ_BY_8);
    changes = compound_changes;
    commit_and_wait(refused, cycles);
    check(!refused, $sformatf("compound set of round %0d refused with causes %b", round, m.cause_m
          ));
    idle($urandom_range(30));
    check(compound_changes == changes, "compound outputs changed before the apply");
    apply_at_frame_end();
    idle(2);
    for (int f = 0; f < COMPOUND_FIELD_COUNT; f++) begin
      check(compound_changes[f] == changes[f] + 1 && compound_change_cycle[f] == apply_cycle + 1,
            $sformatf(
            "compound field %0d changed %0d times, last in cycle %0d, apply in %0d",
            f,
            compound_changes[f] - changes[f],
            compound_change_cycle[f],
            apply_cycle
            ));
    end
    check(
        line_cfg.compound === flag && compound_cfg.win_start === 10'(w0) &&
                compound_cfg.win_end === 11'(w1) && compound_cfg.shift === 3'(shift) &&
                compound_cfg.rotate_off === rotate_off,
        $sformatf(
        "compound outputs %b %h, expected %b W0 %0d W1 %0d h %0d rotate off %b",
        line_cfg.compound,
        compound_cfg,
        flag,
        w0,
        w1,
        shift,
        rotate_off
        ));
  end
  apb_write('h104, 0);
  commit_and_apply(cycles);
endtask

// ---------------------------------------------------------------------------
// Commit check
// ---------------------------------------------------------------------------
// One line setting, committed and expected to be refused with exactly
// causes, or applied when causes is 0. The Doppler gate and wall are random
// unless the Doppler flag is set, because a compound line does not use them.
task automatic expect_compound(int samples, int mode, int members, int w0, int w1, int shift,
                               logic [10:0] causes, string what);
  int            cycles;
  bit            refused;
  bit            rotate_off;
  line_cfg_t     line_before;
  compound_cfg_t compound_before;
  rotate_off = $urandom_range(1);
  apb_write('h100, samples);
  apb_write('h104, mode);
  if (mode & MODE_DOPPLER) apb_write(DOPPLER_CONFIG, doppler_word(members, 0, 1));
  else apb_write(DOPPLER_CONFIG, doppler_word(members, $urandom_range(3), $urandom_range(3)));
  apb_write(COMPOUND_REG, compound_word(w0, w1, shift, rotate_off) | compound_noise());
  line_before = line_cfg;
  compound_before = compound_cfg;
  if (causes != '0) begin
    commit_expect_refusal(causes, what);
    apb_read('h001C);
    check(last_rdata === 32'(causes), $sformatf(
          "%s: CONFIG_CAUSE %h, expected %h", what, last_rdata, causes));
    apb_read('h0014);
    check(last_rdata[ERR_CONFIG] === 1'b1, $sformatf("%s: ERROR.CONFIG not set", what));
    idle(4);
    check(line_cfg === line_before && compound_cfg === compound_before, $sformatf(
          "%s: active set changed after a refusal", what));
    apb_write('h0014, ERROR_ALL);
  end else begin
    commit_and_wait(refused, cycles);
    check(!refused, $sformatf("%s: refused with causes %b", what, m.cause_m));
    apply_at_frame_end();
    idle(2);
    check(
        line_cfg.compound === mode[COMPOUND_MODE_BIT] && compound_cfg.win_start === 10'(w0) &&
                compound_cfg.win_end === 11'(w1) && compound_cfg.shift === 3'(shift) &&
                compound_cfg.rotate_off === rotate_off,
        $sformatf(
        "%s: compound outputs %b %h not the committed set", what, line_cfg.compound, compound_cfg));
  end
endtask

task automatic test_compound_causes();
  int zone;
  int cells;
  int decims[2] = '{MODE_IQ_BY_4, MODE_IQ_BY_8};
  phase = "compound check";
  write_compound_base();
  expect_compound(1024, MODE_COMPOUND | MODE_IQ_BY_8, 4, 10, 100, 2, '0, "legal compound set");

  // Mode and decimation
  expect_compound(1024, MODE_COMPOUND | 'h020, 4, 10, 100, 2, CAUSE_COMPOUND_ONLY, "RF mode");
  expect_compound(1024, MODE_COMPOUND | 'h000, 4, 10, 100, 2, CAUSE_COMPOUND_ONLY,
                  "RF mode, D = 2");
  expect_compound(1024, MODE_COMPOUND | 'h001, 4, 10, 100, 2, CAUSE_COMPOUND_ONLY,
                  "IQ, D = 2, C = 512");
  expect_compound(64, MODE_COMPOUND | 'h001, 2, 0, 1, 0, CAUSE_COMPOUND_ONLY, "IQ, D = 2, C = 32");
  expect_compound(1024, MODE_COMPOUND | MODE_IQ_BY_4, 4, 10, 100, 2, '0, "IQ by 4");

  // Number of looks
  expect_compound(1024, MODE_COMPOUND | MODE_IQ_BY_8, 0, 10, 100, 2, CAUSE_COMPOUND_ONLY, "M = 0");
  expect_compound(1024, MODE_COMPOUND | MODE_IQ_BY_8, 1, 10, 100, 2, CAUSE_COMPOUND_ONLY, "M = 1");
  expect_compound(1024, MODE_COMPOUND | MODE_IQ_BY_8, 2, 10, 100, 2, '0, "M = 2");
  expect_compound(1024, MODE_COMPOUND | MODE_IQ_BY_8, 16, 10, 100, 5, '0, "M = 16");
  expect_compound(1024, MODE_COMPOUND | MODE_IQ_BY_8, 17, 10, 100, 5, CAUSE_COMPOUND_ONLY,
                  "M = 17");
  expect_compound(1024, MODE_COMPOUND | MODE_IQ_BY_8, 31, 10, 100, 5, CAUSE_COMPOUND_ONLY,
                  "M = 31");

  // Window against itself
  expect_compound(1024, MODE_COMPOUND | MODE_IQ_BY_8, 4, 50, 50, 2, CAUSE_COMPOUND_ONLY, "W1 = W0");
  expect_compound(1024, MODE_COMPOUND | MODE_IQ_BY_8, 4, 50, 51, 2, '0, "W1 = W0 + 1");
  expect_compound(1024, MODE_COMPOUND | MODE_IQ_BY_8, 4, 50, 49, 2, CAUSE_COMPOUND_ONLY,
                  "W1 = W0 - 1");
  expect_compound(1024, MODE_COMPOUND | MODE_IQ_BY_8, 4, 0, 0, 2, CAUSE_COMPOUND_ONLY,
                  "W0 = W1 = 0");
  expect_compound(1024, MODE_COMPOUND | MODE_IQ_BY_8, 4, 0, 1, 2, '0, "W0 = 0, W1 = 1");

  // Window end against C = N / D, for D = 4 and 8 and at the largest C
  foreach (decims[d]) begin
    cells = 1024 / ((d == 0) ? 4 : 8);
    expect_compound(1024, MODE_COMPOUND | decims[d], 4, cells - 1, cells, 2, '0, $sformatf(
                    "D = %0d, W1 = C = %0d, W0 = C - 1", (d == 0) ? 4 : 8, cells));
    expect_compound(1024, MODE_COMPOUND | decims[d], 4, 0, cells + 1, 2, CAUSE_COMPOUND_ONLY,
                    $sformatf("D = %0d, W1 = C + 1 = %0d", (d == 0) ? 4 : 8, cells + 1));
  end
  expect_compound(4096, MODE_COMPOUND | MODE_IQ_BY_4, 16, 1023, 1024, 5, '0,
                  "C = 1024, W0 = 1023, W1 = 1024");
  expect_compound(4096, MODE_COMPOUND | MODE_IQ_BY_4, 16, 0, 1025, 5, CAUSE_COMPOUND_ONLY,
                  "C = 1024, W1 = 1025");
  expect_compound(4096, MODE_COMPOUND | MODE_IQ_BY_8, 4, 0, 2047, 5, CAUSE_COMPOUND_ONLY,
                  "C = 512, W1 = 2047");
  expect_compound(64, MODE_COMPOUND | MODE_IQ_BY_8, 2, 7, 8, 0, '0, "N = 64, C = 8, W1 = 8");
  expect_compound(64, MODE_COMPOUND | MODE_IQ_BY_8, 2, 7, 9, 0, CAUSE_COMPOUND_ONLY,
                  "N = 64, C = 8, W1 = 9");

  // Output shift
  expect_compound(1024, MODE_COMPOUND | MODE_IQ_BY_8, 4, 10, 100, 0, '0, "h = 0");
  expect_compound(1024, MODE_COMPOUND | MODE_IQ_BY_8, 4, 10, 100, 5, '0, "h = 5");
  expect_compound(1024, MODE_COMPOUND | MODE_IQ_BY_8, 4, 10, 100, 6, CAUSE_COMPOUND_ONLY, "h = 6");
  expect_compound(1024, MODE_COMPOUND | MODE_IQ_BY_8, 4, 10, 100, 7, CAUSE_COMPOUND_ONLY, "h = 7");

  // Decimation code 3 leaves the window end to MODE, the other rules stay
  expect_compound(1024, MODE_COMPOUND | 'h031, 4, 10, 2000, 2, CAUSE_MODE,
                  "decimation code 3, W1 = 2000");
  expect_compound(1024, MODE_COMPOUND | 'h031, 4, 10, 100, 2, CAUSE_MODE,
                  "decimation code 3, legal window");
  expect_compound(1024, MODE_COMPOUND | 'h031, 1, 10, 100, 2, CAUSE_MODE | CAUSE_COMPOUND_ONLY,
                  "decimation code 3, M = 1");
  expect_compound(1024, MODE_COMPOUND | 'h031, 4, 10, 100, 6, CAUSE_MODE | CAUSE_COMPOUND_ONLY,
                  "decimation code 3, h = 6");
  expect_compound(1024, MODE_COMPOUND | 'h030, 4, 10, 100, 2, CAUSE_COMPOUND_ONLY,
                  "RF mode, decimation code 3");

  // Doppler flag, with a legal and an illegal ensemble
  expect_compound(1024, MODE_COMPOUND | MODE_DOPPLER | MODE_IQ_BY_8, 4, 10, 100, 2,
                  CAUSE_COMPOUND_ONLY, "DOPPLER with a legal ensemble");
  expect_compound(4096, MODE_COMPOUND | MODE_DOPPLER | MODE_IQ_BY_4, 4, 10, 100, 2,
                  CAUSE_DOPPLER_ONLY | CAUSE_COMPOUND_ONLY, "DOPPLER with C = 1024");
  expect_compound(1024, MODE_DOPPLER | MODE_IQ_BY_8, 4, 10, 100, 2, '0,
                  "DOPPLER alone with the same fields");

  // STA flag on a legal STA set
  zone = $urandom_range(ZONES - 1);
  apb_write('h10C, 1 << zone);
  apb_write(LINE_STA, sta_word(STA_RINGS, 1));
  expect_compound(1024, MODE_COMPOUND | MODE_STA | MODE_IQ_BY_8, 4, 10, 100, 2, CAUSE_COMPOUND_ONLY,
                  "STA with a legal transmit mask");
  expect_compound(1024, MODE_STA | MODE_IQ_BY_8, 4, 10, 100, 2, '0, "STA alone");
  apb_write(LINE_STA, sta_word(0, 1));
  expect_compound(1024, MODE_COMPOUND | MODE_STA | MODE_IQ_BY_8, 4, 10, 100, 2,
                  CAUSE_STA_ONLY | CAUSE_COMPOUND_ONLY, "STA with an empty transmit mask");
  apb_write('h10C, 1);

  // Without the flag the compound fields are not checked, and they are
  // applied all the same
  expect_compound(1024, 'h020, 0, 50, 10, 7, '0, "COMPOUND clear, RF, M = 0, W1 < W0, h = 7");
  expect_compound(4096, MODE_IQ_BY_4, 17, 1023, 2047, 6, '0, "COMPOUND clear, W1 = 2047");
  expect_compound(1024, 'h001, 1, 0, 0, 0, '0, "COMPOUND clear, D = 2, W1 = W0");

  // Beside other causes
  apb_write('h10C, 0);
  expect_compound(1024, MODE_COMPOUND | MODE_IQ_BY_8, 4, 10, 200, 2,
                  CAUSE_EMPTY_MASK | CAUSE_COMPOUND_ONLY, "empty zone mask and W1 = C + 72");
  apb_write('h10C, 1);
  expect_compound(4112, MODE_COMPOUND | MODE_IQ_BY_8, 4, 10, 100, 6,
                  CAUSE_LENGTH | CAUSE_COMPOUND_ONLY, "N = 4112 and h = 6");
  expect_compound(1000, MODE_COMPOUND | MODE_IQ_BY_8, 4, 10, 100, 2, CAUSE_LENGTH,
                  "N = 1000 with a legal window");
  expect_compound(2048, MODE_COMPOUND | MODE_IQ_BY_4, 8, 100, 300, 3, '0, "legal set again");
  apb_write('h104, 0);
  expect_compound(1024, 0, 4, 10, 100, 2, '0, "COMPOUND cleared");
  apb_read('h001C);
endtask

// Random line and compound settings, judged by the model
task automatic test_compound_random();
  int          cycles;
  int          refusals;
  int          compound_refusals;
  int          compound_applies;
  int          samples;
  int          cells;
  int          w0;
  int          w1;
  bit          refused;
  logic [31:0] mode;
  phase = "random compound check";
  write_compound_base();
  refusals          = 0;
  compound_refusals = 0;
  compound_applies  = 0;
  for (int round = 0; round < 80; round++) begin
    samples = ($urandom_range(7) == 0) ? $urandom_range(4200) : 16 * $urandom_range(256, 4);
    apb_write('h100, samples);
    mode = $urandom() & 32'h31;
    if ($urandom_range(5) != 0) mode |= MODE_COMPOUND;
    if ($urandom_range(6) == 0) mode |= MODE_DOPPLER;
    if ($urandom_range(6) == 0) mode |= MODE_STA;
    apb_write('h104, mode);
    apb_write(DOPPLER_CONFIG, ($urandom_range(3) == 0) ? $urandom() : doppler_word(
              $urandom_range(17, 1), $urandom_range(3), $urandom_range(3)));

    // half the windows end near C = N / 8, the others anywhere
    cells = samples / 8;
    if (cells < 2) cells = 2;
    if (cells > 1023) cells = 1023;
    w0 = $urandom_range(cells - 1);
    w1 = $urandom_range(1) ? $urandom_range(cells + 1, w0) : $urandom_range(2047);
    apb_write(COMPOUND_REG, ($urandom_range(5) == 0) ? $urandom() : compound_word(
              w0, w1, $urandom_range(6), $urandom_range(1)) | compound_noise());
    apb_write(LINE_STA, $urandom());
    commit_and_wait(refused, cycles);
    check(cycles <= CHECK_LIMIT + POLL_SLACK, $sformatf("compound check took %0d cycles", cycles));
    if (refused) begin
      refusals++;
      if (m.cause_m[COMPOUND_CAUSE]) compound_refusals++;
      apb_read('h001C);
      apb_write('h0014, ERROR_ALL);
    end else begin
      if (m.committed_m['h104/4][COMPOUND_MODE_BIT]) compound_applies++;
      apply_at_frame_end();
    end
  end
  check(refusals > 0 && compound_refusals > 0 && compound_applies > 0, $sformatf(
        "random compound sets: %0d refused, %0d of them for COMPOUND, %0d compound sets applied",
        refusals,
        compound_refusals,
        compound_applies
        ));
  apb_write('h104, 0);
  commit_and_apply(cycles);
endtask

// =============================================================================
// tb_regfile_bmode.svh : B-mode line register and check cases
// =============================================================================

localparam int MODE_BMODE = 1 << BMODE_MODE_BIT;
localparam logic [11:0] CAUSE_BMODE_ONLY = 12'h800;
localparam logic [11:0] CAUSE_GEOMETRY = 12'h040;

// The flag, the slope, the floor and each gain entry, as seen at the outputs
localparam int BMODE_FIELD_COUNT = 3 + GAIN_ENTRIES;

int          bmode_changes     [BMODE_FIELD_COUNT];
int          bmode_change_cycle[BMODE_FIELD_COUNT];
logic [15:0] bmode_now         [BMODE_FIELD_COUNT];
logic [15:0] bmode_prev        [BMODE_FIELD_COUNT];

always @(posedge clk) begin
  #1;
  bmode_now[0] = 16'(line_cfg.bmode);
  bmode_now[1] = 16'(bmode_cfg.slope);
  bmode_now[2] = bmode_cfg.floor_level;
  for (int j = 0; j < GAIN_ENTRIES; j++) bmode_now[3+j] = bmode_cfg.gain[j];
  for (int f = 0; f < BMODE_FIELD_COUNT; f++) begin
    if (rst_n && bmode_now[f] !== bmode_prev[f]) begin
      bmode_changes[f]++;
      bmode_change_cycle[f] = cycle;
    end
  end
  bmode_prev = bmode_now;
end

function automatic logic [31:0] bmode_word(int slope, int floor_level);
  return (32'(slope) & 32'hFFF) | ((32'(floor_level) & 32'hFFFF) << 16);
endfunction

function automatic int gain_addr(int j);
  return GAIN_BASE + 4 * j;
endfunction

// ---------------------------------------------------------------------------
// Reset values
// ---------------------------------------------------------------------------
task automatic bmode_reset_checks();
  check(line_cfg.bmode === 1'b0 && bmode_cfg === '0,
        "B-mode flag or bmode_cfg_o not 0 after reset");
  apb_read(BMODE_REG);
  check(last_rdata === 32'h0, $sformatf("BMODE reads %h after reset", last_rdata));
  for (int j = 0; j < GAIN_ENTRIES; j++) begin
    apb_read(gain_addr(j));
    check(last_rdata === 32'h0, $sformatf("GAIN[%0d] reads %h after reset", j, last_rdata));
  end
  apb_read('h104);
  check(last_rdata[BMODE_MODE_BIT] === 1'b0, "LINE_MODE.BMODE set after reset");
endtask

// ---------------------------------------------------------------------------
// Registers
// ---------------------------------------------------------------------------
task automatic test_bmode_registers();
  int          cycles;
  int          changes     [BMODE_FIELD_COUNT];
  int          slope;
  int          floor_level;
  int          holes       [                $];
  bit          flag;
  bit          refused;
  logic [31:0] data;
  logic [31:0] word;
  logic [15:0] gains       [     GAIN_ENTRIES];
  logic [15:0] want        [BMODE_FIELD_COUNT];
  phase = "bmode registers";
  write_valid_config(0, 0);
  for (int z = 0; z < ZONES; z++) write_code(z, 0, 0, 0);
  apb_write('h10C, 1);
  commit_and_apply(cycles);
  apb_write('h0014, ERROR_ALL);

  // BMODE fields, unused bits and byte strobes
  apb_write(BMODE_REG, '1);
  expect_waits(REGISTER_WAITS, "BMODE write");
  apb_read(BMODE_REG);
  expect_waits(REGISTER_WAITS, "BMODE read");
  check(last_rdata === BMODE_FIELDS && last_err === 1'b0, $sformatf(
        "BMODE written with ones reads %h", last_rdata));
  apb_write(BMODE_REG, 0);
  apb_read(BMODE_REG);
  check(last_rdata === 32'h0, $sformatf("BMODE written with 0 reads %h", last_rdata));
  for (int b = 0; b < 4; b++) begin
    data = $urandom();
    apb_write(BMODE_REG, data, 4'(1 << b));
    apb_read(BMODE_REG);
    check(last_rdata[8*b+:8] === (data[8*b+:8] & 8'(BMODE_FIELDS >> (8 * b))), $sformatf(
          "BMODE byte %0d reads %h after %h", b, last_rdata, data));
  end
  apb_write(BMODE_REG, bmode_word(4095, 0));
  apb_read(BMODE_REG);
  check(last_rdata === 32'h0000_0FFF, $sformatf("SLOPE of 4095 reads %h", last_rdata));
  apb_write(BMODE_REG, bmode_word(0, 65535));
  apb_read(BMODE_REG);
  check(last_rdata === 32'hFFFF_0000, $sformatf("FLOOR of 65535 reads %h", last_rdata));
  for (int a = 1; a < 4; a++) apb_read(BMODE_REG | a);

  // Every gain entry, with its sign bit and unused bits
  for (int j = 0; j < GAIN_ENTRIES; j++) begin
    apb_write(gain_addr(j), '1);
    expect_waits(REGISTER_WAITS, "GAIN write");
    apb_read(gain_addr(j));
    expect_waits(REGISTER_WAITS, "GAIN read");
    check(last_rdata === GAIN_FIELDS && last_err === 1'b0, $sformatf(
          "GAIN[%0d] written with ones reads %h", j, last_rdata));
    apb_write(gain_addr(j), 32'hFFFF_8000);
    apb_read(gain_addr(j));
    check(last_rdata === 32'h0000_8000, $sformatf(
          "GAIN[%0d] written with -32768 reads %h", j, last_rdata));
    apb_write(gain_addr(j), 32'h0000_7FFF);
    apb_read(gain_addr(j));
    check(last_rdata === 32'h0000_7FFF, $sformatf(
          "GAIN[%0d] written with 32767 reads %h", j, last_rdata));
    data = $urandom();
    apb_write(gain_addr(j), data, 4'($urandom_range(15)));
    apb_read(gain_addr(j) | $urandom_range(3));
  end

  // Entries are distinct words, read back after all are written
  for (int j = 0; j < GAIN_ENTRIES; j++) begin
    gains[j] = 16'($urandom());
    apb_write(gain_addr(j), {16'($urandom()), gains[j]});
  end
  for (int j = 0; j < GAIN_ENTRIES; j++) begin
    apb_read(gain_addr(j));
    check(last_rdata === {16'h0, gains[j]}, $sformatf(
          "GAIN[%0d] reads %h, expected %h", j, last_rdata, gains[j]));
  end

  // Neighbours of the new words stay unmapped
  holes = '{'h164, 'h168, 'h1FC, 'h684, 'h688, 'h6FC, 'h0FFC};
  foreach (holes[i]) begin
    apb_write(holes[i], $urandom());
    check(last_err === 1'b1, $sformatf("write to %h without PSLVERR", holes[i]));
    apb_read(holes[i]);
    check(last_err === 1'b1, $sformatf("read of %h without PSLVERR", holes[i]));
  end

  // LINE_MODE.BMODE sits in byte 2 beside COMPOUND
  apb_write('h104, 0);
  apb_write('h104, MODE_BMODE, 4'b0100);
  apb_read('h104);
  check(last_rdata === MODE_BMODE, $sformatf(
        "LINE_MODE reads %h after BMODE through byte 2", last_rdata));
  apb_write('h104, ~MODE_BMODE, 4'b1011);
  apb_read('h104);
  check(last_rdata === (MODE_BMODE | 32'h1131), $sformatf(
        "LINE_MODE reads %h after ones in bytes 3, 1 and 0", last_rdata));
  apb_write('h104, MODE_COMPOUND, 4'b0100);
  apb_read('h104);
  check(last_rdata === (MODE_COMPOUND | 32'h1131), $sformatf(
        "LINE_MODE reads %h after COMPOUND alone through byte 2", last_rdata));
  apb_write('h104, 0);

  // Locked while armed, the shadow and the error bits as for any SH register
  slope       = $urandom_range(4095);
  floor_level = $urandom_range(65535);
  word        = bmode_word(slope, floor_level);
  apb_write(BMODE_REG, word | ($urandom() & ~BMODE_FIELDS));
  apb_write('h104, MODE_BMODE | MODE_IQ_BY_4);
  commit_and_wait(refused, cycles);
  check(!refused, "legal B-mode set for the lock refused");
  apb_write(BMODE_REG, ~word, 4'($urandom_range(15, 1)));
  check(last_err === 1'b1, "BMODE write while armed without PSLVERR");
  for (int j = 0; j < GAIN_ENTRIES; j += 8) begin
    apb_write(gain_addr(j), ~{16'h0, gains[j]});
    check(last_err === 1'b1, $sformatf("GAIN[%0d] write while armed without PSLVERR", j));
  end
  apb_write('h104, 0, 4'b0100);
  check(last_err === 1'b1, "LINE_MODE.BMODE write while armed without PSLVERR");
  apb_read(BMODE_REG);
  check(last_rdata === word, $sformatf(
        "BMODE reads %h after a locked write, expected %h", last_rdata, word));
  apb_read(gain_addr(0));
  check(last_rdata === {16'h0, gains[0]}, $sformatf(
        "GAIN[0] reads %h after a locked write", last_rdata));
  apb_read('h104);
  check(last_rdata[BMODE_MODE_BIT] === 1'b1, "LINE_MODE.BMODE cleared by a locked write");
  apb_read('h0014);
  check(last_rdata[ERR_LOCKED] === 1'b1, "ERROR.LOCKED not set by a locked B-mode write");
  apply_at_frame_end();
  idle(2);
  check(
      line_cfg.bmode === 1'b1 && bmode_cfg.slope === 12'(slope) &&
            bmode_cfg.floor_level === 16'(floor_level),
      $sformatf(
      "the armed B-mode set was not applied unchanged: flag %b, slope %0d, floor %0d",
      line_cfg.bmode,
      bmode_cfg.slope,
      bmode_cfg.floor_level
      ));
  for (int j = 0; j < GAIN_ENTRIES; j++) begin
    check(bmode_cfg.gain[j] === gains[j], $sformatf(
          "gain %0d of bmode_cfg_o %h, expected the armed %h", j, bmode_cfg.gain[j], gains[j]));
  end
  apb_write('h0014, ERROR_ALL);

  // The flag, both fields and every gain entry turn together, one cycle
  // after commit_apply_i, and stay until the apply of the next set
  for (int round = 0; round < 6; round++) begin
    flag        = !line_cfg.bmode;
    slope       = (int'(bmode_cfg.slope) + $urandom_range(4095, 1)) % 4096;
    floor_level = (int'(bmode_cfg.floor_level) + $urandom_range(65535, 1)) % 65536;
    want[0]     = 16'(flag);
    want[1]     = 16'(slope);
    want[2]     = 16'(floor_level);
    for (int j = 0; j < GAIN_ENTRIES; j++) begin
      gains[j]  = bmode_cfg.gain[j] ^ 16'($urandom_range(16'hFFFF, 1));
      want[3+j] = gains[j];
      apb_write(gain_addr(j), {16'($urandom()), gains[j]});
    end
    apb_write(BMODE_REG, bmode_word(slope, floor_level) | ($urandom() & ~BMODE_FIELDS));
    apb_write('h104, flag ? (MODE_BMODE | MODE_IQ_BY_8) : MODE_IQ_BY_8);
    changes = bmode_changes;
    commit_and_wait(refused, cycles);
    check(!refused, $sformatf("B-mode set of round %0d refused with causes %b", round, m.cause_m));
    idle($urandom_range(30));
    check(bmode_changes == changes, "B-mode outputs changed before the apply");
    apply_at_frame_end();
    idle(2);
    for (int f = 0; f < BMODE_FIELD_COUNT; f++) begin
      check(
          bmode_changes[f] == changes[f] + 1 && bmode_change_cycle[f] == apply_cycle + 1 &&
                bmode_now[f] === want[f],
          $sformatf(
          "B-mode field %0d changed %0d times, last in cycle %0d to %h, apply in %0d, expected %h",
          f,
          bmode_changes[f] - changes[f],
          bmode_change_cycle[f],
          bmode_now[f],
          apply_cycle,
          want[f]
          ));
    end
  end
  apb_write('h104, 0);
  commit_and_apply(cycles);
endtask

// ---------------------------------------------------------------------------
// Commit check
// ---------------------------------------------------------------------------
// One LINE_MODE value, committed and expected to be refused with exactly
// causes, or applied when causes is 0. BMODE and GAIN take random values,
// which no check may see.
task automatic expect_bmode(int mode, logic [11:0] causes, string what);
  int                cycles;
  int                slope;
  int                floor_level;
  int                entry;
  bit                refused;
  logic       [15:0] gain;
  line_cfg_t         line_before;
  bmode_cfg_t        bmode_before;
  slope       = $urandom_range(4095);
  floor_level = $urandom_range(65535);
  entry       = $urandom_range(GAIN_ENTRIES - 1);
  gain        = 16'($urandom());
  apb_write('h104, mode);
  apb_write(BMODE_REG, bmode_word(slope, floor_level) | ($urandom() & ~BMODE_FIELDS));
  apb_write(gain_addr(entry), {16'($urandom()), gain});
  line_before  = line_cfg;
  bmode_before = bmode_cfg;
  if (causes != '0) begin
    commit_expect_refusal(causes, what);
    apb_read('h001C);
    check(last_rdata === 32'(causes), $sformatf(
          "%s: CONFIG_CAUSE %h, expected %h", what, last_rdata, causes));
    apb_read('h0014);
    check(last_rdata[ERR_CONFIG] === 1'b1, $sformatf("%s: ERROR.CONFIG not set", what));
    idle(4);
    check(line_cfg === line_before && bmode_cfg === bmode_before, $sformatf(
          "%s: active set changed after a refusal", what));
    apb_write('h0014, ERROR_ALL);
  end else begin
    commit_and_wait(refused, cycles);
    check(!refused, $sformatf("%s: refused with causes %b", what, m.cause_m));
    apply_at_frame_end();
    idle(2);
    check(
        line_cfg.bmode === mode[BMODE_MODE_BIT] && bmode_cfg.slope === 12'(slope) &&
              bmode_cfg.floor_level === 16'(floor_level) && bmode_cfg.gain[entry] === gain,
        $sformatf("%s: B-mode outputs %b %h not the committed set", what, line_cfg.bmode, bmode_cfg
        ));
  end
endtask

// A legal base on zone 0: N = 1024, a legal Doppler ensemble (D = 4 or 8,
// M = 4, G = 1, K = 1), a legal compound window and a full STA transmit mask
task automatic write_bmode_base();
  write_valid_config(0, 0);
  for (int z = 0; z < ZONES; z++) write_code(z, 0, 0, 0);
  apb_write('h10C, 1);
  apb_write('h100, 1024);
  apb_write('h104, MODE_BMODE | MODE_IQ_BY_4);
  apb_write(DOPPLER_CONFIG, doppler_word(4, 0, 1));
  apb_write(COMPOUND_REG, compound_word(10, 100, 2, $urandom_range(1)));
  apb_write(LINE_STA, sta_word(STA_RINGS, 1));
endtask

task automatic test_bmode_causes();
  int          ring;
  logic [31:0] saved;
  phase = "bmode check";
  write_bmode_base();
  expect_bmode(MODE_BMODE | MODE_IQ_BY_4, '0, "legal B-mode set");

  // Mode and decimation
  expect_bmode(MODE_BMODE | 'h001, '0, "IQ by 2");
  expect_bmode(MODE_BMODE | MODE_IQ_BY_8, '0, "IQ by 8");
  expect_bmode(MODE_BMODE | 'h000, CAUSE_BMODE_ONLY, "RF mode");
  expect_bmode(MODE_BMODE | 'h020, CAUSE_BMODE_ONLY, "RF mode, decimation field 2");
  expect_bmode(MODE_BMODE | 'h030, CAUSE_BMODE_ONLY, "RF mode, decimation code 3");
  expect_bmode(MODE_BMODE | 'h031, CAUSE_MODE, "IQ mode, decimation code 3");
  expect_bmode('h030, '0, "BMODE clear, RF mode, decimation code 3");

  // Doppler flag, with a legal and an illegal ensemble
  expect_bmode(MODE_BMODE | MODE_DOPPLER | MODE_IQ_BY_8, CAUSE_BMODE_ONLY,
               "DOPPLER with a legal ensemble");
  expect_bmode(MODE_BMODE | MODE_DOPPLER | 'h001, CAUSE_DOPPLER_ONLY | CAUSE_BMODE_ONLY,
               "DOPPLER at D = 2");
  expect_bmode(MODE_BMODE | MODE_DOPPLER | 'h020, CAUSE_DOPPLER_ONLY | CAUSE_BMODE_ONLY,
               "DOPPLER in RF mode");
  expect_bmode(MODE_DOPPLER | MODE_IQ_BY_8, '0, "DOPPLER alone");
  expect_bmode(MODE_DOPPLER | 'h020, CAUSE_DOPPLER_ONLY, "DOPPLER alone in RF mode");

  // STA and compound lines combine with BMODE
  expect_bmode(MODE_BMODE | MODE_STA | MODE_IQ_BY_4, '0, "STA");
  expect_bmode(MODE_BMODE | MODE_STA | 'h000, CAUSE_BMODE_ONLY, "STA in RF mode");
  expect_bmode(MODE_BMODE | MODE_STA | MODE_DOPPLER | MODE_IQ_BY_8,
               CAUSE_STA_ONLY | CAUSE_BMODE_ONLY, "STA and DOPPLER");
  expect_bmode(MODE_BMODE | MODE_COMPOUND | MODE_IQ_BY_8, '0, "COMPOUND");
  expect_bmode(MODE_BMODE | MODE_COMPOUND | 'h020, CAUSE_COMPOUND_ONLY | CAUSE_BMODE_ONLY,
               "COMPOUND in RF mode");
  expect_bmode(MODE_BMODE | MODE_COMPOUND | MODE_DOPPLER | MODE_IQ_BY_8,
               CAUSE_COMPOUND_ONLY | CAUSE_BMODE_ONLY, "COMPOUND and DOPPLER");
  expect_bmode(MODE_BMODE | MODE_COMPOUND | MODE_STA | MODE_IQ_BY_8, CAUSE_COMPOUND_ONLY,
               "COMPOUND and STA");

  // Beside other causes
  apb_write('h10C, 0);
  expect_bmode(MODE_BMODE | 'h000, CAUSE_EMPTY_MASK | CAUSE_BMODE_ONLY, "empty mask, RF mode");
  expect_bmode(MODE_BMODE | MODE_IQ_BY_4, CAUSE_EMPTY_MASK, "empty mask, IQ mode");
  apb_write('h100, 1000);
  expect_bmode(MODE_BMODE | MODE_DOPPLER | 'h031,
               CAUSE_EMPTY_MASK | CAUSE_LENGTH | CAUSE_MODE | CAUSE_BMODE_ONLY,
               "empty mask, N = 1000, decimation code 3 and DOPPLER");
  apb_write('h10C, 1);
  expect_bmode(MODE_BMODE | 'h000, CAUSE_LENGTH | CAUSE_BMODE_ONLY, "N = 1000, RF mode");
  apb_write('h100, 1024);
  ring  = $urandom_range(NUM_RINGS - 1);
  saved = m.shadow_m[('h204+16*ring)/4];
  apb_write('h200 + 16 * ring, 1 << 20);
  apb_write('h204 + 16 * ring, 32'h7FFF);
  expect_bmode(MODE_BMODE | 'h020, CAUSE_GEOMETRY | CAUSE_BMODE_ONLY, "bad ring sag, RF mode");
  apb_write('h204 + 16 * ring, saved);

  // A legal set again, then the flag cleared
  expect_bmode(MODE_BMODE | MODE_IQ_BY_8, '0, "legal B-mode set again");
  expect_bmode(0, '0, "BMODE cleared");
  apb_read('h001C);
endtask

// Random line settings with the B-mode flag, judged by the model
task automatic test_bmode_random();
  int          cycles;
  int          refusals;
  int          bmode_refusals;
  int          bmode_beside;
  int          bmode_applies;
  bit          refused;
  logic [31:0] mode;
  phase = "random bmode check";
  write_bmode_base();
  refusals       = 0;
  bmode_refusals = 0;
  bmode_beside   = 0;
  bmode_applies  = 0;
  for (int round = 0; round < 80; round++) begin
    apb_write('h100, ($urandom_range(7) == 0) ? $urandom_range(4200) : 16 * $urandom_range(256, 4));
    mode = $urandom() & 32'h31;
    if ($urandom_range(4) != 0) mode |= MODE_BMODE;
    if ($urandom_range(4) == 0) mode |= MODE_DOPPLER;
    if ($urandom_range(6) == 0) mode |= MODE_STA;
    if ($urandom_range(6) == 0) mode |= MODE_COMPOUND;
    apb_write('h104, mode | ($urandom() & ~LINE_MODE_FIELDS));
    apb_write('h10C, ($urandom_range(4) == 0) ? $urandom_range(15) : 1 << $urandom_range(3));
    apb_write(DOPPLER_CONFIG, ($urandom_range(3) == 0) ? $urandom() : doppler_word(
              $urandom_range(17, 1), $urandom_range(3), $urandom_range(3)));
    apb_write(COMPOUND_REG, ($urandom_range(3) == 0) ? $urandom() : compound_word(
              10, 100, $urandom_range(6), $urandom_range(1)));
    apb_write(LINE_STA, $urandom());
    apb_write(BMODE_REG, $urandom());
    apb_write(gain_addr($urandom_range(GAIN_ENTRIES - 1)), $urandom());
    commit_and_wait(refused, cycles);
    check(cycles <= CHECK_LIMIT + POLL_SLACK, $sformatf("B-mode check took %0d cycles", cycles));
    if (refused) begin
      refusals++;
      if (m.cause_m[BMODE_CAUSE]) bmode_refusals++;
      if (m.cause_m[BMODE_CAUSE] && m.cause_m[BMODE_CAUSE-1:0] != '0) bmode_beside++;
      apb_read('h001C);
      apb_write('h0014, ERROR_ALL);
    end else begin
      if (m.committed_m['h104/4][BMODE_MODE_BIT]) bmode_applies++;
      apply_at_frame_end();
    end
  end
  check(refusals > 0 && bmode_refusals > 0 && bmode_beside > 0 && bmode_applies > 0, $sformatf(
        "random B-mode sets: %0d refused, %0d of them for BMODE, %0d beside another cause, %0d B-mode sets applied",
        refusals,
        bmode_refusals,
        bmode_beside,
        bmode_applies
        ));
  apb_write('h104, 0);
  commit_and_apply(cycles);
endtask

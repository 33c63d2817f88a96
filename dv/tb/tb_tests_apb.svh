// =============================================================================
// tb_tests_apb.svh : register reads with changing write data
// =============================================================================

// ---------------------------------------------------------------------------
// Register map
// ---------------------------------------------------------------------------
localparam int MAP_REFILL_ROUNDS = 3;

typedef enum int {
  MAP_READ_ONLY,
  MAP_WRITE_ONLY,
  MAP_CONTROL,
  MAP_ERROR,
  MAP_SHADOW,
  MAP_SCAN,
  MAP_UNMAPPED
} map_access_e;

logic [APB_ADDR_W-1:0] map_address[$];
map_access_e           map_access [$];
logic [          31:0] map_bits   [$];

// value held by each writable word, and the ERROR bits known at the sweep
logic [          31:0] map_value  [int];
logic [          31:0] map_error_bits;
logic [          31:0] map_error_value;
logic [          31:0] map_cause;

function automatic void map_add(logic [APB_ADDR_W-1:0] address, map_access_e access,
                                logic [31:0] bits = 32'hFFFF_FFFF);
  map_address.push_back(address);
  map_access.push_back(access);
  map_bits.push_back(bits);
endfunction

// every word of the map in this build, with the bits of its fields
function automatic void map_build();
  logic [APB_ADDR_W-1:0] base;
  map_address.delete();
  map_access.delete();
  map_bits.delete();

  // control, status and counters
  map_add(REG_ID, MAP_READ_ONLY);
  map_add(REG_BUILD, MAP_READ_ONLY);
  map_add(REG_CTRL, MAP_CONTROL, 32'h0000_0007);
  map_add(REG_CMD, MAP_WRITE_ONLY);
  map_add(REG_STATUS, MAP_READ_ONLY);
  map_add(REG_ERROR, MAP_ERROR, 32'h0000_07FF);
  map_add(REG_IRQ_ENABLE, MAP_CONTROL, 32'h0000_07FF);
  map_add(REG_CONFIG_CAUSE, MAP_READ_ONLY);
  map_add(REG_ENC_POSITION, MAP_READ_ONLY);
  map_add(REG_ENC_PRESET, MAP_CONTROL, 32'h00FF_FFFF);
  map_add(REG_ENC_INDEX_POS, MAP_READ_ONLY);
  map_add(REG_ENC_FILTER, MAP_CONTROL, 32'h0000_000F);
  map_add(REG_ENC_REVERSE, MAP_CONTROL, 32'h0000_00FF);
  map_add(REG_TIMESTAMP, MAP_READ_ONLY);
  map_add(REG_LINE_NUMBER, MAP_READ_ONLY);
  map_add(REG_CNT_FIRED, MAP_READ_ONLY);
  map_add(REG_CNT_REFUSED, MAP_READ_ONLY);
  map_add(REG_CNT_DROPPED, MAP_READ_ONLY);
  map_add(REG_CNT_OVERRANGE, MAP_READ_ONLY);
  map_add(REG_CNT_ILLEGAL, MAP_READ_ONLY);
  map_add(REG_CNT_CLEAR, MAP_WRITE_ONLY);
  for (int r = 0; r < NUM_RINGS; r++) map_add(REG_TP_ERRORS + 16'(4 * r), MAP_READ_ONLY);

  // shadowed line configuration
  map_add(REG_LINE_SAMPLES, MAP_SHADOW, 32'h0000_1FFF);
  map_add(REG_LINE_MODE, MAP_SHADOW, 32'h0011_1131);
  map_add(REG_LINE_NCO, MAP_SHADOW, 32'h0000_FFFF);
  map_add(REG_LINE_ZONE_MASK, MAP_SHADOW, 32'h0000_000F);
  map_add(REG_LINE_MIN_PERIOD, MAP_SHADOW, 32'h000F_FFFF);
  map_add(REG_LINE_DEAD_TIME, MAP_SHADOW, 32'h0000_FFFF);
  map_add(REG_LINE_BLANK, MAP_SHADOW, 32'h0000_00FF);
  map_add(REG_SCAN_CONFIG, MAP_SHADOW, 32'h0001_03FF);
  map_add(REG_DOPPLER_CONFIG, MAP_SHADOW, 32'h0000_331F);
  map_add(REG_DOPPLER_PRI, MAP_SHADOW, 32'h000F_FFFF);
  for (int j = 0; j < WALL_TAPS; j++)
    map_add(REG_DOPPLER_TAP + 16'(4 * j), MAP_SHADOW, 32'h0000_FFFF);
  map_add(REG_LINE_STA, MAP_SHADOW, 32'h0000_0300 | 32'((1 << NUM_RINGS) - 1));
  map_add(REG_COMPOUND, MAP_SHADOW, 32'hF7FF_03FF);
  for (int r = 0; r < NUM_RINGS; r++) map_add(REG_DESKEW + 16'(4 * r), MAP_SHADOW, 32'h0000_001F);
  map_add(REG_BMODE, MAP_SHADOW, 32'hFFFF_0FFF);

  // shadowed tables
  for (int r = 0; r < NUM_RINGS; r++) begin
    base = TBL_RING + 16'(RING_STRIDE * r);
    map_add(base + RING_RHO_SQ, MAP_SHADOW, 32'h00FF_FFFF);
    map_add(base + RING_SAG, MAP_SHADOW, 32'h0000_FFFF);
    map_add(base + RING_JOIN, MAP_SHADOW, 32'h0000_0FFF);
    map_add(base + RING_RAMP, MAP_SHADOW, 32'h0000_0FFF);
  end
  for (int z = 0; z < ZONES; z++) begin
    base = TBL_ZONE + 16'(ZONE_STRIDE * z);
    map_add(base + ZONE_PATTERN, MAP_SHADOW, 32'h0000_0007);
    map_add(base + ZONE_START, MAP_SHADOW, 32'h0000_0FFF);
    map_add(base + ZONE_BLEND, MAP_SHADOW, 32'h0000_0FFF);
    map_add(base + ZONE_RX_ORIGIN, MAP_SHADOW, 32'h0000_0FFF);
    map_add(base + ZONE_CODE, MAP_SHADOW, 32'h0F01_F1F7);
    map_add(base + ZONE_CODE_A, MAP_SHADOW);
    map_add(base + ZONE_CODE_B, MAP_SHADOW);
    for (int r = 0; r < NUM_RINGS; r++)
      map_add(base + ZONE_TX_DELAY + 16'(4 * r), MAP_SHADOW, 32'h0000_03FF);
  end
  for (int p = 0; p < PATTERNS; p++) begin
    base = TBL_PATTERN + 16'(PATTERN_STRIDE * p);
    map_add(base + PATTERN_LENGTH, MAP_SHADOW, 32'h0000_007F);
    for (int w = 0; w < PATTERN_LEN_MAX / 16; w++)
      map_add(base + PATTERN_CODE + 16'(4 * w), MAP_SHADOW);
  end
  for (int z = 0; z < ZONES; z++)
    for (int t = 0; t < CHIP_TAPS; t++)
      map_add(TBL_CHIP + 16'(CHIP_STRIDE * z + 4 * t), MAP_SHADOW, 32'h0000_FFFF);
  for (int j = 0; j < GAIN_POINTS; j++) map_add(TBL_GAIN + 16'(4 * j), MAP_SHADOW, 32'h0000_FFFF);
  for (int i = 0; i < BANKS * PHASES * TAPS; i++)
    map_add(TBL_FIR + 16'(4 * i), MAP_SHADOW, 32'h0000_FFFF);
  for (int i = 0; i < SCAN_ENTRIES; i++) map_add(TBL_SCAN + 16'(4 * i), MAP_SCAN, 32'h00FF_FFFF);

  // holes between and after the registers
  map_add(16'h003C, MAP_UNMAPPED);
  map_add(16'h0058, MAP_UNMAPPED);
  map_add(16'h0FFC, MAP_UNMAPPED);
  map_add(REG_BMODE + 16'h4, MAP_UNMAPPED);
  map_add(REG_TP_ERRORS + 16'(4 * NUM_RINGS), MAP_UNMAPPED);
  map_add(TBL_RING + 16'(RING_STRIDE * NUM_RINGS), MAP_UNMAPPED);
  map_add(TBL_ZONE + 16'h001C, MAP_UNMAPPED);
  map_add(TBL_PATTERN + 16'h0004, MAP_UNMAPPED);
  if (NUM_RINGS < MAX_RINGS) begin
    map_add(REG_DESKEW + 16'(4 * NUM_RINGS), MAP_UNMAPPED);
    map_add(TBL_ZONE + 16'(ZONE_TX_DELAY + 4 * NUM_RINGS), MAP_UNMAPPED);
  end
endfunction

// reset values of the writable words
function automatic void map_reset();
  map_value.delete();
  foreach (map_address[i])
    if (map_access[i] inside {MAP_CONTROL, MAP_SHADOW, MAP_SCAN}) map_value[map_address[i]] = '0;
  map_value[REG_LINE_SAMPLES]   = 32'd1024;
  map_value[REG_LINE_ZONE_MASK] = 32'h1;
  map_value[REG_ENC_REVERSE]    = 32'h1;
  map_error_bits                = 32'h0000_07FF;
  map_error_value               = '0;
  map_cause                     = '0;
endfunction

// indices of the map in random order
function automatic void map_order(output int order[$]);
  order.delete();
  foreach (map_address[i]) order.push_back(i);
  for (int i = order.size() - 1; i > 0; i--) begin
    int j = $urandom_range(i);
    int held = order[i];
    order[i] = order[j];
    order[j] = held;
  end
endfunction

// ---------------------------------------------------------------------------
// Expected values
// ---------------------------------------------------------------------------
// Status word of the model for a read whose first access cycle follows edge
// `first`. TIMESTAMP is 0 in the cycle that follows the release edge.
function automatic logic [31:0] map_status(logic [APB_ADDR_W-1:0] address, longint first);
  case (address)
    REG_ID:            return ID_VALUE;
    REG_BUILD:         return 32'(NUM_RINGS) | (32'(SPC) << 4) | (32'(SPEC_VERSION) << 16);
    REG_STATUS:
    return (32'(scan.in_flight(first)) << STATUS_IN_FLIGHT) |
        (32'(scan.armed) << STATUS_SCAN_ARMED) | (32'(scan.reverse) << STATUS_REVERSE);
    REG_CONFIG_CAUSE:  return map_cause;
    REG_ENC_POSITION:  return 32'(scan.count);
    REG_ENC_INDEX_POS: return 32'(scan.index_position);
    REG_TIMESTAMP:     return 32'(first - scan.reset_cycle);
    REG_LINE_NUMBER:   return 32'(scan.line_number);
    REG_CNT_FIRED:     return 32'(scan.count_fired);
    REG_CNT_REFUSED:   return 32'(scan.count_refused);
    REG_CNT_DROPPED:   return 32'(drops_since_reset);
    REG_CNT_OVERRANGE: return 32'(overrange_lines);
    REG_CNT_ILLEGAL:   return 32'(scan.count_illegal);
    default:           return '0;
  endcase
endfunction

// shadow word that the firmware calls of the testbench have written
function automatic logic [31:0] map_config_word(tb_config cfg, logic [APB_ADDR_W-1:0] address);
  int index, offset, r, z;
  logic [31:0] word = '0;
  case (address)
    REG_LINE_SAMPLES:    return 32'(cfg.samples);
    REG_LINE_NCO:        return 32'(cfg.nco);
    REG_LINE_ZONE_MASK:  return 32'(cfg.zone_mask);
    REG_LINE_MIN_PERIOD: return 32'(cfg.min_period);
    REG_LINE_DEAD_TIME:  return 32'(cfg.dead_time);
    REG_LINE_BLANK:      return 32'(cfg.blank_guard);
    REG_SCAN_CONFIG:     return 32'(cfg.scan_count) | (32'(cfg.bidirectional) << SCAN_BIDIR);
    default:             ;
  endcase
  if (address >= REG_DESKEW && address < REG_DESKEW + 16'(4 * MAX_RINGS))
    return 32'(cfg.deskew[(address-REG_DESKEW)/4]);

  if (address >= TBL_RING && address < TBL_RING + 16'(RING_STRIDE * MAX_RINGS)) begin
    r = (address - TBL_RING) / RING_STRIDE;
    case ((address - TBL_RING) % RING_STRIDE)
      RING_RHO_SQ: return 32'(cfg.rho_sq[r]) & 32'h00FF_FFFF;
      RING_SAG:    return 32'(cfg.sag[r]) & 32'h0000_FFFF;
      RING_JOIN:   return 32'(cfg.join_depth[r]);
      default:     return 32'(cfg.ramp_len[r]);
    endcase
  end

  if (address >= TBL_ZONE && address < TBL_ZONE + 16'(ZONE_STRIDE * ZONES)) begin
    z = (address - TBL_ZONE) / ZONE_STRIDE;
    offset = (address - TBL_ZONE) % ZONE_STRIDE;
    if (offset >= ZONE_TX_DELAY) return 32'(cfg.tx_delay[z][(offset-ZONE_TX_DELAY)/4]);
    case (offset)
      ZONE_PATTERN:   return 32'(cfg.pattern[z]);
      ZONE_START:     return 32'(cfg.start_depth[z]);
      ZONE_BLEND:     return 32'(cfg.blend_len[z]);
      ZONE_RX_ORIGIN: return 32'(cfg.rx_origin[z]);
      ZONE_CODE:
      return u_apb.code_word(cfg.coded[z], cfg.paired[z], cfg.chips[z], cfg.chip_len[z],
                             cfg.comp_shift[z], cfg.inverted[z]);
      ZONE_CODE_A: begin
        for (int j = 0; j < CHIPS_MAX; j++) word[2*j+:2] = 2'(chip_code(cfg.code_a[z][j]));
        return word;
      end
      default: begin
        for (int j = 0; j < CHIPS_MAX; j++) word[2*j+:2] = 2'(chip_code(cfg.code_b[z][j]));
        return word;
      end
    endcase
  end

  if (address >= TBL_PATTERN && address < TBL_PATTERN + 16'(PATTERN_STRIDE * PATTERNS)) begin
    index  = (address - TBL_PATTERN) / PATTERN_STRIDE;
    offset = (address - TBL_PATTERN) % PATTERN_STRIDE;
    if (offset == PATTERN_LENGTH) return 32'(cfg.length[index]);
    for (int i = 0; i < 16; i++)
      word[2*i+:2] = 2'(cfg.code[index][16*((offset-PATTERN_CODE)/4)+i]);
    return word;
  end

  if (address >= TBL_CHIP && address < TBL_CHIP + 16'(CHIP_STRIDE * ZONES)) begin
    z = (address - TBL_CHIP) / CHIP_STRIDE;
    return 32'(cfg.chip_filter[z][((address-TBL_CHIP)%CHIP_STRIDE)/4]) & 32'h0000_FFFF;
  end

  if (address >= TBL_FIR && address < TBL_FIR + 16'(4 * BANKS * PHASES * TAPS)) begin
    index = (address - TBL_FIR) / 4;
    return 32'(cfg.coef[index/(PHASES*TAPS)][(index/TAPS)%PHASES][index%TAPS]) & 32'h0000_FFFF;
  end

  if (address >= TBL_SCAN) return 32'(cfg.scan[(address-TBL_SCAN)/4]) & 32'h00FF_FFFF;

  // the Doppler, STA, compound, B-mode and gain words
  return cfg.register_value(address);
endfunction

// control registers as the model of the sequencer holds them
function automatic void map_control_from_model();
  map_value[REG_CTRL] = 32'(scan.enabled) << CTRL_SCAN_ENABLE |
      32'(scan.index_preset) << CTRL_INDEX_PRESET;
  map_value[REG_ENC_FILTER]  = 32'(scan.filter);
  map_value[REG_ENC_REVERSE] = 32'(scan.reverse_distance);
endfunction

// ---------------------------------------------------------------------------
// Sweeps
// ---------------------------------------------------------------------------
// Reads every word of the map once in random order. Shadow words are taken
// from the testbench shadow when from_config is set, from the written words
// otherwise.
task automatic map_read_all(string what, bit from_config);
  int order[$];
  map_order(order);
  foreach (order[n]) begin
    int i = order[n];
    logic [APB_ADDR_W-1:0] address = map_address[i];
    map_access_e access = map_access[i];
    logic [31:0] data, expected;
    logic [31:0] mask = 32'hFFFF_FFFF;
    bit unmapped = access == MAP_UNMAPPED;
    u_apb.read(address, data, unmapped);
    check_waits($sformatf("%s: read 0x%04h", what, address),
                (access == MAP_SCAN) ? SCAN_WAITS : REG_WAITS);
    if (unmapped) continue;
    case (access)
      MAP_READ_ONLY:  expected = map_status(address, u_apb.last_setup_cycle);
      MAP_WRITE_ONLY: expected = '0;
      MAP_ERROR: begin
        expected = map_error_value;
        mask     = map_error_bits | ~32'h0000_07FF;
      end
      MAP_SHADOW, MAP_SCAN:
      expected = from_config ? map_config_word(u_apb.shadow, address) : map_value[address];
      default:        expected = map_value[address];
    endcase
    check((data & mask) == (expected & mask), $sformatf(
          "%s: read 0x%04h = 0x%08h, expected 0x%08h under mask 0x%08h", what, address, data,
          expected, mask));
  end
endtask

// Writes every writable word once in random order with a random word,
// unused bits included, and keeps the bits of its fields.
task automatic map_write_all(string what);
  int order[$];
  map_order(order);
  foreach (order[n]) begin
    int i = order[n];
    logic [APB_ADDR_W-1:0] address = map_address[i];
    map_access_e access = map_access[i];
    logic [31:0] data = $urandom;
    if (access inside {MAP_READ_ONLY, MAP_UNMAPPED}) continue;

    // Scanning may be enabled, but the test pattern and the index load stay
    // off, because they would move TP_ERRORS and the count.
    case (address)
      REG_CMD:         data = '0;
      REG_CNT_CLEAR:   data = 32'h3F;
      REG_CTRL:        data &= ~(32'(1 << CTRL_TP_ENABLE) | 32'(1 << CTRL_INDEX_PRESET));
      REG_ENC_REVERSE: data[7:0] = 8'($urandom_range(255, 1));
      default:         ;
    endcase
    u_apb.write(address, data);
    check_waits($sformatf("%s: write 0x%04h", what, address),
                (access == MAP_SCAN) ? SCAN_WAITS : REG_WAITS);
    if (access inside {MAP_CONTROL, MAP_SHADOW, MAP_SCAN}) map_value[address] = data & map_bits[i];

    // the sequencer model follows the control registers
    case (address)
      REG_CTRL:        scan.set_enabled(data[CTRL_SCAN_ENABLE]);
      REG_ENC_FILTER:  scan.filter = int'(data[3:0]);
      REG_ENC_REVERSE: scan.reverse_distance = int'(data[7:0]);
      REG_ENC_PRESET:  scan.preset_value = sign_extend(longint'(data[23:0]), POS_W);
      default:         ;
    endcase
  end
endtask

// ---------------------------------------------------------------------------
// Reads held by a refill
// ---------------------------------------------------------------------------
// a shadow word other than the scan table
function automatic logic [APB_ADDR_W-1:0] map_pick_shadow();
  int i;
  do i = $urandom_range(map_address.size() - 1); while (map_access[i] != MAP_SHADOW);
  return map_address[i];
endfunction

task automatic map_refill_round(int round);
  int entry = $urandom_range(SCAN_ENTRIES - 1);
  int probe = (round == 0) ? entry : $urandom_range(SCAN_ENTRIES - 1);
  logic [31:0] value = 32'($urandom_range(24'hFF_FFFF));
  logic [APB_ADDR_W-1:0] address = map_pick_shadow();
  longint apply_low, apply_high, done_low, done_high;
  string what = $sformatf("refill round %0d", round);

  swap_commit(entry, value, apply_low, apply_high);

  // register reads keep their single wait state during the refill
  u_apb.read_check(REG_STATUS, 32'(1 << STATUS_BUSY) | 32'(1 << STATUS_REFILL), 32'h0000_003F);
  check_waits($sformatf("%s: STATUS read", what), REG_WAITS);
  u_apb.read_check(address, map_config_word(u_apb.shadow, address));
  check_waits($sformatf("%s: read 0x%04h", what, address), REG_WAITS);

  // a scan-table read waits for the end of the refill and returns the committed entry
  address = TBL_SCAN + 16'(4 * probe);
  u_apb.read_check(address, map_config_word(u_apb.shadow, address));
  done_low  = apply_low + REFILL_CYCLES + SCAN_WAITS;
  done_high = apply_high + REFILL_CYCLES + REFILL_READS_MAX + SCAN_WAITS + 1;
  check(u_apb.last_wait > SCAN_WAITS && u_apb.last_done_cycle >= done_low &&
          u_apb.last_done_cycle <= done_high, $sformatf(
        "%s: scan entry %0d read with %0d wait states, ready edge %0d, expected %0d..%0d", what,
        probe, u_apb.last_wait, u_apb.last_done_cycle, done_low, done_high));

  // the refill is over
  u_apb.read_check(REG_STATUS, 32'h0, 32'h0000_0007);
  check_waits($sformatf("%s: STATUS read after the refill", what), REG_WAITS);
  u_apb.read_check(TBL_SCAN + 16'(4 * entry), value);
  check_waits($sformatf("%s: scan entry %0d read after the refill", what, entry), SCAN_WAITS);
endtask

// ---------------------------------------------------------------------------
// Test
// ---------------------------------------------------------------------------
task automatic test_apb_read_pwdata();
  longint held_done;
  int tries = 0;
  map_build();

  // scan-table read held by the clear after reset
  apply_reset(2 + $urandom_range(6));
  map_reset();
  u_apb.read_check(REG_STATUS, 32'(1 << STATUS_BUSY) | 32'(1 << STATUS_REFILL));
  check_waits("STATUS read during the scan clear", REG_WAITS);
  u_apb.read_check(TBL_SCAN + 16'(4 * $urandom_range(SCAN_ENTRIES - 1)), 32'h0);
  held_done = u_apb.last_done_cycle - scan.reset_cycle;
  check(held_done == SCAN_CLEAR_CYCLES + SCAN_WAITS + 1, $sformatf(
        "scan read held by the clear: ready edge %0d cycles after reset, expected %0d", held_done,
        SCAN_CLEAR_CYCLES + SCAN_WAITS + 1));

  // reset values, then random words in every writable word
  map_read_all("reset values", 0);
  map_write_all("random words");
  map_read_all("random words", 0);

  // reads held by refills, from a fresh reset
  apply_reset(2 + $urandom_range(6));
  map_reset();
  u_apb.bf_wait_idle();
  for (int round = 0; round < MAP_REFILL_ROUNDS; round++) map_refill_round(round);

  // status after lines, and a refused commit whose causes the model gives
  base_setup(random_samples(64, 192), 2);
  source_random();
  set_scan(1);
  run_lines(3, 4);
  wait_records();
  set_scan(0);
  do begin
    u_apb.bf_line($urandom_range(8191), $urandom_range(15), $urandom, $urandom, $urandom,
                  $urandom_range(1), $urandom_range(3), $urandom);
    tries++;
  end while (u_apb.shadow.causes(NUM_RINGS) == 0 && tries < 20);
  map_cause = 32'(u_apb.shadow.causes(NUM_RINGS));
  check(map_cause != 0, "no refused line configuration found in 20 tries");
  commit_now();
  map_control_from_model();
  map_error_bits = 32'(1 << ERR_CONFIG) | 32'(1 << ERR_OVERRANGE) | 32'(1 << ERR_TP_MISMATCH) |
      32'(1 << ERR_ILLEGAL) | 32'(1 << ERR_REFUSED) | 32'(1 << ERR_DROPPED) | 32'(1 << ERR_LOCKED);
  map_error_value = 32'(1 << ERR_CONFIG) | 32'(overrange_lines > 0) << ERR_OVERRANGE |
      32'(scan.count_illegal > 0) << ERR_ILLEGAL | 32'(scan.count_refused > 0) << ERR_REFUSED |
      32'(drops_since_reset > 0) << ERR_DROPPED;
  map_read_all("after lines", 1);
endtask

// ---------------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------------
`TB_TEST("apb_read_pwdata", test_apb_read_pwdata())

function automatic bit known_apb_test(string name);
  return name == "apb_read_pwdata";
endfunction

// =============================================================================
// tb_apb_driver.sv : APB4 master and firmware register calls
// =============================================================================

module tb_apb_driver
  import alb_pkg::*;
  import alb_reg_pkg::*;
  import alb_tb_pkg::*;
#(
    parameter int NUM_RINGS = 8
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  longint                    cycle_i,
    output logic   [  APB_ADDR_W-1:0] paddr_o,
    output logic                      psel_o,
    output logic                      penable_o,
    output logic                      pwrite_o,
    output logic   [  APB_DATA_W-1:0] pwdata_o,
    output logic   [APB_DATA_W/8-1:0] pstrb_o,
    output logic   [             2:0] pprot_o,
    input  logic                      pready_i,
    input  logic   [  APB_DATA_W-1:0] prdata_i,
    input  logic                      pslverr_i
);

  localparam int WAIT_LIMIT = 2000;

  int       passed;
  int       failed;
  time      edge_time;
  int       idle_max;
  int       transfers;
  int       aborted;

  // last transfer: wait states, setup edge, ready edge, cut by reset
  int       last_wait;
  longint   last_setup_cycle;
  longint   last_done_cycle;
  bit       last_aborted;
  tb_config shadow;
  bit       scan_dirty;

  // Access cycles of a read draw PWDATA from this generator and not from the
  // calling test, whose random stream is left as it was.
  logic [31:0] noise_state;

  initial begin
    passed      = 0;
    failed      = 0;
    idle_max    = 0;
    transfers   = 0;
    aborted     = 0;
    shadow      = new(NUM_RINGS);
    scan_dirty  = 0;
    noise_state = 32'(run_seed()) * 32'h9E37_79B1 | 32'h1;
    idle();
  end

  always @(posedge clk_i) edge_time = $time;

  // transfers start one time unit after a rising edge
  task automatic align();
    if ($time != edge_time + 1) begin
      if ($time != edge_time) @(posedge clk_i);
      #1;
    end
  endtask

  function automatic void idle();
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    paddr_o   = '0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
  endfunction

  // xorshift, never 0 from a non-zero start
  function automatic logic [31:0] read_noise();
    noise_state ^= noise_state << 13;
    noise_state ^= noise_state >> 17;
    noise_state ^= noise_state << 5;
    return noise_state;
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("[%0d] apb: error: %s", cycle_i, what);
    end
  endfunction

  // A master is reset with the block, so a transfer that meets a reset is
  // dropped from the bus and reported as cut instead of checked.
  function automatic void abort(output logic [APB_DATA_W-1:0] read_data, output bit error);
    idle();
    read_data    = 'x;
    error        = 1'b0;
    last_aborted = 1;
    aborted++;
  endfunction

  // ---------------------------------------------------------------------------
  // Bus transfers
  // ---------------------------------------------------------------------------
  // returns one time unit after the rising edge that ends the transfer
  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] address,
                          input logic [APB_DATA_W-1:0] data, input logic [3:0] strobe,
                          output logic [APB_DATA_W-1:0] read_data, output bit error);
    int waits = 0;
    int idle_cycles = (idle_max > 0) ? $urandom_range(idle_max) : 0;
    last_aborted = 0;
    align();
    repeat (idle_cycles) begin
      @(posedge clk_i);
      #1;
    end
    if (rst_ni !== 1'b1) begin
      abort(read_data, error);
      return;
    end

    // setup phase
    psel_o    = 1'b1;
    penable_o = 1'b0;
    pwrite_o  = write;
    paddr_o   = address;
    pwdata_o  = write ? data : $urandom;
    pstrb_o   = write ? strobe : 4'h0;
    pprot_o   = 3'($urandom);
    @(posedge clk_i);
    last_setup_cycle = cycle_i;
    #1;
    if (rst_ni !== 1'b1) begin
      abort(read_data, error);
      return;
    end

    // Access phase, one wait state for every edge that samples pready low. A
    // read gives PWDATA no meaning, so it changes in every access cycle.
    penable_o = 1'b1;
    if (!write) pwdata_o = read_noise();
    forever begin
      @(negedge clk_i);
      if (rst_ni !== 1'b1) begin
        abort(read_data, error);
        return;
      end
      if (pready_i === 1'b1) break;
      if (pready_i !== 1'b0) check(0, $sformatf("pready unknown at 0x%04h", address));
      waits++;

      // give up on the transfer and let the testbench report the failure
      if (waits > WAIT_LIMIT) begin
        check(0, $sformatf("no pready at 0x%04h after %0d cycles", address, WAIT_LIMIT));
        break;
      end
      @(posedge clk_i);
      #1;
      if (!write) pwdata_o = read_noise();
    end
    read_data = prdata_i;
    error     = pslverr_i;
    if (pslverr_i !== 1'b0 && pslverr_i !== 1'b1)
      check(0, $sformatf("pslverr unknown at 0x%04h", address));
    @(posedge clk_i);
    #1;
    last_wait       = waits;
    last_done_cycle = cycle_i;
    transfers++;
    idle();
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data,
                       input logic [3:0] strobe = 4'hF, input bit expect_error = 0);
    logic [31:0] unused;
    bit error;
    transfer(1'b1, address, data, strobe, unused, error);
    if (last_aborted) return;
    check(error == expect_error, $sformatf(
          "write 0x%04h = 0x%08h strobe %h: pslverr %0b, expected %0b",
          address,
          data,
          strobe,
          error,
          expect_error
          ));
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] data,
                      input bit expect_error = 0);
    bit error;
    transfer(1'b0, address, '0, 4'h0, data, error);
    if (last_aborted) return;
    check(error == expect_error, $sformatf(
          "read 0x%04h: pslverr %0b, expected %0b", address, error, expect_error));
  endtask

  task automatic read_check(input logic [APB_ADDR_W-1:0] address, input logic [31:0] expected,
                            input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    read(address, data);
    if (last_aborted) return;
    check((data & mask) == (expected & mask), $sformatf(
          "read 0x%04h = 0x%08h, expected 0x%08h under mask 0x%08h", address, data, expected, mask
          ));
  endtask

  // ---------------------------------------------------------------------------
  // Firmware calls
  // ---------------------------------------------------------------------------
  task automatic bf_load_fd(input int bank, input int coef[PHASES][TAPS]);
    for (int p = 0; p < PHASES; p++) begin
      for (int t = 0; t < TAPS; t++) begin
        write(TBL_FIR + 16'(4 * (128 * bank + 8 * p + t)), 32'(coef[p][t] & 16'hFFFF));
        shadow.coef[bank][p][t] = int'(sign_extend(coef[p][t], COEF_W));
      end
    end
  endtask

  task automatic bf_ring(input int ring, input longint rho_sq, input longint sag,
                         input int join_depth, input int ramp_len);
    logic [APB_ADDR_W-1:0] base = TBL_RING + 16'(RING_STRIDE * ring);
    write(base + RING_RHO_SQ, 32'(rho_sq));
    write(base + RING_SAG, 32'(sag & 16'hFFFF));
    write(base + RING_JOIN, 32'(join_depth));
    write(base + RING_RAMP, 32'(ramp_len));
    shadow.rho_sq[ring]     = rho_sq & ((1 << RHO_SQ_W) - 1);
    shadow.sag[ring]        = sign_extend(sag, SAG_W);
    shadow.join_depth[ring] = join_depth & ((1 << RAMP_W) - 1);
    shadow.ramp_len[ring]   = ramp_len & ((1 << RAMP_W) - 1);
  endtask

  task automatic bf_zone(input int zone, input int tx_delay[MAX_RINGS], input int tx_pattern,
                         input int start_depth, input int blend_len, input int rx_origin);
    logic [APB_ADDR_W-1:0] base = TBL_ZONE + 16'(ZONE_STRIDE * zone);
    write(base + ZONE_PATTERN, 32'(tx_pattern));
    write(base + ZONE_START, 32'(start_depth));
    write(base + ZONE_BLEND, 32'(blend_len));
    write(base + ZONE_RX_ORIGIN, 32'(rx_origin));
    for (int r = 0; r < NUM_RINGS; r++) begin
      write(base + ZONE_TX_DELAY + 16'(4 * r), 32'(tx_delay[r]));
      shadow.tx_delay[zone][r] = tx_delay[r] & ((1 << TX_DELAY_W) - 1);
    end
    shadow.pattern[zone]     = tx_pattern & ((1 << PATTERN_IDX_W) - 1);
    shadow.start_depth[zone] = start_depth & ((1 << RAMP_W) - 1);
    shadow.blend_len[zone]   = blend_len & ((1 << RAMP_W) - 1);
    shadow.rx_origin[zone]   = rx_origin & ((1 << RX_ORIGIN_W) - 1);
  endtask

  task automatic bf_code(input int zone, input bit coded, input bit paired, input int chips,
                         input int chip_len, input int shift, input int code_a[CHIPS_MAX],
                         input int code_b[CHIPS_MAX], input int filter[CHIP_TAPS],
                         input bit inverted = 0);
    logic [31:0] word_a = '0;
    logic [31:0] word_b = '0;
    for (int j = 0; j < CHIPS_MAX; j++) begin
      word_a[2*j+:2] = 2'(chip_code(code_a[j]));
      word_b[2*j+:2] = 2'(chip_code(code_b[j]));
    end
    bf_code_raw(zone, code_word(coded, paired, chips, chip_len, shift, inverted), word_a, word_b);
    for (int t = 0; t < CHIP_TAPS; t++) begin
      write(TBL_CHIP + 16'(CHIP_STRIDE * zone + 4 * t), 32'(filter[t] & 16'hFFFF));
      shadow.chip_filter[zone][t] = int'(sign_extend(filter[t], COEF_W));
    end
  endtask

  function automatic logic [31:0] code_word(input bit coded, input bit paired, input int chips,
                                            input int chip_len, input int shift,
                                            input bit inverted = 0);
    return (32'(coded) << CODE_CODED) | (32'(paired) << CODE_PAIR) |
        (32'(inverted) << CODE_INVERT) | (32'(chips & 5'h1F) << CODE_CHIPS) |
        (32'(chip_len & 5'h1F) << CODE_CHIP_LEN) | (32'(shift & 4'hF) << CODE_SHIFT);
  endfunction

  // ZONE[z].CODE alone, the other fields as the shadow holds them
  task automatic bf_invert(input int zone, input bit inverted);
    logic [APB_ADDR_W-1:0] base = TBL_ZONE + 16'(ZONE_STRIDE * zone);
    write(base + ZONE_CODE, code_word(
          shadow.coded[zone],
          shadow.paired[zone],
          shadow.chips[zone],
          shadow.chip_len[zone],
          shadow.comp_shift[zone],
          inverted
          ));
    shadow.inverted[zone] = inverted;
  endtask

  // register words as written, so a reserved chip code can reach the block
  task automatic bf_code_raw(input int zone, input logic [31:0] code, input logic [31:0] word_a,
                             input logic [31:0] word_b);
    logic [APB_ADDR_W-1:0] base = TBL_ZONE + 16'(ZONE_STRIDE * zone);
    write(base + ZONE_CODE, code);
    write(base + ZONE_CODE_A, word_a);
    write(base + ZONE_CODE_B, word_b);
    shadow.coded[zone]      = code[CODE_CODED];
    shadow.paired[zone]     = code[CODE_PAIR];
    shadow.inverted[zone]   = code[CODE_INVERT];
    shadow.chips[zone]      = int'(code[CODE_CHIPS+:CHIP_COUNT_W]);
    shadow.chip_len[zone]   = int'(code[CODE_CHIP_LEN+:CHIP_LEN_W]);
    shadow.comp_shift[zone] = int'(code[CODE_SHIFT+:COMP_SHIFT_W]);
    for (int j = 0; j < CHIPS_MAX; j++) begin
      shadow.code_a[zone][j] = chip_value(int'(word_a[2*j+:2]));
      shadow.code_b[zone][j] = chip_value(int'(word_b[2*j+:2]));
    end
  endtask

  task automatic bf_pattern(input int index, input int length, input int code[PATTERN_LEN_MAX]);
    logic [APB_ADDR_W-1:0] base = TBL_PATTERN + 16'(PATTERN_STRIDE * index);
    write(base + PATTERN_LENGTH, 32'(length));
    for (int w = 0; w < PATTERN_LEN_MAX / 16; w++) begin
      logic [31:0] word = '0;
      for (int i = 0; i < 16; i++) word[2*i+:2] = 2'(code[16*w+i]);
      write(base + PATTERN_CODE + 16'(4 * w), word);
    end
    shadow.length[index] = length & ((1 << PATTERN_LEN_W) - 1);
    for (int i = 0; i < PATTERN_LEN_MAX; i++) shadow.code[index][i] = code[i] & 3;
  endtask

  task automatic bf_deskew(input int ring, input int samples);
    write(REG_DESKEW + 16'(4 * ring), 32'(samples));
    shadow.deskew[ring] = samples & DESKEW_MAX;
  endtask

  task automatic bf_line(input int samples, input int zone_mask, input int min_period = 0,
                         input int dead_time = 0, input int blank_guard = 0, input int mode = 0,
                         input int decim = 0, input int nco = 0);
    // the Doppler and STA bits are kept as the shadow holds them
    logic [31:0] mode_word = shadow.line_mode_word();
    mode_word[MODE_BIT]     = mode[0];
    mode_word[DECIM_LSB+:2] = decim[1:0];
    write(REG_LINE_SAMPLES, 32'(samples));
    write(REG_LINE_MODE, mode_word);
    write(REG_LINE_NCO, 32'(nco));
    write(REG_LINE_ZONE_MASK, 32'(zone_mask));
    write(REG_LINE_MIN_PERIOD, 32'(min_period));
    write(REG_LINE_DEAD_TIME, 32'(dead_time));
    write(REG_LINE_BLANK, 32'(blank_guard));
    shadow.samples     = samples & ((1 << DEPTH_W) - 1);
    shadow.mode        = mode & 1;
    shadow.decim       = decim & 3;
    shadow.nco         = nco & 16'hFFFF;
    shadow.zone_mask   = zone_mask & 4'hF;
    shadow.min_period  = min_period & ((1 << PERIOD_W) - 1);
    shadow.dead_time   = dead_time & 16'hFFFF;
    shadow.blank_guard = blank_guard & 8'hFF;
  endtask

  task automatic bf_scan(input longint table_values[$], input bit bidirectional);
    foreach (table_values[i]) begin
      write(TBL_SCAN + 16'(4 * i), 32'(table_values[i] & 24'hFF_FFFF));
      shadow.scan[i] = sign_extend(table_values[i], POS_W);
    end
    write(REG_SCAN_CONFIG, 32'(table_values.size()) | (32'(bidirectional) << SCAN_BIDIR));
    shadow.scan_count    = table_values.size();
    shadow.bidirectional = bidirectional;
    scan_dirty           = 1;
  endtask

  // arms a commit and, unless told otherwise, waits until it is applied or refused
  task automatic bf_commit(output longint commit_cycle, input bit wait_done = 1);
    write(REG_CMD, 32'(1 << CMD_COMMIT));
    commit_cycle = last_done_cycle;
    if (wait_done) bf_wait_idle();
  endtask

  task automatic bf_wait_idle(input int limit = 20000);
    logic [31:0] status;
    int polls = 0;
    do begin
      read(REG_STATUS, status);
      polls++;
      if (polls > limit) begin
        check(0, $sformatf("STATUS.BUSY stuck, STATUS 0x%08h", status));
        break;
      end
    end while (status[STATUS_BUSY]);
  endtask

  task automatic bf_status(output int fired, output int dropped, output int overranged,
                           output int refused);
    logic [31:0] data;
    read(REG_CNT_FIRED, data);
    fired = int'(data);
    read(REG_CNT_DROPPED, data);
    dropped = int'(data);
    read(REG_CNT_OVERRANGE, data);
    overranged = int'(data);
    read(REG_CNT_REFUSED, data);
    refused = int'(data);
  endtask

endmodule

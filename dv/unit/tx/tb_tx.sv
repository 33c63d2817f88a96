// =============================================================================
// tb_tx.sv : transmit generator testbench against a pattern model
// =============================================================================

module tb_tx
  import alb_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  localparam int NUM_RINGS = rings_of(BUILD);
  localparam int SPC = spc_of(BUILD);
  localparam int WATCHDOG = 200_000;
  localparam int FIRINGS = 400;
  localparam int MAX_ERRORS = 50;

  logic                                                        clk = 1'b0;
  logic                                                        rst_n = 1'b1;
  fire_t                                                       fire = '0;
  zone_cfg_t   [          ZONES-1:0]                           zone_cfg = '0;
  pattern_t    [       PATTERNS-1:0]                           pattern = '0;
  logic        [      NUM_RINGS-1:0][    SPC-1:0][PULSE_W-1:0] tx_pulse;

  int                                                          cycle = 0;
  int                                                          passed = 0;
  int                                                          failed = 0;
  int unsigned                                                 seed = 1;

  // model state of the firing that owns the pulser from its T0 word on
  int                                                          t0_cycle = -1;
  int                                                          play_len;
  logic        [PATTERN_LEN_MAX-1:0][PULSE_W-1:0]              play_code;
  int                                                          play_delay    [NUM_RINGS];

  typedef struct {
    int                                      t0;
    int                                      length;
    logic [PATTERN_LEN_MAX-1:0][PULSE_W-1:0] code;
    int                                      delay[NUM_RINGS];
  } firing_t;

  firing_t pending           [$];
  int      nonzero_words = 0;

  always #8 clk = ~clk;

  alb_tx_gen #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .fire_i    (fire),
      .zone_cfg_i(zone_cfg),
      .pattern_i (pattern),
      .tx_pulse_o(tx_pulse)
  );

  // ===========================================================================
  // Model
  // ===========================================================================
  function automatic logic [PULSE_W-1:0] expected_code(int ring, int lane, int at_cycle);
    int i;
    if (t0_cycle < 0 || at_cycle < t0_cycle) return PULSE_OFF;
    i = SPC * (at_cycle - t0_cycle) + lane - play_delay[ring];
    if (i < 0 || i >= play_len || i >= PATTERN_LEN_MAX) return PULSE_OFF;
    if (play_code[i] == PULSE_RSVD) return PULSE_OFF;
    return play_code[i];
  endfunction

  // ===========================================================================
  // Monitor
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      if (pending.size() != 0 && pending[0].t0 == cycle) begin
        firing_t now;
        now       = pending.pop_front();
        t0_cycle  = now.t0;
        play_len  = now.length;
        play_code = now.code;
        for (int r = 0; r < NUM_RINGS; r++) play_delay[r] = now.delay[r];
      end
      for (int r = 0; r < NUM_RINGS; r++) begin
        logic [SPC-1:0][PULSE_W-1:0] want;
        for (int l = 0; l < SPC; l++) want[l] = expected_code(r, l, cycle);
        if (want != tx_pulse[r]) begin
          failed++;
          $error(
              "tb_tx: build %0d cycle %0d ring %0d (T0 cycle %0d, delay %0d, length %0d): expected %h, seen %h",
              BUILD, cycle, r, t0_cycle, play_delay[r], play_len, want, tx_pulse[r]);
          if (failed >= MAX_ERRORS) begin
            $display("tb_tx: %0d passed, %0d failed", passed, failed);
            $fatal(1, "tb_tx: stopped after %0d failures", failed);
          end
        end else begin
          passed++;
          if (want != '0) nonzero_words++;
        end
      end
    end else if (tx_pulse !== '0) begin
      failed++;
      $error("tb_tx: pulser not off in reset, seen %h", tx_pulse);
    end
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  task automatic randomize_config(bit long_delays);
    for (int p = 0; p < PATTERNS; p++) begin
      for (int w = 0; w < PATTERN_LEN_MAX; w++) pattern[p].code[w] = PULSE_W'($urandom);
      case ($urandom_range(
          0, 5
      ))
        0: pattern[p].length = '0;
        1: pattern[p].length = PATTERN_LEN_W'($urandom_range(65, 127));
        2: pattern[p].length = PATTERN_LEN_W'(PATTERN_LEN_MAX);
        default: pattern[p].length = PATTERN_LEN_W'($urandom_range(1, 63));
      endcase
    end
    for (int z = 0; z < ZONES; z++) begin
      zone_cfg[z] = '0;
      zone_cfg[z].pattern = PATTERN_IDX_W'($urandom);
      zone_cfg[z].start_depth = RAMP_W'($urandom);
      zone_cfg[z].rx_origin = RX_ORIGIN_W'($urandom);
      for (int r = 0; r < MAX_RINGS; r++) begin
        zone_cfg[z].tx_delay[r] = long_delays ? TX_DELAY_W'($urandom) :
            TX_DELAY_W'($urandom_range(0, 40));
      end
    end
  endtask

  // drive one strobe in the current cycle and scribble over the configuration after it
  task automatic fire_zone(int zone, bit long_delays);
    pattern_t selected;
    firing_t  next;
    selected = pattern[zone_cfg[zone].pattern];
    fire = '0;
    fire.valid = 1'b1;
    fire.zone = ZONE_W'(zone);
    fire.first = 1'b1;
    fire.last = 1'b1;
    next.t0 = cycle + FIRE_TO_T0;
    next.length = int'(selected.length);
    next.code = selected.code;
    for (int r = 0; r < NUM_RINGS; r++) next.delay[r] = int'(zone_cfg[zone].tx_delay[r]);
    pending.push_back(next);
    @(negedge clk);
    fire = '0;
    randomize_config(long_delays);
  endtask

  initial begin : main
    int gap;

    // Reset falls after time 0 to give the generator an edge before the
    // first clock, because its start state is random
    #1 rst_n = 1'b0;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    randomize_config(1'b0);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // every lane offset and short delays, then full-range delays
    for (int n = 0; n < FIRINGS; n++) begin
      bit long_delays;
      long_delays = (n >= FIRINGS / 2);
      if (n < 4 * SPC) begin
        for (int z = 0; z < ZONES; z++) begin
          for (int r = 0; r < MAX_RINGS; r++) begin
            zone_cfg[z].tx_delay[r] = TX_DELAY_W'(n % SPC + SPC * (r % 3));
          end
        end
      end
      fire_zone($urandom_range(0, ZONES - 1), long_delays);

      // short gaps cut the pattern that is still playing
      case ($urandom_range(
          0, 3
      ))
        0: gap = $urandom_range(1, 12);
        1: gap = $urandom_range(13, 40);
        default: gap = long_delays ? $urandom_range(40, 600) : $urandom_range(40, 80);
      endcase
      repeat (gap) @(negedge clk);
    end
    repeat (700) @(negedge clk);

    $display("tb_tx: %0d passed, %0d failed", passed, failed);
    if (nonzero_words == 0) begin
      $fatal(1, "tb_tx: no pulse was ever driven");
    end
    if (failed != 0) $fatal(1);
    $finish;
  end

  initial begin : watchdog
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "tb_tx: watchdog expired at cycle %0d", cycle);
  end

endmodule

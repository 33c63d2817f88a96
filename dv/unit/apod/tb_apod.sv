// =============================================================================
// tb_apod.sv : unit testbench of apodization and ring summation
// =============================================================================

module tb_apod #(
    parameter alb_pkg::build_e BUILD = alb_pkg::BUILD_LARGE
);
  import alb_pkg::*;

  // ---------------------------------------------------------------------------
  // Build and run constants
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int NUM_RINGS = rings_of(BUILD);
  localparam int SPC       = spc_of(BUILD);
  localparam int WATCHDOG  = 2_000_000;
  localparam int FIR_MAX   = (1 << (FIR_W - 1)) - 1;
  localparam int FIR_MIN   = -(1 << (FIR_W - 1));
  localparam int BEAM_HIGH = (1 << (BEAM_W - 1)) - 1;
  localparam int BEAM_LOW  = -(1 << (BEAM_W - 1));
  localparam int RAMP_MAX  = (1 << RAMP_W) - 1;
  localparam int LONGEST   = BEAM_MAX / SPC;
  // verilog_format: on

  typedef enum int {
    DATA_RANDOM,
    DATA_FULL_SCALE,
    DATA_NEGATIVE_FULL
  } data_mode_e;

  typedef logic signed [NUM_RINGS-1:0][SPC-1:0][FIR_W-1:0] fir_word_t;
  typedef logic signed [SPC-1:0][BEAM_W-1:0] beam_word_t;
  typedef logic [NUM_RINGS-1:0][SPC-1:0] lane_flags_t;

  typedef struct packed {
    longint     due;
    word_tag_t  tag;
    beam_word_t data;
    logic       range;
    logic       sat;
  } expect_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                        clk;
  logic                        rst_n;
  fire_t                       fire;
  ring_cfg_t   [NUM_RINGS-1:0] ring_cfg;
  word_tag_t                   fir_tag;
  fir_word_t                   fir_data;
  lane_flags_t                 fir_clamp;
  logic                        fir_sat;
  word_tag_t                   beam_tag;
  beam_word_t                  beam_data;
  logic                        beam_range;
  logic                        beam_sat;

  alb_apod_sum #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .fire_i      (fire),
      .ring_cfg_i  (ring_cfg),
      .fir_tag_i   (fir_tag),
      .fir_data_i  (fir_data),
      .fir_clamp_i (fir_clamp),
      .fir_sat_i   (fir_sat),
      .beam_tag_o  (beam_tag),
      .beam_data_o (beam_data),
      .beam_range_o(beam_range),
      .beam_sat_o  (beam_sat)
  );

  // ---------------------------------------------------------------------------
  // Clock, counters and random source
  // ---------------------------------------------------------------------------
  longint cycle = 0;
  int     passed = 0;
  int     failed = 0;
  int     range_words = 0;
  int     sat_words = 0;
  int     ramp_lanes = 0;
  int     full_past_line = 0;
  int     ramp_past_line = 0;
  int     range_past_line = 0;
  int     sta_flagged         [NUM_RINGS];
  int     sta_masked          [NUM_RINGS];
  longint rng_state;

  // Transmitting ring of the firing in progress, -1 outside STA
  int     tx_ring = -1;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "tb_apod: watchdog expired after %0d cycles (BUILD=%s)", WATCHDOG, BUILD.name());
  end

  // xorshift64, so both simulators see the same stimulus for one seed
  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(next_random() % $unsigned(high - low + 1));
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_apod BUILD=%s cycle %0d: %s", BUILD.name(), cycle, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  function automatic int model_weight(int sample, int join_depth, int ramp_len);
    if (sample < join_depth) return 0;
    if (sample >= join_depth + ramp_len) return WEIGHT_ONE;
    return (sample - join_depth) * (WEIGHT_ONE / ramp_len);
  endfunction

  function automatic int ring_weight(int r, int sample);
    return model_weight(sample, int'(ring_cfg[r].join_depth), int'(ring_cfg[r].ramp_len));
  endfunction

  // On an STA firing a clamp counts only where the transmitting ring's
  // weight is non-zero as well
  function automatic expect_t model_word(word_tag_t tag, fir_word_t data, lane_flags_t clamp,
                                         logic sat);
    expect_t entry;
    bit      receive_range = 1'b0;
    entry.tag   = tag;
    entry.range = 1'b0;
    entry.sat   = sat;
    for (int l = 0; l < SPC; l++) begin
      longint sum = 0;
      longint shifted;
      int     sample = SPC * int'(tag.word) + l;
      bit     transmits = (tx_ring < 0) || ring_weight(tx_ring, sample) != 0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        int weight = ring_weight(r, sample);
        sum += longint'($signed(data[r][l])) * longint'(weight);
        if (clamp[r][l] && weight != 0) receive_range = 1'b1;
        if (clamp[r][l] && weight != 0 && transmits) entry.range = 1'b1;
        if (weight != 0 && weight != WEIGHT_ONE) ramp_lanes++;
        if (SPC * int'(tag.word) + l >= LINE_MAX) begin
          if (weight == WEIGHT_ONE) full_past_line++;
          else ramp_past_line++;
        end
      end
      shifted = (sum + (64'sd1 <<< (SUM_SHIFT - 1))) >>> SUM_SHIFT;
      if (shifted > longint'(BEAM_HIGH)) begin
        entry.data[l] = BEAM_W'(BEAM_HIGH);
        entry.sat     = 1'b1;
      end else if (shifted < longint'(BEAM_LOW)) begin
        entry.data[l] = BEAM_W'(BEAM_LOW);
        entry.sat     = 1'b1;
      end else begin
        entry.data[l] = BEAM_W'(shifted);
      end
    end
    if (tx_ring >= 0 && entry.range) sta_flagged[tx_ring]++;
    if (tx_ring >= 0 && receive_range && !entry.range) sta_masked[tx_ring]++;
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  expect_t expected[$];

  always @(posedge clk) begin : scoreboard
    expect_t entry;
    if (rst_n) begin
      if (fir_tag.valid) begin
        entry     = model_word(fir_tag, fir_data, fir_clamp, fir_sat);
        entry.due = cycle + longint'(APOD_LATENCY);
        expected.push_back(entry);
      end

      if (expected.size() > 0 && expected[0].due == cycle) begin
        entry = expected.pop_front();
        check(beam_tag == entry.tag, $sformatf(
              "tag of word %0d after %0d cycles: expected %p, seen %p",
              entry.tag.word,
              APOD_LATENCY,
              entry.tag,
              beam_tag
              ));
        for (int l = 0; l < SPC; l++) begin
          check(beam_data[l] == entry.data[l], $sformatf(
                "word %0d lane %0d: expected %0d, seen %0d",
                entry.tag.word,
                l,
                $signed(
                    entry.data[l]
                ),
                $signed(
                    beam_data[l]
                )
                ));
        end
        check(beam_range == entry.range, $sformatf(
              "range flag of word %0d: expected %0b, seen %0b",
              entry.tag.word,
              entry.range,
              beam_range
              ));
        check(beam_sat == entry.sat, $sformatf(
              "saturation flag of word %0d: expected %0b, seen %0b",
              entry.tag.word,
              entry.sat,
              beam_sat
              ));
        if (entry.range) range_words++;
        if (entry.range && SPC * int'(entry.tag.word) >= LINE_MAX) range_past_line++;
        if (entry.sat) sat_words++;
      end else begin
        check(!beam_tag.valid, $sformatf("unexpected output word %0d", beam_tag.word));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic void set_ring(int r, int join_depth, int ramp_len);
    ring_cfg[r]            = '0;
    ring_cfg[r].rho_sq     = RHO_SQ_W'(next_random());
    ring_cfg[r].sag        = SAG_W'(next_random());
    ring_cfg[r].join_depth = RAMP_W'(join_depth);
    ring_cfg[r].ramp_len   = RAMP_W'(ramp_len);
    ring_cfg[r].ramp_inc   = (ramp_len == 0) ? '0 : WEIGHT_W'(WEIGHT_ONE / ramp_len);
  endfunction

  function automatic int random_ramp_len();
    int pick = random_range(0, 4);
    case (pick)
      0: return 0;
      1: return 1;
      2: return random_range(2, 16);
      default: return random_range(2, RAMP_MAX);
    endcase
  endfunction

  function automatic logic [FIR_W-1:0] fir_sample(data_mode_e mode);
    case (mode)
      DATA_FULL_SCALE: return FIR_W'((next_random() % 2 == 0) ? FIR_MAX : FIR_MIN);
      DATA_NEGATIVE_FULL: return FIR_W'(FIR_MIN);
      default: return FIR_W'(next_random());
    endcase
  endfunction

  // The strobe fires with the pipeline empty, and the unit must keep what it
  // latched once the descriptor is gone
  task automatic run_firing(data_mode_e mode, int words, int clamp_rate, int sat_rate,
                            int transmit = -1);
    @(negedge clk);
    fire         = '0;
    fire.valid   = 1'b1;
    fire.sta     = transmit >= 0;
    fire.tx_ring = (transmit >= 0) ? RING_W'(transmit) : '0;
    tx_ring      = transmit;
    @(negedge clk);
    fire = '0;
    repeat (random_range(0, 3)) @(negedge clk);
    for (int w = 0; w < words; w++) begin
      fir_tag.valid = 1'b1;
      fir_tag.first = (w == 0);
      fir_tag.last  = (w == words - 1);
      fir_tag.word  = WORD_W'(w);
      for (int r = 0; r < NUM_RINGS; r++) begin
        for (int l = 0; l < SPC; l++) begin
          fir_data[r][l]  = fir_sample(mode);
          fir_clamp[r][l] = random_range(1, 100) <= clamp_rate;
        end
      end
      fir_sat = random_range(1, 100) <= sat_rate;
      @(negedge clk);
    end
    fir_tag = '0;
    repeat (APOD_LATENCY + 2) @(negedge clk);
    tx_ring = -1;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin : main
    int seed;
    int words;
    int join_depth;
    seed = 1;
    foreach (sta_flagged[t]) begin
      sta_flagged[t] = 0;
      sta_masked[t]  = 0;
    end
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    if (rng_state == 0) rng_state = 1;

    rst_n     = 1'b0;
    fire      = '0;
    ring_cfg  = '0;
    fir_tag   = '0;
    fir_data  = '0;
    fir_clamp = '0;
    fir_sat   = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // joins at every lane position, short ramps
    for (int position = 0; position < SPC; position++) begin
      for (int ramp = 0; ramp < 3; ramp++) begin
        for (int r = 0; r < NUM_RINGS; r++) begin
          join_depth = SPC * random_range(0, 40) + (position + r) % SPC;
          set_ring(r, join_depth, (ramp == 2) ? random_range(2, 64) : ramp);
        end
        run_firing(DATA_RANDOM, 64, 10, 5);
      end
    end

    // random joins and ramps up to the longest line
    for (int pass = 0; pass < 12; pass++) begin
      words = random_range(LINE_MIN / SPC, LINE_MAX / SPC);
      for (int r = 0; r < NUM_RINGS; r++) begin
        set_ring(r, random_range(0, (words * SPC > RAMP_MAX) ? RAMP_MAX : words * SPC),
                 random_ramp_len());
      end
      run_firing(DATA_RANDOM, words, 2, 1);
    end
    for (int pass = 0; pass < 2; pass++) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        set_ring(r, random_range(0, 64), random_range(LINE_MAX - 256, RAMP_MAX));
      end
      run_firing(DATA_RANDOM, LINE_MAX / SPC, 2, 0);
    end

    // coded look-ahead past the end of the line, with ramps that end before
    // it, cross it or run beyond the last beam sample
    for (int pass = 0; pass < 6; pass++) begin
      words = (pass < 3) ? LONGEST : random_range(LINE_MAX / SPC - 8, LONGEST);
      for (int r = 0; r < NUM_RINGS; r++) begin
        case ((pass + r) % 6)
          0: set_ring(r, random_range(LINE_MAX - 300, LINE_MAX - 1), random_range(1, 200));
          1: set_ring(r, random_range(LINE_MAX - 200, RAMP_MAX), random_range(256, RAMP_MAX));
          2: set_ring(r, RAMP_MAX, RAMP_MAX);
          3: set_ring(r, random_range(1, LINE_MAX - 1), 0);
          4: set_ring(r, random_range(LINE_MAX - 64, RAMP_MAX), random_range(0, 16));
          default: set_ring(r, random_range(0, RAMP_MAX), random_ramp_len());
        endcase
      end
      run_firing(DATA_RANDOM, words, 5, 1);
    end

    // full-scale sums, every ring at full weight and on ramps
    for (int r = 0; r < NUM_RINGS; r++) set_ring(r, 0, 0);
    run_firing(DATA_NEGATIVE_FULL, 16, 0, 0);
    run_firing(DATA_FULL_SCALE, 64, 0, 0);
    for (int r = 0; r < NUM_RINGS; r++) set_ring(r, random_range(0, 32), random_range(0, 64));
    run_firing(DATA_FULL_SCALE, 64, 0, 0);

    // range flag with zero and non-zero weights, and saturation from the FIR
    for (int pass = 0; pass < 4; pass++) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        set_ring(r, random_range(0, 256), random_range(0, 128));
      end
      run_firing(DATA_RANDOM, 128, 30, 20);
    end

    // STA firings of every ring, with clamps before, on and after the
    // transmitting ring's ramp, the ramp starting in any lane
    for (int t = 0; t < NUM_RINGS; t++) begin
      for (int pass = 0; pass < 3; pass++) begin
        for (int r = 0; r < NUM_RINGS; r++) begin
          join_depth = SPC * random_range(0, 24) + random_range(0, SPC - 1);
          set_ring(r, join_depth, random_range(0, 3) == 0 ? 0 : random_range(1, 40));
        end
        join_depth = SPC * random_range(20, 60) + (t + pass) % SPC;
        set_ring(t, join_depth, (pass == 0) ? 0 : random_range(1, 64));
        run_firing(DATA_RANDOM, random_range(64, 128), 25, 2, t);
      end
    end

    // Zoned firings between STA firings keep the receive-only rule
    for (int pass = 0; pass < 4; pass++) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        set_ring(r, SPC * random_range(0, 40) + random_range(0, SPC - 1), random_range(0, 64));
      end
      run_firing(DATA_RANDOM, 64, 25, 2, random_range(0, NUM_RINGS - 1));
      run_firing(DATA_RANDOM, 64, 25, 2);
    end

    for (int t = 0; t < NUM_RINGS; t++) begin
      check(sta_flagged[t] > 0 && sta_masked[t] > 0, $sformatf(
            "STA ring %0d: %0d flagged words, %0d words with the clamp masked",
            t,
            sta_flagged[t],
            sta_masked[t]
            ));
    end
    check(expected.size() == 0, $sformatf("%0d words never left the unit", expected.size()));
    check(range_words > 0, "no word raised the range flag");
    check(sat_words > 0, "no word raised the saturation flag");
    check(ramp_lanes > 0, "no lane had a weight inside a ramp");
    check(full_past_line > 0 && ramp_past_line > 0 && range_past_line > 0, $sformatf(
          "past the line: %0d full and %0d ramp weights, %0d range words",
          full_past_line,
          ramp_past_line,
          range_past_line
          ));
    $display("tb_apod: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1);
    $finish;
  end

endmodule

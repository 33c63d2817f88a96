// =============================================================================
// tb_delay.sv : coarse delay memory unit testbench
// =============================================================================

`include "alb_assert.svh"

module tb_delay;
  import alb_pkg::*;

  parameter build_e BUILD = BUILD_LARGE;

  localparam int NUM_RINGS = rings_of(BUILD);
  localparam int SPC = spc_of(BUILD);
  localparam int WIN = 8 + 2 * SPC;
  localparam int EXTRA = (256 + 8) / SPC;
  localparam int LEAD = EXTRA - 2;
  localparam int LOOKAHEAD = 256 / SPC;
  localparam int END_CLAMP_FIRING = 2;
  localparam int LATENCY = 6;
  localparam int FIRINGS = 18;
  localparam int MAX_CYCLES = 110000;
  localparam int RESET_FIRING = 7;
  localparam int FALLING_FIRST = 10;
  localparam int HELD_HIGH_RING = NUM_RINGS - 1;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk_i;
  logic rst_ni;
  int   cycle;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  word_tag_t                                         acq_tag;
  logic      [NUM_RINGS-1:0][SPC-1:0][    ADC_W-1:0] acq_data;
  word_tag_t                                         delay_tag;
  delay_t    [NUM_RINGS-1:0][SPC-1:0]                delay;
  word_tag_t                                         win_tag;
  logic      [NUM_RINGS-1:0][WIN-1:0][    ADC_W-1:0] win_data;
  logic      [NUM_RINGS-1:0][SPC-1:0][WIN_OFF_W-1:0] win_offset;
  logic      [NUM_RINGS-1:0][SPC-1:0][  PHASE_W-1:0] win_phase;
  logic      [NUM_RINGS-1:0][SPC-1:0]                win_clamp;

  alb_delay_mem #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .acq_tag_i   (acq_tag),
      .acq_data_i  (acq_data),
      .delay_tag_i (delay_tag),
      .delay_i     (delay),
      .win_tag_o   (win_tag),
      .win_data_o  (win_data),
      .win_offset_o(win_offset),
      .win_phase_o (win_phase),
      .win_clamp_o (win_clamp)
  );

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  int unsigned seed;
  int unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand32() % unsigned'(high - low + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Firing under test
  // ---------------------------------------------------------------------------
  // sample[r][j] is acquisition index j - 8, law[r][k] the delay in 1/16
  // sample of beam sample k. A coded firing has LOOKAHEAD beam words more than
  // output words.
  int             out_words;
  bit             coded;
  int             beam_words;
  int             start;
  int             firing;
  bit [ADC_W-1:0] sample                [NUM_RINGS] [];
  int             law                   [NUM_RINGS] [];
  int             run                   [NUM_RINGS] [];
  int             tx_rho_sq;
  int             tx_sag;
  bit             active = 1'b0;

  int             passed = 0;
  int             failed = 0;

  int             resets_done = 0;
  int             reset_release = 0;
  int             clamped_high = 0;
  int             clamped_low = 0;
  int             clamped_high_past = 0;
  int             clamped_low_past = 0;
  int             firings_past = 0;
  int             crossings             [      SPC];
  int             held_clamped = 0;
  int             held_unclamped = 0;
  int             held_low = 0;
  int             recoveries = 0;
  int             steepest_falls = 0;
  int             lower_restarts = 0;
  int             previous_top          [NUM_RINGS];

  `define CHECK(cond, message) \
    if (cond) begin \
      passed++; \
    end else begin \
      failed++; \
      $error message; \
    end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  function automatic int clamped_index(int index, int k);
    int result;
    result = index;
    if (result > k + 252) result = k + 252;
    if (result < k - 221) result = k - 221;
    return result;
  endfunction

  // Radicand R + (8 k - S)^2 of one leg and its rounded root
  function automatic longint leg_radicand(int rho_sq, int sag, int k);
    longint term;
    term = 8 * longint'(k) - longint'(sag);
    return longint'(rho_sq) + term * term;
  endfunction

  function automatic longint round_root(longint radicand);
    longint root;
    root = longint'($floor($sqrt(real'(radicand))));
    while (root * root > radicand) root--;
    while ((root + 1) * (root + 1) <= radicand) root++;
    if (radicand - root * root > root) root++;
    return root;
  endfunction

  // Focus law of a legal ring geometry, in 1/16 sample
  function automatic int focus_law(int rho_sq, int sag, int k);
    return 8 * k + int'(round_root(leg_radicand(rho_sq, sag, k)));
  endfunction

  // Two-way law of a transmitting and a receiving ring, in 1/16 sample
  function automatic int two_way_law(int rho_t, int sag_t, int rho_r, int sag_r, int k);
    longint q_t;
    longint q_r;
    longint s_t;
    longint s_r;
    longint e_t;
    longint e_r;
    longint carry;
    q_t   = leg_radicand(rho_t, sag_t, k);
    q_r   = leg_radicand(rho_r, sag_r, k);
    s_t   = round_root(q_t);
    s_r   = round_root(q_r);
    e_t   = q_t - s_t * s_t;
    e_r   = q_r - s_r * s_r;
    carry = 0;
    if (e_r > 0 && e_t * s_r + s_t * (e_r - s_r) > 0) carry = 1;
    if (e_r < 0 && e_t * s_r + s_t * (e_r + s_r) < 0) carry = -1;
    return int'(s_t + s_r + carry);
  endfunction

  // Index of every sample held at its running maximum within the firing
  task automatic hold_indices();
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (run[r].size() > 0) previous_top[r] = run[r][run[r].size()-1];
      run[r] = new[law[r].size()];
      for (int k = 0; k < law[r].size(); k++) begin
        int index;
        index     = law[r][k] >> PHASE_W;
        run[r][k] = (k > 0 && run[r][k-1] > index) ? run[r][k-1] : index;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus choice
  // ---------------------------------------------------------------------------
  // Positive sags with a small radius make the near-field two-way law fall
  task automatic random_geometry(output int rho_sq, output int sag);
    case (rand_range(
        0, 3
    ))
      0: begin
        rho_sq = RHO_SQ_MIN;
        sag    = rand_range(3500, SAG_MAX);
      end
      1: begin
        rho_sq = rand_range(RHO_SQ_MIN, 4 * RHO_SQ_MIN);
        sag    = rand_range(0, SAG_MAX);
      end
      2: begin
        rho_sq = 0;
        sag    = rand_range(SAG_MIN, 0);
      end
      default: begin
        rho_sq = rand_range(RHO_SQ_MIN, (1 << RHO_SQ_W) - 1);
        sag    = rand_range(SAG_MIN, SAG_MAX);
      end
    endcase
  endtask

  // Laws that fall by up to one sample per sample, hold flat and recover
  task automatic falling_law(int r);
    int samples;
    int value;
    int slope;
    int segment;
    samples = SPC * beam_words;

    // Held above the upper limit while the own index sits on it
    if (firing == FALLING_FIRST && r == HELD_HIGH_RING) begin
      for (int k = 0; k < samples; k++) begin
        law[r][k] = 16 * ((k < 12) ? k + 262 : k + 252) + rand_range(0, 15);
      end
      return;
    end

    if (rand_range(0, 1) == 0) begin
      int rho_sq;
      int sag;
      random_geometry(rho_sq, sag);
      for (int k = 0; k < samples; k++) begin
        law[r][k] = two_way_law(tx_rho_sq, tx_sag, rho_sq, sag, k);
      end
      return;
    end

    value   = rand_range(0, 300 * 16);
    segment = 0;
    slope   = 0;
    for (int k = 0; k < samples; k++) begin
      if (segment == 0) begin
        segment = rand_range(1, 40);
        case (rand_range(
            0, 5
        ))
          0:       slope = 0;
          1:       slope = -16;
          2:       slope = rand_range(-16, -1);
          3:       slope = 16;
          default: slope = rand_range(-16, 16);
        endcase
      end
      segment--;
      law[r][k] = value;
      value += slope;
      if (value < 0) value = 0;
    end
  endtask

  task automatic new_firing(int first_cycle);
    int samples;
    start = first_cycle;

    coded = rand_range(0, 2) == 0;
    case ((firing == 1 || firing == END_CLAMP_FIRING) ? 0 : rand_range(
        0, 5
    ))
      0:       out_words = LINE_MAX / SPC;
      1:       out_words = LINE_MIN / SPC;
      2: begin
        out_words = LINE_MAX / SPC;
        coded     = 1'b1;
      end
      default: out_words = rand_range(LINE_MIN / SPC, 200);
    endcase
    if (firing == 1) coded = 1'b0;
    if (firing == END_CLAMP_FIRING) coded = 1'b1;
    beam_words = coded ? out_words + LOOKAHEAD : out_words;
    if (firing >= FALLING_FIRST) random_geometry(tx_rho_sq, tx_sag);

    samples = SPC * (beam_words + EXTRA);
    for (int r = 0; r < NUM_RINGS; r++) begin
      int value;
      int slope;
      int segment;

      sample[r] = new[samples];
      for (int j = 0; j < samples; j++) sample[r][j] = ADC_W'(rand32());

      law[r] = new[SPC * beam_words];

      if (firing >= FALLING_FIRST) begin
        falling_law(r);
        continue;
      end

      // Laws that sit on and past both clamp limits up to the last sample
      if (firing == END_CLAMP_FIRING && r < 4) begin
        for (int k = 0; k < SPC * beam_words; k++) begin
          case (r)
            0: law[r][k] = 16 * (k + 252) + 15;
            1: law[r][k] = 16 * (k + 253) + (k % 16);
            2: law[r][k] = (k < LINE_MAX - 64) ? 16 * k : 16 * (LINE_MAX - 64);
            default: law[r][k] = (k < 221) ? 0 : 16 * (k - 221);
          endcase
        end
        continue;
      end

      // Focus law of a random legal geometry
      if (rand_range(0, 2) == 0) begin
        int rho_sq;
        int sag;
        if (rand_range(0, 3) == 0) begin
          rho_sq = 0;
          sag    = rand_range(SAG_MIN, 0);
        end else begin
          rho_sq = rand_range(RHO_SQ_MIN, (1 << RHO_SQ_W) - 1);
          sag    = rand_range(SAG_MIN, SAG_MAX);
        end
        for (int k = 0; k < SPC * beam_words; k++) law[r][k] = focus_law(rho_sq, sag, k);
        continue;
      end

      // Piecewise law with a slope of 0 to 16 sixteenths per sample
      case (rand_range(
          0, 5
      ))
        0:       value = rand_range(253 * 16, 400 * 16);
        1:       value = rand_range(0, 16 * 16);
        2:       value = rand_range(230 * 16, 260 * 16);
        default: value = rand_range(0, 252 * 16);
      endcase
      segment = 0;
      slope   = 0;
      for (int k = 0; k < SPC * beam_words; k++) begin
        if (segment == 0) begin
          segment = rand_range(1, 40);
          case (rand_range(
              0, 4
          ))
            0:       slope = 0;
            1:       slope = 16;
            2:       slope = rand_range(14, 16);
            default: slope = rand_range(0, 16);
          endcase
        end
        segment--;
        law[r][k] = value;
        value += slope;
        if (value >= (1 << (DINT_W + PHASE_W))) value = (1 << (DINT_W + PHASE_W)) - 1;
      end
    end

    hold_indices();
  endtask

  // ---------------------------------------------------------------------------
  // Per-cycle drive
  // ---------------------------------------------------------------------------
  task automatic drive(int c);
    int a;
    int w;
    acq_tag   = '0;
    delay_tag = '0;
    acq_data  = 'x;
    delay     = 'x;
    if (!active) return;

    a = c - start;
    if (a >= 0 && a < beam_words + EXTRA) begin
      acq_tag.valid = 1'b1;
      acq_tag.first = (a == 0);
      acq_tag.last  = (a == beam_words + EXTRA - 1);
      acq_tag.word  = WORD_W'(a);
      for (int r = 0; r < NUM_RINGS; r++) begin
        for (int l = 0; l < SPC; l++) acq_data[r][l] = sample[r][SPC*a+l];
      end
    end

    w = c - start - LEAD;
    if (w >= 0 && w < beam_words) begin
      delay_tag.valid = 1'b1;
      delay_tag.first = (w == 0);
      delay_tag.last  = (w == beam_words - 1);
      delay_tag.word  = WORD_W'(w);
      for (int r = 0; r < NUM_RINGS; r++) begin
        for (int l = 0; l < SPC; l++) begin
          delay[r][l].index = DINT_W'(law[r][SPC*w+l] >> PHASE_W);
          delay[r][l].phase = PHASE_W'(law[r][SPC*w+l]);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Per-cycle checks
  // ---------------------------------------------------------------------------
  task automatic check_cycle(int c);
    int w;
    w = c - start - LEAD - LATENCY;

    if (active && w >= 0 && w < beam_words) begin
      `CHECK(
          win_tag.valid && win_tag.first == (w == 0) && win_tag.last == (w == beam_words - 1) && int'(win_tag.word) == w,
          ("build %0d seed %0d firing %0d cycle %0d: word %0d expected window tag, seen %p", BUILD, seed, firing, c, w, win_tag))

      for (int r = 0; r < NUM_RINGS; r++) begin
        for (int l = 0; l < SPC; l++) begin
          int k;
          int index;
          int used;
          int offset;
          bit taps_ok;
          bit [TAPS-1:0][ADC_W-1:0] expected;
          bit [TAPS-1:0][ADC_W-1:0] seen;

          k       = SPC * w + l;
          index   = law[r][k] >> PHASE_W;
          used    = clamped_index(run[r][k], k);
          offset  = int'(win_offset[r][l]);
          taps_ok = 1'b1;
          for (int t = 0; t < TAPS; t++) begin
            expected[t] = sample[r][used-3+t+PRE_ROLL];
            seen[t]     = (offset + t < WIN) ? win_data[r][offset+t] : 'x;
            if (offset + t >= WIN || win_data[r][offset+t] !== expected[t]) taps_ok = 1'b0;
          end

          if (used > index) clamped_low++;
          if (used < index) clamped_high++;
          if (k >= LINE_MAX && used > index) clamped_low_past++;
          if (k >= LINE_MAX && used < index) clamped_high_past++;
          if (k == LINE_MAX && r == 0) firings_past++;
          if (k > 0 && ((used + PRE_ROLL - 3) % SPC) == 0 && used != clamped_index(
                  run[r][k-1], k - 1
              )) begin
            crossings[l]++;
          end

          // Held, falling and recovering samples
          if (run[r][k] > index && used != index) held_clamped++;
          if (run[r][k] > index && used == index) held_unclamped++;
          if (run[r][k] > index && used > run[r][k]) held_low++;
          if (k > 0 && run[r][k-1] > (law[r][k-1] >> PHASE_W) && run[r][k] == index) recoveries++;
          if (k > 0 && law[r][k] - law[r][k-1] <= -16) steepest_falls++;
          if (k == 0 && firing > FALLING_FIRST && index < previous_top[r]) lower_restarts++;

          `CHECK(
              taps_ok && int'(win_phase[r][l]) == (law[r][k] & 15) &&
                 win_clamp[r][l] == (used != index),
              ("build %0d seed %0d firing %0d cycle %0d: word %0d ring %0d lane %0d delay %0d.%0d index used %0d: expected taps %h phase %0d clamp %0d, seen offset %0d taps %h phase %0d clamp %0d",
                  BUILD, seed, firing, c, w, r, l, index, law[r][k] & 15, used, expected,
                  law[r][k] & 15, used != index, offset, seen, win_phase[r][l], win_clamp[r][l]))
        end
      end
    end else begin
      `CHECK(!win_tag.valid,
             ("build %0d seed %0d firing %0d cycle %0d: no window expected, seen %p", BUILD, seed,
              firing, c, win_tag))
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int c;
    int next_start;

    rst_ni = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = seed * 32'h9E37_79B9 + 32'h0BAD_5EED;
    if (rng_state == 0) rng_state = 1;
    for (int l = 0; l < SPC; l++) crossings[l] = 0;
    for (int r = 0; r < NUM_RINGS; r++) previous_top[r] = 0;

    acq_tag   = '0;
    delay_tag = '0;
    acq_data  = '0;
    delay     = '0;
    firing    = 0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    next_start = cycle + 10;

    // The gap after a firing is at least what the receive chain and the
    // firing start leave between two firings
    while (firing < FIRINGS) begin
      @(negedge clk_i);
      c = cycle;
      if (c >= MAX_CYCLES) $fatal(1, "tb_delay: watchdog expired at cycle %0d", c);

      if (!active && c >= next_start) begin
        new_firing(c);
        active = 1'b1;
      end

      check_cycle(c);

      if (active && c >= start + LEAD + beam_words + LATENCY) begin
        active = 1'b0;
        firing++;
        next_start = c + rand_range(30, 60);
      end

      // Reset while the windows of one firing are read
      if (!rst_ni && c >= reset_release) rst_ni = 1'b1;
      if (active && firing == RESET_FIRING && c == start + LEAD + beam_words / 2) begin
        rst_ni        = 1'b0;
        reset_release = c + 3;
        active        = 1'b0;
        firing++;
        resets_done++;
        next_start = c + rand_range(10, 30);
      end

      drive(c);
    end


    repeat (8) begin
      @(negedge clk_i);
      check_cycle(cycle);
      drive(cycle);
    end

    for (int l = 0; l < SPC; l++) begin
      `CHECK(crossings[l] > 0, ("build %0d seed %0d: no word crossing at lane %0d", BUILD, seed, l))
    end
    `CHECK(resets_done == 1,
           ("build %0d seed %0d: the reset during a firing did not run", BUILD, seed))
    `CHECK(clamped_high > 0 && clamped_low > 0,
           ("build %0d seed %0d: clamps high %0d low %0d", BUILD, seed, clamped_high, clamped_low))
    `CHECK(firings_past > 0 && clamped_high_past > 0 && clamped_low_past > 0,
           ("build %0d seed %0d: %0d firings past sample %0d, clamps there high %0d low %0d",
            BUILD, seed, firings_past, LINE_MAX - 1, clamped_high_past, clamped_low_past))

    `CHECK(held_clamped > 0 && held_unclamped > 0 && held_low > 0 && recoveries > 0,
           ("build %0d seed %0d: held samples clamped %0d unclamped %0d below %0d, recoveries %0d",
            BUILD, seed, held_clamped, held_unclamped, held_low, recoveries))
    `CHECK(steepest_falls > 0 && lower_restarts > 0,
           ("build %0d seed %0d: falls of one sample %0d, firings starting lower %0d", BUILD, seed,
            steepest_falls, lower_restarts))

    $display(
        "tb_delay: %0d firings, clamps high %0d low %0d, past sample %0d high %0d low %0d, crossings by lane %p",
        firing, clamped_high, clamped_low, LINE_MAX - 1, clamped_high_past, clamped_low_past,
        crossings);
    $display(
        "tb_delay: held samples clamped %0d unclamped %0d below %0d, recoveries %0d, falls of one sample %0d, firings starting lower %0d",
        held_clamped, held_unclamped, held_low, recoveries, steepest_falls, lower_restarts);
    $display("tb_delay: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule

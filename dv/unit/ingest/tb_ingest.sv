// =============================================================================
// tb_ingest.sv : ADC ingest unit testbench
// =============================================================================

`include "alb_assert.svh"

module tb_ingest;
  import alb_pkg::*;

  parameter build_e BUILD = BUILD_LARGE;

  localparam int NUM_RINGS = rings_of(BUILD);
  localparam int SPC = spc_of(BUILD);
  localparam int LATENCY = (BUILD == BUILD_LARGE) ? 10 : 15;
  localparam int EXTRA = (256 + 8) / SPC;
  localparam int ZONED_FIRINGS = 24;  // STA firings follow them
  localparam int FIRINGS = 40;
  localparam int TP_ROUNDS = 4;
  localparam int MAX_CYCLES = 120000;
  localparam int TP_LATENCY = 2;
  localparam int RESET_FIRING = ZONED_FIRINGS - 3;
  localparam int ENSEMBLE_FIRST = 5;  // firings of a four-member Doppler line
  localparam int ENSEMBLE_MEMBERS = 4;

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

  logic      [NUM_RINGS-1:0][     SPC-1:0][ADC_W-1:0] adc_data;
  logic      [NUM_RINGS-1:0][     SPC-1:0]            adc_ovr;
  fire_t                                              fire;
  line_cfg_t                                          line_cfg;
  zone_cfg_t [    ZONES-1:0]                          zone_cfg;
  code_cfg_t [    ZONES-1:0]                          code_cfg;
  pattern_t  [ PATTERNS-1:0]                          pattern;
  logic      [NUM_RINGS-1:0][DESKEW_W-1:0]            deskew;
  logic                                               tp_enable;
  word_tag_t                                          acq_tag;
  logic      [NUM_RINGS-1:0][     SPC-1:0][ADC_W-1:0] acq_data;
  logic                                               rx_start;
  logic      [NUM_RINGS-1:0]                          line_overrange;
  logic      [NUM_RINGS-1:0]                          tp_error;

  alb_adc_ingest #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .adc_data_i      (adc_data),
      .adc_ovr_i       (adc_ovr),
      .fire_i          (fire),
      .line_cfg_i      (line_cfg),
      .zone_cfg_i      (zone_cfg),
      .code_cfg_i      (code_cfg),
      .pattern_i       (pattern),
      .deskew_i        (deskew),
      .tp_enable_i     (tp_enable),
      .acq_tag_o       (acq_tag),
      .acq_data_o      (acq_data),
      .rx_start_o      (rx_start),
      .line_overrange_o(line_overrange),
      .tp_error_o      (tp_error)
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
  // Pin record
  // ---------------------------------------------------------------------------
  // Every driven sample is kept by absolute sample time for the model
  bit [ADC_W-1:0] pin_sample[NUM_RINGS][];
  bit             pin_flag  [NUM_RINGS][];
  bit             tp_level  [       ];
  bit             ovr_plan  [NUM_RINGS][int];

  // ---------------------------------------------------------------------------
  // Firing plan
  // ---------------------------------------------------------------------------
  typedef struct {
    int fire_cycle;
    int zone;
    bit line_first;
    bit first;
    int member;
    bit last_member;
    int out_words;
    bit coded;
    int chips;
    int chip_len;
    int beam_words;
    int rx_origin;
    int tx_delay[NUM_RINGS];
    int length;
    int guard;
    int deskew[NUM_RINGS];
    int start;
    int total;
    bit sta;
    int tx_ring;
  } firing_t;

  firing_t                 plan;
  bit                      plan_active = 1'b0;
  int                      firings_done = 0;

  bit      [NUM_RINGS-1:0] mask_model = '0;

  int                      passed = 0;
  int                      failed = 0;

  int                      resets_done = 0;
  int                      reset_release = 0;
  int                      tp_error_words = 0;
  int                      tp_checked_words = 0;
  int                      blanked_samples = 0;
  int                      acquired_words = 0;
  int                      overrange_lines = 0;
  int                      coded_firings = 0;
  int                      coded_long_blank = 0;
  int                      masks_carried = 0;
  int                      sta_firings = 0;
  int                      sta_long_blank = 0;
  int                      sta_delay_moved = 0;
  int                      sta_ring_blanked     [NUM_RINGS];
  int                      member = 0;

  // The message is only formatted for a failing check
  `define CHECK(cond, message) \
    if (cond) begin \
      passed++; \
    end else begin \
      failed++; \
      $error message; \
    end

  function automatic string config_text();
    string text;
    text = $sformatf(
        "build %0d seed %0d cycle %0d fire %0d zone %0d rx_origin %0d length %0d guard %0d coded %0d n %0d L %0d sta %0d",
        BUILD,
        seed,
        cycle,
        plan.fire_cycle,
        plan.zone,
        plan.rx_origin,
        plan.length,
        plan.guard,
        plan.coded,
        plan.chips,
        plan.chip_len,
        plan.sta
    );
    return text;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // The pulse of an STA firing leaves one ring at T0 and every ring blanks it
  function automatic int blank_start(int ring);
    return plan.sta ? 0 : plan.tx_delay[ring];
  endfunction

  function automatic bit blanked_from(int start, int index);
    int played;
    int u;
    if (plan.coded) begin
      played = plan.chips * plan.chip_len;
    end else begin
      played = (plan.length > PATTERN_LEN_MAX) ? PATTERN_LEN_MAX : plan.length;
    end
    u = plan.rx_origin + index;
    return (u >= start) && (u < start + played + plan.guard);
  endfunction

  function automatic bit blanked(int ring, int index);
    return blanked_from(blank_start(ring), index);
  endfunction

  function automatic int sample_time(int ring_deskew, int index);
    return SPC * (plan.fire_cycle + FIRE_TO_T0) + plan.rx_origin + index + ring_deskew;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus choice
  // ---------------------------------------------------------------------------
  task automatic new_firing(int fire_cycle);
    int ensemble_index;
    plan.fire_cycle = fire_cycle;
    plan.zone = rand_range(0, ZONES - 1);

    // Member and line starts, with one Doppler line whose overrange is in
    // member 0 only
    ensemble_index = firings_done - ENSEMBLE_FIRST;
    if (ensemble_index >= 0 && ensemble_index < ENSEMBLE_MEMBERS) begin
      plan.line_first = (ensemble_index == 0);
      plan.first      = 1'b1;
    end else begin
      plan.line_first = (firings_done == 0) || (rand_range(0, 2) == 0);
      plan.first      = plan.line_first || (rand_range(0, 2) == 0);
    end
    if (plan.line_first) begin
      member = 0;
    end else if (plan.first && member < MEMBERS_MAX - 1) begin
      member++;
    end
    plan.member = member;
    plan.last_member = (ensemble_index == ENSEMBLE_MEMBERS - 1) ||
        (ensemble_index >= ENSEMBLE_MEMBERS && rand_range(0, 1) == 0);

    case ((firings_done == 2) ? 0 : rand_range(
        0, 5
    ))
      0:       plan.out_words = rand_range(LINE_MAX / SPC - 8, LINE_MAX / SPC);
      1:       plan.out_words = LINE_MIN / SPC;
      default: plan.out_words = rand_range(LINE_MIN / SPC, 120);
    endcase

    case ((firings_done == 3) ? 0 : rand_range(
        0, 4
    ))
      0:       plan.rx_origin = rand_range(0, (1 << RX_ORIGIN_W) - 1);
      1:       plan.rx_origin = rand_range(0, 3);
      default: plan.rx_origin = rand_range(0, 400);
    endcase

    for (int r = 0; r < NUM_RINGS; r++) begin
      if (rand_range(0, 3) == 0) begin
        plan.tx_delay[r] = rand_range(0, (1 << TX_DELAY_W) - 1);
      end else begin
        plan.tx_delay[r] = plan.rx_origin + rand_range(-60, 200);
        if (plan.tx_delay[r] < 0) plan.tx_delay[r] = 0;
        if (plan.tx_delay[r] > (1 << TX_DELAY_W) - 1) plan.tx_delay[r] = (1 << TX_DELAY_W) - 1;
      end
      case (rand_range(
          0, 3
      ))
        0:       plan.deskew[r] = 0;
        1:       plan.deskew[r] = DESKEW_MAX;
        default: plan.deskew[r] = rand_range(0, DESKEW_MAX);
      endcase
    end

    // STA firings after the zoned ones, whose zone is never coded
    plan.sta = (firings_done == ZONED_FIRINGS) ||
        (firings_done > ZONED_FIRINGS && rand_range(0, 3) != 0);
    plan.tx_ring = plan.sta ? rand_range(0, NUM_RINGS - 1) : 0;
    if (plan.sta) sta_firings++;

    // coded firings, one of them at the longest line
    plan.coded = !plan.sta && ((firings_done == 2) ||
                               (firings_done >= ZONED_FIRINGS / 2 && rand_range(0, 2) != 0));
    case (rand_range(
        0, 3
    ))
      0:       plan.chips = 1;
      1:       plan.chips = CHIPS_MAX;
      default: plan.chips = rand_range(1, CHIPS_MAX);
    endcase
    case (rand_range(
        0, 3
    ))
      0:       plan.chip_len = 1;
      1:       plan.chip_len = CHIP_LEN_MAX;
      default: plan.chip_len = rand_range(1, CHIP_LEN_MAX);
    endcase
    plan.beam_words = plan.coded ? plan.out_words + 256 / SPC : plan.out_words;
    if (plan.coded) coded_firings++;

    plan.guard = (rand_range(0, 3) == 0) ? rand_range(0, 255) : rand_range(0, 20);

    // the first STA firing blanks past 64 samples from its first word on
    if (firings_done == ZONED_FIRINGS) begin
      plan.rx_origin = rand_range(0, 40);
      plan.guard     = rand_range(1, 255);
    end
    plan.total = plan.beam_words + EXTRA;
    plan.start = fire_cycle + FIRE_TO_T0 + plan.rx_origin / SPC + LATENCY;

    // Configuration as the register file presents it
    for (int z = 0; z < ZONES; z++) begin
      zone_cfg[z].pattern   = PATTERN_IDX_W'(rand_range(0, PATTERNS - 1));
      zone_cfg[z].rx_origin = RX_ORIGIN_W'(rand_range(0, (1 << RX_ORIGIN_W) - 1));
      for (int r = 0; r < MAX_RINGS; r++) begin
        zone_cfg[z].tx_delay[r] = TX_DELAY_W'(rand_range(0, (1 << TX_DELAY_W) - 1));
      end
    end
    for (int p = 0; p < PATTERNS; p++) begin
      pattern[p].length = PATTERN_LEN_W'(rand_range(0, (1 << PATTERN_LEN_W) - 1));
    end
    for (int z = 0; z < ZONES; z++) begin
      code_cfg[z].coded    = rand_range(0, 1);
      code_cfg[z].paired   = rand_range(0, 1);
      code_cfg[z].chips    = CHIP_COUNT_W'(rand_range(0, (1 << CHIP_COUNT_W) - 1));
      code_cfg[z].chip_len = CHIP_LEN_W'(rand_range(0, (1 << CHIP_LEN_W) - 1));
    end
    code_cfg[plan.zone].coded    = plan.coded;
    code_cfg[plan.zone].chips    = CHIP_COUNT_W'(plan.chips);
    code_cfg[plan.zone].chip_len = CHIP_LEN_W'(plan.chip_len);
    zone_cfg[plan.zone].rx_origin = RX_ORIGIN_W'(plan.rx_origin);
    for (int r = 0; r < NUM_RINGS; r++) begin
      zone_cfg[plan.zone].tx_delay[r] = TX_DELAY_W'(plan.tx_delay[r]);
      deskew[r]                       = DESKEW_W'(plan.deskew[r]);
    end
    if (firings_done == ZONED_FIRINGS) begin
      pattern[zone_cfg[plan.zone].pattern].length =
          PATTERN_LEN_W'(rand_range(PATTERN_LEN_MAX + 1, (1 << PATTERN_LEN_W) - 1));
    end
    plan.length = int'(pattern[zone_cfg[plan.zone].pattern].length);
    line_cfg.blank_guard = GUARD_W'(plan.guard);

    // Overrange flags in and around the acquisition of a few rings, none in
    // the later members of the Doppler line and at least one acquired in its
    // member 0
    if (ensemble_index == 0) begin
      int open_ring [$];
      int open_index[$];
      int pick;
      for (int r = 0; r < NUM_RINGS; r++) begin
        for (int index = -PRE_ROLL; index < SPC * plan.beam_words + 256; index++) begin
          if (!blanked(r, index)) begin
            open_ring.push_back(r);
            open_index.push_back(index);
          end
        end
      end
      if (open_ring.size() != 0) begin
        pick = rand_range(0, open_ring.size() - 1);
        ovr_plan[open_ring[pick]][sample_time(plan.deskew[open_ring[pick]], open_index[pick])] =
            1'b1;
      end
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (ensemble_index > 0 && ensemble_index < ENSEMBLE_MEMBERS) break;
      if (rand_range(0, 3) == 0) begin
        int flags = rand_range(1, 3);
        for (int f = 0; f < flags; f++) begin
          int index;
          case (rand_range(
              0, 3
          ))
            0:
            index = blank_start(r) - plan.rx_origin +
                rand_range(0, plan.guard + plan.chips * plan.chip_len + 8);
            1:
            index = (rand_range(0, 1) == 0) ? rand_range(-20, -9) :
                SPC * plan.beam_words + 256 + rand_range(0, 12);
            default: index = rand_range(-8, SPC * plan.beam_words + 255);
          endcase
          ovr_plan[r][sample_time(plan.deskew[r], index)] = 1'b1;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test-pattern plan
  // ---------------------------------------------------------------------------
  int ramp_next[NUM_RINGS];

  // ---------------------------------------------------------------------------
  // Per-cycle drive
  // ---------------------------------------------------------------------------
  // The word driven after the falling edge of cycle c is sampled by edge c + 1,
  // so it carries the samples of times SPC (c + 1) + lane.
  task automatic drive(int c);
    fire      = '0;
    tp_enable = tp_level[c];

    if (plan_active && c == plan.fire_cycle) begin
      fire.valid       = 1'b1;
      fire.zone        = ZONE_W'(plan.zone);
      fire.line_first  = plan.line_first;
      fire.first       = plan.first;
      fire.member      = MEMBER_W'(plan.member);
      fire.last_member = plan.last_member;
      fire.last        = 1'b0;
      fire.out_words   = WORD_W'(plan.out_words);
      fire.coded       = plan.coded;
      fire.sta         = plan.sta;
      fire.tx_ring     = RING_W'(plan.tx_ring);
      fire.beam_words  = WORD_W'(plan.beam_words);
      fire.end_sample  = DEPTH_W'(plan.out_words * SPC);
    end

    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int l = 0; l < SPC; l++) begin
        int t = SPC * (c + 1) + l;
        bit [ADC_W-1:0] value;
        if (tp_level[c]) begin
          value        = ADC_W'(ramp_next[r]);
          ramp_next[r] = (ramp_next[r] + 1) % (1 << ADC_W);
          if (rand_range(0, 60) == 0) begin
            value = ADC_W'(rand32());
          end
        end else begin
          value = ADC_W'(rand32());
        end
        pin_sample[r][t] = value;
        pin_flag[r][t]   = ovr_plan[r].exists(t);
        adc_data[r][l]   = value;
        adc_ovr[r][l]    = pin_flag[r][t];
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Per-cycle checks
  // ---------------------------------------------------------------------------
  task automatic check_cycle(int c);
    bit member_start;
    bit in_window;
    int a;

    // Overrange mask
    member_start = plan_active && c == plan.fire_cycle + 1 && plan.first;
    if (member_start && !plan.line_first && |mask_model) masks_carried++;
    if (member_start && plan.line_first) mask_model = '0;

    in_window = plan_active && c >= plan.start && c < plan.start + plan.total;
    a         = c - plan.start;

    if (in_window) begin
      bit ok_tag;
      ok_tag = acq_tag.valid && acq_tag.first == (a == 0) && acq_tag.last == (a == plan.total - 1) &&
          int'(acq_tag.word) == a && rx_start == (a == 0);
      acquired_words++;
      `CHECK(
          ok_tag,
          ("%s: word %0d expected tag valid first %0d last %0d, seen %p rx_start %0d", config_text(), a, a == 0, a == plan.total - 1, acq_tag, rx_start))

      for (int r = 0; r < NUM_RINGS; r++) begin
        bit [SPC-1:0][ADC_W-1:0] expected;
        for (int l = 0; l < SPC; l++) begin
          int index = SPC * a - PRE_ROLL + l;
          int t = sample_time(plan.deskew[r], index);
          if (plan.sta && blanked(r, index) != blanked_from(plan.tx_delay[r], index)) begin
            sta_delay_moved++;
          end
          if (blanked(r, index)) begin
            expected[l] = '0;
            blanked_samples++;
            if (plan.sta) sta_ring_blanked[r]++;
            if (plan.sta && plan.rx_origin + index >= PATTERN_LEN_MAX) sta_long_blank++;
            if (plan.coded && plan.rx_origin + index >= plan.tx_delay[r] + PATTERN_LEN_MAX) begin
              coded_long_blank++;
            end
          end else begin
            expected[l] = pin_sample[r][t];
            if (pin_flag[r][t]) mask_model[r] = 1'b1;
          end
        end
        `CHECK(acq_data[r] == expected,
               ("%s: word %0d ring %0d deskew %0d tx_delay %0d expected %h seen %h", config_text(),
                a, r, plan.deskew[r], plan.tx_delay[r], expected, acq_data[r]))
      end
    end else begin
      `CHECK(
          !acq_tag.valid && !rx_start,
          ("%s: no acquisition expected, seen %p rx_start %0d", config_text(), acq_tag, rx_start))
    end

    `CHECK(line_overrange == mask_model,
           ("%s: overrange mask expected %b seen %b", config_text(), mask_model, line_overrange))

    // Ramp checker, word c - TP_LATENCY
    if (c >= TP_LATENCY + 1) begin
      int word = c - TP_LATENCY;
      bit [NUM_RINGS-1:0] expected_error = '0;
      if (tp_level[word] && tp_level[word-1]) begin
        for (int r = 0; r < NUM_RINGS; r++) begin
          for (int l = 0; l < SPC; l++) begin
            int t = SPC * (word + 1) + l;
            if (pin_sample[r][t] != ADC_W'(pin_sample[r][t-1] + 1)) expected_error[r] = 1'b1;
          end
        end
      end
      `CHECK(
          tp_error == expected_error,
          ("build %0d seed %0d cycle %0d: ramp word %0d enable %0d%0d expected %b seen %b", BUILD, seed, c, word, tp_level[word-1], tp_level[word], expected_error, tp_error))
      if (|expected_error) tp_error_words++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int next_fire;
    int c;

    rst_ni = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = seed * 32'h9E37_79B9 + 32'h1234_5678;
    if (rng_state == 0) rng_state = 1;

    for (int r = 0; r < NUM_RINGS; r++) begin
      pin_sample[r] = new[(MAX_CYCLES + 2) * SPC];
      pin_flag[r]   = new[(MAX_CYCLES + 2) * SPC];
      ramp_next[r]  = 0;
    end
    tp_level  = new[MAX_CYCLES + 1];

    adc_data  = '0;
    adc_ovr   = '0;
    fire      = '0;
    line_cfg  = '0;
    zone_cfg  = '0;
    code_cfg  = '0;
    pattern   = '0;
    deskew    = '0;
    tp_enable = 1'b0;

    // Firings, then ramp rounds
    next_fire = 20;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;

    forever begin
      @(negedge clk_i);
      c = cycle;
      if (c >= MAX_CYCLES - 1) begin
        $fatal(1, "tb_ingest: watchdog expired at cycle %0d", c);
      end

      if (!plan_active && firings_done < FIRINGS && c + 1 >= next_fire) begin
        new_firing(c + 1);
        plan_active = 1'b1;
      end

      check_cycle(c);

      if (plan_active && c >= plan.start + plan.total + 2) begin
        plan_active = 1'b0;
        firings_done++;
        if (|mask_model) overrange_lines++;
        for (int r = 0; r < NUM_RINGS; r++) ovr_plan[r].delete();
        next_fire = c + rand_range(1, 40);
        if (firings_done == FIRINGS) begin
          break;
        end
      end

      // Reset in the middle of one acquisition, which ends the line
      if (!rst_ni && c >= reset_release) rst_ni = 1'b1;
      if (plan_active && firings_done == RESET_FIRING && c == plan.start + plan.total / 2) begin
        rst_ni        = 1'b0;
        reset_release = c + 3;
        plan_active   = 1'b0;
        mask_model    = '0;
        firings_done++;
        resets_done++;
        for (int r = 0; r < NUM_RINGS; r++) ovr_plan[r].delete();
        next_fire = c + rand_range(5, 20);
      end

      tp_level[c] = 1'b0;
      drive(c);
    end

    // Ramp rounds with rising and falling enables
    for (int round = 0; round < TP_ROUNDS; round++) begin
      int rise;
      int fall;
      rise = c + rand_range(3, 12);
      fall = rise + rand_range(2, 300);
      for (int r = 0; r < NUM_RINGS; r++) ramp_next[r] = rand_range(0, (1 << ADC_W) - 1);
      while (c < fall + 4) begin
        @(negedge clk_i);
        c = cycle;
        if (c >= MAX_CYCLES - 1) $fatal(1, "tb_ingest: watchdog expired at cycle %0d", c);
        tp_level[c] = (c >= rise) && (c < fall);
        check_cycle(c);
        drive(c);
        if (tp_level[c] && tp_level[c-1]) tp_checked_words++;
      end
    end

    repeat (4) begin
      @(negedge clk_i);
      c = cycle;
      tp_level[c] = 1'b0;
      check_cycle(c);
      drive(c);
    end

    `CHECK(tp_error_words > 0, ("build %0d seed %0d: no ramp mismatch was injected", BUILD, seed))
    `CHECK(tp_checked_words > 0, ("build %0d seed %0d: no ramp word was checked", BUILD, seed))
    `CHECK(coded_firings > 0 && coded_long_blank > 0,
           ("build %0d seed %0d: %0d coded firings, %0d samples blanked past 64 by a code", BUILD,
            seed, coded_firings, coded_long_blank))
    `CHECK(sta_firings > 1 && sta_long_blank > 0 && sta_delay_moved > 0,
           ("build %0d seed %0d: %0d STA firings, %0d samples blanked past 64, %0d moved from the zone delay",
            BUILD, seed, sta_firings, sta_long_blank, sta_delay_moved))
    for (int r = 0; r < NUM_RINGS; r++) begin
      `CHECK(sta_ring_blanked[r] > 0,
             ("build %0d seed %0d: ring %0d blanked no STA sample", BUILD, seed, r))
    end
    `CHECK(resets_done == 1,
           ("build %0d seed %0d: the reset during a firing did not run", BUILD, seed))
    `CHECK(masks_carried >= ENSEMBLE_MEMBERS - 1,
           ("build %0d seed %0d: an overrange mask was carried into %0d later members", BUILD,
            seed, masks_carried))
    $display(
        "tb_ingest: %0d firings (%0d coded), %0d words, %0d blanked samples (%0d past 64 by a code), %0d with overrange, %0d ramp words, %0d with errors",
        firings_done, coded_firings, acquired_words, blanked_samples, coded_long_blank,
        overrange_lines, tp_checked_words, tp_error_words);
    $display("tb_ingest: overrange mask carried into %0d later members", masks_carried);
    $display(
        "tb_ingest: %0d STA firings, %0d STA samples blanked past 64, %0d moved from the zone delay",
        sta_firings, sta_long_blank, sta_delay_moved);
    $display("tb_ingest: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule

// =============================================================================
// tb_model_selftest.sv : reference model against hand-worked cases
// =============================================================================

module tb_model_selftest
  import alb_pkg::*;
  import alb_tb_pkg::*;
#(
    parameter alb_pkg::build_e BUILD = alb_pkg::BUILD_LARGE
);

  localparam int NUM_RINGS = rings_of(BUILD);
  localparam int SPC = spc_of(BUILD);

  int passed = 0;
  int failed = 0;

  // front end with its clock stopped, called through its functions only
  logic                                       clk = 1'b0;
  longint                                     cycle = 0;
  logic   [NUM_RINGS-1:0][SPC-1:0][ADC_W-1:0] adc_data;
  logic   [NUM_RINGS-1:0][SPC-1:0]            adc_ovr;

  tb_front_end #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_front_end (
      .clk_i     (clk),
      .cycle_i   (cycle),
      .adc_data_o(adc_data),
      .adc_ovr_o (adc_ovr)
  );

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("tb_model_selftest: error: %s", what);
    end
  endfunction

  function automatic void expect_value(longint seen, longint expected, string what);
    check(seen == expected, $sformatf("%s = %0d, expected %0d", what, seen, expected));
  endfunction

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------
  task automatic arithmetic();
    expect_value(isqrt(0), 0, "isqrt(0)");
    expect_value(isqrt(15), 3, "isqrt(15)");
    expect_value(isqrt(16), 4, "isqrt(16)");
    expect_value(isqrt(64'd4611686014132420609), 2147483647, "isqrt((2^31-1)^2)");
    expect_value(round_sqrt(6), 2, "round_sqrt(6)");
    expect_value(round_sqrt(7), 3, "round_sqrt(7)");
    expect_value(round_sqrt(20), 4, "round_sqrt(20)");
    expect_value(round_sqrt(21), 5, "round_sqrt(21)");

    // centre disc and one outer ring
    expect_value(focus_delay(0, 0, 37), 16 * 37, "N(centre, 37)");
    expect_value(focus_delay(1 << 20, 0, 0), 1024, "N(2^20, 0, 0)");
    expect_value(focus_delay(1 << 20, 0, 1), 1032, "N(2^20, 0, 1)");
    expect_value(focus_delay(1 << 20, 64, 8), 64 + 1024, "N(2^20, 64, 8)");
    expect_value(focus_delay((1 << 24) - 1, -4096, 0), 5793, "N(max, -4096, 0)");

    expect_value(ramp_weight(2, 3, 4), 0, "ramp(2; 3, 4)");
    expect_value(ramp_weight(5, 3, 4), 16384, "ramp(5; 3, 4)");
    expect_value(ramp_weight(7, 3, 4), 32768, "ramp(7; 3, 4)");
    expect_value(ramp_weight(5, 3, 3), 21844, "ramp(5; 3, 3)");
    expect_value(ramp_weight(3, 3, 0), 32768, "ramp(3; 3, 0)");
    expect_value(sat(40000, 16), 32767, "sat16(40000)");
    expect_value(sat(-200000, 18), -131072, "sat18(-200000)");
    expect_value((longint'(-1025) + 1024) >>> 11, -1, "round(-1025 / 2048)");
    expect_value((longint'(-1024) + 1024) >>> 11, 0, "round(-1024 / 2048)");
    check(geometry_legal(0, 0) && !geometry_legal(0, 1) && !geometry_legal(1000, 0
          ) && geometry_legal(1 << 20, 4095) && !geometry_legal(1 << 20, 4096), "legal geometry");
  endtask

  // ---------------------------------------------------------------------------
  // Lines
  // ---------------------------------------------------------------------------
  function automatic tb_config centre_config(int samples);
    tb_config cfg = new();
    cfg.samples = samples;
    for (int r = 0; r < MAX_RINGS; r++) begin
      cfg.rho_sq[r]     = (r == 0) ? 0 : (1 << 20);
      cfg.join_depth[r] = (r == 0) ? 0 : 4095;
    end
    cfg.coef[0][0][3] = 16384;
    cfg.coef[1][0][3] = 8192;
    return cfg;
  endfunction

  task automatic single_zone();
    tb_adc_history history = new(NUM_RINGS, SPC);
    tb_ref_model model = new(NUM_RINGS, SPC, history);
    tb_line line = new();
    longint out[];
    longint words[];
    logic [AXIS_W-1:0] beats[$];

    // sample value equals its acquisition index for T0 at cycle 100
    for (longint c = 0; c < 2000; c++)
      for (int r = 0; r < NUM_RINGS; r++)
        for (int lane = 0; lane < SPC; lane++)
          history.put(c, r, lane, int'((SPC * c + lane - SPC * 100) & 12'h7FF), 0);
    line.cfg = centre_config(64);
    line.number = 5;
    line.position = -3;
    line.reverse = 1;
    line.timestamp = 32'h1234_5678;
    model.schedule(line, 100);
    expect_value(line.firings.size(), 1, "firings");
    expect_value(line.firings[0].out_words, 64 / SPC, "output words");
    expect_value(line.firings[0].last_word_cycle, 100 + receive_latency(SPC) + 64 / SPC - 1,
                 "last word cycle");
    expect_value(receive_latency(SPC), (SPC == 4) ? 97 : 168, "receive latency");
    model.line_samples(line, out, 0);
    for (int k = 0; k < 64; k++) expect_value(out[k], 4 * k, $sformatf("out[%0d]", k));
    check(!model.flag_range && !model.flag_sat && model.flag_over == 0, "flags of a clean line");

    // headers, packing and trailer
    model.expected_record(line, beats);
    expect_value(beats.size(), 2 + 18 + 1, "beats of a 64-sample line");
    check(beats[0] == {32'd5, 16'd64, 3'b000, 1'b1, 4'h1, 3'b000, 1'b0, 4'h1}, $sformatf(
          "header 0 = 0x%016h", beats[0]));
    check(beats[1] == {32'h1234_5678, 32'hFFFF_FFFD}, $sformatf("header 1 = 0x%016h", beats[1]));
    check(beats[2] == {10'(12), 18'd8, 18'd4, 18'd0}, $sformatf("payload 0 = 0x%016h", beats[2]));
    payload_words(beats, 64, words);
    expect_value(words[63], 4 * 63, "payload word 63");
    expect_value(words[1], 4, "payload word 1");
    check(beats[$] == {32'd5, 32'd0}, $sformatf("trailer = 0x%016h", beats[$]));

    // blanking of the pattern plus guard
    line.cfg.length[0] = 5;
    line.cfg.blank_guard = 2;
    line.cfg.tx_delay[0][0] = 10;
    model.line_samples(line, out, 0);
    for (int k = 0; k < 20; k++) begin
      bit blanked = k >= 10 && k < 17;
      expect_value(out[k], blanked ? 0 : 4 * k, $sformatf("blanked out[%0d]", k));
    end

    // a length above 64 plays and blanks 64 samples
    line.cfg.length[0] = 100;
    line.cfg.tx_delay[0][0] = 3;
    line.cfg.code[0][63] = PULSE_NEG;
    line.cfg.code[0][64] = PULSE_POS;
    model.line_samples(line, out, 0);
    for (int k = 0; k < 64; k++) begin
      bit blanked = k >= 3 && k < 3 + 64 + 2;
      expect_value(out[k], blanked ? 0 : 4 * k, $sformatf("blanked out[%0d], length 100", k));
    end
    expect_value(model.tx_code(line, line.firings[0], 0, SPC * 100 + 3 + 63), PULSE_NEG,
                 "sample 63 of a length 100");
    expect_value(model.tx_code(line, line.firings[0], 0, SPC * 100 + 3 + 64), PULSE_OFF,
                 "sample 64 of a length 100");
  endtask

  task automatic two_zones();
    tb_adc_history history = new(NUM_RINGS, SPC);
    tb_ref_model model = new(NUM_RINGS, SPC, history);
    tb_line line = new();
    longint out[];
    for (longint c = 0; c < 4000; c++)
      for (int r = 0; r < NUM_RINGS; r++)
        for (int lane = 0; lane < SPC; lane++) history.put(c, r, lane, 40, 0);
    line.cfg = centre_config(64);
    line.cfg.zone_mask = 4'b0011;
    line.cfg.start_depth[1] = 32;
    line.cfg.blend_len[1] = 16;
    line.cfg.dead_time = 7;
    model.schedule(line, 100);
    expect_value(line.firings.size(), 2, "firings of two zones");
    expect_value(line.firings[0].end_sample, 48, "E0");
    expect_value(line.firings[1].prev_end, 48, "prev_end of firing 1");
    expect_value(line.firings[1].t0_cycle, line.firings[0].last_word_cycle + 7 + 1 + 4,
                 "T0 of firing 1");
    model.line_samples(line, out, 0);
    expect_value(out[10], 160, "zone 0 alone");
    expect_value(out[33], 155, "crossfade at 33");
    expect_value(out[40], 120, "crossfade at 40");
    expect_value(out[50], 80, "zone 1 alone");
  endtask

  // ---------------------------------------------------------------------------
  // Coded firings
  // ---------------------------------------------------------------------------
  task automatic coded_zone();
    tb_adc_history history = new(NUM_RINGS, SPC);
    tb_ref_model model = new(NUM_RINGS, SPC, history);
    tb_line line = new();
    longint out[];
    logic [AXIS_W-1:0] beats[$];
    tb_firing firing;
    longint offset;

    // beam sample k is 4 k, so f[k] = 2 k with a half tap at the centre
    for (longint c = 0; c < 3000; c++)
      for (int r = 0; r < NUM_RINGS; r++)
        for (int lane = 0; lane < SPC; lane++)
          history.put(c, r, lane, int'((SPC * c + lane - SPC * 100) & 12'h7FF), 0);
    line.cfg = centre_config(64);
    line.cfg.tx_delay[0][0] = 1000;
    line.cfg.coded[0] = 1;
    line.cfg.chips[0] = 3;
    line.cfg.chip_len[0] = 2;
    line.cfg.comp_shift[0] = 1;
    line.cfg.code_a[0][0:2] = '{1, -1, 1};
    line.cfg.code_b[0][0:2] = '{1, 1, -1};
    line.cfg.chip_filter[0][CHIP_CENTRE] = 16384;
    line.cfg.dead_time = 3;
    model.schedule(line, 100);
    expect_value(line.firings.size(), 1, "firings of a coded zone");
    firing = line.firings[0];
    expect_value(firing.beam_words, 64 / SPC + 256 / SPC, "beam words of a coded firing");
    expect_value(compressor_lead(SPC), (SPC == 4) ? 80 : 144, "compressor lead");
    expect_value(firing.last_word_cycle, 100 + ((SPC == 4) ? 177 : 312) + 64 / SPC - 1,
                 "last word cycle of a coded firing");

    // y[k] = 2 k - 2 (k + 2) + 2 (k + 4), shifted by one with rounding
    model.line_samples(line, out, 0);
    for (int k = 0; k < 64; k++) expect_value(out[k], k + 2, $sformatf("coded out[%0d]", k));
    check(!model.flag_sat && !model.flag_comp_sat, "flags of a quiet coded line");

    // shot B sees the ramp later by D samples and adds k + D - 2 with full weight
    line.cfg.paired[0] = 1;
    line.cfg.start_depth[0] = 40;
    line.cfg.blend_len[0] = 8;
    model.schedule(line, 100);
    expect_value(line.firings.size(), 2, "firings of a pair");
    check(!line.firings[0].shot_b && line.firings[1].shot_b, "shot order of a pair");
    expect_value(line.firings[1].t0_cycle, line.firings[0].last_word_cycle + 3 + 1 + 4,
                 "T0 of shot B");
    expect_value(line.done_cycle, line.firings[1].last_word_cycle + 22, "line done, L + 22");
    model.line_samples(line, out, 0);
    offset = SPC * (line.firings[1].t0_cycle - 100);
    for (int k = 0; k < 64; k++)
      expect_value(out[k], 2 * k + offset, $sformatf("pair out[%0d]", k));
    model.expected_record(line, beats);
    expect_value(beats[$][19:16], 1, "coded mask");
    expect_value(beats[$][23:20], 1, "paired mask");

    // a pair behind a crossfade takes its shot A weight
    line.cfg.zone_mask = 4'b0011;
    line.cfg.coded[0] = 0;
    line.cfg.paired[0] = 0;
    line.cfg.tx_delay[1][0] = 1000;
    line.cfg.coded[1] = 1;
    line.cfg.paired[1] = 1;
    line.cfg.chips[1] = 3;
    line.cfg.chip_len[1] = 2;
    line.cfg.comp_shift[1] = 1;
    line.cfg.code_a[1][0:2] = '{1, -1, 1};
    line.cfg.code_b[1][0:2] = '{1, 1, -1};
    line.cfg.chip_filter[1][CHIP_CENTRE] = 16384;
    line.cfg.start_depth[1] = 32;
    line.cfg.blend_len[1] = 16;
    line.cfg.coef[1][0][3] = 16384;
    model.schedule(line, 100);
    expect_value(line.firings.size(), 3, "firings of a zone and a pair");
    expect_value(line.firings[2].prev_end, 48, "previous end of shot B");
    model.line_samples(line, out, 0);
    for (int k = 0; k < 64; k++) begin
      longint weight = ramp_weight(k, 32, 16);
      longint value_a = 4 * (k + SPC * (line.firings[1].t0_cycle - 100) + 2);
      longint value_b = 4 * (k + SPC * (line.firings[2].t0_cycle - 100) - 2);
      longint stored = 16 * k;
      if (k < 48) stored += ((value_a - stored) * weight + 16384) >>> 15;
      else stored = value_a;
      stored += (value_b * weight + 16384) >>> 15;
      expect_value(out[k], (stored + 2) >>> 2, $sformatf("zone and pair out[%0d]", k));
    end
    model.expected_record(line, beats);
    expect_value(beats[$][19:16], 2, "coded mask of zone 1");
    expect_value(beats[$][23:20], 2, "paired mask of zone 1");
    line.cfg.paired[1] = 0;
    model.expected_record(line, beats);
    expect_value(beats[$][23:20], 0, "paired mask without PAIR");

    // a strong filter saturates the compressor
    for (int t = 0; t < CHIP_TAPS; t++) line.cfg.chip_filter[1][t] = 32767;
    line.cfg.comp_shift[1] = 0;
    line.cfg.chips[1] = 16;
    for (int j = 0; j < CHIPS_MAX; j++) line.cfg.code_a[1][j] = 1;
    model.line_samples(line, out, 0);
    check(model.flag_sat && model.flag_comp_sat, "compressor saturation flags");
    expect_value(out[63], 131071, "saturated line sample");

    // blanking over n L plus the guard
    line.cfg.zone_mask = 4'b0001;
    line.cfg.coded[0] = 1;
    line.cfg.tx_delay[0][0] = 10;
    line.cfg.blank_guard = 2;
    line.cfg.length[0] = 60;
    line.cfg.chip_filter[0] = '{default: 0};
    line.cfg.chip_filter[0][CHIP_CENTRE] = 16384;
    line.cfg.chips[0] = 1;
    line.cfg.chip_len[0] = 5;
    line.cfg.code_a[0][0] = 1;
    line.cfg.comp_shift[0] = 0;
    model.schedule(line, 100);
    model.line_samples(line, out, 0);
    for (int k = 0; k < 24; k++) begin
      bit blanked = k >= 10 && k < 17;
      expect_value(out[k], blanked ? 0 : 2 * k, $sformatf("coded blanked out[%0d]", k));
    end
  endtask

  task automatic coded_transmit();
    tb_adc_history history = new(NUM_RINGS, SPC);
    tb_ref_model model = new(NUM_RINGS, SPC, history);
    tb_line line = new();
    int expected_a[] = '{PULSE_NEG, PULSE_POS, PULSE_OFF, PULSE_OFF, PULSE_POS, PULSE_NEG,
                         PULSE_OFF, PULSE_OFF, PULSE_OFF};
    line.cfg = centre_config(64);
    line.cfg.pattern[2] = 1;
    line.cfg.length[1] = 3;
    line.cfg.code[1][0:2] = '{PULSE_POS, PULSE_NEG, PULSE_RSVD};
    line.cfg.zone_mask = 4'b0100;
    line.cfg.tx_delay[2][1] = 7;
    line.cfg.coded[2] = 1;
    line.cfg.paired[2] = 1;
    line.cfg.chips[2] = 2;
    line.cfg.chip_len[2] = 4;
    line.cfg.code_a[2][0:1] = '{-1, 1};
    line.cfg.code_b[2][0:1] = '{0, -1};
    model.schedule(line, 100);
    foreach (expected_a[s]) begin
      longint t = SPC * 100 + 7 + s;
      expect_value(model.tx_code(line, line.firings[0], 1, t), expected_a[s],
                   $sformatf("shot A code sample %0d", s));
      expect_value(model.tx_code(line, line.firings[1], 1,
                                 t + SPC * (line.firings[1].t0_cycle - 100)),
                   (s < 4) ? PULSE_OFF : (expected_a[s] == PULSE_POS) ? PULSE_NEG :
                   (expected_a[s] == PULSE_NEG) ? PULSE_POS : PULSE_OFF,
                   $sformatf("shot B code sample %0d", s));
    end
    expect_value(model.tx_code(line, line.firings[0], 1, SPC * 100 + 6), PULSE_OFF,
                 "code before its delay");

    // code checks on fired zones only
    expect_value(line.cfg.causes(NUM_RINGS), 0, "causes of a legal code");
    line.cfg.code_b[2][1] = CHIP_RESERVED;
    expect_value(line.cfg.causes(NUM_RINGS), 1 << 7, "causes of a reserved chip in B");
    line.cfg.paired[2] = 0;
    expect_value(line.cfg.causes(NUM_RINGS), 0, "causes of a reserved chip in B alone");
    line.cfg.code_a[2][2] = CHIP_RESERVED;
    expect_value(line.cfg.causes(NUM_RINGS), 0, "causes of a reserved chip past n");
    line.cfg.chips[2] = 3;
    expect_value(line.cfg.causes(NUM_RINGS), 1 << 7, "causes of a reserved chip in A");
    line.cfg.chips[2] = 17;
    line.cfg.code_a[2][2] = 0;
    expect_value(line.cfg.causes(NUM_RINGS), 1 << 7, "causes of 17 chips");
    line.cfg.chips[2] = 16;
    line.cfg.chip_len[2] = 0;
    expect_value(line.cfg.causes(NUM_RINGS), 1 << 7, "causes of a chip length 0");
    line.cfg.zone_mask = 4'b0001;
    expect_value(line.cfg.causes(NUM_RINGS), 0, "causes of a bad zone not fired");
  endtask

  // ---------------------------------------------------------------------------
  // Inverted pairs
  // ---------------------------------------------------------------------------
  task automatic inverted_zone();
    tb_adc_history history = new(NUM_RINGS, SPC);
    tb_ref_model model = new(NUM_RINGS, SPC, history);
    tb_line line = new();
    longint out[];
    longint offset;
    logic [AXIS_W-1:0] beats[$];
    int pattern[] = '{PULSE_POS, PULSE_NEG, PULSE_OFF, PULSE_RSVD, PULSE_NEG};
    int inverted[] = '{PULSE_NEG, PULSE_POS, PULSE_OFF, PULSE_OFF, PULSE_POS};

    for (longint c = 0; c < 3000; c++)
      for (int r = 0; r < NUM_RINGS; r++)
        for (int lane = 0; lane < SPC; lane++)
          history.put(c, r, lane, int'((SPC * c + lane - SPC * 100) & 12'h7FF), 0);
    line.cfg = centre_config(64);
    line.cfg.pattern[0] = 3;
    line.cfg.length[3] = 5;
    foreach (pattern[i]) line.cfg.code[3][i] = pattern[i];
    for (int r = 0; r < MAX_RINGS; r++) line.cfg.tx_delay[0][r] = 900;
    line.cfg.inverted[0] = 1;
    line.cfg.dead_time = 5;

    // chip fields of an uncoded zone are ignored, PAIR included
    line.cfg.paired[0] = 1;
    line.cfg.chips[0] = 0;
    line.cfg.chip_len[0] = 31;
    line.cfg.code_a[0][0] = CHIP_RESERVED;
    line.cfg.code_b[0][0] = CHIP_RESERVED;
    expect_value(line.cfg.causes(NUM_RINGS), 0, "causes of an inverted zone with stray chips");
    model.schedule(line, 100);
    expect_value(line.firings.size(), 2, "firings of an inverted zone");
    check(
        !line.firings[0].shot_b && !line.firings[0].inverted && line.firings[1].shot_b &&
          line.firings[1].inverted,
        "shot order of an inverted zone");
    check(!line.firings[1].coded && !line.firings[1].code_b, "shot B of an inverted zone is plain");
    expect_value(line.firings[1].t0_cycle, line.firings[0].last_word_cycle + 5 + 1 + 4,
                 "T0 of inverted shot B");
    expect_value(line.firings[1].last_word_cycle, line.firings[1].t0_cycle + receive_latency(SPC
                 ) + 64 / SPC - 1, "last word of inverted shot B");
    expect_value(line.done_cycle, line.firings[1].last_word_cycle + 22,
                 "line done of an inverted zone, L + 22");

    // shot B swaps the polarity, off and reserved stay off
    for (int s = -1; s < 7; s++) begin
      longint t_a = SPC * line.firings[0].t0_cycle + 900 + s;
      longint t_b = SPC * line.firings[1].t0_cycle + 900 + s;
      bit playing = s >= 0 && s < 5;
      int seen_a = model.tx_code(line, line.firings[0], 2, t_a);
      int seen_b = model.tx_code(line, line.firings[1], 2, t_b);
      expect_value(seen_a, playing ? pattern[s] : PULSE_OFF, $sformatf(
                   "inverted zone shot A sample %0d", s));
      expect_value((seen_b == PULSE_RSVD) ? PULSE_OFF : seen_b, playing ? inverted[s] : PULSE_OFF,
                   $sformatf("inverted zone shot B sample %0d", s));
    end

    // shot B adds the acquisition of its own T0 with full weight
    model.line_samples(line, out, 0);
    offset = SPC * (line.firings[1].t0_cycle - 100);
    for (int k = 0; k < 64; k++)
      expect_value(out[k], 8 * k + 4 * offset, $sformatf("inverted out[%0d]", k));
    model.expected_record(line, beats);
    expect_value(beats[$][19:16], 0, "coded mask of an inverted zone");
    expect_value(beats[$][23:20], 0, "paired mask of an inverted zone");
    expect_value(beats[$][27:24], 1, "inverted mask of zone 0");

    // coded and inverted on a fired zone is refused, on an unfired zone not
    line.cfg.coded[0] = 1;
    line.cfg.paired[0] = 0;
    line.cfg.chips[0] = 2;
    line.cfg.chip_len[0] = 3;
    line.cfg.code_a[0][0] = 1;
    line.cfg.code_b[0][0] = 1;
    expect_value(line.cfg.causes(NUM_RINGS), 1 << 7, "causes of CODED with INVERT");
    line.cfg.paired[0] = 1;
    expect_value(line.cfg.causes(NUM_RINGS), 1 << 7, "causes of CODED, PAIR and INVERT");
    line.cfg.inverted[0] = 0;
    expect_value(line.cfg.causes(NUM_RINGS), 0, "causes of the pair without INVERT");
    line.cfg.inverted[2] = 1;
    line.cfg.coded[2] = 1;
    expect_value(line.cfg.causes(NUM_RINGS), 0, "causes of CODED with INVERT on an unfired zone");

    // a coded pair, a plain zone and two inverted zones make eight firings
    line.cfg.zone_mask = 4'b1111;
    line.cfg.coded[2] = 0;
    line.cfg.inverted[1] = 0;
    line.cfg.inverted[3] = 1;
    line.cfg.pattern[2] = 3;
    line.cfg.tx_delay[2][2] = 900;
    for (int z = 1; z < ZONES; z++) begin
      line.cfg.start_depth[z] = 16 * z;
      line.cfg.blend_len[z]   = 8;
    end
    line.cfg.code_a[0][0:1] = '{1, -1};
    line.cfg.code_b[0][0:1] = '{-1, -1};
    expect_value(line.cfg.causes(NUM_RINGS), 0, "causes of a mixed line");
    line.cfg.inverted[1] = 1;
    model.schedule(line, 100);
    expect_value(line.firings.size(), 8, "firings of a pair and three inverted zones");
    line.cfg.inverted[1] = 0;
    model.schedule(line, 100);
    expect_value(line.firings.size(), 7, "firings of a pair, a plain and two inverted zones");
    check(line.firings[1].code_b && !line.firings[1].inverted && line.firings[1].coded,
          "shot B of the pair takes code B");
    check(!line.firings[2].shot_b && line.firings[2].zone == 1, "plain zone fires once");
    check(
        line.firings[4].shot_b && line.firings[4].inverted && !line.firings[4].code_b &&
          line.firings[4].zone == 2,
        "shot B of inverted zone 2");
    check(line.firings[6].shot_b && line.firings[6].inverted && line.firings[6].zone == 3,
          "shot B of inverted zone 3");
    expect_value(line.firings[4].end_sample, line.firings[3].end_sample, "end of inverted shot B");
    begin
      longint start = SPC * line.firings[1].t0_cycle + line.cfg.tx_delay[0][0];
      expect_value(model.tx_code(line, line.firings[1], 0, start - 1), PULSE_OFF,
                   "pair shot B of ring 0 before its delay");
      expect_value(model.tx_code(line, line.firings[1], 0, start), PULSE_NEG,
                   "pair shot B chip 0 of code B");
      expect_value(
          model.tx_code(
          line, line.firings[0], 0, SPC * line.firings[0].t0_cycle + line.cfg.tx_delay[0][0]),
          PULSE_POS, "pair shot A chip 0 of code A");
    end
    model.expected_record(line, beats);
    expect_value(beats[$][19:16], 4'b0001, "coded mask of the mixed line");
    expect_value(beats[$][23:20], 4'b0001, "paired mask of the mixed line");
    expect_value(beats[$][27:24], 4'b1100, "inverted mask of the mixed line");
    line.cfg.zone_mask = 4'b0011;
    model.expected_record(line, beats);
    expect_value(beats[$][27:24], 0, "inverted mask of unfired inverted zones");
  endtask

  // ---------------------------------------------------------------------------
  // Echoes of the transmitted waveform
  // ---------------------------------------------------------------------------
  function automatic void expect_real(real seen, real expected, real tolerance, string what);
    real error = seen - expected;
    if (error < 0.0) error = -error;
    check(error <= tolerance, $sformatf("%s = %0.9f, expected %0.9f", what, seen, expected));
  endfunction

  task automatic transmit_echoes();
    real pi = 3.14159265358979;
    real still[$] = '{0.0};
    real halves[$] = '{-0.5, 0.5};
    real spread[$];
    int single[] = '{1};
    int pulses[] = '{1, -1, 0, 1, 1};
    int negated[] = '{-1, 1, 0, -1, -1};
    real width = u_front_end.pulse_width;
    real freq = u_front_end.pulse_freq;
    bit exact = 1;
    bit same = 1;
    u_front_end.clear_echoes();

    // one on-sample echoes as the fixed pulse, with peak a, ring 1 against ring 2
    u_front_end.add_echo(1, 10, 3, 20.25, 100.0);
    u_front_end.add_transmit_echo(2, 10, 3, 20.25, still, single, 100.0, 0.0);
    for (longint t = SPC * 10; t < SPC * 10 + 60; t++)
      expect_real(u_front_end.signal_at(2, t), u_front_end.signal_at(1, t), 1e-9, $sformatf(
                  "single-sample echo at %0d", t));
    u_front_end.clear_echoes();
    u_front_end.add_transmit_echo(0, 0, 0, 7.0, still, single, 100.0, 0.0);
    expect_real(u_front_end.signal_at(0, 7), 100.0, 1e-9, "peak of a single-sample echo");
    expect_real(u_front_end.signal_at(0, 8), 100.0 * $cos(2.0 * pi * freq) * $exp(
                -1.0 / (width * width)), 1e-9, "single-sample echo one sample late");

    // a sequence is the sum of its delayed pulses
    u_front_end.clear_echoes();
    u_front_end.add_transmit_echo(0, 0, 0, 30.5, still, pulses, 50.0, 0.0);
    foreach (pulses[i])
      if (pulses[i] != 0) u_front_end.add_echo(1, 0, 0, 30.5 + real'(i), -50.0 * pulses[i]);
    for (longint t = 0; t < 80; t++)
      expect_real(u_front_end.signal_at(0, t) + u_front_end.signal_at(1, t), 0.0, 1e-9, $sformatf(
                  "sequence echo at %0d", t));

    // the inverted sequence negates the linear term exactly and keeps the harmonic
    u_front_end.clear_echoes();
    u_front_end.add_transmit_echo(0, 0, 0, 30.5, still, pulses, 50.0, 0.0);
    u_front_end.add_transmit_echo(1, 0, 0, 30.5, still, negated, 50.0, 0.0);
    u_front_end.add_transmit_echo(2, 0, 0, 30.5, still, pulses, 0.0, 20.0);
    u_front_end.add_transmit_echo(3, 0, 0, 30.5, still, negated, 0.0, 20.0);
    for (longint t = 0; t < 80; t++) begin
      if (u_front_end.signal_at(0, t) != -u_front_end.signal_at(1, t)) exact = 0;
      if (u_front_end.signal_at(2, t) != u_front_end.signal_at(3, t)) same = 0;
    end
    check(exact, "linear echo of the inverted sequence is not the exact negation");
    check(same, "harmonic echo changes with the transmit polarity");

    // the harmonic of one on-sample peaks at b in the middle of the pulse
    u_front_end.clear_echoes();
    u_front_end.add_transmit_echo(0, 0, 0, 12.0, still, single, 0.0, 40.0);
    expect_real(u_front_end.signal_at(0, 12), 40.0, 1e-9, "harmonic peak of one sample");
    expect_real(u_front_end.signal_at(0, 13), 40.0 * $cos(4.0 * pi * freq) * $exp(
                -2.0 / (width * width)), 1e-9, "harmonic one sample late");

    // the harmonic of a sequence peaks at b, seen at 16 sub-sample positions
    begin
      real largest = 0.0;
      for (int q = 0; q < 16; q++) begin
        u_front_end.clear_echoes();
        u_front_end.add_transmit_echo(0, 0, 0, 30.0 + real'(q) / 16.0, still, pulses, 0.0, 20.0);
        for (longint t = 0; t < 80; t++) begin
          real value = u_front_end.signal_at(0, t);
          if (value < 0.0) value = -value;
          if (value > largest) largest = value;
        end
      end
      check(largest <= 20.2 && largest >= 19.6, $sformatf(
            "harmonic peak of the sequence = %0.4f, expected 20", largest));
    end

    // a spread averages the pulses of its paths
    u_front_end.clear_echoes();
    u_front_end.add_transmit_echo(0, 0, 0, 20.0, halves, single, 80.0, 0.0);
    u_front_end.add_echo(1, 0, 0, 19.5, 40.0);
    u_front_end.add_echo(1, 0, 0, 20.5, 40.0);
    for (longint t = 0; t < 40; t++)
      expect_real(u_front_end.signal_at(0, t), u_front_end.signal_at(1, t), 1e-9, $sformatf(
                  "spread echo at %0d", t));
    u_front_end.clear_echoes();

    // path spread of the geometry
    u_front_end.path_spread(400.0, 0.0, 100.0, 0.0, spread);
    check(spread.size() == 1 && spread[0] == 0.0, "spread of a scatterer on the axis");
    u_front_end.path_spread(400.0, 3.0, 0.0, -16.0, spread);
    check(spread.size() == 1, "one path of the centre disc");
    expect_real(spread[0], 2.0 * ($sqrt(9.0 + 216.0 * 216.0) - 216.0), 1e-9,
                "spread of the centre disc");
    u_front_end.path_spread(400.0, 3.0, 100.0, 0.0, spread);
    begin
      real axial = 200.0;
      real centre = $sqrt(100.0 * 100.0 + axial * axial);
      real mean = 0.0;
      real low = spread[0];
      real high = spread[0];
      int  points = int'($sqrt(real'(spread.size())));
      check(points * points == spread.size() && points >= 8, $sformatf(
            "%0d paths of an annulus", spread.size()));
      foreach (spread[m]) begin
        mean += spread[m] / real'(spread.size());
        if (spread[m] < low) low = spread[m];
        if (spread[m] > high) high = spread[m];
      end

      // each leg swings by about rho x / R either way, and its mean is x^2 / 2 R
      expect_real(high, 2.0 * 100.0 * 3.0 / centre, 0.15, "largest path difference");
      expect_real(low, -2.0 * 100.0 * 3.0 / centre, 0.15, "smallest path difference");
      expect_real(mean, 9.0 / centre * (1.0 - 100.0 * 100.0 / (2.0 * centre * centre)), 0.01,
                  "mean path difference");
    end
  endtask

  // ---------------------------------------------------------------------------
  // IQ mode
  // ---------------------------------------------------------------------------
  task automatic iq_mode();
    tb_adc_history history = new(NUM_RINGS, SPC);
    tb_ref_model model = new(NUM_RINGS, SPC, history);
    tb_line line = new();
    longint flat[];
    longint words[];
    logic [AXIS_W-1:0] beats[$];

    // tables from their formula against the generated quarter wave
    for (int u = 0; u <= alb_iq_table_pkg::QUARTER; u++) begin
      int table_value = int'(alb_iq_table_pkg::QUARTER_SINE[u]);
      check(
          model.sin_tab[u] == table_value && model.cos_tab[alb_iq_table_pkg::QUARTER-u] ==
                table_value && model.sin_tab[NCO_STEPS/2-u] == table_value &&
                model.cos_tab[(NCO_STEPS-u)%NCO_STEPS] == model.cos_tab[u],
          $sformatf(
          "NCO tables at u = %0d: sin %0d, cos %0d, generated %0d",
          u,
          model.sin_tab[u],
          model.cos_tab[alb_iq_table_pkg::QUARTER-u],
          table_value
          ));
    end

    // a flat line without rotation keeps its level inside and loses the cut taps at 0
    line.cfg = centre_config(64);
    line.cfg.mode = MODE_IQ;
    line.cfg.decim = DECIM_2;
    flat = new[64];
    foreach (flat[k]) flat[k] = 1000;
    model.demodulate(line.cfg, flat, words);
    expect_value(words.size(), 64, "IQ words of 64 samples by 2");
    expect_value(words[0], 750, "I0 of a flat line");
    expect_value(words[1], 0, "Q0 of a flat line");
    expect_value(words[20], 1000, "I10 of a flat line");
    expect_value(words[21], 0, "Q10 of a flat line");

    // a quarter turn a sample puts sample 1 into Q with its sign turned
    line.cfg.nco = 16'h4000;
    foreach (flat[k]) flat[k] = (k == 1) ? 32768 : 0;
    model.demodulate(line.cfg, flat, words);
    expect_value(words[0], 0, "I0 of sample 1 at a quarter turn");
    expect_value(words[1], (longint'(-32767) * 9856 + 16384) >>> 15,
                 "Q0 of sample 1 at a quarter turn");

    // header and record size
    line.cfg.decim = DECIM_8;
    line.number = 1;
    model.schedule(line, 100);
    model.expected_record(line, beats);
    expect_value(beats.size(), 2 + (18 * 16 + 63) / 64 + 1, "beats of a 64-sample line by 8");
    expect_value(beats[0][31:16], 16, "payload word count by 8");
    expect_value(beats[0][4], 1, "IQ mode bit");
    check(line.admit_cycle > line.firings[0].last_word_cycle - 64 / SPC + 1,
          "IQ admission after the first line word");

    // decimation code 3 is refused in IQ mode only
    line.cfg.decim = DECIM_RSVD;
    expect_value(line.cfg.causes(NUM_RINGS), 1 << 4, "causes of IQ with code 3");
    line.cfg.mode = MODE_RF;
    expect_value(line.cfg.causes(NUM_RINGS), 0, "causes of RF with code 3");
  endtask

  // ---------------------------------------------------------------------------
  // Doppler ensemble
  // ---------------------------------------------------------------------------
  localparam int BASE_LATENCY = (SPC == 4) ? 101 : 172;
  localparam int CODED_EXTRA = (SPC == 4) ? 80 : 144;
  localparam int WORD0_LATENCY = (SPC == 4) ? 97 : 168;

  // rounding by division, kept apart from the model's shifts
  function automatic longint divide_round(longint value, int shift);
    longint scale, sum, quotient;
    if (shift == 0) return value;
    scale    = longint'(1) << shift;
    sum      = value + scale / 2;
    quotient = sum / scale;
    if (sum % scale != 0 && sum < 0) quotient -= 1;
    return quotient;
  endfunction

  function automatic int exponent_of(longint r0);
    for (int s = 0; s < 62; s++) if (divide_round(r0, s) < 131072) return s;
    return -1;
  endfunction

  // wall filter, lag products as y_m conj(y_m-1), gate and exponent
  function automatic void doppler_reference(input longint pairs[][], input int members,
                                            input int wall, input int taps[WALL_TAPS],
                                            input int cells, input int gate,
                                            output longint words[], output longint r0_cell[]);
    words   = new[4 * cells / gate];
    r0_cell = new[cells];
    for (int q = 0; q < cells / gate; q++) begin
      longint r0 = 0;
      longint re = 0;
      longint im = 0;
      int e;
      for (int c = q * gate; c < q * gate + gate; c++) begin
        longint last_i = 0;
        longint last_q = 0;
        r0_cell[c] = 0;
        for (int m = wall; m < members; m++) begin
          longint sum_i = 0;
          longint sum_q = 0;
          longint y_i, y_q;
          for (int j = 0; j <= wall; j++) begin
            sum_i += longint'(taps[j]) * pairs[m-j][2*c];
            sum_q += longint'(taps[j]) * pairs[m-j][2*c+1];
          end
          y_i = divide_round(sum_i, 14);
          y_q = divide_round(sum_q, 14);
          r0_cell[c] += y_i * y_i + y_q * y_q;
          if (m > wall) begin
            re += y_i * last_i + y_q * last_q;
            im += y_q * last_i - y_i * last_q;
          end
          last_i = y_i;
          last_q = y_q;
        end
        r0 += r0_cell[c];
      end
      e = exponent_of(r0);
      words[4*q]   = e;
      words[4*q+1] = divide_round(r0, e);
      words[4*q+2] = divide_round(re, e);
      words[4*q+3] = divide_round(im, e);
    end
  endfunction

  function automatic tb_config doppler_config(int members, int wall, int gate, int decim,
                                              int samples);
    tb_config cfg = centre_config(samples);
    cfg.mode     = MODE_IQ;
    cfg.decim    = decim;
    cfg.doppler  = 1;
    cfg.ensemble = members;
    cfg.wall     = wall;
    cfg.gate     = gate;
    return cfg;
  endfunction

  // the same pairs in every member
  function automatic void still_pairs(int members, int cells, output longint pairs[][]);
    longint first[];
    first = new[2 * cells];
    foreach (first[i]) first[i] = longint'($urandom_range(262143)) - 131072;
    pairs = new[members];
    foreach (pairs[m]) pairs[m] = first;
  endfunction

  function automatic void random_pairs(int members, int cells, int range,
                                       output longint pairs[][]);
    pairs = new[members];
    foreach (pairs[m]) begin
      pairs[m] = new[2 * cells];
      for (int i = 0; i < 2 * cells; i++) pairs[m][i] = longint'($urandom_range(2 * range)) - range;
    end
  endfunction

  task automatic expect_words(longint seen[], longint expected[], string what);
    int wrong = 0;
    if (seen.size() != expected.size()) begin
      check(0, $sformatf("%s: %0d words, expected %0d", what, seen.size(), expected.size()));
      return;
    end
    foreach (seen[i]) begin
      if (seen[i] != expected[i]) begin
        wrong++;
        if (wrong <= 3)
          check(0, $sformatf("%s: word %0d = %0d, expected %0d", what, i, seen[i], expected[i]));
      end
    end
    check(wrong == 0, $sformatf("%s: %0d words differ", what, wrong));
  endtask

  task automatic doppler_arithmetic();
    tb_adc_history history = new(NUM_RINGS, SPC);
    tb_ref_model model = new(NUM_RINGS, SPC, history);
    tb_config cfg;
    longint pairs[][];
    longint words[], expected[], r0_cell[];
    int taps[WALL_TAPS];

    // rounding and exponent by hand
    expect_value(dop_round(5, 0), 5, "rnd(5, 0)");
    expect_value(dop_round(-5, 0), -5, "rnd(-5, 0)");
    expect_value(dop_round(5, 1), 3, "rnd(5, 1)");
    expect_value(dop_round(-5, 1), -2, "rnd(-5, 1)");
    expect_value(dop_round(-6, 2), -1, "rnd(-6, 2)");
    expect_value(dop_round(-7, 2), -2, "rnd(-7, 2)");
    expect_value(dop_exponent(0), 0, "e(0)");
    expect_value(dop_exponent(131071), 0, "e(2^17 - 1)");
    expect_value(dop_exponent(131072), 1, "e(2^17)");
    expect_value(dop_exponent(262142), 1, "e(2^18 - 2)");
    expect_value(dop_exponent(262143), 2, "e(2^18 - 1)");
    for (int n = 1; n <= 34; n++) begin
      longint r0 = (longint'(1) << (17 + n)) - 1;
      expect_value(dop_exponent(r0), n + 1, $sformatf("e(2^%0d - 1)", 17 + n));
      expect_value(dop_round(r0, n + 1), 65536, $sformatf("rnd(2^%0d - 1, e)", 17 + n));
      expect_value(dop_exponent(r0 - (longint'(1) << (n - 1))), n, $sformatf(
                   "e(2^%0d - 1 - 2^%0d)", 17 + n, n - 1));
    end
    for (int i = 0; i < 2000; i++) begin
      longint r0 = {$urandom, $urandom} >> $urandom_range(63, 12);
      expect_value(dop_exponent(r0), exponent_of(r0), $sformatf("e(%0d)", r0));
    end

    // a still target through zero-sum walls leaves nothing
    cfg = doppler_config(8, 1, 0, DECIM_4, 64);
    cfg.wall_tap = '{16384, -16384, 0, 0};
    still_pairs(8, cfg.cells(), pairs);
    model.doppler_words(cfg, pairs, words);
    expect_value(words.size(), 4 * 16, "words of 16 cells");
    foreach (words[i]) expect_value(words[i], 0, $sformatf("still [1, -1] word %0d", i));
    cfg = doppler_config(5, 2, 1, DECIM_4, 64);
    cfg.wall_tap = '{16384, -32768, 16384, 0};
    still_pairs(5, cfg.cells(), pairs);
    model.doppler_words(cfg, pairs, words);
    foreach (words[i]) expect_value(words[i], 0, $sformatf("still [1, -2, 1] word %0d", i));
    cfg = doppler_config(16, 3, 3, DECIM_8, 128);
    cfg.wall_tap = '{16384, -16384, -16384, 16384};
    still_pairs(16, cfg.cells(), pairs);
    model.doppler_words(cfg, pairs, words);
    foreach (model.out_r0[q]) expect_value(model.out_r0[q], 0, $sformatf("still K = 3 R0 %0d", q));

    // K = 0 and one member repeated: R1 = R0 (M - 1) / M and real
    for (int members = 2; members <= 16; members += 7) begin
      cfg = doppler_config(members, 0, 2, DECIM_4, 64);
      cfg.wall_tap = '{16384, 0, 0, 0};
      still_pairs(members, cfg.cells(), pairs);
      model.doppler_words(cfg, pairs, words);
      foreach (model.out_r0[q]) begin
        longint power = 0;
        for (int c = 4 * q; c < 4 * q + 4; c++)
          power += pairs[0][2*c] * pairs[0][2*c] + pairs[0][2*c+1] * pairs[0][2*c+1];
        expect_value(model.out_r0[q], members * power, $sformatf("M %0d R0 %0d", members, q));
        expect_value(model.out_re[q], (members - 1) * power, $sformatf(
                     "M %0d Re R1 %0d", members, q));
        expect_value(model.out_im[q], 0, $sformatf("M %0d Im R1 %0d", members, q));
      end
    end

    // carry of the exponent through the processor, R0 = |x0|^2 + |x1|^2 = 2^(17 + n) - 1
    for (int n = 0; n <= 18; n++) begin
      longint target = (longint'(1) << (17 + n)) - 1;
      longint parts[4];
      bit found = 0;
      for (longint a = isqrt(target); a >= 0 && !found; a--) begin
        longint rest_a = target - a * a;
        if (a > 131071) continue;
        for (longint b = isqrt(rest_a); b >= 0 && !found && rest_a - b * b <= 3 * b * b; b--) begin
          longint rest_b = rest_a - b * b;
          for (longint c = isqrt(rest_b); c >= 0 && !found && rest_b - c * c <= c * c; c--) begin
            longint d = isqrt(rest_b - c * c);
            if (d * d == rest_b - c * c) begin
              parts = '{a, -b, c, d};
              found = 1;
            end
          end
        end
      end
      check(found, $sformatf("four squares of 2^%0d - 1", 17 + n));
      cfg = doppler_config(2, 0, 0, DECIM_4, 64);
      cfg.wall_tap = '{16384, 0, 0, 0};
      random_pairs(2, cfg.cells(), 3, pairs);
      pairs[0][0] = parts[0];
      pairs[0][1] = parts[1];
      pairs[1][0] = parts[2];
      pairs[1][1] = parts[3];
      model.doppler_words(cfg, pairs, words);
      expect_value(model.out_r0[0], target, $sformatf("R0 of the carry case n = %0d", n));
      expect_value(words[0], (n == 0) ? 0 : n + 1, $sformatf("e of the carry case n = %0d", n));
      expect_value(words[1], (n == 0) ? 131071 : 65536, $sformatf(
                   "R0 word of the carry case n = %0d", n));
      expect_value(words[2], divide_round(parts[2] * parts[0] + parts[3] * parts[1], words[0]),
                   $sformatf("Re R1 word of the carry case n = %0d", n));
      expect_value(words[3], divide_round(parts[3] * parts[0] - parts[2] * parts[1], words[0]),
                   $sformatf("Im R1 word of the carry case n = %0d", n));
    end

    // random ensembles against the reference, gate sums and abs(R1) <= R0
    for (int trial = 0; trial < 300; trial++) begin
      int wall = $urandom_range(3);
      int members = $urandom_range(16, wall + 2);
      int gate = $urandom_range(3);
      int decim = $urandom_range(DECIM_8, DECIM_4);
      int range = (trial % 3 == 0) ? 131072 : $urandom_range(4000, 1);
      string what = $sformatf("trial %0d (M %0d K %0d G %0d)", trial, members, wall, 1 << gate);
      cfg = doppler_config(members, wall, gate, decim, 128 + 64 * $urandom_range(2));
      foreach (taps[j]) taps[j] = (j <= wall) ? int'($urandom_range(65535)) - 32768 : 0;
      if (trial % 4 == 1) taps[wall] = -taps[0];
      foreach (taps[j]) cfg.wall_tap[j] = taps[j];
      random_pairs(members, cfg.cells(), range, pairs);
      if (range == 131072)
        foreach (pairs[m, i]) if (pairs[m][i] > 131071) pairs[m][i] = 131071;
      model.doppler_words(cfg, pairs, words);
      doppler_reference(pairs, members, wall, taps, cfg.cells(), 1 << gate, expected, r0_cell);
      expect_words(words, expected, what);
      check(!model.dop_overflow, {what, ": word or y out of range"});
      foreach (r0_cell[c])
        expect_value(model.cell_r0[c], r0_cell[c], $sformatf("%s R0 of cell %0d", what, c));
      foreach (model.out_r0[q]) begin
        real magnitude = $sqrt(real'(model.out_re[q]) * real'(model.out_re[q]) +
                               real'(model.out_im[q]) * real'(model.out_im[q]));
        longint gate_sum = 0;
        for (int c = q << gate; c < (q + 1) << gate; c++) gate_sum += r0_cell[c];
        expect_value(model.out_r0[q], gate_sum, $sformatf("%s gate sum %0d", what, q));
        check(magnitude <= real'(model.out_r0[q]) * (1.0 + 1e-12), $sformatf(
              "%s: abs(R1) %0.1f above R0 %0d in cell %0d", what, magnitude, model.out_r0[q], q));
        check(words[4*q+2] <= words[4*q+1] && -words[4*q+2] <= words[4*q+1] &&
                words[4*q+3] <= words[4*q+1] && -words[4*q+3] <= words[4*q+1], $sformatf(
              "%s: R1 words above R0 word in cell %0d", what, q));
      end
    end

    // largest sums: full-scale pairs alternating against alternating taps
    cfg = doppler_config(16, 3, 3, DECIM_4, 64);
    taps = '{-32768, 32767, -32768, 32767};
    cfg.wall_tap = taps;
    pairs = new[16];
    foreach (pairs[m]) begin
      pairs[m] = new[2 * cfg.cells()];
      for (int i = 0; i < 2 * cfg.cells(); i++) pairs[m][i] = (m % 2 == 0) ? 131071 : -131072;
    end
    model.doppler_words(cfg, pairs, words);
    doppler_reference(pairs, 16, 3, taps, cfg.cells(), 8, expected, r0_cell);
    expect_words(words, expected, "full scale");
    check(!model.dop_overflow, "full scale: word or y out of range");
    check(model.out_r0[0] > (longint'(1) << 47), $sformatf("full-scale R0 %0d", model.out_r0[0]));
    expect_value(model.out_re[0], -model.out_r0[0] * 12 / 13, "full-scale Re R1");
  endtask

  // single-zone centre line, PRI in cycles
  task automatic doppler_times();
    tb_adc_history history = new(NUM_RINGS, SPC);
    tb_ref_model model = new(NUM_RINGS, SPC, history);
    tb_line line = new();
    longint duration, start;

    line.cfg = doppler_config(5, 1, 0, DECIM_4, 256);
    line.cfg.rx_origin[0] = 37;
    line.cfg.dead_time = 9;
    duration = 256 / SPC + 37 / SPC + BASE_LATENCY + 9;
    expect_value(model.member_duration(line.cfg), duration, "member duration of one firing");

    // PRI equal to the duration, then longer: members on the grid
    for (int extra = 0; extra <= 500; extra += 500) begin
      line.cfg.pri = int'(duration) + extra;
      model.schedule(line, 200);
      start = 200 - FIRE_TO_T0;
      check(!line.pri_late && line.late_member == -1, $sformatf("late with PRI %0d", line.cfg.pri));
      expect_value(line.firings.size(), 5, "firings of five members");
      foreach (line.firings[j]) begin
        expect_value(line.firings[j].member, j, $sformatf("member of firing %0d", j));
        check(line.firings[j].member_first, $sformatf("firing %0d opens its member", j));
        expect_value(line.firings[j].t0_cycle, start + j * line.cfg.pri + FIRE_TO_T0, $sformatf(
                     "T0 of member %0d, PRI %0d", j, line.cfg.pri));
        expect_value(line.member_start[j], start + j * line.cfg.pri, $sformatf(
                     "start of member %0d", j));
      end
    end

    // one cycle short: every member after the first waits for its predecessor
    line.cfg.pri = int'(duration) - 1;
    model.schedule(line, 200);
    check(line.pri_late, "late with PRI one short");
    expect_value(line.late_member, 1, "first late member");
    expect_value(line.late_cycle, start + duration, "start of the first late member");
    foreach (line.firings[j]) begin
      expect_value(line.firings[j].t0_cycle, start + j * duration + FIRE_TO_T0, $sformatf(
                   "T0 of late member %0d", j));
      expect_value(line.member_due[j], start + j * (duration - 1), $sformatf(
                   "due cycle of member %0d", j));
    end

    // PRI 0 runs the members back to back
    line.cfg.pri = 0;
    model.schedule(line, 200);
    check(line.pri_late, "late with PRI 0");
    expect_value(line.member_start[4], start + 4 * duration, "start of member 4 with PRI 0");

    // a line without the flag ignores the ensemble fields
    line.cfg.doppler = 0;
    model.schedule(line, 200);
    expect_value(line.firings.size(), 1, "firings of a plain line with M set");
    check(!line.pri_late, "plain line is never late");

    // two zones and a coded pair in each member
    line.cfg = doppler_config(3, 0, 0, DECIM_8, 512);
    line.cfg.zone_mask = 4'b0110;
    line.cfg.start_depth[2] = 200;
    line.cfg.blend_len[2] = 40;
    line.cfg.rx_origin[1] = 11;
    line.cfg.rx_origin[2] = 402;
    line.cfg.coded[2] = 1;
    line.cfg.paired[2] = 1;
    line.cfg.chips[2] = 2;
    line.cfg.chip_len[2] = 3;
    line.cfg.code_a[2][0:1] = '{1, 1};
    line.cfg.code_b[2][0:1] = '{1, -1};
    line.cfg.dead_time = 3;
    duration = (240 / SPC + 11 / SPC + BASE_LATENCY + 3) +
        2 * (512 / SPC + 402 / SPC + BASE_LATENCY + 3 + CODED_EXTRA);
    expect_value(model.member_duration(line.cfg), duration, "member duration of a zone and a pair");
    line.cfg.pri = int'(duration);
    model.schedule(line, 300);
    check(!line.pri_late, "zone and pair members on time");
    expect_value(line.firings.size(), 9, "firings of three members of three");
    for (int m = 0; m < 3; m++) begin
      tb_firing first = line.firings[3*m];
      expect_value(first.t0_cycle, 300 + m * duration, $sformatf("T0 of member %0d", m));
      check(first.member_first && !line.firings[3*m+1].member_first &&
              line.firings[3*m+2].shot_b && line.firings[3*m+2].member == m, $sformatf(
            "firing order of member %0d", m));
      expect_value(line.firings[3*m+1].prev_end, 240, $sformatf("E of zone 1, member %0d", m));
    end
    line.cfg.pri = int'(duration) - 1;
    model.schedule(line, 300);
    check(line.pri_late, "zone and pair members late by one");
    expect_value(line.firings[6].t0_cycle, 300 + 2 * duration, "T0 of late member 2");

    // first payload word after the last pair of gate 0, line done after the last cell
    line.cfg = doppler_config(4, 1, 3, DECIM_8, 256);
    line.cfg.rx_origin[0] = 20;
    line.cfg.pri = 4000;
    model.schedule(line, 100);
    begin
      longint word0 = 100 + 3 * 4000 + 20 / SPC + WORD0_LATENCY;
      expect_value(line.admit_cycle, word0 + (7 * 8 + 31) / SPC + 13 + 24 + 16,
                   "Doppler admission, G 8");
      expect_value(line.done_cycle, word0 + (31 * 8 + 31) / SPC + 13 + ((SPC == 4) ? 44 : 45),
                   "Doppler line done, P + 44 or P + 45");
      line.cfg.gate = 0;
      model.schedule(line, 100);
      expect_value(line.admit_cycle, word0 + 31 / SPC + 13 + 24 + 16, "Doppler admission, G 1");
      line.cfg.doppler = 0;
      model.schedule(line, 100);
      word0 = 100 + 20 / SPC + WORD0_LATENCY;
      expect_value(line.admit_cycle, word0 + 31 / SPC + 13 + 16, "IQ admission by 8");
      expect_value(line.done_cycle, word0 + 256 / SPC - 1 + 34 + 23 / SPC,
                   "IQ line done by 8, L + 34 + floor(23 / SPC)");
    end
  endtask

  // records of a still target in a history that repeats every PRI
  task automatic doppler_records();
    tb_adc_history history = new(NUM_RINGS, SPC);
    tb_ref_model model = new(NUM_RINGS, SPC, history);
    tb_line line = new();
    logic [AXIS_W-1:0] beats[$];
    longint words[];
    longint out[];
    int pri;
    int power_cells = 0;

    line.cfg = doppler_config(4, 1, 1, DECIM_4, 64);
    line.cfg.wall_tap = '{16384, -16384, 0, 0};
    line.cfg.nco = 16'h2A00;
    line.cfg.rx_origin[0] = 6;
    line.cfg.dead_time = 2;
    pri = 3 * int'(model.member_duration(line.cfg));
    line.cfg.pri = pri;
    line.number = 9;
    for (longint c = 0; c < 6000; c++)
      for (int r = 0; r < NUM_RINGS; r++)
        for (int lane = 0; lane < SPC; lane++) begin
          longint phase = (SPC * c + lane) % (SPC * pri);
          history.put(c, r, lane, int'((phase * 37 + (phase * phase) % 101) % 1500) - 750, 0);
        end
    model.schedule(line, 100);
    model.expected_record(line, beats);
    expect_value(beats.size(), 2 + (18 * 32 + 63) / 64 + 1, "beats of 8 output cells");
    expect_value(beats[0][3:0], REC_LINE, "record type");
    expect_value(beats[0][5:4], 2'b11, "IQ and Doppler bits");
    expect_value(beats[0][31:16], 32, "payload word count 4 C / G");
    payload_words(beats, 32, words);
    foreach (words[i]) expect_value(words[i], 0, $sformatf("still record word %0d", i));
    expect_value(beats[$][10], 0, "PRI-late bit of a line on time");
    expect_value(beats[$][63:32], 9, "trailer line number");
    foreach (model.member_iq[m])
      check(model.member_iq[m] == model.member_iq[0], $sformatf("IQ of member %0d", m));

    // two zones and an inverted pair in every member still cancel
    line.cfg.zone_mask = 4'b0011;
    line.cfg.start_depth[1] = 24;
    line.cfg.blend_len[1] = 16;
    line.cfg.inverted[1] = 1;
    line.cfg.coef[1][0][3] = 8192;
    line.cfg.pri = pri;
    check(model.member_duration(line.cfg) <= pri, "three firings fit the PRI");
    model.schedule(line, 100);
    expect_value(line.firings.size(), 12, "firings of four members of three");
    model.expected_record(line, beats);
    payload_words(beats, 32, words);
    foreach (words[i]) expect_value(words[i], 0, $sformatf("still two-zone word %0d", i));
    check(!line.pri_late, "two-zone members on time");
    for (int m = 1; m < 4; m++)
      check(model.member_iq[m] == model.member_iq[0], $sformatf("two-zone IQ of member %0d", m));
    line.cfg.zone_mask = 4'b0001;
    model.schedule(line, 100);

    // K = 0 keeps the target, R1 real and three quarters of R0
    line.cfg.wall = 0;
    line.cfg.wall_tap = '{16384, 0, 0, 0};
    model.expected_record(line, beats);
    payload_words(beats, 32, words);
    for (int q = 0; q < 8; q++) begin
      longint r0 = model.out_r0[q];
      if (r0 > 0) power_cells++;
      check(r0 % 4 == 0 && model.out_re[q] == 3 * r0 / 4 && model.out_im[q] == 0, $sformatf(
            "K = 0 cell %0d: R0 %0d, R1 %0d %0d", q, r0, model.out_re[q], model.out_im[q]));
      expect_value(words[4*q], exponent_of(r0), $sformatf("K = 0 exponent %0d", q));
      expect_value(words[4*q+1], divide_round(r0, int'(words[4*q])), $sformatf("K = 0 R0 word %0d", q));
      expect_value(words[4*q+2], divide_round(3 * r0 / 4, int'(words[4*q])), $sformatf(
                   "K = 0 Re R1 word %0d", q));
    end
    check(power_cells == 8, $sformatf("%0d of 8 cells carry the target", power_cells));

    // overrange in member 1 alone reaches the trailer
    history.put(line.firings[1].t0_cycle + (6 + 40) / SPC, 3, 0, 0, 1);
    model.line_samples(line, out, 0);
    expect_value(model.flag_over, 0, "overrange of member 0");
    model.expected_record(line, beats);
    expect_value(beats[$][7:0], 8'h08, "overrange of member 1 in the trailer");

    // a late ensemble sets bit 10
    line.cfg.pri = int'(model.member_duration(line.cfg)) - 1;
    model.schedule(line, 100);
    model.expected_record(line, beats);
    expect_value(beats[$][10], 1, "PRI-late bit");
    line.dropped = 1;
    model.expected_record(line, beats);
    expect_value(beats.size(), 2, "beats of a Doppler drop record");
    expect_value(beats[0][5:0], 6'h32, "drop type with the IQ and Doppler bits");
    expect_value(beats[0][31:16], 0, "word count of a drop record");
  endtask

  // commit check and register words
  task automatic doppler_registers();
    tb_config cfg = doppler_config(8, 2, 2, DECIM_8, 4096);
    expect_value(cfg.causes(NUM_RINGS), 0, "causes of C = 512, G 4, M 8, K 2");
    cfg.mode = MODE_RF;
    expect_value(cfg.causes(NUM_RINGS), 1 << 8, "causes of an RF Doppler line");
    cfg.mode = MODE_IQ;
    cfg.decim = DECIM_2;
    cfg.samples = 512;
    expect_value(cfg.causes(NUM_RINGS), 1 << 8, "causes of D = 2");
    cfg.decim = DECIM_4;
    cfg.samples = 2064;
    expect_value(cfg.causes(NUM_RINGS), 1 << 8, "causes of C = 516");
    cfg.samples = 2048;
    expect_value(cfg.causes(NUM_RINGS), 0, "causes of C = 512 by 4");
    cfg.samples = 80;
    cfg.decim = DECIM_8;
    expect_value(cfg.causes(NUM_RINGS), 1 << 8, "causes of C = 10, G 4");
    cfg.gate = 1;
    expect_value(cfg.causes(NUM_RINGS), 0, "causes of C = 10, G 2");
    cfg.ensemble = 3;
    expect_value(cfg.causes(NUM_RINGS), 1 << 8, "causes of M = K + 1");
    cfg.ensemble = 4;
    expect_value(cfg.causes(NUM_RINGS), 0, "causes of M = K + 2");
    cfg.ensemble = 17;
    expect_value(cfg.causes(NUM_RINGS), 1 << 8, "causes of M = 17");
    cfg.ensemble = 16;
    cfg.wall = 3;
    expect_value(cfg.causes(NUM_RINGS), 0, "causes of M = 16, K = 3");
    cfg.ensemble = 0;
    expect_value(cfg.causes(NUM_RINGS), 1 << 8, "causes of M = 0");
    cfg.doppler = 0;
    cfg.mode = MODE_RF;
    expect_value(cfg.causes(NUM_RINGS), 0, "Doppler fields ignored without the flag");

    // register words, unused bits dropped, strobes respected
    check(cfg.register_write(alb_reg_pkg::REG_LINE_MODE, 32'hFFFF_FF21), "LINE_MODE is known");
    check(cfg.doppler && cfg.sta && cfg.compound && cfg.bmode && cfg.mode == MODE_IQ &&
            cfg.decim == DECIM_8, "LINE_MODE fields");
    expect_value(cfg.register_value(alb_reg_pkg::REG_LINE_MODE), 32'h0011_1121, "LINE_MODE read");
    void'(cfg.register_write(alb_reg_pkg::REG_DOPPLER_CONFIG, 32'hFFFF_FFFF));
    expect_value(cfg.register_value(alb_reg_pkg::REG_DOPPLER_CONFIG), 32'h331F,
                 "DOPPLER_CONFIG read");
    check(cfg.ensemble == 31 && cfg.gate == 3 && cfg.wall == 3, "DOPPLER_CONFIG fields");
    void'(cfg.register_write(alb_reg_pkg::REG_DOPPLER_CONFIG, 32'h0000_1108, 4'b0010));
    check(cfg.ensemble == 31 && cfg.gate == 1 && cfg.wall == 1, "DOPPLER_CONFIG byte 1");
    void'(cfg.register_write(alb_reg_pkg::REG_DOPPLER_PRI, 32'hFFFF_FFFF));
    expect_value(cfg.pri, 20'hFFFFF, "DOPPLER_PRI");
    void'(cfg.register_write(alb_reg_pkg::REG_DOPPLER_TAP + 12, 32'h1234_8000));
    expect_value(cfg.wall_tap[3], -32768, "DOPPLER_TAP[3]");
    expect_value(cfg.register_value(alb_reg_pkg::REG_DOPPLER_TAP + 12), 32'h8000,
                 "DOPPLER_TAP[3] read");
    check(!cfg.register_write(alb_reg_pkg::REG_LINE_NCO, 0), "LINE_NCO is not a Doppler register");
    cfg.reset();
    check(!cfg.doppler && cfg.ensemble == 0 && cfg.pri == 0 && cfg.wall_tap[0] == 0,
          "Doppler reset values");
  endtask

  // ---------------------------------------------------------------------------
  // Compound line
  // ---------------------------------------------------------------------------
  function automatic tb_config compound_config(int looks, int shift, int decim, int samples);
    tb_config cfg = centre_config(samples);
    cfg.mode           = MODE_IQ;
    cfg.decim          = decim;
    cfg.compound       = 1;
    cfg.ensemble       = looks;
    cfg.window_start   = 0;
    cfg.window_end     = cfg.cells();
    cfg.compound_shift = shift;
    return cfg;
  endfunction

  // pairs at the corners of the range
  longint big_pairs[5][2] = '{
      '{131071, -131072},
      '{-131072, -131072},
      '{0, 1},
      '{-1, 0},
      '{12345, -54321}
  };

  // Angle of P against atan2, in units of 2 pi / 65,536. The steps round the
  // table and the final angle, so theta strays just past one unit (1.16 units
  // at most over six million random estimates of a separate model of the
  // steps). The hand-worked values of compound_arithmetic check the steps bit
  // for bit.
  function automatic bit angle_near(int seen, longint re, longint im);
    real pi = 3.14159265358979323846;
    real ideal = $atan2(real'(im), real'(re)) * 65536.0 / (2.0 * pi);
    real error;
    if (ideal < 0.0) ideal += 65536.0;
    error = real'(seen) - ideal;
    if (error > 32768.0) error -= 65536.0;
    if (error < -32768.0) error += 65536.0;
    return error <= 1.5 && error >= -1.5;
  endfunction

  task automatic compound_arithmetic();
    real pi = 3.14159265358979323846;
    longint big = longint'(1) << 45;
    longint wc, ws, i_rot, q_rot;

    // axes and diagonals
    expect_value(compound_angle(0, 0), 0, "theta of P = 0");
    expect_value(compound_angle(5, 0), 0, "theta of P = 5");
    expect_value(compound_angle(big, 0), 0, "theta of P = 2^45");
    expect_value(compound_angle(-5, 0), 32768, "theta of P = -5");
    expect_value(compound_angle(-big, 0), 32768, "theta of P = -2^45");
    expect_value(compound_angle(0, 1), 16384, "theta of P = j");
    expect_value(compound_angle(0, 1000), 16384, "theta of P = 1000 j");
    expect_value(compound_angle(0, -1000), 49152, "theta of P = -1000 j");
    expect_value(compound_angle(777, 777), 8192, "theta of P = 777 (1 + j)");
    expect_value(compound_angle(-777, 777), 24576, "theta of P = 777 (-1 + j)");
    expect_value(compound_angle(-big, -big), 40960, "theta of P = 2^45 (-1 - j)");
    expect_value(compound_angle(big, -big), 57344, "theta of P = 2^45 (1 - j)");
    expect_value(compound_angle(3, 4), 9672, "theta of P = 3 + 4 j");

    // random estimates of every size against atan2
    for (int trial = 0; trial < 2000; trial++) begin
      int length = $urandom_range(45, 1);
      longint re = longint'($urandom) * longint'($urandom) % (longint'(1) << length);
      longint im = longint'($urandom) * longint'($urandom) % (longint'(1) << length);
      int seen;
      if ($urandom_range(1)) re = -re;
      if ($urandom_range(1)) im = -im;
      seen = compound_angle(re, im);
      if (re == 0 && im == 0) continue;
      check(angle_near(seen, re, im), $sformatf("theta of P = (%0d, %0d) is %0d", re, im, seen));
    end

    // phasors on the quadrants and between them
    compound_phasor(0, wc, ws);
    check(wc == 65536 && ws == 0, $sformatf("w(0) = (%0d, %0d)", wc, ws));
    compound_phasor(16384, wc, ws);
    check(wc == 0 && ws == -65536, $sformatf("w(16384) = (%0d, %0d)", wc, ws));
    compound_phasor(32768, wc, ws);
    check(wc == -65536 && ws == 0, $sformatf("w(32768) = (%0d, %0d)", wc, ws));
    compound_phasor(49152, wc, ws);
    check(wc == 0 && ws == 65536, $sformatf("w(49152) = (%0d, %0d)", wc, ws));
    for (int theta = 1; theta < 65536; theta += 97) begin
      real angle = 2.0 * pi * real'(theta) / 65536.0;
      real ideal_c = 65536.0 * $cos(angle);
      real ideal_s = -65536.0 * $sin(angle);
      compound_phasor(theta, wc, ws);
      check(real'(wc) - ideal_c <= 4.0 && ideal_c - real'(wc) <= 4.0 &&
              real'(ws) - ideal_s <= 4.0 && ideal_s - real'(ws) <= 4.0 &&
              wc <= 65540 && wc >= -65540 && ws <= 65540 && ws >= -65540,
            $sformatf("w(%0d) = (%0d, %0d), exp(-j angle) (%0.1f, %0.1f)", theta, wc, ws, ideal_c,
                      ideal_s));
    end

    // w0 multiplies by four exactly, a quarter turn swaps the parts
    foreach (big_pairs[k]) begin
      compound_rotate(big_pairs[k][0], big_pairs[k][1], 65536, 0, i_rot, q_rot);
      check(i_rot == 4 * big_pairs[k][0] && q_rot == 4 * big_pairs[k][1], $sformatf(
            "rot((%0d, %0d), w0) = (%0d, %0d)", big_pairs[k][0], big_pairs[k][1], i_rot, q_rot));
      compound_rotate(big_pairs[k][0], big_pairs[k][1], 0, -65536, i_rot, q_rot);
      check(i_rot == 4 * big_pairs[k][1] && q_rot == -4 * big_pairs[k][0], $sformatf(
            "rot((%0d, %0d), -j) = (%0d, %0d)", big_pairs[k][0], big_pairs[k][1], i_rot, q_rot));
    end
    compound_rotate(1, 0, 46340, -46342, i_rot, q_rot);
    expect_value(i_rot, 3, "I of rot((1, 0), w(8192))");
    expect_value(q_rot, -3, "Q of rot((1, 0), w(8192))");
  endtask

  // A still target with M = 2^h gives look 0 back, with the rotation on or off
  task automatic compound_still();
    tb_adc_history history = new(NUM_RINGS, SPC);
    tb_ref_model model = new(NUM_RINGS, SPC, history);
    for (int shift = 1; shift <= 4; shift++) begin
      tb_config cfg = compound_config(1 << shift, shift, DECIM_4, 256);
      longint pairs[][];
      longint words[];
      still_pairs(1 << shift, 64, pairs);
      pairs[0][0] = -131072;
      pairs[0][1] = -131072;
      foreach (pairs[m]) pairs[m] = pairs[0];
      for (int off = 0; off < 2; off++) begin
        cfg.rotate_off = off;
        model.compound_words(cfg, pairs, words);
        expect_value(words.size(), 128 + (1 << shift) - 1, $sformatf("words of M = %0d", 1 << shift));
        for (int i = 0; i < 128; i++)
          expect_value(words[i], pairs[0][i], $sformatf("M = %0d, rotation off %0d, word %0d",
                                                        1 << shift, off, i));
        for (int m = 1; m < (1 << shift); m++)
          expect_value(words[128+m-1], 0, $sformatf("Theta %0d of a still target", m));
        check(!model.flush_sat, "still target saturates");
      end
    end
  endtask

  // Looks turned by a known step: Theta follows, the rotation undoes it and
  // ROTATE_OFF keeps the phase words while it sums plainly
  task automatic compound_turns();
    tb_adc_history history = new(NUM_RINGS, SPC);
    tb_ref_model model = new(NUM_RINGS, SPC, history);
    tb_config cfg = compound_config(4, 2, DECIM_8, 64);
    longint pairs[][];
    longint words[];
    longint wc, ws;
    pairs = new[4];
    pairs[0] = new[16];
    for (int c = 0; c < 8; c++) begin
      pairs[0][2*c]   = 1000 * (c + 1);
      pairs[0][2*c+1] = -300 * c;
    end

    // a quarter turn a look, positive: x_m = j^m x_0
    for (int m = 1; m < 4; m++) begin
      pairs[m] = new[16];
      for (int c = 0; c < 8; c++) begin
        pairs[m][2*c]   = -pairs[m-1][2*c+1];
        pairs[m][2*c+1] = pairs[m-1][2*c];
      end
    end
    model.compound_words(cfg, pairs, words);
    for (int m = 1; m < 4; m++) begin
      expect_value(model.look_angle[m], 16384, $sformatf("theta %0d of a quarter turn", m));
      expect_value(words[16+m-1], (16384 * m) % 65536, $sformatf("Theta %0d of quarter turns", m));
    end
    for (int i = 0; i < 16; i++)
      expect_value(words[i], pairs[0][i], $sformatf("quarter turns undone, word %0d", i));

    // the same looks summed without rotation cancel, but keep their phase words
    cfg.rotate_off = 1;
    model.compound_words(cfg, pairs, words);
    for (int i = 0; i < 16; i++) expect_value(words[i], 0, $sformatf("plain sum of j^m, word %0d", i));
    for (int m = 1; m < 4; m++)
      expect_value(words[16+m-1], (16384 * m) % 65536, $sformatf("Theta %0d, rotation off", m));

    // a window without echo gives P = 0 and no rotation
    cfg.rotate_off = 0;
    for (int m = 0; m < 4; m++) begin
      pairs[m][12] = 0;
      pairs[m][13] = 0;
    end
    cfg.window_start = 6;
    cfg.window_end = 7;
    model.compound_words(cfg, pairs, words);
    for (int m = 1; m < 4; m++) begin
      check(model.estimate_re[m] == 0 && model.estimate_im[m] == 0, "P of an empty window");
      expect_value(words[16+m-1], 0, $sformatf("Theta %0d of an empty window", m));
    end

    // one cell of the window alone steers the estimate
    cfg.window_start = 2;
    cfg.window_end = 3;
    model.compound_words(cfg, pairs, words);
    expect_value(model.estimate_re[1], 0, "Re P of cell 2");
    expect_value(model.estimate_im[1], 3000 * 3000 + 600 * 600, "Im P of cell 2");

    // h = 0 with four full-scale looks in phase saturates, h = 5 does not
    foreach (pairs[m])
      for (int i = 0; i < 16; i++) pairs[m][i] = -131072;
    cfg.window_start = 0;
    cfg.window_end = 8;
    cfg.compound_shift = 0;
    model.compound_words(cfg, pairs, words);
    check(model.flush_sat && words[0] == -131072 && words[1] == -131072, $sformatf(
          "h = 0, four looks at -2^17: words (%0d, %0d), flag %0b", words[0], words[1],
          model.flush_sat));
    cfg.compound_shift = 5;
    model.compound_words(cfg, pairs, words);
    check(!model.flush_sat && words[0] == -16384 && words[1] == -16384, $sformatf(
          "h = 5, four looks at -2^17: words (%0d, %0d), flag %0b", words[0], words[1],
          model.flush_sat));
  endtask

  // DR-50 worked by hand: cell 0 alone turns by pi / 4 from look 0 to look 1,
  // so Theta is 8,192 from look 1 on, and every other pair sits at -2^17 in
  // both parts. Each later look then rotates to (-741,456, 16), and the 16
  // looks sum to (-11,646,128, -524,048), inside 25 bits.
  task automatic compound_full_scale();
    tb_adc_history history = new(NUM_RINGS, SPC);
    tb_ref_model model = new(NUM_RINGS, SPC, history);
    tb_config cfg = compound_config(16, 5, DECIM_8, 64);
    longint pairs[][];
    longint words[];
    cfg.window_end = 1;
    pairs = new[16];
    foreach (pairs[m]) begin
      pairs[m] = new[16];
      foreach (pairs[m][i]) pairs[m][i] = -131072;
      pairs[m][0] = (m == 0) ? 100000 : 70711;
      pairs[m][1] = (m == 0) ? 0 : 70711;
    end
    model.compound_words(cfg, pairs, words);
    expect_value(words[16], 8192, "Theta 1 of a pi / 4 step");
    expect_value(words[30], 8192, "Theta 15 of a pi / 4 step");
    expect_value(model.sum_i[1], -11646128, "S_I of a full-scale cell");
    expect_value(model.sum_q[1], -524048, "S_Q of a full-scale cell");
    check(!model.sum_overflow && !model.flush_sat, "16 full-scale looks at h = 5 overflow");
    expect_value(words[2], -90985, "I of a full-scale cell, h = 5");
    expect_value(words[3], -4094, "Q of a full-scale cell, h = 5");
    expect_value(words[0], 50000, "I of the window cell, h = 5");
    expect_value(words[1], -1, "Q of the window cell, h = 5");
    cfg.compound_shift = 4;
    model.compound_words(cfg, pairs, words);
    check(model.flush_sat && words[2] == -131072 && words[3] == -8188, $sformatf(
          "full-scale cell at h = 4: (%0d, %0d), flag %0b", words[2], words[3], model.flush_sat));
  endtask

  // schedule, header, trailer and drop record of a compound line
  task automatic compound_records();
    tb_adc_history history = new(NUM_RINGS, SPC);
    tb_ref_model model = new(NUM_RINGS, SPC, history);
    tb_line line = new();
    logic [AXIS_W-1:0] beats[$];
    longint words[];
    longint plain[];
    int pri;

    // a history that repeats every PRI gives a still target
    line.cfg = compound_config(4, 2, DECIM_4, 64);
    line.cfg.nco = 16'h2A00;
    line.cfg.rx_origin[0] = 6;
    line.cfg.dead_time = 2;
    pri = 2 * int'(model.member_duration(line.cfg));
    line.cfg.pri = pri;
    line.cfg.window_start = 3;
    line.cfg.window_end = 11;
    line.number = 12;
    line.position = -5;
    for (longint c = 0; c < 6000; c++)
      for (int r = 0; r < NUM_RINGS; r++)
        for (int lane = 0; lane < SPC; lane++) begin
          longint phase = (SPC * c + lane) % (SPC * pri);
          history.put(c, r, lane, int'((phase * 37 + (phase * phase) % 101) % 1500) - 750, 0);
        end
    model.schedule(line, 100);
    expect_value(line.firings.size(), 4, "firings of four looks");
    foreach (line.firings[j])
      expect_value(line.firings[j].t0_cycle, 100 + j * pri, $sformatf("T0 of look %0d", j));
    begin
      longint last_pair = 100 + 3 * pri + 6 / SPC + WORD0_LATENCY + (15 * 4 + 15) / SPC + 13;
      expect_value(line.admit_cycle, last_pair + 80, "compound admission, P + 80");
      expect_value(line.done_cycle, last_pair + 83 + 16 + 2, "compound line done, M = 4");
      line.cfg.ensemble = 3;
      model.schedule(line, 100);
      expect_value(line.done_cycle, 100 + 2 * pri + 6 / SPC + WORD0_LATENCY + (15 * 4 + 15) / SPC +
                   13 + 83 + 16 + 1, "compound line done, M = 3");
      line.cfg.ensemble = 4;
      model.schedule(line, 100);
    end
    model.expected_record(line, beats);
    expect_value(beats.size(), 2 + (18 * 35 + 63) / 64 + 1, "beats of 16 cells and 3 phases");
    expect_value(beats[0][3:0], REC_LINE, "compound record type");
    expect_value(beats[0][7:4], 4'b1001, "IQ and compound bits, no Doppler or STA");
    expect_value(beats[0][31:16], 35, "payload word count 2 C + M - 1");
    expect_value(beats[1][23:0], 24'hFFFFFB, "position");
    expect_value(beats[1][31:24], 4, "M in beat 1");
    expect_value(beats[$][10], 0, "PRI-late bit of looks on time");
    expect_value(beats[$][63:32], 12, "trailer line number");
    payload_words(beats, 35, words);

    // look 0 alone, as a plain IQ line, is the output of a still target
    begin
      tb_line single = new();
      single.cfg = line.cfg.copy();
      single.cfg.compound = 0;
      single.number = 12;
      model.schedule(single, 100);
      model.expected_record(single, beats);
      payload_words(beats, 32, plain);
      for (int i = 0; i < 32; i++)
        expect_value(words[i], plain[i], $sformatf("still compound word %0d against look 0", i));
      for (int i = 32; i < 35; i++) expect_value(words[i], 0, $sformatf("still phase word %0d", i));
    end

    // overrange in look 2 alone reaches the trailer
    model.schedule(line, 100);
    history.put(line.firings[2].t0_cycle + (6 + 40) / SPC, 1, 0, 0, 1);
    model.expected_record(line, beats);
    expect_value(beats[$][7:0], 8'h02, "overrange of look 2 in the trailer");

    // a late look sets bit 10, a drop record keeps M
    line.cfg.pri = int'(model.member_duration(line.cfg)) - 1;
    model.schedule(line, 100);
    check(line.pri_late && line.late_member == 1, "looks late with the PRI one short");
    model.expected_record(line, beats);
    expect_value(beats[$][10], 1, "PRI-late bit of a late look");
    line.dropped = 1;
    model.expected_record(line, beats);
    expect_value(beats.size(), 2, "beats of a compound drop record");
    expect_value(beats[0][7:0], 8'h92, "drop type with the IQ and compound bits");
    expect_value(beats[0][31:16], 0, "word count of a compound drop record");
    expect_value(beats[1][31:24], 4, "M in the drop record");
  endtask

  // commit check and the COMPOUND word
  task automatic compound_registers();
    tb_config cfg = compound_config(8, 3, DECIM_4, 512);
    expect_value(cfg.causes(NUM_RINGS), 0, "causes of a legal compound line");
    cfg.mode = MODE_RF;
    expect_value(cfg.causes(NUM_RINGS), 1 << 10, "causes of an RF compound line");
    cfg.mode = MODE_IQ;
    cfg.decim = DECIM_2;
    expect_value(cfg.causes(NUM_RINGS), 1 << 10, "causes of D = 2");
    cfg.decim = DECIM_RSVD;
    cfg.window_end = 1000;
    expect_value(cfg.causes(NUM_RINGS), 1 << 4, "causes of code 3, W1 unchecked");
    cfg.decim = DECIM_8;
    cfg.window_end = 64;
    expect_value(cfg.causes(NUM_RINGS), 0, "causes of W1 = C by 8");
    cfg.window_end = 65;
    expect_value(cfg.causes(NUM_RINGS), 1 << 10, "causes of W1 = C + 1");
    cfg.window_start = 64;
    cfg.window_end = 64;
    expect_value(cfg.causes(NUM_RINGS), 1 << 10, "causes of W1 = W0");
    cfg.window_start = 63;
    expect_value(cfg.causes(NUM_RINGS), 0, "causes of a one-cell window");
    cfg.ensemble = 1;
    expect_value(cfg.causes(NUM_RINGS), 1 << 10, "causes of M = 1");
    cfg.ensemble = 17;
    expect_value(cfg.causes(NUM_RINGS), 1 << 10, "causes of M = 17");
    cfg.ensemble = 16;
    cfg.compound_shift = 6;
    expect_value(cfg.causes(NUM_RINGS), 1 << 10, "causes of h = 6");
    cfg.compound_shift = 5;
    expect_value(cfg.causes(NUM_RINGS), 0, "causes of h = 5, M = 16");
    cfg.doppler = 1;
    cfg.gate = 0;
    cfg.wall = 0;
    expect_value(cfg.causes(NUM_RINGS), 1 << 10, "causes of DOPPLER with COMPOUND");
    cfg.doppler = 0;
    cfg.sta = 1;
    cfg.sta_mask = 1;
    expect_value(cfg.causes(NUM_RINGS), 1 << 10, "causes of STA with COMPOUND");
    cfg.sta = 0;
    cfg.compound = 0;
    cfg.mode = MODE_RF;
    cfg.ensemble = 0;
    expect_value(cfg.causes(NUM_RINGS), 0, "compound fields ignored without the flag");

    // register words, unused bits dropped, strobes respected
    check(cfg.register_write(alb_reg_pkg::REG_COMPOUND, 32'hFFFF_FFFF), "COMPOUND is known");
    expect_value(cfg.register_value(alb_reg_pkg::REG_COMPOUND), 32'hF7FF_03FF, "COMPOUND read");
    check(cfg.window_start == 1023 && cfg.window_end == 2047 && cfg.compound_shift == 7 &&
            cfg.rotate_off, "COMPOUND fields");
    void'(cfg.register_write(alb_reg_pkg::REG_COMPOUND, 32'h2005_0011, 4'b0101));
    check(cfg.window_start == 785 && cfg.window_end == 1797 && cfg.compound_shift == 7,
          $sformatf("COMPOUND bytes 0 and 2: W0 %0d, W1 %0d", cfg.window_start, cfg.window_end));
    void'(cfg.register_write(alb_reg_pkg::REG_LINE_MODE, 32'h0001_0011));
    check(cfg.compound && cfg.mode == MODE_IQ && !cfg.doppler && !cfg.sta, "LINE_MODE bit 16");
    expect_value(cfg.register_value(alb_reg_pkg::REG_LINE_MODE), 32'h0001_0011, "LINE_MODE read");
    cfg.reset();
    check(!cfg.compound && cfg.window_start == 0 && cfg.window_end == 0 &&
            cfg.compound_shift == 0 && !cfg.rotate_off, "compound reset values");
  endtask

  // ---------------------------------------------------------------------------
  // B-mode detector
  // ---------------------------------------------------------------------------
  // logarithm table as printed in the specification
  localparam int PRINTED_LOG[GAIN_POINTS] = '{
      0, 45, 90, 132, 174, 214, 254, 292, 330, 366, 402, 436, 470, 504, 536, 568, 599,
      629, 659, 689, 717, 745, 773, 800, 827, 853, 879, 904, 929, 953, 977, 1001, 1024
  };

  function automatic tb_config bmode_config(int slope, int floor_level, int flat_gain);
    tb_config cfg = new(NUM_RINGS);
    cfg.mode        = MODE_IQ;
    cfg.bmode       = 1;
    cfg.bmode_slope = slope;
    cfg.bmode_floor = floor_level;
    foreach (cfg.gain[j]) cfg.gain[j] = flat_gain;
    return cfg;
  endfunction

  function automatic real log_units(longint p);
    return 1024.0 * $ln(real'(p)) / $ln(2.0);
  endfunction

  // lambda against round(1024 log2 p) and the real value
  function automatic void near_log(longint p, ref int misses, ref real worst);
    real exact = log_units(p);
    longint rounded = longint'($floor(exact + 0.5));
    longint lambda = bmode_lambda(p);
    real error = (real'(lambda) > exact) ? real'(lambda) - exact : exact - real'(lambda);
    if (lambda - rounded > 1 || rounded - lambda > 1 || error > 1.11) begin
      misses++;
      if (misses <= 4)
        check(0, $sformatf("lambda(%0d) = %0d, 1024 log2 p = %0.3f", p, lambda, exact));
    end
    if (error > worst) worst = error;
  endfunction

  task automatic bmode_logarithm();
    int misses = 0;
    real worst = 0.0;

    // table from its definition against the printed one
    for (int i = 0; i < GAIN_POINTS; i++)
      expect_value(bmode_log_table(i), PRINTED_LOG[i], $sformatf("T[%0d]", i));

    // e = 0 and 1, s = 16 for p = 3, and the top of the range
    expect_value(bmode_lambda(1), 0, "lambda(1)");
    expect_value(bmode_lambda(2), 1024, "lambda(2)");
    expect_value(bmode_lambda(3), 1024 + 599, "lambda(3), s 16, t 0");
    expect_value(bmode_lambda(25), 4096 + 659, "lambda(25), s 18, t 0");
    expect_value(bmode_lambda(longint'(1) << 35), 35840, "lambda(2^35)");
    expect_value(bmode_lambda((longint'(1) << 35) - 1), 35840, "lambda(2^35 - 1), s 31, t 1023");

    // Segment boundary at e = 10: 1535 has s 15 and t 992, 1536 starts
    // segment 16, and 1537 has t 32.
    expect_value(bmode_lambda(1535), 10240 + 568 + ((31 * 992 + 512) >> 10), "lambda(1535)");
    expect_value(bmode_lambda(1536), 10240 + 599, "lambda(1536)");
    expect_value(bmode_lambda(1537), 10240 + 599 + ((30 * 32 + 512) >> 10), "lambda(1537)");

    // at e = 20 the bits below t are dropped, so both sides give T[16]
    expect_value(bmode_lambda(1572863), 20480 + 568 + ((31 * 1023 + 512) >> 10),
                 "lambda(1.5 2^20 - 1)");
    expect_value(bmode_lambda(1572865), 20480 + 599, "lambda(1.5 2^20 + 1)");
    expect_value(bmode_lambda(64'd12345678901), 34328, "lambda(12345678901)");

    // every power of two exactly, its neighbours within a unit
    for (int e = 0; e <= 35; e++) begin
      longint p = longint'(1) << e;
      expect_value(bmode_lambda(p), 1024 * e, $sformatf("lambda(2^%0d)", e));
      near_log(p + 1, misses, worst);
      if (e > 0) near_log(p - 1, misses, worst);
    end

    // a random mantissa under every exponent
    for (int n = 0; n < 200000; n++) begin
      int e = $urandom_range(35);
      longint mantissa = {$urandom, $urandom};
      longint p = (longint'(1) << e) | (mantissa & ((longint'(1) << e) - 1));
      near_log(p, misses, worst);
    end
    for (longint p = 1; p <= 5000; p++) near_log(p, misses, worst);
    expect_value(misses, 0, "lambda off round(1024 log2 p) by more than one unit");
    $display("tb_model_selftest: lambda within %0.3f units of 1024 log2 p", worst);
  endtask

  task automatic bmode_bytes();
    tb_config cfg = bmode_config(818, 0, 0);

    // p = 25 gives lambda 4755, and 818 x 4755 + 2^15 >> 16 = 59
    expect_value(bmode_byte(3, 4, 0, cfg), 59, "byte of (3, 4)");
    expect_value(bmode_byte(-4, 3, 2, cfg), 59, "byte of (-4, 3)");

    // p = 0 is byte 0 whatever the settings
    cfg = bmode_config(4095, 0, 32767);
    expect_value(bmode_byte(0, 0, 0, cfg), 0, "byte of p = 0");
    expect_value(bmode_level(0, 0, 100, cfg), 0, "level of p = 0");

    // gain at r = 0, r = 64 and r = 127 with g_2 = 1000 and g_3 = -3000
    cfg = bmode_config(0, 0, 0);
    cfg.gain[2] = 1000;
    cfg.gain[3] = -3000;
    expect_value(bmode_gain(256, cfg), 1000, "G at r = 0");
    expect_value(bmode_gain(320, cfg), 1000 - 2000, "G at r = 64");
    expect_value(bmode_gain(383, cfg), 1000 - 3969, "G at r = 127, -3968.25 floored");
    expect_value(bmode_gain(384, cfg), -3000, "G at j = 3, r = 0");

    // a step of -1 rounds to 0 up to r = 64 and to -1 from r = 65
    cfg.gain[5] = 0;
    cfg.gain[6] = -1;
    expect_value(bmode_gain(704, cfg), 0, "G of a step of -1 at r = 64");
    expect_value(bmode_gain(705, cfg), -1, "G of a step of -1 at r = 65");
    expect_value(bmode_gain(767, cfg), -1, "G of a step of -1 at r = 127");

    // the last pair of a line uses g_32: 100 - 28100 x 126 / 128
    cfg.gain[31] = 100;
    cfg.gain[32] = -28000;
    expect_value(bmode_gain(3968, cfg), 100, "G at j = 31, r = 0");
    expect_value(bmode_gain(4094, cfg), 100 - 27661, "G at j = 31, r = 126");

    // A = 0 maps everything to 0
    cfg = bmode_config(0, 0, 32767);
    expect_value(bmode_byte(-131072, -131072, 0, cfg), 0, "byte at A = 0");

    // A = 4095, F = 0: p = 2^35 with G = 0 gives 2239, clamped
    cfg = bmode_config(4095, 0, 0);
    expect_value(bmode_level(-131072, -131072, 0, cfg), 2239, "level of 2^35 at A = 4095");
    expect_value(bmode_byte(-131072, -131072, 0, cfg), 255, "byte of 2^35 at A = 4095");

    // p = 1 gives v = G - F, so the clamp edges are set by the table alone
    cfg = bmode_config(4095, 0, 4088);
    expect_value(bmode_level(1, 0, 0, cfg), 255, "level of v = 4088");
    cfg = bmode_config(4095, 0, 4089);
    expect_value(bmode_level(1, 0, 0, cfg), 256, "level of v = 4089");
    expect_value(bmode_byte(1, 0, 0, cfg), 255, "byte of v = 4089, clamped at 255");
    cfg = bmode_config(4095, 8, 0);
    expect_value(bmode_level(0, -1, 0, cfg), 0, "level of v = -8");
    cfg = bmode_config(4095, 9, 0);
    expect_value(bmode_level(0, -1, 0, cfg), -1, "level of v = -9");
    expect_value(bmode_byte(0, -1, 0, cfg), 0, "byte of v = -9, clamped at 0");

    // F = 65535: 35840 - 65535 is clamped at 0, with G = 32767 it is 3072
    cfg = bmode_config(4095, 65535, 0);
    expect_value(bmode_level(-131072, -131072, 0, cfg), -1855, "level at F = 65535");
    expect_value(bmode_byte(-131072, -131072, 0, cfg), 0, "byte at F = 65535");
    cfg = bmode_config(4095, 65535, 32767);
    expect_value(bmode_byte(-131072, -131072, 0, cfg), 192, "byte of v = 3072 at A = 4095");

    // ends of v: -98303 and 68607
    cfg = bmode_config(4095, 65535, -32768);
    expect_value(bmode_level(1, 0, 0, cfg), -6142, "level of v = -98303");
    cfg = bmode_config(4095, 0, 32767);
    expect_value(bmode_level(-131072, -131072, 4095, cfg), 4287, "level of v = 68607");

    // p = 5,000,000 (lambda 22788) at depth 1000: j 7, r 104, G = -241 + 30,
    // v = 12577 and 818 v + 2^15 >> 16 = 157
    cfg = bmode_config(818, 10000, 0);
    foreach (cfg.gain[j]) cfg.gain[j] = 37 * j - 500;
    expect_value(bmode_lambda(5000000), 22788, "lambda(5,000,000)");
    expect_value(bmode_gain(1000, cfg), -211, "G at depth 1000");
    expect_value(bmode_byte(1000, -2000, 1000, cfg), 157, "byte of (1000, -2000) at depth 1000");
  endtask

  // bytes of pairs and phase words, and their record
  task automatic bmode_records();
    tb_adc_history history = new(NUM_RINGS, SPC);
    tb_ref_model model = new(NUM_RINGS, SPC, history);
    tb_line line = new();
    tb_line plain = new();
    logic [AXIS_W-1:0] beats[$];
    logic [AXIS_W-1:0] plain_beats[$];
    longint words[];
    int bytes[];
    longint done_cycle, admit_cycle;

    // compound words: phase words 0xABCD and 0x0102 follow the pairs low byte first
    line.cfg = compound_config(3, 1, DECIM_4, 64);
    line.cfg.bmode = 1;
    line.cfg.bmode_slope = 4095;
    line.cfg.gain[0] = 4088;
    words = new[2 * 16 + 2];
    foreach (words[i]) words[i] = 0;
    words[2] = 1;
    words[5] = -1;
    words[6] = -131072;
    words[7] = -131072;
    words[32] = 'hABCD;
    words[33] = 'h0102;
    model.bmode_bytes(line.cfg, words, bytes);
    expect_value(bytes.size(), 16 + 4, "bytes of 16 cells and M = 3");
    expect_value(bytes[0], 0, "byte of a zero pair");
    expect_value(bytes[1], 247, "byte of (1, 0) at depth 4, v = 4088 - 128");
    expect_value(bytes[2], 240, "byte of (0, -1) at depth 8, v = 4088 - 255");
    expect_value(bytes[3], 255, "byte of 2^35 at depth 12");
    expect_value(bytes[16], 'hCD, "Theta 1 low byte");
    expect_value(bytes[17], 'hAB, "Theta 1 high byte");
    expect_value(bytes[18], 'h02, "Theta 2 low byte");
    expect_value(bytes[19], 'h01, "Theta 2 high byte");
    check(model.bmode_zero_power && !model.bmode_clamp_low && model.bmode_clamp_high,
          "zero power and a clamp at 255 seen");
    expect_value(model.bmode_segments, 1, "gain segments of 16 cells by 4");

    // an IQ line of 200 samples by 2: 100 bytes, 13 beats, the last padded
    for (longint c = 0; c < 3000; c++)
      for (int r = 0; r < NUM_RINGS; r++)
        for (int lane = 0; lane < SPC; lane++)
          history.put(c, r, lane, int'(((SPC * c + lane) * 97 + r * 13) % 1901) - 950, 0);
    plain.cfg = centre_config(200);
    plain.cfg.mode = MODE_IQ;
    plain.cfg.nco = 16'h1C00;
    plain.number = 9;
    plain.position = 77;
    plain.timestamp = 1234;
    line.cfg = plain.cfg.copy();
    line.cfg.bmode = 1;
    line.cfg.bmode_slope = 600;
    line.cfg.bmode_floor = 5000;
    foreach (line.cfg.gain[j]) line.cfg.gain[j] = 300 * j - 2000;
    line.number = 9;
    line.position = 77;
    line.timestamp = 1234;
    model.schedule(plain, 100);
    model.schedule(line, 100);
    expect_value(line.done_cycle, plain.done_cycle, "line done of a B-mode line");
    expect_value(line.admit_cycle, plain.admit_cycle, "admission of a B-mode line");
    expect_value(line.done_cycle, line.firings[0].last_word_cycle + 34 + 5 / SPC,
                 "B-mode line done, L + 34 + floor(5 / SPC)");
    model.expected_record(plain, plain_beats);
    payload_words(plain_beats, 200, words);
    model.expected_record(line, beats);
    expect_value(beats.size(), 2 + 13 + 1, "beats of 100 bytes");
    expect_value(line.cfg.record_beats(), 16, "record beats of 100 bytes");
    expect_value(beats[0][3:0], REC_LINE, "B-mode record type");
    expect_value(beats[0][13], 1, "B-mode bit");
    expect_value(beats[0][4], 1, "IQ bit of a B-mode line");
    expect_value(beats[0][12:5], plain_beats[0][12:5], "header bits 12:5 of a B-mode line");
    expect_value(beats[0][31:16], 100, "payload byte count");
    expect_value(beats[0][63:32], 9, "line number");
    expect_value(beats[1], plain_beats[1], "header beat 1 of a B-mode line");
    expect_value(beats[$], plain_beats[$], "trailer of a B-mode line");
    payload_bytes(beats, 104, bytes);
    for (int c = 0; c < 100; c++)
      expect_value(bytes[c], bmode_byte(words[2*c], words[2*c+1], 2 * c, line.cfg), $sformatf(
                   "byte %0d of the record", c));
    for (int i = 100; i < 104; i++) expect_value(bytes[i], 0, $sformatf("padding byte %0d", i));
    check(model.bmode_segments == 2'b11, "gain segments of 200 samples by 2");

    // a drop record keeps the flag and counts nothing
    line.dropped = 1;
    model.expected_record(line, beats);
    expect_value(beats.size(), 2, "beats of a B-mode drop record");
    expect_value(beats[0][15:0], 16'h2112, "drop type with the IQ and B-mode bits");
    expect_value(beats[0][31:16], 0, "count of a B-mode drop record");

    // sizes of a full line by 2 and of a compound line of 16 looks
    line.cfg = bmode_config(818, 0, 0);
    line.cfg.samples = 4096;
    expect_value(line.cfg.payload_count(), 2048, "bytes of 4,096 samples by 2");
    expect_value(line.cfg.record_beats(), 2 + 256 + 1, "beats of 4,096 samples by 2");
    line.cfg.compound = 1;
    line.cfg.decim = DECIM_4;
    line.cfg.ensemble = 16;
    expect_value(line.cfg.payload_count(), 1024 + 30, "bytes of a compound B-mode line");
    expect_value(line.cfg.record_beats(), 2 + 132 + 1, "beats of a compound B-mode line");
    line.cfg.bmode = 0;
    expect_value(line.cfg.payload_count(), 2048 + 15, "words of the same line without the flag");
  endtask

  // the counts of every record kind move by the detector latency alone
  task automatic bmode_timing();
    tb_adc_history history = new(NUM_RINGS, SPC);
    tb_ref_model model = new(NUM_RINGS, SPC, history);
    tb_line line = new();
    bit is_large = BUILD == BUILD_LARGE;

    // RF line: L + 22, first word at the packer 2 + 16 after the blender
    line.cfg = centre_config(256);
    line.cfg.rx_origin[0] = 13;
    model.schedule(line, 500);
    expect_value(line.done_cycle, line.firings[0].last_word_cycle + 22, "RF line done, L + 22");
    expect_value(line.admit_cycle, 500 + 13 / SPC + WORD0_LATENCY + 18, "RF admission");

    // STA line of 4,096 samples, every ring, decided in cycle D = 1000
    line.cfg = sta_config((1 << NUM_RINGS) - 1, 2);
    line.cfg.samples = 4096;
    model.schedule(line, 1000 + 7);
    expect_value(line.done_cycle, 1000 + (is_large ? 9024 : 11124), "STA line done, D + 9,024");
    line.cfg.mode = MODE_IQ;
    line.cfg.bmode = 1;
    model.schedule(line, 1000 + 7);
    expect_value(line.done_cycle, line.firings[$].last_word_cycle + 34 + 5 / SPC,
                 "STA B-mode line done");

    // BMODE with RF or DOPPLER is refused under its own cause
    line.cfg = bmode_config(100, 200, 0);
    expect_value(line.cfg.causes(NUM_RINGS), 0, "causes of an IQ B-mode line");
    line.cfg.decim = DECIM_RSVD;
    expect_value(line.cfg.causes(NUM_RINGS), 1 << 4, "causes of a B-mode line by code 3");
    line.cfg.decim = DECIM_8;
    line.cfg.mode = MODE_RF;
    expect_value(line.cfg.causes(NUM_RINGS), 1 << 11, "causes of an RF B-mode line");
    line.cfg.mode = MODE_IQ;
    line.cfg.doppler = 1;
    line.cfg.ensemble = 4;
    expect_value(line.cfg.causes(NUM_RINGS), 1 << 11, "causes of a Doppler B-mode line");
    line.cfg.doppler = 0;
    line.cfg.compound = 1;
    line.cfg.window_end = 4;
    expect_value(line.cfg.causes(NUM_RINGS), 0, "causes of a compound B-mode line");
    line.cfg.compound = 0;
    line.cfg.sta = 1;
    line.cfg.sta_mask = 3;
    expect_value(line.cfg.causes(NUM_RINGS), 0, "causes of an STA B-mode line");
    line.cfg.sta = 0;
    line.cfg.mode = MODE_RF;
    line.cfg.bmode = 0;
    expect_value(line.cfg.causes(NUM_RINGS), 0, "B-mode fields ignored without the flag");
  endtask

  // BMODE and GAIN words, strobes and reset values
  task automatic bmode_registers();
    tb_config cfg = new(NUM_RINGS);
    logic [15:0] last_gain = alb_reg_pkg::TBL_GAIN + 16'(4 * (GAIN_POINTS - 1));
    check(cfg.register_write(alb_reg_pkg::REG_BMODE, 32'hFFFF_FFFF), "BMODE is known");
    expect_value(cfg.register_value(alb_reg_pkg::REG_BMODE), 32'hFFFF_0FFF, "BMODE read");
    check(cfg.bmode_slope == 4095 && cfg.bmode_floor == 65535, "BMODE fields");
    void'(cfg.register_write(alb_reg_pkg::REG_BMODE, 32'h1234_0567, 4'b0101));
    check(cfg.bmode_slope == 'hF67 && cfg.bmode_floor == 'hFF34, $sformatf(
          "BMODE bytes 0 and 2: A %0d, F %0d", cfg.bmode_slope, cfg.bmode_floor));
    check(cfg.register_write(last_gain, 32'h1234_8000), "GAIN[32] is known");
    expect_value(cfg.gain[32], -32768, "GAIN[32]");
    expect_value(cfg.register_value(last_gain), 32'h8000, "GAIN[32] read");
    void'(cfg.register_write(alb_reg_pkg::TBL_GAIN + 16'd28, 32'h0000_7FFF));
    void'(cfg.register_write(alb_reg_pkg::TBL_GAIN + 16'd28, 32'h0000_FF00, 4'b0010));
    expect_value(cfg.gain[7], -1, "GAIN[7] after a write of byte 1");
    check(!cfg.register_write(last_gain + 16'd4, 32'h1), "no GAIN[33]");
    void'(cfg.register_write(alb_reg_pkg::REG_LINE_MODE, 32'h0010_0001));
    check(cfg.bmode && cfg.mode == MODE_IQ && !cfg.compound, "LINE_MODE bit 20");
    expect_value(cfg.register_value(alb_reg_pkg::REG_LINE_MODE), 32'h0010_0001, "LINE_MODE read");
    begin
      tb_config twin = cfg.copy();
      check(twin.bmode && twin.bmode_slope == cfg.bmode_slope &&
              twin.bmode_floor == cfg.bmode_floor && twin.gain == cfg.gain, "copy of B-mode fields");
    end
    cfg.reset();
    check(!cfg.bmode && cfg.bmode_slope == 0 && cfg.bmode_floor == 0 && cfg.gain[7] == 0 &&
            cfg.gain[32] == 0, "B-mode reset values");
    expect_value(SPEC_VERSION, 'h16, "BUILD version 1.6");
  endtask

  // ---------------------------------------------------------------------------
  // STA registers and commit check
  // ---------------------------------------------------------------------------
  task automatic sta_registers();
    tb_config cfg = new(NUM_RINGS);
    int rings = (1 << NUM_RINGS) - 1;

    // absent rings read 0 and ignore writes
    check(cfg.register_write(alb_reg_pkg::REG_LINE_STA, 32'hFFFF_FFFF), "LINE_STA is known");
    expect_value(cfg.sta_mask, rings, "LINE_STA.MASK");
    expect_value(cfg.sta_shift, 3, "LINE_STA.SHIFT");
    expect_value(cfg.register_value(alb_reg_pkg::REG_LINE_STA), 32'h300 | rings, "LINE_STA read");
    void'(cfg.register_write(alb_reg_pkg::REG_LINE_STA, 32'h0000_01A5, 4'b0010));
    expect_value(cfg.register_value(alb_reg_pkg::REG_LINE_STA), 32'h100 | rings,
                 "LINE_STA byte 1");
    void'(cfg.register_write(alb_reg_pkg::REG_LINE_STA, 32'h0000_00E0, 4'b0001));
    expect_value(cfg.sta_mask, 32'hE0 & rings, "LINE_STA.MASK of rings 5 to 7");
    void'(cfg.register_write(alb_reg_pkg::REG_LINE_MODE, 32'h0000_1000));
    check(cfg.sta && !cfg.doppler && cfg.mode == MODE_RF, "LINE_MODE.STA alone");
    expect_value(cfg.register_value(alb_reg_pkg::REG_LINE_MODE), 32'h1000, "LINE_MODE.STA read");

    // each refusal beside its legal neighbour
    cfg.reset();
    cfg.sta       = 1;
    cfg.sta_mask  = 1;
    cfg.zone_mask = 4'b0100;
    expect_value(cfg.causes(NUM_RINGS), 0, "causes of an STA line of zone 2");
    cfg.sta_mask = 0;
    expect_value(cfg.causes(NUM_RINGS), 1 << 9, "causes of an empty transmit mask");
    cfg.sta_mask = 1 << (NUM_RINGS - 1);
    expect_value(cfg.causes(NUM_RINGS), 0, "causes of the outermost ring alone");
    cfg.zone_mask = 4'b0110;
    cfg.start_depth[2] = 100;
    expect_value(cfg.causes(NUM_RINGS), 1 << 9, "causes of two zones");
    cfg.zone_mask = 0;
    expect_value(cfg.causes(NUM_RINGS), (1 << 0) | (1 << 9), "causes of no zone");
    cfg.zone_mask = 4'b0100;
    cfg.paired[2] = 1;
    expect_value(cfg.causes(NUM_RINGS), 1 << 9, "causes of PAIR without CODED");
    cfg.paired[2] = 0;
    cfg.inverted[2] = 1;
    expect_value(cfg.causes(NUM_RINGS), 1 << 9, "causes of an inverted zone");
    cfg.inverted[2] = 0;
    cfg.coded[2]    = 1;
    cfg.chips[2]    = 4;
    cfg.chip_len[2] = 4;
    expect_value(cfg.causes(NUM_RINGS), 1 << 9, "causes of a coded zone");
    cfg.coded[1] = 1;
    cfg.coded[2] = 0;
    expect_value(cfg.causes(NUM_RINGS), 0, "causes of a coded zone outside the mask");
    cfg.doppler  = 1;
    cfg.mode     = MODE_IQ;
    cfg.decim    = DECIM_4;
    cfg.ensemble = 4;
    expect_value(cfg.causes(NUM_RINGS), 1 << 9, "causes of a Doppler STA line");
    cfg.sta = 0;
    expect_value(cfg.causes(NUM_RINGS), 0, "STA fields ignored without the flag");
    cfg.doppler  = 0;
    cfg.sta_mask = 0;
    cfg.coded[2] = 1;
    expect_value(cfg.causes(NUM_RINGS), 0, "an empty mask without the flag");
  endtask

  // ---------------------------------------------------------------------------
  // STA lines
  // ---------------------------------------------------------------------------
  task automatic sta_law();
    expect_value(sta_delay(1 << 20, 0, 1 << 20, 0, 32), 2111, "N(2^20, 0; 2^20, 0; 32)");
    expect_value(focus_delay(1 << 20, 0, 32) - 8 * 32, 1056, "rounded leg at k = 32");

    // c = -1 and c = +1 between two different rings, either way round
    expect_value(sta_delay(1 << 20, 0, 1500000, 100, 7), 2251, "N at k = 7, c = -1");
    expect_value(sta_delay(1500000, 100, 1 << 20, 0, 7), 2251, "N at k = 7, rings swapped");
    expect_value(sta_delay(1 << 20, 0, 1500000, 100, 20), 2263, "N at k = 20, c = +1");
    expect_value(sta_delay(1500000, 100, 1 << 20, 0, 20), 2263, "N at k = 20, rings swapped");
    expect_value(sta_delay(1 << 20, 0, 1500000, 100, 19), 2261, "N at k = 19, c = 0");

    // exact legs of the centre disc
    expect_value(sta_delay(0, 0, 0, 0, 0), 0, "N of the centre disc at k = 0");
    expect_value(sta_delay(0, -16, 0, 0, 37), 16 * 37 + 16, "N of two centre discs");
  endtask

  // every ring joined from 0, only FIR tap 3 of bank 2 set
  function automatic tb_config sta_config(int mask, int shift);
    tb_config cfg = new(NUM_RINGS);
    cfg.samples   = 64;
    cfg.zone_mask = 4'b0100;
    cfg.sta       = 1;
    cfg.sta_mask  = mask & cfg.ring_mask();
    cfg.sta_shift = shift;
    for (int r = 0; r < MAX_RINGS; r++) begin
      cfg.rho_sq[r]      = (r == 0) ? 0 : (1 << 20);
      cfg.tx_delay[2][r] = 40 + r;
    end
    for (int p = 0; p < PHASES; p++) cfg.coef[2][p][3] = 32767;
    return cfg;
  endfunction

  task automatic flat_history(tb_adc_history history, int value);
    for (longint c = 0; c < 4000; c++)
      for (int r = 0; r < NUM_RINGS; r++)
        for (int lane = 0; lane < SPC; lane++) history.put(c, r, lane, value, 0);
  endtask

  task automatic expect_flat(tb_ref_model model, tb_line line, longint value, bit saturated,
                             string what);
    longint out[];
    bit flat = 1;
    model.line_samples(line, out, 0);
    foreach (out[k]) if (out[k] != value) flat = 0;
    check(flat, $sformatf("%s: out[0] = %0d, out[63] = %0d, expected %0d", what, out[0], out[63],
                          value));
    check(model.flag_sat == saturated && !model.flag_range, $sformatf(
          "%s: saturation %0b, range %0b", what, model.flag_sat, model.flag_range));
  endtask

  task automatic sta_lines();
    tb_adc_history history = new(NUM_RINGS, SPC);
    tb_ref_model model = new(NUM_RINGS, SPC, history);
    tb_line line = new();
    logic [AXIS_W-1:0] beats[$];
    int rings = (1 << NUM_RINGS) - 1;
    bit is_large = BUILD == BUILD_LARGE;
    longint out[];

    // firing order and times, mask 0xA6 is rings 1, 2, 5 and 7
    line.cfg = sta_config(8'hA6, 0);
    line.cfg.rx_origin[2] = 9;
    line.cfg.dead_time = 3;
    model.schedule(line, 1000);
    expect_value(line.firings.size(), is_large ? 4 : 2, "STA firings");
    foreach (line.firings[j]) begin
      expect_value(line.firings[j].tx_ring, (j == 0) ? 1 : (j == 1) ? 2 : (j == 2) ? 5 : 7,
                   $sformatf("ring of firing %0d", j));
      expect_value(line.firings[j].t0_cycle, 1000 + j * (is_large ? 122 : 211),
                   $sformatf("T0 of firing %0d", j));
      check(line.firings[j].zone == 2 && line.firings[j].end_sample == 64 &&
                line.firings[j].out_words == 64 / SPC && !line.firings[j].coded,
            $sformatf("fields of firing %0d", j));
    end

    // one ring transmits with no delay, reserved code played as off
    line.cfg.pattern[2] = 3;
    line.cfg.length[3]  = 3;
    line.cfg.code[3][0] = PULSE_POS;
    line.cfg.code[3][1] = PULSE_NEG;
    line.cfg.code[3][2] = PULSE_RSVD;
    begin
      longint start = SPC * line.firings[1].t0_cycle;
      expect_value(model.tx_code(line, line.firings[1], 2, start), PULSE_POS, "STA sample 0");
      expect_value(model.tx_code(line, line.firings[1], 2, start + 1), PULSE_NEG, "STA sample 1");
      check(model.tx_code(line, line.firings[1], 2, start + 2) != PULSE_POS &&
                model.tx_code(line, line.firings[1], 2, start + 2) != PULSE_NEG,
            "STA sample 2 off");
      expect_value(model.tx_code(line, line.firings[1], 2, start + 3), PULSE_OFF, "STA sample 3");
      expect_value(model.tx_code(line, line.firings[1], 2, start + 42), PULSE_OFF,
                   "STA sample at the zone's delay");
      for (int r = 0; r < NUM_RINGS; r++)
        if (r != 2)
          expect_value(model.tx_code(line, line.firings[1], r, start + 0), PULSE_OFF,
                       $sformatf("ring %0d silent in the firing of ring 2", r));
    end

    // every ring blanks 0 <= rx_origin + a < LENGTH + guard, whatever its delay
    for (longint c = 0; c < 4000; c++)
      for (int r = 0; r < NUM_RINGS; r++)
        for (int lane = 0; lane < SPC; lane++)
          history.put(c, r, lane, int'((SPC * c + lane) % 1000) + 1, 1);
    line.cfg.blank_guard = 2;
    line.cfg.deskew[1] = 5;
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int a = -12; a < 8; a++) begin
        int value;
        bit flag;
        bit blanked = a >= -9 && a < -4;
        longint t = SPC * line.firings[0].t0_cycle + 9 + a + line.cfg.deskew[r];
        model.acquire(line, line.firings[0], r, a, value, flag);
        expect_value(value, blanked ? 0 : (t % 1000) + 1, $sformatf(
                     "ring %0d acquisition %0d", r, a));
        check(flag == !blanked, $sformatf("ring %0d overrange at %0d", r, a));
      end
    end

    // full scale in two firings saturates with h = 0
    flat_history(history, 2047);
    line.cfg = sta_config(2'b11, 0);
    model.schedule(line, 100);
    expect_flat(model, line, 131071, 1, "two firings, h = 0");

    // and no mask saturates with h = 3
    line.cfg = sta_config(rings, 3);
    model.schedule(line, 100);
    expect_flat(model, line, is_large ? 131004 : 51174, 0, "every ring, h = 3");
    line.cfg = sta_config(1, 0);
    model.schedule(line, 100);
    expect_flat(model, line, is_large ? 131004 : 81878, 0, "one firing, h = 0");
    flat_history(history, -2048);
    line.cfg = sta_config(rings, 3);
    model.schedule(line, 100);
    expect_flat(model, line, is_large ? -131068 : -51198, 0, "every ring at -2048, h = 3");
    line.cfg = sta_config(1 << 4, 3);
    model.schedule(line, 100);
    expect_flat(model, line, is_large ? -16383 : -10240, 0, "one firing at -2048, h = 3");
    line.cfg = sta_config(2'b11, 0);
    model.schedule(line, 100);
    expect_flat(model, line, -131072, 1, "two firings at -2048, h = 0");

    // the transmitting ring's ramp weighs its firing
    flat_history(history, 2047);
    line.cfg = sta_config(1 << 3, 0);
    line.cfg.join_depth[3] = 4;
    line.cfg.ramp_len[3]   = 8;
    model.schedule(line, 100);
    model.line_samples(line, out, 0);
    expect_value(out[3], 0, "ramp weight at k = 3");
    expect_value(out[4], 0, "ramp weight at k = 4");
    expect_value(out[6], is_large ? 29681 : 17399, "ramp weight at k = 6");
    expect_value(out[11], is_large ? 112838 : 69852, "ramp weight at k = 11");
    expect_value(out[12], is_large ? 131004 : 81878, "ramp weight at k = 12");

    // ring 1 clamps, flagged only where the transmitting ring weighs too
    line.cfg = sta_config(1 << 1, 0);
    for (int r = 0; r < MAX_RINGS; r++) line.cfg.join_depth[r] = (r == 1) ? 0 : 4095;
    line.cfg.sag[1] = 4000;
    model.schedule(line, 100);
    model.line_samples(line, out, 0);
    check(model.flag_range, "clamp of ring 1 in its own firing");
    line.cfg.sta_mask = 1 << 2;
    model.schedule(line, 100);
    model.line_samples(line, out, 0);
    check(!model.flag_range, "clamp of ring 1 with a_t = 0");
    line.cfg.join_depth[2] = 49;
    model.line_samples(line, out, 0);
    check(model.flag_range, "clamp of ring 1 with a_t non-zero from k = 49");

    // Ring 1 falls back inside the window at k = 50, but its index is held at
    // n(0) = 322, so every later sample still counts as clamped.
    line.cfg.join_depth[2] = 50;
    model.line_samples(line, out, 0);
    check(model.flag_range, "held index of ring 1 with a_t non-zero from k = 50");

    // header beats of a line and a drop record
    line.cfg       = sta_config(8'hA6, 1);
    line.number    = 7;
    line.position  = -3;
    line.reverse   = 0;
    line.timestamp = 32'h0102_0304;
    model.schedule(line, 100);
    model.expected_record(line, beats);
    expect_value(beats[0], {32'd7, 16'd64, 16'h0441}, "STA header beat 0");
    expect_value(beats[1], {32'h0102_0304, is_large ? 8'hA6 : 8'h06, 24'hFF_FFFD},
                 "STA header beat 1");
    line.dropped = 1;
    model.expected_record(line, beats);
    expect_value(beats.size(), RECORD_HDR, "STA drop record size");
    expect_value(beats[0], {32'd7, 16'd0, 16'h0442}, "STA drop beat 0");
    expect_value(beats[1], {32'h0102_0304, is_large ? 8'hA6 : 8'h06, 24'hFF_FFFD}, "STA drop beat 1");
  endtask

  // Ring 1 alone with R = 2^20 and S = 400, so its two-way delay falls while
  // 8 k < S. The legs give N(0) = 2 * 1099 + 1 = 2199, N(1) = 2 * 1096 + 1 = 2193,
  // N(2) = 2 * 1094 - 1 = 2187, N(50) = 2048, N(98) = N(2), N(99) = N(1),
  // N(102) = 2 * 1105 + 1 = 2211 and N(127) = 2 * 1195 = 2390.
  task automatic sta_held_index();
    tb_adc_history history = new(NUM_RINGS, SPC);
    tb_ref_model model = new(NUM_RINGS, SPC, history);
    tb_line line = new();
    longint out[];
    longint base;
    int wrong = 0;

    for (longint c = 0; c < 4000; c++)
      for (int r = 0; r < NUM_RINGS; r++)
        for (int lane = 0; lane < SPC; lane++)
          history.put(c, r, lane, int'((SPC * c + lane) % 1000) + 1, 0);
    expect_value(sta_delay(1 << 20, 400, 1 << 20, 400, 0), 2199, "N(0) with S = 400");
    expect_value(sta_delay(1 << 20, 400, 1 << 20, 400, 2), 2187, "N(2) with S = 400");
    expect_value(sta_delay(1 << 20, 400, 1 << 20, 400, 50), 2048, "N(50) with S = 400");
    expect_value(sta_delay(1 << 20, 400, 1 << 20, 400, 99), 2193, "N(99) with S = 400");

    line.cfg = sta_config(1 << 1, 0);
    line.cfg.samples = 128;
    for (int r = 0; r < MAX_RINGS; r++) line.cfg.join_depth[r] = (r == 1) ? 0 : 4095;
    line.cfg.sag[1] = 400;
    model.schedule(line, 100);
    base = SPC * line.firings[0].t0_cycle;

    // tap 3 alone at full weight gives out = 8 x[n']
    model.line_samples(line, out, 0);
    expect_value(out[0], 8 * (((base + 137) % 1000) + 1), "index 137 at k = 0");
    expect_value(out[1], 8 * (((base + 137) % 1000) + 1), "index 137 at k = 1");
    for (int k = 2; k <= 98; k++) if (out[k] != 8 * (((base + 137) % 1000) + 1)) wrong++;
    expect_value(wrong, 0, "samples 2 to 98 not held at index 137");
    expect_value(out[50], 8 * (((base + 137) % 1000) + 1), "index held at 137 for n = 128");
    expect_value(out[99], 8 * (((base + 137) % 1000) + 1), "index 137 at k = 99");
    expect_value(out[102], 8 * (((base + 138) % 1000) + 1), "index 138 at k = 102");
    expect_value(out[127], 8 * (((base + 149) % 1000) + 1), "index 149 at k = 127");

    // a held sample inside the window is still a clamp
    check(model.flag_range, "held samples weighted from k = 0");
    line.cfg.join_depth[1] = 98;
    model.line_samples(line, out, 0);
    check(model.flag_range, "held sample 98 weighted");
    line.cfg.join_depth[1] = 99;
    model.line_samples(line, out, 0);
    check(!model.flag_range, "weights from k = 99, after the last held sample");
  endtask

  // every receiving ring hears the transmitting ring along both legs
  task automatic sta_echoes();
    int single[] = '{1};
    int silent[] = '{0};
    real pi = 3.14159265358979;
    real width = u_front_end.pulse_width;
    real freq = u_front_end.pulse_freq;
    real leg_1 = $sqrt(100.0 * 100.0 + 200.0 * 200.0);
    real leg_2 = $sqrt(60.0 * 60.0 + 199.0 * 199.0);
    u_front_end.clear_echoes();
    u_front_end.two_way_begin(400.0, 0.0);
    u_front_end.two_way_ring(1, 100.0, 0.0, 1000, single);
    u_front_end.two_way_ring(2, 60.0, 1.0, 1000, silent);
    u_front_end.two_way_end(100.0, 0.0);
    for (longint t = 1400; t < 1480; t++) begin
      real own = real'(t) - 1000.0 - 2.0 * leg_1;
      real across = real'(t) - 1000.0 - leg_1 - leg_2;
      expect_real(u_front_end.signal_at(1, t), 100.0 * $cos(2.0 * pi * freq * own) * $exp(
                  -(own / width) * (own / width)), 0.05, $sformatf("transmitting ring at %0d", t));
      expect_real(u_front_end.signal_at(2, t), 100.0 * $cos(2.0 * pi * freq * across) * $exp(
                  -(across / width) * (across / width)), 0.05, $sformatf("receiving ring at %0d", t));
      expect_real(u_front_end.signal_at(3, t), 0.0, 0.0, $sformatf("ring not given at %0d", t));
    end
    u_front_end.clear_echoes();
  endtask

  // ---------------------------------------------------------------------------
  // Scan sequencer
  // ---------------------------------------------------------------------------
  task automatic scan_firing();
    tb_adc_history history = new(NUM_RINGS, SPC);
    tb_ref_model   model = new(NUM_RINGS, SPC, history);
    tb_scan_model  scan = new(NUM_RINGS, SPC, model);
    bit a = 0, b = 0;
    scan.reset(0);

    // a step while the decoder settles moves nothing
    scan.tick(1, 1, 0, 0);
    for (longint c = 2; c < 60; c++) scan.tick(c, 1, 0, 0);
    expect_value(scan.count, 0, "count after a step during the settle");
    scan.reset(0);
    scan.active.scan_count = 2;
    scan.active.scan[0] = 2;
    scan.active.scan[1] = 6;
    scan.set_enabled(1);
    for (longint c = 1; c < 400; c++) begin
      if (c == 100) a = 1;
      if (c == 150) b = 1;
      if (c == 200) a = 0;
      if (c == 250) a = 1;
      if (c == 300) b = 0;
      scan.tick(c, a, b, 0);
    end
    expect_value(scan.count, 1, "count after the reversal");
    expect_value(scan.count_fired, 1, "lines fired");
    if (scan.fired.size() > 0) begin
      expect_value(scan.fired[0].firings[0].t0_cycle, 150 + TX_LATENCY, "T0 of the crossing");
      expect_value(scan.fired[0].position, 2, "position");
      expect_value(scan.fired[0].timestamp, 150 + TX_LATENCY - FIRE_TO_T0, "timestamp");
    end

    // a pulse shorter than the filter is ignored
    scan.filter = 3;
    for (longint c = 400; c < 600; c++) begin
      scan.tick(c, (c >= 450 && c < 453) ? 1'b0 : a, b, 0);
    end
    expect_value(scan.count, 1, "count after a filtered glitch");
  endtask

  initial begin
    seed_process(0);
    arithmetic();
    single_zone();
    two_zones();
    coded_zone();
    coded_transmit();
    inverted_zone();
    iq_mode();
    doppler_arithmetic();
    doppler_times();
    doppler_records();
    doppler_registers();
    compound_arithmetic();
    compound_still();
    compound_turns();
    compound_full_scale();
    compound_records();
    compound_registers();
    bmode_logarithm();
    bmode_bytes();
    bmode_records();
    bmode_timing();
    bmode_registers();
    sta_registers();
    sta_law();
    sta_lines();
    sta_held_index();
    scan_firing();
    #1;
    transmit_echoes();
    sta_echoes();
    $display("tb_model_selftest %s: %0d passed, %0d failed",
             (BUILD == BUILD_LARGE) ? "large" : "small", passed, failed);
    if (failed > 0) $fatal(1, "tb_model_selftest failed");
    $finish;
  end

endmodule

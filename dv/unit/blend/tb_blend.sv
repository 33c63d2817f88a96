// =============================================================================
// tb_blend.sv : zone blender unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_blend
  import alb_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  localparam int NUM_RINGS = rings_of(BUILD);
  localparam int SPC = spc_of(BUILD);
  localparam int BUF_WORDS = LINE_MAX / SPC;
  localparam int BUF_W = SPC * BLEND_W;
  localparam int MAX_CYCLES = 3_000_000;
  localparam int RANDOM_LINES = 24;
  localparam int RANDOM_PAIR_LINES = 24;
  localparam int RANDOM_INVERT_LINES = 24;
  localparam int RANDOM_ENSEMBLES = 6;
  localparam int RANDOM_STA_LINES = 24;
  localparam int IQ_DRAIN = 64;
  localparam longint BEAM_HIGH = (1 << (BEAM_W - 1)) - 1;
  localparam longint BEAM_LOW = -(1 << (BEAM_W - 1));
  localparam longint BUFFER_HIGH = (longint'(1) << (BLEND_W - 1)) - 1;
  localparam longint BUFFER_LOW = -(longint'(1) << (BLEND_W - 1));

  typedef enum int {
    VALUES_RANDOM,
    VALUES_HIGH,
    VALUES_LOW,
    VALUES_NEGATED
  } values_e;

  // ---------------------------------------------------------------------------
  // Clock, reset and device
  // ---------------------------------------------------------------------------
  logic                                    clk_i = 1'b0;
  logic                                    rst_ni = 1'b0;
  fire_t                                   fire_i;
  zone_cfg_t   [    ZONES-1:0]             zone_cfg_i;
  ring_cfg_t   [NUM_RINGS-1:0]             ring_cfg_i;
  word_tag_t                               beam_tag_i;
  logic signed [      SPC-1:0][BEAM_W-1:0] beam_data_i;
  logic                                    beam_range_i;
  logic                                    beam_sat_i;
  word_tag_t                               line_tag_o;
  logic signed [      SPC-1:0][BEAM_W-1:0] line_data_o;
  logic                                    line_range_o;
  logic                                    line_sat_o;
  logic                                    firing_done_o;

  always #7.8125 clk_i = ~clk_i;

  alb_zone_blend #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fire_i       (fire_i),
      .zone_cfg_i   (zone_cfg_i),
      .ring_cfg_i   (ring_cfg_i),
      .beam_tag_i   (beam_tag_i),
      .beam_data_i  (beam_data_i),
      .beam_range_i (beam_range_i),
      .beam_sat_i   (beam_sat_i),
      .line_tag_o   (line_tag_o),
      .line_data_o  (line_data_o),
      .line_range_o (line_range_o),
      .line_sat_o   (line_sat_o),
      .firing_done_o(firing_done_o)
  );

  // The RF bypass of the IQ demodulator follows the blender as in the top level
  line_cfg_t                         line_cfg_i;
  word_tag_t                         out_tag_o;
  logic signed [SPC-1:0][BEAM_W-1:0] out_data_o;
  logic        [    2:0]             out_count_o;
  logic                              out_range_o;
  logic                              out_sat_o;

  alb_iq_demod #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_iq_demod (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .line_cfg_i  (line_cfg_i),
      .line_tag_i  (line_tag_o),
      .line_data_i (line_data_o),
      .line_range_i(line_range_o),
      .line_sat_i  (line_sat_o),
      .out_tag_o   (out_tag_o),
      .out_data_o  (out_data_o),
      .out_count_o (out_count_o),
      .out_range_o (out_range_o),
      .out_sat_o   (out_sat_o)
  );

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  int unsigned seed;
  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  typedef struct {
    int samples;
    int count;
    int zone[ZONES];
    int start[ZONES];
    int blend[ZONES];
    bit coded[ZONES];
    bit paired[ZONES];
    bit inverted[ZONES];
    bit sta;
    int firings;
    int tx[MAX_RINGS];
    int shift;
    int join_depth[MAX_RINGS];
    int ramp_len[MAX_RINGS];
  } line_t;

  typedef struct {
    int     due;
    int     word;
    bit     first;
    bit     last;
    int     member;
    bit     last_member;
    longint data[SPC];
    bit     range;
    bit     sat;
  } expect_t;

  longint  model_buffer               [LINE_MAX];
  expect_t expected_words             [       $];
  int      expected_done              [       $];
  int      cycle = 0;
  bit      firing_first;
  bit      firing_last;
  int      firing_prev_end;
  int      firing_words;
  int      passed = 0;
  int      failed = 0;
  int      clipped_words = 0;
  int      inverted_first_zone = 0;
  int      inverted_ramp_samples = 0;
  int      inverted_full_samples = 0;
  int      inverted_clipped_words = 0;
  int      inverted_beside_pair = 0;
  int      coded_single_firings = 0;
  int      carried_flag_firings = 0;
  int      flag_member = -1;
  bit      quiet_flags = 1'b0;
  int      sta_single_lines = 0;
  int      sta_full_lines = 0;
  int      sta_clipped_words          [       4];
  int      sta_ramp_samples = 0;
  int      sta_iq_lines = 0;
  int      iq_words = 0;
  longint  shot_a_x                   [LINE_MAX];
  values_e values = VALUES_RANDOM;
  string   line_text;

  function automatic longint ramp(int k, int start, int length);
    longint increment = (length == 0) ? 0 : longint'(WEIGHT_ONE) / longint'(length);
    if (k < start) return 0;
    if (k >= start + length) return longint'(WEIGHT_ONE);
    return (longint'(k) - longint'(start)) * increment;
  endfunction

  // Shot B of a coded pair or of an inverted zone
  function automatic bit fires_twice(line_t line, int j);
    return line.paired[j] || line.inverted[j];
  endfunction

  function automatic longint sat18(longint value);
    if (value > BEAM_HIGH) return BEAM_HIGH;
    if (value < BEAM_LOW) return BEAM_LOW;
    return value;
  endfunction

  function automatic int firing_end(line_t line, int j);
    int next_end;
    if (j == line.count - 1) return line.samples;
    next_end = line.start[j+1] + line.blend[j+1];
    return (next_end < line.samples) ? next_end : line.samples;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_blend: %s (cycle %0d, %s)", what, cycle, line_text);
    end
  endtask

  always @(posedge clk_i) cycle <= cycle + 1;

  always @(negedge clk_i) begin : monitor
    expect_t e;
    bit      data_ok;
    if (rst_ni) begin
      if (expected_words.size() != 0 && expected_words[0].due == cycle) begin
        e = expected_words.pop_front();
        data_ok = 1'b1;
        for (int lane = 0; lane < SPC; lane++) begin
          if (longint'($signed(line_data_o[lane])) != e.data[lane]) begin
            data_ok = 1'b0;
            $display("  word %0d lane %0d: expected %0d, seen %0d", e.word, lane, e.data[lane],
                     $signed(line_data_o[lane]));
          end
        end
        check(line_tag_o.valid, $sformatf("line word %0d missing", e.word));
        check(int'(line_tag_o.member) == e.member && line_tag_o.last_member == e.last_member,
              $sformatf(
              "member of word %0d: expected %0d last %0d, seen %0d last %0d",
              e.word,
              e.member,
              e.last_member,
              line_tag_o.member,
              line_tag_o.last_member
              ));
        check(
            line_tag_o.word == WORD_W'(e.word) && line_tag_o.first == e.first &&
              line_tag_o.last == e.last,
            $sformatf(
            "line tag of word %0d: expected first %0d last %0d, seen word %0d first %0d last %0d",
            e.word,
            e.first,
            e.last,
            line_tag_o.word,
            line_tag_o.first,
            line_tag_o.last
            ));
        check(data_ok, $sformatf("line data of word %0d", e.word));
        check(line_range_o == e.range && line_sat_o == e.sat, $sformatf(
              "flags of word %0d: expected range %0d sat %0d, seen %0d %0d",
              e.word,
              e.range,
              e.sat,
              line_range_o,
              line_sat_o
              ));
      end else if (line_tag_o.valid) begin
        check(1'b0, $sformatf("unexpected line word %0d", line_tag_o.word));
      end
      if (expected_done.size() != 0 && expected_done[0] == cycle) begin
        void'(expected_done.pop_front());
        check(firing_done_o, "firing_done_o missing");
      end else if (firing_done_o) begin
        check(1'b0, "unexpected firing_done_o");
      end
      if (expected_words.size() != 0 && expected_words[0].due < cycle) begin
        check(1'b0, "expected line word overdue");
        void'(expected_words.pop_front());
      end
    end
  end

  // RF bypass, IQ_RF_LATENCY cycles behind the blender. In IQ mode only the
  // payload words are counted.
  typedef struct packed {
    word_tag_t                         tag;
    logic signed [SPC-1:0][BEAM_W-1:0] data;
    logic                              range;
    logic                              sat;
  } rf_word_t;

  rf_word_t rf_history[IQ_RF_LATENCY];

  always @(negedge clk_i) begin : bypass_monitor
    rf_word_t early;
    early = rf_history[IQ_RF_LATENCY-1];
    if (line_cfg_i.mode == MODE_IQ) begin
      if (rst_ni && out_tag_o.valid) iq_words += int'(out_count_o);
    end else if (rst_ni && early.tag.valid) begin
      check(
          out_tag_o == early.tag && out_data_o == early.data && out_range_o == early.range &&
            out_sat_o == early.sat && out_count_o == 3'(SPC),
          $sformatf(
          "RF bypass of word %0d: expected data %h count %0d, seen valid %0d data %h count %0d",
          early.tag.word,
          early.data,
          SPC,
          out_tag_o.valid,
          out_data_o,
          out_count_o
          ));
    end else if (rst_ni && out_tag_o.valid) begin
      check(1'b0, $sformatf("unexpected RF bypass word %0d", out_tag_o.word));
    end
    for (int stage = IQ_RF_LATENCY - 1; stage > 0; stage--) begin
      rf_history[stage] = rf_history[stage-1];
    end
    rf_history[0] = '{line_tag_o, line_data_o, line_range_o, line_sat_o};
    if (!rst_ni) rf_history[0].tag.valid = 1'b0;
  end

  // Buffer reads stay below the previous end and out of the first firing, and
  // the last firing writes nothing
  always @(negedge clk_i) begin
    if (rst_ni && dut.u_line_buffer.rd_en_i) begin
      check(!firing_first && SPC * int'(dut.u_line_buffer.rd_addr_i) < firing_prev_end, $sformatf(
            "buffer read of word %0d with prev_end %0d, first firing %0d",
            dut.u_line_buffer.rd_addr_i,
            firing_prev_end,
            firing_first
            ));
    end
    if (rst_ni && dut.u_line_buffer.wr_en_i) begin
      check(!firing_last && int'(dut.u_line_buffer.wr_addr_i) < firing_words, $sformatf(
            "buffer write of word %0d in a firing of %0d words, last firing %0d",
            dut.u_line_buffer.wr_addr_i,
            firing_words,
            firing_last
            ));
    end
  end

  initial begin
    wait (cycle == MAX_CYCLES);
    $fatal(1, "tb_blend: watchdog expired after %0d cycles", MAX_CYCLES);
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic longint beam_value();
    int value;
    if (values == VALUES_HIGH) return BEAM_HIGH - longint'(rnd() % 256);
    if (values == VALUES_LOW) return BEAM_LOW + longint'(rnd() % 256);
    value = int'(rnd() << (32 - BEAM_W)) >>> (32 - BEAM_W);
    case (rnd() % 10)
      0: return BEAM_HIGH;
      1: return BEAM_LOW;
      default: return longint'(value);
    endcase
  endfunction

  task automatic idle_inputs();
    fire_i       = '0;
    beam_tag_i   = '0;
    beam_data_i  = '0;
    beam_range_i = 1'b0;
    beam_sat_i   = 1'b0;
  endtask

  task automatic load_zones(line_t line);
    for (int z = 0; z < ZONES; z++) begin
      zone_cfg_i[z] = '0;
      zone_cfg_i[z].start_depth = RAMP_W'(rnd());
      zone_cfg_i[z].blend_len = RAMP_W'(rnd());
      zone_cfg_i[z].blend_inc = WEIGHT_W'(rnd());
    end
    for (int j = 0; j < line.count; j++) begin
      zone_cfg_i[line.zone[j]].start_depth = RAMP_W'(line.start[j]);
      zone_cfg_i[line.zone[j]].blend_len = RAMP_W'(line.blend[j]);
      zone_cfg_i[line.zone[j]].blend_inc =
          (line.blend[j] == 0) ? '0 : WEIGHT_W'(WEIGHT_ONE / line.blend[j]);
    end
  endtask

  // Ring entries. Those of a zoned line hold random values, which the
  // blender must not use.
  task automatic load_rings(line_t line);
    for (int r = 0; r < NUM_RINGS; r++) begin
      ring_cfg_i[r] = '0;
      ring_cfg_i[r].rho_sq = RHO_SQ_W'(rnd());
      ring_cfg_i[r].sag = SAG_W'(rnd());
      ring_cfg_i[r].join_depth = RAMP_W'(rnd());
      ring_cfg_i[r].ramp_len = RAMP_W'(rnd());
      ring_cfg_i[r].ramp_inc = WEIGHT_W'(rnd());
      if (line.sta) begin
        ring_cfg_i[r].join_depth = RAMP_W'(line.join_depth[r]);
        ring_cfg_i[r].ramp_len = RAMP_W'(line.ramp_len[r]);
        ring_cfg_i[r].ramp_inc =
            (line.ramp_len[r] == 0) ? '0 : WEIGHT_W'(WEIGHT_ONE / line.ramp_len[r]);
      end
    end
  endtask

  // A shot B reads its own span and adds its sample with the weight of its
  // shot A, which is full scale in the first zone. Shot B of an inverted zone
  // is uncoded and takes the same path as shot B of a pair. Every member of a
  // Doppler line fires the whole sequence and starts the blend afresh. Firing
  // j of an STA line transmits from ring tx[j] over the whole line and adds
  // its sample with that ring's ramp to the sum of the firings before it.
  task automatic run_firing(line_t line, int j, shot_e shot, int member, int members,
                            ref bit range_acc, ref bit sat_acc);
    int     slot = line.sta ? 0 : j;
    bit     second = (shot == SHOT_B);
    bit     adds = second || (line.sta && j > 0);
    int     end_sample = line.sta ? line.samples : firing_end(line, j);
    int     prev_end = adds ? end_sample : (j == 0) ? 0 : firing_end(line, j - 1);
    int     words = (end_sample + SPC - 1) / SPC;
    bit     first = (j == 0) && !second;
    bit     zone_last = (slot == line.count - 1) && (second || !fires_twice(line, slot));
    bit     last = line.sta ? (j == line.firings - 1) : zone_last;
    bit     invert = second && line.inverted[slot];
    bit     flag_inputs = !quiet_flags && ((flag_member < 0) || (member == flag_member));
    int     transmit = line.sta ? line.tx[j] : 0;
    int     shift = line.sta ? line.shift : 0;

    longint next_buffer                                                                  [LINE_MAX];

    if (invert && j == 0) inverted_first_zone++;
    @(negedge clk_i);
    firing_first = first;
    firing_last = last;
    firing_prev_end = prev_end;
    firing_words = words;
    fire_i.valid = 1'b1;
    fire_i.zone = ZONE_W'(line.zone[slot]);
    fire_i.line_first = first && member == 0;
    fire_i.first = first;
    fire_i.last = last;
    fire_i.member = MEMBER_W'(member);
    fire_i.last_member = (member == members - 1);
    fire_i.end_sample = DEPTH_W'(end_sample);
    fire_i.prev_end = DEPTH_W'(prev_end);
    fire_i.out_words = WORD_W'(words);
    fire_i.shot = shot;
    fire_i.coded = line.coded[slot];
    fire_i.paired = line.paired[slot];
    fire_i.invert = invert;
    fire_i.first_zone = (slot == 0);
    fire_i.beam_words = WORD_W'(words + (line.coded[slot] ? COMP_LOOKAHEAD / SPC : 0));
    fire_i.sta = line.sta;
    fire_i.tx_ring = RING_W'(transmit);
    fire_i.sta_shift = STA_SHIFT_W'(shift);
    if (line.coded[slot] && !line.paired[slot]) coded_single_firings++;
    if (flag_member >= 0 && member > flag_member && (range_acc || sat_acc)) begin
      carried_flag_firings++;
    end
    @(negedge clk_i);
    fire_i = '0;

    // The blender must work from what it latched at the strobe
    zone_cfg_i[line.zone[slot]].start_depth = RAMP_W'(rnd());
    zone_cfg_i[line.zone[slot]].blend_len = RAMP_W'(rnd());
    zone_cfg_i[line.zone[slot]].blend_inc = WEIGHT_W'(rnd());
    ring_cfg_i[transmit].join_depth = RAMP_W'(rnd());
    ring_cfg_i[transmit].ramp_len = RAMP_W'(rnd());
    ring_cfg_i[transmit].ramp_inc = WEIGHT_W'(rnd());
    repeat (rnd_range(0, 12)) @(negedge clk_i);

    next_buffer = model_buffer;
    for (int w = 0; w < words; w++) begin
      expect_t e;
      bit      word_sat = 1'b0;
      beam_tag_i.valid = 1'b1;
      beam_tag_i.first = (w == 0);
      beam_tag_i.last = (w == words - 1);
      beam_tag_i.word = WORD_W'(w);
      beam_range_i = flag_inputs && ((rnd() % 40) == 0 || (flag_member >= 0 && first && w == 0));
      beam_sat_i = flag_inputs && ((rnd() % 40) == 0 || (flag_member >= 0 && first && w == 1));
      for (int lane = 0; lane < SPC; lane++) begin
        int     k = SPC * w + lane;
        longint x = beam_value();
        longint v;
        longint b;
        longint weight;
        longint blended;
        longint rounded;

        // the echo of shot A with its sign changed, as a linear target gives
        if (values == VALUES_NEGATED && second) x = sat18(-shot_a_x[k]);
        if (!second) shot_a_x[k] = x;
        v = 4 * x;
        beam_data_i[lane] = BEAM_W'(x);
        if (k >= end_sample) begin
          e.data[lane] = 0;
          continue;
        end
        if (line.sta) begin
          b = first ? 0 : model_buffer[k];
          weight = ramp(k, line.join_depth[transmit], line.ramp_len[transmit]);
          blended = b + ((v * weight + 16384) >>> 15);
          if (weight != 0 && weight != longint'(WEIGHT_ONE)) sta_ramp_samples++;
        end else if (second) begin
          b = model_buffer[k];
          weight = (j == 0) ? longint'(WEIGHT_ONE) : ramp(k, line.start[j], line.blend[j]);
          blended = b + ((v * weight + 16384) >>> 15);
          if (invert && weight == longint'(WEIGHT_ONE)) inverted_full_samples++;
          if (invert && weight != 0 && weight != longint'(WEIGHT_ONE)) inverted_ramp_samples++;
        end else if (first || k >= prev_end) begin
          blended = v;
        end else begin
          b = model_buffer[k];
          blended = b + (((v - b) * ramp(k, line.start[j], line.blend[j]) + 16384) >>> 15);
        end
        check(blended >= BUFFER_LOW && blended <= BUFFER_HIGH, $sformatf(
              "sample %0d of %0d exceeds the line buffer", k, blended));
        if (!last) next_buffer[k] = blended;
        rounded = (blended + (longint'(2) <<< shift)) >>> (shift + 2);
        e.data[lane] = sat18(rounded);
        if (e.data[lane] != rounded) word_sat = 1'b1;
      end
      range_acc = range_acc | beam_range_i;
      sat_acc   = sat_acc | beam_sat_i | (last & word_sat);
      if (last && word_sat) clipped_words++;
      if (last && word_sat && invert) inverted_clipped_words++;
      if (last && word_sat && line.sta) sta_clipped_words[shift]++;
      if (last) begin
        e.due         = cycle + BLEND_LATENCY;
        e.word        = w;
        e.first       = (w == 0);
        e.last        = (w == words - 1);
        e.member      = member;
        e.last_member = (member == members - 1);
        e.range       = range_acc;
        e.sat         = sat_acc;
        expected_words.push_back(e);
      end
      if (w == words - 1) expected_done.push_back(cycle + BLEND_LATENCY);
      @(negedge clk_i);
    end
    model_buffer = next_buffer;
    idle_inputs();

    load_zones(line);
    load_rings(line);
    wait (expected_done.size() == 0);
    repeat (rnd_range(1, 10)) @(negedge clk_i);
  endtask

  // The line flags clear only at the first firing of member 0
  task automatic run_line(line_t line, int members = 1);
    bit range_acc = 1'b0;
    bit sat_acc = 1'b0;
    line_text = $sformatf(
        "build %s, N %0d, %0d members",
        (BUILD == BUILD_LARGE) ? "LARGE" : "SMALL",
        line.samples,
        members
    );
    for (int j = 0; j < line.count; j++) begin
      line_text = {
        line_text,
        $sformatf(
            ", zone %0d S %0d B %0d%s%s%s",
            line.zone[j],
            line.start[j],
            line.blend[j],
            line.coded[j] ? " coded" : "",
            line.paired[j] ? " paired" : "",
            line.inverted[j] ? " inverted" : ""
        )
      };
    end
    if (line.sta) begin
      line_text = {line_text, $sformatf(", STA h %0d rings", line.shift)};
      for (int f = 0; f < line.firings; f++) begin
        line_text = {
          line_text,
          $sformatf(
              " %0d (join %0d ramp %0d)",
              line.tx[f],
              line.join_depth[line.tx[f]],
              line.ramp_len[line.tx[f]]
          )
        };
      end
    end
    if (line_cfg_i.mode == MODE_IQ) line_text = {line_text, ", IQ"};
    load_zones(line);
    load_rings(line);
    iq_words = 0;
    if (line.sta && line.firings == 1) sta_single_lines++;
    if (line.sta && line.firings == NUM_RINGS) sta_full_lines++;
    for (int f = 0; f < line.firings; f++) begin
      run_firing(line, f, SHOT_A, 0, 1, range_acc, sat_acc);
    end
    for (int member = 0; member < members && !line.sta; member++) begin
      for (int j = 0; j < line.count; j++) begin
        bit pair_beside = 1'b0;
        for (int i = 0; i < line.count; i++) begin
          if (line.paired[i] && (i == j - 1 || i == j + 1)) pair_beside = 1'b1;
        end
        if (line.inverted[j] && pair_beside) inverted_beside_pair++;
        run_firing(line, j, SHOT_A, member, members, range_acc, sat_acc);
        if (fires_twice(line, j)) run_firing(line, j, SHOT_B, member, members, range_acc, sat_acc);
      end
    end
    wait (expected_words.size() == 0);

    // An IQ line carries 2 N / D payload words
    if (line_cfg_i.mode == MODE_IQ) begin
      repeat (IQ_DRAIN) @(negedge clk_i);
      check(iq_words == 2 * line.samples / (2 << line_cfg_i.decim), $sformatf(
            "%0d IQ words, decimation %0d", iq_words, 2 << line_cfg_i.decim));
    end
  endtask

  // Ramp lengths of 0 and 1, short, up to the longest and of a typical size
  function automatic int random_ramp(int typical);
    case (rnd() % 5)
      0: return 0;
      1: return 1;
      2: return rnd_range(2, 16);
      3: return rnd_range(17, 4095);
      default: return rnd_range(17, typical);
    endcase
  endfunction

  // Draws a zone set that passes the commit checks
  function automatic line_t random_line();
    line_t line;
    int    wanted = rnd_range(1, ZONES);
    int    zones[$];
    for (int j = 0; j < ZONES; j++) begin
      line.coded[j]    = 1'b0;
      line.paired[j]   = 1'b0;
      line.inverted[j] = 1'b0;
    end
    line.samples = LINE_STEP * rnd_range(LINE_MIN / LINE_STEP, LINE_MAX / LINE_STEP);
    line.start[0] = rnd_range(0, line.samples / 8);
    line.blend[0] = rnd_range(0, 4095);
    line.count = 1;
    for (int j = 1; j < wanted; j++) begin
      int low = line.start[j-1] + 1;
      int high;
      if (j >= 2 && line.start[j-1] + line.blend[j-1] > low)
        low = line.start[j-1] + line.blend[j-1];
      if (low >= line.samples) break;
      high = low + (line.samples - low) / (wanted - j);
      if (high >= line.samples) high = line.samples - 1;
      line.start[j] = rnd_range(low, high);
      line.blend[j] = random_ramp(400);
      line.count++;
    end
    for (int z = 0; z < ZONES; z++) zones.push_back(z);
    zones.shuffle();
    zones = zones[0:line.count-1];
    zones.sort();
    for (int j = 0; j < line.count; j++) line.zone[j] = zones[j];
    return line;
  endfunction

  function automatic line_t make_line(int samples, int count, int z0, int s0, int b0, int z1,
                                      int s1, int b1, int z2 = 0, int s2 = 0, int b2 = 0,
                                      int z3 = 0, int s3 = 0, int b3 = 0);
    line_t line;
    line.samples = samples;
    line.count = count;
    line.zone[0] = z0;
    line.start[0] = s0;
    line.blend[0] = b0;
    line.zone[1] = z1;
    line.start[1] = s1;
    line.blend[1] = b1;
    line.zone[2] = z2;
    line.start[2] = s2;
    line.blend[2] = b2;
    line.zone[3] = z3;
    line.start[3] = s3;
    line.blend[3] = b3;
    for (int j = 0; j < ZONES; j++) begin
      line.coded[j]    = 1'b0;
      line.paired[j]   = 1'b0;
      line.inverted[j] = 1'b0;
    end
    line.sta = 1'b0;
    line.firings = 0;
    return line;
  endfunction

  // One zone whose start and blend the STA line must ignore, and a firing
  // for every bit of the mask in ascending ring order. Every ring has a full
  // weight from depth 0 unless random_sta_ramps draws its apodization.
  function automatic line_t sta_line(int samples, int mask, int shift);
    line_t line = make_line(
        samples, 1, rnd_range(0, ZONES - 1), rnd_range(0, 4095), rnd_range(0, 4095), 0, 0, 0
    );
    line.sta   = 1'b1;
    line.shift = shift;
    for (int r = 0; r < MAX_RINGS; r++) begin
      line.join_depth[r] = 0;
      line.ramp_len[r]   = 0;
      if (r < NUM_RINGS && mask[r]) begin
        line.tx[line.firings] = r;
        line.firings++;
      end
    end
    return line;
  endfunction

  // Joins anywhere in the line, in any lane, and ramps of every length
  function automatic line_t random_sta_ramps(line_t line);
    for (int r = 0; r < NUM_RINGS; r++) begin
      case (rnd() % 4)
        0: line.join_depth[r] = 0;
        1: line.join_depth[r] = rnd_range(0, 64);
        default: line.join_depth[r] = rnd_range(0, (line.samples > 4095) ? 4095 : line.samples);
      endcase
      line.ramp_len[r] = random_ramp(600);
    end
    return line;
  endfunction

  function automatic line_t random_sta_line();
    int samples = LINE_STEP * rnd_range(LINE_MIN / LINE_STEP, LINE_MAX / LINE_STEP);
    int mask = 1 + int'(rnd() % ((1 << NUM_RINGS) - 1));
    return random_sta_ramps(sta_line(samples, mask, rnd_range(0, 3)));
  endfunction

  // Bit j of the mask codes and pairs the j-th zone fired
  function automatic line_t paired(line_t line, int mask);
    for (int j = 0; j < ZONES; j++) begin
      line.paired[j] = mask[j];
      line.coded[j]  = mask[j];
    end
    return line;
  endfunction

  // Bit j of the mask codes the j-th zone fired without a pair, which fires
  // it once. Paired and inverted zones keep their flags.
  function automatic line_t coded(line_t line, int mask);
    for (int j = 0; j < ZONES; j++) begin
      if (mask[j] && !line.inverted[j]) line.coded[j] = 1'b1;
    end
    return line;
  endfunction

  // Bit j of the mask inverts the j-th zone fired, which the commit allows
  // only for an uncoded zone, so it clears the code and pair of that zone
  function automatic line_t inverted(line_t line, int mask);
    for (int j = 0; j < ZONES; j++) begin
      line.inverted[j] = mask[j];
      if (mask[j]) begin
        line.coded[j]  = 1'b0;
        line.paired[j] = 1'b0;
      end
    end
    return line;
  endfunction

  function automatic line_t random_invert_line();
    line_t line = random_pair_line();
    case (rnd() % 4)
      0: return inverted(line, 4'b1111);
      1: return inverted(line, 4'b0001);
      default: return inverted(line, int'(rnd() % 16));
    endcase
  endfunction

  function automatic line_t random_pair_line();
    line_t line = random_line();
    case (rnd() % 4)
      0: return paired(line, 4'b1111);
      1: return paired(line, 4'b0001);
      default: return coded(paired(line, int'(rnd() % 16)), int'(rnd() % 16));
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    line_t four_zones;
    line_t shallow_zones;
    line_t sta_random;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h0001_0DCD);
    if (rng_state == 0) rng_state = 1;
    idle_inputs();
    zone_cfg_i = '0;
    ring_cfg_i = '0;
    foreach (sta_clipped_words[shift]) sta_clipped_words[shift] = 0;
    line_cfg_i = '0;
    line_cfg_i.mode = MODE_RF;
    foreach (rf_history[stage]) rf_history[stage] = '0;

    // Unwritten buffer contents, as after power-up
`ifndef ALB_RAM_MACROS
    for (int i = 0; i < BUF_WORDS; i++) begin
      logic [3*32-1:0] garbage;
      for (int part = 0; part < 3; part++) garbage[part*32+:32] = rnd();
      dut.u_line_buffer.g_flops.mem[i] = BUF_W'(garbage);
    end
`endif
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk_i);

    // Single zone, buffer untouched
    run_line(make_line(64, 1, 0, 0, 0, 0, 0, 0));
    run_line(make_line(LINE_MAX, 1, 2, 100, 50, 0, 0, 0));

    // A deep line leaves data above the end of the shallow line's first zone
    run_line(make_line(LINE_MAX, 2, 0, 0, 0, 1, 3000, 64));
    run_line(make_line(LINE_MAX, 2, 0, 0, 0, 1, 1200, 64));
    run_line(make_line(2048, 3, 0, 10, 0, 1, 1201, 63, 2, 1500, 3));

    // Crossfade cut at the last sample of the line
    run_line(make_line(1024, 2, 1, 0, 0, 3, 1014, 64));
    run_line(make_line(1024, 3, 0, 0, 0, 1, 500, 1, 2, 1023, 4095));

    // Four zones with zero, one and long crossfades
    run_line(make_line(LINE_MAX, 4, 0, 0, 7, 1, 1000, 0, 2, 1001, 1, 3, 1003, 4095));
    run_line(make_line(800, 4, 0, 3, 0, 1, 99, 37, 2, 137, 100, 3, 237, 600));

    for (int n = 0; n < RANDOM_LINES; n++) begin
      run_line(random_line());
    end

    // Pairs in the first zone take full weight whatever their start
    run_line(paired(make_line(LINE_MAX, 1, 2, 0, 0, 0, 0, 0), 4'b0001));
    run_line(paired(make_line(512, 1, 0, 300, 50, 0, 0, 0), 4'b0001));
    run_line(paired(make_line(2048, 2, 0, 700, 100, 1, 1200, 64), 4'b0001));

    // Pairs after a crossfade take the ramp of their zone
    run_line(paired(make_line(LINE_MAX, 2, 0, 0, 0, 1, 1000, 64), 4'b0010));
    run_line(paired(make_line(1024, 2, 1, 0, 0, 3, 1014, 64), 4'b0011));
    run_line(paired(make_line(1024, 3, 0, 0, 0, 1, 500, 1, 2, 1023, 4095), 4'b0110));

    // Four zones with pairs in the middle and at the end
    four_zones = make_line(LINE_MAX, 4, 0, 0, 7, 1, 1000, 0, 2, 1001, 1, 3, 1003, 4095);
    run_line(paired(four_zones, 4'b1010));
    run_line(paired(make_line(800, 4, 0, 3, 0, 1, 99, 37, 2, 137, 100, 3, 237, 600), 4'b0110));
    run_line(paired(make_line(800, 4, 0, 3, 0, 1, 99, 37, 2, 137, 100, 3, 237, 600), 4'b1111));

    // Pair sums that clip in the final rounding
    values = VALUES_HIGH;
    run_line(paired(make_line(LINE_MAX, 1, 1, 200, 30, 0, 0, 0), 4'b0001));
    values = VALUES_LOW;
    run_line(paired(make_line(1024, 2, 0, 0, 0, 3, 400, 200), 4'b0011));
    values = VALUES_HIGH;
    run_line(paired(make_line(800, 4, 0, 3, 0, 1, 99, 37, 2, 137, 100, 3, 237, 600), 4'b1111));
    values = VALUES_RANDOM;
    check(clipped_words > 0, "no line word clipped in the final rounding");

    for (int n = 0; n < RANDOM_PAIR_LINES; n++) begin
      run_line(random_pair_line());
    end

    shallow_zones = make_line(800, 4, 0, 3, 0, 1, 99, 37, 2, 137, 100, 3, 237, 600);

    // Inverted zones first and alone take full weight whatever their start
    run_line(inverted(make_line(LINE_MAX, 1, 3, 0, 0, 0, 0, 0), 4'b0001));
    run_line(inverted(make_line(512, 1, 1, 300, 50, 0, 0, 0), 4'b0001));
    run_line(inverted(make_line(2048, 2, 0, 700, 100, 1, 1200, 64), 4'b0001));

    // Later inverted zones take the ramp of their zone, beside pairs
    run_line(inverted(make_line(LINE_MAX, 2, 0, 0, 0, 1, 1000, 64), 4'b0010));
    run_line(inverted(paired(make_line(1024, 2, 1, 0, 0, 3, 1014, 64), 4'b0001), 4'b0010));
    run_line(inverted(paired(make_line(1024, 2, 1, 0, 0, 3, 1014, 64), 4'b0010), 4'b0001));
    run_line(inverted(paired(four_zones, 4'b0101), 4'b1010));
    run_line(inverted(paired(shallow_zones, 4'b1001), 4'b0110));

    // Linear echoes that cancel, with ties in the rounding
    values = VALUES_NEGATED;
    run_line(inverted(make_line(LINE_MAX, 1, 0, 0, 0, 0, 0, 0), 4'b0001));
    run_line(inverted(paired(shallow_zones, 4'b0100), 4'b1011));

    // Inverted sums that clip in the final rounding
    values = VALUES_HIGH;
    run_line(inverted(make_line(LINE_MAX, 1, 2, 200, 30, 0, 0, 0), 4'b0001));
    values = VALUES_LOW;
    run_line(inverted(paired(make_line(1024, 2, 0, 0, 0, 3, 400, 200), 4'b0001), 4'b0010));
    values = VALUES_HIGH;
    run_line(inverted(paired(shallow_zones, 4'b0010), 4'b1101));
    values = VALUES_RANDOM;

    for (int n = 0; n < RANDOM_INVERT_LINES; n++) begin
      if (n % 3 == 2) values = VALUES_NEGATED;
      run_line(random_invert_line());
      values = VALUES_RANDOM;
    end

    // Doppler lines. Flags raised in one member stay set in the later
    // members and clear at the next line's first firing.
    flag_member = 0;
    run_line(make_line(1024, 1, 0, 0, 0, 0, 0, 0), 4);
    run_line(make_line(800, 2, 1, 0, 0, 2, 300, 40), 3);
    flag_member = 1;
    run_line(make_line(800, 4, 0, 3, 0, 1, 99, 37, 2, 137, 100, 3, 237, 600), 3);
    flag_member = -1;
    run_line(make_line(LINE_MIN, 1, 3, 0, 0, 0, 0, 0), MEMBERS_MAX);
    run_line(inverted(coded(paired(shallow_zones, 4'b0001), 4'b0110), 4'b1000), 3);
    for (int n = 0; n < RANDOM_ENSEMBLES; n++) begin
      flag_member = (n % 2 == 0) ? -1 : 0;
      run_line((n % 3 == 0) ? random_invert_line() : random_pair_line(), rnd_range(2, 4));
    end
    flag_member = -1;

    // STA lines of one firing, which leave the buffer alone, of alternate
    // rings at every output shift and of every ring of the build
    run_line(sta_line(LINE_MAX, 1, 0));
    run_line(random_sta_ramps(sta_line(1024, 1 << (NUM_RINGS - 1), 2)));
    for (int shift = 0; shift < 4; shift++) begin
      run_line(random_sta_ramps(sta_line(2048, 'h55 << (shift % 2), shift)));
    end
    run_line(random_sta_ramps(sta_line(LINE_MAX, (1 << NUM_RINGS) - 1, 3)));
    run_line(random_sta_ramps(sta_line(LINE_MIN, (1 << NUM_RINGS) - 1, 1)));

    // Full-scale echoes in every firing clip at h = 0 and never at h = 3
    quiet_flags = 1'b1;
    values = VALUES_HIGH;
    run_line(sta_line(1024, (1 << NUM_RINGS) - 1, 0));
    run_line(sta_line(1024, (1 << NUM_RINGS) - 1, 3));
    values = VALUES_LOW;
    run_line(sta_line(512, 'h6, 0));
    run_line(sta_line(512, (1 << NUM_RINGS) - 1, 3));
    values = VALUES_RANDOM;
    quiet_flags = 1'b0;
    check(sta_clipped_words[0] > 0, "no STA line clipped at h = 0");
    check(sta_clipped_words[3] == 0, $sformatf(
          "%0d STA words clipped at h = 3", sta_clipped_words[3]));

    // STA lines between zoned, paired and inverted lines, with the
    // demodulator in IQ mode behind every third one
    for (int n = 0; n < RANDOM_STA_LINES; n++) begin
      sta_random = random_sta_line();
      if (n % 3 == 1) begin
        repeat (IQ_DRAIN) @(negedge clk_i);
        line_cfg_i.mode = MODE_IQ;
        line_cfg_i.decim = decim_e'(rnd_range(0, 2));
        line_cfg_i.nco = NCO_W'(rnd());
        line_cfg_i.samples = DEPTH_W'(sta_random.samples);
        sta_iq_lines++;
      end
      run_line(sta_random);
      line_cfg_i.mode = MODE_RF;
      case (n % 3)
        0: run_line(random_line());
        1: run_line(random_pair_line());
        default: run_line(random_invert_line());
      endcase
    end
    $display("tb_blend: STA lines of one firing %0d, of every ring %0d, in IQ mode %0d",
             sta_single_lines, sta_full_lines, sta_iq_lines);
    $display("tb_blend: STA samples on a ramp %0d, clipped words at h = 0 .. 3: %0d %0d %0d %0d",
             sta_ramp_samples, sta_clipped_words[0], sta_clipped_words[1], sta_clipped_words[2],
             sta_clipped_words[3]);
    check(sta_single_lines > 0 && sta_full_lines > 0 && sta_ramp_samples > 0 && sta_iq_lines > 0,
          "an STA case was never exercised");

    check(carried_flag_firings > 0, "no flag was carried into a later member");
    check(coded_single_firings > 0, "no coded firing without a pair");

    $display("tb_blend: inverted shot B in the first zone %0d, beside a pair %0d",
             inverted_first_zone, inverted_beside_pair);
    $display("tb_blend: coded firings without a pair %0d, firings with carried flags %0d",
             coded_single_firings, carried_flag_firings);
    $display("tb_blend: inverted samples at full weight %0d, on a ramp %0d, clipped words %0d",
             inverted_full_samples, inverted_ramp_samples, inverted_clipped_words);
    check(
        inverted_first_zone > 0 && inverted_ramp_samples > 0 && inverted_full_samples > 0 &&
              inverted_clipped_words > 0 && inverted_beside_pair > 0,
        "an inverted case was never exercised");

    repeat (10) @(negedge clk_i);
    $display("tb_blend: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule

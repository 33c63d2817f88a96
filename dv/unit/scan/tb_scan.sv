// =============================================================================
// tb_scan.sv : scan sequencer testbench with encoder and sequencing model
// =============================================================================

module tb_scan
  import alb_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  localparam int NUM_RINGS = rings_of(BUILD);
  localparam int SPC = spc_of(BUILD);
  localparam int WATCHDOG = 3_000_000;
  localparam int HIST = 64;
  localparam int FIRE_LATENCY = TX_LATENCY - FIRE_TO_T0;
  localparam int DONE_EXTRA = 20;
  localparam int MAX_ERRORS = 50;

  // A step meets the line state, the credit and the commit decision in this
  // cycle after its first sampling edge.
  localparam int DECIDE = 19;

  // An accepted encoder level reaches the decoder this many cycles after its
  // first sampling edge, and the decoder adopts, without counting, every level
  // that reaches it in the first DECODER_SETTLE cycles after reset.
  localparam int ENC_TO_DECODER = 16;
  localparam int DECODER_SETTLE = 32;

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           enc_a = 1'b0;
  logic                           enc_b = 1'b0;
  logic                           enc_index = 1'b0;
  line_cfg_t                      line_cfg;
  zone_cfg_t    [      ZONES-1:0] zone_cfg;
  code_cfg_t    [      ZONES-1:0] code_cfg;
  doppler_cfg_t                   doppler_cfg;
  scan_cfg_t                      scan_cfg;
  enc_cfg_t                       enc_cfg = '0;
  logic                           scan_enable = 1'b0;
  logic                           enc_preset = 1'b0;
  logic                           scan_rd_en;
  logic         [SCAN_ADDR_W-1:0] scan_rd_addr;
  logic signed  [      POS_W-1:0] scan_rd_data = '0;
  logic                           commit_ready = 1'b0;
  logic                           commit_apply;
  logic                           commit_done = 1'b0;
  logic                           commit_scan = 1'b0;
  line_cfg_t                      commit_line;
  zone_cfg_t    [      ZONES-1:0] commit_zone;
  scan_cfg_t                      commit_scan_cfg;
  logic                           commit_swap;
  logic                           credit = 1'b1;
  logic                           firing_done = 1'b0;
  logic                           line_done = 1'b0;
  fire_t                          fire;
  line_meta_t                     meta;
  logic                           ev_fired;
  logic                           ev_refused;
  logic                           ev_illegal;
  logic                           pri_late;
  logic                           ev_pri_late;
  logic signed  [      POS_W-1:0] enc_position;
  logic signed  [      POS_W-1:0] index_position;
  logic         [           31:0] line_number;
  logic         [           31:0] timestamp;
  logic                           line_in_flight;
  logic                           scan_armed;
  logic                           reverse;

  always #8 clk = ~clk;

  alb_scan_seq #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .enc_a_i          (enc_a),
      .enc_b_i          (enc_b),
      .enc_index_i      (enc_index),
      .line_cfg_i       (line_cfg),
      .zone_cfg_i       (zone_cfg),
      .code_cfg_i       (code_cfg),
      .doppler_cfg_i    (doppler_cfg),
      .scan_cfg_i       (scan_cfg),
      .enc_cfg_i        (enc_cfg),
      .scan_enable_i    (scan_enable),
      .enc_preset_i     (enc_preset),
      .scan_rd_en_o     (scan_rd_en),
      .scan_rd_addr_o   (scan_rd_addr),
      .scan_rd_data_i   (scan_rd_data),
      .commit_ready_i   (commit_ready),
      .commit_line_i    (commit_line),
      .commit_zone_i    (commit_zone),
      .commit_scan_cfg_i(commit_scan_cfg),
      .commit_swap_i    (commit_swap),
      .commit_apply_o   (commit_apply),
      .commit_done_i    (commit_done),
      .commit_scan_i    (commit_scan),
      .credit_i         (credit),
      .firing_done_i    (firing_done),
      .line_done_i      (line_done),
      .fire_o           (fire),
      .meta_o           (meta),
      .ev_fired_o       (ev_fired),
      .ev_refused_o     (ev_refused),
      .ev_illegal_o     (ev_illegal),
      .pri_late_o       (pri_late),
      .ev_pri_late_o    (ev_pri_late),
      .enc_position_o   (enc_position),
      .index_position_o (index_position),
      .line_number_o    (line_number),
      .timestamp_o      (timestamp),
      .line_in_flight_o (line_in_flight),
      .scan_armed_o     (scan_armed),
      .reverse_o        (reverse)
  );

  // ===========================================================================
  // Register file stand-in
  // ===========================================================================
  typedef struct {
    line_cfg_t             line;
    zone_cfg_t [ZONES-1:0] zone;
    code_cfg_t [ZONES-1:0] code;
    doppler_cfg_t          doppler;
    scan_cfg_t             scan;
    int                    positions[SCAN_ENTRIES];
  } cfg_set_t;

  cfg_set_t active;
  cfg_set_t shadow;
  bit       shadow_dirty = 1'b0;
  int       ready_countdown = 0;
  int       commits_applied = 0;
  int       commits_swapped = 0;

  assign line_cfg        = active.line;
  assign zone_cfg        = active.zone;
  assign code_cfg        = active.code;
  assign doppler_cfg     = active.doppler;
  assign scan_cfg        = active.scan;

  // The committed set is the shadow, which the cases change only while no
  // commit is requested or ready.
  assign commit_line     = shadow.line;
  assign commit_zone     = shadow.zone;
  assign commit_scan_cfg = shadow.scan;
  assign commit_swap     = shadow_dirty;

  always @(posedge clk) begin
    if (scan_rd_en) begin
      scan_rd_data <= POS_W'(active.positions[scan_rd_addr]);
    end
  end

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  int cycle = 0;
  int reset_cycle = 0;
  int commit_cycle = 0;
  int passed = 0;
  int failed = 0;
  int unsigned seed = 1;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_scan: build %0d cycle %0d: %s", BUILD, cycle, what);
      if (failed >= MAX_ERRORS) begin
        $display("tb_scan: %0d passed, %0d failed", passed, failed);
        $fatal(1, "tb_scan: stopped after %0d failures", failed);
      end
    end
  endfunction

  // ===========================================================================
  // Model
  // ===========================================================================
  typedef struct {
    int         at;
    fire_t      fire;
    line_meta_t meta;
    bit         late;
  } expect_t;

  typedef fire_t fire_list_t[$];

  logic       [2:0] pins_at                             [        HIST];
  int               filter_at                           [        HIST];
  bit               preset_at                           [        HIST];
  bit               accepted_a = 1'b0;
  bit               accepted_b = 1'b0;
  bit               accepted_index = 1'b0;
  int               model_count = 0;
  int               model_index_pos = 0;
  int               model_extreme = 0;
  bit               model_reverse = 1'b0;
  bit               model_armed = 1'b0;
  bit               model_done                          [SCAN_ENTRIES];
  bit               model_busy = 1'b0;
  bit               model_frame = 1'b1;
  bit               model_out_flight = 1'b0;
  bit               model_apply_q = 1'b0;
  int               model_last_fire = -100_000_000;
  int               model_lines = 0;
  int               model_strobes = 0;
  int               model_illegal = 0;
  int               model_refused = 0;
  cfg_set_t         model_cfg;
  expect_t          expected                            [           $];
  fire_t            plan                                [           $];
  int               plan_dead = 0;
  int               plan_pri = 0;
  int               line_start = 0;
  int               line_base = 0;
  bit               model_pri_late = 1'b0;
  int               model_late = 0;

  int               seen_illegal = 0;
  int               seen_refused = 0;
  int               seen_fired = 0;
  int               last_pin_edge = 0;
  bit               probe_latency = 1'b0;
  int               latency_probes = 0;
  line_meta_t       last_meta;
  fire_t            seen_fires                          [           $];
  int               seen_gaps                           [           $];
  int               seen_members                        [           $];
  int               seen_late = 0;
  int               late_mark = 0;
  int               last_done = -1;

  // datapath stand-in
  int               done_at                             [           $];
  bit               done_last                           [           $];
  int               line_done_at = -1;
  int               line_done_delay = LINE_DONE_LATENCY;
  int               slow_member = -1;
  int               slow_extra = 0;

  function automatic int phase_of(bit a, bit b);
    logic [1:0] levels;
    levels = {a, b};
    case (levels)
      2'b00:   return 0;
      2'b10:   return 1;
      2'b11:   return 2;
      default: return 3;
    endcase
  endfunction

  // A level is accepted when the F + 1 samples from its first sampling edge on
  // all agree, F being the filter setting when the decision falls due.
  function automatic bit accepted_level(int channel, int first_edge, int filter, output bit level);
    level = pins_at[first_edge%HIST][channel];
    for (int k = 1; k <= filter; k++) begin
      if (pins_at[(first_edge+k)%HIST][channel] != level) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int entries_at_or_below(int position);
    int count;
    count = 0;
    for (int i = 0; i < model_cfg.scan.count; i++) begin
      if (model_cfg.positions[i] <= position) count++;
    end
    return count;
  endfunction

  function automatic bit zone_coded(int zone);
    return model_cfg.code[zone].coded;
  endfunction

  function automatic bit zone_paired(int zone);
    return model_cfg.code[zone].coded && model_cfg.code[zone].paired;
  endfunction

  function automatic bit zone_inverted(int zone);
    return model_cfg.code[zone].inverted;
  endfunction

  // transmit mask bits of the rings the build has
  function automatic logic [MAX_RINGS-1:0] build_rings(logic [MAX_RINGS-1:0] mask);
    logic [MAX_RINGS-1:0] rings;
    rings = '0;
    for (int t = 0; t < NUM_RINGS; t++) rings[t] = mask[t];
    return rings;
  endfunction

  // One firing per transmitting ring, lowest ring first, each over the whole
  // line with the line's one zone
  function automatic fire_list_t sta_plan(cfg_set_t cfg);
    fire_list_t firings;
    int zone;
    int samples;
    int count;
    samples = int'(cfg.line.samples);
    count = $countones(build_rings(cfg.line.sta_mask));
    zone = 0;
    for (int z = ZONES - 1; z >= 0; z--) begin
      if (cfg.line.zone_mask[z]) zone = z;
    end
    for (int t = 0; t < NUM_RINGS; t++) begin
      fire_t f;
      if (!cfg.line.sta_mask[t]) continue;
      f             = '0;
      f.valid       = 1'b1;
      f.zone        = ZONE_W'(zone);
      f.line_first  = firings.size() == 0;
      f.first       = firings.size() == 0;
      f.last        = firings.size() == count - 1;
      f.last_member = 1'b1;
      f.shot        = SHOT_A;
      f.first_zone  = 1'b1;
      f.end_sample  = DEPTH_W'(samples);
      f.prev_end    = DEPTH_W'((firings.size() == 0) ? 0 : samples);
      f.out_words   = WORD_W'(samples / SPC);
      f.beam_words  = WORD_W'(samples / SPC);
      f.sta         = 1'b1;
      f.tx_ring     = RING_W'(t);
      f.sta_shift   = cfg.line.sta_shift;
      firings.push_back(f);
    end
    return firings;
  endfunction

  // Firings of one member of the line, zones in ascending order and each
  // shot B right after its shot A
  function automatic fire_list_t member_plan(cfg_set_t cfg);
    fire_list_t firings;
    int zones[$];
    int samples;
    int end_sample;
    int prev_end;
    int words;
    if (cfg.line.sta) return sta_plan(cfg);
    samples = int'(cfg.line.samples);
    for (int z = 0; z < ZONES; z++) begin
      if (cfg.line.zone_mask[z]) zones.push_back(z);
    end
    prev_end = 0;
    foreach (zones[j]) begin
      int shots;
      bit coded;
      bit paired;
      bit inverted;
      if (j == zones.size() - 1) begin
        end_sample = samples;
      end else begin
        end_sample = int'(cfg.zone[zones[j+1]].start_depth) + int'(cfg.zone[zones[j+1]].blend_len);
        if (end_sample > samples) end_sample = samples;
      end
      words = (end_sample + SPC - 1) / SPC;
      coded = cfg.code[zones[j]].coded;
      paired = coded && cfg.code[zones[j]].paired;
      inverted = cfg.code[zones[j]].inverted;
      shots = (paired || inverted) ? 2 : 1;
      for (int shot = 0; shot < shots; shot++) begin
        fire_t f;
        f             = '0;
        f.valid       = 1'b1;
        f.zone        = ZONE_W'(zones[j]);
        f.line_first  = (j == 0) && (shot == 0);
        f.first       = (j == 0) && (shot == 0);
        f.last        = (j == zones.size() - 1) && (shot == shots - 1);
        f.last_member = 1'b1;
        f.shot        = (shot == 0) ? SHOT_A : SHOT_B;
        f.coded       = coded;
        f.paired      = paired;
        f.invert      = (shot == 1) && inverted;
        f.first_zone  = (j == 0);
        f.end_sample  = DEPTH_W'(end_sample);
        f.prev_end    = DEPTH_W'((shot == 0) ? prev_end : end_sample);
        f.out_words   = WORD_W'(words);
        f.beam_words  = WORD_W'(coded ? words + 256 / SPC : words);
        firings.push_back(f);
      end
      prev_end = end_sample;
    end
    return firings;
  endfunction

  // Members of a line, one for a line without the Doppler or compound flag
  function automatic int members_of(cfg_set_t cfg);
    return (cfg.line.doppler || cfg.line.compound) ? int'(cfg.doppler.ensemble) : 1;
  endfunction

  // Cycles from one member's first strobe to the next one's by the dead-time
  // rule, with the firing lengths of the datapath stand-in
  function automatic int member_duration(cfg_set_t cfg);
    fire_list_t firings;
    int cycles;
    firings = member_plan(cfg);
    cycles  = 0;
    foreach (firings[k]) begin
      cycles += FIRE_TO_T0 + int'(firings[k].beam_words) + DONE_EXTRA + int'(cfg.line.dead_time) + 1;
    end
    return cycles;
  endfunction

  function automatic void plan_line(int crossing_cycle, int entry, bit reverse_crossing);
    fire_list_t firings;
    int members;
    expect_t first;
    firings = member_plan(model_cfg);
    members = members_of(model_cfg);
    plan.delete();
    for (int m = 0; m < members; m++) begin
      foreach (firings[k]) begin
        fire_t f;
        f = firings[k];
        f.line_first = f.first && (m == 0);
        f.member = MEMBER_W'(m);
        f.last_member = (m == members - 1);
        plan.push_back(f);
      end
    end
    plan_dead = int'(model_cfg.line.dead_time);
    plan_pri = int'(model_cfg.doppler.pri);
    first.at = crossing_cycle + FIRE_LATENCY - DECIDE;
    first.fire = plan.pop_front();
    first.late = 1'b0;
    first.meta = '0;
    first.meta.line_number = 32'(model_lines - line_base);
    first.meta.position = POS_W'(model_cfg.positions[entry]);
    first.meta.reverse = reverse_crossing;
    first.meta.zone_mask = model_cfg.line.zone_mask;
    first.meta.timestamp = 32'(first.at - reset_cycle);
    first.meta.mode = model_cfg.line.mode;
    first.meta.doppler = model_cfg.line.doppler;
    first.meta.decim = model_cfg.line.decim;
    first.meta.gate = model_cfg.line.doppler ? model_cfg.doppler.gate : '0;
    first.meta.samples = model_cfg.line.samples;
    first.meta.sta = model_cfg.line.sta;
    first.meta.sta_mask = model_cfg.line.sta ? build_rings(model_cfg.line.sta_mask) : '0;
    first.meta.compound = model_cfg.line.compound;
    first.meta.ensemble = model_cfg.line.compound ? model_cfg.doppler.ensemble : '0;
    first.meta.bmode = model_cfg.line.bmode;
    for (int z = 0; z < ZONES; z++) begin
      first.meta.coded_mask[z] = model_cfg.line.zone_mask[z] && zone_coded(z);
      first.meta.paired_mask[z] = model_cfg.line.zone_mask[z] && zone_paired(z);
      first.meta.inverted_mask[z] = model_cfg.line.zone_mask[z] && zone_inverted(z);
    end
    line_start = first.at;
    expected.push_back(first);
    model_lines++;
  endfunction

  task automatic model_cycle(int c);
    int first_edge;
    int filter;
    bit level;
    bit new_a;
    bit new_b;
    bit new_index;
    int diff;
    bit up;
    bit down;
    bit index_rise;
    bit load;
    bit apply;
    bit swap;
    int distance;
    int entries;
    int crossing;
    bit along;
    bit adopt;

    // encoder
    first_edge = c - DECIDE;
    adopt = (first_edge + ENC_TO_DECODER - reset_cycle <= DECODER_SETTLE);
    filter = filter_at[(first_edge+FILTER_PAD)%HIST];
    new_a = accepted_a;
    new_b = accepted_b;
    new_index = accepted_index;
    if (accepted_level(1, first_edge, filter, level)) new_a = level;
    if (accepted_level(0, first_edge, filter, level)) new_b = level;
    if (accepted_level(2, first_edge, filter, level)) new_index = level;
    diff = adopt ? 0 : (phase_of(new_a, new_b) - phase_of(accepted_a, accepted_b) + 4) % 4;
    up   = (diff == 1);
    down = (diff == 3);
    if (diff == 2) model_illegal++;
    index_rise = !adopt && new_index && !accepted_index;
    accepted_a = new_a;
    accepted_b = new_b;
    accepted_index = new_index;
    load = preset_at[(c-2)%HIST] || (index_rise && enc_cfg.index_preset);
    if (index_rise) model_index_pos = model_count;

    // direction
    if (load) begin
      model_count = int'(enc_cfg.preset);
      model_extreme = model_count;
      up = 1'b0;
      down = 1'b0;
    end else if (up || down) begin
      model_count += up ? 1 : -1;
      distance = (enc_cfg.reverse_distance == 0) ? 1 : int'(enc_cfg.reverse_distance);
      if (!model_reverse) begin
        if (model_count > model_extreme) begin
          model_extreme = model_count;
        end else if (model_extreme - model_count >= distance) begin
          model_reverse = 1'b1;
          model_extreme = model_count;
          model_frame   = 1'b1;
          foreach (model_done[i]) model_done[i] = 1'b0;
        end
      end else begin
        if (model_count < model_extreme) begin
          model_extreme = model_count;
        end else if (model_count - model_extreme >= distance) begin
          model_reverse = 1'b0;
          model_extreme = model_count;
          model_frame   = 1'b1;
          foreach (model_done[i]) model_done[i] = 1'b0;
        end
      end
    end

    // commit, decided in this cycle and seen at commit_apply_o in the next
    apply = commit_ready && !model_apply_q && !model_busy && (!scan_enable || model_frame);
    if (model_apply_q || commit_apply) begin
      check(model_apply_q == commit_apply, $sformatf(
            "commit apply expected %0b seen %0b", model_apply_q, commit_apply));
    end
    model_apply_q = apply;
    swap = 1'b0;
    if (apply) begin
      swap = shadow_dirty || (shadow.scan.count != model_cfg.scan.count);
      model_cfg = shadow;
    end

    // crossing
    entries = int'(model_cfg.scan.count);
    if (swap || !scan_enable || load) model_armed = 1'b0;
    if (model_armed && (up || down)) begin
      crossing = -1;
      for (int i = 0; i < entries; i++) begin
        if (model_cfg.positions[i] == (up ? model_count : model_count + 1)) crossing = i;
      end
      if (crossing >= 0) begin
        along = up ? !model_reverse : model_reverse;
        if (along && (up || model_cfg.scan.bidirectional) && !model_done[crossing]) begin
          model_done[crossing] = 1'b1;
          if (model_busy || (c - model_last_fire < int'(model_cfg.line.min_period)) || !credit) begin
            model_refused++;
          end else begin
            model_busy = 1'b1;
            model_frame = 1'b0;
            model_last_fire = c;
            plan_line(c, crossing, down);
          end
        end
        if (along && (up ? (crossing == entries - 1) : (crossing == 0))) model_frame = 1'b1;
      end
    end

    // arming, with the entries behind the count taken as passed in this sweep
    if (!model_armed && scan_enable && entries > 0 &&
        (model_count < model_cfg.positions[0] || model_count >= model_cfg.positions[entries-1])) begin
      int position_index;
      position_index = entries_at_or_below(model_count);
      model_armed = 1'b1;
      for (int i = 0; i < SCAN_ENTRIES; i++) begin
        model_done[i] = model_reverse ? (i >= position_index) : (i < position_index);
      end
    end

    // Later firings and line end. A member starts at F_0 + m PRI, or when the
    // dead time after the previous member ends if that is later.
    if (firing_done && plan.size() != 0) begin
      expect_t next;
      int      due;
      next.at   = c + plan_dead + 1;
      next.fire = plan.pop_front();
      next.meta = '0;
      next.late = 1'b0;
      if (next.fire.first) begin
        due = line_start + int'(next.fire.member) * plan_pri;
        next.late = next.at > due;
        if (due > next.at) next.at = due;
      end
      expected.push_back(next);
    end
    if (line_done) model_busy = 1'b0;
  endtask

  task automatic check_outputs(int c);
    expect_t want;
    while (expected.size() != 0 && expected[0].at < c) begin
      want = expected.pop_front();
      check(1'b0, $sformatf(
            "fire of zone %0d expected at cycle %0d did not come", want.fire.zone, want.at));
    end
    if (expected.size() != 0 && expected[0].at == c) begin
      want = expected.pop_front();
      // M in the metadata belongs to compound lines, other lines may carry any value
      if (!want.meta.compound) want.meta.ensemble = meta.ensemble;
      check(fire == want.fire, $sformatf("fire expected %p seen %p", want.fire, fire));
      seen_fires.push_back(fire);
      check(ev_fired == want.fire.line_first, "ev_fired must pulse with the line's first strobe");
      check(ev_pri_late == want.late, $sformatf(
            "PRI-late event expected %0b seen %0b with member %0d",
            want.late,
            ev_pri_late,
            want.fire.member
            ));
      if (want.late) model_late++;
      if (want.fire.line_first) begin
        model_strobes++;
        model_pri_late = 1'b0;
        check(meta == want.meta, $sformatf("meta expected %p seen %p", want.meta, meta));
        check(line_number == 32'(model_strobes - line_base), $sformatf(
              "line number expected %0d seen %0d", model_strobes - line_base, line_number));
        model_out_flight = 1'b1;
        last_meta = meta;
        if (probe_latency) begin
          latency_probes++;
          check(c - last_pin_edge == FIRE_LATENCY, $sformatf(
                "pin edge %0d to fire strobe %0d is %0d cycles, expected %0d",
                last_pin_edge,
                c,
                c - last_pin_edge,
                FIRE_LATENCY
                ));
        end
      end
      if (want.late) model_pri_late = 1'b1;
    end else if (fire.valid || ev_fired || ev_pri_late) begin
      check(1'b0, $sformatf("unexpected fire strobe %p, PRI-late event %0b", fire, ev_pri_late));
    end
    if (pri_late != model_pri_late) begin
      check(1'b0, $sformatf("PRI-late flag expected %0b seen %0b", model_pri_late, pri_late));
    end
    if (line_in_flight != (model_out_flight && !(fire.valid && fire.line_first))) begin
      check(1'b0, $sformatf("line_in_flight seen %0b", line_in_flight));
    end
    if (timestamp != 32'(c - reset_cycle)) begin
      check(1'b0, $sformatf("timestamp expected %0d seen %0d", c - reset_cycle, timestamp));
    end
    if (ev_illegal) seen_illegal++;
    if (ev_refused) seen_refused++;
    if (ev_fired) seen_fired++;
    if (ev_pri_late) seen_late++;
    if (line_done) model_out_flight = 1'b0;
  endtask

  task automatic stand_in(int c);
    // commit handshake
    commit_done <= commit_apply;
    commit_scan <= commit_apply && shadow_dirty;
    if (commit_apply) begin
      commit_cycle = c - 1;
      active <= shadow;
      commit_ready <= 1'b0;
      commits_applied++;
      if (shadow_dirty) commits_swapped++;
      shadow_dirty = 1'b0;
    end
    if (ready_countdown > 0) begin
      ready_countdown--;
      if (ready_countdown == 0) commit_ready <= 1'b1;
    end

    // Datapath, with a coded firing as long as its beam words. The firings of
    // slow_member take slow_extra cycles more.
    if (fire.valid) begin
      if (last_done >= 0 && !fire.first) seen_gaps.push_back(c - last_done);
      if (fire.first) seen_members.push_back(c);
      done_at.push_back(
          c + FIRE_TO_T0 + int'(fire.beam_words) + DONE_EXTRA +
                        ((int'(fire.member) == slow_member) ? slow_extra : 0));
      done_last.push_back(fire.last && fire.last_member);
    end
    firing_done <= 1'b0;
    if (done_at.size() != 0 && done_at[0] == c + 1) begin
      void'(done_at.pop_front());
      firing_done <= 1'b1;
      last_done = c + 1;
      if (done_last.pop_front()) line_done_at = c + 1 + line_done_delay;
    end
    line_done <= (line_done_at == c + 1);
  endtask

  // A reset ends the line in flight, and the encoder count restarts at 0 from
  // the levels the pins hold, which the cases keep still around a reset
  task automatic reset_state();
    expected.delete();
    plan.delete();
    accepted_a       = 1'b0;
    accepted_b       = 1'b0;
    accepted_index   = 1'b0;
    model_count      = 0;
    model_extreme    = 0;
    model_reverse    = 1'b0;
    model_index_pos  = 0;
    model_armed      = 1'b0;
    model_busy       = 1'b0;
    model_frame      = 1'b1;
    model_out_flight = 1'b0;
    model_apply_q    = 1'b0;
    model_last_fire  = -100_000_000;
    model_pri_late   = 1'b0;
    model_strobes    = model_lines;
    line_base        = model_lines;
    done_at.delete();
    done_last.delete();
    line_done_at = -1;
    last_done    = -1;
    firing_done <= 1'b0;
    line_done   <= 1'b0;
    commit_done <= 1'b0;
    commit_scan <= 1'b0;
  endtask

  always @(posedge clk) begin
    int c;
    c = cycle;
    pins_at[(c+1)%HIST] = {enc_index, enc_a, enc_b};
    filter_at[c%HIST] = int'(enc_cfg.filter);
    preset_at[c%HIST] = enc_preset;
    if (rst_n) begin
      check_outputs(c);
      model_cycle(c);
      stand_in(c);
    end else begin
      reset_state();
    end
    cycle = cycle + 1;
  end

  // ===========================================================================
  // Encoder
  // ===========================================================================
  int enc_phase = 0;
  int pin_position = 0;

  task automatic tick(int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic void drive_phase();
    case (enc_phase)
      0: {enc_a, enc_b} = 2'b00;
      1: {enc_a, enc_b} = 2'b10;
      2: {enc_a, enc_b} = 2'b11;
      default: {enc_a, enc_b} = 2'b01;
    endcase
    last_pin_edge = cycle + 1;
  endfunction

  task automatic enc_step(bit up, int hold);
    enc_phase = (enc_phase + (up ? 1 : 3)) % 4;
    pin_position += up ? 1 : -1;
    drive_phase();
    tick(hold);
  endtask

  task automatic enc_goto(int target, int hold);
    while (pin_position != target) enc_step(target > pin_position, hold);
  endtask

  // both channels at once, which the decoder must count as illegal
  task automatic enc_illegal(int hold);
    enc_phase = (enc_phase + 2) % 4;
    drive_phase();
    tick(hold);
  endtask

  task automatic enc_glitch(int channel, int width, int hold);
    case (channel)
      0: enc_a = !enc_a;
      1: enc_b = !enc_b;
      default: enc_index = !enc_index;
    endcase
    tick(width);
    case (channel)
      0: enc_a = !enc_a;
      1: enc_b = !enc_b;
      default: enc_index = !enc_index;
    endcase
    tick(hold);
  endtask

  task automatic index_pulse(int width, int hold);
    enc_index = 1'b1;
    tick(width);
    enc_index = 1'b0;
    tick(hold);
  endtask

  task automatic cmd_preset(int value);
    enc_cfg.preset = POS_W'(value);
    tick(2);
    enc_preset = 1'b1;
    tick(1);
    enc_preset   = 1'b0;
    pin_position = value;
    tick(30);
  endtask

  // ===========================================================================
  // Configuration helpers
  // ===========================================================================
  task automatic set_table(int first, int spacing_min, int spacing_max, int entries);
    int position;
    position = first;
    for (int i = 0; i < SCAN_ENTRIES; i++) shadow.positions[i] = 0;
    for (int i = 0; i < entries; i++) begin
      shadow.positions[i] = position;
      position += $urandom_range(spacing_min, spacing_max);
    end
    shadow.scan.count = SCAN_COUNT_W'(entries);
    shadow_dirty = 1'b1;
  endtask

  // a valid set of zone depths for the current line length
  task automatic set_zones(logic [ZONES-1:0] mask);
    int samples;
    int start;
    samples = int'(shadow.line.samples);
    shadow.line.zone_mask = mask;
    start = 0;
    for (int z = 0; z < ZONES; z++) begin
      start += $urandom_range(4, samples / 10);
      shadow.zone[z].start_depth = RAMP_W'(start);
      shadow.zone[z].blend_len   = RAMP_W'($urandom_range(0, samples / 10));
      start += int'(shadow.zone[z].blend_len);
      shadow.zone[z].pattern   = PATTERN_IDX_W'($urandom);
      shadow.zone[z].rx_origin = RX_ORIGIN_W'($urandom);
    end
  endtask

  task automatic request_commit(int latency);
    ready_countdown = latency;
  endtask

  task automatic commit_and_wait();
    int earlier;
    earlier = commits_applied;
    request_commit(3);
    for (int i = 0; i < 20_000 && commits_applied == earlier; i++) tick(1);
    check(commits_applied == earlier + 1, $sformatf(
          "commit was not applied (ready %0b, in flight %0b, frame ended %0b, enable %0b)",
          commit_ready,
          model_busy,
          model_frame,
          scan_enable
          ));
  endtask

  // scanning off applies the set at once, without waiting for a frame end
  task automatic commit_disabled();
    scan_enable = 1'b0;
    commit_and_wait();
    tick(10);
    scan_enable = 1'b1;
    tick(30);
  endtask

  task automatic wait_idle();
    for (int i = 0; i < 100_000 && (model_busy || expected.size() != 0 || line_in_flight); i++)
      tick(1);
    tick(40);
  endtask

  task automatic checkpoint(string where);
    wait_idle();
    check(enc_position == POS_W'(model_count), $sformatf(
          "%s: position expected %0d seen %0d", where, model_count, enc_position));
    check(index_position == POS_W'(model_index_pos), $sformatf(
          "%s: index position expected %0d seen %0d", where, model_index_pos, index_position));
    check(reverse == model_reverse, $sformatf(
          "%s: direction expected %0b seen %0b", where, model_reverse, reverse));
    check(scan_armed == model_armed, $sformatf(
          "%s: armed expected %0b seen %0b", where, model_armed, scan_armed));
    check(seen_illegal == model_illegal, $sformatf(
          "%s: illegal transitions expected %0d seen %0d", where, model_illegal, seen_illegal));
    check(seen_refused == model_refused, $sformatf(
          "%s: refusals expected %0d seen %0d", where, model_refused, seen_refused));
    check(seen_fired == model_lines, $sformatf(
          "%s: lines expected %0d seen %0d", where, model_lines, seen_fired));
    check(seen_late == model_late, $sformatf(
          "%s: late members expected %0d seen %0d", where, model_late, seen_late));
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================
  task automatic case_sweeps();
    int earlier;
    $display("tb_scan: bidirectional sweeps");
    shadow.scan.bidirectional = 1'b1;
    set_table(20, 6, 10, 10);
    commit_and_wait();
    check(commits_swapped == 1, "the first commit must swap the scan table");
    scan_enable = 1'b1;
    tick(20);
    check(scan_armed, "scan must arm below the first entry");

    earlier = model_lines;
    enc_goto(shadow.positions[9] + 5, 12);
    checkpoint("forward sweep");
    check(model_lines - earlier == 10, $sformatf(
          "forward sweep fired %0d lines, not 10", model_lines - earlier));
    check(!last_meta.reverse && last_meta.position == POS_W'(shadow.positions[9]),
          "last forward line must carry the last entry");

    earlier = model_lines;
    enc_goto(0, 12);
    checkpoint("reverse sweep");
    check(model_lines - earlier == 10, $sformatf(
          "reverse sweep fired %0d lines, not 10", model_lines - earlier));
    check(last_meta.reverse && last_meta.position == POS_W'(shadow.positions[0]),
          "last reverse line must carry the first entry");
  endtask

  task automatic case_latency();
    int filters[3] = '{0, 7, 15};
    $display("tb_scan: crossing latency with the filter changed during the scan");
    probe_latency  = 1'b1;
    latency_probes = 0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < 10; i++) begin
        enc_cfg.filter = FILTER_W'(filters[(i+pass)%3]);
        while (pin_position != shadow.positions[i]) begin
          enc_cfg.filter = FILTER_W'($urandom_range(0, 15));
          enc_step(1'b1, 40);
        end
        if (enc_cfg.filter != '0)
          enc_glitch($urandom_range(0, 2), $urandom_range(1, int'(enc_cfg.filter)), 30);
      end
      enc_goto(shadow.positions[9] + 8, 40);
      for (int i = 9; i >= 0; i--) begin
        enc_cfg.filter = FILTER_W'(filters[i%3]);
        while (pin_position != shadow.positions[i] - 1) begin
          enc_cfg.filter = FILTER_W'($urandom_range(0, 15));
          enc_step(1'b0, 40);
        end
      end
      enc_goto(0, 40);
    end
    checkpoint("latency");
    probe_latency = 1'b0;
    check(latency_probes == 40, $sformatf("latency measured on %0d lines, not 40", latency_probes));
    enc_cfg.filter = FILTER_W'(2);
  endtask

  task automatic case_refusals();
    int earlier;
    $display("tb_scan: refusals");
    wait_idle();
    set_table(20, 3, 3, 12);
    commit_and_wait();
    tick(20);

    // line in flight
    line_done_delay = 200;
    earlier = model_refused;
    enc_goto(shadow.positions[11] + 2, 8);
    checkpoint("refused in flight");
    check(model_refused > earlier, "long lines must refuse crossings");
    line_done_delay = LINE_DONE_LATENCY;

    // minimum period
    shadow.line.min_period = PERIOD_W'(150);
    commit_and_wait();
    earlier = model_refused;
    enc_goto(0, 12);
    checkpoint("refused by period");
    check(model_refused > earlier, "a minimum period must refuse crossings");
    shadow.line.min_period = '0;
    commit_and_wait();

    // no credit
    earlier = model_refused;
    enc_goto(shadow.positions[3], 40);
    credit = 1'b0;
    enc_goto(shadow.positions[7], 40);
    credit = 1'b1;
    enc_goto(shadow.positions[11] + 3, 40);
    checkpoint("refused without credit");
    check(model_refused - earlier == 4, $sformatf(
          "no credit refused %0d crossings, not 4", model_refused - earlier));
    enc_goto(0, 20);
    checkpoint("refusals done");
  endtask

  task automatic case_dither_commit();
    int applied;
    $display("tb_scan: dither with a commit armed");
    enc_cfg.reverse_distance = REV_DIST_W'(5);
    set_table(20, 8, 8, 8);
    commit_and_wait();
    enc_goto(shadow.positions[3] + 1, 12);
    wait_idle();

    applied = commits_applied;
    set_zones(4'b0110);
    request_commit(3);
    for (int k = 0; k < 6; k++) begin
      enc_goto(shadow.positions[3] - 3, 12);
      enc_goto(shadow.positions[3] + 1, 12);
    end
    tick(100);
    check(commits_applied == applied, "a dithering encoder must not end the frame");
    enc_goto(shadow.positions[7] + 2, 12);
    wait_idle();
    check(commits_applied == applied + 1, "the commit must apply at the frame end");
    enc_goto(shadow.positions[6] - 2, 12);
    checkpoint("dither");
    check(last_meta.zone_mask == 4'b0110, "the line after the frame end must use the new set");
  endtask

  task automatic case_reversal_commit();
    $display("tb_scan: crossing at a reversal with a commit ready");
    enc_cfg.reverse_distance = '0;
    enc_goto(0, 12);
    wait_idle();
    set_zones(4'b0001);
    commit_and_wait();
    enc_goto(shadow.positions[4], 12);
    wait_idle();
    set_zones(4'b1001);
    request_commit(3);
    tick(40);
    check(commit_ready, "the commit must wait middle a frame");
    enc_step(1'b0, 60);
    wait_idle();
    check(!commit_ready, "the reversal must apply the commit");
    check(last_meta.reverse && last_meta.position == POS_W'(shadow.positions[4]),
          "the reversal crossing must fire");
    check(last_meta.zone_mask == 4'b1001, "the reversal crossing must use the new set");
    enc_goto(0, 12);
    checkpoint("reversal");
  endtask

  task automatic case_mid_table();
    int earlier;
    int middle;
    $display("tb_scan: enable in mid-table and a swap at a mid-table reversal");
    enc_cfg.reverse_distance = REV_DIST_W'(3);
    scan_enable = 1'b0;
    set_table(30, 6, 9, 10);
    commit_and_wait();
    enc_goto(shadow.positions[4] + 2, 30);
    scan_enable = 1'b1;
    tick(40);
    check(!scan_armed, "enabling middle the table must leave the scan disarmed");

    earlier = model_lines;
    enc_goto(shadow.positions[8] + 1, 30);
    enc_goto(shadow.positions[2], 30);
    wait_idle();
    check(model_lines == earlier, "a disarmed scan must not fire middle the table");
    enc_goto(shadow.positions[9] + 4, 30);
    wait_idle();
    check(model_lines == earlier && scan_armed, "leaving the table arms without firing");
    enc_goto(shadow.positions[5] + 2, 30);
    wait_idle();
    check(model_lines - earlier == 4, $sformatf(
          "re-entry from the end fired %0d lines, not 4", model_lines - earlier));

    // new table committed while sweeping, applied at the reversal middle it
    middle = pin_position;
    set_table(35, 5, 7, 9);
    request_commit(3);
    tick(30);
    earlier = model_lines;
    enc_goto(middle + 5, 30);
    wait_idle();
    check(commits_swapped > 0 && !commit_ready, "the swap must apply at the reversal");
    check(!scan_armed, "a swap must disarm the scan");
    enc_goto(shadow.positions[1], 30);
    wait_idle();
    check(model_lines == earlier, "no line earlier the sweep leaves the new table");
    enc_goto(shadow.positions[0] - 6, 30);
    enc_goto(shadow.positions[4] + 1, 30);
    checkpoint("mid-table");
    check(model_lines - earlier == 5, $sformatf(
          "entry from the new table's start fired %0d lines, not 5", model_lines - earlier));
    enc_goto(0, 30);
    wait_idle();
  endtask

  task automatic case_zones();
    int deads[4] = '{0, 1, 7, 33};
    $display("tb_scan: multi-zone lines and dead time");
    enc_cfg.reverse_distance = REV_DIST_W'(2);
    for (int k = 0; k < 4; k++) begin
      shadow.line.samples = DEPTH_W'(64 * $urandom_range(1, 4));
      set_zones(ZONES'($urandom_range(1, 15)));
      shadow.line.dead_time = DEAD_W'(deads[k]);
      set_table(10, 40, 60, 4);
      commit_and_wait();
      enc_goto(shadow.positions[3] + 2, 6);
      enc_goto(0, 6);
      checkpoint("zones");
    end
    shadow.line.dead_time = '0;
    shadow.line.samples   = DEPTH_W'(64);
    set_zones(4'b0001);
  endtask

  // ---------------------------------------------------------------------------
  // Commit against the crossing of one step
  // ---------------------------------------------------------------------------
  // Table at counts 100, 200 and 300 with a reversal distance of 1. The count
  // is driven up to entry 200 and parked, the new set is made ready, and the
  // one step back to 199 both ends the frame and crosses entry 200 in reverse.
  // The expected outcome of that step is given by the caller from the rule
  // that the crossing is judged with the set the step applied.
  task automatic reversal_step(string what, bit bidir_before, bit bidir_after, int period_before,
                               int period_after, bit new_table, int want_lines, int want_refused);
    int offset;
    int lines;
    int refused;
    int swaps;
    $display("tb_scan: reversal step applying a commit, %s", what);
    wait_idle();
    enc_cfg.filter = FILTER_W'(2);
    enc_cfg.reverse_distance = '0;
    offset = model_count - pin_position;
    set_zones(4'b0001);
    shadow.line.min_period = PERIOD_W'(period_before);
    shadow.scan.bidirectional = bidir_before;
    set_table(100, 100, 100, 3);
    enc_goto(90 - offset, 6);
    commit_disabled();
    check(scan_armed, $sformatf("%s: scan must arm below the table", what));
    if (period_before > 1000) tick(period_before);
    enc_goto(200 - offset, 6);
    wait_idle();
    tick(3000);

    shadow.scan.bidirectional = bidir_after;
    shadow.line.min_period = PERIOD_W'(period_after);
    set_zones(4'b0011);
    if (new_table) set_table(150, 100, 100, 3);
    request_commit(3);
    tick(40);
    check(commit_ready, $sformatf("%s: the commit must wait for the frame end", what));
    lines   = model_lines;
    refused = model_refused;
    swaps   = commits_swapped;
    enc_step(1'b0, 60);
    wait_idle();
    check(!commit_ready, $sformatf("%s: the reversal must apply the commit", what));
    check(model_lines - lines == want_lines && model_refused - refused == want_refused, $sformatf(
          "%s: reversal step made %0d lines and %0d refusals, expected %0d and %0d",
          what,
          model_lines - lines,
          model_refused - refused,
          want_lines,
          want_refused
          ));
    if (want_lines != 0) begin
      check(
          last_meta.reverse && last_meta.position == POS_W'(200) && last_meta.zone_mask == 4'b0011,
          $sformatf("%s: reversal line must be entry 200 in reverse with the new set", what));
    end
    if (new_table) begin
      check(commits_swapped == swaps + 1 && !scan_armed, $sformatf(
            "%s: the swap must disarm the scan", what));
    end
    checkpoint(what);
    enc_goto(60 - offset, 6);
    shadow.line.min_period = '0;
    set_zones(4'b0001);
    checkpoint({what, ", back below the table"});
  endtask

  task automatic case_reversal_variants();
    reversal_step("bidirectional turned on", 1'b0, 1'b1, 0, 0, 1'b0, 1, 0);
    reversal_step("bidirectional turned off", 1'b1, 1'b0, 0, 0, 1'b0, 0, 0);
    reversal_step("minimum period shortened", 1'b1, 1'b1, 20_000, 1_000, 1'b0, 1, 0);
    reversal_step("minimum period lengthened", 1'b1, 1'b1, 1_000, 20_000, 1'b0, 0, 1);
    reversal_step("scan table swapped", 1'b1, 1'b1, 0, 0, 1'b1, 0, 0);
  endtask

  // A swapping commit applied by a reversal step, and the next step one cycle
  // later crossing an old entry in the new direction. The swap disarms the
  // scan before that crossing, so nothing fires.
  task automatic case_swap_next_step();
    int offset;
    int lines;
    int refused;
    $display("tb_scan: swap applied by a step, crossing on the next cycle");
    wait_idle();
    enc_cfg.filter = '0;
    enc_cfg.reverse_distance = '0;
    offset = model_count - pin_position;
    set_zones(4'b0001);
    shadow.scan.bidirectional = 1'b1;
    set_table(100, 1, 1, 3);
    enc_goto(90 - offset, 6);
    commit_disabled();
    enc_goto(104 - offset, 6);
    wait_idle();

    set_table(50, 100, 100, 3);
    request_commit(3);
    tick(40);
    lines   = model_lines;
    refused = model_refused;
    enc_step(1'b0, 1);
    enc_step(1'b0, 60);
    wait_idle();
    check(!commit_ready && model_lines == lines && model_refused == refused && !scan_armed,
          $sformatf(
          "swap then crossing: %0d lines, %0d refusals, armed %0b",
          model_lines - lines,
          model_refused - refused,
          scan_armed
          ));
    checkpoint("swap then crossing");
    enc_cfg.filter = FILTER_W'(2);
    enc_goto(60 - offset, 6);
    checkpoint("swap then crossing, back below the table");
  endtask

  // ---------------------------------------------------------------------------
  // Line in flight
  // ---------------------------------------------------------------------------
  // Adjacent entries crossed in consecutive cycles. The first line is in
  // flight for the second crossing whatever the minimum period.
  task automatic case_adjacent_crossings();
    int offset;
    int lines;
    int refused;
    $display("tb_scan: adjacent entries crossed in consecutive cycles");
    wait_idle();
    enc_cfg.reverse_distance = REV_DIST_W'(2);
    offset = model_count - pin_position;
    set_zones(4'b0001);
    shadow.scan.bidirectional = 1'b0;
    set_table(100, 1, 1, 2);
    for (int period = 0; period < 2; period++) begin
      shadow.line.min_period = PERIOD_W'(period);
      enc_cfg.filter = FILTER_W'(2);
      enc_goto(90 - offset, 6);
      commit_disabled();
      enc_goto(99 - offset, 6);
      wait_idle();
      enc_cfg.filter = '0;
      tick(30);
      lines   = model_lines;
      refused = model_refused;
      enc_step(1'b1, 1);
      enc_step(1'b1, 60);
      wait_idle();
      check(model_lines - lines == 1 && model_refused - refused == 1, $sformatf(
            "minimum period %0d: adjacent crossings made %0d lines and %0d refusals, not 1 and 1",
            period,
            model_lines - lines,
            model_refused - refused
            ));
      checkpoint("adjacent crossings");
    end
    shadow.line.min_period = '0;
    enc_cfg.filter = FILTER_W'(2);
    enc_goto(60 - offset, 6);
    checkpoint("adjacent crossings, back below the table");
  endtask

  // The line fired on the last entry ends the frame with a commit ready. It
  // carries the old set, the commit applies after its line done, and the
  // first line of the reverse sweep carries the new set.
  task automatic case_last_entry_commit();
    int offset;
    int applied;
    $display("tb_scan: last entry fired with a commit ready");
    wait_idle();
    enc_cfg.filter = FILTER_W'(2);
    enc_cfg.reverse_distance = REV_DIST_W'(3);
    offset = model_count - pin_position;
    set_zones(4'b0001);
    shadow.scan.bidirectional = 1'b1;
    set_table(100, 20, 20, 4);
    enc_goto(90 - offset, 6);
    commit_disabled();
    enc_goto(150 - offset, 6);
    wait_idle();
    set_zones(4'b0101);
    request_commit(3);
    tick(40);
    applied = commits_applied;
    line_done_delay = 300;
    enc_goto(160 - offset, 6);
    tick(FIRE_LATENCY + 2);
    check(line_in_flight && last_meta.position == POS_W'(160) && last_meta.zone_mask == 4'b0001,
          "the last-entry line must carry the old set");
    check(commits_applied == applied, "the commit must wait for the last-entry line");
    wait_idle();
    line_done_delay = LINE_DONE_LATENCY;
    check(commits_applied == applied + 1, "the commit must apply after the last-entry line");
    enc_goto(130 - offset, 6);
    checkpoint("last entry");
    check(last_meta.reverse && last_meta.position == POS_W'(140) && last_meta.zone_mask == 4'b0101,
          "the first reverse line must carry the new set");
    set_zones(4'b0001);
    enc_goto(60 - offset, 6);
    checkpoint("last entry, back below the table");
  endtask

  // ---------------------------------------------------------------------------
  // Commit without a step
  // ---------------------------------------------------------------------------
  // A ready commit applies in the cycle after it becomes ready when scanning
  // is disabled, and when a frame has ended and the encoder stands still. Two
  // commits in a row apply once each.
  task automatic case_commit_without_step();
    int offset;
    int applied;
    int ready_at;
    int apply_at;
    int armed_at;
    bit disarmed;
    $display("tb_scan: commits with a still encoder");
    wait_idle();
    enc_cfg.filter = FILTER_W'(2);
    enc_cfg.reverse_distance = REV_DIST_W'(2);
    offset = model_count - pin_position;
    set_zones(4'b0001);
    set_table(100, 20, 20, 3);
    enc_goto(90 - offset, 6);

    // scanning disabled, twice in a row
    scan_enable = 1'b0;
    tick(10);
    for (int k = 0; k < 2; k++) begin
      applied = commits_applied;
      request_commit(1);
      ready_at = -1;
      apply_at = -1;
      for (int i = 0; i < 40; i++) begin
        tick(1);
        if (commit_ready && ready_at < 0) ready_at = cycle;
        if (commit_apply && apply_at < 0) apply_at = cycle;
      end
      check(commits_applied == applied + 1 && apply_at == ready_at + 1, $sformatf(
            "scanning disabled: ready at %0d, apply at %0d, %0d applies",
            ready_at,
            apply_at,
            commits_applied - applied
            ));
    end
    scan_enable = 1'b1;
    tick(30);

    // parked past the last entry after its line
    enc_goto(160 - offset, 6);
    wait_idle();
    set_zones(4'b0010);
    applied = commits_applied;
    request_commit(1);
    tick(40);
    check(commits_applied == applied + 1,
          "a parked encoder after the frame end must not hold the commit");
    checkpoint("commit without a step");

    // a swap below the table arms 8 cycles after commit_apply
    enc_goto(90 - offset, 6);
    wait_idle();
    set_table(110, 20, 20, 3);
    request_commit(1);
    apply_at = -1;
    armed_at = -1;
    disarmed = 1'b0;
    for (int i = 0; i < 40; i++) begin
      tick(1);
      if (commit_apply && apply_at < 0) apply_at = cycle;
      if (apply_at >= 0 && !scan_armed) disarmed = 1'b1;
      if (disarmed && scan_armed && armed_at < 0) armed_at = cycle;
    end
    check(
        disarmed && armed_at - apply_at == 8, $sformatf(
        "swap applied at %0d, scan armed again at %0d, expected 8 cycles later", apply_at, armed_at
        ));
    checkpoint("arming after a swap");
    set_zones(4'b0001);
    enc_goto(60 - offset, 6);
    checkpoint("commit without a step, back below the table");
  endtask

  // ---------------------------------------------------------------------------
  // Shot sequences
  // ---------------------------------------------------------------------------
  typedef struct {
    int    zone;
    shot_e shot;
    bit    coded;
    bit    first_zone;
    int    end_sample;
    int    prev_end;
    bit    invert;
  } shot_t;

  // random code set with the given flags
  task automatic set_code(int zone, bit coded, bit paired, bit inverted = 1'b0);
    logic [$bits(code_cfg_t)-1:0] bits;
    code_cfg_t code;
    for (int b = 0; b < $bits(code_cfg_t); b++) bits[b] = 1'($urandom);
    code = code_cfg_t'(bits);
    code.coded = coded;
    code.paired = paired;
    code.inverted = inverted;
    code.chips = CHIP_COUNT_W'($urandom_range(1, CHIPS_MAX));
    code.chip_len = CHIP_LEN_W'($urandom_range(1, CHIP_LEN_MAX));
    shadow.code[zone] = code;
  endtask

  task automatic set_depth(int zone, int start, int blend);
    shadow.zone[zone].start_depth = RAMP_W'(start);
    shadow.zone[zone].blend_len   = RAMP_W'(blend);
  endtask

  // Fires the given number of lines, one per table entry, each after the
  // line before it has ended
  task automatic fire_lines(int lines);
    int offset;
    wait_idle();
    enc_cfg.filter = FILTER_W'(2);
    enc_cfg.reverse_distance = REV_DIST_W'(2);
    offset = model_count - pin_position;
    shadow.scan.bidirectional = 1'b0;
    shadow.line.min_period = '0;
    set_table(100, 30, 30, lines);
    enc_goto(90 - offset, 6);
    commit_disabled();
    seen_fires.delete();
    seen_gaps.delete();
    seen_members.delete();
    late_mark = seen_late;
    for (int i = 0; i < lines; i++) begin
      enc_goto(shadow.positions[i] + 1 - offset, 6);
      tick(DECIDE + 10);
      wait_idle();
    end
    enc_goto(90 - offset, 6);
    checkpoint("shots");
  endtask

  // Every line must fire the listed shots, with the word counts of the
  // firing's end and the given masks, and the gap between firings must be
  // the dead time plus one
  task automatic check_shots(string what, int lines, shot_t want[$], logic [ZONES-1:0] coded_mask,
                             logic [ZONES-1:0] paired_mask, logic [ZONES-1:0] inverted_mask = '0);
    int samples;
    int dead;
    samples = int'(shadow.line.samples);
    dead = int'(shadow.line.dead_time);
    check(seen_fires.size() == lines * want.size(), $sformatf(
          "%s: %0d firings seen, expected %0d", what, seen_fires.size(), lines * want.size()));
    check(seen_gaps.size() == lines * (want.size() - 1), $sformatf(
          "%s: %0d gaps seen, expected %0d", what, seen_gaps.size(), lines * (want.size() - 1)));
    foreach (seen_gaps[i]) begin
      check(seen_gaps[i] == dead + 1, $sformatf(
            "%s: firing done to next strobe %0d cycles, expected %0d", what, seen_gaps[i], dead + 1
            ));
    end
    check(
        last_meta.coded_mask == coded_mask && last_meta.paired_mask == paired_mask &&
            last_meta.inverted_mask == inverted_mask,
        $sformatf(
        "%s: masks coded %b paired %b inverted %b, expected %b, %b and %b",
        what,
        last_meta.coded_mask,
        last_meta.paired_mask,
        last_meta.inverted_mask,
        coded_mask,
        paired_mask,
        inverted_mask
        ));
    for (int k = 0; k < seen_fires.size() && k < lines * want.size(); k++) begin
      fire_t seen;
      shot_t shot;
      int    words;
      int    beam;
      seen  = seen_fires[k];
      shot  = want[k%want.size()];
      words = (shot.end_sample + SPC - 1) / SPC;
      beam  = shot.coded ? words + ((BUILD == BUILD_LARGE) ? 64 : 128) : words;
      check(
          seen.zone == ZONE_W'(shot.zone) && seen.shot == shot.shot && seen.coded == shot.coded &&
            seen.invert == shot.invert && seen.first_zone == shot.first_zone &&
            seen.first == (k % want.size() == 0) &&
            seen.last == (k % want.size() == want.size() - 1) &&
            int'(seen.end_sample) == shot.end_sample && int'(seen.prev_end) == shot.prev_end &&
            int'(seen.out_words) == words && int'(seen.beam_words) == beam && words >= 1,
          $sformatf(
          "%s: firing %0d is %p, expected zone %0d shot %s coded %0b invert %0b end %0d prev %0d words %0d beam %0d",
          what,
          k,
          seen,
          shot.zone,
          shot.shot.name(),
          shot.coded,
          shot.invert,
          shot.end_sample,
          shot.prev_end,
          words,
          beam
          ));
    end
  endtask

  task automatic case_shots();
    shot_t want[$];
    $display("tb_scan: shot sequences of paired zones");
    wait_idle();
    for (int z = 0; z < ZONES; z++) set_code(z, 1'b0, 1'b0);

    // pair on the first zone, the paired bit of an uncoded zone has no effect
    shadow.line.samples   = DEPTH_W'(1024);
    shadow.line.zone_mask = 4'b0011;
    shadow.line.dead_time = '0;
    set_depth(0, 0, 0);
    set_depth(1, 300, 41);
    set_code(0, 1'b1, 1'b1);
    set_code(1, 1'b0, 1'b1);
    fire_lines(2);
    want = '{
        '{0, SHOT_A, 1, 1, 341, 0, 0},
        '{0, SHOT_B, 1, 1, 341, 341, 0},
        '{1, SHOT_A, 0, 0, 1024, 341, 0}
    };
    check_shots("pair on the first zone", 2, want, 4'b0001, 4'b0001);

    // pair on a later zone, after a coded zone without a pair
    shadow.line.samples   = DEPTH_W'(512);
    shadow.line.zone_mask = 4'b0101;
    shadow.line.dead_time = DEAD_W'(5);
    set_depth(2, 200, 16);
    set_code(0, 1'b1, 1'b0);
    set_code(1, 1'b1, 1'b1);
    set_code(2, 1'b1, 1'b1);
    fire_lines(2);
    want = '{
        '{0, SHOT_A, 1, 1, 216, 0, 0},
        '{2, SHOT_A, 1, 0, 512, 216, 0},
        '{2, SHOT_B, 1, 0, 512, 512, 0}
    };
    check_shots("pair on a later zone", 2, want, 4'b0101, 4'b0100);

    // single paired zone with every start and blend at 0
    for (int z = 0; z < ZONES; z++) set_depth(z, 0, 0);
    shadow.line.samples   = DEPTH_W'(64);
    shadow.line.zone_mask = 4'b0001;
    shadow.line.dead_time = DEAD_W'(1);
    set_code(0, 1'b1, 1'b1);
    fire_lines(2);
    want = '{'{0, SHOT_A, 1, 1, 64, 0, 0}, '{0, SHOT_B, 1, 1, 64, 64, 0}};
    check_shots("single paired zone 0", 2, want, 4'b0001, 4'b0001);
    shadow.line.zone_mask = 4'b1000;
    shadow.line.dead_time = '0;
    set_code(3, 1'b1, 1'b1);
    fire_lines(1);
    want = '{'{3, SHOT_A, 1, 1, 64, 0, 0}, '{3, SHOT_B, 1, 1, 64, 64, 0}};
    check_shots("single paired zone 3", 1, want, 4'b1000, 4'b1000);

    // four zones, paired zone 3 deep in a full-length line
    shadow.line.samples   = DEPTH_W'(4096);
    shadow.line.zone_mask = 4'b1111;
    shadow.line.dead_time = DEAD_W'(33);
    set_depth(1, 500, 100);
    set_depth(2, 1500, 200);
    set_depth(3, 3000, 64);
    set_code(0, 1'b0, 1'b1);
    set_code(1, 1'b1, 1'b0);
    set_code(2, 1'b0, 1'b0);
    set_code(3, 1'b1, 1'b1);
    fire_lines(2);
    want = '{
        '{0, SHOT_A, 0, 1, 600, 0, 0},
        '{1, SHOT_A, 1, 0, 1700, 600, 0},
        '{2, SHOT_A, 0, 0, 3064, 1700, 0},
        '{3, SHOT_A, 1, 0, 4096, 3064, 0},
        '{3, SHOT_B, 1, 0, 4096, 4096, 0}
    };
    check_shots("paired zone 3 at 3000", 2, want, 4'b1010, 4'b1000);

    // every zone paired, eight firings, the last zone cut by the line end
    shadow.line.samples   = DEPTH_W'(1024);
    shadow.line.zone_mask = 4'b1111;
    shadow.line.dead_time = DEAD_W'(7);
    set_depth(1, 100, 30);
    set_depth(2, 400, 0);
    set_depth(3, 1000, 50);
    for (int z = 0; z < ZONES; z++) set_code(z, 1'b1, 1'b1);
    fire_lines(2);
    want = '{
        '{0, SHOT_A, 1, 1, 130, 0, 0},
        '{0, SHOT_B, 1, 1, 130, 130, 0},
        '{1, SHOT_A, 1, 0, 400, 130, 0},
        '{1, SHOT_B, 1, 0, 400, 400, 0},
        '{2, SHOT_A, 1, 0, 1024, 400, 0},
        '{2, SHOT_B, 1, 0, 1024, 1024, 0},
        '{3, SHOT_A, 1, 0, 1024, 1024, 0},
        '{3, SHOT_B, 1, 0, 1024, 1024, 0}
    };
    check_shots("every zone paired", 2, want, 4'b1111, 4'b1111);

    // back to uncoded single-zone lines
    for (int z = 0; z < ZONES; z++) shadow.code[z] = '0;
    shadow.line.dead_time = '0;
    shadow.line.samples   = DEPTH_W'(64);
    set_zones(4'b0001);
    commit_disabled();
    checkpoint("shots done");
  endtask

  task automatic case_inverted();
    shot_t want[$];
    $display("tb_scan: shot sequences of inverted zones");
    wait_idle();
    for (int z = 0; z < ZONES; z++) set_code(z, 1'b0, 1'b0);

    // plain inverted zone 0 alone with reset-value depths, PAIR without effect
    for (int z = 0; z < ZONES; z++) set_depth(z, 0, 0);
    shadow.line.samples   = DEPTH_W'(64);
    shadow.line.zone_mask = 4'b0001;
    shadow.line.dead_time = '0;
    set_code(0, 1'b0, 1'b0, 1'b1);
    fire_lines(2);
    want = '{'{0, SHOT_A, 0, 1, 64, 0, 0}, '{0, SHOT_B, 0, 1, 64, 64, 1}};
    check_shots("inverted zone 0 alone", 2, want, 4'b0000, 4'b0000, 4'b0001);
    set_code(0, 1'b0, 1'b1, 1'b1);
    fire_lines(1);
    check_shots("inverted zone 0 with PAIR", 1, want, 4'b0000, 4'b0000, 4'b0001);

    // coded pair line, then a plain inverted line on the same zone
    shadow.line.zone_mask = 4'b0010;
    shadow.line.dead_time = DEAD_W'(2);
    set_code(1, 1'b1, 1'b1);
    fire_lines(1);
    want = '{'{1, SHOT_A, 1, 1, 64, 0, 0}, '{1, SHOT_B, 1, 1, 64, 64, 0}};
    check_shots("coded pair before the inverted line", 1, want, 4'b0010, 4'b0010, 4'b0000);
    set_code(1, 1'b0, 1'b1, 1'b1);
    fire_lines(2);
    want = '{'{1, SHOT_A, 0, 1, 64, 0, 0}, '{1, SHOT_B, 0, 1, 64, 64, 1}};
    check_shots("inverted line after a coded pair", 2, want, 4'b0000, 4'b0000, 4'b0010);

    // inverted zone 3 alone over a full-length line
    shadow.line.samples   = DEPTH_W'(4096);
    shadow.line.zone_mask = 4'b1000;
    shadow.line.dead_time = DEAD_W'(5);
    set_code(3, 1'b0, 1'b0, 1'b1);
    fire_lines(1);
    want = '{'{3, SHOT_A, 0, 1, 4096, 0, 0}, '{3, SHOT_B, 0, 1, 4096, 4096, 1}};
    check_shots("inverted zone 3 alone", 1, want, 4'b0000, 4'b0000, 4'b1000);

    // plain, inverted, coded and paired zones, six firings
    shadow.line.samples   = DEPTH_W'(2048);
    shadow.line.zone_mask = 4'b1111;
    shadow.line.dead_time = DEAD_W'(9);
    set_depth(1, 300, 40);
    set_depth(2, 900, 100);
    set_depth(3, 1500, 64);
    set_code(0, 1'b0, 1'b0);
    set_code(1, 1'b0, 1'b1, 1'b1);
    set_code(2, 1'b1, 1'b0);
    set_code(3, 1'b1, 1'b1);
    fire_lines(2);
    want = '{
        '{0, SHOT_A, 0, 1, 340, 0, 0},
        '{1, SHOT_A, 0, 0, 1000, 340, 0},
        '{1, SHOT_B, 0, 0, 1000, 1000, 1},
        '{2, SHOT_A, 1, 0, 1564, 1000, 0},
        '{3, SHOT_A, 1, 0, 2048, 1564, 0},
        '{3, SHOT_B, 1, 0, 2048, 2048, 0}
    };
    check_shots("plain, inverted, coded and paired", 2, want, 4'b1100, 4'b1000, 4'b0010);

    // inverted and paired zones in turn, eight firings
    shadow.line.samples   = DEPTH_W'(1024);
    shadow.line.dead_time = DEAD_W'(3);
    set_depth(1, 100, 30);
    set_depth(2, 400, 0);
    set_depth(3, 1000, 50);
    set_code(0, 1'b0, 1'b0, 1'b1);
    set_code(1, 1'b1, 1'b1);
    set_code(2, 1'b0, 1'b1, 1'b1);
    set_code(3, 1'b1, 1'b1);
    fire_lines(2);
    want = '{
        '{0, SHOT_A, 0, 1, 130, 0, 0},
        '{0, SHOT_B, 0, 1, 130, 130, 1},
        '{1, SHOT_A, 1, 0, 400, 130, 0},
        '{1, SHOT_B, 1, 0, 400, 400, 0},
        '{2, SHOT_A, 0, 0, 1024, 400, 0},
        '{2, SHOT_B, 0, 0, 1024, 1024, 1},
        '{3, SHOT_A, 1, 0, 1024, 1024, 0},
        '{3, SHOT_B, 1, 0, 1024, 1024, 0}
    };
    check_shots("inverted and paired in turn", 2, want, 4'b1010, 4'b1010, 4'b0101);

    // every zone inverted with PAIR set, eight firings and no paired zone
    shadow.line.samples   = DEPTH_W'(512);
    shadow.line.dead_time = '0;
    set_depth(1, 50, 10);
    set_depth(2, 200, 20);
    set_depth(3, 400, 16);
    for (int z = 0; z < ZONES; z++) set_code(z, 1'b0, 1'b1, 1'b1);
    fire_lines(2);
    want = '{
        '{0, SHOT_A, 0, 1, 60, 0, 0},
        '{0, SHOT_B, 0, 1, 60, 60, 1},
        '{1, SHOT_A, 0, 0, 220, 60, 0},
        '{1, SHOT_B, 0, 0, 220, 220, 1},
        '{2, SHOT_A, 0, 0, 416, 220, 0},
        '{2, SHOT_B, 0, 0, 416, 416, 1},
        '{3, SHOT_A, 0, 0, 512, 416, 0},
        '{3, SHOT_B, 0, 0, 512, 512, 1}
    };
    check_shots("every zone inverted", 2, want, 4'b0000, 4'b0000, 4'b1111);

    // coded and inverted on a zone that is not fired
    shadow.line.samples   = DEPTH_W'(256);
    shadow.line.zone_mask = 4'b0101;
    shadow.line.dead_time = DEAD_W'(1);
    set_depth(2, 100, 8);
    set_code(0, 1'b0, 1'b0, 1'b1);
    set_code(1, 1'b1, 1'b1, 1'b1);
    set_code(2, 1'b0, 1'b0);
    fire_lines(2);
    want = '{
        '{0, SHOT_A, 0, 1, 108, 0, 0},
        '{0, SHOT_B, 0, 1, 108, 108, 1},
        '{2, SHOT_A, 0, 0, 256, 108, 0}
    };
    check_shots("coded and inverted zone not fired", 2, want, 4'b0000, 4'b0000, 4'b0001);

    // back to uncoded single-zone lines
    for (int z = 0; z < ZONES; z++) shadow.code[z] = '0;
    shadow.line.dead_time = '0;
    shadow.line.samples   = DEPTH_W'(64);
    set_zones(4'b0001);
    commit_disabled();
    checkpoint("inverted shots done");
  endtask

  // ---------------------------------------------------------------------------
  // Doppler ensembles
  // ---------------------------------------------------------------------------
  // An IQ line with D = 8 and a legal random wall filter, which the sequencer
  // passes on without reading it
  task automatic set_doppler(int members, int pri);
    int wall_max;
    wall_max                = (members - 2 < 3) ? members - 2 : 3;
    shadow.line.mode        = MODE_IQ;
    shadow.line.decim       = DECIM_8;
    shadow.line.doppler     = 1'b1;
    shadow.doppler.ensemble = ENSEMBLE_W'(members);
    shadow.doppler.pri      = PRI_W'(pri);
    shadow.doppler.gate     = GATE_W'($urandom_range(0, 3));
    shadow.doppler.wall     = WALL_W'($urandom_range(0, wall_max));
    for (int j = 0; j < WALL_TAPS; j++) shadow.doppler.taps[j] = WALL_COEF_W'($urandom);
  endtask

  // RF line with random Doppler fields, which must have no effect
  task automatic clear_doppler();
    logic [$bits(doppler_cfg_t)-1:0] bits;
    for (int b = 0; b < $bits(doppler_cfg_t); b++) bits[b] = 1'($urandom);
    shadow.line.mode    = MODE_RF;
    shadow.line.decim   = DECIM_2;
    shadow.line.doppler = 1'b0;
    shadow.doppler      = doppler_cfg_t'(bits);
  endtask

  // The lines fired by fire_lines must each repeat the member plan M times.
  // Member m starts at max(F_0 + m PRI, start of member m - 1 plus its
  // duration), and a member that starts after F_0 + m PRI is late.
  task automatic check_ensemble(string what, int lines);
    fire_list_t firings;
    int         members;
    int         per_member;
    int         duration;
    int         pri;
    int         want_late;
    int         last_late;
    firings    = member_plan(shadow);
    members    = members_of(shadow);
    per_member = firings.size();
    duration   = member_duration(shadow);
    pri        = int'(shadow.doppler.pri);
    want_late  = 0;
    last_late  = 0;
    check(
        seen_members.size() == lines * members && seen_fires.size() == lines * members * per_member,
        $sformatf(
        "%s: %0d members and %0d firings seen, expected %0d and %0d",
        what,
        seen_members.size(),
        seen_fires.size(),
        lines * members,
        lines * members * per_member
        ));
    for (int l = 0; l < lines && seen_members.size() >= (l + 1) * members; l++) begin
      int first;
      int start;
      first = seen_members[l*members];
      start = first;
      last_late = 0;
      for (int m = 1; m < members; m++) begin
        int ready;
        int due;
        ready = start + duration + ((m - 1 == slow_member) ? slow_extra * per_member : 0);
        due   = first + m * pri;
        if (ready > due) begin
          want_late++;
          last_late++;
        end
        start = (ready > due) ? ready : due;
        check(seen_members[l*members+m] == start, $sformatf(
              "%s: line %0d member %0d started %0d cycles after member 0, expected %0d",
              what,
              l,
              m,
              seen_members[l*members+m] - first,
              start - first
              ));
      end
    end
    check(seen_late - late_mark == want_late, $sformatf(
          "%s: %0d late members seen, expected %0d", what, seen_late - late_mark, want_late));
    check(pri_late == (last_late != 0), $sformatf(
          "%s: PRI-late flag %0b after the last line, expected %0b", what, pri_late, last_late != 0
          ));
    for (int k = 0; k < seen_fires.size() && k < lines * members * per_member; k++) begin
      fire_t want;
      int    m;
      m                = (k / per_member) % members;
      want             = firings[k%per_member];
      want.member      = MEMBER_W'(m);
      want.line_first  = want.first && (m == 0);
      want.last_member = (m == members - 1);
      check(seen_fires[k] == want, $sformatf(
            "%s: firing %0d is %p, expected %p", what, k, seen_fires[k], want));
    end
  endtask

  // A single uncoded zone at PRI above, equal to and one below the member
  // duration, PRI 0, and M = 2
  task automatic case_doppler_timing();
    int duration;
    int pris[4];
    $display("tb_scan: Doppler member timing");
    wait_idle();
    for (int z = 0; z < ZONES; z++) shadow.code[z] = '0;
    shadow.line.samples   = DEPTH_W'(64);
    shadow.line.dead_time = '0;
    set_zones(4'b0001);
    set_doppler(4, 0);
    duration = member_duration(shadow);
    pris = '{duration + 37, duration, duration - 1, 0};
    foreach (pris[k]) begin
      set_doppler(4, pris[k]);
      fire_lines(2);
      check_ensemble($sformatf("M = 4, PRI %0d, member duration %0d", pris[k], duration), 2);
    end

    shadow.line.samples   = DEPTH_W'(256);
    shadow.line.dead_time = DEAD_W'(3);
    set_zones(4'b0110);
    set_doppler(2, 0);
    duration = member_duration(shadow);
    set_doppler(2, duration + 5);
    fire_lines(2);
    check_ensemble("M = 2, two zones", 2);
    set_doppler(2, duration - 9);
    fire_lines(1);
    check_ensemble("M = 2, two zones, late", 1);

    // one slow member makes the next two late, and the member after them is
    // due at F_0 + 5 PRI again
    shadow.line.samples   = DEPTH_W'(64);
    shadow.line.dead_time = '0;
    set_zones(4'b0001);
    set_doppler(6, 0);
    duration = member_duration(shadow);
    set_doppler(6, duration + 20);
    slow_member = 2;
    slow_extra  = 50;
    fire_lines(1);
    check_ensemble("slow member 2", 1);
    check(seen_members.size() == 6 && seen_members[5] - seen_members[0] == 5 * (duration + 20),
          "member 5 must start at F_0 + 5 PRI after two late members");
    slow_member = -1;
    slow_extra  = 0;

    clear_doppler();
    commit_disabled();
    checkpoint("Doppler timing");
  endtask

  // Members with coded, paired and inverted zones, M = 16
  task automatic case_doppler_shots();
    int duration;
    $display("tb_scan: Doppler members with several zones and shots");
    wait_idle();
    for (int z = 0; z < ZONES; z++) set_code(z, 1'b0, 1'b0);

    // inverted, paired, coded and plain zones, six firings a member
    shadow.line.samples   = DEPTH_W'(512);
    shadow.line.zone_mask = 4'b1111;
    shadow.line.dead_time = DEAD_W'(3);
    set_depth(1, 50, 10);
    set_depth(2, 200, 20);
    set_depth(3, 400, 16);
    set_code(0, 1'b0, 1'b1, 1'b1);
    set_code(1, 1'b1, 1'b1);
    set_code(2, 1'b1, 1'b0);
    set_code(3, 1'b0, 1'b0);
    set_doppler(16, 0);
    duration = member_duration(shadow);
    set_doppler(16, duration + 11);
    fire_lines(1);
    check_ensemble("M = 16, four zones", 1);
    set_doppler(3, duration - 50);
    fire_lines(2);
    check_ensemble("M = 3, four zones, late", 2);

    // one paired zone after a plain one, PRI equal to the duration
    shadow.line.samples   = DEPTH_W'(1024);
    shadow.line.zone_mask = 4'b0101;
    shadow.line.dead_time = '0;
    set_depth(2, 300, 64);
    set_code(0, 1'b0, 1'b0);
    set_code(2, 1'b1, 1'b1);
    set_doppler(5, 0);
    duration = member_duration(shadow);
    set_doppler(5, duration);
    fire_lines(2);
    check_ensemble("M = 5, paired zone 2", 2);

    // one inverted zone alone, PRI 0
    shadow.line.samples   = DEPTH_W'(128);
    shadow.line.zone_mask = 4'b1000;
    shadow.line.dead_time = DEAD_W'(1);
    set_code(3, 1'b0, 1'b0, 1'b1);
    set_doppler(7, 0);
    fire_lines(1);
    check_ensemble("M = 7, inverted zone 3, PRI 0", 1);

    for (int z = 0; z < ZONES; z++) shadow.code[z] = '0;
    shadow.line.dead_time = '0;
    shadow.line.samples   = DEPTH_W'(64);
    set_zones(4'b0001);
    clear_doppler();
    commit_disabled();
    checkpoint("Doppler shots");
  endtask

  // The line set up in the shadow fires on the first of six entries three
  // counts apart, and the other five are crossed while it is in flight. Then
  // a commit of the next shadow set is armed after the frame end and must
  // wait for the line done.
  task automatic cross_during_line(string what, output int offset);
    int refused;
    int lines;
    enc_cfg.filter = FILTER_W'(2);
    enc_cfg.reverse_distance = REV_DIST_W'(2);
    offset = model_count - pin_position;
    shadow.line.min_period = '0;
    shadow.scan.bidirectional = 1'b0;
    set_table(100, 3, 3, 6);
    enc_goto(90 - offset, 6);
    commit_disabled();

    refused = model_refused;
    lines   = model_lines;
    seen_fires.delete();
    enc_goto(shadow.positions[0] + 1 - offset, 6);
    tick(DECIDE + 10);
    enc_goto(shadow.positions[5] + 1 - offset, 12);
    check(line_in_flight && model_lines == lines + 1 && model_refused - refused == 5, $sformatf(
          "%s: in flight %0b, %0d lines and %0d refusals, expected 1 and 5",
          what,
          line_in_flight,
          model_lines - lines,
          model_refused - refused
          ));
  endtask

  task automatic commit_after_line(string what);
    int applied;
    applied = commits_applied;
    request_commit(3);
    tick(200);
    check(line_in_flight && commit_ready && commits_applied == applied, $sformatf(
          "%s: a commit armed during the line must wait for its line done", what));
    wait_idle();
    check(commits_applied == applied + 1, $sformatf(
          "%s: the commit must apply after the line done", what));
    checkpoint(what);
  endtask

  // Crossings during an ensemble are refused, and a commit armed after the
  // frame end waits for the ensemble's line done
  task automatic case_doppler_refusals();
    int offset;
    $display("tb_scan: crossings and a commit during an ensemble");
    wait_idle();
    for (int z = 0; z < ZONES; z++) shadow.code[z] = '0;
    shadow.line.samples   = DEPTH_W'(64);
    shadow.line.dead_time = '0;
    set_zones(4'b0001);
    set_doppler(8, 0);
    shadow.doppler.pri = PRI_W'(member_duration(shadow) + 300);
    cross_during_line("ensemble refusals", offset);

    set_zones(4'b0011);
    clear_doppler();
    commit_after_line("ensemble refusals");
    set_zones(4'b0001);
    enc_goto(60 - offset, 6);
    commit_disabled();
    checkpoint("ensemble refusals, back below the table");
  endtask

  // Reset in the fourth member of a late ensemble ends the line without a
  // further strobe and clears the PRI-late flag
  task automatic case_doppler_reset();
    int offset;
    int duration;
    $display("tb_scan: reset in the middle of an ensemble");
    wait_idle();
    enc_cfg.filter = FILTER_W'(2);
    enc_cfg.reverse_distance = REV_DIST_W'(2);
    offset = model_count - pin_position;
    for (int z = 0; z < ZONES; z++) shadow.code[z] = '0;
    shadow.line.samples = DEPTH_W'(128);
    shadow.line.dead_time = DEAD_W'(2);
    shadow.scan.bidirectional = 1'b0;
    set_zones(4'b0011);
    set_doppler(8, 0);
    duration = member_duration(shadow);
    set_doppler(8, duration - 5);
    set_table(100, 30, 30, 2);
    enc_goto(90 - offset, 6);
    commit_disabled();
    seen_members.delete();
    enc_goto(shadow.positions[0] + 1 - offset, 6);
    for (int i = 0; i < 20_000 && seen_members.size() < 4; i++) tick(1);
    tick(30);
    check(seen_members.size() == 4 && line_in_flight && pri_late,
          "the ensemble must be late and in its fourth member before the reset");

    scan_enable = 1'b0;
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    reset_cycle = cycle;
    tick(3 * duration);
    check(!line_in_flight && !pri_late && seen_members.size() == 4,
          "reset must end the ensemble and clear the PRI-late flag");
    scan_enable = 1'b1;
    tick(30);
    checkpoint("after the reset");

    // the next ensemble after the reset is complete
    set_doppler(3, duration + 1);
    fire_lines(1);
    check_ensemble("first ensemble after the reset", 1);
    check(last_meta.line_number == 32'd0, "the first line after the reset must be line 0");
    clear_doppler();
    shadow.line.dead_time = '0;
    shadow.line.samples   = DEPTH_W'(64);
    set_zones(4'b0001);
    commit_disabled();
    checkpoint("reset in an ensemble");
  endtask

  // ---------------------------------------------------------------------------
  // STA lines
  // ---------------------------------------------------------------------------
  function automatic logic [MAX_RINGS-1:0] random_sta_mask();
    logic [MAX_RINGS-1:0] mask;
    do mask = MAX_RINGS'($urandom); while (build_rings(mask) == '0);
    return mask;
  endfunction

  // An STA set on one zone with its code flags clear. The other zones get
  // random codes and every zone random depths, none of which the line uses.
  task automatic set_sta(logic [MAX_RINGS-1:0] mask, int zone);
    set_zones(ZONES'(1) << zone);
    for (int z = 0; z < ZONES; z++) begin
      if (z == zone) set_code(z, 1'b0, 1'b0);
      else set_code(z, 1'($urandom), 1'($urandom), 1'($urandom));
    end
    clear_doppler();
    shadow.line.mode      = mode_e'($urandom_range(0, 1));
    shadow.line.decim     = decim_e'($urandom_range(0, 2));
    shadow.line.sta       = 1'b1;
    shadow.line.sta_mask  = mask;
    shadow.line.sta_shift = STA_SHIFT_W'($urandom);
  endtask

  // The mask and shift stay random, and a line without the flag ignores them
  task automatic clear_sta();
    shadow.line.sta       = 1'b0;
    shadow.line.sta_mask  = MAX_RINGS'($urandom);
    shadow.line.sta_shift = STA_SHIFT_W'($urandom);
  endtask

  // back to uncoded single-zone lines of 64 samples
  task automatic plain_lines(string where);
    clear_sta();
    for (int z = 0; z < ZONES; z++) shadow.code[z] = '0;
    shadow.line.dead_time = '0;
    shadow.line.samples   = DEPTH_W'(64);
    set_zones(4'b0001);
    commit_disabled();
    checkpoint(where);
  endtask

  // The lines fired by fire_lines must each fire the build's rings of the
  // mask in ascending order, one firing done plus the dead time apart
  task automatic check_sta(string what, int lines);
    int rings[$];
    int dead;
    for (int t = 0; t < NUM_RINGS; t++) begin
      if (shadow.line.sta_mask[t]) rings.push_back(t);
    end
    dead = int'(shadow.line.dead_time);
    check(
        seen_fires.size() == lines * rings.size() && seen_gaps.size() == lines * (rings.size() - 1),
        $sformatf(
        "%s: %0d firings and %0d gaps seen, expected %0d and %0d",
        what,
        seen_fires.size(),
        seen_gaps.size(),
        lines * rings.size(),
        lines * (rings.size() - 1)
        ));
    foreach (seen_gaps[i]) begin
      check(seen_gaps[i] == dead + 1, $sformatf(
            "%s: firing done to next strobe %0d cycles, expected %0d", what, seen_gaps[i], dead + 1
            ));
    end
    foreach (seen_fires[k]) begin
      check(seen_fires[k].sta && int'(seen_fires[k].tx_ring) == rings[k%rings.size()], $sformatf(
            "%s: firing %0d is ring %0d with STA flag %0b, expected ring %0d",
            what,
            k,
            seen_fires[k].tx_ring,
            seen_fires[k].sta,
            rings[k%rings.size()]
            ));
    end
    check(last_meta.sta && last_meta.sta_mask == build_rings(shadow.line.sta_mask), $sformatf(
          "%s: metadata STA flag %0b mask %b", what, last_meta.sta, last_meta.sta_mask));
    check_ensemble(what, lines);
  endtask

  // One ring, alternate rings, the outermost ring alone, every ring, a mask
  // with bits beyond the build, and random masks
  task automatic case_sta_masks();
    logic [MAX_RINGS-1:0] every;
    logic [MAX_RINGS-1:0] masks[$];
    int deads[4] = '{0, 1, 7, 33};
    $display("tb_scan: STA lines over transmit masks");
    wait_idle();
    every = build_rings('1);
    masks = '{
        MAX_RINGS'(1),
        every & 8'h55,
        every & 8'haa,
        MAX_RINGS'(1) << (NUM_RINGS - 1),
        every,
        8'hff
    };
    masks.push_back(MAX_RINGS'(1) << $urandom_range(0, NUM_RINGS - 1));
    repeat (5) masks.push_back(random_sta_mask());
    foreach (masks[k]) begin
      shadow.line.samples   = DEPTH_W'(LINE_STEP * $urandom_range(LINE_MIN / LINE_STEP, 64));
      shadow.line.dead_time = DEAD_W'(deads[k%4]);
      set_sta(masks[k], $urandom_range(0, ZONES - 1));
      fire_lines(2);
      check_sta($sformatf("mask %b", masks[k]), 2);
    end

    shadow.line.samples   = DEPTH_W'(LINE_MAX);
    shadow.line.dead_time = DEAD_W'(2);
    set_sta(every, ZONES - 1);
    fire_lines(1);
    check_sta("every ring over a full-length line", 1);

    plain_lines("STA masks");
  endtask

  // Crossings during an STA line are refused, and a commit armed after the
  // frame end waits for the line done and then brings a zoned line
  task automatic case_sta_refusals();
    int offset;
    $display("tb_scan: crossings and a commit during an STA line");
    wait_idle();
    shadow.line.samples   = DEPTH_W'(256);
    shadow.line.dead_time = '0;
    set_sta(build_rings('1), 1);
    cross_during_line("STA refusals", offset);
    check(seen_fires.size() < NUM_RINGS, "the STA line must still owe firings after the crossings");

    clear_sta();
    set_zones(4'b0110);
    for (int z = 0; z < ZONES; z++) shadow.code[z] = '0;
    commit_after_line("STA refusals");
    check(seen_fires.size() == NUM_RINGS, $sformatf(
          "STA refusals: %0d firings before the commit, expected %0d", seen_fires.size(), NUM_RINGS
          ));

    enc_goto(90 - offset, 6);
    wait_idle();
    seen_fires.delete();
    enc_goto(shadow.positions[0] + 1 - offset, 6);
    tick(DECIDE + 10);
    checkpoint("STA refusals, zoned line after the commit");
    check(
        !last_meta.sta && last_meta.zone_mask == 4'b0110 && seen_fires.size() == 2 &&
              !seen_fires[0].sta && !seen_fires[1].sta,
        "the line after the STA line must be the committed zoned line");
    set_zones(4'b0001);
    enc_goto(60 - offset, 6);
    commit_disabled();
    checkpoint("STA refusals, back below the table");
  endtask

  // STA, zoned and Doppler lines in turn, each set brought by a commit
  task automatic case_sta_alternate();
    $display("tb_scan: STA, zoned and Doppler lines alternated by commits");
    wait_idle();
    for (int round = 0; round < 3; round++) begin
      shadow.line.samples   = DEPTH_W'(LINE_STEP * $urandom_range(LINE_MIN / LINE_STEP, 40));
      shadow.line.dead_time = DEAD_W'($urandom_range(0, 5));
      set_sta(random_sta_mask(), $urandom_range(0, ZONES - 1));
      fire_lines(2);
      check_sta($sformatf("round %0d, STA line", round), 2);

      clear_sta();
      shadow.line.samples   = DEPTH_W'(512);
      shadow.line.zone_mask = 4'b1111;
      set_depth(1, 50, 10);
      set_depth(2, 200, 20);
      set_depth(3, 400, 16);
      set_code(0, 1'b0, 1'b1, 1'b1);
      set_code(1, 1'b1, 1'b1);
      set_code(2, 1'b1, 1'b0);
      set_code(3, 1'b0, 1'b0);
      fire_lines(2);
      check_ensemble($sformatf("round %0d, zoned line after an STA line", round), 2);

      set_doppler(3, 0);
      fire_lines(1);
      check_ensemble($sformatf("round %0d, Doppler line", round), 1);
      clear_doppler();
    end
    plain_lines("STA alternation");
  endtask

  // Reset after the third firing of an STA line ends the line without a
  // further strobe, and the next STA line is complete and numbered 0
  task automatic case_sta_reset();
    int offset;
    $display("tb_scan: reset in the middle of an STA line");
    wait_idle();
    enc_cfg.filter = FILTER_W'(2);
    enc_cfg.reverse_distance = REV_DIST_W'(2);
    offset = model_count - pin_position;
    shadow.line.samples = DEPTH_W'(512);
    shadow.line.dead_time = DEAD_W'(2);
    shadow.scan.bidirectional = 1'b0;
    set_sta(build_rings('1), 2);
    set_table(100, 30, 30, 2);
    enc_goto(90 - offset, 6);
    commit_disabled();
    seen_fires.delete();
    enc_goto(shadow.positions[0] + 1 - offset, 6);
    for (int i = 0; i < 20_000 && seen_fires.size() < 3; i++) tick(1);
    tick(30);
    check(seen_fires.size() == 3 && line_in_flight,
          "the STA line must be in flight after its third firing before the reset");

    scan_enable = 1'b0;
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    reset_cycle = cycle;
    tick(2000);
    check(!line_in_flight && seen_fires.size() == 3, "reset must end the STA line");
    scan_enable = 1'b1;
    tick(30);
    checkpoint("after the reset in an STA line");

    set_sta(random_sta_mask(), 0);
    fire_lines(1);
    check_sta("first STA line after the reset", 1);
    check(last_meta.line_number == 32'd0, "the first line after the reset must be line 0");
    plain_lines("reset in an STA line");
  endtask

  task automatic case_encoder();
    int earlier;
    $display("tb_scan: illegal transitions, index and presets");
    for (int k = 0; k < 5; k++) begin
      enc_step(1'b1, 10);
      enc_illegal(10);
    end
    index_pulse(4, 30);
    enc_goto(pin_position + 7, 10);
    index_pulse(4, 30);
    checkpoint("index");
    check(model_illegal == 5, $sformatf("%0d illegal transitions modelled, not 5", model_illegal));
    enc_phase = phase_of(accepted_a, accepted_b);

    // index preset loads the count and disarms
    enc_cfg.preset = POS_W'(-40);
    enc_cfg.index_preset = 1'b1;
    index_pulse(4, 30);
    enc_cfg.index_preset = 1'b0;
    pin_position = -40;
    checkpoint("index preset");
    check(model_count == -40, "index preset must load the count");

    // preset into the table disarms until an end is reached
    cmd_preset(shadow.positions[1] + 1);
    checkpoint("command preset");
    check(!scan_armed, "a preset into the table must disarm");
    earlier = model_lines;
    enc_goto(shadow.positions[2] + 1, 10);
    wait_idle();
    check(model_lines == earlier, "no line after a preset into the table");
    cmd_preset(-20);
    enc_goto(0, 10);
    checkpoint("presets");

    // a load in the decoder cycle of a step wins and the step is lost
    enc_cfg.filter = FILTER_W'(3);
    enc_cfg.preset = POS_W'(-7);
    tick(30);
    enc_step(1'b1, 1);
    tick(FILTER_PAD + 1);
    enc_preset = 1'b1;
    tick(1);
    enc_preset   = 1'b0;
    pin_position = -7;
    checkpoint("load against a step");
    check(enc_position == POS_W'(-7), $sformatf(
          "a load in the cycle of a step must win, position %0d", enc_position));
    enc_cfg.filter = FILTER_W'(2);
    enc_goto(0, 10);
    checkpoint("after the load");
  endtask

  // steps in consecutive cycles over consecutive entries
  task automatic case_fast();
    int earlier;
    $display("tb_scan: steps in consecutive cycles");
    enc_cfg.filter = '0;
    enc_cfg.reverse_distance = REV_DIST_W'(2);
    set_zones(4'b0001);
    set_table(40, 1, 1, 8);
    commit_disabled();
    for (int k = 0; k < 4; k++) begin
      earlier = model_refused;
      enc_goto(shadow.positions[7] + 3, 1);
      tick(200);
      enc_goto(30, 1);
      tick(200);
      check(model_refused - earlier == 14, $sformatf(
            "fast sweeps refused %0d crossings, not 14", model_refused - earlier));
    end
    set_table(40, 1, 3, 30);
    commit_disabled();
    for (int k = 0; k < 20; k++) begin
      enc_goto(shadow.positions[$urandom_range(0, 29)] + $urandom_range(0, 2) - 1, $urandom_range(
               1, 3));
    end
    enc_goto(0, 2);
    enc_cfg.filter = FILTER_W'(2);
    checkpoint("fast");
  endtask

  task automatic case_random(int moves);
    $display("tb_scan: random walk");
    set_table(-30, 1, 4, 40);
    shadow.scan.bidirectional = 1'b1;
    commit_disabled();
    for (int k = 0; k < moves; k++) begin
      int hold;
      int target;
      case ($urandom_range(
          0, 5
      ))
        0: hold = 1;
        1: hold = $urandom_range(2, 5);
        default: hold = $urandom_range(6, 30);
      endcase
      if (hold < 16) enc_cfg.filter = FILTER_W'($urandom_range(0, hold - 1));
      else enc_cfg.filter = FILTER_W'($urandom_range(0, 15));
      target = pin_position + $urandom_range(0, 30) - 15;
      if (target < -60) target = -60;
      if (target > 160) target = 160;
      case ($urandom_range(
          0, 9
      ))
        0: credit = !credit;
        1: line_done_delay = $urandom_range(4, 300);
        2:
        if (!commit_ready && ready_countdown == 0) begin
          set_zones(ZONES'($urandom_range(1, 15)));
          // the register file refuses a fired zone that is coded and inverted
          for (int z = 0; z < ZONES; z++) begin
            bit coded;
            coded = 1'($urandom);
            set_code(z, coded, 1'($urandom), 1'($urandom) && !(coded && shadow.line.zone_mask[z]));
          end
          shadow.line.dead_time  = DEAD_W'($urandom_range(0, 3));
          shadow.line.min_period = PERIOD_W'($urandom_range(0, 200));
          if ($urandom_range(0, 2) == 0) set_doppler($urandom_range(2, 4), $urandom_range(0, 150));
          else clear_doppler();
          if ($urandom_range(0, 3) == 0) set_sta(random_sta_mask(), $urandom_range(0, ZONES - 1));
          else clear_sta();
          set_bmode(!shadow.line.doppler && ($urandom_range(0, 2) == 0));
          shadow.scan.bidirectional = 1'($urandom);
          request_commit($urandom_range(1, 50));
        end
        3: enc_glitch($urandom_range(0, 1), $urandom_range(1, 16), 20);
        default: ;
      endcase
      enc_goto(target, hold);
    end
    credit = 1'b1;
    line_done_delay = LINE_DONE_LATENCY;
    checkpoint("random");
    for (int z = 0; z < ZONES; z++) shadow.code[z] = '0;
    shadow.line.dead_time = '0;
    clear_doppler();
    clear_sta();
    set_bmode(1'b0);
  endtask

  task automatic case_table_end();
    int sizes[3] = '{1, 2, 3};
    int earlier;
    int last;
    int first;
    int offset;
    $display("tb_scan: short tables, arming at the top end and dither at the last entry");
    enc_cfg.filter = FILTER_W'(2);
    enc_cfg.reverse_distance = REV_DIST_W'(2);
    shadow.scan.bidirectional = 1'b1;
    shadow.line.min_period = '0;
    set_zones(4'b0001);
    foreach (sizes[k]) begin
      // Encoder presets in earlier cases leave the count apart from the pin
      // position, so the table is placed in count units and driven in pins.
      wait_idle();
      offset = model_count - pin_position;
      set_table(200, 8, 12, sizes[k]);
      first = shadow.positions[0] - offset;
      last = shadow.positions[sizes[k]-1] - offset;

      // arm above the last entry
      scan_enable = 1'b0;
      enc_goto(last + 6, 20);
      commit_disabled();
      check(scan_armed, $sformatf("%0d entries: scan must arm above the last entry", sizes[k]));

      // down and up through the whole table
      earlier = model_lines;
      enc_goto(first - 6, 20);
      checkpoint("table end, reverse sweep");
      check(model_lines - earlier == sizes[k], $sformatf(
            "%0d entries: reverse sweep from the top fired %0d lines, expected %0d",
            sizes[k],
            model_lines - earlier,
            sizes[k]
            ));
      earlier = model_lines;
      enc_goto(last + 6, 20);
      checkpoint("table end, forward sweep");
      check(model_lines - earlier == sizes[k], $sformatf(
            "%0d entries: forward sweep fired %0d lines, expected %0d",
            sizes[k],
            model_lines - earlier,
            sizes[k]
            ));

      // dither at the last entry, then full sweeps
      for (int turn = 0; turn < 4; turn++) begin
        enc_goto(last - 4, 20);
        enc_goto(last + 4, 20);
      end
      checkpoint("table end, dither");
      enc_goto(first - 6, 20);
      enc_goto(last + 6, 20);
      enc_goto(first - 6, 20);
      checkpoint("table end, return");
    end
    enc_goto(0, 12);
    checkpoint("table end");
  endtask

  // ---------------------------------------------------------------------------
  // Encoder edges after a reset, an enable and a swap
  // ---------------------------------------------------------------------------
  localparam int EDGE_FORWARD = 0;
  localparam int EDGE_REVERSE = 1;
  localparam int EDGE_ILLEGAL = 2;
  localparam int EDGE_INDEX = 3;
  localparam int AFTER_RESET = 0;
  localparam int AFTER_ENABLE = 1;
  localparam int AFTER_SWAP = 2;
  localparam int EDGE_PRESET = -40;

  // one encoder event, first sampled at the next rising edge
  task automatic encoder_event(int kind, output int first_edge);
    first_edge = cycle + 1;
    case (kind)
      EDGE_FORWARD: enc_step(1'b1, 40);
      EDGE_REVERSE: enc_step(1'b0, 40);
      EDGE_ILLEGAL: enc_illegal(40);
      default: index_pulse(20, 40);
    endcase
  endtask

  // Reference cycle of the round, the cycle after which the reset is
  // released, the enable is set or the swap is decided
  task automatic start_round(int after, output int origin);
    case (after)
      AFTER_RESET: begin
        while (enc_phase != 0) enc_step(1'b1, 20);
        tick(40);
        rst_n = 1'b0;
        tick(3);
        rst_n = 1'b1;
        reset_cycle = cycle;
        origin = cycle;
      end
      AFTER_ENABLE: begin
        scan_enable = 1'b1;
        origin = cycle;
      end
      default: begin
        set_table(200, 8, 12, 4);
        commit_and_wait();
        origin = commit_cycle;
      end
    endcase
  endtask

  // The event is first sampled at edge origin + offset. After a reset the
  // decoder adopts it when it reaches the decoder within the settle cycles,
  // and every other event counts as usual.
  task automatic edge_round(int after, int kind, int filter, int offset);
    string events[4] = '{"forward step", "reverse step", "illegal change", "index edge"};
    string origins[3] = '{"the reset", "the scan enable", "the swap decision"};
    string what;
    int origin;
    int first_edge;
    int count_before;
    int illegal_before;
    bit counted;
    int want_count;

    wait_idle();
    scan_enable = 1'b0;
    enc_cfg.filter = FILTER_W'(filter);
    enc_cfg.index_preset = (kind == EDGE_INDEX);
    enc_cfg.preset = POS_W'(EDGE_PRESET);
    tick(40);
    count_before   = (after == AFTER_RESET) ? 0 : model_count;
    illegal_before = seen_illegal;
    start_round(after, origin);
    what = $sformatf(
        "%s first sampled %0d edges after %s, filter %0d",
        events[kind],
        offset,
        origins[after],
        filter
    );
    check(cycle + 1 <= origin + offset, $sformatf("%s: edge already past", what));
    tick(origin + offset - 1 - cycle);
    encoder_event(kind, first_edge);
    check(first_edge == origin + offset, $sformatf(
          "%s: first sampled at edge %0d", what, first_edge - origin));

    counted = (after != AFTER_RESET) || (offset + ENC_TO_DECODER > DECODER_SETTLE);
    case (kind)
      EDGE_FORWARD: want_count = count_before + int'(counted);
      EDGE_REVERSE: want_count = count_before - int'(counted);
      EDGE_ILLEGAL: want_count = count_before;
      default: want_count = counted ? EDGE_PRESET : count_before;
    endcase
    tick(DECIDE + 10);
    check(enc_position == POS_W'(want_count), $sformatf(
          "%s: position expected %0d seen %0d", what, want_count, enc_position));
    check(seen_illegal - illegal_before == int'(counted && kind == EDGE_ILLEGAL), $sformatf(
          "%s: %0d illegal transitions counted", what, seen_illegal - illegal_before));
    if (kind == EDGE_INDEX) begin
      check(index_position == POS_W'(counted ? count_before : 0), $sformatf(
            "%s: index position %0d", what, index_position));
    end
    enc_cfg.index_preset = 1'b0;
    scan_enable = 1'b0;
    checkpoint(what);
  endtask

  task automatic case_encoder_edges();
    int filters[2] = '{0, 15};
    $display("tb_scan: encoder edges after a reset, a scan enable and a swap");
    for (int after = AFTER_RESET; after <= AFTER_SWAP; after++) begin
      foreach (filters[f]) begin
        for (int kind = EDGE_FORWARD; kind <= EDGE_INDEX; kind++) begin
          for (int offset = 10; offset <= 20; offset++) edge_round(after, kind, filters[f], offset);
        end
      end
    end
    enc_cfg.filter = FILTER_W'(2);
  endtask

  `include "tb_scan_compound.svh"
  `include "tb_scan_bmode.svh"

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin : main
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    active = '{default: '0};
    active.line.samples = DEPTH_W'(1024);
    active.line.zone_mask = 4'b0001;
    foreach (active.positions[i]) active.positions[i] = 0;
    shadow = active;
    model_cfg = active;
    foreach (model_done[i]) model_done[i] = 1'b0;
    foreach (pins_at[i]) pins_at[i] = '0;
    foreach (filter_at[i]) filter_at[i] = 0;
    foreach (preset_at[i]) preset_at[i] = 1'b0;
    enc_cfg.filter = FILTER_W'(2);
    enc_cfg.reverse_distance = REV_DIST_W'(2);

    tick(5);
    rst_n = 1'b1;
    reset_cycle = cycle;
    tick(60);

    shadow.line.samples = DEPTH_W'(64);
    set_zones(4'b0001);
    case_sweeps();
    case_latency();
    case_refusals();
    case_dither_commit();
    case_reversal_commit();
    case_mid_table();
    case_zones();
    case_shots();
    case_inverted();
    case_doppler_timing();
    case_doppler_shots();
    case_doppler_refusals();
    case_compound();
    case_bmode();
    case_sta_masks();
    case_sta_refusals();
    case_sta_alternate();
    case_reversal_variants();
    case_swap_next_step();
    case_adjacent_crossings();
    case_last_entry_commit();
    case_commit_without_step();
    case_encoder();
    case_fast();
    case_random(400);
    case_table_end();
    case_doppler_reset();
    case_sta_reset();
    case_encoder_edges();
    wait_idle();

    $display(
        "tb_scan: %0d lines, %0d refusals, %0d illegal transitions, %0d commits (%0d swaps), %0d late members",
        model_lines, model_refused, model_illegal, commits_applied, commits_swapped, model_late);
    $display("tb_scan: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  initial begin : watchdog
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "tb_scan: watchdog expired at cycle %0d", cycle);
  end

endmodule

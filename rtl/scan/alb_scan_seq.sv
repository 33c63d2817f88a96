// =============================================================================
// alb_scan_seq.sv : scan sequencer, encoder to firing descriptors
// =============================================================================

`include "alb_assert.svh"

module alb_scan_seq
  import alb_pkg::*;
#(
    parameter int NUM_RINGS = 8,
    parameter int SPC       = 4
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           enc_a_i,
    input  logic                           enc_b_i,
    input  logic                           enc_index_i,
    // The sequencer needs the zone depths, the STA fields and the ensemble
    // timing only, the rest belongs to the datapath.
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_cfg_t                      line_cfg_i,
    input  zone_cfg_t    [      ZONES-1:0] zone_cfg_i,
    input  code_cfg_t    [      ZONES-1:0] code_cfg_i,
    input  doppler_cfg_t                   doppler_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  scan_cfg_t                      scan_cfg_i,
    input  enc_cfg_t                       enc_cfg_i,
    input  logic                           scan_enable_i,
    input  logic                           enc_preset_i,
    output logic                           scan_rd_en_o,
    output logic         [SCAN_ADDR_W-1:0] scan_rd_addr_o,
    input  logic signed  [      POS_W-1:0] scan_rd_data_i,
    input  logic                           commit_ready_i,
    // The committed set is needed in the apply cycle only, and partly.
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_cfg_t                      commit_line_i,
    input  zone_cfg_t    [      ZONES-1:0] commit_zone_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  scan_cfg_t                      commit_scan_cfg_i,
    input  logic                           commit_swap_i,
    output logic                           commit_apply_o,
    input  logic                           commit_done_i,
    input  logic                           commit_scan_i,
    input  logic                           credit_i,
    input  logic                           firing_done_i,
    input  logic                           line_done_i,
    output fire_t                          fire_o,
    output line_meta_t                     meta_o,
    output logic                           ev_fired_o,
    output logic                           ev_refused_o,
    output logic                           ev_illegal_o,
    output logic                           pri_late_o,
    output logic                           ev_pri_late_o,
    output logic signed  [      POS_W-1:0] enc_position_o,
    output logic signed  [      POS_W-1:0] index_position_o,
    output logic         [           31:0] line_number_o,
    output logic         [           31:0] timestamp_o,
    output logic                           line_in_flight_o,
    output logic                           scan_armed_o,
    output logic                           reverse_o
);

  localparam int SPC_SHIFT = $clog2(SPC);
  localparam int EXTRA_WORDS = comp_extra_words(SPC);
  localparam int MAX_SHOTS = 2 * ZONES;
  localparam logic [MAX_RINGS-1:0] BUILD_RINGS = MAX_RINGS'((1 << NUM_RINGS) - 1);

  // filter output, decoder, direction, commit, crossing and descriptor
  localparam int STAGES = 6;

  // cycles from the line start, enough for member 15 at the longest PRI
  localparam int TIME_W = PRI_W + MEMBER_W;

  typedef logic [DEPTH_W-1:0] depth_t;
  typedef logic [MEMBER_W-1:0] member_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [MAX_RINGS-1:0] rings_t;

  logic                     step;
  logic                     step_up;
  logic                     load;
  logic signed [ POS_W-1:0] count;
  logic signed [ POS_W-1:0] count_prev;
  logic                     reverse;
  logic                     new_sweep;

  logic                     start;
  logic signed [ POS_W-1:0] start_position;
  logic                     start_reverse;

  logic                     apply;
  scan_cfg_t                scan_cfg;
  // Only the zone depths and the minimum period are read from these
  /* verilator lint_off UNUSEDSIGNAL */
  line_cfg_t                line_cfg;
  zone_cfg_t   [ ZONES-1:0] zone_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  logic        [ ZONES-1:0] next_set;
  depth_t      [ ZONES-1:0] reach_q;
  logic        [ ZONES-1:0] has_next_q;

  logic        [ ZONES-1:0] coded_set;
  logic        [ ZONES-1:0] paired_set;
  logic        [ ZONES-1:0] inverted_set;
  logic        [ ZONES-1:0] second_set;

  logic        [ ZONES-1:0] remain_q;
  logic                     shot_b_q;
  logic                     in_member;
  logic                     pending;
  logic                     opening;
  logic        [ ZONES-1:0] zones;
  logic        [ZONE_W-1:0] zone;
  logic        [ ZONES-1:0] zone_bit;
  depth_t                   end_sample;
  logic        [WORD_W-1:0] out_words;
  depth_t                   prev_end_q;
  logic                     free;
  logic                     later;
  logic        [DEAD_W-1:0] dead_q;
  logic                     waiting_q;
  logic                     firing_q;

  rings_t                   sta_mask;
  rings_t                   rings;
  rings_t                   rings_q;
  rings_t                   rings_left;
  logic        [RING_W-1:0] ring;

  logic                     ensemble_line;
  member_t                  final_member;
  member_t                  final_member_q;
  member_t                  member_next;
  logic                     more_members;
  logic                     boundary;
  logic                     holding_q;
  logic                     due;
  logic                     lapsed;
  logic                     advance;
  logic                     late;
  time_t                    elapsed_q;
  time_t                    elapsed_next;
  time_t                    target_q;
  logic                     pri_late_q;
  logic                     ev_pri_late_q;

  fire_t                    fire_q;
  line_meta_t               meta_q;
  logic                     ev_fired_q;
  logic        [      31:0] line_number_q;
  logic        [      31:0] timestamp_q;
  logic                     in_flight_q;

  // ---------------------------------------------------------------------------
  // Encoder
  // ---------------------------------------------------------------------------
  alb_scan_encoder u_encoder (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enc_a_i         (enc_a_i),
      .enc_b_i         (enc_b_i),
      .enc_index_i     (enc_index_i),
      .enc_cfg_i       (enc_cfg_i),
      .enc_preset_i    (enc_preset_i),
      .step_o          (step),
      .step_up_o       (step_up),
      .load_o          (load),
      .count_o         (count),
      .count_prev_o    (count_prev),
      .reverse_o       (reverse),
      .new_sweep_o     (new_sweep),
      .illegal_o       (ev_illegal_o),
      .position_o      (enc_position_o),
      .index_position_o(index_position_o),
      .direction_o     (reverse_o)
  );

  // ---------------------------------------------------------------------------
  // Configuration in use
  // ---------------------------------------------------------------------------
  // The register file turns its active set in the cycle of commit_apply_o, so
  // for that cycle the walk and the zone depths read the committed set from
  // the commit port. No line starts in that cycle, so the firing sequence
  // keeps the active set.
  assign line_cfg = apply ? commit_line_i : line_cfg_i;
  assign zone_cfg = apply ? commit_zone_i : zone_cfg_i;
  assign scan_cfg = apply ? commit_scan_cfg_i : scan_cfg_i;

  // ---------------------------------------------------------------------------
  // Table walk
  // ---------------------------------------------------------------------------
  alb_scan_walk u_walk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .step_i         (step),
      .step_up_i      (step_up),
      .load_i         (load),
      .count_i        (count),
      .count_prev_i   (count_prev),
      .reverse_i      (reverse),
      .new_sweep_i    (new_sweep),
      .min_period_i   (line_cfg.min_period),
      .scan_cfg_i     (scan_cfg),
      .scan_enable_i  (scan_enable_i),
      .scan_rd_en_o   (scan_rd_en_o),
      .scan_rd_addr_o (scan_rd_addr_o),
      .scan_rd_data_i (scan_rd_data_i),
      .commit_ready_i (commit_ready_i),
      .commit_swap_i  (commit_swap_i),
      .commit_count_i (commit_scan_cfg_i.count),
      .commit_apply_o (apply),
      .commit_done_i  (commit_done_i),
      .commit_scan_i  (commit_scan_i),
      .credit_i       (credit_i),
      .line_done_i    (line_done_i),
      .fire_o         (start),
      .fire_position_o(start_position),
      .fire_reverse_o (start_reverse),
      .refused_o      (ev_refused_o),
      .armed_o        (scan_armed_o)
  );

  // ---------------------------------------------------------------------------
  // Zone depths
  // ---------------------------------------------------------------------------
  // reach_q[z] holds S + B of the next fired zone after z, one cycle behind the
  // configuration. A commit changes the set at least one cycle before the first
  // descriptor of a line is built, so the registers are current by then.
  always_comb begin
    for (int z = 0; z < ZONES; z++) begin
      next_set[z] = 1'b0;
    end
    for (int z = 0; z < ZONES; z++) begin
      for (int k = z + 1; k < ZONES; k++) begin
        if (line_cfg.zone_mask[k]) begin
          next_set[z] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int z = 0; z < ZONES; z++) begin
      reach_q[z]    <= '0;
      has_next_q[z] <= next_set[z];
      for (int k = ZONES - 1; k > z; k--) begin
        if (line_cfg.zone_mask[k]) begin
          reach_q[z] <= DEPTH_W'(zone_cfg[k].start_depth) + DEPTH_W'(zone_cfg[k].blend_len);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Code sets
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int z = 0; z < ZONES; z++) begin
      coded_set[z] = code_cfg_i[z].coded;
      paired_set[z] = code_cfg_i[z].coded && code_cfg_i[z].paired;
      inverted_set[z] = code_cfg_i[z].inverted;
      second_set[z] = paired_set[z] || inverted_set[z];
    end
  end

  // ---------------------------------------------------------------------------
  // Firing sequence
  // ---------------------------------------------------------------------------
  // A paired or inverted zone fires shot A from the zone mask and then shot B
  // from shot_b_q, which repeats the zone, its end and its word counts. An STA
  // line repeats its one zone for every ring left in rings_q. A Doppler line
  // runs the whole sequence once per member, and a compound line once per look.
  assign in_member = (remain_q != '0) || shot_b_q || (rings_q != '0);
  assign more_members = !fire_q.last_member;
  assign pending = in_member || more_members;

  // next firing by the dead-time rule, inside a member or at its end
  assign free = firing_done_i ? pending && (line_cfg_i.dead_time == '0) :
                waiting_q && (dead_q == DEAD_W'(1));

  assign later = free && in_member;
  assign boundary = free && !in_member;

  // A member opens with the first fired zone, so the zone search does not wait
  // for the due decision.
  assign opening = start || !in_member;
  assign zones = opening ? line_cfg_i.zone_mask : remain_q;

  // index of the lowest set bit, 0 for none
  function automatic logic [RING_W-1:0] lowest(rings_t bits);
    logic [RING_W-1:0] index;
    index = '0;
    for (int i = MAX_RINGS - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = RING_W'(i);
      end
    end
    return index;
  endfunction

  assign zone = ZONE_W'(lowest(rings_t'(zones)));

  assign zone_bit = ZONES'(1) << zone;

  always_comb begin
    end_sample = line_cfg_i.samples;
    if (has_next_q[zone] && (reach_q[zone] < line_cfg_i.samples)) begin
      end_sample = reach_q[zone];
    end
  end

  assign out_words = WORD_W'((end_sample + DEPTH_W'(SPC - 1)) >> SPC_SHIFT);

  // transmitting rings, lowest first
  assign sta_mask = line_cfg_i.sta ? line_cfg_i.sta_mask & BUILD_RINGS : '0;
  assign rings = opening ? sta_mask : rings_q;
  assign ring = lowest(rings);

  assign rings_left = rings & ~(rings_t'(1) << ring);

  // ---------------------------------------------------------------------------
  // Ensemble timing
  // ---------------------------------------------------------------------------
  // elapsed_q counts the cycles since the line's first strobe and saturates
  // at 2^24 - 1, above every due time. target_q holds m PRI of the next
  // member m. A member decided in cycle t strobes in t + 1, so the decision
  // compares the count of t + 1. Both registers move on the strobes, because
  // no member is decided in the cycle of a strobe.
  assign ensemble_line = line_cfg_i.doppler || line_cfg_i.compound;
  assign final_member = ensemble_line ? MEMBER_W'(doppler_cfg_i.ensemble - 1'b1) : '0;
  assign member_next = fire_q.member + 1'b1;

  assign elapsed_next = (elapsed_q == '1) ? elapsed_q : elapsed_q + 1'b1;
  assign due = elapsed_next >= target_q;
  assign lapsed = elapsed_next > target_q;
  assign advance = (boundary || holding_q) && due;
  assign late = advance && lapsed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_member_q <= '0;
      holding_q      <= 1'b0;
      elapsed_q      <= '0;
      target_q       <= '0;
      pri_late_q     <= 1'b0;
      ev_pri_late_q  <= 1'b0;
    end else begin
      holding_q     <= (boundary || holding_q) && !due;
      ev_pri_late_q <= late;
      if (start) begin
        final_member_q <= final_member;
        pri_late_q     <= 1'b0;
      end else if (late) begin
        pri_late_q <= 1'b1;
      end

      if (fire_q.valid && fire_q.line_first) begin
        elapsed_q <= TIME_W'(1);
        target_q  <= TIME_W'(doppler_cfg_i.pri);
      end else begin
        if (in_flight_q) begin
          elapsed_q <= elapsed_next;
        end
        if (fire_q.valid && fire_q.first) begin
          target_q <= target_q + TIME_W'(doppler_cfg_i.pri);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remain_q           <= '0;
      shot_b_q           <= 1'b0;
      prev_end_q         <= '0;
      dead_q             <= '0;
      waiting_q          <= 1'b0;
      firing_q           <= 1'b0;
      rings_q            <= '0;
      fire_q             <= '0;

      // no firing is owed after reset
      fire_q.last        <= 1'b1;
      fire_q.last_member <= 1'b1;
    end else begin
      fire_q.valid <= start || later || advance;
      if (later && shot_b_q) begin
        fire_q.line_first <= 1'b0;
        fire_q.first      <= 1'b0;
        fire_q.last       <= remain_q == '0;
        fire_q.shot       <= SHOT_B;
        fire_q.invert     <= inverted_set[fire_q.zone];
        fire_q.prev_end   <= fire_q.end_sample;
        shot_b_q          <= 1'b0;
      end else if (later && rings_q != '0) begin
        fire_q.line_first <= 1'b0;
        fire_q.first      <= 1'b0;
        fire_q.last       <= rings_left == '0;
        fire_q.prev_end   <= fire_q.end_sample;
        fire_q.tx_ring    <= ring;
        rings_q           <= rings_left;
      end else if (start || later || advance) begin
        fire_q.zone       <= zone;
        fire_q.line_first <= start;
        fire_q.first      <= opening;
        fire_q.last       <= ((zones & ~zone_bit) == '0) && !second_set[zone] && (rings_left == '0);
        fire_q.shot       <= SHOT_A;
        fire_q.coded      <= coded_set[zone];
        fire_q.paired     <= paired_set[zone];
        fire_q.invert     <= 1'b0;
        fire_q.first_zone <= opening;
        fire_q.end_sample <= end_sample;
        fire_q.prev_end   <= opening ? '0 : prev_end_q;
        fire_q.out_words  <= out_words;
        fire_q.beam_words <= coded_set[zone] ? out_words + WORD_W'(EXTRA_WORDS) : out_words;
        fire_q.sta        <= line_cfg_i.sta;
        fire_q.tx_ring    <= ring;
        fire_q.sta_shift  <= line_cfg_i.sta ? line_cfg_i.sta_shift : '0;
        remain_q          <= zones & ~zone_bit;
        rings_q           <= rings_left;
        shot_b_q          <= second_set[zone];
        prev_end_q        <= end_sample;
      end
      if (start) begin
        fire_q.member      <= '0;
        fire_q.last_member <= final_member == '0;
      end else if (advance) begin
        fire_q.member      <= member_next;
        fire_q.last_member <= member_next == final_member_q;
      end

      // dead time between firings
      if (firing_done_i) begin
        firing_q  <= 1'b0;
        waiting_q <= pending && (line_cfg_i.dead_time != '0);
        dead_q    <= line_cfg_i.dead_time;
      end else begin
        if (dead_q != '0) begin
          dead_q <= dead_q - 1'b1;
        end
        if (waiting_q) begin
          waiting_q <= dead_q != DEAD_W'(1);
        end
      end
      if (start || later || advance) begin
        firing_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line metadata and counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q        <= '0;
      ev_fired_q    <= 1'b0;
      line_number_q <= '0;
      timestamp_q   <= '0;
      in_flight_q   <= 1'b0;
    end else begin
      timestamp_q <= timestamp_q + 1'b1;
      ev_fired_q  <= start;
      if (start) begin
        meta_q <= '{
            line_number: line_number_q,
            position: start_position,
            reverse: start_reverse,
            zone_mask: line_cfg_i.zone_mask,
            timestamp: timestamp_q + 1'b1,
            mode: line_cfg_i.mode,
            doppler: line_cfg_i.doppler,
            decim: line_cfg_i.decim,
            gate: line_cfg_i.doppler ? doppler_cfg_i.gate : '0,
            samples: line_cfg_i.samples,
            coded_mask: line_cfg_i.zone_mask & coded_set,
            paired_mask: line_cfg_i.zone_mask & paired_set,
            inverted_mask: line_cfg_i.zone_mask & inverted_set,
            sta: line_cfg_i.sta,
            sta_mask: sta_mask,
            compound: line_cfg_i.compound,
            ensemble: line_cfg_i.compound ? doppler_cfg_i.ensemble : '0,
            bmode: line_cfg_i.bmode
        };
        line_number_q <= line_number_q + 1'b1;
      end
      if (fire_q.valid && fire_q.line_first) begin
        in_flight_q <= 1'b1;
      end else if (line_done_i) begin
        in_flight_q <= 1'b0;
      end
    end
  end

  assign fire_o           = fire_q;
  assign meta_o           = meta_q;
  assign ev_fired_o       = ev_fired_q;
  assign line_number_o    = line_number_q;
  assign timestamp_o      = timestamp_q;
  assign line_in_flight_o = in_flight_q;
  assign pri_late_o       = pri_late_q;
  assign ev_pri_late_o    = ev_pri_late_q;
  assign commit_apply_o   = apply;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(build_legal_a, build_ok(NUM_RINGS, SPC))
  `ALB_ASSERT_INIT(latency_a, FILTER_PAD + STAGES + FIRE_TO_T0 == TX_LATENCY)
  `ALB_ASSERT(first_fire_idle_a, fire_q.valid && fire_q.line_first |-> !in_flight_q)
  `ALB_ASSERT(later_fire_in_line_a, fire_q.valid && !fire_q.line_first |-> in_flight_q)
  `ALB_ASSERT(start_idle_a, start |-> !firing_q && !waiting_q && !pending && !holding_q)
  `ALB_ASSERT(done_per_fire_a, firing_done_i |-> firing_q)
  `ALB_ASSERT(fire_after_done_a, later || advance |-> !firing_q || firing_done_i)
  `ALB_ASSERT(mask_set_a, start |-> line_cfg_i.zone_mask != '0)
  `ALB_ASSERT(end_in_line_a,
              fire_q.valid |-> fire_q.end_sample != '0 && fire_q.end_sample <= meta_q.samples)
  `ALB_ASSERT(end_ascending_a, fire_q.valid |-> fire_q.end_sample >= fire_q.prev_end)
  `ALB_ASSERT(
      words_cover_end_a,
      fire_q.valid |-> int'(fire_q.out_words) * SPC >= int'(fire_q.end_sample) && int'(fire_q.out_words) * SPC < int'(fire_q.end_sample) + SPC)
  `ALB_ASSERT(first_prev_zero_a, fire_q.valid && fire_q.first |-> fire_q.prev_end == '0)
  `ALB_ASSERT(ev_fired_first_a, ev_fired_q == (fire_q.valid && fire_q.line_first))
  `ALB_ASSERT(apply_idle_a, commit_apply_o |-> commit_ready_i && !in_flight_q)
  `ALB_ASSERT(done_ends_line_a, line_done_i |-> in_flight_q && !firing_q && !pending)
  `ALB_ASSERT(active_as_committed_a, apply |=> line_cfg_i == $past(commit_line_i)
                                     && scan_cfg_i == $past(commit_scan_cfg_i))
  `ALB_ASSERT(no_line_at_apply_a,
              apply |-> !start && !later && !advance && !fire_q.valid && !in_flight_q)

  // shots
  `ALB_ASSERT(out_words_set_a, fire_q.valid |-> fire_q.out_words != '0)
  `ALB_ASSERT(
      beam_words_a,
      fire_q.valid |-> fire_q.beam_words == (fire_q.coded ? fire_q.out_words + WORD_W'(EXTRA_WORDS) : fire_q.out_words))
  `ALB_ASSERT(beam_words_range_a, fire_q.valid |-> int'(fire_q.beam_words) * SPC <= BEAM_MAX)
  `ALB_ASSERT(shot_b_second_a, fire_q.valid && fire_q.shot == SHOT_B |-> second_set[fire_q.zone])
  `ALB_ASSERT(invert_uncoded_shot_b_a,
              fire_q.valid && fire_q.invert |-> fire_q.shot == SHOT_B && !fire_q.coded)
  `ALB_ASSERT(first_is_shot_a_a,
              fire_q.valid && fire_q.first |-> fire_q.shot == SHOT_A && fire_q.first_zone)
  `ALB_ASSERT(paired_flag_a, fire_q.valid |-> fire_q.paired == paired_set[fire_q.zone])

  // members
  `ALB_ASSERT(line_first_member_a,
              fire_q.valid && fire_q.first |-> fire_q.line_first == (fire_q.member == '0))
  `ALB_ASSERT(line_first_is_first_a, fire_q.valid && fire_q.line_first |-> fire_q.first)
  `ALB_ASSERT(
      last_member_a,
      fire_q.valid |-> fire_q.last_member == (fire_q.member == ((meta_q.doppler || meta_q.compound) ? MEMBER_W'(doppler_cfg_i.ensemble - 1'b1) : '0)))
  `ALB_ASSERT(hold_for_due_a, holding_q |-> more_members && !in_member && !firing_q && !waiting_q)
  `ALB_ASSERT(no_member_owed_a, !in_flight_q && !fire_q.valid |-> fire_q.last_member)

  // compound lines, whose set the commit check has passed
  `ALB_ASSERT(compound_alone_a,
              start && line_cfg_i.compound |-> !line_cfg_i.doppler && !line_cfg_i.sta)
  `ALB_ASSERT(compound_looks_a,
              start && line_cfg_i.compound |-> doppler_cfg_i.ensemble inside {[2 : MEMBERS_MAX]})
  `ALB_ASSERT(
      compound_meta_a,
      fire_q.valid && fire_q.line_first |-> meta_q.ensemble == (meta_q.compound ? doppler_cfg_i.ensemble : '0))

  // STA lines, whose set the commit check has passed
  `ALB_ASSERT(sta_one_zone_a, start && line_cfg_i.sta |-> zones == zone_bit)
  `ALB_ASSERT(sta_mask_set_a, start && line_cfg_i.sta |-> sta_mask != '0)
  `ALB_ASSERT(sta_no_doppler_a, start && line_cfg_i.sta |-> !line_cfg_i.doppler)
  `ALB_ASSERT(
      sta_uncoded_a,
      start && line_cfg_i.sta |-> !code_cfg_i[zone].coded && !code_cfg_i[zone].paired && !code_cfg_i[zone].inverted)
  `ALB_ASSERT(sta_alone_a, rings_q != '0 |-> fire_q.sta && remain_q == '0 && !shot_b_q)
  `ALB_ASSERT(sta_line_a, fire_q.valid |-> fire_q.sta == meta_q.sta)
  `ALB_ASSERT(sta_meta_mask_a, fire_q.valid && fire_q.line_first |-> meta_q.sta_mask == sta_mask)
  `ALB_ASSERT(
      sta_fields_a,
      fire_q.valid && fire_q.sta |-> fire_q.shot == SHOT_A && !fire_q.coded && !fire_q.paired && !fire_q.invert && fire_q.first_zone && fire_q.member == '0 && fire_q.last_member)
  `ALB_ASSERT(
      sta_depth_a,
      fire_q.valid && fire_q.sta |-> fire_q.end_sample == meta_q.samples && fire_q.beam_words == fire_q.out_words && fire_q.prev_end == (fire_q.first ? '0 : meta_q.samples))
  `ALB_ASSERT(
      sta_zone_a,
      fire_q.valid && fire_q.sta |-> meta_q.zone_mask == ZONES'(1) << fire_q.zone && fire_q.sta_shift == line_cfg_i.sta_shift)
  `ALB_ASSERT(sta_ring_a, fire_q.valid && fire_q.sta |-> meta_q.sta_mask[fire_q.tx_ring])
  `ALB_ASSERT(plain_fields_a,
              fire_q.valid && !fire_q.sta |-> fire_q.tx_ring == '0 && fire_q.sta_shift == '0)

`ifndef SYNTHESIS
  // firings of the member and the previous firing
  int                   shots_q;
  logic    [ZONE_W-1:0] before_zone_q;
  shot_e                before_shot_q;
  logic                 before_last_q;
  member_t              before_member_q;
  logic                 before_final_q;
  rings_t               fired_rings_q;
  rings_t               rings_below;
  rings_t               rings_above;

  // cycles since the line's first strobe and since the latest firing done
  int                   since_line_q;
  int                   since_done_q;
  int                   member_due;
  int                   dead_gap;
  logic                 member_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shots_q         <= 0;
      before_zone_q   <= '0;
      before_shot_q   <= SHOT_A;
      before_last_q   <= 1'b0;
      before_member_q <= '0;
      before_final_q  <= 1'b0;
      fired_rings_q   <= '0;
    end else if (fire_q.valid) begin
      shots_q         <= fire_q.first ? 1 : shots_q + 1;
      before_zone_q   <= fire_q.zone;
      before_shot_q   <= fire_q.shot;
      before_last_q   <= fire_q.last;
      before_member_q <= fire_q.member;
      before_final_q  <= fire_q.last_member;
      fired_rings_q   <= (fire_q.first ? '0 : fired_rings_q) | (rings_t'(1) << fire_q.tx_ring);
    end
  end

  assign rings_below = (rings_t'(1) << fire_q.tx_ring) - 1'b1;
  assign rings_above = ~rings_below & ~(rings_t'(1) << fire_q.tx_ring);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_line_q <= 0;
      since_done_q <= 0;
    end else begin
      since_line_q <= (fire_q.valid && fire_q.line_first) ? 1 : since_line_q + 1;
      since_done_q <= firing_done_i ? 1 : since_done_q + 1;
    end
  end

  assign member_first = fire_q.valid && fire_q.first && !fire_q.line_first;
  assign member_due   = int'(fire_q.member) * int'(doppler_cfg_i.pri);
  assign dead_gap     = int'(line_cfg_i.dead_time) + 1;

  `ALB_ASSERT(shots_per_member_a, fire_q.valid && !fire_q.first |-> shots_q < MAX_SHOTS)
  `ALB_ASSERT(member_order_a, member_first |-> fire_q.member == before_member_q + 1'b1)
  `ALB_ASSERT(member_after_last_a, member_first |-> before_last_q && !before_final_q)
  `ALB_ASSERT(
      member_constant_a,
      fire_q.valid && !fire_q.first |-> fire_q.member == before_member_q && fire_q.last_member == before_final_q)
  `ALB_ASSERT(member_not_early_a, member_first |-> since_line_q >= member_due)
  `ALB_ASSERT(member_not_before_ready_a, member_first |-> since_done_q >= dead_gap)
  `ALB_ASSERT(member_on_time_a,
              member_first |-> since_line_q == member_due || since_done_q == dead_gap)
  `ALB_ASSERT(late_when_lapsed_a, ev_pri_late_q == (member_first && since_line_q > member_due))
  `ALB_ASSERT(firing_after_dead_a, fire_q.valid && !fire_q.first |-> since_done_q == dead_gap)
  `ALB_ASSERT(
      shot_b_follows_a_a,
      fire_q.valid && fire_q.shot == SHOT_B |-> !fire_q.first && before_shot_q == SHOT_A && before_zone_q == fire_q.zone && !before_last_q)
  `ALB_ASSERT(pair_completes_a,
              fire_q.valid && fire_q.shot == SHOT_A && second_set[fire_q.zone] |-> !fire_q.last)
  `ALB_ASSERT(
      shot_a_zone_ascends_a,
      fire_q.valid && fire_q.shot == SHOT_A && !fire_q.first && !fire_q.sta |-> fire_q.zone > before_zone_q && !fire_q.first_zone)

  // every ring of the mask once, in ascending order, and no other firing
  `ALB_ASSERT(
      sta_order_a,
      fire_q.valid && fire_q.sta |-> (meta_q.sta_mask & rings_below) == (fire_q.first ? '0 : fired_rings_q))
  `ALB_ASSERT(sta_last_a,
              fire_q.valid && fire_q.sta |-> fire_q.last == ((meta_q.sta_mask & rings_above) == '0))
  `ALB_ASSERT(sta_same_zone_a,
              fire_q.valid && fire_q.sta && !fire_q.first |-> fire_q.zone == before_zone_q)

  `ALB_COVER(cov_invert_eighth_shot, fire_q.valid && fire_q.invert && shots_q == MAX_SHOTS - 1)
`endif

  // Cover points
  `ALB_COVER(cov_pair_first_zone, fire_q.valid && fire_q.shot == SHOT_B && fire_q.first_zone)
  `ALB_COVER(cov_pair_later_zone, fire_q.valid && fire_q.shot == SHOT_B && !fire_q.first_zone)
  `ALB_COVER(cov_invert_first_zone, fire_q.valid && fire_q.invert && fire_q.first_zone)
  `ALB_COVER(cov_invert_later_zone, fire_q.valid && fire_q.invert && !fire_q.first_zone)
  `ALB_COVER(cov_invert_last_zone,
             fire_q.valid && fire_q.invert && fire_q.last && !fire_q.first_zone)
  `ALB_COVER(cov_coded_last_zone, fire_q.valid && fire_q.last && fire_q.coded)
  `ALB_COVER(cov_invert_with_pair, fire_q.valid && fire_q.invert && meta_q.paired_mask != '0)
  `ALB_COVER(cov_member_late, ev_pri_late_q)
  `ALB_COVER(cov_member_waits_due, advance && holding_q)
  `ALB_COVER(cov_ensemble_2,
             fire_q.valid && fire_q.first && fire_q.last_member && fire_q.member == MEMBER_W'(1))
  `ALB_COVER(cov_ensemble_16,
             fire_q.valid && fire_q.first && fire_q.last_member && fire_q.member == MEMBER_W'(15))
  `ALB_COVER(cov_doppler_paired,
             fire_q.valid && meta_q.doppler && fire_q.paired && fire_q.member != '0)
  `ALB_COVER(cov_doppler_inverted,
             fire_q.valid && meta_q.doppler && fire_q.invert && fire_q.member != '0)
  `ALB_COVER(cov_doppler_coded,
             fire_q.valid && meta_q.doppler && fire_q.coded && fire_q.member != '0)
  `ALB_COVER(cov_doppler_zones,
             fire_q.valid && meta_q.doppler && !fire_q.first_zone && fire_q.member != '0)
  `ALB_COVER(cov_compound_late, ev_pri_late_q && meta_q.compound)
  `ALB_COVER(cov_compound_waits_due, advance && holding_q && meta_q.compound)
  `ALB_COVER(
      cov_compound_16,
      fire_q.valid && fire_q.first && fire_q.last_member && meta_q.compound && fire_q.member == MEMBER_W'(15))
  `ALB_COVER(cov_compound_zones,
             fire_q.valid && meta_q.compound && !fire_q.first_zone && fire_q.member != '0)
  `ALB_COVER(cov_sta_one_ring, fire_q.valid && fire_q.sta && fire_q.first && fire_q.last)
  `ALB_COVER(cov_sta_every_ring,
             fire_q.valid && fire_q.sta && fire_q.last && meta_q.sta_mask == BUILD_RINGS)
  `ALB_COVER(cov_sta_outer_ring,
             fire_q.valid && fire_q.sta && int'(fire_q.tx_ring) == NUM_RINGS - 1 && !fire_q.first)

endmodule

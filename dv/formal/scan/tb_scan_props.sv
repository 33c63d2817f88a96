// =============================================================================
// tb_scan_props.sv : scan sequencer firing and commit properties
// =============================================================================

`include "alb_assert.svh"

module tb_scan_props
  import alb_pkg::*;
#(
    parameter int NUM_RINGS = MAX_RINGS
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input line_cfg_t                line_cfg_i,
    input code_cfg_t    [ZONES-1:0] code_cfg_i,
    input doppler_cfg_t             doppler_cfg_i,
    input fire_t                    fire_o,
    input line_meta_t               meta_o,
    input logic                     firing_done_i,
    input logic                     line_done_i,
    input logic                     commit_ready_i,
    input logic                     commit_apply_o,
    input logic                     line_in_flight_o,
    input logic                     pri_late_o,
    input logic                     ev_pri_late_o
);

  localparam int TIME_W = PRI_W + MEMBER_W;
  localparam logic [MAX_RINGS-1:0] BUILD_RINGS = MAX_RINGS'((1 << NUM_RINGS) - 1);

  typedef logic [MAX_RINGS-1:0] rings_t;

  logic             first_fire;
  logic             later_fire;
  logic             member_fire;
  logic [ZONES-1:0] second_set;
  logic [ZONES-1:0] code_clash;
  logic             second_zone;
  logic             inverted_zone;

  assign first_fire  = fire_o.valid && fire_o.line_first;
  assign later_fire  = fire_o.valid && !fire_o.line_first;
  assign member_fire = fire_o.valid && fire_o.first && !fire_o.line_first;

  // Zones that fire a shot B, and fired zones that the commit check refuses
  always_comb begin
    for (int z = 0; z < ZONES; z++) begin
      second_set[z] = (code_cfg_i[z].coded && code_cfg_i[z].paired) || code_cfg_i[z].inverted;
      code_clash[z] = line_cfg_i.zone_mask[z] && code_cfg_i[z].coded && code_cfg_i[z].inverted;
    end
  end

  assign second_zone   = second_set[fire_o.zone];
  assign inverted_zone = code_cfg_i[fire_o.zone].inverted;

  // ---------------------------------------------------------------------------
  // Line and firing state
  // ---------------------------------------------------------------------------
  // A line is open from its first strobe through the cycle of line_done_i, and
  // a firing is active from its strobe through the cycle of firing_done_i.
  // last_fired_q marks the last firing of the last member.
  logic               line_open_q;
  logic               firing_q;
  logic               last_fired_q;
  logic               last_done_q;
  logic               apply_q;
  logic               ready_q;

  // firings of the open member, and the zone and shot of the latest one, and
  // whether that was a shot A whose shot B is still to come
  logic  [       3:0] shots_q;
  logic  [ZONE_W-1:0] shot_zone_q;
  shot_e              shot_q;
  logic               shot_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_open_q  <= 1'b0;
      firing_q     <= 1'b0;
      last_fired_q <= 1'b0;
      last_done_q  <= 1'b0;
      apply_q      <= 1'b0;
      ready_q      <= 1'b0;
      shots_q      <= '0;
      shot_zone_q  <= '0;
      shot_q       <= SHOT_A;
      shot_owed_q  <= 1'b0;
    end else begin
      if (fire_o.valid) begin
        shots_q     <= fire_o.first ? 4'd1 : (shots_q == 4'hf) ? shots_q : shots_q + 1'b1;
        shot_zone_q <= fire_o.zone;
        shot_q      <= fire_o.shot;
        shot_owed_q <= fire_o.shot == SHOT_A && second_zone;
      end
      apply_q <= commit_apply_o;
      ready_q <= commit_ready_i;
      if (first_fire) begin
        line_open_q  <= 1'b1;
        last_fired_q <= fire_o.last && fire_o.last_member;
        last_done_q  <= 1'b0;
      end else if (line_done_i) begin
        line_open_q <= 1'b0;
      end else if (later_fire) begin
        last_fired_q <= fire_o.last && fire_o.last_member;
      end
      if (fire_o.valid) begin
        firing_q <= 1'b1;
      end else if (firing_done_i) begin
        firing_q    <= 1'b0;
        last_done_q <= last_fired_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Members
  // ---------------------------------------------------------------------------
  // Member and last-member flag of the latest strobe, and whether the member
  // ended with it. owed_q is set from the firing done that ends a member
  // before the last one until the next strobe. rest_q counts the dead time
  // down from that firing done, so the next firing may start once it is 0.
  // member_last_q is the last member of the open line, as its first strobe
  // found the configuration.
  logic [MEMBER_W-1:0] member_q;
  logic                final_q;
  logic                member_end_q;
  logic                owed_q;
  logic [  DEAD_W-1:0] rest_q;
  logic                late_q;
  logic [MEMBER_W-1:0] member_last;
  logic [MEMBER_W-1:0] member_last_q;
  logic                ready;

  // Cycles since the line's first strobe, saturating, and m PRI of the member
  // m after the latest one
  logic [  TIME_W-1:0] clock_q;
  logic [  TIME_W-1:0] due_q;

  assign member_last = (line_cfg_i.doppler || line_cfg_i.compound) ?
      MEMBER_W'(doppler_cfg_i.ensemble - 1'b1) : '0;
  assign ready = owed_q && (rest_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q      <= '0;
      final_q       <= 1'b1;
      member_end_q  <= 1'b1;
      owed_q        <= 1'b0;
      rest_q        <= '0;
      late_q        <= 1'b0;
      member_last_q <= '0;
      clock_q       <= '0;
      due_q         <= '0;
    end else begin
      if (fire_o.valid) begin
        member_q     <= fire_o.member;
        final_q      <= fire_o.last_member;
        member_end_q <= fire_o.last;
        owed_q       <= 1'b0;
      end else if (firing_done_i) begin
        owed_q <= member_end_q && !final_q;
      end
      if (firing_done_i) begin
        rest_q <= line_cfg_i.dead_time;
      end else if (rest_q != '0) begin
        rest_q <= rest_q - 1'b1;
      end
      if (first_fire) begin
        member_last_q <= member_last;
      end
      if (first_fire) begin
        late_q <= 1'b0;
      end else if (ev_pri_late_o) begin
        late_q <= 1'b1;
      end
      if (first_fire) begin
        clock_q <= TIME_W'(1);
        due_q   <= TIME_W'(doppler_cfg_i.pri);
      end else begin
        if (line_open_q && (clock_q != '1)) begin
          clock_q <= clock_q + 1'b1;
        end
        if (member_fire) begin
          due_q <= due_q + TIME_W'(doppler_cfg_i.pri);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STA lines
  // ---------------------------------------------------------------------------
  // owed_rings holds the rings of the open STA line still to fire at this
  // strobe, taken from the line's own mask at its first strobe. The strobe
  // must fire the lowest of them, so none lies below its ring.
  logic   sta_line_q;
  rings_t owed_rings_q;
  logic   sta_line;
  rings_t line_rings;
  rings_t owed_rings;
  rings_t ring_bit;
  rings_t rings_after;
  logic   lowest_owed;

  assign line_rings  = line_cfg_i.sta ? line_cfg_i.sta_mask & BUILD_RINGS : '0;
  assign sta_line    = first_fire ? line_cfg_i.sta : sta_line_q;
  assign owed_rings  = first_fire ? line_rings : owed_rings_q;
  assign ring_bit    = rings_t'(1) << fire_o.tx_ring;
  assign rings_after = owed_rings & ~ring_bit;
  assign lowest_owed = (owed_rings & ring_bit) != '0 && (owed_rings & (ring_bit - 1'b1)) == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sta_line_q   <= 1'b0;
      owed_rings_q <= '0;
    end else if (fire_o.valid) begin
      sta_line_q   <= sta_line;
      owed_rings_q <= rings_after;
    end
  end

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  // wait_q counts the cycles since the latest firing done, from 1 in the cycle
  // after it, until the next strobe. step_owed_q is set from the firing done
  // of a firing that does not end its member until the next strobe. A firing
  // inside the member is owed within D + 1 cycles, and the next member within
  // max(T - 1, D + 1), because member m - 1 started no earlier than
  // F0 + (m - 1) T.
  logic              step_owed_q;
  logic [TIME_W-1:0] wait_q;
  logic [TIME_W-1:0] step_bound;
  logic [TIME_W-1:0] member_bound;
  logic              shot_b_owed;
  logic              ring_owed;
  logic              zone_owed;

  assign step_bound = TIME_W'(line_cfg_i.dead_time) + 1'b1;
  assign member_bound = (TIME_W'(doppler_cfg_i.pri) > step_bound + 1'b1) ?
      TIME_W'(doppler_cfg_i.pri) - 1'b1 : step_bound;

  assign shot_b_owed = step_owed_q && shot_owed_q;
  assign ring_owed = step_owed_q && sta_line_q;
  assign zone_owed = step_owed_q && !shot_owed_q && !sta_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_owed_q <= 1'b0;
      wait_q      <= '0;
    end else begin
      if (fire_o.valid) begin
        step_owed_q <= 1'b0;
      end else if (firing_done_i) begin
        step_owed_q <= !member_end_q;
      end
      if (firing_done_i) begin
        wait_q <= TIME_W'(1);
      end else if (fire_o.valid) begin
        wait_q <= '0;
      end else if (wait_q != '0 && wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register file contract
  // ---------------------------------------------------------------------------
  // A ready commit stays ready until its apply and is withdrawn right after it
`ifdef FORMAL
  always_comb begin
    if (rst_ni && ready_q && !apply_q) begin
      ready_held_m : assume (commit_ready_i);
    end
    if (rst_ni && apply_q) begin
      ready_dropped_m : assume (!commit_ready_i);
    end
  end
`else
  `ALB_ASSERT(ready_held_m, ready_q && !apply_q |-> commit_ready_i)
  `ALB_ASSERT(ready_dropped_m, apply_q |-> !commit_ready_i)
`endif

  // The active set passes the commit check, so no fired zone is both coded
  // and inverted, a Doppler line has 2 to 16 members, an STA line has one
  // zone without code flags, a transmitting ring and no Doppler flag, and a
  // compound line has 2 to 16 looks and neither flag
  logic             doppler_legal;
  logic [ZONES-1:0] code_used;
  logic             sta_legal;
  logic             compound_legal;

  always_comb begin
    for (int z = 0; z < ZONES; z++) begin
      code_used[z] = line_cfg_i.zone_mask[z] &&
          (code_cfg_i[z].coded || code_cfg_i[z].paired || code_cfg_i[z].inverted);
    end
  end

  assign doppler_legal = !line_cfg_i.doppler ||
      (doppler_cfg_i.ensemble >= ENSEMBLE_W'(2) && doppler_cfg_i.ensemble <= ENSEMBLE_W'(MEMBERS_MAX));
  assign sta_legal = !line_cfg_i.sta || (line_cfg_i.zone_mask != '0 && line_rings != '0 &&
      (line_cfg_i.zone_mask & (line_cfg_i.zone_mask - 1'b1)) == '0 && code_used == '0 &&
      !line_cfg_i.doppler);
  assign compound_legal = !line_cfg_i.compound ||
      (doppler_cfg_i.ensemble >= ENSEMBLE_W'(2) && doppler_cfg_i.ensemble <= ENSEMBLE_W'(MEMBERS_MAX) &&
       !line_cfg_i.doppler && !line_cfg_i.sta);

`ifdef FORMAL
  always_comb begin
    code_legal_m : assume (code_clash == '0);
    doppler_legal_m : assume (doppler_legal);
    sta_legal_m : assume (sta_legal);
    compound_legal_m : assume (compound_legal);
  end
`else
  `ALB_ASSERT(code_legal_m, code_clash == '0)
  `ALB_ASSERT(doppler_legal_m, doppler_legal)
  `ALB_ASSERT(sta_legal_m, sta_legal)
  `ALB_ASSERT(compound_legal_m, compound_legal)
`endif

  // ---------------------------------------------------------------------------
  // Datapath contract
  // ---------------------------------------------------------------------------
  logic done_legal;
  logic line_done_legal;

  assign done_legal      = firing_q && !fire_o.valid;
  assign line_done_legal = line_open_q && last_done_q && !firing_q && !fire_o.valid;

`ifdef FORMAL
  always_comb begin
    if (firing_done_i) begin
      firing_done_m : assume (done_legal);
    end
    if (line_done_i) begin
      line_done_m : assume (line_done_legal);
    end
  end
`else
  `ALB_ASSERT(firing_done_m, firing_done_i |-> done_legal)
  `ALB_ASSERT(line_done_m, line_done_i |-> line_done_legal)
`endif

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  first_fire_idle_f :
  assert property (@(posedge clk_i) !rst_ni || !first_fire || !line_open_q);
  fire_per_done_f :
  assert property (@(posedge clk_i) !rst_ni || !fire_o.valid || !firing_q);
  later_fire_in_line_f :
  assert property (@(posedge clk_i) !rst_ni || !later_fire || (line_open_q && !last_fired_q));
  in_flight_flag_f :
  assert property (@(posedge clk_i) !rst_ni || line_in_flight_o == line_open_q);
  apply_idle_f :
  assert property (@(posedge clk_i) !rst_ni || !commit_apply_o || (!line_open_q && !first_fire));
  apply_ready_f :
  assert property (@(posedge clk_i) !rst_ni || !commit_apply_o || commit_ready_i);
  apply_once_f :
  assert property (@(posedge clk_i) !rst_ni || !commit_apply_o || !apply_q);
  first_shot_a_f :
  assert property (@(posedge clk_i) !rst_ni || !(fire_o.valid && fire_o.first) ||
      fire_o.shot == SHOT_A);
  shot_b_pairs_f :
  assert property (@(posedge clk_i) !rst_ni || !(fire_o.valid && fire_o.shot == SHOT_B) ||
      (!fire_o.first && shot_q == SHOT_A && shot_zone_q == fire_o.zone));
  shots_per_member_f :
  assert property (@(posedge clk_i) !rst_ni || !(fire_o.valid && !fire_o.first) || shots_q < 4'd8);
  shot_b_second_f :
  assert property (@(posedge clk_i) !rst_ni || !(fire_o.valid && fire_o.shot == SHOT_B) ||
      second_zone);
  shot_a_owes_f :
  assert property (@(posedge clk_i) !rst_ni || !(fire_o.valid && fire_o.shot == SHOT_A &&
      second_zone) || !fire_o.last);
  shot_b_next_f :
  assert property (@(posedge clk_i) !rst_ni || !(fire_o.valid && shot_owed_q) ||
      (fire_o.shot == SHOT_B && fire_o.zone == shot_zone_q));
  invert_shot_b_f :
  assert property (@(posedge clk_i) !rst_ni || !(fire_o.valid && fire_o.invert) ||
      (fire_o.shot == SHOT_B && inverted_zone && !fire_o.coded));
  shot_b_invert_f :
  assert property (@(posedge clk_i) !rst_ni || !(fire_o.valid && fire_o.shot == SHOT_B) ||
      fire_o.invert == inverted_zone);
  member_first_f :
  assert property (@(posedge clk_i) !rst_ni || !(fire_o.valid && fire_o.first) ||
      (fire_o.line_first == (fire_o.member == '0)));
  member_line_first_f :
  assert property (@(posedge clk_i) !rst_ni || !fire_o.valid || !fire_o.line_first || fire_o.first);
  member_order_f :
  assert property (@(posedge clk_i) !rst_ni || !member_fire ||
      (owed_q && fire_o.member == member_q + 1'b1));
  member_constant_f :
  assert property (@(posedge clk_i) !rst_ni || !(fire_o.valid && !fire_o.first) ||
      (!owed_q && fire_o.member == member_q && fire_o.last_member == final_q));
  member_last_f :
  assert property (@(posedge clk_i) !rst_ni || !fire_o.valid ||
      (fire_o.last_member == (fire_o.member == (first_fire ? member_last : member_last_q))));
  member_not_early_f :
  assert property (@(posedge clk_i) !rst_ni || !member_fire || clock_q >= due_q);
  member_after_ready_f :
  assert property (@(posedge clk_i) !rst_ni || !member_fire || ready);
  member_not_held_f :
  assert property (@(posedge clk_i) !rst_ni || !(ready && clock_q >= due_q) || fire_o.valid);
  member_late_f :
  assert property (@(posedge clk_i) !rst_ni || (ev_pri_late_o == (member_fire && clock_q > due_q)));
  member_late_level_f :
  assert property (@(posedge clk_i) !rst_ni ||
      (pri_late_o == (!first_fire && (late_q || ev_pri_late_o))));
  sta_order_f :
  assert property (@(posedge clk_i) !rst_ni || !(fire_o.valid && sta_line) ||
      (fire_o.sta && lowest_owed && fire_o.last == (rings_after == '0)));
  sta_plain_f :
  assert property (@(posedge clk_i) !rst_ni || !(fire_o.valid && !sta_line) ||
      (!fire_o.sta && fire_o.tx_ring == '0 && fire_o.sta_shift == '0));
  sta_meta_f :
  assert property (@(posedge clk_i) !rst_ni || !first_fire ||
      (meta_o.sta == line_cfg_i.sta && meta_o.sta_mask == line_rings));
  compound_meta_f :
  assert property (@(posedge clk_i) !rst_ni || !first_fire ||
      (meta_o.compound == line_cfg_i.compound &&
       (!line_cfg_i.compound || meta_o.ensemble == doppler_cfg_i.ensemble)));
  progress_shot_b_f :
  assert property (@(posedge clk_i) !rst_ni || !shot_b_owed || wait_q <= step_bound);
  progress_ring_f :
  assert property (@(posedge clk_i) !rst_ni || !ring_owed || wait_q <= step_bound);
  progress_zone_f :
  assert property (@(posedge clk_i) !rst_ni || !zone_owed || wait_q <= step_bound);
  progress_member_f :
  assert property (@(posedge clk_i) !rst_ni || !owed_q || wait_q <= member_bound);
`else
  `ALB_ASSERT(first_fire_idle_a, first_fire |-> !line_open_q)
  `ALB_ASSERT(fire_per_done_a, fire_o.valid |-> !firing_q)
  `ALB_ASSERT(later_fire_in_line_a, later_fire |-> line_open_q && !last_fired_q)
  `ALB_ASSERT(in_flight_flag_a, line_in_flight_o == line_open_q)
  `ALB_ASSERT(apply_idle_a, commit_apply_o |-> !line_open_q && !first_fire)
  `ALB_ASSERT(apply_ready_a, commit_apply_o |-> commit_ready_i)
  `ALB_ASSERT(apply_once_a, commit_apply_o |=> !commit_apply_o)
  `ALB_ASSERT(first_shot_a_a, fire_o.valid && fire_o.first |-> fire_o.shot == SHOT_A)
  `ALB_ASSERT(
      shot_b_pairs_a,
      fire_o.valid && fire_o.shot == SHOT_B |-> !fire_o.first && shot_q == SHOT_A && shot_zone_q == fire_o.zone)
  `ALB_ASSERT(shots_per_member_a, fire_o.valid && !fire_o.first |-> shots_q < 4'd8)
  `ALB_ASSERT(shot_b_second_a, fire_o.valid && fire_o.shot == SHOT_B |-> second_zone)
  `ALB_ASSERT(shot_a_owes_a, fire_o.valid && fire_o.shot == SHOT_A && second_zone |-> !fire_o.last)
  `ALB_ASSERT(shot_b_next_a,
              fire_o.valid && shot_owed_q |-> fire_o.shot == SHOT_B && fire_o.zone == shot_zone_q)
  `ALB_ASSERT(
      invert_shot_b_a,
      fire_o.valid && fire_o.invert |-> fire_o.shot == SHOT_B && inverted_zone && !fire_o.coded)
  `ALB_ASSERT(shot_b_invert_a,
              fire_o.valid && fire_o.shot == SHOT_B |-> fire_o.invert == inverted_zone)
  `ALB_ASSERT(member_first_a,
              fire_o.valid && fire_o.first |-> fire_o.line_first == (fire_o.member == '0))
  `ALB_ASSERT(member_line_first_a, fire_o.valid && fire_o.line_first |-> fire_o.first)
  `ALB_ASSERT(member_order_a, member_fire |-> owed_q && fire_o.member == member_q + 1'b1)
  `ALB_ASSERT(
      member_constant_a,
      fire_o.valid && !fire_o.first |-> !owed_q && fire_o.member == member_q && fire_o.last_member == final_q)
  `ALB_ASSERT(
      member_last_a,
      fire_o.valid |-> fire_o.last_member == (fire_o.member == (first_fire ? member_last : member_last_q)))
  `ALB_ASSERT(member_not_early_a, member_fire |-> clock_q >= due_q)
  `ALB_ASSERT(member_after_ready_a, member_fire |-> ready)
  `ALB_ASSERT(member_not_held_a, ready && clock_q >= due_q |-> fire_o.valid)
  `ALB_ASSERT(member_late_a, ev_pri_late_o == (member_fire && clock_q > due_q))
  `ALB_ASSERT(member_late_level_a, pri_late_o == (!first_fire && (late_q || ev_pri_late_o)))
  `ALB_ASSERT(
      sta_order_a,
      fire_o.valid && sta_line |-> fire_o.sta && lowest_owed && fire_o.last == (rings_after == '0))
  `ALB_ASSERT(
      sta_plain_a,
      fire_o.valid && !sta_line |-> !fire_o.sta && fire_o.tx_ring == '0 && fire_o.sta_shift == '0)
  `ALB_ASSERT(sta_meta_a,
              first_fire |-> meta_o.sta == line_cfg_i.sta && meta_o.sta_mask == line_rings)
  `ALB_ASSERT(
      compound_meta_a,
      first_fire |-> meta_o.compound == line_cfg_i.compound && (!line_cfg_i.compound || meta_o.ensemble == doppler_cfg_i.ensemble))
  `ALB_ASSERT(progress_shot_b_a, shot_b_owed |-> wait_q <= step_bound)
  `ALB_ASSERT(progress_ring_a, ring_owed |-> wait_q <= step_bound)
  `ALB_ASSERT(progress_zone_a, zone_owed |-> wait_q <= step_bound)
  `ALB_ASSERT(progress_member_a, owed_q |-> wait_q <= member_bound)
`endif

endmodule

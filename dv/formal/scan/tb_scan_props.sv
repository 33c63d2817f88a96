// =============================================================================
// tb_scan_props.sv : scan sequencer firing and commit properties
// =============================================================================

`include "alb_assert.svh"

module tb_scan_props
  import alb_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input line_cfg_t             line_cfg_i,
    input code_cfg_t [ZONES-1:0] code_cfg_i,
    input fire_t                 fire_o,
    input logic                  firing_done_i,
    input logic                  line_done_i,
    input logic                  commit_ready_i,
    input logic                  commit_apply_o,
    input logic                  line_in_flight_o
);

  logic             first_fire;
  logic             later_fire;
  logic [ZONES-1:0] second_set;
  logic [ZONES-1:0] code_clash;
  logic             second_zone;
  logic             inverted_zone;

  assign first_fire = fire_o.valid && fire_o.first;
  assign later_fire = fire_o.valid && !fire_o.first;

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
  // a firing is active from its strobe through the cycle of firing_done_i
  logic               line_open_q;
  logic               firing_q;
  logic               last_fired_q;
  logic               last_done_q;
  logic               apply_q;
  logic               ready_q;

  // firings of the open line, and the zone and shot of the latest one, and
  // whether that was a shot A whose shot B is still to come
  logic  [       3:0] shots_q;
  logic  [ZONE_W-1:0] shot_zone_q;
  shot_e              shot_q;
  logic               owed_q;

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
      owed_q       <= 1'b0;
    end else begin
      if (fire_o.valid) begin
        shots_q     <= fire_o.first ? 4'd1 : (shots_q == 4'hf) ? shots_q : shots_q + 1'b1;
        shot_zone_q <= fire_o.zone;
        shot_q      <= fire_o.shot;
        owed_q      <= fire_o.shot == SHOT_A && second_zone;
      end
      apply_q <= commit_apply_o;
      ready_q <= commit_ready_i;
      if (first_fire) begin
        line_open_q  <= 1'b1;
        last_fired_q <= fire_o.last;
        last_done_q  <= 1'b0;
      end else if (line_done_i) begin
        line_open_q <= 1'b0;
      end else if (later_fire) begin
        last_fired_q <= fire_o.last;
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
  // and inverted
`ifdef FORMAL
  always_comb begin
    code_legal_m : assume (code_clash == '0);
  end
`else
  `ALB_ASSERT(code_legal_m, code_clash == '0)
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
  assert property (@(posedge clk_i) !rst_ni || !first_fire || fire_o.shot == SHOT_A);
  shot_b_pairs_f :
  assert property (@(posedge clk_i) !rst_ni || !(fire_o.valid && fire_o.shot == SHOT_B) ||
      (!fire_o.first && shot_q == SHOT_A && shot_zone_q == fire_o.zone));
  shots_per_line_f :
  assert property (@(posedge clk_i) !rst_ni || !later_fire || shots_q < 4'd8);
  shot_b_second_f :
  assert property (@(posedge clk_i) !rst_ni || !(fire_o.valid && fire_o.shot == SHOT_B) ||
      second_zone);
  shot_a_owes_f :
  assert property (@(posedge clk_i) !rst_ni || !(fire_o.valid && fire_o.shot == SHOT_A &&
      second_zone) || !fire_o.last);
  shot_b_next_f :
  assert property (@(posedge clk_i) !rst_ni || !(later_fire && owed_q) ||
      (fire_o.shot == SHOT_B && fire_o.zone == shot_zone_q));
  invert_shot_b_f :
  assert property (@(posedge clk_i) !rst_ni || !(fire_o.valid && fire_o.invert) ||
      (fire_o.shot == SHOT_B && inverted_zone && !fire_o.coded));
  shot_b_invert_f :
  assert property (@(posedge clk_i) !rst_ni || !(fire_o.valid && fire_o.shot == SHOT_B) ||
      fire_o.invert == inverted_zone);
`else
  `ALB_ASSERT(first_fire_idle_a, first_fire |-> !line_open_q)
  `ALB_ASSERT(fire_per_done_a, fire_o.valid |-> !firing_q)
  `ALB_ASSERT(later_fire_in_line_a, later_fire |-> line_open_q && !last_fired_q)
  `ALB_ASSERT(in_flight_flag_a, line_in_flight_o == line_open_q)
  `ALB_ASSERT(apply_idle_a, commit_apply_o |-> !line_open_q && !first_fire)
  `ALB_ASSERT(apply_ready_a, commit_apply_o |-> commit_ready_i)
  `ALB_ASSERT(apply_once_a, commit_apply_o |=> !commit_apply_o)
  `ALB_ASSERT(first_shot_a_a, first_fire |-> fire_o.shot == SHOT_A)
  `ALB_ASSERT(
      shot_b_pairs_a,
      fire_o.valid && fire_o.shot == SHOT_B |-> !fire_o.first && shot_q == SHOT_A && shot_zone_q == fire_o.zone)
  `ALB_ASSERT(shots_per_line_a, later_fire |-> shots_q < 4'd8)
  `ALB_ASSERT(shot_b_second_a, fire_o.valid && fire_o.shot == SHOT_B |-> second_zone)
  `ALB_ASSERT(shot_a_owes_a, fire_o.valid && fire_o.shot == SHOT_A && second_zone |-> !fire_o.last)
  `ALB_ASSERT(shot_b_next_a,
              later_fire && owed_q |-> fire_o.shot == SHOT_B && fire_o.zone == shot_zone_q)
  `ALB_ASSERT(
      invert_shot_b_a,
      fire_o.valid && fire_o.invert |-> fire_o.shot == SHOT_B && inverted_zone && !fire_o.coded)
  `ALB_ASSERT(shot_b_invert_a,
              fire_o.valid && fire_o.shot == SHOT_B |-> fire_o.invert == inverted_zone)
`endif

endmodule

// =============================================================================
// alb_scan_encoder.sv : quadrature decoder, position count and direction
// =============================================================================

`include "alb_assert.svh"

module alb_scan_encoder
  import alb_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    enc_a_i,
    input  logic                    enc_b_i,
    input  logic                    enc_index_i,
    input  enc_cfg_t                enc_cfg_i,
    input  logic                    enc_preset_i,
    output logic                    step_o,
    output logic                    step_up_o,
    output logic                    load_o,
    output logic signed [POS_W-1:0] count_o,
    output logic signed [POS_W-1:0] count_prev_o,
    output logic                    reverse_o,
    output logic                    new_sweep_o,
    output logic                    illegal_o,
    output logic signed [POS_W-1:0] position_o,
    output logic signed [POS_W-1:0] index_position_o,
    output logic                    direction_o
);

  // After reset the decoder adopts every level that the filters accept in the
  // first SETTLE cycles, so the level held at reset never counts as a step. A
  // level accepted in cycle k is decoded from level_q in cycle k + 1, so
  // running must stay low up to cycle SETTLE + 1. Cycle 1 is the first edge
  // with rst_ni high.
  localparam int SETTLE = 32;
  localparam int STARTUP = SETTLE + 2;
  localparam int STARTUP_W = $clog2(STARTUP + 1);

  logic                         level_a;
  logic                         level_b;
  logic                         level_index;
  logic        [ STARTUP_W-1:0] startup_q;
  logic                         running;

  logic        [           1:0] phase_old;
  logic        [           1:0] phase_new;
  logic        [           1:0] phase_diff;
  logic        [           1:0] state_q;
  logic                         index_q;
  logic                         index_rise;
  logic                         step_fwd;
  logic                         step_rev;
  logic                         illegal;
  logic                         load;

  logic signed [     POS_W-1:0] count_d;
  logic signed [     POS_W-1:0] count_q;
  logic signed [     POS_W-1:0] count_prev_q;
  logic signed [     POS_W-1:0] index_position_q;
  logic                         step_q;
  logic                         step_up_q;
  logic                         load_q;
  logic                         illegal_q;

  logic        [REV_DIST_W-1:0] distance;
  logic        [REV_DIST_W-1:0] back_q;
  logic        [REV_DIST_W-1:0] back_d;
  logic        [  REV_DIST_W:0] back_next;
  logic                         direction_q;
  logic                         direction_d;
  logic                         turn;

  logic                         out_step_q;
  logic                         out_up_q;
  logic                         out_load_q;
  logic signed [     POS_W-1:0] out_count_q;
  logic signed [     POS_W-1:0] out_count_prev_q;
  logic                         out_reverse_q;
  logic                         out_new_sweep_q;

  // ---------------------------------------------------------------------------
  // Filters
  // ---------------------------------------------------------------------------
  alb_enc_filter u_filter_a (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .pin_i   (enc_a_i),
      .filter_i(enc_cfg_i.filter),
      .level_o (level_a)
  );

  alb_enc_filter u_filter_b (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .pin_i   (enc_b_i),
      .filter_i(enc_cfg_i.filter),
      .level_o (level_b)
  );

  alb_enc_filter u_filter_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .pin_i   (enc_index_i),
      .filter_i(enc_cfg_i.filter),
      .level_o (level_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      startup_q <= '0;
    end else if (!running) begin
      startup_q <= startup_q + 1'b1;
    end
  end

  assign running = (startup_q == STARTUP_W'(STARTUP));

  // ---------------------------------------------------------------------------
  // x4 decoder
  // ---------------------------------------------------------------------------
  // forward order {A, B} 00, 10, 11, 01 as phases 0 to 3
  function automatic logic [1:0] phase_of(logic [1:0] ab);
    return {ab[0], ab[1] ^ ab[0]};
  endfunction

  assign phase_old  = phase_of(state_q);
  assign phase_new  = phase_of({level_a, level_b});
  assign phase_diff = phase_new - phase_old;

  assign step_fwd   = running && (phase_diff == 2'd1);
  assign step_rev   = running && (phase_diff == 2'd3);
  assign illegal    = running && (phase_diff == 2'd2);
  assign index_rise = running && level_index && !index_q;
  assign load       = enc_preset_i || (index_rise && enc_cfg_i.index_preset);

  always_comb begin
    count_d = count_q;
    if (load) begin
      count_d = enc_cfg_i.preset;
    end else if (step_fwd) begin
      count_d = count_q + 1'b1;
    end else if (step_rev) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= '0;
      index_q          <= 1'b0;
      count_q          <= '0;
      count_prev_q     <= '0;
      index_position_q <= '0;
      step_q           <= 1'b0;
      step_up_q        <= 1'b0;
      load_q           <= 1'b0;
      illegal_q        <= 1'b0;
    end else begin
      state_q      <= {level_a, level_b};
      index_q      <= level_index;
      count_q      <= count_d;
      count_prev_q <= count_q;
      step_q       <= (step_fwd || step_rev) && !load;
      step_up_q    <= step_fwd;
      load_q       <= load;
      illegal_q    <= illegal;
      if (index_rise) begin
        index_position_q <= count_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Direction with hysteresis
  // ---------------------------------------------------------------------------
  // back_q is the distance from the extreme count of the current direction
  assign distance  = (enc_cfg_i.reverse_distance == '0) ? REV_DIST_W'(1) :
                     enc_cfg_i.reverse_distance;
  assign back_next = {1'b0, back_q} + 1'b1;

  always_comb begin
    back_d      = back_q;
    direction_d = direction_q;
    turn        = 1'b0;
    if (load_q) begin
      back_d = '0;
    end else if (step_q) begin
      if (step_up_q != direction_q) begin
        back_d = (back_q == '0) ? '0 : back_q - 1'b1;
      end else if (back_next >= {1'b0, distance}) begin
        back_d      = '0;
        direction_d = !direction_q;
        turn        = 1'b1;
      end else begin
        back_d = back_next[REV_DIST_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_q           <= '0;
      direction_q      <= 1'b0;
      out_step_q       <= 1'b0;
      out_up_q         <= 1'b0;
      out_load_q       <= 1'b0;
      out_count_q      <= '0;
      out_count_prev_q <= '0;
      out_reverse_q    <= 1'b0;
      out_new_sweep_q  <= 1'b0;
    end else begin
      back_q           <= back_d;
      direction_q      <= direction_d;
      out_step_q       <= step_q;
      out_up_q         <= step_up_q;
      out_load_q       <= load_q;
      out_count_q      <= count_q;
      out_count_prev_q <= count_prev_q;
      out_reverse_q    <= direction_d;
      out_new_sweep_q  <= turn;
    end
  end

  assign step_o           = out_step_q;
  assign step_up_o        = out_up_q;
  assign load_o           = out_load_q;
  assign count_o          = out_count_q;
  assign count_prev_o     = out_count_prev_q;
  assign reverse_o        = out_reverse_q;
  assign new_sweep_o      = out_new_sweep_q;
  assign illegal_o        = illegal_q;
  assign position_o       = count_q;
  assign index_position_o = index_position_q;
  assign direction_o      = direction_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT(one_event_a, !(step_q && load_q))
  `ALB_ASSERT(step_by_one_a,
              step_q |-> POS_W'(count_q - count_prev_q) == (step_up_q ? POS_W'(1) : '1))
  `ALB_ASSERT(illegal_holds_count_a, illegal && !load |=> count_q == $past(count_q))
  `ALB_ASSERT(turn_on_step_a, turn |-> step_q)

  `ALB_COVER(cov_dither_in_distance, step_q && !load_q && (step_up_q == direction_q) && !turn)

endmodule

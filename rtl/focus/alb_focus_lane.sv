// =============================================================================
// alb_focus_lane.sv : exact rounded-root recurrence of one lane
// =============================================================================

`include "alb_assert.svh"

module alb_focus_lane
  import alb_pkg::*;
  import alb_focus_pkg::*;
#(
    parameter int SPC  = 4,
    parameter int LANE = 0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 load_i,
    input  logic                 step_i,
    input  anchor_t              anchor_i,
    input  logic                 out_en_i,
    input  logic    [WORD_W-1:0] word_i,
    output delay_t               delay_o,
    output leg_t                 leg_o,
    output logic                 miss_o
);

  // verilog_format: off
  localparam int LANE_W      = $clog2(SPC);
  localparam int STRIDE      = 8 * SPC;
  localparam int DRIFT_INC   = 2 * STRIDE * STRIDE;
  localparam int CORRECTIONS = 4;
  localparam int NARROW_W    = STEP_SQ_W + 4;
  // verilog_format: on

  typedef logic signed [LAW_W-1:0] law_t;
  typedef logic signed [NARROW_W-1:0] narrow_t;

  // Carry-save value, sums plus carries modulo 2^LAW_W
  typedef struct packed {
    law_t sums;
    law_t carries;
  } pair_t;

  // One row of full adders
  function automatic pair_t add_term(pair_t value, law_t term);
    pair_t result;
    result.sums    = value.sums ^ value.carries ^ term;
    result.carries = ((value.sums & value.carries) | (term & (value.sums | value.carries))) <<< 1;
    return result;
  endfunction

  function automatic pair_t add_pair(pair_t value, pair_t term);
    return add_term(add_term(value, term.sums), term.carries);
  endfunction

  function automatic pair_t shift_pair(pair_t value, int distance);
    pair_t result;
    result.sums    = value.sums <<< distance;
    result.carries = value.carries <<< distance;
    return result;
  endfunction

  // ~x is -x - 1, so a negated pair is 2 below the negated value, and the
  // constant of each sum that takes one makes up for that
  function automatic pair_t invert_pair(pair_t value);
    return '{sums: ~value.sums, carries: ~value.carries};
  endfunction

  // Sign of a carry-save value. The carry into the top bit comes from a
  // prefix tree, because a rippled carry through all LAW_W bits is too slow
  // for the loop.
  function automatic logic negative(pair_t value);
    logic [LAW_W-2:0] generate_bits;
    logic [LAW_W-2:0] propagate_bits;
    generate_bits  = value.sums[LAW_W-2:0] & value.carries[LAW_W-2:0];
    propagate_bits = value.sums[LAW_W-2:0] | value.carries[LAW_W-2:0];
    for (int span = 1; span < LAW_W - 1; span = 2 * span) begin
      for (int position = LAW_W - 2; position >= span; position--) begin
        generate_bits[position] = generate_bits[position]
                                  | (propagate_bits[position] & generate_bits[position-span]);
        propagate_bits[position] = propagate_bits[position] & propagate_bits[position-span];
      end
    end
    return value.sums[LAW_W-1] ^ value.carries[LAW_W-1] ^ generate_bits[LAW_W-2];
  endfunction

  function automatic law_t value_of(pair_t value);
    return value.sums + value.carries;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // The loop runs on the root P = G + step that the next sample gets without a
  // correction, its margin Q' - P^2 - P less one, and the drift that this margin
  // takes on the step after. They are kept in carry-save form, so the only carry
  // chains of the loop are the compare signs.
  pair_t                    next_root_q;
  pair_t                    margin_q;
  pair_t                    drift_q;
  logic signed [STEP_W-1:0] step_q;
  logic                     hold_q;

  // ---------------------------------------------------------------------------
  // Compare sums
  // ---------------------------------------------------------------------------
  // Correction c makes the next root P + c and leaves it the margin
  // margin - 2 c P - c^2 - c. The right c is the one whose margin is <= 0
  // while the margin of c - 1 is > 0, and c = -2 and c = +2 bound the window.
  // Every sum is less one, so its sign alone tells <= 0.
  pair_t                    root_times2;
  pair_t                    root_times4;
  logic                     below_down2;
  logic                     below_down;
  logic                     below_keep;
  logic                     below_up;
  logic                     below_up2;

  assign root_times2 = shift_pair(next_root_q, 1);
  assign root_times4 = shift_pair(next_root_q, 2);

  assign below_down2 = negative(add_term(add_pair(margin_q, root_times4), law_t'(-2)));
  assign below_down  = negative(add_pair(margin_q, root_times2));
  assign below_keep  = negative(margin_q);
  assign below_up    = negative(add_pair(margin_q, invert_pair(root_times2)));
  assign below_up2   = negative(add_term(add_pair(margin_q, invert_pair(root_times4)), law_t'(-4)));

  // ---------------------------------------------------------------------------
  // Correction select
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CORR_DOWN,
    CORR_KEEP,
    CORR_UP,
    CORR_UP2
  } corr_e;

  logic  window_miss;
  corr_e corr;

  assign window_miss = below_down2 || !below_up2;

  always_comb begin
    if (below_down) begin
      corr = CORR_DOWN;
    end else if (below_keep) begin
      corr = CORR_KEEP;
    end else if (below_up) begin
      corr = CORR_UP;
    end else begin
      corr = CORR_UP2;
    end
  end

  // ---------------------------------------------------------------------------
  // Next-state candidates
  // ---------------------------------------------------------------------------
  // With P' = P + step + 2 c and step' = step + c,
  //   margin' = margin + drift - c (4 (P + step) + 4 c + 2)
  //   drift'  = drift + DRIFT_INC - 2 step^2 - c (2 P + 8 step + 5 c + 1)
  // Every candidate is a few rows of full adders, so the correction only
  // steers the final select.
  law_t    step_w;
  narrow_t step_n;
  narrow_t square_n;
  narrow_t drift_inc_n;
  pair_t   ahead;
  pair_t   ahead_times4;
  pair_t   ahead_times8;
  pair_t   margin_drift;
  pair_t   drift_ahead;

  assign step_w       = law_t'(step_q);
  assign step_n       = narrow_t'(step_q);
  assign square_n     = step_n * step_n;
  assign drift_inc_n  = narrow_t'(DRIFT_INC) - (square_n <<< 1);
  assign ahead        = add_term(next_root_q, step_w);
  assign ahead_times4 = shift_pair(ahead, 2);
  assign ahead_times8 = shift_pair(ahead, 3);
  assign margin_drift = add_pair(margin_q, drift_q);
  assign drift_ahead  = add_term(drift_q, law_t'(drift_inc_n));

  logic signed [STEP_W-1:0] step_cand     [CORRECTIONS];
  pair_t                    next_root_cand[CORRECTIONS];
  pair_t                    margin_cand   [CORRECTIONS];
  pair_t                    drift_cand    [CORRECTIONS];
  narrow_t                  drift_step_n  [CORRECTIONS];
  law_t                     drift_step    [CORRECTIONS];

  // Step and constant terms of the drift
  assign drift_step_n[CORR_DOWN] = (step_n <<< 3) - narrow_t'(4);
  assign drift_step_n[CORR_KEEP] = '0;
  assign drift_step_n[CORR_UP]   = -(step_n <<< 3) - narrow_t'(4);
  assign drift_step_n[CORR_UP2]  = -(step_n <<< 4) - narrow_t'(20);

  for (genvar c = 0; c < CORRECTIONS; c++) begin : g_drift_step
    assign drift_step[c] = law_t'(drift_step_n[c]);
  end

  assign step_cand[CORR_DOWN] = step_q - STEP_W'(1);
  assign step_cand[CORR_KEEP] = step_q;
  assign step_cand[CORR_UP] = step_q + STEP_W'(1);
  assign step_cand[CORR_UP2] = step_q + STEP_W'(2);

  assign next_root_cand[CORR_DOWN] = add_term(ahead, law_t'(-2));
  assign next_root_cand[CORR_KEEP] = ahead;
  assign next_root_cand[CORR_UP] = add_term(ahead, law_t'(2));
  assign next_root_cand[CORR_UP2] = add_term(ahead, law_t'(4));

  assign margin_cand[CORR_DOWN] = add_term(add_pair(margin_drift, ahead_times4), law_t'(-2));
  assign margin_cand[CORR_KEEP] = margin_drift;
  assign margin_cand[CORR_UP] = add_term(
      add_pair(margin_drift, invert_pair(ahead_times4)), law_t'(-4)
  );
  assign margin_cand[CORR_UP2] = add_term(
      add_pair(margin_drift, invert_pair(ahead_times8)), law_t'(-18)
  );

  assign drift_cand[CORR_DOWN] = add_term(
      add_pair(drift_ahead, root_times2), drift_step[CORR_DOWN]
  );
  assign drift_cand[CORR_KEEP] = drift_ahead;
  assign drift_cand[CORR_UP] = add_term(
      add_pair(drift_ahead, invert_pair(root_times2)), drift_step[CORR_UP]
  );
  assign drift_cand[CORR_UP2] = add_term(
      add_pair(drift_ahead, invert_pair(root_times4)), drift_step[CORR_UP2]
  );

  // ---------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------
  // At an anchor P is root plus step, the margin less one is base less
  // step less one, and the drift is the anchor drift plus
  // DRIFT_INC - 2 step^2 - step.
  logic    advance;
  law_t    anchor_step;
  narrow_t anchor_drift_inc;

  assign advance = step_i && !hold_q && !window_miss;
  assign anchor_step = law_t'(anchor_i.step);
  assign anchor_drift_inc = narrow_t'(DRIFT_INC) - (narrow_t'(anchor_i.step_sq) <<< 1)
                            - narrow_t'(anchor_i.step);

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      next_root_q <= '{sums: law_t'(anchor_i.root), carries: anchor_step};
      margin_q    <= '{sums: law_t'(anchor_i.base), carries: ~anchor_step};
      drift_q     <= '{sums: law_t'(anchor_i.drift), carries: law_t'(anchor_drift_inc)};
      step_q      <= anchor_i.step;
    end else if (advance) begin
      next_root_q <= next_root_cand[corr];
      margin_q    <= margin_cand[corr];
      drift_q     <= drift_cand[corr];
      step_q      <= step_cand[corr];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      miss_o <= 1'b0;
    end else begin
      miss_o <= step_i && !hold_q && window_miss;
      if (load_i) begin
        hold_q <= 1'b0;
      end else if (step_i && window_miss) begin
        hold_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Delay and leg outputs
  // ---------------------------------------------------------------------------
  // The root G of the current sample is P - step, and its residual Q - G^2 is
  // margin + 1 - drift + DRIFT_INC - 2 step^2 + P - step. The residual is summed
  // in rows of full adders beside the loop and resolved only in the output
  // register. The margin is held less one and each inverted drift row owes
  // one, so the narrow term adds 3.
  logic    [SAMPLE_W-1:0] sample;
  narrow_t                residual_inc_n;
  pair_t                  margin_less_drift;
  pair_t                  root_and_inc;
  pair_t                  residual_pair;

  assign sample            = SAMPLE_W'({word_i, LANE_W'(LANE)});
  assign residual_inc_n    = narrow_t'(DRIFT_INC + 3) - (square_n <<< 1) - step_n;
  assign margin_less_drift = add_pair(margin_q, invert_pair(drift_q));
  assign root_and_inc      = add_term(next_root_q, law_t'(residual_inc_n));
  assign residual_pair     = add_pair(margin_less_drift, root_and_inc);

  always_ff @(posedge clk_i) begin
    if (out_en_i && !hold_q) begin
      delay_o <= DELAY_W'({sample, 3'b000}) + DELAY_W'(next_root_q.sums)
                 + DELAY_W'(next_root_q.carries) - DELAY_W'(step_q);
      leg_o.root <= STA_S_W'(value_of(next_root_q) - step_w);
      leg_o.residual <= STA_E_W'(value_of(residual_pair));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(lane_param_a, SPC > 0 && (SPC & (SPC - 1)) == 0 && LANE >= 0 && LANE < SPC)
  `ALB_ASSERT_INIT(leg_width_a, STA_S_W >= ROOT_W && STA_E_W >= RES_W)

`ifndef SYNTHESIS
  logic live_q;
  law_t root;
  law_t margin;
  law_t next_root;
  law_t next_margin;
  int   correction;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else if (load_i) begin
      live_q <= 1'b1;
    end
  end

  // Root and margin of the current sample, and those that the chosen
  // correction gives the next one. An exact root G has its margin in
  // (-2 G, 0], with G = 0 only for Q = 0.
  law_t root_ahead;
  law_t margin_ahead;
  logic margin_ok;
  logic next_margin_ok;

  assign correction = int'(corr) - 1;
  assign root_ahead = value_of(next_root_q);
  assign margin_ahead = value_of(margin_q) + law_t'(1);
  assign root = root_ahead - step_w;
  assign margin = margin_ahead - value_of(drift_q) + law_t'(drift_inc_n);
  assign next_root = root_ahead + law_t'(correction);
  assign next_margin    = margin_ahead - law_t'(2 * correction) * root_ahead
                          - law_t'(correction * (correction + 1));
  assign margin_ok = (margin <= 0) && ((margin > -(root <<< 1)) || (root == '0 && margin == '0));
  assign next_margin_ok = (next_margin <= 0) && ((next_margin > -(next_root <<< 1))
                          || (next_root == '0 && next_margin == '0));

  `ALB_ASSERT(margin_window_a, live_q && !hold_q |-> margin_ok)
  `ALB_ASSERT(next_margin_window_a, advance |-> next_margin_ok)
  `ALB_ASSERT(root_range_a, live_q && !hold_q |-> (root >= 0) && (root < (law_t'(1) <<< ROOT_W)))
  `ALB_ASSERT(step_range_a,
              live_q && !hold_q |-> (int'(step_q) <= STRIDE) && (int'(step_q) >= -STRIDE))
  `ALB_ASSERT(load_or_step_a, !(load_i && step_i))
  `ALB_ASSERT(sample_in_beam_a, out_en_i |-> int'(word_i) * SPC + LANE < BEAM_MAX)
  `ALB_ASSERT(margin_fits_a,
              advance |-> (next_margin <= 0) && (next_margin >= -(law_t'(1) <<< (MARGIN_W - 1))))

  // A rounded root G leaves a residual in (-G, G], and G = 0 only for Q = 0
  logic signed [STA_E_W:0] leg_root;
  logic signed [STA_E_W:0] leg_residual;
  logic                    leg_ok;

  assign leg_root = $signed({2'b00, leg_o.root});
  assign leg_residual = (STA_E_W + 1)'(leg_o.residual);
  assign leg_ok = (leg_residual <= leg_root)
                  && ((leg_residual > -leg_root) || (leg_root == '0 && leg_residual == '0));

  `ALB_ASSERT(leg_residual_a, $past(out_en_i && !hold_q) |-> leg_ok)
`endif

endmodule

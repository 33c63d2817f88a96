// =============================================================================
// alb_compound_cordic.sv : look angle, applied phase and phasor
// =============================================================================

`include "alb_assert.svh"

module alb_compound_cordic
  import alb_pkg::*;
  import alb_doppler_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         rotate_off_i,
    input  logic                         line_start_i,
    input  logic                         start_i,
    input  logic          [MEMBER_W-1:0] look_i,
    input  cmp_estimate_t                estimate_i,
    output logic                         busy_o,
    output logic                         angle_valid_o,
    output logic          [MEMBER_W-1:0] angle_look_o,
    output logic          [ ANGLE_W-1:0] angle_o,
    output logic                         phasor_done_o,
    output cmp_phasor_t                  phasor_o
);

  // verilog_format: off
  localparam int HIGH_W   = ESTIMATE_W - ESTIMATE_LOW;
  localparam int MAG_W    = ESTIMATE_W - 1;            // abs(P) <= 2^45
  localparam int LENGTH_W = $clog2(MAG_W + 1);
  localparam int STEP_W   = $clog2(CORDIC_STEPS);
  localparam int ANGLE_HALF  = 1 << 19;                  // pi in z units
  localparam int ROTATE_X    = 636751;                   // 2^20 over the CORDIC gain
  localparam int QUADRANT_W  = 2;
  localparam int RESIDUE_W   = ANGLE_W - QUADRANT_W;
  localparam int UNIT        = 1 << PHASOR_FRAC;
  // verilog_format: on

  typedef logic signed [CORDIC_W-1:0] cordic_t;

  // Arc tangent table, round(2^20 atan(2^-i) / (2 pi))
  function automatic cordic_t arc_of(logic [STEP_W-1:0] step);
    cordic_t arc_value;
    case (step)
      4'd0:    arc_value = cordic_t'(131072);
      4'd1:    arc_value = cordic_t'(77376);
      4'd2:    arc_value = cordic_t'(40884);
      4'd3:    arc_value = cordic_t'(20753);
      4'd4:    arc_value = cordic_t'(10417);
      4'd5:    arc_value = cordic_t'(5213);
      4'd6:    arc_value = cordic_t'(2607);
      4'd7:    arc_value = cordic_t'(1304);
      4'd8:    arc_value = cordic_t'(652);
      4'd9:    arc_value = cordic_t'(326);
      4'd10:   arc_value = cordic_t'(163);
      4'd11:   arc_value = cordic_t'(81);
      4'd12:   arc_value = cordic_t'(41);
      4'd13:   arc_value = cordic_t'(20);
      4'd14:   arc_value = cordic_t'(10);
      default: arc_value = cordic_t'(5);
    endcase
    return arc_value;
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================
  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_ABS_LOW,
    STEP_ABS_HIGH,
    STEP_LEAD,
    STEP_SHIFT,
    STEP_START,
    STEP_VECTOR,
    STEP_ANGLE,
    STEP_PHASE,
    STEP_TURN,
    STEP_ROTATE,
    STEP_ROUND,
    STEP_PHASOR
  } step_e;

  step_e                step_q;
  logic  [  STEP_W-1:0] iteration_q;
  logic  [MEMBER_W-1:0] look_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q      <= STEP_IDLE;
      iteration_q <= '0;
      look_q      <= '0;
    end else begin
      unique case (step_q)
        STEP_IDLE: begin
          if (start_i) begin
            step_q <= STEP_ABS_LOW;
            look_q <= look_i;
          end
        end
        STEP_ABS_LOW:  step_q <= STEP_ABS_HIGH;
        STEP_ABS_HIGH: step_q <= STEP_LEAD;
        STEP_LEAD:     step_q <= STEP_SHIFT;
        STEP_SHIFT:    step_q <= STEP_START;
        STEP_START:    step_q <= STEP_VECTOR;
        STEP_VECTOR: begin
          iteration_q <= iteration_q + 1'b1;
          if (iteration_q == STEP_W'(CORDIC_STEPS - 1)) begin
            step_q <= STEP_ANGLE;
          end
        end
        STEP_ANGLE:    step_q <= STEP_PHASE;
        STEP_PHASE:    step_q <= STEP_TURN;
        STEP_TURN:     step_q <= STEP_ROTATE;
        STEP_ROTATE: begin
          iteration_q <= iteration_q + 1'b1;
          if (iteration_q == STEP_W'(CORDIC_STEPS - 1)) begin
            step_q <= STEP_ROUND;
          end
        end
        STEP_ROUND:    step_q <= STEP_PHASOR;
        STEP_PHASOR:   step_q <= STEP_IDLE;
        default:       step_q <= STEP_IDLE;
      endcase
    end
  end

  assign busy_o = step_q != STEP_IDLE;

  // ===========================================================================
  // Magnitudes
  // ===========================================================================
  // Negation is split at ESTIMATE_LOW bits, the carry of the low half joining
  // the high half one clock later.
  cmp_estimate_t                       estimate_q;
  logic          [1:0]                 negative_q;
  logic          [1:0][ESTIMATE_LOW:0] mag_low_q;
  logic          [1:0][    HIGH_W-1:0] mag_high_q;
  logic          [1:0][ESTIMATE_W-1:0] part;

  assign part[0] = estimate_q.re;
  assign part[1] = estimate_q.im;

  always_ff @(posedge clk_i) begin
    if (step_q == STEP_IDLE && start_i) begin
      estimate_q <= estimate_i;
    end
    if (step_q == STEP_ABS_LOW) begin
      for (int k = 0; k < 2; k++) begin
        negative_q[k] <= part[k][ESTIMATE_W-1];
        mag_low_q[k] <= part[k][ESTIMATE_W-1]
                      ? {1'b0, ~part[k][ESTIMATE_LOW-1:0]} + 1'b1
                      : {1'b0, part[k][ESTIMATE_LOW-1:0]};
      end
    end
    if (step_q == STEP_ABS_HIGH) begin
      for (int k = 0; k < 2; k++) begin
        mag_high_q[k] <= negative_q[k]
                       ? ~part[k][ESTIMATE_W-1:ESTIMATE_LOW] + HIGH_W'(mag_low_q[k][ESTIMATE_LOW])
                       : part[k][ESTIMATE_W-1:ESTIMATE_LOW];
      end
    end
  end

  // ===========================================================================
  // Leading one
  // ===========================================================================
  // The larger part and the OR of both parts have the same bit length
  function automatic logic [LENGTH_W-1:0] length_of(logic [MAG_W-1:0] value);
    logic [LENGTH_W-1:0] length = '0;
    for (int b = 0; b < MAG_W; b++) begin
      if (value[b]) begin
        length = LENGTH_W'(b + 1);
      end
    end
    return length;
  endfunction

  logic [   MAG_W-1:0] either;
  logic [LENGTH_W-1:0] length_q;

  always_comb begin
    either = '0;
    for (int k = 0; k < 2; k++) begin
      either = either | MAG_W'({mag_high_q[k], mag_low_q[k][ESTIMATE_LOW-1:0]});
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q == STEP_LEAD) begin
      length_q <= length_of(either);
    end
  end

  // ===========================================================================
  // Shift
  // ===========================================================================
  // P times 2^17 shifted right by L - 1 gives P >> (L - 18) for L > 18 and
  // P times 2^(18 - L) otherwise.
  logic        [LENGTH_W-1:0] shift;
  logic signed [NORMAL_W-1:0] normal_q[2];

  assign shift = (length_q == '0) ? '0 : length_q - 1'b1;

  always_ff @(posedge clk_i) begin
    if (step_q == STEP_SHIFT) begin
      for (int k = 0; k < 2; k++) begin
        normal_q[k] <= NORMAL_W'($signed({part[k], {(NORMAL_W - 2) {1'b0}}}) >>> shift);
      end
    end
  end

  // ===========================================================================
  // Iterations
  // ===========================================================================
  // One datapath serves both passes. A step of direction +1 turns (x, y)
  // counter-clockwise and takes A_i from z, -1 the other way and 0 holds.
  cordic_t x_q;
  cordic_t y_q;
  cordic_t z_q;
  cordic_t x_d;
  cordic_t y_d;
  cordic_t z_d;
  cordic_t x_step;
  cordic_t y_step;
  cordic_t arc;
  logic    turn_up;
  logic    turn_down;

  assign x_step    = x_q >>> iteration_q;
  assign y_step    = y_q >>> iteration_q;
  assign arc       = arc_of(iteration_q);
  assign turn_up   = (step_q == STEP_VECTOR) ? y_q < 0 : z_q >= 0;
  assign turn_down = (step_q == STEP_VECTOR) ? y_q > 0 : z_q < 0;

  // ===========================================================================
  // Angle and applied phase
  // ===========================================================================
  // theta keeps z modulo 2^20 and rounds off four bits, half up
  logic        [   ANGLE_W-1:0] theta_q;
  logic        [   ANGLE_W-1:0] phase_q;
  logic        [QUADRANT_W-1:0] quadrant_q;
  logic                         exact_q;

  // ===========================================================================
  // Phasor
  // ===========================================================================
  logic signed [  PHASOR_W-1:0] cosine_q;
  logic signed [  PHASOR_W-1:0] sine_q;

  // The held value is the default of the next value, so no step leaves the
  // datapath registers open in the equivalence reference
  always_comb begin
    x_d = x_q;
    y_d = y_q;
    z_d = z_q;
    unique case (step_q)
      STEP_START: begin
        x_d = CORDIC_W'(normal_q[0]);
        y_d = CORDIC_W'(normal_q[1]);
        z_d = '0;
        if (normal_q[0] < 0) begin
          x_d = -CORDIC_W'(normal_q[0]);
          y_d = -CORDIC_W'(normal_q[1]);
          z_d = CORDIC_W'(ANGLE_HALF);
        end
      end
      STEP_VECTOR, STEP_ROTATE: begin
        if (turn_up) begin
          x_d = x_q - y_step;
          y_d = y_q + x_step;
          z_d = z_q - arc;
        end else if (turn_down) begin
          x_d = x_q + y_step;
          y_d = y_q - x_step;
          z_d = z_q + arc;
        end
      end
      STEP_TURN: begin
        x_d = CORDIC_W'(ROTATE_X);
        y_d = '0;
        z_d = CORDIC_W'({phase_q[RESIDUE_W-1:0], 4'b0000});
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    x_q <= x_d;
    y_q <= y_d;
    z_q <= z_d;
    unique case (step_q)
      STEP_ANGLE: begin
        theta_q <= z_q[ANGLE_W+3:4] + ANGLE_W'(z_q[3]);
      end
      STEP_TURN: begin
        quadrant_q <= phase_q[ANGLE_W-1:RESIDUE_W];
        exact_q    <= phase_q[RESIDUE_W-1:0] == '0;
      end
      STEP_ROUND: begin
        cosine_q <= PHASOR_W'((x_q + CORDIC_W'(8)) >>> 4);
        sine_q   <= PHASOR_W'((y_q + CORDIC_W'(8)) >>> 4);
        if (exact_q) begin
          cosine_q <= PHASOR_W'(UNIT);
          sine_q   <= '0;
        end
      end
      default: ;
    endcase
  end

  // The applied phase and the phasor are control state of the line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= '0;
      phasor_o      <= '{c: PHASOR_W'(UNIT), s: '0};
      angle_valid_o <= 1'b0;
      phasor_done_o <= 1'b0;
    end else begin
      angle_valid_o <= step_q == STEP_PHASE;
      phasor_done_o <= step_q == STEP_PHASOR;
      if (line_start_i) begin
        phase_q  <= '0;
        phasor_o <= '{c: PHASOR_W'(UNIT), s: '0};
      end else if (step_q == STEP_PHASE) begin
        phase_q <= phase_q + theta_q;
      end else if (step_q == STEP_PHASOR) begin
        // w = (C, -S) with (C, S) the quadrant's turn of (c, s)
        unique case (quadrant_q)
          2'd0:    phasor_o <= '{c: cosine_q, s: -sine_q};
          2'd1:    phasor_o <= '{c: -sine_q, s: -cosine_q};
          2'd2:    phasor_o <= '{c: -cosine_q, s: sine_q};
          default: phasor_o <= '{c: sine_q, s: cosine_q};
        endcase
        if (rotate_off_i) begin
          phasor_o <= '{c: PHASOR_W'(UNIT), s: '0};
        end
      end
    end
  end

  assign angle_look_o = look_q;
  assign angle_o      = phase_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ALB_ASSERT_INIT(steps_a, CORDIC_STEPS == 16)
  `ALB_ASSERT_INIT(stages_a, CORDIC_STAGES == 2 * CORDIC_STEPS + 11)
  `ALB_ASSERT_INIT(angle_fits_a, ANGLE_W + 4 < CORDIC_W)

  `ALB_ASSERT(start_idle_a, start_i |-> step_q == STEP_IDLE)
  `ALB_ASSERT(no_line_while_busy_a, line_start_i |-> step_q == STEP_IDLE)
`ifndef SYNTHESIS
  localparam logic [ESTIMATE_W-1:0] MAG_LIMIT = ESTIMATE_W'(1) << (MAG_W - 1);

  logic [1:0] in_bound;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      in_bound[k] = {mag_high_q[k], mag_low_q[k][ESTIMATE_LOW-1:0]} <= MAG_LIMIT;
    end
  end

  `ALB_ASSERT(estimate_bound_a, step_q == STEP_LEAD |-> &in_bound)
`endif
  `ALB_ASSERT(
      phasor_bound_a,
      phasor_done_o |-> phasor_o.c <= PHASOR_W'(UNIT + 4) && phasor_o.c >= -PHASOR_W'(UNIT + 4) && phasor_o.s <= PHASOR_W'(UNIT + 4) && phasor_o.s >= -PHASOR_W'(UNIT + 4))

  // Cover points
  `ALB_COVER(cov_estimate_zero, step_q == STEP_LEAD && either == '0)
  `ALB_COVER(cov_estimate_negative_real, step_q == STEP_SHIFT && negative_q[0])
  `ALB_COVER(cov_phase_exact, step_q == STEP_ROUND && exact_q && !rotate_off_i)

endmodule

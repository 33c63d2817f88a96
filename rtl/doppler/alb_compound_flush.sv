// =============================================================================
// alb_compound_flush.sv : compound output cells and phase words
// =============================================================================

`include "alb_assert.svh"

module alb_compound_flush
  import alb_pkg::*;
  import alb_doppler_pkg::*;
#(
    parameter int SPC = 4
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic        [COMPOUND_SHIFT_W-1:0]             shift_i,
    // Only the strobe, cell, look and cell flags matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmp_ctl_t                                       ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cmp_sum_t                                       sum_i,
    input  logic                                           range_i,
    input  logic                                           sat_i,
    input  logic                                           angle_valid_i,
    input  logic        [        MEMBER_W-1:0]             angle_look_i,
    input  logic        [         ANGLE_W-1:0]             angle_i,
    output word_tag_t                                      tag_o,
    output logic signed [             SPC-1:0][BEAM_W-1:0] data_o,
    output logic        [                 2:0]             count_o,
    output logic                                           range_o,
    output logic                                           sat_o
);

  // verilog_format: off
  localparam int COUNT_W  = 3;
  localparam int PHASE_SLOTS   = MEMBERS_MAX - 1;
  localparam int BEATS_W  = $clog2(MEMBERS_MAX / 2 + 1);
  localparam int SAT_MAX  = (1 << (BEAM_W - 1)) - 1;
  localparam int SAT_MIN  = -(1 << (BEAM_W - 1));
  // verilog_format: on

  typedef logic signed [COMPOUND_SUM_W-1:0] value_t;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  logic [COMPOUND_SHIFT_W-1:0] shift_q;

  always_ff @(posedge clk_i) begin
    shift_q <= shift_i;
  end

  // ===========================================================================
  // Control
  // ===========================================================================
  cmp_ctl_t ctl_q[1:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q[1] <= '0;
      ctl_q[2] <= '0;
    end else begin
      ctl_q[1] <= ctl_i;
      ctl_q[2] <= ctl_q[1];
    end
  end

  // ===========================================================================
  // Shift
  // ===========================================================================
  // One bit more than h + 2 is kept, and it is the rounding half
  value_t shifted_q[2];

  always_ff @(posedge clk_i) begin
    shifted_q[0] <= sum_i.i >>> (shift_q + 1'b1);
    shifted_q[1] <= sum_i.q >>> (shift_q + 1'b1);
  end

  // ===========================================================================
  // Rounding
  // ===========================================================================
  value_t rounded_q[2];

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      rounded_q[k] <= (shifted_q[k] + value_t'(1)) >>> 1;
    end
  end

  // ===========================================================================
  // Phase words
  // ===========================================================================
  // Theta_m waits in slot m - 1, and the beats shift the slots down by two
  logic [ANGLE_W-1:0] phase_q      [PHASE_SLOTS];
  logic [BEATS_W-1:0] beats_left_q;
  logic               single_q;
  logic               phase_beat;

  assign phase_beat = beats_left_q != '0;

  always_ff @(posedge clk_i) begin
    if (angle_valid_i) begin
      phase_q[angle_look_i-1'b1] <= angle_i;
    end else if (phase_beat) begin
      for (int k = 0; k < PHASE_SLOTS; k++) begin
        phase_q[k] <= (k + 2 < PHASE_SLOTS) ? phase_q[k+2] : '0;
      end
    end
  end

  // ===========================================================================
  // Saturation
  // ===========================================================================
  function automatic logic signed [BEAM_W-1:0] sat18(value_t value);
    if (value > value_t'(SAT_MAX)) return BEAM_W'(SAT_MAX);
    if (value < value_t'(SAT_MIN)) return BEAM_W'(SAT_MIN);
    return BEAM_W'(value);
  endfunction

  function automatic logic clipped(value_t value);
    return (value > value_t'(SAT_MAX)) || (value < value_t'(SAT_MIN));
  endfunction

  logic cell_clip;
  logic flush_sat_q;

  assign cell_clip = ctl_q[2].valid && (clipped(rounded_q[0]) || clipped(rounded_q[1]));

  // ===========================================================================
  // Output beats
  // ===========================================================================
  // A cell beat carries I and Q, a phase beat two phase words, the last of
  // them alone when M - 1 is odd.
  word_tag_t                           tag_q;
  logic      [        1:0][BEAM_W-1:0] words_q;
  logic      [COUNT_W-1:0]             count_q;
  logic                                sat_q;
  logic                                sat_so_far;

  assign sat_so_far = sat_i || (flush_sat_q && !(ctl_q[2].valid && ctl_q[2].first_cell));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q        <= '0;
      count_q      <= '0;
      sat_q        <= 1'b0;
      flush_sat_q  <= 1'b0;
      beats_left_q <= '0;
      single_q     <= 1'b0;
    end else begin
      tag_q.valid <= 1'b0;
      tag_q.first <= 1'b0;
      tag_q.last  <= 1'b0;
      count_q     <= '0;
      if (ctl_q[2].valid) begin
        tag_q.valid       <= 1'b1;
        tag_q.first       <= ctl_q[2].first_cell;
        tag_q.member      <= ctl_q[2].look;
        tag_q.last_member <= 1'b1;
        tag_q.word        <= WORD_W'(ctl_q[2].index);
        count_q           <= COUNT_W'(2);
        sat_q             <= sat_so_far || cell_clip;
        flush_sat_q       <= (flush_sat_q && !ctl_q[2].first_cell) || cell_clip;
        if (ctl_q[2].last_cell) begin
          beats_left_q <= BEATS_W'((MEMBERS_W'(ctl_q[2].look) + 1'b1) >> 1);
          single_q     <= ctl_q[2].look[0];
        end
      end else if (phase_beat) begin
        tag_q.valid  <= 1'b1;
        tag_q.last   <= beats_left_q == BEATS_W'(1);
        tag_q.word   <= tag_q.word + 1'b1;
        count_q      <= (beats_left_q == BEATS_W'(1) && single_q) ? COUNT_W'(1) : COUNT_W'(2);
        sat_q        <= sat_i || flush_sat_q;
        beats_left_q <= beats_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctl_q[2].valid) begin
      words_q[0] <= sat18(rounded_q[0]);
      words_q[1] <= sat18(rounded_q[1]);
    end else if (phase_beat) begin
      words_q[0] <= BEAM_W'(phase_q[0]);
      words_q[1] <= (beats_left_q == BEATS_W'(1) && single_q) ? '0 : BEAM_W'(phase_q[1]);
    end
  end

  always_comb begin
    tag_o = tag_q;
    data_o = '0;
    data_o[0] = words_q[0];
    data_o[1] = words_q[1];
    count_o = count_q;
    range_o = tag_q.valid && range_i;
    sat_o = tag_q.valid && sat_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ALB_ASSERT_INIT(stages_a, FLUSH_STAGES == 3)
  `ALB_ASSERT_INIT(lanes_a, SPC >= 2)
  `ALB_ASSERT_INIT(sum_fits_a, COMPOUND_SUM_W > BEAM_W + ROT_FRAC)

  `ALB_ASSERT(flush_cells_only_a, ctl_i.valid |-> ctl_i.flush)
  `ALB_ASSERT(shift_legal_a, ctl_q[1].valid |-> shift_q <= COMPOUND_SHIFT_W'(COMPOUND_SHIFT_MAX))
  `ALB_ASSERT(angle_look_a, angle_valid_i |-> angle_look_i != '0)
  `ALB_ASSERT(angle_before_flush_a,
              angle_valid_i |-> !ctl_q[1].valid && !ctl_q[2].valid && !phase_beat)
  `ALB_ASSERT(cells_then_phases_a, phase_beat |-> !ctl_q[2].valid)
  `ALB_ASSERT(beats_back_to_back_a, tag_q.valid && !tag_q.last |=> tag_q.valid)

  // Cover points
  `ALB_COVER(cov_flush_sat, cell_clip)
  `ALB_COVER(cov_flush_sat_high, ctl_q[2].valid && rounded_q[0] > value_t'(SAT_MAX))
  `ALB_COVER(cov_flush_sat_low, ctl_q[2].valid && rounded_q[1] < value_t'(SAT_MIN))

endmodule

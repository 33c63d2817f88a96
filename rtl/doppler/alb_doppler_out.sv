// =============================================================================
// alb_doppler_out.sv : output cell words in one or two beats
// =============================================================================

`include "alb_assert.svh"

module alb_doppler_out
  import alb_pkg::*;
  import alb_doppler_pkg::*;
#(
    parameter int SPC = 4
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Only the strobe, last cell, member and flags of a cell matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dop_ctl_t                                   ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [   CELL_W-1:0]                group_i,
    input  logic        [DOP_WORDS-1:0][PAYLOAD_W-1:0] words_i,
    output word_tag_t                                  tag_o,
    output logic signed [      SPC-1:0][   BEAM_W-1:0] data_o,
    output logic        [          2:0]                count_o,
    output logic                                       range_o,
    output logic                                       sat_o
);

  // verilog_format: off
  localparam int COUNT_W = 3;
  localparam int BEATS   = DOP_WORDS / SPC;
  // verilog_format: on

  if (BEATS == 1) begin : g_one_beat

    // =========================================================================
    // All four words in one beat
    // =========================================================================
    always_comb begin
      tag_o.valid       = ctl_i.valid;
      tag_o.first       = ctl_i.valid && group_i == '0;
      tag_o.last        = ctl_i.valid && ctl_i.last_cell;
      tag_o.member      = ctl_i.member;
      tag_o.last_member = ctl_i.last_member;
      tag_o.word        = WORD_W'(group_i);
      for (int l = 0; l < SPC; l++) begin
        data_o[l] = words_i[l];
      end
      count_o = ctl_i.valid ? COUNT_W'(DOP_WORDS) : '0;
      range_o = ctl_i.valid && ctl_i.range;
      sat_o   = ctl_i.valid && ctl_i.sat;
    end

  end else begin : g_two_beats

    // =========================================================================
    // Words 0 and 1, then words 2 and 3 a clock later
    // =========================================================================
    word_tag_t                       second_tag_q;
    logic                            second_range_q;
    logic                            second_sat_q;
    logic      [SPC-1:0][BEAM_W-1:0] second_words_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        second_tag_q   <= '0;
        second_range_q <= 1'b0;
        second_sat_q   <= 1'b0;
      end else begin
        second_tag_q.valid       <= ctl_i.valid;
        second_tag_q.first       <= 1'b0;
        second_tag_q.last        <= ctl_i.valid && ctl_i.last_cell;
        second_tag_q.member      <= ctl_i.member;
        second_tag_q.last_member <= ctl_i.last_member;
        second_tag_q.word        <= WORD_W'({group_i, 1'b1});
        second_range_q           <= ctl_i.valid && ctl_i.range;
        second_sat_q             <= ctl_i.valid && ctl_i.sat;
      end
    end

    always_ff @(posedge clk_i) begin
      for (int l = 0; l < SPC; l++) begin
        second_words_q[l] <= words_i[SPC+l];
      end
    end

    always_comb begin
      if (second_tag_q.valid) begin
        tag_o   = second_tag_q;
        data_o  = second_words_q;
        range_o = second_range_q;
        sat_o   = second_sat_q;
      end else begin
        tag_o.valid       = ctl_i.valid;
        tag_o.first       = ctl_i.valid && group_i == '0;
        tag_o.last        = 1'b0;
        tag_o.member      = ctl_i.member;
        tag_o.last_member = ctl_i.last_member;
        tag_o.word        = WORD_W'({group_i, 1'b0});
        for (int l = 0; l < SPC; l++) begin
          data_o[l] = words_i[l];
        end
        range_o = ctl_i.valid && ctl_i.range;
        sat_o   = ctl_i.valid && ctl_i.sat;
      end
      count_o = tag_o.valid ? COUNT_W'(SPC) : '0;
    end

    // A new cell must wait for the second beat of the one before it
    `ALB_ASSERT(beats_apart_a, second_tag_q.valid |-> !ctl_i.valid)

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ALB_ASSERT_INIT(beats_a, (BEATS * SPC == DOP_WORDS) && (BEATS <= 2))
  `ALB_ASSERT_INIT(count_fits_a, DOP_WORDS < (1 << COUNT_W))

  `ALB_ASSERT(last_member_only_a, ctl_i.valid |-> ctl_i.last_member)
  `ALB_ASSERT(beat_width_a, count_o <= COUNT_W'(SPC))

endmodule

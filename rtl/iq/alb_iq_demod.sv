// =============================================================================
// alb_iq_demod.sv : IQ demodulator with RF bypass
// =============================================================================

`include "alb_assert.svh"

module alb_iq_demod
  import alb_pkg::*;
  import alb_iq_pkg::*;
#(
    parameter int NUM_RINGS = 8,
    parameter int SPC       = 4
) (
    input  logic                              clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // The timing fields of the line configuration belong to the sequencer
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_cfg_t                         line_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_tag_t                         line_tag_i,
    input  logic signed [SPC-1:0][BEAM_W-1:0] line_data_i,
    input  logic                              line_range_i,
    input  logic                              line_sat_i,
    output word_tag_t                         out_tag_o,
    output logic signed [SPC-1:0][BEAM_W-1:0] out_data_o,
    output logic        [    2:0]             out_count_o,
    output logic                              out_range_o,
    output logic                              out_sat_o
);

  // verilog_format: off
  localparam int COUNT_W = 3;
  localparam int SLOTS   = SPC / 2;
  localparam int SAT_MAX = (1 << (BEAM_W - 1)) - 1;
  localparam int SAT_MIN = -(1 << (BEAM_W - 1));
  // verilog_format: on

  typedef logic signed [BEAM_W-1:0] sample_t;
  typedef logic signed [IQ_ROUND_W-1:0] round_t;

  logic rf_word;
  logic iq_word;
  logic line_start;

  assign rf_word    = line_tag_i.valid && line_cfg_i.mode == MODE_RF;
  assign iq_word    = line_tag_i.valid && line_cfg_i.mode == MODE_IQ;
  assign line_start = line_tag_i.valid && line_tag_i.first;

  // ===========================================================================
  // RF bypass
  // ===========================================================================
  word_tag_t                         rf_tag_q;
  word_tag_t                         rf_out_tag_q;
  logic signed [SPC-1:0][BEAM_W-1:0] rf_data_q;
  logic signed [SPC-1:0][BEAM_W-1:0] rf_out_data_q;
  logic                              rf_range_q;
  logic                              rf_sat_q;
  logic                              rf_out_range_q;
  logic                              rf_out_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rf_tag_q     <= '0;
      rf_out_tag_q <= '0;
    end else begin
      rf_tag_q       <= line_tag_i;
      rf_tag_q.valid <= rf_word;
      rf_out_tag_q   <= rf_tag_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rf_data_q      <= line_data_i;
    rf_range_q     <= line_range_i;
    rf_sat_q       <= line_sat_i;
    rf_out_data_q  <= rf_data_q;
    rf_out_range_q <= rf_range_q;
    rf_out_sat_q   <= rf_sat_q;
  end

  // ===========================================================================
  // Line configuration and flags
  // ===========================================================================
  decim_e               decim_q;
  logic   [DEPTH_W-1:0] samples_q;
  logic                 line_range_q;
  logic                 line_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decim_q      <= DECIM_2;
      samples_q    <= '0;
      line_range_q <= 1'b0;
      line_sat_q   <= 1'b0;
    end else if (iq_word) begin
      if (line_start) begin
        decim_q   <= line_cfg_i.decim;
        samples_q <= line_cfg_i.samples;
      end
      line_range_q <= line_range_i;
      line_sat_q   <= line_sat_i;
    end
  end

  // ===========================================================================
  // Mixer and decimator
  // ===========================================================================
  word_tag_t                                  iq_tag;
  word_tag_t                                  mix_tag;
  logic signed [     SPC-1:0][    BEAM_W-1:0] mix_i;
  logic signed [     SPC-1:0][    BEAM_W-1:0] mix_q;
  logic        [   SLOTS-1:0]                 pair_valid;
  logic        [   SLOTS-1:0]                 pair_first;
  logic        [   SLOTS-1:0]                 pair_last;
  logic        [MEMBER_W-1:0]                 pair_member;
  logic                                       pair_last_member;
  logic signed [   SLOTS-1:0][IQ_ROUND_W-1:0] i_sum;
  logic signed [   SLOTS-1:0][IQ_ROUND_W-1:0] q_sum;
  logic                                       decim_busy;

  always_comb begin
    iq_tag       = line_tag_i;
    iq_tag.valid = iq_word;
  end

  alb_iq_mixer #(
      .SPC(SPC)
  ) u_mixer (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .nco_i (line_cfg_i.nco),
      .tag_i (iq_tag),
      .data_i(line_data_i),
      .tag_o (mix_tag),
      .i_o   (mix_i),
      .q_o   (mix_q)
  );

  alb_iq_decim #(
      .SPC(SPC)
  ) u_decim (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .decim_i           (decim_q),
      .samples_i         (samples_q),
      .tag_i             (mix_tag),
      .i_i               (mix_i),
      .q_i               (mix_q),
      .pair_valid_o      (pair_valid),
      .pair_first_o      (pair_first),
      .pair_last_o       (pair_last),
      .pair_member_o     (pair_member),
      .pair_last_member_o(pair_last_member),
      .i_sum_o           (i_sum),
      .q_sum_o           (q_sum),
      .busy_o            (decim_busy)
  );

  // ===========================================================================
  // Saturation and word order
  // ===========================================================================
  function automatic sample_t sat18(round_t value);
    if (value > round_t'(SAT_MAX)) return sample_t'(SAT_MAX);
    if (value < round_t'(SAT_MIN)) return sample_t'(SAT_MIN);
    return sample_t'(value);
  endfunction

  function automatic logic clipped(round_t value);
    return (value > round_t'(SAT_MAX)) || (value < round_t'(SAT_MIN));
  endfunction

  // Valid pairs are packed to the low words, I before Q
  logic signed [    SPC-1:0][BEAM_W-1:0] iq_data;
  logic        [COUNT_W-1:0]             iq_count;
  logic                                  iq_first;
  logic                                  iq_last;
  logic                                  iq_clip;

  always_comb begin
    int position;
    position = 0;
    iq_data  = '0;
    iq_first = 1'b0;
    iq_last  = 1'b0;
    iq_clip  = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (pair_valid[slot]) begin
        iq_data[position] = sat18(round_t'(i_sum[slot]));
        iq_data[position+1] = sat18(round_t'(q_sum[slot]));
        position = position + 2;
        iq_first = iq_first | pair_first[slot];
        iq_last = iq_last | pair_last[slot];
        iq_clip = iq_clip | clipped(round_t'(i_sum[slot])) | clipped(round_t'(q_sum[slot]));
      end
    end
    iq_count = COUNT_W'(position);
  end

  // ===========================================================================
  // IQ output register
  // ===========================================================================
  word_tag_t                             iq_out_tag_q;
  logic signed [    SPC-1:0][BEAM_W-1:0] iq_out_data_q;
  logic        [COUNT_W-1:0]             iq_out_count_q;
  logic                                  iq_out_sat_q;
  logic                                  iq_clip_q;
  logic        [ WORD_W-1:0]             iq_word_index;
  logic                                  iq_clip_line;
  logic                                  sat_restart;

  // Only the first word of member 0 clears the clip history, because the
  // saturation flag of a Doppler line covers every member
  assign iq_word_index = iq_first ? '0 : iq_out_tag_q.word + WORD_W'(1);
  assign sat_restart   = iq_first && pair_member == '0;
  assign iq_clip_line  = iq_clip || (iq_clip_q && !sat_restart);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_out_tag_q   <= '0;
      iq_out_count_q <= '0;
      iq_out_sat_q   <= 1'b0;
      iq_clip_q      <= 1'b0;
    end else begin
      iq_out_tag_q.valid <= iq_count != '0;
      iq_out_tag_q.first <= iq_first;
      iq_out_tag_q.last  <= iq_last;
      iq_out_count_q     <= iq_count;
      if (iq_count != '0) begin
        iq_out_tag_q.word        <= iq_word_index;
        iq_out_tag_q.member      <= pair_member;
        iq_out_tag_q.last_member <= pair_last_member;
        iq_out_sat_q             <= line_sat_q || iq_clip_line;
        iq_clip_q                <= iq_clip_line;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    iq_out_data_q <= iq_data;
  end

  // ===========================================================================
  // Output select
  // ===========================================================================
  always_comb begin
    if (rf_out_tag_q.valid) begin
      out_tag_o   = rf_out_tag_q;
      out_data_o  = rf_out_data_q;
      out_count_o = COUNT_W'(SPC);
      out_range_o = rf_out_range_q;
      out_sat_o   = rf_out_sat_q;
    end else begin
      out_tag_o   = iq_out_tag_q;
      out_data_o  = iq_out_data_q;
      out_count_o = iq_out_count_q;
      out_range_o = line_range_q;
      out_sat_o   = iq_out_sat_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ALB_ASSERT_INIT(build_legal_a, build_ok(NUM_RINGS, SPC))
  `ALB_ASSERT_INIT(count_fits_a, SPC < (1 << COUNT_W))
  `ALB_ASSERT_INIT(pairs_fit_word_a, 2 * SLOTS == SPC)

  `ALB_ASSERT(rf_latency_a,
              rf_word |-> ##IQ_RF_LATENCY out_tag_o.valid && out_count_o == COUNT_W'(SPC))
  `ALB_ASSERT(rf_alone_a, rf_out_tag_q.valid |-> !iq_out_tag_q.valid)

  `ALB_ASSERT(iq_count_even_a, out_tag_o.valid && !rf_out_tag_q.valid |-> !out_count_o[0])
  `ALB_ASSERT(count_with_word_a, out_tag_o.valid == (out_count_o != '0))
  `ALB_ASSERT(iq_factor_legal_a, iq_word |-> line_cfg_i.decim != DECIM_RSVD)

`ifndef SYNTHESIS
  // ===========================================================================
  // Line tracking for the checks
  // ===========================================================================
  localparam int TAIL_W = 6;

  logic              iq_open_q;
  logic [TAIL_W-1:0] tail_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_open_q     <= 1'b0;
      tail_cycles_q <= '0;
    end else begin
      if (iq_word && line_start) begin
        iq_open_q <= 1'b1;
      end else if (iq_count != '0 && iq_last) begin
        iq_open_q <= 1'b0;
      end
      if (iq_word && line_tag_i.last) begin
        tail_cycles_q <= TAIL_W'(1);
      end else if (tail_cycles_q != '0 && tail_cycles_q != '1) begin
        tail_cycles_q <= tail_cycles_q + TAIL_W'(1);
      end
    end
  end

  // A line must start after the last output word of the IQ line before it
  `ALB_ASSERT(line_after_iq_line_a, line_start |-> !iq_open_q && !decim_busy)

  `ALB_ASSERT_INIT(tail_fits_a, iq_tail_latency(8, SPC) < (1 << TAIL_W) - 1)
  `ALB_ASSERT(tail_latency_a,
              iq_out_tag_q.valid && iq_out_tag_q.last |-> int'(tail_cycles_q) == iq_tail_latency(
              iq_factor(decim_q), SPC))
`endif

  // Cover points
  `ALB_COVER(cov_decim_2, iq_out_tag_q.valid && iq_out_tag_q.last && decim_q == DECIM_2)
  `ALB_COVER(cov_decim_4, iq_out_tag_q.valid && iq_out_tag_q.last && decim_q == DECIM_4)
  `ALB_COVER(cov_decim_8, iq_out_tag_q.valid && iq_out_tag_q.last && decim_q == DECIM_8)
  `ALB_COVER(cov_sat_kept_by_member, iq_count != '0 && iq_first && pair_member != '0 && iq_clip_q)

endmodule

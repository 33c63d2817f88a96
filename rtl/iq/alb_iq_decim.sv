// =============================================================================
// alb_iq_decim.sv : sample window and polyphase decimation of I and Q
// =============================================================================

`include "alb_assert.svh"

module alb_iq_decim
  import alb_pkg::*;
  import alb_iq_pkg::*;
#(
    parameter  int SPC   = 4,
    localparam int SLOTS = SPC / 2
) (
    input  logic                                       clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  decim_e                                     decim_i,
    input  logic        [ DEPTH_W-1:0]                 samples_i,
    // The word index is not needed after the mixer
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_tag_t                                  tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed [     SPC-1:0][    BEAM_W-1:0] i_i,
    input  logic signed [     SPC-1:0][    BEAM_W-1:0] q_i,
    output logic        [   SLOTS-1:0]                 pair_valid_o,
    output logic        [   SLOTS-1:0]                 pair_first_o,
    output logic        [   SLOTS-1:0]                 pair_last_o,
    output logic        [MEMBER_W-1:0]                 pair_member_o,
    output logic                                       pair_last_member_o,
    output logic signed [   SLOTS-1:0][IQ_ROUND_W-1:0] i_sum_o,
    output logic signed [   SLOTS-1:0][IQ_ROUND_W-1:0] q_sum_o,
    output logic                                       busy_o
);

  // verilog_format: off
  localparam int FIR_STAGES = 5;
  localparam int POSITION_W = DEPTH_W + 2;
  localparam int FACTORS    = 3;
  // verilog_format: on

  typedef logic signed [POSITION_W-1:0] pos_t;
  typedef logic [IQ_HISTORY-1:0][BEAM_W-1:0] window_t;

  // ===========================================================================
  // Flush after the last word
  // ===========================================================================
  logic [IQ_FLUSH_W-1:0] flush_left_q;
  logic                  shift;
  logic                  clear;

  assign shift = tag_i.valid || (flush_left_q != '0);
  assign clear = tag_i.valid && tag_i.first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_left_q <= '0;
    end else if (tag_i.valid && tag_i.last) begin
      flush_left_q <= flush_of(decim_i);
    end else if (flush_left_q != '0) begin
      flush_left_q <= flush_left_q - IQ_FLUSH_W'(1);
    end
  end

  // ===========================================================================
  // Sample windows
  // ===========================================================================
  // The history is cleared at the first word and flushed with zeros, so the
  // samples before 0 and from N on enter the filter as zero
  window_t i_window_q;
  window_t q_window_q;
  pos_t    pos_q;
  logic    window_valid_q;

  always_ff @(posedge clk_i) begin
    if (shift) begin
      for (int age = 0; age < IQ_HISTORY; age++) begin
        if (age < SPC) begin
          i_window_q[age] <= tag_i.valid ? i_i[SPC-1-age] : '0;
          q_window_q[age] <= tag_i.valid ? q_i[SPC-1-age] : '0;
        end else begin
          i_window_q[age] <= clear ? '0 : i_window_q[age-SPC];
          q_window_q[age] <= clear ? '0 : q_window_q[age-SPC];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q          <= '0;
      window_valid_q <= 1'b0;
    end else begin
      window_valid_q <= shift;
      if (clear) begin
        pos_q <= '0;
      end else if (shift) begin
        pos_q <= pos_q + pos_t'(SPC);
      end
    end
  end

  // ===========================================================================
  // Pairs of the window
  // ===========================================================================
  logic [SLOTS-1:0] slot_valid;
  logic [SLOTS-1:0] slot_first;
  logic [SLOTS-1:0] slot_last;

  function automatic int centre_age_of(decim_e decim, int slot);
    return iq_centre_age(iq_factor(decim), SPC, slot);
  endfunction

  always_comb begin
    int   factor;
    pos_t centre;
    pos_t samples;
    factor  = iq_factor(decim_i);
    samples = pos_t'(samples_i);
    for (int slot = 0; slot < SLOTS; slot++) begin
      unique case (decim_i)
        DECIM_2: centre = pos_q + pos_t'(SPC - 1 - centre_age_of(DECIM_2, slot));
        DECIM_4: centre = pos_q + pos_t'(SPC - 1 - centre_age_of(DECIM_4, slot));
        default: centre = pos_q + pos_t'(SPC - 1 - centre_age_of(DECIM_8, slot));
      endcase
      slot_valid[slot] = window_valid_q && (slot < slots_of(decim_i)) && (centre >= 0) &&
          (centre < samples) && ((centre & pos_t'(factor - 1)) == '0);
      slot_first[slot] = centre == '0;
      slot_last[slot] = centre == samples - pos_t'(factor);
    end
  end

  logic [FIR_STAGES-1:0][SLOTS-1:0] valid_q;
  logic [FIR_STAGES-1:0][SLOTS-1:0] first_q;
  logic [FIR_STAGES-1:0][SLOTS-1:0] last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[FIR_STAGES-2:0], slot_valid};
      first_q <= {first_q[FIR_STAGES-2:0], slot_first & slot_valid};
      last_q  <= {last_q[FIR_STAGES-2:0], slot_last & slot_valid};
    end
  end

  assign pair_valid_o = valid_q[FIR_STAGES-1];
  assign pair_first_o = first_q[FIR_STAGES-1];
  assign pair_last_o  = last_q[FIR_STAGES-1];
  assign busy_o       = (flush_left_q != '0) || window_valid_q || (valid_q != '0);

  // ===========================================================================
  // Member of the pairs
  // ===========================================================================
  // Flush words keep the member of the last word, and every pair of a window
  // belongs to the member of its newest word
  logic [  MEMBER_W-1:0]               window_member_q;
  logic                                window_last_member_q;
  logic [FIR_STAGES-1:0][MEMBER_W-1:0] member_q;
  logic [FIR_STAGES-1:0]               last_member_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_member_q      <= '0;
      window_last_member_q <= 1'b0;
    end else if (tag_i.valid) begin
      window_member_q      <= tag_i.member;
      window_last_member_q <= tag_i.last_member;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q      <= '0;
      last_member_q <= '0;
    end else begin
      member_q      <= {member_q[FIR_STAGES-2:0], window_member_q};
      last_member_q <= {last_member_q[FIR_STAGES-2:0], window_last_member_q};
    end
  end

  assign pair_member_o      = member_q[FIR_STAGES-1];
  assign pair_last_member_o = last_member_q[FIR_STAGES-1];

  // ===========================================================================
  // Filters
  // ===========================================================================
  alb_iq_fir #(
      .SPC(SPC)
  ) u_i_fir (
      .clk_i   (clk_i),
      .decim_i (decim_i),
      .window_i(i_window_q),
      .sum_o   (i_sum_o)
  );

  alb_iq_fir #(
      .SPC(SPC)
  ) u_q_fir (
      .clk_i   (clk_i),
      .decim_i (decim_i),
      .window_i(q_window_q),
      .sum_o   (q_sum_o)
  );

  // Slot and flush counts per factor, from constants so that no divide sees
  // the factor. The arms assign a result rather than return it, because the
  // line coverage of Verilator misses a case arm that holds only a return.
  function automatic int slots_of(decim_e decim);
    int slots;
    unique case (decim)
      DECIM_2: slots = iq_slots(2, SPC);
      DECIM_4: slots = iq_slots(4, SPC);
      default: slots = iq_slots(8, SPC);
    endcase
    return slots;
  endfunction

  function automatic logic [IQ_FLUSH_W-1:0] flush_of(decim_e decim);
    logic [IQ_FLUSH_W-1:0] words;
    unique case (decim)
      DECIM_2: words = IQ_FLUSH_W'(iq_flush_words(2, SPC));
      DECIM_4: words = IQ_FLUSH_W'(iq_flush_words(4, SPC));
      default: words = IQ_FLUSH_W'(iq_flush_words(8, SPC));
    endcase
    return words;
  endfunction

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ALB_ASSERT_INIT(slots_cover_rate_a, SLOTS == iq_slots(2, SPC) && FACTORS == 3)
  `ALB_ASSERT_INIT(flush_fits_a, iq_flush_words(8, SPC) < (1 << IQ_FLUSH_W))

  `ALB_ASSERT(no_word_during_flush_a, tag_i.valid |-> flush_left_q == '0)
  `ALB_ASSERT(member_steady_a, tag_i.valid && !tag_i.first |-> tag_i.member == window_member_q)
  `ALB_ASSERT(last_member_steady_a,
              tag_i.valid && !tag_i.first |-> tag_i.last_member == window_last_member_q)
  `ALB_ASSERT(factor_legal_a, tag_i.valid |-> decim_i != DECIM_RSVD)
  `ALB_ASSERT(one_first_pair_a, $onehot0(pair_first_o))
  `ALB_ASSERT(one_last_pair_a, $onehot0(pair_last_o))
  `ALB_ASSERT(flags_need_pair_a, ((pair_first_o | pair_last_o) & ~pair_valid_o) == '0)

endmodule

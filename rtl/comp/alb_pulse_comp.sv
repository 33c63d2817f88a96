// =============================================================================
// alb_pulse_comp.sv : pulse compression of coded firings
// =============================================================================

`include "alb_assert.svh"

module alb_pulse_comp
  import alb_pkg::*;
#(
    parameter int NUM_RINGS = 8,
    parameter int SPC       = 4
) (
    input  logic                                clk_i,
    // The assertion macros read rst_ni in disable iff, which is no synchronous flop use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the strobe, zone, shot, code flag and word counts matter here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  fire_t                               fire_i,
    input  code_cfg_t   [ZONES-1:0]             code_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_tag_t                           beam_tag_i,
    input  logic signed [  SPC-1:0][BEAM_W-1:0] beam_data_i,
    input  logic                                beam_range_i,
    input  logic                                beam_sat_i,
    output word_tag_t                           comp_tag_o,
    output logic signed [  SPC-1:0][BEAM_W-1:0] comp_data_o,
    output logic                                comp_range_o,
    output logic                                comp_sat_o
);

  // ---------------------------------------------------------------------------
  // Pipeline counts
  // ---------------------------------------------------------------------------
  // Output word w is computed once the chip-filter history holds
  // f[SPC w + 240 + SPC - 1], which takes beam word w + 248 / SPC. The pad
  // stages then align it to COMP_LATENCY cycles after beam word w + 256 / SPC.
  // verilog_format: off
  localparam int LOOKAHEAD     = comp_extra_words(SPC);
  localparam int FILTER_LEAD   = (CHIP_TAPS - 1 - CHIP_CENTRE) / SPC;
  localparam int CORR_LEAD     = (CHIPS_MAX - 1) * CHIP_LEN_MAX / SPC;
  localparam int WINDOW_STAGES = 1;
  localparam int FILTER_STAGES = 5;
  localparam int CORR_STAGES   = 7;
  localparam int CORE_STAGES   = WINDOW_STAGES + FILTER_STAGES + CORR_STAGES;
  localparam int PAD_STAGES    = LOOKAHEAD - FILTER_LEAD - CORR_LEAD + COMP_LATENCY - CORE_STAGES;
  // verilog_format: on

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic range;
    logic sat;
  } ctl_t;

  // ---------------------------------------------------------------------------
  // Firing latch
  // ---------------------------------------------------------------------------
  // The coded and invert flags of the set come from the descriptor instead.
  /* verilator lint_off UNUSEDSIGNAL */
  code_cfg_t                                 code_set;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [   CHIPS_MAX-1:0][PULSE_W-1:0] chip_code;
  logic      [   CHIPS_MAX-1:0]              chip_on_d;
  logic      [   CHIPS_MAX-1:0]              chip_neg_d;
  logic                                      coded_q;
  coef_t     [   CHIP_TAPS-1:0]              filter_q;
  logic      [  CHIP_LEN_W-2:0]              len_sel_q;
  logic      [   CHIPS_MAX-1:0]              chip_on_q;
  logic      [   CHIPS_MAX-1:0]              chip_neg_q;
  logic      [COMP_SHIFT_W-1:0]              shift_q;

  assign code_set = code_cfg_i[fire_i.zone];
  assign chip_code = (fire_i.shot == SHOT_B) && code_set.paired ? code_set.code_b : code_set.code_a;

  // The reserved code 10 counts as off, as it does in the transmitter.
  always_comb begin
    for (int j = 0; j < CHIPS_MAX; j++) begin
      chip_on_d[j]  = (CHIP_COUNT_W'(j) < code_set.chips)
                   && ((chip_code[j] == PULSE_POS) || (chip_code[j] == PULSE_NEG));
      chip_neg_d[j] = chip_code[j] == PULSE_NEG;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coded_q <= 1'b0;
    end else if (fire_i.valid) begin
      coded_q <= fire_i.coded;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire_i.valid) begin
      filter_q   <= code_set.filter;
      len_sel_q  <= code_set.chip_len[CHIP_LEN_W-2:0] - 1'b1;
      chip_on_q  <= chip_on_d;
      chip_neg_q <= chip_neg_d;
      shift_q    <= code_set.shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Input flags and control pipeline
  // ---------------------------------------------------------------------------
  logic take;
  logic range_seen_q;
  logic sat_seen_q;
  ctl_t ctl_d;
  ctl_t ctl_q[COMP_LATENCY];

  assign take = beam_tag_i.valid && coded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_seen_q <= 1'b0;
      sat_seen_q   <= 1'b0;
    end else if (fire_i.valid) begin
      range_seen_q <= 1'b0;
      sat_seen_q   <= 1'b0;
    end else if (take) begin
      range_seen_q <= range_seen_q || beam_range_i;
      sat_seen_q   <= sat_seen_q || beam_sat_i;
    end
  end

  always_comb begin
    ctl_d.valid = take && (beam_tag_i.word >= WORD_W'(LOOKAHEAD));
    ctl_d.first = beam_tag_i.word == WORD_W'(LOOKAHEAD);
    ctl_d.last  = beam_tag_i.last;
    ctl_d.range = range_seen_q || beam_range_i;
    ctl_d.sat   = sat_seen_q || beam_sat_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < COMP_LATENCY; s++) begin
        ctl_q[s] <= '0;
      end
    end else begin
      ctl_q[0] <= ctl_d;
      for (int s = 1; s < COMP_LATENCY; s++) begin
        ctl_q[s] <= ctl_q[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chip filter and correlator
  // ---------------------------------------------------------------------------
  logic signed [SPC-1:0][CHIP_F_W-1:0] chip_f;
  logic signed [SPC-1:0][  BEAM_W-1:0] corr_data;
  logic        [SPC-1:0]               corr_sat;

  alb_comp_filter #(
      .SPC(SPC)
  ) u_filter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .shift_i(take),
      .clear_i(take && beam_tag_i.first),
      .data_i (beam_data_i),
      .coef_i (filter_q),
      .data_o (chip_f)
  );

  alb_comp_corr #(
      .SPC(SPC)
  ) u_corr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .data_i    (chip_f),
      .len_sel_i (len_sel_q),
      .chip_on_i (chip_on_q),
      .chip_neg_i(chip_neg_q),
      .shift_i   (shift_q),
      .data_o    (corr_data),
      .sat_o     (corr_sat)
  );

  // ---------------------------------------------------------------------------
  // Alignment pad
  // ---------------------------------------------------------------------------
  logic signed [SPC-1:0][BEAM_W-1:0] pad_data_q[PAD_STAGES];
  logic                              pad_sat_q [PAD_STAGES];

  always_ff @(posedge clk_i) begin
    pad_data_q[0] <= corr_data;
    pad_sat_q[0]  <= |corr_sat;
    for (int s = 1; s < PAD_STAGES; s++) begin
      pad_data_q[s] <= pad_data_q[s-1];
      pad_sat_q[s]  <= pad_sat_q[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Output words and bypass
  // ---------------------------------------------------------------------------
  ctl_t              out_ctl;
  logic              out_sat;
  logic              out_sat_seen_q;
  logic [WORD_W-1:0] out_word_q;

  assign out_ctl = ctl_q[COMP_LATENCY-1];
  assign out_sat = out_ctl.sat || out_sat_seen_q || pad_sat_q[PAD_STAGES-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_sat_seen_q <= 1'b0;
      out_word_q     <= '0;
    end else if (fire_i.valid) begin
      out_sat_seen_q <= 1'b0;
      out_word_q     <= '0;
    end else if (out_ctl.valid) begin
      out_sat_seen_q <= out_sat;
      out_word_q     <= out_word_q + 1'b1;
    end
  end

  // Uncoded firings pass with no register, so only the latched select sits
  // between the beam and the blender.
  always_comb begin
    if (coded_q) begin
      comp_tag_o.valid       = out_ctl.valid;
      comp_tag_o.first       = out_ctl.first;
      comp_tag_o.last        = out_ctl.last;
      comp_tag_o.member      = '0;
      comp_tag_o.last_member = 1'b0;
      comp_tag_o.word        = out_word_q;
      comp_data_o      = pad_data_q[PAD_STAGES-1];
      comp_range_o     = out_ctl.valid && out_ctl.range;
      comp_sat_o       = out_ctl.valid && out_sat;
    end else begin
      comp_tag_o   = beam_tag_i;
      comp_data_o  = beam_data_i;
      comp_range_o = beam_range_i;
      comp_sat_o   = beam_sat_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic              awaiting_q;
  logic              pending_q;
  logic [WORD_W-1:0] out_words_q;
  logic [WORD_W-1:0] beam_words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awaiting_q   <= 1'b0;
      pending_q    <= 1'b0;
      out_words_q  <= '0;
      beam_words_q <= '0;
    end else if (fire_i.valid) begin
      awaiting_q   <= 1'b1;
      pending_q    <= 1'b1;
      out_words_q  <= fire_i.out_words;
      beam_words_q <= fire_i.beam_words;
    end else begin
      if (beam_tag_i.valid && beam_tag_i.last) begin
        awaiting_q <= 1'b0;
      end
      if (comp_tag_o.valid && comp_tag_o.last) begin
        pending_q <= 1'b0;
      end
    end
  end
`endif

  `ALB_ASSERT_INIT(build_a, build_ok(NUM_RINGS, SPC))
  `ALB_ASSERT_INIT(
      lead_a,
      (FILTER_LEAD * SPC == CHIP_TAPS - 1 - CHIP_CENTRE) && (FILTER_LEAD + CORR_LEAD <= LOOKAHEAD))
  `ALB_ASSERT_INIT(pad_a, PAD_STAGES >= 1)

  // firing descriptor
  `ALB_ASSERT(fire_when_idle_a, fire_i.valid |-> !pending_q)
  `ALB_ASSERT(fire_out_words_a, fire_i.valid |-> fire_i.out_words != '0)
  `ALB_ASSERT(invert_uncoded_shot_b_a,
              fire_i.valid && fire_i.invert |-> fire_i.shot == SHOT_B && !fire_i.coded)
  `ALB_ASSERT(
      fire_beam_words_a,
      fire_i.valid |-> fire_i.beam_words == fire_i.out_words + (fire_i.coded ? WORD_W'(LOOKAHEAD) : '0))

  // beam words
  `ALB_ASSERT(beam_in_firing_a, beam_tag_i.valid |-> awaiting_q && !fire_i.valid)
  `ALB_ASSERT(beam_first_a, beam_tag_i.valid |-> beam_tag_i.first == (beam_tag_i.word == '0))
  `ALB_ASSERT(beam_last_a,
              beam_tag_i.valid |-> beam_tag_i.last == (beam_tag_i.word == beam_words_q - 1'b1))
  `ALB_ASSERT(beam_next_a, beam_tag_i.valid && !beam_tag_i.first |-> $past(beam_tag_i.valid)
                           && (beam_tag_i.word == $past(beam_tag_i.word) + 1'b1))
  `ALB_ASSERT(beam_unbroken_a, $past(beam_tag_i.valid && !beam_tag_i.last) |-> beam_tag_i.valid)

  // output words
  `ALB_ASSERT(out_in_firing_a, comp_tag_o.valid |-> pending_q)
  `ALB_ASSERT(out_first_a, comp_tag_o.valid |-> comp_tag_o.first == (comp_tag_o.word == '0))
  `ALB_ASSERT(out_last_a,
              comp_tag_o.valid |-> comp_tag_o.last == (comp_tag_o.word == out_words_q - 1'b1))
  `ALB_ASSERT(out_unbroken_a, $past(comp_tag_o.valid && !comp_tag_o.last) |-> comp_tag_o.valid)

  // Cover points
  `ALB_COVER(cov_chips_one, fire_i.valid && fire_i.coded && (code_set.chips == 5'd1))
  `ALB_COVER(cov_chips_short,
             fire_i.valid && fire_i.coded && (code_set.chips inside {[5'd2 : 5'd7]}))
  `ALB_COVER(cov_chips_mid,
             fire_i.valid && fire_i.coded && (code_set.chips inside {[5'd8 : 5'd12]}))
  `ALB_COVER(cov_chips_long,
             fire_i.valid && fire_i.coded && (code_set.chips inside {[5'd13 : 5'd16]}))
  `ALB_COVER(cov_len_one, fire_i.valid && fire_i.coded && (code_set.chip_len == 5'd1))
  `ALB_COVER(cov_len_max, fire_i.valid && fire_i.coded && (code_set.chip_len == 5'd16))
  `ALB_COVER(cov_shot_b, fire_i.valid && fire_i.coded && (fire_i.shot == SHOT_B))
  `ALB_COVER(cov_shot_b_unpaired,
             fire_i.valid && fire_i.coded && (fire_i.shot == SHOT_B) && !code_set.paired)
  `ALB_COVER(cov_invert_bypass, fire_i.valid && fire_i.invert && !fire_i.coded)
  `ALB_COVER(cov_corr_sat, coded_q && comp_tag_o.valid && pad_sat_q[PAD_STAGES-1])

endmodule

// =============================================================================
// alb_doppler.sv : Doppler processor of ensemble lines
// =============================================================================

`include "alb_assert.svh"

module alb_doppler
  import alb_pkg::*;
  import alb_doppler_pkg::*;
#(
    parameter int NUM_RINGS = 8,
    parameter int SPC       = 4
) (
    input  logic                                clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the Doppler and compound flags select the path. The pulse
    // repetition interval belongs to the sequencer, and the size fields are
    // read by the checks.
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_cfg_t                           line_cfg_i,
    input  doppler_cfg_t                        doppler_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  compound_cfg_t                       compound_cfg_i,
    input  word_tag_t                           in_tag_i,
    input  logic signed   [SPC-1:0][BEAM_W-1:0] in_data_i,
    input  logic          [    2:0]             in_count_i,
    input  logic                                in_range_i,
    input  logic                                in_sat_i,
    output word_tag_t                           out_tag_o,
    output logic signed   [SPC-1:0][BEAM_W-1:0] out_data_o,
    output logic          [    2:0]             out_count_o,
    output logic                                out_range_o,
    output logic                                out_sat_o
);

  // verilog_format: off
  localparam int COUNT_W    = 3;
  localparam int PAD_STAGES = DOPPLER_LATENCY - CORE_STAGES;
  localparam int GROUP_W    = (1 << GATE_W) - 1;  // cell bits a range gate can span
  // verilog_format: on

  // ===========================================================================
  // Input pairs
  // ===========================================================================
  logic                           pair;
  logic        [CELL_COUNT_W-1:0] cell_index;
  logic        [CELL_COUNT_W-1:0] next_index_q;
  logic        [     GROUP_W-1:0] gate_mask;
  logic        [     GROUP_W-1:0] gate_offset;
  dop_ctl_t                       in_ctl;
  dop_sample_t                    in_sample;

  assign pair        = in_tag_i.valid && line_cfg_i.doppler;
  assign cell_index  = in_tag_i.first ? '0 : next_index_q;
  assign gate_mask   = GROUP_W'((1 << doppler_cfg_i.gate) - 1);
  assign gate_offset = GROUP_W'(cell_index) & gate_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_index_q <= '0;
    end else if (pair) begin
      next_index_q <= cell_index + 1'b1;
    end
  end

  always_comb begin
    in_ctl.valid       = pair;
    in_ctl.cell_index  = CELL_W'(cell_index);
    in_ctl.member      = in_tag_i.member;
    in_ctl.last_member = in_tag_i.last_member;
    in_ctl.group_first = gate_offset == '0;
    in_ctl.group_last  = gate_offset == gate_mask;
    in_ctl.last_cell   = in_tag_i.last;
    in_ctl.range       = in_range_i;
    in_ctl.sat         = in_sat_i;
    in_sample.i        = in_data_i[0];
    in_sample.q        = in_data_i[1];
  end

  // ===========================================================================
  // Latency pad
  // ===========================================================================
  // The pad sits before the state read, where a cell is narrowest
  dop_ctl_t    pad_ctl_q   [PAD_STAGES];
  dop_sample_t pad_sample_q[PAD_STAGES];
  dop_ctl_t    read_ctl;
  dop_sample_t read_sample;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < PAD_STAGES; s++) begin
        pad_ctl_q[s] <= '0;
      end
    end else begin
      pad_ctl_q[0] <= in_ctl;
      for (int s = 1; s < PAD_STAGES; s++) begin
        pad_ctl_q[s] <= pad_ctl_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pad_sample_q[0] <= in_sample;
    for (int s = 1; s < PAD_STAGES; s++) begin
      pad_sample_q[s] <= pad_sample_q[s-1];
    end
  end

  assign read_ctl    = pad_ctl_q[PAD_STAGES-1];
  assign read_sample = pad_sample_q[PAD_STAGES-1];

  // ===========================================================================
  // State memory, wall filter and sums
  // ===========================================================================
  dop_state_t                                 read_state;
  dop_ctl_t                                   wall_ctl;
  dop_y_t                                     wall_y;
  dop_y_t                                     wall_prev;
  dop_sums_t                                  wall_sums;
  dop_sample_t [  HISTORY-1:0]                wall_history;
  dop_ctl_t                                   acc_ctl;
  dop_state_t                                 acc_state;
  dop_ctl_t                                   norm_ctl;
  logic        [   CELL_W-1:0]                norm_group;
  logic        [DOP_WORDS-1:0][PAYLOAD_W-1:0] norm_words;

  // compound lines take the memory ports, and the Doppler flag wins over the
  // compound flag
  logic                                       compound_line;
  assign compound_line = line_cfg_i.compound && !line_cfg_i.doppler;

  cmp_access_t                  cmp_rd;
  cmp_access_t                  cmp_wr;
  logic        [CMP_WORD_W-1:0] cmp_rd_word;
  logic        [CMP_WORD_W-1:0] cmp_wr_word;

  alb_doppler_state u_state (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_ctl_i     (read_ctl),
      .wr_ctl_i     (acc_ctl),
      .wr_state_i   (acc_state),
      .rd_state_o   (read_state),
      .compound_i   (compound_line),
      .cmp_rd_i     (cmp_rd),
      .cmp_wr_i     (cmp_wr),
      .cmp_wr_word_i(cmp_wr_word),
      .cmp_rd_word_o(cmp_rd_word)
  );

  alb_doppler_wall u_wall (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wall_i   (doppler_cfg_i.wall),
      .taps_i   (doppler_cfg_i.taps),
      .ctl_i    (read_ctl),
      .x_i      (read_sample),
      .state_i  (read_state),
      .ctl_o    (wall_ctl),
      .y_o      (wall_y),
      .prev_o   (wall_prev),
      .sums_o   (wall_sums),
      .history_o(wall_history)
  );

  alb_doppler_acc u_acc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .ctl_i    (wall_ctl),
      .y_i      (wall_y),
      .prev_i   (wall_prev),
      .sums_i   (wall_sums),
      .history_i(wall_history),
      .ctl_o    (acc_ctl),
      .state_o  (acc_state)
  );

  // ===========================================================================
  // Range gate, exponent and output beats
  // ===========================================================================
  word_tag_t                             dop_tag;
  logic signed [    SPC-1:0][BEAM_W-1:0] dop_data;
  logic        [COUNT_W-1:0]             dop_count;
  logic                                  dop_range;
  logic                                  dop_sat;

  alb_doppler_norm u_norm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .gate_i (doppler_cfg_i.gate),
      .ctl_i  (acc_ctl),
      .sums_i (acc_state.sums),
      .ctl_o  (norm_ctl),
      .group_o(norm_group),
      .words_o(norm_words)
  );

  alb_doppler_out #(
      .SPC(SPC)
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ctl_i  (norm_ctl),
      .group_i(norm_group),
      .words_i(norm_words),
      .tag_o  (dop_tag),
      .data_o (dop_data),
      .count_o(dop_count),
      .range_o(dop_range),
      .sat_o  (dop_sat)
  );

  // ===========================================================================
  // Compound lines
  // ===========================================================================
  logic                                     cmp_line_start;
  logic                                     cmp_estimate_valid;
  logic          [MEMBER_W-1:0]             cmp_estimate_look;
  cmp_estimate_t                            cmp_estimate;
  cmp_ctl_t                                 cmp_sum_ctl;
  cmp_sum_t                                 cmp_sum;
  logic                                     cmp_looks_range;
  logic                                     cmp_looks_sat;
  logic                                     cmp_busy;
  logic                                     cmp_angle_valid;
  logic          [MEMBER_W-1:0]             cmp_angle_look;
  logic          [ ANGLE_W-1:0]             cmp_angle;
  logic                                     cmp_phasor_done;
  cmp_phasor_t                              cmp_phasor;
  word_tag_t                                cmp_tag;
  logic signed   [     SPC-1:0][BEAM_W-1:0] cmp_data;
  logic          [ COUNT_W-1:0]             cmp_count;
  logic                                     cmp_range;
  logic                                     cmp_sat;

  alb_compound u_compound (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .line_cfg_i      (line_cfg_i),
      .compound_i      (compound_line),
      .compound_cfg_i  (compound_cfg_i),
      .ensemble_i      (doppler_cfg_i.ensemble),
      .in_tag_i        (in_tag_i),
      .in_pair_i       (in_sample),
      .in_count_i      (in_count_i),
      .in_range_i      (in_range_i),
      .in_sat_i        (in_sat_i),
      .phasor_i        (cmp_phasor),
      .phasor_busy_i   (cmp_busy),
      .phasor_done_i   (cmp_phasor_done),
      .rd_o            (cmp_rd),
      .rd_word_i       (cmp_rd_word),
      .wr_o            (cmp_wr),
      .wr_word_o       (cmp_wr_word),
      .line_start_o    (cmp_line_start),
      .estimate_valid_o(cmp_estimate_valid),
      .estimate_look_o (cmp_estimate_look),
      .estimate_o      (cmp_estimate),
      .sum_ctl_o       (cmp_sum_ctl),
      .sum_o           (cmp_sum),
      .looks_range_o   (cmp_looks_range),
      .looks_sat_o     (cmp_looks_sat)
  );

  alb_compound_cordic u_compound_cordic (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rotate_off_i (compound_cfg_i.rotate_off),
      .line_start_i (cmp_line_start),
      .start_i      (cmp_estimate_valid),
      .look_i       (cmp_estimate_look),
      .estimate_i   (cmp_estimate),
      .busy_o       (cmp_busy),
      .angle_valid_o(cmp_angle_valid),
      .angle_look_o (cmp_angle_look),
      .angle_o      (cmp_angle),
      .phasor_done_o(cmp_phasor_done),
      .phasor_o     (cmp_phasor)
  );

  alb_compound_flush #(
      .SPC(SPC)
  ) u_compound_flush (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .shift_i      (compound_cfg_i.shift),
      .ctl_i        (cmp_sum_ctl),
      .sum_i        (cmp_sum),
      .range_i      (cmp_looks_range),
      .sat_i        (cmp_looks_sat),
      .angle_valid_i(cmp_angle_valid),
      .angle_look_i (cmp_angle_look),
      .angle_i      (cmp_angle),
      .tag_o        (cmp_tag),
      .data_o       (cmp_data),
      .count_o      (cmp_count),
      .range_o      (cmp_range),
      .sat_o        (cmp_sat)
  );

  // ===========================================================================
  // Output select
  // ===========================================================================
  // Other lines pass with no register, so their timing counts stay as they were
  always_comb begin
    if (line_cfg_i.doppler) begin
      out_tag_o   = dop_tag;
      out_data_o  = dop_data;
      out_count_o = dop_count;
      out_range_o = dop_range;
      out_sat_o   = dop_sat;
    end else if (compound_line) begin
      out_tag_o   = cmp_tag;
      out_data_o  = cmp_data;
      out_count_o = cmp_count;
      out_range_o = cmp_range;
      out_sat_o   = cmp_sat;
    end else begin
      out_tag_o   = in_tag_i;
      out_data_o  = in_data_i;
      out_count_o = in_count_i;
      out_range_o = in_range_i;
      out_sat_o   = in_sat_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ALB_ASSERT_INIT(build_legal_a, build_ok(NUM_RINGS, SPC))
  `ALB_ASSERT_INIT(pad_a, PAD_STAGES >= 1)

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Line tracking for the checks
  // ---------------------------------------------------------------------------
  logic [   CELL_COUNT_W-1:0] cell_count;
  logic [     ENSEMBLE_W-1:0] ensemble;
  logic [       MEMBER_W-1:0] member_q;
  logic                       member_open_q;
  logic                       line_open_q;
  logic [     ENSEMBLE_W-1:0] least_ensemble;
  logic                       ensemble_legal;
  logic [       MEMBER_W-1:0] next_member;
  logic [        DEPTH_W-1:0] out_words_q;
  logic [        DEPTH_W-1:0] out_words;
  logic [        DEPTH_W-1:0] line_words;
  logic                       member_first;
  logic                       group_end;
  logic [DOPPLER_LATENCY-1:0] group_end_q;
  logic                       first_beat;

  assign cell_count     = CELL_COUNT_W'(line_cfg_i.samples >> (line_cfg_i.decim + 1));
  assign ensemble       = doppler_cfg_i.ensemble;
  assign least_ensemble = ENSEMBLE_W'(doppler_cfg_i.wall) + ENSEMBLE_W'(2);
  assign ensemble_legal = ensemble >= least_ensemble && ensemble <= ENSEMBLE_W'(MEMBERS_MAX);
  assign next_member    = member_q + 1'b1;

  assign member_first   = pair && in_tag_i.first;
  assign out_words      = (dop_tag.first ? '0 : out_words_q) + DEPTH_W'(dop_count);
  assign line_words     = (DEPTH_W'(cell_count) * DEPTH_W'(DOP_WORDS)) >> doppler_cfg_i.gate;
  assign group_end      = pair && in_tag_i.last_member && in_ctl.group_last;
  assign first_beat     = dop_tag.valid && ((SPC >= DOP_WORDS) || !dop_tag.word[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q      <= '0;
      member_open_q <= 1'b0;
      line_open_q   <= 1'b0;
      out_words_q   <= '0;
      group_end_q   <= '0;
    end else begin
      group_end_q <= {group_end_q[DOPPLER_LATENCY-2:0], group_end};
      if (member_first) begin
        member_q      <= in_tag_i.member;
        member_open_q <= !in_tag_i.last;
        line_open_q   <= !(in_tag_i.last && in_tag_i.last_member);
      end else if (pair && in_tag_i.last) begin
        member_open_q <= 1'b0;
        line_open_q   <= line_open_q && !in_tag_i.last_member;
      end
      if (dop_tag.valid) begin
        out_words_q <= out_words;
      end
    end
  end

  // input pairs
  `ALB_ASSERT(pair_count_a, pair |-> in_count_i == COUNT_W'(2))

  // configuration of the line
  `ALB_ASSERT(line_mode_a,
              pair |-> line_cfg_i.mode == MODE_IQ && line_cfg_i.decim inside {DECIM_4, DECIM_8})
  `ALB_ASSERT(line_ensemble_a, pair |-> ensemble_legal)
  `ALB_ASSERT(
      line_cells_a,
      pair |-> cell_count <= CELL_COUNT_W'(DOP_CELLS) && (GROUP_W'(cell_count) & gate_mask) == '0)

  // cells in order
  `ALB_ASSERT(cell_first_word_a, member_first |-> in_tag_i.word == '0)
  `ALB_ASSERT(cell_next_word_a, pair && !in_tag_i.first |-> in_tag_i.word == WORD_W'(next_index_q))
  `ALB_ASSERT(cell_in_line_a, pair |-> cell_index < cell_count)
  `ALB_ASSERT(cell_last_a, pair |-> in_tag_i.last == (cell_index == cell_count - 1'b1))

  // members in order
  `ALB_ASSERT(member_start_a, member_first |-> !member_open_q)
  `ALB_ASSERT(member_zero_a, member_first && in_tag_i.member == '0 |-> !line_open_q)
  `ALB_ASSERT(
      member_next_a,
      member_first && in_tag_i.member != '0 |-> line_open_q && in_tag_i.member == next_member)
  `ALB_ASSERT(member_same_a,
              pair && !in_tag_i.first |-> member_open_q && in_tag_i.member == member_q)
  `ALB_ASSERT(member_last_a,
              pair |-> in_tag_i.last_member == (ENSEMBLE_W'(in_tag_i.member) == ensemble - 1'b1))

  // output beats
  `ALB_ASSERT(out_width_a, out_count_o <= COUNT_W'(SPC))
  `ALB_ASSERT(
      out_last_member_a,
      dop_tag.valid |-> dop_tag.last_member && ENSEMBLE_W'(dop_tag.member) == ensemble - 1'b1)
  `ALB_ASSERT(out_words_a, dop_tag.valid && dop_tag.last |-> out_words == line_words)
  `ALB_ASSERT(out_latency_a, first_beat == group_end_q[DOPPLER_LATENCY-1])

  // ---------------------------------------------------------------------------
  // Compound records
  // ---------------------------------------------------------------------------
  localparam int SINCE_W = $clog2(COMPOUND_LATENCY + 1);

  logic                     cmp_last_pair;
  logic [      SINCE_W-1:0] cmp_since_q;
  logic                     cmp_counting_q;
  logic [      DEPTH_W-1:0] cmp_words_q;
  logic [      DEPTH_W-1:0] cmp_words;
  logic [      DEPTH_W-1:0] cmp_line_words;
  logic [CCELL_COUNT_W-1:0] cmp_cell_count;

  assign cmp_last_pair  = compound_line && in_tag_i.valid && in_tag_i.last && in_tag_i.last_member;
  assign cmp_words      = (cmp_tag.first ? '0 : cmp_words_q) + DEPTH_W'(cmp_count);
  assign cmp_cell_count = CCELL_COUNT_W'(line_cfg_i.samples >> (line_cfg_i.decim + 1));
  assign cmp_line_words = DEPTH_W'(2) * DEPTH_W'(cmp_cell_count) + DEPTH_W'(ensemble) - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_since_q    <= '0;
      cmp_counting_q <= 1'b0;
      cmp_words_q    <= '0;
    end else begin
      if (cmp_last_pair) begin
        cmp_since_q    <= SINCE_W'(1);
        cmp_counting_q <= 1'b1;
      end else if (cmp_counting_q) begin
        cmp_since_q    <= cmp_since_q + 1'b1;
        cmp_counting_q <= cmp_since_q != SINCE_W'(COMPOUND_LATENCY);
      end
      if (cmp_tag.valid) begin
        cmp_words_q <= cmp_words;
      end
    end
  end

  `ALB_ASSERT(
      cmp_latency_a,
      compound_line && cmp_tag.valid && cmp_tag.first |-> cmp_counting_q && cmp_since_q == SINCE_W'(COMPOUND_LATENCY))
  `ALB_ASSERT(
      cmp_first_due_a,
      compound_line && cmp_counting_q && cmp_since_q == SINCE_W'(COMPOUND_LATENCY) |-> cmp_tag.valid && cmp_tag.first)
  `ALB_ASSERT(cmp_words_a,
              compound_line && cmp_tag.valid && cmp_tag.last |-> cmp_words == cmp_line_words)
  `ALB_ASSERT(
      cmp_member_a,
      compound_line && cmp_tag.valid |-> cmp_tag.last_member && ENSEMBLE_W'(cmp_tag.member) == ensemble - 1'b1)
  `ALB_ASSERT(cmp_quiet_a, !compound_line |-> !cmp_tag.valid)
`endif

  // Cover points
  logic line_end;

  assign line_end = dop_tag.valid && dop_tag.last;

  `ALB_COVER(cov_wall_0, line_end && doppler_cfg_i.wall == 2'd0)
  `ALB_COVER(cov_wall_1, line_end && doppler_cfg_i.wall == 2'd1)
  `ALB_COVER(cov_wall_2, line_end && doppler_cfg_i.wall == 2'd2)
  `ALB_COVER(cov_wall_3, line_end && doppler_cfg_i.wall == 2'd3)
  `ALB_COVER(cov_gate_1, line_end && doppler_cfg_i.gate == 2'd0)
  `ALB_COVER(cov_gate_2, line_end && doppler_cfg_i.gate == 2'd1)
  `ALB_COVER(cov_gate_4, line_end && doppler_cfg_i.gate == 2'd2)
  `ALB_COVER(cov_gate_8, line_end && doppler_cfg_i.gate == 2'd3)
  `ALB_COVER(cov_ensemble_2, line_end && doppler_cfg_i.ensemble == 5'd2)
  `ALB_COVER(cov_ensemble_16, line_end && doppler_cfg_i.ensemble == 5'd16)

  logic                     cmp_line_end;
  logic [CCELL_COUNT_W-1:0] cmp_cells;

  assign cmp_line_end = compound_line && cmp_tag.valid && cmp_tag.last;
  assign cmp_cells    = CCELL_COUNT_W'(line_cfg_i.samples >> (line_cfg_i.decim + 1));

  `ALB_COVER(cov_looks_2, cmp_line_end && doppler_cfg_i.ensemble == 5'd2)
  `ALB_COVER(cov_looks_16, cmp_line_end && doppler_cfg_i.ensemble == 5'd16)
  `ALB_COVER(cov_shift_0, cmp_line_end && compound_cfg_i.shift == 3'd0)
  `ALB_COVER(cov_shift_1, cmp_line_end && compound_cfg_i.shift == 3'd1)
  `ALB_COVER(cov_shift_2, cmp_line_end && compound_cfg_i.shift == 3'd2)
  `ALB_COVER(cov_shift_3, cmp_line_end && compound_cfg_i.shift == 3'd3)
  `ALB_COVER(cov_shift_4, cmp_line_end && compound_cfg_i.shift == 3'd4)
  `ALB_COVER(cov_shift_5, cmp_line_end && compound_cfg_i.shift == 3'd5)
  `ALB_COVER(cov_rotate_off, cmp_line_end && compound_cfg_i.rotate_off)
  `ALB_COVER(cov_window_start, cmp_line_end && compound_cfg_i.win_start == '0)
  `ALB_COVER(cov_window_end, cmp_line_end && compound_cfg_i.win_end == cmp_cells)
  `ALB_COVER(
      cov_window_one,
      cmp_line_end && compound_cfg_i.win_end == CCELL_COUNT_W'(compound_cfg_i.win_start) + 1'b1)

endmodule

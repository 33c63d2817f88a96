// =============================================================================
// alb_line_packer.sv : line records, admission and output stream
// =============================================================================

`include "alb_assert.svh"

module alb_line_packer
  import alb_pkg::*;
#(
    parameter int NUM_RINGS = 8,
    parameter int SPC       = 4
) (
    input  logic                                      clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the line-first strobe opens a line, the others are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  fire_t                                     fire_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  line_meta_t                                meta_i,
    // The member index of a word is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_tag_t                                 in_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed [        SPC-1:0][BEAM_W-1:0] in_data_i,
    input  logic        [            2:0]             in_count_i,
    input  logic        [BMODE_BYTES-1:0][BYTE_W-1:0] in_byte_i,
    input  logic                                      in_range_i,
    input  logic                                      in_sat_i,
    input  logic        [  NUM_RINGS-1:0]             line_overrange_i,
    input  logic                                      pri_late_i,
    output logic        [     AXIS_W-1:0]             m_axis_tdata_o,
    output logic                                      m_axis_tvalid_o,
    input  logic                                      m_axis_tready_i,
    output logic                                      m_axis_tlast_o,
    output logic                                      credit_o,
    output logic                                      line_done_o,
    output logic                                      line_dropped_o,
    output line_flags_t                               line_flags_o
);

  // ---------------------------------------------------------------------------
  // Widths and record sizes
  // ---------------------------------------------------------------------------
  localparam int FIFO_BEATS = 2 * FIFO_WORDS;
  localparam int SPACE_W = $clog2(FIFO_BEATS) + 1;
  localparam int BITS_W = $clog2(PAYLOAD_W * LINE_MAX + AXIS_W);
  localparam int BYTE_SHIFT = $clog2(BYTE_W);
  localparam int BEAT_SHIFT = $clog2(AXIS_W);
  localparam int COUNT_W = 3;
  localparam int SHIFT_W = 3;
  localparam int HALF_W = AXIS_W / 2;
  localparam int FIELD_W = 16;
  localparam int TRAILER = 1;
  localparam int CODED_LSB = 16;
  localparam int PAIRED_LSB = CODED_LSB + ZONES;
  localparam int INVERTED_LSB = PAIRED_LSB + ZONES;
  localparam int PRI_LATE_BIT = MAX_RINGS + 2;
  localparam int BMODE_BIT = 13;

  localparam logic [SPACE_W-1:0] DROP_BEATS = SPACE_W'(RECORD_HDR);

  // ---------------------------------------------------------------------------
  // Line state
  // ---------------------------------------------------------------------------
  // The size fields and the zone masks are taken from meta_i at the line-first strobe
  /* verilator lint_off UNUSEDSIGNAL */
  line_meta_t               meta_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [SHIFT_W-1:0] payload_shift;
  logic       [DEPTH_W-1:0] phase_count;
  logic       [DEPTH_W-1:0] payload_count;
  logic       [DEPTH_W-1:0] payload_count_q;
  logic       [SPACE_W-1:0] record_beats_q;
  logic                     line_open_q;
  logic                     awaiting_first_q;
  logic                     admitted_q;
  logic                     line_fire;
  logic                     first_word;
  logic                     admit;
  logic                     last_word;
  logic       [SPACE_W-1:0] free_q;
  logic       [ BITS_W-1:0] payload_bits;

  assign line_fire  = fire_i.valid && fire_i.line_first;
  assign first_word = in_tag_i.valid && awaiting_first_q;
  assign admit      = first_word && (free_q >= record_beats_q);
  assign last_word  = in_tag_i.valid && in_tag_i.last;

  // An IQ line carries 2N/D words and a Doppler line 4C/G words, both N shifted
  // right. A Doppler line has D of 4 or 8, so its shift never goes below zero.
  // A compound line adds its M - 1 phase words to the 2C words of its cells.
  // A B-mode line counts bytes, one a cell and two a phase word.
  always_comb begin
    payload_shift = '0;
    if (meta_i.mode == MODE_IQ) begin
      payload_shift = SHIFT_W'(meta_i.decim);
    end
    if (meta_i.doppler) begin
      payload_shift = SHIFT_W'(meta_i.decim) + SHIFT_W'(meta_i.gate) - SHIFT_W'(1);
    end
    if (meta_i.bmode) begin
      payload_shift = SHIFT_W'(meta_i.decim) + SHIFT_W'(1);
    end

    phase_count = DEPTH_W'(meta_i.ensemble) - DEPTH_W'(1);
    if (meta_i.bmode) begin
      phase_count = phase_count << 1;
    end

    payload_count = meta_i.samples >> payload_shift;
    if (meta_i.compound) begin
      payload_count = payload_count + phase_count;
    end

    if (meta_i.bmode) begin
      payload_bits = (BITS_W'(payload_count) << BYTE_SHIFT) + BITS_W'(AXIS_W - 1);
    end else begin
      payload_bits = BITS_W'(payload_count) * BITS_W'(PAYLOAD_W) + BITS_W'(AXIS_W - 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q           <= '0;
      payload_count_q  <= '0;
      record_beats_q   <= '0;
      line_open_q      <= 1'b0;
      awaiting_first_q <= 1'b0;
      admitted_q       <= 1'b0;
    end else begin
      if (line_fire) begin
        meta_q           <= meta_i;
        payload_count_q  <= payload_count;
        record_beats_q   <= SPACE_W'(payload_bits >> BEAT_SHIFT) + SPACE_W'(RECORD_HDR + TRAILER);
        line_open_q      <= 1'b1;
        awaiting_first_q <= 1'b1;
        admitted_q       <= 1'b0;
      end else begin
        if (line_done_o) begin
          line_open_q <= 1'b0;
        end
        if (first_word) begin
          awaiting_first_q <= 1'b0;
          admitted_q       <= admit;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Payload stage
  // ---------------------------------------------------------------------------
  logic                               word_valid_q;
  logic [        SPC-1:0][BEAM_W-1:0] word_data_q;
  logic [BMODE_BYTES-1:0][BYTE_W-1:0] word_bytes_q;
  logic [    COUNT_W-1:0]             word_count_q;
  logic [            1:0]             pack_count;
  logic [            1:0][AXIS_W-1:0] pack_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= in_tag_i.valid && (admit || admitted_q);
    end
  end

  always_ff @(posedge clk_i) begin
    word_data_q  <= in_data_i;
    word_bytes_q <= in_byte_i;
    word_count_q <= in_count_i;
  end

  // ---------------------------------------------------------------------------
  // End of line
  // ---------------------------------------------------------------------------
  // The last word is merged one cycle after it arrives, the padded remainder and
  // the trailer are built in the next, and both are written one cycle later
  logic                 end_merge_q;
  logic                 end_flush_q;
  logic                 end_write_q;
  logic                 end_admitted_q;
  logic                 end_flush_admitted;
  logic                 tail_range_q;
  logic                 tail_sat_q;
  logic                 tail_pri_late_q;
  logic [MAX_RINGS-1:0] tail_overrange_q;
  logic [   AXIS_W-1:0] trailer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_merge_q      <= 1'b0;
      end_flush_q      <= 1'b0;
      end_write_q      <= 1'b0;
      end_admitted_q   <= 1'b0;
      tail_range_q     <= 1'b0;
      tail_sat_q       <= 1'b0;
      tail_pri_late_q  <= 1'b0;
      tail_overrange_q <= '0;
      line_done_o      <= 1'b0;
      line_dropped_o   <= 1'b0;
      line_flags_o     <= '0;
    end else begin
      end_merge_q    <= last_word;
      end_flush_q    <= end_merge_q;
      end_write_q    <= end_flush_q;
      line_done_o    <= end_write_q;
      line_dropped_o <= end_write_q && !end_admitted_q;
      if (last_word) begin
        end_admitted_q   <= admit || admitted_q;
        tail_range_q     <= in_range_i;
        tail_sat_q       <= in_sat_i;
        tail_pri_late_q  <= pri_late_i;
        tail_overrange_q <= MAX_RINGS'(line_overrange_i);
      end
      if (end_write_q) begin
        line_flags_o.overrange   <= tail_overrange_q;
        line_flags_o.delay_range <= tail_range_q;
        line_flags_o.saturation  <= tail_sat_q;
      end
    end
  end

  assign end_flush_admitted = end_flush_q && end_admitted_q;

  alb_payload_pack #(
      .SPC(SPC)
  ) u_payload_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .word_valid_i(word_valid_q),
      .byte_mode_i (meta_q.bmode),
      .word_data_i (word_data_q),
      .byte_data_i (word_bytes_q),
      .word_count_i(word_count_q),
      .flush_i     (end_flush_admitted),
      .beat_count_o(pack_count),
      .beat_data_o (pack_data)
  );

  // ---------------------------------------------------------------------------
  // Header and trailer beats
  // ---------------------------------------------------------------------------
  logic [AXIS_W-1:0] header_type;
  logic [AXIS_W-1:0] header_place;

  always_comb begin
    header_type = '0;
    header_type[3:0] = admit ? REC_LINE : REC_DROP;
    header_type[4] = meta_q.mode;
    header_type[5] = meta_q.doppler;
    header_type[6] = meta_q.sta;
    header_type[7] = meta_q.compound;
    header_type[8+:ZONES] = meta_q.zone_mask;
    header_type[12] = meta_q.reverse;
    header_type[BMODE_BIT] = meta_q.bmode;
    header_type[FIELD_W+:FIELD_W] = admit ? FIELD_W'(payload_count_q) : '0;
    header_type[HALF_W+:HALF_W] = meta_q.line_number;

    header_place = '0;
    header_place[HALF_W-1:0] = HALF_W'(meta_q.position);
    if (meta_q.sta) begin
      header_place[POS_W+:MAX_RINGS] = meta_q.sta_mask;
    end
    if (meta_q.compound) begin
      header_place[POS_W+:MAX_RINGS] = MAX_RINGS'(meta_q.ensemble);
    end
    header_place[HALF_W+:HALF_W] = meta_q.timestamp;

    trailer = '0;
    trailer[MAX_RINGS-1:0] = tail_overrange_q;
    trailer[MAX_RINGS] = tail_range_q;
    trailer[MAX_RINGS+1] = tail_sat_q;
    trailer[PRI_LATE_BIT] = tail_pri_late_q;
    trailer[CODED_LSB+:ZONES] = meta_q.coded_mask;
    trailer[PAIRED_LSB+:ZONES] = meta_q.paired_mask;
    trailer[INVERTED_LSB+:ZONES] = meta_q.inverted_mask;
    trailer[HALF_W+:HALF_W] = meta_q.line_number;
  end

  // ---------------------------------------------------------------------------
  // Write register
  // ---------------------------------------------------------------------------
  logic [1:0]             wr_count_q;
  logic [1:0][AXIS_W-1:0] wr_data_q;
  logic [1:0]             wr_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_count_q <= '0;
      wr_last_q  <= '0;
    end else if (first_word) begin
      wr_count_q <= 2'd2;
      wr_last_q  <= {!admit, 1'b0};
    end else if (end_flush_admitted) begin
      wr_count_q <= pack_count + 2'd1;
      wr_last_q  <= (pack_count != '0) ? 2'b10 : 2'b01;
    end else begin
      wr_count_q <= pack_count;
      wr_last_q  <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_word) begin
      wr_data_q <= {header_place, header_type};
    end else if (end_flush_admitted && pack_count == '0) begin
      wr_data_q <= {pack_data[1], trailer};
    end else if (end_flush_admitted) begin
      wr_data_q <= {trailer, pack_data[0]};
    end else begin
      wr_data_q <= pack_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Space accounting
  // ---------------------------------------------------------------------------
  // Beats in the output registers count as used until the consumer takes them.
  // The admission rule therefore sees exactly the 2,048 beats of the FIFO.
  logic               pop;
  logic [SPACE_W-1:0] level_q;
  logic [SPACE_W-1:0] pending_q;
  logic [SPACE_W-1:0] reserve;

  always_comb begin
    reserve = '0;
    if (admit) begin
      reserve = record_beats_q;
    end else if (first_word) begin
      reserve = DROP_BEATS;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q    <= SPACE_W'(FIFO_BEATS);
      level_q   <= '0;
      pending_q <= '0;
    end else begin
      free_q    <= free_q - reserve + SPACE_W'(pop);
      level_q   <= level_q + SPACE_W'(wr_count_q) - SPACE_W'(pop);
      pending_q <= pending_q + reserve - SPACE_W'(wr_count_q);
    end
  end

  assign credit_o = free_q >= DROP_BEATS;

  // ---------------------------------------------------------------------------
  // Output FIFO and stream
  // ---------------------------------------------------------------------------
  alb_out_fifo u_out_fifo (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_count_i     (wr_count_q),
      .wr_data_i      (wr_data_q),
      .wr_last_i      (wr_last_q),
      .pop_o          (pop),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tlast_o (m_axis_tlast_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(build_legal_a, build_ok(NUM_RINGS, SPC))
  `ALB_ASSERT_INIT(rings_fit_trailer_a, NUM_RINGS <= MAX_RINGS)
  `ALB_ASSERT_INIT(mask_fits_header_a, POS_W + MAX_RINGS == HALF_W)

  // One line_done_o closes every line that a line-first strobe opens
  `ALB_ASSERT(one_line_at_a_time_a, line_fire |-> !line_open_q)
  `ALB_ASSERT(later_fire_in_line_a, fire_i.valid && !fire_i.line_first |-> line_open_q)
  `ALB_ASSERT(done_closes_open_line_a, line_done_o |-> line_open_q)
  `ALB_ASSERT(words_inside_line_a, in_tag_i.valid |-> line_open_q && !line_fire)
  `ALB_ASSERT(first_word_flag_a, in_tag_i.valid |-> in_tag_i.first == awaiting_first_q)
  `ALB_ASSERT(
      last_word_ends_line_a,
      last_word && meta_q.mode == MODE_RF |-> (32'(in_tag_i.word) + 1) * SPC == 32'(meta_q.samples))
  `ALB_ASSERT(rf_word_count_a,
              in_tag_i.valid && meta_q.mode == MODE_RF |-> in_count_i == COUNT_W'(SPC))
  `ALB_ASSERT(
      iq_word_count_a,
      in_tag_i.valid && meta_q.mode == MODE_IQ && !meta_q.bmode |-> in_count_i != '0 && in_count_i <= COUNT_W'(SPC))

  // STA lines
  localparam logic [MAX_RINGS-1:0] BUILD_RINGS = MAX_RINGS'((1 << NUM_RINGS) - 1);

`ifndef SYNTHESIS
  logic sta_mask_legal;

  assign sta_mask_legal = meta_i.sta_mask != '0 && (meta_i.sta_mask & ~BUILD_RINGS) == '0;
`endif

  `ALB_ASSERT(sta_line_legal_a, line_fire && meta_i.sta |-> !meta_i.doppler && sta_mask_legal)
  `ALB_ASSERT(sta_firings_a,
              fire_i.valid |-> fire_i.sta == (fire_i.line_first ? meta_i.sta : meta_q.sta))

  `ALB_ASSERT(end_chain_quiet_a, first_word |-> !end_merge_q && !end_flush_q && pack_count == '0)

  // Doppler records
`ifndef SYNTHESIS
  logic        doppler_word;
  logic        doppler_decim;
  logic        tail_busy;
  logic [31:0] words_through;

  assign doppler_word  = in_tag_i.valid && meta_q.doppler;
  assign doppler_decim = meta_i.decim == DECIM_4 || meta_i.decim == DECIM_8;
  assign tail_busy     = end_merge_q || end_flush_q || end_write_q || line_done_o;
  assign words_through = (32'(in_tag_i.word) + 1) * 32'(in_count_i);
`endif

  `ALB_ASSERT(doppler_line_legal_a,
              line_fire && meta_i.doppler |-> meta_i.mode == MODE_IQ && doppler_decim)
  `ALB_ASSERT(doppler_word_count_a,
              doppler_word |-> in_count_i == COUNT_W'(2) || in_count_i == COUNT_W'(4))
  `ALB_ASSERT(doppler_last_word_a,
              doppler_word && in_tag_i.last |-> words_through == 32'(payload_count_q))
  `ALB_ASSERT(doppler_last_member_a, doppler_word |-> in_tag_i.last_member)
  `ALB_ASSERT(pri_late_ensemble_only_a,
              last_word && !meta_q.doppler && !meta_q.compound |-> !pri_late_i)
  `ALB_ASSERT(pri_late_held_a, tail_busy |-> $stable(pri_late_i))

  // Compound and B-mode records, counted in words or bytes
`ifndef SYNTHESIS
  logic        compound_word;
  logic        compound_decim;
  logic        bmode_word;
  logic        bmode_cells_done;
  logic [31:0] record_units_q;
  logic [31:0] record_units;

  assign compound_word    = in_tag_i.valid && meta_q.compound;
  assign compound_decim   = meta_i.decim == DECIM_4 || meta_i.decim == DECIM_8;
  assign bmode_word       = in_tag_i.valid && meta_q.bmode;
  assign bmode_cells_done = record_units_q >= 32'(meta_q.samples >> (int'(meta_q.decim) + 1));
  assign record_units     = record_units_q + 32'(in_count_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_units_q <= '0;
    end else if (line_fire) begin
      record_units_q <= '0;
    end else if (compound_word || bmode_word) begin
      record_units_q <= record_units;
    end
  end
`endif

  `ALB_ASSERT(units_within_record_a,
              compound_word || bmode_word |-> record_units <= 32'(payload_count_q))
  `ALB_ASSERT(
      units_end_record_a,
      (compound_word || bmode_word) && in_tag_i.last |-> record_units == 32'(payload_count_q))

  // Compound records, two words a cycle and one in the last cycle when M is even
  `ALB_ASSERT(
      compound_line_legal_a,
      line_fire && meta_i.compound |-> meta_i.mode == MODE_IQ && compound_decim && !meta_i.doppler && !meta_i.sta && meta_i.ensemble inside {[2 : MEMBERS_MAX]})
  `ALB_ASSERT(
      compound_word_count_a,
      compound_word && !meta_q.bmode |-> in_count_i == COUNT_W'(2) || (in_count_i == COUNT_W'(1) && in_tag_i.last))
  `ALB_ASSERT(compound_last_member_a, compound_word |-> in_tag_i.last_member)

  // B-mode records, a byte a pair and two a phase word
  `ALB_ASSERT(bmode_line_legal_a,
              line_fire && meta_i.bmode |-> meta_i.mode == MODE_IQ && !meta_i.doppler)
  `ALB_ASSERT(
      bmode_pair_count_a,
      bmode_word && !meta_q.compound |-> in_count_i != '0 && in_count_i <= COUNT_W'(SPC / 2))
  `ALB_ASSERT(bmode_cell_count_a,
              bmode_word && meta_q.compound && !bmode_cells_done |-> in_count_i == COUNT_W'(1))
  `ALB_ASSERT(
      bmode_phase_count_a,
      bmode_word && meta_q.compound && bmode_cells_done |-> in_count_i == COUNT_W'(4) || (in_count_i == COUNT_W'(2) && in_tag_i.last))

  // Level, promised beats and free space add up to the FIFO size
  `ALB_ASSERT(space_accounting_a, 32'(level_q) + 32'(pending_q) + 32'(free_q) == FIFO_BEATS)
  `ALB_ASSERT(drop_always_fits_a, first_word |-> free_q >= DROP_BEATS)
  `ALB_ASSERT(write_within_promise_a, SPACE_W'(wr_count_q) <= pending_q)
  `ALB_ASSERT(record_complete_at_done_a, line_done_o |-> pending_q == '0)
  `ALB_ASSERT(no_pop_when_empty_a, pop |-> level_q != '0)

  // Cover points
  `ALB_COVER(cov_fifo_full, level_q == SPACE_W'(FIFO_BEATS))
  `ALB_COVER(cov_fifo_no_credit, !credit_o)
  `ALB_COVER(cov_fifo_within_record, admit && free_q - record_beats_q < record_beats_q)
  `ALB_COVER(cov_admit_while_stalled, admit && m_axis_tvalid_o && !m_axis_tready_i)
  `ALB_COVER(cov_drop_while_stalled, first_word && !admit && m_axis_tvalid_o && !m_axis_tready_i)
  `ALB_COVER(cov_inverted_record, end_flush_admitted && meta_q.inverted_mask != '0)
  `ALB_COVER(cov_inverted_drop, first_word && !admit && meta_q.inverted_mask != '0)
  `ALB_COVER(cov_doppler_record, end_flush_admitted && meta_q.doppler)
  `ALB_COVER(cov_doppler_drop, first_word && !admit && meta_q.doppler)
  `ALB_COVER(cov_pri_late_trailer, end_flush_admitted && tail_pri_late_q)
  `ALB_COVER(cov_sta_record, end_flush_admitted && meta_q.sta)
  `ALB_COVER(cov_sta_drop, first_word && !admit && meta_q.sta)
  `ALB_COVER(cov_compound_record, end_flush_admitted && meta_q.compound)
  `ALB_COVER(cov_compound_drop, first_word && !admit && meta_q.compound)
  `ALB_COVER(cov_compound_pri_late, end_flush_admitted && meta_q.compound && tail_pri_late_q)
  `ALB_COVER(cov_compound_odd_end, compound_word && in_tag_i.last && in_count_i == COUNT_W'(1))
  `ALB_COVER(cov_bmode_record, end_flush_admitted && meta_q.bmode && !meta_q.compound)
  `ALB_COVER(cov_bmode_drop, first_word && !admit && meta_q.bmode)
  `ALB_COVER(cov_bmode_padded_beat, end_flush_admitted && meta_q.bmode && pack_count != '0)
  `ALB_COVER(cov_bmode_whole_beats, end_flush_admitted && meta_q.bmode && pack_count == '0)
  `ALB_COVER(cov_bmode_full_pairs,
             bmode_word && !meta_q.compound && in_count_i == COUNT_W'(SPC / 2))
  `ALB_COVER(cov_bmode_compound_record, end_flush_admitted && meta_q.bmode && meta_q.compound)
  `ALB_COVER(cov_bmode_compound_odd_end,
             bmode_word && meta_q.compound && in_tag_i.last && in_count_i == COUNT_W'(2))
  `ALB_COVER(cov_bmode_sta_record, end_flush_admitted && meta_q.bmode && meta_q.sta)

endmodule

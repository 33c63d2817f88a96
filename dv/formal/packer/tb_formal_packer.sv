// =============================================================================
// tb_formal_packer.sv : proof harness of the line packer
// =============================================================================

module tb_formal_packer
  import alb_pkg::*;
#(
    parameter  build_e BUILD       = BUILD_LARGE,
    parameter  int     MAX_SAMPLES = LINE_MAX,
    localparam int     NUM_RINGS   = rings_of(BUILD),
    localparam int     SPC         = spc_of(BUILD)
) (
    input logic                                      clk_i,
    input fire_t                                     fire_in,
    input line_meta_t                                meta_in,
    input logic                                      word_in,
    input logic        [            2:0]             count_in,
    input logic signed [        SPC-1:0][BEAM_W-1:0] data_in,
    input logic        [BMODE_BYTES-1:0][BYTE_W-1:0] byte_in,
    input logic                                      range_in,
    input logic                                      sat_in,
    input logic        [  NUM_RINGS-1:0]             overrange_in,
    input logic                                      pri_late_in,
    input logic                                      tready
);

  localparam int COUNT_W = 3;
  localparam logic [MAX_RINGS-1:0] BUILD_RINGS = MAX_RINGS'((1 << NUM_RINGS) - 1);
  localparam logic [MAX_RINGS-1:0] SPARSE_RINGS = MAX_RINGS'(5'b10100);

  typedef enum logic [1:0] {
    IDLE,
    LINE,
    TAIL
  } phase_e;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // ---------------------------------------------------------------------------
  // Line sequence
  // ---------------------------------------------------------------------------
  phase_e                    phase_q;
  line_meta_t                meta_q;
  logic        [DEPTH_W-1:0] total_q;
  logic        [DEPTH_W-1:0] cells_q;
  logic        [DEPTH_W-1:0] sent_q;
  logic        [ WORD_W-1:0] word_q;
  logic                      pri_late_q;
  fire_t                     fire;
  line_meta_t                meta;
  word_tag_t                 tag;
  logic        [COUNT_W-1:0] count;
  logic                      line_fire;
  logic                      credit;
  logic                      line_done;
  logic                      line_dropped;
  line_flags_t               line_flags;
  logic        [DEPTH_W-1:0] total;
  logic        [DEPTH_W-1:0] cells;
  logic        [DEPTH_W-1:0] cells_legal;
  logic        [DEPTH_W-1:0] gate_mask;
  logic        [COUNT_W-1:0] count_max;

  // N/D cells and 4C/G Doppler words, which the commit keeps to at most 512
  // cells and a whole number of gates
  assign cells       = meta_in.samples >> (3'(meta_in.decim) + 3'd1);
  assign cells_legal = DEPTH_W'(DOP_CELLS);
  assign gate_mask   = (DEPTH_W'(1) << meta_in.gate) - DEPTH_W'(1);

  always_comb begin
    total = meta_in.samples;
    if (meta_in.mode == MODE_IQ) begin
      total = cells << 1;
    end
    if (meta_in.doppler) begin
      total = (cells << 2) >> meta_in.gate;
    end
    if (meta_in.compound) begin
      total = (cells << 1) + DEPTH_W'(meta_in.ensemble) - DEPTH_W'(1);
    end
    if (meta_in.bmode) begin
      total = cells;
    end
    if (meta_in.bmode && meta_in.compound) begin
      total = cells + ((DEPTH_W'(meta_in.ensemble) - DEPTH_W'(1)) << 1);
    end
  end

  always_comb begin
    fire       = fire_in;
    fire.valid = fire_in.valid && (fire_in.line_first ? phase_q == IDLE : phase_q == LINE);
    line_fire  = fire.valid && fire.line_first;
    meta       = line_fire ? meta_in : meta_q;

    count      = (meta.mode == MODE_IQ && !meta.doppler) ? count_in : COUNT_W'(SPC);

    // I and Q of a cell, then two phase words a cycle, the last alone when M is even
    if (meta.compound) begin
      count = (total_q - sent_q == DEPTH_W'(1)) ? COUNT_W'(1) : COUNT_W'(2);
    end

    // On a B-mode line a byte a cell, then the two bytes of each phase word
    if (meta.bmode && meta.compound) begin
      count = (sent_q < cells_q) ? COUNT_W'(1) :
          (total_q - sent_q == DEPTH_W'(2)) ? COUNT_W'(2) : COUNT_W'(4);
    end

    count_max = COUNT_W'(SPC);
    if (meta.bmode) begin
      count_max = meta.compound ? COUNT_W'(BMODE_BYTES) : COUNT_W'(SPC / 2);
    end

    tag             = '0;
    tag.valid       = word_in && phase_q == LINE;
    tag.first       = word_q == '0;
    tag.last        = sent_q + DEPTH_W'(count) == total_q;
    tag.last_member = 1'b1;
    tag.word        = word_q;
  end

  // Rings of an STA line still to fire, and the lowest of them, which the
  // sequencer fires next
  logic [MAX_RINGS-1:0] sta_left_q;
  logic [MAX_RINGS-1:0] sta_left;
  logic [   RING_W-1:0] sta_next;
  logic [          3:0] sta_fired_q;

  logic [    ZONES-1:0] zone_below;
  logic                 one_zone;
  logic                 plain_zone;

  assign sta_left   = line_fire ? meta_in.sta_mask : sta_left_q;
  assign zone_below = meta_in.zone_mask - 1'b1;
  assign one_zone   = meta_in.zone_mask != '0 && (meta_in.zone_mask & zone_below) == '0;
  assign plain_zone = (meta_in.coded_mask | meta_in.paired_mask | meta_in.inverted_mask) == '0;

  always_comb begin
    sta_next = '0;
    for (int r = MAX_RINGS - 1; r >= 0; r--) begin
      if (sta_left[r]) begin
        sta_next = RING_W'(r);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sta_left_q  <= '0;
      sta_fired_q <= '0;
    end else if (fire.valid && fire.sta) begin
      sta_left_q  <= sta_left & ~(MAX_RINGS'(1) << fire.tx_ring);
      sta_fired_q <= line_fire ? 4'd1 : sta_fired_q + 1'b1;
    end else if (line_fire) begin
      sta_left_q  <= '0;
      sta_fired_q <= '0;
    end
  end

  // Legal line settings, credit at the fire and whole words
  always_comb begin
    if (line_fire) begin
      samples_legal_m :
      assume (meta_in.samples >= LINE_MIN && meta_in.samples <= MAX_SAMPLES &&
              meta_in.samples[3:0] == '0);
      decim_legal_m : assume (meta_in.mode == MODE_RF || meta_in.decim != DECIM_RSVD);
      doppler_legal_m :
      assume (!meta_in.doppler || (meta_in.mode == MODE_IQ && meta_in.decim != DECIM_2 &&
                                   cells <= cells_legal && (cells & gate_mask) == '0));
      credit_m : assume (credit);
      sta_legal_m :
      assume (!meta_in.sta || (!meta_in.doppler && meta_in.sta_mask != '0 &&
                               (meta_in.sta_mask & ~BUILD_RINGS) == '0));
      sta_zone_m : assume (!meta_in.sta || (one_zone && plain_zone));
      compound_legal_m :
      assume (!meta_in.compound || (meta_in.mode == MODE_IQ && meta_in.decim != DECIM_2 &&
                                    !meta_in.doppler && !meta_in.sta &&
                                    meta_in.ensemble >= ENSEMBLE_W'(2) &&
                                    meta_in.ensemble <= ENSEMBLE_W'(MEMBERS_MAX)));
      bmode_legal_m : assume (!meta_in.bmode || (meta_in.mode == MODE_IQ && !meta_in.doppler));
    end
    if (fire.valid) begin
      sta_firing_m : assume (fire.sta == meta.sta);
    end
    if (fire.valid && meta.sta) begin
      sta_order_m : assume (sta_left != '0 && fire.tx_ring == sta_next);
    end
    if (tag.valid && meta.sta) begin
      sta_fired_m : assume (sta_left_q == '0);
    end
    if (tag.valid) begin
      count_legal_m :
      assume (count != '0 && count <= count_max && sent_q + DEPTH_W'(count) <= total_q);
    end
    if (tag.valid && tag.last && !meta.doppler && !meta.compound) begin
      pri_late_doppler_m : assume (!pri_late_in);
    end
    if (phase_q == TAIL) begin
      pri_late_held_m : assume (pri_late_in == pri_late_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= IDLE;
      meta_q  <= '0;
      total_q <= '0;
      cells_q <= '0;
      sent_q  <= '0;
      word_q  <= '0;
    end else begin
      meta_q <= meta;
      if (line_fire) begin
        phase_q <= LINE;
        total_q <= total;
        cells_q <= cells;
        sent_q  <= '0;
        word_q  <= '0;
      end else if (tag.valid) begin
        sent_q <= sent_q + DEPTH_W'(count);
        word_q <= word_q + 1'b1;
        if (tag.last) begin
          phase_q <= TAIL;
        end
      end else if (phase_q == TAIL && line_done) begin
        phase_q <= IDLE;
      end
    end
  end

  // Firings of the current line, which are not limited here, those of them
  // with the invert flag, and the member strobes among them
  logic [3:0] firings_q;
  logic [3:0] inverted_q;
  logic [3:0] members_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      firings_q  <= '0;
      inverted_q <= '0;
      members_q  <= '0;
    end else if (line_fire) begin
      firings_q  <= 4'd1;
      inverted_q <= '0;
      members_q  <= '0;
    end else if (fire.valid && firings_q != '1) begin
      firings_q  <= firings_q + 1'b1;
      inverted_q <= inverted_q + 4'(fire.invert);
      members_q  <= members_q + 4'(fire.first);
    end
  end

  always_ff @(posedge clk_i) begin
    pri_late_q <= pri_late_in;
  end

  // ---------------------------------------------------------------------------
  // Design and properties
  // ---------------------------------------------------------------------------
  logic [AXIS_W-1:0] tdata;
  logic              tvalid;
  logic              tlast;

  alb_line_packer #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fire_i          (fire),
      .meta_i          (meta),
      .in_tag_i        (tag),
      .in_data_i       (data_in),
      .in_count_i      (count),
      .in_byte_i       (byte_in),
      .in_range_i      (range_in),
      .in_sat_i        (sat_in),
      .line_overrange_i(overrange_in),
      .pri_late_i      (pri_late_in),
      .m_axis_tdata_o  (tdata),
      .m_axis_tvalid_o (tvalid),
      .m_axis_tready_i (tready),
      .m_axis_tlast_o  (tlast),
      .credit_o        (credit),
      .line_done_o     (line_done),
      .line_dropped_o  (line_dropped),
      .line_flags_o    (line_flags)
  );

  tb_packer_props #(
      .SPC(SPC)
  ) u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fire_i        (fire),
      .meta_i        (meta),
      .in_tag_i      (tag),
      .pri_late_i    (pri_late_in),
      .line_done_o   (line_done),
      .line_dropped_o(line_dropped),
      .wr_count_q    (u_dut.wr_count_q),
      .wr_data_q     (u_dut.wr_data_q),
      .wr_last_q     (u_dut.wr_last_q),
      .pop           (u_dut.pop)
  );

  // ---------------------------------------------------------------------------
  // Internal invariants
  // ---------------------------------------------------------------------------
  space_accounting_f :
  assert property (@(posedge clk_i)
      !rst_ni ||
      32'(u_dut.level_q) + 32'(u_dut.pending_q) + 32'(u_dut.free_q) == 2 * FIFO_WORDS);
  write_within_promise_f :
  assert property (@(posedge clk_i) !rst_ni || u_dut.wr_count_q <= u_dut.pending_q);
  record_complete_at_done_f :
  assert property (@(posedge clk_i) !rst_ni || !line_done || u_dut.pending_q == '0);

  // ---------------------------------------------------------------------------
  // Induction lemmas
  // ---------------------------------------------------------------------------
  end_chain_l :
  assert property (@(posedge clk_i)
      !rst_ni || {u_dut.end_merge_q, u_dut.end_flush_q, u_dut.end_write_q, line_done} ==
      {u_props.last_hist_q[0], u_props.last_hist_q[1], u_props.last_hist_q[2],
       u_props.last_hist_q[3]});
  open_phase_l :
  assert property (@(posedge clk_i) !rst_ni || u_props.open_q == (phase_q != IDLE));
  tail_phase_l :
  assert property (@(posedge clk_i) !rst_ni || u_props.last_hist_q == '0 || phase_q == TAIL);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // A drop needs a full FIFO, which is far beyond the bounded depth
  line_record_c :
  cover property (@(posedge clk_i) rst_ni && line_done && !line_dropped);
  second_line_c :
  cover property (@(posedge clk_i) rst_ni && line_fire && u_props.rec_closed_q);
  paired_line_c :
  cover property (@(posedge clk_i)
      rst_ni && line_done && !line_dropped && firings_q == 4'd8 && meta_q.paired_mask == '1);
  inverted_line_c :
  cover property (@(posedge clk_i)
      rst_ni && line_done && !line_dropped && firings_q == 4'd8 && inverted_q == 4'd4 &&
      meta_q.inverted_mask == '1 && meta_q.coded_mask == '0);
  sta_line_c :
  cover property (@(posedge clk_i)
      rst_ni && line_done && !line_dropped && meta_q.sta && meta_q.sta_mask == BUILD_RINGS &&
      32'(sta_fired_q) == NUM_RINGS);
  sta_sparse_line_c :
  cover property (@(posedge clk_i)
      rst_ni && line_done && !line_dropped && meta_q.sta && meta_q.sta_mask == SPARSE_RINGS &&
      sta_fired_q == 4'd2);
  doppler_line_c :
  cover property (@(posedge clk_i)
      rst_ni && line_done && !line_dropped && meta_q.doppler && members_q == 4'd2 &&
      u_props.late_q);
  compound_line_c :
  cover property (@(posedge clk_i)
      rst_ni && line_done && !line_dropped && meta_q.compound && members_q == 4'd1 &&
      meta_q.ensemble == ENSEMBLE_W'(2) && u_props.late_q);
  compound_odd_c :
  cover property (@(posedge clk_i)
      rst_ni && line_done && !line_dropped && meta_q.compound && meta_q.ensemble == ENSEMBLE_W'(3));
  bmode_line_c :
  cover property (@(posedge clk_i)
      rst_ni && line_done && !line_dropped && meta_q.bmode && !meta_q.compound);
  bmode_compound_c :
  cover property (@(posedge clk_i)
      rst_ni && line_done && !line_dropped && meta_q.bmode && meta_q.compound &&
      meta_q.ensemble == ENSEMBLE_W'(2));
  bmode_sta_c :
  cover property (@(posedge clk_i)
      rst_ni && line_done && !line_dropped && meta_q.bmode && meta_q.sta);

endmodule

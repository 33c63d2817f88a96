// =============================================================================
// tb_packer_props.sv : line packer record properties
// =============================================================================

`include "alb_assert.svh"

module tb_packer_props
  import alb_pkg::*;
#(
    parameter int SPC = 4
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input fire_t                        fire_i,
    input line_meta_t                   meta_i,
    input word_tag_t                    in_tag_i,
    input logic                         pri_late_i,
    input logic                         line_done_o,
    input logic                         line_dropped_o,
    input logic       [1:0]             wr_count_q,
    input logic       [1:0][AXIS_W-1:0] wr_data_q,
    input logic       [1:0]             wr_last_q,
    input logic                         pop
);

  localparam int BEATS = 2 * FIFO_WORDS;
  localparam int LEVEL_W = $clog2(BEATS) + 1;
  localparam int FIELD_W = 16;
  localparam int TYPE_W = 4;
  localparam int TRAILER = 1;
  localparam int MODE_LSB = 4;
  localparam int STA_BIT = 6;
  localparam int COMPOUND_BIT = 7;
  localparam int BMODE_BIT = 13;
  localparam int MASK_LSB = POS_W;
  localparam int PRI_LATE_BIT = 10;
  localparam int MASKS_LSB = 16;
  localparam int MASKS_W = 3 * ZONES;

  typedef logic [LEVEL_W-1:0] beats_t;

  // 18-bit words, or bytes on a B-mode line
  function automatic beats_t line_beats(logic [DEPTH_W-1:0] count, logic bmode);
    int bits;
    bits = int'(count) * (bmode ? BYTE_W : PAYLOAD_W);
    return beats_t'(RECORD_HDR + (bits + AXIS_W - 1) / AXIS_W + TRAILER);
  endfunction

  // 2N/D payload words in IQ mode, with D = 2, 4 or 8 for codes 0, 1 and 2,
  // 4C/G in a Doppler line, with C = N/D cells and G = 1, 2, 4 or 8, and
  // 2C + M - 1 in a compound line. A B-mode line has C bytes, or C + 2 (M - 1)
  // on a compound line.
  function automatic logic [DEPTH_W-1:0] payload_words(line_meta_t meta);
    int cells;
    cells = int'(meta.samples) >> (int'(meta.decim) + 1);
    if (meta.bmode && meta.compound) return DEPTH_W'(cells + 2 * (int'(meta.ensemble) - 1));
    if (meta.bmode) return DEPTH_W'(cells);
    if (meta.mode == MODE_RF) return meta.samples;
    if (meta.doppler) return DEPTH_W'((4 * cells) >> meta.gate);
    if (meta.compound) return DEPTH_W'(2 * cells + int'(meta.ensemble) - 1);
    return DEPTH_W'(2 * cells);
  endfunction

  logic line_fire;
  logic last_word;

  assign line_fire = fire_i.valid && fire_i.line_first;
  assign last_word = in_tag_i.valid && in_tag_i.last;

  // ---------------------------------------------------------------------------
  // Line state
  // ---------------------------------------------------------------------------
  logic                           open_q;
  logic   [          DEPTH_W-1:0] words_q;
  beats_t                         line_beats_q;
  logic   [                  1:0] mode_q;
  logic   [          MASKS_W-1:0] masks_q;
  logic                           late_q;
  logic                           sta_q;
  logic                           compound_q;
  logic                           bmode_q;
  logic   [        MAX_RINGS-1:0] place_top_q;
  logic   [        MAX_RINGS-1:0] place_top;
  logic   [LINE_DONE_LATENCY-1:0] last_hist_q;

  // header beat 1 bits 31:24
  always_comb begin
    place_top = meta_i.sta ? meta_i.sta_mask : {MAX_RINGS{meta_i.position[POS_W-1]}};
    if (meta_i.compound) place_top = MAX_RINGS'(meta_i.ensemble);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      words_q      <= '0;
      line_beats_q <= '0;
      mode_q       <= '0;
      masks_q      <= '0;
      late_q       <= 1'b0;
      sta_q        <= 1'b0;
      compound_q   <= 1'b0;
      bmode_q      <= 1'b0;
      place_top_q  <= '0;
      last_hist_q  <= '0;
    end else begin
      last_hist_q <= {last_hist_q[LINE_DONE_LATENCY-2:0], last_word};
      if (line_fire) begin
        open_q       <= 1'b1;
        words_q      <= payload_words(meta_i);
        line_beats_q <= line_beats(payload_words(meta_i), meta_i.bmode);
        mode_q       <= {meta_i.doppler, meta_i.mode};
        masks_q      <= {meta_i.inverted_mask, meta_i.paired_mask, meta_i.coded_mask};
        sta_q        <= meta_i.sta;
        compound_q   <= meta_i.compound;
        bmode_q      <= meta_i.bmode;
        place_top_q  <= place_top;
      end else if (line_done_o) begin
        open_q <= 1'b0;
      end
      if (last_word) begin
        late_q <= pri_late_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Records written into the FIFO
  // ---------------------------------------------------------------------------
  // Up to two beats arrive in a cycle, slot 0 first
  beats_t              rec_beats_q;
  logic   [TYPE_W-1:0] rec_type_q;
  logic                rec_closed_q;
  logic                rec_drop_q;
  beats_t              beats;
  logic   [TYPE_W-1:0] rec_type;
  logic                closed;
  logic                drop;
  logic                frame_error;
  logic                header_error;
  logic                sta_error;
  logic                compound_error;
  logic                bmode_error;
  logic                trailer_error;
  logic                extra_record;

  always_comb begin
    beats          = rec_beats_q;
    rec_type       = rec_type_q;
    closed         = rec_closed_q;
    drop           = rec_drop_q;
    frame_error    = 1'b0;
    header_error   = 1'b0;
    sta_error      = 1'b0;
    compound_error = 1'b0;
    bmode_error    = 1'b0;
    trailer_error  = 1'b0;
    extra_record   = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      if (2'(slot) < wr_count_q) begin
        if (beats == '0) begin
          rec_type     = wr_data_q[slot][TYPE_W-1:0];
          extra_record = extra_record || closed || !open_q;
          header_error = header_error || wr_data_q[slot][MODE_LSB+:2] != mode_q;
          if (rec_type == REC_LINE) begin
            header_error = header_error || wr_data_q[slot][FIELD_W+:FIELD_W] != FIELD_W'(words_q);
          end else begin
            header_error = header_error || rec_type != REC_DROP ||
                wr_data_q[slot][FIELD_W+:FIELD_W] != '0;
          end
          sta_error = sta_error || wr_data_q[slot][STA_BIT] != sta_q;
          compound_error = compound_error || wr_data_q[slot][COMPOUND_BIT] != compound_q;
          bmode_error = bmode_error || wr_data_q[slot][BMODE_BIT] != bmode_q;
        end
        if (beats == beats_t'(1)) begin
          sta_error = sta_error || (!compound_q &&
              wr_data_q[slot][MASK_LSB+:MAX_RINGS] != place_top_q);
          compound_error = compound_error || (compound_q &&
              wr_data_q[slot][MASK_LSB+:MAX_RINGS] != place_top_q);
        end
        beats = beats + 1'b1;
        frame_error = frame_error || wr_last_q[slot] !=
            (beats == ((rec_type == REC_LINE) ? line_beats_q :
            beats_t'(RECORD_HDR)));
        // trailer bits 31:16, the masks and zeros above them, and the PRI-late bit
        if (wr_last_q[slot] && rec_type == REC_LINE) begin
          trailer_error = trailer_error || wr_data_q[slot][MASKS_LSB+:FIELD_W] != FIELD_W'(masks_q) ||
              wr_data_q[slot][PRI_LATE_BIT] != late_q;
        end
        if (wr_last_q[slot]) begin
          beats  = '0;
          closed = 1'b1;
          drop   = rec_type != REC_LINE;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_beats_q  <= '0;
      rec_type_q   <= '0;
      rec_closed_q <= 1'b0;
      rec_drop_q   <= 1'b0;
    end else begin
      rec_beats_q  <= beats;
      rec_type_q   <= rec_type;
      rec_closed_q <= closed && !line_fire;
      rec_drop_q   <= drop;
    end
  end

  // ---------------------------------------------------------------------------
  // FIFO room
  // ---------------------------------------------------------------------------
  beats_t level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      level_q <= level_q + beats_t'(wr_count_q) - beats_t'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  done_in_line_f :
  assert property (@(posedge clk_i) !rst_ni || !line_done_o || open_q);
  done_latency_f :
  assert property (@(posedge clk_i) !rst_ni || line_done_o == last_hist_q[LINE_DONE_LATENCY-1]);
  record_frame_f :
  assert property (@(posedge clk_i) !rst_ni || !frame_error);
  record_header_f :
  assert property (@(posedge clk_i) !rst_ni || !header_error);
  record_sta_f :
  assert property (@(posedge clk_i) !rst_ni || !sta_error);
  record_compound_f :
  assert property (@(posedge clk_i) !rst_ni || !compound_error);
  record_bmode_f :
  assert property (@(posedge clk_i) !rst_ni || !bmode_error);
  record_trailer_f :
  assert property (@(posedge clk_i) !rst_ni || !trailer_error);
  one_record_f :
  assert property (@(posedge clk_i) !rst_ni || !extra_record);
  record_at_done_f :
  assert property (@(posedge clk_i)
      !rst_ni || !line_done_o || (rec_closed_q && rec_beats_q == '0 && line_dropped_o == rec_drop_q));
  fifo_room_f :
  assert property (@(posedge clk_i) !rst_ni || 32'(level_q) + 32'(wr_count_q) <= BEATS);
`else
  `ALB_ASSERT(done_in_line_a, line_done_o |-> open_q)
  `ALB_ASSERT(done_latency_a, last_word |-> ##LINE_DONE_LATENCY line_done_o)
  `ALB_ASSERT(done_cause_a, line_done_o |-> $past(last_word, LINE_DONE_LATENCY))
  `ALB_ASSERT(record_frame_a, !frame_error)
  `ALB_ASSERT(record_header_a, !header_error)
  `ALB_ASSERT(record_sta_a, !sta_error)
  `ALB_ASSERT(record_compound_a, !compound_error)
  `ALB_ASSERT(record_bmode_a, !bmode_error)
  `ALB_ASSERT(record_trailer_a, !trailer_error)
  `ALB_ASSERT(one_record_a, !extra_record)
  `ALB_ASSERT(record_at_done_a,
              line_done_o |-> rec_closed_q && rec_beats_q == '0 && line_dropped_o == rec_drop_q)
  `ALB_ASSERT(fifo_room_a, 32'(level_q) + 32'(wr_count_q) <= BEATS)
`endif

endmodule

// =============================================================================
// alb_bmode.sv : B-mode detector of IQ lines
// =============================================================================

`include "alb_assert.svh"

module alb_bmode
  import alb_pkg::*;
  import alb_bmode_pkg::*;
#(
    parameter int NUM_RINGS = 8,
    parameter int SPC       = 4
) (
    input  logic                                      clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the B-mode, compound, decimation and size fields matter here, and
    // the mode and Doppler flags are read by the checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_cfg_t                                 line_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bmode_cfg_t                                bmode_cfg_i,
    input  word_tag_t                                 in_tag_i,
    input  logic signed [        SPC-1:0][BEAM_W-1:0] in_data_i,
    input  logic        [            2:0]             in_count_i,
    input  logic                                      in_range_i,
    input  logic                                      in_sat_i,
    output word_tag_t                                 out_tag_o,
    output logic signed [        SPC-1:0][BEAM_W-1:0] out_data_o,
    output logic        [            2:0]             out_count_o,
    output logic        [BMODE_BYTES-1:0][BYTE_W-1:0] out_byte_o,
    output logic                                      out_range_o,
    output logic                                      out_sat_o
);

  // verilog_format: off
  localparam int COUNT_W     = 3;
  localparam int LANES       = SPC / 2;
  localparam int PHASE_WORDS = 2;            // phase words a cycle at most
  localparam int ANGLE_LOW   = ANGLE_W / 2;
  // verilog_format: on

  typedef logic signed [SPC-1:0][BEAM_W-1:0] words_t;

  typedef struct packed {
    logic               compound;
    decim_e             decim;
    logic [DEPTH_W-1:0] samples;
  } line_fields_t;

  // ===========================================================================
  // Input register
  // ===========================================================================
  // The words, tag and line fields are registered before they are decoded, to
  // keep the paths from the ports short
  bmode_ctl_t   in_ctl;
  bmode_ctl_t   first_ctl_q;
  line_fields_t line_q;
  words_t       data_q      [BMODE_LATENCY-1];

  always_comb begin
    in_ctl.tag   = in_tag_i;
    in_ctl.count = in_count_i;
    in_ctl.range = in_range_i;
    in_ctl.sat   = in_sat_i;
    in_ctl.bmode = in_tag_i.valid && line_cfg_i.bmode;
    in_ctl.phase = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_ctl_q <= '0;
    end else begin
      first_ctl_q <= in_ctl;
    end
  end

  always_ff @(posedge clk_i) begin
    line_q.compound <= line_cfg_i.compound;
    line_q.decim    <= line_cfg_i.decim;
    line_q.samples  <= line_cfg_i.samples;
    data_q[0]       <= in_data_i;
    for (int s = 1; s < BMODE_LATENCY - 1; s++) begin
      data_q[s] <= data_q[s-1];
    end
  end

  // ===========================================================================
  // Pair index
  // ===========================================================================
  // A compound record turns to phase words after its C = N / D pairs
  logic [PAIR_W-1:0] pair_base;
  logic [PAIR_W-1:0] pair_next_q;
  logic [PAIR_W-1:0] cells;
  logic [PAIR_W-1:0] pairs;
  logic              phase;
  logic              pair_cycle;

  assign pair_base  = (first_ctl_q.tag.valid && first_ctl_q.tag.first) ? '0 : pair_next_q;
  assign cells      = PAIR_W'(line_q.samples >> (line_q.decim + 1));
  assign pairs      = PAIR_W'(first_ctl_q.count >> 1);
  assign phase      = first_ctl_q.bmode && line_q.compound && pair_base >= cells;
  assign pair_cycle = first_ctl_q.bmode && !phase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_next_q <= '0;
    end else if (pair_cycle) begin
      pair_next_q <= pair_base + pairs;
    end
  end

  // ===========================================================================
  // Slope and floor
  // ===========================================================================
  logic [BMODE_SLOPE_W-1:0] slope_q;
  logic [BMODE_FLOOR_W-1:0] floor_q;

  always_ff @(posedge clk_i) begin
    slope_q <= bmode_cfg_i.slope;
    floor_q <= bmode_cfg_i.floor_level;
  end

  // ===========================================================================
  // Detector lanes
  // ===========================================================================
  // Lane l takes words 2 l and 2 l + 1, which hold pair c + l
  logic [LANES-1:0]             lane_valid;
  logic [LANES-1:0][BYTE_W-1:0] lane_byte;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [K_W-1:0] depth;

    assign depth         = K_W'((pair_base + PAIR_W'(l)) << (line_q.decim + 1));
    assign lane_valid[l] = pair_cycle && pairs > PAIR_W'(l);

    alb_bmode_lane u_lane (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(lane_valid[l]),
        .i_i    (data_q[0][2*l]),
        .q_i    (data_q[0][2*l+1]),
        .depth_i(depth),
        .slope_i(slope_q),
        .floor_i(floor_q),
        .gain_i (bmode_cfg_i.gain),
        .byte_o (lane_byte[l])
    );
  end

  // ===========================================================================
  // Control pipeline
  // ===========================================================================
  bmode_ctl_t pair_ctl;
  bmode_ctl_t ctl_q   [LANE_STAGES];

  always_comb begin
    pair_ctl       = first_ctl_q;
    pair_ctl.phase = phase;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < LANE_STAGES; s++) begin
        ctl_q[s] <= '0;
      end
    end else begin
      ctl_q[0] <= pair_ctl;
      for (int s = 1; s < LANE_STAGES; s++) begin
        ctl_q[s] <= ctl_q[s-1];
      end
    end
  end

  // ===========================================================================
  // Output select
  // ===========================================================================
  // A pair gives one byte, a phase word two, low byte first. Bytes past the
  // count are zero.
  bmode_ctl_t                               last_ctl;
  words_t                                   last_data;
  bmode_ctl_t                               out_ctl;
  words_t                                   out_data;
  logic       [BMODE_BYTES-1:0][BYTE_W-1:0] out_bytes;
  logic       [    COUNT_W-1:0]             byte_count;

  assign last_ctl  = ctl_q[LANE_STAGES-1];
  assign last_data = data_q[BMODE_LATENCY-2];

  always_comb begin
    out_ctl    = last_ctl;
    out_data   = last_data;
    out_bytes  = '0;
    byte_count = '0;
    if (last_ctl.bmode) begin
      out_data = '0;
      if (last_ctl.phase) begin
        out_ctl.count = last_ctl.count << 1;
        for (int w = 0; w < PHASE_WORDS; w++) begin
          if (COUNT_W'(w) < last_ctl.count) begin
            out_bytes[2*w]   = last_data[w][ANGLE_LOW-1:0];
            out_bytes[2*w+1] = last_data[w][ANGLE_W-1:ANGLE_LOW];
          end
        end
      end else begin
        byte_count    = last_ctl.count >> 1;
        out_ctl.count = byte_count;
        for (int l = 0; l < LANES; l++) begin
          if (COUNT_W'(l) < byte_count) begin
            out_bytes[l] = lane_byte[l];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================
  bmode_ctl_t out_ctl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_ctl_q <= '0;
    end else begin
      out_ctl_q <= out_ctl;
    end
  end

  always_ff @(posedge clk_i) begin
    out_data_o <= out_data;
    out_byte_o <= out_bytes;
  end

  assign out_tag_o   = out_ctl_q.tag;
  assign out_count_o = out_ctl_q.count;
  assign out_range_o = out_ctl_q.range;
  assign out_sat_o   = out_ctl_q.sat;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ALB_ASSERT_INIT(build_legal_a, build_ok(NUM_RINGS, SPC))
  `ALB_ASSERT_INIT(lanes_a, 2 * LANES == SPC && LANES <= BMODE_BYTES)
  `ALB_ASSERT_INIT(phase_width_a, 2 * PHASE_WORDS <= BMODE_BYTES && PHASE_WORDS <= SPC)
  `ALB_ASSERT_INIT(stages_a, LANE_STAGES + 2 == BMODE_LATENCY)
  `ALB_ASSERT_INIT(count_fits_a, 2 * PHASE_WORDS < (1 << COUNT_W))

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Record tracking for the checks
  // ---------------------------------------------------------------------------
  typedef struct packed {
    word_tag_t          tag;
    logic [COUNT_W-1:0] count;
    logic               range;
    logic               sat;
    words_t             data;
    logic               bmode;
    logic               phase;
    logic [DEPTH_W-1:0] record_bytes;
  } seen_t;

  logic                in_bmode;
  logic  [ PAIR_W-1:0] in_cells;
  logic  [ PAIR_W-1:0] in_pairs;
  logic  [ PAIR_W-1:0] in_pair_base;
  logic  [ PAIR_W-1:0] in_pair_q;
  logic                in_phase;
  logic                in_pair_cycle;
  logic  [DEPTH_W-1:0] in_phase_words;
  logic  [DEPTH_W-1:0] in_phase_words_q;
  seen_t               in_seen;
  seen_t               seen_q           [BMODE_LATENCY];
  seen_t               seen;
  logic  [DEPTH_W-1:0] record_bytes;
  logic  [DEPTH_W-1:0] record_bytes_q;
  logic                detecting;

  assign in_bmode = in_tag_i.valid && line_cfg_i.bmode;
  assign in_cells = PAIR_W'(line_cfg_i.samples >> (line_cfg_i.decim + 1));
  assign in_pairs = PAIR_W'(in_count_i >> 1);
  assign in_pair_base = in_tag_i.first ? '0 : in_pair_q;
  assign in_phase = in_bmode && line_cfg_i.compound && in_pair_base == in_cells;
  assign in_pair_cycle = in_bmode && !in_phase;
  assign in_phase_words = (in_tag_i.first ? '0 : in_phase_words_q)
                        + (in_phase ? DEPTH_W'(in_count_i) : '0);

  always_comb begin
    in_seen.tag          = in_tag_i;
    in_seen.count        = in_count_i;
    in_seen.range        = in_range_i;
    in_seen.sat          = in_sat_i;
    in_seen.data         = in_data_i;
    in_seen.bmode        = in_bmode;
    in_seen.phase        = in_phase;
    in_seen.record_bytes = DEPTH_W'(in_cells) + DEPTH_W'(2) * in_phase_words;
  end

  assign seen         = seen_q[BMODE_LATENCY-1];
  assign record_bytes = (out_tag_o.first ? '0 : record_bytes_q) + DEPTH_W'(out_count_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pair_q        <= '0;
      in_phase_words_q <= '0;
      record_bytes_q   <= '0;
      for (int s = 0; s < BMODE_LATENCY; s++) begin
        seen_q[s] <= '0;
      end
    end else begin
      if (in_pair_cycle) begin
        in_pair_q <= in_pair_base + in_pairs;
      end
      if (in_bmode) begin
        in_phase_words_q <= in_phase_words;
      end
      if (seen.bmode) begin
        record_bytes_q <= record_bytes;
      end
      seen_q[0] <= in_seen;
      for (int s = 1; s < BMODE_LATENCY; s++) begin
        seen_q[s] <= seen_q[s-1];
      end
    end
  end

  always_comb begin
    detecting = first_ctl_q.bmode;
    for (int s = 0; s < LANE_STAGES; s++) begin
      detecting = detecting || (ctl_q[s].bmode && !ctl_q[s].phase);
    end
  end

  // timing of every word
  `ALB_ASSERT(tag_latency_a,
              out_tag_o == seen.tag && out_range_o == seen.range && out_sat_o == seen.sat)

  // B-mode lines and their input words
  `ALB_ASSERT(line_iq_a, in_bmode |-> line_cfg_i.mode == MODE_IQ && !line_cfg_i.doppler)
  `ALB_ASSERT(pair_count_a,
              in_pair_cycle |-> !in_count_i[0] && in_count_i != '0 && in_count_i <= COUNT_W'(SPC))
  `ALB_ASSERT(compound_pair_a, in_pair_cycle && line_cfg_i.compound |-> in_count_i == COUNT_W'(2))
  `ALB_ASSERT(pairs_in_line_a, in_pair_cycle |-> 32'(in_pair_base) + 32'(in_pairs) <= 32'(in_cells))
  `ALB_ASSERT(phase_count_a, in_phase |-> in_count_i == COUNT_W'(1) || in_count_i == COUNT_W'(2))
  `ALB_ASSERT(
      phase_high_zero_a,
      in_phase |-> in_data_i[0][BEAM_W-1:ANGLE_W] == '0 && (in_count_i == COUNT_W'(1) || in_data_i[1][BEAM_W-1:ANGLE_W] == '0))
  `ALB_ASSERT(
      record_pairs_a,
      in_bmode && in_tag_i.last && !line_cfg_i.compound |-> 32'(in_pair_base) + 32'(in_pairs) == 32'(in_cells))
  `ALB_ASSERT(
      record_phases_a,
      in_bmode && in_tag_i.last && line_cfg_i.compound |-> in_phase && 32'(in_phase_words) <= MEMBERS_MAX - 1)

  // bytes out
  `ALB_ASSERT(pair_bytes_a, seen.bmode && !seen.phase |-> out_count_o == seen.count >> 1)
  `ALB_ASSERT(
      phase_bytes_a,
      seen.phase |-> out_count_o == seen.count << 1 && out_byte_o[0] == seen.data[0][ANGLE_LOW-1:0] && out_byte_o[1] == seen.data[0][ANGLE_W-1:ANGLE_LOW])
  `ALB_ASSERT(record_bytes_a, seen.bmode && seen.tag.last |-> record_bytes == seen.record_bytes)
  `ALB_ASSERT(bmode_data_a, seen.bmode |-> out_data_o == '0)
  `ALB_ASSERT(
      plain_line_a,
      seen.tag.valid && !seen.bmode |-> out_byte_o == '0 && out_count_o == seen.count && out_data_o == seen.data)

  // The lanes read the configuration at the stage that needs it. A commit
  // waits for line done, which follows the last byte, so it never changes
  // while a pair is in the lanes.
  `ALB_ASSERT(cfg_steady_a, detecting |-> $stable(bmode_cfg_i))
`endif

  // Cover points
  logic out_phase;

  assign out_phase = out_tag_o.valid && out_ctl_q.bmode && out_ctl_q.phase;

  if (LANES > 1) begin : g_cover_lanes
    `ALB_COVER(cov_second_lane, lane_valid[LANES-1])
  end

  `ALB_COVER(cov_phase_bytes, out_phase)
  `ALB_COVER(cov_phase_single, out_phase && out_count_o == COUNT_W'(2))
  `ALB_COVER(cov_decim_2, lane_valid[0] && line_q.decim == DECIM_2)
  `ALB_COVER(cov_decim_4, lane_valid[0] && line_q.decim == DECIM_4)
  `ALB_COVER(cov_decim_8, lane_valid[0] && line_q.decim == DECIM_8)

endmodule

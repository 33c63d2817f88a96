// =============================================================================
// alb_apod_sum.sv : ring apodization, adder tree and beam rounding
// =============================================================================

`include "alb_assert.svh"

module alb_apod_sum
  import alb_pkg::*;
#(
    parameter int NUM_RINGS = 8,
    parameter int SPC       = 4
) (
    input  logic                                               clk_i,
    // The assertion macros read rst_ni in disable iff, which is no synchronous flop use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the STA fields of the descriptor are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  fire_t                                              fire_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the ramp fields of the ring entries are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ring_cfg_t   [NUM_RINGS-1:0]                        ring_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_tag_t                                          fir_tag_i,
    input  logic signed [NUM_RINGS-1:0][   SPC-1:0][FIR_W-1:0] fir_data_i,
    input  logic        [NUM_RINGS-1:0][   SPC-1:0]            fir_clamp_i,
    input  logic                                               fir_sat_i,
    output word_tag_t                                          beam_tag_o,
    output logic signed [      SPC-1:0][BEAM_W-1:0]            beam_data_o,
    output logic                                               beam_range_o,
    output logic                                               beam_sat_o
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int STAGES      = 6;
  localparam int TREE_LEAVES = 1 << GUARD_BITS;
  localparam int LOW_W       = WEIGHT_W / 2;
  localparam int HIGH_W      = WEIGHT_W - LOW_W;
  localparam int PART_W      = FIR_W + HIGH_W + 1;
  localparam int PAIR_W      = PART_W + 2;
  localparam int HALF_W      = PART_W + 3;
  localparam int PROD_W      = FIR_W + WEIGHT_W;
  localparam int SUM_W       = PROD_W + GUARD_BITS;
  localparam int SHIFTED_W   = SUM_W - SUM_SHIFT;

  localparam logic signed [    SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (SUM_SHIFT - 1);
  localparam logic signed [SHIFTED_W-1:0] BEAM_HIGH  = SHIFTED_W'((1 << (BEAM_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] BEAM_LOW   = -SHIFTED_W'(1 << (BEAM_W - 1));
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Tag and flag pipeline
  // ---------------------------------------------------------------------------
  word_tag_t tag_q    [STAGES];
  logic      fir_sat_q[STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < STAGES; s++) begin
        tag_q[s]     <= '0;
        fir_sat_q[s] <= 1'b0;
      end
    end else begin
      tag_q[0]     <= fir_tag_i;
      fir_sat_q[0] <= fir_sat_i;
      for (int s = 1; s < STAGES; s++) begin
        tag_q[s]     <= tag_q[s-1];
        fir_sat_q[s] <= fir_sat_q[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Firing descriptor
  // ---------------------------------------------------------------------------
  logic              sta_q;
  logic [RING_W-1:0] tx_ring_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sta_q     <= 1'b0;
      tx_ring_q <= '0;
    end else if (fire_i.valid) begin
      sta_q     <= fire_i.sta;
      tx_ring_q <= fire_i.tx_ring;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 1 and 2: weights, samples delayed alongside
  // ---------------------------------------------------------------------------
  logic        [NUM_RINGS-1:0][SPC-1:0][WEIGHT_W-1:0] weight;
  logic signed [NUM_RINGS-1:0][SPC-1:0][   FIR_W-1:0] data1_q;
  logic signed [NUM_RINGS-1:0][SPC-1:0][   FIR_W-1:0] data2_q;
  logic        [NUM_RINGS-1:0][SPC-1:0]               clamp1_q;
  logic        [NUM_RINGS-1:0][SPC-1:0]               clamp2_q;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    for (genvar l = 0; l < SPC; l++) begin : g_lane
      alb_apod_weight #(
          .SPC (SPC),
          .LANE(l)
      ) u_weight (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .valid_i     (fir_tag_i.valid),
          .word_i      (fir_tag_i.word),
          .join_depth_i(ring_cfg_i[r].join_depth),
          .ramp_len_i  (ring_cfg_i[r].ramp_len),
          .ramp_inc_i  (ring_cfg_i[r].ramp_inc),
          .weight_o    (weight[r][l])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    data1_q  <= fir_data_i;
    data2_q  <= data1_q;
    clamp1_q <= fir_clamp_i;
    clamp2_q <= clamp1_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: partial products and range flag
  // ---------------------------------------------------------------------------
  logic [NUM_RINGS-1:0][SPC-1:0] weighted;
  logic [      SPC-1:0]          tx_weighted;

  // An STA clamp counts only where the transmitting ring weighs the sample too
  always_comb begin
    tx_weighted = '1;
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int l = 0; l < SPC; l++) begin
        weighted[r][l] = weight[r][l] != '0;
      end
      if (sta_q && tx_ring_q == RING_W'(r)) begin
        tx_weighted = weighted[r];
      end
    end
  end

  // The 16x17 multiply is split over the weight halves to meet the slow
  // corner. Each half has its own adder tree, and the halves meet in stage 5.
  localparam int RANGE_STAGES = STAGES - 2;

  logic signed [  HIGH_W:0] weight_high[         SPC] [NUM_RINGS];
  logic signed [   LOW_W:0] weight_low [         SPC] [NUM_RINGS];
  logic signed [PART_W-1:0] high_q     [         SPC] [NUM_RINGS];
  logic signed [PART_W-1:0] low_q      [         SPC] [NUM_RINGS];
  logic                     range_d;
  logic                     range_q    [RANGE_STAGES];

  always_comb begin
    range_d = 1'b0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int l = 0; l < SPC; l++) begin
        range_d |= clamp2_q[r][l] && weighted[r][l] && tx_weighted[l];
        weight_high[l][r] = {1'b0, weight[r][l][WEIGHT_W-1:LOW_W]};
        weight_low[l][r]  = {1'b0, weight[r][l][LOW_W-1:0]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < SPC; l++) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        high_q[l][r] <= PART_W'($signed(data2_q[r][l]) * weight_high[l][r]);
        low_q[l][r]  <= PART_W'($signed(data2_q[r][l]) * weight_low[l][r]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    range_q[0] <= range_d;
    for (int s = 1; s < RANGE_STAGES; s++) begin
      range_q[s] <= range_q[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: first two tree levels
  // ---------------------------------------------------------------------------
  logic signed [PART_W-1:0] high_leaf  [SPC][TREE_LEAVES];
  logic signed [PART_W-1:0] low_leaf   [SPC][TREE_LEAVES];
  logic signed [PAIR_W-1:0] high_pair_q[SPC][TREE_LEAVES/4];
  logic signed [PAIR_W-1:0] low_pair_q [SPC][TREE_LEAVES/4];

  always_comb begin
    for (int l = 0; l < SPC; l++) begin
      for (int r = 0; r < TREE_LEAVES; r++) begin
        high_leaf[l][r] = '0;
        low_leaf[l][r]  = '0;
      end
      for (int r = 0; r < NUM_RINGS; r++) begin
        high_leaf[l][r] = high_q[l][r];
        low_leaf[l][r]  = low_q[l][r];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < SPC; l++) begin
      for (int i = 0; i < TREE_LEAVES / 4; i++) begin
        high_pair_q[l][i] <= (PAIR_W'(high_leaf[l][4*i]) + PAIR_W'(high_leaf[l][4*i+1]))
                           + (PAIR_W'(high_leaf[l][4*i+2]) + PAIR_W'(high_leaf[l][4*i+3]));
        low_pair_q[l][i]  <= (PAIR_W'(low_leaf[l][4*i]) + PAIR_W'(low_leaf[l][4*i+1]))
                           + (PAIR_W'(low_leaf[l][4*i+2]) + PAIR_W'(low_leaf[l][4*i+3]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: last tree level and recombined halves
  // ---------------------------------------------------------------------------
  logic signed [HALF_W-1:0] high_sum[SPC];
  logic signed [HALF_W-1:0] low_sum [SPC];
  logic signed [ SUM_W-1:0] total_q [SPC];

  always_comb begin
    for (int l = 0; l < SPC; l++) begin
      high_sum[l] = HALF_W'(high_pair_q[l][0]) + HALF_W'(high_pair_q[l][1]);
      low_sum[l]  = HALF_W'(low_pair_q[l][0]) + HALF_W'(low_pair_q[l][1]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < SPC; l++) begin
      total_q[l] <= (SUM_W'(high_sum[l]) <<< LOW_W) + SUM_W'(low_sum[l]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: rounding and saturation
  // ---------------------------------------------------------------------------
  // Eight rings at full scale reach BEAM_LOW at most, so the sum cannot
  // saturate in either build. The limits stay as part of the rounding rule.
  logic signed [    SUM_W-1:0]             rounded   [SPC];
  logic signed [SHIFTED_W-1:0]             shifted   [SPC];
  logic signed [      SPC-1:0][BEAM_W-1:0] beam_d;
  logic        [      SPC-1:0]             sum_sat_d;
  logic        [      SPC-1:0]             sum_sat_q;

  always_comb begin
    for (int l = 0; l < SPC; l++) begin
      rounded[l]   = total_q[l] + ROUND_HALF;
      shifted[l]   = SHIFTED_W'(rounded[l] >>> SUM_SHIFT);
      sum_sat_d[l] = 1'b1;
      if (shifted[l] > BEAM_HIGH) begin
        beam_d[l] = BEAM_HIGH[BEAM_W-1:0];
      end else if (shifted[l] < BEAM_LOW) begin
        beam_d[l] = BEAM_LOW[BEAM_W-1:0];
      end else begin
        beam_d[l]    = shifted[l][BEAM_W-1:0];
        sum_sat_d[l] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    beam_data_o <= beam_d;
    sum_sat_q   <= sum_sat_d;
  end

  assign beam_tag_o   = tag_q[STAGES-1];
  assign beam_range_o = beam_tag_o.valid && range_q[RANGE_STAGES-1];
  assign beam_sat_o   = beam_tag_o.valid && (fir_sat_q[STAGES-1] || (|sum_sat_q));

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic weights_ok;

  always_comb begin
    weights_ok = 1'b1;
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int l = 0; l < SPC; l++) begin
        if (weight[r][l] > WEIGHT_W'(WEIGHT_ONE)) begin
          weights_ok = 1'b0;
        end
      end
    end
  end

  `ALB_ASSERT_INIT(build_a, build_ok(NUM_RINGS, SPC))
  `ALB_ASSERT_INIT(latency_a, STAGES == APOD_LATENCY)
  `ALB_ASSERT_INIT(tree_a, (TREE_LEAVES == 8) && (NUM_RINGS <= TREE_LEAVES))
  `ALB_ASSERT(weight_range_a, tag_q[1].valid |-> weights_ok)
  `ALB_ASSERT(first_word_a, fir_tag_i.valid && fir_tag_i.first |-> fir_tag_i.word == '0)
  `ALB_ASSERT(sample_in_beam_a, fir_tag_i.valid |-> int'(fir_tag_i.word) * SPC + SPC - 1 < BEAM_MAX)
  `ALB_ASSERT(word_per_clock_a, fir_tag_i.valid && !fir_tag_i.first |-> $past(fir_tag_i.valid)
                                && (fir_tag_i.word == $past(fir_tag_i.word) + 1'b1))
`ifndef SYNTHESIS
  // A reset empties the pipeline, so words taken in before it never come out
  logic [APOD_LATENCY-1:0] settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[APOD_LATENCY-2:0], 1'b1};
    end
  end
`endif

  // An unknown history before the first clocks counts as no word.
  `ALB_ASSERT(tag_latency_a, &settled_q |-> beam_tag_o.valid == ($past
                             (fir_tag_i.valid, APOD_LATENCY) === 1'b1))
  `ALB_ASSERT(tag_match_a, beam_tag_o.valid |-> beam_tag_o == $past(fir_tag_i, APOD_LATENCY))

  // The descriptor is latched at the strobe, so no word of the previous
  // firing may still be in the pipeline then
  logic pipe_busy;

  always_comb begin
    pipe_busy = fir_tag_i.valid;
    for (int s = 0; s < STAGES; s++) begin
      pipe_busy |= tag_q[s].valid;
    end
  end

  `ALB_ASSERT(fire_when_idle_a, fire_i.valid |-> !pipe_busy)
  `ALB_ASSERT(tx_ring_in_build_a, fire_i.valid && fire_i.sta |-> int'(fire_i.tx_ring) < NUM_RINGS)
  `ALB_ASSERT(tx_ring_zero_a, fire_i.valid && !fire_i.sta |-> fire_i.tx_ring == '0)

  // Cover points
`ifndef SYNTHESIS
  // A ring joins in the lane of its first non-zero weight, lane 0 judged
  // against the top lane of the word before it
  logic [      SPC-1:0] ring_joined;
  logic [NUM_RINGS-1:0] top_weight_zero_q;

  always_comb begin
    ring_joined = '0;
    if (tag_q[1].valid) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (!tag_q[1].first && top_weight_zero_q[r] && weight[r][0] != '0) begin
          ring_joined[0] = 1'b1;
        end
        for (int l = 1; l < SPC; l++) begin
          if (weight[r][l-1] == '0 && weight[r][l] != '0) begin
            ring_joined[l] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_weight_zero_q <= '0;
    end else if (tag_q[1].valid) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        top_weight_zero_q[r] <= weight[r][SPC-1] == '0;
      end
    end
  end

  // Weights in the look-ahead of a coded firing
  logic weight_past_line;
  logic full_past_line;
  logic ramp_past_line;

  assign weight_past_line = tag_q[1].valid && int'(tag_q[1].word) * SPC >= LINE_MAX;

  always_comb begin
    full_past_line = 1'b0;
    ramp_past_line = 1'b0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int l = 0; l < SPC; l++) begin
        full_past_line |= weight_past_line && weight[r][l] == WEIGHT_W'(WEIGHT_ONE);
        ramp_past_line |= weight_past_line && weight[r][l] != '0
                          && weight[r][l] != WEIGHT_W'(WEIGHT_ONE);
      end
    end
  end

  // Clamped lane with a receive weight but no transmit weight
  logic sta_clamp_unweighted;

  always_comb begin
    sta_clamp_unweighted = 1'b0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      sta_clamp_unweighted |= |(clamp2_q[r] & weighted[r] & ~tx_weighted);
    end
  end
`endif

  `ALB_COVER(cov_ring_join_lane0, ring_joined[0])
  `ALB_COVER(cov_ring_join_lane1, ring_joined[1])
  if (SPC > 2) begin : g_wide_cover
    `ALB_COVER(cov_ring_join_lane2, ring_joined[2])
    `ALB_COVER(cov_ring_join_lane3, ring_joined[3])
  end
  `ALB_COVER(cov_full_weight_past_line, full_past_line)
  `ALB_COVER(cov_ramp_weight_past_line, ramp_past_line)
  `ALB_COVER(cov_range_past_line, beam_range_o && int'(beam_tag_o.word) * SPC >= LINE_MAX)
  `ALB_COVER(cov_sta_range, tag_q[1].valid && sta_q && range_d)
  `ALB_COVER(cov_sta_clamp_unweighted, tag_q[1].valid && sta_q && sta_clamp_unweighted)

endmodule

// =============================================================================
// alb_iq_mixer.sv : NCO and complex mixer of the IQ path
// =============================================================================

`include "alb_assert.svh"

module alb_iq_mixer
  import alb_pkg::*;
#(
    parameter int SPC = 4
) (
    input  logic                                clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        [NCO_W-1:0]             nco_i,
    input  word_tag_t                           tag_i,
    input  logic signed [  SPC-1:0][BEAM_W-1:0] data_i,
    output word_tag_t                           tag_o,
    output logic signed [  SPC-1:0][BEAM_W-1:0] i_o,
    output logic signed [  SPC-1:0][BEAM_W-1:0] q_o
);

  // verilog_format: off
  localparam int STAGES      = 6;
  localparam int TABLE_W     = 10;
  localparam int QUADRANT_W  = 8;
  localparam int ADDR_W      = QUADRANT_W + 1;
  localparam int SINE_W      = 16;
  localparam int MAGNITUDE_W = SINE_W - 1;
  localparam int SIGNED_W    = BEAM_W + 1;
  localparam int PRODUCT_W   = SIGNED_W + SINE_W;
  localparam int LOW_W       = 8;
  localparam int HIGH_W      = MAGNITUDE_W - LOW_W;
  localparam int LOW_PROD_W  = SIGNED_W + LOW_W + 1;
  localparam int HIGH_PROD_W = SIGNED_W + HIGH_W + 1;
  localparam int MIX_SHIFT   = 15;
  localparam int SPC_SHIFT   = $clog2(SPC);
  localparam int QUARTER     = alb_iq_table_pkg::QUARTER;
  // verilog_format: on

  typedef logic [NCO_W-1:0] phase_t;
  typedef logic signed [BEAM_W-1:0] sample_t;
  typedef logic signed [SIGNED_W-1:0] signed_t;
  typedef logic signed [SINE_W-1:0] sine_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [LOW_PROD_W-1:0] low_product_t;
  typedef logic signed [HIGH_PROD_W-1:0] high_product_t;

  // ===========================================================================
  // Phase of each lane
  // ===========================================================================
  phase_t           base_q;
  phase_t           base;
  phase_t [SPC-1:0] lane_phase;

  assign base = tag_i.first ? '0 : base_q;

  always_comb begin
    for (int lane = 0; lane < SPC; lane++) begin
      lane_phase[lane] = base + phase_t'(nco_i * phase_t'(lane));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
    end else if (tag_i.valid) begin
      base_q <= base + phase_t'(nco_i << SPC_SHIFT);
    end
  end

  // ===========================================================================
  // Tag and sample pipeline
  // ===========================================================================
  word_tag_t [STAGES-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[STAGES-2:0], tag_i};
    end
  end

  assign tag_o = tag_q[STAGES-1];

  sample_t [SPC-1:0] x1_q;
  sample_t [SPC-1:0] x2_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < SPC; lane++) begin
      x1_q[lane] <= $signed(data_i[lane]);
    end
    x2_q <= x1_q;
  end

  // ===========================================================================
  // Table addresses
  // ===========================================================================
  logic [SPC-1:0][TABLE_W-1:0] u_q;
  logic [SPC-1:0][ ADDR_W-1:0] cos_addr_q;
  logic [SPC-1:0][ ADDR_W-1:0] sin_addr_q;
  logic [SPC-1:0]              cos_neg_q;
  logic [SPC-1:0]              sin_neg_q;
  logic [SPC-1:0][TABLE_W-1:0] cos_u;

  function automatic logic [ADDR_W-1:0] quarter_addr(logic [TABLE_W-1:0] u);
    logic [QUADRANT_W-1:0] offset;
    offset = u[QUADRANT_W-1:0];
    return u[QUADRANT_W] ? ADDR_W'(QUARTER) - ADDR_W'(offset) : ADDR_W'(offset);
  endfunction

  always_comb begin
    for (int lane = 0; lane < SPC; lane++) begin
      cos_u[lane] = u_q[lane] + TABLE_W'(QUARTER);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < SPC; lane++) begin
      u_q[lane]        <= lane_phase[lane][NCO_W-1-:TABLE_W];
      cos_addr_q[lane] <= quarter_addr(cos_u[lane]);
      sin_addr_q[lane] <= quarter_addr(u_q[lane]);
      cos_neg_q[lane]  <= cos_u[lane][TABLE_W-1];
      sin_neg_q[lane]  <= u_q[lane][TABLE_W-1];
    end
  end

  // ===========================================================================
  // Quarter-wave lookup
  // ===========================================================================
  // The table holds magnitudes, and the sign of each quadrant is applied to
  // the sample in parallel with the read. Q takes -sin.
  typedef logic [MAGNITUDE_W-1:0] magnitudes_t[QUARTER];

  function automatic magnitudes_t quarter_table();
    magnitudes_t entries;
    for (int u = 0; u < QUARTER; u++) begin
      entries[u] = MAGNITUDE_W'(alb_iq_table_pkg::QUARTER_SINE[u]);
    end
    return entries;
  endfunction

  localparam magnitudes_t MAGNITUDE = quarter_table();
  localparam logic [MAGNITUDE_W-1:0] PEAK = MAGNITUDE_W'(alb_iq_table_pkg::QUARTER_SINE[QUARTER]);

  // Address QUARTER is the only one with the top bit set
  function automatic logic [MAGNITUDE_W-1:0] quarter_sine(logic [ADDR_W-1:0] addr);
    return addr[QUADRANT_W] ? PEAK : MAGNITUDE[addr[QUADRANT_W-1:0]];
  endfunction

  logic    [SPC-1:0][MAGNITUDE_W-1:0] cos_q;
  logic    [SPC-1:0][MAGNITUDE_W-1:0] sin_q;
  signed_t [SPC-1:0]                  x_cos_q;
  signed_t [SPC-1:0]                  x_sin_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < SPC; lane++) begin
      cos_q[lane]   <= quarter_sine(cos_addr_q[lane]);
      sin_q[lane]   <= quarter_sine(sin_addr_q[lane]);
      x_cos_q[lane] <= cos_neg_q[lane] ? -signed_t'(x2_q[lane]) : signed_t'(x2_q[lane]);
      x_sin_q[lane] <= sin_neg_q[lane] ? signed_t'(x2_q[lane]) : -signed_t'(x2_q[lane]);
    end
  end

  // ===========================================================================
  // Partial products
  // ===========================================================================
  // Each magnitude is multiplied in a low and a high part, which the next
  // stage sums, because the whole multiply misses timing at the slow corner
  low_product_t  [SPC-1:0] i_low_q;
  low_product_t  [SPC-1:0] q_low_q;
  high_product_t [SPC-1:0] i_high_q;
  high_product_t [SPC-1:0] q_high_q;

  function automatic low_product_t low_product(signed_t x, logic [LOW_W-1:0] part);
    return low_product_t'(x) * low_product_t'({1'b0, part});
  endfunction

  function automatic high_product_t high_product(signed_t x, logic [HIGH_W-1:0] part);
    return high_product_t'(x) * high_product_t'({1'b0, part});
  endfunction

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < SPC; lane++) begin
      i_low_q[lane]  <= low_product(x_cos_q[lane], cos_q[lane][LOW_W-1:0]);
      q_low_q[lane]  <= low_product(x_sin_q[lane], sin_q[lane][LOW_W-1:0]);
      i_high_q[lane] <= high_product(x_cos_q[lane], cos_q[lane][MAGNITUDE_W-1:LOW_W]);
      q_high_q[lane] <= high_product(x_sin_q[lane], sin_q[lane][MAGNITUDE_W-1:LOW_W]);
    end
  end

  // ===========================================================================
  // Products and rounding
  // ===========================================================================
  product_t [SPC-1:0] i_product_q;
  product_t [SPC-1:0] q_product_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < SPC; lane++) begin
      i_product_q[lane] <= (product_t'(i_high_q[lane]) <<< LOW_W) + product_t'(i_low_q[lane]);
      q_product_q[lane] <= (product_t'(q_high_q[lane]) <<< LOW_W) + product_t'(q_low_q[lane]);
    end
  end

  // The mixed value is within 18 bits for any sample, so no saturation
  product_t [SPC-1:0] i_round;
  product_t [SPC-1:0] q_round;

  always_comb begin
    for (int lane = 0; lane < SPC; lane++) begin
      i_round[lane] = (i_product_q[lane] + product_t'(1 << (MIX_SHIFT - 1))) >>> MIX_SHIFT;
      q_round[lane] = (q_product_q[lane] + product_t'(1 << (MIX_SHIFT - 1))) >>> MIX_SHIFT;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < SPC; lane++) begin
      i_o[lane] <= BEAM_W'(i_round[lane]);
      q_o[lane] <= BEAM_W'(q_round[lane]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ALB_ASSERT_INIT(spc_power_of_two_a, (1 << SPC_SHIFT) == SPC)
  `ALB_ASSERT_INIT(quarter_table_a, (1 << QUADRANT_W) == QUARTER)
  `ALB_ASSERT_INIT(split_fits_a, HIGH_W > 0 && HIGH_PROD_W + LOW_W <= PRODUCT_W)

  logic [WORD_W-1:0] next_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_word_q <= '0;
    end else if (tag_i.valid) begin
      next_word_q <= tag_i.word + WORD_W'(1);
    end
  end

  // The phase accumulator relies on consecutive word indices
  `ALB_ASSERT(first_is_word_zero_a, tag_i.valid && tag_i.first |-> tag_i.word == '0)
  `ALB_ASSERT(words_consecutive_a, tag_i.valid && !tag_i.first |-> tag_i.word == next_word_q)

endmodule

// =============================================================================
// alb_focus_twoway.sv : two-way law of STA firings after the lanes
// =============================================================================

`include "alb_assert.svh"

module alb_focus_twoway
  import alb_pkg::*;
  import alb_focus_pkg::*;
#(
    parameter int NUM_RINGS = 8,
    parameter int SPC       = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               fire_valid_i,
    input  logic                               sta_i,
    input  logic      [   RING_W-1:0]          tx_ring_i,
    input  word_tag_t                          tag_i,
    input  delay_t    [NUM_RINGS-1:0][SPC-1:0] delay_i,
    input  leg_t      [NUM_RINGS-1:0][SPC-1:0] leg_i,
    output word_tag_t                          delay_tag_o,
    output delay_t    [NUM_RINGS-1:0][SPC-1:0] delay_o
);

  // verilog_format: off
  localparam int LOW_W       = (STA_S_W + 1) / 2;
  localparam int HIGH_W      = STA_S_W - LOW_W;
  localparam int LOW_PART_W  = STA_E_W + LOW_W + 1;
  localparam int HIGH_PART_W = STA_E_W + HIGH_W + 1;
  localparam int COMPARE_W   = STA_E_W + STA_S_W + 1;
  // verilog_format: on

  typedef logic signed [LOW_PART_W-1:0] low_part_t;
  typedef logic signed [HIGH_PART_W-1:0] high_part_t;
  typedef logic signed [COMPARE_W-1:0] compare_t;

  // ---------------------------------------------------------------------------
  // Law select
  // ---------------------------------------------------------------------------
  logic              sta_q;
  logic [RING_W-1:0] tx_ring_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sta_q     <= 1'b0;
      tx_ring_q <= '0;
    end else if (fire_valid_i) begin
      sta_q     <= sta_i;
      tx_ring_q <= tx_ring_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Tag pipeline
  // ---------------------------------------------------------------------------
  word_tag_t tag_q[TWOWAY_STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < TWOWAY_STAGES; i++) begin
        tag_q[i] <= '0;
      end
    end else begin
      tag_q[0] <= tag_i;
      for (int i = 1; i < TWOWAY_STAGES; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
    end
  end

  assign delay_tag_o = tag_q[TWOWAY_STAGES-1];

  // ---------------------------------------------------------------------------
  // Transmit leg
  // ---------------------------------------------------------------------------
  // Rings past the build read as zero, so the ring index never leaves the array
  leg_t [2**RING_W-1:0][SPC-1:0] leg_of;
  leg_t [      SPC-1:0]          tx_leg_q;

  always_comb begin
    leg_of = '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      leg_of[r] = leg_i[r];
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_i.valid) begin
      tx_leg_q <= leg_of[tx_ring_q];
    end
  end

  // ---------------------------------------------------------------------------
  // Receiving rings
  // ---------------------------------------------------------------------------
  logic [NUM_RINGS-1:0][SPC-1:0] round_up;
  logic [NUM_RINGS-1:0][SPC-1:0] round_down;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    for (genvar l = 0; l < SPC; l++) begin : g_lane
      delay_t                    receive_q    [TWOWAY_STAGES-1];
      logic        [STA_S_W-1:0] root_q;
      logic signed [STA_E_W-1:0] operand_q;
      logic        [        1:0] above_q;
      logic        [        1:0] below_q;
      low_part_t                 cross_low_q;
      high_part_t                cross_high_q;
      low_part_t                 own_low_q;
      high_part_t                own_high_q;
      logic        [DELAY_W-1:0] base_q       [TWOWAY_STAGES-2];
      compare_t                  total;
      logic                      round_up_q;
      logic                      round_down_q;
      logic        [DELAY_W-1:0] twoway;
      leg_t                      leg;
      logic signed [STA_E_W-1:0] rx_root;
      logic signed [STA_E_W-1:0] tx_residual;
      logic        [STA_S_W-1:0] tx_root;

      assign leg         = leg_i[r][l];
      assign rx_root     = $signed({1'b0, leg.root});
      assign tx_residual = tx_leg_q[l].residual;
      assign tx_root     = tx_leg_q[l].root;

      // Operand and residual sign
      // For e_r = 0 the rule gives c = 0 whatever the operand holds.
      always_ff @(posedge clk_i) begin
        if (tag_i.valid) begin
          receive_q[0] <= delay_i[r][l];
          root_q       <= leg.root;
          above_q[0]   <= leg.residual > 0;
          below_q[0]   <= leg.residual < 0;
          operand_q    <= (leg.residual > 0) ? leg.residual - rx_root : leg.residual + rx_root;
        end
      end

      // Partial products and leg sum
      always_ff @(posedge clk_i) begin
        if (tag_q[0].valid) begin
          receive_q[1] <= receive_q[0];
          above_q[1]   <= above_q[0];
          below_q[1]   <= below_q[0];
          cross_low_q  <= tx_residual * $signed({1'b0, root_q[LOW_W-1:0]});
          cross_high_q <= tx_residual * $signed({1'b0, root_q[STA_S_W-1:LOW_W]});
          own_low_q    <= operand_q * $signed({1'b0, tx_root[LOW_W-1:0]});
          own_high_q   <= operand_q * $signed({1'b0, tx_root[STA_S_W-1:LOW_W]});
          base_q[0]    <= DELAY_W'(tx_root) + DELAY_W'(root_q);
        end
      end

      // Compare of e_t s_r + s_t (e_r -+ s_r) with zero
      assign total = (compare_t'(cross_high_q) <<< LOW_W) + compare_t'(cross_low_q)
                     + (compare_t'(own_high_q) <<< LOW_W) + compare_t'(own_low_q);
      assign round_up[r][l] = above_q[1] && !total[COMPARE_W-1] && (total != '0);
      assign round_down[r][l] = below_q[1] && total[COMPARE_W-1];

      always_ff @(posedge clk_i) begin
        if (tag_q[1].valid) begin
          receive_q[2] <= receive_q[1];
          base_q[1]    <= base_q[0];
          round_up_q   <= round_up[r][l];
          round_down_q <= round_down[r][l];
        end
      end

      // Final add and law select
      always_comb begin
        twoway = base_q[1];
        if (round_up_q) begin
          twoway = base_q[1] + DELAY_W'(1);
        end else if (round_down_q) begin
          twoway = base_q[1] - DELAY_W'(1);
        end
      end

      always_ff @(posedge clk_i) begin
        if (tag_q[2].valid) begin
          delay_o[r][l] <= sta_q ? delay_t'(twoway) : receive_q[2];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(stages_a, TWOWAY_STAGES == 4)
  `ALB_ASSERT_INIT(split_a, LOW_W + HIGH_W == STA_S_W && HIGH_W > 0)
  `ALB_ASSERT_INIT(delay_width_a, DELAY_W >= STA_S_W)

`ifndef SYNTHESIS
  logic in_flight;

  always_comb begin
    in_flight = tag_i.valid;
    for (int i = 0; i < TWOWAY_STAGES - 1; i++) begin
      in_flight |= tag_q[i].valid;
    end
  end

  // The rule reduces to round(2 sqrt(Q_t)) on the transmitting ring itself:
  // the delay is odd exactly when abs(e_t) exceeds s_t / 2.
  function automatic bit own_leg_ok(input delay_t delay, input leg_t tx);
    int twice;
    int root;
    int offset;
    twice  = 2 * int'(tx.residual);
    root   = int'(tx.root);
    offset = (twice > root) ? 1 : (twice < -root) ? -1 : 0;
    return int'(delay) == (2 * root + offset) % (1 << DELAY_W);
  endfunction

  function automatic bit one_step(input delay_t delay, input logic [STA_S_W-1:0] tx_root,
                                  input logic [STA_S_W-1:0] rx_root);
    int offset;
    offset = int'(DELAY_W'(delay - DELAY_W'(tx_root) - DELAY_W'(rx_root)));
    return offset == 0 || offset == 1 || offset == (1 << DELAY_W) - 1;
  endfunction

  `ALB_ASSERT(tx_ring_in_build_a, fire_valid_i && sta_i |-> int'(tx_ring_i) < NUM_RINGS)
  `ALB_ASSERT(fire_when_drained_a, fire_valid_i |-> !in_flight && !delay_tag_o.valid)
  `ALB_ASSERT(law_stable_a, in_flight |-> $stable({sta_q, tx_ring_q}))

  // The transmit leg of an output word sat in tx_leg_q three clocks earlier
  for (genvar l = 0; l < SPC; l++) begin : g_own
    delay_t own_delay;

    assign own_delay = delay_o[tx_ring_q][l];

    `ALB_ASSERT(own_leg_a,
                delay_tag_o.valid && sta_q |-> own_leg_ok(own_delay, $past(tx_leg_q[l], 3)))

    for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
      `ALB_ASSERT(round_step_a,
                  delay_tag_o.valid && sta_q |-> one_step(
                      delay_o[r][l], $past(tx_leg_q[l].root, 3), $past(leg_i[r][l].root, 4)
                  ))
    end
  end

  // Cover points
  `ALB_COVER(cov_sta_round_up, tag_q[1].valid && sta_q && (|round_up))
  `ALB_COVER(cov_sta_round_down, tag_q[1].valid && sta_q && (|round_down))
`endif

endmodule

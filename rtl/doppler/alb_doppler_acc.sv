// =============================================================================
// alb_doppler_acc.sv : lag-0 and lag-1 products and cell sums
// =============================================================================

`include "alb_assert.svh"

module alb_doppler_acc
  import alb_pkg::*;
  import alb_doppler_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  dop_ctl_t                  ctl_i,
    input  dop_y_t                    y_i,
    input  dop_y_t                    prev_i,
    input  dop_sums_t                 sums_i,
    input  dop_sample_t [HISTORY-1:0] history_i,
    output dop_ctl_t                  ctl_o,
    output dop_state_t                state_o
);

  // verilog_format: off
  localparam int HALF_W  = Y_HIGH + 1;                 // signed half of a y value
  localparam int PART_W  = 2 * HALF_W;
  localparam int PARTS   = 8;                          // four per product, two products
  localparam int TERMS   = PARTS + 1;                  // and the sum so far
  localparam int UPPER_W = SUM_W - SUM_LOW;
  localparam int LOWER_W = SUM_LOW + $clog2(TERMS);
  localparam int CARRY_W = LOWER_W - SUM_LOW;
  localparam int SUMS    = 3;                          // R0, Re R1, Im R1
  // verilog_format: on

  typedef logic signed [WALL_Y_W-1:0] y_value_t;
  typedef logic signed [HALF_W-1:0] half_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef part_t parts_t[PARTS];
  typedef sum_t terms_t[TERMS];

  // ===========================================================================
  // Control
  // ===========================================================================
  dop_ctl_t ctl_q[ACC_STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < ACC_STAGES; s++) begin
        ctl_q[s] <= '0;
      end
    end else begin
      ctl_q[0] <= ctl_i;
      for (int s = 1; s < ACC_STAGES; s++) begin
        ctl_q[s] <= ctl_q[s-1];
      end
    end
  end

  assign ctl_o = ctl_q[ACC_STAGES-1];

  // ===========================================================================
  // Carried state fields
  // ===========================================================================
  dop_sample_t [HISTORY-1:0] history_q[ACC_STAGES];
  dop_y_t                    y_q      [ACC_STAGES];
  dop_sums_t                 sums_q;

  always_ff @(posedge clk_i) begin
    history_q[0] <= history_i;
    y_q[0]       <= y_i;
    sums_q       <= sums_i;
    for (int s = 1; s < ACC_STAGES; s++) begin
      history_q[s] <= history_q[s-1];
      y_q[s]       <= y_q[s-1];
    end
  end

  // ===========================================================================
  // Partial products
  // ===========================================================================
  // Both factors of each product are split in halves of Y_LOW bits, the high
  // half signed and the low half unsigned, so every multiply is 12 x 12. Im R1
  // subtracts yI times the previous yQ, so the halves of the previous yQ are
  // negated before their multiplies.
  typedef struct packed {
    half_t high;
    half_t low;
  } halves_t;

  function automatic halves_t halves_of(y_value_t value);
    halves_t halves;
    halves.high = half_t'($signed(value[WALL_Y_W-1:Y_LOW]));
    halves.low  = half_t'({1'b0, value[Y_LOW-1:0]});
    return halves;
  endfunction

  // Order: high x high, high x low, low x high, low x low
  function automatic void multiply(halves_t a, halves_t b, output part_t parts[4]);
    parts[0] = PART_W'(a.high * b.high);
    parts[1] = PART_W'(a.high * b.low);
    parts[2] = PART_W'(a.low * b.high);
    parts[3] = PART_W'(a.low * b.low);
  endfunction

  halves_t y_i_half;
  halves_t y_q_half;
  halves_t prev_i_half;
  halves_t prev_q_half;
  halves_t prev_q_negated;
  parts_t  power;
  parts_t  real_part;
  parts_t  imag_part;
  parts_t  power_q;
  parts_t  real_q;
  parts_t  imag_q;

  always_comb begin
    y_i_half            = halves_of(y_i.i);
    y_q_half            = halves_of(y_i.q);
    prev_i_half         = halves_of(prev_i.i);
    prev_q_half         = halves_of(prev_i.q);
    prev_q_negated.high = -prev_q_half.high;
    prev_q_negated.low  = -prev_q_half.low;
    multiply(y_i_half, y_i_half, power[0:3]);
    multiply(y_q_half, y_q_half, power[4:7]);
    multiply(y_i_half, prev_i_half, real_part[0:3]);
    multiply(y_q_half, prev_q_half, real_part[4:7]);
    multiply(y_q_half, prev_i_half, imag_part[0:3]);
    multiply(y_i_half, prev_q_negated, imag_part[4:7]);
  end

  always_ff @(posedge clk_i) begin
    power_q <= power;
    real_q  <= real_part;
    imag_q  <= imag_part;
  end

  // ===========================================================================
  // Split sums
  // ===========================================================================
  // Every term is sign-extended to SUM_W and cut at SUM_LOW. Both halves are
  // summed here and the low half's carry joins the high half one stage later.
  function automatic terms_t terms_of(sum_t sum, parts_t parts);
    terms_t terms;
    terms[0] = sum;
    for (int k = 0; k < PARTS; k += 4) begin
      terms[k+1] = sum_t'(parts[k]) <<< (2 * Y_LOW);
      terms[k+2] = sum_t'(parts[k+1]) <<< Y_LOW;
      terms[k+3] = sum_t'(parts[k+2]) <<< Y_LOW;
      terms[k+4] = sum_t'(parts[k+3]);
    end
    return terms;
  endfunction

  function automatic logic [LOWER_W-1:0] lower_sum(terms_t terms);
    logic [LOWER_W-1:0] total = '0;
    for (int k = 0; k < TERMS; k++) begin
      total = total + LOWER_W'(terms[k][SUM_LOW-1:0]);
    end
    return total;
  endfunction

  function automatic logic [UPPER_W-1:0] upper_sum(terms_t terms);
    logic [UPPER_W-1:0] total = '0;
    for (int k = 0; k < TERMS; k++) begin
      total = total + terms[k][SUM_W-1:SUM_LOW];
    end
    return total;
  endfunction

  terms_t                         power_terms;
  terms_t                         real_terms;
  terms_t                         imag_terms;
  logic   [SUMS-1:0][LOWER_W-1:0] lower_q;
  logic   [SUMS-1:0][UPPER_W-1:0] upper_q;

  assign power_terms = terms_of(sums_q.r0, power_q);
  assign real_terms  = terms_of(sums_q.re, real_q);
  assign imag_terms  = terms_of(sums_q.im, imag_q);

  always_ff @(posedge clk_i) begin
    lower_q[0] <= lower_sum(power_terms);
    lower_q[1] <= lower_sum(real_terms);
    lower_q[2] <= lower_sum(imag_terms);
    upper_q[0] <= upper_sum(power_terms);
    upper_q[1] <= upper_sum(real_terms);
    upper_q[2] <= upper_sum(imag_terms);
  end

  // ===========================================================================
  // Carry into the high half
  // ===========================================================================
  logic      [SUMS-1:0][SUM_W-1:0] total;
  dop_sums_t                       new_sums_q;

  always_comb begin
    for (int k = 0; k < SUMS; k++) begin
      total[k] = {upper_q[k] + UPPER_W'(lower_q[k][LOWER_W-1:SUM_LOW]), lower_q[k][SUM_LOW-1:0]};
    end
  end

  always_ff @(posedge clk_i) begin
    new_sums_q.r0 <= total[0];
    new_sums_q.re <= total[1];
    new_sums_q.im <= total[2];
  end

  assign state_o = '{history: history_q[ACC_STAGES-1], y: y_q[ACC_STAGES-1], sums: new_sums_q};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ALB_ASSERT_INIT(stages_a, ACC_STAGES == 3)
  `ALB_ASSERT_INIT(split_a, (CARRY_W >= 1) && (UPPER_W > CARRY_W))

  // A cell's power never goes negative
  `ALB_ASSERT(power_sign_a, ctl_o.valid |-> !state_o.sums.r0[SUM_W-1])

endmodule

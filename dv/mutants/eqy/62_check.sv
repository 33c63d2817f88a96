// =============================================================================
// 62_check.sv : member stages of the IQ decimator agree on valid pairs
// =============================================================================

module check_62
  import alb_pkg::*;
#(
    // Idle cycles at the input between the last line word of one member and
    // the first of the next, at least. A member lasts 101 cycles or more
    // beyond its O line words.
    parameter  int GAP = 100,
    localparam int SPC = 4
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input line_cfg_t                         line_cfg_i,
    input word_tag_t                         line_tag_i,
    input logic signed [SPC-1:0][BEAM_W-1:0] line_data_i,
    input logic                              line_range_i,
    input logic                              line_sat_i
);

  word_tag_t                         out_tag;
  logic signed [SPC-1:0][BEAM_W-1:0] out_data;
  logic        [    2:0]             out_count;
  logic                              out_range;
  logic                              out_sat;

  alb_iq_demod #(
      .NUM_RINGS(8),
      .SPC      (SPC)
  ) dut (
      .*,
      .out_tag_o  (out_tag),
      .out_data_o (out_data),
      .out_count_o(out_count),
      .out_range_o(out_range),
      .out_sat_o  (out_sat)
  );

  // ---------------------------------------------------------------------------
  // Start and environment
  // ---------------------------------------------------------------------------
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  logic                seen_q;
  logic [         7:0] idle_q;
  logic [MEMBER_W-1:0] member_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q   <= 1'b0;
      idle_q   <= '0;
      member_q <= '0;
    end else if (line_tag_i.valid) begin
      seen_q   <= 1'b1;
      idle_q   <= '0;
      member_q <= line_tag_i.member;
    end else if (idle_q != '1) begin
      idle_q <= idle_q + 8'd1;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
    if (rst_ni && seen_q && line_tag_i.valid && (line_tag_i.member != member_q)) begin
      assume (idle_q >= 8'(GAP));
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The decimator's last stage (FIR_STAGES - 1 = 4) and the one before it
  always_comb begin
    if (dut.pair_valid != '0) begin
      assert (dut.u_decim.member_q[3] == dut.u_decim.member_q[4]);
    end
  end

endmodule

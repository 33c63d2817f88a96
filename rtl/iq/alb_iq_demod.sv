// =============================================================================
// alb_iq_demod.sv : IQ demodulator, RF bypass only
// =============================================================================

`include "alb_assert.svh"

module alb_iq_demod
  import alb_pkg::*;
#(
    parameter int NUM_RINGS = 8,
    parameter int SPC       = 4
) (
    input  logic                              clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the mode field is read until the IQ path is built
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_cfg_t                         line_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_tag_t                         line_tag_i,
    input  logic signed [SPC-1:0][BEAM_W-1:0] line_data_i,
    input  logic                              line_range_i,
    input  logic                              line_sat_i,
    output word_tag_t                         out_tag_o,
    output logic signed [SPC-1:0][BEAM_W-1:0] out_data_o,
    output logic        [    2:0]             out_count_o,
    output logic                              out_range_o,
    output logic                              out_sat_o
);

  localparam int COUNT_W = 3;

  // ---------------------------------------------------------------------------
  // RF bypass
  // ---------------------------------------------------------------------------
  word_tag_t                         tag_q;
  logic signed [SPC-1:0][BEAM_W-1:0] data_q;
  logic                              range_q;
  logic                              sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q       <= '0;
      out_tag_o   <= '0;
      out_count_o <= '0;
    end else begin
      tag_q       <= line_tag_i;
      out_tag_o   <= tag_q;
      out_count_o <= tag_q.valid ? COUNT_W'(SPC) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q      <= line_data_i;
    range_q     <= line_range_i;
    sat_q       <= line_sat_i;
    out_data_o  <= data_q;
    out_range_o <= range_q;
    out_sat_o   <= sat_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(build_legal_a, build_ok(NUM_RINGS, SPC))
  `ALB_ASSERT_INIT(count_fits_a, SPC < (1 << COUNT_W))

  // The commit check refuses IQ mode, so only RF words can arrive
  `ALB_ASSERT(rf_mode_only_a, line_tag_i.valid |-> line_cfg_i.mode == MODE_RF)
  `ALB_ASSERT(latency_a, line_tag_i.valid |-> ##IQ_RF_LATENCY out_tag_o.valid)
  `ALB_ASSERT(count_with_word_a, out_tag_o.valid |-> out_count_o == COUNT_W'(SPC))

endmodule

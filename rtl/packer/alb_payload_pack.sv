// =============================================================================
// alb_payload_pack.sv : dense 18-bit words or bytes into 64-bit beats
// =============================================================================

`include "alb_assert.svh"

module alb_payload_pack
  import alb_pkg::*;
#(
    parameter int SPC = 4
) (
    input  logic                               clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                               word_valid_i,
    input  logic                               byte_mode_i,
    input  logic [        SPC-1:0][BEAM_W-1:0] word_data_i,
    input  logic [BMODE_BYTES-1:0][BYTE_W-1:0] byte_data_i,
    input  logic [            2:0]             word_count_i,
    input  logic                               flush_i,
    output logic [            1:0]             beat_count_o,
    output logic [            1:0][AXIS_W-1:0] beat_data_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int WORDS_W = PAYLOAD_W * SPC;
  localparam int BYTES_W = BYTE_W * BMODE_BYTES;
  localparam int INCOMING_W = (WORDS_W > BYTES_W) ? WORDS_W : BYTES_W;
  localparam int HELD_W = AXIS_W - 1;
  localparam int FILL_W = $clog2(AXIS_W);
  localparam int ACC_W = HELD_W + INCOMING_W;
  localparam int MERGE_W = (ACC_W > 2 * AXIS_W) ? ACC_W : 2 * AXIS_W;
  localparam int TOTAL_W = $clog2(MERGE_W + 1);
  localparam int COUNT_W = 3;
  localparam int BYTE_SHIFT = $clog2(BYTE_W);

  // ---------------------------------------------------------------------------
  // Merge the new words or bytes above the held bits
  // ---------------------------------------------------------------------------
  logic [    HELD_W-1:0] held_q;
  logic [    FILL_W-1:0] fill_q;
  logic [   WORDS_W-1:0] words;
  logic [   BYTES_W-1:0] bytes;
  logic [INCOMING_W-1:0] incoming;
  logic [   TOTAL_W-1:0] unit_bits;
  logic [   MERGE_W-1:0] merged;
  logic [   TOTAL_W-1:0] total;
  logic [           1:0] full_beats;
  logic [    HELD_W-1:0] remainder;

  for (genvar index = 0; index < SPC; index++) begin : g_words
    assign words[index*PAYLOAD_W+:PAYLOAD_W] =
        (COUNT_W'(index) < word_count_i) ? word_data_i[index][PAYLOAD_W-1:0] : '0;
  end

  for (genvar index = 0; index < BMODE_BYTES; index++) begin : g_bytes
    assign bytes[index*BYTE_W+:BYTE_W] = (COUNT_W'(index) < word_count_i) ? byte_data_i[index] : '0;
  end

  always_comb begin
    if (byte_mode_i) begin
      incoming  = INCOMING_W'(bytes);
      unit_bits = TOTAL_W'(word_count_i) << BYTE_SHIFT;
    end else begin
      incoming  = INCOMING_W'(words);
      unit_bits = TOTAL_W'(word_count_i) * TOTAL_W'(PAYLOAD_W);
    end
  end

  assign merged = MERGE_W'(held_q) | ((word_valid_i ? MERGE_W'(incoming) : '0) << fill_q);
  assign total = TOTAL_W'(fill_q) + (word_valid_i ? unit_bits : '0);
  assign full_beats = 2'(total >> FILL_W);
  assign remainder = HELD_W'(merged >> (AXIS_W * int'(full_beats)));

  // ---------------------------------------------------------------------------
  // Beats out
  // ---------------------------------------------------------------------------
  always_comb begin
    beat_data_o[0] = merged[AXIS_W-1:0];
    beat_data_o[1] = merged[2*AXIS_W-1:AXIS_W];
    beat_count_o   = full_beats;
    if (flush_i) begin
      beat_count_o = (fill_q != '0) ? 2'd1 : 2'd0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      fill_q <= '0;
    end else if (flush_i) begin
      held_q <= '0;
      fill_q <= '0;
    end else if (word_valid_i) begin
      held_q <= remainder;
      fill_q <= FILL_W'(total);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(two_beats_a, ACC_W < 3 * AXIS_W)

  `ALB_ASSERT(flush_alone_a, flush_i |-> !word_valid_i)
  `ALB_ASSERT(count_in_range_a,
              word_valid_i |-> word_count_i <= COUNT_W'(byte_mode_i ? BMODE_BYTES : SPC))
  `ALB_ASSERT(held_bits_clean_a, (HELD_W'(held_q) >> fill_q) == '0)
  `ALB_ASSERT(bytes_aligned_a, byte_mode_i |-> fill_q[BYTE_SHIFT-1:0] == '0)
  `ALB_ASSERT(mode_held_in_record_a, fill_q != '0 |-> $stable(byte_mode_i))

endmodule

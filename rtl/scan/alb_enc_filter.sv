// =============================================================================
// alb_enc_filter.sv : encoder input synchronizer and glitch filter
// =============================================================================

`include "alb_assert.svh"

module alb_enc_filter
  import alb_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                pin_i,
    input  logic [FILTER_W-1:0] filter_i,
    output logic                level_o
);

  // The level is judged on a delayed copy of the input, looking forward over
  // the next ENC_FILTER samples. Acceptance then always lands FILTER_PAD edges
  // after the first sampling edge, whatever the filter setting.
  localparam int HISTORY = FILTER_PAD - SYNC_STAGES + 1;
  localparam int WINDOW = 1 << FILTER_W;

  logic               synced;
  logic [HISTORY-1:0] history_q;
  logic [  HISTORY:0] samples;
  logic [ WINDOW-1:0] window;
  logic [ WINDOW-1:0] mask;
  logic               all_high;
  logic               all_low;
  logic               level_q;

  alb_sync #(
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (pin_i),
      .q_o   (synced)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      history_q <= {history_q[HISTORY-2:0], synced};
    end
  end

  // ---------------------------------------------------------------------------
  // Acceptance window
  // ---------------------------------------------------------------------------
  // samples[HISTORY] is the oldest sample, the first one of the window
  assign samples = {history_q, synced};

  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      window[i] = samples[HISTORY-i];
      mask[i]   = (i <= int'(filter_i));
    end
  end

  assign all_high = &(window | ~mask);
  assign all_low  = ~|(window & mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= 1'b0;
    end else if (all_high) begin
      level_q <= 1'b1;
    end else if (all_low) begin
      level_q <= 1'b0;
    end
  end

  assign level_o = level_q;

  `ALB_ASSERT_INIT(window_fits_a, HISTORY >= WINDOW - 1)
  `ALB_ASSERT(level_from_oldest_a, level_q != $past(level_q) |-> $past(window[0]) == level_q)

endmodule

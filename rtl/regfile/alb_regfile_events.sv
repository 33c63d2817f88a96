// =============================================================================
// alb_regfile_events.sv : event counters, sticky errors and interrupt
// =============================================================================

`include "alb_assert.svh"

module alb_regfile_events
  import alb_pkg::*;
  import alb_reg_pkg::*;
#(
    parameter int NUM_RINGS = 8
) (
    input  logic                                        clk_i,
    // The assertion macros read rst_ni in disable iff, beside the async reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Events
    input  logic                                        ev_fired_i,
    input  logic                                        ev_refused_i,
    input  logic                                        ev_illegal_i,
    input  logic                                        ev_focus_i,
    input  logic                                        ev_pri_late_i,
    input  logic        [NUM_RINGS-1:0]                 ev_tp_error_i,
    input  logic                                        line_done_i,
    input  logic                                        line_dropped_i,
    input  line_flags_t                                 line_flags_i,
    input  logic                                        ev_config_i,
    input  logic                                        ev_locked_i,
    // Register writes
    input  logic        [          5:0]                 cnt_clear_i,
    input  logic        [ ERR_BITS-1:0]                 error_clear_i,
    input  logic        [ ERR_BITS-1:0]                 irq_enable_i,
    // Values
    output logic        [         31:0]                 cnt_fired_o,
    output logic        [         31:0]                 cnt_refused_o,
    output logic        [         31:0]                 cnt_dropped_o,
    output logic        [         31:0]                 cnt_overrange_o,
    output logic        [         31:0]                 cnt_illegal_o,
    output logic        [NUM_RINGS-1:0][TP_COUNT_W-1:0] tp_errors_o,
    output logic        [ ERR_BITS-1:0]                 error_o,
    output logic                                        irq_o
);

  localparam int CNT_W = 32;
  localparam int COUNTERS = 5;
  localparam int IDX_FIRED = 0;
  localparam int IDX_REFUSED = 1;
  localparam int IDX_DROPPED = 2;
  localparam int IDX_OVERRANGE = 3;
  localparam int IDX_ILLEGAL = 4;

  // ---------------------------------------------------------------------------
  // Line events
  // ---------------------------------------------------------------------------
  logic line_overrange;
  logic line_drop;

  assign line_overrange = line_done_i && (line_flags_i.overrange[NUM_RINGS-1:0] != '0);
  assign line_drop      = line_done_i && line_dropped_i;

  // ---------------------------------------------------------------------------
  // Saturating counters
  // ---------------------------------------------------------------------------
  // An event in the cycle of its clear counts after the clear.
  logic [COUNTERS-1:0]            cnt_event;
  logic [COUNTERS-1:0]            cnt_clear;
  logic [COUNTERS-1:0][CNT_W-1:0] cnt_q;
  logic [COUNTERS-1:0][CNT_W-1:0] cnt_d;

  always_comb begin
    cnt_event[IDX_FIRED]     = ev_fired_i;
    cnt_event[IDX_REFUSED]   = ev_refused_i;
    cnt_event[IDX_DROPPED]   = line_drop;
    cnt_event[IDX_OVERRANGE] = line_overrange;
    cnt_event[IDX_ILLEGAL]   = ev_illegal_i;

    cnt_clear[IDX_FIRED]     = cnt_clear_i[CLEAR_FIRED];
    cnt_clear[IDX_REFUSED]   = cnt_clear_i[CLEAR_REFUSED];
    cnt_clear[IDX_DROPPED]   = cnt_clear_i[CLEAR_DROPPED];
    cnt_clear[IDX_OVERRANGE] = cnt_clear_i[CLEAR_OVERRANGE];
    cnt_clear[IDX_ILLEGAL]   = cnt_clear_i[CLEAR_ILLEGAL];

    for (int i = 0; i < COUNTERS; i++) begin
      if (cnt_clear[i]) begin
        cnt_d[i] = CNT_W'(cnt_event[i]);
      end else if (cnt_event[i] && (cnt_q[i] != '1)) begin
        cnt_d[i] = cnt_q[i] + 1'b1;
      end else begin
        cnt_d[i] = cnt_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      cnt_q <= cnt_d;
    end
  end

  assign cnt_fired_o     = cnt_q[IDX_FIRED];
  assign cnt_refused_o   = cnt_q[IDX_REFUSED];
  assign cnt_dropped_o   = cnt_q[IDX_DROPPED];
  assign cnt_overrange_o = cnt_q[IDX_OVERRANGE];
  assign cnt_illegal_o   = cnt_q[IDX_ILLEGAL];

  // ---------------------------------------------------------------------------
  // Ramp test pattern errors per ring
  // ---------------------------------------------------------------------------
  logic [NUM_RINGS-1:0][TP_COUNT_W-1:0] tp_q;
  logic [NUM_RINGS-1:0][TP_COUNT_W-1:0] tp_d;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (cnt_clear_i[CLEAR_TP]) begin
        tp_d[r] = TP_COUNT_W'(ev_tp_error_i[r]);
      end else if (ev_tp_error_i[r] && (tp_q[r] != '1)) begin
        tp_d[r] = tp_q[r] + 1'b1;
      end else begin
        tp_d[r] = tp_q[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tp_q <= '0;
    end else begin
      tp_q <= tp_d;
    end
  end

  assign tp_errors_o = tp_q;

  // ---------------------------------------------------------------------------
  // Sticky errors and interrupt
  // ---------------------------------------------------------------------------
  logic [ERR_BITS-1:0] error_set;
  logic [ERR_BITS-1:0] error_q;
  logic [ERR_BITS-1:0] error_d;
  logic                irq_q;

  always_comb begin
    error_set                  = '0;
    error_set[ERR_CONFIG]      = ev_config_i;
    error_set[ERR_DELAY_RANGE] = line_done_i && line_flags_i.delay_range;
    error_set[ERR_OVERRANGE]   = line_overrange;
    error_set[ERR_SATURATION]  = line_done_i && line_flags_i.saturation;
    error_set[ERR_TP_MISMATCH] = (ev_tp_error_i != '0);
    error_set[ERR_ILLEGAL]     = ev_illegal_i;
    error_set[ERR_REFUSED]     = ev_refused_i;
    error_set[ERR_DROPPED]     = line_drop;
    error_set[ERR_LOCKED]      = ev_locked_i;
    error_set[ERR_FOCUS]       = ev_focus_i;
    error_set[ERR_PRI_LATE]    = ev_pri_late_i;
  end

  assign error_d = (error_q & ~error_clear_i) | error_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
      irq_q   <= 1'b0;
    end else begin
      error_q <= error_d;
      irq_q   <= |(error_d & irq_enable_i);
    end
  end

  assign error_o = error_q;
  assign irq_o   = irq_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < COUNTERS; i++) begin : g_cnt_check
    `ALB_ASSERT(cnt_no_wrap_a, (cnt_q[i] != '0) && !cnt_clear[i] |=> cnt_q[i] != '0)
  end
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_tp_check
    `ALB_ASSERT(tp_no_wrap_a, (tp_q[r] != '0) && !cnt_clear_i[CLEAR_TP] |=> tp_q[r] != '0)
  end
  `ALB_ASSERT(error_sticky_a, 1'b1 |=> (error_q & $past(error_q & ~error_clear_i)) == $past
                              (error_q & ~error_clear_i))

endmodule

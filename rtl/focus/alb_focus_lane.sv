// =============================================================================
// alb_focus_lane.sv : exact rounded-root recurrence of one lane
// =============================================================================

`include "alb_assert.svh"

module alb_focus_lane
  import alb_pkg::*;
  import alb_focus_pkg::*;
#(
    parameter int SPC  = 4,
    parameter int LANE = 0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 load_i,
    input  logic                 step_i,
    input  anchor_t              anchor_i,
    input  logic                 out_en_i,
    input  logic    [WORD_W-1:0] word_i,
    output delay_t               delay_o,
    output logic                 miss_o
);

  // verilog_format: off
  localparam int LANE_W    = $clog2(SPC);
  localparam int STRIDE    = 8 * SPC;
  localparam int DRIFT_INC = 2 * STRIDE * STRIDE;
  localparam int NARROW_W  = STEP_SQ_W + 4;
  // verilog_format: on

  typedef logic signed [LAW_W-1:0] law_t;
  typedef logic signed [NARROW_W-1:0] narrow_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic        [   ROOT_W-1:0] root_q;
  logic signed [   STEP_W-1:0] step_q;
  logic        [STEP_SQ_W-1:0] step_sq_q;
  logic signed [ MARGIN_W-1:0] margin_q;
  law_t                        drift_q;
  logic                        hold_q;

  // ---------------------------------------------------------------------------
  // Compare sums
  // ---------------------------------------------------------------------------
  // Correction c moves the root by step + c. Each sum is the margin that c
  // would leave, and c is right when its own sum is <= 0 and the sum of c - 1
  // is > 0. The sums of c = -2 and c = +2 bound the window.
  law_t                        root_w;
  law_t                        step_w;
  law_t                        base;
  law_t                        sum_down2;
  law_t                        sum_down;
  law_t                        sum_keep;
  law_t                        sum_up;
  law_t                        sum_up2;

  assign root_w    = law_t'(root_q);
  assign step_w    = law_t'(step_q);
  assign base      = law_t'(margin_q) + drift_q;

  assign sum_down2 = base + (root_w <<< 2) + (step_w <<< 1) + step_w - law_t'(2);
  assign sum_down  = base + (root_w <<< 1) + step_w;
  assign sum_keep  = base - step_w;
  assign sum_up    = base - (root_w <<< 1) - (step_w <<< 1) - step_w - law_t'(2);
  assign sum_up2   = base - (root_w <<< 2) - (step_w <<< 2) - step_w - law_t'(6);

  // ---------------------------------------------------------------------------
  // Correction select
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CORR_DOWN,
    CORR_KEEP,
    CORR_UP,
    CORR_UP2
  } corr_e;

  logic  window_miss;
  corr_e corr;

  assign window_miss = (sum_down2 <= 0) || (sum_up2 > 0);

  always_comb begin
    if (sum_down <= 0) begin
      corr = CORR_DOWN;
    end else if (sum_keep <= 0) begin
      corr = CORR_KEEP;
    end else if (sum_up <= 0) begin
      corr = CORR_UP;
    end else begin
      corr = CORR_UP2;
    end
  end

  // ---------------------------------------------------------------------------
  // Narrow candidates
  // ---------------------------------------------------------------------------
  typedef logic [STEP_SQ_W-1:0] square_t;

  narrow_t step_n;
  narrow_t drift_base;
  square_t step_sq_step;

  assign step_n       = narrow_t'(step_q);
  assign drift_base   = narrow_t'(DRIFT_INC) - (narrow_t'(step_sq_q) <<< 1);
  assign step_sq_step = square_t'(step_q);

  logic signed [STEP_W-1:0] step_next;
  square_t                  step_sq_next;
  narrow_t                  drift_narrow;
  law_t                     drift_root;
  law_t                     margin_next;

  always_comb begin
    unique case (corr)
      CORR_DOWN: begin
        step_next    = step_q - STEP_W'(1);
        step_sq_next = step_sq_q - (step_sq_step << 1) + square_t'(1);
        drift_narrow = drift_base + (step_n <<< 2) + (step_n <<< 1) - narrow_t'(3);
        drift_root   = root_w <<< 1;
        margin_next  = sum_down;
      end
      CORR_KEEP: begin
        step_next    = step_q;
        step_sq_next = step_sq_q;
        drift_narrow = drift_base;
        drift_root   = '0;
        margin_next  = sum_keep;
      end
      CORR_UP: begin
        step_next    = step_q + STEP_W'(1);
        step_sq_next = step_sq_q + (step_sq_step << 1) + square_t'(1);
        drift_narrow = drift_base - (step_n <<< 2) - (step_n <<< 1) - narrow_t'(3);
        drift_root   = -(root_w <<< 1);
        margin_next  = sum_up;
      end
      default: begin
        step_next    = step_q + STEP_W'(2);
        step_sq_next = step_sq_q + (step_sq_step << 2) + square_t'(4);
        drift_narrow = drift_base - (step_n <<< 3) - (step_n <<< 2) - narrow_t'(12);
        drift_root   = -(root_w <<< 2);
        margin_next  = sum_up2;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------
  logic advance;

  assign advance = step_i && !hold_q && !window_miss;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      root_q    <= anchor_i.root;
      step_q    <= anchor_i.step;
      step_sq_q <= anchor_i.step_sq;
      margin_q  <= anchor_i.margin;
      drift_q   <= law_t'(anchor_i.drift);
    end else if (advance) begin
      root_q    <= root_q + ROOT_W'(step_next);
      step_q    <= step_next;
      step_sq_q <= step_sq_next;
      margin_q  <= MARGIN_W'(margin_next);
      drift_q   <= drift_q + law_t'(drift_narrow) + drift_root;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      miss_o <= 1'b0;
    end else begin
      miss_o <= step_i && !hold_q && window_miss;
      if (load_i) begin
        hold_q <= 1'b0;
      end else if (step_i && window_miss) begin
        hold_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Delay output
  // ---------------------------------------------------------------------------
  logic [SAMPLE_W-1:0] sample;

  assign sample = SAMPLE_W'({word_i, LANE_W'(LANE)});

  always_ff @(posedge clk_i) begin
    if (out_en_i && !hold_q) begin
      delay_o <= DELAY_W'({sample, 3'b000}) + DELAY_W'(root_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(lane_param_a, SPC > 0 && (SPC & (SPC - 1)) == 0 && LANE >= 0 && LANE < SPC)

`ifndef SYNTHESIS
  logic                        live_q;
  logic                        margin_ok;
  logic signed [STEP_SQ_W-1:0] step_wide;

  // The margin of an exact root lies in (-2 G, 0], with G = 0 only for Q = 0.
  assign margin_ok = (margin_q <= 0)
                     && ((law_t'(margin_q) > -(root_w <<< 1)) || (root_q == '0 && margin_q == '0));
  assign step_wide = STEP_SQ_W'(step_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else if (load_i) begin
      live_q <= 1'b1;
    end
  end

  `ALB_ASSERT(margin_window_a, live_q && !hold_q |-> margin_ok)
  `ALB_ASSERT(step_range_a,
              live_q && !hold_q |-> (int'(step_q) <= STRIDE) && (int'(step_q) >= -STRIDE))
  `ALB_ASSERT(step_sq_a, live_q && !hold_q |-> step_wide * step_wide == $signed(step_sq_q))
  `ALB_ASSERT(load_or_step_a, !(load_i && step_i))
  `ALB_ASSERT(margin_fits_a,
              advance |-> (margin_next <= 0) && (margin_next >= -(law_t'(1) <<< (MARGIN_W - 1))))
`endif

endmodule

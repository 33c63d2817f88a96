// =============================================================================
// alb_focus_pkg.sv : focus-law engine widths and anchor record
// =============================================================================

package alb_focus_pkg;

  import alb_pkg::*;

  // ---------------------------------------------------------------------------
  // Radicand and root
  // ---------------------------------------------------------------------------
  // A coded firing runs its law past LINE_MAX, up to beam sample BEAM_MAX - 1
  localparam int SAMPLE_W = DEPTH_W;
  localparam int DIST_W = SAG_W + 2;
  localparam int MAG_W = SAG_W;
  localparam int SQUARE_W = 2 * MAG_W;
  localparam int RADICAND_W = SQUARE_W + 2;
  localparam int ROOT_W = RADICAND_W / 2;
  localparam int RES_W = ROOT_W + 1;

  // ---------------------------------------------------------------------------
  // Recurrence state
  // ---------------------------------------------------------------------------
  // The step of a lane over SPC samples never exceeds 8 SPC, and a candidate
  // may overshoot by two more, so the step keeps one spare bit beyond that.
  localparam int STEP_W = $clog2(8 * MAX_SPC) + 2;
  localparam int STEP_SQ_W = 2 * (STEP_W - 1);
  localparam int MARGIN_W = ROOT_W + 2;

  // Wide enough for the drift of any programmed geometry, legal or not, so the
  // window check stays truthful and a bad ring is flagged instead of wrapping.
  localparam int LAW_W = 26;

  // At an anchor the drift is a difference of two residuals
  localparam int ANCHOR_DRIFT_W = RES_W + 1;

  // Anchor sets of the longest firing, the partial set past LINE_MAX included
  localparam int SETS_MAX = (BEAM_MAX + ANCHOR_INTERVAL - 1) / ANCHOR_INTERVAL;
  localparam int SET_W = SAMPLE_W - $clog2(ANCHOR_INTERVAL);

  // Anchor of one lane at a 256-sample boundary k
  //   root    G(k)
  //   step    G(k + SPC) - G(k)
  //   step_sq step squared
  //   base    margin plus drift, the residual at k + SPC minus G(k)
  //   drift   residual at k + SPC minus residual at k
  // The margin Q(k) - G(k)^2 - G(k) lies in (-2 G(k), 0], and the base in
  // (-G(k) - G(k + SPC), G(k + SPC)], so both fit MARGIN_W.
  typedef struct packed {
    logic [ROOT_W-1:0]                root;
    logic signed [STEP_W-1:0]         step;
    logic [STEP_SQ_W-1:0]             step_sq;
    logic signed [MARGIN_W-1:0]       base;
    logic signed [ANCHOR_DRIFT_W-1:0] drift;
  } anchor_t;

  // ---------------------------------------------------------------------------
  // Two-way law
  // ---------------------------------------------------------------------------
  // Clocks from the lane outputs to delay_o, taken out of the delay lead
  localparam int TWOWAY_STAGES = 4;

  // One leg of the law at the sample a lane outputs, s and e = Q - s^2
  typedef struct packed {
    logic [STA_S_W-1:0]        root;
    logic signed [STA_E_W-1:0] residual;
  } leg_t;

endpackage

// =============================================================================
// alb_bmode_pkg.sv : B-mode detector widths, stages and log table
// =============================================================================

package alb_bmode_pkg;

  import alb_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int HALF_W       = BEAM_W / 2;                  // low half of a sample
  localparam int PART_W       = 2 * HALF_W + 2;              // product of two halves
  localparam int POWER_LOW    = 18;                          // carry split of p
  localparam int EXP_W        = $clog2(POWER_W);             // e, 0 .. 35
  localparam int SEG_W        = $clog2(LOG_SEGMENTS);        // s
  localparam int SEG_POS_W    = LOG_FRAC_W;                  // t
  localparam int SEG_POS_LOW  = SEG_POS_W / 2;               // split of t for its product
  localparam int TABLE_W      = LOG_FRAC_W + 1;              // T[i], 0 .. 1024
  localparam int STEP_W       = 6;                           // T[s + 1] - T[s], at most 45
  localparam int INTERP_W     = STEP_W + SEG_POS_W + 1;      // rounded (T[s + 1] - T[s]) t
  localparam int PAIR_W       = 12;                          // pair index c, 0 .. 2048
  localparam int K_W          = 12;                          // depth k, below LINE_MAX
  localparam int SEGMENT_W    = K_W - GAIN_SEG_SHIFT;        // j
  localparam int OFFSET_W     = GAIN_SEG_SHIFT;              // r
  localparam int OFFSET_LOW   = 4;                           // split of r for its product
  localparam int GAIN_STEP_W  = GAIN_W + 1;                  // g_(j+1) - g_j
  localparam int GAIN_PROD_W  = GAIN_STEP_W + OFFSET_W + 1;  // (g_(j+1) - g_j) r + 64
  localparam int LEVEL_W      = 18;                          // v, -98,303 .. 68,607
  localparam int SLOPE_LOW    = BMODE_SLOPE_W / 2;           // split of A for its product
  localparam int SLOPE_PART_W = LEVEL_W + SLOPE_LOW;         // v times half of A
  localparam int SCALED_W     = 30;                          // A v
  localparam int BYTE_SHIFT   = 16;                          // carry split and shift of A v
  localparam int CODE_W       = SCALED_W - BYTE_SHIFT;       // (A v + 2^15) >> 16
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  // Input register, lane stages, output register
  localparam int LANE_STAGES = BMODE_LATENCY - 2;

  // ---------------------------------------------------------------------------
  // Logarithm table
  // ---------------------------------------------------------------------------
  // T[i] = round(1024 log2(1 + i / 32))
  localparam logic [TABLE_W-1:0] LOG_TABLE[LOG_SEGMENTS+1] = '{
      11'd0,
      11'd45,
      11'd90,
      11'd132,
      11'd174,
      11'd214,
      11'd254,
      11'd292,
      11'd330,
      11'd366,
      11'd402,
      11'd436,
      11'd470,
      11'd504,
      11'd536,
      11'd568,
      11'd599,
      11'd629,
      11'd659,
      11'd689,
      11'd717,
      11'd745,
      11'd773,
      11'd800,
      11'd827,
      11'd853,
      11'd879,
      11'd904,
      11'd929,
      11'd953,
      11'd977,
      11'd1001,
      11'd1024
  };

  typedef logic [STEP_W-1:0] log_steps_t[LOG_SEGMENTS];

  function automatic log_steps_t log_steps();
    log_steps_t steps;
    for (int s = 0; s < LOG_SEGMENTS; s++) begin
      steps[s] = STEP_W'(LOG_TABLE[s+1] - LOG_TABLE[s]);
    end
    return steps;
  endfunction

  localparam log_steps_t LOG_STEP = log_steps();

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  // A phase word of a compound line gives two bytes instead of a pair's one
  typedef struct packed {
    word_tag_t  tag;
    logic [2:0] count;
    logic       range;
    logic       sat;
    logic       bmode;
    logic       phase;
  } bmode_ctl_t;

endpackage

// =============================================================================
// alb_doppler_pkg.sv : Doppler processor widths, state word and stages
// =============================================================================

package alb_doppler_pkg;

  import alb_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // A wall-filter output stays within +-2^20, so |y|^2 < 2^41. Over at most
  // 13 members with K = 3 a cell's R0 stays below 1.625 * 2^44 and its R1
  // below 1.5 * 2^44, and the range gate of 8 cells adds three bits.
  // verilog_format: off
  localparam int HISTORY   = WALL_TAPS - 1;  // raw samples kept per cell
  localparam int COEF_LOW  = WALL_COEF_W / 2;
  localparam int COEF_HIGH = WALL_COEF_W - COEF_LOW;
  localparam int Y_LOW     = WALL_Y_W / 2;
  localparam int Y_HIGH    = WALL_Y_W - Y_LOW;
  localparam int SUM_W     = 46;             // R0, Re R1, Im R1 of one cell
  localparam int SUM_LOW   = 23;             // carry split of the cell sums
  localparam int GATED_W   = SUM_W + 3;      // after the range gate
  localparam int GATED_LOW = 24;             // carry split of the gate sums
  localparam int EXP_W     = 6;              // shift e, at most 32 for GATED_W
  localparam int MANT_W    = PAYLOAD_W - 1;  // rounded R0 stays below 2^MANT_W
  localparam int EXP_MAX   = 31;             // largest e of a legal configuration
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Pipeline stages
  // ---------------------------------------------------------------------------
  // State read to y, y to the new state word, state word to the output words
  localparam int WALL_STAGES = 5;
  localparam int ACC_STAGES = 3;
  localparam int NORM_STAGES = 6;
  localparam int CORE_STAGES = WALL_STAGES + ACC_STAGES + NORM_STAGES;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [BEAM_W-1:0] i;
    logic signed [BEAM_W-1:0] q;
  } dop_sample_t;

  typedef struct packed {
    logic signed [WALL_Y_W-1:0] i;
    logic signed [WALL_Y_W-1:0] q;
  } dop_y_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] r0;
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
  } dop_sums_t;

  // Slot 0 holds x_(m-1), slot 1 x_(m-2) and slot 2 x_(m-3)
  typedef struct packed {
    dop_sample_t [HISTORY-1:0] history;
    dop_y_t                    y;
    dop_sums_t                 sums;
  } dop_state_t;

  typedef struct packed {
    logic                valid;
    logic [CELL_W-1:0]   cell_index;
    logic [MEMBER_W-1:0] member;
    logic                last_member;
    logic                group_first;
    logic                group_last;
    logic                last_cell;
    logic                range;
    logic                sat;
  } dop_ctl_t;

  // ---------------------------------------------------------------------------
  // Compound lines
  // ---------------------------------------------------------------------------
  // Two cells share a state word, cell 2w in the low half of word w. Every
  // 18 x 18 product is cut at PRODUCT_LOW bits of its second factor.
  // verilog_format: off
  localparam int PRODUCT_LOW    = 9;
  localparam int PRODUCT_W      = 2 * BEAM_W + 2;   // sum of two full products
  localparam int ESTIMATE_LOW   = 24;               // carry split of P_m
  localparam int ROT_SHIFT      = PHASOR_FRAC - ROT_FRAC;
  localparam int CORDIC_W       = 22;               // x, y and z of either CORDIC
  localparam int CORDIC_STEPS   = 16;
  localparam int NORMAL_W       = BEAM_W + 1;       // a and b after the shift
  localparam int MEMBERS_W      = MEMBER_W + 1;     // M and look plus one
  // verilog_format: on

  // Pair to state write, flush sum to output beat, estimate to phasor
  localparam int CELL_STAGES = 7;
  localparam int FLUSH_STAGES = 3;
  localparam int CORDIC_STAGES = 2 * CORDIC_STEPS + 11;
  localparam int FLUSH_START = COMPOUND_LATENCY - CELL_STAGES - FLUSH_STAGES;

  typedef struct packed {
    logic signed [COMPOUND_SUM_W-1:0] i;
    logic signed [COMPOUND_SUM_W-1:0] q;
  } cmp_sum_t;

  typedef struct packed {
    cmp_sum_t    sum;
    dop_sample_t x;
  } cmp_cell_t;

  localparam int CMP_WORD_W = 2 * $bits(cmp_cell_t);

  typedef struct packed {
    logic signed [ESTIMATE_W-1:0] re;
    logic signed [ESTIMATE_W-1:0] im;
  } cmp_estimate_t;

  typedef struct packed {
    logic signed [PHASOR_W-1:0] c;
    logic signed [PHASOR_W-1:0] s;
  } cmp_phasor_t;

  // A flush cell carries the last look's index
  typedef struct packed {
    logic                valid;
    logic                flush;
    logic [CCELL_W-1:0]  index;
    logic [MEMBER_W-1:0] look;
    logic                first_cell;
    logic                last_cell;
    logic                window;
  } cmp_ctl_t;

  // State memory access. look is the look that writes the word, or for a read
  // the look whose write it expects.
  typedef struct packed {
    logic                en;
    logic [CELL_W-1:0]   word;
    logic [MEMBER_W-1:0] look;
    logic                flush;
  } cmp_access_t;

endpackage

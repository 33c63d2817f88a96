// =============================================================================
// alb_focus_root.sv : pipelined exact rounded square root of the law
// =============================================================================

`include "alb_assert.svh"

module alb_focus_root
  import alb_pkg::*;
  import alb_focus_pkg::*;
#(
    parameter int TAG_W = 6
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic        [   TAG_W-1:0] tag_i,
    input  logic        [RHO_SQ_W-1:0] rho_sq_i,
    input  logic signed [   SAG_W-1:0] sag_i,
    input  logic        [SAMPLE_W-1:0] sample_i,
    output logic                       busy_o,
    output logic                       valid_o,
    output logic        [   TAG_W-1:0] tag_o,
    output logic        [  ROOT_W-1:0] root_o,
    output logic signed [   RES_W-1:0] residual_o
);

  // verilog_format: off
  localparam int DIGITS_PER_STAGE = 1;
  localparam int ROOT_STAGES      = (ROOT_W + DIGITS_PER_STAGE - 1) / DIGITS_PER_STAGE;
  localparam int REM_W            = ROOT_W + 3;
  localparam int PRE_STAGES       = 3;
  localparam int STAGES           = PRE_STAGES + ROOT_STAGES + 1;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Valid and tag pipeline
  // ---------------------------------------------------------------------------
  logic [STAGES-1:0] valid_q;
  logic [TAG_W-1:0] tag_q[STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= tag_i;
    for (int i = 1; i < STAGES; i++) begin
      tag_q[i] <= tag_q[i-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Radicand Q = rho_sq + (8 k - sag)^2
  // ---------------------------------------------------------------------------
  logic signed [    DIST_W-1:0] dist_up;
  logic        [     MAG_W-1:0] dist_down;
  logic        [     MAG_W-1:0] mag_q;
  logic        [  SQUARE_W-1:0] square_q;
  logic        [  RHO_SQ_W-1:0] rho_sq_q   [2];
  logic        [RADICAND_W-1:0] radicand_q;

  assign dist_up   = DIST_W'({sample_i, 3'b000}) - DIST_W'(sag_i);
  assign dist_down = MAG_W'(sag_i) - MAG_W'({sample_i, 3'b000});

  always_ff @(posedge clk_i) begin
    mag_q       <= dist_up[DIST_W-1] ? dist_down : MAG_W'(dist_up);
    rho_sq_q[0] <= rho_sq_i;
    square_q    <= mag_q * mag_q;
    rho_sq_q[1] <= rho_sq_q[0];
    radicand_q  <= RADICAND_W'(square_q) + RADICAND_W'(rho_sq_q[1]);
  end

  // ---------------------------------------------------------------------------
  // Digit-by-digit root, one digit per stage
  // ---------------------------------------------------------------------------
  logic [RADICAND_W-1:0] rad_q [ROOT_STAGES+1];
  logic [     REM_W-1:0] rem_q [ROOT_STAGES+1];
  logic [    ROOT_W-1:0] part_q[ROOT_STAGES+1];

  assign rad_q[0]  = radicand_q;
  assign rem_q[0]  = '0;
  assign part_q[0] = '0;

  for (genvar st = 0; st < ROOT_STAGES; st++) begin : g_root_stage
    logic [RADICAND_W-1:0] rad;
    logic [     REM_W-1:0] rem;
    logic [     REM_W-1:0] trial;
    logic [    ROOT_W-1:0] part;

    always_comb begin
      rad   = rad_q[st];
      rem   = rem_q[st];
      part  = part_q[st];
      trial = '0;
      for (int d = 0; d < DIGITS_PER_STAGE; d++) begin
        if (st * DIGITS_PER_STAGE + d < ROOT_W) begin
          rem   = {rem[REM_W-3:0], rad[RADICAND_W-1-:2]};
          rad   = rad << 2;
          trial = REM_W'({part, 2'b01});
          if (rem >= trial) begin
            rem  = rem - trial;
            part = {part[ROOT_W-2:0], 1'b1};
          end else begin
            part = {part[ROOT_W-2:0], 1'b0};
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      rad_q[st+1]  <= rad;
      rem_q[st+1]  <= rem;
      part_q[st+1] <= part;
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding
  // ---------------------------------------------------------------------------
  // floor root q and remainder Q - q^2: the nearest root is q + 1 exactly when
  // the remainder exceeds q
  logic        [ROOT_W-1:0] floor_root;
  logic        [ REM_W-1:0] floor_rem;
  logic                     round_up;
  logic signed [ RES_W-1:0] res_down;
  logic signed [ RES_W-1:0] res_up;

  assign floor_root = part_q[ROOT_STAGES];
  assign floor_rem  = rem_q[ROOT_STAGES];
  assign round_up   = floor_rem > REM_W'(floor_root);
  assign res_down   = RES_W'(floor_rem);
  assign res_up     = RES_W'(floor_rem) - RES_W'({floor_root, 1'b1});

  always_ff @(posedge clk_i) begin
    root_o     <= floor_root + ROOT_W'(round_up);
    residual_o <= round_up ? res_up : res_down;
  end

  assign busy_o  = |valid_q;
  assign valid_o = valid_q[STAGES-1];
  assign tag_o   = tag_q[STAGES-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(stages_cover_root_a, ROOT_STAGES * DIGITS_PER_STAGE >= ROOT_W)
  `ALB_ASSERT_INIT(radicand_even_a, RADICAND_W % 2 == 0)
  `ALB_ASSERT(sample_in_beam_a, valid_i |-> int'(sample_i) < BEAM_MAX)
  `ALB_ASSERT(remainder_bound_a, valid_q[STAGES-2] |-> floor_rem <= REM_W'({floor_root, 1'b0}))
  // The residual lies in (-G, G], and G = 0 only for Q = 0.
  `ALB_ASSERT(residual_bound_a, valid_o |-> (residual_o <= $signed({1'b0, root_o})
                                ) && ((residual_o > -$signed({1'b0, root_o})
                                ) || (root_o == '0 && residual_o == '0)))

endmodule

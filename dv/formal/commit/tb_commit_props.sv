// =============================================================================
// tb_commit_props.sv : register file commit properties
// =============================================================================

`include "alb_assert.svh"

module tb_commit_props
  import alb_pkg::*;
  import alb_reg_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic      [APB_ADDR_W-1:0] paddr_i,
    input logic                       psel_i,
    input logic                       penable_i,
    input logic                       pwrite_i,
    input logic                       pready_o,
    input logic                       pslverr_o,
    input logic                       commit_ready_o,
    input logic                       commit_apply_i,
    input line_cfg_t                  line_cfg_o,
    input logic                       armed,
    input line_cfg_t                  line_shadow
);

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  // A mask write is locked when its first access cycle sees an armed commit
  logic             setup;
  logic             setup_q;
  logic             apply_q;
  logic [ZONES-1:0] active_mask_q;
  logic [ZONES-1:0] shadow_mask_q;
  logic             mask_write_q;
  logic             locked_write_q;
  logic             locked_done_q;

  assign setup = psel_i && !penable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q        <= 1'b0;
      setup_q        <= 1'b0;
      mask_write_q   <= 1'b0;
      locked_write_q <= 1'b0;
      locked_done_q  <= 1'b0;
    end else begin
      apply_q       <= commit_apply_i;
      setup_q       <= setup;
      locked_done_q <= pready_o && locked_write_q;
      if (setup_q) begin
        mask_write_q   <= pwrite_i && paddr_i == REG_LINE_ZONE_MASK;
        locked_write_q <= pwrite_i && paddr_i == REG_LINE_ZONE_MASK && armed;
      end else if (pready_o) begin
        mask_write_q   <= 1'b0;
        locked_write_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    active_mask_q <= line_cfg_o.zone_mask;
    shadow_mask_q <= line_shadow.zone_mask;
  end

  // ---------------------------------------------------------------------------
  // Sequencer contract
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (commit_apply_i) begin
      apply_ready_m : assume (commit_ready_o && !apply_q);
    end
  end
`else
  `ALB_ASSERT(apply_ready_m, commit_apply_i |-> commit_ready_o && !apply_q)
`endif

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  active_after_apply_f :
  assert property (@(posedge clk_i) !rst_ni || line_cfg_o.zone_mask == active_mask_q || apply_q);
  applied_as_committed_f :
  assert property (@(posedge clk_i)
      !rst_ni || !apply_q || line_cfg_o.zone_mask == line_shadow.zone_mask);
  shadow_frozen_f :
  assert property (@(posedge clk_i) !rst_ni || !armed || line_shadow.zone_mask == shadow_mask_q);
  locked_error_f :
  assert property (@(posedge clk_i) !rst_ni || !(pready_o && locked_write_q) || pslverr_o);
  locked_no_effect_f :
  assert property (@(posedge clk_i)
      !rst_ni || !locked_done_q || line_shadow.zone_mask == shadow_mask_q);
`else
  `ALB_ASSERT(active_after_apply_a, $changed(line_cfg_o.zone_mask) |-> $past(commit_apply_i))
  `ALB_ASSERT(applied_as_committed_a, $past(commit_apply_i)
                                      |-> line_cfg_o.zone_mask == line_shadow.zone_mask)
  `ALB_ASSERT(shadow_frozen_a, armed |-> $stable(line_shadow.zone_mask))
  `ALB_ASSERT(locked_error_a, pready_o && locked_write_q |-> pslverr_o)
  `ALB_ASSERT(locked_no_effect_a, locked_done_q |-> $stable(line_shadow.zone_mask))
`endif

endmodule

// =============================================================================
// tb_commit_props.sv : register file commit properties
// =============================================================================

`include "alb_assert.svh"

module tb_commit_props
  import alb_pkg::*;
  import alb_reg_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic       [APB_ADDR_W-1:0] paddr_i,
    input logic                        psel_i,
    input logic                        penable_i,
    input logic                        pwrite_i,
    input logic                        pready_o,
    input logic                        pslverr_o,
    input logic                        commit_ready_o,
    input logic                        commit_apply_i,
    input line_cfg_t                   line_cfg_o,
    input bmode_cfg_t                  bmode_cfg_o,
    input logic                        armed,
    input line_cfg_t                   line_shadow,
    input bmode_cfg_t                  bmode_shadow,
    input logic       [  ERR_BITS-1:0] error_flags
);

  localparam int WORD_LSB = 2;
  localparam int WORD_BYTES = APB_DATA_W / 8;

  typedef logic [APB_ADDR_W-1:0] addr_t;

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  // A tracked write is locked when its first access cycle sees an armed commit
  logic                   setup;
  logic                   setup_q;
  logic                   apply_q;
  addr_t                  word_addr;
  logic                   tracked_addr;
  logic                   locked_write_q;
  logic                   locked_done_q;
  logic       [ZONES-1:0] active_mask_q;
  logic       [ZONES-1:0] shadow_mask_q;
  logic                   active_flag_q;
  logic                   shadow_flag_q;
  bmode_cfg_t             active_bmode_q;
  bmode_cfg_t             shadow_bmode_q;

  assign setup = psel_i && !penable_i;
  assign word_addr = {paddr_i[APB_ADDR_W-1:WORD_LSB], WORD_LSB'(0)};
  assign tracked_addr = (word_addr == REG_LINE_ZONE_MASK) || (word_addr == REG_LINE_MODE) ||
      (word_addr == REG_BMODE) ||
      ((word_addr >= TBL_GAIN) && (word_addr < TBL_GAIN + addr_t'(GAIN_POINTS * WORD_BYTES)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q        <= 1'b0;
      setup_q        <= 1'b0;
      locked_write_q <= 1'b0;
      locked_done_q  <= 1'b0;
    end else begin
      apply_q       <= commit_apply_i;
      setup_q       <= setup;
      locked_done_q <= pready_o && locked_write_q;
      if (setup_q) begin
        locked_write_q <= pwrite_i && tracked_addr && armed;
      end else if (pready_o) begin
        locked_write_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    active_mask_q  <= line_cfg_o.zone_mask;
    shadow_mask_q  <= line_shadow.zone_mask;
    active_flag_q  <= line_cfg_o.bmode;
    shadow_flag_q  <= line_shadow.bmode;
    active_bmode_q <= bmode_cfg_o;
    shadow_bmode_q <= bmode_shadow;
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
  // Zone mask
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
  locked_flag_f :
  assert property (@(posedge clk_i) !rst_ni || !locked_done_q || error_flags[ERR_LOCKED]);
`else
  `ALB_ASSERT(active_after_apply_a, $changed(line_cfg_o.zone_mask) |-> $past(commit_apply_i))
  `ALB_ASSERT(applied_as_committed_a, $past(commit_apply_i)
                                      |-> line_cfg_o.zone_mask == line_shadow.zone_mask)
  `ALB_ASSERT(shadow_frozen_a, armed |-> $stable(line_shadow.zone_mask))
  `ALB_ASSERT(locked_error_a, pready_o && locked_write_q |-> pslverr_o)
  `ALB_ASSERT(locked_no_effect_a, locked_done_q |-> $stable(line_shadow.zone_mask))
  `ALB_ASSERT(locked_flag_a, locked_done_q |-> error_flags[ERR_LOCKED])
`endif

  // ---------------------------------------------------------------------------
  // B-mode flag of LINE_MODE
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  flag_active_after_apply_f :
  assert property (@(posedge clk_i) !rst_ni || line_cfg_o.bmode == active_flag_q || apply_q);
  flag_applied_as_committed_f :
  assert property (@(posedge clk_i) !rst_ni || !apply_q || line_cfg_o.bmode == line_shadow.bmode);
  flag_shadow_frozen_f :
  assert property (@(posedge clk_i) !rst_ni || !armed || line_shadow.bmode == shadow_flag_q);
  flag_locked_no_effect_f :
  assert property (@(posedge clk_i) !rst_ni || !locked_done_q || line_shadow.bmode == shadow_flag_q);
`else
  `ALB_ASSERT(flag_active_after_apply_a, $changed(line_cfg_o.bmode) |-> $past(commit_apply_i))
  `ALB_ASSERT(flag_applied_as_committed_a, $past(commit_apply_i)
                                           |-> line_cfg_o.bmode == line_shadow.bmode)
  `ALB_ASSERT(flag_shadow_frozen_a, armed |-> $stable(line_shadow.bmode))
  `ALB_ASSERT(flag_locked_no_effect_a, locked_done_q |-> $stable(line_shadow.bmode))
`endif

  // ---------------------------------------------------------------------------
  // BMODE register and gain table
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  bmode_active_after_apply_f :
  assert property (@(posedge clk_i) !rst_ni || bmode_cfg_o == active_bmode_q || apply_q);
  bmode_applied_as_committed_f :
  assert property (@(posedge clk_i) !rst_ni || !apply_q || bmode_cfg_o == bmode_shadow);
  bmode_shadow_frozen_f :
  assert property (@(posedge clk_i) !rst_ni || !armed || bmode_shadow == shadow_bmode_q);
  bmode_locked_no_effect_f :
  assert property (@(posedge clk_i) !rst_ni || !locked_done_q || bmode_shadow == shadow_bmode_q);
`else
  `ALB_ASSERT(bmode_active_after_apply_a, $changed(bmode_cfg_o) |-> $past(commit_apply_i))
  `ALB_ASSERT(bmode_applied_as_committed_a, $past(commit_apply_i) |-> bmode_cfg_o == bmode_shadow)
  `ALB_ASSERT(bmode_shadow_frozen_a, armed |-> $stable(bmode_shadow))
  `ALB_ASSERT(bmode_locked_no_effect_a, locked_done_q |-> $stable(bmode_shadow))
`endif

endmodule

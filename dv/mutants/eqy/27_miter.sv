// =============================================================================
// 27_miter.sv : scan walk against its row 27 mutant
// =============================================================================

// Every output and every register but the window is asserted equal in the two
// copies. A window slot may differ only while the walk is disarmed, while a
// refill read is about to overwrite it, or while it stands for an entry past
// the table end (slot k holds entry idx - 2 + k). The register list follows
// alb_scan_walk and must be extended with it.

module miter_27
  import alb_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           step_i,
    input logic                           step_up_i,
    input logic                           load_i,
    input logic signed [       POS_W-1:0] count_i,
    input logic signed [       POS_W-1:0] count_prev_i,
    input logic                           reverse_i,
    input logic                           new_sweep_i,
    input logic        [    PERIOD_W-1:0] min_period_i,
    input scan_cfg_t                      scan_cfg_i,
    input logic                           scan_enable_i,
    input logic signed [       POS_W-1:0] scan_rd_data_i,
    input logic                           commit_ready_i,
    input logic                           commit_swap_i,
    input logic        [SCAN_COUNT_W-1:0] commit_count_i,
    input logic                           commit_done_i,
    input logic                           commit_scan_i,
    input logic                           credit_i,
    input logic                           line_done_i
);

  typedef struct packed {
    logic                           scan_rd_en;
    logic        [ SCAN_ADDR_W-1:0] scan_rd_addr;
    logic                           commit_apply;
    logic                           fire;
    logic signed [       POS_W-1:0] fire_position;
    logic                           fire_reverse;
    logic                           refused;
    logic                           armed;
  } walk_out_t;

  walk_out_t gold_out;
  walk_out_t gate_out;

  // ---------------------------------------------------------------------------
  // Copies
  // ---------------------------------------------------------------------------
  alb_scan_walk gold (
      .*,
      .scan_rd_en_o   (gold_out.scan_rd_en),
      .scan_rd_addr_o (gold_out.scan_rd_addr),
      .commit_apply_o (gold_out.commit_apply),
      .fire_o         (gold_out.fire),
      .fire_position_o(gold_out.fire_position),
      .fire_reverse_o (gold_out.fire_reverse),
      .refused_o      (gold_out.refused),
      .armed_o        (gold_out.armed)
  );

  alb_scan_walk_mutant gate (
      .*,
      .scan_rd_en_o   (gate_out.scan_rd_en),
      .scan_rd_addr_o (gate_out.scan_rd_addr),
      .commit_apply_o (gate_out.commit_apply),
      .fire_o         (gate_out.fire),
      .fire_position_o(gate_out.fire_position),
      .fire_reverse_o (gate_out.fire_reverse),
      .refused_o      (gate_out.refused),
      .armed_o        (gate_out.armed)
  );

  // ---------------------------------------------------------------------------
  // Registers outside the window
  // ---------------------------------------------------------------------------
  `define MITER_27_REGS(copy) { \
      copy.step_q, copy.step_up_q, copy.load_q, copy.count_q, copy.count_prev_q, \
      copy.reverse_q, copy.new_sweep_q, copy.in_flight_q, copy.credit_q, \
      copy.pend_q, copy.pend_high_q, copy.idx_q, copy.mark_q, copy.entries_q, \
      copy.last_q, copy.armed_q, copy.ends_q, copy.ends_valid_q, copy.reload_q, \
      copy.reload_count_q, copy.reload_capture_q, copy.reload_slot_q, \
      copy.table_change_q, copy.busy_q, copy.frame_q, copy.since_q, copy.apply_q, \
      copy.fire_q, copy.refused_q, copy.fire_position_q, copy.fire_reverse_q}

  // ---------------------------------------------------------------------------
  // Window slots allowed to differ
  // ---------------------------------------------------------------------------
  logic [3:0] slot_free;

  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      slot_free[slot] = !gold.armed_q ||
                        ({2'b0, gold.idx_q} + 12'(slot) >= {2'b0, gold.entries_q} + 12'd2);
    end
    slot_free[3] = slot_free[3] || (gold.pend_q && gold.pend_high_q);
    slot_free[0] = slot_free[0] || (gold.pend_q && !gold.pend_high_q);
  end

  // ---------------------------------------------------------------------------
  // Start and environment
  // ---------------------------------------------------------------------------
  // The scan count changes only in the cycle of a table change or during the
  // reload of the end entries that follows it. The walk asserts the armed part
  // of this (count_change_seen_a).
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
      assume (gold.ends_q == gate.ends_q);
      assume (gold.fire_position_q == gate.fire_position_q);
      assume (gold.fire_reverse_q == gate.fire_reverse_q);
    end
  end

  always_comb begin
    if (rst_ni && (scan_cfg_i.count != gold.entries_q)) begin
      assume (gold.table_changed || gold.reload_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    assert (gold_out == gate_out);
    assert (`MITER_27_REGS(gold) == `MITER_27_REGS(gate));
    assert (!gold.armed_q || gold.idx_q <= gold.entries_q);
    assert (!gold.armed_q || !gold.reload_q);
    for (int slot = 0; slot < 4; slot++) begin
      assert (slot_free[slot] || gold.window_q[slot] == gate.window_q[slot]);
    end
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  // The copies part in slot 3 and still fire alike afterwards
  logic parted_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (gold.armed_q && gold.window_q[3] != gate.window_q[3]) begin
      parted_q <= 1'b1;
    end
  end

  always_comb begin
    cover (gold.armed_q && gold.window_q[3] != gate.window_q[3]);
    cover (parted_q && gold_out.fire && gold.reverse_q);
  end

endmodule

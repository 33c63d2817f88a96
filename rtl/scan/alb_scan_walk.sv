// =============================================================================
// alb_scan_walk.sv : scan table walk, arming, commit and firing decisions
// =============================================================================

`include "alb_assert.svh"

module alb_scan_walk
  import alb_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           step_i,
    input  logic                           step_up_i,
    input  logic                           load_i,
    input  logic signed [       POS_W-1:0] count_i,
    input  logic signed [       POS_W-1:0] count_prev_i,
    input  logic                           reverse_i,
    input  logic                           new_sweep_i,
    input  logic        [    PERIOD_W-1:0] min_period_i,
    input  scan_cfg_t                      scan_cfg_i,
    input  logic                           scan_enable_i,
    output logic                           scan_rd_en_o,
    output logic        [ SCAN_ADDR_W-1:0] scan_rd_addr_o,
    input  logic signed [       POS_W-1:0] scan_rd_data_i,
    input  logic                           commit_ready_i,
    input  logic                           commit_swap_i,
    input  logic        [SCAN_COUNT_W-1:0] commit_count_i,
    output logic                           commit_apply_o,
    input  logic                           commit_done_i,
    input  logic                           commit_scan_i,
    input  logic                           credit_i,
    input  logic                           line_done_i,
    output logic                           fire_o,
    output logic signed [       POS_W-1:0] fire_position_o,
    output logic                           fire_reverse_o,
    output logic                           refused_o,
    output logic                           armed_o
);

  localparam int SLOTS = 4;
  localparam int SLOT_W = 2;
  localparam int ENDS = 4;

  typedef logic [SCAN_COUNT_W-1:0] index_t;
  typedef logic signed [POS_W-1:0] pos_t;

  // ---------------------------------------------------------------------------
  // Step stage registers
  // ---------------------------------------------------------------------------
  logic                     step_q;
  logic                     step_up_q;
  logic                     load_q;
  pos_t                     count_q;
  pos_t                     count_prev_q;
  logic                     reverse_q;
  logic                     new_sweep_q;
  logic                     in_flight_q;
  logic                     credit_q;

  // ---------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------
  // window slot k holds entry idx - 2 + k, slots 0 and 3 may still be in flight
  pos_t   [      SLOTS-1:0] window_q;
  pos_t   [      SLOTS-1:0] window_d;
  pos_t   [      SLOTS-1:0] window_now;
  logic                     pend_q;
  logic                     pend_high_q;
  logic                     pend_d;
  logic                     pend_high_d;
  index_t                   idx_q;
  index_t                   idx_d;
  index_t                   mark_q;
  index_t                   mark_d;
  index_t                   mark_now;
  index_t                   entries_q;
  index_t                   last_q;
  index_t                   entries;
  index_t                   entry;
  logic                     armed_q;
  logic                     armed_d;
  logic                     armed_now;

  // entries 0, 1, n - 2 and n - 1 of the active table
  pos_t   [       ENDS-1:0] ends_q;
  logic                     ends_valid_q;
  logic                     reload_q;
  logic   [       SLOT_W:0] reload_count_q;
  logic                     reload_capture_q;
  logic   [     SLOT_W-1:0] reload_slot_q;
  logic                     reload_issue;
  logic                     table_changed;
  logic                     table_change_q;

  logic                     busy_q;
  logic                     frame_q;
  logic                     frame_d;
  logic   [   PERIOD_W-1:0] since_q;
  logic                     apply;
  logic                     apply_q;
  logic                     fire_q;
  logic                     refused_q;
  pos_t                     fire_position_q;
  logic                     fire_reverse_q;

  logic                     cross_up;
  logic                     cross_down;
  logic                     cross_along;
  logic                     mark_ok;
  logic                     period_ok;
  logic                     candidate;
  logic                     refuse;
  logic                     fire;
  logic                     frame_end;
  logic                     below_first;
  logic                     above_last;
  logic                     walk_rd_en;
  logic   [SCAN_ADDR_W-1:0] walk_rd_addr;
  logic   [SCAN_ADDR_W-1:0] reload_addr;

  assign entries = scan_cfg_i.count;

  // ---------------------------------------------------------------------------
  // Step stage
  // ---------------------------------------------------------------------------
  // In-flight and credit are taken in the cycle of the commit decision, so a
  // step sees the same line state for its commit and for its crossing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q       <= 1'b0;
      step_up_q    <= 1'b0;
      load_q       <= 1'b0;
      count_q      <= '0;
      count_prev_q <= '0;
      reverse_q    <= 1'b0;
      new_sweep_q  <= 1'b0;
      in_flight_q  <= 1'b0;
      credit_q     <= 1'b0;
    end else begin
      step_q       <= step_i;
      step_up_q    <= step_up_i;
      load_q       <= load_i;
      count_q      <= count_i;
      count_prev_q <= count_prev_i;
      reverse_q    <= reverse_i;
      new_sweep_q  <= new_sweep_i;
      in_flight_q  <= busy_q || fire;
      credit_q     <= credit_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  // The frame flag takes the crossing stage first and the reversal of the
  // younger step after it, which is the order of the two steps.
  assign frame_d = ((frame_q && !fire) || frame_end) || (step_i && new_sweep_i);

  // The decision is registered, so the register file applies the set one cycle
  // later. In that cycle the sequencer already runs on the committed set, which
  // it takes from the commit port, and the younger step crosses with it.
  assign apply = commit_ready_i && !apply_q && !(busy_q || fire) && (!scan_enable_i || frame_d);

  assign commit_apply_o = apply_q;

  // ---------------------------------------------------------------------------
  // End entries
  // ---------------------------------------------------------------------------
  assign table_changed = table_change_q;
  assign reload_issue = reload_q && (reload_count_q < (SLOT_W + 1)'(ENDS));

  // The end entries are addressed from the count of the previous cycle, so no
  // path runs from the commit port to the RAM address. That count differs
  // only in the apply cycle of a new count, whose read is dropped because the
  // table changed.
  always_comb begin
    unique case (reload_count_q[SLOT_W-1:0])
      2'd0: reload_addr = '0;
      2'd1: reload_addr = (entries_q >= 2) ? SCAN_ADDR_W'(1) : '0;
      2'd2: reload_addr = (entries_q >= 2) ? SCAN_ADDR_W'(entries_q - 2) : '0;
      default: reload_addr = (entries_q >= 1) ? SCAN_ADDR_W'(entries_q - 1) : '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q        <= '0;
      last_q           <= '1;
      table_change_q   <= 1'b0;
      reload_q         <= 1'b1;
      reload_count_q   <= '0;
      reload_capture_q <= 1'b0;
      reload_slot_q    <= '0;
      ends_valid_q     <= 1'b0;
    end else begin
      entries_q        <= entries;
      last_q           <= entries - 1'b1;
      table_change_q   <= apply && (commit_swap_i || (commit_count_i != entries));
      reload_capture_q <= reload_issue && !table_changed;
      reload_slot_q    <= reload_count_q[SLOT_W-1:0];
      if (table_changed) begin
        reload_q       <= 1'b1;
        reload_count_q <= '0;
        ends_valid_q   <= 1'b0;
      end else if (reload_issue) begin
        reload_count_q <= reload_count_q + 1'b1;
      end else if (reload_q && !reload_capture_q) begin
        reload_q     <= 1'b0;
        ends_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (reload_capture_q) begin
      ends_q[reload_slot_q] <= scan_rd_data_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Crossing stage
  // ---------------------------------------------------------------------------
  assign armed_now = armed_q && !table_changed && !load_q && scan_enable_i;

  always_comb begin
    window_now = window_q;
    if (pend_q && pend_high_q) begin
      window_now[3] = scan_rd_data_i;
    end
    if (pend_q && !pend_high_q) begin
      window_now[0] = scan_rd_data_i;
    end
  end

  assign cross_up   = armed_now && step_q && step_up_q && (idx_q < entries_q) &&
                      (window_q[2] == count_q);
  assign cross_down = armed_now && step_q && !step_up_q && (idx_q != '0) &&
                      (window_q[1] == count_prev_q);
  assign entry = cross_up ? idx_q : idx_q - 1'b1;

  // The crossed entry is idx_q forward and idx_q - 1 in reverse, and the
  // checks below compare idx_q itself to keep the subtraction off the firing
  // path. A new sweep passes every entry, since idx_q never exceeds the count.
  assign cross_along = reverse_q ? cross_down : cross_up;
  assign mark_now = new_sweep_q ? (reverse_q ? entries_q : '0) : mark_q;
  assign mark_ok = new_sweep_q || (reverse_q ? (idx_q <= mark_q) : (idx_q >= mark_q));
  assign period_ok = since_q >= min_period_i;
  assign candidate = cross_along && (!reverse_q || scan_cfg_i.bidirectional) && mark_ok;
  assign refuse = candidate && (in_flight_q || !period_ok || !credit_q);
  assign fire = candidate && !refuse;
  assign frame_end = cross_along && (reverse_q ? (idx_q == index_t'(1)) : (idx_q == last_q));

  assign below_first = count_q < ends_q[0];
  assign above_last = count_q >= ends_q[3];

  always_comb begin
    armed_d      = armed_now;
    idx_d        = idx_q;
    mark_d       = mark_now;
    window_d     = window_now;
    pend_d       = 1'b0;
    pend_high_d  = 1'b0;
    walk_rd_en   = 1'b0;
    walk_rd_addr = '0;
    if (cross_up) begin
      idx_d        = idx_q + 1'b1;
      window_d     = {window_now[3], window_now[3:1]};
      walk_rd_addr = SCAN_ADDR_W'(idx_q + 2'd2);
      walk_rd_en   = ({1'b0, idx_q} + (SCAN_COUNT_W + 1)'(2)) < {1'b0, entries_q};
      pend_d       = walk_rd_en;
      pend_high_d  = 1'b1;
    end else if (cross_down) begin
      idx_d        = idx_q - 1'b1;
      window_d     = {window_now[2:0], window_now[0]};
      walk_rd_addr = SCAN_ADDR_W'(idx_q - 2'd3);
      walk_rd_en   = idx_q >= 3;
      pend_d       = walk_rd_en;
      pend_high_d  = 1'b0;
    end
    if (candidate) begin
      mark_d = reverse_q ? entry : entry + 1'b1;
    end

    // Arming puts the mark at the table end the count stands at. A sweep that
    // is moving away from that end then fires nothing until it turns.
    if (!armed_now && scan_enable_i && ends_valid_q && !reload_q && !table_changed &&
        (entries_q != '0) && (below_first || above_last)) begin
      armed_d = 1'b1;
      if (below_first) begin
        idx_d    = '0;
        window_d = {ends_q[1], ends_q[0], ends_q[0], ends_q[0]};
        mark_d   = '0;
      end else begin
        idx_d    = entries_q;
        window_d = {ends_q[3], ends_q[3], ends_q[3], ends_q[2]};
        mark_d   = entries_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q     <= 1'b0;
      idx_q       <= '0;
      mark_q      <= '0;
      pend_q      <= 1'b0;
      pend_high_q <= 1'b0;
    end else begin
      armed_q     <= armed_d;
      idx_q       <= idx_d;
      mark_q      <= mark_d;
      pend_q      <= pend_d;
      pend_high_q <= pend_high_d;
    end
  end

  always_ff @(posedge clk_i) begin
    window_q <= window_d;
  end

  assign scan_rd_en_o   = reload_issue || walk_rd_en;
  assign scan_rd_addr_o = reload_issue ? reload_addr : walk_rd_addr;

  // ---------------------------------------------------------------------------
  // Line state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      frame_q   <= 1'b1;
      since_q   <= '1;
      apply_q   <= 1'b0;
      fire_q    <= 1'b0;
      refused_q <= 1'b0;
    end else begin
      busy_q    <= (busy_q && !line_done_i) || fire;
      frame_q   <= frame_d;
      apply_q   <= apply;
      fire_q    <= fire;
      refused_q <= refuse;
      if (fire) begin
        since_q <= PERIOD_W'(1);
      end else if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      fire_position_q <= cross_up ? window_q[2] : window_q[1];
      fire_reverse_q  <= cross_down;
    end
  end

  assign fire_o          = fire_q;
  assign fire_position_o = fire_position_q;
  assign fire_reverse_o  = fire_reverse_q;
  assign refused_o       = refused_q;
  assign armed_o         = armed_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT(index_in_table_a, armed_q |-> idx_q <= entries_q)
  `ALB_ASSERT(one_crossing_a, !(cross_up && cross_down))
  `ALB_ASSERT(port_shared_a, !(reload_issue && walk_rd_en))
  `ALB_ASSERT(walk_armed_a, walk_rd_en |-> armed_q)
  `ALB_ASSERT(fire_idle_a, fire |-> !busy_q)
  `ALB_ASSERT(apply_ready_a, commit_apply_o |-> commit_ready_i && !busy_q)
  `ALB_ASSERT(apply_once_a, commit_apply_o |=> !commit_apply_o)
  `ALB_ASSERT(done_after_apply_a, commit_apply_o |=> commit_done_i)
  `ALB_ASSERT(scan_as_offered_a, commit_done_i |-> commit_scan_i == $past(commit_swap_i, 2))
  `ALB_ASSERT(entry_in_mark_a, candidate |-> (reverse_q ? (entry < mark_now) : (entry >= mark_now)))
  `ALB_ASSERT(frame_end_entry_a,
              frame_end |-> (reverse_q ? (entry == '0) : (entry == entries_q - 1'b1)))
  `ALB_ASSERT(count_change_seen_a, armed_q && (entries != entries_q) |-> table_changed)
  `ALB_ASSERT(reload_count_current_a,
              reload_issue && (reload_count_q != '0) && !table_changed |-> entries_q == entries)
  `ALB_ASSERT(fire_period_a, fire |-> since_q >= min_period_i)
  `ALB_ASSERT(arm_with_ends_a, !armed_q && armed_d |-> ends_valid_q)
  `ALB_ASSERT(empty_never_armed_a, entries_q == '0 |-> !armed_q)

  `ALB_COVER(cov_refused_in_flight, candidate && in_flight_q)
  `ALB_COVER(cov_refused_period, candidate && !period_ok)
  `ALB_COVER(cov_refused_credit, candidate && !credit_q)
  `ALB_COVER(cov_frame_end_reversal, step_i && new_sweep_i)
  `ALB_COVER(cov_frame_end_table, frame_end)

endmodule

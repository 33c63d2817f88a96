// =============================================================================
// tb_formal_scan.sv : proof harness of the scan sequencer
// =============================================================================

module tb_formal_scan
  import alb_pkg::*;
#(
    parameter  build_e BUILD     = BUILD_LARGE,
    localparam int     NUM_RINGS = rings_of(BUILD),
    localparam int     SPC       = spc_of(BUILD)
) (
    input logic                     clk_i,
    input logic                     enc_a,
    input logic                     enc_b,
    input logic                     enc_index,
    input line_cfg_t                line_cfg_in,
    input zone_cfg_t    [ZONES-1:0] zone_cfg_in,
    input code_cfg_t    [ZONES-1:0] code_cfg_in,
    input doppler_cfg_t             doppler_cfg_in,
    input scan_cfg_t                scan_cfg_in,
    input enc_cfg_t                 enc_cfg,
    input logic                     scan_enable,
    input logic                     enc_preset,
    input logic signed  [POS_W-1:0] scan_rd_data,
    input logic                     commit_ready,
    input line_cfg_t                commit_line,
    input zone_cfg_t    [ZONES-1:0] commit_zone,
    input code_cfg_t    [ZONES-1:0] commit_code,
    input doppler_cfg_t             commit_doppler,
    input scan_cfg_t                commit_scan_cfg,
    input logic                     commit_swap,
    input logic                     credit,
    input logic                     firing_done,
    input logic                     line_done
);

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // ---------------------------------------------------------------------------
  // Active set and commit port
  // ---------------------------------------------------------------------------
  // The active set is free at reset and takes the committed set at the edge
  // that ends the cycle of commit_apply_o, as the register file does. The
  // committed set holds still while commit_ready is high.
  logic                     apply;
  logic                     apply_q;
  logic                     swap_q;
  logic                     ready_q;
  line_cfg_t                line_cfg;
  line_cfg_t                line_cfg_q;
  zone_cfg_t    [ZONES-1:0] zone_cfg;
  zone_cfg_t    [ZONES-1:0] zone_cfg_q;
  code_cfg_t    [ZONES-1:0] code_cfg;
  code_cfg_t    [ZONES-1:0] code_cfg_q;
  doppler_cfg_t             doppler_cfg;
  doppler_cfg_t             doppler_cfg_q;
  scan_cfg_t                scan_cfg;
  scan_cfg_t                scan_cfg_q;
  line_cfg_t                commit_line_q;
  zone_cfg_t    [ZONES-1:0] commit_zone_q;
  code_cfg_t    [ZONES-1:0] commit_code_q;
  doppler_cfg_t             commit_doppler_q;
  scan_cfg_t                commit_scan_cfg_q;
  logic                     commit_swap_q;

  assign line_cfg = started_q ? line_cfg_q : line_cfg_in;
  assign zone_cfg = started_q ? zone_cfg_q : zone_cfg_in;
  assign code_cfg = started_q ? code_cfg_q : code_cfg_in;
  assign doppler_cfg = started_q ? doppler_cfg_q : doppler_cfg_in;
  assign scan_cfg = started_q ? scan_cfg_q : scan_cfg_in;

  always_comb begin
    if (!started_q) begin
      mask_set_m : assume (line_cfg_in.zone_mask != '0);
    end
    if (commit_ready) begin
      commit_mask_set_m : assume (commit_line.zone_mask != '0);
    end
    if (rst_ni && ready_q && commit_ready) begin
      commit_frozen_m :
      assume (commit_line == commit_line_q && commit_zone == commit_zone_q &&
              commit_code == commit_code_q && commit_doppler == commit_doppler_q &&
              commit_scan_cfg == commit_scan_cfg_q &&
              commit_swap == commit_swap_q);
    end
  end

  always_ff @(posedge clk_i) begin
    apply_q           <= apply && rst_ni;
    swap_q            <= apply && commit_swap;
    ready_q           <= commit_ready && rst_ni;
    line_cfg_q        <= apply ? commit_line : line_cfg;
    zone_cfg_q        <= apply ? commit_zone : zone_cfg;
    code_cfg_q        <= apply ? commit_code : code_cfg;
    doppler_cfg_q     <= apply ? commit_doppler : doppler_cfg;
    scan_cfg_q        <= apply ? commit_scan_cfg : scan_cfg;
    commit_line_q     <= commit_line;
    commit_zone_q     <= commit_zone;
    commit_code_q     <= commit_code;
    commit_doppler_q  <= commit_doppler;
    commit_scan_cfg_q <= commit_scan_cfg;
    commit_swap_q     <= commit_swap;
  end

  // ---------------------------------------------------------------------------
  // Design and properties
  // ---------------------------------------------------------------------------
  fire_t                         fire;
  line_meta_t                    meta;
  logic                          scan_rd_en;
  logic        [SCAN_ADDR_W-1:0] scan_rd_addr;
  logic                          in_flight;
  logic                          ev_fired;
  logic                          ev_refused;
  logic                          ev_illegal;
  logic                          pri_late;
  logic                          ev_pri_late;
  logic signed [      POS_W-1:0] enc_position;
  logic signed [      POS_W-1:0] index_position;
  logic        [           31:0] line_number;
  logic        [           31:0] timestamp;
  logic                          scan_armed;
  logic                          reverse;

  alb_scan_seq #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enc_a_i          (enc_a),
      .enc_b_i          (enc_b),
      .enc_index_i      (enc_index),
      .line_cfg_i       (line_cfg),
      .zone_cfg_i       (zone_cfg),
      .code_cfg_i       (code_cfg),
      .doppler_cfg_i    (doppler_cfg),
      .scan_cfg_i       (scan_cfg),
      .enc_cfg_i        (enc_cfg),
      .scan_enable_i    (scan_enable),
      .enc_preset_i     (enc_preset),
      .scan_rd_en_o     (scan_rd_en),
      .scan_rd_addr_o   (scan_rd_addr),
      .scan_rd_data_i   (scan_rd_data),
      .commit_ready_i   (commit_ready),
      .commit_line_i    (commit_line),
      .commit_zone_i    (commit_zone),
      .commit_scan_cfg_i(commit_scan_cfg),
      .commit_swap_i    (commit_swap),
      .commit_apply_o   (apply),
      .commit_done_i    (apply_q),
      .commit_scan_i    (apply_q && swap_q),
      .credit_i         (credit),
      .firing_done_i    (firing_done),
      .line_done_i      (line_done),
      .fire_o           (fire),
      .meta_o           (meta),
      .ev_fired_o       (ev_fired),
      .ev_refused_o     (ev_refused),
      .ev_illegal_o     (ev_illegal),
      .pri_late_o       (pri_late),
      .ev_pri_late_o    (ev_pri_late),
      .enc_position_o   (enc_position),
      .index_position_o (index_position),
      .line_number_o    (line_number),
      .timestamp_o      (timestamp),
      .line_in_flight_o (in_flight),
      .scan_armed_o     (scan_armed),
      .reverse_o        (reverse)
  );

  tb_scan_props #(
      .NUM_RINGS(NUM_RINGS)
  ) u_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .line_cfg_i      (line_cfg),
      .code_cfg_i      (code_cfg),
      .doppler_cfg_i   (doppler_cfg),
      .fire_o          (fire),
      .meta_o          (meta),
      .firing_done_i   (firing_done),
      .line_done_i     (line_done),
      .commit_ready_i  (commit_ready),
      .commit_apply_o  (apply),
      .line_in_flight_o(in_flight),
      .pri_late_o      (pri_late),
      .ev_pri_late_o   (ev_pri_late)
  );

  // ---------------------------------------------------------------------------
  // Internal invariants
  // ---------------------------------------------------------------------------
  fire_idle_f :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.u_walk.fire || !u_dut.u_walk.busy_q);
  done_ends_line_f :
  assert property (@(posedge clk_i)
      !rst_ni || !line_done || (in_flight && !u_dut.firing_q && !u_dut.pending));

  // An end entry that is kept was addressed from the count in use
  reload_count_current_f :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.u_walk.reload_issue ||
      u_dut.u_walk.reload_count_q == '0 || u_dut.u_walk.table_changed ||
      u_dut.u_walk.entries_q == u_dut.u_walk.entries);

  // ---------------------------------------------------------------------------
  // Member lemmas
  // ---------------------------------------------------------------------------
  // They tie the ensemble state of the sequencer to the property module, so
  // the member properties close by induction.
  member_idle_l :
  assert property (@(posedge clk_i) !rst_ni || in_flight || fire.valid ||
      (!u_dut.pending && !u_dut.firing_q && !u_dut.waiting_q && !u_dut.holding_q &&
       !u_props.firing_q && !u_props.owed_q));
  member_busy_l :
  assert property (@(posedge clk_i) !rst_ni || !(in_flight || fire.valid || u_dut.start) ||
      u_dut.u_walk.busy_q);
  member_firing_l :
  assert property (@(posedge clk_i) !rst_ni ||
      (u_dut.firing_q == (u_props.firing_q || fire.valid) && (!u_props.firing_q || in_flight)));
  member_clock_l :
  assert property (@(posedge clk_i) !rst_ni || u_dut.elapsed_q == u_props.clock_q);
  member_due_l :
  assert property (@(posedge clk_i) !rst_ni || u_dut.target_q == u_props.due_q);
  member_rest_l :
  assert property (@(posedge clk_i) !rst_ni || u_dut.dead_q == u_props.rest_q);
  member_latest_l :
  assert property (@(posedge clk_i) !rst_ni || fire.valid ||
      (u_props.member_q == fire.member && u_props.final_q == fire.last_member &&
       u_props.member_end_q == fire.last));
  member_final_l :
  assert property (@(posedge clk_i) !rst_ni || (fire.valid && fire.line_first) ||
      u_dut.final_member_q == u_props.member_last_q);
  member_last_l :
  assert property (@(posedge clk_i) !rst_ni ||
      (fire.last_member == (fire.member == u_dut.final_member_q) &&
       fire.member <= u_dut.final_member_q));
  member_in_member_l :
  assert property (@(posedge clk_i) !rst_ni || u_dut.in_member == !fire.last);
  member_owed_l :
  assert property (@(posedge clk_i) !rst_ni || !u_props.owed_q || fire.valid ||
      (!u_dut.firing_q && !u_dut.in_member && u_dut.more_members && in_flight));
  member_waiting_l :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.waiting_q ||
      (u_dut.dead_q != '0 && u_dut.pending && !u_dut.firing_q && !fire.valid && in_flight &&
       (u_dut.in_member || u_props.owed_q)));
  member_owed_wait_l :
  assert property (@(posedge clk_i) !rst_ni || !u_props.owed_q || u_props.rest_q == '0 ||
      u_dut.waiting_q);
  member_hold_l :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.holding_q ||
      (u_props.ready && !fire.valid && u_props.clock_q < u_props.due_q));
  member_ready_l :
  assert property (@(posedge clk_i) !rst_ni || !u_props.ready || fire.valid || u_dut.holding_q);
  member_rings_l :
  assert property (@(posedge clk_i) !rst_ni || u_dut.rings_q == '0 ||
      (u_dut.remain_q == '0 && !u_dut.shot_b_q));

  // ---------------------------------------------------------------------------
  // Progress lemmas
  // ---------------------------------------------------------------------------
  // They tie the wait count to the dead-time count, the sequencer's waiting
  // state and the due time, so the progress properties close by induction.
  localparam int WIDE_W = PRI_W + MEMBER_W + 2;

  logic [WIDE_W-1:0] clock_wide;
  logic [WIDE_W-1:0] due_wide;
  logic [WIDE_W-1:0] pri_wide;
  logic [WIDE_W-1:0] wait_wide;

  assign clock_wide = WIDE_W'(u_props.clock_q);
  assign due_wide   = WIDE_W'(u_props.due_q);
  assign pri_wide   = WIDE_W'(doppler_cfg.pri);
  assign wait_wide  = WIDE_W'(u_props.wait_q);

  progress_rest_l :
  assert property (@(posedge clk_i) !rst_ni || !(u_props.step_owed_q || u_props.owed_q) ||
      (u_props.wait_q != '0 && ((u_props.wait_q <= u_props.step_bound) ?
       WIDE_W'(u_props.rest_q) == WIDE_W'(u_props.step_bound - u_props.wait_q) :
       u_props.rest_q == '0)));
  progress_step_l :
  assert property (@(posedge clk_i) !rst_ni || !u_props.step_owed_q || fire.valid ||
      (!u_props.owed_q && !u_props.member_end_q && u_dut.in_member && !u_dut.firing_q &&
       in_flight && (u_props.rest_q == '0 || u_dut.waiting_q)));
  progress_clock_l :
  assert property (@(posedge clk_i) !rst_ni || !u_props.line_open_q || u_props.clock_q == '1 ||
      clock_wide + pri_wide >= due_wide + 1'b1);
  progress_member_l :
  assert property (@(posedge clk_i) !rst_ni || !u_props.owed_q || fire.valid ||
      u_props.clock_q == '1 || clock_wide + pri_wide >= due_wide + wait_wide + 1'b1);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // a coded shot B earlier in the line
  logic coded_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coded_b_q <= 1'b0;
    end else if (fire.valid) begin
      coded_b_q <= !fire.first && (coded_b_q || (fire.shot == SHOT_B && fire.coded));
    end
  end

  second_firing_c :
  cover property (@(posedge clk_i) rst_ni && fire.valid && !fire.first);
  shot_b_c :
  cover property (@(posedge clk_i) rst_ni && fire.valid && fire.shot == SHOT_B && fire.last);
  invert_shot_b_c :
  cover property (@(posedge clk_i) rst_ni && fire.valid && fire.invert && fire.last);
  invert_after_pair_c :
  cover property (@(posedge clk_i) rst_ni && fire.valid && fire.invert && coded_b_q);
  apply_after_line_c :
  cover property (@(posedge clk_i) rst_ni && apply && line_number != '0);
  member_on_due_c :
  cover property (@(posedge clk_i) rst_ni && fire.valid && fire.first && fire.member == 4'd2 &&
      !ev_pri_late && doppler_cfg.pri > 20'd3);
  member_late_c :
  cover property (@(posedge clk_i) rst_ni && ev_pri_late && fire.member == 4'd2);
  compound_last_look_c :
  cover property (@(posedge clk_i) rst_ni && fire.valid && fire.first && fire.last_member &&
      fire.member == 4'd2 && line_cfg.compound);
  shot_b_on_bound_c :
  cover property (@(posedge clk_i) rst_ni && fire.valid && u_props.shot_b_owed &&
      line_cfg.dead_time != '0 && u_props.wait_q == u_props.step_bound);
  member_on_bound_c :
  cover property (@(posedge clk_i) rst_ni && fire.valid && u_props.owed_q &&
      u_props.member_bound > u_props.step_bound && u_props.wait_q == u_props.member_bound);
  sta_third_ring_c :
  cover property (@(posedge clk_i) rst_ni && fire.valid && fire.sta && fire.last &&
      u_props.shots_q == 4'd2 && fire.tx_ring == RING_W'(NUM_RINGS - 1));

endmodule

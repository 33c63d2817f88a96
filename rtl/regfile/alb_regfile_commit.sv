// =============================================================================
// alb_regfile_commit.sv : commit arming, checks and ramp increments
// =============================================================================

`include "alb_assert.svh"

module alb_regfile_commit
  import alb_pkg::*;
  import alb_reg_pkg::*;
#(
    parameter int NUM_RINGS = 8
) (
    input  logic                                          clk_i,
    // The assertion macros read rst_ni in disable iff, beside the async reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                          commit_req_i,
    input  logic                                          refill_i,
    // Frozen shadow set
    input  line_cfg_t                                     line_cfg_i,
    input  ring_cfg_t     [  NUM_RINGS-1:0]               ring_cfg_i,
    input  zone_cfg_t     [      ZONES-1:0]               zone_cfg_i,
    input  code_cfg_t     [      ZONES-1:0]               code_cfg_i,
    input  scan_cfg_t                                     scan_cfg_i,
    input  doppler_cfg_t                                  doppler_cfg_i,
    input  compound_cfg_t                                 compound_cfg_i,
    // Scan entries of the shadow half
    output logic                                          check_req_o,
    output logic          [SCAN_ADDR_W-1:0]               check_addr_o,
    input  logic                                          check_gnt_i,
    input  logic signed   [      POS_W-1:0]               check_data_i,
    // Handshake with the sequencer
    input  logic                                          commit_apply_i,
    input  logic                                          line_in_flight_i,
    output logic                                          apply_o,
    output logic                                          ready_o,
    output logic                                          done_o,
    output logic                                          armed_o,
    output logic                                          refused_o,
    output logic          [ CAUSE_BITS-1:0]               cause_o,
    output logic          [  NUM_RINGS-1:0][WEIGHT_W-1:0] ramp_inc_o,
    output logic          [      ZONES-1:0][WEIGHT_W-1:0] blend_inc_o
);

  localparam int ITEMS = NUM_RINGS + ZONES;
  localparam int ITEM_W = $clog2(ITEMS + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_WAIT,
    ST_CHECK,
    ST_READY
  } state_e;

  state_e state_q;
  logic   check_start;
  logic   checking;

  assign checking = (state_q == ST_CHECK);

  // ---------------------------------------------------------------------------
  // Checks on registers
  // ---------------------------------------------------------------------------
  logic [CAUSE_BITS-1:0] static_cause;
  logic [CAUSE_BITS-1:0] static_cause_q;
  logic                  doppler_bad;
  logic                  sta_bad;
  logic                  compound_bad;
  logic                  bmode_bad;

  // The first fired zone starts at depth 0 whatever its start_depth holds.
  always_comb begin
    logic                       seen_first;
    logic                       seen_second;
    logic        [  RAMP_W-1:0] prev_start;
    logic        [    RAMP_W:0] prev_end;
    logic signed [   SAG_W-1:0] sag;
    logic        [RHO_SQ_W-1:0] rho_sq;

    static_cause                   = '0;
    seen_first                     = 1'b0;
    seen_second                    = 1'b0;
    prev_start                     = '0;
    prev_end                       = '0;

    static_cause[CAUSE_EMPTY_MASK] = (line_cfg_i.zone_mask == '0);

    for (int z = 0; z < ZONES; z++) begin
      if (line_cfg_i.zone_mask[z]) begin
        if (seen_first) begin
          if ((zone_cfg_i[z].start_depth == '0) ||
              ({1'b0, zone_cfg_i[z].start_depth} >= line_cfg_i.samples) ||
              (zone_cfg_i[z].start_depth <= prev_start)) begin
            static_cause[CAUSE_ZONE_ORDER] = 1'b1;
          end
        end
        if (seen_second && ({1'b0, zone_cfg_i[z].start_depth} < prev_end)) begin
          static_cause[CAUSE_OVERLAP] = 1'b1;
        end
        prev_start  = seen_first ? zone_cfg_i[z].start_depth : '0;
        seen_second = seen_first;
        seen_first  = 1'b1;
        prev_end    = {1'b0, zone_cfg_i[z].start_depth} + {1'b0, zone_cfg_i[z].blend_len};
      end
    end

    static_cause[CAUSE_LENGTH] = (line_cfg_i.samples < DEPTH_W'(LINE_MIN)) ||
        (line_cfg_i.samples > DEPTH_W'(LINE_MAX)) ||
        (line_cfg_i.samples[$clog2(LINE_STEP)-1:0] != '0);

    static_cause[CAUSE_MODE] = (line_cfg_i.mode == MODE_IQ) && (line_cfg_i.decim == DECIM_RSVD);

    static_cause[CAUSE_SCAN] = (scan_cfg_i.count > SCAN_COUNT_W'(SCAN_ENTRIES));

    // Code sets of fired coded zones, whose counts are stored up to 31. A
    // sign code vanishes from the second harmonic, so a coded zone is never
    // inverted.
    for (int z = 0; z < ZONES; z++) begin
      if (line_cfg_i.zone_mask[z] && code_cfg_i[z].coded) begin
        if ((code_cfg_i[z].chips == '0) ||
            code_cfg_i[z].inverted ||
            (code_cfg_i[z].chips > CHIP_COUNT_W'(CHIPS_MAX)) ||
            (code_cfg_i[z].chip_len == '0) ||
            (code_cfg_i[z].chip_len > CHIP_LEN_W'(CHIP_LEN_MAX))) begin
          static_cause[CAUSE_CODE] = 1'b1;
        end
        for (int j = 0; j < CHIPS_MAX; j++) begin
          if ((CHIP_COUNT_W'(j) < code_cfg_i[z].chips) &&
              ((code_cfg_i[z].code_a[j] == PULSE_RSVD) ||
               (code_cfg_i[z].paired && (code_cfg_i[z].code_b[j] == PULSE_RSVD)))) begin
            static_cause[CAUSE_CODE] = 1'b1;
          end
        end
      end
    end

    for (int r = 0; r < NUM_RINGS; r++) begin
      sag    = ring_cfg_i[r].sag;
      rho_sq = ring_cfg_i[r].rho_sq;
      if ((sag < SAG_W'(SAG_MIN)) || (sag > SAG_W'(SAG_MAX)) ||
          !(((rho_sq == '0) && (sag <= 0)) || (rho_sq >= RHO_SQ_W'(RHO_SQ_MIN)))) begin
        static_cause[CAUSE_GEOMETRY] = 1'b1;
      end
    end

    static_cause[CAUSE_DOPPLER] = line_cfg_i.doppler && doppler_bad;

    static_cause[CAUSE_STA] = line_cfg_i.sta && sta_bad;

    static_cause[CAUSE_COMPOUND] = line_cfg_i.compound && compound_bad;

    static_cause[CAUSE_BMODE] = line_cfg_i.bmode && bmode_bad;
  end

  // ---------------------------------------------------------------------------
  // Synthetic transmit aperture
  // ---------------------------------------------------------------------------
  logic sta_zone_count_bad;
  logic sta_zone_code_bad;

  assign sta_zone_count_bad = (line_cfg_i.zone_mask == '0) ||
      ((line_cfg_i.zone_mask & (line_cfg_i.zone_mask - ZONES'(1))) != '0);

  always_comb begin
    sta_zone_code_bad = 1'b0;
    for (int z = 0; z < ZONES; z++) begin
      if (line_cfg_i.zone_mask[z] &&
          (code_cfg_i[z].coded || code_cfg_i[z].paired || code_cfg_i[z].inverted)) begin
        sta_zone_code_bad = 1'b1;
      end
    end
  end

  assign sta_bad = (line_cfg_i.sta_mask == '0) || sta_zone_count_bad || sta_zone_code_bad ||
      line_cfg_i.doppler;

  // ---------------------------------------------------------------------------
  // Doppler ensemble
  // ---------------------------------------------------------------------------
  // The cell count and the gate rules need D, so a reserved decimation code
  // is left to the MODE cause.
  localparam int GATE_CODE_MAX = (1 << GATE_W) - 1;

  logic [DEPTH_W-1:0] cells;
  logic               cells_misaligned;
  logic               cells_bad;

  always_comb begin
    unique case (line_cfg_i.decim)
      DECIM_4: cells = line_cfg_i.samples >> 2;
      DECIM_8: cells = line_cfg_i.samples >> 3;
      default: cells = line_cfg_i.samples >> 1;
    endcase
  end

  always_comb begin
    cells_misaligned = 1'b0;
    for (int b = 0; b < GATE_CODE_MAX; b++) begin
      if (GATE_W'(b) < doppler_cfg_i.gate) begin
        cells_misaligned |= cells[b];
      end
    end
  end

  assign cells_bad = (line_cfg_i.decim != DECIM_RSVD) &&
      ((cells > DEPTH_W'(DOP_CELLS)) || cells_misaligned);

  assign doppler_bad = (line_cfg_i.mode == MODE_RF) || (line_cfg_i.decim == DECIM_2) ||
      cells_bad || (doppler_cfg_i.ensemble < ENSEMBLE_W'(doppler_cfg_i.wall) + ENSEMBLE_W'(2)) ||
      (doppler_cfg_i.ensemble > ENSEMBLE_W'(MEMBERS_MAX));

  // ---------------------------------------------------------------------------
  // Compound line
  // ---------------------------------------------------------------------------
  // The window end is compared with C = N / D only when D is defined, as for
  // the Doppler cell rules.
  logic window_bad;

  assign window_bad = (CCELL_COUNT_W'(compound_cfg_i.win_start) >= compound_cfg_i.win_end) ||
      ((line_cfg_i.decim != DECIM_RSVD) && (DEPTH_W'(compound_cfg_i.win_end) > cells));

  assign compound_bad = (line_cfg_i.mode == MODE_RF) || (line_cfg_i.decim == DECIM_2) ||
      (doppler_cfg_i.ensemble < ENSEMBLE_W'(2)) ||
      (doppler_cfg_i.ensemble > ENSEMBLE_W'(MEMBERS_MAX)) || window_bad ||
      (compound_cfg_i.shift > COMPOUND_SHIFT_W'(COMPOUND_SHIFT_MAX)) || line_cfg_i.doppler ||
      line_cfg_i.sta;

  // ---------------------------------------------------------------------------
  // B-mode line
  // ---------------------------------------------------------------------------
  assign bmode_bad = (line_cfg_i.mode == MODE_RF) || line_cfg_i.doppler;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      static_cause_q <= '0;
    end else begin
      static_cause_q <= static_cause;
    end
  end

  // ---------------------------------------------------------------------------
  // Scan entries strictly ascending
  // ---------------------------------------------------------------------------
  logic        [SCAN_COUNT_W-1:0] scan_index_q;
  logic                           scan_pending_q;
  logic                           scan_first_q;
  logic signed [       POS_W-1:0] scan_prev_q;
  logic                           scan_bad_q;
  logic                           scan_issue;
  logic                           scan_skip;
  logic                           scan_done;
  logic        [SCAN_COUNT_W-1:0] scan_index_d;

  assign scan_skip    = static_cause_q[CAUSE_SCAN];
  assign check_req_o  = checking && !scan_skip && (scan_index_q < scan_cfg_i.count);
  assign check_addr_o = scan_index_q[SCAN_ADDR_W-1:0];
  assign scan_issue   = check_req_o && check_gnt_i;
  assign scan_index_d = check_start ? '0 : (scan_issue ? scan_index_q + 1'b1 : scan_index_q);
  assign scan_done    = !scan_pending_q && (scan_skip || (scan_index_q >= scan_cfg_i.count));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_index_q   <= '0;
      scan_pending_q <= 1'b0;
      scan_first_q   <= 1'b0;
      scan_prev_q    <= '0;
      scan_bad_q     <= 1'b0;
    end else begin
      scan_pending_q <= scan_issue;
      scan_index_q   <= scan_index_d;
      if (check_start) begin
        scan_bad_q <= 1'b0;
      end else if (scan_issue) begin
        scan_first_q <= (scan_index_q == '0);
      end
      if (scan_pending_q) begin
        scan_prev_q <= check_data_i;
        if (!scan_first_q && (check_data_i <= scan_prev_q)) begin
          scan_bad_q <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ramp increments
  // ---------------------------------------------------------------------------
  logic [  ITEM_W-1:0]               item_q;
  logic                              div_start;
  logic                              div_busy;
  logic                              div_done;
  logic [WEIGHT_W-1:0]               div_quotient;
  logic [  RAMP_W-1:0]               div_length;
  logic                              div_all_done;
  logic [   ITEMS-1:0][WEIGHT_W-1:0] inc_q;

  assign div_all_done = (item_q == ITEM_W'(ITEMS));
  assign div_start    = checking && !div_all_done && !div_busy && !div_done;

  always_comb begin
    div_length = '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (item_q == ITEM_W'(r)) begin
        div_length = ring_cfg_i[r].ramp_len;
      end
    end
    for (int z = 0; z < ZONES; z++) begin
      if (item_q == ITEM_W'(NUM_RINGS + z)) begin
        div_length = zone_cfg_i[z].blend_len;
      end
    end
  end

  alb_regfile_divider u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (div_start),
      .length_i  (div_length),
      .busy_o    (div_busy),
      .done_o    (div_done),
      .quotient_o(div_quotient)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_q <= '0;
      inc_q  <= '0;
    end else begin
      if (check_start) begin
        item_q <= '0;
      end else if (div_done) begin
        inc_q[item_q] <= div_quotient;
        item_q        <= item_q + 1'b1;
      end
    end
  end

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ramp_inc
    assign ramp_inc_o[r] = inc_q[r];
  end
  for (genvar z = 0; z < ZONES; z++) begin : g_blend_inc
    assign blend_inc_o[z] = inc_q[NUM_RINGS+z];
  end

  // ---------------------------------------------------------------------------
  // Commit sequence
  // ---------------------------------------------------------------------------
  state_e                  state_d;
  logic   [CAUSE_BITS-1:0] cause_q;
  logic   [CAUSE_BITS-1:0] cause_d;
  logic   [CAUSE_BITS-1:0] final_cause;
  logic                    check_end;
  logic                    refused_q;
  logic                    refused_d;
  logic                    done_q;
  logic                    ready_q;
  logic                    ready_d;

  assign check_start = (state_q == ST_WAIT) && !refill_i;
  assign check_end   = checking && div_all_done && scan_done;
  assign final_cause = static_cause_q | (CAUSE_BITS'(scan_bad_q) << CAUSE_SCAN);
  assign apply_o     = commit_apply_i && (state_q == ST_READY);

  // Every arm gives each next value, so that no select of the state leaves a
  // value open for synthesis.
  always_comb begin
    refused_d = 1'b0;
    unique case (state_q)
      ST_IDLE: begin
        state_d = commit_req_i ? ST_WAIT : ST_IDLE;
        cause_d = commit_req_i ? '0 : cause_q;
        ready_d = 1'b0;
      end
      ST_WAIT: begin
        state_d = check_start ? ST_CHECK : ST_WAIT;
        cause_d = cause_q;
        ready_d = 1'b0;
      end
      ST_CHECK: begin
        if (check_end && (final_cause != '0)) begin
          state_d   = ST_IDLE;
          cause_d   = final_cause;
          refused_d = 1'b1;
          ready_d   = 1'b0;
        end else if (check_end) begin
          state_d = ST_READY;
          cause_d = cause_q;
          ready_d = 1'b1;
        end else begin
          state_d = ST_CHECK;
          cause_d = cause_q;
          ready_d = 1'b0;
        end
      end
      ST_READY: begin
        state_d = apply_o ? ST_IDLE : ST_READY;
        cause_d = cause_q;
        ready_d = !apply_o;
      end
      default: begin
        state_d = ST_IDLE;
        cause_d = cause_q;
        ready_d = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= ST_IDLE;
      cause_q   <= '0;
      refused_q <= 1'b0;
      done_q    <= 1'b0;
      ready_q   <= 1'b0;
    end else begin
      state_q   <= state_d;
      cause_q   <= cause_d;
      refused_q <= refused_d;
      done_q    <= apply_o;
      ready_q   <= ready_d;
    end
  end

  assign armed_o   = (state_q != ST_IDLE);
  assign ready_o   = ready_q;
  assign refused_o = refused_q;
  assign done_o    = done_q;
  assign cause_o   = cause_q;

  logic unused_cfg;
  always_comb begin
    unused_cfg = ^{line_cfg_i.nco, line_cfg_i.min_period, line_cfg_i.dead_time,
                   line_cfg_i.blank_guard, line_cfg_i.sta_shift, scan_cfg_i.bidirectional,
                   doppler_cfg_i.pri, doppler_cfg_i.taps, compound_cfg_i.rotate_off};
    for (int z = 0; z < ZONES; z++) begin
      unused_cfg ^= ^{code_cfg_i[z].shift, code_cfg_i[z].filter};
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(items_a, ITEMS < (1 << ITEM_W))
  `ALB_ASSERT_INIT(doppler_widths_a,
                   (DOP_CELLS < (1 << DEPTH_W)) && (MEMBERS_MAX < (1 << ENSEMBLE_W)))
  `ALB_ASSERT(apply_when_ready_a, commit_apply_i |-> ready_o)
  `ALB_ASSERT(apply_idle_line_a, commit_apply_i |-> !line_in_flight_i)
  `ALB_ASSERT(check_after_refill_a, checking |-> !refill_i)
  `ALB_ASSERT(check_bounded_a, $rose(checking) |-> ##[1:1023] !checking)
  `ALB_ASSERT(scan_read_in_range_a, check_req_o |-> scan_index_q < SCAN_COUNT_W'(SCAN_ENTRIES))
  `ALB_ASSERT(ready_in_state_a, ready_q == (state_q == ST_READY))
  `ALB_ASSERT(sta_applied_legal_a, apply_o && line_cfg_i.sta |-> !sta_bad)
  `ALB_ASSERT(compound_applied_legal_a, apply_o && line_cfg_i.compound |-> !compound_bad)
  `ALB_ASSERT(bmode_applied_legal_a, apply_o && line_cfg_i.bmode |-> !bmode_bad)

  `ALB_COVER(cov_commit_applied, apply_o)
  `ALB_COVER(cov_refused_empty_mask, refused_q && cause_q[CAUSE_EMPTY_MASK])
  `ALB_COVER(cov_refused_zone_order, refused_q && cause_q[CAUSE_ZONE_ORDER])
  `ALB_COVER(cov_refused_overlap, refused_q && cause_q[CAUSE_OVERLAP])
  `ALB_COVER(cov_refused_length, refused_q && cause_q[CAUSE_LENGTH])
  `ALB_COVER(cov_refused_mode, refused_q && cause_q[CAUSE_MODE])
  `ALB_COVER(cov_refused_scan, refused_q && cause_q[CAUSE_SCAN])
  `ALB_COVER(cov_refused_geometry, refused_q && cause_q[CAUSE_GEOMETRY])
  `ALB_COVER(cov_refused_code, refused_q && cause_q[CAUSE_CODE])
  `ALB_COVER(cov_refused_doppler, refused_q && cause_q[CAUSE_DOPPLER])
  `ALB_COVER(cov_refused_sta, refused_q && cause_q[CAUSE_STA])
  `ALB_COVER(cov_refused_sta_beside_other,
             refused_q && cause_q[CAUSE_STA] && (cause_q[CAUSE_STA-1:0] != '0))
  `ALB_COVER(cov_applied_sta, apply_o && line_cfg_i.sta)
  `ALB_COVER(cov_refused_compound, refused_q && cause_q[CAUSE_COMPOUND])
  `ALB_COVER(cov_refused_compound_beside_other,
             refused_q && cause_q[CAUSE_COMPOUND] && (cause_q[CAUSE_COMPOUND-1:0] != '0))
  `ALB_COVER(cov_applied_compound, apply_o && line_cfg_i.compound)
  `ALB_COVER(cov_refused_bmode, refused_q && cause_q[CAUSE_BMODE])
  `ALB_COVER(cov_refused_bmode_beside_other,
             refused_q && cause_q[CAUSE_BMODE] && (cause_q[CAUSE_BMODE-1:0] != '0))
  `ALB_COVER(cov_applied_bmode, apply_o && line_cfg_i.bmode)

`ifndef SYNTHESIS
  // fired zones that are coded and inverted, or inverted with chip fields
  // that a coded zone could not have
  logic [ZONES-1:0] invert_clash;
  logic [ZONES-1:0] invert_loose;

  always_comb begin
    for (int z = 0; z < ZONES; z++) begin
      invert_clash[z] = line_cfg_i.zone_mask[z] && code_cfg_i[z].inverted && code_cfg_i[z].coded;
      invert_loose[z] = line_cfg_i.zone_mask[z] && code_cfg_i[z].inverted &&
          !code_cfg_i[z].coded && ((code_cfg_i[z].chips == '0) ||
          (code_cfg_i[z].chips > CHIP_COUNT_W'(CHIPS_MAX)) || (code_cfg_i[z].chip_len == '0) ||
          (code_cfg_i[z].chip_len > CHIP_LEN_W'(CHIP_LEN_MAX)));
    end
  end

  `ALB_ASSERT(invert_clash_refused_a, check_end && (invert_clash != '0) |-> final_cause[CAUSE_CODE])
  `ALB_COVER(cov_refused_code_invert, check_end && (invert_clash != '0))
  `ALB_COVER(cov_applied_invert_loose_chips, apply_o && (invert_loose != '0))
`endif

endmodule

// =============================================================================
// alb_regfile.sv : APB4 register file, configuration tables and commit
// =============================================================================

`include "alb_assert.svh"

module alb_regfile
  import alb_pkg::*;
  import alb_reg_pkg::*;
#(
    parameter int NUM_RINGS = 8,
    parameter int SPC       = 4
) (
    input  logic                                                     clk_i,
    // The assertion macros read rst_ni in disable iff, beside the async reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // APB4 slave
    input  logic          [  APB_ADDR_W-1:0]                         paddr_i,
    input  logic                                                     psel_i,
    input  logic                                                     penable_i,
    input  logic                                                     pwrite_i,
    input  logic          [  APB_DATA_W-1:0]                         pwdata_i,
    input  logic          [APB_DATA_W/8-1:0]                         pstrb_i,
    input  logic          [             2:0]                         pprot_i,
    output logic                                                     pready_o,
    output logic          [  APB_DATA_W-1:0]                         prdata_o,
    output logic                                                     pslverr_o,
    output logic                                                     irq_o,
    // Active set
    output line_cfg_t                                                line_cfg_o,
    output ring_cfg_t     [   NUM_RINGS-1:0]                         ring_cfg_o,
    output zone_cfg_t     [       ZONES-1:0]                         zone_cfg_o,
    output code_cfg_t     [       ZONES-1:0]                         code_cfg_o,
    output pattern_t      [    PATTERNS-1:0]                         pattern_o,
    output coef_t         [       BANKS-1:0][  PHASES-1:0][TAPS-1:0] fir_coef_o,
    output logic          [   NUM_RINGS-1:0][DESKEW_W-1:0]           deskew_o,
    output scan_cfg_t                                                scan_cfg_o,
    output doppler_cfg_t                                             doppler_cfg_o,
    output compound_cfg_t                                            compound_cfg_o,
    output bmode_cfg_t                                               bmode_cfg_o,
    // Immediate controls
    output enc_cfg_t                                                 enc_cfg_o,
    output logic                                                     scan_enable_o,
    output logic                                                     enc_preset_o,
    output logic                                                     tp_enable_o,
    // Scan table read port
    input  logic                                                     scan_rd_en_i,
    input  logic          [ SCAN_ADDR_W-1:0]                         scan_rd_addr_i,
    output logic signed   [       POS_W-1:0]                         scan_rd_data_o,
    // Commit handshake
    output logic                                                     commit_ready_o,
    input  logic                                                     commit_apply_i,
    output logic                                                     commit_done_o,
    output logic                                                     commit_scan_o,
    output line_cfg_t                                                commit_line_o,
    output zone_cfg_t     [       ZONES-1:0]                         commit_zone_o,
    output scan_cfg_t                                                commit_scan_cfg_o,
    output logic                                                     commit_swap_o,
    // Events
    input  logic                                                     ev_fired_i,
    input  logic                                                     ev_refused_i,
    input  logic                                                     ev_illegal_i,
    input  logic                                                     ev_focus_i,
    input  logic                                                     ev_pri_late_i,
    input  logic          [   NUM_RINGS-1:0]                         ev_tp_error_i,
    input  logic                                                     line_done_i,
    input  logic                                                     line_dropped_i,
    input  line_flags_t                                              line_flags_i,
    // Status
    input  logic signed   [       POS_W-1:0]                         enc_position_i,
    input  logic signed   [       POS_W-1:0]                         index_position_i,
    input  logic          [            31:0]                         line_number_i,
    input  logic          [            31:0]                         timestamp_i,
    input  logic                                                     line_in_flight_i,
    input  logic                                                     scan_armed_i,
    input  logic                                                     reverse_i
);

  // ===========================================================================
  // Map geometry
  // ===========================================================================
  localparam int WORD_LSB = 2;
  localparam int WORD_BYTES = APB_DATA_W / 8;
  localparam int ENC_REVERSE_RESET = 1;
  localparam int CLEAR_BITS = CLEAR_TP + 1;
  localparam int CTRL_BITS = CTRL_TP_ENABLE + 1;

  typedef logic [APB_ADDR_W-1:0] addr_t;

  function automatic logic [APB_DATA_W-1:0] strobe_merge(logic [APB_DATA_W-1:0] old_word,
                                                         logic [APB_DATA_W-1:0] new_word,
                                                         logic [WORD_BYTES-1:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int b = 0; b < WORD_BYTES; b++) begin
      merged[8*b+:8] = strobe[b] ? new_word[8*b+:8] : old_word[8*b+:8];
    end
    return merged;
  endfunction

  // ===========================================================================
  // Storage
  // ===========================================================================
  // Immediate registers
  logic          [ CTRL_BITS-1:0]                           ctrl_q;
  logic          [  ERR_BITS-1:0]                           irq_enable_q;
  logic          [  ERR_BITS-1:0]                           irq_enable_d;
  logic          [     POS_W-1:0]                           enc_preset_value_q;
  logic          [  FILTER_W-1:0]                           enc_filter_q;
  logic          [REV_DIST_W-1:0]                           enc_reverse_q;
  logic                                                     enc_preset_q;

  // Shadow set
  line_cfg_t                                                line_shadow;
  ring_cfg_t     [ NUM_RINGS-1:0]                           ring_shadow;
  zone_cfg_t     [     ZONES-1:0]                           zone_shadow;
  code_cfg_t     [     ZONES-1:0]                           code_shadow;
  pattern_t      [  PATTERNS-1:0]                           pattern_shadow;
  coef_t         [     BANKS-1:0][    PHASES-1:0][TAPS-1:0] fir_shadow;
  logic          [ NUM_RINGS-1:0][  DESKEW_W-1:0]           deskew_shadow;
  scan_cfg_t                                                scan_cfg_shadow;
  doppler_cfg_t                                             doppler_shadow;
  compound_cfg_t                                            compound_shadow;
  bmode_cfg_t                                               bmode_shadow;

  // Active set
  line_cfg_t                                                line_active;
  ring_cfg_t     [ NUM_RINGS-1:0]                           ring_active;
  zone_cfg_t     [     ZONES-1:0]                           zone_active;
  code_cfg_t     [     ZONES-1:0]                           code_active;
  pattern_t      [  PATTERNS-1:0]                           pattern_active;
  coef_t         [     BANKS-1:0][    PHASES-1:0][TAPS-1:0] fir_active;
  logic          [ NUM_RINGS-1:0][  DESKEW_W-1:0]           deskew_active;
  scan_cfg_t                                                scan_cfg_active;
  doppler_cfg_t                                             doppler_active;
  compound_cfg_t                                            compound_active;
  bmode_cfg_t                                               bmode_active;

  // Commit, scan table and event state
  logic                                                     armed;
  logic                                                     apply;
  logic                                                     refill;
  logic          [CAUSE_BITS-1:0]                           config_cause;
  logic                                                     commit_refused;
  logic          [ NUM_RINGS-1:0][  WEIGHT_W-1:0]           ramp_inc;
  logic          [     ZONES-1:0][  WEIGHT_W-1:0]           blend_inc;
  logic          [          31:0]                           cnt_fired;
  logic          [          31:0]                           cnt_refused;
  logic          [          31:0]                           cnt_dropped;
  logic          [          31:0]                           cnt_overrange;
  logic          [          31:0]                           cnt_illegal;
  logic          [ NUM_RINGS-1:0][TP_COUNT_W-1:0]           tp_errors;
  logic          [  ERR_BITS-1:0]                           error_flags;

  // ===========================================================================
  // Address decode and read data
  // ===========================================================================
  addr_t                                                    bus_addr;
  logic                                                     dec_mapped;
  logic                                                     dec_read_only;
  logic                                                     dec_shadow;
  logic                                                     dec_scan;
  logic          [APB_DATA_W-1:0]                           dec_rdata;
  logic          [APB_DATA_W-1:0]                           status_word;
  addr_t                                                    addr_q;

  assign bus_addr = addr_q;

  always_comb begin
    status_word                    = '0;
    status_word[STATUS_BUSY]       = armed || refill;
    status_word[STATUS_ARMED]      = armed;
    status_word[STATUS_REFILL]     = refill;
    status_word[STATUS_IN_FLIGHT]  = line_in_flight_i;
    status_word[STATUS_SCAN_ARMED] = scan_armed_i;
    status_word[STATUS_REVERSE]    = reverse_i;
  end

  alb_regfile_decode #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_decode (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .addr_i           (bus_addr),
      .ctrl_i           (ctrl_q),
      .irq_enable_i     (irq_enable_q),
      .enc_preset_i     (enc_preset_value_q),
      .enc_filter_i     (enc_filter_q),
      .enc_reverse_i    (enc_reverse_q),
      .status_i         (status_word),
      .error_i          (error_flags),
      .cause_i          (config_cause),
      .enc_position_i   (enc_position_i),
      .index_position_i (index_position_i),
      .line_number_i    (line_number_i),
      .timestamp_i      (timestamp_i),
      .cnt_fired_i      (cnt_fired),
      .cnt_refused_i    (cnt_refused),
      .cnt_dropped_i    (cnt_dropped),
      .cnt_overrange_i  (cnt_overrange),
      .cnt_illegal_i    (cnt_illegal),
      .tp_errors_i      (tp_errors),
      .line_shadow_i    (line_shadow),
      .ring_shadow_i    (ring_shadow),
      .zone_shadow_i    (zone_shadow),
      .code_shadow_i    (code_shadow),
      .pattern_shadow_i (pattern_shadow),
      .fir_shadow_i     (fir_shadow),
      .deskew_shadow_i  (deskew_shadow),
      .scan_cfg_shadow_i(scan_cfg_shadow),
      .doppler_shadow_i (doppler_shadow),
      .compound_shadow_i(compound_shadow),
      .bmode_shadow_i   (bmode_shadow),
      .mapped_o         (dec_mapped),
      .read_only_o      (dec_read_only),
      .shadow_o         (dec_shadow),
      .scan_o           (dec_scan),
      .rdata_o          (dec_rdata)
  );


  // ===========================================================================
  // APB transfer
  // ===========================================================================
  // The setup phase only registers the transfer. The decode and the register
  // read run in the first access cycle, so no APB input reaches the decode.
  logic                  xfer_q;
  logic                  decode_q;
  logic                  capture;
  logic                  write_q;
  logic [APB_DATA_W-1:0] wdata_q;
  logic [WORD_BYTES-1:0] strb_q;
  logic                  error_q;
  logic                  locked_q;
  logic                  scan_q;
  logic                  scan_issued_q;
  logic                  pready_q;
  logic [APB_DATA_W-1:0] rdata_q;
  logic                  scan_req;
  logic                  scan_gnt;
  logic                  scan_ack;
  logic [     POS_W-1:0] scan_apb_rdata;

  assign capture  = psel_i && !xfer_q;
  assign scan_req = decode_q ? dec_scan : (xfer_q && scan_q && !scan_issued_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xfer_q   <= 1'b0;
      decode_q <= 1'b0;
      addr_q   <= '0;
      write_q  <= 1'b0;
      wdata_q  <= '0;
      strb_q   <= '0;
    end else begin
      decode_q <= capture;
      if (capture) begin
        xfer_q  <= 1'b1;
        addr_q  <= {paddr_i[APB_ADDR_W-1:WORD_LSB], WORD_LSB'(0)};
        write_q <= pwrite_i;
        wdata_q <= pwdata_i;
        strb_q  <= pstrb_i;
      end else if (pready_q) begin
        xfer_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q       <= 1'b0;
      locked_q      <= 1'b0;
      scan_q        <= 1'b0;
      scan_issued_q <= 1'b0;
      pready_q      <= 1'b0;
      rdata_q       <= '0;
    end else begin
      pready_q <= 1'b0;
      if (decode_q) begin
        error_q       <= !dec_mapped || (write_q && dec_read_only);
        locked_q      <= write_q && dec_mapped && dec_shadow && armed;
        scan_q        <= dec_scan;
        scan_issued_q <= scan_gnt;
        rdata_q       <= dec_rdata;
        pready_q      <= !dec_scan;
      end else begin
        if (scan_gnt) begin
          scan_issued_q <= 1'b1;
        end
        if (scan_ack) begin
          rdata_q  <= APB_DATA_W'(scan_apb_rdata);
          pready_q <= 1'b1;
        end
      end
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pready_q && (error_q || locked_q);
  assign prdata_o  = rdata_q;

  // ===========================================================================
  // Register writes
  // ===========================================================================
  logic                  reg_write;
  logic [APB_DATA_W-1:0] wr_word;
  logic [APB_DATA_W-1:0] wr_bits;
  logic [APB_DATA_W-1:0] byte_mask;

  always_comb begin
    for (int b = 0; b < WORD_BYTES; b++) begin
      byte_mask[8*b+:8] = {8{strb_q[b]}};
    end
  end

  // Strobed writes merge into rdata_q, which holds the old value read in the
  // first access cycle.
  assign reg_write = pready_q && write_q && !error_q && !locked_q && !scan_q;
  assign wr_word   = strobe_merge(rdata_q, wdata_q, strb_q);
  assign wr_bits   = wdata_q & byte_mask;

  logic                  commit_req;
  logic [CLEAR_BITS-1:0] cnt_clear;
  logic [  ERR_BITS-1:0] error_clear;

  assign commit_req  = reg_write && (addr_q == REG_CMD) && wr_bits[CMD_COMMIT] && !armed;
  assign cnt_clear   = (reg_write && (addr_q == REG_CNT_CLEAR)) ? wr_bits[CLEAR_BITS-1:0] : '0;
  assign error_clear = (reg_write && (addr_q == REG_ERROR)) ? wr_bits[ERR_BITS-1:0] : '0;

  // Immediate registers
  always_comb begin
    irq_enable_d = irq_enable_q;
    if (reg_write && (addr_q == REG_IRQ_ENABLE)) begin
      irq_enable_d = wr_word[ERR_BITS-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q             <= '0;
      irq_enable_q       <= '0;
      enc_preset_value_q <= '0;
      enc_filter_q       <= '0;
      enc_reverse_q      <= REV_DIST_W'(ENC_REVERSE_RESET);
      enc_preset_q       <= 1'b0;
    end else begin
      irq_enable_q <= irq_enable_d;
      enc_preset_q <= reg_write && (addr_q == REG_CMD) && wr_bits[CMD_ENC_PRESET];
      if (reg_write) begin
        case (addr_q)
          REG_CTRL:        ctrl_q <= wr_word[CTRL_BITS-1:0];
          REG_ENC_PRESET:  enc_preset_value_q <= wr_word[POS_W-1:0];
          REG_ENC_FILTER:  enc_filter_q <= wr_word[FILTER_W-1:0];
          REG_ENC_REVERSE: enc_reverse_q <= wr_word[REV_DIST_W-1:0];
          default:         ;
        endcase
      end
    end
  end

  // Shadow and active tables
  alb_regfile_tables #(
      .NUM_RINGS(NUM_RINGS)
  ) u_tables (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .write_i          (reg_write),
      .addr_i           (addr_q),
      .wdata_i          (wr_word),
      .apply_i          (apply),
      .ramp_inc_i       (ramp_inc),
      .blend_inc_i      (blend_inc),
      .line_shadow_o    (line_shadow),
      .ring_shadow_o    (ring_shadow),
      .zone_shadow_o    (zone_shadow),
      .code_shadow_o    (code_shadow),
      .pattern_shadow_o (pattern_shadow),
      .fir_shadow_o     (fir_shadow),
      .deskew_shadow_o  (deskew_shadow),
      .scan_cfg_shadow_o(scan_cfg_shadow),
      .doppler_shadow_o (doppler_shadow),
      .compound_shadow_o(compound_shadow),
      .bmode_shadow_o   (bmode_shadow),
      .line_active_o    (line_active),
      .ring_active_o    (ring_active),
      .zone_active_o    (zone_active),
      .code_active_o    (code_active),
      .pattern_active_o (pattern_active),
      .fir_active_o     (fir_active),
      .deskew_active_o  (deskew_active),
      .scan_cfg_active_o(scan_cfg_active),
      .doppler_active_o (doppler_active),
      .compound_active_o(compound_active),
      .bmode_active_o   (bmode_active)
  );

  assign line_cfg_o = line_active;
  assign ring_cfg_o = ring_active;
  assign zone_cfg_o = zone_active;
  assign code_cfg_o = code_active;
  assign pattern_o = pattern_active;
  assign fir_coef_o = fir_active;
  assign deskew_o = deskew_active;
  assign scan_cfg_o = scan_cfg_active;
  assign doppler_cfg_o = doppler_active;
  assign compound_cfg_o = compound_active;
  assign bmode_cfg_o = bmode_active;

  assign enc_cfg_o = '{
          filter: enc_filter_q,
          reverse_distance: enc_reverse_q,
          index_preset: ctrl_q[CTRL_INDEX_PRESET],
          preset: enc_preset_value_q
      };
  assign scan_enable_o = ctrl_q[CTRL_SCAN_ENABLE];
  assign tp_enable_o = ctrl_q[CTRL_TP_ENABLE];
  assign enc_preset_o = enc_preset_q;

  // ===========================================================================
  // Scan table
  // ===========================================================================
  logic                          check_req;
  logic        [SCAN_ADDR_W-1:0] check_addr;
  logic                          check_gnt;
  logic signed [      POS_W-1:0] check_data;

  alb_regfile_scan u_scan (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .scan_rd_en_i  (scan_rd_en_i),
      .scan_rd_addr_i(scan_rd_addr_i),
      .scan_rd_data_o(scan_rd_data_o),
      .apb_req_i     (scan_req),
      .apb_addr_i    (bus_addr[WORD_LSB+:SCAN_ADDR_W]),
      .apb_write_i   (write_q && !locked_q),
      .apb_wdata_i   (wdata_q),
      .apb_strb_i    (strb_q),
      .apb_gnt_o     (scan_gnt),
      .apb_ack_o     (scan_ack),
      .apb_rdata_o   (scan_apb_rdata),
      .check_req_i   (check_req),
      .check_addr_i  (check_addr),
      .check_gnt_o   (check_gnt),
      .check_data_o  (check_data),
      .apply_i       (apply),
      .swapped_o     (commit_scan_o),
      .dirty_o       (commit_swap_o),
      .refill_o      (refill)
  );

  // ===========================================================================
  // Commit
  // ===========================================================================
  alb_regfile_commit #(
      .NUM_RINGS(NUM_RINGS)
  ) u_commit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .commit_req_i    (commit_req),
      .refill_i        (refill),
      .line_cfg_i      (line_shadow),
      .ring_cfg_i      (ring_shadow),
      .zone_cfg_i      (zone_shadow),
      .code_cfg_i      (code_shadow),
      .scan_cfg_i      (scan_cfg_shadow),
      .doppler_cfg_i   (doppler_shadow),
      .compound_cfg_i  (compound_shadow),
      .check_req_o     (check_req),
      .check_addr_o    (check_addr),
      .check_gnt_i     (check_gnt),
      .check_data_i    (check_data),
      .commit_apply_i  (commit_apply_i),
      .line_in_flight_i(line_in_flight_i),
      .apply_o         (apply),
      .ready_o         (commit_ready_o),
      .done_o          (commit_done_o),
      .armed_o         (armed),
      .refused_o       (commit_refused),
      .cause_o         (config_cause),
      .ramp_inc_o      (ramp_inc),
      .blend_inc_o     (blend_inc)
  );

  // The frozen shadow set goes with commit_ready_o, so that the sequencer can
  // use it in the cycle of its registered apply, before the active set turns.
  assign commit_line_o     = line_shadow;
  assign commit_zone_o     = zone_shadow;
  assign commit_scan_cfg_o = scan_cfg_shadow;

  // ===========================================================================
  // Counters, errors and interrupt
  // ===========================================================================
  alb_regfile_events #(
      .NUM_RINGS(NUM_RINGS)
  ) u_events (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ev_fired_i     (ev_fired_i),
      .ev_refused_i   (ev_refused_i),
      .ev_illegal_i   (ev_illegal_i),
      .ev_focus_i     (ev_focus_i),
      .ev_pri_late_i  (ev_pri_late_i),
      .ev_tp_error_i  (ev_tp_error_i),
      .line_done_i    (line_done_i),
      .line_dropped_i (line_dropped_i),
      .line_flags_i   (line_flags_i),
      .ev_config_i    (commit_refused),
      .ev_locked_i    (pready_q && locked_q),
      .cnt_clear_i    (cnt_clear),
      .error_clear_i  (error_clear),
      .irq_enable_i   (irq_enable_d),
      .cnt_fired_o    (cnt_fired),
      .cnt_refused_o  (cnt_refused),
      .cnt_dropped_o  (cnt_dropped),
      .cnt_overrange_o(cnt_overrange),
      .cnt_illegal_o  (cnt_illegal),
      .tp_errors_o    (tp_errors),
      .error_o        (error_flags),
      .irq_o          (irq_o)
  );

  // Bits that carry no function here
  logic unused_bits;
  assign unused_bits = ^{pprot_i, paddr_i[WORD_LSB-1:0], penable_i};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ALB_ASSERT_INIT(build_legal_a, build_ok(NUM_RINGS, SPC))

  // APB protocol
  `ALB_ASSERT(apb_enable_needs_select_a, penable_i |-> psel_i)
  `ALB_ASSERT(apb_setup_then_access_a, psel_i && !penable_i |=> psel_i && penable_i)
  `ALB_ASSERT(apb_access_after_setup_a, psel_i && penable_i |-> $past(psel_i))
  `ALB_ASSERT(apb_end_of_access_a, psel_i && penable_i && pready_o |=> !penable_i)
  `ALB_ASSERT(apb_stable_a, psel_i && !(penable_i && pready_o) |=> $stable(paddr_i) && $stable
                            (pwrite_i))

  // PWDATA and PSTRB carry no meaning on a read, so only a write holds them
  `ALB_ASSERT(apb_write_stable_a, psel_i && pwrite_i && !(penable_i && pready_o) |=> $stable
                                  (pwdata_i) && $stable(pstrb_i))
  `ALB_ASSERT(apb_ready_in_access_a, pready_o |-> psel_i && penable_i)
  `ALB_ASSERT(apb_error_with_ready_a, pslverr_o |-> pready_o)
  `ALB_ASSERT(decode_not_ready_a, decode_q |-> !pready_o)
  `ALB_ASSERT(register_one_wait_a, decode_q && !dec_scan |-> !pready_o ##1 pready_o)
  `ALB_ASSERT(scan_held_by_refill_a, scan_req |-> scan_gnt == !refill)
  `ALB_ASSERT(scan_two_waits_a, scan_gnt |-> !pready_o ##1 !pready_o ##1 pready_o)

  // Commit
  `ALB_ASSERT(apply_when_ready_a, commit_apply_i |-> commit_ready_o)
  `ALB_ASSERT(apply_between_lines_a, commit_apply_i |-> !line_in_flight_i)
  `ALB_ASSERT(shadow_frozen_a, armed |-> !(reg_write && (addr_q >= REG_LINE_SAMPLES)))
  `ALB_ASSERT(done_after_apply_a, apply |=> commit_done_o)
  `ALB_ASSERT(scan_swap_with_done_a, commit_scan_o |-> commit_done_o)
  `ALB_ASSERT(swap_as_offered_a, commit_apply_i |=> commit_scan_o == $past(commit_swap_o))
  `ALB_ASSERT(commit_set_frozen_a, commit_ready_o |-> $stable(commit_line_o) && $stable
                                   (commit_zone_o) && $stable(commit_scan_cfg_o))

  `ALB_COVER(cov_locked_write, pready_q && locked_q)

endmodule

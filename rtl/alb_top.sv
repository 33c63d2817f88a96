// =============================================================================
// alb_top.sv : Alaotra-BF annular-array beamformer top level
// =============================================================================

`include "alb_assert.svh"

module alb_top
  import alb_pkg::*;
  import alb_reg_pkg::*;
#(
    parameter build_e BUILD     = BUILD_LARGE,
    localparam int    NUM_RINGS = rings_of(BUILD),
    localparam int    SPC       = spc_of(BUILD)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // APB4 slave
    input  logic [APB_ADDR_W-1:0]                         paddr_i,
    input  logic                                          psel_i,
    input  logic                                          penable_i,
    input  logic                                          pwrite_i,
    input  logic [APB_DATA_W-1:0]                         pwdata_i,
    input  logic [APB_DATA_W/8-1:0]                       pstrb_i,
    input  logic [2:0]                                    pprot_i,
    output logic                                          pready_o,
    output logic [APB_DATA_W-1:0]                         prdata_o,
    output logic                                          pslverr_o,
    // Encoder
    input  logic                                          enc_a_i,
    input  logic                                          enc_b_i,
    input  logic                                          enc_index_i,
    // ADC words
    input  logic [NUM_RINGS-1:0][SPC-1:0][ADC_W-1:0]      adc_data_i,
    input  logic [NUM_RINGS-1:0][SPC-1:0]                 adc_ovr_i,
    // Pulser words
    output logic [NUM_RINGS-1:0][SPC-1:0][PULSE_W-1:0]    tx_pulse_o,
    // AXI4-Stream master
    output logic [AXIS_W-1:0]                             m_axis_tdata_o,
    output logic                                          m_axis_tvalid_o,
    input  logic                                          m_axis_tready_i,
    output logic                                          m_axis_tlast_o,
    // Interrupt
    output logic                                          irq_o
);

  // ---------------------------------------------------------------------------
  // Active configuration
  // ---------------------------------------------------------------------------
  line_cfg_t                                line_cfg;
  doppler_cfg_t                             doppler_cfg;
  compound_cfg_t                            compound_cfg;
  bmode_cfg_t                               bmode_cfg;
  ring_cfg_t [NUM_RINGS-1:0]                ring_cfg;
  zone_cfg_t [ZONES-1:0]                    zone_cfg;
  code_cfg_t [ZONES-1:0]                    code_cfg;
  pattern_t  [PATTERNS-1:0]                 pattern;
  coef_t     [BANKS-1:0][PHASES-1:0][TAPS-1:0] fir_coef;
  logic      [NUM_RINGS-1:0][DESKEW_W-1:0]  deskew;
  scan_cfg_t                                scan_cfg;
  enc_cfg_t                                 enc_cfg;
  logic                                     scan_enable;
  logic                                     enc_preset;
  logic                                     tp_enable;

  // ---------------------------------------------------------------------------
  // Scan table port and commit handshake
  // ---------------------------------------------------------------------------
  logic                                     scan_rd_en;
  logic      [SCAN_ADDR_W-1:0]              scan_rd_addr;
  logic signed [POS_W-1:0]                  scan_rd_data;
  logic                                     commit_ready;
  logic                                     commit_apply;
  logic                                     commit_done;
  logic                                     commit_scan;
  line_cfg_t                                commit_line;
  zone_cfg_t [ZONES-1:0]                    commit_zone;
  scan_cfg_t                                commit_scan_cfg;
  logic                                     commit_swap;

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  fire_t                                    fire;
  line_meta_t                               line_meta;
  logic                                     record_credit;
  logic                                     firing_done;
  logic                                     line_done;
  logic                                     line_dropped;
  line_flags_t                              line_flags;
  logic                                     pri_late;

  // ---------------------------------------------------------------------------
  // Receive datapath
  // ---------------------------------------------------------------------------
  localparam int WIN = win_samples(SPC);

  word_tag_t                                acq_tag;
  logic [NUM_RINGS-1:0][SPC-1:0][ADC_W-1:0] acq_data;
  logic                                     rx_start;
  logic [NUM_RINGS-1:0]                     line_overrange;

  word_tag_t                                delay_tag;
  delay_t [NUM_RINGS-1:0][SPC-1:0]          delay;

  word_tag_t                                win_tag;
  logic [NUM_RINGS-1:0][WIN-1:0][ADC_W-1:0] win_data;
  logic [NUM_RINGS-1:0][SPC-1:0][WIN_OFF_W-1:0] win_offset;
  logic [NUM_RINGS-1:0][SPC-1:0][PHASE_W-1:0]   win_phase;
  logic [NUM_RINGS-1:0][SPC-1:0]            win_clamp;

  word_tag_t                                fir_tag;
  logic signed [NUM_RINGS-1:0][SPC-1:0][FIR_W-1:0] fir_data;
  logic [NUM_RINGS-1:0][SPC-1:0]            fir_clamp;
  logic                                     fir_sat;

  word_tag_t                                beam_tag;
  logic signed [SPC-1:0][BEAM_W-1:0]        beam_data;
  logic                                     beam_range;
  logic                                     beam_sat;

  word_tag_t                                comp_tag;
  logic signed [SPC-1:0][BEAM_W-1:0]        comp_data;
  logic                                     comp_range;
  logic                                     comp_sat;

  word_tag_t                                line_tag;
  logic signed [SPC-1:0][BEAM_W-1:0]        line_data;
  logic                                     line_range;
  logic                                     line_sat;

  word_tag_t                                out_tag;
  logic signed [SPC-1:0][BEAM_W-1:0]        out_data;
  logic [2:0]                               out_count;
  logic                                     out_range;
  logic                                     out_sat;

  word_tag_t                                dop_tag;
  logic signed [SPC-1:0][BEAM_W-1:0]        dop_data;
  logic [2:0]                               dop_count;
  logic                                     dop_range;
  logic                                     dop_sat;

  word_tag_t                                det_tag;
  logic signed [SPC-1:0][BEAM_W-1:0]        det_data;
  logic [2:0]                               det_count;
  logic [BMODE_BYTES-1:0][BYTE_W-1:0]       det_byte;
  logic                                     det_range;
  logic                                     det_sat;

  // ---------------------------------------------------------------------------
  // Events and status
  // ---------------------------------------------------------------------------
  logic                                     ev_fired;
  logic                                     ev_refused;
  logic                                     ev_illegal;
  logic                                     ev_focus;
  logic                                     ev_pri_late;
  logic [NUM_RINGS-1:0]                     ev_tp_error;
  logic signed [POS_W-1:0]                  enc_position;
  logic signed [POS_W-1:0]                  index_position;
  logic [31:0]                              line_number;
  logic [31:0]                              timestamp;
  logic                                     line_in_flight;
  logic                                     scan_armed;
  logic                                     reverse;

  // ---------------------------------------------------------------------------
  // Register file and tables
  // ---------------------------------------------------------------------------
  alb_regfile #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_regfile (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o),
      .line_cfg_o      (line_cfg),
      .doppler_cfg_o   (doppler_cfg),
      .compound_cfg_o  (compound_cfg),
      .bmode_cfg_o     (bmode_cfg),
      .ring_cfg_o      (ring_cfg),
      .zone_cfg_o      (zone_cfg),
      .code_cfg_o      (code_cfg),
      .pattern_o       (pattern),
      .fir_coef_o      (fir_coef),
      .deskew_o        (deskew),
      .scan_cfg_o      (scan_cfg),
      .enc_cfg_o       (enc_cfg),
      .scan_enable_o   (scan_enable),
      .enc_preset_o    (enc_preset),
      .tp_enable_o     (tp_enable),
      .scan_rd_en_i    (scan_rd_en),
      .scan_rd_addr_i  (scan_rd_addr),
      .scan_rd_data_o  (scan_rd_data),
      .commit_ready_o  (commit_ready),
      .commit_apply_i  (commit_apply),
      .commit_done_o   (commit_done),
      .commit_scan_o   (commit_scan),
      .commit_line_o   (commit_line),
      .commit_zone_o   (commit_zone),
      .commit_scan_cfg_o(commit_scan_cfg),
      .commit_swap_o   (commit_swap),
      .ev_fired_i      (ev_fired),
      .ev_refused_i    (ev_refused),
      .ev_illegal_i    (ev_illegal),
      .ev_focus_i      (ev_focus),
      .ev_pri_late_i   (ev_pri_late),
      .ev_tp_error_i   (ev_tp_error),
      .line_done_i     (line_done),
      .line_dropped_i  (line_dropped),
      .line_flags_i    (line_flags),
      .enc_position_i  (enc_position),
      .index_position_i(index_position),
      .line_number_i   (line_number),
      .timestamp_i     (timestamp),
      .line_in_flight_i(line_in_flight),
      .scan_armed_i    (scan_armed),
      .reverse_i       (reverse)
  );

  // ---------------------------------------------------------------------------
  // Scan sequencer
  // ---------------------------------------------------------------------------
  alb_scan_seq #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_scan_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enc_a_i         (enc_a_i),
      .enc_b_i         (enc_b_i),
      .enc_index_i     (enc_index_i),
      .line_cfg_i      (line_cfg),
      .doppler_cfg_i   (doppler_cfg),
      .zone_cfg_i      (zone_cfg),
      .code_cfg_i      (code_cfg),
      .scan_cfg_i      (scan_cfg),
      .enc_cfg_i       (enc_cfg),
      .scan_enable_i   (scan_enable),
      .enc_preset_i    (enc_preset),
      .scan_rd_en_o    (scan_rd_en),
      .scan_rd_addr_o  (scan_rd_addr),
      .scan_rd_data_i  (scan_rd_data),
      .commit_ready_i  (commit_ready),
      .commit_line_i   (commit_line),
      .commit_zone_i   (commit_zone),
      .commit_scan_cfg_i(commit_scan_cfg),
      .commit_swap_i   (commit_swap),
      .commit_apply_o  (commit_apply),
      .commit_done_i   (commit_done),
      .commit_scan_i   (commit_scan),
      .credit_i        (record_credit),
      .firing_done_i   (firing_done),
      .line_done_i     (line_done),
      .fire_o          (fire),
      .meta_o          (line_meta),
      .ev_fired_o      (ev_fired),
      .ev_refused_o    (ev_refused),
      .ev_illegal_o    (ev_illegal),
      .ev_pri_late_o   (ev_pri_late),
      .pri_late_o      (pri_late),
      .enc_position_o  (enc_position),
      .index_position_o(index_position),
      .line_number_o   (line_number),
      .timestamp_o     (timestamp),
      .line_in_flight_o(line_in_flight),
      .scan_armed_o    (scan_armed),
      .reverse_o       (reverse)
  );

  // ---------------------------------------------------------------------------
  // Transmit generator
  // ---------------------------------------------------------------------------
  alb_tx_gen #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_tx_gen (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .fire_i    (fire),
      .zone_cfg_i(zone_cfg),
      .code_cfg_i(code_cfg),
      .pattern_i (pattern),
      .tx_pulse_o(tx_pulse_o)
  );

  // ---------------------------------------------------------------------------
  // ADC ingest
  // ---------------------------------------------------------------------------
  alb_adc_ingest #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_adc_ingest (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .adc_data_i      (adc_data_i),
      .adc_ovr_i       (adc_ovr_i),
      .fire_i          (fire),
      .line_cfg_i      (line_cfg),
      .zone_cfg_i      (zone_cfg),
      .code_cfg_i      (code_cfg),
      .pattern_i       (pattern),
      .deskew_i        (deskew),
      .tp_enable_i     (tp_enable),
      .acq_tag_o       (acq_tag),
      .acq_data_o      (acq_data),
      .rx_start_o      (rx_start),
      .line_overrange_o(line_overrange),
      .tp_error_o      (ev_tp_error)
  );

  // ---------------------------------------------------------------------------
  // Focus-law engine
  // ---------------------------------------------------------------------------
  alb_focus_law #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_focus_law (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fire_i       (fire),
      .ring_cfg_i   (ring_cfg),
      .rx_start_i   (rx_start),
      .delay_tag_o  (delay_tag),
      .delay_o      (delay),
      .focus_error_o(ev_focus)
  );

  // ---------------------------------------------------------------------------
  // Coarse delay memory
  // ---------------------------------------------------------------------------
  alb_delay_mem #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_delay_mem (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .acq_tag_i   (acq_tag),
      .acq_data_i  (acq_data),
      .delay_tag_i (delay_tag),
      .delay_i     (delay),
      .win_tag_o   (win_tag),
      .win_data_o  (win_data),
      .win_offset_o(win_offset),
      .win_phase_o (win_phase),
      .win_clamp_o (win_clamp)
  );

  // ---------------------------------------------------------------------------
  // Fractional-delay FIR bank
  // ---------------------------------------------------------------------------
  alb_fir_bank #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_fir_bank (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fire_i      (fire),
      .fir_coef_i  (fir_coef),
      .win_tag_i   (win_tag),
      .win_data_i  (win_data),
      .win_offset_i(win_offset),
      .win_phase_i (win_phase),
      .win_clamp_i (win_clamp),
      .fir_tag_o   (fir_tag),
      .fir_data_o  (fir_data),
      .fir_clamp_o (fir_clamp),
      .fir_sat_o   (fir_sat)
  );

  // ---------------------------------------------------------------------------
  // Apodization and ring summation
  // ---------------------------------------------------------------------------
  alb_apod_sum #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_apod_sum (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fire_i      (fire),
      .ring_cfg_i  (ring_cfg),
      .fir_tag_i   (fir_tag),
      .fir_data_i  (fir_data),
      .fir_clamp_i (fir_clamp),
      .fir_sat_i   (fir_sat),
      .beam_tag_o  (beam_tag),
      .beam_data_o (beam_data),
      .beam_range_o(beam_range),
      .beam_sat_o  (beam_sat)
  );

  // ---------------------------------------------------------------------------
  // Pulse compressor
  // ---------------------------------------------------------------------------
  alb_pulse_comp #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_pulse_comp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fire_i      (fire),
      .code_cfg_i  (code_cfg),
      .beam_tag_i  (beam_tag),
      .beam_data_i (beam_data),
      .beam_range_i(beam_range),
      .beam_sat_i  (beam_sat),
      .comp_tag_o  (comp_tag),
      .comp_data_o (comp_data),
      .comp_range_o(comp_range),
      .comp_sat_o  (comp_sat)
  );

  // ---------------------------------------------------------------------------
  // Zone blender
  // ---------------------------------------------------------------------------
  alb_zone_blend #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_zone_blend (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fire_i       (fire),
      .zone_cfg_i   (zone_cfg),
      .ring_cfg_i   (ring_cfg),
      .beam_tag_i   (comp_tag),
      .beam_data_i  (comp_data),
      .beam_range_i (comp_range),
      .beam_sat_i   (comp_sat),
      .line_tag_o   (line_tag),
      .line_data_o  (line_data),
      .line_range_o (line_range),
      .line_sat_o   (line_sat),
      .firing_done_o(firing_done)
  );

  // ---------------------------------------------------------------------------
  // IQ demodulator
  // ---------------------------------------------------------------------------
  alb_iq_demod #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_iq_demod (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .line_cfg_i  (line_cfg),
      .line_tag_i  (line_tag),
      .line_data_i (line_data),
      .line_range_i(line_range),
      .line_sat_i  (line_sat),
      .out_tag_o   (out_tag),
      .out_data_o  (out_data),
      .out_count_o (out_count),
      .out_range_o (out_range),
      .out_sat_o   (out_sat)
  );

  // ---------------------------------------------------------------------------
  // Doppler processor
  // ---------------------------------------------------------------------------
  alb_doppler #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_doppler (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .line_cfg_i    (line_cfg),
      .doppler_cfg_i (doppler_cfg),
      .compound_cfg_i(compound_cfg),
      .in_tag_i      (out_tag),
      .in_data_i     (out_data),
      .in_count_i    (out_count),
      .in_range_i    (out_range),
      .in_sat_i      (out_sat),
      .out_tag_o     (dop_tag),
      .out_data_o    (dop_data),
      .out_count_o   (dop_count),
      .out_range_o   (dop_range),
      .out_sat_o     (dop_sat)
  );

  // ---------------------------------------------------------------------------
  // B-mode detector
  // ---------------------------------------------------------------------------
  alb_bmode #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_bmode (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .line_cfg_i (line_cfg),
      .bmode_cfg_i(bmode_cfg),
      .in_tag_i   (dop_tag),
      .in_data_i  (dop_data),
      .in_count_i (dop_count),
      .in_range_i (dop_range),
      .in_sat_i   (dop_sat),
      .out_tag_o  (det_tag),
      .out_data_o (det_data),
      .out_count_o(det_count),
      .out_byte_o (det_byte),
      .out_range_o(det_range),
      .out_sat_o  (det_sat)
  );

  // ---------------------------------------------------------------------------
  // Line packer and output stream
  // ---------------------------------------------------------------------------
  alb_line_packer #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_line_packer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fire_i          (fire),
      .meta_i          (line_meta),
      .in_tag_i        (det_tag),
      .in_data_i       (det_data),
      .in_count_i      (det_count),
      .in_byte_i       (det_byte),
      .in_range_i      (det_range),
      .in_sat_i        (det_sat),
      .line_overrange_i(line_overrange),
      .pri_late_i      (pri_late),
      .m_axis_tdata_o  (m_axis_tdata_o),
      .m_axis_tvalid_o (m_axis_tvalid_o),
      .m_axis_tready_i (m_axis_tready_i),
      .m_axis_tlast_o  (m_axis_tlast_o),
      .credit_o        (record_credit),
      .line_done_o     (line_done),
      .line_dropped_o  (line_dropped),
      .line_flags_o    (line_flags)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(build_legal_a, build_ok(NUM_RINGS, SPC))
  `ALB_ASSERT_INIT(beam_depth_fits_a, BEAM_MAX < (1 << DEPTH_W))
  `ALB_ASSERT_INIT(beam_word_fits_a, (BEAM_MAX / SPC) + acq_extra_words(SPC) < (1 << WORD_W))
  `ALB_ASSERT(swap_between_lines_a, commit_apply |-> !line_in_flight)
  `ALB_ASSERT(first_fire_idle_a, fire.valid && fire.line_first |-> !line_in_flight)
  `ALB_ASSERT(member_fire_in_line_a, fire.valid && !fire.line_first |-> line_in_flight)
  `ALB_ASSERT(bmode_line_legal_a, line_cfg.bmode |-> line_cfg.mode == MODE_IQ && !line_cfg.doppler)
  `ALB_ASSERT(axis_hold_a, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable(
              m_axis_tdata_o) && $stable(m_axis_tlast_o))

  // Cover points
`ifndef SYNTHESIS
  // Reset is the event watched here, so this cover has no disable iff
  cov_reset_in_stalled_line :
  cover property (@(posedge clk_i) rst_ni && line_in_flight && !m_axis_tready_i ##1 !rst_ni);
  cov_reset_in_bmode_line :
  cover property (@(posedge clk_i) rst_ni && line_in_flight && line_cfg.bmode ##1 !rst_ni);
`endif

  `ALB_COVER(cov_bmode_commit_on, commit_apply && commit_line.bmode && !line_cfg.bmode)
  `ALB_COVER(cov_bmode_commit_off, commit_apply && !commit_line.bmode && line_cfg.bmode)

endmodule

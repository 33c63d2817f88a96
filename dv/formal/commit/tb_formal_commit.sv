// =============================================================================
// tb_formal_commit.sv : proof harness of the register file commit
// =============================================================================

module tb_formal_commit
  import alb_pkg::*;
  import alb_reg_pkg::*;
#(
    parameter  build_e BUILD      = BUILD_LARGE,
    localparam int     NUM_RINGS  = rings_of(BUILD),
    localparam int     SPC        = spc_of(BUILD),
    localparam int     GAIN_IDX_W = $clog2(GAIN_POINTS)
) (
    input logic                    clk_i,
    input logic                    start,
    input logic [             2:0] target,
    input logic [  GAIN_IDX_W-1:0] gain_entry,
    input logic                    write,
    input logic [  APB_DATA_W-1:0] wdata,
    input logic [APB_DATA_W/8-1:0] strb,
    input logic                    apply,
    input logic                    in_flight
);

  typedef enum logic [1:0] {
    BUS_IDLE,
    BUS_SETUP,
    BUS_ACCESS
  } bus_e;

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
  // APB master
  // ---------------------------------------------------------------------------
  // Transfers go to the zone mask, the line length, the line mode, the B-mode
  // register, any gain entry, the command and the status
  bus_e                    bus_q;
  logic [  APB_ADDR_W-1:0] paddr_q;
  logic                    pwrite_q;
  logic [  APB_DATA_W-1:0] pwdata_q;
  logic [APB_DATA_W/8-1:0] pstrb_q;
  logic [  APB_ADDR_W-1:0] target_addr;
  logic                    pready;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pslverr;

  always_comb begin
    unique case (target)
      3'd0:    target_addr = REG_LINE_ZONE_MASK;
      3'd1:    target_addr = REG_LINE_SAMPLES;
      3'd2:    target_addr = REG_CMD;
      3'd3:    target_addr = REG_LINE_MODE;
      3'd4:    target_addr = REG_BMODE;
      3'd5:    target_addr = TBL_GAIN + APB_ADDR_W'({gain_entry, 2'b00});
      default: target_addr = REG_STATUS;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_q <= BUS_IDLE;
    end else begin
      unique case (bus_q)
        BUS_IDLE:  bus_q <= start ? BUS_SETUP : BUS_IDLE;
        BUS_SETUP: bus_q <= BUS_ACCESS;
        default:   bus_q <= pready ? BUS_IDLE : BUS_ACCESS;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (bus_q == BUS_IDLE) begin
      paddr_q  <= target_addr;
      pwrite_q <= write;
      pwdata_q <= wdata;
      pstrb_q  <= strb;
    end
  end

  // ---------------------------------------------------------------------------
  // Design and properties
  // ---------------------------------------------------------------------------
  line_cfg_t                                           line_cfg;
  ring_cfg_t   [NUM_RINGS-1:0]                         ring_cfg;
  zone_cfg_t   [    ZONES-1:0]                         zone_cfg;
  code_cfg_t   [    ZONES-1:0]                         code_cfg;
  pattern_t    [ PATTERNS-1:0]                         pattern;
  coef_t       [    BANKS-1:0][  PHASES-1:0][TAPS-1:0] fir_coef;
  logic        [NUM_RINGS-1:0][DESKEW_W-1:0]           deskew;
  bmode_cfg_t                                          bmode_cfg;
  scan_cfg_t                                           scan_cfg;
  enc_cfg_t                                            enc_cfg;
  logic                                                scan_enable;
  logic                                                enc_preset;
  logic                                                tp_enable;
  logic signed [    POS_W-1:0]                         scan_rd_data;
  logic                                                commit_ready;
  logic                                                commit_done;
  logic                                                commit_scan;
  line_cfg_t                                           commit_line;
  zone_cfg_t   [    ZONES-1:0]                         commit_zone;
  scan_cfg_t                                           commit_scan_cfg;
  logic                                                commit_swap;
  logic                                                irq;

  alb_regfile #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .paddr_i          (paddr_q),
      .psel_i           (bus_q != BUS_IDLE),
      .penable_i        (bus_q == BUS_ACCESS),
      .pwrite_i         (pwrite_q),
      .pwdata_i         (pwdata_q),
      .pstrb_i          (pstrb_q),
      .pprot_i          ('0),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
      .irq_o            (irq),
      .line_cfg_o       (line_cfg),
      .ring_cfg_o       (ring_cfg),
      .zone_cfg_o       (zone_cfg),
      .code_cfg_o       (code_cfg),
      .pattern_o        (pattern),
      .fir_coef_o       (fir_coef),
      .deskew_o         (deskew),
      .bmode_cfg_o      (bmode_cfg),
      .scan_cfg_o       (scan_cfg),
      .enc_cfg_o        (enc_cfg),
      .scan_enable_o    (scan_enable),
      .enc_preset_o     (enc_preset),
      .tp_enable_o      (tp_enable),
      .scan_rd_en_i     (1'b0),
      .scan_rd_addr_i   ('0),
      .scan_rd_data_o   (scan_rd_data),
      .commit_ready_o   (commit_ready),
      .commit_apply_i   (apply),
      .commit_done_o    (commit_done),
      .commit_scan_o    (commit_scan),
      .commit_line_o    (commit_line),
      .commit_zone_o    (commit_zone),
      .commit_scan_cfg_o(commit_scan_cfg),
      .commit_swap_o    (commit_swap),
      .ev_fired_i       (1'b0),
      .ev_refused_i     (1'b0),
      .ev_illegal_i     (1'b0),
      .ev_focus_i       (1'b0),
      .ev_pri_late_i    (1'b0),
      .ev_tp_error_i    ('0),
      .line_done_i      (1'b0),
      .line_dropped_i   (1'b0),
      .line_flags_i     ('0),
      .enc_position_i   ('0),
      .index_position_i ('0),
      .line_number_i    ('0),
      .timestamp_i      ('0),
      .line_in_flight_i (in_flight),
      .scan_armed_i     (1'b0),
      .reverse_i        (1'b0)
  );

  tb_commit_props u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .paddr_i       (paddr_q),
      .psel_i        (bus_q != BUS_IDLE),
      .penable_i     (bus_q == BUS_ACCESS),
      .pwrite_i      (pwrite_q),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .commit_ready_o(commit_ready),
      .commit_apply_i(apply),
      .line_cfg_o    (line_cfg),
      .bmode_cfg_o   (bmode_cfg),
      .armed         (u_dut.armed),
      .line_shadow   (u_dut.line_shadow),
      .bmode_shadow  (u_dut.bmode_shadow),
      .error_flags   (u_dut.error_flags)
  );

  always_comb begin
    if (apply) begin
      apply_idle_m : assume (!in_flight);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // The check and the ramp divisions take hundreds of cycles, so an apply is
  // beyond a bounded cover and is seen in simulation instead
  armed_c :
  cover property (@(posedge clk_i) rst_ni && u_dut.armed);
  locked_c :
  cover property (@(posedge clk_i) rst_ni && u_props.locked_done_q);
  locked_mode_c :
  cover property (@(posedge clk_i) rst_ni && u_props.locked_done_q && paddr_q == REG_LINE_MODE);
  locked_bmode_c :
  cover property (@(posedge clk_i) rst_ni && u_props.locked_done_q && paddr_q == REG_BMODE);
  locked_gain_c :
  cover property (@(posedge clk_i)
      rst_ni && u_props.locked_done_q && paddr_q == TBL_GAIN + APB_ADDR_W'(4 * (GAIN_POINTS - 1)));

endmodule

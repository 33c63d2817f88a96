// =============================================================================
// tb_regfile.sv : register file unit testbench
// =============================================================================

`include "alb_assert.svh"

module tb_regfile
  import alb_pkg::*;
  import alb_reg_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  localparam int NUM_RINGS = rings_of(BUILD);
  localparam int SPC = spc_of(BUILD);

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int APB_TIMEOUT = 2_000;
  localparam int CHECK_LIMIT = 1_024;
  localparam int REFILL_LIMIT = 600;
  localparam int POLL_SLACK = 4;
  localparam int MAP_WORDS = 4_096;
  localparam int SCAN_BASE = 'h2000;
  localparam int SCAN_WORD = SCAN_BASE / 4;
  localparam int FIR_BASE = 'h1000;
  localparam int COUNTERS = 5;
  localparam int TP_MAX = 16'hFFFF;

  // Wait states of the access rules and the refill length after a swap
  localparam int REGISTER_WAITS = 1;
  localparam int SCAN_WAITS = 2;
  localparam int REFILL_CYCLES = 513;

  // Block version in BUILD
  localparam int VERSION_MAJOR = 1;
  localparam int VERSION_MINOR = 6;

  // Bits added for the Doppler ensemble
  localparam int PRI_LATE_BIT = 10;
  localparam int DOPPLER_CAUSE = 8;
  localparam int ERROR_ALL = 32'h7FF;

  // Bits added for the synthetic transmit aperture
  localparam int STA_CAUSE = 9;
  localparam int STA_MODE_BIT = 12;
  localparam int LINE_STA = 'h138;
  localparam logic [31:0] STA_RINGS = (1 << NUM_RINGS) - 1;
  localparam logic [31:0] STA_FIELDS = 32'h300 | STA_RINGS;

  // Bits added for the compound line
  localparam int COMPOUND_CAUSE = 10;
  localparam int COMPOUND_MODE_BIT = 16;
  localparam int COMPOUND_REG = 'h13C;
  localparam logic [31:0] COMPOUND_FIELDS = 32'hF7FF_03FF;

  // Bits added for the B-mode line
  localparam int BMODE_CAUSE = 11;
  localparam int BMODE_MODE_BIT = 20;
  localparam int BMODE_REG = 'h160;
  localparam int GAIN_BASE = 'h600;
  localparam int GAIN_ENTRIES = 33;
  localparam logic [31:0] BMODE_FIELDS = 32'hFFFF_0FFF;
  localparam logic [31:0] GAIN_FIELDS = 32'h0000_FFFF;
  localparam logic [31:0] LINE_MODE_FIELDS = 32'h0011_1131;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  logic          [  APB_ADDR_W-1:0]                         paddr;
  logic                                                     psel;
  logic                                                     penable;
  logic                                                     pwrite;
  logic          [  APB_DATA_W-1:0]                         pwdata;
  logic          [APB_DATA_W/8-1:0]                         pstrb;
  logic          [             2:0]                         pprot;
  logic                                                     pready;
  logic          [  APB_DATA_W-1:0]                         prdata;
  logic                                                     pslverr;
  logic                                                     irq;
  line_cfg_t                                                line_cfg;
  ring_cfg_t     [   NUM_RINGS-1:0]                         ring_cfg;
  zone_cfg_t     [       ZONES-1:0]                         zone_cfg;
  code_cfg_t     [       ZONES-1:0]                         code_cfg;
  pattern_t      [    PATTERNS-1:0]                         pattern;
  coef_t         [       BANKS-1:0][  PHASES-1:0][TAPS-1:0] fir_coef;
  logic          [   NUM_RINGS-1:0][DESKEW_W-1:0]           deskew;
  scan_cfg_t                                                scan_cfg;
  doppler_cfg_t                                             doppler_cfg;
  compound_cfg_t                                            compound_cfg;
  bmode_cfg_t                                               bmode_cfg;
  enc_cfg_t                                                 enc_cfg;
  logic                                                     scan_enable;
  logic                                                     enc_preset;
  logic                                                     tp_enable;
  logic                                                     scan_rd_en;
  logic          [ SCAN_ADDR_W-1:0]                         scan_rd_addr;
  logic signed   [       POS_W-1:0]                         scan_rd_data;
  logic                                                     commit_ready;
  logic                                                     commit_apply;
  logic                                                     commit_done;
  logic                                                     commit_scan;
  line_cfg_t                                                commit_line;
  zone_cfg_t     [       ZONES-1:0]                         commit_zone;
  scan_cfg_t                                                commit_scan_cfg;
  logic                                                     commit_swap;
  logic                                                     ev_fired;
  logic                                                     ev_refused;
  logic                                                     ev_illegal;
  logic                                                     ev_focus;
  logic                                                     ev_pri_late;
  logic          [   NUM_RINGS-1:0]                         ev_tp_error;
  logic                                                     line_done;
  logic                                                     line_dropped;
  line_flags_t                                              line_flags;
  logic signed   [       POS_W-1:0]                         enc_position;
  logic signed   [       POS_W-1:0]                         index_position;
  logic          [            31:0]                         line_number;
  logic          [            31:0]                         timestamp;
  logic                                                     line_in_flight;
  logic                                                     scan_armed;
  logic                                                     reverse;

  alb_regfile #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .paddr_i          (paddr),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (pprot),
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
      .scan_cfg_o       (scan_cfg),
      .doppler_cfg_o    (doppler_cfg),
      .compound_cfg_o   (compound_cfg),
      .bmode_cfg_o      (bmode_cfg),
      .enc_cfg_o        (enc_cfg),
      .scan_enable_o    (scan_enable),
      .enc_preset_o     (enc_preset),
      .tp_enable_o      (tp_enable),
      .scan_rd_en_i     (scan_rd_en),
      .scan_rd_addr_i   (scan_rd_addr),
      .scan_rd_data_o   (scan_rd_data),
      .commit_ready_o   (commit_ready),
      .commit_apply_i   (commit_apply),
      .commit_done_o    (commit_done),
      .commit_scan_o    (commit_scan),
      .commit_line_o    (commit_line),
      .commit_zone_o    (commit_zone),
      .commit_scan_cfg_o(commit_scan_cfg),
      .commit_swap_o    (commit_swap),
      .ev_fired_i       (ev_fired),
      .ev_refused_i     (ev_refused),
      .ev_illegal_i     (ev_illegal),
      .ev_focus_i       (ev_focus),
      .ev_pri_late_i    (ev_pri_late),
      .ev_tp_error_i    (ev_tp_error),
      .line_done_i      (line_done),
      .line_dropped_i   (line_dropped),
      .line_flags_i     (line_flags),
      .enc_position_i   (enc_position),
      .index_position_i (index_position),
      .line_number_i    (line_number),
      .timestamp_i      (timestamp),
      .line_in_flight_i (line_in_flight),
      .scan_armed_i     (scan_armed),
      .reverse_i        (reverse)
  );

  // ===========================================================================
  // Check bookkeeping
  // ===========================================================================
  int passed;
  int failed;
  int cycle;
  int seed;
  string phase;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("[%s] build %s seed %0d cycle %0d: %s", phase, BUILD.name(), seed, cycle, what);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_regfile: watchdog expired in %s after %0d cycles", phase, cycle);
    end
  end

  // ===========================================================================
  // Register map model
  // ===========================================================================
  typedef enum {
    K_UNMAPPED,
    K_RO,
    K_RW,
    K_WO,
    K_W1C,
    K_SH,
    K_SCAN
  } kind_e;

  class register_model;
    function kind_e kind_of(int addr);
      int offset;
      int ring;
      if (addr < 0 || addr > 'hFFFC) return K_UNMAPPED;
      case (addr)
        'h0000, 'h0004, 'h0010, 'h001C, 'h0020, 'h0028, 'h0034, 'h0038: return K_RO;
        'h0040, 'h0044, 'h0048, 'h004C, 'h0050: return K_RO;
        'h0008, 'h0018, 'h0024, 'h002C, 'h0030: return K_RW;
        'h000C, 'h0054: return K_WO;
        'h0014: return K_W1C;
        'h0100, 'h0104, 'h0108, 'h010C, 'h0110, 'h0114, 'h0118, 'h011C: return K_SH;
        'h0120, 'h0124, 'h0128, 'h012C, 'h0130, 'h0134, 'h0138, 'h013C: return K_SH;
        BMODE_REG: return K_SH;
        default: ;
      endcase
      if (addr >= 'h0060 && addr < 'h0080)
        return ((addr - 'h60) / 4 < NUM_RINGS) ? K_RO : K_UNMAPPED;
      if (addr >= 'h0140 && addr < 'h0160)
        return ((addr - 'h140) / 4 < NUM_RINGS) ? K_SH : K_UNMAPPED;
      if (addr >= 'h0200 && addr < 'h0280)
        return ((addr - 'h200) / 16 < NUM_RINGS) ? K_SH : K_UNMAPPED;
      if (addr >= 'h0300 && addr < 'h0400) begin
        offset = (addr - 'h300) % 64;
        if (offset <= 'h18) return K_SH;
        ring = (offset - 'h20) / 4;
        return (offset >= 'h20 && ring < NUM_RINGS) ? K_SH : K_UNMAPPED;
      end
      if (addr >= 'h0400 && addr < 'h0500) begin
        offset = (addr - 'h400) % 32;
        return (offset == 0 || offset >= 'h10) ? K_SH : K_UNMAPPED;
      end
      if (addr >= 'h0500 && addr < 'h0600) return K_SH;
      if (addr >= GAIN_BASE && addr < GAIN_BASE + 4 * GAIN_ENTRIES) return K_SH;
      if (addr >= 'h1000 && addr < 'h1800) return K_SH;
      if (addr >= 'h2000 && addr < 'h2800) return K_SCAN;
      return K_UNMAPPED;
    endfunction

    function logic [31:0] mask_of(int addr);
      int offset;
      case (addr)
        'h0008: return 32'h7;
        'h0018: return 32'h7FF;
        'h0024: return 32'hFF_FFFF;
        'h002C: return 32'hF;
        'h0030: return 32'hFF;
        'h0100: return 32'h1FFF;
        'h0104: return LINE_MODE_FIELDS;
        'h0108: return 32'hFFFF;
        'h010C: return 32'hF;
        'h0110: return 32'hF_FFFF;
        'h0114: return 32'hFFFF;
        'h0118: return 32'hFF;
        'h011C: return 32'h1_03FF;
        'h0120: return 32'h331F;
        'h0124: return 32'hF_FFFF;
        'h0128, 'h012C, 'h0130, 'h0134: return 32'hFFFF;
        'h0138: return STA_FIELDS;
        'h013C: return COMPOUND_FIELDS;
        BMODE_REG: return BMODE_FIELDS;
        default: ;
      endcase
      if (addr >= 'h0140 && addr < 'h0160) return 32'h1F;
      if (addr >= 'h0200 && addr < 'h0280) begin
        case ((addr - 'h200) % 16)
          0: return 32'hFF_FFFF;
          4: return 32'hFFFF;
          default: return 32'hFFF;
        endcase
      end
      if (addr >= 'h0300 && addr < 'h0400) begin
        offset = (addr - 'h300) % 64;
        if (offset == 0) return 32'h7;
        if (offset <= 'hC) return 32'hFFF;
        if (offset == 'h10) return 32'h0F01_F1F7;
        if (offset <= 'h18) return 32'hFFFF_FFFF;
        return 32'h3FF;
      end
      if (addr >= 'h0400 && addr < 'h0500) begin
        return ((addr - 'h400) % 32 == 0) ? 32'h7F : 32'hFFFF_FFFF;
      end
      if (addr >= 'h0500 && addr < 'h0600) return 32'hFFFF;
      if (addr >= GAIN_BASE && addr < GAIN_BASE + 4 * GAIN_ENTRIES) return GAIN_FIELDS;
      if (addr >= 'h1000 && addr < 'h1800) return 32'hFFFF;
      if (addr >= 'h2000 && addr < 'h2800) return 32'hFF_FFFF;
      return 32'h0;
    endfunction

    function logic [31:0] byte_mask(logic [3:0] strb);
      logic [31:0] mask;
      for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
      return mask;
    endfunction

    logic [31:0] shadow_m          [MAP_WORDS];
    logic [31:0] committed_m       [MAP_WORDS];
    logic [31:0] active_m          [MAP_WORDS];
    bit          scan_dirty_m;
    bit          committed_dirty_m;
    bit          armed_m;
    logic [11:0] cause_m;
    logic [11:0] predicted_cause_m;
    logic [10:0] error_m;
    logic [31:0] cnt_m             [ COUNTERS];
    logic [15:0] tp_m              [NUM_RINGS];
    int          refill_end_m;
    int          arm_cycle_m;
    bit          expect_preset_m;
    bit          expect_done_m;
    bit          expect_swap_m;

    function void model_reset(int now);
      for (int i = 0; i < MAP_WORDS; i++) shadow_m[i] = '0;
      shadow_m['h100/4] = 32'd1024;
      shadow_m['h10C/4] = 32'h1;
      shadow_m['h030/4] = 32'h1;
      committed_m       = shadow_m;
      active_m          = shadow_m;
      scan_dirty_m      = 0;
      committed_dirty_m = 0;
      armed_m           = 0;
      cause_m           = '0;
      predicted_cause_m = '0;
      error_m           = '0;
      for (int i = 0; i < COUNTERS; i++) cnt_m[i] = '0;
      for (int r = 0; r < NUM_RINGS; r++) tp_m[r] = '0;
      refill_end_m    = now + REFILL_LIMIT + POLL_SLACK;
      expect_preset_m = 0;
      expect_done_m   = 0;
      expect_swap_m   = 0;
    endfunction

    function logic [31:0] sext24(logic [23:0] value);
      return {{8{value[23]}}, value};
    endfunction

    // Doppler rule, applied only to a line with LINE_MODE.DOPPLER set. The
    // cell count needs D, so a reserved decimation code leaves it to MODE.
    function bit doppler_refused();
      logic [31:0] mode;
      logic [31:0] config_word;
      int          decimation;
      int          cells;
      int          members;
      int          wall;
      mode        = shadow_m['h104/4];
      config_word = shadow_m['h120/4];
      members     = config_word[4:0];
      wall        = config_word[13:12];
      if (!mode[8]) return 0;
      if (!mode[0]) return 1;
      if (mode[5:4] == 2'd0) return 1;
      if (members < wall + 2 || members > 16) return 1;
      if (mode[5:4] == 2'd3) return 0;
      decimation = (mode[5:4] == 2'd1) ? 4 : 8;
      cells      = shadow_m['h100/4] / decimation;
      return cells > 512 || cells % (1 << config_word[9:8]) != 0;
    endfunction

    // STA rule, applied only to a line with LINE_MODE.STA set. Mask bits of
    // rings the build does not have are already 0 in the shadow copy.
    function bit sta_refused();
      logic [31:0] mode;
      int          mask;
      int          zones;
      mode  = shadow_m['h104/4];
      mask  = shadow_m['h10C/4];
      zones = 0;
      if (!mode[STA_MODE_BIT]) return 0;
      if (shadow_m[LINE_STA/4][7:0] == 0 || mode[8]) return 1;
      for (int z = 0; z < 4; z++) begin
        if (mask[z]) begin
          zones++;
          if (shadow_m[('h310+64*z)/4][2:0] != 0) return 1;
        end
      end
      return zones != 1;
    endfunction

    // Compound rule, applied only to a line with LINE_MODE.COMPOUND set. A
    // reserved decimation code leaves the window end against C to MODE.
    function bit compound_refused();
      logic [31:0] mode;
      logic [31:0] fields;
      int          members;
      int          cells;
      mode    = shadow_m['h104/4];
      fields  = shadow_m[COMPOUND_REG/4];
      members = shadow_m['h120/4][4:0];
      if (!mode[COMPOUND_MODE_BIT]) return 0;
      if (!mode[0] || mode[5:4] == 2'd0) return 1;
      if (members < 2 || members > 16) return 1;
      if (fields[26:16] <= fields[9:0] || fields[30:28] > 5) return 1;
      if (mode[8] || mode[STA_MODE_BIT]) return 1;
      if (mode[5:4] == 2'd3) return 0;
      cells = shadow_m['h100/4] / ((mode[5:4] == 2'd1) ? 4 : 8);
      return int'(fields[26:16]) > cells;
    endfunction

    // B-mode rule, applied only to a line with LINE_MODE.BMODE set
    function bit bmode_refused();
      logic [31:0] mode;
      mode = shadow_m['h104/4];
      if (!mode[BMODE_MODE_BIT]) return 0;
      return !mode[0] || mode[8];
    endfunction

    // Commit checks of the specification, on the shadow copy of the model
    function logic [11:0] model_causes();
      logic [11:0] cause;
      int          samples;
      int          mask;
      int          fired;
      int          prev_start;
      int          prev_end;
      int          start;
      int          blend;
      int          count;
      int          sag;
      int          rho;
      logic [31:0] code;
      int          chips;
      int          chip_len;
      cause   = '0;
      samples = shadow_m['h100/4];
      mask    = shadow_m['h10C/4];
      if (mask == 0) cause[0] = 1;
      fired      = 0;
      prev_start = 0;
      prev_end   = 0;
      for (int z = 0; z < 4; z++) begin
        if (mask[z]) begin
          start = shadow_m[('h304+64*z)/4];
          blend = shadow_m[('h308+64*z)/4];
          if (fired >= 1 && (start == 0 || start >= samples || start <= prev_start)) cause[1] = 1;
          if (fired >= 2 && start < prev_end) cause[2] = 1;
          prev_start = (fired == 0) ? 0 : start;
          prev_end   = start + blend;
          fired++;
          code     = shadow_m[('h310+64*z)/4];
          chips    = code[8:4];
          chip_len = code[16:12];
          if (code[0]) begin
            if (chips < 1 || chips > 16 || chip_len < 1 || chip_len > 16) cause[7] = 1;
            if (code[2]) cause[7] = 1;
            for (int j = 0; j < chips && j < 16; j++) begin
              if (shadow_m[('h314+64*z)/4][2*j+:2] == 2'b10) cause[7] = 1;
              if (code[1] && shadow_m[('h318+64*z)/4][2*j+:2] == 2'b10) cause[7] = 1;
            end
          end
        end
      end
      if (samples < 64 || samples > 4096 || samples % 16 != 0) cause[3] = 1;
      if (shadow_m['h104/4][0] && shadow_m['h104/4][5:4] == 2'd3) cause[4] = 1;
      count = shadow_m['h11C/4][9:0];
      if (count > 512) begin
        cause[5] = 1;
      end else begin
        for (int i = 1; i < count; i++) begin
          if ($signed(shadow_m[SCAN_WORD+i][23:0]) <= $signed(shadow_m[SCAN_WORD+i-1][23:0])) begin
            cause[5] = 1;
          end
        end
      end
      for (int r = 0; r < NUM_RINGS; r++) begin
        rho = shadow_m[('h200+16*r)/4];
        sag = $signed(shadow_m[('h204+16*r)/4][15:0]);
        if (sag < -4096 || sag > 4095 || !((rho == 0 && sag <= 0) || rho >= (1 << 20)))
          cause[6] = 1;
      end
      cause[DOPPLER_CAUSE]  = doppler_refused();
      cause[STA_CAUSE]      = sta_refused();
      cause[COMPOUND_CAUSE] = compound_refused();
      cause[BMODE_CAUSE]    = bmode_refused();
      return cause;
    endfunction

    function void model_arm(int now);
      armed_m           = 1;
      cause_m           = '0;
      committed_m       = shadow_m;
      committed_dirty_m = scan_dirty_m;
      predicted_cause_m = model_causes();
      arm_cycle_m       = now;
    endfunction

    // Returns the expected PSLVERR
    function bit model_write(int addr, logic [31:0] data, logic [3:0] strb, bit locked, int now);
      kind_e        kind;
      logic  [31:0] bits;
      int           word;
      kind = kind_of(addr);
      bits = data & byte_mask(strb);
      word = addr / 4;
      case (kind)
        K_UNMAPPED, K_RO: return 1;
        K_SH, K_SCAN: begin
          if (locked) begin
            error_m[ERR_LOCKED] = 1;
            return 1;
          end
          shadow_m[word] = ((shadow_m[word] & ~byte_mask(strb)) | bits) & mask_of(addr);
          if (kind == K_SCAN) scan_dirty_m = 1;
          return 0;
        end
        K_RW: begin
          shadow_m[word] = ((shadow_m[word] & ~byte_mask(strb)) | bits) & mask_of(addr);
          return 0;
        end
        K_W1C: begin
          error_m = error_m & ~bits[10:0];
          return 0;
        end
        default: begin
          if (addr == 'h000C) begin
            if (bits[0] && !armed_m) model_arm(now);
            if (bits[1]) expect_preset_m = 1;
          end else begin
            for (int i = 0; i < COUNTERS; i++) if (bits[i]) cnt_m[i] = '0;
            if (bits[5]) for (int r = 0; r < NUM_RINGS; r++) tp_m[r] = '0;
          end
          return 0;
        end
      endcase
    endfunction
  endclass

  register_model m;

  // Read value of one address, for every kind but STATUS and unmapped
  function automatic logic [31:0] model_read(int addr);
    case (addr)
      'h0000: return 32'h414C_4246;
      'h0004: return (VERSION_MAJOR << 20) | (VERSION_MINOR << 16) | (SPC << 4) | NUM_RINGS;
      'h000C, 'h0054: return 0;
      'h0014: return 32'(m.error_m);
      'h001C: return 32'(m.cause_m);
      'h0020: return m.sext24(enc_position);
      'h0028: return m.sext24(index_position);
      'h0034: return timestamp;
      'h0038: return line_number;
      'h0040: return m.cnt_m[0];
      'h0044: return m.cnt_m[1];
      'h0048: return m.cnt_m[2];
      'h004C: return m.cnt_m[3];
      'h0050: return m.cnt_m[4];
      default: ;
    endcase
    if (addr >= 'h60 && addr < 'h80) return 32'(m.tp_m[(addr-'h60)/4]);
    return m.shadow_m[addr/4];
  endfunction

  // ===========================================================================
  // Expected active outputs
  // ===========================================================================
  line_cfg_t                                             exp_line;
  ring_cfg_t     [NUM_RINGS-1:0]                         exp_ring;
  zone_cfg_t     [    ZONES-1:0]                         exp_zone;
  code_cfg_t     [    ZONES-1:0]                         exp_code;
  pattern_t      [ PATTERNS-1:0]                         exp_pattern;
  coef_t         [    BANKS-1:0][  PHASES-1:0][TAPS-1:0] exp_fir;
  logic          [NUM_RINGS-1:0][DESKEW_W-1:0]           exp_deskew;
  scan_cfg_t                                             exp_scan_cfg;
  doppler_cfg_t                                          exp_doppler;
  compound_cfg_t                                         exp_compound;
  bmode_cfg_t                                            exp_bmode;

  function automatic logic [15:0] ramp_increment(int length);
    return (length == 0) ? 16'd0 : 16'(32768 / length);
  endfunction

  function automatic line_cfg_t line_of(input logic [31:0] map[MAP_WORDS]);
    line_cfg_t line;
    line.samples     = map['h100/4][12:0];
    line.mode        = mode_e'(map['h104/4][0]);
    line.doppler     = map['h104/4][8];
    line.decim       = decim_e'(map['h104/4][5:4]);
    line.nco         = map['h108/4][15:0];
    line.zone_mask   = map['h10C/4][3:0];
    line.min_period  = map['h110/4][19:0];
    line.dead_time   = map['h114/4][15:0];
    line.blank_guard = map['h118/4][7:0];
    line.sta         = map['h104/4][STA_MODE_BIT];
    line.sta_mask    = map[LINE_STA/4][7:0];
    line.sta_shift   = map[LINE_STA/4][9:8];
    line.compound    = map['h104/4][COMPOUND_MODE_BIT];
    line.bmode       = map['h104/4][BMODE_MODE_BIT];
    return line;
  endfunction

  function automatic bmode_cfg_t bmode_of(input logic [31:0] map[MAP_WORDS]);
    bmode_cfg_t bmode;
    bmode.slope       = map[BMODE_REG/4][11:0];
    bmode.floor_level = map[BMODE_REG/4][31:16];
    for (int j = 0; j < GAIN_ENTRIES; j++) bmode.gain[j] = map[(GAIN_BASE+4*j)/4][15:0];
    return bmode;
  endfunction

  function automatic compound_cfg_t compound_of(input logic [31:0] map[MAP_WORDS]);
    compound_cfg_t compound;
    compound.win_start  = map[COMPOUND_REG/4][9:0];
    compound.win_end    = map[COMPOUND_REG/4][26:16];
    compound.shift      = map[COMPOUND_REG/4][30:28];
    compound.rotate_off = map[COMPOUND_REG/4][31];
    return compound;
  endfunction

  function automatic scan_cfg_t scan_cfg_of(input logic [31:0] map[MAP_WORDS]);
    scan_cfg_t scan;
    scan.count         = map['h11C/4][9:0];
    scan.bidirectional = map['h11C/4][16];
    return scan;
  endfunction

  function automatic doppler_cfg_t doppler_of(input logic [31:0] map[MAP_WORDS]);
    doppler_cfg_t doppler;
    doppler.ensemble = map['h120/4][4:0];
    doppler.gate     = map['h120/4][9:8];
    doppler.wall     = map['h120/4][13:12];
    doppler.pri      = map['h124/4][19:0];
    for (int j = 0; j < 4; j++) doppler.taps[j] = map[('h128+4*j)/4][15:0];
    return doppler;
  endfunction

  // Zone fields that the commit port carries to the sequencer
  function automatic bit zone_fields_match(input logic [31:0] map[MAP_WORDS],
                                           zone_cfg_t [ZONES-1:0] zone);
    bit ok;
    ok = 1;
    for (int z = 0; z < ZONES; z++) begin
      ok &= zone[z].start_depth == map[('h304+64*z)/4][11:0];
      ok &= zone[z].blend_len == map[('h308+64*z)/4][11:0];
    end
    return ok;
  endfunction

  function automatic void refresh_expected();
    exp_line     = line_of(m.active_m);
    exp_scan_cfg = scan_cfg_of(m.active_m);
    exp_doppler  = doppler_of(m.active_m);
    exp_compound = compound_of(m.active_m);
    exp_bmode    = bmode_of(m.active_m);
    for (int r = 0; r < NUM_RINGS; r++) begin
      exp_deskew[r]          = m.active_m[('h140+4*r)/4][4:0];
      exp_ring[r].rho_sq     = m.active_m[('h200+16*r)/4][23:0];
      exp_ring[r].sag        = m.active_m[('h204+16*r)/4][15:0];
      exp_ring[r].join_depth = m.active_m[('h208+16*r)/4][11:0];
      exp_ring[r].ramp_len   = m.active_m[('h20C+16*r)/4][11:0];
      exp_ring[r].ramp_inc   = ramp_increment(m.active_m[('h20C+16*r)/4]);
    end
    for (int z = 0; z < ZONES; z++) begin
      exp_zone[z].pattern     = m.active_m[('h300+64*z)/4][2:0];
      exp_zone[z].start_depth = m.active_m[('h304+64*z)/4][11:0];
      exp_zone[z].blend_len   = m.active_m[('h308+64*z)/4][11:0];
      exp_zone[z].rx_origin   = m.active_m[('h30C+64*z)/4][11:0];
      exp_zone[z].blend_inc   = ramp_increment(m.active_m[('h308+64*z)/4]);
      for (int r = 0; r < MAX_RINGS; r++) begin
        exp_zone[z].tx_delay[r] = (r < NUM_RINGS) ? m.active_m[('h320+64*z+4*r)/4][9:0] : '0;
      end
    end
    for (int z = 0; z < ZONES; z++) begin
      exp_code[z].coded    = m.active_m[('h310+64*z)/4][0];
      exp_code[z].paired   = m.active_m[('h310+64*z)/4][1];
      exp_code[z].inverted = m.active_m[('h310+64*z)/4][2];
      exp_code[z].chips    = m.active_m[('h310+64*z)/4][8:4];
      exp_code[z].chip_len = m.active_m[('h310+64*z)/4][16:12];
      exp_code[z].shift    = m.active_m[('h310+64*z)/4][27:24];
      for (int j = 0; j < 16; j++) begin
        exp_code[z].code_a[j] = m.active_m[('h314+64*z)/4][2*j+:2];
        exp_code[z].code_b[j] = m.active_m[('h318+64*z)/4][2*j+:2];
      end
      for (int t = 0; t < 16; t++) begin
        exp_code[z].filter[t] = m.active_m[('h500+64*z+4*t)/4][15:0];
      end
    end
    for (int p = 0; p < PATTERNS; p++) begin
      exp_pattern[p].length = m.active_m[('h400+32*p)/4][6:0];
      for (int w = 0; w < 4; w++) begin
        for (int i = 0; i < 16; i++) begin
          exp_pattern[p].code[16*w+i] = m.active_m[('h410+32*p+4*w)/4][2*i+:2];
        end
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < PHASES; p++) begin
        for (int t = 0; t < TAPS; t++) begin
          exp_fir[b][p][t] = m.active_m[(FIR_BASE+4*(128*b+8*p+t))/4][15:0];
        end
      end
    end
  endfunction

  // ===========================================================================
  // Sequencer stand-in
  // ===========================================================================
  // Runs just after the falling edge, once the main thread has set its inputs
  // for the cycle, so that it sees the current line_in_flight.
  bit          frame_end_pending;
  int          read_rate;
  int          sweep_next;
  bit          read_pending;
  logic [23:0] read_expect;
  int          read_addr;
  int          apply_count;
  int          apply_cycle;

  always @(negedge clk) begin
    #1;
    scan_rd_en   = 1'b0;
    commit_apply = 1'b0;
    if (rst_n) begin
      if (sweep_next >= 0 && sweep_next < SCAN_ENTRIES) begin
        scan_rd_en   = 1'b1;
        scan_rd_addr = SCAN_ADDR_W'(sweep_next);
        sweep_next++;
      end else if ($urandom_range(99) < read_rate) begin
        scan_rd_en   = 1'b1;
        scan_rd_addr = SCAN_ADDR_W'($urandom_range(SCAN_ENTRIES - 1));
      end
      if (scan_rd_en) begin
        read_pending = 1;
        read_addr    = int'(scan_rd_addr);
        read_expect  = m.active_m[SCAN_WORD+int'(scan_rd_addr)][23:0];
      end

      if (frame_end_pending && commit_ready && !line_in_flight) begin
        commit_apply      = 1'b1;
        frame_end_pending = 0;
        m.active_m        = m.committed_m;
        m.armed_m         = 0;
        m.expect_done_m   = 1;
        m.expect_swap_m   = m.committed_dirty_m;
        if (m.committed_dirty_m) begin
          m.scan_dirty_m = 0;
          m.refill_end_m = cycle + REFILL_LIMIT + POLL_SLACK;
        end
        apply_count++;
        apply_cycle = cycle;
        refresh_expected();
      end
    end
  end

  // ===========================================================================
  // Output monitor
  // ===========================================================================
  bit monitor_on;

  always @(posedge clk) begin
    #1;
    if (rst_n && monitor_on) begin
      check(line_cfg === exp_line, $sformatf("line_cfg_o %h, expected %h", line_cfg, exp_line));
      check(ring_cfg === exp_ring, $sformatf("ring_cfg_o %h, expected %h", ring_cfg, exp_ring));
      check(zone_cfg === exp_zone, $sformatf("zone_cfg_o %h, expected %h", zone_cfg, exp_zone));
      check(code_cfg === exp_code, "code_cfg_o differs from the committed code sets");
      check(pattern === exp_pattern, "pattern_o differs from the committed patterns");
      check(fir_coef === exp_fir, "fir_coef_o differs from the committed coefficients");
      check(deskew === exp_deskew, $sformatf("deskew_o %h, expected %h", deskew, exp_deskew));
      check(scan_cfg === exp_scan_cfg, $sformatf(
            "scan_cfg_o %h, expected %h", scan_cfg, exp_scan_cfg));
      check(doppler_cfg === exp_doppler, $sformatf(
            "doppler_cfg_o %h, expected %h", doppler_cfg, exp_doppler));
      check(compound_cfg === exp_compound, $sformatf(
            "compound_cfg_o %h, expected %h", compound_cfg, exp_compound));
      check(bmode_cfg === exp_bmode, $sformatf("bmode_cfg_o %h, expected %h", bmode_cfg, exp_bmode
            ));
      check(
          scan_enable === m.shadow_m['h08/4][0] && enc_cfg.index_preset === m.shadow_m['h08/4][1] &&
                tp_enable === m.shadow_m['h08/4][2],
          "CTRL outputs differ from CTRL");
      check(
          enc_cfg.preset === m.shadow_m['h24/4][23:0] && enc_cfg.filter === m.shadow_m['h2C/4][3:0] &&
                enc_cfg.reverse_distance === m.shadow_m['h30/4][7:0],
          $sformatf("enc_cfg_o %h differs from the encoder registers", enc_cfg));
      check(enc_preset === m.expect_preset_m, $sformatf(
            "enc_preset_o %b, expected %b", enc_preset, m.expect_preset_m));
      m.expect_preset_m = 0;
      check(commit_done === m.expect_done_m && commit_scan === (m.expect_done_m && m.expect_swap_m),
            $sformatf(
            "commit_done_o %b commit_scan_o %b, expected %b %b",
            commit_done,
            commit_scan,
            m.expect_done_m,
            m.expect_done_m && m.expect_swap_m
            ));
      m.expect_done_m = 0;
      check(!(commit_ready && !m.armed_m), "commit_ready_o high with no commit armed");
      if (commit_ready === 1'b1) begin
        check(commit_line === line_of(m.committed_m) && commit_scan_cfg === scan_cfg_of(
              m.committed_m) && zone_fields_match(m.committed_m, commit_zone), $sformatf(
              "commit port %h %h differs from the committed set", commit_line, commit_scan_cfg));
        check(commit_swap === m.committed_dirty_m, $sformatf(
              "commit_swap_o %b, expected %b", commit_swap, m.committed_dirty_m));
      end
      check(!(commit_ready && m.predicted_cause_m != '0), $sformatf(
            "commit_ready_o high for a set with causes %b", m.predicted_cause_m));
      if (read_pending) begin
        check(scan_rd_data === read_expect, $sformatf(
              "scan port entry %0d read %h, expected %h", read_addr, scan_rd_data, read_expect));
        read_pending = 0;
      end
    end else begin
      read_pending = 0;
    end
  end

  // ===========================================================================
  // APB driver
  // ===========================================================================
  // Every task starts and ends just after a falling edge of the clock.
  typedef enum {
    HOOK_NONE,
    HOOK_ALL_EVENTS
  } hook_e;

  hook_e        hook;
  int           last_setup;
  int           last_waits;
  logic  [31:0] last_rdata;
  bit           last_err;

  task automatic drive_events(bit on);
    ev_fired     = on;
    ev_refused   = on;
    ev_illegal   = on;
    ev_focus     = on;
    ev_pri_late  = on;
    ev_tp_error  = on ? '1 : '0;
    line_done    = on;
    line_dropped = on;
    line_flags   = on ? '{overrange: 8'h01, delay_range: 1'b1, saturation: 1'b1} : '0;
  endtask

  function automatic void model_all_events();
    for (int i = 0; i < COUNTERS; i++) if (m.cnt_m[i] != '1) m.cnt_m[i]++;
    for (int r = 0; r < NUM_RINGS; r++) if (m.tp_m[r] != TP_MAX) m.tp_m[r]++;
    m.error_m[ERR_DELAY_RANGE] = 1;
    m.error_m[ERR_OVERRANGE]   = 1;
    m.error_m[ERR_SATURATION]  = 1;
    m.error_m[ERR_TP_MISMATCH] = 1;
    m.error_m[ERR_ILLEGAL]     = 1;
    m.error_m[ERR_REFUSED]     = 1;
    m.error_m[ERR_DROPPED]     = 1;
    m.error_m[ERR_FOCUS]       = 1;
    m.error_m[PRI_LATE_BIT]    = 1;
  endfunction

  // Requests run one at a time in the driver process below, so that the
  // simulator builds a single copy of the access code.
  typedef enum {
    OP_WRITE,
    OP_READ,
    OP_RAW_READ
  } op_e;

  typedef struct {
    op_e         op;
    int          addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } request_t;

  request_t requests  [$];
  int       issued;
  int       completed;

  // Access cycles of a read draw PWDATA from this generator, to leave the
  // random streams of the sequence and the driver as they were
  logic [31:0] noise_state = 32'h1;

  // xorshift, never 0 from a non-zero start
  function automatic logic [31:0] read_noise();
    noise_state ^= noise_state << 13;
    noise_state ^= noise_state >> 17;
    noise_state ^= noise_state << 5;
    return noise_state;
  endfunction

  task automatic apb_request(op_e op, int addr, logic [31:0] data, logic [3:0] strb);
    request_t request;
    request.op   = op;
    request.addr = addr;
    request.data = data;
    request.strb = strb;
    requests.push_back(request);
    issued++;
    wait (completed == issued);
  endtask

  task automatic apb_write(input int addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
    apb_request(OP_WRITE, addr, data, strb);
  endtask

  task automatic apb_read(input int addr);
    apb_request(OP_READ, addr, '0, '0);
  endtask

  task automatic apb_peek(input int addr);
    apb_request(OP_RAW_READ, addr, '0, '0);
  endtask

  task automatic check_status(logic [31:0] value);
    bit refusal_pending;
    refusal_pending = m.armed_m && (m.predicted_cause_m != '0);
    check(
        value[31:6] == '0 && value[5] === reverse && value[4] === scan_armed &&
              value[3] === line_in_flight,
        $sformatf("STATUS %h: status inputs not reflected", value));
    check(refusal_pending || value[1] === m.armed_m, $sformatf(
          "STATUS %h: ARMED expected %b", value, m.armed_m));
    check(value[0] === (value[1] | value[2]), $sformatf(
          "STATUS %h: BUSY is not ARMED | REFILL", value));
    check(cycle <= m.refill_end_m || value[2] === 1'b0, $sformatf(
          "STATUS %h: REFILL still set %0d cycles after the swap",
          value,
          cycle - m.refill_end_m + REFILL_LIMIT
          ));
  endtask

  initial begin : driver
    request_t        request;
    kind_e           kind;
    logic     [31:0] expected;
    bit              locked;
    bit              expect_err;
    forever begin
      wait (requests.size() != 0);
      request    = requests.pop_front();
      kind       = m.kind_of(request.addr & 'hFFFC);
      expected   = model_read(request.addr & 'hFFFC);
      locked     = m.armed_m;

      // Setup and access phases
      psel       = 1'b1;
      penable    = 1'b0;
      pwrite     = (request.op == OP_WRITE);
      paddr      = APB_ADDR_W'(request.addr);
      pwdata     = (request.op == OP_WRITE) ? request.data : $urandom();
      pstrb      = (request.op == OP_WRITE) ? request.strb : 4'h0;
      pprot      = 3'($urandom_range(7));
      last_setup = cycle;
      @(negedge clk);
      penable    = 1'b1;
      last_waits = 0;
      if (request.op != OP_WRITE) pwdata = read_noise();
      while (pready !== 1'b1) begin
        @(negedge clk);
        if (request.op != OP_WRITE) pwdata = read_noise();
        last_waits++;
        if (last_waits > APB_TIMEOUT) begin
          $fatal(1, "tb_regfile: APB access to %h never completed", request.addr);
        end
      end
      last_rdata = prdata;
      last_err   = pslverr;
      if (kind == K_SCAN) begin
        check(last_waits == SCAN_WAITS || (last_waits > SCAN_WAITS && cycle <= m.refill_end_m),
              $sformatf("scan access to %h took %0d wait states", request.addr, last_waits));
      end else begin
        check(last_waits == REGISTER_WAITS, $sformatf(
              "register access to %h took %0d wait states", request.addr, last_waits));
      end

      // Completion
      if (request.op == OP_WRITE) begin
        expect_err = m.model_write(request.addr, request.data, request.strb, locked, cycle);
        if (hook == HOOK_ALL_EVENTS) begin
          drive_events(1);
          model_all_events();
        end
        check(last_err === expect_err, $sformatf(
              "write %h data %h strobes %b: PSLVERR %b, expected %b",
              request.addr,
              request.data,
              request.strb,
              last_err,
              expect_err
              ));
      end else if (request.op == OP_READ) begin
        if (kind == K_UNMAPPED) begin
          check(last_err === 1'b1, $sformatf("read of unmapped %h: no PSLVERR", request.addr));
        end else begin
          check(last_err === 1'b0, $sformatf("read of %h: unexpected PSLVERR", request.addr));
          if ((request.addr & 'hFFFC) == 'h0010) begin
            check_status(last_rdata);
          end else begin
            check(last_rdata === expected, $sformatf(
                  "read of %h: %h, expected %h", request.addr, last_rdata, expected));
          end
        end
      end

      // Back to idle
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = 1'b0;
      paddr   = $urandom();
      pwdata  = $urandom();
      pstrb   = 4'h0;
      if (hook == HOOK_ALL_EVENTS) drive_events(0);
      completed++;
    end
  end

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // ===========================================================================
  // Configuration helpers
  // ===========================================================================
  int mapped_addrs[$];

  function automatic void collect_mapped();
    mapped_addrs.delete();
    for (int addr = 0; addr < 'h2800; addr += 4) begin
      if (m.kind_of(addr) != K_UNMAPPED) mapped_addrs.push_back(addr);
    end
  endfunction

  task automatic read_all_mapped();
    foreach (mapped_addrs[i]) apb_read(mapped_addrs[i]);
  endtask

  function automatic int rand_legal_sag(bit centre);
    return centre ? -$urandom_range(4096) : $urandom_range(8191) - 4096;
  endfunction

  task automatic write_ring(int ring, bit legal);
    bit centre;
    centre = $urandom_range(3) == 0;
    if (legal) begin
      apb_write('h200 + 16 * ring, centre ? 0 : $urandom_range(24'hFF_FFFF, 1 << 20));
      apb_write('h204 + 16 * ring, 32'(rand_legal_sag(centre)) & 32'hFFFF);
    end
    apb_write('h208 + 16 * ring, $urandom_range(4095));
    apb_write('h20C + 16 * ring, $urandom_range(4095));
  endtask

  task automatic write_scan_table(int count, int first);
    int value;
    value = first;
    for (int i = 0; i < count; i++) begin
      apb_write(SCAN_BASE + 4 * i, 32'(value) & 32'hFF_FFFF);
      value += $urandom_range(900, 1);
    end
  endtask

  // Code sets, written in the register layout
  localparam logic [31:0] CODE_FIELDS = 32'h0F01_F1F7;
  localparam logic [1:0] CHIP_RESERVED = 2'b10;

  function automatic logic [31:0] code_control(bit coded, bit paired, int chips, int chip_len,
                                               int shift, bit inverted = 1'b0);
    return 32'(coded) | (32'(paired) << 1) | (32'(inverted) << 2) | ((32'(chips) & 32'h1F) << 4) |
        ((32'(chip_len) & 32'h1F) << 12) | ((32'(shift) & 32'hF) << 24);
  endfunction

  // Chips 0 .. chips - 1 avoid the reserved code, the others are random
  function automatic logic [31:0] legal_chips(int chips);
    logic [31:0] word;
    word = $urandom();
    for (int j = 0; j < chips && j < 16; j++) begin
      if (word[2*j+:2] == CHIP_RESERVED) word[2*j+:2] = 2'b11;
    end
    return word;
  endfunction

  task automatic write_code(int zone, logic [31:0] control, logic [31:0] code_a,
                            logic [31:0] code_b);
    apb_write('h310 + 64 * zone, control);
    apb_write('h314 + 64 * zone, code_a);
    apb_write('h318 + 64 * zone, code_b);
  endtask

  // A random code set that passes the check, unused bits set at random. Only
  // an uncoded zone may be inverted.
  task automatic write_legal_code(int zone);
    int          chips;
    bit          coded;
    bit          paired;
    logic [31:0] control;
    chips = $urandom_range(16, 1);
    coded = $urandom_range(1);
    paired = $urandom_range(1);
    control = code_control(coded, paired, chips, $urandom_range(16, 1), $urandom_range(15),
                           !coded && $urandom_range(1));
    write_code(zone, control | ($urandom() & ~CODE_FIELDS), legal_chips(chips),
               paired ? legal_chips(chips) : $urandom());
  endtask

  // A random set that passes every commit check
  task automatic write_valid_config(int scan_count, int fir_writes);
    int samples;
    int mask;
    int step;
    int cursor;
    int fired;
    int start;
    int blend;
    samples = 16 * $urandom_range(256, 16);
    mask    = $urandom_range(15, 1);
    apb_write('h100, samples);
    apb_write('h104, $urandom_range(2) << 4);
    apb_write('h108, $urandom());
    apb_write('h10C, mask);
    apb_write('h110, $urandom());
    apb_write('h114, $urandom());
    apb_write('h118, $urandom());
    apb_write('h11C, scan_count | ($urandom_range(1) << 16));
    apb_write(LINE_STA, $urandom());
    step   = samples / 8;
    cursor = 0;
    fired  = 0;
    for (int z = 0; z < ZONES; z++) begin
      if (mask[z] && fired > 0) begin
        start  = cursor + 1 + $urandom_range(step - 1);
        blend  = $urandom_range(step - 1);
        cursor = start + blend;
      end else begin
        start = $urandom_range(4095);
        blend = $urandom_range(4095);
      end
      if (mask[z]) fired++;
      apb_write('h300 + 64 * z, $urandom_range(7));
      apb_write('h304 + 64 * z, start);
      apb_write('h308 + 64 * z, blend);
      apb_write('h30C + 64 * z, $urandom_range(4095));
      for (int r = 0; r < NUM_RINGS; r++) apb_write('h320 + 64 * z + 4 * r, $urandom_range(1023));
      write_legal_code(z);
      apb_write('h500 + 64 * z + 4 * $urandom_range(15), $urandom(), 4'($urandom_range(15, 1)));
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      write_ring(r, 1);
      apb_write('h140 + 4 * r, $urandom_range(31));
    end
    for (int p = 0; p < PATTERNS; p++) begin
      apb_write('h400 + 32 * p, $urandom_range(127));
      apb_write('h410 + 32 * p + 4 * $urandom_range(3), $urandom());
    end
    for (int i = 0; i < fir_writes; i++) begin
      apb_write(FIR_BASE + 4 * $urandom_range(511), $urandom(), 4'($urandom_range(15, 1)));
    end
    if (scan_count > 0) write_scan_table(scan_count, $urandom_range(20000) - 10000);
  endtask

  // Arms a commit and waits for it to be refused or to become ready
  task automatic commit_and_wait(output bit refused, output int cycles);
    int start;
    apb_write('h000C, 32'h1);
    start   = cycle;
    refused = 0;
    forever begin
      if (commit_ready === 1'b1) break;
      apb_peek('h0010);
      if (last_rdata[STATUS_ARMED] === 1'b0) begin
        refused = 1;
        break;
      end
      if (cycle - start > CHECK_LIMIT + 2 * REFILL_LIMIT) begin
        check(0, "commit neither refused nor ready");
        break;
      end
    end
    cycles = cycle - start;
    if (refused) begin
      apb_peek('h001C);
    end
    check((m.predicted_cause_m != '0) == refused, $sformatf(
          "commit %s with causes %b, predicted causes %b",
          refused ? "refused" : "ready",
          refused ? last_rdata[11:0] : 12'b0,
          m.predicted_cause_m
          ));
    if (refused) begin
      m.armed_m             = 0;
      m.cause_m             = m.predicted_cause_m;
      m.error_m[ERR_CONFIG] = 1;
      m.predicted_cause_m   = '0;
    end
  endtask

  task automatic apply_at_frame_end();
    int start;
    frame_end_pending = 1;
    start             = cycle;
    while (m.armed_m) begin
      @(negedge clk);
      if (cycle - start > 4 * CHECK_LIMIT) begin
        check(0, "armed commit never applied");
        frame_end_pending = 0;
        m.armed_m         = 0;
      end
    end
  endtask

  task automatic commit_expect_refusal(logic [11:0] cause_bit, string what);
    bit refused;
    int cycles;
    commit_and_wait(refused, cycles);
    check(refused && (m.cause_m & cause_bit) != '0, $sformatf(
          "%s: refused %b with causes %b, cause %b expected", what, refused, m.cause_m, cause_bit));
    apb_read('h001C);
    apb_read('h0014);
    check(cycles <= CHECK_LIMIT + POLL_SLACK, $sformatf("%s: refusal took %0d cycles", what, cycles
          ));
  endtask

  task automatic commit_and_apply(output int cycles);
    bit refused;
    commit_and_wait(refused, cycles);
    if (!refused) apply_at_frame_end();
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_reset_values();
    int start;
    phase = "reset values";
    start = cycle;
    apb_read('h0000);
    while (1) begin
      apb_peek('h0010);
      if (last_rdata[STATUS_REFILL] === 1'b0) break;
    end
    check(cycle - start <= REFILL_LIMIT, $sformatf(
          "table clear after reset took %0d cycles", cycle - start));
    read_all_mapped();
    check(irq === 1'b0, "irq_o high after reset");
    check(code_cfg === '0, "code_cfg_o not 0 after reset");
    check(doppler_cfg === '0, "doppler_cfg_o not 0 after reset");
    check(line_cfg.sta === 1'b0 && line_cfg.sta_mask === '0 && line_cfg.sta_shift === '0,
          "STA fields of line_cfg_o not 0 after reset");
    apb_read(LINE_STA);
    check(last_rdata === 32'h0, $sformatf("LINE_STA reads %h after reset", last_rdata));
    apb_read('h104);
    check(last_rdata[STA_MODE_BIT] === 1'b0, "LINE_MODE.STA set after reset");
    compound_reset_checks();
    bmode_reset_checks();
  endtask

  task automatic test_map_sweep();
    phase = "map sweep";
    for (int addr = 0; addr < 'h3000; addr += 4) apb_read(addr);
    repeat (200) apb_read($urandom_range(16'hFFFF, 16'h2800));
    repeat (50) apb_read($urandom_range(16'h0FFF));
    for (int addr = 0; addr < 'h2800; addr += 4) begin
      if (m.kind_of(addr) inside {K_UNMAPPED, K_RO}) apb_write(addr, $urandom(), 4'($urandom()));
    end
    repeat (200) apb_write($urandom_range(16'hFFFF, 16'h2800), $urandom());
    read_all_mapped();
  endtask

  task automatic test_random_access();
    int addr;
    phase = "random access";
    for (int i = 0; i < 3000; i++) begin
      addr = mapped_addrs[$urandom_range(mapped_addrs.size()-1)];
      if (addr == 'h000C) continue;
      if ($urandom_range(1)) begin
        apb_write(addr, $urandom(), 4'($urandom()));
      end else begin
        apb_read(addr | $urandom_range(3));
      end
      if ($urandom_range(3) == 0) idle($urandom_range(3));
    end
    foreach (mapped_addrs[i]) begin
      if (m.kind_of(mapped_addrs[i]) inside {K_RW, K_SH, K_SCAN} && mapped_addrs[i] != 'h0008) begin
        apb_write(mapped_addrs[i], $urandom(), 4'($urandom()));
      end
    end
    read_all_mapped();
    apb_write('h0014, '1);
    apb_write('h0008, 0);
    apb_write('h0018, 0);
  endtask

  task automatic test_commit_frame();
    int cycles;
    int addr;
    int applies;
    bit refused;
    phase = "commit at frame end";
    read_rate = 5;
    for (int round = 0; round < 4; round++) begin
      write_valid_config((round == 0) ? 512 : $urandom_range(512), (round == 0) ? 512 : 64);
      applies = apply_count;
      commit_and_wait(refused, cycles);
      check(cycles <= CHECK_LIMIT + POLL_SLACK, $sformatf("check of a set took %0d cycles", cycles
            ));
      for (int i = 0; i < 200; i++) begin
        addr = mapped_addrs[$urandom_range(mapped_addrs.size()-1)];
        if (addr inside {'h000C, 'h0054, 'h0014}) continue;
        if ($urandom_range(1)) apb_write(addr, $urandom(), 4'($urandom()));
        else apb_read(addr);
        if (i % 50 == 0) apb_read(SCAN_BASE + 4 * $urandom_range(511));
      end
      check(apply_count == applies, "a commit was applied before its frame end");
      apply_at_frame_end();
      idle(2);
      read_all_mapped();
      apb_write('h0014, '1);
      while (cycle <= m.refill_end_m) idle(16);
    end
    read_rate = 0;
  endtask

  task automatic test_check_during_traffic();
    int cycles;
    int start;
    phase = "check duration";
    read_rate = 0;
    write_valid_config(512, 0);
    apb_write('h000C, 32'h1);
    start = cycle;
    while (commit_ready !== 1'b1 && cycle - start < 2 * CHECK_LIMIT) begin
      apb_read(SCAN_BASE + 4 * $urandom_range(511));
    end
    cycles = cycle - start;
    check(commit_ready === 1'b1 && cycles <= CHECK_LIMIT + POLL_SLACK, $sformatf(
          "check with 512 entries and scan reads took %0d cycles", cycles));
    apply_at_frame_end();
  endtask

  task automatic test_causes();
    int          samples;
    int          ring;
    logic [31:0] saved;
    int          bad_lengths[5] = '{0, 48, 1000, 4112, 8176};
    logic [31:0] bad_sags   [3] = '{32'h1000, 32'hEFFF, 32'h8000};
    phase = "check causes";
    write_valid_config(8, 0);
    commit_and_apply(samples);
    apb_write('h0018, 32'h1);

    // Empty zone mask (DR-8)
    saved = m.shadow_m['h10C/4];
    apb_write('h10C, 0);
    commit_expect_refusal(8'b0000_0001, "DR-8 empty mask");
    check(irq === 1'b1, "irq_o low with CONFIG set and enabled");
    apb_write('h10C, saved);
    apb_write('h0014, 32'h1);
    idle(1);
    check(irq === 1'b0, "irq_o high after CONFIG was cleared");

    // Overlapping crossfades (DR-5)
    apb_write('h100, 2048);
    apb_write('h10C, 32'h7);
    apb_write('h304, 100);
    apb_write('h308, 10);
    apb_write('h344, 1200);
    apb_write('h348, 64);
    apb_write('h384, 1232);
    commit_expect_refusal(8'b0000_0100, "DR-5 overlapping crossfades");
    check(m.cause_m == 8'b0000_0100, $sformatf("DR-5 causes %b", m.cause_m));
    apb_write('h384, 1264);
    commit_and_apply(samples);
    check(exp_zone[2].start_depth == 1264, "DR-5 corrected set not applied");

    // Zone order
    apb_write('h10C, 32'h3);
    apb_write('h344, 0);
    commit_expect_refusal(8'b0000_0010, "zone start 0");
    apb_write('h344, 2048);
    commit_expect_refusal(8'b0000_0010, "zone start at N");
    apb_write('h10C, 32'h5);
    apb_write('h304, 900);
    apb_write('h384, 400);
    commit_and_apply(samples);
    check(!m.armed_m && exp_line.zone_mask == 4'h5,
          "start_depth of the first fired zone was checked");
    apb_write('h10C, 32'h7);
    apb_write('h344, 900);
    apb_write('h348, 0);
    apb_write('h384, 900);
    commit_expect_refusal(8'b0000_0010, "equal zone starts");
    apb_write('h384, 800);
    commit_expect_refusal(8'b0000_0010, "descending zone starts");
    apb_write('h10C, 32'h1);

    // Line length
    foreach (bad_lengths[i]) begin
      samples = bad_lengths[i];
      apb_write('h100, samples);
      commit_expect_refusal(8'b0000_1000, $sformatf("line length %0d", samples));
    end
    apb_write('h100, 4096);
    commit_and_apply(samples);
    apb_write('h100, 64);
    commit_and_apply(samples);

    // Mode and decimation
    apb_write('h104, 32'h31);
    commit_expect_refusal(8'b0001_0000, "decimation code 3 in IQ mode");
    apb_write('h104, 32'h30);
    commit_and_apply(samples);
    apb_write('h104, 32'h21);
    commit_and_apply(samples);
    apb_write('h104, 32'h20);

    // Scan table
    apb_write('h11C, 513);
    commit_expect_refusal(8'b0010_0000, "scan count 513");
    apb_write('h11C, 8);
    apb_write(SCAN_BASE + 4 * 5, m.shadow_m[SCAN_WORD+4]);
    commit_expect_refusal(8'b0010_0000, "equal scan entries");
    apb_write(SCAN_BASE + 4 * 5, 32'h80_0000);
    commit_expect_refusal(8'b0010_0000, "descending scan entries");
    apb_write('h11C, 5);
    commit_and_apply(samples);

    // Ring geometry
    ring  = $urandom_range(NUM_RINGS - 1);
    saved = m.shadow_m[('h200+16*ring)/4];
    foreach (bad_sags[i]) begin
      apb_write('h200 + 16 * ring, 1 << 20);
      apb_write('h204 + 16 * ring, bad_sags[i]);
      commit_expect_refusal(8'b0100_0000, $sformatf("ring %0d sag %h", ring, bad_sags[i]));
    end
    apb_write('h200 + 16 * ring, 0);
    apb_write('h204 + 16 * ring, 1);
    commit_expect_refusal(8'b0100_0000, "centre ring with positive sag");
    apb_write('h200 + 16 * ring, (1 << 20) - 1);
    apb_write('h204 + 16 * ring, 0);
    commit_expect_refusal(8'b0100_0000, "rho_sq just below the minimum");
    apb_write('h200 + 16 * ring, 0);
    apb_write('h204 + 16 * ring, 32'hF000);
    commit_and_apply(samples);
    apb_write('h200 + 16 * ring, 1 << 20);
    apb_write('h204 + 16 * ring, 4095);
    commit_and_apply(samples);

    // Several causes at once
    apb_write('h10C, 0);
    apb_write('h100, 50);
    apb_write('h104, 32'h31);
    apb_write('h11C, 600);
    apb_write('h204 + 16 * ring, 32'h7FFF);
    commit_expect_refusal(8'b0111_1001, "five causes");
    check(m.cause_m == 8'b0111_1001, $sformatf("five causes shown as %b", m.cause_m));

    // The causes stay until the next commit is armed
    apb_read('h001C);
    apb_write('h10C, 1);
    apb_write('h100, 1024);
    apb_write('h104, 0);
    apb_write('h11C, 0);
    apb_write('h204 + 16 * ring, 0);
    apb_write('h200 + 16 * ring, saved);
    commit_and_apply(samples);
    apb_read('h001C);
    apb_write('h0018, 0);
    apb_write('h0014, '1);
  endtask

  // ---------------------------------------------------------------------------
  // Code set registers
  // ---------------------------------------------------------------------------
  bit                    watch_active;
  int                    code_changes;
  int                    code_change_cycle;
  int                    zone_change_cycle;
  code_cfg_t [ZONES-1:0] code_prev;
  zone_cfg_t [ZONES-1:0] zone_prev;

  always @(posedge clk) begin
    #1;
    if (watch_active && code_cfg !== code_prev) begin
      code_changes++;
      code_change_cycle = cycle;
    end
    if (watch_active && zone_cfg !== zone_prev) zone_change_cycle = cycle;
    code_prev = code_cfg;
    zone_prev = zone_cfg;
  end

  function automatic logic [31:0] code_mask_of(int addr);
    if (addr >= 'h500) return 32'h0000_FFFF;
    return ((addr - 'h300) % 64 == 'h10) ? CODE_FIELDS : 32'hFFFF_FFFF;
  endfunction

  task automatic test_code_registers();
    int          cycles;
    int          addrs   [$];
    int          addr;
    bit          refused;
    logic [31:0] data;
    phase = "code registers";
    write_valid_config(0, 0);
    commit_and_apply(cycles);
    apb_write('h0014, '1);
    for (int z = 0; z < ZONES; z++) begin
      addrs.push_back('h310 + 64 * z);
      addrs.push_back('h314 + 64 * z);
      addrs.push_back('h318 + 64 * z);
      for (int t = 0; t < 16; t++) addrs.push_back('h500 + 64 * z + 4 * t);
    end

    // Unused bits and byte strobes
    foreach (addrs[i]) begin
      addr = addrs[i];
      apb_write(addr, '1);
      expect_waits(REGISTER_WAITS, "code register write");
      apb_read(addr);
      expect_waits(REGISTER_WAITS, "code register read");
      check(last_rdata === code_mask_of(addr), $sformatf(
            "%h written with ones reads %h", addr, last_rdata));
      apb_write(addr, 0);
      for (int b = 0; b < 4; b++) begin
        data = $urandom();
        apb_write(addr, data, 4'(1 << b));
        apb_read(addr);
        check(last_rdata[8*b+:8] === (data[8*b+:8] & 8'(code_mask_of(addr) >> (8 * b))), $sformatf(
              "%h byte %0d reads %h after %h", addr, b, last_rdata, data));
      end
      apb_write(addr, $urandom(), 4'($urandom()));
      apb_read(addr);
    end

    // Holes stay unmapped
    for (int z = 0; z < ZONES; z++) begin
      apb_write('h31C + 64 * z, $urandom());
      check(last_err === 1'b1, "write to the hole after CODE_B without PSLVERR");
      apb_read('h31C + 64 * z);
      check(last_err === 1'b1, "read of the hole after CODE_B without PSLVERR");
    end
    apb_read(GAIN_BASE + 4 * GAIN_ENTRIES);
    apb_write(GAIN_BASE + 4 * GAIN_ENTRIES, $urandom());

    // Writes while armed are locked
    for (int z = 0; z < ZONES; z++) write_legal_code(z);
    commit_and_wait(refused, cycles);
    check(!refused, "legal code sets refused");
    apb_write('h0014, '1);
    foreach (addrs[i]) begin
      if ($urandom_range(3) != 0) continue;
      apb_write(addrs[i], $urandom(), 4'($urandom_range(15, 1)));
      check(last_err === 1'b1, $sformatf("write to %h while armed without PSLVERR", addrs[i]));
    end
    apb_write('h310, $urandom());
    check(last_err === 1'b1 && m.error_m[ERR_LOCKED], "CODE write while armed not locked");
    apb_read('h0014);
    check(last_rdata[ERR_LOCKED] === 1'b1, "ERROR.LOCKED not set by a locked code write");
    apply_at_frame_end();
    foreach (addrs[i]) apb_read(addrs[i]);
    apb_write('h0014, '1);

    // The active set turns at the apply, every field in the same cycle
    for (int round = 0; round < 4; round++) begin
      watch_active = 1;
      code_changes = 0;
      zone_change_cycle = -1;
      for (int z = 0; z < ZONES; z++) begin
        write_legal_code(z);
        apb_write('h30C + 64 * z, $urandom_range(4095));
        for (int t = 0; t < 16; t++) begin
          if ($urandom_range(1)) apb_write('h500 + 64 * z + 4 * t, $urandom());
        end
      end
      apb_write('h30C, ~m.shadow_m['h30C/4]);
      apb_write('h500, ~m.shadow_m['h500/4]);
      commit_and_wait(refused, cycles);
      check(!refused, "legal code sets refused");
      idle($urandom_range(40));
      check(code_changes == 0, "code_cfg_o changed before the apply");
      apply_at_frame_end();
      idle(2);
      watch_active = 0;
      check(code_changes == 1 && code_cfg === exp_code, $sformatf(
            "code_cfg_o changed in %0d cycles", code_changes));
      check(code_change_cycle == apply_cycle + 1, $sformatf(
            "code_cfg_o changed in cycle %0d, apply in %0d", code_change_cycle, apply_cycle));
      check(zone_change_cycle == apply_cycle + 1, $sformatf(
            "zone_cfg_o changed in cycle %0d, apply in %0d", zone_change_cycle, apply_cycle));
    end
    check(exp_code != '0, "no code set was applied");
  endtask

  // One code set on zone, committed and expected to be refused or applied
  task automatic expect_code(int zone, logic [31:0] control, logic [31:0] code_a,
                             logic [31:0] code_b, bit refuse, string what);
    int cycles;
    bit refused;
    write_code(zone, control, code_a, code_b);
    if (refuse) begin
      commit_expect_refusal(8'b1000_0000, what);
      check(m.cause_m == 8'b1000_0000, $sformatf("%s: causes %b", what, m.cause_m));
      check(last_rdata[ERR_CONFIG] === 1'b1, $sformatf("%s: ERROR.CONFIG not set", what));
      apb_read('h0010);
      check(last_rdata[STATUS_ARMED] === 1'b0, $sformatf("%s: commit still armed", what));
      check(code_cfg === exp_code, $sformatf("%s: active code set changed", what));
      apb_write('h0014, '1);
    end else begin
      commit_and_wait(refused, cycles);
      check(!refused, $sformatf("%s: refused", what));
      apply_at_frame_end();
      check(code_cfg[zone] === exp_code[zone] && exp_code[zone].code_a == code_a, $sformatf(
            "%s: not applied", what));
    end
  endtask

  task automatic test_code_causes();
    int          fired;
    int          idle_zone;
    int          cycles;
    logic [31:0] ones;
    logic [31:0] good;
    logic [31:0] bad;
    phase = "code check";
    write_valid_config(0, 0);
    apb_write('h100, 2048);
    apb_write('h10C, 32'h3);
    apb_write('h304, 0);
    apb_write('h344, 1000);
    apb_write('h308, 0);
    apb_write('h348, 0);
    for (int z = 0; z < ZONES; z++) write_code(z, 0, 0, 0);
    commit_and_apply(cycles);
    fired     = $urandom_range(1);
    idle_zone = 2 + $urandom_range(1);
    ones      = 32'h5555_5555;

    // Chip count and chip length
    expect_code(fired, code_control(1, 0, 0, 4, 0), ones, ones, 1, "n = 0");
    expect_code(fired, code_control(1, 0, 17, 4, 0), ones, ones, 1, "n = 17");
    expect_code(fired, code_control(1, 1, 31, 4, 0), ones, ones, 1, "n = 31");
    expect_code(fired, code_control(1, 0, 4, 0, 0), ones, ones, 1, "L = 0");
    expect_code(fired, code_control(1, 0, 4, 17, 0), ones, ones, 1, "L = 17");
    expect_code(fired, code_control(1, 0, 4, 31, 0), ones, ones, 1, "L = 31");
    expect_code(fired, code_control(1, 0, 1, 1, 0), ones, ones, 0, "n = 1, L = 1");
    expect_code(fired, code_control(1, 1, 16, 16, 15), ones, ones, 0, "n = 16, L = 16");

    // Reserved chips inside and beyond n
    for (int chips = 1; chips <= 16; chips += $urandom_range(5, 1)) begin
      good = legal_chips(chips);
      bad = good;
      bad[2*$urandom_range(chips-1)+:2] = CHIP_RESERVED;
      expect_code(fired, code_control(1, 0, chips, 8, 3), bad, ones, 1, $sformatf(
                  "reserved chip in CODE_A, n = %0d", chips));
      expect_code(fired, code_control(1, 1, chips, 8, 3), good, bad, 1, $sformatf(
                  "reserved chip in CODE_B with PAIR, n = %0d", chips));
      expect_code(fired, code_control(1, 0, chips, 8, 3), good, bad, 0, $sformatf(
                  "reserved chip in CODE_B without PAIR, n = %0d", chips));
      if (chips < 16) begin
        bad = good;
        bad[2*chips+:2] = CHIP_RESERVED;
        expect_code(fired, code_control(1, 1, chips, 8, 3), bad, bad, 0, $sformatf(
                    "reserved chip just beyond n = %0d", chips));
      end
    end
    bad = legal_chips(16);
    bad[0+:2] = CHIP_RESERVED;
    expect_code(fired, code_control(1, 1, 16, 1, 0), bad, ones, 1, "reserved chip 0 in CODE_A");
    bad = legal_chips(16);
    bad[30+:2] = CHIP_RESERVED;
    expect_code(fired, code_control(1, 1, 16, 1, 0), ones, bad, 1, "reserved chip 15 in CODE_B");

    // Accepted sets with bad fields
    write_code(fired, code_control(1, 1, 4, 4, 0), ones, ones);
    expect_code(idle_zone, code_control(1, 1, 0, 17, 0), 32'hAAAA_AAAA, 32'hAAAA_AAAA, 0,
                "bad code on a zone not fired");
    expect_code(fired, code_control(0, 1, 0, 31, 0), 32'hAAAA_AAAA, 32'hAAAA_AAAA, 0,
                "CODED clear with bad fields");
    expect_code(fired, code_control(0, 1, 31, 0, 0), 32'hAAAA_AAAA, 32'hAAAA_AAAA, 0,
                "CODED clear with n = 31");

    // Both fired zones bad, then with a second cause
    write_code(1 - fired, code_control(1, 0, 3, 0, 0), ones, ones);
    expect_code(fired, code_control(1, 0, 20, 4, 0), ones, ones, 1, "both fired zones bad");
    apb_write('h100, 2040);
    commit_expect_refusal(8'b1000_1000, "CODE with LENGTH");
    check(m.cause_m == 8'b1000_1000, $sformatf("CODE with LENGTH shown as %b", m.cause_m));
    apb_write('h100, 2048);
    write_code(1 - fired, 0, 0, 0);
    write_code(fired, 0, 0, 0);
    commit_and_apply(cycles);
    apb_read('h001C);
    apb_write('h0014, '1);
  endtask

  // ---------------------------------------------------------------------------
  // Pulse inversion
  // ---------------------------------------------------------------------------
  task automatic test_invert();
    int          cycles;
    int          fired;
    int          idle_zone;
    int          addr;
    logic [31:0] ones;
    logic [31:0] odd;
    phase = "invert";
    write_valid_config(0, 0);
    apb_write('h100, 2048);
    apb_write('h10C, 32'h3);
    apb_write('h304, 0);
    apb_write('h344, 1000);
    apb_write('h308, 0);
    apb_write('h348, 0);
    for (int z = 0; z < ZONES; z++) write_code(z, 0, 0, 0);
    commit_and_apply(cycles);
    apb_write('h0014, '1);
    fired     = $urandom_range(1);
    idle_zone = 2 + $urandom_range(1);
    ones      = 32'h5555_5555;
    odd       = 32'hAAAA_AAAA;

    // Version
    apb_read('h0004);
    check(last_rdata[23:20] === 4'(VERSION_MAJOR) && last_rdata[19:16] === 4'(VERSION_MINOR),
          $sformatf(
          "BUILD %h does not show version %0d.%0d", last_rdata, VERSION_MAJOR, VERSION_MINOR));

    // INVERT through its own byte strobe, kept by writes of the other bytes
    for (int z = 0; z < ZONES; z++) begin
      addr = 'h310 + 64 * z;
      apb_write(addr, 0);
      apb_write(addr, 32'h0000_0004, 4'b0001);
      apb_read(addr);
      check(last_rdata === 32'h0000_0004, $sformatf("zone %0d INVERT alone reads %h", z, last_rdata
            ));
      apb_write(addr, 32'hFFFF_FFFB, 4'b1110);
      apb_read(addr);
      check(last_rdata[2] === 1'b1, $sformatf("zone %0d INVERT lost by a write of bytes 3:1", z));
      apb_write(addr, 32'hFFFF_FFFB, 4'b0001);
      apb_read(addr);
      check(last_rdata[2:0] === 3'b011, $sformatf("zone %0d byte 0 write reads %h", z, last_rdata));
      apb_write(addr, 32'h0000_0004, 4'b1110);
      apb_read(addr);
      check(last_rdata[2] === 1'b0, $sformatf("zone %0d INVERT set by bytes 3:1", z));
      apb_write(addr, $urandom(), 4'($urandom()));
      apb_read(addr);
      write_code(z, 0, 0, 0);
    end
    commit_and_apply(cycles);

    // CODED with INVERT, with and without PAIR, is refused and leaves the
    // active set alone
    expect_code(fired, code_control(1, 0, 4, 4, 0, 1), ones, ones, 1, "CODED and INVERT");
    expect_code(fired, code_control(1, 1, 4, 4, 0, 1), ones, ones, 1, "CODED, PAIR and INVERT");
    expect_code(fired, code_control(1, 1, 16, 16, 15, 1), legal_chips(16), legal_chips(16), 1,
                "CODED, PAIR and INVERT with n = 16, L = 16");
    check(!code_cfg[fired].inverted && !code_cfg[fired].coded,
          "a refused inverted code set reached the active set");

    // An uncoded INVERT zone passes whatever its chip fields hold
    expect_code(fired, code_control(0, 0, 0, 0, 0, 1), odd, odd, 0,
                "INVERT with n = 0, L = 0 and reserved chips");
    check(code_cfg[fired].inverted === 1'b1, "INVERT not in the active set");
    expect_code(fired, code_control(0, 1, 31, 31, 15, 1), odd, odd, 0,
                "INVERT and PAIR with n = 31, L = 31 and reserved chips");
    expect_code(1 - fired, code_control(0, 0, 17, 0, 0, 1), odd, ones, 0,
                "both fired zones inverted");
    check(code_cfg[0].inverted === 1'b1 && code_cfg[1].inverted === 1'b1,
          "both fired zones must be inverted");
    expect_code(idle_zone, code_control(1, 1, 4, 4, 0, 1), ones, ones, 0,
                "CODED and INVERT on a zone not fired");

    // Refusal beside a second cause, then the set made legal
    write_code(fired, code_control(1, 0, 4, 4, 0, 1), ones, ones);
    apb_write('h100, 2040);
    commit_expect_refusal(8'b1000_1000, "CODED and INVERT with LENGTH");
    check(m.cause_m == 8'b1000_1000, $sformatf("CODE with LENGTH shown as %b", m.cause_m));
    apb_write('h0014, '1);
    apb_write('h100, 2048);
    expect_code(fired, code_control(1, 0, 4, 4, 0, 0), ones, ones, 0, "INVERT cleared again");
    check(!code_cfg[fired].inverted && code_cfg[fired].coded, "coded zone not applied uninverted");

    for (int z = 0; z < ZONES; z++) write_code(z, 0, 0, 0);
    commit_and_apply(cycles);
    apb_read('h001C);
    apb_write('h0014, '1);
  endtask

  // Random code sets on random fired zones, judged by the model
  task automatic test_code_random();
    int          cycles;
    int          chips;
    int          chip_len;
    int          refusals;
    int          applies;
    bit          refused;
    logic [31:0] code_a;
    logic [31:0] code_b;
    logic [31:0] control;
    bit          coded;
    bit          paired;
    bit          inverted;
    phase = "random code check";
    write_valid_config(0, 0);
    apb_write('h100, 2048);
    for (int z = 0; z < ZONES; z++) begin
      apb_write('h304 + 64 * z, 500 * z);
      apb_write('h308 + 64 * z, 0);
    end
    refusals = 0;
    applies  = 0;
    for (int round = 0; round < 60; round++) begin
      apb_write('h10C, $urandom_range(15, 1));
      for (int z = 0; z < ZONES; z++) begin
        chips = ($urandom_range(7) == 0) ? ($urandom_range(1) ? 0 : $urandom_range(31, 17)) :
            $urandom_range(16, 1);
        chip_len = ($urandom_range(7) == 0) ? ($urandom_range(1) ? 0 : $urandom_range(31, 17)) :
            $urandom_range(16, 1);
        code_a = legal_chips(chips);
        code_b = legal_chips(chips);
        if ($urandom_range(5) == 0) code_a[2*$urandom_range(15)+:2] = CHIP_RESERVED;
        if ($urandom_range(5) == 0) code_b[2*$urandom_range(15)+:2] = CHIP_RESERVED;
        coded    = $urandom_range(3) != 0;
        paired   = $urandom_range(1);
        inverted = $urandom_range(3) == 0;
        control  = code_control(coded, paired, chips, chip_len, $urandom_range(15), inverted);
        write_code(z, control, code_a, code_b);
      end
      commit_and_wait(refused, cycles);
      check(cycles <= CHECK_LIMIT + POLL_SLACK, $sformatf("code check took %0d cycles", cycles));
      if (refused) begin
        refusals++;
        apb_read('h001C);
        apb_write('h0014, '1);
      end else begin
        applies++;
        apply_at_frame_end();
      end
    end
    check(refusals > 0 && applies > 0, $sformatf(
          "random code sets: %0d refused, %0d applied", refusals, applies));
    for (int z = 0; z < ZONES; z++) write_legal_code(z);
    apb_write('h10C, 1);
    commit_and_apply(cycles);
  endtask

  task automatic test_in_flight();
    int cycles;
    int applies;
    bit refused;
    phase = "DR-6 line in flight";
    write_valid_config(0, 8);
    line_in_flight = 1'b1;
    commit_and_wait(refused, cycles);
    frame_end_pending = 1;
    applies = apply_count;
    repeat (300) @(negedge clk);
    check(commit_ready === 1'b1 && m.armed_m && apply_count == applies,
          "commit applied or withdrawn while a line was in flight");
    apb_read('h0010);
    line_in_flight = 1'b0;
    apply_at_frame_end();
    check(!m.armed_m, "commit not applied after the line ended");
    apb_read('h0010);
  endtask

  task automatic test_back_to_back();
    int cycles;
    int first_write_wait;
    bit refused;
    phase = "DR-7 back-to-back commits";
    read_rate = 5;
    write_valid_config(64, 0);
    commit_and_apply(cycles);
    while (cycle <= m.refill_end_m) idle(16);

    // A commit armed during the refill waits for it, and swaps nothing
    write_scan_table(100, -5000);
    apb_write('h11C, 100);
    commit_and_apply(cycles);
    check(apply_cycle > 0, "first commit of the pair not applied");
    apb_write('h108, $urandom());
    apb_read('h0010);
    check(last_rdata[STATUS_REFILL] === 1'b1, "STATUS.REFILL low just after a swap");
    commit_and_wait(refused, cycles);
    check(cycles > 100, $sformatf("commit armed in the refill was ready after %0d cycles", cycles));
    apply_at_frame_end();
    sweep_next = 0;
    idle(SCAN_ENTRIES + 2);

    // Rewrite the table right after the swap, the first write is held
    write_scan_table(64, 30000);
    apb_write('h11C, 64);
    commit_and_apply(cycles);
    apb_write(SCAN_BASE, 32'h7F_0000);
    first_write_wait = last_waits;
    check(first_write_wait > 100 && first_write_wait <= REFILL_LIMIT, $sformatf(
          "scan write after a swap held %0d cycles", first_write_wait));
    for (int i = 1; i < 64; i++) apb_write(SCAN_BASE + 4 * i, 32'h7F_0000 + i);
    commit_and_apply(cycles);
    commit_and_apply(cycles);
    sweep_next = 0;
    idle(SCAN_ENTRIES + 2);
    for (int i = 0; i < 64; i++) begin
      check(m.active_m[SCAN_WORD+i] == 32'h7F_0000 + i,
            "model table is not the last table written");
    end
    for (int i = 0; i < 70; i++) apb_read(SCAN_BASE + 4 * i);
    read_rate = 0;
  endtask

  task automatic test_freeze();
    int cycles;
    int addr;
    bit refused;
    phase = "freeze";
    write_valid_config(16, 32);
    commit_and_wait(refused, cycles);
    for (int i = 0; i < 300; i++) begin
      addr = mapped_addrs[$urandom_range(mapped_addrs.size()-1)];
      if (addr < 'h100) continue;
      apb_write(addr, $urandom(), 4'($urandom_range(15, 1)));
    end
    apb_write('h000C, 32'h1);
    check(m.error_m[ERR_LOCKED] == 1, "no locked write in the freeze test");
    apb_read('h0014);
    apply_at_frame_end();
    read_all_mapped();
    apb_write('h0014, '1);
  endtask

  task automatic expect_waits(int waits, string what);
    check(last_waits == waits, $sformatf(
          "%s: %0d wait states, expected %0d", what, last_waits, waits));
  endtask

  // Exact wait states of every access type, a refill included
  task automatic test_wait_states();
    int          cycles;
    int          held;
    bit          refused;
    logic [31:0] entry;
    phase      = "wait states";
    read_rate  = 0;
    sweep_next = -1;
    while (cycle <= m.refill_end_m) idle(16);
    write_valid_config(4, 0);

    apb_read('h0008);
    expect_waits(REGISTER_WAITS, "register read");
    apb_write('h0024, $urandom());
    expect_waits(REGISTER_WAITS, "register write");
    apb_read('h0014);
    expect_waits(REGISTER_WAITS, "W1C read");
    apb_write('h0014, 32'h0);
    expect_waits(REGISTER_WAITS, "W1C write");
    apb_read('h3000 + 4 * $urandom_range(255));
    expect_waits(REGISTER_WAITS, "unmapped read");
    apb_write('hF000, $urandom());
    expect_waits(REGISTER_WAITS, "unmapped write");
    apb_write('h0000, $urandom());
    expect_waits(REGISTER_WAITS, "read-only write");
    apb_read(FIR_BASE + 4 * $urandom_range(511));
    expect_waits(REGISTER_WAITS, "FIR table read");
    apb_write('h0400, $urandom_range(64));
    expect_waits(REGISTER_WAITS, "pattern table write");

    apb_read(SCAN_BASE + 4 * $urandom_range(511));
    expect_waits(SCAN_WAITS, "scan read");
    entry = m.shadow_m[SCAN_WORD];
    apb_write(SCAN_BASE, entry, 4'($urandom_range(15, 1)));
    expect_waits(SCAN_WAITS, "scan write");

    // Shadow write while the commit is armed
    apb_write('h000C, 32'h1);
    expect_waits(REGISTER_WAITS, "commit write");
    apb_write('h0100, $urandom());
    expect_waits(REGISTER_WAITS, "locked shadow write");
    check(last_err === 1'b1, "shadow write while armed without PSLVERR");
    apb_write(SCAN_BASE + 4, $urandom());
    expect_waits(SCAN_WAITS, "locked scan write");
    check(last_err === 1'b1, "scan write while armed without PSLVERR");
    commit_and_wait(refused, cycles);
    check(!refused, "wait-state set refused");

    // The scan write swaps the halves, and the refill holds the next access
    apply_at_frame_end();
    apb_read(SCAN_BASE + 4 * $urandom_range(511));
    held = apply_cycle + REFILL_CYCLES + 1 - (last_setup + 1);
    check(held > 0, $sformatf(
          "scan read started %0d cycles after the swap", last_setup - apply_cycle));
    expect_waits(held + SCAN_WAITS, "scan read in a refill");
    apb_write(SCAN_BASE + 4 * $urandom_range(3, 511), $urandom());
    expect_waits(SCAN_WAITS, "scan write after the refill");
    apb_read('h0010);
    check(last_rdata[STATUS_REFILL] === 1'b0, "REFILL still set after the held access");
  endtask

  task automatic test_increments();
    int cycles;
    int lengths[$];
    phase   = "ramp increments";
    lengths = '{0, 1, 2, 3, 5, 7, 255, 256, 257, 1023, 2047, 2048, 4094, 4095};
    for (int round = 0; round < 6; round++) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        apb_write('h20C + 16 * r, (round < 2) ? lengths[$urandom_range(lengths.size()-1
                  )] : $urandom_range(4095));
      end
      for (int z = 0; z < ZONES; z++) begin
        apb_write('h308 + 64 * z, (round < 2) ? lengths[$urandom_range(lengths.size()-1
                  )] : $urandom_range(4095));
      end
      apb_write('h10C, 1);
      commit_and_apply(cycles);
      for (int r = 0; r < NUM_RINGS; r++) begin
        check(ring_cfg[r].ramp_inc == ramp_increment(ring_cfg[r].ramp_len), $sformatf(
              "ring %0d ramp_len %0d ramp_inc %0d", r, ring_cfg[r].ramp_len, ring_cfg[r].ramp_inc));
      end
      for (int z = 0; z < ZONES; z++) begin
        check(
            zone_cfg[z].blend_inc == ramp_increment(zone_cfg[z].blend_len), $sformatf(
            "zone %0d blend_len %0d blend_inc %0d", z, zone_cfg[z].blend_len, zone_cfg[z].blend_inc
            ));
      end
    end
  endtask

  task automatic test_counters();
    int events;
    phase = "counters";
    apb_write('h0018, ERROR_ALL);
    events = $urandom_range(40, 5);
    repeat (events) begin
      drive_events(1);
      model_all_events();
      @(negedge clk);
      drive_events(0);
      idle($urandom_range(2));
    end
    for (int a = 'h40; a <= 'h50; a += 4) apb_read(a);
    for (int r = 0; r < NUM_RINGS; r++) apb_read('h60 + 4 * r);
    apb_read('h0014);
    check(irq === 1'b1, "irq_o low with errors set and enabled");

    // Clear and W1C with an event in the same cycle
    hook = HOOK_ALL_EVENTS;
    apb_write('h0054, 32'h3F);
    hook = HOOK_NONE;
    for (int a = 'h40; a <= 'h50; a += 4) apb_read(a);
    for (int r = 0; r < NUM_RINGS; r++) apb_read('h60 + 4 * r);
    check(m.cnt_m[0] == 1, "model counter after clear with event");
    hook = HOOK_ALL_EVENTS;
    apb_write('h0014, '1);
    hook = HOOK_NONE;
    apb_read('h0014);
    apb_write('h0014, '1);
    apb_read('h0014);
    idle(1);
    check(irq === (m.error_m != 0), "irq_o after W1C of every bit");

    // Single events and line outcomes
    ev_illegal = 1'b1;
    @(negedge clk);
    ev_illegal = 1'b0;
    m.cnt_m[4]++;
    m.error_m[ERR_ILLEGAL] = 1;
    line_done    = 1'b1;
    line_dropped = 1'b0;
    line_flags   = '{overrange: 8'h00, delay_range: 1'b1, saturation: 1'b0};
    @(negedge clk);
    m.error_m[ERR_DELAY_RANGE] = 1;
    line_dropped = 1'b1;
    line_flags = '{
        overrange: 8'h10 >> (MAX_RINGS - NUM_RINGS),
        delay_range: 1'b0,
        saturation: 1'b1
    };
    @(negedge clk);
    m.cnt_m[2]++;
    m.cnt_m[3]++;
    m.error_m[ERR_DROPPED]    = 1;
    m.error_m[ERR_OVERRANGE]  = 1;
    m.error_m[ERR_SATURATION] = 1;
    line_done    = 1'b0;
    line_dropped = 1'b0;
    line_flags   = '0;
    ev_tp_error  = NUM_RINGS'(1) << (NUM_RINGS - 1);
    @(negedge clk);
    ev_tp_error = '0;
    m.tp_m[NUM_RINGS-1]++;
    m.error_m[ERR_TP_MISMATCH] = 1;
    for (int a = 'h40; a <= 'h50; a += 4) apb_read(a);
    apb_read('h60 + 4 * (NUM_RINGS - 1));
    apb_read('h0014);

    // The 32-bit counters saturate, preloaded near the top through the hierarchy
    for (int i = 0; i < COUNTERS; i++) begin
      dut.u_events.cnt_q[i] = 32'hFFFF_FFFD;
      m.cnt_m[i]            = 32'hFFFF_FFFD;
    end
    repeat (4) begin
      drive_events(1);
      model_all_events();
      @(negedge clk);
      drive_events(0);
      @(negedge clk);
    end
    for (int a = 'h40; a <= 'h50; a += 4) apb_read(a);
    check(m.cnt_m[0] == 32'hFFFF_FFFF, "model counter did not reach its maximum");

    // TP_ERRORS saturates
    apb_write('h0054, 32'h20);
    ev_tp_error[0] = 1'b1;
    repeat (TP_MAX + 3) @(negedge clk);
    ev_tp_error[0] = 1'b0;
    m.tp_m[0] = TP_MAX;
    apb_read('h0060);
    apb_write('h0054, 32'h3F);
    apb_write('h0014, '1);
    apb_write('h0018, 0);
  endtask

  task automatic test_reset_in_access();
    phase = "reset in an access";
    apb_write('h0018, ERROR_ALL);
    apb_write('h0008, 32'h7);
    apb_write('h0014, 0);
    drive_events(1);
    @(negedge clk);
    drive_events(0);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 16'h0100;
    pwdata  = 32'h0000_0200;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    #1;
    check(pready === 1'b0 && pslverr === 1'b0 && irq === 1'b0,
          "APB outputs or irq_o not low in reset");
    psel    = 1'b0;
    penable = 1'b0;
    monitor_on = 0;
    repeat (3) begin
      @(negedge clk);
      check(pready === 1'b0 && pslverr === 1'b0 && irq === 1'b0,
            "APB outputs or irq_o not low in reset");
    end
    m.model_reset(cycle);
    refresh_expected();

    // Access in the first cycle after reset
    rst_n      = 1'b1;
    monitor_on = 1;
    apb_write('h0100, 32'h0000_0300);
    apb_read('h0100);
    apb_read('h0008);
    apb_read('h0014);
    test_reset_values();
  endtask

  // ===========================================================================
  // Accesses driven cycle by cycle
  // ===========================================================================
  // Drives one transfer on the pins with its setup phase in the cycle after
  // the current falling edge. An apply is requested at edge apply_edge and an
  // event pulse driven at edge event_edge (edge 0 is the setup phase, 1 the
  // first access cycle, -1 and below come before the setup). Returns the wait
  // states, read data and PSLVERR.
  localparam int NO_APPLY = APB_TIMEOUT + 1;

  typedef enum {
    EVENT_NONE,
    EVENT_ALL,
    EVENT_TIMESTAMP,
    EVENT_PRI_LATE
  } event_e;

  task automatic pin_access(input bit write, input int addr, input logic [31:0] data,
                            input int apply_edge, input event_e event_kind, input int event_edge,
                            output int setup_cycle, output int waits, output logic [31:0] rdata,
                            output bit err);
    int first;
    first = -2;
    if (apply_edge < first) first = apply_edge;
    waits = -1;
    setup_cycle = cycle - first;
    for (int edge_index = first; waits < 0; edge_index++) begin
      if (edge_index == apply_edge) frame_end_pending = 1;
      if (event_kind == EVENT_ALL) drive_events(edge_index == event_edge);
      if (event_kind == EVENT_TIMESTAMP) timestamp = 32'(1000 + edge_index);
      if (event_kind == EVENT_PRI_LATE) ev_pri_late = (edge_index == event_edge);
      if (edge_index == 0) begin
        psel    = 1'b1;
        penable = 1'b0;
        pwrite  = write;
        paddr   = APB_ADDR_W'(addr);
        pstrb   = write ? 4'hF : 4'h0;
      end
      if (edge_index == 1) penable = 1'b1;
      if (edge_index >= 0) pwdata = write ? data : read_noise();
      if (edge_index >= 1 && pready === 1'b1) begin
        waits = edge_index - 1;
        rdata = prdata;
        err   = pslverr;
      end
      if (edge_index > APB_TIMEOUT) $fatal(1, "tb_regfile: pin access to %h never completed", addr);
      @(negedge clk);
    end
    drive_events(0);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Accesses around a swapping apply
  // ---------------------------------------------------------------------------
  // The decision is in cycle D, commit_apply_i in D + 1. The lock is judged in
  // the first access cycle A1, and ARMED falls and the refill starts at D + 2,
  // for 513 cycles. Each access type is run with A1 from D to D + 3.
  typedef enum {
    AROUND_SCAN_WRITE,
    AROUND_SCAN_READ,
    AROUND_SHADOW_WRITE,
    AROUND_STATUS_READ
  } around_e;

  task automatic test_access_around_apply();
    int          cycles;
    int          pick;
    int          waits;
    int          want_waits;
    int          addr;
    int          setup_cycle;
    bit          refused;
    bit          err;
    bit          armed_in_first;
    logic [31:0] rdata;
    logic [31:0] data;
    logic [31:0] expected;
    phase      = "accesses around an apply";
    read_rate  = 0;
    sweep_next = -1;
    apb_write('h0018, 0);
    apb_write('h11C, 0);
    for (int kind = AROUND_SCAN_WRITE; kind <= AROUND_STATUS_READ; kind++) begin
      for (int offset = 0; offset < 4; offset++) begin
        while (cycle <= m.refill_end_m) idle(16);
        apb_write(SCAN_BASE + 4 * $urandom_range(511), $urandom());
        commit_and_wait(refused, cycles);
        check(!refused, "set for the apply boundary refused");
        idle(2);

        case (kind)
          AROUND_SCAN_WRITE, AROUND_SCAN_READ: addr = SCAN_BASE + 4 * $urandom_range(511);
          AROUND_SHADOW_WRITE: begin
            pick = $urandom_range(2);
            if (pick == 0) addr = 'h108;
            else if (pick == 1) addr = BMODE_REG;
            else addr = GAIN_BASE + 4 * $urandom_range(GAIN_ENTRIES - 1);
          end
          default: addr = 'h010;
        endcase
        data     = $urandom();
        expected = m.shadow_m[addr/4];

        // A1 = D + offset with the apply in D + 1, so the apply is requested
        // at edge 2 - offset
        pin_access(kind inside {AROUND_SCAN_WRITE, AROUND_SHADOW_WRITE}, addr, data, 2 - offset,
                   EVENT_NONE, 0, setup_cycle, waits, rdata, err);
        check(apply_count > 0 && apply_cycle == setup_cycle + 2 - offset, $sformatf(
              "apply in cycle %0d, setup in %0d", apply_cycle, setup_cycle));
        armed_in_first = (offset <= 1);
        if (kind inside {AROUND_SCAN_WRITE, AROUND_SCAN_READ}) begin
          want_waits = armed_in_first ? SCAN_WAITS :
              REFILL_CYCLES + 1 + apply_cycle - (setup_cycle + 1) + SCAN_WAITS;
        end else begin
          want_waits = REGISTER_WAITS;
        end
        check(waits == want_waits, $sformatf(
              "access type %0d with A1 = D + %0d: %0d wait states, expected %0d",
              kind,
              offset,
              waits,
              want_waits
              ));

        case (kind)
          AROUND_SCAN_WRITE, AROUND_SHADOW_WRITE: begin
            check(err == m.model_write(addr, data, 4'hF, armed_in_first, cycle), $sformatf(
                  "write type %0d with A1 = D + %0d: PSLVERR %b", kind, offset, err));
            check(err == armed_in_first, $sformatf(
                  "write type %0d with A1 = D + %0d: locked %b, expected %b",
                  kind,
                  offset,
                  err,
                  armed_in_first
                  ));
          end
          AROUND_SCAN_READ: begin
            check(!err && rdata[23:0] === expected[23:0], $sformatf(
                  "scan read with A1 = D + %0d: %h, expected the committed %h",
                  offset,
                  rdata,
                  expected
                  ));
          end
          default: begin
            check(
                !err && rdata[STATUS_ARMED] === armed_in_first &&
                  rdata[STATUS_REFILL] === !armed_in_first && rdata[STATUS_BUSY] === 1'b1,
                $sformatf("STATUS with A1 = D + %0d: %h", offset, rdata));
          end
        endcase
        idle(1);
        apb_read(addr);
        apb_read('h0014);
      end
    end
    while (cycle <= m.refill_end_m) idle(16);
    apb_write('h0014, '1);
  endtask

  // ---------------------------------------------------------------------------
  // Cycle of a write and of a read
  // ---------------------------------------------------------------------------
  // A write takes effect at the edge that ends its last access cycle, so an
  // event in that cycle is counted after a clear and an earlier one is
  // cleared. A read returns the value of its first access cycle.
  task automatic test_access_cycles();
    int          waits;
    int          setup_cycle;
    bit          err;
    logic [31:0] rdata;
    phase = "cycle of an access";
    apb_write('h0018, 0);

    // event before the setup phase, in it, in A1 and in A2, the last cycle
    for (int event_edge = -1; event_edge <= 2; event_edge++) begin
      apb_write('h0054, 32'h3F);
      pin_access(1'b1, 'h0054, 32'h3F, NO_APPLY, EVENT_ALL, event_edge, setup_cycle, waits, rdata,
                 err);
      for (int i = 0; i < COUNTERS; i++) m.cnt_m[i] = '0;
      for (int r = 0; r < NUM_RINGS; r++) m.tp_m[r] = '0;
      if (event_edge == 2) model_all_events();
      for (int a = 'h40; a <= 'h50; a += 4) apb_read(a);
      apb_read('h0060);

      apb_write('h0014, '1);
      pin_access(1'b1, 'h0014, '1, NO_APPLY, EVENT_ALL, event_edge, setup_cycle, waits, rdata, err);
      m.error_m = '0;
      if (event_edge == 2) model_all_events();
      apb_read('h0014);
    end
    apb_write('h0054, 32'h3F);
    apb_write('h0014, '1);
    for (int i = 0; i < COUNTERS; i++) m.cnt_m[i] = '0;
    for (int r = 0; r < NUM_RINGS; r++) m.tp_m[r] = '0;

    // TIMESTAMP counts on every edge here, the read returns its A1 value
    pin_access(1'b0, 'h0034, '0, NO_APPLY, EVENT_TIMESTAMP, 0, setup_cycle, waits, rdata, err);
    check(!err && rdata == 32'd1001, $sformatf(
          "TIMESTAMP read %0d, expected its A1 value 1001", rdata));
  endtask

  // ---------------------------------------------------------------------------
  // Transfer across the reset release
  // ---------------------------------------------------------------------------
  // A transfer whose setup phase or first access cycle falls in reset is
  // taken up in its first access cycle after the release as if that were the
  // setup phase, so it completes normally with one more wait state.
  task automatic test_access_across_reset();
    int          waits;
    logic [31:0] data;
    phase = "transfer across the reset release";
    for (int variant = 0; variant < 2; variant++) begin
      data = 32'($urandom());
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b1;
      paddr   = 16'h0108;
      pwdata  = data;
      pstrb   = 4'hF;
      if (variant == 0) begin
        rst_n      = 1'b0;
        monitor_on = 0;
        @(negedge clk);
      end else begin
        @(negedge clk);
        penable    = 1'b1;
        rst_n      = 1'b0;
        monitor_on = 0;
        @(negedge clk);
      end
      m.model_reset(cycle);
      refresh_expected();
      rst_n      = 1'b1;
      monitor_on = 1;
      penable    = 1'b1;
      waits      = 0;
      while (pready !== 1'b1) begin
        @(negedge clk);
        waits++;
        if (waits > APB_TIMEOUT) $fatal(1, "tb_regfile: transfer across reset never completed");
      end
      check(waits == REGISTER_WAITS + 1 && pslverr === 1'b0, $sformatf(
            "transfer %0d across the reset release: %0d wait states, PSLVERR %b",
            variant,
            waits,
            pslverr
            ));
      void'(m.model_write('h108, data, 4'hF, 1'b0, cycle));
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = 1'b0;
      apb_read('h0108);
    end
    test_reset_values();
  endtask

  // ---------------------------------------------------------------------------
  // Doppler ensemble
  // ---------------------------------------------------------------------------
  localparam int DOPPLER_CONFIG = 'h120;
  localparam int DOPPLER_PRI = 'h124;
  localparam int DOPPLER_TAP = 'h128;
  localparam int MODE_IQ_BY_4 = 'h011;
  localparam int MODE_IQ_BY_8 = 'h021;
  localparam int MODE_DOPPLER = 'h100;
  localparam logic [10:0] CAUSE_DOPPLER_ONLY = 11'h100;

  int doppler_changes;
  int doppler_change_cycle;
  doppler_cfg_t doppler_prev;

  always @(posedge clk) begin
    #1;
    if (rst_n && doppler_cfg !== doppler_prev) begin
      doppler_changes++;
      doppler_change_cycle = cycle;
    end
    doppler_prev = doppler_cfg;
  end

  function automatic logic [31:0] doppler_word(int members, int gate, int wall);
    return (32'(members) & 32'h1F) | ((32'(gate) & 32'h3) << 8) | ((32'(wall) & 32'h3) << 12);
  endfunction

  // New PRI and taps, so that an applied set is seen to change the outputs
  task automatic doppler_new_timing();
    apb_write(DOPPLER_PRI, $urandom());
    for (int j = 0; j < 4; j++) apb_write(DOPPLER_TAP + 4 * j, $urandom());
  endtask

  // One line setting, committed and expected to be refused with exactly
  // causes, or applied when causes is 0
  task automatic expect_doppler(int samples, int mode, int members, int gate, int wall,
                                logic [10:0] causes, string what);
    int           cycles;
    int           changes;
    bit           refused;
    doppler_cfg_t active_before;
    apb_write('h100, samples);
    apb_write('h104, mode);
    apb_write(DOPPLER_CONFIG, doppler_word(members, gate, wall));
    doppler_new_timing();
    active_before = doppler_cfg;
    changes = doppler_changes;
    if (causes != '0) begin
      commit_expect_refusal(causes, what);
      check(m.cause_m == causes, $sformatf("%s: causes %b, expected %b", what, m.cause_m, causes));
      check(last_rdata[ERR_CONFIG] === 1'b1, $sformatf("%s: ERROR.CONFIG not set", what));
      idle(4);
      check(doppler_cfg === active_before && doppler_changes == changes, $sformatf(
            "%s: doppler_cfg_o changed after a refused commit", what));
      apb_write('h0014, ERROR_ALL);
    end else begin
      commit_and_wait(refused, cycles);
      check(!refused, $sformatf("%s: refused with causes %b", what, m.cause_m));
      idle($urandom_range(20));
      check(doppler_changes == changes, $sformatf("%s: doppler_cfg_o changed before the apply", what
            ));
      apply_at_frame_end();
      idle(2);
      check(doppler_changes == changes + 1 && doppler_change_cycle == apply_cycle + 1, $sformatf(
            "%s: doppler_cfg_o changed %0d times, last in cycle %0d, apply in %0d",
            what,
            doppler_changes - changes,
            doppler_change_cycle,
            apply_cycle
            ));
      check(
          doppler_cfg.ensemble == 5'(members) && doppler_cfg.gate == 2'(gate) &&
                doppler_cfg.wall == 2'(wall) && line_cfg.doppler == mode[8],
          $sformatf("%s: active set %h not the committed one", what, doppler_cfg));
    end
  endtask

  task automatic test_doppler_registers();
    int          cycles;
    int          addrs   [$];
    bit          refused;
    logic [31:0] data;
    logic [31:0] mask;
    phase = "doppler registers";
    write_valid_config(0, 0);
    apb_write('h10C, 1);
    commit_and_apply(cycles);
    apb_write('h0014, ERROR_ALL);
    addrs = '{
        'h104,
        DOPPLER_CONFIG,
        DOPPLER_PRI,
        DOPPLER_TAP,
        DOPPLER_TAP + 4,
        DOPPLER_TAP + 8,
        DOPPLER_TAP + 12
    };

    // Fields, unused bits and byte strobes
    foreach (addrs[i]) begin
      mask = m.mask_of(addrs[i]);
      apb_write(addrs[i], '1);
      apb_read(addrs[i]);
      check(last_rdata === mask, $sformatf("%h written with ones reads %h", addrs[i], last_rdata));
      apb_write(addrs[i], 0);
      apb_read(addrs[i]);
      check(last_rdata === 32'h0, $sformatf("%h written with 0 reads %h", addrs[i], last_rdata));
      for (int b = 0; b < 4; b++) begin
        data = $urandom();
        apb_write(addrs[i], data, 4'(1 << b));
        apb_read(addrs[i]);
        check(last_rdata[8*b+:8] === (data[8*b+:8] & 8'(mask >> (8 * b))), $sformatf(
              "%h byte %0d reads %h after %h", addrs[i], b, last_rdata, data));
      end
      apb_write(addrs[i], $urandom(), 4'($urandom()));
      apb_read(addrs[i]);
    end
    apb_write('h104, MODE_DOPPLER, 4'b0010);
    apb_read('h104);
    check(last_rdata[8] === 1'b1, "LINE_MODE.DOPPLER not set through byte 1");

    // Byte addresses inside the words. The word before DESKEW, a hole up to
    // release 1.4, holds the compound fields from release 1.5 on.
    foreach (addrs[i]) apb_read(addrs[i] | $urandom_range(3, 1));
    data = $urandom();
    apb_write(COMPOUND_REG, data);
    check(last_err === 1'b0, "write to 0x13C with PSLVERR");
    apb_read(COMPOUND_REG);
    check(last_err === 1'b0 && last_rdata === (data & COMPOUND_FIELDS), $sformatf(
          "0x13C written with %h reads %h, PSLVERR %b", data, last_rdata, last_err));

    // Locked while armed, whatever the fields hold
    apb_write('h104, MODE_IQ_BY_8);
    apb_write('h100, 1024);
    commit_and_wait(refused, cycles);
    check(!refused, "set for the Doppler lock refused");
    foreach (addrs[i]) begin
      apb_write(addrs[i], $urandom(), 4'($urandom_range(15, 1)));
      check(last_err === 1'b1, $sformatf("write to %h while armed without PSLVERR", addrs[i]));
    end
    apb_read('h0014);
    check(last_rdata[ERR_LOCKED] === 1'b1, "ERROR.LOCKED not set by a locked Doppler write");
    apply_at_frame_end();
    foreach (addrs[i]) apb_read(addrs[i]);
    apb_write('h0014, ERROR_ALL);
  endtask

  task automatic test_doppler_causes();
    int cycles;
    phase = "doppler check";
    write_valid_config(0, 0);
    apb_write('h10C, 1);
    commit_and_apply(cycles);
    apb_write('h0014, ERROR_ALL);

    // A legal ensemble, then the cell count at its limit
    expect_doppler(4096, MODE_DOPPLER | MODE_IQ_BY_8, 4, 0, 1, '0, "C = 512 by 8");
    expect_doppler(4096, MODE_DOPPLER | MODE_IQ_BY_4, 4, 0, 1, CAUSE_DOPPLER_ONLY, "C = 1024 by 4");
    expect_doppler(2048, MODE_DOPPLER | MODE_IQ_BY_4, 4, 0, 1, '0, "C = 512 by 4");
    expect_doppler(2064, MODE_DOPPLER | MODE_IQ_BY_4, 4, 0, 1, CAUSE_DOPPLER_ONLY, "C = 516 by 4");
    expect_doppler(64, MODE_DOPPLER | MODE_IQ_BY_8, 2, 0, 0, '0, "C = 8, M = 2, K = 0");

    // C against G
    expect_doppler(4096, MODE_DOPPLER | MODE_IQ_BY_8, 4, 3, 1, '0, "C = 512, G = 8");
    expect_doppler(2064, MODE_DOPPLER | MODE_IQ_BY_8, 4, 1, 1, '0, "C = 258, G = 2");
    expect_doppler(2064, MODE_DOPPLER | MODE_IQ_BY_8, 4, 2, 1, CAUSE_DOPPLER_ONLY,
                   "C = 258, G = 4");
    expect_doppler(2064, MODE_DOPPLER | MODE_IQ_BY_8, 4, 3, 1, CAUSE_DOPPLER_ONLY,
                   "C = 258, G = 8");
    expect_doppler(4064, MODE_DOPPLER | MODE_IQ_BY_8, 4, 2, 1, '0, "C = 508, G = 4");
    expect_doppler(4064, MODE_DOPPLER | MODE_IQ_BY_8, 4, 3, 1, CAUSE_DOPPLER_ONLY,
                   "C = 508, G = 8");
    expect_doppler(1056, MODE_DOPPLER | MODE_IQ_BY_4, 4, 3, 1, '0, "C = 264 by 4, G = 8");
    expect_doppler(1040, MODE_DOPPLER | MODE_IQ_BY_4, 4, 3, 1, CAUSE_DOPPLER_ONLY,
                   "C = 260 by 4, G = 8");

    // Ensemble against the wall filter
    for (int wall = 0; wall < 4; wall++) begin
      expect_doppler(1024, MODE_DOPPLER | MODE_IQ_BY_8, wall + 1, 0, wall, CAUSE_DOPPLER_ONLY,
                     $sformatf("M = K + 1, K = %0d", wall));
      expect_doppler(1024, MODE_DOPPLER | MODE_IQ_BY_8, wall + 2, 0, wall, '0, $sformatf(
                     "M = K + 2, K = %0d", wall));
    end
    expect_doppler(1024, MODE_DOPPLER | MODE_IQ_BY_8, 0, 0, 0, CAUSE_DOPPLER_ONLY, "M = 0");
    expect_doppler(1024, MODE_DOPPLER | MODE_IQ_BY_8, 16, 1, 3, '0, "M = 16, K = 3");
    expect_doppler(1024, MODE_DOPPLER | MODE_IQ_BY_8, 17, 1, 3, CAUSE_DOPPLER_ONLY, "M = 17");
    expect_doppler(1024, MODE_DOPPLER | MODE_IQ_BY_8, 31, 1, 0, CAUSE_DOPPLER_ONLY, "M = 31");

    // Mode and decimation
    expect_doppler(1024, MODE_DOPPLER | 'h020, 4, 0, 1, CAUSE_DOPPLER_ONLY, "RF mode");
    expect_doppler(1024, MODE_DOPPLER | 'h000, 4, 0, 1, CAUSE_DOPPLER_ONLY, "RF mode, D = 2");
    expect_doppler(1024, MODE_DOPPLER | 'h001, 4, 0, 1, CAUSE_DOPPLER_ONLY, "D = 2, C = 512");
    expect_doppler(64, MODE_DOPPLER | 'h001, 4, 0, 1, CAUSE_DOPPLER_ONLY, "D = 2, C = 32");
    expect_doppler(1024, MODE_DOPPLER | 'h031, 4, 0, 1, 9'h010, "decimation code 3");
    expect_doppler(1024, MODE_DOPPLER | 'h031, 1, 0, 1, 9'h110, "decimation code 3, M = 1");

    // Without the flag the Doppler fields are not checked, and they are applied all the same
    expect_doppler(4096, 'h020, 0, 3, 3, '0, "DOPPLER clear, RF, M = 0");
    expect_doppler(4096, 'h001, 17, 2, 3, '0, "DOPPLER clear, D = 2, M = 17");
    expect_doppler(4096, MODE_IQ_BY_4, 31, 3, 2, '0, "DOPPLER clear, C = 1024, M = 31");
    expect_doppler(2064, MODE_IQ_BY_8, 1, 3, 3, '0, "DOPPLER clear, C = 258, G = 8");

    // Beside other causes
    apb_write('h10C, 0);
    expect_doppler(4096, MODE_DOPPLER | MODE_IQ_BY_4, 4, 0, 1, CAUSE_DOPPLER_ONLY | 9'h001,
                   "empty mask and C = 1024");
    apb_write('h10C, 1);
    expect_doppler(4112, MODE_DOPPLER | MODE_IQ_BY_8, 1, 0, 0, CAUSE_DOPPLER_ONLY | 9'h008,
                   "N = 4112 and M = 1");
    expect_doppler(4096, MODE_DOPPLER | MODE_IQ_BY_8, 8, 0, 3, '0, "legal ensemble again");
    apb_read('h001C);
  endtask

  // Random line and ensemble settings, judged by the model
  task automatic test_doppler_random();
    int cycles;
    int refusals;
    int applies;
    bit refused;
    phase = "random doppler check";
    write_valid_config(0, 0);
    apb_write('h10C, 1);
    refusals = 0;
    applies  = 0;
    for (int round = 0; round < 60; round++) begin
      apb_write('h100, ($urandom_range(7) == 0) ? $urandom_range(4200) : 16 * $urandom_range(256, 4
                ));
      apb_write('h104, $urandom() & 32'h131 | (($urandom_range(3) != 0) ? MODE_DOPPLER : 0));
      apb_write(DOPPLER_CONFIG, ($urandom_range(3) == 0) ? $urandom() : doppler_word(
                $urandom_range(17, 1), $urandom_range(3), $urandom_range(3)));
      doppler_new_timing();
      commit_and_wait(refused, cycles);
      check(cycles <= CHECK_LIMIT + POLL_SLACK, $sformatf("Doppler check took %0d cycles", cycles));
      if (refused) begin
        refusals++;
        apb_read('h001C);
        apb_write('h0014, ERROR_ALL);
      end else begin
        applies++;
        apply_at_frame_end();
      end
    end
    check(refusals > 0 && applies > 0, $sformatf(
          "random Doppler sets: %0d refused, %0d applied", refusals, applies));
    apb_write('h100, 1024);
    apb_write('h104, 0);
    commit_and_apply(cycles);
  endtask

  // ---------------------------------------------------------------------------
  // Synthetic transmit aperture
  // ---------------------------------------------------------------------------
  localparam int MODE_STA = 1 << STA_MODE_BIT;
  localparam logic [10:0] CAUSE_STA_ONLY = 11'h200;
  localparam logic [10:0] CAUSE_EMPTY_MASK = 11'h001;
  localparam logic [10:0] CAUSE_LENGTH = 11'h008;
  localparam logic [10:0] CAUSE_MODE = 11'h010;
  localparam logic [10:0] CAUSE_CODE = 11'h080;
  localparam int STA_FIELD_COUNT = 3;

  // Changes of the flag, the mask and the shift on line_cfg_o
  int         sta_changes     [STA_FIELD_COUNT];
  int         sta_change_cycle[STA_FIELD_COUNT];
  logic [7:0] sta_now         [STA_FIELD_COUNT];
  logic [7:0] sta_prev        [STA_FIELD_COUNT];

  always @(posedge clk) begin
    #1;
    sta_now = '{8'(line_cfg.sta), line_cfg.sta_mask, 8'(line_cfg.sta_shift)};
    for (int f = 0; f < STA_FIELD_COUNT; f++) begin
      if (rst_n && sta_now[f] !== sta_prev[f]) begin
        sta_changes[f]++;
        sta_change_cycle[f] = cycle;
      end
    end
    sta_prev = sta_now;
  end

  function automatic logic [31:0] sta_word(int mask, int shift);
    return (32'(mask) & 32'hFF) | ((32'(shift) & 32'h3) << 8);
  endfunction

  // A line that passes every check with the flag set: one uncoded zone,
  // zone starts that pass the order and overlap checks for any mask, and no
  // Doppler flag
  task automatic write_sta_base(int zone);
    write_valid_config(0, 0);
    apb_write('h100, 2048);
    apb_write('h104, MODE_STA | ($urandom_range(2) << 4) | $urandom_range(1));
    apb_write('h10C, 1 << zone);
    for (int z = 0; z < ZONES; z++) begin
      apb_write('h304 + 64 * z, 100 + 200 * z);
      apb_write('h308 + 64 * z, 0);
      write_code(z, code_control(0, 0, $urandom_range(31), $urandom_range(31), $urandom_range(15)),
                 $urandom(), $urandom());
    end
    apb_write(LINE_STA, sta_word($urandom_range(STA_RINGS, 1), $urandom_range(3)));
  endtask

  // Commits the shadow set, expecting exactly causes, or an apply for 0
  task automatic expect_sta(logic [10:0] causes, string what);
    int        cycles;
    bit        refused;
    line_cfg_t active_before;
    active_before = line_cfg;
    if (causes != '0) begin
      commit_expect_refusal(causes, what);
      apb_read('h001C);
      check(last_rdata === 32'(causes), $sformatf(
            "%s: CONFIG_CAUSE %h, expected %h", what, last_rdata, causes));
      idle(4);
      check(line_cfg === active_before, $sformatf("%s: line_cfg_o changed after a refusal", what));
      apb_write('h0014, ERROR_ALL);
    end else begin
      commit_and_wait(refused, cycles);
      check(!refused, $sformatf("%s: refused with causes %b", what, m.cause_m));
      apply_at_frame_end();
      idle(2);
      check(
          line_cfg.sta === m.shadow_m['h104/4][STA_MODE_BIT] &&
                line_cfg.sta_mask === (m.shadow_m[LINE_STA/4][7:0] & 8'(STA_RINGS)) &&
                line_cfg.sta_shift === m.shadow_m[LINE_STA/4][9:8],
          $sformatf("%s: STA fields of line_cfg_o not the committed ones", what));
    end
  endtask

  task automatic test_sta_registers();
    int          cycles;
    int          mask;
    int          shift;
    bit          flag;
    bit          refused;
    int          changes [STA_FIELD_COUNT];
    logic [31:0] data;
    phase = "sta registers";
    write_valid_config(0, 0);
    for (int z = 0; z < ZONES; z++) write_code(z, 0, 0, 0);
    apb_write('h10C, 1);
    commit_and_apply(cycles);
    apb_write('h0014, ERROR_ALL);

    // Fields, unused bits and byte strobes
    apb_write(LINE_STA, '1);
    apb_read(LINE_STA);
    check(last_rdata === STA_FIELDS, $sformatf("LINE_STA written with ones reads %h", last_rdata));
    apb_write(LINE_STA, 0);
    apb_read(LINE_STA);
    check(last_rdata === 32'h0, $sformatf("LINE_STA written with 0 reads %h", last_rdata));
    for (int b = 0; b < 4; b++) begin
      data = $urandom();
      apb_write(LINE_STA, data, 4'(1 << b));
      apb_read(LINE_STA);
      check(last_rdata[8*b+:8] === (data[8*b+:8] & 8'(STA_FIELDS >> (8 * b))), $sformatf(
            "LINE_STA byte %0d reads %h after %h", b, last_rdata, data));
    end
    apb_write(LINE_STA, 32'h3FF);
    apb_write(LINE_STA, 32'h0, 4'b0010);
    apb_read(LINE_STA);
    check(last_rdata === STA_RINGS, $sformatf("LINE_STA reads %h after a byte 1 clear", last_rdata
          ));
    apb_write(LINE_STA, 32'h300, 4'b1110);
    apb_write(LINE_STA, 32'h0, 4'b1101);
    apb_read(LINE_STA);
    check(last_rdata === 32'h300, $sformatf("LINE_STA reads %h after a byte 0 clear", last_rdata));

    // Mask bits of rings the build does not have read as 0
    for (int t = 0; t < 8; t++) begin
      apb_write(LINE_STA, sta_word(1 << t, t % 4));
      apb_read(LINE_STA);
      check(last_rdata === sta_word((t < NUM_RINGS) ? (1 << t) : 0, t % 4), $sformatf(
            "LINE_STA written with mask bit %0d reads %h", t, last_rdata));
    end
    apb_write(LINE_STA, 32'hFF & ~STA_RINGS);
    apb_read(LINE_STA);
    check(last_rdata === 32'h0, $sformatf("LINE_STA with absent rings only reads %h", last_rdata));

    // LINE_MODE.STA sits in byte 1 beside DOPPLER
    apb_write('h104, 0);
    apb_write('h104, MODE_STA, 4'b0010);
    apb_read('h104);
    check(last_rdata === MODE_STA, $sformatf(
          "LINE_MODE reads %h after STA through byte 1", last_rdata));
    apb_write('h104, ~MODE_STA, 4'b1101);
    apb_read('h104);
    check(last_rdata[STA_MODE_BIT] === 1'b1, "LINE_MODE.STA lost by a write of bytes 3, 2 and 0");
    apb_write('h104, MODE_DOPPLER, 4'b0010);
    apb_read('h104);
    check(last_rdata[STA_MODE_BIT] === 1'b0 && last_rdata[8] === 1'b1, $sformatf(
          "LINE_MODE reads %h after DOPPLER through byte 1", last_rdata));
    apb_write('h104, 0);

    // Byte addresses inside the word
    for (int a = 1; a < 4; a++) apb_read(LINE_STA | a);

    // Locked while armed
    apb_write(LINE_STA, sta_word(STA_RINGS, 1));
    commit_and_wait(refused, cycles);
    check(!refused, "set for the STA lock refused");
    apb_write(LINE_STA, $urandom(), 4'($urandom_range(15, 1)));
    check(last_err === 1'b1, "LINE_STA write while armed without PSLVERR");
    apb_write('h104, MODE_STA);
    check(last_err === 1'b1, "LINE_MODE.STA write while armed without PSLVERR");
    apb_read(LINE_STA);
    check(last_rdata === sta_word(STA_RINGS, 1), $sformatf(
          "LINE_STA reads %h after a locked write", last_rdata));
    apb_read('h104);
    check(last_rdata[STA_MODE_BIT] === 1'b0, "LINE_MODE.STA set by a locked write");
    apb_read('h0014);
    check(last_rdata[ERR_LOCKED] === 1'b1, "ERROR.LOCKED not set by a locked STA write");
    apply_at_frame_end();
    apb_write('h0014, ERROR_ALL);

    // Flag, mask and shift turn together, one cycle after commit_apply_i
    for (int round = 0; round < 6; round++) begin
      flag = !line_cfg.sta;
      do mask = $urandom_range(STA_RINGS, 1); while (mask == int'(line_cfg.sta_mask));
      shift = (int'(line_cfg.sta_shift) + $urandom_range(3, 1)) % 4;
      apb_write(LINE_STA, sta_word(mask | ($urandom() & ~STA_RINGS), shift));
      apb_write('h104, flag ? MODE_STA : 0);
      changes = sta_changes;
      commit_and_wait(refused, cycles);
      check(!refused, "STA set for the apply refused");
      idle($urandom_range(30));
      check(sta_changes == changes, "STA fields of line_cfg_o changed before the apply");
      apply_at_frame_end();
      idle(2);
      for (int f = 0; f < STA_FIELD_COUNT; f++) begin
        check(sta_changes[f] == changes[f] + 1 && sta_change_cycle[f] == apply_cycle + 1, $sformatf(
              "STA field %0d changed %0d times, last in cycle %0d, apply in %0d",
              f,
              sta_changes[f] - changes[f],
              sta_change_cycle[f],
              apply_cycle
              ));
      end
      check(
          line_cfg.sta === flag && line_cfg.sta_mask === 8'(mask) &&
                line_cfg.sta_shift === 2'(shift),
          $sformatf(
          "line_cfg_o STA fields %b %h %0d, expected %b %h %0d",
          line_cfg.sta,
          line_cfg.sta_mask,
          line_cfg.sta_shift,
          flag,
          mask,
          shift
          ));
    end
    apb_write('h104, 0);
    commit_and_apply(cycles);
  endtask

  task automatic test_sta_causes();
    int          zone;
    int          other;
    logic [31:0] ones;
    phase = "sta check";
    zone  = $urandom_range(ZONES - 1);
    other = (zone + 1 + $urandom_range(ZONES - 2)) % ZONES;
    ones  = 32'h5555_5555;
    write_sta_base(zone);
    expect_sta('0, "legal STA set");
    check(line_cfg.sta === 1'b1, "legal STA set not applied with its flag");

    // Transmit mask
    apb_write(LINE_STA, sta_word(0, 3));
    expect_sta(CAUSE_STA_ONLY, "empty transmit mask");
    if (NUM_RINGS < 8) begin
      apb_write(LINE_STA, sta_word(32'hFF & ~STA_RINGS, 0));
      expect_sta(CAUSE_STA_ONLY, "transmit mask of absent rings only");
    end
    apb_write(LINE_STA, sta_word(1 << (NUM_RINGS - 1), 0));
    expect_sta('0, "outermost ring alone");
    apb_write(LINE_STA, sta_word(STA_RINGS, 3));

    // Zone mask
    apb_write('h10C, 0);
    expect_sta(CAUSE_EMPTY_MASK | CAUSE_STA_ONLY, "zone mask 0");
    apb_write('h10C, (1 << zone) | (1 << other));
    expect_sta(CAUSE_STA_ONLY, "two zones");
    apb_write('h10C, 32'h7);
    expect_sta(CAUSE_STA_ONLY, "three zones");
    apb_write('h10C, 32'hF);
    expect_sta(CAUSE_STA_ONLY, "four zones");
    apb_write('h10C, 1 << other);
    expect_sta('0, "another single zone");
    apb_write('h10C, 1 << zone);

    // Code flags of the fired zone
    write_code(zone, code_control(1, 0, 4, 4, 0), ones, ones);
    expect_sta(CAUSE_STA_ONLY, "CODED");
    write_code(zone, code_control(1, 1, 16, 16, 15), ones, ones);
    expect_sta(CAUSE_STA_ONLY, "CODED and PAIR");
    write_code(zone, code_control(0, 1, 4, 4, 0), ones, ones);
    expect_sta(CAUSE_STA_ONLY, "PAIR alone");
    write_code(zone, code_control(0, 0, 0, 0, 0, 1), ones, ones);
    expect_sta(CAUSE_STA_ONLY, "INVERT");
    write_code(zone, code_control(1, 0, 4, 4, 0, 1), ones, ones);
    expect_sta(CAUSE_CODE | CAUSE_STA_ONLY, "CODED and INVERT");
    write_code(zone, code_control(0, 0, 31, 31, 15), 32'hAAAA_AAAA, 32'hAAAA_AAAA);
    write_code(other, code_control(1, 1, 4, 4, 0, 1), ones, ones);
    expect_sta('0, "coded and inverted zone outside the mask");
    write_code(other, 0, 0, 0);

    // Doppler flag, with a legal and an illegal ensemble
    apb_write('h100, 1024);
    apb_write(DOPPLER_CONFIG, doppler_word(4, 0, 1));
    apb_write('h104, MODE_STA | MODE_DOPPLER | MODE_IQ_BY_8);
    expect_sta(CAUSE_STA_ONLY, "DOPPLER with a legal ensemble");
    apb_write('h104, MODE_STA | MODE_DOPPLER | 'h020);
    expect_sta(CAUSE_DOPPLER_ONLY | CAUSE_STA_ONLY, "DOPPLER in RF mode");
    apb_write('h104, MODE_STA | MODE_IQ_BY_8);
    expect_sta('0, "IQ by 8 without DOPPLER");

    // Beside other causes
    apb_write('h100, 1000);
    apb_write(LINE_STA, sta_word(0, 1));
    expect_sta(CAUSE_LENGTH | CAUSE_STA_ONLY, "N = 1000 and an empty transmit mask");
    apb_write('h100, 2048);
    apb_write(LINE_STA, sta_word(STA_RINGS, 2));
    apb_write('h104, MODE_STA | 'h031);
    apb_write('h10C, 32'h3);
    expect_sta(CAUSE_MODE | CAUSE_STA_ONLY, "decimation code 3 and two zones");
    apb_write('h10C, 0);
    write_code(zone, code_control(1, 0, 0, 4, 0), ones, ones);
    expect_sta(CAUSE_EMPTY_MASK | CAUSE_MODE | CAUSE_STA_ONLY, "three causes with STA");
    apb_write('h10C, 1 << zone);
    expect_sta(CAUSE_MODE | CAUSE_CODE | CAUSE_STA_ONLY, "bad code set on the STA zone");

    // With the flag clear LINE_STA and the STA rules change no check
    apb_write('h104, 'h021);
    apb_write(LINE_STA, sta_word(0, 3));
    apb_write('h10C, 32'hF);
    write_code(zone, code_control(1, 1, 4, 4, 0), ones, ones);
    expect_sta('0, "STA clear, empty transmit mask, four zones, coded");
    apb_write(DOPPLER_CONFIG, doppler_word(4, 0, 1));
    apb_write('h104, MODE_DOPPLER | MODE_IQ_BY_8);
    apb_write('h100, 1024);
    apb_write('h10C, 32'h3);
    expect_sta('0, "STA clear, Doppler line with two zones");
    apb_write('h104, 0);
    apb_write('h10C, 0);
    expect_sta(CAUSE_EMPTY_MASK, "STA clear, zone mask 0");

    // A legal set again, then the flag cleared
    write_code(zone, 0, 0, 0);
    apb_write('h10C, 1 << zone);
    apb_write('h104, MODE_STA | MODE_IQ_BY_4);
    apb_write(LINE_STA, sta_word($urandom_range(STA_RINGS, 1), $urandom_range(3)));
    expect_sta('0, "legal STA set again");
    apb_write('h104, 0);
    expect_sta('0, "STA cleared");
    apb_read('h001C);
  endtask

  // Random STA lines, judged by the model
  task automatic test_sta_random();
    int          cycles;
    int          refusals;
    int          sta_refusals;
    int          sta_applies;
    int          chips;
    int          chip_len;
    bit          refused;
    logic [ 2:0] flags;
    logic [31:0] mode;
    logic [31:0] word;
    phase = "random sta check";
    write_sta_base($urandom_range(ZONES - 1));
    refusals     = 0;
    sta_refusals = 0;
    sta_applies  = 0;
    for (int round = 0; round < 80; round++) begin
      mode = $urandom() & 32'h31;
      if ($urandom_range(5) != 0) mode |= MODE_STA;
      if ($urandom_range(4) == 0) mode |= MODE_DOPPLER;
      apb_write('h104, mode);
      apb_write('h10C, ($urandom_range(3) == 0) ? $urandom_range(15) : 1 << $urandom_range(3));
      word = doppler_word($urandom_range(16, 3), $urandom_range(3), 1);
      apb_write(DOPPLER_CONFIG, $urandom_range(1) ? $urandom() : word);
      word = $urandom();
      if ($urandom_range(4) == 0) word[7:0] = 8'($urandom()) & ~8'(STA_RINGS);
      apb_write(LINE_STA, word);
      for (int z = 0; z < ZONES; z++) begin
        flags    = 3'($urandom()) & 3'($urandom()) & 3'($urandom());
        chips    = $urandom_range(16, 1);
        chip_len = $urandom_range(16, 1);
        word     = code_control(flags[0], flags[1], chips, chip_len, $urandom_range(15), flags[2]);
        write_code(z, word, legal_chips(16), legal_chips(16));
      end
      commit_and_wait(refused, cycles);
      check(cycles <= CHECK_LIMIT + POLL_SLACK, $sformatf("STA check took %0d cycles", cycles));
      if (refused) begin
        refusals++;
        if (m.cause_m[STA_CAUSE]) sta_refusals++;
        apb_read('h001C);
        apb_write('h0014, ERROR_ALL);
      end else begin
        if (m.committed_m['h104/4][STA_MODE_BIT]) sta_applies++;
        apply_at_frame_end();
      end
    end
    check(refusals > 0 && sta_refusals > 0 && sta_applies > 0, $sformatf(
          "random STA sets: %0d refused, %0d of them for STA, %0d STA sets applied",
          refusals,
          sta_refusals,
          sta_applies
          ));
    apb_write('h104, 0);
    commit_and_apply(cycles);
  endtask

  // ERROR.PRI_LATE from its one-cycle event
  task automatic test_pri_late();
    int waits;
    int setup_cycle;
    bit err;
    logic [31:0] rdata;
    phase = "PRI late";
    apb_write('h0014, ERROR_ALL);
    apb_write('h0018, 0);
    apb_read('h0014);
    check(last_rdata === 32'h0, $sformatf("ERROR %h before the event", last_rdata));

    // Sticky, and an interrupt only when enabled
    apb_write('h0018, 1 << PRI_LATE_BIT);
    ev_pri_late = 1'b1;
    @(negedge clk);
    ev_pri_late = 1'b0;
    m.error_m[PRI_LATE_BIT] = 1;
    check(irq === 1'b1, "irq_o low with PRI_LATE set and enabled");
    idle($urandom_range(50, 5));
    apb_read('h0014);
    check(last_rdata === 32'(1 << PRI_LATE_BIT), $sformatf(
          "ERROR %h after one PRI-late event", last_rdata));
    apb_write('h0014, ERROR_ALL & ~(1 << PRI_LATE_BIT));
    apb_read('h0014);
    check(last_rdata[PRI_LATE_BIT] === 1'b1 && irq === 1'b1, "PRI_LATE cleared by other W1C bits");
    apb_write('h0018, ERROR_ALL & ~(1 << PRI_LATE_BIT));
    idle(1);
    check(irq === 1'b0, "irq_o high with PRI_LATE set but not enabled");
    apb_write('h0018, ERROR_ALL);
    idle(1);
    check(irq === 1'b1, "irq_o low with PRI_LATE set and every bit enabled");
    apb_write('h0014, 1 << PRI_LATE_BIT);
    apb_read('h0014);
    idle(1);
    check(last_rdata[PRI_LATE_BIT] === 1'b0 && irq === 1'b0, "PRI_LATE not cleared by its W1C");

    // An event in the last access cycle of the clear leaves the bit set, an
    // earlier one is cleared
    for (int event_edge = -1; event_edge <= 2; event_edge++) begin
      pin_access(1'b1, 'h0014, 1 << PRI_LATE_BIT, NO_APPLY, EVENT_PRI_LATE, event_edge, setup_cycle,
                 waits, rdata, err);
      check(!err, "W1C of PRI_LATE with PSLVERR");
      m.error_m[PRI_LATE_BIT] = (event_edge == 2);
      apb_read('h0014);
      check(last_rdata[PRI_LATE_BIT] === (event_edge == 2), $sformatf(
            "PRI-late event at edge %0d of its W1C: ERROR %h", event_edge, last_rdata));
      apb_write('h0014, ERROR_ALL);
    end
    apb_write('h0018, 0);
    apb_write('h0014, ERROR_ALL);
  endtask

  // ---------------------------------------------------------------------------
  // Compound line
  // ---------------------------------------------------------------------------
  `include "tb_regfile_compound.svh"

  // ---------------------------------------------------------------------------
  // B-mode line
  // ---------------------------------------------------------------------------
  `include "tb_regfile_bmode.svh"

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  initial begin
    passed = 0;
    failed = 0;
    cycle  = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    noise_state = 32'(seed) * 32'h9E37_79B1 | 32'h1;
    phase        = "reset";
    hook         = HOOK_NONE;
    rst_n        = 1'b0;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    pstrb        = '0;
    pprot        = '0;
    scan_rd_en   = 1'b0;
    scan_rd_addr = '0;
    commit_apply = 1'b0;
    drive_events(0);
    enc_position      = POS_W'($urandom());
    index_position    = POS_W'($urandom());
    line_number       = $urandom();
    timestamp         = $urandom();
    line_in_flight    = 1'b0;
    scan_armed        = 1'b1;
    reverse           = 1'b1;
    frame_end_pending = 0;
    read_rate         = 0;
    sweep_next        = -1;
    read_pending      = 0;
    apply_count       = 0;
    apply_cycle       = 0;
    monitor_on        = 0;
    m                 = new();
    m.model_reset(cycle);
    refresh_expected();
    collect_mapped();

    repeat (5) @(negedge clk);
    rst_n      = 1'b1;
    monitor_on = 1;
    test_reset_values();
    test_map_sweep();
    test_random_access();
    test_commit_frame();
    test_check_during_traffic();
    test_causes();
    test_code_registers();
    test_code_causes();
    test_invert();
    test_code_random();
    test_doppler_registers();
    test_doppler_causes();
    test_doppler_random();
    test_sta_registers();
    test_sta_causes();
    test_sta_random();
    test_compound_registers();
    test_compound_causes();
    test_compound_random();
    test_bmode_registers();
    test_bmode_causes();
    test_bmode_random();
    test_pri_late();
    test_in_flight();
    test_back_to_back();
    test_freeze();
    test_wait_states();
    test_increments();
    test_counters();
    test_access_around_apply();
    test_access_cycles();
    test_reset_in_access();
    test_access_across_reset();
    test_random_access();

    idle(4);
    $display("tb_regfile: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_regfile: %0d checks failed", failed);
    $finish;
  end

endmodule

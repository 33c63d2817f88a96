// =============================================================================
// alb_regfile_tables.sv : shadow and active configuration tables
// =============================================================================

`include "alb_assert.svh"

module alb_regfile_tables
  import alb_pkg::*;
  import alb_reg_pkg::*;
#(
    parameter int NUM_RINGS = 8
) (
    input  logic                                                   clk_i,
    // The assertion macros read rst_ni in disable iff, beside the async reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Register write, strobes already merged
    input  logic                                                   write_i,
    input  logic          [APB_ADDR_W-1:0]                         addr_i,
    input  logic          [APB_DATA_W-1:0]                         wdata_i,
    input  logic                                                   apply_i,
    input  logic          [ NUM_RINGS-1:0][WEIGHT_W-1:0]           ramp_inc_i,
    input  logic          [     ZONES-1:0][WEIGHT_W-1:0]           blend_inc_i,
    // Shadow set
    output line_cfg_t                                              line_shadow_o,
    output ring_cfg_t     [ NUM_RINGS-1:0]                         ring_shadow_o,
    output zone_cfg_t     [     ZONES-1:0]                         zone_shadow_o,
    output code_cfg_t     [     ZONES-1:0]                         code_shadow_o,
    output pattern_t      [  PATTERNS-1:0]                         pattern_shadow_o,
    output coef_t         [     BANKS-1:0][  PHASES-1:0][TAPS-1:0] fir_shadow_o,
    output logic          [ NUM_RINGS-1:0][DESKEW_W-1:0]           deskew_shadow_o,
    output scan_cfg_t                                              scan_cfg_shadow_o,
    output doppler_cfg_t                                           doppler_shadow_o,
    output compound_cfg_t                                          compound_shadow_o,
    output bmode_cfg_t                                             bmode_shadow_o,
    // Active set
    output line_cfg_t                                              line_active_o,
    output ring_cfg_t     [ NUM_RINGS-1:0]                         ring_active_o,
    output zone_cfg_t     [     ZONES-1:0]                         zone_active_o,
    output code_cfg_t     [     ZONES-1:0]                         code_active_o,
    output pattern_t      [  PATTERNS-1:0]                         pattern_active_o,
    output coef_t         [     BANKS-1:0][  PHASES-1:0][TAPS-1:0] fir_active_o,
    output logic          [ NUM_RINGS-1:0][DESKEW_W-1:0]           deskew_active_o,
    output scan_cfg_t                                              scan_cfg_active_o,
    output doppler_cfg_t                                           doppler_active_o,
    output compound_cfg_t                                          compound_active_o,
    output bmode_cfg_t                                             bmode_active_o
);

  localparam int WORD_LSB = 2;
  localparam int WORD_BYTES = APB_DATA_W / 8;
  localparam int RING_IDX_W = $clog2(MAX_RINGS);
  localparam int ZONE_IDX_W = $clog2(ZONES);
  localparam int PATTERN_IDX_BITS = $clog2(PATTERNS);
  localparam int FIR_ENTRIES = BANKS * PHASES * TAPS;
  localparam int FIR_IDX_W = $clog2(FIR_ENTRIES);
  localparam int CODES_PER_WORD = APB_DATA_W / PULSE_W;
  localparam int CODE_WORDS = PATTERN_LEN_MAX / CODES_PER_WORD;
  localparam int CODE_WORD_W = $clog2(CODE_WORDS);
  localparam int RING_LSB = $clog2(RING_STRIDE);
  localparam int ZONE_LSB = $clog2(ZONE_STRIDE);
  localparam int PATTERN_LSB = $clog2(PATTERN_STRIDE);
  localparam int CHIP_LSB = $clog2(CHIP_STRIDE);
  localparam int CHIP_TAP_W = $clog2(CHIP_TAPS);
  localparam int GAIN_IDX_W = $clog2(GAIN_POINTS);

  localparam int RING_ARRAY_SPAN = MAX_RINGS * WORD_BYTES;
  localparam int RING_SPAN = MAX_RINGS * RING_STRIDE;
  localparam int ZONE_SPAN = ZONES * ZONE_STRIDE;
  localparam int PATTERN_SPAN = PATTERNS * PATTERN_STRIDE;
  localparam int FIR_SPAN = FIR_ENTRIES * WORD_BYTES;
  localparam int CHIP_SPAN = ZONES * CHIP_STRIDE;
  localparam int GAIN_SPAN = GAIN_POINTS * WORD_BYTES;

  localparam int LINE_SAMPLES_RESET = 1024;
  localparam int ZONE_MASK_RESET = 1;
  localparam logic [MAX_RINGS-1:0] BUILD_RINGS = MAX_RINGS'((1 << NUM_RINGS) - 1);

  localparam line_cfg_t LINE_RESET = '{
      samples: DEPTH_W'(LINE_SAMPLES_RESET),
      mode: MODE_RF,
      doppler: 1'b0,
      decim: DECIM_2,
      nco: '0,
      zone_mask: ZONES'(ZONE_MASK_RESET),
      min_period: '0,
      dead_time: '0,
      blank_guard: '0,
      sta: 1'b0,
      sta_mask: '0,
      sta_shift: '0,
      compound: 1'b0,
      bmode: 1'b0
  };

  typedef logic [APB_ADDR_W-1:0] addr_t;

  function automatic logic in_block(addr_t addr, addr_t base, addr_t span);
    return (addr >= base) && (addr < base + span);
  endfunction

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  // Every table base is aligned to its span, so the fields are address bits
  logic                        sel_deskew;
  logic                        sel_ring;
  logic                        sel_zone;
  logic                        sel_pattern;
  logic                        sel_fir;
  logic                        sel_chip;
  logic                        sel_gain;
  logic [      RING_IDX_W-1:0] ring;
  logic [        RING_LSB-1:0] ring_field;
  logic [      ZONE_IDX_W-1:0] zone;
  logic [        ZONE_LSB-1:0] zone_field;
  logic [      RING_IDX_W-1:0] zone_ring;
  logic [PATTERN_IDX_BITS-1:0] pattern;
  logic [     PATTERN_LSB-1:0] pattern_field;
  logic [     CODE_WORD_W-1:0] code_word;
  logic [       FIR_IDX_W-1:0] fir;
  logic [      ZONE_IDX_W-1:0] chip_zone;
  logic [      CHIP_TAP_W-1:0] chip_tap;
  logic [      GAIN_IDX_W-1:0] gain;

  assign sel_deskew    = in_block(addr_i, REG_DESKEW, addr_t'(RING_ARRAY_SPAN));
  assign sel_ring      = in_block(addr_i, TBL_RING, addr_t'(RING_SPAN));
  assign sel_zone      = in_block(addr_i, TBL_ZONE, addr_t'(ZONE_SPAN));
  assign sel_pattern   = in_block(addr_i, TBL_PATTERN, addr_t'(PATTERN_SPAN));
  assign sel_fir       = in_block(addr_i, TBL_FIR, addr_t'(FIR_SPAN));
  assign sel_chip      = in_block(addr_i, TBL_CHIP, addr_t'(CHIP_SPAN));
  assign sel_gain      = in_block(addr_i, TBL_GAIN, addr_t'(GAIN_SPAN));
  assign ring          = addr_i[RING_LSB+:RING_IDX_W];
  assign ring_field    = addr_i[RING_LSB-1:0];
  assign zone          = addr_i[ZONE_LSB+:ZONE_IDX_W];
  assign zone_field    = addr_i[ZONE_LSB-1:0];
  assign zone_ring     = addr_i[WORD_LSB+:RING_IDX_W];
  assign pattern       = addr_i[PATTERN_LSB+:PATTERN_IDX_BITS];
  assign pattern_field = addr_i[PATTERN_LSB-1:0];
  assign code_word     = addr_i[WORD_LSB+:CODE_WORD_W];
  assign fir           = addr_i[WORD_LSB+:FIR_IDX_W];
  assign chip_zone     = addr_i[CHIP_LSB+:ZONE_IDX_W];
  assign chip_tap      = addr_i[WORD_LSB+:CHIP_TAP_W];
  assign gain          = addr_i[WORD_LSB+:GAIN_IDX_W];

  // ---------------------------------------------------------------------------
  // Shadow set
  // ---------------------------------------------------------------------------
  line_cfg_t                                             line_shadow_q;
  ring_cfg_t     [NUM_RINGS-1:0]                         ring_shadow_q;
  zone_cfg_t     [    ZONES-1:0]                         zone_shadow_q;
  code_cfg_t     [    ZONES-1:0]                         code_shadow_q;
  pattern_t      [ PATTERNS-1:0]                         pattern_shadow_q;
  coef_t         [    BANKS-1:0][  PHASES-1:0][TAPS-1:0] fir_shadow_q;
  logic          [NUM_RINGS-1:0][DESKEW_W-1:0]           deskew_shadow_q;
  scan_cfg_t                                             scan_cfg_shadow_q;
  doppler_cfg_t                                          doppler_shadow_q;
  compound_cfg_t                                         compound_shadow_q;
  bmode_cfg_t                                            bmode_shadow_q;
  line_cfg_t                                             line_active_q;
  ring_cfg_t     [NUM_RINGS-1:0]                         ring_active_q;
  zone_cfg_t     [    ZONES-1:0]                         zone_active_q;
  code_cfg_t     [    ZONES-1:0]                         code_active_q;
  pattern_t      [ PATTERNS-1:0]                         pattern_active_q;
  coef_t         [    BANKS-1:0][  PHASES-1:0][TAPS-1:0] fir_active_q;
  logic          [NUM_RINGS-1:0][DESKEW_W-1:0]           deskew_active_q;
  scan_cfg_t                                             scan_cfg_active_q;
  doppler_cfg_t                                          doppler_active_q;
  compound_cfg_t                                         compound_active_q;
  bmode_cfg_t                                            bmode_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_shadow_q     <= LINE_RESET;
      scan_cfg_shadow_q <= '0;
      deskew_shadow_q   <= '0;
      ring_shadow_q     <= '0;
      zone_shadow_q     <= '0;
      pattern_shadow_q  <= '0;
    end else if (write_i) begin
      case (addr_i)
        REG_LINE_SAMPLES:    line_shadow_q.samples <= wdata_i[DEPTH_W-1:0];
        REG_LINE_MODE: begin
          line_shadow_q.mode     <= mode_e'(wdata_i[MODE_BIT]);
          line_shadow_q.doppler  <= wdata_i[DOPPLER_BIT];
          line_shadow_q.decim    <= decim_e'(wdata_i[DECIM_LSB+:$bits(decim_e)]);
          line_shadow_q.sta      <= wdata_i[STA_BIT];
          line_shadow_q.compound <= wdata_i[COMPOUND_BIT];
          line_shadow_q.bmode    <= wdata_i[BMODE_BIT];
        end
        REG_LINE_NCO:        line_shadow_q.nco <= wdata_i[NCO_W-1:0];
        REG_LINE_ZONE_MASK:  line_shadow_q.zone_mask <= wdata_i[ZONES-1:0];
        REG_LINE_MIN_PERIOD: line_shadow_q.min_period <= wdata_i[PERIOD_W-1:0];
        REG_LINE_DEAD_TIME:  line_shadow_q.dead_time <= wdata_i[DEAD_W-1:0];
        REG_LINE_BLANK:      line_shadow_q.blank_guard <= wdata_i[GUARD_W-1:0];
        REG_LINE_STA: begin
          line_shadow_q.sta_mask  <= wdata_i[STA_MASK+:MAX_RINGS] & BUILD_RINGS;
          line_shadow_q.sta_shift <= wdata_i[STA_SHIFT+:STA_SHIFT_W];
        end
        REG_SCAN_CONFIG: begin
          scan_cfg_shadow_q.count         <= wdata_i[SCAN_COUNT_W-1:0];
          scan_cfg_shadow_q.bidirectional <= wdata_i[SCAN_BIDIR];
        end
        default:             ;
      endcase

      for (int r = 0; r < NUM_RINGS; r++) begin
        if (sel_deskew && (int'(zone_ring) == r)) begin
          deskew_shadow_q[r] <= wdata_i[DESKEW_W-1:0];
        end
        if (sel_ring && (int'(ring) == r)) begin
          case (int'(ring_field))
            RING_RHO_SQ: ring_shadow_q[r].rho_sq <= wdata_i[RHO_SQ_W-1:0];
            RING_SAG:    ring_shadow_q[r].sag <= wdata_i[SAG_W-1:0];
            RING_JOIN:   ring_shadow_q[r].join_depth <= wdata_i[RAMP_W-1:0];
            RING_RAMP:   ring_shadow_q[r].ramp_len <= wdata_i[RAMP_W-1:0];
            default:     ;
          endcase
        end
      end

      for (int z = 0; z < ZONES; z++) begin
        if (sel_zone && (int'(zone) == z)) begin
          case (int'(zone_field))
            ZONE_PATTERN:   zone_shadow_q[z].pattern <= wdata_i[PATTERN_IDX_W-1:0];
            ZONE_START:     zone_shadow_q[z].start_depth <= wdata_i[RAMP_W-1:0];
            ZONE_BLEND:     zone_shadow_q[z].blend_len <= wdata_i[RAMP_W-1:0];
            ZONE_RX_ORIGIN: zone_shadow_q[z].rx_origin <= wdata_i[RX_ORIGIN_W-1:0];
            default: begin
              for (int r = 0; r < NUM_RINGS; r++) begin
                if ((int'(zone_field) >= ZONE_TX_DELAY) && (int'(zone_ring) == r)) begin
                  zone_shadow_q[z].tx_delay[r] <= wdata_i[TX_DELAY_W-1:0];
                end
              end
            end
          endcase
        end
      end

      for (int p = 0; p < PATTERNS; p++) begin
        if (sel_pattern && (int'(pattern) == p)) begin
          if (int'(pattern_field) == PATTERN_LENGTH) begin
            pattern_shadow_q[p].length <= wdata_i[PATTERN_LEN_W-1:0];
          end else begin
            for (int w = 0; w < CODE_WORDS; w++) begin
              if (int'(code_word) == w) begin
                pattern_shadow_q[p].code[w*CODES_PER_WORD+:CODES_PER_WORD] <= wdata_i;
              end
            end
          end
        end
      end
    end
  end

  // Code sets and chip filters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_shadow_q <= '0;
    end else if (write_i) begin
      for (int z = 0; z < ZONES; z++) begin
        if (sel_zone && (int'(zone) == z)) begin
          case (int'(zone_field))
            ZONE_CODE: begin
              code_shadow_q[z].coded    <= wdata_i[CODE_CODED];
              code_shadow_q[z].paired   <= wdata_i[CODE_PAIR];
              code_shadow_q[z].inverted <= wdata_i[CODE_INVERT];
              code_shadow_q[z].chips    <= wdata_i[CODE_CHIPS+:CHIP_COUNT_W];
              code_shadow_q[z].chip_len <= wdata_i[CODE_CHIP_LEN+:CHIP_LEN_W];
              code_shadow_q[z].shift    <= wdata_i[CODE_SHIFT+:COMP_SHIFT_W];
            end
            ZONE_CODE_A: code_shadow_q[z].code_a <= wdata_i;
            ZONE_CODE_B: code_shadow_q[z].code_b <= wdata_i;
            default:     ;
          endcase
        end
        for (int t = 0; t < CHIP_TAPS; t++) begin
          if (sel_chip && (int'(chip_zone) == z) && (int'(chip_tap) == t)) begin
            code_shadow_q[z].filter[t] <= wdata_i[COEF_W-1:0];
          end
        end
      end
    end
  end

  // Doppler ensemble
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      doppler_shadow_q <= '0;
    end else if (write_i) begin
      case (addr_i)
        REG_DOPPLER_CONFIG: begin
          doppler_shadow_q.ensemble <= wdata_i[DOPPLER_ENSEMBLE+:ENSEMBLE_W];
          doppler_shadow_q.gate     <= wdata_i[DOPPLER_GATE+:GATE_W];
          doppler_shadow_q.wall     <= wdata_i[DOPPLER_WALL+:WALL_W];
        end
        REG_DOPPLER_PRI: doppler_shadow_q.pri <= wdata_i[PRI_W-1:0];
        default:         ;
      endcase
      for (int j = 0; j < WALL_TAPS; j++) begin
        if (addr_i == REG_DOPPLER_TAP + addr_t'(WORD_BYTES * j)) begin
          doppler_shadow_q.taps[j] <= wdata_i[WALL_COEF_W-1:0];
        end
      end
    end
  end

  // Compound line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compound_shadow_q <= '0;
    end else if (write_i && (addr_i == REG_COMPOUND)) begin
      compound_shadow_q.win_start  <= wdata_i[COMPOUND_W0+:CCELL_W];
      compound_shadow_q.win_end    <= wdata_i[COMPOUND_W1+:CCELL_COUNT_W];
      compound_shadow_q.shift      <= wdata_i[COMPOUND_SHIFT+:COMPOUND_SHIFT_W];
      compound_shadow_q.rotate_off <= wdata_i[COMPOUND_ROTATE_OFF];
    end
  end

  // B-mode detector
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bmode_shadow_q <= '0;
    end else if (write_i) begin
      if (addr_i == REG_BMODE) begin
        bmode_shadow_q.slope       <= wdata_i[BMODE_SLOPE+:BMODE_SLOPE_W];
        bmode_shadow_q.floor_level <= wdata_i[BMODE_FLOOR+:BMODE_FLOOR_W];
      end
      for (int j = 0; j < GAIN_POINTS; j++) begin
        if (sel_gain && (int'(gain) == j)) begin
          bmode_shadow_q.gain[j] <= wdata_i[GAIN_W-1:0];
        end
      end
    end
  end

  // The coefficient flops are written entry by entry to avoid a write mux.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fir_shadow_q <= '0;
    end else if (write_i && sel_fir) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int p = 0; p < PHASES; p++) begin
          for (int t = 0; t < TAPS; t++) begin
            if (int'(fir) == ((b * PHASES) + p) * TAPS + t) begin
              fir_shadow_q[b][p][t] <= coef_t'(wdata_i[COEF_W-1:0]);
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Active set
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_active_q     <= LINE_RESET;
      ring_active_q     <= '0;
      zone_active_q     <= '0;
      code_active_q     <= '0;
      pattern_active_q  <= '0;
      fir_active_q      <= '0;
      deskew_active_q   <= '0;
      scan_cfg_active_q <= '0;
      doppler_active_q  <= '0;
      compound_active_q <= '0;
      bmode_active_q    <= '0;
    end else if (apply_i) begin
      line_active_q     <= line_shadow_q;
      code_active_q     <= code_shadow_q;
      pattern_active_q  <= pattern_shadow_q;
      fir_active_q      <= fir_shadow_q;
      deskew_active_q   <= deskew_shadow_q;
      scan_cfg_active_q <= scan_cfg_shadow_q;
      doppler_active_q  <= doppler_shadow_q;
      compound_active_q <= compound_shadow_q;
      bmode_active_q    <= bmode_shadow_q;
      for (int r = 0; r < NUM_RINGS; r++) begin
        ring_active_q[r]          <= ring_shadow_q[r];
        ring_active_q[r].ramp_inc <= ramp_inc_i[r];
      end
      for (int z = 0; z < ZONES; z++) begin
        zone_active_q[z]           <= zone_shadow_q[z];
        zone_active_q[z].blend_inc <= blend_inc_i[z];
      end
    end
  end

  assign line_shadow_o     = line_shadow_q;
  assign ring_shadow_o     = ring_shadow_q;
  assign zone_shadow_o     = zone_shadow_q;
  assign code_shadow_o     = code_shadow_q;
  assign pattern_shadow_o  = pattern_shadow_q;
  assign fir_shadow_o      = fir_shadow_q;
  assign deskew_shadow_o   = deskew_shadow_q;
  assign scan_cfg_shadow_o = scan_cfg_shadow_q;
  assign doppler_shadow_o  = doppler_shadow_q;
  assign compound_shadow_o = compound_shadow_q;
  assign bmode_shadow_o    = bmode_shadow_q;
  assign line_active_o     = line_active_q;
  assign ring_active_o     = ring_active_q;
  assign zone_active_o     = zone_active_q;
  assign code_active_o     = code_active_q;
  assign pattern_active_o  = pattern_active_q;
  assign fir_active_o      = fir_active_q;
  assign deskew_active_o   = deskew_active_q;
  assign scan_cfg_active_o = scan_cfg_active_q;
  assign doppler_active_o  = doppler_active_q;
  assign compound_active_o = compound_active_q;
  assign bmode_active_o    = bmode_active_q;

  // Bits that carry no function here
  logic unused_bits;
  assign unused_bits = ^{addr_i[WORD_LSB-1:0]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT(active_stable_a,
              !apply_i |=> $stable(line_active_q) && $stable(ring_active_q) && $stable
              (zone_active_q) && $stable(code_active_q) && $stable(pattern_active_q) && $stable
              (fir_active_q) && $stable(deskew_active_q) && $stable(scan_cfg_active_q) && $stable
              (doppler_active_q) && $stable(compound_active_q) && $stable(bmode_active_q))
  `ALB_ASSERT_INIT(gain_base_aligned_a, (int'(TBL_GAIN) % (WORD_BYTES << GAIN_IDX_W)) == 0)
  `ALB_ASSERT(sta_mask_in_build_a, (line_shadow_q.sta_mask & ~BUILD_RINGS) == '0)

endmodule

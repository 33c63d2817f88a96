// =============================================================================
// alb_regfile_decode.sv : register map decode and read data
// =============================================================================

`include "alb_assert.svh"

module alb_regfile_decode
  import alb_pkg::*;
  import alb_reg_pkg::*;
#(
    parameter int NUM_RINGS = 8,
    parameter int SPC       = 4
) (
    input  logic                                                       clk_i,
    // The assertion macros read rst_ni in disable iff, beside the async reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          [  APB_ADDR_W-1:0]                           addr_i,
    // Immediate registers and status
    input  logic          [CTRL_TP_ENABLE:0]                           ctrl_i,
    input  logic          [    ERR_BITS-1:0]                           irq_enable_i,
    input  logic          [       POS_W-1:0]                           enc_preset_i,
    input  logic          [    FILTER_W-1:0]                           enc_filter_i,
    input  logic          [  REV_DIST_W-1:0]                           enc_reverse_i,
    input  logic          [  APB_DATA_W-1:0]                           status_i,
    input  logic          [    ERR_BITS-1:0]                           error_i,
    input  logic          [  CAUSE_BITS-1:0]                           cause_i,
    input  logic signed   [       POS_W-1:0]                           enc_position_i,
    input  logic signed   [       POS_W-1:0]                           index_position_i,
    input  logic          [            31:0]                           line_number_i,
    input  logic          [            31:0]                           timestamp_i,
    // Counters
    input  logic          [            31:0]                           cnt_fired_i,
    input  logic          [            31:0]                           cnt_refused_i,
    input  logic          [            31:0]                           cnt_dropped_i,
    input  logic          [            31:0]                           cnt_overrange_i,
    input  logic          [            31:0]                           cnt_illegal_i,
    input  logic          [   NUM_RINGS-1:0][TP_COUNT_W-1:0]           tp_errors_i,
    // Shadow set
    input  line_cfg_t                                                  line_shadow_i,
    input  ring_cfg_t     [   NUM_RINGS-1:0]                           ring_shadow_i,
    input  zone_cfg_t     [       ZONES-1:0]                           zone_shadow_i,
    input  code_cfg_t     [       ZONES-1:0]                           code_shadow_i,
    input  pattern_t      [    PATTERNS-1:0]                           pattern_shadow_i,
    input  coef_t         [       BANKS-1:0][    PHASES-1:0][TAPS-1:0] fir_shadow_i,
    input  logic          [   NUM_RINGS-1:0][  DESKEW_W-1:0]           deskew_shadow_i,
    input  scan_cfg_t                                                  scan_cfg_shadow_i,
    input  doppler_cfg_t                                               doppler_shadow_i,
    input  compound_cfg_t                                              compound_shadow_i,
    input  bmode_cfg_t                                                 bmode_shadow_i,
    // Decode
    output logic                                                       mapped_o,
    output logic                                                       read_only_o,
    output logic                                                       shadow_o,
    output logic                                                       scan_o,
    output logic          [  APB_DATA_W-1:0]                           rdata_o
);

  // ===========================================================================
  // Map geometry
  // ===========================================================================
  localparam int WORD_LSB = 2;
  localparam int WORD_BYTES = APB_DATA_W / 8;
  localparam int RING_IDX_W = $clog2(MAX_RINGS);
  localparam int ZONE_IDX_W = $clog2(ZONES);
  localparam int PATTERN_IDX_BITS = $clog2(PATTERNS);
  localparam int FIR_ENTRIES = BANKS * PHASES * TAPS;
  localparam int FIR_IDX_W = $clog2(FIR_ENTRIES);
  localparam int TAP_W = $clog2(TAPS);
  localparam int PHASE_IDX_W = $clog2(PHASES);
  localparam int CODES_PER_WORD = APB_DATA_W / PULSE_W;
  localparam int CODE_WORDS = PATTERN_LEN_MAX / CODES_PER_WORD;
  localparam int CODE_WORD_W = $clog2(CODE_WORDS);
  localparam int CHIP_TAP_W = $clog2(CHIP_TAPS);
  localparam int GAIN_IDX_W = $clog2(GAIN_POINTS);

  localparam int RING_ARRAY_SPAN = MAX_RINGS * WORD_BYTES;
  localparam int RING_SPAN = MAX_RINGS * RING_STRIDE;
  localparam int ZONE_SPAN = ZONES * ZONE_STRIDE;
  localparam int PATTERN_SPAN = PATTERNS * PATTERN_STRIDE;
  localparam int FIR_SPAN = FIR_ENTRIES * WORD_BYTES;
  localparam int SCAN_SPAN = SCAN_ENTRIES * WORD_BYTES;
  localparam int TX_DELAY_SPAN = MAX_RINGS * WORD_BYTES;
  localparam int CODE_SPAN = CODE_WORDS * WORD_BYTES;
  localparam int CHIP_SPAN = ZONES * CHIP_STRIDE;
  localparam int CHIP_FILTER_SPAN = CHIP_TAPS * WORD_BYTES;
  localparam int GAIN_SPAN = GAIN_POINTS * WORD_BYTES;

  localparam int RING_LSB = $clog2(RING_STRIDE);
  localparam int ZONE_LSB = $clog2(ZONE_STRIDE);
  localparam int PATTERN_LSB = $clog2(PATTERN_STRIDE);
  localparam int CHIP_LSB = $clog2(CHIP_STRIDE);

  localparam int BUILD_COUNT_W = 4;
  localparam int BUILD_RINGS_LSB = 0;
  localparam int BUILD_SPC_LSB = 4;
  localparam int BUILD_VERSION_LSB = 16;
  localparam int BUILD_VERSION_W = 8;

  typedef logic [APB_ADDR_W-1:0] addr_t;

  function automatic logic in_block(addr_t addr, addr_t base, addr_t span);
    return (addr >= base) && (addr < base + span);
  endfunction

  // Every table base is aligned to its span, so the fields are address bits
  localparam int FIELD_BITS = WORD_LSB + FIR_IDX_W;

  typedef struct packed {
    logic [RING_IDX_W-1:0]       ring;
    logic [RING_LSB-1:0]         ring_field;
    logic [ZONE_IDX_W-1:0]       zone;
    logic [ZONE_LSB-1:0]         zone_field;
    logic [RING_IDX_W-1:0]       zone_ring;
    logic [PATTERN_IDX_BITS-1:0] pattern;
    logic [PATTERN_LSB-1:0]      pattern_field;
    logic [CODE_WORD_W-1:0]      code_word;
    logic [ZONE_IDX_W-1:0]       chip_zone;
    logic [CHIP_TAP_W-1:0]       chip_tap;
    logic [GAIN_IDX_W-1:0]       gain;
    logic [FIR_IDX_W-1:0]        fir;
  } fields_t;

  function automatic fields_t split(logic [FIELD_BITS-1:0] low);
    fields_t f;
    f.ring          = low[RING_LSB+:RING_IDX_W];
    f.ring_field    = low[RING_LSB-1:0];
    f.zone          = low[ZONE_LSB+:ZONE_IDX_W];
    f.zone_field    = low[ZONE_LSB-1:0];
    f.zone_ring     = low[WORD_LSB+:RING_IDX_W];
    f.pattern       = low[PATTERN_LSB+:PATTERN_IDX_BITS];
    f.pattern_field = low[PATTERN_LSB-1:0];
    f.code_word     = low[WORD_LSB+:CODE_WORD_W];
    f.chip_zone     = low[CHIP_LSB+:ZONE_IDX_W];
    f.chip_tap      = low[WORD_LSB+:CHIP_TAP_W];
    f.gain          = low[WORD_LSB+:GAIN_IDX_W];
    f.fir           = low[WORD_LSB+:FIR_IDX_W];
    return f;
  endfunction

  // ===========================================================================
  // Read data
  // ===========================================================================
  fields_t bus_fields;

  assign bus_fields = split(addr_i[FIELD_BITS-1:0]);

  // Ring and gain entries are picked by a loop so that no read passes the
  // last entry
  logic      [TP_COUNT_W-1:0] tp_errors_sel;
  logic      [  DESKEW_W-1:0] deskew_sel;
  ring_cfg_t                  ring_sel;
  logic      [    GAIN_W-1:0] gain_sel;

  always_comb begin
    tp_errors_sel = '0;
    deskew_sel    = '0;
    ring_sel      = '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (int'(bus_fields.zone_ring) == r) begin
        tp_errors_sel = tp_errors_i[r];
        deskew_sel    = deskew_shadow_i[r];
      end
      if (int'(bus_fields.ring) == r) begin
        ring_sel = ring_shadow_i[r];
      end
    end
  end

  always_comb begin
    gain_sel = '0;
    for (int j = 0; j < GAIN_POINTS; j++) begin
      if (int'(bus_fields.gain) == j) begin
        gain_sel = bmode_shadow_i.gain[j];
      end
    end
  end

  always_comb begin
    mapped_o    = 1'b1;
    read_only_o = 1'b0;
    shadow_o    = 1'b0;
    scan_o      = 1'b0;
    rdata_o     = '0;

    case (addr_i)
      // Control, status and counters
      REG_ID: begin
        read_only_o = 1'b1;
        rdata_o     = ID_VALUE;
      end
      REG_BUILD: begin
        read_only_o                                 = 1'b1;
        rdata_o[BUILD_RINGS_LSB+:BUILD_COUNT_W]     = BUILD_COUNT_W'(NUM_RINGS);
        rdata_o[BUILD_SPC_LSB+:BUILD_COUNT_W]       = BUILD_COUNT_W'(SPC);
        rdata_o[BUILD_VERSION_LSB+:BUILD_VERSION_W] = BUILD_VERSION_W'(BLOCK_VERSION);
      end
      REG_CTRL:        rdata_o = APB_DATA_W'(ctrl_i);
      REG_CMD:         rdata_o = '0;
      REG_STATUS: begin
        read_only_o = 1'b1;
        rdata_o     = status_i;
      end
      REG_ERROR:       rdata_o = APB_DATA_W'(error_i);
      REG_IRQ_ENABLE:  rdata_o = APB_DATA_W'(irq_enable_i);
      REG_CONFIG_CAUSE: begin
        read_only_o = 1'b1;
        rdata_o     = APB_DATA_W'(cause_i);
      end
      REG_ENC_POSITION: begin
        read_only_o = 1'b1;
        rdata_o     = APB_DATA_W'(enc_position_i);
      end
      REG_ENC_PRESET:  rdata_o = APB_DATA_W'(enc_preset_i);
      REG_ENC_INDEX_POS: begin
        read_only_o = 1'b1;
        rdata_o     = APB_DATA_W'(index_position_i);
      end
      REG_ENC_FILTER:  rdata_o = APB_DATA_W'(enc_filter_i);
      REG_ENC_REVERSE: rdata_o = APB_DATA_W'(enc_reverse_i);
      REG_TIMESTAMP: begin
        read_only_o = 1'b1;
        rdata_o     = timestamp_i;
      end
      REG_LINE_NUMBER: begin
        read_only_o = 1'b1;
        rdata_o     = line_number_i;
      end
      REG_CNT_FIRED: begin
        read_only_o = 1'b1;
        rdata_o     = cnt_fired_i;
      end
      REG_CNT_REFUSED: begin
        read_only_o = 1'b1;
        rdata_o     = cnt_refused_i;
      end
      REG_CNT_DROPPED: begin
        read_only_o = 1'b1;
        rdata_o     = cnt_dropped_i;
      end
      REG_CNT_OVERRANGE: begin
        read_only_o = 1'b1;
        rdata_o     = cnt_overrange_i;
      end
      REG_CNT_ILLEGAL: begin
        read_only_o = 1'b1;
        rdata_o     = cnt_illegal_i;
      end
      REG_CNT_CLEAR:   rdata_o = '0;

      // Shadowed line configuration
      REG_LINE_SAMPLES: begin
        shadow_o = 1'b1;
        rdata_o  = APB_DATA_W'(line_shadow_i.samples);
      end
      REG_LINE_MODE: begin
        shadow_o                           = 1'b1;
        rdata_o[MODE_BIT]                  = line_shadow_i.mode;
        rdata_o[DECIM_LSB+:$bits(decim_e)] = line_shadow_i.decim;
        rdata_o[DOPPLER_BIT]               = line_shadow_i.doppler;
        rdata_o[STA_BIT]                   = line_shadow_i.sta;
        rdata_o[COMPOUND_BIT]              = line_shadow_i.compound;
        rdata_o[BMODE_BIT]                 = line_shadow_i.bmode;
      end
      REG_LINE_NCO: begin
        shadow_o = 1'b1;
        rdata_o  = APB_DATA_W'(line_shadow_i.nco);
      end
      REG_LINE_ZONE_MASK: begin
        shadow_o = 1'b1;
        rdata_o  = APB_DATA_W'(line_shadow_i.zone_mask);
      end
      REG_LINE_MIN_PERIOD: begin
        shadow_o = 1'b1;
        rdata_o  = APB_DATA_W'(line_shadow_i.min_period);
      end
      REG_LINE_DEAD_TIME: begin
        shadow_o = 1'b1;
        rdata_o  = APB_DATA_W'(line_shadow_i.dead_time);
      end
      REG_LINE_BLANK: begin
        shadow_o = 1'b1;
        rdata_o  = APB_DATA_W'(line_shadow_i.blank_guard);
      end
      REG_SCAN_CONFIG: begin
        shadow_o                  = 1'b1;
        rdata_o[SCAN_COUNT_W-1:0] = scan_cfg_shadow_i.count;
        rdata_o[SCAN_BIDIR]       = scan_cfg_shadow_i.bidirectional;
      end
      REG_DOPPLER_CONFIG: begin
        shadow_o                              = 1'b1;
        rdata_o[DOPPLER_ENSEMBLE+:ENSEMBLE_W] = doppler_shadow_i.ensemble;
        rdata_o[DOPPLER_GATE+:GATE_W]         = doppler_shadow_i.gate;
        rdata_o[DOPPLER_WALL+:WALL_W]         = doppler_shadow_i.wall;
      end
      REG_DOPPLER_PRI: begin
        shadow_o = 1'b1;
        rdata_o  = APB_DATA_W'(doppler_shadow_i.pri);
      end
      REG_LINE_STA: begin
        shadow_o                        = 1'b1;
        rdata_o[STA_MASK+:MAX_RINGS]    = line_shadow_i.sta_mask;
        rdata_o[STA_SHIFT+:STA_SHIFT_W] = line_shadow_i.sta_shift;
      end
      REG_COMPOUND: begin
        shadow_o                                  = 1'b1;
        rdata_o[COMPOUND_W0+:CCELL_W]             = compound_shadow_i.win_start;
        rdata_o[COMPOUND_W1+:CCELL_COUNT_W]       = compound_shadow_i.win_end;
        rdata_o[COMPOUND_SHIFT+:COMPOUND_SHIFT_W] = compound_shadow_i.shift;
        rdata_o[COMPOUND_ROTATE_OFF]              = compound_shadow_i.rotate_off;
      end
      REG_BMODE: begin
        shadow_o                            = 1'b1;
        rdata_o[BMODE_SLOPE+:BMODE_SLOPE_W] = bmode_shadow_i.slope;
        rdata_o[BMODE_FLOOR+:BMODE_FLOOR_W] = bmode_shadow_i.floor_level;
      end

      default: begin
        mapped_o = 1'b0;

        // Per-ring registers
        if (in_block(addr_i, REG_TP_ERRORS, addr_t'(RING_ARRAY_SPAN))) begin
          if (int'(bus_fields.zone_ring) < NUM_RINGS) begin
            mapped_o    = 1'b1;
            read_only_o = 1'b1;
            rdata_o     = APB_DATA_W'(tp_errors_sel);
          end
        end
        if (in_block(addr_i, REG_DESKEW, addr_t'(RING_ARRAY_SPAN))) begin
          if (int'(bus_fields.zone_ring) < NUM_RINGS) begin
            mapped_o = 1'b1;
            shadow_o = 1'b1;
            rdata_o  = APB_DATA_W'(deskew_sel);
          end
        end

        // Wall filter taps, matched whole because the block is not aligned
        for (int j = 0; j < WALL_TAPS; j++) begin
          if (addr_i == REG_DOPPLER_TAP + addr_t'(WORD_BYTES * j)) begin
            mapped_o = 1'b1;
            shadow_o = 1'b1;
            rdata_o  = APB_DATA_W'(doppler_shadow_i.taps[j]);
          end
        end

        // Ring table
        if (in_block(
                addr_i, TBL_RING, addr_t'(RING_SPAN)
            ) && (int'(bus_fields.ring) < NUM_RINGS)) begin
          mapped_o = 1'b1;
          shadow_o = 1'b1;
          case (int'(bus_fields.ring_field))
            RING_RHO_SQ: rdata_o = APB_DATA_W'(ring_sel.rho_sq);
            RING_SAG:    rdata_o = APB_DATA_W'(unsigned'(ring_sel.sag));
            RING_JOIN:   rdata_o = APB_DATA_W'(ring_sel.join_depth);
            RING_RAMP:   rdata_o = APB_DATA_W'(ring_sel.ramp_len);
            default:     rdata_o = '0;
          endcase
        end

        // Zone table
        if (in_block(addr_i, TBL_ZONE, addr_t'(ZONE_SPAN))) begin
          shadow_o = 1'b1;
          case (int'(bus_fields.zone_field))
            ZONE_PATTERN: begin
              mapped_o = 1'b1;
              rdata_o  = APB_DATA_W'(zone_shadow_i[bus_fields.zone].pattern);
            end
            ZONE_START: begin
              mapped_o = 1'b1;
              rdata_o  = APB_DATA_W'(zone_shadow_i[bus_fields.zone].start_depth);
            end
            ZONE_BLEND: begin
              mapped_o = 1'b1;
              rdata_o  = APB_DATA_W'(zone_shadow_i[bus_fields.zone].blend_len);
            end
            ZONE_RX_ORIGIN: begin
              mapped_o = 1'b1;
              rdata_o  = APB_DATA_W'(zone_shadow_i[bus_fields.zone].rx_origin);
            end
            ZONE_CODE: begin
              mapped_o                           = 1'b1;
              rdata_o[CODE_CODED]                = code_shadow_i[bus_fields.zone].coded;
              rdata_o[CODE_PAIR]                 = code_shadow_i[bus_fields.zone].paired;
              rdata_o[CODE_INVERT]               = code_shadow_i[bus_fields.zone].inverted;
              rdata_o[CODE_CHIPS+:CHIP_COUNT_W]  = code_shadow_i[bus_fields.zone].chips;
              rdata_o[CODE_CHIP_LEN+:CHIP_LEN_W] = code_shadow_i[bus_fields.zone].chip_len;
              rdata_o[CODE_SHIFT+:COMP_SHIFT_W]  = code_shadow_i[bus_fields.zone].shift;
            end
            ZONE_CODE_A: begin
              mapped_o = 1'b1;
              rdata_o  = code_shadow_i[bus_fields.zone].code_a;
            end
            ZONE_CODE_B: begin
              mapped_o = 1'b1;
              rdata_o  = code_shadow_i[bus_fields.zone].code_b;
            end
            default: begin
              if ((int'(bus_fields.zone_field) >= ZONE_TX_DELAY) &&
                  (int'(bus_fields.zone_ring) < NUM_RINGS)) begin
                mapped_o = 1'b1;
                rdata_o  = APB_DATA_W'(
                    zone_shadow_i[bus_fields.zone].tx_delay[bus_fields.zone_ring]);
              end
            end
          endcase
        end

        // Chip filters
        if (in_block(addr_i, TBL_CHIP, addr_t'(CHIP_SPAN))) begin
          mapped_o = 1'b1;
          shadow_o = 1'b1;
          rdata_o  = APB_DATA_W'(code_shadow_i[bus_fields.chip_zone].filter[bus_fields.chip_tap]);
        end

        // Depth gain table
        if (in_block(addr_i, TBL_GAIN, addr_t'(GAIN_SPAN))) begin
          mapped_o = 1'b1;
          shadow_o = 1'b1;
          rdata_o  = APB_DATA_W'(gain_sel);
        end

        // Pattern table
        if (in_block(addr_i, TBL_PATTERN, addr_t'(PATTERN_SPAN))) begin
          shadow_o = 1'b1;
          if (int'(bus_fields.pattern_field) == PATTERN_LENGTH) begin
            mapped_o = 1'b1;
            rdata_o  = APB_DATA_W'(pattern_shadow_i[bus_fields.pattern].length);
          end else if (int'(bus_fields.pattern_field) >= PATTERN_CODE) begin
            mapped_o = 1'b1;
            rdata_o  = pattern_shadow_i[bus_fields.pattern].code[
                bus_fields.code_word*CODES_PER_WORD+:CODES_PER_WORD];
          end
        end

        // FIR coefficients
        if (in_block(addr_i, TBL_FIR, addr_t'(FIR_SPAN))) begin
          mapped_o = 1'b1;
          shadow_o = 1'b1;
          rdata_o =
              APB_DATA_W'(unsigned'(fir_shadow_i[bus_fields.fir[TAP_W+PHASE_IDX_W+:$clog2(BANKS)]][
                                    bus_fields.fir[TAP_W+:PHASE_IDX_W]][bus_fields.fir[0+:TAP_W]]));
        end

        // Scan table, served by the SRAM halves
        if (in_block(addr_i, TBL_SCAN, addr_t'(SCAN_SPAN))) begin
          mapped_o = 1'b1;
          shadow_o = 1'b1;
          scan_o   = 1'b1;
        end
      end
    endcase
  end

  // Bits that carry no function here
  logic unused_bits;
  assign unused_bits = ^{ring_sel.ramp_inc};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ALB_ASSERT_INIT(
      bases_aligned_a,
      ((int'(TBL_RING) % RING_SPAN) == 0) && ((int'(TBL_ZONE) % ZONE_SPAN) == 0) && ((int'(TBL_PATTERN) % PATTERN_SPAN) == 0) && ((int'(TBL_FIR) % FIR_SPAN) == 0) && ((int'(TBL_CHIP) % CHIP_SPAN) == 0) && ((int'(TBL_SCAN) % SCAN_SPAN) == 0) && ((int'(REG_TP_ERRORS) % RING_ARRAY_SPAN) == 0) && ((int'(REG_DESKEW) % RING_ARRAY_SPAN) == 0) && (FIR_SPAN == SCAN_SPAN))
  `ALB_ASSERT_INIT(
      fields_fit_a,
      (RING_SPAN <= ZONE_SPAN) && (CODE_SPAN + PATTERN_CODE <= PATTERN_STRIDE) && (TX_DELAY_SPAN + ZONE_TX_DELAY <= ZONE_STRIDE) && (ZONE_CODE_B + WORD_BYTES <= ZONE_TX_DELAY) && (CHIP_FILTER_SPAN <= CHIP_STRIDE))
  `ALB_ASSERT_INIT(
      wall_taps_fit_a,
      (REG_DOPPLER_PRI < REG_DOPPLER_TAP) && (int'(REG_DOPPLER_TAP) + WALL_TAPS * WORD_BYTES <= int'(REG_LINE_STA)))
  `ALB_ASSERT_INIT(
      compound_fields_fit_a,
      (COMPOUND_W0 + CCELL_W <= COMPOUND_W1) && (COMPOUND_W1 + CCELL_COUNT_W <= COMPOUND_SHIFT) && (COMPOUND_SHIFT + COMPOUND_SHIFT_W <= COMPOUND_ROTATE_OFF) && (COMPOUND_ROTATE_OFF < APB_DATA_W))
  `ALB_ASSERT_INIT(
      bmode_fields_fit_a,
      (int'(REG_DESKEW) + RING_ARRAY_SPAN <= int'(REG_BMODE)) && (REG_BMODE < TBL_RING) && (BMODE_SLOPE + BMODE_SLOPE_W <= BMODE_FLOOR) && (BMODE_FLOOR + BMODE_FLOOR_W <= APB_DATA_W) && (int'(TBL_CHIP) + CHIP_SPAN <= int'(TBL_GAIN)) && (int'(TBL_GAIN) + GAIN_SPAN <= int'(TBL_FIR)) && ((int'(TBL_GAIN) % (WORD_BYTES << GAIN_IDX_W)) == 0))

  `ALB_ASSERT(scan_is_shadow_a, scan_o |-> mapped_o && shadow_o)
  `ALB_ASSERT(shadow_writable_a, shadow_o |-> !read_only_o)

endmodule

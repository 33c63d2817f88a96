// =============================================================================
// alb_reg_pkg.sv : register map offsets and field positions
// =============================================================================

package alb_reg_pkg;

  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  localparam logic [31:0] ID_VALUE      = 32'h414C_4246;
  localparam int          BLOCK_VERSION = 'h16;

  // ---------------------------------------------------------------------------
  // Control, status and counters
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] REG_ID            = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD         = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL          = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_CMD           = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS        = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_ERROR         = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE    = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG_CAUSE  = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] REG_ENC_POSITION  = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_ENC_PRESET    = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] REG_ENC_INDEX_POS = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] REG_ENC_FILTER    = 16'h002C;
  localparam logic [APB_ADDR_W-1:0] REG_ENC_REVERSE   = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] REG_TIMESTAMP     = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] REG_LINE_NUMBER   = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_FIRED     = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_REFUSED   = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DROPPED   = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_OVERRANGE = 16'h004C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ILLEGAL   = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CLEAR     = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] REG_TP_ERRORS     = 16'h0060;  // + 4 r

  // ---------------------------------------------------------------------------
  // Shadowed line configuration
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] REG_LINE_SAMPLES    = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] REG_LINE_MODE       = 16'h0104;
  localparam logic [APB_ADDR_W-1:0] REG_LINE_NCO        = 16'h0108;
  localparam logic [APB_ADDR_W-1:0] REG_LINE_ZONE_MASK  = 16'h010C;
  localparam logic [APB_ADDR_W-1:0] REG_LINE_MIN_PERIOD = 16'h0110;
  localparam logic [APB_ADDR_W-1:0] REG_LINE_DEAD_TIME  = 16'h0114;
  localparam logic [APB_ADDR_W-1:0] REG_LINE_BLANK      = 16'h0118;
  localparam logic [APB_ADDR_W-1:0] REG_SCAN_CONFIG     = 16'h011C;
  localparam logic [APB_ADDR_W-1:0] REG_DOPPLER_CONFIG  = 16'h0120;
  localparam logic [APB_ADDR_W-1:0] REG_DOPPLER_PRI     = 16'h0124;
  localparam logic [APB_ADDR_W-1:0] REG_DOPPLER_TAP     = 16'h0128;  // + 4 j
  localparam logic [APB_ADDR_W-1:0] REG_LINE_STA        = 16'h0138;
  localparam logic [APB_ADDR_W-1:0] REG_COMPOUND        = 16'h013C;
  localparam logic [APB_ADDR_W-1:0] REG_DESKEW          = 16'h0140;  // + 4 r
  localparam logic [APB_ADDR_W-1:0] REG_BMODE           = 16'h0160;

  // ---------------------------------------------------------------------------
  // Shadowed tables
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] TBL_RING    = 16'h0200;  // + 16 r
  localparam logic [APB_ADDR_W-1:0] TBL_ZONE    = 16'h0300;  // + 64 z
  localparam logic [APB_ADDR_W-1:0] TBL_PATTERN = 16'h0400;  // + 32 p
  localparam logic [APB_ADDR_W-1:0] TBL_CHIP    = 16'h0500;  // + 64 z + 4 t
  localparam logic [APB_ADDR_W-1:0] TBL_GAIN    = 16'h0600;  // + 4 j, j = 0 .. 32
  localparam logic [APB_ADDR_W-1:0] TBL_FIR     = 16'h1000;  // + 4 (128 bank + 8 phase + tap)
  localparam logic [APB_ADDR_W-1:0] TBL_SCAN    = 16'h2000;  // + 4 i

  localparam int RING_STRIDE    = 16;
  localparam int ZONE_STRIDE    = 64;
  localparam int PATTERN_STRIDE = 32;
  localparam int CHIP_STRIDE    = 64;

  // offsets inside one ring entry
  localparam int RING_RHO_SQ = 'h0;
  localparam int RING_SAG    = 'h4;
  localparam int RING_JOIN   = 'h8;
  localparam int RING_RAMP   = 'hC;

  // offsets inside one zone entry
  localparam int ZONE_PATTERN   = 'h00;
  localparam int ZONE_START     = 'h04;
  localparam int ZONE_BLEND     = 'h08;
  localparam int ZONE_RX_ORIGIN = 'h0C;
  localparam int ZONE_CODE      = 'h10;
  localparam int ZONE_CODE_A    = 'h14;
  localparam int ZONE_CODE_B    = 'h18;
  localparam int ZONE_TX_DELAY  = 'h20;  // + 4 r

  // offsets inside one pattern entry
  localparam int PATTERN_LENGTH = 'h00;
  localparam int PATTERN_CODE   = 'h10;  // + 4 w, 16 samples a word

  // ---------------------------------------------------------------------------
  // Field positions
  // ---------------------------------------------------------------------------
  localparam int CTRL_SCAN_ENABLE  = 0;
  localparam int CTRL_INDEX_PRESET = 1;
  localparam int CTRL_TP_ENABLE    = 2;

  localparam int CMD_COMMIT     = 0;
  localparam int CMD_ENC_PRESET = 1;

  localparam int STATUS_BUSY        = 0;
  localparam int STATUS_ARMED       = 1;
  localparam int STATUS_REFILL      = 2;
  localparam int STATUS_IN_FLIGHT   = 3;
  localparam int STATUS_SCAN_ARMED  = 4;
  localparam int STATUS_REVERSE     = 5;

  localparam int ERR_CONFIG      = 0;
  localparam int ERR_DELAY_RANGE = 1;
  localparam int ERR_OVERRANGE   = 2;
  localparam int ERR_SATURATION  = 3;
  localparam int ERR_TP_MISMATCH = 4;
  localparam int ERR_ILLEGAL     = 5;
  localparam int ERR_REFUSED     = 6;
  localparam int ERR_DROPPED     = 7;
  localparam int ERR_LOCKED      = 8;
  localparam int ERR_FOCUS       = 9;
  localparam int ERR_PRI_LATE    = 10;
  localparam int ERR_BITS        = 11;

  localparam int CAUSE_EMPTY_MASK = 0;
  localparam int CAUSE_ZONE_ORDER = 1;
  localparam int CAUSE_OVERLAP    = 2;
  localparam int CAUSE_LENGTH     = 3;
  localparam int CAUSE_MODE       = 4;
  localparam int CAUSE_SCAN       = 5;
  localparam int CAUSE_GEOMETRY   = 6;
  localparam int CAUSE_CODE       = 7;
  localparam int CAUSE_DOPPLER    = 8;
  localparam int CAUSE_STA        = 9;
  localparam int CAUSE_COMPOUND   = 10;
  localparam int CAUSE_BMODE      = 11;
  localparam int CAUSE_BITS       = 12;

  localparam int CLEAR_FIRED     = 0;
  localparam int CLEAR_REFUSED   = 1;
  localparam int CLEAR_DROPPED   = 2;
  localparam int CLEAR_OVERRANGE = 3;
  localparam int CLEAR_ILLEGAL   = 4;
  localparam int CLEAR_TP        = 5;

  localparam int CODE_CODED    = 0;
  localparam int CODE_PAIR     = 1;
  localparam int CODE_INVERT   = 2;
  localparam int CODE_CHIPS    = 4;   // 8:4
  localparam int CODE_CHIP_LEN = 12;  // 16:12
  localparam int CODE_SHIFT    = 24;  // 27:24

  localparam int MODE_BIT     = 0;
  localparam int DECIM_LSB    = 4;
  localparam int DOPPLER_BIT  = 8;
  localparam int STA_BIT      = 12;
  localparam int COMPOUND_BIT = 16;
  localparam int BMODE_BIT    = 20;

  localparam int STA_MASK  = 0;  // 7:0, one bit per ring of the build
  localparam int STA_SHIFT = 8;  // 9:8 output shift h

  localparam int COMPOUND_W0         = 0;   // 9:0 first cell of the window
  localparam int COMPOUND_W1         = 16;  // 26:16 end of the window
  localparam int COMPOUND_SHIFT      = 28;  // 30:28 output shift h
  localparam int COMPOUND_ROTATE_OFF = 31;

  localparam int BMODE_SLOPE = 0;   // 11:0 A
  localparam int BMODE_FLOOR = 16;  // 31:16 F

  localparam int DOPPLER_ENSEMBLE = 0;   // 4:0 M
  localparam int DOPPLER_GATE     = 8;   // 9:8, G = 1 << GATE
  localparam int DOPPLER_WALL     = 12;  // 13:12 K, K + 1 taps
  localparam int SCAN_BIDIR  = 16;

endpackage

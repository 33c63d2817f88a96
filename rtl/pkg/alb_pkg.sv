// =============================================================================
// alb_pkg.sv : shared widths, types and timing counts
// =============================================================================

package alb_pkg;

  // ---------------------------------------------------------------------------
  // Builds
  // ---------------------------------------------------------------------------
  typedef enum logic [0:0] {
    BUILD_LARGE = 1'b0,
    BUILD_SMALL = 1'b1
  } build_e;

  localparam int MAX_RINGS = 8;
  localparam int MAX_SPC   = 4;

  function automatic int rings_of(build_e build);
    return (build == BUILD_LARGE) ? 8 : 5;
  endfunction

  function automatic int spc_of(build_e build);
    return (build == BUILD_LARGE) ? 4 : 2;
  endfunction

  // Only the two shipped builds are legal
  function automatic bit build_ok(int rings, int spc);
    return ((rings == 8) && (spc == 4)) || ((rings == 5) && (spc == 2));
  endfunction

  // ---------------------------------------------------------------------------
  // Samples, lines and depths
  // ---------------------------------------------------------------------------
  localparam int ADC_W      = 12;
  localparam int LINE_MAX   = 4096;
  localparam int LINE_MIN   = 64;
  localparam int LINE_STEP  = 16;
  localparam int DEPTH_W    = 13;  // 0 .. LINE_MAX + COMP_LOOKAHEAD
  localparam int WORD_W     = 12;  // beam word index within a firing
  localparam int ACQ_W      = 14;  // signed acquisition index
  localparam int PRE_ROLL   = 8;
  localparam int DM_SAMPLES = 512;
  localparam int L_WIN      = 256;
  localparam int WIN_LOW    = 224;  // lowest tap index is k - WIN_LOW
  localparam int WIN_HIGH   = 256;  // highest tap index is k + WIN_HIGH
  localparam int WIN_OFF_W  = 4;    // tap 0 position inside the read window

  // ---------------------------------------------------------------------------
  // Tri-level pulser code
  // ---------------------------------------------------------------------------
  localparam int PULSE_W = 2;

  typedef enum logic [PULSE_W-1:0] {
    PULSE_OFF  = 2'b00,
    PULSE_POS  = 2'b01,
    PULSE_RSVD = 2'b10,
    PULSE_NEG  = 2'b11
  } pulse_e;

  // ---------------------------------------------------------------------------
  // Focus law
  // ---------------------------------------------------------------------------
  localparam int RHO_SQ_W        = 24;
  localparam int SAG_W           = 16;
  localparam int SAG_MIN         = -4096;
  localparam int SAG_MAX         = 4095;
  localparam int RHO_SQ_MIN      = 1 << 20;
  localparam int DELAY_W         = 17;  // N = 16 n + phase
  localparam int DINT_W          = 13;
  localparam int PHASE_W         = 4;
  localparam int ANCHOR_INTERVAL = 256;

  typedef struct packed {
    logic [DINT_W-1:0]  index;
    logic [PHASE_W-1:0] phase;
  } delay_t;

  // ---------------------------------------------------------------------------
  // FIR, apodization, summation and blending
  // ---------------------------------------------------------------------------
  localparam int TAPS       = 8;
  localparam int PHASES     = 16;
  localparam int BANKS      = 4;
  localparam int COEF_W     = 16;
  localparam int FIR_W      = 16;
  localparam int FIR_SHIFT  = 11;
  localparam int WEIGHT_W   = 16;
  localparam int WEIGHT_ONE = 32768;
  localparam int RAMP_W     = 12;
  localparam int GUARD_BITS = 3;
  localparam int BEAM_W     = 18;
  localparam int SUM_SHIFT  = 16;
  localparam int BLEND_W    = 23;  // sum of up to eight weighted STA firings
  localparam int BLEND_FRAC = 2;

  typedef logic signed [COEF_W-1:0] coef_t;

  // ---------------------------------------------------------------------------
  // Zones and transmit
  // ---------------------------------------------------------------------------
  localparam int ZONES           = 4;
  localparam int ZONE_W          = 2;
  localparam int TX_DELAY_W      = 10;
  localparam int RX_ORIGIN_W     = 12;
  localparam int PATTERNS        = 8;
  localparam int PATTERN_IDX_W   = 3;
  localparam int PATTERN_LEN_MAX = 64;
  localparam int PATTERN_LEN_W   = 7;

  // ---------------------------------------------------------------------------
  // Coded excitation and pulse compression
  // ---------------------------------------------------------------------------
  localparam int CHIPS_MAX      = 16;
  localparam int CHIP_COUNT_W   = 5;  // n, 1 .. 16 legal
  localparam int CHIP_LEN_MAX   = 16;
  localparam int CHIP_LEN_W     = 5;  // L, 1 .. 16 legal
  localparam int CHIP_TAPS      = 16;
  localparam int CHIP_CENTRE    = 7;  // tap t reads x[k + t - 7]
  localparam int CHIP_SHIFT     = 15;
  localparam int CHIP_F_W       = 23;  // rounded chip-filter output
  localparam int COMP_SHIFT_W   = 4;
  localparam int CORR_W         = 27;  // correlator sum before the output shift
  localparam int CODE_SPAN_MAX  = CHIPS_MAX * CHIP_LEN_MAX;  // 256, also the blanking limit
  localparam int CODE_SPAN_W    = 9;
  localparam int COMP_LOOKAHEAD = 256;  // extra beam samples of a coded firing
  localparam int BEAM_MAX       = LINE_MAX + COMP_LOOKAHEAD;  // beam samples of a firing

  // compressor pipeline after its lead of COMP_LOOKAHEAD / SPC words
  localparam int COMP_LATENCY = 16;

  // extra beam words of a coded firing
  function automatic int comp_extra_words(int spc);
    return COMP_LOOKAHEAD / spc;
  endfunction

  // per zone, committed with the rest of the zone table
  typedef struct packed {
    logic                                    coded;
    logic                                    paired;
    logic                                    inverted;
    logic [CHIP_COUNT_W-1:0]                 chips;
    logic [CHIP_LEN_W-1:0]                   chip_len;
    logic [COMP_SHIFT_W-1:0]                 shift;
    logic [CHIPS_MAX-1:0][PULSE_W-1:0]       code_a;
    logic [CHIPS_MAX-1:0][PULSE_W-1:0]       code_b;
    logic [CHIP_TAPS-1:0][COEF_W-1:0]        filter;
  } code_cfg_t;

  typedef enum logic [0:0] {
    SHOT_A = 1'b0,
    SHOT_B = 1'b1
  } shot_e;

  // ---------------------------------------------------------------------------
  // Encoder, scan table and ingest
  // ---------------------------------------------------------------------------
  localparam int POS_W        = 24;
  localparam int SCAN_ENTRIES = 512;
  localparam int SCAN_ADDR_W  = 9;
  localparam int SCAN_COUNT_W = 10;
  localparam int FILTER_W     = 4;
  localparam int FILTER_PAD   = 16;
  localparam int REV_DIST_W   = 8;
  localparam int SYNC_STAGES  = 2;
  localparam int DESKEW_W     = 5;
  localparam int DESKEW_MAX   = 31;
  localparam int GUARD_W      = 8;
  localparam int PERIOD_W     = 20;
  localparam int DEAD_W       = 16;
  localparam int NCO_W        = 16;
  localparam int TP_COUNT_W   = 16;

  // ---------------------------------------------------------------------------
  // Timing counts
  // ---------------------------------------------------------------------------
  // fire strobe to the pulser word that holds T0 in lane 0
  localparam int FIRE_TO_T0 = 4;

  // first sampling edge of an encoder level to the pulser word that holds T0
  localparam int TX_LATENCY = 26;

  // word of T0 + rx_origin to acquisition word 0 at the delay memory
  function automatic int acq_latency(int spc);
    return (DESKEW_MAX + 2 * spc - 10) / spc + 3;
  endfunction

  // acquisition word 0 to the delays of output word 0 at the delay memory
  function automatic int delay_lead(int spc);
    return (L_WIN + PRE_ROLL) / spc - 2;
  endfunction

  // read window of one ring, in samples
  function automatic int win_samples(int spc);
    return 8 + 2 * spc;
  endfunction

  // unit latencies of the receive chain, delays of a word to its blended value
  localparam int DM_LATENCY        = 6;
  localparam int FIR_LATENCY       = 6;
  localparam int APOD_LATENCY      = 6;
  localparam int BLEND_LATENCY     = 5;
  localparam int CHAIN_LATENCY     = DM_LATENCY + FIR_LATENCY + APOD_LATENCY + BLEND_LATENCY;
  localparam int IQ_RF_LATENCY     = 2;
  localparam int LINE_DONE_LATENCY = 4;

  // acquisition words beyond the beam words of a firing
  function automatic int acq_extra_words(int spc);
    return (L_WIN + PRE_ROLL) / spc;
  endfunction

  // ---------------------------------------------------------------------------
  // Doppler ensemble
  // ---------------------------------------------------------------------------
  localparam int MEMBERS_MAX   = 16;
  localparam int MEMBER_W      = 4;   // member index 0 .. 15
  localparam int ENSEMBLE_W    = 5;   // M, 2 .. 16 legal
  localparam int PRI_W         = 20;
  localparam int GATE_W        = 2;   // G = 1 << gate
  localparam int WALL_W        = 2;   // K, the filter has K + 1 taps
  localparam int WALL_TAPS     = 4;
  localparam int WALL_COEF_W   = 16;  // Q2.14
  localparam int WALL_SHIFT    = 14;
  localparam int WALL_Y_W      = 22;  // rounded wall-filter output
  localparam int DOP_CELLS     = 512;
  localparam int CELL_W        = 9;   // cell index 0 .. 511
  localparam int CELL_COUNT_W  = 10;  // C, up to 512
  localparam int DOP_WORDS     = 4;   // e, R0, Re R1, Im R1 per output cell

  // last IQ pair of an output cell at the processor input, to the output
  // cell's first word at the processor output
  localparam int DOPPLER_LATENCY = 24;

  typedef struct packed {
    logic [ENSEMBLE_W-1:0]                         ensemble;
    logic [PRI_W-1:0]                              pri;
    logic [GATE_W-1:0]                             gate;
    logic [WALL_W-1:0]                             wall;
    logic [WALL_TAPS-1:0][WALL_COEF_W-1:0]         taps;
  } doppler_cfg_t;

  // ---------------------------------------------------------------------------
  // Synthetic transmit aperture
  // ---------------------------------------------------------------------------
  localparam int RING_W       = $clog2(MAX_RINGS);
  localparam int STA_SHIFT_W  = 2;   // output shift h, 0 .. 3
  localparam int STA_S_W      = 17;  // rounded one-way root s of a leg
  localparam int STA_E_W      = 18;  // residual e = Q - s^2, signed

  // ---------------------------------------------------------------------------
  // Compound lines
  // ---------------------------------------------------------------------------
  localparam int COMPOUND_CELLS     = 1024;
  localparam int CCELL_W            = 10;  // cell index 0 .. 1023
  localparam int CCELL_COUNT_W      = 11;  // C and W1, up to 1024
  localparam int COMPOUND_SHIFT_W   = 3;   // output shift h, 0 .. 5 legal
  localparam int COMPOUND_SHIFT_MAX = 5;
  localparam int ESTIMATE_W         = 47;  // Re and Im of P_m, abs(P_m) <= 2^45
  localparam int ANGLE_W            = 16;  // theta and Theta, 2 pi / 2^16 units
  localparam int PHASOR_W           = 18;  // w_m, 16 fraction bits
  localparam int PHASOR_FRAC        = 16;
  localparam int ROT_FRAC           = 2;   // fraction bits of a rotated look
  localparam int COMPOUND_SUM_W     = 25;  // S(c), one component, 16 looks

  // last IQ pair of the last look at the Doppler processor, to the first
  // payload word of the record at the processor output
  localparam int COMPOUND_LATENCY = 64;

  typedef struct packed {
    logic                        rotate_off;
    logic [COMPOUND_SHIFT_W-1:0] shift;
    logic [CCELL_W-1:0]          win_start;
    logic [CCELL_COUNT_W-1:0]    win_end;
  } compound_cfg_t;

  // ---------------------------------------------------------------------------
  // B-mode detection
  // ---------------------------------------------------------------------------
  localparam int BMODE_SLOPE_W  = 12;  // A, unsigned
  localparam int BMODE_FLOOR_W  = 16;  // F, unsigned
  localparam int GAIN_W         = 16;  // g_j, two's complement
  localparam int GAIN_POINTS    = 33;  // g_0 .. g_32 at depths 0, 128, .. 4096
  localparam int GAIN_SEG_SHIFT = 7;   // 128 samples a gain segment
  localparam int POWER_W        = 36;  // p = I^2 + Q^2, 0 .. 2^35
  localparam int LOG_W          = 16;  // lambda, 0 .. 35,840
  localparam int LOG_SEGMENTS   = 32;  // log table segments of the mantissa
  localparam int LOG_FRAC_W     = 10;  // mantissa bits of the interpolation step
  localparam int BYTE_W         = 8;
  localparam int BMODE_BYTES    = 4;   // bytes a cycle into the line packer

  // word at the Doppler processor output to the same word, or its byte, at
  // the line packer, for every record
  localparam int BMODE_LATENCY = 16;

  typedef struct packed {
    logic [BMODE_SLOPE_W-1:0]              slope;
    logic [BMODE_FLOOR_W-1:0]              floor_level;
    logic [GAIN_POINTS-1:0][GAIN_W-1:0]    gain;
  } bmode_cfg_t;

  // ---------------------------------------------------------------------------
  // Stream and records
  // ---------------------------------------------------------------------------
  localparam int AXIS_W      = 64;
  localparam int FIFO_WORDS  = 1024;
  localparam int RECORD_HDR  = 2;
  localparam int PAYLOAD_W   = 18;

  typedef enum logic [3:0] {
    REC_LINE = 4'h1,
    REC_DROP = 4'h2
  } record_e;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  typedef enum logic [0:0] {
    MODE_RF = 1'b0,
    MODE_IQ = 1'b1
  } mode_e;

  typedef enum logic [1:0] {
    DECIM_2    = 2'd0,
    DECIM_4    = 2'd1,
    DECIM_8    = 2'd2,
    DECIM_RSVD = 2'd3
  } decim_e;

  typedef struct packed {
    logic [DEPTH_W-1:0]  samples;
    mode_e               mode;
    logic                doppler;
    decim_e              decim;
    logic [NCO_W-1:0]    nco;
    logic [ZONES-1:0]    zone_mask;
    logic [PERIOD_W-1:0] min_period;
    logic [DEAD_W-1:0]   dead_time;
    logic [GUARD_W-1:0]  blank_guard;
    logic                sta;
    logic [MAX_RINGS-1:0] sta_mask;
    logic [STA_SHIFT_W-1:0] sta_shift;
    logic                compound;
    logic                bmode;
  } line_cfg_t;

  // ramp_inc is derived at commit, it is no register field
  typedef struct packed {
    logic [RHO_SQ_W-1:0]     rho_sq;
    logic signed [SAG_W-1:0] sag;
    logic [RAMP_W-1:0]       join_depth;
    logic [RAMP_W-1:0]       ramp_len;
    logic [WEIGHT_W-1:0]     ramp_inc;
  } ring_cfg_t;

  // blend_inc is derived at commit, it is no register field
  typedef struct packed {
    logic [PATTERN_IDX_W-1:0]                pattern;
    logic [RAMP_W-1:0]                       start_depth;
    logic [RAMP_W-1:0]                       blend_len;
    logic [RX_ORIGIN_W-1:0]                  rx_origin;
    logic [MAX_RINGS-1:0][TX_DELAY_W-1:0]    tx_delay;
    logic [WEIGHT_W-1:0]                     blend_inc;
  } zone_cfg_t;

  typedef struct packed {
    logic [PATTERN_LEN_W-1:0]                length;
    logic [PATTERN_LEN_MAX-1:0][PULSE_W-1:0] code;
  } pattern_t;

  typedef struct packed {
    logic [SCAN_COUNT_W-1:0] count;
    logic                    bidirectional;
  } scan_cfg_t;

  // immediate encoder controls, not shadowed
  typedef struct packed {
    logic [FILTER_W-1:0]     filter;
    logic [REV_DIST_W-1:0]   reverse_distance;
    logic                    index_preset;
    logic signed [POS_W-1:0] preset;
  } enc_cfg_t;

  // ---------------------------------------------------------------------------
  // Firing descriptor, line metadata and datapath word tag
  // ---------------------------------------------------------------------------
  // first and last bound the firings of one member (of the line when it is
  // not a Doppler line), line_first marks the first firing of member 0. An
  // STA firing carries its transmitting ring and the line's output shift.
  typedef struct packed {
    logic                valid;
    logic [ZONE_W-1:0]   zone;
    logic                line_first;
    logic                first;
    logic                last;
    logic [MEMBER_W-1:0] member;
    logic                last_member;
    shot_e               shot;
    logic                coded;
    logic                paired;
    logic                invert;
    logic                first_zone;
    logic [DEPTH_W-1:0]  end_sample;
    logic [DEPTH_W-1:0]  prev_end;
    logic [WORD_W-1:0]   out_words;
    logic [WORD_W-1:0]   beam_words;
    logic                sta;
    logic [RING_W-1:0]   tx_ring;
    logic [STA_SHIFT_W-1:0] sta_shift;
  } fire_t;

  typedef struct packed {
    logic [31:0]             line_number;
    logic signed [POS_W-1:0] position;
    logic                    reverse;
    logic [ZONES-1:0]        zone_mask;
    logic [31:0]             timestamp;
    mode_e                   mode;
    logic                    doppler;
    decim_e                  decim;
    logic [GATE_W-1:0]       gate;
    logic [DEPTH_W-1:0]      samples;
    logic [ZONES-1:0]        coded_mask;
    logic [ZONES-1:0]        paired_mask;
    logic [ZONES-1:0]        inverted_mask;
    logic                    sta;
    logic [MAX_RINGS-1:0]    sta_mask;
    logic                    compound;
    logic [ENSEMBLE_W-1:0]   ensemble;
    logic                    bmode;
  } line_meta_t;

  // member and last_member are set from the blender on, zero before it
  typedef struct packed {
    logic                valid;
    logic                first;
    logic                last;
    logic [MEMBER_W-1:0] member;
    logic                last_member;
    logic [WORD_W-1:0]   word;
  } word_tag_t;

  // per-line flags reported with the record
  typedef struct packed {
    logic [MAX_RINGS-1:0] overrange;
    logic                 delay_range;
    logic                 saturation;
  } line_flags_t;

endpackage

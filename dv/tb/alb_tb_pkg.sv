// =============================================================================
// alb_tb_pkg.sv : testbench configuration, pin history and reference model
// =============================================================================

package alb_tb_pkg;

  import alb_pkg::*;

  // ---------------------------------------------------------------------------
  // Testbench constants
  // ---------------------------------------------------------------------------
  localparam int FIFO_BEATS = 2048;
  localparam int HISTORY_DEPTH = 1 << 17;
  localparam int ACQ_FIRST = -PRE_ROLL;
  localparam int ACQ_TAIL = L_WIN;
  localparam int TX_TO_DECODE = 16;
  localparam int STEP_DECISION = 19;

  // Every record passes the B-mode detector between the Doppler processor and
  // the line packer, whether its line is a B-mode line or not.
  localparam int DETECTOR_LATENCY = 16;
  localparam int DONE_AFTER = IQ_RF_LATENCY + DETECTOR_LATENCY + LINE_DONE_LATENCY;

  localparam int DECODER_SETTLE = 32;
  localparam int SCAN_CLEAR_CYCLES = 512;

  // major and minor version that BUILD shows, release 1.6
  localparam int SPEC_VERSION = 'h16;

  // IQ path
  localparam int NCO_STEPS = 1024;
  localparam int NCO_SHIFT = NCO_W - $clog2(NCO_STEPS);
  localparam int MIX_SHIFT = 15;
  localparam int IQ_SHIFT = 15;
  localparam int IQ_PAIR_LATENCY = 13;

  // chip value of a reserved code 10, only ever written through the raw path
  localparam int CHIP_RESERVED = 2;

  // seed of the run, given as +seed=N
  function automatic int run_seed();
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    return seed;
  endfunction

  // Every process that draws numbers seeds itself from the run seed, because a
  // process started by the simulator otherwise keeps its own fixed stream.
  function automatic void seed_process(int stream);
    process::self().srandom(run_seed() + 7919 * stream);
  endfunction

  // blender output of word 0, counted from C_T0 + floor(rx_origin / SPC)
  function automatic int receive_latency(int spc);
    return acq_latency(spc) + delay_lead(spc) + CHAIN_LATENCY;
  endfunction

  // extra cycles of a coded firing's output words at the blender output
  function automatic int compressor_lead(int spc);
    return comp_extra_words(spc) + COMP_LATENCY;
  endfunction

  // pulser code of a chip value and back
  function automatic int chip_code(int value);
    case (value)
      1: return PULSE_POS;
      -1: return PULSE_NEG;
      0: return PULSE_OFF;
      default: return PULSE_RSVD;
    endcase
  endfunction

  function automatic int chip_value(int code);
    case (code & 3)
      PULSE_POS: return 1;
      PULSE_NEG: return -1;
      PULSE_OFF: return 0;
      default: return CHIP_RESERVED;
    endcase
  endfunction

  function automatic longint sat(longint value, int bits);
    longint high = (longint'(1) << (bits - 1)) - 1;
    longint low = -(longint'(1) << (bits - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic bit is_sat(longint value, int bits);
    return sat(value, bits) != value;
  endfunction

  function automatic longint sign_extend(longint value, int bits);
    longint mask = (longint'(1) << bits) - 1;
    value = value & mask;
    if (value >= (longint'(1) << (bits - 1))) value = value - (longint'(1) << bits);
    return value;
  endfunction

  // exact floor of the square root of a non-negative integer
  function automatic longint isqrt(longint value);
    longint root;
    if (value <= 0) return 0;
    root = longint'($floor($sqrt(real'(value))));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  // the square root of an integer is never half-way, so no tie rule is needed
  function automatic longint round_sqrt(longint value);
    longint root = isqrt(value);
    return (value - root * root > root) ? root + 1 : root;
  endfunction

  function automatic longint focus_delay(longint rho_sq, longint sag_value, longint k);
    longint axial = 8 * k - sag_value;
    return 8 * k + round_sqrt(rho_sq + axial * axial);
  endfunction

  // rounded one-way root s of a ring's leg at output sample k, and e = Q - s^2
  function automatic void sta_leg(input longint rho_sq, input longint sag_value, input longint k,
                                  output longint root, output longint residual);
    longint axial = 8 * k - sag_value;
    longint q = rho_sq + axial * axial;
    root     = round_sqrt(q);
    residual = q - root * root;
  endfunction

  // The two legs are rounded once, from e / (2 s) of each, with exact products.
  function automatic longint sta_delay(longint rho_t, longint sag_t, longint rho_r,
                                      longint sag_r, longint k);
    longint s_t, e_t, s_r, e_r;
    longint carry = 0;
    sta_leg(rho_t, sag_t, k, s_t, e_t);
    sta_leg(rho_r, sag_r, k, s_r, e_r);
    if (e_r > 0 && e_t * s_r + s_t * (e_r - s_r) > 0) carry = 1;
    else if (e_r < 0 && e_t * s_r + s_t * (e_r + s_r) < 0) carry = -1;
    return s_t + s_r + carry;
  endfunction

  function automatic int ramp_inc(int length);
    return (length == 0) ? 0 : WEIGHT_ONE / length;
  endfunction

  function automatic longint ramp_weight(longint k, int start, int length);
    if (k < start) return 0;
    if (k >= start + length) return WEIGHT_ONE;
    return (k - start) * ramp_inc(length);
  endfunction

  function automatic bit geometry_legal(longint rho_sq, longint sag_value);
    if (sag_value < SAG_MIN || sag_value > SAG_MAX) return 0;
    return (rho_sq == 0 && sag_value <= 0) || (rho_sq >= RHO_SQ_MIN);
  endfunction

  // Doppler rounding, rnd(v, 0) = v
  function automatic longint dop_round(longint value, int shift);
    if (shift <= 0) return value;
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  // smallest exponent that brings R0 below 2^17, carry of the rounding included
  function automatic int dop_exponent(longint r0);
    int shift = 0;
    while (dop_round(r0, shift) >= (longint'(1) << (PAYLOAD_W - 1))) shift++;
    return shift;
  endfunction

  // ---------------------------------------------------------------------------
  // Compound arithmetic
  // ---------------------------------------------------------------------------
  localparam int COMPOUND_ONE = 1 << PHASOR_FRAC;
  localparam int COMPOUND_GAIN = 636751;
  localparam int COMPOUND_ANGLE_BITS = 20;
  localparam int COMPOUND_STEPS = 16;
  localparam int COMPOUND_ROT_SHIFT = 14;
  localparam int COMPOUND_ATAN[COMPOUND_STEPS] = '{
      131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5
  };

  function automatic longint magnitude(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // angle of P in units of 2 pi / 2^16, by the integer steps of the specification
  function automatic int compound_angle(longint re, longint im);
    longint u = (magnitude(re) > magnitude(im)) ? magnitude(re) : magnitude(im);
    longint a, b, x, y, z;
    int length = 0;
    int shift;
    if (u == 0) return 0;
    while ((u >> length) != 0) length++;
    shift = length - 18;
    if (shift > 0) begin
      a = re >>> shift;
      b = im >>> shift;
    end else begin
      a = re * (longint'(1) << -shift);
      b = im * (longint'(1) << -shift);
    end
    if (a < 0) begin
      x = -a;
      y = -b;
      z = longint'(1) << (COMPOUND_ANGLE_BITS - 1);
    end else begin
      x = a;
      y = b;
      z = 0;
    end
    for (int i = 0; i < COMPOUND_STEPS; i++) begin
      longint x_next = x;
      longint y_next = y;
      if (y > 0) begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        z += COMPOUND_ATAN[i];
      end else if (y < 0) begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        z -= COMPOUND_ATAN[i];
      end
      x = x_next;
      y = y_next;
    end
    z = ((z % (longint'(1) << COMPOUND_ANGLE_BITS)) + (longint'(1) << COMPOUND_ANGLE_BITS)) %
        (longint'(1) << COMPOUND_ANGLE_BITS);
    return int'(((z + 8) >>> 4) & 16'hFFFF);
  endfunction

  // phasor (wc, ws) of an applied phase, about exp(-j 2 pi Theta / 2^16) in 2^-16 units
  function automatic void compound_phasor(input int theta, output longint wc, output longint ws);
    int quadrant = (theta >> 14) & 3;
    int rest = theta & 16'h3FFF;
    longint c, s, x, y, z;
    if (rest == 0) begin
      c = COMPOUND_ONE;
      s = 0;
    end else begin
      x = COMPOUND_GAIN;
      y = 0;
      z = 16 * rest;
      for (int i = 0; i < COMPOUND_STEPS; i++) begin
        longint x_next, y_next;
        if (z >= 0) begin
          x_next = x - (y >>> i);
          y_next = y + (x >>> i);
          z -= COMPOUND_ATAN[i];
        end else begin
          x_next = x + (y >>> i);
          y_next = y - (x >>> i);
          z += COMPOUND_ATAN[i];
        end
        x = x_next;
        y = y_next;
      end
      c = (x + 8) >>> 4;
      s = (y + 8) >>> 4;
    end
    case (quadrant)
      0: begin
        wc = c;
        ws = -s;
      end
      1: begin
        wc = -s;
        ws = -c;
      end
      2: begin
        wc = -c;
        ws = s;
      end
      default: begin
        wc = s;
        ws = c;
      end
    endcase
  endfunction

  // one look rotated and rounded half up to two fraction bits
  function automatic void compound_rotate(input longint i_value, input longint q_value,
                                          input longint wc, input longint ws,
                                          output longint i_out, output longint q_out);
    longint half = longint'(1) << (COMPOUND_ROT_SHIFT - 1);
    i_out = (i_value * wc - q_value * ws + half) >>> COMPOUND_ROT_SHIFT;
    q_out = (i_value * ws + q_value * wc + half) >>> COMPOUND_ROT_SHIFT;
  endfunction

  // ---------------------------------------------------------------------------
  // Register set
  // ---------------------------------------------------------------------------
  class tb_config;
    int     samples;
    int     mode;
    int     decim;
    int     nco;
    int     zone_mask;
    int     min_period;
    int     dead_time;
    int     blank_guard;
    int     scan_count;
    bit     bidirectional;
    int     deskew        [   MAX_RINGS];
    longint rho_sq        [   MAX_RINGS];
    longint sag           [   MAX_RINGS];
    int     join_depth    [   MAX_RINGS];
    int     ramp_len      [   MAX_RINGS];
    int     pattern       [       ZONES];
    int     start_depth   [       ZONES];
    int     blend_len     [       ZONES];
    int     rx_origin     [       ZONES];
    int     tx_delay      [       ZONES] [      MAX_RINGS];
    int     length        [    PATTERNS];
    int     code          [    PATTERNS] [PATTERN_LEN_MAX];
    int     coef          [       BANKS] [         PHASES] [TAPS];
    longint scan          [SCAN_ENTRIES];
    bit     coded         [       ZONES];
    bit     paired        [       ZONES];
    bit     inverted      [       ZONES];
    int     chips         [       ZONES];
    int     chip_len      [       ZONES];
    int     comp_shift    [       ZONES];
    int     code_a        [       ZONES] [      CHIPS_MAX];
    int     code_b        [       ZONES] [      CHIPS_MAX];
    int     chip_filter   [       ZONES] [      CHIP_TAPS];
    bit     doppler;
    int     ensemble;
    int     gate;
    int     wall;
    int     pri;
    int     wall_tap      [   WALL_TAPS];
    bit     sta;
    int     sta_mask;
    int     sta_shift;
    bit     compound;
    int     window_start;
    int     window_end;
    int     compound_shift;
    bit     rotate_off;
    bit     bmode;
    int unsigned bmode_slope;
    int unsigned bmode_floor;
    int     gain          [ GAIN_POINTS];

    // rings of the build, which bound the transmit mask
    int     build_rings;

    function new(int rings = MAX_RINGS);
      build_rings = rings;
      reset();
    endfunction

    function void reset();
      samples       = 1024;
      mode          = 0;
      decim         = 0;
      nco           = 0;
      zone_mask     = 1;
      min_period    = 0;
      dead_time     = 0;
      blank_guard   = 0;
      scan_count    = 0;
      bidirectional = 0;
      foreach (deskew[r]) begin
        deskew[r]     = 0;
        rho_sq[r]     = 0;
        sag[r]        = 0;
        join_depth[r] = 0;
        ramp_len[r]   = 0;
      end
      foreach (pattern[z]) begin
        pattern[z]     = 0;
        start_depth[z] = 0;
        blend_len[z]   = 0;
        rx_origin[z]   = 0;
        for (int r = 0; r < MAX_RINGS; r++) tx_delay[z][r] = 0;
        coded[z]      = 0;
        paired[z]     = 0;
        inverted[z]   = 0;
        chips[z]      = 0;
        chip_len[z]   = 0;
        comp_shift[z] = 0;
        for (int j = 0; j < CHIPS_MAX; j++) begin
          code_a[z][j] = 0;
          code_b[z][j] = 0;
        end
        for (int t = 0; t < CHIP_TAPS; t++) chip_filter[z][t] = 0;
      end
      foreach (length[p]) begin
        length[p] = 0;
        for (int i = 0; i < PATTERN_LEN_MAX; i++) code[p][i] = 0;
      end
      foreach (coef[b, p, t]) coef[b][p][t] = 0;
      foreach (scan[i]) scan[i] = 0;
      doppler  = 0;
      ensemble = 0;
      gate     = 0;
      wall     = 0;
      pri      = 0;
      foreach (wall_tap[j]) wall_tap[j] = 0;
      sta       = 0;
      sta_mask  = 0;
      sta_shift = 0;
      compound       = 0;
      window_start   = 0;
      window_end     = 0;
      compound_shift = 0;
      rotate_off     = 0;
      bmode       = 0;
      bmode_slope = 0;
      bmode_floor = 0;
      foreach (gain[j]) gain[j] = 0;
    endfunction

    function tb_config copy();
      tb_config twin = new(build_rings);
      twin.samples       = samples;
      twin.mode          = mode;
      twin.decim         = decim;
      twin.nco           = nco;
      twin.zone_mask     = zone_mask;
      twin.min_period    = min_period;
      twin.dead_time     = dead_time;
      twin.blank_guard   = blank_guard;
      twin.scan_count    = scan_count;
      twin.bidirectional = bidirectional;
      twin.deskew        = deskew;
      twin.rho_sq        = rho_sq;
      twin.sag           = sag;
      twin.join_depth    = join_depth;
      twin.ramp_len      = ramp_len;
      twin.pattern       = pattern;
      twin.start_depth   = start_depth;
      twin.blend_len     = blend_len;
      twin.rx_origin     = rx_origin;
      twin.tx_delay      = tx_delay;
      twin.length        = length;
      twin.code          = code;
      twin.coef          = coef;
      twin.scan          = scan;
      twin.coded         = coded;
      twin.paired        = paired;
      twin.inverted      = inverted;
      twin.chips         = chips;
      twin.chip_len      = chip_len;
      twin.comp_shift    = comp_shift;
      twin.code_a        = code_a;
      twin.code_b        = code_b;
      twin.chip_filter   = chip_filter;
      twin.doppler       = doppler;
      twin.ensemble      = ensemble;
      twin.gate          = gate;
      twin.wall          = wall;
      twin.pri           = pri;
      twin.wall_tap      = wall_tap;
      twin.sta           = sta;
      twin.sta_mask      = sta_mask;
      twin.sta_shift     = sta_shift;
      twin.compound      = compound;
      twin.window_start  = window_start;
      twin.window_end    = window_end;
      twin.compound_shift = compound_shift;
      twin.rotate_off    = rotate_off;
      twin.bmode         = bmode;
      twin.bmode_slope   = bmode_slope;
      twin.bmode_floor   = bmode_floor;
      twin.gain          = gain;
      return twin;
    endfunction

    function int factor();
      return 2 << decim;
    endfunction

    // members of a Doppler line, or looks of a compound line
    function int members();
      return (doppler || compound) ? ensemble : 1;
    endfunction

    function int cells();
      return samples / factor();
    endfunction

    function int gate_cells();
      return 1 << gate;
    endfunction

    function int output_cells();
      return cells() / gate_cells();
    endfunction

    // payload words of a line record, or of the same line without the B-mode flag
    function int words();
      if (doppler) return DOP_WORDS * output_cells();
      if (compound) return 2 * cells() + ensemble - 1;
      return (mode == MODE_IQ) ? 2 * samples / factor() : samples;
    endfunction

    // payload bytes of a B-mode record, one a pair and two a phase word
    function int bytes();
      return compound ? cells() + 2 * (ensemble - 1) : cells();
    endfunction

    // payload count field of header beat 0
    function int payload_count();
      return bmode ? bytes() : words();
    endfunction

    function int payload_beats();
      if (bmode) return (BYTE_W * bytes() + AXIS_W - 1) / AXIS_W;
      return (PAYLOAD_W * words() + AXIS_W - 1) / AXIS_W;
    endfunction

    // ---------------------------------------------------------------------------
    // Line mode and Doppler registers
    // ---------------------------------------------------------------------------
    function logic [31:0] line_mode_word();
      return (32'(mode & 1) << alb_reg_pkg::MODE_BIT) | (32'(decim & 3) << alb_reg_pkg::DECIM_LSB) |
          (32'(doppler) << alb_reg_pkg::DOPPLER_BIT) | (32'(sta) << alb_reg_pkg::STA_BIT) |
          (32'(compound) << alb_reg_pkg::COMPOUND_BIT) | (32'(bmode) << alb_reg_pkg::BMODE_BIT);
    endfunction

    function logic [31:0] bmode_word();
      return (32'(bmode_slope & ((1 << BMODE_SLOPE_W) - 1)) << alb_reg_pkg::BMODE_SLOPE) |
          (32'(bmode_floor & ((1 << BMODE_FLOOR_W) - 1)) << alb_reg_pkg::BMODE_FLOOR);
    endfunction

    // GAIN[j] at TBL_GAIN + 4 j, or -1 for any other address
    function int gain_index(logic [15:0] address);
      for (int j = 0; j < GAIN_POINTS; j++)
        if (address == alb_reg_pkg::TBL_GAIN + 16'(4 * j)) return j;
      return -1;
    endfunction

    function logic [31:0] compound_word();
      return (32'(window_start & ((1 << CCELL_W) - 1)) << alb_reg_pkg::COMPOUND_W0) |
          (32'(window_end & ((1 << CCELL_COUNT_W) - 1)) << alb_reg_pkg::COMPOUND_W1) |
          (32'(compound_shift & ((1 << COMPOUND_SHIFT_W) - 1)) << alb_reg_pkg::COMPOUND_SHIFT) |
          (32'(rotate_off) << alb_reg_pkg::COMPOUND_ROTATE_OFF);
    endfunction

    function int ring_mask();
      return (1 << build_rings) - 1;
    endfunction

    function logic [31:0] line_sta_word();
      return (32'(sta_mask & ring_mask()) << alb_reg_pkg::STA_MASK) |
          (32'(sta_shift & 3) << alb_reg_pkg::STA_SHIFT);
    endfunction

    function logic [31:0] doppler_config_word();
      return (32'(ensemble & 'h1F) << alb_reg_pkg::DOPPLER_ENSEMBLE) |
          (32'(gate & 3) << alb_reg_pkg::DOPPLER_GATE) | (32'(wall & 3) << alb_reg_pkg::DOPPLER_WALL);
    endfunction

    function logic [31:0] register_value(logic [15:0] address);
      case (address)
        alb_reg_pkg::REG_LINE_MODE:      return line_mode_word();
        alb_reg_pkg::REG_DOPPLER_CONFIG: return doppler_config_word();
        alb_reg_pkg::REG_DOPPLER_PRI:    return 32'(pri & ((1 << PRI_W) - 1));
        alb_reg_pkg::REG_LINE_STA:       return line_sta_word();
        alb_reg_pkg::REG_COMPOUND:       return compound_word();
        alb_reg_pkg::REG_BMODE:          return bmode_word();
        default: begin
          for (int j = 0; j < WALL_TAPS; j++)
            if (address == alb_reg_pkg::REG_DOPPLER_TAP + 16'(4 * j))
              return 32'(wall_tap[j] & 16'hFFFF);
          if (gain_index(address) >= 0) return 32'(gain[gain_index(address)] & 16'hFFFF);
          return 0;
        end
      endcase
    endfunction

    // shadow fields after a raw write, 1 when the address is one of these registers
    function bit register_write(logic [15:0] address, logic [31:0] data, logic [3:0] strobe = 4'hF);
      logic [31:0] value = register_value(address);
      bit known = address == alb_reg_pkg::REG_LINE_MODE ||
          address == alb_reg_pkg::REG_DOPPLER_CONFIG || address == alb_reg_pkg::REG_DOPPLER_PRI ||
          address == alb_reg_pkg::REG_LINE_STA || address == alb_reg_pkg::REG_COMPOUND ||
          address == alb_reg_pkg::REG_BMODE || gain_index(address) >= 0;
      for (int j = 0; j < WALL_TAPS; j++)
        if (address == alb_reg_pkg::REG_DOPPLER_TAP + 16'(4 * j)) known = 1;
      if (!known) return 0;
      for (int b = 0; b < 4; b++) if (strobe[b]) value[8*b+:8] = data[8*b+:8];
      case (address)
        alb_reg_pkg::REG_LINE_MODE: begin
          mode    = int'(value[alb_reg_pkg::MODE_BIT]);
          decim   = int'(value[alb_reg_pkg::DECIM_LSB+:2]);
          doppler = value[alb_reg_pkg::DOPPLER_BIT];
          sta     = value[alb_reg_pkg::STA_BIT];
          compound = value[alb_reg_pkg::COMPOUND_BIT];
          bmode    = value[alb_reg_pkg::BMODE_BIT];
        end
        alb_reg_pkg::REG_DOPPLER_CONFIG: begin
          ensemble = int'(value[alb_reg_pkg::DOPPLER_ENSEMBLE+:ENSEMBLE_W]);
          gate     = int'(value[alb_reg_pkg::DOPPLER_GATE+:GATE_W]);
          wall     = int'(value[alb_reg_pkg::DOPPLER_WALL+:WALL_W]);
        end
        alb_reg_pkg::REG_DOPPLER_PRI: pri = int'(value[PRI_W-1:0]);
        alb_reg_pkg::REG_LINE_STA: begin
          sta_mask  = int'(value[alb_reg_pkg::STA_MASK+:MAX_RINGS]) & ring_mask();
          sta_shift = int'(value[alb_reg_pkg::STA_SHIFT+:STA_SHIFT_W]);
        end
        alb_reg_pkg::REG_COMPOUND: begin
          window_start   = int'(value[alb_reg_pkg::COMPOUND_W0+:CCELL_W]);
          window_end     = int'(value[alb_reg_pkg::COMPOUND_W1+:CCELL_COUNT_W]);
          compound_shift = int'(value[alb_reg_pkg::COMPOUND_SHIFT+:COMPOUND_SHIFT_W]);
          rotate_off     = value[alb_reg_pkg::COMPOUND_ROTATE_OFF];
        end
        alb_reg_pkg::REG_BMODE: begin
          bmode_slope = int'(value[alb_reg_pkg::BMODE_SLOPE+:BMODE_SLOPE_W]);
          bmode_floor = int'(value[alb_reg_pkg::BMODE_FLOOR+:BMODE_FLOOR_W]);
        end
        default: begin
          for (int j = 0; j < WALL_TAPS; j++)
            if (address == alb_reg_pkg::REG_DOPPLER_TAP + 16'(4 * j))
              wall_tap[j] = int'(sign_extend(longint'(value[WALL_COEF_W-1:0]), WALL_COEF_W));
          if (gain_index(address) >= 0)
            gain[gain_index(address)] = int'(sign_extend(longint'(value[GAIN_W-1:0]), GAIN_W));
        end
      endcase
      return 1;
    endfunction

    // the decimation of code 3 is undefined, so only the MODE cause judges it
    function bit doppler_legal();
      if (!doppler) return 1;
      if (mode != MODE_IQ) return 0;
      if (ensemble > MEMBERS_MAX || ensemble < wall + 2) return 0;
      if (decim == DECIM_RSVD) return 1;
      if (decim == DECIM_2) return 0;
      if (cells() > DOP_CELLS || cells() % gate_cells() != 0) return 0;
      return 1;
    endfunction

    // With decimation code 3 only the MODE cause judges C, as for a Doppler line
    function bit compound_legal();
      if (!compound) return 1;
      if (mode != MODE_IQ || doppler || sta) return 0;
      if (ensemble < 2 || ensemble > MEMBERS_MAX) return 0;
      if (window_end <= window_start || compound_shift > COMPOUND_SHIFT_MAX) return 0;
      if (decim == DECIM_RSVD) return 1;
      if (decim == DECIM_2 || window_end > cells()) return 0;
      return 1;
    endfunction

    // an IQ line without DOPPLER, whatever its decimation code
    function bit bmode_legal();
      if (!bmode) return 1;
      return mode == MODE_IQ && !doppler;
    endfunction

    // transmitting rings of an STA line, in firing order
    function void sta_rings(ref int rings[$]);
      rings.delete();
      for (int t = 0; t < build_rings; t++) if (sta_mask[t]) rings.push_back(t);
    endfunction

    // exactly one zone, a transmit mask, no code, pair or inversion, no Doppler
    function bit sta_legal();
      if (!sta) return 1;
      if ((sta_mask & ring_mask()) == 0 || $countones(zone_mask & 4'hF) != 1 || doppler) return 0;
      for (int z = 0; z < ZONES; z++)
        if (zone_mask[z] && (coded[z] || paired[z] || inverted[z])) return 0;
      return 1;
    endfunction

    function int record_beats();
      return RECORD_HDR + payload_beats() + 1;
    endfunction

    function int played_length(int p);
      return (length[p] > PATTERN_LEN_MAX) ? PATTERN_LEN_MAX : length[p];
    endfunction

    // PAIR counts only with CODED
    function bit fires_pair(int z);
      return coded[z] && paired[z];
    endfunction

    // a coded pair or an inverted zone fires shot A, then shot B
    function bit fires_twice(int z);
      return (coded[z] && paired[z]) || inverted[z];
    endfunction

    function int code_span(int z);
      return chips[z] * chip_len[z];
    endfunction

    function int coded_mask();
      int mask = 0;
      for (int z = 0; z < ZONES; z++) if (zone_mask[z] && coded[z]) mask |= 1 << z;
      return mask;
    endfunction

    function int paired_mask();
      int mask = 0;
      for (int z = 0; z < ZONES; z++) if (zone_mask[z] && fires_pair(z)) mask |= 1 << z;
      return mask;
    endfunction

    function int inverted_mask();
      int mask = 0;
      for (int z = 0; z < ZONES; z++) if (zone_mask[z] && inverted[z]) mask |= 1 << z;
      return mask;
    endfunction

    // CODED with INVERT is refused, and an uncoded zone's chip fields never count
    function bit code_legal(int z);
      int count = (chips[z] > CHIPS_MAX) ? CHIPS_MAX : chips[z];
      if (!coded[z]) return 1;
      if (inverted[z]) return 0;
      if (chips[z] < 1 || chips[z] > CHIPS_MAX) return 0;
      if (chip_len[z] < 1 || chip_len[z] > CHIP_LEN_MAX) return 0;
      for (int j = 0; j < count; j++) begin
        if (code_a[z][j] == CHIP_RESERVED) return 0;
        if (paired[z] && code_b[z][j] == CHIP_RESERVED) return 0;
      end
      return 1;
    endfunction

    // commit checks, one bit per CONFIG_CAUSE field
    function int causes(int rings);
      int result = 0;
      int previous = -1;
      int fired = 0;
      if (zone_mask == 0) result |= 1 << 0;
      for (int z = 0; z < ZONES; z++) begin
        if (!zone_mask[z]) continue;
        if (fired >= 1) begin
          if (start_depth[z] == 0 || start_depth[z] >= samples ||
              start_depth[z] <= start_depth[previous])
            result |= 1 << 1;
        end
        if (fired >= 2) begin
          if (start_depth[z] < start_depth[previous] + blend_len[previous]) result |= 1 << 2;
        end
        previous = z;
        fired++;
      end
      if (samples < LINE_MIN || samples > LINE_MAX || (samples % LINE_STEP) != 0) result |= 1 << 3;
      if (mode == MODE_IQ && decim == DECIM_RSVD) result |= 1 << 4;
      if (scan_count > SCAN_ENTRIES) result |= 1 << 5;
      else for (int i = 1; i < scan_count; i++) if (scan[i] <= scan[i-1]) result |= 1 << 5;
      for (int r = 0; r < rings; r++) if (!geometry_legal(rho_sq[r], sag[r])) result |= 1 << 6;
      for (int z = 0; z < ZONES; z++) if (zone_mask[z] && !code_legal(z)) result |= 1 << 7;
      if (!doppler_legal()) result |= 1 << 8;
      if (!sta_legal()) result |= 1 << 9;
      if (!compound_legal()) result |= 1 << alb_reg_pkg::CAUSE_COMPOUND;
      if (!bmode_legal()) result |= 1 << alb_reg_pkg::CAUSE_BMODE;
      return result;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // B-mode detector
  // ---------------------------------------------------------------------------
  localparam int BMODE_LOG_ONE = 1 << LOG_FRAC_W;
  localparam int BMODE_TOP_BIT = POWER_W - 1;
  localparam int BMODE_BYTE_MAX = (1 << BYTE_W) - 1;
  localparam int BMODE_SLOPE_SHIFT = 16;
  localparam int BMODE_SEGMENT_BITS = $clog2(LOG_SEGMENTS);
  localparam int BMODE_BEAT_BYTES = AXIS_W / BYTE_W;

  // T[i] = round(1024 log2(1 + i / 32)), from its definition
  function automatic int bmode_log_table(int i);
    real value = real'(BMODE_LOG_ONE) * $ln(1.0 + real'(i) / real'(LOG_SEGMENTS)) / $ln(2.0);
    return int'($floor(value + 0.5));
  endfunction

  // lambda, about 1024 log2 p, for 1 <= p <= 2^35
  function automatic longint bmode_lambda(longint p);
    int lead = 0;
    longint x;
    int segment, position, low, high;
    if (p <= 0) return 0;
    while ((p >> (lead + 1)) != 0) lead++;
    x        = p << (BMODE_TOP_BIT - lead);
    segment  = int'((x >> (BMODE_TOP_BIT - BMODE_SEGMENT_BITS)) & (LOG_SEGMENTS - 1));
    position = int'((x >> (BMODE_TOP_BIT - BMODE_SEGMENT_BITS - LOG_FRAC_W)) & (BMODE_LOG_ONE - 1));
    low      = bmode_log_table(segment);
    high     = bmode_log_table(segment + 1);
    return longint'(BMODE_LOG_ONE) * lead + low +
        ((longint'(high - low) * position + BMODE_LOG_ONE / 2) >>> LOG_FRAC_W);
  endfunction

  // depth gain G at depth k, interpolated between GAIN[k >> 7] and the next point
  function automatic longint bmode_gain(int depth, tb_config cfg);
    int j = depth >> GAIN_SEG_SHIFT;
    int r = depth & ((1 << GAIN_SEG_SHIFT) - 1);
    longint step = longint'(cfg.gain[j+1]) - longint'(cfg.gain[j]);
    return longint'(cfg.gain[j]) + ((step * r + (1 << (GAIN_SEG_SHIFT - 1))) >>> GAIN_SEG_SHIFT);
  endfunction

  // byte of pair (I, Q) at depth k before the clamp, or 0 for p = 0
  function automatic longint bmode_level(longint i_value, longint q_value, int depth,
                                         tb_config cfg);
    longint p = i_value * i_value + q_value * q_value;
    longint v;
    if (p == 0) return 0;
    v = bmode_lambda(p) + bmode_gain(depth, cfg) - longint'(cfg.bmode_floor);
    return (longint'(cfg.bmode_slope) * v + (longint'(1) << (BMODE_SLOPE_SHIFT - 1))) >>>
        BMODE_SLOPE_SHIFT;
  endfunction

  function automatic int bmode_byte(longint i_value, longint q_value, int depth, tb_config cfg);
    longint level = bmode_level(i_value, q_value, depth, cfg);
    if (level < 0) return 0;
    if (level > BMODE_BYTE_MAX) return BMODE_BYTE_MAX;
    return int'(level);
  endfunction

  // ---------------------------------------------------------------------------
  // ADC pin history
  // ---------------------------------------------------------------------------
  // pins of one cycle, held while a fired line still needs them
  class tb_adc_row;
    shortint value [MAX_RINGS][MAX_SPC];
    bit      over  [MAX_RINGS][MAX_SPC];
    int      claims;
  endclass

  // The newest HISTORY_DEPTH cycles stay in a ring for reads after a record.
  // The cycles that a fired line acquires are also held until its record is
  // checked, so an ensemble of any length and PRI can be computed.
  class tb_adc_history;
    int        rings;
    int        spc;
    shortint   value  [HISTORY_DEPTH][MAX_RINGS][MAX_SPC];
    bit        over   [HISTORY_DEPTH][MAX_RINGS][MAX_SPC];
    longint    newest;
    tb_adc_row held   [longint];

    function new(int rings_in, int spc_in);
      rings  = rings_in;
      spc    = spc_in;
      newest = -1;
    endfunction

    function void put(longint cycle, int ring, int lane, int sample, bit flag);
      int slot = int'(cycle % HISTORY_DEPTH);
      value[slot][ring][lane] = shortint'(sample);
      over[slot][ring][lane]  = flag;
      if (cycle > newest) newest = cycle;
      if (held.exists(cycle)) begin
        held[cycle].value[ring][lane] = shortint'(sample);
        held[cycle].over[ring][lane]  = flag;
      end
    endfunction

    function bit in_ring(longint cycle);
      return cycle <= newest && newest - cycle < HISTORY_DEPTH - 1;
    endfunction

    // times before 0 and cycles not yet sampled read as 0
    function bit holds(longint t);
      longint cycle = t / spc;
      return t < 0 || cycle > newest || in_ring(cycle) || held.exists(cycle);
    endfunction

    // sample and overrange flag of ring r at absolute sample time t
    function void read(int ring, longint t, output int sample_value, output bit flag_value);
      longint cycle = t / spc;
      int lane = int'(t % spc);
      sample_value = 0;
      flag_value   = 0;
      if (t < 0 || cycle > newest) return;
      if (in_ring(cycle)) begin
        sample_value = value[int'(cycle%HISTORY_DEPTH)][ring][lane];
        flag_value   = over[int'(cycle%HISTORY_DEPTH)][ring][lane];
      end else if (held.exists(cycle)) begin
        sample_value = held[cycle].value[ring][lane];
        flag_value   = held[cycle].over[ring][lane];
      end
    endfunction

    function int sample (int ring, longint t);
      int sample_value;
      bit flag_value;
      read(ring, t, sample_value, flag_value);
      return sample_value;
    endfunction

    function bit flag(int ring, longint t);
      int sample_value;
      bit flag_value;
      read(ring, t, sample_value, flag_value);
      return flag_value;
    endfunction

    // Claims cycles first .. last. A cycle that has already left the ring is
    // not created, so that a read of it still shows as lost.
    function void keep(longint first, longint last);
      for (longint c = first; c <= last; c++) begin
        if (!held.exists(c)) begin
          tb_adc_row row;
          if (c <= newest && !in_ring(c)) continue;
          row = new();
          if (c <= newest) begin
            row.value = value[int'(c%HISTORY_DEPTH)];
            row.over  = over[int'(c%HISTORY_DEPTH)];
          end
          held[c] = row;
        end
        held[c].claims++;
      end
    endfunction

    function void forget(longint first, longint last);
      for (longint c = first; c <= last; c++) begin
        if (!held.exists(c)) continue;
        held[c].claims--;
        if (held[c].claims <= 0) held.delete(c);
      end
    endfunction

    function void forget_all();
      held.delete();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Firings and lines
  // ---------------------------------------------------------------------------
  class tb_firing;
    int     zone;
    int     end_sample;
    int     prev_end;
    int     out_words;
    int     beam_words;
    bit     coded;
    bit     shot_b;
    bit     inverted;
    bit     code_b;
    bit     first_zone;
    int     member;
    bit     member_first;
    bit     sta;
    int     tx_ring;
    longint t0_cycle;
    longint last_word_cycle;
  endclass

  class tb_line;
    int       number;
    longint   position;
    bit       reverse;
    longint   decode_cycle;
    longint   timestamp;
    bit       dropped;
    bit       drop_unsure;
    tb_config cfg;
    tb_firing firings      [$];
    longint   done_cycle;
    longint   admit_cycle;
    bit       pins_held;

    // Doppler members, fire strobe cycles
    longint   member_start [$];
    longint   member_due   [$];
    longint   member_ready [$];
    bit       pri_late;
    int       late_member;
    longint   late_cycle;

    function longint t0_cycle();
      return firings[0].t0_cycle;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  class tb_ref_model;
    int            rings;
    int            spc;
    tb_adc_history history;

    // last computed line, kept for captures and peak checks
    longint        beam_out   [];
    int            acq_capture[MAX_RINGS] [];
    bit            flag_range;
    bit            flag_sat;
    int            flag_over;
    bit            flag_comp_sat;
    bit            flag_pri_late;

    // the last line read pins that the history no longer holds
    bit            history_lost;

    // last Doppler line: IQ pairs of each member, per-cell and gated sums
    longint        member_iq  [] [];
    longint        cell_r0    [];
    longint        cell_re    [];
    longint        cell_im    [];
    longint        out_r0     [];
    longint        out_re     [];
    longint        out_im     [];
    int            out_exp    [];
    bit            dop_overflow;

    // last compound line: estimates, angles, phasors, sums and the flush flag
    longint        estimate_re [];
    longint        estimate_im [];
    int            look_angle  [];
    int            applied     [];
    longint        phasor_c    [];
    longint        phasor_s    [];
    longint        sum_i       [];
    longint        sum_q       [];
    bit            flush_sat;
    bit            sum_overflow;

    // last B-mode line: its pairs, power, lambda and gain of each pair, its bytes, the
    // clamps met and the gain segments used with a non-zero weight on g_(j+1)
    longint        bmode_words [];
    longint        bmode_power [];
    longint        bmode_log   [];
    longint        bmode_depth_gain[];
    int            bmode_out   [];
    bit            bmode_clamp_low;
    bit            bmode_clamp_high;
    bit            bmode_zero_power;
    bit [GAIN_POINTS-2:0] bmode_segments;

    // NCO tables from their definition, not from the generated package
    int            cos_tab    [NCO_STEPS];
    int            sin_tab    [NCO_STEPS];

    function new(int rings_in, int spc_in, tb_adc_history history_in);
      real pi = 3.14159265358979323846;
      rings   = rings_in;
      spc     = spc_in;
      history = history_in;
      for (int u = 0; u < NCO_STEPS; u++) begin
        cos_tab[u] = round_real(32767.0 * $cos(2.0 * pi * real'(u) / real'(NCO_STEPS)));
        sin_tab[u] = round_real(32767.0 * $sin(2.0 * pi * real'(u) / real'(NCO_STEPS)));
      end
    endfunction

    function int round_real(real value);
      return (value < 0.0) ? -int'($floor(-value + 0.5)) : int'($floor(value + 0.5));
    endfunction

    function int filter_tap(int factor, int index);
      case (factor)
        2: return int'(alb_iq_table_pkg::FILTER_2[index]);
        4: return int'(alb_iq_table_pkg::FILTER_4[index]);
        default: return int'(alb_iq_table_pkg::FILTER_8[index]);
      endcase
    endfunction

    // payload words of an IQ line, I then Q for every pair
    function void demodulate(tb_config cfg, longint line[], ref longint words[]);
      int factor = cfg.factor();
      int half = 4 * factor - 1;
      int pairs = cfg.samples / factor;
      longint mixed_i[], mixed_q[];
      mixed_i = new[cfg.samples];
      mixed_q = new[cfg.samples];
      foreach (line[k]) begin
        longint phase = (longint'(k) * cfg.nco) & 16'hFFFF;
        int u = int'(phase >> NCO_SHIFT);
        mixed_i[k] = (line[k] * cos_tab[u] + (1 << (MIX_SHIFT - 1))) >>> MIX_SHIFT;
        mixed_q[k] = (-line[k] * sin_tab[u] + (1 << (MIX_SHIFT - 1))) >>> MIX_SHIFT;
      end
      words = new[2 * pairs];
      for (int m = 0; m < pairs; m++) begin
        longint acc_i = 0;
        longint acc_q = 0;
        for (int t = -half; t <= half; t++) begin
          int k = m * factor + t;
          if (k < 0 || k >= cfg.samples) continue;
          acc_i += longint'(filter_tap(factor, t + half)) * mixed_i[k];
          acc_q += longint'(filter_tap(factor, t + half)) * mixed_q[k];
        end
        acc_i = (acc_i + (1 << (IQ_SHIFT - 1))) >>> IQ_SHIFT;
        acc_q = (acc_q + (1 << (IQ_SHIFT - 1))) >>> IQ_SHIFT;
        if (is_sat(acc_i, BEAM_W) || is_sat(acc_q, BEAM_W)) flag_sat = 1;
        words[2*m]   = sat(acc_i, BEAM_W);
        words[2*m+1] = sat(acc_q, BEAM_W);
      end
    endfunction

    // firing sequence and its cycles, from T0 of the first firing
    function void schedule(tb_line line, longint first_t0);
      tb_config cfg = line.cfg;
      int zones[$];
      int transmitters[$];
      longint t0 = first_t0;
      longint first_start = first_t0 - FIRE_TO_T0;
      line.firings.delete();
      line.member_start.delete();
      line.member_due.delete();
      line.member_ready.delete();
      line.pri_late    = 0;
      line.late_member = -1;
      line.late_cycle  = -1;
      for (int z = 0; z < ZONES; z++) if (cfg.zone_mask[z]) zones.push_back(z);
      if (cfg.sta) cfg.sta_rings(transmitters);

      for (int m = 0; m < cfg.members(); m++) begin
        int zone_end = 0;

        // member m is due m T after member 0 and never starts before it is ready
        if (m > 0) begin
          longint ready = t0 - FIRE_TO_T0;
          longint due = first_start + longint'(m) * cfg.pri;
          line.member_ready.push_back(ready);
          line.member_due.push_back(due);
          if (ready > due) begin
            if (!line.pri_late) begin
              line.late_member = m;
              line.late_cycle  = ready;
            end
            line.pri_late = 1;
          end else t0 = due + FIRE_TO_T0;
        end else begin
          line.member_ready.push_back(first_start);
          line.member_due.push_back(first_start);
        end
        line.member_start.push_back(t0 - FIRE_TO_T0);

        // one firing per transmitting ring, each over the whole line
        if (cfg.sta) begin
          foreach (transmitters[j]) begin
            tb_firing firing = new();
            firing.zone         = zones[0];
            firing.end_sample   = cfg.samples;
            firing.prev_end     = 0;
            firing.out_words    = cfg.samples / spc;
            firing.beam_words   = firing.out_words;
            firing.first_zone   = 1;
            firing.member       = m;
            firing.member_first = j == 0;
            firing.sta          = 1;
            firing.tx_ring      = transmitters[j];
            t0 = place_firing(line, firing, t0);
          end
          continue;
        end

        for (int j = 0; j < zones.size(); j++) begin
          int z = zones[j];
          int end_sample;
          if (j == zones.size() - 1) end_sample = cfg.samples;
          else begin
            int next = zones[j+1];
            end_sample = cfg.start_depth[next] + cfg.blend_len[next];
            if (end_sample > cfg.samples) end_sample = cfg.samples;
          end

          // shot A, then shot B of a pair or an inverted zone
          for (int shot = 0; shot < (cfg.fires_twice(z) ? 2 : 1); shot++) begin
            tb_firing firing = new();
            firing.zone         = z;
            firing.end_sample   = end_sample;
            firing.prev_end     = (j == 0) ? 0 : zone_end;
            firing.out_words    = (end_sample + spc - 1) / spc;
            firing.coded        = cfg.coded[z];
            firing.shot_b       = shot == 1;
            firing.inverted     = firing.shot_b && cfg.inverted[z];
            firing.code_b       = firing.shot_b && cfg.fires_pair(z);
            firing.first_zone   = j == 0;
            firing.member       = m;
            firing.member_first = j == 0 && shot == 0;
            firing.beam_words   = firing.out_words + (firing.coded ? comp_extra_words(spc) : 0);
            t0 = place_firing(line, firing, t0);
          end
          zone_end = end_sample;
        end
      end
      line.done_cycle = line.firings[$].last_word_cycle + DONE_AFTER;
      line.admit_cycle = first_word_cycle(line) + IQ_RF_LATENCY + DETECTOR_LATENCY;

      // the first pair waits for sample 4 D - 1, the last for 3 D - 1 samples of zeros
      if (cfg.mode == MODE_IQ && !cfg.doppler) begin
        int factor = cfg.factor();
        line.done_cycle = line.firings[$].last_word_cycle + IQ_PAIR_LATENCY +
            (3 * factor - 1) / spc + 1 + DETECTOR_LATENCY + LINE_DONE_LATENCY;
        line.admit_cycle += IQ_PAIR_LATENCY - IQ_RF_LATENCY + (4 * factor - 1) / spc;
      end

      // the flush starts 64 cycles after the last pair of the last look
      if (cfg.compound) begin
        longint last_pair = pair_cycle(line, cfg.cells() - 1);
        line.admit_cycle = last_pair + COMPOUND_LATENCY + DETECTOR_LATENCY;
        line.done_cycle = last_pair + COMPOUND_LATENCY + cfg.cells() + cfg.ensemble / 2 - 1 +
            DETECTOR_LATENCY + LINE_DONE_LATENCY;
      end

      // an output cell leaves after the last pair of its gate in the last member
      if (cfg.doppler) begin
        int cells = cfg.cells();
        int gate = cfg.gate_cells();
        line.admit_cycle = pair_cycle(line, gate - 1) + DOPPLER_LATENCY + DETECTOR_LATENCY;
        line.done_cycle = pair_cycle(line, cells - 1) + DOPPLER_LATENCY + DOP_WORDS / spc - 1 +
            DETECTOR_LATENCY + LINE_DONE_LATENCY;
      end
    endfunction

    // times of a firing from its T0, and the T0 of the next one
    function longint place_firing(tb_line line, tb_firing firing, longint t0);
      tb_config cfg = line.cfg;
      firing.t0_cycle = t0;
      firing.last_word_cycle = t0 + cfg.rx_origin[firing.zone] / spc + output_latency(firing) +
          firing.out_words - 1;
      line.firings.push_back(firing);
      return firing.last_word_cycle + cfg.dead_time + 1 + FIRE_TO_T0;
    endfunction

    // line word 0 of the last firing at the blender output
    function longint first_word_cycle(tb_line line);
      tb_firing last = line.firings[$];
      return last.t0_cycle + line.cfg.rx_origin[last.zone] / spc + output_latency(last);
    endfunction

    // IQ pair m of the last member at the Doppler processor
    function longint pair_cycle(tb_line line, int pair);
      int factor = line.cfg.factor();
      return first_word_cycle(line) + (pair * factor + 4 * factor - 1) / spc + IQ_PAIR_LATENCY;
    endfunction

    // cycles from one member's first fire strobe to the next member's when it is not late
    function longint member_duration(tb_config cfg);
      tb_line line = new();
      line.cfg = cfg.copy();
      line.cfg.doppler = 0;
      line.cfg.compound = 0;
      schedule(line, FIRE_TO_T0);
      return line.firings[$].last_word_cycle + cfg.dead_time + 1;
    endfunction

    // blender output of word 0, counted from C_T0 + floor(rx_origin / SPC)
    function int output_latency(tb_firing firing);
      return receive_latency(spc) + (firing.coded ? compressor_lead(spc) : 0);
    endfunction

    function int record_beats(tb_line line);
      if (line.dropped) return RECORD_HDR;
      return line.cfg.record_beats();
    endfunction

    // an STA firing transmits from its own ring alone, with no delay
    function int transmit_delay(tb_config cfg, tb_firing firing, int ring);
      return firing.sta ? 0 : cfg.tx_delay[firing.zone][ring];
    endfunction

    // Pin cycles that a firing acquires, pre-roll and deskew included
    function void acquisition_cycles(tb_line line, tb_firing firing, output longint first,
                                     output longint last);
      longint origin = spc * firing.t0_cycle + line.cfg.rx_origin[firing.zone];
      longint low = origin + ACQ_FIRST;
      first = (low < 0) ? 0 : low / spc;
      last  = (origin + spc * firing.beam_words + ACQ_TAIL - 1 + DESKEW_MAX) / spc;
    endfunction

    // hold the pins of a fired line until its record is checked
    function void keep_line(tb_line line);
      foreach (line.firings[j]) begin
        longint first, last;
        acquisition_cycles(line, line.firings[j], first, last);
        history.keep(first, last);
      end
      line.pins_held = 1;
    endfunction

    function void forget_line(tb_line line);
      if (!line.pins_held) return;
      foreach (line.firings[j]) begin
        longint first, last;
        acquisition_cycles(line, line.firings[j], first, last);
        history.forget(first, last);
      end
      line.pins_held = 0;
    endfunction

    // acquired sample after blanking, and the overrange flag it contributes
    function void acquire(tb_line line, tb_firing firing, int ring, int index, output int value,
                          output bit flag);
      tb_config cfg = line.cfg;
      int z = firing.zone;
      longint relative = cfg.rx_origin[z] + index;
      longint t = spc * firing.t0_cycle + relative + cfg.deskew[ring];
      int blank_low = transmit_delay(cfg, firing, ring);
      int blank_high = blank_low + cfg.played_length(cfg.pattern[z]) + cfg.blank_guard;
      if (firing.coded) blank_high = blank_low + cfg.code_span(z) + cfg.blank_guard;
      if (relative >= blank_low && relative < blank_high) begin
        value = 0;
        flag  = 0;
      end else history.read(ring, t, value, flag);
      if (!history.holds(t)) history_lost = 1;
    endfunction

    // beam samples of one firing, k = 0 .. SPC W - 1
    function void beamform(tb_line line, tb_firing firing, ref longint beam[], input bit keep_acq);
      tb_config cfg = line.cfg;
      int z = firing.zone;
      int computed = firing.beam_words * spc;
      int span = computed + ACQ_TAIL - ACQ_FIRST;
      int acq[MAX_RINGS][];
      longint sum[];
      longint held[MAX_RINGS];
      sum = new[computed];
      foreach (sum[k]) sum[k] = 0;
      for (int r = 0; r < rings; r++) begin
        acq[r] = new[span];
        for (int i = 0; i < span; i++) begin
          int value;
          bit flag;
          acquire(line, firing, r, i + ACQ_FIRST, value, flag);
          acq[r][i] = value;
          if (flag) flag_over |= 1 << r;
        end
        if (keep_acq) acq_capture[r] = acq[r];
      end
      for (int k = 0; k < computed; k++) begin
        longint transmit_weight = 0;
        int t = firing.tx_ring;
        if (firing.sta) transmit_weight = ramp_weight(k, cfg.join_depth[t], cfg.ramp_len[t]);
        for (int r = 0; r < rings; r++) begin
          longint delay = firing.sta ? sta_delay(cfg.rho_sq[t], cfg.sag[t], cfg.rho_sq[r],
                                                 cfg.sag[r], k) :
              focus_delay(cfg.rho_sq[r], cfg.sag[r], k);
          longint index = delay >>> 4;
          int phase = int'(delay & 15);
          longint clamped;
          longint weight = ramp_weight(k, cfg.join_depth[r], cfg.ramp_len[r]);
          longint acc = 0;
          longint focused;

          // The two-way law can fall in the near field, and the window never
          // moves back, so the index holds its running maximum.
          if (k == 0 || index > held[r]) held[r] = index;
          clamped = held[r];
          if (clamped > k + WIN_HIGH - 4) clamped = k + WIN_HIGH - 4;
          if (clamped < k - WIN_LOW + 3) clamped = k - WIN_LOW + 3;

          // an STA clamp counts only where the transmitting ring weighs too
          if (clamped != index && weight != 0 && (!firing.sta || transmit_weight != 0))
            flag_range = 1;
          for (int t = 0; t < TAPS; t++) begin
            int slot = int'(clamped) + t - 3 - ACQ_FIRST;
            int sample = acq[r][slot];
            acc += longint'(cfg.coef[z][phase][t]) * longint'(sample);
          end
          focused = (acc + (1 << (FIR_SHIFT - 1))) >>> FIR_SHIFT;
          if (is_sat(focused, FIR_W)) flag_sat = 1;
          focused = sat(focused, FIR_W);
          sum[k] += focused * weight;
        end
        sum[k] = (sum[k] + (1 << (SUM_SHIFT - 1))) >>> SUM_SHIFT;
        if (is_sat(sum[k], BEAM_W)) flag_sat = 1;
        sum[k] = sat(sum[k], BEAM_W);
      end
      beam = sum;
    endfunction

    // compressed samples of a coded firing, k = 0 .. SPC O - 1
    function void compress(tb_config cfg, tb_firing firing, longint beam[], ref longint out[]);
      int z = firing.zone;
      int count = firing.out_words * spc;
      int shift = cfg.comp_shift[z];
      longint filtered[];
      filtered = new[beam.size()];
      foreach (filtered[k]) begin
        longint acc = 0;
        for (int t = 0; t < CHIP_TAPS; t++) begin
          int index = k + t - CHIP_CENTRE;
          if (index >= 0 && index < beam.size())
            acc += longint'(cfg.chip_filter[z][t]) * beam[index];
        end
        filtered[k] = (acc + (1 << (CHIP_SHIFT - 1))) >>> CHIP_SHIFT;
      end
      out = new[count];
      foreach (out[k]) begin
        longint acc = 0;
        for (int j = 0; j < cfg.chips[z]; j++) begin
          int chip = firing.code_b ? cfg.code_b[z][j] : cfg.code_a[z][j];
          acc += chip * filtered[k+j*cfg.chip_len[z]];
        end
        if (shift > 0) acc = (acc + (longint'(1) << (shift - 1))) >>> shift;
        if (is_sat(acc, BEAM_W)) begin
          flag_sat      = 1;
          flag_comp_sat = 1;
        end
        out[k] = sat(acc, BEAM_W);
      end
    endfunction

    function void clear_flags();
      flag_range    = 0;
      flag_sat      = 0;
      flag_over     = 0;
      flag_comp_sat = 0;
      flag_pri_late = 0;
      history_lost  = 0;
    endfunction

    // line samples after every firing, with the trailer flags, of member 0 for a Doppler line
    function void line_samples(tb_line line, ref longint out[], input bit keep_acq);
      clear_flags();
      member_samples(line, 0, out, keep_acq);
    endfunction

    // line samples of one member, its flags added to those of the line
    function void member_samples(tb_line line, int member, ref longint out[], input bit keep_acq);
      tb_config cfg = line.cfg;
      longint buffer[];
      int last = -1;
      int shift = cfg.sta ? cfg.sta_shift : 0;
      buffer = new[cfg.samples];
      foreach (buffer[k]) buffer[k] = 0;
      foreach (line.firings[j]) if (line.firings[j].member == member) last = j;
      foreach (line.firings[j]) begin
        tb_firing firing = line.firings[j];
        longint beam[];
        if (firing.member != member) continue;
        beamform(line, firing, beam, keep_acq && j == last);
        if (firing.coded) begin
          longint compressed[];
          compress(cfg, firing, beam, compressed);
          beam = compressed;
        end
        for (int k = 0; k < firing.end_sample; k++) begin
          longint value = 4 * beam[k];

          // an STA firing adds its beam under the transmitting ring's weight
          if (firing.sta) begin
            int t = firing.tx_ring;
            longint weight = ramp_weight(k, cfg.join_depth[t], cfg.ramp_len[t]);
            longint part = (value * weight + (1 << 14)) >>> 15;
            buffer[k] = firing.member_first ? part : buffer[k] + part;
          end else if (firing.shot_b) begin
            longint weight = firing.first_zone ? WEIGHT_ONE : ramp_weight(
                k, cfg.start_depth[firing.zone], cfg.blend_len[firing.zone]
            );
            buffer[k] = buffer[k] + ((value * weight + (1 << 14)) >>> 15);
          end else if (firing.member_first || k >= firing.prev_end) buffer[k] = value;
          else begin
            longint weight = ramp_weight(
                k, cfg.start_depth[firing.zone], cfg.blend_len[firing.zone]
            );
            buffer[k] = buffer[k] + (((value - buffer[k]) * weight + (1 << 14)) >>> 15);
          end
        end
      end
      out = new[cfg.samples];
      foreach (out[k]) begin
        out[k] = (buffer[k] + (longint'(1) << (BLEND_FRAC - 1 + shift))) >>> (BLEND_FRAC + shift);
        if (is_sat(out[k], BEAM_W)) flag_sat = 1;
        out[k] = sat(out[k], BEAM_W);
      end
      beam_out = out;
    endfunction

    // ---------------------------------------------------------------------------
    // Doppler ensemble
    // ---------------------------------------------------------------------------
    // every member demodulated on its own, then the autocorrelation words
    function void doppler_line(tb_line line, ref longint words[], input bit keep_acq);
      int members = line.cfg.members();
      clear_flags();
      member_iq = new[members];
      for (int m = 0; m < members; m++) begin
        longint samples[], pairs[];
        member_samples(line, m, samples, keep_acq && m == members - 1);
        demodulate(line.cfg, samples, pairs);
        member_iq[m] = pairs;
      end
      doppler_words(line.cfg, member_iq, words);
      flag_pri_late = line.pri_late;
    endfunction

    // payload words from the IQ pairs of each member, I and Q interleaved as in an IQ record
    function void doppler_words(tb_config cfg, longint pairs[][], ref longint words[]);
      int members = cfg.members();
      int wall = cfg.wall;
      int cells = cfg.cells();
      int gate = cfg.gate_cells();
      int outputs = cells / gate;
      dop_overflow = 0;
      cell_r0 = new[cells];
      cell_re = new[cells];
      cell_im = new[cells];
      for (int c = 0; c < cells; c++) begin
        longint y_i[], y_q[];
        y_i = new[members];
        y_q = new[members];
        cell_r0[c] = 0;
        cell_re[c] = 0;
        cell_im[c] = 0;

        // wall filter, members K to M - 1
        for (int m = wall; m < members; m++) begin
          longint acc_i = 0;
          longint acc_q = 0;
          for (int j = 0; j <= wall; j++) begin
            acc_i += longint'(cfg.wall_tap[j]) * pairs[m-j][2*c];
            acc_q += longint'(cfg.wall_tap[j]) * pairs[m-j][2*c+1];
          end
          y_i[m] = (acc_i + (longint'(1) << (WALL_SHIFT - 1))) >>> WALL_SHIFT;
          y_q[m] = (acc_q + (longint'(1) << (WALL_SHIFT - 1))) >>> WALL_SHIFT;
          if (is_sat(y_i[m], WALL_Y_W) || is_sat(y_q[m], WALL_Y_W)) dop_overflow = 1;
        end

        // lag 0 and lag 1
        for (int m = wall; m < members; m++) begin
          cell_r0[c] += y_i[m] * y_i[m] + y_q[m] * y_q[m];
          if (m > wall) begin
            cell_re[c] += y_i[m] * y_i[m-1] + y_q[m] * y_q[m-1];
            cell_im[c] += y_q[m] * y_i[m-1] - y_i[m] * y_q[m-1];
          end
        end
      end

      // range gate and block floating point
      out_r0  = new[outputs];
      out_re  = new[outputs];
      out_im  = new[outputs];
      out_exp = new[outputs];
      words   = new[DOP_WORDS * outputs];
      for (int q = 0; q < outputs; q++) begin
        int e;
        out_r0[q] = 0;
        out_re[q] = 0;
        out_im[q] = 0;
        for (int c = q * gate; c < (q + 1) * gate; c++) begin
          out_r0[q] += cell_r0[c];
          out_re[q] += cell_re[c];
          out_im[q] += cell_im[c];
        end
        e = dop_exponent(out_r0[q]);
        out_exp[q] = e;
        words[DOP_WORDS*q]   = e;
        words[DOP_WORDS*q+1] = dop_round(out_r0[q], e);
        words[DOP_WORDS*q+2] = dop_round(out_re[q], e);
        words[DOP_WORDS*q+3] = dop_round(out_im[q], e);
        for (int i = 0; i < DOP_WORDS; i++)
          if (is_sat(words[DOP_WORDS*q+i], PAYLOAD_W)) dop_overflow = 1;
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Compound line
    // ---------------------------------------------------------------------------
    // every look demodulated on its own, then the rotated sum and the phase words
    function void compound_line(tb_line line, ref longint words[], input bit keep_acq);
      int looks = line.cfg.members();
      clear_flags();
      member_iq = new[looks];
      for (int m = 0; m < looks; m++) begin
        longint samples[], pairs[];
        member_samples(line, m, samples, keep_acq && m == looks - 1);
        demodulate(line.cfg, samples, pairs);
        member_iq[m] = pairs;
      end
      compound_words(line.cfg, member_iq, words);
      if (flush_sat) flag_sat = 1;
      flag_pri_late = line.pri_late;
    endfunction

    // payload words from the IQ pairs of each look: out(c) pairs, then Theta 1 .. M - 1
    function void compound_words(tb_config cfg, longint pairs[][], ref longint words[]);
      int looks = cfg.members();
      int cells = cfg.cells();
      int shift = cfg.compound_shift;
      estimate_re  = new[looks];
      estimate_im  = new[looks];
      look_angle   = new[looks];
      applied      = new[looks];
      phasor_c     = new[looks];
      phasor_s     = new[looks];
      sum_i        = new[cells];
      sum_q        = new[cells];
      flush_sat    = 0;
      sum_overflow = 0;

      // estimates and applied phases, look 0 is the reference
      estimate_re[0] = 0;
      estimate_im[0] = 0;
      look_angle[0]  = 0;
      applied[0]     = 0;
      for (int m = 1; m < looks; m++) begin
        estimate_re[m] = 0;
        estimate_im[m] = 0;
        for (int c = cfg.window_start; c < cfg.window_end && c < cells; c++) begin
          longint i_now = pairs[m][2*c];
          longint q_now = pairs[m][2*c+1];
          longint i_before = pairs[m-1][2*c];
          longint q_before = pairs[m-1][2*c+1];
          estimate_re[m] += i_now * i_before + q_now * q_before;
          estimate_im[m] += q_now * i_before - i_now * q_before;
        end
        look_angle[m] = compound_angle(estimate_re[m], estimate_im[m]);
        applied[m]    = (applied[m-1] + look_angle[m]) & 16'hFFFF;
      end
      for (int m = 0; m < looks; m++) begin
        if (cfg.rotate_off) begin
          phasor_c[m] = COMPOUND_ONE;
          phasor_s[m] = 0;
        end else compound_phasor(applied[m], phasor_c[m], phasor_s[m]);
      end

      // rotated sum and the flush output
      words = new[2 * cells + looks - 1];
      for (int c = 0; c < cells; c++) begin
        longint half = longint'(1) << (shift + 1);
        longint out_i, out_q;
        sum_i[c] = 0;
        sum_q[c] = 0;
        for (int m = 0; m < looks; m++) begin
          longint i_rot, q_rot;
          compound_rotate(pairs[m][2*c], pairs[m][2*c+1], phasor_c[m], phasor_s[m], i_rot, q_rot);
          sum_i[c] += i_rot;
          sum_q[c] += q_rot;
        end
        if (is_sat(sum_i[c], COMPOUND_SUM_W) || is_sat(sum_q[c], COMPOUND_SUM_W)) sum_overflow = 1;
        out_i = (sum_i[c] + half) >>> (shift + ROT_FRAC);
        out_q = (sum_q[c] + half) >>> (shift + ROT_FRAC);
        if (is_sat(out_i, PAYLOAD_W) || is_sat(out_q, PAYLOAD_W)) flush_sat = 1;
        words[2*c]   = sat(out_i, PAYLOAD_W);
        words[2*c+1] = sat(out_q, PAYLOAD_W);
      end
      for (int m = 1; m < looks; m++) words[2*cells+m-1] = applied[m];
    endfunction

    // ---------------------------------------------------------------------------
    // B-mode line
    // ---------------------------------------------------------------------------
    // bytes of a B-mode record from the words of the same line without the
    // flag, one a pair, then two a phase word of a compound line, low byte first
    function void bmode_bytes(tb_config cfg, longint words[], ref int bytes[]);
      int cells = cfg.cells();
      int factor = cfg.factor();
      bytes = new[cfg.bytes()];
      bmode_words      = words;
      bmode_power      = new[cells];
      bmode_log        = new[cells];
      bmode_depth_gain = new[cells];
      bmode_clamp_low  = 0;
      bmode_clamp_high = 0;
      bmode_zero_power = 0;
      bmode_segments   = '0;
      for (int c = 0; c < cells; c++) begin
        longint i_value = words[2*c];
        longint q_value = words[2*c+1];
        int depth = c * factor;
        longint level = bmode_level(i_value, q_value, depth, cfg);
        bmode_power[c]      = i_value * i_value + q_value * q_value;
        bmode_log[c]        = bmode_lambda(bmode_power[c]);
        bmode_depth_gain[c] = bmode_gain(depth, cfg);
        bytes[c]            = bmode_byte(i_value, q_value, depth, cfg);
        if (bmode_power[c] == 0) bmode_zero_power = 1;
        else if (level < 0) bmode_clamp_low = 1;
        else if (level > BMODE_BYTE_MAX) bmode_clamp_high = 1;
        if ((depth & ((1 << GAIN_SEG_SHIFT) - 1)) != 0) bmode_segments[depth>>GAIN_SEG_SHIFT] = 1;
      end
      if (cfg.compound) begin
        for (int m = 1; m < cfg.ensemble; m++) begin
          longint theta = words[2*cells+m-1];
          bytes[cells+2*(m-1)]   = int'(theta & BMODE_BYTE_MAX);
          bytes[cells+2*(m-1)+1] = int'((theta >> BYTE_W) & BMODE_BYTE_MAX);
        end
      end
      bmode_out = bytes;
    endfunction

    function logic [AXIS_W-1:0] header0(tb_line line);
      logic [AXIS_W-1:0] beat = '0;
      beat[3:0]   = line.dropped ? REC_DROP : REC_LINE;
      beat[4]     = line.cfg.mode[0];
      beat[5]     = line.cfg.doppler;
      beat[6]     = line.cfg.sta;
      beat[7]     = line.cfg.compound;
      beat[11:8]  = line.cfg.zone_mask[3:0];
      beat[12]    = line.reverse;
      beat[13]    = line.cfg.bmode;
      beat[31:16] = line.dropped ? 16'd0 : 16'(line.cfg.payload_count());
      beat[63:32] = 32'(line.number);
      return beat;
    endfunction

    function logic [AXIS_W-1:0] header1(tb_line line);
      logic [AXIS_W-1:0] beat = '0;
      beat[31:0]  = 32'(sign_extend(line.position, POS_W));
      if (line.cfg.sta) beat[31:24] = 8'(line.cfg.sta_mask & line.cfg.ring_mask());
      if (line.cfg.compound) beat[31:24] = 8'(line.cfg.ensemble);
      beat[63:32] = 32'(line.timestamp);
      return beat;
    endfunction

    // every beat of the record, tlast on the final one
    function void expected_record(tb_line line, ref logic [AXIS_W-1:0] beats[$],
                                  input bit keep_acq = 0);
      longint out[];
      logic [AXIS_W-1:0] trailer = '0;
      beats.delete();
      beats.push_back(header0(line));
      beats.push_back(header1(line));
      if (line.dropped) begin
        forget_line(line);
        return;
      end
      if (line.cfg.doppler) doppler_line(line, out, keep_acq);
      else if (line.cfg.compound) compound_line(line, out, keep_acq);
      else begin
        line_samples(line, out, keep_acq);
        if (line.cfg.mode == MODE_IQ) begin
          longint samples[] = out;
          demodulate(line.cfg, samples, out);
        end
      end
      begin
        logic [AXIS_W-1:0] payload[] = new[line.cfg.payload_beats()];
        foreach (payload[b]) payload[b] = '0;
        if (line.cfg.bmode) begin
          int bytes[];
          bmode_bytes(line.cfg, out, bytes);
          foreach (bytes[i]) payload[i/BMODE_BEAT_BYTES][BYTE_W*(i%BMODE_BEAT_BYTES)+:BYTE_W] =
              BYTE_W'(bytes[i]);
        end else begin
          foreach (out[i]) begin
            logic [PAYLOAD_W-1:0] word = PAYLOAD_W'(out[i]);
            for (int bit_index = 0; bit_index < PAYLOAD_W; bit_index++) begin
              int position = PAYLOAD_W * i + bit_index;
              payload[position/AXIS_W][position%AXIS_W] = word[bit_index];
            end
          end
        end
        foreach (payload[b]) beats.push_back(payload[b]);
      end
      trailer[7:0]   = 8'(flag_over);
      trailer[8]     = flag_range;
      trailer[9]     = flag_sat;
      trailer[10]    = flag_pri_late;
      trailer[19:16] = 4'(line.cfg.coded_mask());
      trailer[23:20] = 4'(line.cfg.paired_mask());
      trailer[27:24] = 4'(line.cfg.inverted_mask());
      trailer[63:32] = 32'(line.number);
      beats.push_back(trailer);
      forget_line(line);
    endfunction

    // pulser code of ring r at absolute sample time t for one firing
    function int tx_code(tb_line line, tb_firing firing, int ring, longint t);
      tb_config cfg = line.cfg;
      int z = firing.zone;
      int p = cfg.pattern[z];
      longint i = t - spc * firing.t0_cycle - transmit_delay(cfg, firing, ring);
      int chip;
      int sample;
      if (firing.sta && ring != firing.tx_ring) return PULSE_OFF;
      if (firing.coded) begin
        if (i < 0 || i >= cfg.code_span(z)) return PULSE_OFF;
        chip = firing.code_b ? cfg.code_b[z][int'(i/cfg.chip_len[z])] :
            cfg.code_a[z][int'(i/cfg.chip_len[z])];
        i = i % cfg.chip_len[z];
        if (i >= cfg.played_length(p)) return PULSE_OFF;
        sample = cfg.code[p][int'(i)];
        if (sample == PULSE_RSVD || sample == PULSE_OFF || chip == 0) return PULSE_OFF;
        if (chip > 0) return sample;
        return (sample == PULSE_POS) ? PULSE_NEG : PULSE_POS;
      end
      if (i < 0 || i >= cfg.played_length(p)) return PULSE_OFF;
      sample = cfg.code[p][int'(i)];
      if (!firing.inverted || sample == PULSE_OFF || sample == PULSE_RSVD) return sample;
      return (sample == PULSE_POS) ? PULSE_NEG : PULSE_POS;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Record payload helpers
  // ---------------------------------------------------------------------------
  // signed payload words of a line record
  function automatic void payload_words(input logic [AXIS_W-1:0] beats[$], input int count,
                                        output longint words[]);
    words = new[count];
    for (int i = 0; i < count; i++) begin
      logic [PAYLOAD_W-1:0] word;
      for (int bit_index = 0; bit_index < PAYLOAD_W; bit_index++) begin
        int position = PAYLOAD_W * i + bit_index;
        int beat = RECORD_HDR + position / AXIS_W;
        word[bit_index] = (beat < beats.size()) ? beats[beat][position%AXIS_W] : 1'b0;
      end
      words[i] = sign_extend(longint'(word), PAYLOAD_W);
    end
  endfunction

  // bytes of a B-mode record
  function automatic void payload_bytes(input logic [AXIS_W-1:0] beats[$], input int count,
                                        output int bytes[]);
    bytes = new[count];
    for (int i = 0; i < count; i++) begin
      int beat = RECORD_HDR + i / BMODE_BEAT_BYTES;
      bytes[i] = (beat < beats.size()) ?
          int'(beats[beat][BYTE_W*(i%BMODE_BEAT_BYTES)+:BYTE_W]) : 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Encoder decoder and scan sequencer model
  // ---------------------------------------------------------------------------
  class tb_scan_model;
    // cycles an armed commit may take before it is ready, check and refill
    localparam int READY_BOUND = 1024 + 600 + 16;

    // cycles from an apply decision to the clear of STATUS.ARMED
    localparam int ARMED_CLEAR = 2;

    int          rings;
    int          spc;
    tb_ref_model model;
    tb_config    active;
    tb_config    pending;
    bit          commit_armed;
    longint      commit_cycle;
    bit          scan_written;
    int          commit_applied;
    longint      applied_decision;

    // immediate controls
    bit          enabled;
    int          filter;
    int          reverse_distance;
    bit          index_preset;
    longint      preset_value;

    // synchronizer and filter
    bit          run_level        [           3];
    longint      run_start        [           3];
    int          run_length       [           3];
    bit          accepted         [           3];
    longint      event_cycle      [           $];
    int          event_chan       [           $];
    bit          event_level      [           $];
    bit          decoder_a;
    bit          decoder_b;
    bit          decoder_index;

    // sequencer state
    longint      count;
    longint      index_position;
    bit          reverse;
    longint      extreme;
    bit          armed;
    bit          frame_ended;
    bit          candidate_seen   [SCAN_ENTRIES];
    longint      reset_cycle;
    int          line_number;
    tb_line      last_fired;
    tb_line      fired            [           $];
    int          count_fired;
    int          count_refused;
    int          count_illegal;
    int          steps;

    // FIFO room kept up to date by the scoreboard
    longint      fifo_room;

    function new(int rings_in, int spc_in, tb_ref_model model_in);
      rings = rings_in;
      spc   = spc_in;
      model = model_in;
      reset(0);
    endfunction

    function void reset(longint cycle);
      active           = new();
      pending          = null;
      commit_armed     = 0;
      scan_written     = 0;
      commit_applied   = 0;
      applied_decision = -longint'(ARMED_CLEAR) - 1;
      enabled          = 0;
      filter           = 0;
      reverse_distance = 1;
      index_preset     = 0;
      preset_value     = 0;
      for (int c = 0; c < 3; c++) begin
        run_level[c]  = 0;
        run_start[c]  = cycle + 1;
        run_length[c] = 0;
        accepted[c]   = 0;
      end
      event_cycle.delete();
      event_chan.delete();
      event_level.delete();
      decoder_a      = 0;
      decoder_b      = 0;
      decoder_index  = 0;
      count          = 0;
      index_position = 0;
      reverse        = 0;
      extreme        = 0;
      armed          = 0;
      frame_ended    = 1;
      foreach (candidate_seen[i]) candidate_seen[i] = 0;
      reset_cycle   = cycle;
      line_number   = 0;
      last_fired    = null;
      count_fired   = 0;
      count_refused = 0;
      count_illegal = 0;
      steps         = 0;
      fifo_room     = FIFO_BEATS;
      if (model != null && model.history != null) model.history.forget_all();
    endfunction

    function bit in_flight(longint cycle);
      return last_fired != null && cycle <= last_fired.done_cycle;
    endfunction

    // A CMD.COMMIT that takes effect before STATUS.ARMED clears still finds
    // the applied commit armed, so it is dropped. `cycle` is the first cycle
    // after the write took effect.
    function void arm_commit(tb_config shadow, longint cycle, bit scan_dirty);
      if (commit_armed || cycle <= applied_decision + ARMED_CLEAR) return;
      pending      = shadow.copy();
      commit_armed = 1;
      commit_cycle = cycle;
      scan_written = scan_written | scan_dirty;
    endfunction

    function bit commit_ready(longint cycle);
      return commit_armed && cycle >= commit_cycle + READY_BOUND;
    endfunction

    // The register file refuses an invalid set when its check ends, whatever
    // the line and the frame. A valid set waits for the sequencer.
    function void try_commit(longint cycle);
      if (!commit_ready(cycle)) return;
      if (pending.causes(rings) == 0) begin
        if (in_flight(cycle) || (enabled && !frame_ended)) return;
        active = pending;
        commit_applied++;
        applied_decision = cycle;
        if (scan_written) armed = 0;
        scan_written = 0;
      end
      commit_armed = 0;
      pending      = null;
    endfunction

    // the block reported the commit done while scanning was disabled
    function void apply_now(longint cycle);
      commit_cycle = -longint'(READY_BOUND);
      if (last_fired != null && last_fired.done_cycle >= cycle) last_fired.done_cycle = cycle - 1;
      try_commit(cycle);
    endfunction

    function void load_count(longint value);
      count   = sign_extend(value, POS_W);
      extreme = count;
      armed   = 0;
    endfunction

    function void set_enabled(bit value);
      if (value && !enabled) armed = 0;
      if (!value) armed = 0;
      enabled = value;
    endfunction

    function int entries_at_or_below(longint value);
      int result = 0;
      for (int i = 0; i < active.scan_count; i++) if (active.scan[i] <= value) result++;
      return result;
    endfunction

    function void check_arm();
      int n = active.scan_count;
      if (armed || !enabled || n == 0) return;
      if (count < active.scan[0] || count >= active.scan[n-1]) armed = 1;
    endfunction

    // one clock, called with the pin levels sampled by rising edge `cycle`
    function void tick(longint cycle, bit pin_a, bit pin_b, bit pin_index);
      bit pins[3];
      bit new_a, new_b, new_index;
      bit changed = 0;
      pins[0] = pin_a;
      pins[1] = pin_b;
      pins[2] = pin_index;

      // glitch filter, delivery padded to a fixed latency
      for (int c = 0; c < 3; c++) begin
        if (pins[c] != run_level[c] || run_length[c] == 0) begin
          if (pins[c] != run_level[c]) begin
            run_level[c]  = pins[c];
            run_start[c]  = cycle;
            run_length[c] = 0;
          end
        end
        run_length[c]++;
        if (run_length[c] == filter + 1 && run_level[c] != accepted[c]) begin
          accepted[c] = run_level[c];
          event_cycle.push_back(run_start[c] + TX_TO_DECODE);
          event_chan.push_back(c);
          event_level.push_back(run_level[c]);
        end
      end

      // decoder inputs of this cycle
      new_a     = decoder_a;
      new_b     = decoder_b;
      new_index = decoder_index;
      for (int i = event_cycle.size() - 1; i >= 0; i--) begin
        if (event_cycle[i] == cycle) begin
          case (event_chan[i])
            0: new_a = event_level[i];
            1: new_b = event_level[i];
            default: new_index = event_level[i];
          endcase
          event_cycle.delete(i);
          event_chan.delete(i);
          event_level.delete(i);
        end
      end

      // the decoder takes the levels as they are while it settles after reset
      if (cycle - reset_cycle <= DECODER_SETTLE) begin
        decoder_a     = new_a;
        decoder_b     = new_b;
        decoder_index = new_index;
        try_commit(cycle);
        check_arm();
        return;
      end

      if (new_index && !decoder_index) begin
        index_position = count;
        if (index_preset) load_count(preset_value);
      end
      decoder_index = new_index;

      if (new_a != decoder_a && new_b != decoder_b) begin
        count_illegal++;
      end else if (new_a != decoder_a || new_b != decoder_b) begin
        int state_before = gray_index(decoder_a, decoder_b);
        int state_after = gray_index(new_a, new_b);
        int delta = ((state_after - state_before + 4) % 4 == 1) ? 1 : -1;
        step(cycle, delta);
        changed = 1;
      end
      decoder_a = new_a;
      decoder_b = new_b;

      if (!changed) begin
        try_commit(cycle);
        check_arm();
      end
    endfunction

    function int gray_index(bit a, bit b);
      case ({
        a, b
      })
        2'b00:   return 0;
        2'b10:   return 1;
        2'b11:   return 2;
        default: return 3;
      endcase
    endfunction

    // one count step: direction, commit, crossing, frame end
    function void step(longint cycle, int delta);
      longint count_before = count;
      int distance = (reverse_distance == 0) ? 1 : reverse_distance;
      int n = active.scan_count;
      int entry = -1;
      bit armed_before;

      // The decoder sees the step in `cycle`, and the block decides it three
      // cycles later with the line state of that cycle.
      longint decision = cycle + STEP_DECISION - TX_TO_DECODE;
      count = sign_extend(count + delta, POS_W);
      steps++;

      // direction
      if (!reverse) begin
        if (count > extreme) extreme = count;
        else if (count <= extreme - distance) begin
          reverse = 1;
          extreme = count;
          end_frame();
        end
      end else begin
        if (count < extreme) extreme = count;
        else if (count >= extreme + distance) begin
          reverse = 0;
          extreme = count;
          end_frame();
        end
      end

      // commit, then the crossing with the set now active
      try_commit(decision);
      n = active.scan_count;
      armed_before = armed;
      check_arm();
      for (int i = 0; i < n; i++) begin
        if (delta > 0 && count == active.scan[i]) entry = i;
        if (delta < 0 && count_before == active.scan[i]) entry = i;
      end
      if (entry < 0) return;
      if (enabled && armed_before && ((delta < 0) == reverse) &&
          (delta > 0 || active.bidirectional) && !candidate_seen[entry]) begin
        candidate_seen[entry] = 1;
        if (in_flight(
                decision
            ) || fifo_room < RECORD_HDR ||
                (last_fired != null && cycle - last_fired.decode_cycle < active.min_period)) begin
          count_refused++;
        end else begin
          fire(cycle, entry, delta < 0);
        end
      end

      // last entry in the direction of travel
      if ((!reverse && delta > 0 && entry == n - 1) || (reverse && delta < 0 && entry == 0))
        frame_ended = 1;
    endfunction

    function void end_frame();
      frame_ended = 1;
      foreach (candidate_seen[i]) candidate_seen[i] = 0;
    endfunction

    function void fire(longint cycle, int entry, bit is_reverse);
      tb_line line = new();
      line.number = line_number++;
      line.position = active.scan[entry];
      line.reverse = is_reverse;
      line.decode_cycle = cycle;
      line.cfg = active;
      line.timestamp    = (cycle + TX_LATENCY - TX_TO_DECODE - FIRE_TO_T0 - reset_cycle) &
          64'hFFFF_FFFF;
      model.schedule(line, cycle + TX_LATENCY - TX_TO_DECODE);
      model.keep_line(line);
      last_fired  = line;
      frame_ended = 0;
      count_fired++;
      fired.push_back(line);
    endfunction
  endclass

endpackage

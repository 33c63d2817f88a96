// =============================================================================
// tb_cover.sv : configuration coverage seen at the block's ports
// =============================================================================

module tb_cover
  import alb_pkg::*;
  import alb_reg_pkg::*;
  import alb_tb_pkg::*;
#(
    parameter int NUM_RINGS = MAX_RINGS
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [  APB_ADDR_W-1:0] paddr_i,
    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic [  APB_DATA_W-1:0] pwdata_i,
    input logic [APB_DATA_W/8-1:0] pstrb_i,
    input logic                    pready_i,
    input logic                    pslverr_i,
    input logic [      AXIS_W-1:0] tdata_i,
    input logic                    tvalid_i,
    input logic                    tready_i,
    input logic                    tlast_i
);

  // ---------------------------------------------------------------------------
  // Classes
  // ---------------------------------------------------------------------------
  localparam longint LONG_STALL = 200;
  localparam int SHORT_MAX = 256;
  localparam int HISTORY = 8;

  localparam int FORMAT_RF = 0;
  localparam int FORMAT_IQ2 = 1;
  localparam int FORMAT_IQ4 = 2;
  localparam int FORMAT_IQ8 = 3;

  localparam int READY_ALWAYS = 0;
  localparam int READY_HIGH = 1;
  localparam int READY_LOW = 2;
  localparam int READY_STALL = 3;

  localparam int LENGTH_SHORT = 0;
  localparam int LENGTH_MID = 1;
  localparam int LENGTH_FULL = 2;

  localparam int PAIR_NONE = 0;
  localparam int PAIR_FIRST = 1;
  localparam int PAIR_LATER = 2;

  int zones;
  int format;
  int length_class;
  int record_type;
  int direction;
  int ready_level;

  // ---------------------------------------------------------------------------
  // Covergroups
  // ---------------------------------------------------------------------------
  // Every bin is listed and the cross is plain, because Verilator's automatic
  // bins ignore enum values and it ignores binsof.
  covergroup cg_line;
    cp_zones: coverpoint zones {bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};}
    cp_format: coverpoint format {
      bins rf = {FORMAT_RF};
      bins iq_decim_2 = {FORMAT_IQ2};
      bins iq_decim_4 = {FORMAT_IQ4};
      bins iq_decim_8 = {FORMAT_IQ8};
    }
    cr_zones_format: cross cp_zones, cp_format;
    cp_length: coverpoint length_class {
      bins short_line = {LENGTH_SHORT};
      bins mid_line = {LENGTH_MID};
      bins full_line = {LENGTH_FULL};
    }
  endgroup

  covergroup cg_record;
    cp_type: coverpoint record_type {bins line = {REC_LINE}; bins drop = {REC_DROP};}
    cp_direction: coverpoint direction {bins forward = {0}; bins reverse = {1};}
    cp_ready: coverpoint ready_level {
      bins always_ready = {READY_ALWAYS};
      bins random_high = {READY_HIGH};
      bins random_low = {READY_LOW};
      bins long_stall = {READY_STALL};
    }
  endgroup

  // one sample for every coded zone of a checked line
  int chip_count;
  int chip_length;
  int pair_place;

  covergroup cg_code;
    cp_chips: coverpoint chip_count {
      bins one = {1};
      bins two_to_seven = {[2 : 7]};
      bins eight_to_twelve = {[8 : 12]};
      bins thirteen_to_sixteen = {[13 : 16]};
    }
    cp_chip_len: coverpoint chip_length {bins one = {1}; bins sixteen = {16};}
    cp_pair: coverpoint pair_place {bins first_zone = {PAIR_FIRST}; bins later_zone = {PAIR_LATER};}
  endgroup

  // one sample for every checked record of a line with a coded zone
  bit pair_dropped;
  bit comp_saturated;
  bit coded_last;

  covergroup cg_coded_line;
    cp_pair_drop: coverpoint pair_dropped {bins shot_b_drop = {1};}
    cp_comp_sat: coverpoint comp_saturated {bins saturated = {1};}
    cp_coded_last: coverpoint coded_last {bins coded_last_zone = {1};}
  endgroup

  // one sample for every checked record
  bit invert_first;
  bit invert_later;
  bit invert_last;
  bit invert_by_pair;
  bit invert_reserved;
  bit eight_firings;
  bit invert_dropped;

  covergroup cg_invert_line;
    cp_invert_first: coverpoint invert_first {bins first_zone = {1};}
    cp_invert_later: coverpoint invert_later {bins later_zone = {1};}
    cp_invert_last: coverpoint invert_last {bins last_zone = {1};}
    cp_invert_by_pair: coverpoint invert_by_pair {bins next_to_pair = {1};}
    cp_invert_reserved: coverpoint invert_reserved {bins reserved_code = {1};}
    cp_eight_firings: coverpoint eight_firings {bins eight = {1};}
    cp_invert_drop: coverpoint invert_dropped {bins inverted_drop = {1};}
  endgroup

  // one sample for every checked record of a Doppler line
  int ensemble_size;
  int wall_order;
  int gate_size;
  int doppler_factor;
  bit member_late;
  bit doppler_dropped;

  covergroup cg_doppler_line;
    cp_members: coverpoint ensemble_size {
      bins two = {2};
      bins three_to_eight = {[3 : 8]};
      bins nine_to_fifteen = {[9 : 15]};
      bins sixteen = {16};
    }
    cp_wall: coverpoint wall_order {
      bins none = {0};
      bins one = {1};
      bins two = {2};
      bins three = {3};
    }
    cp_gate: coverpoint gate_size {
      bins one = {1};
      bins two = {2};
      bins four = {4};
      bins eight = {8};
    }
    cp_decim: coverpoint doppler_factor {bins four = {4}; bins eight = {8};}
    cp_late: coverpoint member_late {bins late_member = {1};}
    cp_drop: coverpoint doppler_dropped {bins doppler_drop = {1};}
  endgroup

  // one sample for every STA record, line or drop
  int mask_size;
  int first_ring;
  int last_ring;
  int output_shift;
  bit sta_iq;
  bit sta_saturated;
  bit sta_range;
  bit sta_dropped;

  // The array bins follow the build, so the small build has no bins for
  // rings 5 to 7 and no mask sizes above five.
  covergroup cg_sta_line;
    cp_mask_size: coverpoint mask_size {bins size[] = {[1 : NUM_RINGS]};}
    cp_first_ring: coverpoint first_ring {bins ring[] = {[0 : NUM_RINGS - 1]};}
    cp_last_ring: coverpoint last_ring {bins ring[] = {[0 : NUM_RINGS - 1]};}
    cp_shift: coverpoint output_shift {bins h[] = {[0 : 3]};}
    cp_mode: coverpoint sta_iq {bins rf = {0}; bins iq = {1};}
    cp_saturation: coverpoint sta_saturated {bins saturated = {1};}
    cp_delay_range: coverpoint sta_range {bins out_of_window = {1};}
    cp_drop: coverpoint sta_dropped {bins sta_drop = {1};}
  endgroup

  // one sample for every compound record, line or drop
  localparam int WINDOW_INTERIOR = 0;
  localparam int WINDOW_FROM_FIRST = 1;
  localparam int WINDOW_TO_LAST = 2;
  localparam int WINDOW_WHOLE = 3;
  localparam int WINDOW_ONE_CELL = 4;

  int compound_looks;
  int compound_shift;
  int window_kind;
  bit look_late;
  bit rotation_off;
  bit flush_saturated;
  bit compound_dropped;

  covergroup cg_compound_line;
    cp_looks: coverpoint compound_looks {
      bins two = {2};
      bins three_to_eight = {[3 : 8]};
      bins nine_to_fifteen = {[9 : 15]};
      bins sixteen = {16};
    }
    cp_shift: coverpoint compound_shift {bins h[] = {[0 : 5]};}
    cp_window: coverpoint window_kind {
      bins interior = {WINDOW_INTERIOR};
      bins from_first = {WINDOW_FROM_FIRST};
      bins to_last = {WINDOW_TO_LAST};
      bins whole = {WINDOW_WHOLE};
      bins one_cell = {WINDOW_ONE_CELL};
    }
    cp_late: coverpoint look_late {bins late_look = {1};}
    cp_rotate_off: coverpoint rotation_off {bins off = {1};}
    cp_saturation: coverpoint flush_saturated {bins saturated = {1};}
    cp_drop: coverpoint compound_dropped {bins compound_drop = {1};}
  endgroup

  // one sample for every B-mode record, line or drop
  localparam int BMODE_PLAIN = 0;
  localparam int BMODE_COMPOUND = 1;
  localparam int BMODE_STA = 2;

  // The large build has two detector lanes, the small build one
  localparam int BMODE_LANES = (NUM_RINGS == MAX_RINGS) ? 2 : 1;

  int bmode_factor;
  int bmode_lanes;
  int bmode_kind;
  int bmode_zones;
  bit bmode_coded;
  bit bmode_inverted;
  bit bmode_dropped;

  covergroup cg_bmode_line;
    cp_decim: coverpoint bmode_factor {bins two = {2}; bins four = {4}; bins eight = {8};}
    cp_lanes: coverpoint bmode_lanes {bins lanes[] = {[1 : BMODE_LANES]};}
    cp_kind: coverpoint bmode_kind {
      bins plain = {BMODE_PLAIN};
      bins compound = {BMODE_COMPOUND};
      bins sta = {BMODE_STA};
    }
    cp_zones: coverpoint bmode_zones {bins one = {1}; bins several = {[2 : 4]};}
    cp_coded: coverpoint bmode_coded {bins coded = {1};}
    cp_inverted: coverpoint bmode_inverted {bins inverted = {1};}
    cp_drop: coverpoint bmode_dropped {bins bmode_drop = {1};}
  endgroup

  // one sample for every checked B-mode line record
  int bmode_slope;
  int bmode_floor;
  bit byte_low;
  bit byte_high;
  bit power_zero;

  covergroup cg_bmode_bytes;
    cp_slope: coverpoint bmode_slope {
      bins zero = {0};
      bins mid = {[1 : 4094]};
      bins largest = {4095};
    }
    cp_floor: coverpoint bmode_floor {
      bins zero = {0};
      bins mid = {[1 : 65534]};
      bins largest = {65535};
    }
    cp_clamp_low: coverpoint byte_low {bins clamped = {1};}
    cp_clamp_high: coverpoint byte_high {bins clamped = {1};}
    cp_zero_power: coverpoint power_zero {bins zero = {1};}
  endgroup

  // one sample for every gain segment of a checked B-mode line in which a
  // pair gives g_(j+1) a non-zero weight, so segment 31 is the use of g_32
  int gain_segment;

  covergroup cg_bmode_gain;
    cp_segment: coverpoint gain_segment {bins segment[] = {[0 : GAIN_POINTS - 2]};}
  endgroup

  cg_line         line_cover;
  cg_record       record_cover;
  cg_code         code_cover;
  cg_coded_line   coded_line_cover;
  cg_invert_line  invert_line_cover;
  cg_doppler_line doppler_line_cover;
  cg_sta_line     sta_line_cover;
  cg_compound_line compound_line_cover;
  cg_bmode_line   bmode_line_cover;
  cg_bmode_bytes  bmode_bytes_cover;
  cg_bmode_gain   bmode_gain_cover;

  initial begin
    line_cover         = new();
    record_cover       = new();
    code_cover         = new();
    coded_line_cover   = new();
    invert_line_cover  = new();
    doppler_line_cover = new();
    sta_line_cover     = new();
    compound_line_cover = new();
    bmode_line_cover    = new();
    bmode_bytes_cover   = new();
    bmode_gain_cover    = new();
  end

  // ---------------------------------------------------------------------------
  // Code sets of checked lines
  // ---------------------------------------------------------------------------
  // The scoreboard calls this with the model's view of each record, because a
  // drop record carries no zone masks and no register shows the compressor.
  function automatic void code_record(tb_line line, bit compressor_saturated,
                                     bit flush_saturation = 0);
    tb_config cfg = line.cfg;
    int first = -1;
    int last = -1;
    invert_record(line);
    doppler_record(line);
    compound_record(line, flush_saturation);
    sta_config(line);
    if (cfg.coded_mask() == 0) return;
    for (int z = 0; z < ZONES; z++) begin
      if (!cfg.zone_mask[z]) continue;
      if (first < 0) first = z;
      last = z;
    end
    if (!line.dropped) begin
      for (int z = 0; z < ZONES; z++) begin
        if (!cfg.zone_mask[z] || !cfg.coded[z]) continue;
        chip_count  = cfg.chips[z];
        chip_length = cfg.chip_len[z];
        pair_place  = !cfg.fires_pair(z) ? PAIR_NONE : (z == first) ? PAIR_FIRST : PAIR_LATER;
        code_cover.sample();
      end
    end
    pair_dropped   = line.dropped && cfg.fires_pair(last);
    comp_saturated = !line.dropped && compressor_saturated;
    coded_last     = cfg.coded[last];
    coded_line_cover.sample();
  endfunction

  // A later zone is neither the first nor the last fired zone. The firing
  // count is the model's, because no record shows it.
  function automatic void invert_record(tb_line line);
    tb_config cfg = line.cfg;
    int zones[$];
    for (int z = 0; z < ZONES; z++) if (cfg.zone_mask[z]) zones.push_back(z);
    invert_first    = 0;
    invert_later    = 0;
    invert_last     = 0;
    invert_by_pair  = 0;
    invert_reserved = 0;
    foreach (zones[j]) begin
      int z = zones[j];
      if (!cfg.inverted[z] || line.dropped) continue;
      if (j == 0) invert_first = 1;
      if (j == zones.size() - 1) invert_last = 1;
      if (j > 0 && j < zones.size() - 1) invert_later = 1;
      if (j > 0 && cfg.fires_pair(zones[j-1])) invert_by_pair = 1;
      if (j < zones.size() - 1 && cfg.fires_pair(zones[j+1])) invert_by_pair = 1;
      for (int i = 0; i < cfg.played_length(cfg.pattern[z]); i++)
      if (cfg.code[cfg.pattern[z]][i] == PULSE_RSVD) invert_reserved = 1;
    end
    eight_firings  = !line.dropped && line.firings.size() == 8;
    invert_dropped = line.dropped && cfg.inverted_mask() != 0;
    invert_line_cover.sample();
  endfunction

  // The shape comes from the model's copy of the active set, because a record
  // shows neither M, K nor D, and a drop record no trailer.
  function automatic void doppler_record(tb_line line);
    tb_config cfg = line.cfg;
    if (!cfg.doppler) return;
    ensemble_size   = cfg.ensemble;
    wall_order      = cfg.wall;
    gate_size       = 1 << cfg.gate;
    doppler_factor  = 2 << cfg.decim;
    member_late     = line.pri_late;
    doppler_dropped = line.dropped;
    doppler_line_cover.sample();
  endfunction

  // M, h, the window and ROTATE_OFF come from the model's copy of the active
  // set, because a drop record carries none of them. A window of one cell
  // counts as such even at either end of the line.
  function automatic void compound_record(tb_line line, bit saturated);
    tb_config cfg = line.cfg;
    int cells;
    if (!cfg.compound) return;
    cells = cfg.cells();
    compound_looks = cfg.ensemble;
    compound_shift = cfg.compound_shift;
    if (cfg.window_end - cfg.window_start == 1) window_kind = WINDOW_ONE_CELL;
    else if (cfg.window_start == 0 && cfg.window_end == cells) window_kind = WINDOW_WHOLE;
    else if (cfg.window_start == 0) window_kind = WINDOW_FROM_FIRST;
    else if (cfg.window_end == cells) window_kind = WINDOW_TO_LAST;
    else window_kind = WINDOW_INTERIOR;
    look_late        = line.pri_late;
    rotation_off     = cfg.rotate_off;
    flush_saturated  = !line.dropped && saturated;
    compound_dropped = line.dropped;
    compound_line_cover.sample();
  endfunction

  // The shape comes from the model's copy of the active set, and the clamps,
  // zero powers and gain segments from its last record, because a byte shows
  // none of them.
  function automatic void bmode_record(tb_line line, tb_ref_model model);
    tb_config cfg = line.cfg;
    if (!cfg.bmode) return;
    bmode_factor   = cfg.factor();
    bmode_lanes    = (cfg.compound || model.spc < 2 * cfg.factor()) ? 1 : 2;
    bmode_kind     = cfg.compound ? BMODE_COMPOUND : cfg.sta ? BMODE_STA : BMODE_PLAIN;
    bmode_zones    = $countones(cfg.zone_mask & 4'hF);
    bmode_coded    = cfg.coded_mask() != 0;
    bmode_inverted = cfg.inverted_mask() != 0;
    bmode_dropped  = line.dropped;
    bmode_line_cover.sample();
    if (line.dropped) return;
    bmode_slope = int'(cfg.bmode_slope);
    bmode_floor = int'(cfg.bmode_floor);
    byte_low    = model.bmode_clamp_low;
    byte_high   = model.bmode_clamp_high;
    power_zero  = model.bmode_zero_power;
    bmode_bytes_cover.sample();
    for (int j = 0; j < GAIN_POINTS - 1; j++) begin
      if (!model.bmode_segments[j]) continue;
      gain_segment = j;
      bmode_gain_cover.sample();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // STA records
  // ---------------------------------------------------------------------------
  // The mask, mode and flags are read from the record and the output shift
  // from the model's active set, because no record carries h. The two halves
  // arrive from different processes in the same cycle, so they are joined by
  // line number and sampled when both are in.
  typedef struct {
    logic [MAX_RINGS-1:0] mask;
    bit                   iq;
    bit                   saturated;
    bit                   range;
    bit                   dropped;
  } sta_seen_t;

  sta_seen_t sta_stream[int];
  int        sta_shift_of[int];
  int        sta_records;

  initial sta_records = 0;

  function automatic void sta_config(tb_line line);
    if (!line.cfg.sta) return;
    sta_shift_of[line.number] = line.cfg.sta_shift;
    sta_sample(line.number);
  endfunction

  function automatic void sta_seen(logic [AXIS_W-1:0] head, logic [AXIS_W-1:0] place_beat,
                                   logic [AXIS_W-1:0] tail);
    sta_seen_t seen;
    int number = int'(head[63:32]);
    seen.mask      = place_beat[31:24];
    seen.iq        = head[4];
    seen.dropped   = head[3:0] == REC_DROP;
    seen.saturated = !seen.dropped && tail[9];
    seen.range     = !seen.dropped && tail[8];
    sta_stream[number] = seen;
    sta_sample(number);
  endfunction

  function automatic void sta_sample(int number);
    sta_seen_t seen;
    if (!sta_stream.exists(number) || !sta_shift_of.exists(number)) return;
    seen = sta_stream[number];
    mask_size  = $countones(seen.mask);
    first_ring = -1;
    last_ring  = -1;
    for (int r = 0; r < MAX_RINGS; r++) begin
      if (!seen.mask[r]) continue;
      if (first_ring < 0) first_ring = r;
      last_ring = r;
    end
    output_shift  = sta_shift_of[number];
    sta_iq        = seen.iq;
    sta_saturated = seen.saturated;
    sta_range     = seen.range;
    sta_dropped   = seen.dropped;
    sta_line_cover.sample();
    sta_records++;
    sta_stream.delete(number);
    sta_shift_of.delete(number);
  endfunction

  // ---------------------------------------------------------------------------
  // Committed line settings
  // ---------------------------------------------------------------------------
  // The header gives no decimation factor, so an IQ record is matched by word
  // count against the last two commits written before its line fired. The
  // newer may still be armed, so a record that both match with different
  // settings is left unsampled.
  typedef struct {
    longint cycle;
    int     samples;
    int     mode;
    int     decim;
  } line_set_t;

  logic      [APB_DATA_W-1:0] shadow_samples;
  logic      [APB_DATA_W-1:0] shadow_mode;
  line_set_t                  committed      [$];
  longint                     now;

  function automatic logic [APB_DATA_W-1:0] merge(logic [APB_DATA_W-1:0] old_value);
    logic [APB_DATA_W-1:0] value = old_value;
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      if (pstrb_i[b]) value[8*b+:8] = pwdata_i[8*b+:8];
    end
    return value;
  endfunction

  // now follows TIMESTAMP, which is 0 in the first cycle after reset
  always @(negedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      shadow_samples = '0;
      shadow_mode    = '0;
      now            = -1;
      committed.delete();
    end else begin
      now++;
    end
    if (rst_ni === 1'b1 && psel_i && penable_i && pready_i && pwrite_i && !pslverr_i) begin
      if (paddr_i == REG_LINE_SAMPLES) shadow_samples = merge(shadow_samples);
      if (paddr_i == REG_LINE_MODE) shadow_mode = merge(shadow_mode);
      if (paddr_i == REG_CMD && pstrb_i[0] && pwdata_i[CMD_COMMIT]) begin
        line_set_t entry;
        entry.cycle   = now;
        entry.samples = int'(shadow_samples[DEPTH_W-1:0]);
        entry.mode    = int'(shadow_mode[0]);
        entry.decim   = int'(shadow_mode[DECIM_LSB+:2]);
        committed.push_front(entry);
        if (committed.size() > HISTORY) void'(committed.pop_back());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  logic   [AXIS_W-1:0] header;
  logic   [AXIS_W-1:0] place;
  logic   [AXIS_W-1:0] trailer;
  int                  beat;
  bit                  in_record;
  longint              record_cycles;
  longint              ready_cycles;
  longint              low_run;
  longint              longest_low;
  int                  line_records;
  int                  drop_records;
  int                  doppler_records;
  int                  compound_records;
  int                  bmode_records;
  int                  unsampled;

  initial begin
    in_record       = 0;
    line_records    = 0;
    drop_records    = 0;
    doppler_records = 0;
    compound_records = 0;
    bmode_records   = 0;
    unsampled       = 0;
  end

  // A record cut by a reset is discarded, as a consumer must do
  always @(negedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      in_record = 0;
      sta_stream.delete();
      sta_shift_of.delete();
    end else begin
      if (!in_record && tvalid_i === 1'b1) begin
        in_record     = 1;
        beat          = 0;
        header        = tdata_i;
        record_cycles = 0;
        ready_cycles  = 0;
        low_run       = 0;
        longest_low   = 0;
      end
      if (in_record) begin
        record_cycles++;
        if (tready_i === 1'b1) begin
          ready_cycles++;
          low_run = 0;
        end else begin
          low_run++;
          if (low_run > longest_low) longest_low = low_run;
        end
        if (tvalid_i === 1'b1 && tready_i === 1'b1) begin
          if (beat == 1) place = tdata_i;
          beat++;
          if (tlast_i === 1'b1) begin
            in_record = 0;
            trailer   = tdata_i;
            record_done();
          end
        end
      end
    end
  end

  function automatic bit fits_words(line_set_t entry, int words);
    return entry.mode == int'(MODE_IQ) && entry.decim <= 2 && (entry.samples >> entry.decim) == words;
  endfunction

  function automatic void record_done();
    int        words = int'(header[31:16]);
    int        samples = -1;
    longint    fired = longint'(place[63:32]);
    line_set_t candidates                     [$];
    line_set_t matched                        [$];
    bit        same_length;

    record_type = int'(header[3:0]);
    direction   = int'(header[12]);
    zones       = $countones(header[8+:ZONES]);
    if (longest_low >= LONG_STALL) ready_level = READY_STALL;
    else if (ready_cycles == record_cycles) ready_level = READY_ALWAYS;
    else if (2 * ready_cycles >= record_cycles) ready_level = READY_HIGH;
    else ready_level = READY_LOW;
    record_cover.sample();
    if (header[6]) sta_seen(header, place, trailer);

    if (record_type != int'(REC_LINE)) begin
      drop_records++;
      return;
    end
    line_records++;

    // A Doppler record's word count is no IQ count, so cg_doppler_line covers it
    if (header[5]) begin
      doppler_records++;
      return;
    end

    // A compound record carries 2 C + M - 1 words, so cg_compound_line covers it
    if (header[7]) begin
      compound_records++;
      return;
    end

    // A B-mode record counts bytes, so cg_bmode_line covers it
    if (header[13]) begin
      bmode_records++;
      return;
    end

    // RF words are samples, IQ words are N >> decimation code
    if (header[4] == MODE_RF) begin
      format  = FORMAT_RF;
      samples = words;
    end else begin
      foreach (committed[i]) begin
        if (committed[i].cycle < fired && candidates.size() < 2) candidates.push_back(committed[i]);
      end
      foreach (candidates[i]) begin
        if (fits_words(candidates[i], words)) matched.push_back(candidates[i]);
      end
      if (matched.size() == 2) begin
        same_length = length_of(matched[0].samples) == length_of(matched[1].samples);
        if (matched[0].decim != matched[1].decim || !same_length) matched.delete();
      end
      if (matched.size() > 0) begin
        format  = FORMAT_IQ2 + matched[0].decim;
        samples = matched[0].samples;
      end
    end
    if (samples < 0) begin
      unsampled++;
      return;
    end

    length_class = length_of(samples);
    line_cover.sample();
  endfunction

  function automatic int length_of(int samples);
    if (samples == LINE_MAX) return LENGTH_FULL;
    if (samples <= SHORT_MAX) return LENGTH_SHORT;
    return LENGTH_MID;
  endfunction

  final begin
    $display(
        "tb_cover: %0d line records (%0d Doppler, %0d compound, %0d B-mode), %0d drop records, %0d IQ records not sampled, %0d STA records sampled",
        line_records, doppler_records, compound_records, bmode_records, drop_records, unsampled,
        sta_records);
  end

endmodule

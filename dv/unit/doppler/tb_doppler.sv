// =============================================================================
// tb_doppler.sv : Doppler processor unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_doppler
  import alb_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  // verilog_format: off
  localparam int     NUM_RINGS    = rings_of(BUILD);
  localparam int     SPC          = spc_of(BUILD);
  localparam int     GROUP        = (SPC < DOP_WORDS) ? SPC : DOP_WORDS;
  localparam int     PARTS        = DOP_WORDS / GROUP;
  localparam int     MAX_CYCLES   = 4_000_000;
  localparam int     RANDOM_LINES = 36;
  localparam int     SAMPLE_MAX   = (1 << (BEAM_W - 1)) - 1;
  localparam int     SAMPLE_MIN   = -(1 << (BEAM_W - 1));
  localparam int     TAP_MAX      = (1 << (WALL_COEF_W - 1)) - 1;
  localparam int     TAP_MIN      = -(1 << (WALL_COEF_W - 1));
  localparam int     TAP_ONE      = 1 << WALL_SHIFT;
  localparam longint WORD_LIMIT   = 64'sd1 <<< (PAYLOAD_W - 1);
  localparam longint Y_LIMIT      = 64'sd1 <<< (WALL_Y_W - 1);
  localparam longint Y_PEAK       = 64'sd1 <<< 20;
  localparam longint SQUARE_CAP   = longint'(SAMPLE_MAX);
  localparam int     MEMBER_BASE  = (BUILD == BUILD_LARGE) ? 101 : 172;
  localparam int     PAIR_LATENCY = 13;
  localparam int     MEMBER_SPACE = 100;
  localparam int     SETTLE       = 3;
  // verilog_format: on

  typedef enum int {
    DATA_RANDOM,
    DATA_SMALL,
    DATA_FLOW,
    DATA_STILL,
    DATA_EXTREME,
    DATA_LOWEST,
    DATA_SPARSE
  } data_e;

  typedef enum int {
    TAPS_RANDOM,
    TAPS_SMALL,
    TAPS_ZERO_SUM,
    TAPS_DIFFERENCE,
    TAPS_LOWEST,
    TAPS_UNIT
  } taps_e;

  typedef enum int {
    GAPS_NONE,
    GAPS_RANDOM,
    GAPS_TIMED
  } gaps_e;

  typedef enum int {
    EVENT_DOPPLER,
    EVENT_CELL,
    EVENT_PHASE
  } event_e;

  typedef struct {
    int     due;
    event_e kind;
    int     count;
    int     index;
    int     part;
    int     words[GROUP];
    bit     first;
    bit     last;
    bit     range;
    bit     sat;
  } event_t;

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================
  logic                                clk_i = 1'b0;
  logic                                rst_ni;
  line_cfg_t                           line_cfg_i;
  doppler_cfg_t                        doppler_cfg_i;
  compound_cfg_t                       compound_cfg_i;
  word_tag_t                           in_tag_i;
  logic signed   [SPC-1:0][BEAM_W-1:0] in_data_i;
  logic          [    2:0]             in_count_i;
  logic                                in_range_i;
  logic                                in_sat_i;
  word_tag_t                           out_tag_o;
  logic signed   [SPC-1:0][BEAM_W-1:0] out_data_o;
  logic          [    2:0]             out_count_o;
  logic                                out_range_o;
  logic                                out_sat_o;

  always #5 clk_i = ~clk_i;

  alb_doppler #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .line_cfg_i    (line_cfg_i),
      .doppler_cfg_i (doppler_cfg_i),
      .compound_cfg_i(compound_cfg_i),
      .in_tag_i      (in_tag_i),
      .in_data_i     (in_data_i),
      .in_count_i    (in_count_i),
      .in_range_i    (in_range_i),
      .in_sat_i      (in_sat_i),
      .out_tag_o     (out_tag_o),
      .out_data_o    (out_data_o),
      .out_count_o   (out_count_o),
      .out_range_o   (out_range_o),
      .out_sat_o     (out_sat_o)
  );

  // ===========================================================================
  // Random numbers
  // ===========================================================================
  int unsigned seed;
  longint      rng_state;

  // xorshift64, so both simulators see the same stimulus for one seed
  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % $unsigned(high - low + 1));
  endfunction

  function automatic int rnd_sample();
    return int'($signed(BEAM_W'(rnd())));
  endfunction

  // ===========================================================================
  // Line under test
  // ===========================================================================
  int    samples;
  int    factor;
  int    cells;
  int    members;
  int    gate_cells;
  int    wall;
  int    tap                                 [WALL_TAPS];
  int    pair_i                              [       ];
  int    pair_q                              [       ];
  int    pair_gap                            [       ];
  int    range_onset;
  int    sat_onset;
  int    expect_word                         [       ];

  string line_text = "before the first line";

  function automatic int pair_index(int member, int depth);
    return member * cells + depth;
  endfunction

  function automatic void set_line(int line_samples, int line_factor, int gate, int line_wall,
                                   int line_members);
    samples    = line_samples;
    factor     = line_factor;
    cells      = line_samples / line_factor;
    gate_cells = 1 << gate;
    wall       = line_wall;
    members    = line_members;
    pair_i     = new[members * cells];
    pair_q     = new[members * cells];
    pair_gap   = new[members * cells];
    foreach (pair_i[p]) begin
      pair_i[p]   = 0;
      pair_q[p]   = 0;
      pair_gap[p] = 0;
    end
    range_onset = members * cells;
    sat_onset   = members * cells;
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // Statistics of the modelled line
  longint model_peak_y;
  int     model_carry_cells;
  int     model_zero_cells;
  int     model_close_cells;
  int     model_top_exponent;
  bit     model_exponents    [64];

  function automatic longint round_shift(longint value, int shift);
    if (shift == 0) return value;
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic int exponent_of(longint power);
    int shift = 0;
    while (round_shift(power, shift) >= WORD_LIMIT) shift++;
    return shift;
  endfunction

  function automatic int leading_one(longint value);
    int position = -1;
    for (int b = 0; b < 63; b++) begin
      if (value[b]) position = b;
    end
    return position;
  endfunction

  function automatic longint abs_of(longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic void model_line();
    longint power     [] = new[cells];
    longint real_r1   [] = new[cells];
    longint imag_r1   [] = new[cells];
    bit     any_input;

    model_peak_y       = 0;
    model_carry_cells  = 0;
    model_zero_cells   = 0;
    model_close_cells  = 0;
    model_top_exponent = 0;
    foreach (model_exponents[e]) model_exponents[e] = 1'b0;

    // Wall filter and lag sums
    for (int c = 0; c < cells; c++) begin
      longint last_i = 0;
      longint last_q = 0;
      power[c]   = 0;
      real_r1[c] = 0;
      imag_r1[c] = 0;
      for (int m = wall; m < members; m++) begin
        longint acc_i = 0;
        longint acc_q = 0;
        longint y_i;
        longint y_q;
        for (int j = 0; j <= wall; j++) begin
          acc_i += longint'(tap[j]) * longint'(pair_i[pair_index(m-j, c)]);
          acc_q += longint'(tap[j]) * longint'(pair_q[pair_index(m-j, c)]);
        end
        y_i = (acc_i + (64'sd1 <<< (WALL_SHIFT - 1))) >>> WALL_SHIFT;
        y_q = (acc_q + (64'sd1 <<< (WALL_SHIFT - 1))) >>> WALL_SHIFT;
        check(y_i >= -Y_LIMIT && y_i < Y_LIMIT && y_q >= -Y_LIMIT && y_q < Y_LIMIT, $sformatf(
              "model: y of cell %0d member %0d (%0d, %0d) leaves %0d bits", c, m, y_i, y_q, WALL_Y_W
              ));
        if (abs_of(y_i) > model_peak_y) model_peak_y = abs_of(y_i);
        if (abs_of(y_q) > model_peak_y) model_peak_y = abs_of(y_q);
        power[c] += y_i * y_i + y_q * y_q;
        if (m > wall) begin
          real_r1[c] += y_i * last_i + y_q * last_q;
          imag_r1[c] += y_q * last_i - y_i * last_q;
        end
        last_i = y_i;
        last_q = y_q;
      end
    end

    // Range gate and block floating point
    expect_word = new[DOP_WORDS * cells / gate_cells];
    for (int q = 0; q < cells / gate_cells; q++) begin
      longint cell_power = 0;
      longint cell_real = 0;
      longint cell_imag = 0;
      longint words          [DOP_WORDS];
      int     e;
      any_input = 1'b0;
      for (int g = 0; g < gate_cells; g++) begin
        int c = q * gate_cells + g;
        cell_power += power[c];
        cell_real += real_r1[c];
        cell_imag += imag_r1[c];
        for (int m = 0; m < members; m++) begin
          if (pair_i[pair_index(m, c)] != 0 || pair_q[pair_index(m, c)] != 0) any_input = 1'b1;
        end
      end
      check(abs_of(cell_real) <= cell_power && abs_of(cell_imag) <= cell_power, $sformatf(
            "model: abs(R1) above R0 in output cell %0d", q));
      e = exponent_of(cell_power);
      words[0] = longint'(e);
      words[1] = round_shift(cell_power, e);
      words[2] = round_shift(cell_real, e);
      words[3] = round_shift(cell_imag, e);
      for (int k = 0; k < DOP_WORDS; k++) begin
        check(words[k] >= -WORD_LIMIT && words[k] < WORD_LIMIT, $sformatf(
              "model: word %0d of output cell %0d leaves 18 bits", k, q));
        expect_word[DOP_WORDS*q+k] = int'(words[k]);
      end

      if (e > 0 && e > leading_one(cell_power) - (PAYLOAD_W - 2)) model_carry_cells++;
      if (cell_power == 0 && any_input) model_zero_cells++;
      if (e > 0 && 10 * abs_of(cell_real) >= 9 * cell_power) model_close_cells++;
      if (e > 0 && 10 * abs_of(cell_imag) >= 9 * cell_power) model_close_cells++;
      if (e > model_top_exponent) model_top_exponent = e;
      model_exponents[e] = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Checks and bookkeeping
  // ===========================================================================
  int     cycle = 0;
  int     passed = 0;
  int     failed = 0;
  int     settle = 0;
  event_t expected                   [            $];

  int     lines_done = 0;
  int     cells_checked = 0;
  int     compound_cells_checked = 0;
  int     pass_words = 0;
  int     resets = 0;
  int     timed_lines = 0;
  int     flag_lines = 0;
  int     early_flag_lines = 0;
  int     carry_cells = 0;
  int     zero_cells = 0;
  int     close_cells = 0;
  int     top_exponent = 0;
  longint peak_y = 0;
  bit     exponents_seen             [           64];
  int     shape_lines                [            4] [4];
  bit     members_seen               [MEMBERS_MAX+1];
  bit     smallest_line = 1'b0;
  bit     largest_line = 1'b0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_doppler: %s (cycle %0d, build %s, %s)", what, cycle,
             (BUILD == BUILD_LARGE) ? "LARGE" : "SMALL", line_text);
    end
  endfunction

  always @(posedge clk_i) cycle <= cycle + 1;

  initial begin
    wait (cycle == MAX_CYCLES);
    $fatal(1, "tb_doppler: watchdog expired after %0d cycles", MAX_CYCLES);
  end

  // ===========================================================================
  // Output monitor
  // ===========================================================================
  function automatic string group_text(int count);
    string text = "";
    for (int l = 0; l < count && l < SPC; l++) begin
      text = {text, $sformatf(" %0d", $signed(out_data_o[l]))};
    end
    return text;
  endfunction

  function automatic string event_text(event_t entry);
    case (entry.kind)
      EVENT_CELL:  return $sformatf("compound cell %0d", entry.index);
      EVENT_PHASE: return $sformatf("phase word %0d", entry.index);
      default:     return $sformatf("output cell %0d part %0d", entry.index, entry.part);
    endcase
  endfunction

  function automatic void check_event(event_t entry);
    string want = "";
    bit    same = 1'b1;
    for (int l = 0; l < entry.count; l++) begin
      want = {want, $sformatf(" %0d", entry.words[l])};
      if (out_data_o[l] !== BEAM_W'(entry.words[l])) same = 1'b0;
    end
    check(out_tag_o.valid && out_count_o == 3'(entry.count), $sformatf(
          "%s: valid %0b count %0d, expected a group of %0d words",
          event_text(
              entry
          ),
          out_tag_o.valid,
          out_count_o,
          entry.count
          ));
    check(same, $sformatf("%s: expected%s, seen%s", event_text(entry), want, group_text(entry.count)
          ));
    check(out_tag_o.first == entry.first && out_tag_o.last == entry.last, $sformatf(
          "%s: first %0b last %0b, expected %0b %0b",
          event_text(
              entry
          ),
          out_tag_o.first,
          out_tag_o.last,
          entry.first,
          entry.last
          ));
    if (entry.last) begin
      check(out_range_o == entry.range && out_sat_o == entry.sat, $sformatf(
            "line flags range %0b sat %0b, expected %0b %0b",
            out_range_o,
            out_sat_o,
            entry.range,
            entry.sat
            ));
    end
    if (entry.kind == EVENT_DOPPLER) cells_checked += (entry.part == PARTS - 1);
    if (entry.kind == EVENT_CELL) compound_cells_checked++;
  endfunction

  always @(posedge clk_i) begin : output_monitor
    if (rst_ni === 1'b1) begin
      while (expected.size() != 0 && expected[0].due < cycle) begin
        check(1'b0, $sformatf("%s passed unchecked", event_text(expected[0])));
        void'(expected.pop_front());
      end
      if (settle > 0) begin
        check(!out_tag_o.valid, "output word while the configuration settles");
        settle <= settle - 1;
      end else if (!line_cfg_i.doppler && !line_cfg_i.compound) begin
        check(
            out_tag_o == in_tag_i && out_count_o == in_count_i && out_data_o == in_data_i &&
                  out_range_o == in_range_i && out_sat_o == in_sat_i,
            $sformatf(
            "bypass: tag %p count %0d flags %0b%0b, input tag %p count %0d flags %0b%0b%s",
            out_tag_o,
            out_count_o,
            out_range_o,
            out_sat_o,
            in_tag_i,
            in_count_i,
            in_range_i,
            in_sat_i,
            (out_data_o == in_data_i) ? "" : ", data differ"
            ));
        if (in_tag_i.valid) pass_words++;
      end else if (expected.size() != 0 && expected[0].due == cycle) begin
        check_event(expected.pop_front());
      end else begin
        check(!out_tag_o.valid && out_count_o == '0, $sformatf(
              "unexpected output: valid %0b count %0d words%s",
              out_tag_o.valid,
              out_count_o,
              group_text(
                  int'(out_count_o)
              )
              ));
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  function automatic logic [SPC-1:0][BEAM_W-1:0] noise_word();
    logic [SPC-1:0][BEAM_W-1:0] word;
    for (int l = 0; l < SPC; l++) word[l] = BEAM_W'(rnd());
    return word;
  endfunction

  task automatic idle_inputs();
    in_tag_i   = '0;
    in_data_i  = noise_word();
    in_count_i = '0;
    in_range_i = 1'b0;
    in_sat_i   = 1'b0;
  endtask

  task automatic idle(int count);
    for (int i = 0; i < count; i++) begin
      idle_inputs();
      @(negedge clk_i);
    end
  endtask

  task automatic apply_reset();
    idle_inputs();
    rst_ni = 1'b0;
    expected.delete();
    repeat (rnd_range(1, 4)) @(negedge clk_i);
    rst_ni = 1'b1;
    resets++;
  endtask

  // The bypass is left unchecked for a few cycles after a change, because the
  // processor may register the Doppler flag of the line.
  task automatic apply_config(line_cfg_t line_cfg, doppler_cfg_t doppler_cfg,
                              compound_cfg_t compound_cfg);
    line_cfg_i     = line_cfg;
    doppler_cfg_i  = doppler_cfg;
    compound_cfg_i = compound_cfg;
    settle         = SETTLE;
    idle(SETTLE + 1);
  endtask

  function automatic int limit_sample(real value);
    if (value > real'(SAMPLE_MAX)) return SAMPLE_MAX;
    if (value < real'(SAMPLE_MIN)) return SAMPLE_MIN;
    return int'(value);
  endfunction

  function automatic void fill_pairs(data_e kind);
    for (int c = 0; c < cells; c++) begin
      real amplitude = real'(rnd_range(0, SAMPLE_MAX));
      real scale = (rnd() % 4 == 0) ? 1.0 : 0.25;
      real phase = 6.283185307179586 * real'(rnd() % 1000) / 1000.0;
      real step = 6.283185307179586 * real'(rnd_range(-500, 500)) / 1000.0;
      int  noise = int'(scale * amplitude / 64.0) + 1;
      int  still_i = rnd_sample();
      int  still_q = rnd_sample();
      for (int m = 0; m < members; m++) begin
        int p = pair_index(m, c);
        case (kind)
          DATA_SMALL: begin
            pair_i[p] = rnd_range(-40, 40);
            pair_q[p] = rnd_range(-40, 40);
          end
          DATA_FLOW: begin
            pair_i[p] =
                limit_sample(scale * amplitude * $cos(phase + step * m) + rnd_range(-noise, noise));
            pair_q[p] =
                limit_sample(scale * amplitude * $sin(phase + step * m) + rnd_range(-noise, noise));
          end
          DATA_STILL: begin
            pair_i[p] = still_i;
            pair_q[p] = still_q;
          end
          DATA_EXTREME: begin
            pair_i[p] = (rnd() % 2 == 0) ? SAMPLE_MIN : SAMPLE_MAX;
            pair_q[p] = (rnd() % 2 == 0) ? SAMPLE_MIN : SAMPLE_MAX;
          end
          DATA_LOWEST: begin
            pair_i[p] = SAMPLE_MIN;
            pair_q[p] = SAMPLE_MIN;
          end
          DATA_SPARSE: begin
            pair_i[p] = (rnd() % 8 == 0) ? rnd_sample() : 0;
            pair_q[p] = (rnd() % 8 == 0) ? rnd_sample() : 0;
          end
          default: begin
            pair_i[p] = rnd_sample();
            pair_q[p] = rnd_sample();
          end
        endcase
      end
    end
  endfunction

  // Taps above K carry noise and must be ignored
  function automatic void set_taps(taps_e kind);
    int sum;
    for (int j = 0; j < WALL_TAPS; j++) tap[j] = int'($signed(WALL_COEF_W'(rnd())));
    case (kind)
      TAPS_SMALL: for (int j = 0; j <= wall; j++) tap[j] = rnd_range(-4096, 4096);
      TAPS_ZERO_SUM: begin
        do begin
          sum = 0;
          for (int j = 0; j < wall; j++) begin
            int low = (rnd() % 2 == 0) ? TAP_MIN : -4096;
            int high = (rnd() % 2 == 0) ? TAP_MAX : 4096;
            tap[j] = rnd_range(low, high);
            sum += tap[j];
          end
          tap[wall] = -sum;
        end while (tap[wall] < TAP_MIN || tap[wall] > TAP_MAX);
      end
      TAPS_DIFFERENCE: begin
        case (wall)
          0: tap[0] = TAP_ONE;
          1: begin
            tap[0] = TAP_ONE;
            tap[1] = -TAP_ONE;
          end
          2: begin
            tap[0] = TAP_ONE;
            tap[1] = -2 * TAP_ONE;
            tap[2] = TAP_ONE;
          end
          default: begin
            tap[0] = TAP_ONE / 2;
            tap[1] = -3 * TAP_ONE / 2;
            tap[2] = 3 * TAP_ONE / 2;
            tap[3] = -TAP_ONE / 2;
          end
        endcase
      end
      TAPS_LOWEST: for (int j = 0; j <= wall; j++) tap[j] = TAP_MIN;
      TAPS_UNIT: begin
        tap[0] = TAP_ONE;
        for (int j = 1; j <= wall; j++) tap[j] = 0;
      end
      default: for (int j = 0; j <= wall; j++) tap[j] = rnd_range(TAP_MIN, TAP_MAX);
    endcase
  endfunction

  // In the small build two words leave per cycle, so with one cell per gate
  // the pairs must be two cycles apart for the output to keep up.
  function automatic int pair_spacing();
    return (PARTS + gate_cells - 1) / gate_cells;
  endfunction

  // GAPS_TIMED places the pairs as the timing counts give them for one
  // uncoded firing with no receive origin or dead time, and starts each member
  // one member duration after the one before, the shortest legal PRI.
  function automatic void set_gaps(gaps_e kind, int pri_slack = 0);
    int spacing = pair_spacing();
    int duration = samples / SPC + MEMBER_BASE + pri_slack;
    int due[] = new[cells];
    for (int c = 0; c < cells; c++) begin
      int word = (c * factor + 4 * factor - 1) / SPC;
      if (word > samples / SPC - 1) word = samples / SPC - 1;
      due[c] = MEMBER_BASE + word + PAIR_LATENCY;
      if (c > 0 && due[c] < due[c-1] + spacing) due[c] = due[c-1] + spacing;
    end
    for (int m = 0; m < members; m++) begin
      for (int c = 0; c < cells; c++) begin
        int p = pair_index(m, c);
        case (kind)
          GAPS_TIMED: begin
            if (c > 0) pair_gap[p] = due[c] - due[c-1] - 1;
            else if (m > 0) pair_gap[p] = duration + due[0] - due[cells-1] - 1;
            else pair_gap[p] = due[0];
          end
          GAPS_RANDOM: begin
            if (c > 0) begin
              pair_gap[p] = spacing - 1;
              case (rnd() % 8)
                0, 1, 2: pair_gap[p] += rnd_range(1, 3);
                3: pair_gap[p] += rnd_range(4, 40);
                default: ;
              endcase
            end else if (m > 0) begin
              pair_gap[p] = cells + MEMBER_SPACE + rnd_range(0, 80);
            end else begin
              pair_gap[p] = rnd_range(0, 20);
            end
          end
          default: begin
            if (c > 0) pair_gap[p] = spacing - 1;
            else if (m > 0) pair_gap[p] = cells + MEMBER_SPACE;
            else pair_gap[p] = 0;
          end
        endcase
      end
    end
  endfunction

  // The flags are sticky over the line, as the datapath before the processor
  // keeps them, and rise at a random pair or not at all.
  function automatic void set_flags(int rate);
    int total = members * cells;
    range_onset = (rnd_range(1, 100) <= rate) ? rnd_range(0, total - 1) : total;
    sat_onset   = (rnd_range(1, 100) <= rate) ? rnd_range(0, total - 1) : total;
    if (rnd_range(1, 100) <= rate / 2) range_onset = rnd_range(0, cells - 1);
  endfunction

  // A reset_point below the pair count resets the block before that pair, a
  // larger one that many cycles after the last pair.
  task automatic drive_line(int reset_point = -1);
    int            total = members * cells;
    int            out_cells = cells / gate_cells;
    bit            range_seen = 1'b0;
    bit            sat_seen = 1'b0;
    int            waited = 0;
    line_cfg_t     line_cfg;
    doppler_cfg_t  doppler_cfg;
    compound_cfg_t compound_cfg;

    line_text = $sformatf(
        "line %0d, N %0d, D %0d, C %0d, G %0d, K %0d, M %0d, taps %0d %0d %0d %0d",
        lines_done,
        samples,
        factor,
        cells,
        gate_cells,
        wall,
        members,
        tap[0],
        tap[1],
        tap[2],
        tap[3]
    );
    model_line();

    line_cfg = '0;
    for (int i = 0; i < $bits(line_cfg_t); i += 32)
      line_cfg = (line_cfg << 32) | $bits(line_cfg_t)'(rnd());
    line_cfg.samples = DEPTH_W'(samples);
    line_cfg.mode    = MODE_IQ;
    line_cfg.doppler  = 1'b1;
    line_cfg.compound = 1'b0;
    line_cfg.decim    = (factor == 4) ? DECIM_4 : DECIM_8;
    doppler_cfg = '0;
    for (int i = 0; i < $bits(doppler_cfg_t); i += 32)
      doppler_cfg = (doppler_cfg << 32) | $bits(doppler_cfg_t)'(rnd());
    doppler_cfg.ensemble = ENSEMBLE_W'(members);
    doppler_cfg.gate     = GATE_W'($clog2(gate_cells));
    doppler_cfg.wall     = WALL_W'(wall);
    for (int j = 0; j < WALL_TAPS; j++) doppler_cfg.taps[j] = WALL_COEF_W'(tap[j]);
    compound_cfg = $bits(compound_cfg_t)'(rnd());
    apply_config(line_cfg, doppler_cfg, compound_cfg);

    for (int p = 0; p < total; p++) begin
      int m = p / cells;
      int c = p % cells;
      if (p == reset_point) begin
        idle(rnd_range(0, pair_gap[p]));
        apply_reset();
        return;
      end
      idle(pair_gap[p]);
      in_tag_i             = '0;
      in_tag_i.valid       = 1'b1;
      in_tag_i.first       = (c == 0);
      in_tag_i.last        = (c == cells - 1);
      in_tag_i.member      = MEMBER_W'(m);
      in_tag_i.last_member = (m == members - 1);
      in_tag_i.word        = WORD_W'(c);
      in_count_i           = 3'd2;
      in_data_i            = noise_word();
      in_data_i[0]         = BEAM_W'(pair_i[p]);
      in_data_i[1]         = BEAM_W'(pair_q[p]);
      in_range_i           = (p >= range_onset);
      in_sat_i             = (p >= sat_onset);
      range_seen           = range_seen || in_range_i;
      sat_seen             = sat_seen || in_sat_i;
      if (m == members - 1 && c % gate_cells == gate_cells - 1) begin
        int q = c / gate_cells;
        for (int k = 0; k < PARTS; k++) begin
          event_t entry;
          entry.due   = cycle + DOPPLER_LATENCY + k;
          entry.kind  = EVENT_DOPPLER;
          entry.count = GROUP;
          entry.index = q;
          entry.part  = k;
          entry.first = (q == 0 && k == 0);
          entry.last  = (q == out_cells - 1 && k == PARTS - 1);
          entry.range = range_seen;
          entry.sat   = sat_seen;
          for (int l = 0; l < GROUP; l++) entry.words[l] = expect_word[DOP_WORDS*q+GROUP*k+l];
          expected.push_back(entry);
        end
      end
      @(negedge clk_i);
    end
    idle_inputs();

    if (reset_point >= total) begin
      idle(reset_point - total);
      apply_reset();
      return;
    end
    while (expected.size() != 0 && waited < DOPPLER_LATENCY + PARTS + 4) begin
      idle(1);
      waited++;
    end
    check(expected.size() == 0, $sformatf("%0d output groups still due", expected.size()));
    expected.delete();

    lines_done++;
    shape_lines[wall][$clog2(gate_cells)]++;
    members_seen[members] = 1'b1;
    if (cells == 8) smallest_line = 1'b1;
    if (cells == DOP_CELLS) largest_line = 1'b1;
    if (range_seen && sat_seen) flag_lines++;
    if (range_onset < cells) early_flag_lines++;
    carry_cells += model_carry_cells;
    zero_cells += model_zero_cells;
    close_cells += model_close_cells;
    if (model_peak_y > peak_y) peak_y = model_peak_y;
    if (model_top_exponent > top_exponent) top_exponent = model_top_exponent;
    foreach (model_exponents[e]) if (model_exponents[e]) exponents_seen[e] = 1'b1;
  endtask

  // Random line of one shape
  task automatic run_line(int line_samples, int line_factor, int gate, int line_wall,
                          int line_members, data_e data, taps_e taps, gaps_e gaps,
                          int reset_point = -1);
    set_line(line_samples, line_factor, gate, line_wall, line_members);
    fill_pairs(data);
    set_taps(taps);
    set_gaps(gaps);
    set_flags(30);
    if (gaps == GAPS_TIMED) timed_lines++;
    drive_line(reset_point);
  endtask

  // Line without the Doppler flag
  task automatic run_plain_line(int words);
    line_cfg_t     line_cfg;
    doppler_cfg_t  doppler_cfg;
    compound_cfg_t compound_cfg = $bits(compound_cfg_t)'(rnd());
    for (int i = 0; i < $bits(line_cfg_t); i += 32)
      line_cfg = (line_cfg << 32) | $bits(line_cfg_t)'(rnd());
    for (int i = 0; i < $bits(doppler_cfg_t); i += 32)
      doppler_cfg = (doppler_cfg << 32) | $bits(doppler_cfg_t)'(rnd());
    line_cfg.doppler = 1'b0;
    line_cfg.compound = 1'b0;
    line_text = $sformatf("plain line of %0d words, mode %0d", words, line_cfg.mode);
    apply_config(line_cfg, doppler_cfg, compound_cfg);
    for (int w = 0; w < words; w++) begin
      in_tag_i       = $bits(word_tag_t)'(rnd());
      in_tag_i.valid = (rnd() % 4 != 0);
      in_tag_i.first = (w == 0);
      in_tag_i.last  = (w == words - 1);
      in_tag_i.word  = WORD_W'(w);
      in_data_i      = noise_word();
      in_count_i     = 3'(rnd_range(0, SPC));
      in_range_i     = 1'(rnd());
      in_sat_i       = 1'(rnd());
      #1;
      check(
          out_tag_o == in_tag_i && out_data_o == in_data_i && out_count_o == in_count_i &&
                out_range_o == in_range_i && out_sat_o == in_sat_i,
          $sformatf("bypass word %0d not passed within the cycle", w));
      @(negedge clk_i);
    end
    idle(rnd_range(1, 5));
  endtask

  // ===========================================================================
  // Exponent targets
  // ===========================================================================
  longint square_parts[];

  function automatic longint isqrt(longint value);
    longint root = longint'($floor($sqrt(real'(value))));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  // Sum of count squares, each at most SQUARE_CAP squared
  function automatic bit split_squares(longint value, int count);
    longint left = value;
    square_parts = new[count];
    foreach (square_parts[k]) square_parts[k] = 0;
    for (int k = 0; k < count - 4; k++) begin
      longint part = isqrt(left);
      if (part > SQUARE_CAP) part = SQUARE_CAP;
      square_parts[k] = part;
      left -= part * part;
    end
    for (longint a = isqrt(left); a >= 0 && a >= isqrt(left) - 64; a--) begin
      longint after_a = left - a * a;
      for (longint b = isqrt(after_a); b >= 0 && b >= isqrt(after_a) - 64; b--) begin
        longint after_b = after_a - b * b;
        for (longint c = isqrt(after_b); c >= 0 && 2 * c * c >= after_b; c--) begin
          longint d = isqrt(after_b - c * c);
          if (d * d == after_b - c * c && a <= SQUARE_CAP && b <= SQUARE_CAP && c <= SQUARE_CAP)
          begin
            square_parts[count-4] = a;
            square_parts[count-3] = b;
            square_parts[count-2] = c;
            square_parts[count-1] = d;
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic void turn_pair(int i, int q, int quarter, output int turned_i,
                                    output int turned_q);
    case (quarter % 4)
      1: begin
        turned_i = -q;
        turned_q = i;
      end
      2: begin
        turned_i = -i;
        turned_q = -q;
      end
      3: begin
        turned_i = q;
        turned_q = -i;
      end
      default: begin
        turned_i = i;
        turned_q = q;
      end
    endcase
  endfunction

  // With K = 0 and a unit tap y equals x. R0 of output cell q is made exactly
  // target[q]: members 1 to M - 1 repeat one vector turned by a quarter turn
  // per member, and member 0 takes up the rest, so abs(R1) comes close to R0.
  function automatic void fill_targets(longint target[$]);
    int     count = 2 * gate_cells;
    longint power;
    int     sign                   [] = new[count];
    int     first_part             [] = new[count];
    for (int q = 0; q < target.size(); q++) begin
      longint share = target[q] / longint'(members);
      longint rest = target[q] - (longint'(members) - 1) * share;
      int     quarter = rnd_range(0, 3);
      foreach (sign[s]) sign[s] = (rnd() % 2 == 0) ? 1 : -1;
      check(split_squares(rest, count), $sformatf("stimulus: no split of %0d", rest));
      foreach (first_part[s]) first_part[s] = int'(square_parts[s]);
      check(split_squares(share, count), $sformatf("stimulus: no split of %0d", share));
      power = 0;
      for (int g = 0; g < gate_cells; g++) begin
        int c = q * gate_cells + g;
        int base_i = sign[2*g] * int'(square_parts[2*g]);
        int base_q = sign[2*g+1] * int'(square_parts[2*g+1]);
        pair_i[pair_index(0, c)] = sign[2*g] * first_part[2*g];
        pair_q[pair_index(0, c)] = sign[2*g+1] * first_part[2*g+1];
        for (int m = 1; m < members; m++) begin
          int turned_i;
          int turned_q;
          turn_pair(base_i, base_q, quarter * m, turned_i, turned_q);
          pair_i[pair_index(m, c)] = turned_i;
          pair_q[pair_index(m, c)] = turned_q;
        end
        for (int m = 0; m < members; m++) begin
          power += longint'(pair_i[pair_index(m, c)]) * pair_i[pair_index(m, c)];
          power += longint'(pair_q[pair_index(m, c)]) * pair_q[pair_index(m, c)];
        end
      end
      check(power == target[q], $sformatf("stimulus: R0 %0d built for target %0d", power, target[q]
            ));
    end
  endfunction

  // Exponent e is the smallest shift whose rounded R0 is below 2^17, so for
  // e >= 1 the first R0 that needs e + 1 is 2^(17+e) - 2^(e-1).
  function automatic longint threshold(int e);
    if (e == 0) return WORD_LIMIT;
    return (WORD_LIMIT <<< e) - (64'sd1 <<< (e - 1));
  endfunction

  task automatic check_exponent_rule();
    for (int e = 0; e < 30; e++) begin
      check(exponent_of(threshold(e) - 1) == e && exponent_of(threshold(e)) == e + 1, $sformatf(
            "model: exponent rule at %0d", e));
    end
    check(exponent_of(0) == 0 && exponent_of((64'sd1 <<< 18) - 1) == 2,
          "model: exponent of 2^18 - 1");
  endtask

  task automatic run_exponent_lines(int top_e, int line_members);
    longint targets[$];
    longint chunk  [$];
    for (int e = 0; e <= top_e; e++) begin
      targets.push_back(threshold(e) - 1);
      targets.push_back(threshold(e));
      targets.push_back(threshold(e) + 1);
      targets.push_back((WORD_LIMIT <<< e) - 1);
    end
    targets.push_back(0);
    targets.push_back(1);
    for (int k = targets.size() - 1; k > 0; k--) begin
      int     other = rnd_range(0, k);
      longint value = targets[k];
      targets[k] = targets[other];
      targets[other] = value;
    end
    while (targets.size() != 0) begin
      chunk.delete();
      while (targets.size() != 0 && chunk.size() < 48) chunk.push_back(targets.pop_front());
      set_line(8 * 8 * chunk.size(), 8, 3, 0, line_members);
      fill_targets(chunk);
      set_taps(TAPS_UNIT);
      set_gaps(GAPS_RANDOM);
      set_flags(20);
      drive_line();
    end
  endtask

  // ===========================================================================
  // Line shapes
  // ===========================================================================
  // Largest N of a factor that keeps C at or below 512
  function automatic int top_samples(int line_factor);
    return (line_factor == 4) ? 4 * DOP_CELLS : LINE_MAX;
  endfunction

  // N for factor D and gate G: 0 the smallest C, 1 the largest, else random
  function automatic int pick_samples(int line_factor, int gate, int kind);
    int step = (line_factor << gate > LINE_STEP) ? line_factor << gate : LINE_STEP;
    case (kind)
      0: return LINE_MIN;
      1: return top_samples(line_factor);
      default:
      return step * rnd_range((LINE_MIN + step - 1) / step, top_samples(line_factor) / step);
    endcase
  endfunction

  function automatic int pick_members(int line_wall);
    case (rnd() % 4)
      0: return line_wall + 2;
      1: return MEMBERS_MAX;
      default: return rnd_range(line_wall + 2, MEMBERS_MAX);
    endcase
  endfunction

  // Mostly small shapes
  function automatic int pick_kind();
    case (rnd() % 8)
      0: return 0;
      1: return 1;
      default: return 2;
    endcase
  endfunction

  `include "tb_doppler_compound.svh"

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int    line_samples;
    int    line_factor;
    int    gate;
    int    line_wall;
    int    line_members;
    int    total;
    int    cut_member;
    int    cut_cell;
    data_e data;
    taps_e taps;
    gaps_e gaps;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    if (rng_state == 0) rng_state = 1;
    foreach (exponents_seen[e]) exponents_seen[e] = 1'b0;
    foreach (members_seen[m]) members_seen[m] = 1'b0;
    foreach (shape_lines[k, g]) shape_lines[k][g] = 0;
    line_cfg_i     = '0;
    doppler_cfg_i  = '0;
    compound_cfg_i = '0;
    foreach (shifts_seen[h]) shifts_seen[h] = 1'b0;
    foreach (looks_seen[m]) looks_seen[m] = 1'b0;
    foreach (quadrants_seen[k]) quadrants_seen[k] = 1'b0;
    idle_inputs();

    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    idle(2);

    check_exponent_rule();
    check_compound_rules();

    // Compound still target on the random state memory
    run_still(LINE_MIN + LINE_STEP * rnd_range(0, 16), 4, 2, 1, PACE_EVERY);

    // Still cell, taps 1, -2, 1, random state memory
    set_line(LINE_MIN, 4, 0, 2, 4);
    foreach (pair_i[p]) begin
      pair_i[p] = 20_000;
      pair_q[p] = -20_000;
    end
    set_taps(TAPS_DIFFERENCE);
    set_gaps(GAPS_NONE);
    drive_line();
    run_plain_line(rnd_range(20, 60));

    // Every K and G, M of 2, 3 and 16
    for (int k = 0; k < WALL_TAPS; k++) begin
      for (int g = 0; g < 4; g++) begin
        line_factor  = (rnd() % 2 == 0) ? 4 : 8;
        line_members = pick_members(k);
        if (k == 0 && g == 0) line_members = 2;
        if (k < 2 && g == 1) line_members = 3;
        if (g == 2) line_members = MEMBERS_MAX;
        taps = (g == 3 && k > 0) ? TAPS_ZERO_SUM : TAPS_RANDOM;
        run_line(pick_samples(line_factor, g, (k == g) ? 0 : (k + 1 == g) ? 1 : 2), line_factor, g,
                 k, line_members, data_e'((k + g) % 3), taps, gaps_e'((k + g) % 3));
      end
    end

    // Smallest and largest C
    run_line(LINE_MIN, 8, 3, 1, 3, DATA_RANDOM, TAPS_RANDOM, GAPS_NONE);
    run_line(LINE_MAX, 8, 0, 0, 2, DATA_RANDOM, TAPS_SMALL, GAPS_RANDOM);
    run_line(4 * DOP_CELLS, 4, 2, 3, MEMBERS_MAX, DATA_FLOW, TAPS_RANDOM, GAPS_NONE);

    // Exponent steps, abs(R1) near R0
    run_exponent_lines(23, MEMBERS_MAX);
    run_exponent_lines(17, rnd_range(4, MEMBERS_MAX - 1));

    // Full scale, abs(y) up to 2^20
    run_line(LINE_MIN, 8, 3, 3, MEMBERS_MAX, DATA_LOWEST, TAPS_LOWEST, GAPS_NONE);
    run_line(512, 4, 3, 3, MEMBERS_MAX, DATA_EXTREME, TAPS_LOWEST, GAPS_RANDOM);
    run_line(512, 8, 0, 0, MEMBERS_MAX, DATA_LOWEST, TAPS_LOWEST, GAPS_NONE);
    set_line(256, 4, 2, 3, 7);
    fill_pairs(DATA_EXTREME);
    for (int p = 0; p < members * cells; p++) begin
      pair_i[p] = ((p / cells) % 2 == 0) ? SAMPLE_MIN : SAMPLE_MAX;
    end
    tap[0] = TAP_MIN;
    tap[1] = TAP_MAX;
    tap[2] = TAP_MIN;
    tap[3] = TAP_MAX;
    set_gaps(GAPS_NONE);
    set_flags(50);
    drive_line();

    // Still targets after large data and after a reset
    for (int k = 1; k < WALL_TAPS; k++) begin
      run_line(1024, 8, 0, 3, MEMBERS_MAX, DATA_EXTREME, TAPS_LOWEST, GAPS_NONE);
      gate = rnd_range(0, 3);
      line_members = rnd_range(k + 2, MEMBERS_MAX);
      run_line(1024, 8, gate, k, line_members, DATA_STILL,
               (k == 2) ? TAPS_DIFFERENCE : TAPS_ZERO_SUM, GAPS_RANDOM);
      run_line(LINE_MAX, 8, 3, 3, MEMBERS_MAX, DATA_RANDOM, TAPS_RANDOM, GAPS_NONE);
      idle(rnd_range(0, 10));
      apply_reset();
      idle(rnd_range(1, 10));
      line_samples = rnd_range(1, 8) * 256;
      gate = rnd_range(0, 3);
      line_members = rnd_range(k + 2, k + 4);
      run_line(line_samples, 8, gate, k, line_members, DATA_STILL, TAPS_DIFFERENCE, GAPS_NONE);
    end

    // Timed pairs at the shortest PRI
    for (int g = 0; g < 4; g++) begin
      line_wall = rnd_range(0, 3);
      run_line(LINE_MIN, 4, g, line_wall, MEMBERS_MAX, DATA_RANDOM, TAPS_RANDOM, GAPS_TIMED);
      run_plain_line(rnd_range(4, 16));
    end
    run_line(LINE_MAX, 8, rnd_range(0, 3), 1, 3, DATA_FLOW, TAPS_DIFFERENCE, GAPS_TIMED);
    set_line(LINE_MIN + LINE_STEP * rnd_range(0, 8), 4, 0, 0, 5);
    fill_pairs(DATA_RANDOM);
    set_taps(TAPS_RANDOM);
    set_gaps(GAPS_TIMED, rnd_range(1, 300));
    set_flags(40);
    timed_lines++;
    drive_line();

    // Reset in each part of a line
    for (int point = 0; point < 5; point++) begin
      gate = rnd_range(0, 3);
      line_wall = rnd_range(0, 1);
      set_line(512, 8, gate, line_wall, 6);
      fill_pairs(DATA_RANDOM);
      set_taps(TAPS_RANDOM);
      set_gaps(GAPS_RANDOM);
      set_flags(50);
      total = members * cells;
      cut_member = rnd_range(1, members - 2);
      cut_cell = rnd_range(1, cells - 1);
      case (point)
        0: drive_line(cut_cell);
        1: drive_line(pair_index(cut_member, 0));
        2: drive_line(pair_index(cut_member, cut_cell));
        3: drive_line(pair_index(members - 1, cells / 2 + cut_cell / 2));
        default: drive_line(total + rnd_range(0, DOPPLER_LATENCY + PARTS - 1));
      endcase
      idle(rnd_range(0, 30));
      if (point == 2) run_plain_line(rnd_range(4, 20));
      run_line(512, 8, rnd_range(0, 3), 2, 4, (point % 2 == 0) ? DATA_STILL : DATA_RANDOM,
               TAPS_DIFFERENCE, GAPS_NONE);
    end

    run_compound_directed();

    // Random lines
    for (int n = 0; n < RANDOM_LINES; n++) begin
      line_factor  = (rnd() % 2 == 0) ? 4 : 8;
      gate         = rnd_range(0, 3);
      line_wall    = rnd_range(0, 3);
      line_members = pick_members(line_wall);
      data         = data_e'(rnd_range(0, 6));
      taps         = taps_e'(rnd_range(0, 5));
      gaps         = gaps_e'(rnd_range(0, 2));
      if (taps == TAPS_ZERO_SUM && line_wall == 0) taps = TAPS_RANDOM;
      run_line(pick_samples(line_factor, gate, pick_kind()), line_factor, gate, line_wall,
               line_members, data, taps, gaps);
      if (rnd() % 4 == 0) run_plain_line(rnd_range(1, 80));
    end
    run_compound_random();
    idle(DOPPLER_LATENCY + 8);

    check(expected.size() == 0, "every expected output group was seen");
    check_compound_coverage();
    for (int k = 0; k < WALL_TAPS; k++) begin
      for (int g = 0; g < 4; g++) begin
        check(shape_lines[k][g] > 0, $sformatf(
              "coverage: no complete line with K %0d, G %0d", k, 1 << g));
      end
    end
    check(members_seen[2] && members_seen[3] && members_seen[MEMBERS_MAX],
          "coverage: M 2, 3 and 16");
    check(smallest_line && largest_line, "coverage: C of 8 and of 512");
    check(peak_y == Y_PEAK, $sformatf("coverage: largest abs(y) %0d, expected 2^20", peak_y));
    check(carry_cells > 0 && zero_cells > 0 && close_cells > 0, $sformatf(
          "coverage: %0d carried exponents, %0d still cells, %0d cells with abs(R1) near R0",
          carry_cells,
          zero_cells,
          close_cells
          ));
    for (int e = 0; e <= 24; e++) begin
      check(exponents_seen[e], $sformatf("coverage: exponent %0d never produced", e));
    end
    check(
        resets == 8 + compound_resets && timed_lines >= 6 && pass_words > 0 && flag_lines > 0 && early_flag_lines > 0,
        $sformatf(
        "coverage: %0d resets, %0d timed lines, %0d bypass words, %0d lines with both flags, %0d with an early flag",
        resets,
        timed_lines,
        pass_words,
        flag_lines,
        early_flag_lines
        ));
    $display("tb_doppler: %0d lines, %0d output cells, exponents up to %0d, %0d carried",
             lines_done, cells_checked, top_exponent, carry_cells);
    $display("tb_doppler: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule

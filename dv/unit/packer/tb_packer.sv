// =============================================================================
// tb_packer.sv : line packer unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_packer
  import alb_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  localparam int NUM_RINGS = rings_of(BUILD);
  localparam int SPC = spc_of(BUILD);
  localparam int FIFO_BEATS = 2 * FIFO_WORDS;
  localparam int MAX_CYCLES = 2_000_000;
  localparam int RANDOM_LINES = 30;

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_STOP
  } ready_e;

  // ---------------------------------------------------------------------------
  // Clock, reset and device
  // ---------------------------------------------------------------------------
  logic                                      clk_i = 1'b0;
  logic                                      rst_ni;
  fire_t                                     fire_i;
  line_meta_t                                meta_i;
  word_tag_t                                 in_tag_i;
  logic signed [        SPC-1:0][BEAM_W-1:0] in_data_i;
  logic        [            2:0]             in_count_i;
  logic        [BMODE_BYTES-1:0][BYTE_W-1:0] in_byte_i;
  logic                                      in_range_i;
  logic                                      in_sat_i;
  logic        [  NUM_RINGS-1:0]             line_overrange_i;
  logic                                      pri_late_i;
  logic        [     AXIS_W-1:0]             m_axis_tdata_o;
  logic                                      m_axis_tvalid_o;
  logic                                      m_axis_tready_i;
  logic                                      m_axis_tlast_o;
  logic                                      credit_o;
  logic                                      line_done_o;
  logic                                      line_dropped_o;
  line_flags_t                               line_flags_o;

  always #5 clk_i = ~clk_i;

  alb_line_packer #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fire_i          (fire_i),
      .meta_i          (meta_i),
      .in_tag_i        (in_tag_i),
      .in_data_i       (in_data_i),
      .in_count_i      (in_count_i),
      .in_byte_i       (in_byte_i),
      .in_range_i      (in_range_i),
      .in_sat_i        (in_sat_i),
      .line_overrange_i(line_overrange_i),
      .pri_late_i      (pri_late_i),
      .m_axis_tdata_o  (m_axis_tdata_o),
      .m_axis_tvalid_o (m_axis_tvalid_o),
      .m_axis_tready_i (m_axis_tready_i),
      .m_axis_tlast_o  (m_axis_tlast_o),
      .credit_o        (credit_o),
      .line_done_o     (line_done_o),
      .line_dropped_o  (line_dropped_o),
      .line_flags_o    (line_flags_o)
  );

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  int unsigned seed;
  int unsigned rng_state;
  int unsigned ready_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  // The ready pattern has its own sequence, so it does not depend on the order
  // in which the simulator wakes processes at one edge
  function automatic int unsigned rnd_ready();
    ready_state = ready_state ^ (ready_state << 13);
    ready_state = ready_state ^ (ready_state >> 17);
    ready_state = ready_state ^ (ready_state << 5);
    return ready_state;
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [AXIS_W-1:0] data;
    logic              last;
  } beat_t;

  typedef struct {
    int          due;
    bit          dropped;
    line_flags_t flags;
  } done_t;

  typedef struct {
    logic [31:0]          line_number;
    logic [MAX_RINGS-1:0] mask;
  } sta_record_t;

  typedef struct {
    logic [31:0] line_number;
    int          looks;
    int          words;
  } compound_record_t;

  typedef struct {
    logic [31:0] line_number;
    int          bytes;
  } bmode_record_t;

  beat_t            expected_beats                      [$];
  done_t            expected_done                       [$];
  int               cycle = 0;
  int               passed = 0;
  int               failed = 0;
  int               consumed = 0;
  int               promised = 0;
  int               promised_next = 0;
  int               lines_admitted = 0;
  int               lines_dropped = 0;
  int               credit_low_cycles = 0;
  int               most_firings = 0;
  int               inverted_admitted = 0;
  int               inverted_dropped = 0;
  int               most_inverted_firings = 0;
  int               doppler_admitted = 0;
  int               doppler_dropped = 0;
  int               late_records = 0;
  int               most_members = 0;
  bit               doppler_shapes                      [4] [4];
  int               sta_admitted = 0;
  int               sta_dropped = 0;
  int               sta_single_ring = 0;
  int               sta_iq_records = 0;
  int               sta_headers_read = 0;
  int               sta_records_reset = 0;
  int               other_headers_read = 0;
  bit               sta_outer_ring = 1'b0;
  bit               sta_all_rings = 1'b0;
  sta_record_t      expected_sta                        [$];
  int               compound_admitted = 0;
  int               compound_dropped = 0;
  int               compound_late = 0;
  int               compound_headers_read = 0;
  int               compound_drops_read = 0;
  int               compound_records_reset = 0;
  int               most_looks = 0;
  bit               compound_shapes                     [2] [2];
  compound_record_t expected_compound                   [$];
  int               bmode_admitted = 0;
  int               bmode_dropped = 0;
  int               bmode_compound_admitted = 0;
  int               bmode_compound_dropped = 0;
  int               bmode_sta_admitted = 0;
  int               bmode_padded = 0;
  int               bmode_whole = 0;
  int               bmode_full_pair_cycles = 0;
  int               bmode_headers_read = 0;
  int               bmode_drops_read = 0;
  int               bmode_records_reset = 0;
  bit               bmode_shapes                        [3];
  bit               bmode_compound_shapes               [2] [2];
  bmode_record_t    expected_bmode                      [$];
  ready_e           ready_mode = READY_ALWAYS;
  string            line_text = "before the first line";

  function automatic int record_beats(int count, int width = PAYLOAD_W);
    return RECORD_HDR + (width * count + AXIS_W - 1) / AXIS_W + 1;
  endfunction

  function automatic int decimation(decim_e decim);
    case (decim)
      DECIM_2: return 2;
      DECIM_4: return 4;
      default: return 8;
    endcase
  endfunction

  // Payload words of a line, 2N/D in IQ mode, 4C/G with C = N/D in a
  // Doppler line and 2C + M - 1 in a compound line. A B-mode line counts
  // bytes, C, or C + 2 (M - 1) on a compound line.
  function automatic int payload_words(line_meta_t meta);
    int cells = int'(meta.samples) / decimation(meta.decim);
    if (meta.bmode) return cells + (meta.compound ? 2 * (int'(meta.ensemble) - 1) : 0);
    if (meta.mode == MODE_RF) return int'(meta.samples);
    if (meta.doppler) return DOP_WORDS * cells / (1 << meta.gate);
    if (meta.compound) return 2 * cells + int'(meta.ensemble) - 1;
    return 2 * cells;
  endfunction

  function automatic int unit_width(line_meta_t meta);
    return meta.bmode ? BYTE_W : PAYLOAD_W;
  endfunction

  // Builds the record as the consumer must see it
  task automatic push_record(line_meta_t meta, logic [PAYLOAD_W-1:0] words[], bit admitted,
                             line_flags_t flags, bit pri_late);
    beat_t beat;
    int    count = payload_words(meta);
    int    width = unit_width(meta);
    int    payload_beats = (width * count + AXIS_W - 1) / AXIS_W;

    beat.data = '0;
    beat.data[3:0] = admitted ? 4'd1 : 4'd2;
    beat.data[4] = meta.mode;
    beat.data[5] = meta.doppler;
    beat.data[6] = meta.sta;
    beat.data[7] = meta.compound;
    beat.data[11:8] = meta.zone_mask;
    beat.data[12] = meta.reverse;
    beat.data[13] = meta.bmode;
    beat.data[31:16] = admitted ? 16'(count) : 16'd0;
    beat.data[63:32] = meta.line_number;
    beat.last = 1'b0;
    expected_beats.push_back(beat);

    beat.data = '0;
    beat.data[23:0] = meta.position;
    beat.data[31:24] = meta.sta ? meta.sta_mask : {8{meta.position[POS_W-1]}};
    if (meta.compound) beat.data[31:24] = 8'(meta.ensemble);
    beat.data[63:32] = meta.timestamp;
    beat.last = !admitted;
    expected_beats.push_back(beat);
    if (meta.sta) expected_sta.push_back('{meta.line_number, meta.sta_mask});
    if (meta.compound) begin
      expected_compound.push_back('{meta.line_number, int'(meta.ensemble), admitted ? count : 0});
    end
    if (meta.bmode) expected_bmode.push_back('{meta.line_number, admitted ? count : 0});
    if (!admitted) return;

    for (int b = 0; b < payload_beats; b++) begin
      beat.data = '0;
      beat.last = 1'b0;
      for (int bit_index = 0; bit_index < AXIS_W; bit_index++) begin
        int position = AXIS_W * b + bit_index;
        int word = position / width;
        if (word < count) beat.data[bit_index] = words[word][position%width];
      end
      expected_beats.push_back(beat);
    end

    beat.data = '0;
    beat.data[7:0] = flags.overrange;
    beat.data[8] = flags.delay_range;
    beat.data[9] = flags.saturation;
    beat.data[10] = pri_late;
    beat.data[19:16] = meta.coded_mask;
    beat.data[23:20] = meta.paired_mask;
    beat.data[27:24] = meta.inverted_mask;
    beat.data[63:32] = meta.line_number;
    beat.last = 1'b1;
    expected_beats.push_back(beat);
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_packer: %s (cycle %0d, build %s, %s)", what, cycle,
             (BUILD == BUILD_LARGE) ? "LARGE" : "SMALL", line_text);
    end
  endtask

  // Header fields read back from the stream bits, as a consumer decodes them
  int          record_beat = 0;
  bit          header_sta;
  bit          header_compound;
  bit          header_bmode;
  logic [ 3:0] header_type;
  logic [15:0] header_count;
  logic [31:0] header_line;

  task automatic read_header(logic [AXIS_W-1:0] data, logic last);
    sta_record_t      want;
    compound_record_t want_compound;
    bmode_record_t    want_bmode;
    if (record_beat == 0) begin
      header_sta      = data[6];
      header_compound = data[7];
      header_bmode    = data[13];
      header_type     = data[3:0];
      header_count    = data[31:16];
      header_line     = data[63:32];
      check(header_sta == (expected_sta.size() != 0 && expected_sta[0].line_number == header_line),
            $sformatf("header STA bit %0d of line %0d", header_sta, header_line));
      check(
          header_compound == (expected_compound.size() != 0 &&
                                expected_compound[0].line_number == header_line),
          $sformatf("header compound bit %0d of line %0d", header_compound, header_line));
      check(
          header_bmode == (expected_bmode.size() != 0 &&
                             expected_bmode[0].line_number == header_line),
          $sformatf("header B-mode bit %0d of line %0d", header_bmode, header_line));
      if (header_bmode && expected_bmode.size() != 0) begin
        want_bmode = expected_bmode.pop_front();
        check(
            header_type == ((want_bmode.bytes != 0) ? REC_LINE : REC_DROP) &&
                header_count == 16'(want_bmode.bytes),
            $sformatf(
            "line %0d: B-mode header type %0d, %0d bytes, expected %0d bytes",
            header_line,
            header_type,
            header_count,
            want_bmode.bytes
            ));
        bmode_headers_read++;
        if (header_type == REC_DROP) bmode_drops_read++;
      end
    end else if (record_beat == 1 && header_compound && expected_compound.size() != 0) begin
      want_compound = expected_compound.pop_front();
      check(
          header_type == ((want_compound.words != 0) ? REC_LINE : REC_DROP) &&
                header_count == 16'(want_compound.words) && data[31:24] == 8'(want_compound.looks),
          $sformatf(
          "line %0d: compound header type %0d, %0d words, M %0d, expected %0d words and M %0d",
          header_line,
          header_type,
          header_count,
          data[31:24],
          want_compound.words,
          want_compound.looks
          ));
      compound_headers_read++;
      if (header_type == REC_DROP) compound_drops_read++;
    end else if (record_beat == 1 && header_sta && expected_sta.size() != 0) begin
      want = expected_sta.pop_front();
      check(data[31:24] == want.mask, $sformatf(
            "line %0d: header mask %b, expected %b", header_line, data[31:24], want.mask));
      sta_headers_read++;
    end else if (record_beat == 1) begin
      check(data[31:24] == {8{data[23]}}, $sformatf(
            "line %0d: header bits 31:24 %h are not the sign of the position",
            header_line,
            data[31:24]
            ));
      other_headers_read++;
    end
    record_beat = last ? 0 : record_beat + 1;
  endtask

  // Stream, credit and space, sampled at the clock edge
  logic              stalled_q = 1'b0;
  logic [AXIS_W-1:0] stalled_data_q;
  logic              stalled_last_q;

  always @(posedge clk_i) begin : stream_monitor
    beat_t beat;
    bit    credit_expected;
    cycle <= cycle + 1;
    if (rst_ni) begin
      credit_expected = (FIFO_BEATS - (promised - consumed)) >= RECORD_HDR;
      if (credit_o != credit_expected) begin
        check(1'b0, $sformatf(
              "credit_o %0d, expected %0d with %0d beats promised, %0d taken",
              credit_o,
              credit_expected,
              promised,
              consumed
              ));
      end
      if (!credit_o) credit_low_cycles++;
      if (stalled_q) begin
        check(
            m_axis_tvalid_o && m_axis_tdata_o == stalled_data_q && m_axis_tlast_o == stalled_last_q,
            "stream changed while stalled");
      end
      if (m_axis_tvalid_o && m_axis_tready_i) begin
        if (expected_beats.size() == 0) begin
          check(1'b0, $sformatf("unexpected beat %h last %0d", m_axis_tdata_o, m_axis_tlast_o));
        end else begin
          beat = expected_beats.pop_front();
          check(m_axis_tdata_o == beat.data && m_axis_tlast_o == beat.last, $sformatf(
                "beat: expected %h last %0d, seen %h last %0d",
                beat.data,
                beat.last,
                m_axis_tdata_o,
                m_axis_tlast_o
                ));
        end
        read_header(m_axis_tdata_o, m_axis_tlast_o);
        consumed++;
      end
      stalled_q      <= m_axis_tvalid_o && !m_axis_tready_i;
      stalled_data_q <= m_axis_tdata_o;
      stalled_last_q <= m_axis_tlast_o;
      promised = promised_next;
    end else begin
      check(!m_axis_tvalid_o, "m_axis_tvalid_o high in reset");
      stalled_q <= 1'b0;
      record_beat = 0;
    end
  end

  always @(negedge clk_i) begin : done_monitor
    done_t done;
    if (rst_ni && expected_done.size() != 0 && expected_done[0].due == cycle) begin
      done = expected_done.pop_front();
      check(line_done_o, "line_done_o missing");
      check(line_dropped_o == done.dropped && line_flags_o == done.flags, $sformatf(
            "line_done_o: expected dropped %0d flags %h, seen %0d %h",
            done.dropped,
            done.flags,
            line_dropped_o,
            line_flags_o
            ));
    end else if (rst_ni && line_done_o) begin
      check(1'b0, "unexpected line_done_o");
    end
  end

  always @(negedge clk_i) begin : ready_driver
    case (ready_mode)
      READY_ALWAYS: m_axis_tready_i = 1'b1;
      READY_RANDOM: m_axis_tready_i = (rnd_ready() % 100) < 60;
      default:      m_axis_tready_i = 1'b0;
    endcase
  end

  initial begin
    wait (cycle == MAX_CYCLES);
    $fatal(1, "tb_packer: watchdog expired after %0d cycles", MAX_CYCLES);
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int line_number = 0;

  task automatic idle_inputs();
    fire_i     = '0;
    in_tag_i   = '0;
    in_data_i  = '0;
    in_count_i = '0;
    in_byte_i  = '0;
    in_range_i = 1'b0;
    in_sat_i   = 1'b0;
  endtask

  task automatic apply_reset();
    rst_ni = 1'b0;
    idle_inputs();
    pri_late_i = 1'b0;
    repeat (3) @(negedge clk_i);
    expected_beats.delete();
    expected_done.delete();
    sta_records_reset += expected_sta.size();
    expected_sta.delete();
    compound_records_reset += expected_compound.size();
    expected_compound.delete();
    bmode_records_reset += expected_bmode.size();
    expected_bmode.delete();
    consumed = 0;
    promised = 0;
    promised_next = 0;
    line_number = 0;
    rst_ni = 1'b1;
    @(negedge clk_i);
  endtask

  // One line as the sequencer and the blender present it. A reset_word of 0 or
  // more resets the block at that word instead.
  // An IQ line delivers its 2N/D words in beats of 1 to SPC words with gaps.
  // A non-zero zone mask fires its zones in order with a shot B for every bit
  // of the pair and inverted masks, and then sets the number of firings. A
  // zone is never both paired and inverted, and an inverted zone is uncoded.
  // A non-zero member count makes a Doppler line. Its firings repeat once per
  // member, and its 4C/G words follow the last member, four words of a cell in
  // one cycle or in two consecutive cycles of two. With late set, pri_late_i
  // rises at the first strobe of a random later member and falls in the cycle
  // after the next line-first strobe. A non-zero transmit mask makes an STA
  // line, which fires one uncoded zone once from each ring of the mask in
  // ascending order. Other lines carry a stale mask in their metadata.
  // A non-zero look count makes a compound line of that many members. Its
  // 2C + M - 1 words follow the last look without a gap, I and Q of a cell
  // in one cycle, then the phase words two a cycle, the last one alone when
  // M is even. Other lines carry a stale look count.
  // A B-mode line is an IQ line of C = N/D bytes, one a pair, in beats of up
  // to SPC/2 bytes at D = 2 and of one byte otherwise, with random bytes on the
  // unused lanes and random words on in_data_i. A compound B-mode line sends
  // one byte a cell, then the two bytes of each phase word, low byte first,
  // four a cycle and the last two alone when M is even. Other lines carry
  // random bytes on in_byte_i.
  task automatic run_line(int samples, int firings = 1, int reset_word = -1,
                          bit back_to_back = 1'b0, mode_e mode = MODE_RF, decim_e decim = DECIM_2,
                          logic [ZONES-1:0] zones = '0, logic [ZONES-1:0] pairs = '0,
                          logic [ZONES-1:0] inverts = '0, int members = 0,
                          logic [GATE_W-1:0] gate = '0, bit late = 1'b0,
                          logic [MAX_RINGS-1:0] sta_mask = '0, int looks = 0, bit bmode = 1'b0);
    line_meta_t                  meta;
    fire_t                       pattern     [ $];
    fire_t                       strobes     [ $];
    line_flags_t                 flags;
    int                          total;
    int                          words;
    int                          chunk       [ $];
    logic        [PAYLOAD_W-1:0] payload     [];
    bit                          word_range  [];
    bit                          word_sat    [];
    bit                          admitted;
    bit                          doppler;
    int                          ensemble;
    int                          group;
    int                          late_member;
    int                          need;
    int                          sent;
    logic        [        159:0] noise;
    string                       kind;
    bit                          sta;
    bit                          compound;
    int                          cells;

    while (!credit_o) @(negedge clk_i);

    sta = sta_mask != '0;
    doppler = members != 0;
    compound = looks != 0;
    ensemble = doppler ? members : (compound ? looks : 1);
    group = (SPC < DOP_WORDS) ? SPC : DOP_WORDS;

    meta = '0;
    meta.line_number = line_number++;
    meta.position = POS_W'(rnd());
    meta.reverse = 1'(rnd());
    meta.zone_mask = (zones != '0) ? zones : ZONES'(rnd() % 15 + 1);
    meta.timestamp = rnd();
    meta.paired_mask = (zones != '0) ? pairs & zones : ZONES'(rnd()) & meta.zone_mask;
    meta.inverted_mask = ((zones != '0) ? inverts : ZONES'(rnd())) & meta.zone_mask &
        ~meta.paired_mask;
    meta.coded_mask = (ZONES'(rnd()) & meta.zone_mask & ~meta.inverted_mask) | meta.paired_mask;
    if (sta) meta.coded_mask = '0;
    meta.sta = sta;
    meta.sta_mask = sta ? sta_mask : meta.timestamp[31:24];
    meta.mode = (doppler || compound || bmode) ? MODE_IQ : mode;
    meta.bmode = bmode;
    meta.doppler = doppler;
    meta.compound = compound;
    meta.ensemble = compound ? ENSEMBLE_W'(looks) : ENSEMBLE_W'(rnd());
    meta.decim = (meta.mode == MODE_IQ) ? decim : decim_e'(rnd() % 3);
    meta.gate = doppler ? gate : GATE_W'(rnd());
    meta.samples = DEPTH_W'(samples);
    total = payload_words(meta);
    need = record_beats(total, unit_width(meta));
    cells = samples / decimation(decim);
    if (bmode && compound) begin
      for (int c = 0; c < cells; c++) chunk.push_back(1);
      for (int left = looks - 1; left > 0; left -= 2) chunk.push_back((left > 1) ? 4 : 2);
    end else if (bmode) begin
      for (int left = total; left > 0;) begin
        int size = (decim == DECIM_2 && rnd() % 4 != 0) ? SPC / 2 : 1;
        if (size > left) size = left;
        chunk.push_back(size);
        left -= size;
      end
    end else if (doppler) begin
      for (int w = 0; w < total / group; w++) chunk.push_back(group);
    end else if (compound) begin
      for (int c = 0; c < cells; c++) chunk.push_back(2);
      for (int left = looks - 1; left > 0; left -= 2) chunk.push_back((left > 1) ? 2 : 1);
    end else if (mode == MODE_RF) begin
      for (int w = 0; w < samples / SPC; w++) chunk.push_back(SPC);
    end else begin
      for (int left = total; left > 0;) begin
        int size = rnd_range(1, (left < SPC) ? left : SPC);
        chunk.push_back(size);
        left -= size;
      end
    end
    words = chunk.size();

    // Firings of one member
    if (sta) begin
      for (int t = 0; t < MAX_RINGS; t++) begin
        fire_t strobe = '0;
        if (!sta_mask[t]) continue;
        strobe.valid = 1'b1;
        strobe.zone = ZONE_W'($clog2(zones));
        strobe.first_zone = 1'b1;
        strobe.sta = 1'b1;
        strobe.tx_ring = RING_W'(t);
        pattern.push_back(strobe);
      end
      firings = pattern.size();
    end else if (zones != '0) begin
      for (int z = 0; z < ZONES; z++) begin
        fire_t strobe = '0;
        if (!meta.zone_mask[z]) continue;
        strobe.valid = 1'b1;
        strobe.zone = ZONE_W'(z);
        strobe.coded = meta.coded_mask[z];
        strobe.paired = meta.paired_mask[z];
        strobe.first_zone = pattern.size() == 0;
        pattern.push_back(strobe);
        if (meta.paired_mask[z] || meta.inverted_mask[z]) begin
          strobe.shot   = SHOT_B;
          strobe.invert = meta.inverted_mask[z];
          pattern.push_back(strobe);
        end
      end
      firings = pattern.size();
    end else begin
      for (int j = 0; j < firings; j++) begin
        fire_t strobe = '0;
        strobe.valid = 1'b1;
        pattern.push_back(strobe);
      end
    end
    if (firings > most_firings) most_firings = firings;
    if (meta.inverted_mask != '0 && firings > most_inverted_firings) begin
      most_inverted_firings = firings;
    end
    if (doppler && ensemble > most_members) most_members = ensemble;
    if (compound && looks > most_looks) most_looks = looks;

    // Every member repeats them
    for (int m = 0; m < ensemble; m++) begin
      for (int j = 0; j < firings; j++) begin
        fire_t strobe = pattern[j];
        strobe.line_first  = m == 0 && j == 0;
        strobe.first       = j == 0;
        strobe.last        = j == firings - 1;
        strobe.member      = MEMBER_W'(m);
        strobe.last_member = m == ensemble - 1;
        strobes.push_back(strobe);
      end
    end
    late_member = ((doppler || compound) && late) ? rnd_range(1, ensemble - 1) : -1;

    kind = "RF";
    if (meta.mode == MODE_IQ) kind = $sformatf("IQ by %0d", decimation(meta.decim));
    if (doppler) begin
      kind = $sformatf("%s, Doppler G %0d M %0d%s", kind, 1 << gate, ensemble, late ? " late" : "");
    end
    if (sta) kind = $sformatf("%s, STA mask %b", kind, sta_mask);
    if (compound) kind = $sformatf("%s, compound M %0d%s", kind, looks, late ? " late" : "");
    if (bmode) kind = $sformatf("%s, B-mode", kind);
    line_text = $sformatf(
        "line %0d, %s, N %0d, %0d payload %s, %0d firings",
        meta.line_number,
        kind,
        samples,
        total,
        bmode ? "bytes" : "words",
        firings
    );

    fire_i = strobes[0];
    meta_i = meta;
    line_overrange_i = NUM_RINGS'(rnd());
    @(negedge clk_i);
    fire_i = '0;
    pri_late_i = 1'b0;
    noise = {rnd(), rnd(), rnd(), rnd(), rnd()};
    meta_i = noise[$bits(line_meta_t)-1:0];

    // Earlier firings and members of the line produce no words here
    for (int j = 1; j < strobes.size(); j++) begin
      repeat (rnd_range(1, (doppler || compound) ? 12 : 40)) @(negedge clk_i);
      fire_i = strobes[j];
      if (strobes[j].first && int'(strobes[j].member) == late_member) pri_late_i = 1'b1;
      @(negedge clk_i);
      fire_i = '0;
    end
    repeat (back_to_back ? 1 : rnd_range(1, 30)) @(negedge clk_i);

    payload = new[total];
    word_range = new[words];
    word_sat = new[words];
    foreach (payload[i]) payload[i] = PAYLOAD_W'(rnd());

    // phase words of a compound line hold Theta in bits 15:0, and a B-mode
    // line carries bytes, the phase words split low byte first
    if (compound && !bmode) begin
      for (int i = total - looks + 1; i < total; i++) payload[i][17:16] = 2'b00;
    end
    if (bmode) begin
      foreach (payload[i]) payload[i] = PAYLOAD_W'(BYTE_W'(payload[i]));
    end
    if (bmode && compound) begin
      for (int m = 1; m < looks; m++) begin
        logic [15:0] theta = 16'(rnd());
        payload[cells+2*m-2] = PAYLOAD_W'(theta[7:0]);
        payload[cells+2*m-1] = PAYLOAD_W'(theta[15:8]);
      end
    end
    foreach (word_range[w]) begin
      word_range[w] = 1'(rnd());
      word_sat[w]   = 1'(rnd());
    end
    flags = '0;
    flags.overrange = MAX_RINGS'(line_overrange_i);
    flags.delay_range = word_range[words-1];
    flags.saturation = word_sat[words-1];

    sent = 0;
    for (int w = 0; w < words; w++) begin
      if (w == reset_word) begin
        apply_reset();
        return;
      end
      if (meta.mode == MODE_IQ && w != 0 && !compound && (!doppler || (w * group) % DOP_WORDS == 0))
      begin
        idle_inputs();
        in_data_i = {SPC{BEAM_W'(rnd())}};
        in_byte_i = {BMODE_BYTES{BYTE_W'(rnd())}};
        repeat (rnd() % 3) @(negedge clk_i);
      end
      in_tag_i.valid = 1'b1;
      in_tag_i.first = (w == 0);
      in_tag_i.last = (w == words - 1);
      in_tag_i.member = MEMBER_W'(ensemble - 1);
      in_tag_i.last_member = 1'b1;
      in_tag_i.word = WORD_W'(w);
      in_count_i = 3'(chunk[w]);
      in_range_i = word_range[w];
      in_sat_i = word_sat[w];
      for (int lane = 0; lane < SPC; lane++) begin
        in_data_i[lane] = (lane < chunk[w] && !bmode) ? payload[sent+lane] : BEAM_W'(rnd());
      end
      for (int lane = 0; lane < BMODE_BYTES; lane++) begin
        in_byte_i[lane] = (lane < chunk[w] && bmode) ? BYTE_W'(payload[sent+lane]) : BYTE_W'(rnd());
      end
      if (bmode && !compound && chunk[w] == SPC / 2) bmode_full_pair_cycles++;
      sent += chunk[w];
      if (w == 0) begin
        admitted = (FIFO_BEATS - (promised - consumed)) >= need;
        promised_next = promised + (admitted ? need : RECORD_HDR);
        if (admitted) lines_admitted++;
        else lines_dropped++;
        if (meta.inverted_mask != '0 && admitted) inverted_admitted++;
        if (meta.inverted_mask != '0 && !admitted) inverted_dropped++;
        if (doppler && admitted) begin
          doppler_admitted++;
          doppler_shapes[decim][gate] = 1'b1;
          if (late) late_records++;
        end
        if (doppler && !admitted) doppler_dropped++;
        if (compound && admitted) begin
          compound_admitted++;
          compound_shapes[decim==DECIM_8][looks%2] = 1'b1;
          if (late) compound_late++;
        end
        if (compound && !admitted) compound_dropped++;
        if (bmode && admitted) begin
          bmode_admitted++;
          if (compound) begin
            bmode_compound_admitted++;
            bmode_compound_shapes[decim==DECIM_8][looks%2] = 1'b1;
          end else begin
            bmode_shapes[decim] = 1'b1;
          end
          if (sta) bmode_sta_admitted++;
          if (total % (AXIS_W / BYTE_W) != 0) bmode_padded++;
          else bmode_whole++;
        end
        if (bmode && !admitted) bmode_dropped++;
        if (bmode && compound && !admitted) bmode_compound_dropped++;
        if (sta && admitted) sta_admitted++;
        if (sta && !admitted) sta_dropped++;
        if (sta && admitted && meta.mode == MODE_IQ) sta_iq_records++;
        if (sta && $onehot(sta_mask)) sta_single_ring++;
        if (sta && sta_mask == MAX_RINGS'(1 << (NUM_RINGS - 1))) sta_outer_ring = 1'b1;
        if (sta && sta_mask == MAX_RINGS'((1 << NUM_RINGS) - 1)) sta_all_rings = 1'b1;
        push_record(meta, payload, admitted, flags, late);
      end
      if (w == words - 1) begin
        done_t done;
        done.due = cycle + LINE_DONE_LATENCY;
        done.dropped = !admitted;
        done.flags = flags;
        expected_done.push_back(done);
      end
      @(negedge clk_i);
    end
    idle_inputs();
    line_overrange_i = NUM_RINGS'(rnd());
    wait (expected_done.size() == 0);
    @(negedge clk_i);
  endtask

  // A Doppler line of N samples that the commit accepts: C = N/D cells, at
  // most 512 and a multiple of G, with N a multiple of 16 from 64 on
  function automatic int doppler_samples(decim_e decim, logic [GATE_W-1:0] gate);
    int factor = decimation(decim);
    int step = ((1 << gate) > LINE_STEP / factor) ? (1 << gate) : LINE_STEP / factor;
    int low = (LINE_MIN / factor + step - 1) / step;
    int high = DOP_CELLS / step;
    case (rnd() % 4)
      0: return step * low * factor;
      1: return step * high * factor;
      default: return step * rnd_range(low, high) * factor;
    endcase
  endfunction

  // STA line of a random zone
  task automatic run_sta_line(int samples, logic [MAX_RINGS-1:0] mask, mode_e mode = MODE_RF,
                              decim_e decim = DECIM_2, bit back_to_back = 1'b1,
                              int reset_word = -1);
    logic [ZONES-1:0] zone;
    zone = ZONES'(1) << (rnd() % ZONES);
    run_line(samples, 1, reset_word, back_to_back, mode, decim, zone, '0, '0, 0, '0, 1'b0, mask);
  endtask

  // Compound line of plain firings, or of the given zones with random pairs
  // and inversions
  task automatic run_compound_line(int samples, decim_e decim, int looks, bit late = 1'b0,
                                   int firings = 1, logic [ZONES-1:0] zones = '0,
                                   bit back_to_back = 1'b1, int reset_word = -1);
    run_line(samples, firings, reset_word, back_to_back, MODE_IQ, decim, zones, ZONES'(rnd()),
             ZONES'(rnd()), 0, '0, late, '0, looks);
  endtask

  // B-mode line of plain firings, of a compound line when looks is set, or of
  // an STA line of one random zone when the mask is set
  task automatic run_bmode_line(int samples, decim_e decim, int looks = 0, bit late = 1'b0,
                                logic [MAX_RINGS-1:0] sta_mask = '0, bit back_to_back = 1'b1,
                                int reset_word = -1, logic [ZONES-1:0] zones = '0);
    logic [ZONES-1:0] pairs;
    logic [ZONES-1:0] inverts;
    pairs   = ZONES'(rnd());
    inverts = ZONES'(rnd());
    if (sta_mask != '0) begin
      zones   = ZONES'(1) << (rnd() % ZONES);
      pairs   = '0;
      inverts = '0;
    end
    run_line(samples, 1, reset_word, back_to_back, MODE_IQ, decim, zones, pairs, inverts, 0, '0,
             late, sta_mask, looks, 1'b1);
  endtask

  function automatic decim_e random_compound_decim();
    return (rnd() % 2 == 0) ? DECIM_4 : DECIM_8;
  endfunction

  function automatic logic [MAX_RINGS-1:0] random_sta_mask();
    return MAX_RINGS'(rnd_range(1, (1 << NUM_RINGS) - 1));
  endfunction

  task automatic drain();
    ready_mode = READY_RANDOM;
    while (expected_beats.size() != 0) @(negedge clk_i);
    repeat (5) @(negedge clk_i);
  endtask

  function automatic int random_samples();
    case (rnd() % 4)
      0: return LINE_MIN;
      1: return LINE_MAX;
      default: return LINE_STEP * rnd_range(LINE_MIN / LINE_STEP, LINE_MAX / LINE_STEP);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic   [MAX_RINGS-1:0] all_rings;
    logic   [MAX_RINGS-1:0] outer_ring;
    int                     samples;
    int                     firings;
    logic   [    ZONES-1:0] zones;
    int                     dropped;
    decim_e                 decim;
    logic   [   GATE_W-1:0] gate;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    all_rings  = MAX_RINGS'((1 << NUM_RINGS) - 1);
    outer_ring = MAX_RINGS'(1 << (NUM_RINGS - 1));
    rng_state  = 32'h9E37_79B9 ^ (seed * 32'h0001_0DCD);
    if (rng_state == 0) rng_state = 1;
    ready_state = rng_state ^ 32'h5bd1_e995;
    idle_inputs();
    meta_i = '0;
    line_overrange_i = '0;
    pri_late_i = 1'b0;
    m_axis_tready_i = 1'b0;

    // A falling edge of the reset, so the flops start from it and not from X
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk_i);

    // Back-to-back lines at full rate
    ready_mode = READY_ALWAYS;
    run_line(LINE_MAX, 1, -1, 1'b1);
    run_line(LINE_MIN, 2, -1, 1'b1);
    run_line(LINE_MAX - LINE_STEP, 1, -1, 1'b1);
    run_line(LINE_MIN + LINE_STEP, 4, -1, 1'b1);
    run_line(1040, 1, -1, 1'b1);

    // IQ lines of every factor, then RF again
    run_line(LINE_MAX, 1, -1, 1'b1, MODE_IQ, DECIM_2);
    run_line(LINE_MIN, 1, -1, 1'b1, MODE_IQ, DECIM_8);
    run_line(1040, 2, -1, 1'b1, MODE_IQ, DECIM_4);
    run_line(LINE_MAX, 1, -1, 1'b1, MODE_IQ, DECIM_8);
    run_line(LINE_MIN, 1, -1, 1'b1, MODE_IQ, DECIM_2);
    run_line(LINE_MIN, 1, -1, 1'b1);

    // 60 percent ready
    ready_mode = READY_RANDOM;
    for (int n = 0; n < 8; n++) begin
      samples = random_samples();
      firings = rnd_range(1, 4);
      run_line(samples, firings);
    end
    drain();

    // Pairs up to eight firings a line
    ready_mode = READY_RANDOM;
    run_line(LINE_MAX, 0, -1, 1'b1, MODE_RF, DECIM_2, 4'b1111, 4'b1111);
    run_line(LINE_MIN, 0, -1, 1'b1, MODE_RF, DECIM_2, 4'b0100, 4'b0100);
    run_line(1040, 0, -1, 1'b0, MODE_IQ, DECIM_4, 4'b1011, 4'b1010);
    run_line(LINE_MIN, 0, -1, 1'b1, MODE_IQ, DECIM_8, 4'b1111, 4'b1111);
    run_line(2048, 0, -1, 1'b0, MODE_RF, DECIM_2, 4'b0111, 4'b0001);
    drain();

    // Inverted pairs, alone and mixed with coded pairs, up to eight firings
    ready_mode = READY_RANDOM;
    run_line(LINE_MIN, 0, -1, 1'b1, MODE_RF, DECIM_2, 4'b0001, 4'b0000, 4'b0001);
    run_line(LINE_MAX, 0, -1, 1'b1, MODE_RF, DECIM_2, 4'b1111, 4'b0000, 4'b1111);
    run_line(1040, 0, -1, 1'b0, MODE_IQ, DECIM_4, 4'b1111, 4'b1010, 4'b0101);
    run_line(2048, 0, -1, 1'b0, MODE_RF, DECIM_2, 4'b1011, 4'b0001, 4'b1000);
    run_line(LINE_MIN, 0, -1, 1'b1, MODE_IQ, DECIM_8, 4'b0100, 4'b0000, 4'b0100);
    drain();

    // Doppler lines of both factors and every gate
    ready_mode = READY_RANDOM;
    for (int d = 0; d < 2; d++) begin
      for (int g = 0; g < 4; g++) begin
        decim = (d == 0) ? DECIM_4 : DECIM_8;
        run_line(doppler_samples(decim, GATE_W'(g)), rnd_range(1, 2), -1, 1'(rnd()), MODE_IQ, decim,
                 '0, '0, '0, rnd_range(2, MEMBERS_MAX), GATE_W'(g), 1'(rnd()));
      end
    end

    // The largest record from 16 members of eight firings, then a late line
    // and ordinary lines right after it
    run_line(LINE_MAX, 0, -1, 1'b1, MODE_IQ, DECIM_8, 4'b1111, 4'b1010, 4'b0101, MEMBERS_MAX, 2'd0,
             1'b1);
    run_line(2048, 1, -1, 1'b1, MODE_IQ, DECIM_4, '0, '0, '0, 2, 2'd3, 1'b1);
    run_line(LINE_MIN, 1, -1, 1'b1);
    run_line(LINE_MIN, 2, -1, 1'b1, MODE_IQ, DECIM_8, '0, '0, '0, 3, 2'd2, 1'b1);
    run_line(1040, 1, -1, 1'b1, MODE_IQ, DECIM_4);
    run_line(LINE_MIN, 1, -1, 1'b1, MODE_IQ, DECIM_8, '0, '0, '0, 2, 2'd3);
    drain();

    // STA lines of full and sparse masks in RF and IQ, between zoned lines
    ready_mode = READY_RANDOM;
    run_sta_line(LINE_MAX, all_rings);
    run_sta_line(LINE_MIN, outer_ring);
    run_line(LINE_MIN, 2, -1, 1'b1);
    run_sta_line(1040, all_rings & MAX_RINGS'(8'b0101_0101), MODE_IQ, DECIM_4, 1'b0);
    run_line(1040, 0, -1, 1'b1, MODE_IQ, DECIM_2, 4'b0110, 4'b0010);
    run_sta_line(2048, MAX_RINGS'(1), MODE_IQ, DECIM_8);
    run_line(LINE_MIN, 0, -1, 1'b1, MODE_RF, DECIM_2, 4'b1001, 4'b0000, 4'b1001);
    run_sta_line(LINE_MAX, all_rings & MAX_RINGS'(8'b1010_1010), MODE_IQ, DECIM_2);
    for (int n = 0; n < 8; n++) begin
      run_sta_line(random_samples(), random_sta_mask(), mode_e'(rnd() % 2), decim_e'(rnd() % 3),
                   1'(rnd()));
      if (rnd() % 2 == 0) run_line(random_samples(), rnd_range(1, 4), -1, 1'(rnd()));
    end
    drain();

    // Compound lines of both factors and both parities of M, between lines of
    // every other kind. M = 2 ends on one phase word alone, M = 3 on two.
    ready_mode = READY_RANDOM;
    run_compound_line(LINE_MIN, DECIM_8, 2);
    run_compound_line(LINE_MIN, DECIM_4, 3, 1'b1);
    run_compound_line(1040, DECIM_8, MEMBERS_MAX, 1'b1, 2);
    run_line(LINE_MIN, 2, -1, 1'b1);
    run_compound_line(2048, DECIM_4, 7, 1'b0, 1, 4'b0110, 1'b0);
    run_line(LINE_MIN, 1, -1, 1'b1, MODE_IQ, DECIM_8, '0, '0, '0, 3, 2'd1, 1'b1);
    run_compound_line(LINE_MIN, DECIM_8, 4, 1'b1);
    run_sta_line(1040, all_rings, MODE_IQ, DECIM_4);
    run_compound_line(1040, DECIM_4, 10);
    run_line(1040, 1, -1, 1'b1, MODE_IQ, DECIM_2);
    for (int n = 0; n < 8; n++) begin
      run_compound_line(random_samples(), random_compound_decim(), rnd_range(2, MEMBERS_MAX),
                        1'(rnd()), rnd_range(1, 2), '0, 1'(rnd()));
    end
    drain();

    // The largest record, 2,063 words from 16 looks of eight firings, at full
    // rate and then under random ready
    ready_mode = READY_ALWAYS;
    run_line(LINE_MAX, 0, -1, 1'b1, MODE_IQ, DECIM_4, 4'b1111, 4'b1010, 4'b0101, 0, '0, 1'b1, '0,
             MEMBERS_MAX);
    ready_mode = READY_RANDOM;
    run_line(LINE_MAX, 0, -1, 1'b1, MODE_IQ, DECIM_4, 4'b1111, 4'b1111, 4'b0000, 0, '0, 1'b0, '0,
             MEMBERS_MAX - 1);
    drain();

    // B-mode lines of every factor at full rate, 2,048 bytes down to 8, with
    // whole and padded last beats, between lines of other kinds
    ready_mode = READY_ALWAYS;
    run_bmode_line(LINE_MAX, DECIM_2);
    run_bmode_line(LINE_MIN, DECIM_8);
    run_bmode_line(LINE_MIN + LINE_STEP, DECIM_4);
    run_line(LINE_MIN, 1, -1, 1'b1, MODE_IQ, DECIM_2);
    run_bmode_line(1040, DECIM_8);
    run_bmode_line(LINE_MAX, DECIM_4);
    run_line(LINE_MIN, 1, -1, 1'b1);
    run_bmode_line(1040, DECIM_2);

    // Compound B-mode lines of both parities of M, STA and zoned B-mode lines
    // under random ready. M = 2 ends on two bytes alone, M = 3 on four.
    ready_mode = READY_RANDOM;
    run_bmode_line(LINE_MIN, DECIM_8, 2);
    run_bmode_line(LINE_MIN, DECIM_4, 3, 1'b1);
    run_bmode_line(1040, DECIM_8, MEMBERS_MAX, 1'b1);
    run_bmode_line(LINE_MAX, DECIM_4, MEMBERS_MAX - 1);
    run_compound_line(LINE_MIN, DECIM_8, 4);
    run_bmode_line(2048, DECIM_2, 0, 1'b0, all_rings);
    run_bmode_line(LINE_MIN, DECIM_8, 0, 1'b0, outer_ring, 1'b0);
    run_bmode_line(1040, DECIM_4, 0, 1'b0, '0, 1'b1, -1, 4'b1111);
    run_sta_line(LINE_MIN, all_rings, MODE_IQ, DECIM_8);
    for (int n = 0; n < 8; n++) begin
      if (rnd() % 3 == 0) begin
        run_bmode_line(random_samples(), random_compound_decim(), rnd_range(2, MEMBERS_MAX),
                       1'(rnd()), '0, 1'(rnd()));
      end else begin
        run_bmode_line(random_samples(), decim_e'(rnd() % 3), 0, 1'b0,
                       (rnd() % 3 == 0) ? random_sta_mask() : '0, 1'(rnd()));
      end
    end
    drain();

    // Full stop that fills the FIFO, drops whole lines and runs out of credit
    ready_mode = READY_STOP;
    run_line(LINE_MAX);
    run_line(LINE_MAX, 0, -1, 1'b0, MODE_RF, DECIM_2, 4'b1111, 4'b1111);
    run_line(2048);
    dropped = inverted_dropped;
    run_line(LINE_MAX, 0, -1, 1'b0, MODE_RF, DECIM_2, 4'b0110, 4'b0000, 4'b0110);
    check(inverted_dropped == dropped + 1, "the inverted line after a full stop must be dropped");
    dropped = doppler_dropped;
    run_line(LINE_MAX, 1, -1, 1'b0, MODE_IQ, DECIM_8, '0, '0, '0, 8, 2'd0, 1'b1);
    check(doppler_dropped == dropped + 1, "the Doppler line after a full stop must be dropped");
    dropped = sta_dropped;
    run_sta_line(LINE_MAX, MAX_RINGS'(8'b0000_1010), MODE_RF, DECIM_2, 1'b0);
    check(sta_dropped == dropped + 1, "the STA line after a full stop must be dropped");
    dropped = compound_dropped;
    run_compound_line(LINE_MAX, DECIM_4, 5, 1'b1, 1, '0, 1'b0);
    check(compound_dropped == dropped + 1, "the compound line after a full stop must be dropped");
    dropped = bmode_dropped;
    run_bmode_line(LINE_MAX, DECIM_2, 0, 1'b0, '0, 1'b0);
    check(bmode_dropped == dropped, "the B-mode line of 259 beats must fit the stopped FIFO");
    run_bmode_line(LINE_MAX, DECIM_4, 0, 1'b0, '0, 1'b0);
    run_bmode_line(LINE_MAX, DECIM_8, MEMBERS_MAX, 1'b1, '0, 1'b0);
    check(bmode_dropped == dropped + 2 && bmode_compound_dropped > 0,
          "the B-mode lines after a full stop must be dropped");
    while (credit_o) run_line(LINE_MIN, 1, -1, 1'b1);
    repeat (200) @(negedge clk_i);
    check(!credit_o && FIFO_BEATS - (promised - consumed) < RECORD_HDR,
          "credit stays low while the stream is stopped");
    drain();

    // The last line fits with no beat to spare
    ready_mode = READY_STOP;
    run_line(LINE_MAX);
    run_line(LINE_MIN);
    run_line(3088);
    check(!credit_o && promised - consumed == FIFO_BEATS, "FIFO filled exactly");
    drain();

    // B-mode admission at the exact beat count. After 1,994 beats a record of
    // 410 bytes needs 55 and is dropped, and then a compound record of 386
    // bytes, 52 beats, fills the FIFO exactly.
    ready_mode = READY_STOP;
    run_line(LINE_MAX);
    run_line(2048);
    run_line(LINE_MIN);
    run_bmode_line(3776, DECIM_2, 0, 1'b0, '0, 1'b0);
    check(promised - consumed == FIFO_BEATS - 54, "1,994 beats before the B-mode boundary");
    dropped = bmode_dropped;
    run_bmode_line(3280, DECIM_8, 0, 1'b0, '0, 1'b0);
    check(bmode_dropped == dropped + 1, "a B-mode record of 55 beats must not fit in 54");
    run_bmode_line(1536, DECIM_4, 2, 1'b0, '0, 1'b0);
    check(bmode_dropped == dropped + 1 && !credit_o && promised - consumed == FIFO_BEATS,
          "a compound B-mode record of 52 beats must fill the last 52");
    drain();

    // IQ admission against a stopped stream, the third line is dropped
    ready_mode = READY_STOP;
    run_line(LINE_MAX, 1, -1, 1'b0, MODE_IQ, DECIM_2);
    run_line(LINE_MAX, 1, -1, 1'b0, MODE_IQ, DECIM_4);
    run_line(LINE_MAX, 1, -1, 1'b0, MODE_IQ, DECIM_2);
    check(promised - consumed == record_beats(LINE_MAX) + record_beats(LINE_MAX / 2) + RECORD_HDR,
          "IQ records reserve 2N/D words");
    drain();

    // Reset in the middle of a line while the stream is stopped
    ready_mode = READY_STOP;
    run_line(2048);
    run_line(LINE_MAX, 1, 37);
    ready_mode = READY_RANDOM;
    run_line(LINE_MIN);
    run_line(LINE_MAX);
    drain();
    ready_mode = READY_STOP;
    run_sta_line(LINE_MIN, outer_ring);
    run_sta_line(LINE_MAX, MAX_RINGS'(8'b0001_0110), MODE_RF, DECIM_2, 1'b0, 21);
    ready_mode = READY_RANDOM;
    run_sta_line(LINE_MIN, all_rings);
    run_line(LINE_MIN);
    drain();
    ready_mode = READY_STOP;
    run_compound_line(LINE_MIN, DECIM_8, 4);
    run_compound_line(1040, DECIM_4, 9, 1'b1, 1, '0, 1'b1, 1040 / 4 + 2);
    ready_mode = READY_RANDOM;
    run_compound_line(LINE_MIN, DECIM_4, 6);
    run_compound_line(2048, DECIM_8, 3, 1'b0, 1, '0, 1'b1, 17);
    run_compound_line(LINE_MIN, DECIM_8, 2);
    run_line(LINE_MIN);
    drain();
    ready_mode = READY_STOP;
    run_bmode_line(LINE_MIN, DECIM_4);
    run_bmode_line(LINE_MAX, DECIM_2, 0, 1'b0, '0, 1'b1, 300);
    ready_mode = READY_RANDOM;
    run_bmode_line(LINE_MIN, DECIM_8, 3);
    run_bmode_line(1040, DECIM_4, 9, 1'b1, '0, 1'b1, 1040 / 4 + 2);
    run_bmode_line(LINE_MIN, DECIM_8);
    run_line(LINE_MIN);
    drain();

    // Random lines of every kind with random stops
    for (int n = 0; n < RANDOM_LINES; n++) begin
      case (rnd() % 4)
        0: ready_mode = READY_STOP;
        1: ready_mode = READY_ALWAYS;
        default: ready_mode = READY_RANDOM;
      endcase
      samples = random_samples();
      firings = rnd_range(1, 4);
      zones   = (rnd() % 2 == 0) ? ZONES'(rnd_range(1, 15)) : '0;
      if (rnd() % 4 == 0) begin
        decim = (rnd() % 2 == 0) ? DECIM_4 : DECIM_8;
        gate  = GATE_W'(rnd());
        run_line(doppler_samples(decim, gate), firings, -1, 1'(rnd()), MODE_IQ, decim, zones,
                 ZONES'(rnd()), ZONES'(rnd()), rnd_range(2, MEMBERS_MAX), gate, 1'(rnd()));
      end else if (rnd() % 4 == 0) begin
        run_compound_line(samples, random_compound_decim(), rnd_range(2, MEMBERS_MAX), 1'(rnd()),
                          firings, zones, 1'(rnd()));
      end else if (rnd() % 3 == 0) begin
        run_sta_line(samples, random_sta_mask(), mode_e'(rnd() % 2), decim_e'(rnd() % 3),
                     1'(rnd()));
      end else if (rnd() % 3 == 0) begin
        if (rnd() % 3 == 0) begin
          run_bmode_line(samples, random_compound_decim(), rnd_range(2, MEMBERS_MAX), 1'(rnd()), '0,
                         1'(rnd()), -1, zones);
        end else begin
          run_bmode_line(samples, (rnd() % 2 == 0) ? decim_e'(rnd() % 3) : DECIM_2, 0, 1'b0, '0,
                         1'(rnd()), -1, zones);
        end
      end else begin
        run_line(samples, firings, -1, 1'(rnd()), mode_e'(rnd() % 2), decim_e'(rnd() % 3), zones,
                 ZONES'(rnd()), ZONES'(rnd()));
      end
      if (rnd() % 6 == 0) begin
        ready_mode = READY_STOP;
        repeat (rnd_range(1, 3000)) @(negedge clk_i);
      end
    end
    drain();

    check(lines_admitted > 0 && lines_dropped > 0 && credit_low_cycles > 0, $sformatf(
          "coverage: %0d admitted, %0d dropped, %0d cycles without credit",
          lines_admitted,
          lines_dropped,
          credit_low_cycles
          ));
    check(most_firings == 2 * ZONES, $sformatf("coverage: up to %0d firings a line", most_firings));
    check(inverted_admitted > 0 && inverted_dropped > 0 && most_inverted_firings == 2 * ZONES,
          $sformatf(
          "coverage: inverted lines %0d admitted, %0d dropped, up to %0d firings",
          inverted_admitted,
          inverted_dropped,
          most_inverted_firings
          ));
    check(doppler_admitted > 0 && doppler_dropped > 0 && late_records > 0, $sformatf(
          "coverage: Doppler lines %0d admitted, %0d dropped, %0d late",
          doppler_admitted,
          doppler_dropped,
          late_records
          ));
    check(most_members == MEMBERS_MAX, $sformatf("coverage: up to %0d members", most_members));
    check(
        sta_admitted > 0 && sta_dropped > 0 && sta_iq_records > 0 && sta_single_ring > 0 &&
          sta_outer_ring && sta_all_rings,
        $sformatf(
        "coverage: STA lines %0d admitted (%0d IQ), %0d dropped, %0d of one ring",
        sta_admitted,
        sta_iq_records,
        sta_dropped,
        sta_single_ring
        ));
    check(
        sta_headers_read + sta_records_reset == sta_admitted + sta_dropped &&
          expected_sta.size() == 0 && other_headers_read > 0,
        $sformatf(
        "STA headers read %0d of %0d, %0d lost to a reset, %0d left, %0d other headers",
        sta_headers_read,
        sta_admitted + sta_dropped,
        sta_records_reset,
        expected_sta.size(),
        other_headers_read
        ));
    check(
        compound_admitted > 0 && compound_dropped > 0 && compound_late > 0 &&
              most_looks == MEMBERS_MAX,
        $sformatf(
        "coverage: compound lines %0d admitted, %0d dropped, %0d late, up to %0d looks",
        compound_admitted,
        compound_dropped,
        compound_late,
        most_looks
        ));
    check(
        compound_headers_read + compound_records_reset == compound_admitted + compound_dropped &&
          expected_compound.size() == 0 && compound_drops_read > 0,
        $sformatf(
        "compound headers read %0d of %0d (%0d drops), %0d lost to a reset, %0d left",
        compound_headers_read,
        compound_admitted + compound_dropped,
        compound_drops_read,
        compound_records_reset,
        expected_compound.size()
        ));
    for (int d = 0; d < 2; d++) begin
      for (int parity = 0; parity < 2; parity++) begin
        check(compound_shapes[d][parity], $sformatf(
              "coverage: no compound record with D %0d and M %s",
              (d == 0) ? 4 : 8,
              (parity == 0) ? "even" : "odd"
              ));
      end
    end
    check(
        bmode_admitted > 0 && bmode_dropped > 0 && bmode_compound_admitted > 0 &&
          bmode_compound_dropped > 0 && bmode_sta_admitted > 0 && bmode_padded > 0 &&
          bmode_whole > 0 && bmode_full_pair_cycles > 0,
        $sformatf(
        "coverage: B-mode lines %0d admitted (%0d compound, %0d STA, %0d padded, %0d whole), %0d dropped (%0d compound), %0d full pair cycles",
        bmode_admitted,
        bmode_compound_admitted,
        bmode_sta_admitted,
        bmode_padded,
        bmode_whole,
        bmode_dropped,
        bmode_compound_dropped,
        bmode_full_pair_cycles
        ));
    check(
        bmode_headers_read + bmode_records_reset == bmode_admitted + bmode_dropped &&
          expected_bmode.size() == 0 && bmode_drops_read > 0,
        $sformatf(
        "B-mode headers read %0d of %0d (%0d drops), %0d lost to a reset, %0d left",
        bmode_headers_read,
        bmode_admitted + bmode_dropped,
        bmode_drops_read,
        bmode_records_reset,
        expected_bmode.size()
        ));
    for (int d = 0; d < 3; d++) begin
      check(bmode_shapes[d], $sformatf("coverage: no B-mode record with D %0d", 2 << d));
    end
    for (int d = 0; d < 2; d++) begin
      for (int parity = 0; parity < 2; parity++) begin
        check(bmode_compound_shapes[d][parity], $sformatf(
              "coverage: no compound B-mode record with D %0d and M %s",
              (d == 0) ? 4 : 8,
              (parity == 0) ? "even" : "odd"
              ));
      end
    end
    for (int d = 1; d <= 2; d++) begin
      for (int g = 0; g < 4; g++) begin
        check(doppler_shapes[d][g], $sformatf(
              "coverage: no Doppler record with D %0d and G %0d", 2 << d, 1 << g));
      end
    end
    $display("tb_packer: %0d lines admitted, %0d dropped", lines_admitted, lines_dropped);
    $display("tb_packer: %0d STA lines admitted, %0d dropped, %0d STA headers read back",
             sta_admitted, sta_dropped, sta_headers_read);
    $display("tb_packer: %0d compound lines admitted, %0d dropped, %0d compound headers read back",
             compound_admitted, compound_dropped, compound_headers_read);
    $display("tb_packer: %0d B-mode lines admitted, %0d dropped, %0d B-mode headers read back",
             bmode_admitted, bmode_dropped, bmode_headers_read);
    $display("tb_packer: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule

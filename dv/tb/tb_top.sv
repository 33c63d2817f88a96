// =============================================================================
// tb_top.sv : top-level testbench of the beamformer
// =============================================================================

module tb_top
  import alb_pkg::*;
  import alb_reg_pkg::*;
  import alb_tb_pkg::*;
#(
    parameter alb_pkg::build_e BUILD = alb_pkg::BUILD_LARGE
);

  localparam int NUM_RINGS = rings_of(BUILD);
  localparam int SPC = spc_of(BUILD);
  localparam int HALF_PERIOD = 8;
  localparam int DRAIN_LIMIT = 400000;

  // ---------------------------------------------------------------------------
  // Clock, reset and cycle count
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;
  longint watchdog_limit;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever begin
      #(HALF_PERIOD);
      cycle = cycle + 1;
      clk   = 1'b1;
      #(HALF_PERIOD);
      clk = 1'b0;
    end
  end

  initial begin
    watchdog_limit = 2_000_000;
    forever begin
      @(posedge clk);
      if (cycle > watchdog_limit) begin
        check(0, $sformatf("watchdog expired at cycle %0d", cycle));
        summary();
        $fatal(1, "tb_top: watchdog expired at cycle %0d", cycle);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pins
  // ---------------------------------------------------------------------------
  logic [  APB_ADDR_W-1:0]                       paddr;
  logic                                          psel;
  logic                                          penable;
  logic                                          pwrite;
  logic [  APB_DATA_W-1:0]                       pwdata;
  logic [APB_DATA_W/8-1:0]                       pstrb;
  logic [             2:0]                       pprot;
  logic                                          pready;
  logic [  APB_DATA_W-1:0]                       prdata;
  logic                                          pslverr;
  logic                                          enc_a;
  logic                                          enc_b;
  logic                                          enc_index;
  logic [   NUM_RINGS-1:0][SPC-1:0][  ADC_W-1:0] adc_data;
  logic [   NUM_RINGS-1:0][SPC-1:0]              adc_ovr;
  logic [   NUM_RINGS-1:0][SPC-1:0][PULSE_W-1:0] tx_pulse;
  logic [      AXIS_W-1:0]                       tdata;
  logic                                          tvalid;
  logic                                          tready;
  logic                                          tlast;
  logic                                          irq;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  // A synthesized netlist is built for one build and has no parameter
  alb_top #(
`ifndef ALB_NETLIST
      .BUILD(BUILD)
`endif
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .paddr_i        (paddr),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .enc_a_i        (enc_a),
      .enc_b_i        (enc_b),
      .enc_index_i    (enc_index),
      .adc_data_i     (adc_data),
      .adc_ovr_i      (adc_ovr),
      .tx_pulse_o     (tx_pulse),
      .m_axis_tdata_o (tdata),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tlast_o (tlast),
      .irq_o          (irq)
  );

  // ---------------------------------------------------------------------------
  // Bus-functional models
  // ---------------------------------------------------------------------------
  tb_apb_driver #(
      .NUM_RINGS(NUM_RINGS)
  ) u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .paddr_o  (paddr),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  tb_encoder u_encoder (
      .clk_i      (clk),
      .cycle_i    (cycle),
      .enc_a_o    (enc_a),
      .enc_b_o    (enc_b),
      .enc_index_o(enc_index)
  );

  tb_front_end #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_front_end (
      .clk_i     (clk),
      .cycle_i   (cycle),
      .adc_data_o(adc_data),
      .adc_ovr_o (adc_ovr)
  );

  tb_pulser_monitor #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_pulser (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .cycle_i   (cycle),
      .tx_pulse_i(tx_pulse)
  );

  tb_stream_sink u_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cycle_i (cycle),
      .tdata_i (tdata),
      .tvalid_i(tvalid),
      .tready_o(tready),
      .tlast_i (tlast)
  );

  tb_cover u_cover (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .paddr_i  (paddr),
      .psel_i   (psel),
      .penable_i(penable),
      .pwrite_i (pwrite),
      .pwdata_i (pwdata),
      .pstrb_i  (pstrb),
      .pready_i (pready),
      .pslverr_i(pslverr),
      .tdata_i  (tdata),
      .tvalid_i (tvalid),
      .tready_i (tready),
      .tlast_i  (tlast)
  );

  // ---------------------------------------------------------------------------
  // Ports in reset
  // ---------------------------------------------------------------------------
  // codes 00 and 10 are both off, so only bit 0 of each code may not be set
  localparam logic [NUM_RINGS-1:0][SPC-1:0][PULSE_W-1:0] PULSE_ACTIVE_BITS = {
    (NUM_RINGS * SPC) {2'b01}
  };

  longint reset_edges;

  initial reset_edges = 0;

  always @(posedge clk) if (rst_n === 1'b0) reset_edges++;

  // Sampled on both clock edges, because the reset is asserted at any point of
  // the period and must act at once.
  property in_reset_p(logic quiet);
    !rst_n |-> quiet === 1'b1;
  endproperty

  reset_apb_rise_a :
  assert property (@(posedge clk) in_reset_p(pready === 1'b0 && pslverr === 1'b0))
  else check(0, $sformatf("in reset: pready %b pslverr %b", pready, pslverr));
  reset_apb_fall_a :
  assert property (@(negedge clk) in_reset_p(pready === 1'b0 && pslverr === 1'b0))
  else check(0, $sformatf("in reset: pready %b pslverr %b", pready, pslverr));

  reset_stream_rise_a :
  assert property (@(posedge clk) in_reset_p(tvalid === 1'b0))
  else check(0, $sformatf("in reset: m_axis_tvalid %b", tvalid));
  reset_stream_fall_a :
  assert property (@(negedge clk) in_reset_p(tvalid === 1'b0))
  else check(0, $sformatf("in reset: m_axis_tvalid %b", tvalid));

  reset_pulse_rise_a :
  assert property (@(posedge clk) in_reset_p((tx_pulse & PULSE_ACTIVE_BITS) === '0))
  else check(0, $sformatf("in reset: tx_pulse 0x%0h", tx_pulse));
  reset_pulse_fall_a :
  assert property (@(negedge clk) in_reset_p((tx_pulse & PULSE_ACTIVE_BITS) === '0))
  else check(0, $sformatf("in reset: tx_pulse 0x%0h", tx_pulse));

  reset_irq_rise_a :
  assert property (@(posedge clk) in_reset_p(irq === 1'b0))
  else check(0, $sformatf("in reset: irq %b", irq));
  reset_irq_fall_a :
  assert property (@(negedge clk) in_reset_p(irq === 1'b0))
  else check(0, $sformatf("in reset: irq %b", irq));

  // ---------------------------------------------------------------------------
  // Models and scoreboard state
  // ---------------------------------------------------------------------------
  tb_ref_model         model;
  tb_scan_model        scan;
  string               test_name;
  string               build_name;
  string               capture_dir;
  int                  seed;
  int                  passed;
  int                  failed;
  int                  error_reports;
  int                  report_limit;

  tb_line              expected_lines    [$];
  tb_line              admit_pending     [$];
  int                  records_checked;
  int                  lines_checked;
  int                  drops_checked;
  int                  unsure_drops;
  int                  drops_since_reset;
  int                  overrange_lines;
  int                  comp_sat_lines;
  bit                  keep_seen;
  tb_line              seen_lines        [$];
  longint              seen_words        [$] [];
  logic         [63:0] seen_trailer      [$];
  logic         [63:0] seen_header       [$];
  logic         [63:0] seen_place        [$];
  logic         [63:0] drop_header       [$];
  logic         [63:0] drop_place        [$];
  tb_line              fired_log         [$];
  longint              reserved_beats;
  longint              popped_base;

  // unsure lines not yet resolved by their record, and the room of each decision
  tb_line              unsure_lines      [$];
  longint              unsure_rooms      [$];

  // encoder count of the block is the pin position less this offset
  longint              count_offset;
  int                  pending_filter;

  // Scatterers placed for every fired line, depth in output samples. The
  // harmonic amplitude and the lateral offset count only with echo_transmit,
  // and an entry missing from their queues is 0. The lateral offset is in the
  // unit of the ring radius, a sample of one-way travel.
  real                 scatter_depth     [$];
  real                 scatter_amp       [$];
  real                 scatter_harm      [$];
  real                 scatter_lateral   [$];
  real                 shot_motion;
  bit                  echo_transmit;

  // Motion from the T0 of the line's first firing, in output samples and ring
  // radii per cycle. A scatterer echoes up to member scatter_last_member, or
  // in every member when that entry is -1 or missing.
  real                 scatter_axial     [$];
  real                 scatter_drift     [$];
  int                  scatter_last_member[$];

  // firings of later members waiting for their echoes
  tb_line              echo_lines        [$];
  int                  echo_firings      [$];

  bit                  test_started;
  bit                  test_finished;

  // capture of the accuracy test
  bit                  capture_on;
  int                  capture_count;

  initial begin
    model             = new(NUM_RINGS, SPC, null);
    scan              = new(NUM_RINGS, SPC, model);
    passed            = 0;
    failed            = 0;
    error_reports     = 0;
    report_limit      = 40;
    records_checked   = 0;
    lines_checked     = 0;
    drops_checked     = 0;
    unsure_drops      = 0;
    drops_since_reset = 0;
    overrange_lines   = 0;
    comp_sat_lines    = 0;
    keep_seen         = 0;
    pending_filter    = -1;
    reserved_beats    = 0;
    popped_base       = 0;
    capture_on        = 0;
    capture_count     = 0;
    shot_motion       = 0.0;
    echo_transmit     = 0;
    test_started      = 0;
    test_finished     = 0;
    rst_n             = 1'b0;

    // A falling edge before the first clock edge, so that a two-state start
    // applies the reset at once as well.
    #1;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
  end

  // Mismatches are printed, not raised, because Verilator stops at the first
  // $error and the summary line must still appear.
  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (error_reports < report_limit) begin
        error_reports++;
        $display("[%0d] tb_top %s %s: error: %s", cycle, test_name, build_name, what);
      end
    end
  endfunction

  function automatic void summary();
    int total_passed = passed + u_apb.passed + u_pulser.passed + u_sink.passed;
    int total_failed = failed + u_apb.failed + u_pulser.failed + u_sink.failed;
    $display("tb_top %s %s: %0d passed, %0d failed", test_name, build_name, total_passed,
             total_failed);
    failed = total_failed;
  endfunction

  // ---------------------------------------------------------------------------
  // Encoder, scan and line bookkeeping
  // ---------------------------------------------------------------------------
  // pins read here are the levels that the next rising edge samples
  always @(negedge clk) begin
    if (rst_n === 1'b1 && model.history != null) begin
      scan.fifo_room = FIFO_BEATS - (reserved_beats - (u_sink.beats - popped_base));
      scan.tick(cycle + 1, enc_a, enc_b, enc_index);
      while (scan.fired.size() > 0) begin
        automatic tb_line line = scan.fired.pop_front();
        expected_lines.push_back(line);
        fired_log.push_back(line);
        admit_pending.push_back(line);
        u_pulser.add_line(line);
        place_echoes(line);
      end
      decide_admission();
    end
  end

  // Member 0 is placed when the line fires. The echoes of a later member are
  // placed shortly before it starts, because the front end sums every echo it
  // holds on every sample and an ensemble would hold them all at once.
  localparam int ECHO_LEAD = 16;

  function automatic void place_echoes(tb_line line);
    foreach (line.firings[j]) begin
      if (line.firings[j].member == 0) place_firing_echoes(line, j);
      else begin
        echo_lines.push_back(line);
        echo_firings.push_back(j);
      end
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      echo_lines.delete();
      echo_firings.delete();
    end
    while (echo_lines.size() > 0 &&
           echo_lines[0].firings[echo_firings[0]].t0_cycle <= cycle + ECHO_LEAD) begin
      place_firing_echoes(echo_lines[0], echo_firings[0]);
      void'(echo_lines.pop_front());
      void'(echo_firings.pop_front());
    end
  end

  function automatic bit scatter_heard(int i, tb_firing firing);
    return i >= scatter_last_member.size() || scatter_last_member[i] < 0 ||
        firing.member <= scatter_last_member[i];
  endfunction

  // A still scatterer keeps its depth exactly, because 0.0 times the time is 0.0.
  function automatic real scatter_depth_at(int i, real elapsed);
    real speed = (i < scatter_axial.size()) ? scatter_axial[i] : 0.0;
    return scatter_depth[i] + speed * elapsed;
  endfunction

  function automatic real scatter_lateral_at(int i, real elapsed);
    real lateral = (i < scatter_lateral.size()) ? scatter_lateral[i] : 0.0;
    real speed = (i < scatter_drift.size()) ? scatter_drift[i] : 0.0;
    return lateral + speed * elapsed;
  endfunction

  function automatic void place_firing_echoes(tb_line line, int index);
    tb_firing firing = line.firings[index];
    real elapsed = real'(firing.t0_cycle - line.firings[0].t0_cycle);
    if (echo_transmit) begin
      place_transmit_echoes(line, index, elapsed);
      return;
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      real rho = $sqrt(real'(line.cfg.rho_sq[r]) / 256.0);
      real sag_value = real'(line.cfg.sag[r]) / 16.0;
      foreach (scatter_depth[i]) begin
        real depth = scatter_depth_at(i, elapsed);
        real position = u_front_end.arrival(depth, rho, sag_value);
        if (!scatter_heard(i, firing)) continue;

        // the transmit leg of an STA firing runs from its own ring, not from the axis
        if (firing.sta) begin
          int t = firing.tx_ring;
          position += u_front_end.arrival(depth, $sqrt(real'(line.cfg.rho_sq[t]) / 256.0),
                                          real'(line.cfg.sag[t]) / 16.0) - depth;
        end
        u_front_end.add_echo(r, firing.t0_cycle, line.cfg.rx_origin[firing.zone], position,
                             scatter_amp[i]);
      end
    end
  endfunction

  // With u_front_end.two_way every ring hears the transmit of every ring, each
  // leg along its own path and each transmit at its own delay, so the arrival
  // is counted from T0 and not from the receive origin. Otherwise each ring
  // hears only its own transmit, taken as focused on the axis at the
  // scatterer's depth, and the harmonic squares the received echo, which is
  // exact only on the axis.
  function automatic void place_transmit_echoes(tb_line line, int index, real elapsed);
    tb_config cfg = line.cfg;
    tb_firing firing = line.firings[index];
    int transmit[MAX_RINGS][];
    for (int r = 0; r < NUM_RINGS; r++) transmitted(line, index, r, transmit[r]);

    if (u_front_end.two_way) begin
      foreach (scatter_depth[i]) begin
        real harmonic = (i < scatter_harm.size()) ? scatter_harm[i] : 0.0;
        if (!scatter_heard(i, firing)) continue;
        u_front_end.two_way_begin(scatter_depth_at(i, elapsed),
                               scatter_lateral_at(i, elapsed) + real'(index) * shot_motion);
        for (int r = 0; r < NUM_RINGS; r++)
          u_front_end.two_way_ring(r, $sqrt(real'(cfg.rho_sq[r]) / 256.0),
                                   real'(cfg.sag[r]) / 16.0,
                                   SPC * firing.t0_cycle + model.transmit_delay(cfg, firing, r),
                                   transmit[r]);
        u_front_end.two_way_end(scatter_amp[i], harmonic);
      end
      return;
    end

    for (int r = 0; r < NUM_RINGS; r++) begin
      real rho = $sqrt(real'(cfg.rho_sq[r]) / 256.0);
      real sag_value = real'(cfg.sag[r]) / 16.0;
      foreach (scatter_depth[i]) begin
        real harmonic = (i < scatter_harm.size()) ? scatter_harm[i] : 0.0;
        real depth = scatter_depth_at(i, elapsed);
        real spread[$];
        if (!scatter_heard(i, firing)) continue;
        u_front_end.path_spread(depth, scatter_lateral_at(i, elapsed) + real'(index) * shot_motion,
                                rho, sag_value, spread);
        u_front_end.add_transmit_echo(r, firing.t0_cycle, cfg.rx_origin[firing.zone],
                                      u_front_end.arrival(depth, rho, sag_value), spread,
                                      transmit[r], scatter_amp[i], harmonic);
      end
    end
  endfunction

  // pulser values (+1, -1, 0) of one ring and firing from the ring's own
  // transmit start, cut where the next firing of the line starts
  function automatic void transmitted(tb_line line, int index, int ring, output int transmit[]);
    tb_config cfg = line.cfg;
    tb_firing firing = line.firings[index];
    int       z = firing.zone;
    int       count = firing.coded ? cfg.code_span(z) : cfg.played_length(cfg.pattern[z]);
    longint   start = SPC * firing.t0_cycle + model.transmit_delay(cfg, firing, ring);
    longint   cut = start + count;
    if (index + 1 < line.firings.size()) cut = SPC * line.firings[index+1].t0_cycle;
    transmit = new[count];
    foreach (transmit[i]) begin
      int value = chip_value(model.tx_code(line, firing, ring, start + i));
      transmit[i] = (start + i < cut && value != CHIP_RESERVED) ? value : 0;
    end
  endfunction

  // The FIFO is modelled by whole-record reservations at the first payload word.
  // A room within a few beats of the record size is accepted either way, because
  // the cycle of that word against the pops of the sink is not fixed.
  function automatic void decide_admission();
    while (admit_pending.size() > 0 && admit_pending[0].admit_cycle <= cycle) begin
      tb_line line = admit_pending.pop_front();
      longint room = FIFO_BEATS - (reserved_beats - (u_sink.beats - popped_base));
      predict_admission(line, room, unsure_lines.size());
      reserved_beats += line.dropped ? RECORD_HDR : line.cfg.record_beats();
      if (line.drop_unsure) begin
        unsure_lines.push_back(line);
        unsure_rooms.push_back(room);
      end
    end
  endfunction

  // The first `earlier` unsure lines may still go either way, so the room
  // spans every outcome of theirs, and the line is unsure if that span
  // reaches its window.
  function automatic void predict_admission(tb_line line, longint room, int earlier);
    longint low = room;
    longint high = room;
    int size = line.cfg.record_beats();
    for (int i = 0; i < earlier; i++) begin
      int flip = unsure_lines[i].cfg.record_beats() - RECORD_HDR;
      if (unsure_lines[i].dropped) low -= flip;
      else high += flip;
    end
    line.dropped = room < size;
    line.drop_unsure = (low - size < 8) && (size - high <= 8);
  endfunction

  // Takes the outcome of the oldest unsure line from its record, moves its
  // reservation to match, and decides again every later unsure line at its
  // room less the reservations moved ahead of it.
  function automatic void resolve_admission(tb_line line, bit seen_drop);
    int flip = line.cfg.record_beats() - RECORD_HDR;
    longint change = (line.dropped == seen_drop) ? 0 : seen_drop ? -flip : flip;
    int i = 0;
    check(unsure_lines.size() > 0 && unsure_lines[0] == line, $sformatf(
          "line %0d: unsure admission resolved out of order", line.number));
    if (unsure_lines.size() == 0 || unsure_lines[0] != line) return;
    line.dropped = seen_drop;
    reserved_beats += change;
    void'(unsure_lines.pop_front());
    void'(unsure_rooms.pop_front());

    while (i < unsure_lines.size()) begin
      tb_line later = unsure_lines[i];
      bit dropped = later.dropped;
      unsure_rooms[i] -= change;
      predict_admission(later, unsure_rooms[i], i);
      if (later.dropped != dropped) begin
        longint own = (later.cfg.record_beats() - RECORD_HDR) * (later.dropped ? -1 : 1);
        reserved_beats += own;
        change += own;
      end
      if (later.drop_unsure) i++;
      else begin
        unsure_lines.delete(i);
        unsure_rooms.delete(i);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    while (u_sink.records.size() > 0) begin
      automatic logic [AXIS_W-1:0] seen[$];
      seen = u_sink.records.pop_front();
      check_record(seen);
    end
  end

  task automatic check_record(ref logic [AXIS_W-1:0] seen[$]);
    tb_line line;
    logic [AXIS_W-1:0] expected[$];
    bit seen_drop;
    int mismatches = 0;
    records_checked++;
    if (expected_lines.size() == 0) begin
      check(0, $sformatf(
            "record of %0d beats with no fired line (beat 0 = 0x%016h)", seen.size(), seen[0]));
      return;
    end
    line = expected_lines.pop_front();
    seen_drop = seen.size() == RECORD_HDR && seen[0][3:0] == REC_DROP;
    if (line.drop_unsure) begin
      unsure_drops++;
      resolve_admission(line, seen_drop);
    end
    model.expected_record(line, expected, capture_on);
    if (model.history_lost)
      check(0, $sformatf("line %0d: pins no longer held by the history", line.number));
    u_cover.code_record(line, model.flag_comp_sat, line.cfg.compound && model.flush_sat);
    u_cover.bmode_record(line, model);
    if (capture_on && !line.dropped) write_capture(line, seen);
    if (line.dropped) begin
      drops_checked++;
      drops_since_reset++;
    end else begin
      lines_checked++;
      if (model.flag_over != 0) overrange_lines++;
      if (model.flag_comp_sat) comp_sat_lines++;
    end
    // a B-mode record is kept as its bytes, one word each
    if (keep_seen && !line.dropped && seen.size() == expected.size()) begin
      longint words[];
      if (line.cfg.bmode) begin
        int bytes[];
        payload_bytes(seen, line.cfg.bytes(), bytes);
        words = new[bytes.size()];
        foreach (bytes[i]) words[i] = bytes[i];
      end else payload_words(seen, line.cfg.words(), words);
      seen_lines.push_back(line);
      seen_words.push_back(words);
      seen_trailer.push_back(seen[$]);
      seen_header.push_back(seen[0]);
      seen_place.push_back(seen[1]);
    end
    if (keep_seen && line.dropped && seen.size() == RECORD_HDR) begin
      drop_header.push_back(seen[0]);
      drop_place.push_back(seen[1]);
    end
    if (seen.size() != expected.size()) begin
      check(0, $sformatf(
            "line %0d (zones 0x%0h, N %0d, %s): %0d beats, expected %0d, beat 0 0x%016h expected 0x%016h",
            line.number,
            line.cfg.zone_mask,
            line.cfg.samples,
            line.dropped ? "drop" : "line",
            seen.size(),
            expected.size(),
            seen[0],
            expected[0]
            ));
      return;
    end
    foreach (expected[b]) begin
      if (seen[b] !== expected[b]) begin
        mismatches++;
        if (mismatches <= 4)
          check(0, $sformatf(
                "line %0d (zones 0x%0h, N %0d) beat %0d of %0d: 0x%016h, expected 0x%016h%s",
                line.number,
                line.cfg.zone_mask,
                line.cfg.samples,
                b,
                expected.size(),
                seen[b],
                expected[b],
                describe_beat(
                    line, b, seen, expected
                )
                ));
      end
    end
    check(mismatches == 0, $sformatf("line %0d: %0d beats differ", line.number, mismatches));
    if (mismatches > 0 && (line.cfg.coded_mask() != 0 || line.cfg.inverted_mask() != 0))
      $display("%s", code_summary(line));
    if (mismatches > 0 && (line.cfg.doppler || line.cfg.compound))
      $display("%s", doppler_summary(line));
    if (mismatches > 0 && line.cfg.compound) $display("%s", compound_summary(line));
    if (mismatches > 0 && line.cfg.sta) $display("%s", sta_summary(line));
    if (mismatches > 0 && line.cfg.bmode) $display("%s", bmode_summary(line));
  endtask

  // detector settings of a B-mode line, printed with a mismatch
  function automatic string bmode_summary(tb_line line);
    tb_config cfg = line.cfg;
    string text = $sformatf("  line %0d: B-mode A %0d F %0d, D %0d, C %0d, %0d bytes, gains",
                            line.number, cfg.bmode_slope, cfg.bmode_floor, cfg.factor(),
                            cfg.cells(), cfg.bytes());
    foreach (cfg.gain[j]) text = {text, $sformatf(" %0d", cfg.gain[j])};
    return text;
  endfunction

  // transmit mask, shift and firings of an STA line, printed with a mismatch
  function automatic string sta_summary(tb_line line);
    tb_config cfg = line.cfg;
    string text = $sformatf(
        "  line %0d: STA mask 0x%02h shift %0d, zone %0d rx_origin %0d, N %0d, dead time %0d",
        line.number,
        cfg.sta_mask,
        cfg.sta_shift,
        line.firings[0].zone,
        cfg.rx_origin[line.firings[0].zone],
        cfg.samples,
        cfg.dead_time
    );
    foreach (line.firings[j])
      text = {text, $sformatf(
              "\n  firing %0d: ring %0d, T0 cycle %0d, last word cycle %0d",
              j,
              line.firings[j].tx_ring,
              line.firings[j].t0_cycle,
              line.firings[j].last_word_cycle
              )};
    return text;
  endfunction

  // code set and firings of a line, printed with a mismatch
  function automatic string code_summary(tb_line line);
    tb_config cfg = line.cfg;
    string text = $sformatf("  line %0d: N %0d, blank guard %0d, dead time %0d", line.number,
                            cfg.samples, cfg.blank_guard, cfg.dead_time);
    for (int z = 0; z < ZONES; z++) begin
      if (!cfg.zone_mask[z]) continue;
      text = {text, $sformatf(
              "\n  zone %0d: S %0d B %0d rx_origin %0d pattern %0d (length %0d) coded %0b paired %0b inverted %0b n %0d L %0d shift %0d",
              z,
              cfg.start_depth[z],
              cfg.blend_len[z],
              cfg.rx_origin[z],
              cfg.pattern[z],
              cfg.length[cfg.pattern[z]],
              cfg.coded[z],
              cfg.paired[z],
              cfg.inverted[z],
              cfg.chips[z],
              cfg.chip_len[z],
              cfg.comp_shift[z]
              )};
    end
    foreach (line.firings[j])
      text = {text, $sformatf(
              "\n  firing %0d: zone %0d shot %s, T0 cycle %0d, last word cycle %0d, E %0d",
              j,
              line.firings[j].zone,
              line.firings[j].inverted ? "B inverted" : line.firings[j].shot_b ? "B" : "A",
              line.firings[j].t0_cycle,
              line.firings[j].last_word_cycle,
              line.firings[j].end_sample
              )};
    return text;
  endfunction

  // ensemble and member starts, printed with a mismatch
  function automatic string doppler_summary(tb_line line);
    tb_config cfg = line.cfg;
    string text = $sformatf(
        "  line %0d: Doppler M %0d K %0d G %0d D %0d N %0d PRI %0d taps %0d %0d %0d %0d, late %0b",
        line.number,
        cfg.ensemble,
        cfg.wall,
        cfg.gate_cells(),
        cfg.factor(),
        cfg.samples,
        cfg.pri,
        cfg.wall_tap[0],
        cfg.wall_tap[1],
        cfg.wall_tap[2],
        cfg.wall_tap[3],
        line.pri_late
    );
    foreach (line.member_start[m])
      text = {text, $sformatf(
              "\n  member %0d: start %0d, due %0d, ready %0d",
              m,
              line.member_start[m],
              line.member_due[m],
              line.member_ready[m]
              )};
    return text;
  endfunction

  // window, shift and phases of a compound line, printed with a mismatch
  function automatic string compound_summary(tb_line line);
    tb_config cfg = line.cfg;
    string text = $sformatf(
        "  line %0d: compound M %0d, window %0d .. %0d, h %0d, rotation %s",
        line.number,
        cfg.ensemble,
        cfg.window_start,
        cfg.window_end,
        cfg.compound_shift,
        cfg.rotate_off ? "off" : "on"
    );
    for (int m = 1; m < model.applied.size(); m++)
      text = {text, $sformatf(
              "\n  look %0d: P (%0d, %0d), theta %0d, Theta %0d, w (%0d, %0d)",
              m,
              model.estimate_re[m],
              model.estimate_im[m],
              model.look_angle[m],
              model.applied[m],
              model.phasor_c[m],
              model.phasor_s[m]
              )};
    return text;
  endfunction

  function automatic string describe_beat(tb_line line, int b, logic [AXIS_W-1:0] seen[$],
                                          logic [AXIS_W-1:0] expected[$]);
    int first;
    longint seen_words[], expected_words[];
    if (b < RECORD_HDR || b == expected.size() - 1) return "";
    if (line.cfg.bmode) return bmode_beat(line, b, seen, expected);
    first = ((b - RECORD_HDR) * AXIS_W) / PAYLOAD_W;
    payload_words(seen, first + 1, seen_words);
    payload_words(expected, first + 1, expected_words);
    if (line.cfg.compound && first >= 2 * line.cfg.cells())
      return $sformatf(
          " (Theta %0d: %0d, expected %0d)",
          first - 2 * line.cfg.cells() + 1,
          seen_words[first],
          expected_words[first]
      );
    if (line.cfg.compound)
      return $sformatf(
          " (cell %0d %s: %0d, expected %0d)",
          first / 2,
          (first % 2) ? "Q" : "I",
          seen_words[first],
          expected_words[first]
      );
    if (line.cfg.doppler)
      return $sformatf(
          " (cell %0d word %0d: %0d, expected %0d)",
          first / DOP_WORDS,
          first % DOP_WORDS,
          seen_words[first],
          expected_words[first]
      );
    return $sformatf(
        " (sample %0d: %0d, expected %0d)", first, seen_words[first], expected_words[first]
    );
  endfunction

  // first byte of the beat that differs, with the detector's steps for a pair
  function automatic string bmode_beat(tb_line line, int b, logic [AXIS_W-1:0] seen[$],
                                       logic [AXIS_W-1:0] expected[$]);
    int first = (b - RECORD_HDR) * BMODE_BEAT_BYTES;
    int cells = line.cfg.cells();
    int seen_bytes[], expected_bytes[];
    payload_bytes(seen, line.cfg.bytes(), seen_bytes);
    payload_bytes(expected, line.cfg.bytes(), expected_bytes);
    for (int i = first; i < first + BMODE_BEAT_BYTES && i < line.cfg.bytes(); i++) begin
      if (seen_bytes[i] == expected_bytes[i]) continue;
      if (i >= cells)
        return $sformatf(" (Theta %0d byte %0d: %0d, expected %0d)", (i - cells) / 2 + 1,
                         (i - cells) % 2, seen_bytes[i], expected_bytes[i]);
      if (model.bmode_power.size() != cells) break;
      return $sformatf(
          " (pair %0d at depth %0d: byte %0d, expected %0d from p %0d, lambda %0d, G %0d)",
          i,
          i * line.cfg.factor(),
          seen_bytes[i],
          expected_bytes[i],
          model.bmode_power[i],
          model.bmode_log[i],
          model.bmode_depth_gain[i]
      );
    end
    return " (padding)";
  endfunction

  // ---------------------------------------------------------------------------
  // Capture for the float model
  // ---------------------------------------------------------------------------
  function automatic void write_capture(tb_line line, ref logic [AXIS_W-1:0] seen[$]);
    string name = $sformatf("%s/line_%s_%04d.json", capture_dir, build_name, capture_count++);
    int file = $fopen(name, "w");
    tb_config cfg = line.cfg;
    int z = line.firings[0].zone;
    longint words[];
    if (file == 0) begin
      check(0, $sformatf("cannot open %s", name));
      return;
    end
    $fwrite(file, "{\n  \"build\": \"%s\",\n  \"rings\": %0d,\n  \"spc\": %0d,\n", build_name,
            NUM_RINGS, SPC);
    $fwrite(file, "  \"samples\": %0d,\n  \"tone_freq\": %0.6f,\n  \"acq_first\": %0d,\n",
            cfg.samples, u_front_end.tone_freq, ACQ_FIRST);
    $fwrite(file, "  \"rho_sq\": [%s],\n", join_ring(cfg.rho_sq));
    $fwrite(file, "  \"sag\": [%s],\n", join_ring(cfg.sag));
    $fwrite(file, "  \"join\": [%s],\n", join_ring_int(cfg.join_depth, 0));
    $fwrite(file, "  \"ramp\": [%s],\n", join_ring_int(cfg.ramp_len, 0));
    $fwrite(file, "  \"ramp_inc\": [%s],\n", join_ring_int(cfg.ramp_len, 1));
    $fwrite(file, "  \"coef\": [\n");
    for (int p = 0; p < PHASES; p++) begin
      string row = "";
      for (int t = 0; t < TAPS; t++)
      row = {row, $sformatf("%0d%s", cfg.coef[z][p][t], (t < TAPS - 1) ? ", " : "")};
      $fwrite(file, "    [%s]%s\n", row, (p < PHASES - 1) ? "," : "");
    end
    $fwrite(file, "  ],\n  \"acq\": [\n");
    for (int r = 0; r < NUM_RINGS; r++) begin
      $fwrite(file, "    [");
      foreach (model.acq_capture[r][i])
      $fwrite(
          file, "%0d%s", model.acq_capture[r][i], (i < model.acq_capture[r].size() - 1) ? ", " : ""
      );
      $fwrite(file, "]%s\n", (r < NUM_RINGS - 1) ? "," : "");
    end
    payload_words(seen, cfg.samples, words);
    $fwrite(file, "  ],\n  \"out\": [");
    for (int i = 0; i < cfg.samples; i++)
    $fwrite(file, "%0d%s", words[i], (i < cfg.samples - 1) ? ", " : "");
    $fwrite(file, "]\n}\n");
    $fclose(file);
  endfunction

  function automatic string join_ring(longint values[MAX_RINGS]);
    string text = "";
    for (int r = 0; r < NUM_RINGS; r++)
    text = {text, $sformatf("%0d%s", values[r], (r < NUM_RINGS - 1) ? ", " : "")};
    return text;
  endfunction

  function automatic string join_ring_int(int values[MAX_RINGS], bit as_inc);
    string text = "";
    for (int r = 0; r < NUM_RINGS; r++)
    text = {
      text,
      $sformatf("%0d%s", as_inc ? ramp_inc(values[r]) : values[r], (r < NUM_RINGS - 1) ? ", " : "")
    };
    return text;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Asserted at a random point inside the period and released one unit after
  // a rising edge, which is the synchronous release the block asks for.
  task automatic apply_reset(int cycles, bit keep_aligned = 1);
    int offset;

    // Never on the falling edge, where the monitors sample the pins that the
    // reset is about to clear
    offset = $urandom_range(2 * HALF_PERIOD - 3) + 1;
    if (offset >= HALF_PERIOD) offset++;
    @(posedge clk);
    #(offset);

    // A record whose last beat was taken at the edge before the reset is
    // whole, but the scoreboard would only see it at the next falling edge.
    while (u_sink.records.size() > 0) begin
      automatic logic [AXIS_W-1:0] seen[$];
      seen = u_sink.records.pop_front();
      check_record(seen);
    end
    rst_n = 1'b0;
    expected_lines.delete();
    admit_pending.delete();
    u_sink.flush();
    u_pulser.flush();
    u_front_end.clear_echoes();
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    scan.reset(cycle);
    count_offset      = u_encoder.position;
    reserved_beats    = 0;
    popped_base       = u_sink.beats;
    unsure_lines.delete();
    unsure_rooms.delete();
    drops_since_reset = 0;
    overrange_lines   = 0;
    u_apb.shadow.reset();
    u_apb.scan_dirty = 0;
    fired_log.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Configuration helpers
  // ---------------------------------------------------------------------------
  function automatic void sinc_bank(output int coef[PHASES][TAPS], input real gain);
    real pi = 3.14159265358979;
    for (int p = 0; p < PHASES; p++) begin
      real taps[TAPS];
      real total = 0.0;
      for (int t = 0; t < TAPS; t++) begin
        real x = real'(t) - 3.0 - real'(p) / 16.0;
        real sinc = (x == 0.0) ? 1.0 : $sin(pi * x) / (pi * x);
        real window = 0.42 + 0.5 * $cos(pi * x / 4.5) + 0.08 * $cos(2.0 * pi * x / 4.5);
        taps[t] = sinc * window;
        total += taps[t];
      end
      for (int t = 0; t < TAPS; t++)
      coef[p][t] = int'($floor(gain * 32768.0 * taps[t] / total + 0.5));
    end
  endfunction

  task automatic load_banks(bit perturb);
    int coef[PHASES][TAPS];
    for (int b = 0; b < BANKS; b++) begin
      sinc_bank(coef, 0.9);
      if (perturb) foreach (coef[p, t]) coef[p][t] += $urandom_range(800) - 400;
      u_apb.bf_load_fd(b, coef);
    end
  endtask

  task automatic load_patterns();
    int code[PATTERN_LEN_MAX];
    int choice;
    for (int p = 0; p < PATTERNS; p++) begin
      for (int i = 0; i < PATTERN_LEN_MAX; i++) begin
        choice = $urandom_range(2);
        case (choice)
          0: code[i] = PULSE_OFF;
          1: code[i] = PULSE_POS;
          default: code[i] = PULSE_NEG;
        endcase
      end
      code[0] = PULSE_POS;
      u_apb.bf_pattern(p, (p == 0) ? 0 : $urandom_range(1, PATTERN_LEN_MAX), code);
    end
  endtask

  // legal ring geometry on the register grid
  function automatic void random_geometry(int ring, output longint rho_sq, output longint sag);
    if (ring == 0 && $urandom_range(1)) begin
      rho_sq = 0;
      sag    = -longint'($urandom_range(400));
    end else begin
      rho_sq = RHO_SQ_MIN + longint'($urandom_range(3 * RHO_SQ_MIN));
      sag    = longint'($urandom_range(2400)) - 1200;
    end
  endfunction

  task automatic random_rings();
    for (int r = 0; r < NUM_RINGS; r++) begin
      longint rho_sq, sag;
      random_geometry(r, rho_sq, sag);
      u_apb.bf_ring(r, rho_sq, sag, $urandom_range(60), $urandom_range(40));
    end
  endtask

  task automatic random_zone(int zone, int start_depth, int blend_len);
    int delays[MAX_RINGS];
    foreach (delays[r]) delays[r] = $urandom_range(160);
    u_apb.bf_zone(zone, delays, $urandom_range(PATTERNS - 1), start_depth, blend_len,
                  $urandom_range(400));
  endtask

  task automatic random_deskew();
    for (int r = 0; r < NUM_RINGS; r++) begin
      int value = $urandom_range(DESKEW_MAX);
      u_apb.bf_deskew(r, value);
      u_front_end.latency[r] = value;
    end
  endtask

  // zones of a line with ascending starts and no overlapping crossfades
  task automatic random_zones(int samples, int count, output int mask);
    int zones[$];
    int previous_start = 0;
    int previous_blend = 0;
    mask = 0;
    while (zones.size() < count) begin
      int z = $urandom_range(ZONES - 1);
      if (!mask[z]) begin
        mask |= 1 << z;
        zones.push_back(z);
      end
    end
    zones.sort();
    foreach (zones[j]) begin
      int start_depth = 0;
      int blend_len = 0;
      if (j > 0) begin
        int low = (j == 1) ? 1 : previous_start + previous_blend;
        int high = samples - (count - j) * 8;
        if (low <= previous_start) low = previous_start + 1;
        start_depth = $urandom_range(high, low);
        blend_len   = $urandom_range((samples - start_depth) / (count - j + 1) + 1);
      end
      random_zone(zones[j], start_depth, blend_len);
      previous_start = start_depth;
      previous_blend = blend_len;
    end
  endtask

  task automatic scan_table(int first, int spacing, int count, bit bidirectional);
    longint entries[$];
    for (int i = 0; i < count; i++) entries.push_back(first + spacing * i);
    u_apb.bf_scan(entries, bidirectional);
  endtask

  // LINE_MODE keeps the shadow's mode and decimation, so call this after bf_line
  task automatic set_doppler(int ensemble, int gate, int wall, int pri, int taps[WALL_TAPS],
                             bit enable = 1);
    tb_config shadow = u_apb.shadow;
    shadow.doppler  = enable;
    shadow.ensemble = ensemble & 'h1F;
    shadow.gate     = gate & 3;
    shadow.wall     = wall & 3;
    shadow.pri      = pri & ((1 << PRI_W) - 1);
    foreach (taps[j]) shadow.wall_tap[j] = int'(sign_extend(taps[j], WALL_COEF_W));
    u_apb.write(REG_LINE_MODE, shadow.line_mode_word());
    u_apb.write(REG_DOPPLER_CONFIG, shadow.doppler_config_word());
    u_apb.write(REG_DOPPLER_PRI, shadow.register_value(REG_DOPPLER_PRI));
    for (int j = 0; j < WALL_TAPS; j++) begin
      logic [APB_ADDR_W-1:0] address = REG_DOPPLER_TAP + 16'(4 * j);
      u_apb.write(address, shadow.register_value(address));
    end
  endtask

  // LINE_MODE keeps the shadow's other fields, so call this after bf_line
  task automatic set_sta(int mask, int shift, bit enable = 1);
    tb_config shadow = u_apb.shadow;
    shadow.sta       = enable;
    shadow.sta_mask  = mask & shadow.ring_mask();
    shadow.sta_shift = shift & 3;
    u_apb.write(REG_LINE_MODE, shadow.line_mode_word());
    u_apb.write(REG_LINE_STA, shadow.line_sta_word());
  endtask

  // LINE_MODE keeps the shadow's other fields, so call this after bf_line
  task automatic set_bmode(int slope, int floor_level, int gains[GAIN_POINTS], bit enable = 1);
    tb_config shadow = u_apb.shadow;
    shadow.bmode       = enable;
    shadow.bmode_slope = slope & ((1 << BMODE_SLOPE_W) - 1);
    shadow.bmode_floor = floor_level & ((1 << BMODE_FLOOR_W) - 1);
    foreach (gains[j]) shadow.gain[j] = int'(sign_extend(gains[j], GAIN_W));
    u_apb.write(REG_LINE_MODE, shadow.line_mode_word());
    u_apb.write(REG_BMODE, shadow.bmode_word());
    for (int j = 0; j < GAIN_POINTS; j++) begin
      logic [APB_ADDR_W-1:0] address = TBL_GAIN + 16'(4 * j);
      u_apb.write(address, shadow.register_value(address));
    end
  endtask

  // Uncoded zone of an STA line, the only one in the zone mask. Its transmit
  // delays, start and blend are random, because the line must ignore them.
  task automatic sta_zone(int zone, int pattern, int rx_origin);
    int delays[MAX_RINGS];
    foreach (delays[r]) delays[r] = $urandom_range(160);
    u_apb.bf_zone(zone, delays, pattern, $urandom_range(400), $urandom_range(400), rx_origin);
    clear_code(zone);
  endtask

  // STA line of one zone with the shadow's rings, banks and patterns
  task automatic sta_line(int samples, int zone, int pattern, int mask, int shift, int rx_origin,
                          int dead_time = 0, int blank_guard = 0, int mode = 0, int decim = 0,
                          int nco = 0);
    sta_zone(zone, pattern, rx_origin);
    u_apb.bf_line(samples, 1 << zone, 0, dead_time, blank_guard, mode, decim, nco);
    set_sta(mask, shift);
  endtask

  // commit with scanning disabled, applied once STATUS.BUSY clears
  task automatic commit_now();
    longint armed_cycle;
    u_apb.bf_commit(armed_cycle);
    scan.arm_commit(u_apb.shadow, armed_cycle, u_apb.scan_dirty);
    u_apb.scan_dirty = 0;
    scan.apply_now(cycle);
  endtask

  // commit left armed for the sequencer to apply at a frame end
  task automatic commit_armed();
    longint armed_cycle;
    u_apb.bf_commit(armed_cycle, 0);
    scan.arm_commit(u_apb.shadow, armed_cycle, u_apb.scan_dirty);
    u_apb.scan_dirty = 0;
  endtask

  task automatic set_scan(bit enable);
    u_apb.write(REG_CTRL, 32'(enable) << CTRL_SCAN_ENABLE);
    scan.set_enabled(enable);
  endtask

  task automatic set_reverse_distance(int distance);
    u_apb.write(REG_ENC_REVERSE, 32'(distance));
    scan.reverse_distance = distance;
  endtask

  task automatic set_filter(int filter);
    u_apb.write(REG_ENC_FILTER, 32'(filter));
    scan.filter = filter;
  endtask

  // load the count from ENC_PRESET while the encoder rests
  task automatic preset_count(longint value);
    u_apb.write(REG_ENC_PRESET, 32'(value & 24'hFF_FFFF));
    u_apb.write(REG_CMD, 32'(1 << CMD_ENC_PRESET));
    scan.load_count(value);
    count_offset = u_encoder.position - value;
  endtask

  // ---------------------------------------------------------------------------
  // Motion
  // ---------------------------------------------------------------------------
  // the model count trails the pins by the decoder latency, so use the pins
  function automatic bit next_step_crosses(int direction);
    longint count_now = u_encoder.position - count_offset;
    longint count_next = count_now + direction;
    for (int i = 0; i < scan.active.scan_count; i++) begin
      if (direction > 0 && count_next == scan.active.scan[i]) return 1;
      if (direction < 0 && count_now == scan.active.scan[i]) return 1;
    end
    return 0;
  endfunction

  // Steps towards the target. Before a step that crosses an entry it waits until
  // the previous line is done and its minimum period has passed.
  task automatic travel(longint target, int period, int jitter = 0, int stop_after = -1,
                        int margin = 40);
    while (u_encoder.position != target) begin
      int direction = (target > u_encoder.position) ? 1 : -1;
      bit crosses = next_step_crosses(direction);
      if (stop_after >= 0 && scan.count_fired >= stop_after) break;
      if (crosses) begin
        while (scan.last_fired != null &&
               (cycle + TX_TO_DECODE <= scan.last_fired.done_cycle + margin ||
                cycle + TX_TO_DECODE - scan.last_fired.decode_cycle <=
                scan.active.min_period + margin))
        @(posedge clk);
      end
      u_encoder.step(direction);
      u_encoder.hold(period - 1 + ((jitter > 0) ? $urandom_range(jitter) : 0));

      // the model decides a crossing only when the decoder sees it
      if (crosses) u_encoder.hold(TX_TO_DECODE + 2);
    end
    u_encoder.hold(TX_TO_DECODE + 4);
  endtask

  task automatic wait_records(int limit = DRAIN_LIMIT);
    longint start = cycle;
    while (expected_lines.size() > 0 || (scan.last_fired != null &&
                                         cycle <= scan.last_fired.done_cycle)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        check(0, $sformatf(
              "%0d records missing after %0d cycles (next line %0d)",
              expected_lines.size(),
              limit,
              expected_lines[0].number
              ));
        expected_lines.delete();
        break;
      end
    end
    repeat (20) @(posedge clk);
    #1;
  endtask

  // ---------------------------------------------------------------------------
  // Common set-up
  // ---------------------------------------------------------------------------
  task automatic base_setup(int samples, int zone_count, int table_size = 32, int spacing = 4,
                            bit bidirectional = 0, int mode = 0, int decim = 0, int nco = 0);
    int mask;
    load_banks(1);
    load_patterns();
    random_rings();
    random_deskew();
    random_zones(samples, zone_count, mask);
    u_apb.bf_line(samples, mask, 0, $urandom_range(8), $urandom_range(12), mode, decim, nco);
    scan_table(8, spacing, table_size, bidirectional);
    commit_now();
    set_reverse_distance(3);
  endtask

  task automatic clear_scatterers();
    scatter_depth.delete();
    scatter_amp.delete();
    scatter_harm.delete();
    scatter_lateral.delete();
    scatter_axial.delete();
    scatter_drift.delete();
    scatter_last_member.delete();
  endtask

  task automatic add_scatterer(real depth, real amplitude, real harmonic = 0.0, real lateral = 0.0);
    // align the side queues with scatterers pushed without them
    while (scatter_harm.size() > scatter_depth.size()) void'(scatter_harm.pop_back());
    while (scatter_lateral.size() > scatter_depth.size()) void'(scatter_lateral.pop_back());
    while (scatter_harm.size() < scatter_depth.size()) scatter_harm.push_back(0.0);
    while (scatter_lateral.size() < scatter_depth.size()) scatter_lateral.push_back(0.0);
    scatter_depth.push_back(depth);
    scatter_amp.push_back(amplitude);
    scatter_harm.push_back(harmonic);
    scatter_lateral.push_back(lateral);
  endtask

  // scatterer with motion, speeds per cycle
  task automatic add_mover(real depth, real amplitude, real axial_speed, real lateral = 0.0,
                           real lateral_speed = 0.0, int last_member = -1);
    int count = scatter_depth.size();
    while (scatter_harm.size() > count) void'(scatter_harm.pop_back());
    while (scatter_lateral.size() > count) void'(scatter_lateral.pop_back());
    while (scatter_axial.size() > count) void'(scatter_axial.pop_back());
    while (scatter_drift.size() > count) void'(scatter_drift.pop_back());
    while (scatter_last_member.size() > count) void'(scatter_last_member.pop_back());
    while (scatter_harm.size() < count) scatter_harm.push_back(0.0);
    while (scatter_lateral.size() < count) scatter_lateral.push_back(0.0);
    while (scatter_axial.size() < count) scatter_axial.push_back(0.0);
    while (scatter_drift.size() < count) scatter_drift.push_back(0.0);
    while (scatter_last_member.size() < count) scatter_last_member.push_back(-1);
    scatter_depth.push_back(depth);
    scatter_amp.push_back(amplitude);
    scatter_harm.push_back(0.0);
    scatter_lateral.push_back(lateral);
    scatter_axial.push_back(axial_speed);
    scatter_drift.push_back(lateral_speed);
    scatter_last_member.push_back(last_member);
  endtask

  task automatic source_random();
    u_front_end.random_data = 1;
    clear_scatterers();
  endtask

  task automatic source_echoes(int count, real amplitude, int samples);
    u_front_end.random_data = 0;
    u_front_end.noise       = 6.0;
    clear_scatterers();
    for (int i = 0; i < count; i++) begin
      int whole = 16 + $urandom_range(samples - 32);
      int sixteenths = $urandom_range(15);
      int percent = $urandom_range(100);
      scatter_depth.push_back(real'(whole) + real'(sixteenths) / 16.0);
      scatter_amp.push_back(amplitude * (0.5 + 0.005 * real'(percent)));
    end
  endtask

  // sweeps through the table and back, one line per crossing that may fire
  task automatic run_lines(int lines, int period, bit both_ways = 0, int jitter = 0);
    int goal = scan.count_fired + lines;
    int n = scan.active.scan_count;
    longint offset = count_offset;
    longint low = scan.active.scan[0] - 4 + offset;
    longint high = scan.active.scan[n-1] + 4 + offset;
    int idle_sweeps = 0;
    while (scan.count_fired < goal) begin
      int fired_before = scan.count_fired;
      longint target;
      if (u_encoder.position >= high) target = low;
      else if (u_encoder.position <= low) target = high;
      else target = scan.reverse ? low : high;
      travel(target, (both_ways || target == high) ? period : 2, jitter, goal);
      if (scan.count_fired == fired_before) idle_sweeps++;
      if (idle_sweeps > 4) begin
        check(0, $sformatf(
              "no line fires (count %0d, armed %0b, enabled %0b)",
              scan.count,
              scan.armed,
              scan.enabled
              ));
        break;
      end
    end
  endtask

  // pattern 1 pulses ring 0 at T0, so the first active pulser word is C_T0
  task automatic pulse_marker();
    int code[PATTERN_LEN_MAX];
    foreach (code[i]) code[i] = (i < 4) ? PULSE_POS : PULSE_OFF;
    u_apb.bf_pattern(1, 4, code);
    for (int z = 0; z < ZONES; z++) begin
      int delays[MAX_RINGS];
      foreach (delays[r]) delays[r] = (r == 0) ? 0 : $urandom_range(60) + 8;
      u_apb.bf_zone(z, delays, 1, u_apb.shadow.start_depth[z], u_apb.shadow.blend_len[z],
                    u_apb.shadow.rx_origin[z]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "tb_tests.svh"
  `include "tb_tests_coded.svh"
  `include "tb_tests_doppler.svh"
  `include "tb_tests_sta.svh"
  `include "tb_tests_linedone.svh"
  `include "tb_tests_sta_reset.svh"
  `include "tb_tests_sta_scan.svh"
  `include "tb_tests_sta_data.svh"
  `include "tb_tests_compound.svh"
  `include "tb_tests_bmode.svh"
  `include "tb_tests_bmode_data.svh"
  `include "tb_tests_mode_mix.svh"
  `include "tb_tests_bmode_regs.svh"
  `include "tb_tests_bmode_scan.svh"
  `include "tb_tests_bmode_reset.svh"
  `include "tb_tests_apb.svh"
  `include "tb_figures.svh"

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    int lines_fired, dropped, overranged, refused;
    build_name = (BUILD == BUILD_LARGE) ? "large" : "small";
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rf_single_zone";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("capture_dir=%s", capture_dir)) capture_dir = ".";
    void'($value$plusargs("report_limit=%d", report_limit));
    process::self().srandom(seed);
    $display("tb_top %s %s: seed %0d", test_name, build_name, seed);

    // the BFMs build their objects at time 0
    #1;
    model.history  = u_front_end.history;
    u_pulser.model = model;

    apply_reset(5);
    if (known_test(test_name) || known_doppler_test(test_name) || known_sta_test(test_name) ||
        known_linedone_test(test_name) || known_sta_reset_test(test_name) ||
        known_sta_scan_test(test_name) || known_sta_data_test(test_name) ||
        known_compound_test(test_name) || known_bmode_test(test_name) ||
        known_bmode_data_test(test_name) || known_mode_mix_test(test_name) ||
        known_bmode_regs_test(test_name) || known_bmode_scan_test(test_name) ||
        known_bmode_reset_test(test_name) || known_apb_test(test_name)) begin
      test_started = 1;
      wait (test_finished);
    end else check(0, $sformatf("unknown test %s", test_name));

    wait_records();
    check(expected_lines.size() == 0, "records outstanding at the end");
    check(reset_edges > 0, "no clock edge sampled the ports in reset");
    final_counters();
    summary();
    if (failed > 0) $fatal(1, "tb_top %s %s failed", test_name, build_name);
    $finish;
  end

endmodule

// =============================================================================
// tb_tests_bmode_scan.svh : B-mode lines in the scan and on the stream
// =============================================================================

// ---------------------------------------------------------------------------
// Timing counts
// ---------------------------------------------------------------------------
localparam int BMODE_SCAN_STEP         = 19;
localparam int BMODE_SCAN_START        = 3;
localparam int BMODE_SCAN_FIRE_TO_T0   = 4;
localparam int BMODE_SCAN_RF_WORD      = 2;
localparam int BMODE_SCAN_PAIR         = 13;
localparam int BMODE_SCAN_TAIL         = 14;
localparam int BMODE_SCAN_COMPOUND     = 64;
localparam int BMODE_SCAN_DETECTOR     = 16;
localparam int BMODE_SCAN_DONE_RF      = 22;
localparam int BMODE_SCAN_DONE_IQ      = 34;
localparam int BMODE_SCAN_DONE_FLUSH   = 83;
localparam int BMODE_SCAN_PERIOD       = 20;
localparam int BMODE_SCAN_LINE_CYCLES  = 2000;

// line done of the STA example of section 4.18, from its decision
localparam int BMODE_SCAN_STA_EXAMPLE_LARGE = 9024;
localparam int BMODE_SCAN_STA_EXAMPLE_SMALL = 11124;

localparam int BMODE_SCAN_IQ            = 0;
localparam int BMODE_SCAN_COMPOUND_KIND = 1;
localparam int BMODE_SCAN_STA           = 2;
localparam int BMODE_SCAN_RF            = 3;

// output word 0 of an uncoded firing at the blender, from C_T0 + floor(rx_origin / SPC)
function automatic int bmode_scan_blender();
  return (BUILD == BUILD_LARGE) ? 97 : 168;
endfunction

// Firing times of a line decided in `decision`, every zone uncoded. Gives the
// C_T0 of every firing and the cycle of the last output word of the last one.
function automatic void bmode_scan_firings(tb_config cfg, longint decision, ref longint t0s[$],
                                           output longint last_word);
  int zones[$];
  int rings[$];
  longint first_start = decision + BMODE_SCAN_START;
  longint start = first_start;
  int looks = cfg.compound ? cfg.ensemble : 1;
  t0s.delete();
  last_word = 0;
  for (int z = 0; z < ZONES; z++) if (cfg.zone_mask[z]) zones.push_back(z);
  for (int r = 0; r < NUM_RINGS; r++) if (cfg.sta_mask[r]) rings.push_back(r);
  for (int m = 0; m < looks; m++) begin
    int firings = cfg.sta ? rings.size() : zones.size();
    longint due = first_start + longint'(m) * cfg.pri;
    if (m > 0 && due > start) start = due;
    for (int j = 0; j < firings; j++) begin
      int zone = cfg.sta ? zones[0] : zones[j];
      int end_sample = cfg.samples;
      longint t0 = start + BMODE_SCAN_FIRE_TO_T0;
      if (!cfg.sta && j < firings - 1) begin
        end_sample = cfg.start_depth[zones[j+1]] + cfg.blend_len[zones[j+1]];
        if (end_sample > cfg.samples) end_sample = cfg.samples;
      end
      last_word = t0 + cfg.rx_origin[zone] / SPC + bmode_scan_blender() +
          (end_sample + SPC - 1) / SPC - 1;
      t0s.push_back(t0);
      start = last_word + cfg.dead_time + 1;
    end
  end
endfunction

function automatic longint bmode_scan_tail(tb_config cfg);
  if (cfg.mode != MODE_IQ) return 0;
  return (3 * cfg.factor() - 1) / SPC;
endfunction

// cycle P of the last IQ pair of the line's last look at the Doppler processor
function automatic longint bmode_scan_last_pair(tb_config cfg, longint last_word);
  return last_word + BMODE_SCAN_TAIL + bmode_scan_tail(cfg);
endfunction

function automatic longint bmode_scan_done(tb_config cfg, longint last_word);
  longint last_pair = bmode_scan_last_pair(cfg, last_word);
  if (cfg.compound)
    return last_pair + BMODE_SCAN_DONE_FLUSH + cfg.cells() + cfg.ensemble / 2;
  if (cfg.mode == MODE_IQ) return last_word + BMODE_SCAN_DONE_IQ + bmode_scan_tail(cfg);
  return last_word + BMODE_SCAN_DONE_RF;
endfunction

// first payload word, or byte, of the record at the line packer
function automatic longint bmode_scan_first_payload(tb_config cfg, longint last_word);
  longint word0 = last_word - (cfg.samples / SPC - 1);
  if (cfg.compound)
    return bmode_scan_last_pair(cfg, last_word) + BMODE_SCAN_COMPOUND + BMODE_SCAN_DETECTOR;
  if (cfg.mode == MODE_IQ)
    return word0 + (4 * cfg.factor() - 1) / SPC + BMODE_SCAN_PAIR + BMODE_SCAN_DETECTOR;
  return word0 + BMODE_SCAN_RF_WORD + BMODE_SCAN_DETECTOR;
endfunction

// Byte n of a B-mode record at the line packer: the cycle of its pair, or
// of its phase word, which leaves the Doppler processor two a cycle
function automatic longint bmode_scan_byte_cycle(tb_config cfg, longint last_word, int n);
  longint word0 = last_word - (cfg.samples / SPC - 1);
  int cells = cfg.cells();
  int factor = cfg.factor();
  longint flush = bmode_scan_last_pair(cfg, last_word) + BMODE_SCAN_COMPOUND + BMODE_SCAN_DETECTOR;
  if (!cfg.compound)
    return word0 + (n * factor + 4 * factor - 1) / SPC + BMODE_SCAN_PAIR + BMODE_SCAN_DETECTOR;
  if (n < cells) return flush + n;
  return flush + cells + (n - cells) / 4;
endfunction

function automatic longint bmode_scan_line_done(tb_config cfg, longint decision);
  longint t0s[$];
  longint last_word;
  bmode_scan_firings(cfg, decision, t0s, last_word);
  return bmode_scan_done(cfg, last_word);
endfunction

// The counts above against the STA example of section 4.18: an RF line of
// 4,096 samples from every ring, no receive origin and no dead time
function automatic void bmode_scan_example_check();
  tb_config cfg = new(NUM_RINGS);
  longint expected = (BUILD == BUILD_LARGE) ? BMODE_SCAN_STA_EXAMPLE_LARGE :
      BMODE_SCAN_STA_EXAMPLE_SMALL;
  cfg.samples      = LINE_MAX;
  cfg.mode         = MODE_RF;
  cfg.zone_mask    = 1;
  cfg.sta          = 1;
  cfg.sta_mask     = (1 << NUM_RINGS) - 1;
  cfg.rx_origin[0] = 0;
  cfg.dead_time    = 0;
  check(bmode_scan_line_done(cfg, 0) == expected, $sformatf(
        "the counts put line done of the STA example at D + %0d, the specification at D + %0d",
        bmode_scan_line_done(cfg, 0), expected));
endfunction

// ---------------------------------------------------------------------------
// Record beats at the pins
// ---------------------------------------------------------------------------
longint bmode_scan_first_beat [int];
longint bmode_scan_last_beat  [int];
bit     bmode_scan_open;
int     bmode_scan_number;
int     bmode_scan_beat_line  [$];
longint bmode_scan_beat_cycle [$];

always @(negedge clk) begin
  if (rst_n !== 1'b1) bmode_scan_open = 0;
  else if (tvalid === 1'b1) begin
    if (!bmode_scan_open) begin
      bmode_scan_open   = 1;
      bmode_scan_number = int'(tdata[63:32]);
      bmode_scan_first_beat[bmode_scan_number] = cycle;
    end
    if (tready === 1'b1) begin
      bmode_scan_beat_line.push_back(bmode_scan_number);
      bmode_scan_beat_cycle.push_back(cycle);
    end
    if (tready === 1'b1 && tlast === 1'b1) begin
      bmode_scan_last_beat[bmode_scan_number] = cycle;
      bmode_scan_open = 0;
    end
  end
end

// ---------------------------------------------------------------------------
// Sets
// ---------------------------------------------------------------------------
task automatic bmode_scan_common();
  load_banks(1);
  load_patterns();
  random_rings();
  random_deskew();
  source_random();
  set_reverse_distance(3);
  set_filter(0);
endtask

task automatic bmode_scan_detector(bit flag);
  int gains[GAIN_POINTS];
  foreach (gains[j]) gains[j] = int'($urandom_range(16000)) - 8000;
  set_bmode($urandom_range(4095), 12000 + $urandom_range(20000), gains, flag);
endtask

// Shadow set of one kind, uncoded, every firing marked at its C_T0 on the
// pulser pins. A compound set takes a PRI `slack` cycles past a look, or 0
// when `slack` is negative, so that every look after the first is late.
task automatic bmode_scan_set(int kind, bit flag, int samples, int decim, int looks = 2,
                              int slack = 0, int zone_count = 1, int min_period = 0);
  int taps[WALL_TAPS];
  int mask;
  foreach (taps[j]) taps[j] = 0;
  set_doppler(2, 0, 0, 0, taps, 0);
  set_compound(2, 0, 0, 1, 0, 0, 0);
  set_sta(0, 0, 0);
  if (kind == BMODE_SCAN_STA) begin
    int rings = sta_random_mask($urandom_range(NUM_RINGS, 2));
    int zone = $urandom_range(ZONES - 1);
    sta_line(samples, zone, 1, rings, sta_shift_for(rings), $urandom_range(40),
             $urandom_range(12), $urandom_range(12), MODE_IQ, decim, $urandom_range(16'hFFFF));
    linedone_marker(1 << zone);
    u_apb.bf_line(samples, 1 << zone, min_period, u_apb.shadow.dead_time,
                  u_apb.shadow.blank_guard, MODE_IQ, decim, u_apb.shadow.nco);
    set_sta(rings, sta_shift_for(rings));
  end else begin
    random_zones(samples, zone_count, mask);
    linedone_marker(mask);
    u_apb.bf_line(samples, mask, min_period, $urandom_range(12), $urandom_range(12),
                  (kind == BMODE_SCAN_RF) ? MODE_RF : MODE_IQ, decim, $urandom_range(16'hFFFF));
    if (kind == BMODE_SCAN_COMPOUND_KIND) begin
      int cells = samples / (2 << decim);
      int duration = int'(doppler_member_cycles(u_apb.shadow));
      int first = $urandom_range(cells - 1);
      set_compound(looks, (slack < 0) ? 0 : duration + slack, first,
                   $urandom_range(cells, first + 1), $urandom_range(COMPOUND_SHIFT_MAX),
                   $urandom_range(1));
    end
  end
  bmode_scan_detector(flag);
  check(u_apb.shadow.causes(NUM_RINGS) == 0, $sformatf(
        "set of kind %0d, B-mode %0b, is refused by the model, causes 0x%0h", kind, flag,
        u_apb.shadow.causes(NUM_RINGS)));
endtask

// ---------------------------------------------------------------------------
// Crossings
// ---------------------------------------------------------------------------
// One forward step onto the next count, sampled first in cycle `sample_edge`.
// Gives the decision cycle of the step.
task automatic bmode_scan_step_at(string what, longint sample_edge, output longint decision);
  if (cycle > sample_edge - 2)
    check(0, $sformatf("%s: cycle %0d is past the sampling edge %0d", what, cycle, sample_edge));
  while (cycle < sample_edge - 2) @(posedge clk);
  u_encoder.step(1);
  decision = u_encoder.last_step_cycle + BMODE_SCAN_STEP;
  check(u_encoder.last_step_cycle == sample_edge, $sformatf(
        "%s: step sampled first in cycle %0d, intended %0d", what, u_encoder.last_step_cycle,
        sample_edge));
endtask

// forward onto a count from just below it, once the line before is over
task automatic bmode_scan_fire(string what, longint count, output longint decision,
                               output tb_line line);
  int fired_before = scan.count_fired;
  line = null;
  travel(count - 1 + count_offset, 4);
  while (scan.last_fired != null &&
         (cycle + TX_TO_DECODE <= scan.last_fired.done_cycle + STA_SCAN_MARGIN ||
          cycle + TX_TO_DECODE - scan.last_fired.decode_cycle <=
          scan.active.min_period + STA_SCAN_MARGIN))
  @(posedge clk);
  u_encoder.step(1);
  decision = u_encoder.last_step_cycle + BMODE_SCAN_STEP;
  u_encoder.hold(TX_TO_DECODE + 4);
  if (scan.count_fired != fired_before + 1) begin
    check(0, $sformatf("%s: the model fired %0d lines at count %0d", what,
                       scan.count_fired - fired_before, count));
    return;
  end
  line = scan.last_fired;
  check(line.decode_cycle + BMODE_SCAN_STEP - TX_TO_DECODE == decision, $sformatf(
        "%s: the model decided line %0d in cycle %0d, the step gives %0d", what, line.number,
        line.decode_cycle + BMODE_SCAN_STEP - TX_TO_DECODE, decision));
endtask

function automatic bit bmode_scan_pulse_seen(longint t0);
  foreach (u_pulser.on_cycles[i]) if (u_pulser.on_cycles[i] == t0) return 1;
  return 0;
endfunction

// every firing of a line at the pins at the C_T0 that the counts give
task automatic bmode_scan_pulses(string what, tb_config cfg, longint decision, int number);
  longint t0s[$];
  longint last_word;
  bmode_scan_firings(cfg, decision, t0s, last_word);
  while (cycle <= t0s[$] + 2) @(posedge clk);
  #1;
  foreach (t0s[i])
    check(bmode_scan_pulse_seen(t0s[i]), $sformatf(
          "%s: line %0d firing %0d has no pulse at C_T0 %0d (decision %0d)", what, number, i,
          t0s[i], decision));
endtask

// ---------------------------------------------------------------------------
// Line done probes
// ---------------------------------------------------------------------------
longint bmode_scan_head_delay [$];
longint bmode_scan_tail_delay [$];
bit     bmode_scan_tail_full  [$];
string  bmode_scan_delay_what [$];

// whether the last payload beat of a record is filled
function automatic bit bmode_scan_full_beat(tb_config cfg);
  int bits = cfg.bmode ? BYTE_W * cfg.bytes() : PAYLOAD_W * cfg.words();
  return (bits % AXIS_W) == 0;
endfunction

// Fires a line at count `count` and crosses count + 2 in a step decided
// `offset` cycles after its line done by the counts: refused at 0, fired at 1.
// STATUS.IN_FLIGHT is read in the cycle of that step.
// The first and last record beats are kept against the first payload word
// at the line packer and the line done.
task automatic bmode_scan_probe(string what, longint count, int offset, bit stream_bound);
  tb_config cfg = scan.active;
  int fired_before, refused_before;
  logic [31:0] fired_count, refused_count, error;
  longint decision, crossing, done, last_word, first_payload;
  longint t0s[$];
  tb_line line;
  u_pulser.on_cycles.delete();
  bmode_scan_beat_line.delete();
  bmode_scan_beat_cycle.delete();
  bmode_scan_fire(what, count, decision, line);
  if (line == null) return;
  fired_before   = scan.count_fired;
  refused_before = scan.count_refused;
  u_encoder.step(1);
  u_encoder.hold(BMODE_SCAN_PERIOD);
  u_apb.read(REG_CNT_FIRED, fired_count);
  u_apb.read(REG_CNT_REFUSED, refused_count);
  u_apb.write(REG_ERROR, 32'(1 << ERR_REFUSED));

  // firings and line done from the counts
  bmode_scan_firings(cfg, decision, t0s, last_word);
  done = bmode_scan_done(cfg, last_word);
  first_payload = bmode_scan_first_payload(cfg, last_word);
  check(line.done_cycle == done && line.admit_cycle == first_payload, $sformatf(
        "%s: line %0d done in cycle %0d and first payload word in %0d by the model, %0d and %0d by the counts",
        what, line.number, line.done_cycle, line.admit_cycle, done, first_payload));
  bmode_scan_pulses(what, cfg, decision, line.number);
  check(u_pulser.on_cycles.size() == t0s.size(), $sformatf(
        "%s: %0d pulses at the pins for %0d firings", what, u_pulser.on_cycles.size(),
        t0s.size()));

  // the crossing at line done, and STATUS.IN_FLIGHT read in the same cycle
  fork
    begin
      bmode_scan_step_at(what, done + offset - BMODE_SCAN_STEP, crossing);
      u_encoder.hold(TX_TO_DECODE + 8);
    end
    sta_scan_status_at(what, done + offset, 0, done);
  join
  check(scan.count_fired == fired_before + offset && scan.count_refused ==
          refused_before + 1 - offset, $sformatf(
        "%s: step decided in cycle %0d, line done in %0d: the model fired %0d and refused %0d",
        what, crossing, done, scan.count_fired - fired_before,
        scan.count_refused - refused_before));
  u_apb.read_check(REG_CNT_FIRED, fired_count + 32'(offset));
  u_apb.read_check(REG_CNT_REFUSED, refused_count + 32'(1 - offset));
  u_apb.read(REG_ERROR, error);
  check(error[ERR_REFUSED] == (offset == 0), $sformatf(
        "%s: step decided in cycle %0d, line done in %0d: ERROR 0x%08h", what, crossing, done,
        error));
  if (offset == 1) bmode_scan_pulses($sformatf("%s, line after", what), cfg, crossing,
                                     line.number + 1);
  wait_records();

  // first and last beats at the pins
  if (!bmode_scan_first_beat.exists(line.number) || !bmode_scan_last_beat.exists(line.number)) begin
    check(0, $sformatf("%s: line %0d has no record at the pins", what, line.number));
    return;
  end
  check(bmode_scan_first_beat[line.number] > first_payload &&
          bmode_scan_last_beat[line.number] >= done, $sformatf(
        "%s: line %0d record at the pins from cycle %0d to %0d, first payload word in %0d, line done in %0d",
        what, line.number, bmode_scan_first_beat[line.number], bmode_scan_last_beat[line.number],
        first_payload, done));
  bmode_scan_head_delay.push_back(bmode_scan_first_beat[line.number] - first_payload);
  bmode_scan_tail_delay.push_back(stream_bound ? -1 : bmode_scan_last_beat[line.number] - done);
  bmode_scan_tail_full.push_back(bmode_scan_full_beat(cfg));
  bmode_scan_delay_what.push_back($sformatf("%s, line %0d", what, line.number));
  if (cfg.bmode) bmode_scan_byte_beats(what, cfg, line.number, last_word);
endtask

// Every filled payload beat of a B-mode record leaves the pins one delay
// after its last byte reaches the line packer by the counts
longint bmode_scan_byte_delay;

task automatic bmode_scan_byte_beats(string what, tb_config cfg, int number, longint last_word);
  int count = cfg.bytes();
  int beat = 0;
  int full = 0;
  foreach (bmode_scan_beat_line[i]) begin
    int payload_beat, last_byte;
    longint delay;
    if (bmode_scan_beat_line[i] != number) continue;
    payload_beat = beat - RECORD_HDR;
    beat++;
    if (payload_beat < 0 || RECORD_BEAT_BYTES * (payload_beat + 1) > count) continue;
    last_byte = RECORD_BEAT_BYTES * (payload_beat + 1) - 1;
    delay = bmode_scan_beat_cycle[i] - bmode_scan_byte_cycle(cfg, last_word, last_byte);
    if (bmode_scan_byte_delay < 0) bmode_scan_byte_delay = delay;
    full++;
    check(delay == bmode_scan_byte_delay, $sformatf(
          "%s: line %0d payload beat %0d at the pins in cycle %0d, %0d cycles after byte %0d at the line packer, %0d for the first beat timed",
          what, number, payload_beat, bmode_scan_beat_cycle[i], delay, last_byte,
          bmode_scan_byte_delay));
  end
  check(full == count / RECORD_BEAT_BYTES, $sformatf(
        "%s: line %0d has %0d filled payload beats at the pins for %0d bytes", what, number, full,
        count));
endtask

task automatic bmode_scan_probe_set(string what, int kind, bit flag, int samples, int decim,
                                    int looks = 2, int slack = 0, int zone_count = 1);
  int cells = samples / (2 << decim);
  bit stream_bound = !flag && kind != BMODE_SCAN_COMPOUND_KIND && PAYLOAD_W * 2 * SPC / (2 << decim)
      > AXIS_W;
  string name = $sformatf("%s (N %0d, D %0d, C %0d, B-mode %0b)", what, samples, 2 << decim, cells,
                          flag);
  set_scan(0);
  travel(count_offset + 2, BMODE_SCAN_PERIOD);
  bmode_scan_set(kind, flag, samples, decim, looks, slack, zone_count);
  commit_now();
  set_scan(1);
  $display("tb_top bmode_scan_line_done %s: %s, zones 0x%0h, %0d firings", build_name, name,
           scan.active.zone_mask, scan.active.sta ? $countones(scan.active.sta_mask) :
           doppler_firings(scan.active) * scan.active.members());
  bmode_scan_probe($sformatf("%s at line done", name), scan.active.scan[0], 0, stream_bound);
  bmode_scan_probe($sformatf("%s one cycle after", name), scan.active.scan[2], 1, stream_bound);
endtask

typedef struct {
  string what;
  int    kind;
  bit    flag;
  int    samples;
  int    decim;
  int    looks;
  int    slack;
  int    zone_count;
} bmode_scan_probe_t;

function automatic bmode_scan_probe_t bmode_scan_probe_entry(string what, int kind, bit flag,
                                                             int samples, int decim, int looks = 2,
                                                             int slack = 0, int zone_count = 1);
  bmode_scan_probe_t entry;
  entry.what       = what;
  entry.kind       = kind;
  entry.flag       = flag;
  entry.samples    = samples;
  entry.decim      = decim;
  entry.looks      = looks;
  entry.slack      = slack;
  entry.zone_count = zone_count;
  return entry;
endfunction

// The sets are listed first and probed from one call site, because Verilator
// copies a task's whole body into every place that calls it, and fourteen
// call sites made one of its C++ files take over twenty minutes to compile.
function automatic void bmode_scan_probe_list(ref bmode_scan_probe_t sets[$]);
  sets.delete();
  sets.push_back(bmode_scan_probe_entry("IQ", BMODE_SCAN_IQ, 1,
                                        LINE_STEP * (2 * $urandom_range(8, 2)), DECIM_2, 2, 0, 2));
  sets.push_back(bmode_scan_probe_entry("IQ", BMODE_SCAN_IQ, 1,
                                        LINE_STEP * (2 * $urandom_range(16, 4) + 1), DECIM_4));
  sets.push_back(bmode_scan_probe_entry("IQ", BMODE_SCAN_IQ, 1, 64 * $urandom_range(8, 2), DECIM_4,
                                        2, 0, 2));
  sets.push_back(bmode_scan_probe_entry("IQ", BMODE_SCAN_IQ, 1,
                                        LINE_STEP * (2 * $urandom_range(16, 4) + 1), DECIM_8));
  sets.push_back(bmode_scan_probe_entry("IQ", BMODE_SCAN_IQ, 1,
                                        LINE_STEP * (2 * $urandom_range(16, 4)), DECIM_8));
  sets.push_back(bmode_scan_probe_entry("IQ", BMODE_SCAN_IQ, 1, LINE_MAX, DECIM_2));
  sets.push_back(bmode_scan_probe_entry("compound, odd M", BMODE_SCAN_COMPOUND_KIND, 1,
                                        random_samples(128, 256), DECIM_4, 3,
                                        $urandom_range(60)));
  sets.push_back(bmode_scan_probe_entry("compound, even M", BMODE_SCAN_COMPOUND_KIND, 1,
                                        random_samples(128, 256), DECIM_8, 4,
                                        $urandom_range(60), 2));
  sets.push_back(bmode_scan_probe_entry("compound, late looks", BMODE_SCAN_COMPOUND_KIND, 1,
                                        random_samples(128, 256), DECIM_4, 2, -1));
  sets.push_back(bmode_scan_probe_entry("STA", BMODE_SCAN_STA, 1, random_samples(128, 256),
                                        $urandom_range(DECIM_8, DECIM_2)));
  sets.push_back(bmode_scan_probe_entry("IQ", BMODE_SCAN_IQ, 0, random_samples(128, 256),
                                        DECIM_4));
  sets.push_back(bmode_scan_probe_entry("IQ", BMODE_SCAN_IQ, 0, random_samples(128, 256),
                                        DECIM_2));
  sets.push_back(bmode_scan_probe_entry("compound", BMODE_SCAN_COMPOUND_KIND, 0,
                                        random_samples(128, 256), DECIM_8, 3,
                                        $urandom_range(60)));
  sets.push_back(bmode_scan_probe_entry("STA", BMODE_SCAN_STA, 0, random_samples(128, 256),
                                        DECIM_8));
endfunction

// B-mode IQ lines at D = 2, 4 and 8 with C / 2 odd and even, compound lines
// of odd and even M, one with late looks, an STA line, and the same sets
// without the flag. A record's first beat follows its first payload word at
// the line packer, and its last beat its line done, by one delay each for
// every line.
task automatic test_bmode_scan_line_done();
  bmode_scan_probe_t probe_sets[$];
  bmode_scan_example_check();
  bmode_scan_common();
  scan_table(8, 2, 8, 0);
  bmode_scan_head_delay.delete();
  bmode_scan_tail_delay.delete();
  bmode_scan_tail_full.delete();
  bmode_scan_delay_what.delete();
  bmode_scan_first_beat.delete();
  bmode_scan_last_beat.delete();
  bmode_scan_byte_delay = -1;

  bmode_scan_probe_list(probe_sets);
  foreach (probe_sets[i]) begin
    bmode_scan_probe_set(probe_sets[i].what, probe_sets[i].kind, probe_sets[i].flag,
                         probe_sets[i].samples, probe_sets[i].decim, probe_sets[i].looks,
                         probe_sets[i].slack, probe_sets[i].zone_count);
  end
  set_scan(0);

  // One delay from the first payload word for every record, B-mode or not.
  // The delay from line done is kept apart for records whose last payload
  // beat is partly filled, because the pin timing of the trailer is not a
  // count of its own.
  foreach (bmode_scan_head_delay[i]) begin
    int reference = -1;
    check(bmode_scan_head_delay[i] == bmode_scan_head_delay[0], $sformatf(
          "%s: first beat %0d cycles after the first payload word at the line packer, %0d for %s",
          bmode_scan_delay_what[i], bmode_scan_head_delay[i], bmode_scan_head_delay[0],
          bmode_scan_delay_what[0]));
    if (bmode_scan_tail_delay[i] < 0) continue;
    foreach (bmode_scan_tail_delay[j])
      if (reference < 0 && bmode_scan_tail_delay[j] >= 0 &&
          bmode_scan_tail_full[j] == bmode_scan_tail_full[i])
        reference = j;
    check(bmode_scan_tail_delay[i] == bmode_scan_tail_delay[reference], $sformatf(
          "%s: last beat %0d cycles after line done, %0d for %s", bmode_scan_delay_what[i],
          bmode_scan_tail_delay[i], bmode_scan_tail_delay[reference],
          bmode_scan_delay_what[reference]));
  end
  check(bmode_scan_head_delay.size() == 28, $sformatf(
        "%0d records timed, expected 28", bmode_scan_head_delay.size()));
  for (int full = 0; full < 2; full++) begin
    int count = 0;
    longint delay = -1;
    foreach (bmode_scan_tail_delay[i])
      if (bmode_scan_tail_delay[i] >= 0 && bmode_scan_tail_full[i] == full) begin
        count++;
        delay = bmode_scan_tail_delay[i];
      end
    check(count >= 4, $sformatf("%0d timed records with a %0s last payload beat", count,
                                full ? "filled" : "partly filled"));
    $display("tb_top bmode_scan_line_done %s: %0d records with a %0s last payload beat, last beat %0d cycles after line done",
             build_name, count, full ? "filled" : "partly filled", delay);
  end
  if (bmode_scan_head_delay.size() > 0)
    $display(
        "tb_top bmode_scan_line_done %s: %0d records, first beat %0d cycles after the first payload word at the line packer, every filled payload beat of a B-mode record %0d cycles after its last byte",
        build_name, bmode_scan_head_delay.size(), bmode_scan_head_delay[0], bmode_scan_byte_delay);
endtask

// ---------------------------------------------------------------------------
// Byte stream
// ---------------------------------------------------------------------------
// Plain B-mode lines at D = 8 whose byte counts cover every even residue
// modulo 8, and compound B-mode lines whose phase words add 2 (M - 1) bytes,
// each fired without and then with the flag over the same echoes behind a
// stalling stream. A byte count is always even, because N is a multiple of
// 16 and D at most 8.
task automatic bmode_scan_stream_case(string what, int kind, int samples, int decim, int looks,
                                      ref bit residues[8]);
  longint words[];
  int bytes[];
  int gain[GAIN_POINTS];
  int slope = 300 + $urandom_range(900);
  int floor_level;
  tb_line line;
  bmode_scan_set(kind, 0, samples, decim, looks, $urandom_range(60));
  bmode_speckle(samples, samples / 16 + 1);
  bmode_plain(what, words);
  if (words.size() == 0) return;
  bmode_random_gain(gain, 2000);
  floor_level = bmode_centre_floor(bmode_median_lambda(samples / (2 << decim), words),
                                   bmode_gain_centre(gain), slope);
  bmode_detect(what, slope, floor_level, gain, line, bytes);
  if (line == null || line.dropped) begin
    check(0, $sformatf("%s: no B-mode record", what));
    return;
  end
  void'(bmode_compare(what, line, words, bytes, slope, floor_level, gain));
  check(bytes.size() == line.cfg.cells() + 2 * (line.cfg.compound ? looks - 1 : 0), $sformatf(
        "%s: %0d bytes for C %0d and M %0d", what, bytes.size(), line.cfg.cells(), looks));
  residues[bytes.size()%8] = 1;
endtask

task automatic test_bmode_scan_byte_stream();
  bit residues[8];
  int fired_before;
  int lines_before = lines_checked;
  int drops_before = drops_checked;
  foreach (residues[r]) residues[r] = 0;
  bmode_scan_common();
  scan_table(8, 4, 32, 0);
  bmode_pin_clear();
  u_sink.ready_percent = 45;
  fired_before = fired_log.size();
  for (int k = 0; k < 4; k++)
    bmode_scan_stream_case($sformatf("D = 8, C mod 8 = %0d", 2 * k), BMODE_SCAN_IQ,
                           LINE_STEP * (4 * $urandom_range(6, 1) + k), DECIM_8, 2, residues);
  for (int looks = 2; looks <= 5; looks++)
    bmode_scan_stream_case($sformatf("compound, M = %0d", looks), BMODE_SCAN_COMPOUND_KIND,
                           random_samples(64, 256), DECIM_8, looks, residues);
  bmode_scan_stream_case("compound, M = 16", BMODE_SCAN_COMPOUND_KIND, 128, DECIM_4, 16,
                         residues);
  u_sink.ready_percent = 100;
  for (int r = 0; r < 8; r += 2)
    check(residues[r], $sformatf("no B-mode record of %0d bytes modulo 8", r));

  // every record from its own bits
  for (int i = fired_before; i < fired_log.size(); i++)
    void'(bmode_check_record("byte stream", fired_log[i]));
  check(fired_log.size() - fired_before == 18 && lines_checked - lines_before == 18 &&
          drops_checked == drops_before, $sformatf(
        "%0d lines fired, %0d line records and %0d drop records checked",
        fired_log.size() - fired_before, lines_checked - lines_before,
        drops_checked - drops_before));
  check(u_sink.failed == 0, $sformatf("%0d stream beats changed before tready", u_sink.failed));
  clear_scatterers();
endtask

// ---------------------------------------------------------------------------
// Reversals and frames
// ---------------------------------------------------------------------------
// The scan rules followed step by step from reset, with a commit that is
// ready applied once a frame has ended since the last fired line
longint bmode_scan_count;
bit     bmode_scan_reverse;
longint bmode_scan_extreme;
bit     bmode_scan_armed;
bit     bmode_scan_frame_ended;
bit     bmode_scan_seen      [SCAN_ENTRIES];
int     bmode_scan_set_index;
int     bmode_scan_pending;
longint bmode_scan_positions [$];
bit     bmode_scan_directions[$];
int     bmode_scan_sets      [$];

function automatic void bmode_scan_track_reset();
  bmode_scan_count       = 0;
  bmode_scan_reverse     = 0;
  bmode_scan_extreme     = 0;
  bmode_scan_armed       = 0;
  bmode_scan_frame_ended = 1;
  bmode_scan_set_index   = 0;
  bmode_scan_pending     = -1;
  foreach (bmode_scan_seen[i]) bmode_scan_seen[i] = 0;
  bmode_scan_positions.delete();
  bmode_scan_directions.delete();
  bmode_scan_sets.delete();
endfunction

function automatic void bmode_scan_apply();
  if (bmode_scan_pending < 0 || !bmode_scan_frame_ended) return;
  bmode_scan_set_index = bmode_scan_pending;
  bmode_scan_pending   = -1;
endfunction

function automatic void bmode_scan_track(tb_config cfg, int distance, longint target);
  int n = cfg.scan_count;
  if (distance == 0) distance = 1;
  while (bmode_scan_count != target) begin
    int delta = (target > bmode_scan_count) ? 1 : -1;
    longint previous_count = bmode_scan_count;
    bit armed_before;
    int entry = -1;
    bmode_scan_count += delta;

    // direction
    if (!bmode_scan_reverse) begin
      if (bmode_scan_count > bmode_scan_extreme) bmode_scan_extreme = bmode_scan_count;
      else if (bmode_scan_count <= bmode_scan_extreme - distance) begin
        bmode_scan_reverse     = 1;
        bmode_scan_extreme     = bmode_scan_count;
        bmode_scan_frame_ended = 1;
        foreach (bmode_scan_seen[i]) bmode_scan_seen[i] = 0;
      end
    end else begin
      if (bmode_scan_count < bmode_scan_extreme) bmode_scan_extreme = bmode_scan_count;
      else if (bmode_scan_count >= bmode_scan_extreme + distance) begin
        bmode_scan_reverse     = 0;
        bmode_scan_extreme     = bmode_scan_count;
        bmode_scan_frame_ended = 1;
        foreach (bmode_scan_seen[i]) bmode_scan_seen[i] = 0;
      end
    end

    // commit, then arming and the crossing
    bmode_scan_apply();
    armed_before = bmode_scan_armed;
    if (bmode_scan_count < cfg.scan[0] || bmode_scan_count >= cfg.scan[n-1]) bmode_scan_armed = 1;
    for (int i = 0; i < n; i++) begin
      if (delta > 0 && bmode_scan_count == cfg.scan[i]) entry = i;
      if (delta < 0 && previous_count == cfg.scan[i]) entry = i;
    end
    if (entry < 0) continue;
    if (armed_before && (delta < 0) == bmode_scan_reverse && (delta > 0 || cfg.bidirectional) &&
        !bmode_scan_seen[entry]) begin
      bmode_scan_seen[entry] = 1;
      bmode_scan_positions.push_back(cfg.scan[entry]);
      bmode_scan_directions.push_back(delta < 0);
      bmode_scan_sets.push_back(bmode_scan_set_index);
      bmode_scan_frame_ended = 0;
    end

    // last entry in the direction of travel
    if (armed_before && ((!bmode_scan_reverse && delta > 0 && entry == n - 1) ||
                         (bmode_scan_reverse && delta < 0 && entry == 0))) begin
      bmode_scan_frame_ended = 1;
      bmode_scan_apply();
    end
  end
endfunction

task automatic bmode_scan_leg(string what, tb_config cfg, int distance, longint target);
  logic [31:0] status;
  bmode_scan_track(cfg, distance, target);
  travel(target + count_offset, 4 + $urandom_range(4));
  u_apb.read(REG_STATUS, status);
  check(status[STA_SCAN_BIT_REVERSE] == bmode_scan_reverse &&
          status[STA_SCAN_BIT_ARMED] == bmode_scan_armed, $sformatf(
        "%s: STATUS 0x%08h at count %0d, expected %0s and scan armed %0b", what, status,
        bmode_scan_count, bmode_scan_reverse ? "reverse" : "forward", bmode_scan_armed));
endtask

// shadow set of frame k, the flag on in even frames
task automatic bmode_scan_frame_set(int k);
  int kinds[4] = '{BMODE_SCAN_IQ, BMODE_SCAN_COMPOUND_KIND, BMODE_SCAN_IQ, BMODE_SCAN_STA};
  bit flag = (k % 2) == 0;
  int kind = kinds[(k / 2) % 4];
  if (!flag && $urandom_range(2) == 0) kind = BMODE_SCAN_RF;
  bmode_scan_set(kind, flag, random_samples(64, 192),
                 (kind == BMODE_SCAN_COMPOUND_KIND) ? DECIM_4 : $urandom_range(DECIM_8, DECIM_2),
                 $urandom_range(4, 2), $urandom_range(40), $urandom_range(2, 1));
endtask

// Bidirectional frames over B-mode lines and lines without the flag. Each
// frame fires a line inside its sweep, then arms the next set, which the last
// entry or a reversal must apply. A reversal on an entry crosses it with the
// new set.
task automatic test_bmode_scan_reversal();
  tb_config sets[$];
  tb_config table_set;
  int frames = 10;
  int distance = 1;
  int reverse_lines = 0;
  int bmode_lines = 0;
  int reversal_crossings = 0;
  int n;
  bmode_scan_common();
  bmode_scan_track_reset();
  bmode_pin_clear();
  set_reverse_distance(distance);
  scan_table(8, 3, 8, 1);
  bmode_scan_frame_set(0);
  commit_now();
  sets.push_back(u_apb.shadow.copy());
  table_set = sets[0];
  n = table_set.scan_count;
  set_scan(1);
  bmode_scan_leg("start", table_set, distance, table_set.scan[0] - 4);

  for (int k = 1; k < frames; k++) begin
    string what = $sformatf("frame %0d", k);
    int fired_before = bmode_scan_positions.size();
    bit going_up = bmode_scan_count < table_set.scan[0];
    int inner = $urandom_range(n - 3, 1);
    longint low = table_set.scan[0] - 4;
    longint high = table_set.scan[n-1] + 4;

    // a line of the old set inside the sweep, then the next set armed
    bmode_scan_leg(what, table_set, distance,
                   going_up ? table_set.scan[inner] + 1 : table_set.scan[n-1-inner] - 1);
    check(bmode_scan_positions.size() > fired_before && bmode_scan_sets[$] == k - 1, $sformatf(
          "%s: no line of the old set fired before the commit", what));
    bmode_scan_frame_set(k);
    sets.push_back(u_apb.shadow.copy());
    commit_armed();
    bmode_scan_pending = k;
    repeat (scan.READY_BOUND + 200) @(posedge clk);
    #1;
    check(scan.commit_applied == k, $sformatf("%s: the model applied a commit inside a frame",
                                              what));

    if (k % 3 == 0) begin
      // over the last entry of the sweep
      bmode_scan_leg($sformatf("%s, last entry", what), table_set, distance,
                     going_up ? high : low);
    end else begin
      // onto the next entry and back over it, then on in the new direction
      int fired_turn;
      longint turn = going_up ? table_set.scan[inner+1] : table_set.scan[n-2-inner] - 1;
      bmode_scan_leg($sformatf("%s, to the turn", what), table_set, distance, turn);
      fired_turn = bmode_scan_positions.size();
      bmode_scan_leg($sformatf("%s, reversal", what), table_set, distance,
                     going_up ? turn - distance : turn + distance);
      check(bmode_scan_positions.size() == fired_turn + 1 && bmode_scan_sets[$] == k, $sformatf(
            "%s: the reversal crosses no entry with the new set", what));
      reversal_crossings++;
      bmode_scan_leg($sformatf("%s, new sweep", what), table_set, distance,
                     going_up ? low : high);
    end
    while (cycle <= scan.last_fired.done_cycle + 10) @(posedge clk);
    #1;
    check(scan.commit_applied == k + 1 && bmode_scan_set_index == k, $sformatf(
          "%s: %0d commits applied by the model, %0d by the rules", what, scan.commit_applied,
          bmode_scan_set_index + 1));
  end
  wait_records();
  set_scan(0);

  // every record in firing order, from the rules and not from the model
  check(bmode_pin_records.size() == bmode_scan_positions.size() &&
          fired_log.size() == bmode_scan_positions.size(), $sformatf(
        "%0d records at the pins and %0d lines in the model, %0d crossings fire by the rules",
        bmode_pin_records.size(), fired_log.size(), bmode_scan_positions.size()));
  foreach (bmode_scan_positions[i]) begin
    tb_config cfg = sets[bmode_scan_sets[i]];
    logic [AXIS_W-1:0] head, place;
    if (i >= bmode_pin_records.size() || bmode_pin_records[i].size() < RECORD_HDR) break;
    head  = bmode_pin_records[i][0];
    place = bmode_pin_records[i][1];
    check(head[3:0] == 4'(REC_LINE) && head[4] == cfg.mode[0] && head[6] == cfg.sta &&
            head[7] == cfg.compound && head[11:8] == 4'(cfg.zone_mask) &&
            head[12] == bmode_scan_directions[i] && head[BMODE_FLAG_BIT] == cfg.bmode &&
            head[31:16] == 16'(bmode_count(cfg)) && head[63:32] == 32'(i),
          $sformatf(
          "record %0d: beat 0 0x%016h, expected line %0d of frame %0d (B-mode %0b, %0s, %0d in the count field)",
          i, head, i, bmode_scan_sets[i], cfg.bmode,
          bmode_scan_directions[i] ? "reverse" : "forward", bmode_count(cfg)));
    check(place[23:0] == 24'(bmode_scan_positions[i]), $sformatf(
          "record %0d: beat 1 0x%016h, expected position %0d", i, place,
          bmode_scan_positions[i]));
    if (i < fired_log.size())
      check(fired_log[i].cfg.bmode == cfg.bmode, $sformatf(
            "line %0d: the model fired it with B-mode %0b, frame %0d has %0b", i,
            fired_log[i].cfg.bmode, bmode_scan_sets[i], cfg.bmode));
    if (bmode_scan_directions[i]) reverse_lines++;
    if (cfg.bmode) bmode_lines++;
  end
  foreach (fired_log[i]) void'(bmode_check_record("reversals", fired_log[i]));
  check(reverse_lines >= 4 && bmode_lines >= 4 && bmode_scan_positions.size() - bmode_lines >= 4,
        $sformatf("%0d lines, %0d reverse and %0d B-mode", bmode_scan_positions.size(),
                  reverse_lines, bmode_lines));
  check(scan.count_refused == 0, $sformatf("the model refused %0d crossings", scan.count_refused));
  $display(
      "tb_top bmode_scan_reversal %s: %0d lines, %0d reverse, %0d B-mode, %0d reversals that crossed an entry with the new set",
      build_name, bmode_scan_positions.size(), reverse_lines, bmode_lines, reversal_crossings);
endtask

// ---------------------------------------------------------------------------
// Refusals
// ---------------------------------------------------------------------------
// Crosses count `count` in a step decided in cycle `decision`, from just
// below it. The step before is decided `period` cycles earlier at most.
task automatic bmode_scan_cross_at(string what, longint count, longint decision,
                                   output longint decided);
  u_encoder.move_to(count - 1 + count_offset, 4);
  bmode_scan_step_at(what, decision - BMODE_SCAN_STEP, decided);
  u_encoder.hold(TX_TO_DECODE + 8);
endtask

// Crosses counts `count` and `count` + 1 in steps decided in cycles
// `decision` and `decision` + 1
task automatic bmode_scan_cross_pair(string what, longint count, longint decision,
                                     output longint second);
  longint first;
  u_encoder.move_to(count - 1 + count_offset, 4);
  bmode_scan_step_at(what, decision - BMODE_SCAN_STEP, first);
  u_encoder.step(1);
  second = u_encoder.last_step_cycle + BMODE_SCAN_STEP;
  u_encoder.hold(TX_TO_DECODE + 8);
  check(second == first + 1, $sformatf("%s: steps decided in cycles %0d and %0d", what, first,
                                       second));
endtask

task automatic bmode_scan_counters(string what, logic [31:0] fired, logic [31:0] refused);
  logic [31:0] error;
  u_apb.read_check(REG_CNT_FIRED, fired);
  u_apb.read_check(REG_CNT_REFUSED, refused);
  u_apb.read_check(REG_LINE_NUMBER, 32'(scan.line_number));
  check(scan.count_fired == int'(fired) && scan.count_refused == int'(refused), $sformatf(
        "%s: the model fired %0d and refused %0d, the rules %0d and %0d", what, scan.count_fired,
        scan.count_refused, fired, refused));
  u_apb.read(REG_ERROR, error);
  check(error[ERR_REFUSED] == (refused != 0), $sformatf(
        "%s: ERROR 0x%08h with %0d refusals", what, error, refused));
endtask

localparam int BMODE_SCAN_FIRST_TABLE[5] = '{8, 10, 12, 14, 15};
localparam int BMODE_SCAN_SECOND_TABLE[6] = '{40, 42, 44, 45, 48, 49};

// A B-mode line with LINE_MIN_PERIOD past its line done, then a compound
// B-mode line whose minimum period ends inside its flush. Each crossing is
// refused once, by one rule or by both.
task automatic test_bmode_scan_refusal();
  longint first_table[$];
  longint second_table[$];
  longint decision, decided, done, last_word, flush;
  longint t0s[$];
  int fired = 0;
  int refused = 0;
  int min_period;
  tb_line line;
  tb_config cfg;
  bmode_scan_common();
  foreach (BMODE_SCAN_FIRST_TABLE[i]) first_table.push_back(BMODE_SCAN_FIRST_TABLE[i]);
  foreach (BMODE_SCAN_SECOND_TABLE[i]) second_table.push_back(BMODE_SCAN_SECOND_TABLE[i]);
  u_apb.bf_scan(first_table, 0);
  bmode_pin_clear();

  // B-mode line, minimum period past line done
  bmode_scan_set(BMODE_SCAN_IQ, 1, random_samples(512, 1024), $urandom_range(DECIM_8, DECIM_2));
  cfg = u_apb.shadow.copy();
  min_period = int'(bmode_scan_line_done(cfg, 0)) + 1 + $urandom_range(400, 150);
  u_apb.write(REG_LINE_MIN_PERIOD, 32'(min_period));
  u_apb.shadow.min_period = min_period;
  cfg = u_apb.shadow.copy();
  commit_now();
  set_scan(1);
  travel(count_offset + 4, 4);
  bmode_scan_fire("B-mode line", 8, decision, line);
  fired++;
  bmode_scan_firings(cfg, decision, t0s, last_word);
  done = bmode_scan_done(cfg, last_word);
  $display(
      "tb_top bmode_scan_refusal %s: B-mode line decided in %0d, done in %0d, LINE_MIN_PERIOD %0d",
      build_name, decision, done, min_period);

  // in flight and too early
  bmode_scan_cross_at("during the line", 10, decision + 40 + $urandom_range(int'(done - decision) / 3),
                      decided);
  refused++;
  check(decided < done, $sformatf("crossing decided in %0d, line done in %0d", decided, done));
  bmode_scan_counters("during the line", fired, refused);

  // after line done, too early
  bmode_scan_cross_at("after line done", 12, done + 1 + $urandom_range(
                      int'(decision + min_period - done) - 100), decided);
  refused++;
  bmode_scan_counters("after line done", fired, refused);

  // the last cycle the minimum period refuses, then the first it allows
  bmode_scan_cross_pair("either side of the minimum period", 14, decision + min_period - 1,
                        decided);
  check(decided == decision + min_period, $sformatf(
        "step decided in cycle %0d, the minimum period ends in %0d", decided,
        decision + min_period));
  refused++;
  fired++;
  bmode_scan_counters("at the minimum period", fired, refused);
  wait_records();

  // the counter clears and counts on, and the flag clears
  u_apb.write(REG_CNT_CLEAR, 32'(1 << 1));
  u_apb.write(REG_ERROR, 32'(1 << ERR_REFUSED));
  refused = 0;
  scan.count_refused = 0;
  bmode_scan_counters("after the clear", fired, refused);

  // A new table for a new sweep, which arms from below it
  set_scan(0);
  travel(count_offset + 2, 4);
  bmode_scan_set(BMODE_SCAN_COMPOUND_KIND, 1, random_samples(512, 1024), DECIM_4,
                 $urandom_range(4, 2), $urandom_range(60));
  u_apb.bf_scan(second_table, 0);
  cfg = u_apb.shadow.copy();
  bmode_scan_firings(cfg, 0, t0s, last_word);
  flush = bmode_scan_last_pair(cfg, last_word) + BMODE_SCAN_COMPOUND + BMODE_SCAN_DETECTOR;
  min_period = int'(flush) + cfg.cells() / 2;
  u_apb.write(REG_LINE_MIN_PERIOD, 32'(min_period));
  u_apb.shadow.min_period = min_period;
  cfg = u_apb.shadow.copy();
  commit_now();
  travel(count_offset + 36, 4);
  set_scan(1);
  bmode_scan_fire("compound B-mode line", 40, decision, line);
  fired++;
  bmode_scan_firings(cfg, decision, t0s, last_word);
  done = bmode_scan_done(cfg, last_word);
  flush = bmode_scan_last_pair(cfg, last_word) + BMODE_SCAN_COMPOUND + BMODE_SCAN_DETECTOR;
  $display(
      "tb_top bmode_scan_refusal %s: compound B-mode line decided in %0d, first flush cell at the line packer in %0d, done in %0d, LINE_MIN_PERIOD %0d",
      build_name, decision, flush, done, min_period);
  check(decision + min_period > flush + 8 && decision + min_period < done - 60, $sformatf(
        "the minimum period ends in cycle %0d, the flush runs from %0d to %0d",
        decision + min_period, flush, done));

  // inside the flush, either side of the minimum period
  bmode_scan_cross_at("flush, minimum period running", 42, flush + 4, decided);
  refused++;
  bmode_scan_cross_pair("flush, either side of the minimum period", 44,
                        decision + min_period - 1, decided);
  refused++;
  check(decided == decision + min_period && decided < done, $sformatf(
        "step decided in cycle %0d, the minimum period ends in %0d, line done in %0d", decided,
        decision + min_period, done));
  refused++;

  // the cycle of line done refuses, the next fires
  bmode_scan_cross_pair("at line done", 48, done, decided);
  refused++;
  check(decided == done + 1, $sformatf("step decided in cycle %0d, line done in %0d", decided,
                                       done));
  fired++;
  bmode_scan_counters("after the compound line", fired, refused);
  wait_records();
  set_scan(0);

  // one record for each fired line, numbered without gaps
  check(bmode_pin_records.size() == fired, $sformatf("%0d records at the pins for %0d lines",
                                                     bmode_pin_records.size(), fired));
  foreach (fired_log[i]) void'(bmode_check_record("refusals", fired_log[i]));
  foreach (bmode_pin_records[i])
    check(bmode_pin_records[i][0][63:32] == 32'(i), $sformatf(
          "record %0d carries line number %0d", i, bmode_pin_records[i][0][63:32]));
endtask

// ---------------------------------------------------------------------------
// Line rate
// ---------------------------------------------------------------------------
// Crossings every 2,000 cycles (32 kHz) of 4,096-sample B-mode lines at
// D = 2 behind 60 % random ready. Whether each crossing fires follows from the
// line done of the line before, and a fired line must yield one line record.
task automatic test_bmode_scan_rate();
  int crossings = 20;
  longint decisions[$];
  longint expected_t0[$];
  int expected_fired = 0;
  int expected_refused = 0;
  longint last_decision = -1;
  longint last_done = -1;
  longint first_edge;
  int lines_before, drops_before;
  int positions[$];
  longint entries[$];
  tb_config cfg;
  bmode_scan_common();
  for (int k = 0; k < crossings; k++) entries.push_back(8 + k);
  u_apb.bf_scan(entries, 0);
  bmode_scan_set(BMODE_SCAN_IQ, 1, LINE_MAX, DECIM_2);
  commit_now();
  cfg = u_apb.shadow.copy();
  bmode_pin_clear();
  u_apb.write(REG_CNT_CLEAR, 32'h7);
  u_apb.write(REG_ERROR, 32'h7FF);
  scan.count_fired   = 0;
  scan.count_refused = 0;
  lines_before       = lines_checked;
  drops_before       = drops_checked;
  set_scan(1);
  travel(count_offset + 4, 4);
  u_encoder.move_to(count_offset + 7, 4);
  u_encoder.hold(TX_TO_DECODE + 4);
  u_pulser.on_cycles.delete();
  u_sink.ready_percent = 60;

  // the crossings
  first_edge = cycle + 10;
  for (int k = 0; k < crossings; k++) begin
    longint decision;
    bmode_scan_step_at($sformatf("crossing %0d", k), first_edge + longint'(k) *
                       BMODE_SCAN_LINE_CYCLES, decision);
    decisions.push_back(decision);
  end
  u_encoder.hold(TX_TO_DECODE + 8);

  // the rules of section 6.5 on the decisions
  foreach (decisions[k]) begin
    if (last_decision >= 0 && (decisions[k] <= last_done ||
                               decisions[k] - last_decision < cfg.min_period)) begin
      expected_refused++;
      continue;
    end
    begin
      longint t0s[$];
      longint last_word;
      bmode_scan_firings(cfg, decisions[k], t0s, last_word);
      foreach (t0s[i]) expected_t0.push_back(t0s[i]);
      last_done = bmode_scan_done(cfg, last_word);
    end
    last_decision = decisions[k];
    positions.push_back(cfg.scan[k]);
    expected_fired++;
  end
  $display("tb_top bmode_scan_rate %s: %0d crossings %0d cycles apart, line in flight for %0d cycles, %0d fire and %0d are refused by the rules",
           build_name, crossings, BMODE_SCAN_LINE_CYCLES,
           bmode_scan_line_done(cfg, 0) + 1, expected_fired, expected_refused);
  if (BUILD == BUILD_LARGE)
    check(expected_refused == 0, "a line of 4,096 samples at D = 2 outlasts 2,000 cycles");
  else check(expected_refused > 0, "no crossing falls inside a line");
  wait_records();
  u_sink.ready_percent = 100;
  set_scan(0);

  // counters, records and firings
  u_apb.read_check(REG_CNT_FIRED, 32'(expected_fired));
  u_apb.read_check(REG_CNT_REFUSED, 32'(expected_refused));
  u_apb.read_check(REG_CNT_DROPPED, 32'h0);
  u_apb.read_check(REG_ERROR, (expected_refused > 0) ? 32'(1 << ERR_REFUSED) : 32'h0,
                   32'(1 << ERR_REFUSED) | 32'(1 << ERR_DROPPED));
  check(scan.count_fired == expected_fired && scan.count_refused == expected_refused, $sformatf(
        "the model fired %0d and refused %0d", scan.count_fired, scan.count_refused));
  check(lines_checked - lines_before == expected_fired && drops_checked == drops_before,
        $sformatf("%0d line records and %0d drop records for %0d lines",
                  lines_checked - lines_before, drops_checked - drops_before, expected_fired));
  check(bmode_pin_records.size() == expected_fired, $sformatf(
        "%0d records at the pins for %0d lines", bmode_pin_records.size(), expected_fired));
  foreach (bmode_pin_records[i]) begin
    if (i >= positions.size() || bmode_pin_records[i].size() < RECORD_HDR) break;
    check(bmode_pin_records[i].size() == cfg.record_beats() &&
            bmode_pin_records[i][0][3:0] == 4'(REC_LINE) &&
            bmode_pin_records[i][0][BMODE_FLAG_BIT] == 1'b1 &&
            bmode_pin_records[i][1][23:0] == 24'(positions[i]), $sformatf(
          "record %0d: %0d beats, beat 0 0x%016h, beat 1 0x%016h, expected a B-mode line of %0d beats at %0d",
          i, bmode_pin_records[i].size(), bmode_pin_records[i][0], bmode_pin_records[i][1],
          cfg.record_beats(), positions[i]));
  end
  check(u_pulser.on_cycles.size() == expected_t0.size(), $sformatf(
        "%0d firings at the pins, %0d by the rules", u_pulser.on_cycles.size(),
        expected_t0.size()));
  foreach (expected_t0[i])
    if (i < u_pulser.on_cycles.size())
      check(u_pulser.on_cycles[i] == expected_t0[i], $sformatf(
            "firing %0d at the pins in cycle %0d, C_T0 from the counts %0d", i,
            u_pulser.on_cycles[i], expected_t0[i]));
endtask

// ---------------------------------------------------------------------------
// Stalls and drops
// ---------------------------------------------------------------------------
// Sets committed with the scan stopped while the stream holds the records
// of the sets before, so that records of different sets queue back to back.
task automatic bmode_scan_queue(int kind, bit flag, int samples, int decim, int looks, int lines,
                                ref longint used, ref int expected_drops[$]);
  set_scan(0);
  bmode_scan_set(kind, flag, samples, decim, looks, $urandom_range(60));
  commit_now();
  for (int i = 0; i < lines; i++) begin
    int size = u_apb.shadow.record_beats();
    bit drop = FIFO_BEATS - used < size;
    used += drop ? RECORD_HDR : size;
    expected_drops.push_back(drop);
  end
  set_scan(1);
  run_lines(lines, 4);
endtask

task automatic test_bmode_scan_stall_mix();
  longint used = 0;
  int expected_drops[$];
  int drop_kinds = 0;
  int first = fired_log.size();
  bmode_scan_common();
  scan_table(8, 4, 16, 0);
  bmode_pin_clear();
  u_sink.stopped = 1;

  // Plain records fill the FIFO, then a B-mode line, a plain line and a
  // compound B-mode line find no room, and two small records still fit.
  bmode_scan_queue(BMODE_SCAN_IQ, 0, 2048, DECIM_4, 2, 6, used, expected_drops);
  bmode_scan_queue(BMODE_SCAN_IQ, 1, LINE_MAX, DECIM_2, 2, 2, used, expected_drops);
  bmode_scan_queue(BMODE_SCAN_IQ, 0, 2048, DECIM_4, 2, 1, used, expected_drops);
  bmode_scan_queue(BMODE_SCAN_COMPOUND_KIND, 1, 2048, DECIM_4, 2, 1, used, expected_drops);
  bmode_scan_queue(BMODE_SCAN_IQ, 1, 256, DECIM_8, 2, 1, used, expected_drops);
  bmode_scan_queue(BMODE_SCAN_IQ, 0, 256, DECIM_8, 2, 1, used, expected_drops);
  while (cycle <= scan.last_fired.done_cycle + 20) @(posedge clk);
  #1;
  check(used <= FIFO_BEATS && tvalid === 1'b1, $sformatf(
        "%0d beats held in the FIFO, tvalid %b", used, tvalid));

  // the stream drains behind random and long stalls
  u_sink.stopped = 0;
  u_sink.ready_percent = 35;
  u_sink.stall(3000);
  wait_records();

  // Small sets queue behind the stalling stream, whose records never fill it
  used = 0;
  begin
    bit stop = 0;
    fork
      while (!stop) begin
        u_sink.stall($urandom_range(1500, 200));
        repeat ($urandom_range(2500, 500)) @(posedge clk);
      end
      begin
        bmode_scan_queue(BMODE_SCAN_IQ, 1, 512, DECIM_2, 2, 2, used, expected_drops);
        bmode_scan_queue(BMODE_SCAN_IQ, 0, 512, DECIM_4, 2, 2, used, expected_drops);
        bmode_scan_queue(BMODE_SCAN_COMPOUND_KIND, 1, 256, DECIM_8, 3, 1, used, expected_drops);
        bmode_scan_queue(BMODE_SCAN_STA, 1, 256, DECIM_4, 2, 1, used, expected_drops);
        bmode_scan_queue(BMODE_SCAN_IQ, 0, 256, DECIM_2, 2, 2, used, expected_drops);
        bmode_scan_queue(BMODE_SCAN_IQ, 1, 256, DECIM_4, 2, 2, used, expected_drops);
        stop = 1;
      end
    join
  end
  wait_records();
  u_sink.ready_percent = 100;
  set_scan(0);

  // drops where the FIFO had no room
  check(fired_log.size() - first == expected_drops.size(), $sformatf(
        "%0d lines fired, %0d planned", fired_log.size() - first, expected_drops.size()));
  for (int i = 0; i < fired_log.size() - first && i < expected_drops.size(); i++)
    check(fired_log[first+i].dropped == expected_drops[i] && !fired_log[first+i].drop_unsure,
          $sformatf("line %0d (B-mode %0b, %0d beats): dropped %0b by the model, %0b by the room",
                    fired_log[first+i].number, fired_log[first+i].cfg.bmode,
                    fired_log[first+i].cfg.record_beats(), fired_log[first+i].dropped,
                    expected_drops[i]));

  // every record from its own bits, the drop records among them
  foreach (fired_log[i]) begin
    int index = bmode_check_record("stalls", fired_log[i]);
    if (index < 0 || !fired_log[i].dropped) continue;
    check(bmode_pin_records[index].size() == RECORD_HDR &&
            bmode_pin_records[index][0][BMODE_FLAG_BIT] == fired_log[i].cfg.bmode &&
            bmode_pin_records[index][0][7] == fired_log[i].cfg.compound &&
            bmode_pin_records[index][0][31:16] == 16'h0, $sformatf(
          "drop record of line %0d: %0d beats, beat 0 0x%016h", fired_log[i].number,
          bmode_pin_records[index].size(), bmode_pin_records[index][0]));
    drop_kinds |= fired_log[i].cfg.compound ? 4 : fired_log[i].cfg.bmode ? 2 : 1;
  end
  check(drop_kinds == 7, $sformatf(
        "drop records of plain, B-mode and compound B-mode lines: mask 0x%0h", drop_kinds));
  u_apb.read_check(REG_CNT_DROPPED, 32'(expected_drops.sum()));
  check(u_sink.failed == 0, $sformatf("%0d stream beats changed before tready", u_sink.failed));
endtask

// ---------------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------------
`TB_TEST("bmode_scan_line_done", test_bmode_scan_line_done())
`TB_TEST("bmode_scan_byte_stream", test_bmode_scan_byte_stream())
`TB_TEST("bmode_scan_reversal", test_bmode_scan_reversal())
`TB_TEST("bmode_scan_refusal", test_bmode_scan_refusal())
`TB_TEST("bmode_scan_rate", test_bmode_scan_rate())
`TB_TEST("bmode_scan_stall_mix", test_bmode_scan_stall_mix())

function automatic bit known_bmode_scan_test(string name);
  string names[] = '{
      "bmode_scan_line_done",
      "bmode_scan_byte_stream",
      "bmode_scan_reversal",
      "bmode_scan_refusal",
      "bmode_scan_rate",
      "bmode_scan_stall_mix"
  };
  foreach (names[i]) if (names[i] == name) return 1;
  return 0;
endfunction

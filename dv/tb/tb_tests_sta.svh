// =============================================================================
// tb_tests_sta.svh : top-level tests of synthetic transmit aperture lines
// =============================================================================

// ---------------------------------------------------------------------------
// Shared steps
// ---------------------------------------------------------------------------
localparam int STA_PEAK_SPAN = 12;

// Ring 0 is the centre disc, the others spread from 64 to 120 samples with a
// small sag. Outer rings join one after the other and are at full weight
// from depth 16 r + 32 on.
task automatic sta_array_rings();
  for (int r = 0; r < NUM_RINGS; r++) begin
    real    rho = (r == 0) ? 0.0 : 64.0 + 56.0 * real'(r - 1) / real'(NUM_RINGS - 2);
    longint sag = (r == 0) ? 0 : longint'($urandom_range(160));
    u_apb.bf_ring(r, longint'($floor(rho * rho * 256.0 + 0.5)), sag, (r == 0) ? 0 : 16 * r, 32);
  end
endtask

// pattern 1 is a single positive sample
task automatic sta_single_pulse();
  int code[PATTERN_LEN_MAX];
  foreach (code[i]) code[i] = (i == 0) ? PULSE_POS : PULSE_OFF;
  u_apb.bf_pattern(1, 1, code);
endtask

// largest positive sample of a record within STA_PEAK_SPAN of `centre`
function automatic int sta_peak(longint words[], int centre, output longint peak);
  int where = -1;
  peak = 0;
  for (int k = centre - STA_PEAK_SPAN; k <= centre + STA_PEAK_SPAN; k++) begin
    if (k < 0 || k >= words.size()) continue;
    if (words[k] > peak) begin
      peak  = words[k];
      where = k;
    end
  end
  return where;
endfunction

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------
task automatic test_sta_point_targets();
  int coef[PHASES][TAPS];
  int samples[] = '{4096, 2048};
  int origins[] = '{0, 6};
  real amplitude = 400.0;
  real gain = 0.0;
  int all_rings = (1 << NUM_RINGS) - 1;
  int shift = 3;

  sinc_bank(coef, 0.97);
  for (int b = 0; b < BANKS; b++) u_apb.bf_load_fd(b, coef);
  for (int t = 0; t < TAPS; t++) gain += real'(coef[0][t]) / 32768.0;
  sta_array_rings();
  random_deskew();
  sta_single_pulse();
  scan_table(8, 4, 16, 0);
  set_reverse_distance(3);

  echo_transmit           = 1;
  u_front_end.two_way     = 1;
  u_front_end.random_data = 0;
  u_front_end.noise       = 2.0;

  foreach (samples[c]) begin
    int zone = $urandom_range(ZONES - 1);
    int count = samples[c] / 400;
    real estimate = 8.0 * gain * amplitude * real'(NUM_RINGS * NUM_RINGS) /
        real'(1 << shift);

    sta_line(samples[c], zone, 1, all_rings, shift, origins[c], $urandom_range(8));
    commit_now();
    clear_scatterers();
    for (int i = 0; i < count; i++)
      add_scatterer(300.0 + 400.0 * real'(i) + real'($urandom_range(15)) / 16.0, amplitude);

    clear_seen();
    keep_seen = 1;
    set_scan(1);
    run_lines(2, 4);
    wait_records();
    set_scan(0);
    keep_seen = 0;

    check(seen_lines.size() == 2, $sformatf(
          "N %0d: %0d STA lines kept, expected 2", samples[c], seen_lines.size()));
    foreach (seen_lines[i]) begin
      check(seen_header[i][6] && seen_header[i][11:8] == 4'(1 << zone), $sformatf(
            "N %0d: line %0d header 0x%016h", samples[c], seen_lines[i].number, seen_header[i]));
      check(seen_lines[i].firings.size() == NUM_RINGS, $sformatf(
            "N %0d: line %0d has %0d firings", samples[c], seen_lines[i].number,
            seen_lines[i].firings.size()));

      // focused in transmit and receive, so every scatterer peaks on its depth
      foreach (scatter_depth[d]) begin
        int expected = int'($floor(scatter_depth[d] + 0.5)) - origins[c];
        longint peak;
        int where = sta_peak(seen_words[i], expected, peak);
        check(where >= expected - 1 && where <= expected + 1 && real'(peak) >= 0.6 * estimate,
              $sformatf(
              "N %0d: line %0d, scatterer at %0.4f peaks at %0d (%0d), expected %0d near %0.0f",
              samples[c],
              seen_lines[i].number,
              scatter_depth[d],
              where,
              peak,
              expected,
              estimate
              ));
      end
    end
  end

  clear_seen();
  clear_scatterers();
  echo_transmit       = 0;
  u_front_end.two_way = 0;
  source_random();
endtask

// ---------------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------------
`TB_TEST("sta_point_targets", test_sta_point_targets())

function automatic bit known_sta_test(string name);
  string names[] = '{"sta_point_targets"};
  foreach (names[i]) if (names[i] == name) return 1;
  return 0;
endfunction

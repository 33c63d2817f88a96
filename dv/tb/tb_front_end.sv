// =============================================================================
// tb_front_end.sv : ADC front end with echoes, tones and ramp
// =============================================================================

module tb_front_end
  import alb_pkg::*;
  import alb_tb_pkg::*;
#(
    parameter int NUM_RINGS = 8,
    parameter int SPC       = 4
) (
    input  logic                                       clk_i,
    input  longint                                     cycle_i,
    output logic   [NUM_RINGS-1:0][SPC-1:0][ADC_W-1:0] adc_data_o,
    output logic   [NUM_RINGS-1:0][SPC-1:0]            adc_ovr_o
);

  localparam real PI = 3.14159265358979;
  localparam int ADC_MAX = (1 << (ADC_W - 1)) - 1;
  localparam int ADC_MIN = -(1 << (ADC_W - 1));
  localparam real PULSE_SPAN = 12.0;

  tb_adc_history history;
  bit            seeded;

  // source settings
  int            latency          [MAX_RINGS];
  real           noise;
  bit            random_data;
  real           tone_amplitude;
  real           tone_freq;
  real           tone_phase       [MAX_RINGS];
  bit            ramp_mode;
  int            ramp_offset      [MAX_RINGS];
  int            ramp_errors;
  int            over_permille;
  real           pulse_freq;
  real           pulse_width;

  // echoes in absolute sample time
  real           echo_time        [        $];
  real           echo_amp         [        $];
  int            echo_ring        [        $];

  // echoes of transmitted waveforms, sampled when placed
  int            wave_ring        [        $];
  longint        wave_start       [        $];
  real           wave_value       [        $] [];

  // With two_way set, every ring hears the transmit of every ring along the
  // real geometry. Otherwise each ring hears only its own transmit, taken as
  // focused on the axis at the scatterer's depth.
  bit            two_way;

  // scatterer and rings of the two-way echo being placed
  real           echo_depth;
  real           echo_lateral;
  bit            ring_given       [MAX_RINGS];
  real           ring_rho         [MAX_RINGS];
  real           ring_sag         [MAX_RINGS];
  longint        ring_start       [MAX_RINGS];
  int            ring_transmit    [MAX_RINGS] [];

  // transmit field at the scatterer, complex, on a grid of 1/16 sample
  longint        field_first;
  real           field_re         [         ];
  real           field_im         [         ];

  // harmonic normalisation of the last sequence
  int            norm_transmit    [       ];
  real           norm_value;
  real           norm_pulse_freq;
  real           norm_pulse_width;
  real           norm_pulse_re    [       ];
  real           norm_pulse_im    [       ];

  initial begin
    history = new(NUM_RINGS, SPC);
    seeded = 0;
    norm_pulse_freq = -1.0;
    norm_pulse_width = -1.0;
    quiet();
    adc_data_o = '0;
    adc_ovr_o  = '0;
  end

  function automatic void quiet();
    foreach (latency[r]) begin
      latency[r]     = 0;
      tone_phase[r]  = 0.0;
      ramp_offset[r] = 0;
    end
    noise          = 0.0;
    random_data    = 0;
    tone_amplitude = 0.0;
    tone_freq      = 0.0;
    ramp_mode      = 0;
    ramp_errors    = 0;
    over_permille  = 0;
    pulse_freq     = 0.15;
    pulse_width    = 3.0;
    two_way        = 0;
    clear_echoes();
  endfunction

  function automatic void clear_echoes();
    echo_time.delete();
    echo_amp.delete();
    echo_ring.delete();
    wave_ring.delete();
    wave_start.delete();
    wave_value.delete();
  endfunction

  // uniform value in [-1, 1)
  function automatic real uniform();
    return (real'($urandom_range(65535)) - 32768.0) / 32768.0;
  endfunction

  // echo of a scatterer at acquisition position `position` of a firing
  function automatic void add_echo(int ring, longint t0_cycle, int rx_origin, real position,
                                   real amplitude);
    echo_time.push_back(real'(SPC * t0_cycle + rx_origin + latency[ring]) + position);
    echo_amp.push_back(amplitude);
    echo_ring.push_back(ring);
  endfunction

  // ---------------------------------------------------------------------------
  // Echoes of the transmitted waveform
  // ---------------------------------------------------------------------------
  // Complex pulse exp(-(u / width)^2) exp(j 2 pi f u). Its real part is the
  // fixed pulse, so one on-sample transmitted alone echoes with peak a, as the
  // fixed-pulse echo does.
  function automatic void pulse_complex(real offset, output real re, output real im);
    real envelope = $exp(-(offset / pulse_width) * (offset / pulse_width));
    re = envelope * $cos(2.0 * PI * pulse_freq * offset);
    im = envelope * $sin(2.0 * PI * pulse_freq * offset);
  endfunction

  // Peak of Re(e^2) of a still, unspread echo of the sequence, on a grid of
  // 1/16 sample, so that the harmonic term peaks at b. The last sequence and
  // the pulse on that grid are kept, because every scatterer of a ring asks
  // again for the same sequence.
  function automatic real harmonic_norm(int transmit[]);
    int steps = int'(PULSE_SPAN) * 16;
    int count = transmit.size();
    bit  known = norm_pulse_freq == pulse_freq && norm_pulse_width == pulse_width &&
        norm_transmit.size() == count;
    real peak = 0.0;
    if (known) foreach (transmit[i]) if (transmit[i] != norm_transmit[i]) known = 0;
    if (known) return norm_value;
    if (norm_pulse_freq != pulse_freq || norm_pulse_width != pulse_width) begin
      norm_pulse_re = new[2 * steps + 1];
      norm_pulse_im = new[2 * steps + 1];
      foreach (norm_pulse_re[q])
      pulse_complex(real'(q - steps) / 16.0, norm_pulse_re[q], norm_pulse_im[q]);
      norm_pulse_freq  = pulse_freq;
      norm_pulse_width = pulse_width;
    end
    for (int q = -steps; q < 16 * count + steps; q++) begin
      real sum_re = 0.0;
      real sum_im = 0.0;
      real square;
      for (int i = 0; i < count; i++) begin
        int offset = q - 16 * i;
        if (transmit[i] == 0 || offset < -steps || offset > steps) continue;
        sum_re += real'(transmit[i]) * norm_pulse_re[offset+steps];
        sum_im += real'(transmit[i]) * norm_pulse_im[offset+steps];
      end
      square = sum_re * sum_re - sum_im * sum_im;
      if (square < 0.0) square = -square;
      if (square > peak) peak = square;
    end
    norm_transmit = transmit;
    norm_value    = peak;
    return peak;
  endfunction

  // Echo of one scatterer on one ring for a firing. Transmit sample i (+1, -1
  // or 0, counted from the ring's own transmit start) arrives at acquisition
  // position `position` + i, spread over the path differences in `spread`,
  // which all weigh the same. The echo is a Re(e) + b Re(e^2) / norm, with e
  // the complex echo of the sequence, so the harmonic keeps its sign when the
  // transmit is inverted.
  function automatic void add_transmit_echo(int ring, longint t0_cycle, int rx_origin,
                                            real position, real spread[$], int transmit[],
                                            real amplitude, real harmonic);
    real base = real'(SPC * t0_cycle + rx_origin + latency[ring]) + position;
    real low = 0.0;
    real high = 0.0;
    real norm = 0.0;
    longint first_n, last_n;
    real kernel_re[], kernel_im[];
    real samples    [];
    bit  any_on = 0;
    foreach (transmit[i]) if (transmit[i] != 0) any_on = 1;
    if (!any_on || (amplitude == 0.0 && harmonic == 0.0)) return;
    if (spread.size() == 0) spread.push_back(0.0);
    foreach (spread[m]) begin
      if (spread[m] < low) low = spread[m];
      if (spread[m] > high) high = spread[m];
    end
    if (harmonic != 0.0) norm = harmonic_norm(transmit);

    // path-averaged pulse at the whole-sample offsets n - base
    first_n = longint'($floor(base + low - PULSE_SPAN));
    last_n = longint'($ceil(base + high + PULSE_SPAN));
    kernel_re = new[last_n - first_n + 1];
    kernel_im = new[last_n - first_n + 1];
    foreach (kernel_re[n]) begin
      real offset = real'(first_n + n) - base;
      kernel_re[n] = 0.0;
      kernel_im[n] = 0.0;
      foreach (spread[m]) begin
        real re, im;
        if (offset - spread[m] < -PULSE_SPAN || offset - spread[m] > PULSE_SPAN) continue;
        pulse_complex(offset - spread[m], re, im);
        kernel_re[n] += re;
        kernel_im[n] += im;
      end
      kernel_re[n] /= real'(spread.size());
      kernel_im[n] /= real'(spread.size());
    end

    // the sequence through the kernel, sample u of the echo at time first_n + u
    samples = new[kernel_re.size() + transmit.size() - 1];
    foreach (samples[u]) begin
      real sum_re = 0.0;
      real sum_im = 0.0;
      int  first = u - kernel_re.size() + 1;
      int  last = u;
      if (first < 0) first = 0;
      if (last > transmit.size() - 1) last = transmit.size() - 1;
      for (int i = first; i <= last; i++) begin
        int n = u - i;
        if (transmit[i] == 0) continue;
        sum_re += real'(transmit[i]) * kernel_re[n];
        sum_im += real'(transmit[i]) * kernel_im[n];
      end
      samples[u] = amplitude * sum_re;
      if (norm > 0.0) samples[u] += harmonic * (sum_re * sum_re - sum_im * sum_im) / norm;
    end
    wave_ring.push_back(ring);
    wave_start.push_back(first_n);
    wave_value.push_back(samples);
  endfunction

  // arrival of a point scatterer at depth d on a ring, in acquisition samples
  function automatic real arrival(real depth, real rho, real sag_value);
    real axial = depth / 2.0 - sag_value;
    return depth / 2.0 + $sqrt(rho * rho + axial * axial);
  endfunction

  // Path differences against the same depth on the axis, transmit leg plus
  // receive leg, in samples. Half a turn of the annulus is sampled, because
  // the other half mirrors it. For a harmonic phase swing of z radians the
  // M = ceil(z) + 8 azimuths leave an error of the order of J_2M(z), which is
  // negligible.
  function automatic void path_spread(real depth, real lateral, real rho, real sag_value,
                                      ref real spread[$]);
    real axial = depth / 2.0 - sag_value;
    real centre = $sqrt(rho * rho + axial * axial);
    real leg[$];
    real phase;
    int points;
    spread.delete();
    if (lateral == 0.0 || centre == 0.0) begin
      spread.push_back(0.0);
      return;
    end
    if (rho == 0.0) begin
      spread.push_back(2.0 * ($sqrt(lateral * lateral + axial * axial) - centre));
      return;
    end
    phase  = 4.0 * PI * pulse_freq * rho * ((lateral < 0.0) ? -lateral : lateral) / centre;
    points = int'($ceil(phase)) + 8;
    if (points > 64) points = 64;
    for (int m = 0; m < points; m++) begin
      real angle = PI * (real'(m) + 0.5) / real'(points);
      leg.push_back(
          $sqrt(rho * rho + lateral * lateral - 2.0 * rho * lateral * $cos(angle) + axial * axial
          ) - centre);
    end
    foreach (leg[m]) foreach (leg[n]) spread.push_back(leg[m] + leg[n]);
  endfunction

  // ---------------------------------------------------------------------------
  // Two-way echoes of the real geometry
  // ---------------------------------------------------------------------------
  localparam int GRID = 16;

  // One-way paths from points of a ring's annulus to the scatterer, in
  // samples. Half the annulus is sampled, because the other half mirrors it,
  // with enough azimuths for the phase swing at the highest frequency heard.
  function automatic void ring_legs(real rho, real sag_value, real top_freq, ref real legs[$]);
    real axial = echo_depth / 2.0 - sag_value;
    real lateral = echo_lateral;
    real centre = $sqrt(rho * rho + lateral * lateral + axial * axial);
    real swing;
    int points;
    legs.delete();
    if (lateral == 0.0 || rho == 0.0) begin
      legs.push_back(centre);
      return;
    end
    swing  = 4.0 * PI * top_freq * rho * ((lateral < 0.0) ? -lateral : lateral) / centre;
    points = int'($ceil(swing)) + 8;
    if (points > 64) points = 64;
    for (int m = 0; m < points; m++) begin
      real angle = PI * (real'(m) + 0.5) / real'(points);
      legs.push_back($sqrt(rho * rho + lateral * lateral - 2.0 * rho * lateral * $cos(angle) +
                           axial * axial));
    end
  endfunction

  function automatic void two_way_begin(real depth, real lateral);
    echo_depth   = depth;
    echo_lateral = lateral;
    foreach (ring_given[r]) ring_given[r] = 0;
  endfunction

  // ring geometry, and its transmit from absolute sample time `start` on
  function automatic void two_way_ring(int ring, real rho, real sag_value, longint start,
                                      int transmit[]);
    ring_given[ring]    = 1;
    ring_rho[ring]      = rho;
    ring_sag[ring]      = sag_value;
    ring_start[ring]    = start;
    ring_transmit[ring] = transmit;
  endfunction

  function automatic bit same_transmit(int a, int b);
    int first[] = ring_transmit[a];
    int second[] = ring_transmit[b];
    if (first.size() != second.size()) return 0;
    foreach (first[i]) if (first[i] != second[i]) return 0;
    return 1;
  endfunction

  // field value at absolute sample time t, cubic between grid points
  function automatic void field_at(real t, output real re, output real im);
    real    x = t * real'(GRID) - real'(field_first);
    longint j = longint'($floor(x));
    real    mu = x - real'(j);
    real    w[4];
    re = 0.0;
    im = 0.0;
    if (j < 1 || j + 2 >= field_re.size()) return;
    w[0] = -mu * (mu - 1.0) * (mu - 2.0) / 6.0;
    w[1] = (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0;
    w[2] = -(mu + 1.0) * mu * (mu - 2.0) / 2.0;
    w[3] = (mu + 1.0) * mu * (mu - 1.0) / 6.0;
    for (int q = 0; q < 4; q++) begin
      re += w[q] * field_re[j-1+q];
      im += w[q] * field_im[j-1+q];
    end
  endfunction

  // Field p of every transmitting ring at the scatterer, each ring weighing
  // the same, then its echo a Re(p) + b Re(p^2) / norm on every ring along
  // each receive path. The harmonic therefore comes from the field at the
  // scatterer and keeps its sign when the transmit is inverted. A scatterer at
  // the transmit focus echoes one on-sample with peak a, as the fixed pulse does.
  function automatic void two_way_end(real amplitude, real harmonic);
    real    top_freq = (harmonic != 0.0) ? 2.0 * pulse_freq : pulse_freq;
    real    legs      [MAX_RINGS] [$];
    real    leg_low   [MAX_RINGS];
    real    leg_high  [MAX_RINGS];
    int     sources   [$];
    bit     grouped   [MAX_RINGS];
    int     group_seq [$];
    longint group_low [$];
    real    kernel_re [$] [];
    real    kernel_im [$] [];
    longint low, high;
    real    norm = 0.0;
    real    weight;

    for (int r = 0; r < MAX_RINGS; r++) begin
      int  transmit[] = ring_transmit[r];
      real found[$];
      grouped[r] = 0;
      if (!ring_given[r]) continue;
      foreach (transmit[i]) begin
        if (transmit[i] != 0) begin
          sources.push_back(r);
          break;
        end
      end
      ring_legs(ring_rho[r], ring_sag[r], top_freq, found);
      legs[r]     = found;
      leg_low[r]  = found[0];
      leg_high[r] = found[0];
      foreach (found[m]) begin
        if (found[m] < leg_low[r]) leg_low[r] = found[m];
        if (found[m] > leg_high[r]) leg_high[r] = found[m];
      end
    end
    if (sources.size() == 0 || (amplitude == 0.0 && harmonic == 0.0)) return;
    if (harmonic != 0.0) norm = harmonic_norm(ring_transmit[sources[0]]);
    weight = 1.0 / real'(sources.size());

    // kernel of each group of rings with the same sequence, for its sample 0
    foreach (sources[a]) begin
      int t = sources[a];
      longint first = longint'($floor((real'(ring_start[t]) + leg_low[t] - PULSE_SPAN) * GRID));
      longint last = longint'($ceil((real'(ring_start[t]) + leg_high[t] + PULSE_SPAN) * GRID));
      real part_re[], part_im[];
      real found[$];
      if (grouped[t]) continue;
      for (int b = a + 1; b < sources.size(); b++) begin
        int u = sources[b];
        if (grouped[u] || !same_transmit(t, u)) continue;
        if (real'(ring_start[u]) + leg_low[u] - PULSE_SPAN < real'(first) / GRID)
          first = longint'($floor((real'(ring_start[u]) + leg_low[u] - PULSE_SPAN) * GRID));
        if (real'(ring_start[u]) + leg_high[u] + PULSE_SPAN > real'(last) / GRID)
          last = longint'($ceil((real'(ring_start[u]) + leg_high[u] + PULSE_SPAN) * GRID));
      end
      part_re = new[last - first + 1];
      part_im = new[last - first + 1];
      foreach (part_re[g]) begin
        part_re[g] = 0.0;
        part_im[g] = 0.0;
      end
      for (int b = a; b < sources.size(); b++) begin
        int u = sources[b];
        if (grouped[u] || !same_transmit(t, u)) continue;
        grouped[u] = 1;
        found = legs[u];
        foreach (found[m]) begin
          real centre = real'(ring_start[u]) + found[m];
          longint g_low = longint'($ceil((centre - PULSE_SPAN) * GRID));
          longint g_high = longint'($floor((centre + PULSE_SPAN) * GRID));
          for (longint g = g_low; g <= g_high; g++) begin
            real re, im;
            pulse_complex(real'(g) / GRID - centre, re, im);
            part_re[g-first] += weight * re / real'(found.size());
            part_im[g-first] += weight * im / real'(found.size());
          end
        end
      end
      group_seq.push_back(t);
      group_low.push_back(first);
      kernel_re.push_back(part_re);
      kernel_im.push_back(part_im);
    end

    // each group's sequence played through its kernel
    low  = group_low[0];
    high = group_low[0];
    foreach (group_seq[k]) begin
      longint span = ring_transmit[group_seq[k]].size() - 1;
      if (group_low[k] < low) low = group_low[k];
      if (group_low[k] + kernel_re[k].size() + GRID * span > high)
        high = group_low[k] + kernel_re[k].size() + GRID * span;
    end
    field_first = low;
    field_re = new[high - low + 1];
    field_im = new[high - low + 1];
    foreach (field_re[g]) begin
      field_re[g] = 0.0;
      field_im[g] = 0.0;
    end
    foreach (group_seq[k]) begin
      int  seq[] = ring_transmit[group_seq[k]];
      real part_re[] = kernel_re[k];
      real part_im[] = kernel_im[k];
      foreach (seq[i]) begin
        longint offset = group_low[k] + GRID * i - low;
        if (seq[i] == 0) continue;
        foreach (part_re[g]) begin
          field_re[offset+g] += real'(seq[i]) * part_re[g];
          field_im[offset+g] += real'(seq[i]) * part_im[g];
        end
      end
    end

    // the field along every receive path of each ring
    for (int r = 0; r < MAX_RINGS; r++) begin
      longint first_n, last_n;
      real samples[];
      real found[$] = legs[r];
      if (!ring_given[r]) continue;
      first_n = longint'($floor(real'(low) / GRID + leg_low[r] + real'(latency[r])));
      last_n  = longint'($ceil(real'(high) / GRID + leg_high[r] + real'(latency[r])));
      samples = new[last_n - first_n + 1];
      foreach (samples[n]) begin
        real value = 0.0;
        foreach (found[m]) begin
          real re, im;
          field_at(real'(first_n + n - latency[r]) - found[m], re, im);
          value += amplitude * re;
          if (norm > 0.0) value += harmonic * (re * re - im * im) / norm;
        end
        samples[n] = value / real'(found.size());
      end
      wave_ring.push_back(r);
      wave_start.push_back(first_n);
      wave_value.push_back(samples);
    end
  endfunction

  function automatic real signal_at(int ring, longint t);
    real value = 0.0;
    if (tone_amplitude != 0.0)
      value += tone_amplitude * $sin(2.0 * PI * tone_freq * real'(t) + tone_phase[ring]);
    if (noise != 0.0) value += noise * uniform();
    foreach (echo_time[i]) begin
      real offset;
      if (echo_ring[i] != ring) continue;
      offset = real'(t) - echo_time[i];
      if (offset < -PULSE_SPAN || offset > PULSE_SPAN) continue;
      value += echo_amp[i] * $cos(
          2.0 * PI * pulse_freq * offset
      ) * $exp(
          -(offset / pulse_width) * (offset / pulse_width)
      );
    end
    foreach (wave_ring[i]) begin
      if (wave_ring[i] != ring || t < wave_start[i] || t >= wave_start[i] + wave_value[i].size())
        continue;
      value += wave_value[i][t-wave_start[i]];
    end
    return value;
  endfunction

  function automatic void prune(longint t);
    for (int i = echo_time.size() - 1; i >= 0; i--) begin
      if (echo_time[i] + PULSE_SPAN < real'(t)) begin
        echo_time.delete(i);
        echo_amp.delete(i);
        echo_ring.delete(i);
      end
    end
    for (int i = wave_ring.size() - 1; i >= 0; i--) begin
      if (wave_start[i] + wave_value[i].size() < t) begin
        wave_ring.delete(i);
        wave_start.delete(i);
        wave_value.delete(i);
      end
    end
  endfunction

  // word for the next rising edge
  always @(posedge clk_i) begin
    automatic longint next_cycle = cycle_i + 1;
    automatic logic [NUM_RINGS-1:0][SPC-1:0][ADC_W-1:0] data;
    automatic logic [NUM_RINGS-1:0][SPC-1:0] over;
    if (!seeded) begin
      seed_process(1);
      seeded = 1;
    end
    prune(SPC * next_cycle);
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int lane = 0; lane < SPC; lane++) begin
        automatic longint t = SPC * next_cycle + lane;
        automatic int sample;
        automatic bit flag = 0;
        if (ramp_mode) begin
          sample = int'((t + ramp_offset[r]) & 12'hFFF);
          if (ramp_errors > 0 && $urandom_range(999) == 0) begin
            sample = (sample + 5) & 12'hFFF;
            ramp_errors--;
          end
          sample = int'(sign_extend(sample, ADC_W));
        end else if (random_data) begin
          sample = int'(sign_extend($urandom, ADC_W));
        end else begin
          automatic real value = signal_at(r, t);
          sample = (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
          if (sample > ADC_MAX) begin
            sample = ADC_MAX;
            flag   = 1;
          end
          if (sample < ADC_MIN) begin
            sample = ADC_MIN;
            flag   = 1;
          end
        end
        if (over_permille > 0 && $urandom_range(999) < over_permille) flag = 1;
        data[r][lane] = ADC_W'(sample);
        over[r][lane] = flag;
        history.put(next_cycle, r, lane, sample, flag);
      end
    end
    adc_data_o <= data;
    adc_ovr_o  <= over;
  end

endmodule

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
  int            latency        [MAX_RINGS];
  real           noise;
  bit            random_data;
  real           tone_amplitude;
  real           tone_freq;
  real           tone_phase     [MAX_RINGS];
  bit            ramp_mode;
  int            ramp_offset    [MAX_RINGS];
  int            ramp_errors;
  int            over_permille;
  real           pulse_freq;
  real           pulse_width;

  // echoes in absolute sample time
  real           echo_time      [        $];
  real           echo_amp       [        $];
  int            echo_ring      [        $];

  initial begin
    history = new(NUM_RINGS, SPC);
    seeded  = 0;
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
    echo_time.delete();
    echo_amp.delete();
    echo_ring.delete();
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

  // arrival of a point scatterer at depth d on a ring, in acquisition samples
  function automatic real arrival(real depth, real rho, real sag_value);
    real axial = depth / 2.0 - sag_value;
    return depth / 2.0 + $sqrt(rho * rho + axial * axial);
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

// =============================================================================
// alb_tx_gen.sv : transmit pattern playback with per-ring delays
// =============================================================================

`include "alb_assert.svh"

module alb_tx_gen
  import alb_pkg::*;
#(
    parameter int NUM_RINGS = 8,
    parameter int SPC       = 4
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // Only the strobe, zone, shot, coded, invert and STA fields of the firing are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  fire_t                                           fire_i,
    input  zone_cfg_t [    ZONES-1:0]                       zone_cfg_i,
    input  code_cfg_t [    ZONES-1:0]                       code_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pattern_t  [ PATTERNS-1:0]                       pattern_i,
    output logic      [NUM_RINGS-1:0][SPC-1:0][PULSE_W-1:0] tx_pulse_o
);

  localparam int SPC_SHIFT = $clog2(SPC);
  localparam int WAIT_W = TX_DELAY_W - SPC_SHIFT;
  localparam int PLAY_SAMPLES = PATTERN_LEN_MAX + SPC;
  localparam int REACH_W = $clog2(CHIP_LEN_MAX + SPC);
  localparam int REACH_MAX = (1 << REACH_W) - 1;

  typedef logic [PATTERN_LEN_MAX-1:0][PULSE_W-1:0] codes_t;
  typedef logic [PLAY_SAMPLES-1:0][PULSE_W-1:0] play_t;
  typedef logic [CHIPS_MAX-1:0][PULSE_W-1:0] chips_t;
  typedef logic [CHIP_LEN_MAX-1:0][PULSE_W-1:0] wave_t;
  typedef logic [CHIP_COUNT_W-1:0] chip_t;
  typedef logic [$clog2(CHIP_LEN_MAX)-1:0] phase_t;
  typedef logic [REACH_W-1:0] reach_t;
  typedef reach_t [SPC-1:0] wraps_t;
  typedef logic [SPC_SHIFT:0] step_t;

  // latched at the fire strobe
  logic                                                      latch_q;
  codes_t                                                    code_q;
  logic     [PATTERN_LEN_W-1:0]                              length_q;
  logic     [    NUM_RINGS-1:0][TX_DELAY_W-1:0]              delay_q;
  logic                                                      coded_q;
  logic                                                      invert_q;
  chips_t                                                    chips_q;
  chip_t                                                     count_q;
  logic     [   CHIP_LEN_W-1:0]                              chip_len_q;
  logic     [    NUM_RINGS-1:0]                              ring_on_q;

  // cleaned pattern and delay split into words and lanes
  logic                                                      split_q;
  codes_t                                                    clean_q;
  logic     [    NUM_RINGS-1:0][    WAIT_W-1:0]              wait_load_q;
  logic     [    NUM_RINGS-1:0][ SPC_SHIFT-1:0]              lane_q;
  logic                                                      split_coded_q;
  chips_t                                                    split_chips_q;
  chip_t                                                     split_count_q;
  logic     [   CHIP_LEN_W-1:0]                              split_len_q;
  wraps_t                                                    split_wrap_q;
  logic     [    NUM_RINGS-1:0]                              split_on_q;

  // playback state of each ring
  play_t    [    NUM_RINGS-1:0]                              play_q;
  logic     [    NUM_RINGS-1:0][    WAIT_W-1:0]              wait_q;
  logic     [    NUM_RINGS-1:0][       SPC-1:0][PULSE_W-1:0] pulse_q;

  // code of the firing being played
  logic                                                      play_coded_q;
  chips_t                                                    play_chips_q;
  wave_t                                                     play_wave_q;
  wraps_t                                                    play_wrap_q;

  // chip and phase of the next sample, chips left and lanes of the first
  // word to skip
  chip_t    [    NUM_RINGS-1:0]                              chip_q;
  phase_t   [    NUM_RINGS-1:0]                              phase_q;
  chip_t    [    NUM_RINGS-1:0]                              left_q;
  logic     [    NUM_RINGS-1:0][ SPC_SHIFT-1:0]              skip_q;

  pattern_t                                                  selected;
  chips_t                                                    shot_chips;
  logic     [   CHIP_LEN_W-1:0]                              chip_len;
  play_t                                                     padded;
  play_t    [    NUM_RINGS-1:0]                              placed;
  logic     [    NUM_RINGS-1:0][       SPC-1:0][PULSE_W-1:0] coded_word;
  chip_t    [    NUM_RINGS-1:0]                              chip_next;
  phase_t   [    NUM_RINGS-1:0]                              phase_next;
  chip_t    [    NUM_RINGS-1:0]                              left_next;

  // ---------------------------------------------------------------------------
  // Latch
  // ---------------------------------------------------------------------------
  assign selected = pattern_i[zone_cfg_i[fire_i.zone].pattern];
  assign shot_chips = (fire_i.shot == SHOT_B) && code_cfg_i[fire_i.zone].paired ?
      code_cfg_i[fire_i.zone].code_b : code_cfg_i[fire_i.zone].code_a;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_q <= 1'b0;
      split_q <= 1'b0;
    end else begin
      latch_q <= fire_i.valid;
      split_q <= latch_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire_i.valid) begin
      code_q   <= selected.code;
      length_q <= selected.length;
      for (int r = 0; r < NUM_RINGS; r++) begin
        delay_q[r]   <= fire_i.sta ? '0 : zone_cfg_i[fire_i.zone].tx_delay[r];
        ring_on_q[r] <= !fire_i.sta || (fire_i.tx_ring == RING_W'(r));
      end
      coded_q    <= fire_i.coded;
      invert_q   <= fire_i.invert;
      chips_q    <= shot_chips;
      count_q    <= code_cfg_i[fire_i.zone].chips;
      chip_len_q <= code_cfg_i[fire_i.zone].chip_len;
    end
  end

  // ---------------------------------------------------------------------------
  // Clean and split
  // ---------------------------------------------------------------------------
  // A chip length of zero plays as one and a length above 16 as 16
  assign chip_len = (chip_len_q == '0) ? CHIP_LEN_W'(1) :
                    (chip_len_q > CHIP_LEN_W'(CHIP_LEN_MAX)) ? CHIP_LEN_W'(CHIP_LEN_MAX) : chip_len_q;

  // Samples past LENGTH and the reserved code 10 both become off. A LENGTH
  // above 64 plays the whole table. Chip end m sits at m L, held at the top
  // of its range when m L is past every phase a word can reach. An inverted
  // shot swaps the positive and negative codes here, once for every ring.
  always_ff @(posedge clk_i) begin
    if (latch_q) begin
      for (int i = 0; i < PATTERN_LEN_MAX; i++) begin
        if ((PATTERN_LEN_W'(i) < length_q) && (code_q[i] != PULSE_RSVD)) begin
          clean_q[i] <= (invert_q && (code_q[i] != PULSE_OFF)) ? code_q[i] ^ 2'b10 : code_q[i];
        end else begin
          clean_q[i] <= PULSE_OFF;
        end
      end
      for (int r = 0; r < NUM_RINGS; r++) begin
        wait_load_q[r] <= delay_q[r][TX_DELAY_W-1:SPC_SHIFT];
        lane_q[r]      <= delay_q[r][SPC_SHIFT-1:0];
      end
      split_coded_q <= coded_q;
      split_chips_q <= chips_q;
      split_count_q <= (count_q > chip_t'(CHIPS_MAX)) ? chip_t'(CHIPS_MAX) : count_q;
      split_len_q   <= chip_len_q;
      split_on_q    <= ring_on_q;
      for (int m = 1; m <= SPC; m++) begin
        split_wrap_q[m-1] <= (m * int'(chip_len) > REACH_MAX) ? reach_t'(REACH_MAX) :
            reach_t'(m * int'(chip_len));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chip sequence
  // ---------------------------------------------------------------------------
  // Every lane finds its chip and phase from the registered state of the word
  // and not from the lane before it, to keep the path short. Each ring counts
  // down its own chips left, which a lane compares with its step of at most
  // SPC chips. A chip at or past the count stops the counters and plays off.
  // The arms assign a result rather than return it, because the line
  // coverage of Verilator misses a case arm that holds only a return.
  function automatic logic [PULSE_W-1:0] chip_sample(logic [PULSE_W-1:0] chip,
                                                     logic [PULSE_W-1:0] sample);
    logic [PULSE_W-1:0] signed_sample;
    unique case (chip)
      PULSE_POS: signed_sample = sample;
      PULSE_NEG: signed_sample = (sample == PULSE_OFF) ? PULSE_OFF : sample ^ 2'b10;
      default:   signed_sample = PULSE_OFF;
    endcase
    return signed_sample;
  endfunction

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      step_t  [  SPC:0]              step;
      reach_t [  SPC:0]              rest;
      logic   [SPC-1:0][PULSE_W-1:0] code;
      logic   [SPC-1:0][PULSE_W-1:0] sample;
      step_t                         taken;
      phase_t                        last;

      // Chips ended and phase after k samples. Because the phase is below L,
      // k samples end at most k chips.
      for (int k = 0; k <= SPC; k++) begin
        reach_t position;
        position = reach_t'(phase_q[r]) + reach_t'(k);
        step[k]  = '0;
        rest[k]  = position;
        for (int m = 1; m <= k; m++) begin
          if (position >= play_wrap_q[m-1]) begin
            step[k] = step_t'(m);
            rest[k] = position - play_wrap_q[m-1];
          end
        end
      end

      // chip codes of the word
      for (int m = 0; m < SPC; m++) begin
        code[m] = play_chips_q[chip_q[r][CHIP_COUNT_W-2:0]+(CHIP_COUNT_W-1)'(m)];
      end

      // Samples in order, then shifted past the skipped lanes. Lane k has
      // ended at most k chips, so its chip is picked from chips 0 to k by
      // compares, which give every index a defined value. An indexed read left
      // x in the synthesis reference for the index a lane never reaches.
      for (int k = 0; k < SPC; k++) begin
        logic [PULSE_W-1:0] chip;
        chip = code[0];
        for (int m = 1; m <= k; m++) begin
          if (step[k][SPC_SHIFT-1:0] == SPC_SHIFT'(m)) chip = code[m];
        end
        sample[k] = PULSE_OFF;
        if (chip_t'(step[k]) < left_q[r]) begin
          sample[k] = chip_sample(chip, play_wave_q[phase_t'(rest[k])]);
        end
      end

      for (int l = 0; l < SPC; l++) begin
        coded_word[r][l] = PULSE_OFF;
        if (SPC_SHIFT'(l) >= skip_q[r]) begin
          coded_word[r][l] = sample[SPC_SHIFT'(l)-skip_q[r]];
        end
      end

      // state for the next word
      taken = step[SPC];
      last  = phase_t'(rest[SPC]);
      for (int s = 1; s < SPC; s++) begin
        if (skip_q[r] == SPC_SHIFT'(s)) begin
          taken = step[SPC-s];
          last  = phase_t'(rest[SPC-s]);
        end
      end

      if (chip_t'(taken) < left_q[r]) begin
        chip_next[r]  = chip_q[r] + chip_t'(taken);
        phase_next[r] = last;
        left_next[r]  = left_q[r] - chip_t'(taken);
      end else begin
        chip_next[r]  = chip_q[r] + left_q[r];
        phase_next[r] = '0;
        left_next[r]  = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Playback
  // ---------------------------------------------------------------------------
  assign padded = {clean_q, {(PULSE_W * SPC) {1'b0}}};

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      placed[r] = padded >> (PULSE_W * (SPC - int'(lane_q[r])));
    end
  end

  // A load replaces whatever is playing, so a new firing cuts the old pattern
  // at its own T0 word. The silent rings of an STA firing load nothing, which
  // cuts their old pattern at the same word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      play_q       <= '0;
      wait_q       <= '0;
      pulse_q      <= '0;
      play_coded_q <= 1'b0;
      play_wrap_q  <= '0;
      chip_q       <= '0;
      phase_q      <= '0;
      left_q       <= '0;
      skip_q       <= '0;
    end else begin
      if (split_q) begin
        play_coded_q <= split_coded_q;
        play_wrap_q  <= split_wrap_q;
      end
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (wait_q[r] != '0) begin
          pulse_q[r] <= '0;
        end else if (play_coded_q) begin
          pulse_q[r] <= coded_word[r];
        end else begin
          pulse_q[r] <= play_q[r][SPC-1:0];
        end
        if (split_q) begin
          play_q[r]  <= (split_coded_q || !split_on_q[r]) ? '0 : placed[r];
          wait_q[r]  <= wait_load_q[r];
          chip_q[r]  <= '0;
          phase_q[r] <= '0;
          left_q[r]  <= (split_coded_q && split_on_q[r]) ? split_count_q : '0;
          skip_q[r]  <= lane_q[r];
        end else if (wait_q[r] != '0) begin
          wait_q[r] <= wait_q[r] - 1'b1;
        end else begin
          play_q[r]  <= play_q[r] >> (PULSE_W * SPC);
          chip_q[r]  <= chip_next[r];
          phase_q[r] <= phase_next[r];
          left_q[r]  <= left_next[r];
          skip_q[r]  <= '0;
        end
      end
    end
  end

  // The code and waveform are read only while left_q is non-zero
  always_ff @(posedge clk_i) begin
    if (split_q) begin
      play_chips_q <= split_chips_q;
      play_wave_q  <= clean_q[CHIP_LEN_MAX-1:0];
    end
  end

  assign tx_pulse_o = pulse_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(build_legal_a, build_ok(NUM_RINGS, SPC))
  `ALB_ASSERT_INIT(spc_power_of_two_a, (1 << SPC_SHIFT) == SPC)

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    for (genvar l = 0; l < SPC; l++) begin : g_lane
      `ALB_ASSERT(no_reserved_code_a, tx_pulse_o[r][l] != PULSE_RSVD)
    end
    `ALB_ASSERT(off_while_waiting_a, wait_q[r] != '0 && !split_q |=> tx_pulse_o[r] == '0)
    `ALB_ASSERT(chip_range_a,
                (CHIP_COUNT_W + 1)'(chip_q[r]) + (CHIP_COUNT_W + 1)'(left_q[r]) <=
                              (CHIP_COUNT_W + 1)'(CHIPS_MAX))
    `ALB_ASSERT(phase_range_a, left_q[r] != '0 |-> reach_t'(phase_q[r]) < play_wrap_q[0])
  end

`ifndef SYNTHESIS
  logic                 code_ok;
  logic [NUM_RINGS-1:0] silent_q;

  assign code_ok = (split_count_q != '0) && (split_len_q != '0) &&
                   (split_len_q <= CHIP_LEN_W'(CHIP_LEN_MAX));

  // rings held off by the STA firing loaded last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      silent_q <= '0;
    end else if (split_q) begin
      silent_q <= ~split_on_q;
    end
  end
`endif

  `ALB_ASSERT(code_legal_a, split_q && split_coded_q |-> code_ok)
  `ALB_ASSERT(invert_uncoded_shot_b_a,
              fire_i.valid && fire_i.invert |-> fire_i.shot == SHOT_B && !fire_i.coded)

  // STA firings
  `ALB_ASSERT(sta_shot_a_a, fire_i.valid && fire_i.sta |-> fire_i.shot == SHOT_A && !fire_i.invert)
  `ALB_ASSERT(sta_uncoded_a, fire_i.valid && fire_i.sta |-> !fire_i.coded && !fire_i.paired)
  `ALB_ASSERT(sta_ring_exists_a, fire_i.valid && fire_i.sta |-> int'(fire_i.tx_ring) < NUM_RINGS)

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_silent
    `ALB_ASSERT(sta_silent_ring_a, silent_q[r] |=> tx_pulse_o[r] == '0)
  end

  // Cover points
  `ALB_COVER(cov_chip_len_1, split_q && split_coded_q && split_len_q == CHIP_LEN_W'(1))
  `ALB_COVER(cov_chip_len_16, split_q && split_coded_q && split_len_q == CHIP_LEN_W'(CHIP_LEN_MAX))
  `ALB_COVER(cov_invert_latched, latch_q && invert_q && !coded_q)
  `ALB_COVER(cov_invert_cuts_pattern, split_q && invert_q && play_q != '0)
  `ALB_COVER(cov_sta_cuts_pattern, split_q && split_on_q != '1 && play_q != '0)

endmodule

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
    // Only the strobe and the zone of the firing are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  fire_t                                           fire_i,
    input  zone_cfg_t [    ZONES-1:0]                       zone_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pattern_t  [ PATTERNS-1:0]                       pattern_i,
    output logic      [NUM_RINGS-1:0][SPC-1:0][PULSE_W-1:0] tx_pulse_o
);

  localparam int SPC_SHIFT = $clog2(SPC);
  localparam int WAIT_W = TX_DELAY_W - SPC_SHIFT;
  localparam int PLAY_SAMPLES = PATTERN_LEN_MAX + SPC;

  typedef logic [PATTERN_LEN_MAX-1:0][PULSE_W-1:0] codes_t;
  typedef logic [PLAY_SAMPLES-1:0][PULSE_W-1:0] play_t;

  // latched at the fire strobe
  logic                                                      latch_q;
  codes_t                                                    code_q;
  logic     [PATTERN_LEN_W-1:0]                              length_q;
  logic     [    NUM_RINGS-1:0][TX_DELAY_W-1:0]              delay_q;

  // cleaned pattern and delay split into words and lanes
  logic                                                      split_q;
  codes_t                                                    clean_q;
  logic     [    NUM_RINGS-1:0][    WAIT_W-1:0]              wait_load_q;
  logic     [    NUM_RINGS-1:0][ SPC_SHIFT-1:0]              lane_q;

  // playback state of each ring
  play_t    [    NUM_RINGS-1:0]                              play_q;
  logic     [    NUM_RINGS-1:0][    WAIT_W-1:0]              wait_q;
  logic     [    NUM_RINGS-1:0][       SPC-1:0][PULSE_W-1:0] pulse_q;

  pattern_t                                                  selected;
  play_t                                                     padded;
  play_t    [    NUM_RINGS-1:0]                              placed;

  // ---------------------------------------------------------------------------
  // Latch
  // ---------------------------------------------------------------------------
  assign selected = pattern_i[zone_cfg_i[fire_i.zone].pattern];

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
        delay_q[r] <= zone_cfg_i[fire_i.zone].tx_delay[r];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Clean and split
  // ---------------------------------------------------------------------------
  // Samples past LENGTH and the reserved code 10 both become off. A LENGTH
  // above 64 plays the whole table.
  always_ff @(posedge clk_i) begin
    if (latch_q) begin
      for (int i = 0; i < PATTERN_LEN_MAX; i++) begin
        if ((PATTERN_LEN_W'(i) < length_q) && (code_q[i] != PULSE_RSVD)) begin
          clean_q[i] <= code_q[i];
        end else begin
          clean_q[i] <= PULSE_OFF;
        end
      end
      for (int r = 0; r < NUM_RINGS; r++) begin
        wait_load_q[r] <= delay_q[r][TX_DELAY_W-1:SPC_SHIFT];
        lane_q[r]      <= delay_q[r][SPC_SHIFT-1:0];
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
  // at its own T0 word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      play_q  <= '0;
      wait_q  <= '0;
      pulse_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        pulse_q[r] <= (wait_q[r] == '0) ? play_q[r][SPC-1:0] : '0;
        if (split_q) begin
          play_q[r] <= placed[r];
          wait_q[r] <= wait_load_q[r];
        end else if (wait_q[r] != '0) begin
          wait_q[r] <= wait_q[r] - 1'b1;
        end else begin
          play_q[r] <= play_q[r] >> (PULSE_W * SPC);
        end
      end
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
  end

endmodule

// =============================================================================
// alb_focus_law.sv : focus-law engine, per-sample delays of every ring
// =============================================================================

`include "alb_assert.svh"

module alb_focus_law
  import alb_pkg::*;
  import alb_focus_pkg::*;
#(
    parameter int NUM_RINGS = 8,
    parameter int SPC       = 4
) (
    input  logic                               clk_i,
    // The assertion macros read rst_ni in disable iff, which is no synchronous flop use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  fire_t                              fire_i,
    input  ring_cfg_t [NUM_RINGS-1:0]          ring_cfg_i,
    input  logic                               rx_start_i,
    output word_tag_t                          delay_tag_o,
    output delay_t    [NUM_RINGS-1:0][SPC-1:0] delay_o,
    output logic                               focus_error_o
);

  // verilog_format: off
  localparam int LANE_W        = $clog2(SPC);
  localparam int INTERVAL_W    = $clog2(ANCHOR_INTERVAL);
  localparam int WORDS_PER_SET = ANCHOR_INTERVAL / SPC;
  localparam int SET_WORD_W    = $clog2(WORDS_PER_SET);
  localparam int PAIRS         = NUM_RINGS * SPC;
  localparam int ROOTS_PER_SET = 2 * PAIRS;
  localparam int LEAD          = delay_lead(SPC);
  localparam int WAIT_W        = $clog2(LEAD + 1);
  localparam int LANE_LEAD     = LEAD - 2 - TWOWAY_STAGES;

  // Enough root pipelines to finish a set in half an interval: two in the
  // large build, where a set is 64 roots per 64 clocks, one in the small.
  localparam int ROOT_PIPES    = (2 * ROOTS_PER_SET + WORDS_PER_SET - 1) / WORDS_PER_SET;
  localparam int ISSUE_CYCLES  = ROOTS_PER_SET / ROOT_PIPES;
  localparam int ISSUE_W       = $clog2(ISSUE_CYCLES);
  // verilog_format: on

  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic [LANE_W-1:0] lane;
    logic              second;
  } root_tag_t;

  localparam int TAG_W = $bits(root_tag_t);

  // ---------------------------------------------------------------------------
  // Firing control
  // ---------------------------------------------------------------------------
  logic [ WORD_W-1:0] words_q;
  logic [    SET_W:0] sets_q;
  logic               armed_q;
  logic               wait_q;
  logic [ WAIT_W-1:0] wait_cnt_q;
  logic               run_q;
  logic [ WORD_W-1:0] word_q;
  logic               issue_busy_q;
  logic [ISSUE_W-1:0] issue_cnt_q;
  logic [  SET_W-1:0] issue_set_q;
  logic [    SET_W:0] next_set_q;
  logic               anchor_ready_q;

  logic               start_load;
  logic               last_word;
  logic               set_end;
  logic               boundary_load;
  logic               load_set;
  logic               step_all;
  logic               issue_next;
  logic               anchor_done;

  assign start_load    = wait_q && (wait_cnt_q == WAIT_W'(1));
  assign last_word     = word_q == words_q - WORD_W'(1);
  assign set_end       = &word_q[SET_WORD_W-1:0];
  assign boundary_load = run_q && !last_word && set_end;
  assign load_set      = start_load || boundary_load;
  assign step_all      = run_q && !last_word && !set_end;
  assign issue_next    = load_set && (next_set_q < sets_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q    <= '0;
      sets_q     <= '0;
      armed_q    <= 1'b0;
      wait_q     <= 1'b0;
      wait_cnt_q <= '0;
      run_q      <= 1'b0;
      word_q     <= '0;
    end else begin
      if (fire_i.valid) begin
        words_q <= fire_i.beam_words;
        sets_q  <= (SET_W + 1)'((fire_i.beam_words + WORD_W'(WORDS_PER_SET - 1)) >> SET_WORD_W);
        armed_q <= 1'b1;
      end else if (armed_q && rx_start_i) begin
        armed_q <= 1'b0;
      end

      // Word 0 enters the lanes LANE_LEAD clocks after rx_start, and the lane
      // state, the lane outputs and the two-way stages fill the rest of the lead.
      if (armed_q && rx_start_i) begin
        wait_q     <= 1'b1;
        wait_cnt_q <= WAIT_W'(LANE_LEAD);
      end else if (start_load) begin
        wait_q <= 1'b0;
      end else if (wait_q) begin
        wait_cnt_q <= wait_cnt_q - WAIT_W'(1);
      end

      if (start_load) begin
        run_q  <= 1'b1;
        word_q <= '0;
      end else if (run_q) begin
        run_q  <= !last_word;
        word_q <= word_q + WORD_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Anchor issue
  // ---------------------------------------------------------------------------
  // Set 0 is issued at the fire strobe. Every later set is issued when the
  // set before it is loaded into the lanes, because the lanes and the anchor
  // registers then hold one set each.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_busy_q <= 1'b0;
      issue_cnt_q  <= '0;
      issue_set_q  <= '0;
      next_set_q   <= '0;
    end else if (fire_i.valid) begin
      issue_busy_q <= 1'b1;
      issue_cnt_q  <= '0;
      issue_set_q  <= '0;
      next_set_q   <= (SET_W + 1)'(1);
    end else if (issue_next) begin
      issue_busy_q <= 1'b1;
      issue_cnt_q  <= '0;
      issue_set_q  <= SET_W'(next_set_q);
      next_set_q   <= next_set_q + (SET_W + 1)'(1);
    end else if (issue_busy_q) begin
      issue_busy_q <= issue_cnt_q != ISSUE_W'(ISSUE_CYCLES - 1);
      issue_cnt_q  <= issue_cnt_q + ISSUE_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Root pipelines
  // ---------------------------------------------------------------------------
  logic                                       iss_valid_q [ROOT_PIPES];
  root_tag_t                                  iss_tag_q   [ROOT_PIPES];
  logic        [  RHO_SQ_W-1:0]               iss_rho_sq_q[ROOT_PIPES];
  logic signed [     SAG_W-1:0]               iss_sag_q   [ROOT_PIPES];
  logic        [  SAMPLE_W-1:0]               iss_sample_q[ROOT_PIPES];

  logic                                       res_valid   [ROOT_PIPES];
  logic        [     TAG_W-1:0]               res_tag_bits[ROOT_PIPES];
  root_tag_t                                  res_tag     [ROOT_PIPES];
  logic        [    ROOT_W-1:0]               res_root    [ROOT_PIPES];
  logic signed [     RES_W-1:0]               res_residual[ROOT_PIPES];
  logic        [ROOT_PIPES-1:0]               pipe_busy;

  // Rings past the build read as zero, so the ring index never leaves the array
  logic        [ 2**RING_W-1:0][RHO_SQ_W-1:0] rho_sq_of;
  logic signed [ 2**RING_W-1:0][   SAG_W-1:0] sag_of;

  always_comb begin
    rho_sq_of = '0;
    sag_of    = '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      rho_sq_of[r] = ring_cfg_i[r].rho_sq;
      sag_of[r]    = ring_cfg_i[r].sag;
    end
  end

  for (genvar p = 0; p < ROOT_PIPES; p++) begin : g_pipe
    logic      [ISSUE_W-1:0] pair;
    root_tag_t               tag;

    if (ROOT_PIPES == 2) begin : g_wide
      assign pair       = issue_cnt_q;
      assign tag.second = 1'(p);
    end else begin : g_serial
      assign pair       = issue_cnt_q >> 1;
      assign tag.second = issue_cnt_q[0];
    end

    assign tag.lane = LANE_W'(pair);
    assign tag.ring = RING_W'(pair >> LANE_W);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        iss_valid_q[p] <= 1'b0;
      end else begin
        iss_valid_q[p] <= issue_busy_q;
      end
    end

    always_ff @(posedge clk_i) begin
      iss_tag_q[p]    <= tag;
      iss_rho_sq_q[p] <= rho_sq_of[tag.ring];
      iss_sag_q[p]    <= sag_of[tag.ring];
      iss_sample_q[p] <= {issue_set_q, INTERVAL_W'(tag.lane) + INTERVAL_W'(tag.second ? SPC : 0)};
    end

    alb_focus_root #(
        .TAG_W(TAG_W)
    ) u_root (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (iss_valid_q[p]),
        .tag_i     (iss_tag_q[p]),
        .rho_sq_i  (iss_rho_sq_q[p]),
        .sag_i     (iss_sag_q[p]),
        .sample_i  (iss_sample_q[p]),
        .busy_o    (pipe_busy[p]),
        .valid_o   (res_valid[p]),
        .tag_o     (res_tag_bits[p]),
        .root_o    (res_root[p]),
        .residual_o(res_residual[p])
    );

    assign res_tag[p] = root_tag_t'(res_tag_bits[p]);
  end

  // ---------------------------------------------------------------------------
  // Root pairs
  // ---------------------------------------------------------------------------
  // Both roots of a lane, at k and k + SPC, meet here. With two pipelines they
  // arrive together, with one the root at k arrives a clock earlier.
  logic                     pair_in_valid;
  logic        [RING_W-1:0] pair_in_ring;
  logic        [LANE_W-1:0] pair_in_lane;
  logic        [ROOT_W-1:0] first_root;
  logic signed [ RES_W-1:0] first_residual;
  logic        [ROOT_W-1:0] second_root;
  logic signed [ RES_W-1:0] second_residual;

  if (ROOT_PIPES == 2) begin : g_pair_wide
    assign pair_in_valid   = res_valid[0];
    assign pair_in_ring    = res_tag[0].ring;
    assign pair_in_lane    = res_tag[0].lane;
    assign first_root      = res_root[0];
    assign first_residual  = res_residual[0];
    assign second_root     = res_root[1];
    assign second_residual = res_residual[1];
  end else begin : g_pair_serial
    logic        [ROOT_W-1:0] held_root_q;
    logic signed [ RES_W-1:0] held_residual_q;

    always_ff @(posedge clk_i) begin
      if (res_valid[0] && !res_tag[0].second) begin
        held_root_q     <= res_root[0];
        held_residual_q <= res_residual[0];
      end
    end

    assign pair_in_valid   = res_valid[0] && res_tag[0].second;
    assign pair_in_ring    = res_tag[0].ring;
    assign pair_in_lane    = res_tag[0].lane;
    assign first_root      = held_root_q;
    assign first_residual  = held_residual_q;
    assign second_root     = res_root[0];
    assign second_residual = res_residual[0];
  end

  logic                             pair_valid_q;
  logic        [        RING_W-1:0] pair_ring_q;
  logic        [        LANE_W-1:0] pair_lane_q;
  logic        [        ROOT_W-1:0] pair_root_q;
  logic signed [        STEP_W-1:0] pair_step_q;
  logic signed [      MARGIN_W-1:0] pair_base_q;
  logic signed [ANCHOR_DRIFT_W-1:0] pair_drift_q;
  logic signed [          ROOT_W:0] pair_step_full;

  assign pair_step_full = $signed({1'b0, second_root}) - $signed({1'b0, first_root});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= pair_in_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    pair_ring_q  <= pair_in_ring;
    pair_lane_q  <= pair_in_lane;
    pair_root_q  <= first_root;
    pair_step_q  <= STEP_W'(pair_step_full);
    pair_base_q  <= MARGIN_W'(second_residual) - MARGIN_W'({1'b0, first_root});
    pair_drift_q <= ANCHOR_DRIFT_W'(second_residual) - ANCHOR_DRIFT_W'(first_residual);
  end

  // ---------------------------------------------------------------------------
  // Anchor registers
  // ---------------------------------------------------------------------------
  anchor_t                     anchor_q       [NUM_RINGS][SPC];
  logic signed [STEP_SQ_W-1:0] pair_step_wide;
  logic signed [STEP_SQ_W-1:0] pair_step_sq;

  assign pair_step_wide = STEP_SQ_W'(pair_step_q);
  assign pair_step_sq = pair_step_wide * pair_step_wide;
  assign anchor_done    = pair_valid_q
                          && (pair_ring_q == RING_W'(NUM_RINGS - 1))
                          && (pair_lane_q == LANE_W'(SPC - 1));

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_anchor_ring
    for (genvar l = 0; l < SPC; l++) begin : g_anchor_lane
      always_ff @(posedge clk_i) begin
        if (pair_valid_q && pair_ring_q == RING_W'(r) && pair_lane_q == LANE_W'(l)) begin
          anchor_q[r][l].root    <= pair_root_q;
          anchor_q[r][l].step    <= pair_step_q;
          anchor_q[r][l].step_sq <= STEP_SQ_W'(pair_step_sq);
          anchor_q[r][l].base    <= pair_base_q;
          anchor_q[r][l].drift   <= pair_drift_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_ready_q <= 1'b0;
    end else if (fire_i.valid || load_set) begin
      anchor_ready_q <= 1'b0;
    end else if (anchor_done) begin
      anchor_ready_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic   [NUM_RINGS-1:0][SPC-1:0] lane_miss;
  delay_t [NUM_RINGS-1:0][SPC-1:0] lane_delay;
  leg_t   [NUM_RINGS-1:0][SPC-1:0] lane_leg;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    for (genvar l = 0; l < SPC; l++) begin : g_lane
      alb_focus_lane #(
          .SPC (SPC),
          .LANE(l)
      ) u_lane (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .load_i  (load_set),
          .step_i  (step_all),
          .anchor_i(anchor_q[r][l]),
          .out_en_i(run_q),
          .word_i  (word_q),
          .delay_o (lane_delay[r][l]),
          .leg_o   (lane_leg[r][l]),
          .miss_o  (lane_miss[r][l])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Lane tag and error
  // ---------------------------------------------------------------------------
  // The error is delayed with the words, so it pulses in the same cycle as it
  // did before the two-way stages were added.
  word_tag_t                   lane_tag_q;
  logic      [TWOWAY_STAGES:0] error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_tag_q <= '0;
      error_q    <= '0;
    end else begin
      lane_tag_q.valid <= run_q;
      lane_tag_q.first <= run_q && (word_q == '0);
      lane_tag_q.last  <= run_q && last_word;
      lane_tag_q.word  <= word_q;
      error_q          <= {error_q[TWOWAY_STAGES-1:0], |lane_miss};
    end
  end

  assign focus_error_o = error_q[TWOWAY_STAGES];

  // ---------------------------------------------------------------------------
  // Two-way law
  // ---------------------------------------------------------------------------
  alb_focus_twoway #(
      .NUM_RINGS(NUM_RINGS),
      .SPC      (SPC)
  ) u_twoway (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fire_valid_i(fire_i.valid),
      .sta_i       (fire_i.sta),
      .tx_ring_i   (fire_i.tx_ring),
      .tag_i       (lane_tag_q),
      .delay_i     (lane_delay),
      .leg_i       (lane_leg),
      .delay_tag_o (delay_tag_o),
      .delay_o     (delay_o)
  );

  // Only the strobe, the word count and the law of the firing, and the
  // geometry of the rings, are used here.
  logic unused_cfg;

  assign unused_cfg = ^{fire_i.zone, fire_i.line_first, fire_i.first, fire_i.last, fire_i.member,
                        fire_i.last_member, fire_i.shot, fire_i.coded, fire_i.paired, fire_i.invert,
                        fire_i.first_zone, fire_i.end_sample, fire_i.prev_end, fire_i.out_words,
                        fire_i.sta_shift, ring_cfg_i};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(build_ok_a, build_ok(NUM_RINGS, SPC))
  `ALB_ASSERT_INIT(
      root_pipes_a,
      (ROOT_PIPES == 1 || ROOT_PIPES == 2) && ISSUE_CYCLES * ROOT_PIPES == ROOTS_PER_SET)
  `ALB_ASSERT_INIT(issue_fits_a, ISSUE_CYCLES < WORDS_PER_SET)
  `ALB_ASSERT_INIT(sample_width_a, BEAM_MAX <= (1 << SAMPLE_W) && SAMPLE_W >= DEPTH_W)
  `ALB_ASSERT_INIT(set_width_a, SETS_MAX < (1 << SET_W) && SET_W + INTERVAL_W == SAMPLE_W)
  `ALB_ASSERT_INIT(word_width_a, BEAM_MAX / SPC <= (1 << WORD_W))
  `ALB_ASSERT_INIT(lead_fits_a, LANE_LEAD >= 2)

`ifndef SYNTHESIS
  logic                 busy;
  logic [NUM_RINGS-1:0] legal;
  logic                 pipes_busy;
  logic [   WORD_W-1:0] tag_next_q;
  logic                 tag_in_order;
  logic [   WORD_W-1:0] fire_extra;

  assign fire_extra = fire_i.coded ? WORD_W'(comp_extra_words(SPC)) : '0;

  always_ff @(posedge clk_i) begin
    tag_next_q <= delay_tag_o.word + WORD_W'(1);
  end

  assign tag_in_order = delay_tag_o.valid && (delay_tag_o.word == tag_next_q);

  always_comb begin
    pipes_busy = pair_valid_q || (|pipe_busy);
    for (int p = 0; p < ROOT_PIPES; p++) begin
      pipes_busy |= iss_valid_q[p];
    end
  end

  assign busy = armed_q || wait_q || run_q || issue_busy_q || pipes_busy;

  // s^2 + e must give back Q = R + (8 k - S)^2 exactly
  function automatic bit leg_exact(input leg_t leg, input logic [RHO_SQ_W-1:0] rho_sq,
                                   input logic signed [SAG_W-1:0] sag, input int k);
    longint distance;
    longint root;
    distance = 8 * longint'(k) - longint'(sag);
    root     = longint'(leg.root);
    return root * root + longint'(leg.residual) == longint'(rho_sq) + distance * distance;
  endfunction

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_legal
    logic signed [   SAG_W-1:0] sag;
    logic        [RHO_SQ_W-1:0] rho_sq;

    assign sag = ring_cfg_i[r].sag;
    assign rho_sq = ring_cfg_i[r].rho_sq;
    assign legal[r] = (sag >= SAG_W'(SAG_MIN)) && (sag <= SAG_W'(SAG_MAX))
                      && (((rho_sq == '0) && (sag <= 0)) || (rho_sq >= RHO_SQ_W'(RHO_SQ_MIN)));

    `ALB_ASSERT(legal_in_window_a, |lane_miss[r] |-> !legal[r])

    for (genvar l = 0; l < SPC; l++) begin : g_leg
      int k;

      assign k = SPC * int'(lane_tag_q.word) + l;

      `ALB_ASSERT(leg_exact_a,
                  lane_tag_q.valid && legal[r] |-> leg_exact(lane_leg[r][l], rho_sq, sag, k))
    end
  end

  `ALB_ASSERT(fire_when_idle_a, fire_i.valid |-> !busy)
  `ALB_ASSERT(fire_words_a,
              fire_i.valid |-> fire_i.out_words != '0 && int'(fire_i.out_words) * SPC <= LINE_MAX)
  `ALB_ASSERT(fire_beam_words_a,
              fire_i.valid |-> fire_i.beam_words == fire_i.out_words + fire_extra)
  `ALB_ASSERT(word_in_firing_a, run_q |-> word_q < words_q)
  `ALB_ASSERT(sample_in_beam_a,
              delay_tag_o.valid |-> int'(delay_tag_o.word) * SPC + SPC - 1 < BEAM_MAX)
  `ALB_ASSERT(set_in_beam_a, issue_busy_q |-> int'(issue_set_q) < SETS_MAX)
  `ALB_ASSERT(rx_start_armed_a, rx_start_i |-> armed_q)
  `ALB_ASSERT(geometry_stable_a, busy && !fire_i.valid |=> $stable(ring_cfg_i))
  `ALB_ASSERT(anchor_before_load_a, load_set |-> anchor_ready_q)
  `ALB_ASSERT(anchor_not_overwritten_a, pair_valid_q |-> !anchor_ready_q)
  `ALB_ASSERT(
      step_of_pair_a,
      pair_in_valid |-> (int'(pair_step_full) <= 8 * SPC) && (int'(pair_step_full) >= -8 * SPC))
  `ALB_ASSERT(
      first_word_on_time_a,
      rx_start_i |-> ##LEAD delay_tag_o.valid && delay_tag_o.first && delay_tag_o.word == '0)
  `ALB_ASSERT(word_per_clock_a, delay_tag_o.valid && !delay_tag_o.last |=> tag_in_order)
  `ALB_ASSERT(last_word_a,
              delay_tag_o.valid && delay_tag_o.last |-> delay_tag_o.word == words_q - WORD_W'(1))
  `ALB_ASSERT(idle_after_last_a, delay_tag_o.valid && delay_tag_o.last |=> !delay_tag_o.valid)

  // Cover points
  `ALB_COVER(cov_anchor_past_line,
             pair_valid_q && issue_set_q == SET_W'(LINE_MAX / ANCHOR_INTERVAL))
  `ALB_COVER(cov_delay_past_line,
             delay_tag_o.valid && delay_tag_o.last && int'(delay_tag_o.word) * SPC >= LINE_MAX)
`endif

endmodule

// =============================================================================
// alb_compound.sv : compound cell control, estimate and look sum
// =============================================================================

`include "alb_assert.svh"

module alb_compound
  import alb_pkg::*;
  import alb_doppler_pkg::*;
(
    input  logic                           clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           compound_i,
    // Only the mode, size and window fields are read here or by the checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_cfg_t                      line_cfg_i,
    input  compound_cfg_t                  compound_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [ENSEMBLE_W-1:0] ensemble_i,
    input  word_tag_t                      in_tag_i,
    input  dop_sample_t                    in_pair_i,
    input  logic          [           2:0] in_count_i,
    input  logic                           in_range_i,
    input  logic                           in_sat_i,
    input  cmp_phasor_t                    phasor_i,
    input  logic                           phasor_busy_i,
    input  logic                           phasor_done_i,
    output cmp_access_t                    rd_o,
    input  logic          [CMP_WORD_W-1:0] rd_word_i,
    output cmp_access_t                    wr_o,
    output logic          [CMP_WORD_W-1:0] wr_word_o,
    output logic                           line_start_o,
    output logic                           estimate_valid_o,
    output logic          [  MEMBER_W-1:0] estimate_look_o,
    output cmp_estimate_t                  estimate_o,
    output cmp_ctl_t                       sum_ctl_o,
    output cmp_sum_t                       sum_o,
    output logic                           looks_range_o,
    output logic                           looks_sat_o
);

  // verilog_format: off
  localparam int HIGH_W     = BEAM_W - PRODUCT_LOW;  // signed upper part of a factor
  localparam int LOW_W      = PRODUCT_LOW + 1;       // unsigned lower part, as signed
  localparam int PART_W     = BEAM_W + LOW_W + 1;    // sum of two partial products
  localparam int EST_HIGH_W = ESTIMATE_W - ESTIMATE_LOW;
  localparam int WAIT_W     = $clog2(FLUSH_START + 1);
  localparam int CELL_HALF  = $bits(cmp_cell_t);
  // verilog_format: on

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  // The window is set long before the first pair of a line
  logic [      CCELL_W-1:0] win_start_q;
  logic [CCELL_COUNT_W-1:0] win_end_q;

  always_ff @(posedge clk_i) begin
    win_start_q <= compound_cfg_i.win_start;
    win_end_q   <= compound_cfg_i.win_end;
  end

  // ===========================================================================
  // Look pairs
  // ===========================================================================
  logic                     pair;
  logic                     line_start;
  logic                     line_end;
  logic [      CCELL_W-1:0] cell_index;
  logic [      CCELL_W-1:0] next_index_q;
  logic [CCELL_COUNT_W-1:0] cells_q;
  logic [     MEMBER_W-1:0] last_look_q;
  logic                     looks_range_q;
  logic                     looks_sat_q;

  assign pair       = in_tag_i.valid && compound_i;
  assign line_start = pair && in_tag_i.first && in_tag_i.member == '0;
  assign line_end   = pair && in_tag_i.last && in_tag_i.last_member;
  assign cell_index = in_tag_i.first ? '0 : next_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_index_q  <= '0;
      cells_q       <= '0;
      last_look_q   <= '0;
      looks_range_q <= 1'b0;
      looks_sat_q   <= 1'b0;
    end else if (pair) begin
      next_index_q  <= cell_index + 1'b1;
      looks_range_q <= (looks_range_q && !line_start) || in_range_i;
      looks_sat_q   <= (looks_sat_q && !line_start) || in_sat_i;
      if (line_start) begin
        cells_q <= CCELL_COUNT_W'(line_cfg_i.samples >> (line_cfg_i.decim + 1));
      end
      if (in_tag_i.last_member) begin
        last_look_q <= in_tag_i.member;
      end
    end
  end

  assign line_start_o  = line_start;
  assign looks_range_o = looks_range_q;
  assign looks_sat_o   = looks_sat_q;

  // ===========================================================================
  // Flush cells
  // ===========================================================================
  // The flush starts a fixed count after the last pair of the last look, so
  // the record keeps its timing whatever the window and the cell count.
  logic               flush_wait_q;
  logic [ WAIT_W-1:0] flush_delay_q;
  logic               flush_run_q;
  logic [CCELL_W-1:0] flush_cell_q;
  logic               flush_last;

  assign flush_last = flush_cell_q == CCELL_W'(cells_q - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_wait_q  <= 1'b0;
      flush_delay_q <= '0;
      flush_run_q   <= 1'b0;
      flush_cell_q  <= '0;
    end else begin
      if (line_end) begin
        flush_wait_q  <= 1'b1;
        flush_delay_q <= WAIT_W'(FLUSH_START - 1);
      end else if (flush_wait_q) begin
        flush_delay_q <= flush_delay_q - 1'b1;
        if (flush_delay_q == WAIT_W'(1)) begin
          flush_wait_q <= 1'b0;
          flush_run_q  <= 1'b1;
          flush_cell_q <= '0;
        end
      end
      if (flush_run_q) begin
        flush_cell_q <= flush_cell_q + 1'b1;
        if (flush_last) begin
          flush_run_q <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Cell control
  // ===========================================================================
  cmp_ctl_t    in_ctl;
  cmp_ctl_t    ctl_q   [1:CELL_STAGES];
  dop_sample_t pair_q  [1:CELL_STAGES];

  always_comb begin
    in_ctl = '0;
    if (pair) begin
      in_ctl.valid      = 1'b1;
      in_ctl.index      = cell_index;
      in_ctl.look       = in_tag_i.member;
      in_ctl.first_cell = in_tag_i.first;
      in_ctl.last_cell  = in_tag_i.last;
    end else if (flush_run_q) begin
      in_ctl.valid      = 1'b1;
      in_ctl.flush      = 1'b1;
      in_ctl.index      = flush_cell_q;
      in_ctl.look       = last_look_q;
      in_ctl.first_cell = flush_cell_q == '0;
      in_ctl.last_cell  = flush_last;
    end
    in_ctl.window = in_ctl.index >= win_start_q && CCELL_COUNT_W'(in_ctl.index) < win_end_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 1; s <= CELL_STAGES; s++) begin
        ctl_q[s] <= '0;
      end
    end else begin
      ctl_q[1] <= in_ctl;
      for (int s = 2; s <= CELL_STAGES; s++) begin
        ctl_q[s] <= ctl_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pair_q[1] <= in_pair_i;
    for (int s = 2; s <= CELL_STAGES; s++) begin
      pair_q[s] <= pair_q[s-1];
    end
  end

  // ===========================================================================
  // State read
  // ===========================================================================
  // The even cell of a word reads it, and the odd cell takes its half from the
  // memory output, which holds until the next read.
  always_comb begin
    rd_o.en    = ctl_q[1].valid && !ctl_q[1].index[0] && (ctl_q[1].flush || ctl_q[1].look != '0);
    rd_o.word  = CELL_W'(ctl_q[1].index >> 1);
    rd_o.look  = ctl_q[1].flush ? ctl_q[1].look : ctl_q[1].look - 1'b1;
    rd_o.flush = ctl_q[1].flush;
  end

  // Look 0 uses nothing of the word and look 1 starts the sum afresh
  cmp_cell_t   read_cell;
  dop_sample_t prev_q;
  cmp_sum_t    sum_q     [3:CELL_STAGES-1];

  assign read_cell = ctl_q[2].index[0] ? rd_word_i[CMP_WORD_W-1:CELL_HALF] : rd_word_i[CELL_HALF-1:0];

  always_ff @(posedge clk_i) begin
    prev_q   <= read_cell.x;
    sum_q[3] <= read_cell.sum;
    if (!ctl_q[2].flush && ctl_q[2].look == '0) begin
      prev_q <= '0;
    end
    if (!ctl_q[2].flush && ctl_q[2].look <= MEMBER_W'(1)) begin
      sum_q[3] <= '0;
    end
    for (int s = 4; s < CELL_STAGES; s++) begin
      sum_q[s] <= sum_q[s-1];
    end
  end

  // ===========================================================================
  // Partial products
  // ===========================================================================
  // Every product takes its second factor in a signed upper and an unsigned
  // lower part. Order: rotation I wc, Q ws, I ws, Q wc, then estimate
  // I Ip, Q Qp, Q Ip, I Qp, each upper then lower.
  localparam int PRODUCTS = 8;

  typedef struct packed {
    logic signed [HIGH_W-1:0] high;
    logic signed [LOW_W-1:0]  low;
  } split_t;

  function automatic split_t split_of(logic signed [BEAM_W-1:0] value);
    split_t split;
    split.high = value[BEAM_W-1:PRODUCT_LOW];
    split.low  = $signed({1'b0, value[PRODUCT_LOW-1:0]});
    return split;
  endfunction

  logic signed [BEAM_W-1:0] left  [PRODUCTS];
  split_t                   right [PRODUCTS];
  part_t                    high_q[PRODUCTS];
  part_t                    low_q [PRODUCTS];

  always_comb begin
    left[0]  = prev_q.i;
    right[0] = split_of(BEAM_W'(phasor_i.c));
    left[1]  = prev_q.q;
    right[1] = split_of(BEAM_W'(phasor_i.s));
    left[2]  = prev_q.i;
    right[2] = split_of(BEAM_W'(phasor_i.s));
    left[3]  = prev_q.q;
    right[3] = split_of(BEAM_W'(phasor_i.c));
    left[4]  = pair_q[3].i;
    right[4] = split_of(prev_q.i);
    left[5]  = pair_q[3].q;
    right[5] = split_of(prev_q.q);
    left[6]  = pair_q[3].q;
    right[6] = split_of(prev_q.i);
    left[7]  = pair_q[3].i;
    right[7] = split_of(prev_q.q);
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < PRODUCTS; k++) begin
      high_q[k] <= part_t'(left[k]) * part_t'(right[k].high);
      low_q[k]  <= part_t'(left[k]) * part_t'(right[k].low);
    end
  end

  // ===========================================================================
  // Partial sums
  // ===========================================================================
  // Pairs 0 and 2 of each group subtract, the others add. Order: rotation
  // real, rotation imaginary, estimate real, estimate imaginary.
  localparam int SUMS = 4;

  part_t high_sum_q[SUMS];
  part_t low_sum_q [SUMS];

  always_ff @(posedge clk_i) begin
    high_sum_q[0] <= high_q[0] - high_q[1];
    low_sum_q[0]  <= low_q[0] - low_q[1];
    high_sum_q[1] <= high_q[2] + high_q[3];
    low_sum_q[1]  <= low_q[2] + low_q[3];
    high_sum_q[2] <= high_q[4] + high_q[5];
    low_sum_q[2]  <= low_q[4] + low_q[5];
    high_sum_q[3] <= high_q[6] - high_q[7];
    low_sum_q[3]  <= low_q[6] - low_q[7];
  end

  // ===========================================================================
  // Full products
  // ===========================================================================
  // The low PRODUCT_LOW bits of the lower sum pass straight through
  product_t product_q[SUMS];

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < SUMS; k++) begin
      product_q[k] <= (PRODUCT_W'(high_sum_q[k]) <<< PRODUCT_LOW) + PRODUCT_W'(low_sum_q[k]);
    end
  end

  // ===========================================================================
  // Look sum
  // ===========================================================================
  // Rounding half up adds bit ROT_SHIFT - 1 of the product as a carry in
  cmp_sum_t  new_sum_q;
  cmp_cell_t new_cell;
  cmp_cell_t even_cell_q;

  always_ff @(posedge clk_i) begin
    new_sum_q.i <= sum_q[CELL_STAGES-1].i + COMPOUND_SUM_W'(product_q[0] >>> ROT_SHIFT)
                 + COMPOUND_SUM_W'(product_q[0][ROT_SHIFT-1]);
    new_sum_q.q <= sum_q[CELL_STAGES-1].q + COMPOUND_SUM_W'(product_q[1] >>> ROT_SHIFT)
                 + COMPOUND_SUM_W'(product_q[1][ROT_SHIFT-1]);
  end

  assign new_cell = '{sum: new_sum_q, x: pair_q[CELL_STAGES]};

  // ===========================================================================
  // State write
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (ctl_q[CELL_STAGES].valid && !ctl_q[CELL_STAGES].index[0]) begin
      even_cell_q <= new_cell;
    end
  end

  always_comb begin
    wr_o.en = ctl_q[CELL_STAGES].valid && ctl_q[CELL_STAGES].index[0] && !ctl_q[CELL_STAGES].flush;
    wr_o.word = CELL_W'(ctl_q[CELL_STAGES].index >> 1);
    wr_o.look = ctl_q[CELL_STAGES].look;
    wr_o.flush = 1'b0;
    wr_word_o = {new_cell, even_cell_q};
  end

  // ===========================================================================
  // Estimate
  // ===========================================================================
  // Each part is summed in a low half of ESTIMATE_LOW bits and a high half.
  // The low half's carry joins the high half one clock later, and a clock
  // without a term lets the last carry settle.
  logic                                       term_valid;
  logic                                       term_clear;
  logic signed [         1:0][ESTIMATE_W-1:0] term;
  logic        [         1:0][ESTIMATE_LOW:0] est_low_q;
  logic signed [         1:0][EST_HIGH_W-1:0] est_high_q;
  logic                                       estimate_due_q;
  logic        [MEMBER_W-1:0]                 estimate_look_q;

  assign term_valid = ctl_q[CELL_STAGES-1].valid && !ctl_q[CELL_STAGES-1].flush
                   && ctl_q[CELL_STAGES-1].look != '0 && ctl_q[CELL_STAGES-1].window;
  assign term_clear = ctl_q[CELL_STAGES-1].valid && ctl_q[CELL_STAGES-1].first_cell;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      term[k] = term_valid ? ESTIMATE_W'(product_q[k+2]) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      est_low_q[k] <= (term_clear ? '0 : {1'b0, est_low_q[k][ESTIMATE_LOW-1:0]})
                    + {1'b0, term[k][ESTIMATE_LOW-1:0]};
      est_high_q[k] <= (term_clear ? '0 : est_high_q[k] + EST_HIGH_W'(est_low_q[k][ESTIMATE_LOW]))
                     + term[k][ESTIMATE_W-1:ESTIMATE_LOW];
    end
  end

  // The estimate is complete one clock after the last cell's term
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estimate_due_q  <= 1'b0;
      estimate_look_q <= '0;
    end else begin
      estimate_look_q <= ctl_q[CELL_STAGES].look;
      estimate_due_q <= ctl_q[CELL_STAGES].valid && ctl_q[CELL_STAGES].last_cell
                     && !ctl_q[CELL_STAGES].flush && ctl_q[CELL_STAGES].look != '0;
    end
  end

  always_comb begin
    estimate_valid_o = estimate_due_q;
    estimate_look_o  = estimate_look_q;
    estimate_o.re    = {est_high_q[0], est_low_q[0][ESTIMATE_LOW-1:0]};
    estimate_o.im    = {est_high_q[1], est_low_q[1][ESTIMATE_LOW-1:0]};
  end

  // ===========================================================================
  // Flush sums
  // ===========================================================================
  always_comb begin
    sum_ctl_o       = ctl_q[CELL_STAGES];
    sum_ctl_o.valid = ctl_q[CELL_STAGES].valid && ctl_q[CELL_STAGES].flush;
    sum_o           = new_sum_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ALB_ASSERT_INIT(stages_a, CELL_STAGES == 7)
  `ALB_ASSERT_INIT(word_fits_a, CMP_WORD_W <= $bits(dop_state_t))
  `ALB_ASSERT_INIT(words_fit_a, COMPOUND_CELLS == 2 * DOP_CELLS)
  `ALB_ASSERT_INIT(flush_wait_a, FLUSH_START >= 2)
  // The phasor of the last look must be in place when the first flush cell
  // reaches the multiplies
  `ALB_ASSERT_INIT(phasor_in_time_a, CELL_STAGES + 1 + CORDIC_STAGES <= FLUSH_START + 3)

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Line tracking for the checks
  // ---------------------------------------------------------------------------
  logic [CCELL_COUNT_W-1:0] cell_count;
  logic [     MEMBER_W-1:0] look_q;
  logic                     look_open_q;
  logic                     line_open_q;
  logic                     flush_busy_q;
  logic [    MEMBERS_W-1:0] phasor_look_q;
  logic                     phasor_line_q;
  logic                     look_first;
  logic                     rotating;
  logic [    MEMBERS_W-1:0] rotate_look;
  logic                     even_valid_q;
  logic [      CCELL_W-1:0] even_index_q;
  logic [     MEMBER_W-1:0] even_look_q;

  assign cell_count = CCELL_COUNT_W'(line_cfg_i.samples >> (line_cfg_i.decim + 1));
  assign look_first = pair && in_tag_i.first;
  assign rotating = ctl_q[3].valid && (ctl_q[3].flush || ctl_q[3].look != '0);
  assign rotate_look = ctl_q[3].flush ? MEMBERS_W'(ctl_q[3].look) + 1'b1 : MEMBERS_W'(ctl_q[3].look);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q        <= '0;
      look_open_q   <= 1'b0;
      line_open_q   <= 1'b0;
      flush_busy_q  <= 1'b0;
      phasor_look_q <= '0;
      phasor_line_q <= 1'b0;
      even_valid_q  <= 1'b0;
      even_index_q  <= '0;
      even_look_q   <= '0;
    end else begin
      if (ctl_q[CELL_STAGES].valid) begin
        even_valid_q <= !ctl_q[CELL_STAGES].index[0] && !ctl_q[CELL_STAGES].flush;
        even_index_q <= ctl_q[CELL_STAGES].index;
        even_look_q  <= ctl_q[CELL_STAGES].look;
      end
      if (look_first) begin
        look_q      <= in_tag_i.member;
        look_open_q <= !in_tag_i.last;
        line_open_q <= !line_end;
      end else if (pair && in_tag_i.last) begin
        look_open_q <= 1'b0;
        line_open_q <= line_open_q && !in_tag_i.last_member;
      end
      if (line_end) begin
        flush_busy_q <= 1'b1;
      end else if (sum_ctl_o.valid && sum_ctl_o.last_cell) begin
        flush_busy_q <= 1'b0;
      end
      // Look m's phasor counts as m + 1, so a look needs its own index
      if (line_start) begin
        phasor_look_q <= MEMBERS_W'(1);
        phasor_line_q <= 1'b1;
      end else if (phasor_done_i) begin
        phasor_look_q <= phasor_look_q + 1'b1;
      end
    end
  end

  // input pairs
  `ALB_ASSERT(pair_count_a, pair |-> in_count_i == 3'd2)
  `ALB_ASSERT(line_mode_a,
              pair |-> line_cfg_i.mode == MODE_IQ && line_cfg_i.decim inside {DECIM_4, DECIM_8})
  `ALB_ASSERT(line_kind_a, pair |-> !line_cfg_i.sta)

  // configuration of the line
  `ALB_ASSERT(line_ensemble_a,
              pair |-> ensemble_i >= ENSEMBLE_W'(2) && ensemble_i <= ENSEMBLE_W'(MEMBERS_MAX))
  `ALB_ASSERT(line_cells_a, pair |-> cell_count <= CCELL_COUNT_W'(COMPOUND_CELLS) && !cell_count[0])
  `ALB_ASSERT(
      line_window_a,
      pair |-> CCELL_COUNT_W'(compound_cfg_i.win_start) < compound_cfg_i.win_end && compound_cfg_i.win_end <= cell_count)
  `ALB_ASSERT(line_shift_a, pair |-> compound_cfg_i.shift <= COMPOUND_SHIFT_W'(COMPOUND_SHIFT_MAX))

  // cells in order
  `ALB_ASSERT(cell_first_word_a, look_first |-> in_tag_i.word == '0)
  `ALB_ASSERT(cell_next_word_a, pair && !in_tag_i.first |-> in_tag_i.word == WORD_W'(next_index_q))
  `ALB_ASSERT(cell_in_line_a, pair |-> CCELL_COUNT_W'(cell_index) < cell_count)
  `ALB_ASSERT(cell_last_a,
              pair |-> in_tag_i.last == (CCELL_COUNT_W'(cell_index) == cell_count - 1'b1))

  // looks in order
  `ALB_ASSERT(look_start_a, look_first |-> !look_open_q)
  `ALB_ASSERT(look_zero_a, look_first && in_tag_i.member == '0 |-> !line_open_q)
  `ALB_ASSERT(
      look_next_a,
      look_first && in_tag_i.member != '0 |-> line_open_q && in_tag_i.member == look_q + 1'b1)
  `ALB_ASSERT(look_same_a, pair && !in_tag_i.first |-> look_open_q && in_tag_i.member == look_q)
  `ALB_ASSERT(look_last_a,
              pair |-> in_tag_i.last_member == (ENSEMBLE_W'(in_tag_i.member) == ensemble_i - 1'b1))

  // no look while the flush runs, and one flush at a time
  `ALB_ASSERT(flush_quiet_a, pair |-> !flush_busy_q)

  // every rotation uses the phasor of the look before, already complete
  `ALB_ASSERT(phasor_ready_a, rotating |-> !phasor_busy_i && phasor_line_q)
  `ALB_ASSERT(phasor_look_a, rotating |-> phasor_look_q == rotate_look)
  `ALB_ASSERT(phasor_start_idle_a, estimate_valid_o |-> !phasor_busy_i)

  // a word is written with the even cell just before its odd cell
  `ALB_ASSERT(
      write_pair_a,
      wr_o.en |-> even_valid_q && even_look_q == ctl_q[CELL_STAGES].look && even_index_q + 1'b1 == ctl_q[CELL_STAGES].index)
`endif

endmodule

// =============================================================================
// alb_out_fifo.sv : output FIFO of two-beat words and stream register
// =============================================================================

`include "alb_assert.svh"

module alb_out_fifo
  import alb_pkg::*;
(
    input  logic                          clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [       1:0]             wr_count_i,
    input  logic [       1:0][AXIS_W-1:0] wr_data_i,
    input  logic [       1:0]             wr_last_i,
    output logic                          pop_o,
    output logic [AXIS_W-1:0]             m_axis_tdata_o,
    output logic                          m_axis_tvalid_o,
    input  logic                          m_axis_tready_i,
    output logic                          m_axis_tlast_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int BEATS = 2 * FIFO_WORDS;
  localparam int PTR_W = $clog2(BEATS) + 1;
  localparam int ADDR_W = $clog2(FIFO_WORDS);
  localparam int BEAT_W = AXIS_W + 1;

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  // The word is kept as an even-beat and an odd-beat half, each behind its own
  // wrapper, so that a single beat can be written without a read-modify-write
  logic [PTR_W-1:0]             wr_ptr_q;
  logic [      1:0]             bank_wr_en;
  logic [      1:0][ADDR_W-1:0] bank_wr_addr;
  logic [      1:0][BEAT_W-1:0] bank_wr_data;

  for (genvar bank = 0; bank < 2; bank++) begin : g_write
    logic slot;

    assign slot               = wr_ptr_q[0] ^ 1'(bank);
    assign bank_wr_en[bank]   = 2'(slot) < wr_count_i;
    assign bank_wr_addr[bank] = ADDR_W'((wr_ptr_q + PTR_W'(slot)) >> 1);
    assign bank_wr_data[bank] = {wr_last_i[slot], wr_data_i[slot]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PTR_W'(wr_count_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  logic [ PTR_W-1:0]             rd_ptr_q;
  logic [ PTR_W-1:0]             stored_beats;
  logic                          rd_issue;
  logic [       1:0]             bank_rd_en;
  logic [       1:0][BEAT_W-1:0] bank_rd_data;
  logic                          arrive_q;
  logic                          arrive_bank_q;
  logic [BEAT_W-1:0]             arrive_beat;
  logic                          out_valid_q;
  logic [BEAT_W-1:0]             out_beat_q;
  logic                          hold_valid_q;
  logic [BEAT_W-1:0]             hold_beat_q;
  logic [       1:0]             queued;

  assign stored_beats = wr_ptr_q - rd_ptr_q;
  assign pop_o        = out_valid_q && m_axis_tready_i;

  // A read is issued only when its data will find the output or the hold
  // register free
  assign queued       = 2'(out_valid_q) + 2'(hold_valid_q) + 2'(arrive_q) - 2'(pop_o);
  assign rd_issue     = (stored_beats != '0) && (queued <= 2'd1);

  for (genvar bank = 0; bank < 2; bank++) begin : g_read
    assign bank_rd_en[bank] = rd_issue && (rd_ptr_q[0] == 1'(bank));
  end

  assign arrive_beat = bank_rd_data[arrive_bank_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q      <= '0;
      arrive_q      <= 1'b0;
      arrive_bank_q <= 1'b0;
      out_valid_q   <= 1'b0;
      hold_valid_q  <= 1'b0;
    end else begin
      rd_ptr_q      <= rd_ptr_q + PTR_W'(rd_issue);
      arrive_q      <= rd_issue;
      arrive_bank_q <= rd_ptr_q[0];
      if (!out_valid_q || m_axis_tready_i) begin
        out_valid_q  <= hold_valid_q || arrive_q;
        hold_valid_q <= hold_valid_q && arrive_q;
      end else if (arrive_q) begin
        hold_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!out_valid_q || m_axis_tready_i) begin
      out_beat_q  <= hold_valid_q ? hold_beat_q : arrive_beat;
      hold_beat_q <= arrive_beat;
    end else if (arrive_q) begin
      hold_beat_q <= arrive_beat;
    end
  end

  assign m_axis_tvalid_o = out_valid_q;
  assign m_axis_tdata_o  = out_beat_q[AXIS_W-1:0];
  // The output beat register has no reset and takes RAM data while no beat
  // is shown, so TLAST is gated to stay known whenever TVALID is low
  assign m_axis_tlast_o  = out_valid_q && out_beat_q[AXIS_W];

  // ---------------------------------------------------------------------------
  // Memory halves
  // ---------------------------------------------------------------------------
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    alb_ram_2p #(
        .DEPTH(FIFO_WORDS),
        .WIDTH(BEAT_W)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (bank_wr_en[bank]),
        .wr_addr_i(bank_wr_addr[bank]),
        .wr_data_i(bank_wr_data[bank]),
        .rd_en_i  (bank_rd_en[bank]),
        .rd_addr_i(rd_ptr_q[ADDR_W:1]),
        .rd_data_o(bank_rd_data[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT(write_count_a, wr_count_i <= 2'd2)
  `ALB_ASSERT(no_overflow_a, 32'(stored_beats) + 32'(wr_count_i) <= BEATS)
  `ALB_ASSERT(no_underflow_a, rd_issue |-> stored_beats != '0)
  `ALB_ASSERT(hold_free_on_arrival_a, arrive_q && out_valid_q && !m_axis_tready_i |-> !hold_valid_q)
  `ALB_ASSERT(hold_behind_output_a, hold_valid_q |-> out_valid_q)
  `ALB_ASSERT(axis_stable_a, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                             (m_axis_tdata_o) && $stable(m_axis_tlast_o))
  `ALB_ASSERT_ALWAYS(axis_quiet_in_reset_a, !rst_ni |-> !m_axis_tvalid_o)

endmodule

// =============================================================================
// tb_formal_fifo.sv : proof harness of the output FIFO
// =============================================================================

module tb_formal_fifo
  import alb_pkg::*;
(
    input logic                   clk_i,
    input logic [1:0]             wr_count,
    input logic [1:0][AXIS_W-1:0] wr_data,
    input logic [1:0]             wr_last,
    input logic                   tready
);

  localparam int ADDR_W = $clog2(FIFO_WORDS);
  localparam int BEATS = 2 * FIFO_WORDS;
  localparam int SEQ_W = $clog2(BEATS) + 1;
  localparam int BEAT_W = AXIS_W + 1;

  logic              pop;
  logic [AXIS_W-1:0] tdata;
  logic              tvalid;
  logic              tlast;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic              rst_ni;
  logic              started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // ---------------------------------------------------------------------------
  // Design and properties
  // ---------------------------------------------------------------------------
  alb_out_fifo u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_count_i     (wr_count),
      .wr_data_i      (wr_data),
      .wr_last_i      (wr_last),
      .pop_o          (pop),
      .m_axis_tdata_o (tdata),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tlast_o (tlast)
  );

  tb_fifo_props u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_count_i     (wr_count),
      .wr_data_i      (wr_data),
      .wr_last_i      (wr_last),
      .pop_o          (pop),
      .m_axis_tdata_o (tdata),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tlast_o (tlast)
  );

  // Both halves watch the address of the tracked beat
  watch_even_m :
  assume property (@(posedge clk_i)
      u_dut.g_bank[0].u_ram.watch_addr == ADDR_W'(u_props.track_seq >> 1));
  watch_odd_m :
  assume property (@(posedge clk_i)
      u_dut.g_bank[1].u_ram.watch_addr == ADDR_W'(u_props.track_seq >> 1));

  // ---------------------------------------------------------------------------
  // Stream hold
  // ---------------------------------------------------------------------------
  logic              stall_q;
  logic [AXIS_W-1:0] stall_data_q;
  logic              stall_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= tvalid && !tready;
    end
  end

  always_ff @(posedge clk_i) begin
    stall_data_q <= tdata;
    stall_last_q <= tlast;
  end

  axis_stable_f :
  assert property (@(posedge clk_i)
      !rst_ni || !stall_q || (tvalid && tdata == stall_data_q && tlast == stall_last_q));

  // ---------------------------------------------------------------------------
  // Internal invariants
  // ---------------------------------------------------------------------------
  no_overflow_f :
  assert property (@(posedge clk_i)
      !rst_ni || 32'(u_dut.stored_beats) + 32'(wr_count) <= 2 * FIFO_WORDS);
  no_underflow_f :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.rd_issue || u_dut.stored_beats != '0);
  hold_behind_output_f :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.hold_valid_q || u_dut.out_valid_q);
  hold_free_on_arrival_f :
  assert property (@(posedge clk_i)
      !rst_ni || !(u_dut.arrive_q && u_dut.out_valid_q && !tready) || !u_dut.hold_valid_q);

  // ---------------------------------------------------------------------------
  // Induction lemmas
  // ---------------------------------------------------------------------------
  logic [SEQ_W-1:0] in_path;
  logic [SEQ_W-1:0] track_from_read;
  logic [BEAT_W-1:0] track_ram_word;
  logic track_in_ram;

  assign in_path = SEQ_W'(u_dut.arrive_q) + SEQ_W'(u_dut.out_valid_q) + SEQ_W'(u_dut.hold_valid_q);
  assign track_from_read = u_props.track_seq - u_dut.rd_ptr_q;
  assign track_in_ram = track_from_read < u_dut.stored_beats;
  assign track_ram_word = u_props.track_seq[0] ? u_dut.g_bank[1].u_ram.watch_data_q :
                                                 u_dut.g_bank[0].u_ram.watch_data_q;

  write_pointer_l :
  assert property (@(posedge clk_i) !rst_ni || u_props.written_q == u_dut.wr_ptr_q);
  read_pointer_l :
  assert property (@(posedge clk_i) !rst_ni || u_dut.rd_ptr_q - u_props.popped_q == in_path);
  level_bound_l :
  assert property (@(posedge clk_i) !rst_ni || 32'(u_props.level) <= BEATS);
  arrive_bank_l :
  assert property (@(posedge clk_i)
      !rst_ni || !u_dut.arrive_q || u_dut.arrive_bank_q == u_dut.rd_ptr_q[0] ^ 1'b1);
  track_live_l :
  assert property (@(posedge clk_i)
      !rst_ni || u_props.track_valid_q == (u_props.track_seq - u_props.popped_q < u_props.level));
  track_ram_l :
  assert property (@(posedge clk_i)
      !rst_ni || !(u_props.track_valid_q && track_in_ram) || track_ram_word == u_props.track_beat_q);
  track_arrive_l :
  assert property (@(posedge clk_i)
      !rst_ni || !(u_props.track_valid_q && u_dut.arrive_q && track_from_read == '1) ||
      u_dut.arrive_beat == u_props.track_beat_q);
  track_out_l :
  assert property (@(posedge clk_i)
      !rst_ni || !(u_props.track_valid_q && u_dut.out_valid_q &&
      u_props.track_seq == u_props.popped_q) || u_dut.out_beat_q == u_props.track_beat_q);
  track_hold_l :
  assert property (@(posedge clk_i)
      !rst_ni || !(u_props.track_valid_q && u_dut.hold_valid_q &&
      u_props.track_seq == u_props.popped_q + 1'b1) || u_dut.hold_beat_q == u_props.track_beat_q);
  wait_path_l :
  assert property (@(posedge clk_i)
      !rst_ni || u_props.wait_q == '0 || u_dut.arrive_q || u_dut.out_valid_q);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  tracked_pop_c :
  cover property (@(posedge clk_i) rst_ni && u_props.track_pop);
  stall_on_hold_c :
  cover property (@(posedge clk_i) rst_ni && stall_q && u_dut.hold_valid_q);

endmodule

// =============================================================================
// tb_fifo_props.sv : output FIFO order and stream properties
// =============================================================================

`include "alb_assert.svh"

module tb_fifo_props
  import alb_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [       1:0]             wr_count_i,
    input logic [       1:0][AXIS_W-1:0] wr_data_i,
    input logic [       1:0]             wr_last_i,
    input logic                          pop_o,
    input logic [AXIS_W-1:0]             m_axis_tdata_o,
    input logic                          m_axis_tvalid_o,
    input logic                          m_axis_tready_i,
    input logic                          m_axis_tlast_o
);

  localparam int BEATS = 2 * FIFO_WORDS;
  localparam int SEQ_W = $clog2(BEATS) + 1;
  localparam int BEAT_W = AXIS_W + 1;

  // A written beat reaches TVALID after the pointer update, the RAM read and
  // the output register
  localparam int TVALID_LATENCY = 3;

  // ---------------------------------------------------------------------------
  // Beat numbering
  // ---------------------------------------------------------------------------
  logic [SEQ_W-1:0] written_q;
  logic [SEQ_W-1:0] popped_q;
  logic [SEQ_W-1:0] level;

  assign level = written_q - popped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      popped_q  <= '0;
    end else begin
      written_q <= written_q + SEQ_W'(wr_count_i);
      popped_q  <= popped_q + SEQ_W'(pop_o);
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked beat
  // ---------------------------------------------------------------------------
  // A proof tracks any one beat number. Simulation tracks the next beat
  // written whenever the tracker is free.
  logic [ SEQ_W-1:0] track_seq;
  logic [ SEQ_W-1:0] track_offset;
  logic              track_write;
  logic              track_slot;
  logic              track_pop;
  logic              track_valid_q;
  logic [BEAT_W-1:0] track_beat_q;
  logic [BEAT_W-1:0] out_beat;

`ifdef FORMAL
  logic [SEQ_W-1:0] track_pick_q;
  assign track_seq = track_pick_q;

  always_ff @(posedge clk_i) begin
    track_pick_q <= track_pick_q;
  end
`else
  logic [SEQ_W-1:0] track_seq_q;
  assign track_seq = track_valid_q ? track_seq_q : written_q;

  always_ff @(posedge clk_i) begin
    track_seq_q <= track_seq;
  end
`endif

  assign track_offset = track_seq - written_q;
  assign track_write  = SEQ_W'(wr_count_i) > track_offset;
  assign track_slot   = track_offset[0];
  assign track_pop    = pop_o && (popped_q == track_seq);
  assign out_beat     = {m_axis_tlast_o, m_axis_tdata_o};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q <= 1'b0;
    end else if (track_write) begin
      track_valid_q <= 1'b1;
    end else if (track_pop) begin
      track_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_write) begin
      track_beat_q <= {wr_last_i[track_slot], wr_data_i[track_slot]};
    end
  end

  // ---------------------------------------------------------------------------
  // Wait for TVALID
  // ---------------------------------------------------------------------------
  localparam int WAIT_W = $clog2(TVALID_LATENCY + 2);

  logic [WAIT_W-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (level == '0 || m_axis_tvalid_o) begin
      wait_q <= '0;
    end else if (wait_q <= WAIT_W'(TVALID_LATENCY)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Writer contract
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    write_count_m : assume (wr_count_i <= 2'd2);
    write_room_m : assume (32'(level) + 32'(wr_count_i) <= BEATS);
  end
`else
  `ALB_ASSERT(write_count_m, wr_count_i <= 2'd2)
  `ALB_ASSERT(write_room_m, 32'(level) + 32'(wr_count_i) <= BEATS)
`endif

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  beat_order_f :
  assert property (@(posedge clk_i)
      !rst_ni || !track_pop || (track_valid_q && out_beat == track_beat_q));
  number_free_f :
  assert property (@(posedge clk_i) !rst_ni || !track_write || !track_valid_q);
  no_phantom_f :
  assert property (@(posedge clk_i) !rst_ni || !m_axis_tvalid_o || level != '0);
  pop_rule_f :
  assert property (@(posedge clk_i) !rst_ni || pop_o == (m_axis_tvalid_o && m_axis_tready_i));
  progress_f :
  assert property (@(posedge clk_i) !rst_ni || wait_q < WAIT_W'(TVALID_LATENCY));
`else
  `ALB_ASSERT(beat_order_a, track_pop |-> track_valid_q && out_beat == track_beat_q)
  `ALB_ASSERT(number_free_a, track_write |-> !track_valid_q)
  `ALB_ASSERT(no_phantom_a, m_axis_tvalid_o |-> level != '0)
  `ALB_ASSERT(pop_rule_a, pop_o == (m_axis_tvalid_o && m_axis_tready_i))
  `ALB_ASSERT(progress_a, level != '0 |-> ##[0:TVALID_LATENCY-1] m_axis_tvalid_o)
`endif

endmodule

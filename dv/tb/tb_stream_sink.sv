// =============================================================================
// tb_stream_sink.sv : AXI4-Stream sink with random and long stalls
// =============================================================================

module tb_stream_sink
  import alb_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  longint              cycle_i,
    input  logic   [AXIS_W-1:0] tdata_i,
    input  logic                tvalid_i,
    output logic                tready_o,
    input  logic                tlast_i
);

  typedef logic [AXIS_W-1:0] beat_t;
  typedef beat_t record_t[$];

  int                   ready_percent;
  longint               stop_until;
  bit                   stopped;
  int                   passed;
  int                   failed;

  beat_t                partial       [$];
  record_t              records       [$];
  longint               beats;
  longint               ready_cycles;
  longint               total_cycles;

  logic                 held_valid;
  logic    [AXIS_W-1:0] held_data;
  logic                 held_last;
  bit                   seeded;

  initial begin
    ready_percent = 100;
    stop_until    = 0;
    stopped       = 0;
    passed        = 0;
    failed        = 0;
    beats         = 0;
    ready_cycles  = 0;
    total_cycles  = 0;
    held_valid    = 0;
    seeded        = 0;
    tready_o      = 1'b0;
  end

  function automatic void stall(longint cycles);
    stop_until = cycle_i + cycles;
  endfunction

  // a record cut by a reset is never resumed
  function automatic void flush();
    partial.delete();
    held_valid = 0;
  endfunction

  always @(posedge clk_i) begin
    automatic bit ready;
    if (!seeded) begin
      alb_tb_pkg::seed_process(2);
      seeded = 1;
    end
    ready = !stopped && cycle_i >= stop_until && ($urandom_range(99) < ready_percent);
    #1;
    tready_o = ready;
  end

  // handshake at the next rising edge
  always @(negedge clk_i) begin
    total_cycles++;
    if (tready_o) ready_cycles++;
    if (!rst_ni) begin
      held_valid = 0;
    end else begin
      if (tvalid_i !== 1'b0 && tvalid_i !== 1'b1) begin
        failed++;
        $display("sink: error: tvalid unknown at cycle %0d", cycle_i);
      end
      if (held_valid) begin
        if (tvalid_i === 1'b1 && tdata_i === held_data && tlast_i === held_last) passed++;
        else begin
          failed++;
          $display("sink: error: beat changed or withdrawn before tready at cycle %0d", cycle_i);
        end
      end
      if (tvalid_i === 1'b1 && tready_o) begin
        partial.push_back(tdata_i);
        beats++;
        if (tlast_i) begin
          records.push_back(partial);
          partial.delete();
        end
        held_valid = 0;
      end else if (tvalid_i === 1'b1) begin
        held_valid = 1;
        held_data  = tdata_i;
        held_last  = tlast_i;
      end else begin
        held_valid = 0;
      end
    end
  end

endmodule

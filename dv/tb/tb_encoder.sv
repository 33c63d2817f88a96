// =============================================================================
// tb_encoder.sv : quadrature encoder with reversals, dither and glitches
// =============================================================================

module tb_encoder (
    input  logic   clk_i,
    input  longint cycle_i,
    output logic   enc_a_o,
    output logic   enc_b_o,
    output logic   enc_index_o
);

  // pins move inside the first half of a clock period only
  localparam int HALF_PERIOD = 8;

  longint position;
  longint edge_cycle      [$];
  int     edge_channel    [$];
  bit     edge_level      [$];
  longint last_step_cycle;

  initial begin
    position        = 0;
    last_step_cycle = 0;
    enc_a_o         = 1'b0;
    enc_b_o         = 1'b0;
    enc_index_o     = 1'b0;
  end

  function automatic void record(int channel, bit level);
    edge_cycle.push_back(cycle_i + 1);
    edge_channel.push_back(channel);
    edge_level.push_back(level);
  endfunction

  function automatic void levels(longint count, output bit a, output bit b);
    case (int'(count & 3))
      0: {a, b} = 2'b00;
      1: {a, b} = 2'b10;
      2: {a, b} = 2'b11;
      default: {a, b} = 2'b01;
    endcase
  endfunction

  task automatic align();
    @(posedge clk_i);
    #1;
  endtask

  task automatic pins_to(longint count);
    bit a, b;
    levels(count, a, b);
    #($urandom_range(HALF_PERIOD - 3));
    if (enc_a_o != a) begin
      enc_a_o = a;
      record(0, a);
    end
    if (enc_b_o != b) begin
      enc_b_o = b;
      record(1, b);
    end
  endtask

  // one count step in the given direction, one edge on one channel
  task automatic step(int direction);
    align();
    position = position + ((direction > 0) ? 1 : -1);
    pins_to(position);
    last_step_cycle = cycle_i + 1;
  endtask

  task automatic hold(int cycles);
    repeat (cycles) align();
  endtask

  // travel to a count, one step every period cycles plus random jitter
  task automatic move_to(longint target, int period, int jitter = 0);
    while (position != target) begin
      step((target > position) ? 1 : -1);
      hold(period - 1 + ((jitter > 0) ? $urandom_range(jitter) : 0));
    end
  endtask

  // back-and-forth travel smaller than the reversal distance
  task automatic dither(int amplitude, int repeats, int period);
    longint centre = position;
    for (int i = 0; i < repeats; i++) begin
      move_to(centre - amplitude, period);
      move_to(centre, period);
    end
  endtask

  // a pulse on one channel shorter than the filter accepts
  task automatic glitch(int channel, int width);
    align();
    #1;
    if (channel == 0) enc_a_o = !enc_a_o;
    else enc_b_o = !enc_b_o;
    record(channel, (channel == 0) ? enc_a_o : enc_b_o);
    hold(width);
    #1;
    if (channel == 0) enc_a_o = !enc_a_o;
    else enc_b_o = !enc_b_o;
    record(channel, (channel == 0) ? enc_a_o : enc_b_o);
  endtask

  // both channels change at once, two counts away
  task automatic illegal_jump();
    align();
    #1;
    position = position + 2;
    enc_a_o  = !enc_a_o;
    enc_b_o  = !enc_b_o;
    record(0, enc_a_o);
    record(1, enc_b_o);
  endtask

  task automatic index_pulse(int width);
    align();
    #1;
    enc_index_o = 1'b1;
    record(2, 1'b1);
    hold(width);
    #1;
    enc_index_o = 1'b0;
    record(2, 1'b0);
  endtask

  // cycle of the first rising edge that samples the last edge of a channel
  function automatic longint last_edge(int channel);
    for (int i = edge_cycle.size() - 1; i >= 0; i--)
    if (edge_channel[i] == channel) return edge_cycle[i];
    return -1;
  endfunction

  // the history is kept for the latency test; trim it on long runs
  function automatic void trim(int keep);
    while (edge_cycle.size() > keep) begin
      void'(edge_cycle.pop_front());
      void'(edge_channel.pop_front());
      void'(edge_level.pop_front());
    end
  endfunction

endmodule

// =============================================================================
// alb_ram_2p.sv : one-address RAM abstraction for proofs
// =============================================================================

// Only the word at watch_addr is stored, and a read of any other address
// returns free data. Every behaviour of the real array is one of this model,
// so a proof that holds here holds with the real RAM.

module alb_ram_2p #(
    parameter  int DEPTH  = 512,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  logic [ADDR_W-1:0] watch_addr;
  logic [ WIDTH-1:0] other_data;
  logic [ WIDTH-1:0] watch_data_q;

  // The watched address is a register without reset that keeps its value, so
  // the solver picks it in the first cycle
  always_ff @(posedge clk_i) begin
    watch_addr <= watch_addr;
  end

  // other_data is left undriven on purpose. The proof flow turns it into a
  // value chosen freely in every cycle.

  // Watched word
  always_ff @(posedge clk_i) begin
    if (wr_en_i && wr_addr_i == watch_addr) begin
      watch_data_q <= wr_data_i;
    end
  end

  // Read port holds its last value
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_o <= (rd_addr_i == watch_addr) ? watch_data_q : other_data;
    end
  end

  // Wrapper contract
  no_collision_f :
  assert property (@(posedge clk_i) !rst_ni || !(wr_en_i && rd_en_i && wr_addr_i == rd_addr_i));

endmodule

// =============================================================================
// alb_ram_1p.sv : one-address single-port RAM abstraction for proofs
// =============================================================================

// Only the word at watch_addr is stored, and a read of any other address
// returns free data, as in the two-port abstraction.

module alb_ram_1p #(
    parameter  int DEPTH  = 512,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  logic [ADDR_W-1:0] watch_addr;
  logic [ WIDTH-1:0] other_data;
  logic [ WIDTH-1:0] watch_data_q;

  // Picked by the solver in the first cycle, then held
  always_ff @(posedge clk_i) begin
    watch_addr <= watch_addr;
  end

  // other_data is left undriven on purpose. The proof flow turns it into a
  // value chosen freely in every cycle.

  // Watched word
  always_ff @(posedge clk_i) begin
    if (en_i && we_i && addr_i == watch_addr) begin
      watch_data_q <= wdata_i;
    end
  end

  // Read port holds its last value
  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      rdata_o <= (addr_i == watch_addr) ? watch_data_q : other_data;
    end
  end

endmodule

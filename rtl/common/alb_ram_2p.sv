// =============================================================================
// alb_ram_2p.sv : two-port RAM wrapper, one write and one read port
// =============================================================================

`include "alb_assert.svh"

module alb_ram_2p #(
    parameter int DEPTH  = 512,
    parameter int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [WIDTH-1:0]  wr_data_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [WIDTH-1:0]  rd_data_o
);

  // Behavioral array; the synthesis flow maps it to macros
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem[wr_addr_i] <= wr_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_o <= mem[rd_addr_i];
    end
  end

  // The two-port macros resolve no read and write of one address in a cycle
  `ALB_ASSERT(no_collision_a, wr_en_i && rd_en_i |-> wr_addr_i != rd_addr_i)
  `ALB_ASSERT(wr_in_range_a, wr_en_i |-> (int'(wr_addr_i) < DEPTH))
  `ALB_ASSERT(rd_in_range_a, rd_en_i |-> (int'(rd_addr_i) < DEPTH))

endmodule

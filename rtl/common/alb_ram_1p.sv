// =============================================================================
// alb_ram_1p.sv : single-port RAM wrapper, one-cycle read latency
// =============================================================================

`include "alb_assert.svh"

module alb_ram_1p #(
    parameter int DEPTH  = 512,
    parameter int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [WIDTH-1:0]  wdata_i,
    output logic [WIDTH-1:0]  rdata_o
);

  // Behavioral array; the synthesis flow maps it to a macro
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem[addr_i];
      end
    end
  end

  `ALB_ASSERT(addr_in_range_a, en_i |-> (int'(addr_i) < DEPTH))

endmodule

// =============================================================================
// alb_doppler_state.sv : per-cell Doppler state memory
// =============================================================================

`include "alb_assert.svh"

module alb_doppler_state
  import alb_pkg::*;
  import alb_doppler_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // Only the strobe, cell and member of a cell matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dop_ctl_t   rd_ctl_i,
    input  dop_ctl_t   wr_ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dop_state_t wr_state_i,
    output dop_state_t rd_state_o
);

  localparam int STATE_W = $bits(dop_state_t);

  // ===========================================================================
  // Memory
  // ===========================================================================
  // The last member streams its sums and leaves the cell as it found it
  logic wr_en;

  assign wr_en = wr_ctl_i.valid && !wr_ctl_i.last_member;

  alb_ram_2p #(
      .DEPTH(DOP_CELLS),
      .WIDTH(STATE_W)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_ctl_i.cell_index),
      .wr_data_i(wr_state_i),
      .rd_en_i  (rd_ctl_i.valid),
      .rd_addr_i(rd_ctl_i.cell_index),
      .rd_data_o(rd_state_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ALB_ASSERT_INIT(cells_a, (1 << CELL_W) == DOP_CELLS)

`ifndef SYNTHESIS
  // Member plus one of the last write of each cell, cleared when member 0
  // reads the cell
  logic [MEMBER_W:0] written_q           [DOP_CELLS];
  logic              written_by_previous;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < DOP_CELLS; c++) begin
        written_q[c] <= '0;
      end
    end else begin
      if (rd_ctl_i.valid && rd_ctl_i.member == '0) begin
        written_q[rd_ctl_i.cell_index] <= '0;
      end
      if (wr_en) begin
        written_q[wr_ctl_i.cell_index] <= {1'b0, wr_ctl_i.member} + 1'b1;
      end
    end
  end

  assign written_by_previous = written_q[rd_ctl_i.cell_index] == {1'b0, rd_ctl_i.member};

  `ALB_ASSERT(read_after_write_a, rd_ctl_i.valid && rd_ctl_i.member != '0 |-> written_by_previous)
`endif

endmodule

// =============================================================================
// alb_doppler_state.sv : per-cell Doppler state memory
// =============================================================================

`include "alb_assert.svh"

module alb_doppler_state
  import alb_pkg::*;
  import alb_doppler_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Only the strobe, cell and member of a cell matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dop_ctl_t                     rd_ctl_i,
    input  dop_ctl_t                     wr_ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dop_state_t                   wr_state_i,
    output dop_state_t                   rd_state_o,
    input  logic                         compound_i,
    // The look and flush fields only feed the checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmp_access_t                  cmp_rd_i,
    input  cmp_access_t                  cmp_wr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [CMP_WORD_W-1:0] cmp_wr_word_i,
    output logic        [CMP_WORD_W-1:0] cmp_rd_word_o
);

  localparam int STATE_W = $bits(dop_state_t);

  // ===========================================================================
  // Memory
  // ===========================================================================
  // The last member streams its sums and leaves the cell as it found it. A
  // compound line takes both ports, two cells to a word.
  logic               dop_wr_en;
  logic               wr_en;
  logic [ CELL_W-1:0] wr_addr;
  logic [STATE_W-1:0] wr_data;
  logic               rd_en;
  logic [ CELL_W-1:0] rd_addr;
  logic [STATE_W-1:0] rd_data;

  assign dop_wr_en = wr_ctl_i.valid && !wr_ctl_i.last_member;

  always_comb begin
    if (compound_i) begin
      wr_en   = cmp_wr_i.en;
      wr_addr = cmp_wr_i.word;
      wr_data = STATE_W'(cmp_wr_word_i);
      rd_en   = cmp_rd_i.en;
      rd_addr = cmp_rd_i.word;
    end else begin
      wr_en   = dop_wr_en;
      wr_addr = wr_ctl_i.cell_index;
      wr_data = wr_state_i;
      rd_en   = rd_ctl_i.valid;
      rd_addr = rd_ctl_i.cell_index;
    end
  end

  alb_ram_2p #(
      .DEPTH(DOP_CELLS),
      .WIDTH(STATE_W)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  assign rd_state_o    = rd_data;
  assign cmp_rd_word_o = rd_data[CMP_WORD_W-1:0];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ALB_ASSERT_INIT(cells_a, (1 << CELL_W) == DOP_CELLS)
  `ALB_ASSERT_INIT(compound_word_a, CMP_WORD_W <= STATE_W)

`ifndef SYNTHESIS
  // Member plus one of the last write of each cell, cleared when member 0
  // reads the cell
  logic [MEMBER_W:0] written_q           [DOP_CELLS];
  logic              written_by_previous;

  // Look plus one of the last compound write of each word, cleared when the
  // flush reads the word
  logic [MEMBER_W:0] look_written_q      [DOP_CELLS];
  logic              written_by_look;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < DOP_CELLS; c++) begin
        written_q[c]      <= '0;
        look_written_q[c] <= '0;
      end
    end else begin
      if (!compound_i && rd_ctl_i.valid && rd_ctl_i.member == '0) begin
        written_q[rd_ctl_i.cell_index] <= '0;
      end
      if (!compound_i && dop_wr_en) begin
        written_q[wr_ctl_i.cell_index]      <= {1'b0, wr_ctl_i.member} + 1'b1;
        look_written_q[wr_ctl_i.cell_index] <= '0;
      end
      if (compound_i && cmp_rd_i.en && cmp_rd_i.flush) begin
        look_written_q[cmp_rd_i.word] <= '0;
      end
      if (compound_i && cmp_wr_i.en) begin
        look_written_q[cmp_wr_i.word] <= {1'b0, cmp_wr_i.look} + 1'b1;
        written_q[cmp_wr_i.word]      <= '0;
      end
    end
  end

  assign written_by_previous = written_q[rd_ctl_i.cell_index] == {1'b0, rd_ctl_i.member};
  assign written_by_look     = look_written_q[cmp_rd_i.word] == {1'b0, cmp_rd_i.look} + 1'b1;

  `ALB_ASSERT(read_after_write_a,
              !compound_i && rd_ctl_i.valid && rd_ctl_i.member != '0 |-> written_by_previous)
  `ALB_ASSERT(compound_read_after_write_a, compound_i && cmp_rd_i.en |-> written_by_look)
`endif

endmodule

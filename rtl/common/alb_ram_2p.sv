// =============================================================================
// alb_ram_2p.sv : two-port RAM wrapper, one write and one read port
// =============================================================================

`include "alb_assert.svh"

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

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  // Arrays up to this size stay in flops
  localparam int FLOP_BITS = 4096;

  localparam int MACROS = 8;

  typedef struct packed {
    int depth;
    int width;
    int area;
  } macro_t;

  // Kit macros with BIST ports, area in square microns
  function automatic macro_t macro_of(int m);
    case (m)
      0:       return '{256, 8, 38148};
      1:       return '{256, 16, 57521};
      2:       return '{256, 32, 96267};
      3:       return '{512, 8, 57398};
      4:       return '{512, 16, 88482};
      5:       return '{512, 32, 150651};
      6:       return '{1024, 16, 155154};
      default: return '{1024, 32, 264168};
    endcase
  endfunction

  // Smallest total area over the tilings of DEPTH x WIDTH
  function automatic int best_macro(int depth, int width);
    int best = 0;
    int best_area = 0;
    for (int m = 0; m < MACROS; m++) begin
      macro_t macro = macro_of(m);
      int banks = (depth + macro.depth - 1) / macro.depth;
      int columns = (width + macro.width - 1) / macro.width;
      int area = banks * columns * macro.area;
      if (m == 0 || area < best_area) begin
        best = m;
        best_area = area;
      end
    end
    return best;
  endfunction

  // Synthesis maps large arrays to macros, and simulation can opt in
`ifdef SYNTHESIS
  localparam bit MAP_MACROS = 1'b1;
`elsif ALB_RAM_MACROS
  localparam bit MAP_MACROS = 1'b1;
`else
  localparam bit MAP_MACROS = 1'b0;
`endif
  localparam bit USE_MACRO = MAP_MACROS && DEPTH * WIDTH > FLOP_BITS;

  if (!USE_MACRO) begin : g_flops

    // =========================================================================
    // Behavioral array
    // =========================================================================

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

  end else begin : g_macros

    // =========================================================================
    // Macro tiling
    // =========================================================================

    localparam int CHOICE = best_macro(DEPTH, WIDTH);
    localparam int MACRO_DEPTH = macro_of(CHOICE).depth;
    localparam int MACRO_WIDTH = macro_of(CHOICE).width;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int BANK_W = BANKS > 1 ? $clog2(BANKS) : 1;
    localparam int FULL_ADDR_W = MACRO_ADDR_W + BANK_W;
    localparam int PAD_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [FULL_ADDR_W-1:0] wr_addr_full;
    logic [FULL_ADDR_W-1:0] rd_addr_full;
    logic [MACRO_ADDR_W-1:0] wr_macro_addr;
    logic [MACRO_ADDR_W-1:0] rd_macro_addr;
    logic [BANK_W-1:0] wr_bank;
    logic [BANK_W-1:0] rd_bank;
    logic [BANK_W-1:0] rd_bank_q;
    logic [PAD_WIDTH-1:0] wr_data_pad;
    logic [PAD_WIDTH-1:0] rd_data_bank[2**BANK_W];

    assign wr_addr_full = FULL_ADDR_W'(wr_addr_i);
    assign rd_addr_full = FULL_ADDR_W'(rd_addr_i);
    assign wr_macro_addr = wr_addr_full[MACRO_ADDR_W-1:0];
    assign rd_macro_addr = rd_addr_full[MACRO_ADDR_W-1:0];
    assign wr_bank = BANKS > 1 ? wr_addr_full[FULL_ADDR_W-1:MACRO_ADDR_W] : '0;
    assign rd_bank = BANKS > 1 ? rd_addr_full[FULL_ADDR_W-1:MACRO_ADDR_W] : '0;
    assign wr_data_pad = PAD_WIDTH'(wr_data_i);

    // Read bank
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_bank_q <= '0;
      end else if (rd_en_i) begin
        rd_bank_q <= rd_bank;
      end
    end

    // A macro output holds its last read, so the bank of the last read
    // selects the output and the wrapper keeps its hold behavior.
    assign rd_data_o = rd_data_bank[rd_bank_q][WIDTH-1:0];

    // Bank outputs past the last bank read as zero
    for (genvar b = BANKS; b < 2 ** BANK_W; b++) begin : g_no_bank
      assign rd_data_bank[b] = '0;
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic wr_bank_en;
      logic rd_bank_en;

      assign wr_bank_en = wr_en_i && wr_bank == BANK_W'(b);
      assign rd_bank_en = rd_en_i && rd_bank == BANK_W'(b);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] din;
        logic [MACRO_WIDTH-1:0] dout;
        logic [MACRO_WIDTH-1:0] unused_write_dout;

        assign din = wr_data_pad[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign rd_data_bank[b][c*MACRO_WIDTH+:MACRO_WIDTH] = dout;

        // Kit macro with port A writing and port B reading. The BIST ports
        // are idle and DLY is tied high as the kit requires.
        `define ALB_RAM_2P_MACRO(NAME) \
        NAME u_macro ( \
            .A_CLK      (clk_i), \
            .A_MEN      (wr_bank_en), \
            .A_WEN      (1'b1), \
            .A_REN      (1'b0), \
            .A_ADDR     (wr_macro_addr), \
            .A_DIN      (din), \
            .A_DLY      (1'b1), \
            .A_DOUT     (unused_write_dout), \
            .A_BM       ({MACRO_WIDTH{1'b1}}), \
            .A_BIST_CLK (1'b0), \
            .A_BIST_EN  (1'b0), \
            .A_BIST_MEN (1'b0), \
            .A_BIST_WEN (1'b0), \
            .A_BIST_REN (1'b0), \
            .A_BIST_ADDR('0), \
            .A_BIST_DIN ('0), \
            .A_BIST_BM  ('0), \
            .B_CLK      (clk_i), \
            .B_MEN      (rd_bank_en), \
            .B_WEN      (1'b0), \
            .B_REN      (1'b1), \
            .B_ADDR     (rd_macro_addr), \
            .B_DIN      ('0), \
            .B_DLY      (1'b1), \
            .B_DOUT     (dout), \
            .B_BM       ('0), \
            .B_BIST_CLK (1'b0), \
            .B_BIST_EN  (1'b0), \
            .B_BIST_MEN (1'b0), \
            .B_BIST_WEN (1'b0), \
            .B_BIST_REN (1'b0), \
            .B_BIST_ADDR('0), \
            .B_BIST_DIN ('0), \
            .B_BIST_BM  ('0) \
        )

        case (CHOICE)
          0: begin : g_m
            `ALB_RAM_2P_MACRO(RM_IHPSG13_2P_256x8_c2_bm_bist);
          end
          1: begin : g_m
            `ALB_RAM_2P_MACRO(RM_IHPSG13_2P_256x16_c2_bm_bist);
          end
          2: begin : g_m
            `ALB_RAM_2P_MACRO(RM_IHPSG13_2P_256x32_c2_bm_bist);
          end
          3: begin : g_m
            `ALB_RAM_2P_MACRO(RM_IHPSG13_2P_512x8_c2_bm_bist);
          end
          4: begin : g_m
            `ALB_RAM_2P_MACRO(RM_IHPSG13_2P_512x16_c2_bm_bist);
          end
          5: begin : g_m
            `ALB_RAM_2P_MACRO(RM_IHPSG13_2P_512x32_c2_bm_bist);
          end
          6: begin : g_m
            `ALB_RAM_2P_MACRO(RM_IHPSG13_2P_1024x16_c2_bm_bist);
          end
          default:
          begin : g_m
            `ALB_RAM_2P_MACRO(RM_IHPSG13_2P_1024x32_c2_bm_bist);
          end
        endcase

        `undef ALB_RAM_2P_MACRO
      end
    end

  end

  // The two-port macros resolve no read and write of one address in a cycle
  `ALB_ASSERT(no_collision_a, wr_en_i && rd_en_i |-> wr_addr_i != rd_addr_i)
  `ALB_ASSERT(wr_in_range_a, wr_en_i |-> (int'(wr_addr_i) < DEPTH))
  `ALB_ASSERT(rd_in_range_a, rd_en_i |-> (int'(rd_addr_i) < DEPTH))

endmodule

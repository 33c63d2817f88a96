// =============================================================================
// alb_ram_1p.sv : single-port RAM wrapper, one-cycle read latency
// =============================================================================

`include "alb_assert.svh"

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

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  // Arrays up to this size stay in flops
  localparam int FLOP_BITS = 4096;

  localparam int MACROS = 17;

  typedef struct packed {
    int depth;
    int width;
    int area;
  } macro_t;

  // Kit macros with BIST ports, area in square microns
  function automatic macro_t macro_of(int m);
    case (m)
      0:       return '{64, 64, 50490};
      1:       return '{256, 8, 17547};
      2:       return '{256, 16, 28128};
      3:       return '{256, 32, 49489};
      4:       return '{256, 48, 70850};
      5:       return '{256, 64, 93181};
      6:       return '{512, 8, 26138};
      7:       return '{512, 16, 45310};
      8:       return '{512, 32, 79720};
      9:       return '{512, 64, 150103};
      10:      return '{1024, 8, 49420};
      11:      return '{1024, 16, 79674};
      12:      return '{1024, 32, 140183};
      13:      return '{1024, 64, 263947};
      14:      return '{2048, 64, 491634};
      15:      return '{4096, 8, 146414};
      default: return '{4096, 16, 257609};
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
      if (en_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem[addr_i];
        end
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

    logic [ FULL_ADDR_W-1:0] addr_full;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [      BANK_W-1:0] bank;
    logic [      BANK_W-1:0] bank_q;
    logic [   PAD_WIDTH-1:0] wdata_pad;
    logic [   PAD_WIDTH-1:0] rdata_bank [2**BANK_W];

    assign addr_full  = FULL_ADDR_W'(addr_i);
    assign macro_addr = addr_full[MACRO_ADDR_W-1:0];
    assign bank       = BANKS > 1 ? addr_full[FULL_ADDR_W-1:MACRO_ADDR_W] : '0;
    assign wdata_pad  = PAD_WIDTH'(wdata_i);

    // Read bank
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_q <= '0;
      end else if (en_i && !we_i) begin
        bank_q <= bank;
      end
    end

    // A macro output holds its last read, so the bank of the last read
    // selects the output and the wrapper keeps its hold behavior.
    assign rdata_o = rdata_bank[bank_q][WIDTH-1:0];

    // Bank outputs past the last bank read as zero
    for (genvar b = BANKS; b < 2 ** BANK_W; b++) begin : g_no_bank
      assign rdata_bank[b] = '0;
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic bank_en;

      assign bank_en = en_i && bank == BANK_W'(b);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] din;
        logic [MACRO_WIDTH-1:0] dout;

        assign din = wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_bank[b][c*MACRO_WIDTH+:MACRO_WIDTH] = dout;

        // Kit macro, BIST port idle, DLY tied high as the kit requires
        `define ALB_RAM_1P_MACRO(NAME) \
        NAME u_macro ( \
            .A_CLK      (clk_i), \
            .A_MEN      (bank_en), \
            .A_WEN      (we_i), \
            .A_REN      (!we_i), \
            .A_ADDR     (macro_addr), \
            .A_DIN      (din), \
            .A_DLY      (1'b1), \
            .A_DOUT     (dout), \
            .A_BM       ({MACRO_WIDTH{1'b1}}), \
            .A_BIST_CLK (1'b0), \
            .A_BIST_EN  (1'b0), \
            .A_BIST_MEN (1'b0), \
            .A_BIST_WEN (1'b0), \
            .A_BIST_REN (1'b0), \
            .A_BIST_ADDR('0), \
            .A_BIST_DIN ('0), \
            .A_BIST_BM  ('0) \
        )

        case (CHOICE)
          0: begin : g_m
            `ALB_RAM_1P_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist);
          end
          1: begin : g_m
            `ALB_RAM_1P_MACRO(RM_IHPSG13_1P_256x8_c3_bm_bist);
          end
          2: begin : g_m
            `ALB_RAM_1P_MACRO(RM_IHPSG13_1P_256x16_c2_bm_bist);
          end
          3: begin : g_m
            `ALB_RAM_1P_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist);
          end
          4: begin : g_m
            `ALB_RAM_1P_MACRO(RM_IHPSG13_1P_256x48_c2_bm_bist);
          end
          5: begin : g_m
            `ALB_RAM_1P_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist);
          end
          6: begin : g_m
            `ALB_RAM_1P_MACRO(RM_IHPSG13_1P_512x8_c3_bm_bist);
          end
          7: begin : g_m
            `ALB_RAM_1P_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist);
          end
          8: begin : g_m
            `ALB_RAM_1P_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist);
          end
          9: begin : g_m
            `ALB_RAM_1P_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist);
          end
          10: begin : g_m
            `ALB_RAM_1P_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist);
          end
          11: begin : g_m
            `ALB_RAM_1P_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist);
          end
          12: begin : g_m
            `ALB_RAM_1P_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist);
          end
          13: begin : g_m
            `ALB_RAM_1P_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist);
          end
          14: begin : g_m
            `ALB_RAM_1P_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist);
          end
          15: begin : g_m
            `ALB_RAM_1P_MACRO(RM_IHPSG13_1P_4096x8_c3_bm_bist);
          end
          default:
          begin : g_m
            `ALB_RAM_1P_MACRO(RM_IHPSG13_1P_4096x16_c3_bm_bist);
          end
        endcase

        `undef ALB_RAM_1P_MACRO
      end
    end

  end

  `ALB_ASSERT(addr_in_range_a, en_i |-> (int'(addr_i) < DEPTH))

endmodule

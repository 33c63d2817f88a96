// =============================================================================
// tb_ram.sv : RAM wrappers mapped to kit macros against a model
// =============================================================================

`timescale 1ns / 1ps

module tb_ram #(
    parameter alb_pkg::build_e BUILD = alb_pkg::BUILD_LARGE
);

  localparam int CYCLES = 6000;
  localparam int WATCHDOG_CYCLES = 20000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int   passed = 0;
  int   failed = 0;
  int   seed = 1;
  int   cycle = 0;

  always #5 clk_i = ~clk_i;

  // ===========================================================================
  // Checker shared by the instances
  // ===========================================================================

  // A word that was never written has no expected value, in the macro model or
  // in a random start, so its reads are not checked
  task automatic check(string name, logic [127:0] seen, logic [127:0] expected, bit known);
    if (!known) begin
      return;
    end
    if (seen === expected) begin
      passed++;
    end else begin
      failed++;
      $error("%s cycle %0d build %0d: expected %h seen %h", name, cycle, BUILD, expected, seen);
    end
  endtask

  // ===========================================================================
  // Single-port instances
  // ===========================================================================

  for (genvar i = 0; i < 3; i++) begin : g_1p
    localparam int DEPTH = i == 0 ? 1024 : i == 1 ? 2048 : 128;
    localparam int WIDTH = i == 0 ? 80 : i == 1 ? 40 : 48;
    localparam int ADDR_W = $clog2(DEPTH);

    logic              en_i;
    logic              we_i;
    logic [ADDR_W-1:0] addr_i;
    logic [ WIDTH-1:0] wdata_i;
    logic [ WIDTH-1:0] rdata_o;
    logic [ WIDTH-1:0] model          [DEPTH];
    bit                written        [DEPTH];
    logic [ WIDTH-1:0] expected;
    bit                expected_known;

    alb_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (en_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );

    initial begin
      en_i = 1'b0;
      we_i = 1'b0;
      addr_i = '0;
      wdata_i = '0;
      expected = '0;
      expected_known = 1'b0;
      for (int a = 0; a < DEPTH; a++) begin
        model[a]   = '0;
        written[a] = 1'b0;
      end
    end

    // Stimulus on the falling edge, model on the rising edge
    always @(negedge clk_i) begin
      if (rst_ni) begin
        en_i    <= $urandom_range(3) != 0;
        we_i    <= $urandom_range(1);
        addr_i  <= ADDR_W'($urandom_range(DEPTH - 1));
        wdata_i <= {$urandom, $urandom, $urandom};
      end
    end

    always @(posedge clk_i) begin
      if (rst_ni) begin
        check($sformatf("1p %0dx%0d", DEPTH, WIDTH), 128'(rdata_o), 128'(expected), expected_known);
        if (en_i && we_i) begin
          model[addr_i]   = wdata_i;
          written[addr_i] = 1'b1;
        end
        if (en_i && !we_i) begin
          expected       = model[addr_i];
          expected_known = written[addr_i];
        end
      end
    end
  end

  // ===========================================================================
  // Two-port instances
  // ===========================================================================

  // The line buffers of the two builds come first
  for (genvar i = 0; i < 3; i++) begin : g_2p
    localparam int DEPTH = i == 0 ? 1024 : i == 1 ? 2048 : 128;
    localparam int WIDTH = i == 0 ? 92 : i == 1 ? 46 : 48;
    localparam int ADDR_W = $clog2(DEPTH);

    logic              wr_en_i;
    logic              rd_en_i;
    logic [ADDR_W-1:0] wr_addr_i;
    logic [ADDR_W-1:0] rd_addr_i;
    logic [ WIDTH-1:0] wr_data_i;
    logic [ WIDTH-1:0] rd_data_o;
    logic [ WIDTH-1:0] model          [DEPTH];
    bit                written        [DEPTH];
    logic [ WIDTH-1:0] expected;
    bit                expected_known;

    alb_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(rd_data_o)
    );

    initial begin
      wr_en_i = 1'b0;
      rd_en_i = 1'b0;
      wr_addr_i = '0;
      rd_addr_i = '0;
      wr_data_i = '0;
      expected = '0;
      expected_known = 1'b0;
      for (int a = 0; a < DEPTH; a++) begin
        model[a]   = '0;
        written[a] = 1'b0;
      end
    end

    // The read address never equals the write address in one cycle
    always @(negedge clk_i) begin
      if (rst_ni) begin
        logic [ADDR_W-1:0] write_address;
        logic [ADDR_W-1:0] read_address;
        write_address = ADDR_W'($urandom_range(DEPTH - 1));
        read_address  = ADDR_W'($urandom_range(DEPTH - 1));
        wr_en_i   <= $urandom_range(1);
        rd_en_i   <= read_address != write_address && $urandom_range(3) != 0;
        wr_addr_i <= write_address;
        rd_addr_i <= read_address;
        wr_data_i <= {$urandom, $urandom, $urandom};
      end
    end

    always @(posedge clk_i) begin
      if (rst_ni) begin
        check($sformatf("2p %0dx%0d", DEPTH, WIDTH), 128'(rd_data_o), 128'(expected),
              expected_known);
        if (rd_en_i) begin
          expected       = model[rd_addr_i];
          expected_known = written[rd_addr_i];
        end
        if (wr_en_i) begin
          model[wr_addr_i]   = wr_data_i;
          written[wr_addr_i] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Line buffer tiling
  // ===========================================================================

  // Three 1024 x 32 macros hold the large line buffer and six 1024 x 16 macros
  // the small one, the smallest areas of the kit's two-port macros
  task automatic check_tiling(string name, int depth, int width, int banks, int columns,
                              int expected_depth, int expected_width, int expected_banks,
                              int expected_columns);
    if (depth == expected_depth && width == expected_width && banks == expected_banks &&
        columns == expected_columns) begin
      passed++;
    end else begin
      failed++;
      $error("%s: expected %0d x %0d macros in %0d banks of %0d, seen %0d x %0d in %0d of %0d",
             name, expected_depth, expected_width, expected_banks, expected_columns, depth, width,
             banks, columns);
    end
  endtask

  initial begin
    check_tiling("large line buffer", g_2p[0].u_ram.g_macros.MACRO_DEPTH,
                 g_2p[0].u_ram.g_macros.MACRO_WIDTH, g_2p[0].u_ram.g_macros.BANKS,
                 g_2p[0].u_ram.g_macros.COLUMNS, 1024, 32, 1, 3);
    check_tiling("small line buffer", g_2p[1].u_ram.g_macros.MACRO_DEPTH,
                 g_2p[1].u_ram.g_macros.MACRO_WIDTH, g_2p[1].u_ram.g_macros.BANKS,
                 g_2p[1].u_ram.g_macros.COLUMNS, 1024, 16, 2, 3);
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (3) @(posedge clk_i);
    rst_ni = 1'b1;
    repeat (CYCLES) begin
      @(posedge clk_i);
      cycle++;
    end
    #1;
    $display("tb_ram: %0d passed, %0d failed", passed, failed);
    if (passed == 0) $fatal(1, "tb_ram: no read of a written word was checked");
    if (failed != 0) $fatal(1, "tb_ram failed");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk_i);
    $fatal(1, "tb_ram: watchdog expired");
  end

endmodule

// =============================================================================
// tb_gls_reset.sv : control outputs known after reset from X
// =============================================================================

module tb_gls_reset
  import alb_pkg::*;
  import alb_reg_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  localparam int NUM_RINGS = rings_of(BUILD);
  localparam int SPC = spc_of(BUILD);
  localparam int PULSE_BITS = NUM_RINGS * SPC * PULSE_W;
  localparam int HALF_PERIOD = 8;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 500;
  localparam int MAX_REPORTS = 20;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever begin
      #(HALF_PERIOD);
      cycle = cycle + 1;
      clk   = 1'b1;
      #(HALF_PERIOD);
      clk = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Pins, inputs idle
  // ---------------------------------------------------------------------------
  logic [  APB_ADDR_W-1:0]                       paddr = '0;
  logic                                          psel = 1'b0;
  logic                                          penable = 1'b0;
  logic                                          pwrite = 1'b0;
  logic [  APB_DATA_W-1:0]                       pwdata = '0;
  logic [APB_DATA_W/8-1:0]                       pstrb = '0;
  logic [             2:0]                       pprot = '0;
  logic                                          enc_a = 1'b0;
  logic                                          enc_b = 1'b0;
  logic                                          enc_index = 1'b0;
  logic [   NUM_RINGS-1:0][SPC-1:0][  ADC_W-1:0] adc_data = '0;
  logic [   NUM_RINGS-1:0][SPC-1:0]              adc_ovr = '0;
  logic                                          tready = 1'b1;

  logic                                          pready;
  logic [  APB_DATA_W-1:0]                       prdata;
  logic                                          pslverr;
  logic [   NUM_RINGS-1:0][SPC-1:0][PULSE_W-1:0] tx_pulse;
  logic [      AXIS_W-1:0]                       tdata;
  logic                                          tvalid;
  logic                                          tlast;
  logic                                          irq;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  // A synthesized netlist is built for one build and has no parameter
  alb_top #(
`ifndef ALB_NETLIST
      .BUILD(BUILD)
`endif
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .paddr_i        (paddr),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .enc_a_i        (enc_a),
      .enc_b_i        (enc_b),
      .enc_index_i    (enc_index),
      .adc_data_i     (adc_data),
      .adc_ovr_i      (adc_ovr),
      .tx_pulse_o     (tx_pulse),
      .m_axis_tdata_o (tdata),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tlast_o (tlast),
      .irq_o          (irq)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int passed;
  int failed;
  int reports;
  int first_unknown[string];

  initial begin
    passed  = 0;
    failed  = 0;
    reports = 0;
  end

  function automatic void check_known(string name, logic value, string phase);
    if (value === 1'b0 || value === 1'b1) begin
      passed++;
      return;
    end
    failed++;
    if (!first_unknown.exists(name)) first_unknown[name] = cycle;
    if (reports < MAX_REPORTS) begin
      reports++;
      $display("[%0d] tb_gls_reset: error: %s is %b %s", cycle, name, value, phase);
    end
  endfunction

  // every control output, sampled in the middle of the cycle
  function automatic void check_outputs(string phase);
    logic [PULSE_BITS-1:0] pulse_bits = tx_pulse;
    check_known("pready_o", pready, phase);
    check_known("pslverr_o", pslverr, phase);
    check_known("m_axis_tvalid_o", tvalid, phase);
    check_known("m_axis_tlast_o", tlast, phase);
    check_known("irq_o", irq, phase);
    for (int i = 0; i < PULSE_BITS; i++) begin
      check_known($sformatf("tx_pulse_o[%0d]", i), pulse_bits[i], phase);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    string build_name = (BUILD == BUILD_LARGE) ? "large" : "small";

    // A pulser port of the wrong width means the netlist is of the other build
    if ($bits(u_dut.tx_pulse_o) != PULSE_BITS || $bits(u_dut.adc_data_i) != $bits(adc_data)) begin
      $display("tb_gls_reset %s: error: port widths of the design are not those of this build",
               build_name);
      $display("tb_gls_reset %s: 0 passed, 1 failed", build_name);
      $fatal(1, "tb_gls_reset %s failed", build_name);
    end

    // Reset from X, released one unit after a rising edge
    #1;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      if (cycle > 1) check_outputs("in reset");
    end
    @(posedge clk);
    #1;
    rst_n = 1'b1;

    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check_outputs("after reset");
    end

    foreach (first_unknown[name]) begin
      $display("tb_gls_reset %s: %s first unknown in cycle %0d", build_name, name,
               first_unknown[name]);
    end
    $display("tb_gls_reset %s: %0d passed, %0d failed", build_name, passed, failed);
    if (failed > 0 || passed == 0) $fatal(1, "tb_gls_reset %s failed", build_name);
    $finish;
  end

endmodule

// =============================================================================
// alb_regfile_scan.sv : scan table halves, refill and access arbitration
// =============================================================================

`include "alb_assert.svh"

module alb_regfile_scan
  import alb_pkg::*;
  import alb_reg_pkg::*;
(
    input  logic                           clk_i,
    // The assertion macros read rst_ni in disable iff, beside the async reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Sequencer port, active half
    input  logic                           scan_rd_en_i,
    input  logic        [ SCAN_ADDR_W-1:0] scan_rd_addr_i,
    output logic signed [       POS_W-1:0] scan_rd_data_o,
    // APB port, shadow half
    input  logic                           apb_req_i,
    input  logic        [ SCAN_ADDR_W-1:0] apb_addr_i,
    input  logic                           apb_write_i,
    input  logic        [  APB_DATA_W-1:0] apb_wdata_i,
    input  logic        [APB_DATA_W/8-1:0] apb_strb_i,
    output logic                           apb_gnt_o,
    output logic                           apb_ack_o,
    output logic        [       POS_W-1:0] apb_rdata_o,
    // Commit check port, shadow half
    input  logic                           check_req_i,
    input  logic        [ SCAN_ADDR_W-1:0] check_addr_i,
    output logic                           check_gnt_o,
    output logic signed [       POS_W-1:0] check_data_o,
    // Commit
    input  logic                           apply_i,
    output logic                           swapped_o,
    output logic                           dirty_o,
    output logic                           refill_o
);

  localparam int HALVES = 2;
  localparam int PTR_W = SCAN_ADDR_W + 1;
  localparam logic [SCAN_ADDR_W-1:0] LAST_ENTRY = SCAN_ADDR_W'(SCAN_ENTRIES - 1);
  localparam int BYTES = POS_W / 8;

  // ---------------------------------------------------------------------------
  // Half roles and write tracking
  // ---------------------------------------------------------------------------
  logic active_q;
  logic shadow;
  logic dirty_q;
  logic swapped_q;
  logic swap;

  assign shadow = ~active_q;
  assign swap   = apply_i && dirty_q;

  // ---------------------------------------------------------------------------
  // Clear after reset and refill after a swap
  // ---------------------------------------------------------------------------
  // Both halves are cleared after reset because the tables reset to 0, and
  // SRAM has no reset. The clear takes exactly 512 cycles, and a sequencer
  // read in that time returns the reset value 0 without a RAM access. The
  // refill steps aside whenever the sequencer reads, so each of its reads adds
  // one cycle to it.
  logic                   clear_q;
  logic                   refill_q;
  logic [      PTR_W-1:0] fill_ptr_q;
  logic                   copy_valid_q;
  logic [SCAN_ADDR_W-1:0] copy_addr_q;
  logic                   clear_write;
  logic                   refill_read;
  logic                   refill_write;
  logic                   fill_ptr_end;

  assign fill_ptr_end = fill_ptr_q[SCAN_ADDR_W];
  assign clear_write  = clear_q;
  assign refill_read  = refill_q && !fill_ptr_end && !scan_rd_en_i;
  assign refill_write = copy_valid_q;
  assign refill_o     = clear_q || refill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      dirty_q      <= 1'b0;
      swapped_q    <= 1'b0;
      clear_q      <= 1'b1;
      refill_q     <= 1'b0;
      fill_ptr_q   <= '0;
      copy_valid_q <= 1'b0;
      copy_addr_q  <= '0;
    end else begin
      swapped_q    <= swap;
      copy_valid_q <= refill_read;

      if (clear_write) begin
        fill_ptr_q <= fill_ptr_q + 1'b1;
        if (fill_ptr_q[SCAN_ADDR_W-1:0] == LAST_ENTRY) begin
          clear_q    <= 1'b0;
          fill_ptr_q <= '0;
        end
      end

      if (refill_read) begin
        copy_addr_q <= fill_ptr_q[SCAN_ADDR_W-1:0];
        fill_ptr_q  <= fill_ptr_q + 1'b1;
      end
      if (refill_write && (copy_addr_q == LAST_ENTRY)) begin
        refill_q   <= 1'b0;
        fill_ptr_q <= '0;
      end

      if (swap) begin
        active_q   <= ~active_q;
        refill_q   <= 1'b1;
        fill_ptr_q <= '0;
      end

      if (swap) begin
        dirty_q <= 1'b0;
      end else if (apb_ack_o && apb_write_i) begin
        dirty_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB access
  // ---------------------------------------------------------------------------
  // The entry is read first so that a write can merge its byte strobes.
  logic                   apb_ack_q;
  logic [SCAN_ADDR_W-1:0] apb_addr_q;
  logic                   apb_half_q;
  logic [      POS_W-1:0] apb_merged;
  logic [      POS_W-1:0] ram_rdata  [HALVES];

  assign apb_gnt_o = apb_req_i && !refill_o;
  assign apb_ack_o = apb_ack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_ack_q  <= 1'b0;
      apb_addr_q <= '0;
      apb_half_q <= 1'b0;
    end else begin
      apb_ack_q <= apb_gnt_o;
      if (apb_gnt_o) begin
        apb_addr_q <= apb_addr_i;
        apb_half_q <= shadow;
      end
    end
  end

  always_comb begin
    apb_merged = ram_rdata[apb_half_q];
    for (int b = 0; b < BYTES; b++) begin
      if (apb_strb_i[b]) begin
        apb_merged[8*b+:8] = apb_wdata_i[8*b+:8];
      end
    end
  end

  assign apb_rdata_o = ram_rdata[apb_half_q];

  // ---------------------------------------------------------------------------
  // Commit check reads
  // ---------------------------------------------------------------------------
  logic apb_write_now;

  assign apb_write_now = apb_ack_q && apb_write_i;
  assign check_gnt_o   = check_req_i && !refill_o && !apb_gnt_o && !apb_write_now;
  assign check_data_o  = ram_rdata[shadow];

  // ---------------------------------------------------------------------------
  // Sequencer reads
  // ---------------------------------------------------------------------------
  // A read in the apply cycle returns the entry of the half that was active
  // in that cycle.
  logic seq_half_q;
  logic seq_cleared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_half_q    <= 1'b0;
      seq_cleared_q <= 1'b0;
    end else if (scan_rd_en_i) begin
      seq_half_q    <= active_q;
      seq_cleared_q <= clear_q;
    end
  end

  assign scan_rd_data_o = seq_cleared_q ? '0 : ram_rdata[seq_half_q];

  // ---------------------------------------------------------------------------
  // RAM halves
  // ---------------------------------------------------------------------------
  logic                   ram_en   [HALVES];
  logic                   ram_we   [HALVES];
  logic [SCAN_ADDR_W-1:0] ram_addr [HALVES];
  logic [      POS_W-1:0] ram_wdata[HALVES];

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    always_comb begin
      ram_en[h]    = 1'b0;
      ram_we[h]    = 1'b0;
      ram_addr[h]  = '0;
      ram_wdata[h] = '0;
      if (clear_write) begin
        ram_en[h]   = 1'b1;
        ram_we[h]   = 1'b1;
        ram_addr[h] = fill_ptr_q[SCAN_ADDR_W-1:0];
      end else if (active_q == 1'(h)) begin
        if (scan_rd_en_i) begin
          ram_en[h]   = 1'b1;
          ram_addr[h] = scan_rd_addr_i;
        end else if (refill_read) begin
          ram_en[h]   = 1'b1;
          ram_addr[h] = fill_ptr_q[SCAN_ADDR_W-1:0];
        end
      end else begin
        if (refill_write) begin
          ram_en[h]    = 1'b1;
          ram_we[h]    = 1'b1;
          ram_addr[h]  = copy_addr_q;
          ram_wdata[h] = ram_rdata[active_q];
        end else if (apb_gnt_o) begin
          ram_en[h]   = 1'b1;
          ram_addr[h] = apb_addr_i;
        end else if (apb_write_now) begin
          ram_en[h]    = 1'b1;
          ram_we[h]    = 1'b1;
          ram_addr[h]  = apb_addr_q;
          ram_wdata[h] = apb_merged;
        end else if (check_gnt_o) begin
          ram_en[h]   = 1'b1;
          ram_addr[h] = check_addr_i;
        end
      end
    end

    alb_ram_1p #(
        .DEPTH(SCAN_ENTRIES),
        .WIDTH(POS_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (ram_en[h]),
        .we_i   (ram_we[h]),
        .addr_i (ram_addr[h]),
        .wdata_i(ram_wdata[h]),
        .rdata_o(ram_rdata[h])
    );
  end

  assign swapped_o = swapped_q;
  assign dirty_o   = dirty_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `ALB_ASSERT_INIT(entries_a, SCAN_ENTRIES == (1 << SCAN_ADDR_W))
  `ALB_ASSERT(refill_not_on_read_a, refill_read |-> !scan_rd_en_i)
  `ALB_ASSERT(shadow_one_user_a, $onehot0({refill_write, apb_gnt_o, apb_write_now, check_gnt_o}))
  `ALB_ASSERT(apb_write_after_read_a, apb_write_now |-> apb_half_q == shadow)
  `ALB_ASSERT(no_swap_in_refill_a, apply_i |-> !refill_o)
  `ALB_ASSERT(no_write_in_refill_a, apb_write_now |-> !refill_o)
  `ALB_ASSERT(copy_in_refill_a, copy_valid_q |-> refill_q)

endmodule

// =============================================================================
// tb_pulser_monitor.sv : pulser pin recorder and pattern checker
// =============================================================================

module tb_pulser_monitor
  import alb_pkg::*;
  import alb_tb_pkg::*;
#(
    parameter int NUM_RINGS = 8,
    parameter int SPC       = 4
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input longint                                       cycle_i,
    input logic   [NUM_RINGS-1:0][SPC-1:0][PULSE_W-1:0] tx_pulse_i
);

  // longest pattern or code end after T0, in samples
  localparam int WINDOW = (1 << TX_DELAY_W) + CODE_SPAN_MAX;

  tb_ref_model model;
  tb_line      lines         [$];
  int          passed;
  int          failed;
  int          error_reports;
  bit          enabled;
  bit          was_on;
  longint      on_cycles     [$];
  longint      words_on;

  initial begin
    passed        = 0;
    failed        = 0;
    error_reports = 0;
    enabled       = 1;
    was_on        = 0;
    words_on      = 0;
  end

  function automatic void add_line(tb_line line);
    lines.push_back(line);
  endfunction

  function automatic void flush();
    lines.delete();
  endfunction

  function automatic int expected_code(int ring, longint t);
    int code = PULSE_OFF;
    foreach (lines[i]) begin
      foreach (lines[i].firings[j]) begin
        tb_firing firing = lines[i].firings[j];
        longint   start = SPC * firing.t0_cycle;
        if (t < start || t >= start + WINDOW) continue;
        code = model.tx_code(lines[i], firing, ring, t);
      end
    end
    return code;
  endfunction

  function automatic int active_code(int code);
    return (code == PULSE_RSVD) ? PULSE_OFF : code;
  endfunction

  // pins driven from rising edge cycle_i, read before the next edge
  always @(negedge clk_i) begin
    automatic bit any_on = 0;
    automatic bit word_ok = 1;
    automatic bit activity = 0;
    automatic string detail = "";
    if (enabled && model != null) begin
      while (lines.size() > 0 && SPC * lines[0].firings[$].t0_cycle + WINDOW < SPC * cycle_i) begin
        void'(lines.pop_front());
      end
      for (int r = 0; r < NUM_RINGS; r++) begin
        for (int lane = 0; lane < SPC; lane++) begin
          automatic int seen = active_code(int'(tx_pulse_i[r][lane]));
          automatic
          int
          expected = rst_ni ? active_code(
              expected_code(r, SPC * cycle_i + lane)
          ) : PULSE_OFF;
          if (seen != PULSE_OFF) any_on = 1;
          if (seen != PULSE_OFF || expected != PULSE_OFF) activity = 1;
          if (seen != expected) begin
            word_ok = 0;
            detail = $sformatf(
                "%s ring %0d lane %0d seen %b expected %b;",
                detail,
                r,
                lane,
                seen[1:0],
                expected[1:0]
            );
          end
        end
      end
      if (word_ok) begin
        if (activity) passed++;
      end else begin
        failed++;
        if (error_reports < 20) begin
          error_reports++;
          $display("pulser: error: cycle %0d:%s", cycle_i, detail);
        end
      end
      if (any_on) words_on++;
      if (any_on && !was_on) on_cycles.push_back(cycle_i);
      was_on = any_on;
    end
  end

endmodule

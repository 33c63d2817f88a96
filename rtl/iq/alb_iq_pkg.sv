// =============================================================================
// alb_iq_pkg.sv : decimator geometry of the IQ path
// =============================================================================

package alb_iq_pkg;

  // verilog_format: off
  localparam int IQ_MAX_FACTOR = 8;
  localparam int IQ_TAPS       = 4 * IQ_MAX_FACTOR;      // multipliers per channel
  localparam int IQ_HISTORY    = 8 * IQ_MAX_FACTOR - 1;  // window samples, age 0 newest
  localparam int IQ_COEF_W     = 16;
  localparam int IQ_PRE_W      = alb_pkg::BEAM_W + 1;
  localparam int IQ_PRODUCT_W  = IQ_PRE_W + IQ_COEF_W;
  localparam int IQ_SUM_W      = 36;
  localparam int IQ_SHIFT      = 15;
  localparam int IQ_ROUND_W    = IQ_SUM_W - IQ_SHIFT;
  localparam int IQ_FLUSH_W    = 5;
  localparam int IQ_LATENCY    = 13;                     // line word to the pairs it completes
  // verilog_format: on

  function automatic int iq_factor(alb_pkg::decim_e decim);
    case (decim)
      alb_pkg::DECIM_2: return 2;
      alb_pkg::DECIM_4: return 4;
      default: return 8;
    endcase
  endfunction

  // Pairs that one window can complete
  function automatic int iq_slots(int factor, int spc);
    return (factor <= spc) ? spc / factor : 1;
  endfunction

  // Age of the centre sample of a slot. A pair is computed in the window
  // whose newest word holds its last tap, and slot 0 is the oldest pair.
  function automatic int iq_centre_age(int factor, int spc, int slot);
    return (factor <= spc) ? spc - 1 + 4 * factor - factor * (slot + 1) : 4 * factor - 1;
  endfunction

  // Zero words after the last line word that complete the last pair
  function automatic int iq_flush_words(int factor, int spc);
    return (3 * factor - 1) / spc + 1;
  endfunction

  // Cycles from the last line word to the last output word of an IQ line
  function automatic int iq_tail_latency(int factor, int spc);
    return IQ_LATENCY + iq_flush_words(factor, spc);
  endfunction

  // Coefficient at offset t from the centre tap
  function automatic logic signed [IQ_COEF_W-1:0] iq_coef(int factor, int t);
    case (factor)
      2: return alb_iq_table_pkg::FILTER_2[alb_iq_table_pkg::FILTER_2_LENGTH/2+t];
      4: return alb_iq_table_pkg::FILTER_4[alb_iq_table_pkg::FILTER_4_LENGTH/2+t];
      default: return alb_iq_table_pkg::FILTER_8[alb_iq_table_pkg::FILTER_8_LENGTH/2+t];
    endcase
  endfunction

endpackage

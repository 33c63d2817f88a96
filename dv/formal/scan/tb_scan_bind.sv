// =============================================================================
// tb_scan_bind.sv : scan sequencer properties bound for simulation
// =============================================================================

bind alb_scan_seq tb_scan_props u_scan_props (.*);

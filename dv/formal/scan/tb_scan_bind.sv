// =============================================================================
// tb_scan_bind.sv : scan sequencer properties bound for simulation
// =============================================================================

bind alb_scan_seq tb_scan_props #(.NUM_RINGS(NUM_RINGS)) u_scan_props (.*);

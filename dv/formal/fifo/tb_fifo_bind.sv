// =============================================================================
// tb_fifo_bind.sv : output FIFO properties bound for simulation
// =============================================================================

bind alb_out_fifo tb_fifo_props u_fifo_props (.*);

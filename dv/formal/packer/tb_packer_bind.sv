// =============================================================================
// tb_packer_bind.sv : line packer properties bound for simulation
// =============================================================================

bind alb_line_packer tb_packer_props #(.SPC(SPC)) u_packer_props (.*);

// =============================================================================
// tb_commit_bind.sv : register file commit properties bound for simulation
// =============================================================================

bind alb_regfile tb_commit_props u_commit_props (.*);

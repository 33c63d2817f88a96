// =============================================================================
// waivers.vlt : Verilator lint waivers for the RTL
// =============================================================================

`verilator_config

// Every waiver names its rule and file, and the comment above it gives the
// reason.

// Timeline counts of the package that the testbenches read and no RTL
// module needs
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/alb_pkg.sv" -match "*'CHAIN_LATENCY'*"
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/alb_pkg.sv" -match "*'LINE_DONE_LATENCY'*"

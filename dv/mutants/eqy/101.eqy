# =============================================================================
# 101.eqy : row 101 end-entry address proved equivalent
# =============================================================================

# With a count of 2 both forms of the bound address entry 0, so the two
# copies of the scan walk are the same circuit. They are read with
# SYNTHESIS set, which leaves out the checks.

# make mutant-proofs runs it from the repository root, with the planted copy
# in its own build folder in place of build/mutants_eqy/101/.

[gold]
read_slang -D SYNTHESIS -I rtl/include rtl/pkg/alb_pkg.sv rtl/scan/alb_scan_walk.sv --top alb_scan_walk
prep -top alb_scan_walk

[gate]
read_slang -D SYNTHESIS -I rtl/include rtl/pkg/alb_pkg.sv build/mutants_eqy/101/alb_scan_walk.sv --top alb_scan_walk
prep -top alb_scan_walk

[strategy sat]
use sat
depth 5

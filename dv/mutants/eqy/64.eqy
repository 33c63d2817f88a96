# =============================================================================
# 64.eqy : row 64 checker square proved equivalent
# =============================================================================

# The faulted line lies in the checker block that SYNTHESIS leaves out, and
# only the assertion r1_within_r0_a reads r1_square. Widening one operand to
# SQUARE_W + 2 bits does not change the low SQUARE_W + 1 bits of the products
# and their sum, so the assigned value is the same. Both copies are read
# without SYNTHESIS and with empty assertion macros, and r1_square is exposed
# as an output so that it is compared with the module's own outputs.

# make mutant-proofs runs it from the repository root, with the planted copy
# in its own build folder in place of build/mutants_eqy/64/.

[gold]
read_slang -U SYNTHESIS -I dv/mutants/eqy/64_include rtl/pkg/alb_pkg.sv rtl/doppler/alb_doppler_pkg.sv rtl/doppler/alb_doppler_norm.sv --top alb_doppler_norm
expose w:r1_square
prep -top alb_doppler_norm

[gate]
read_slang -U SYNTHESIS -I dv/mutants/eqy/64_include rtl/pkg/alb_pkg.sv rtl/doppler/alb_doppler_pkg.sv build/mutants_eqy/64/alb_doppler_norm.sv --top alb_doppler_norm
expose w:r1_square
prep -top alb_doppler_norm

[strategy sat]
use sat
depth 5

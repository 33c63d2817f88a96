# =============================================================================
# 11.eqy : row 11 saturation bound proved equivalent
# =============================================================================

# At value == SAT_MAX both forms return SAT_MAX, and clipped() is untouched,
# so the cones of the output register match. The mixer and decimator are
# the same in both copies and are read as black boxes, because flattened
# they split into thousands of partitions.

# make mutant-proofs runs it from the repository root, with the planted copy
# in its own build folder in place of build/mutants_eqy/11/.

[gold]
read_slang -D SYNTHESIS -I rtl/include rtl/pkg/alb_pkg.sv rtl/iq/alb_iq_table_pkg.sv rtl/iq/alb_iq_pkg.sv rtl/iq/alb_iq_mixer.sv rtl/iq/alb_iq_fir.sv rtl/iq/alb_iq_decim.sv rtl/iq/alb_iq_demod.sv --top alb_iq_demod --blackboxed-module alb_iq_mixer --blackboxed-module alb_iq_decim
prep -top alb_iq_demod

[gate]
read_slang -D SYNTHESIS -I rtl/include rtl/pkg/alb_pkg.sv rtl/iq/alb_iq_table_pkg.sv rtl/iq/alb_iq_pkg.sv rtl/iq/alb_iq_mixer.sv rtl/iq/alb_iq_fir.sv rtl/iq/alb_iq_decim.sv build/mutants_eqy/11/alb_iq_demod.sv --top alb_iq_demod --blackboxed-module alb_iq_mixer --blackboxed-module alb_iq_decim
prep -top alb_iq_demod

[strategy sat]
use sat
depth 5

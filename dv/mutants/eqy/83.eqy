# =============================================================================
# 83.eqy : row 83 compound cover flag proved equivalent
# =============================================================================

# cmp_line_end is read only by the compound cover points, which synthesis
# leaves out, so tying it low changes no output. Both copies are read without
# SYNTHESIS, so that the RAM wrapper needs none of the kit's macros, and with
# empty assertion and cover macros. The submodules are the same in both
# copies and are read as black boxes.

# make mutant-proofs runs it from the repository root, with the planted copy
# in its own build folder in place of build/mutants_eqy/83/.

[gold]
read_slang -U SYNTHESIS -I dv/mutants/eqy/83_include rtl/pkg/alb_pkg.sv rtl/common/alb_ram_2p.sv rtl/doppler/alb_doppler_pkg.sv rtl/doppler/alb_doppler_state.sv rtl/doppler/alb_doppler_wall.sv rtl/doppler/alb_doppler_acc.sv rtl/doppler/alb_doppler_norm.sv rtl/doppler/alb_doppler_out.sv rtl/doppler/alb_compound.sv rtl/doppler/alb_compound_cordic.sv rtl/doppler/alb_compound_flush.sv rtl/doppler/alb_doppler.sv --top alb_doppler --blackboxed-module alb_doppler_state --blackboxed-module alb_doppler_wall --blackboxed-module alb_doppler_acc --blackboxed-module alb_doppler_norm --blackboxed-module alb_doppler_out --blackboxed-module alb_compound --blackboxed-module alb_compound_cordic --blackboxed-module alb_compound_flush
prep -top alb_doppler

[gate]
read_slang -U SYNTHESIS -I dv/mutants/eqy/83_include rtl/pkg/alb_pkg.sv rtl/common/alb_ram_2p.sv rtl/doppler/alb_doppler_pkg.sv rtl/doppler/alb_doppler_state.sv rtl/doppler/alb_doppler_wall.sv rtl/doppler/alb_doppler_acc.sv rtl/doppler/alb_doppler_norm.sv rtl/doppler/alb_doppler_out.sv rtl/doppler/alb_compound.sv rtl/doppler/alb_compound_cordic.sv rtl/doppler/alb_compound_flush.sv build/mutants_eqy/83/alb_doppler.sv --top alb_doppler --blackboxed-module alb_doppler_state --blackboxed-module alb_doppler_wall --blackboxed-module alb_doppler_acc --blackboxed-module alb_doppler_norm --blackboxed-module alb_doppler_out --blackboxed-module alb_compound --blackboxed-module alb_compound_cordic --blackboxed-module alb_compound_flush
prep -top alb_doppler

[strategy sat]
use sat
depth 5

# =============================================================================
# 62.sby : row 62 member field one stage early
# =============================================================================

# The mutant drives pair_member_o from member stage FIR_STAGES - 2 instead of
# the last stage. The demodulator reads pair_member only in a cycle with a
# valid pair (the member of the output tag and the clip restart, both under
# iq_count != 0). The prove task shows that in every such cycle the two
# stages hold the same member, so the mutant's registers and outputs equal
# those of the design in every cycle.

# It holds because members reach the demodulator at least GAP = 100 idle
# cycles apart, and the last pair of a member leaves the stages long before a
# word of the next one passes them. The mixer and filter data are cut, because
# no control signal depends on them. Induction at depth 60 covers the 31-cycle
# flush and the mixer and filter stages, so the proof is unbounded.

# The margin task is expected to fail. With members only 6 idle cycles apart
# the two stages differ on a valid pair, which shows that the assertion is
# live. At 7 idle cycles and more they never do.

# make mutant-proofs runs it in a build folder that holds the sources and the
# check.

[tasks]
prove
margin

[options]
prove: mode prove
prove: depth 60
margin: mode bmc
margin: depth 40
margin: expect fail

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -I . alb_pkg.sv alb_iq_table_pkg.sv alb_iq_pkg.sv alb_iq_mixer.sv alb_iq_fir.sv alb_iq_decim.sv alb_iq_demod.sv 62_check.sv --top check_62
margin: read_slang -D SYNTHESIS -I . alb_pkg.sv alb_iq_table_pkg.sv alb_iq_pkg.sv alb_iq_mixer.sv alb_iq_fir.sv alb_iq_decim.sv alb_iq_demod.sv 62_check.sv --top check_62 -G GAP=6
prep -top check_62
flatten
cutpoint w:dut.mix_i w:dut.mix_q w:dut.i_sum w:dut.q_sum
opt -fast

[files]
alb_assert.svh
alb_pkg.sv
alb_iq_table_pkg.sv
alb_iq_pkg.sv
alb_iq_mixer.sv
alb_iq_fir.sv
alb_iq_decim.sv
alb_iq_demod.sv
62_check.sv

# =============================================================================
# 27.sby : row 27 window refill at the table end
# =============================================================================

# The mutant writes window slot 3 from slot 2 when a crossing upwards issues
# no refill read, which happens only when idx + 2 is at or past the table end.
# The miter holds both copies and proves by k-induction that their outputs
# never differ, together with the invariants that make the induction close.
# The proof is unbounded. The cover task shows that the copies do part in
# slot 3 and fire afterwards, so the assumptions leave that case reachable.

# make mutant-proofs runs it in a build folder that holds the sources, the
# miter and the planted copy with its module renamed alb_scan_walk_mutant.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I . alb_pkg.sv alb_scan_walk.sv alb_scan_walk_mutant.sv 27_miter.sv --top miter_27
prep -top miter_27

[files]
alb_assert.svh
alb_pkg.sv
alb_scan_walk.sv
alb_scan_walk_mutant.sv
27_miter.sv

# =============================================================================
# 27.eqy : row 27 window refill at the table end
# =============================================================================

# The mutant changes window slot 3 only when no refill read is issued, that
# is when idx + 2 is at or past the table end. The stale value then stays in
# slots that stand for entries past the end, which no crossing compares, so
# the two designs differ in state but never at their outputs. The proof is
# sequential, because of that state. The walk and line-state registers are
# left unmatched so that one PDR run covers them from reset, and only the
# registers outside that loop are matched and cut. Registers without a reset
# start at zero in both copies.

# The PDR run has not finished, so this is no proof. Row 27 is waived on the
# argument above, as the waiver file says.

# Run from the repository root:
#   mkdir -p build/mutants_eqy/27
#   sed '244s/window_now\[3\], window_now/window_now[2], window_now/' rtl/scan/alb_scan_walk.sv > build/mutants_eqy/27/alb_scan_walk.sv
#   eqy -f -j 2 -d build/mutants_eqy/27/work dv/mutants/eqy/27.eqy

[gold]
read_slang -D SYNTHESIS -I rtl/include rtl/pkg/alb_pkg.sv rtl/scan/alb_scan_walk.sv --top alb_scan_walk
prep -top alb_scan_walk
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -zinit -w

[gate]
read_slang -D SYNTHESIS -I rtl/include rtl/pkg/alb_pkg.sv build/mutants_eqy/27/alb_scan_walk.sv --top alb_scan_walk
prep -top alb_scan_walk
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -zinit -w

# ports and registers outside the walk loop
[match *]
nodefault
gold-match *_i
gold-match *_o
gold-match count_q
gold-match count_prev_q
gold-match step_q
gold-match step_up_q
gold-match load_q
gold-match reverse_q
gold-match new_sweep_q
gold-match credit_q
gold-match ends_q
gold-match ends_valid_q
gold-match reload_*

# outputs drive no cut, all in one partition
[partition *]
amend *_o
merge *_o

[strategy pdr]
use sby
engine abc scorr; pdr
xprop off

[tasks]
prove_large prove large
prove_small prove small
members_large members large
members_small members small
progress_large progress large
progress_small progress small
cover_large cover large

[options]
prove: mode prove
members: mode prove
members: depth 4
progress: mode prove
progress: depth 4
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
members: smtbmc yices
progress: smtbmc yices
cover: smtbmc yices

[script]
large: read_slang -D FORMAL -f files.f --top tb_formal_scan -G BUILD=alb_pkg::BUILD_LARGE
small: read_slang -D FORMAL -f files.f --top tb_formal_scan -G BUILD=alb_pkg::BUILD_SMALL
prep -top tb_formal_scan
cutpoint w:u_dut.step w:u_dut.step_up w:u_dut.load w:u_dut.count w:u_dut.count_prev w:u_dut.reverse w:u_dut.new_sweep
prove: chformal -assert -remove c:u_props.member_* c:member_* c:u_props.progress_* c:progress_*
prove: select -assert-count 3 t:$check r:FLAVOR=assert %i c:u_props.sta_* %i
members: chformal -assert -remove c:u_props.progress_* c:progress_*
members: chformal -assert -assert2assume c:* c:u_props.member_* c:member_* %u %d
progress: chformal -assert -assert2assume c:* c:u_props.progress_* c:progress_* %u %d
progress: select -assert-count 8 t:$check r:FLAVOR=assert %i c:u_props.progress_* c:progress_* %u %i
opt_clean

[files]
files.f

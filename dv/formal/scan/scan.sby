[tasks]
prove_large prove large
prove_small prove small
cover_large cover large

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
large: read_slang -D FORMAL -f files.f --top tb_formal_scan -G BUILD=alb_pkg::BUILD_LARGE
small: read_slang -D FORMAL -f files.f --top tb_formal_scan -G BUILD=alb_pkg::BUILD_SMALL
prep -top tb_formal_scan
cutpoint w:u_dut.step w:u_dut.step_up w:u_dut.load w:u_dut.count w:u_dut.count_prev w:u_dut.reverse w:u_dut.new_sweep
opt_clean

[files]
files.f

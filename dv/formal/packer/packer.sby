[tasks]
done_large done large
done_small done small
records_large records large
records_small records small
cover_large cover large
cover_small cover small

[options]
done: mode prove
done: depth 8
records: mode bmc
records_large: depth 14
records_small: depth 18
cover: mode cover
cover: depth 20

[engines]
done: smtbmc yices
records: abc bmc3
cover: smtbmc yices

[script]
done_large: read_slang -D FORMAL -f files.f --top tb_formal_packer -G BUILD=alb_pkg::BUILD_LARGE
done_small: read_slang -D FORMAL -f files.f --top tb_formal_packer -G BUILD=alb_pkg::BUILD_SMALL
records_large: read_slang -D FORMAL -f files.f --top tb_formal_packer -G BUILD=alb_pkg::BUILD_LARGE -G MAX_SAMPLES=64
records_small: read_slang -D FORMAL -f files.f --top tb_formal_packer -G BUILD=alb_pkg::BUILD_SMALL -G MAX_SAMPLES=64
cover_large: read_slang -D FORMAL -f files.f --top tb_formal_packer -G BUILD=alb_pkg::BUILD_LARGE -G MAX_SAMPLES=64
cover_small: read_slang -D FORMAL -f files.f --top tb_formal_packer -G BUILD=alb_pkg::BUILD_SMALL -G MAX_SAMPLES=64
prep -top tb_formal_packer
cutpoint w:u_dut.u_payload_pack.beat_data_o
done: chformal -assert -remove c:* c:*done_in_line_f c:*done_latency_f %u c:*_l %u %d
done: select -assert-count 2 t:$check r:FLAVOR=assert %i c:*done_in_line_f c:*done_latency_f %u %i
opt_clean

[files]
files.f

[tasks]
prove_large prove large
prove_small prove small
cover_large cover large

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
large: read_slang -D FORMAL -f files.f --top tb_formal_commit -G BUILD=alb_pkg::BUILD_LARGE
small: read_slang -D FORMAL -f files.f --top tb_formal_commit -G BUILD=alb_pkg::BUILD_SMALL
prep -top tb_formal_commit

[files]
files.f

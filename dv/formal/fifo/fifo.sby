[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -f files.f --top tb_formal_fifo
prep -top tb_formal_fifo

[files]
files.f

[tasks]
prove_d3 prove d3
prove_d4 prove d4
cover_d4 cover d4

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 1800

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d3: read_slang -D FORMAL -G DEPTH=3 -G WIDTH=3 kd_fifo.sv kd_fv_fifo.sv --top kd_fv_fifo
d4: read_slang -D FORMAL -G DEPTH=4 -G WIDTH=3 kd_fifo.sv kd_fv_fifo.sv --top kd_fv_fifo
prep -top kd_fv_fifo

[files]
../../rtl/common/kd_fifo.sv
kd_fv_fifo.sv

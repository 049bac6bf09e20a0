[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 2
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL kd_pkg.sv kd_fv_ack.sv --top kd_fv_ack
prep -top kd_fv_ack

[files]
../../rtl/pkg/kd_pkg.sv
kd_fv_ack.sv

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 13
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D FORMAL kd_pkg.sv kd_fifo.sv kd_ll_join.sv kd_fv_ll_join.sv --top kd_fv_ll_join
prep -top kd_fv_ll_join

[files]
../../rtl/pkg/kd_pkg.sv
../../rtl/common/kd_fifo.sv
../../rtl/link_rx/kd_ll_join.sv
kd_fv_ll_join.sv

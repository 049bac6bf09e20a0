[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12
timeout 1800

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL kd_pkg.sv kd_ram_1r1w.sv kd_retry.sv kd_fv_retry.sv --top kd_fv_retry
prep -top kd_fv_retry

[files]
../../rtl/pkg/kd_pkg.sv
../../rtl/common/kd_ram_1r1w.sv
../../rtl/link_tx/kd_retry.sv
kd_fv_retry.sv

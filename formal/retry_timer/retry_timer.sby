[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
timeout 1800

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL kd_pkg.sv kd_ram_1r1w.sv kd_retry.sv kd_fv_retry_timer.sv --top kd_fv_retry_timer
prep -top kd_fv_retry_timer

[files]
../../rtl/pkg/kd_pkg.sv
../../rtl/common/kd_ram_1r1w.sv
../../rtl/link_tx/kd_retry.sv
kd_fv_retry_timer.sv

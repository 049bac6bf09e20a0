[tasks]
bmc
bmc_x8
cover
cover_x8

[options]
bmc: mode bmc
bmc: depth 13
bmc_x8: mode bmc
bmc_x8: depth 13
cover: mode cover
cover: depth 13
cover_x8: mode cover
cover_x8: depth 13
timeout 1800

[engines]
bmc: smtbmc yices
bmc_x8: abc bmc3
cover: smtbmc yices
cover_x8: smtbmc yices

[script]
bmc: read_slang -D FORMAL -G X8=0 kd_pkg.sv kd_fifo.sv kd_ll_join.sv kd_fv_ll_join.sv --top kd_fv_ll_join
cover: read_slang -D FORMAL -G X8=0 kd_pkg.sv kd_fifo.sv kd_ll_join.sv kd_fv_ll_join.sv --top kd_fv_ll_join
bmc_x8: read_slang -D FORMAL -G X8=1 kd_pkg.sv kd_fifo.sv kd_ll_join.sv kd_fv_ll_join.sv --top kd_fv_ll_join
cover_x8: read_slang -D FORMAL -G X8=1 kd_pkg.sv kd_fifo.sv kd_ll_join.sv kd_fv_ll_join.sv --top kd_fv_ll_join
prep -top kd_fv_ll_join
bmc: chformal -assert -remove kd_fv_ll_join/a_final_index
cover: chformal -cover -remove kd_fv_ll_join/c_window_*
cover_x8: chformal -cover -remove kd_fv_ll_join/c_* kd_fv_ll_join/c_window_* %d

[files]
../../rtl/pkg/kd_pkg.sv
../../rtl/common/kd_fifo.sv
../../rtl/link_rx/kd_ll_join.sv
kd_fv_ll_join.sv

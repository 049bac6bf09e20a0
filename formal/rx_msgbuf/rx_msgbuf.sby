[tasks]
control
order
cover

[options]
control: mode prove
control: depth 3
order: mode prove
order: depth 3
cover: mode cover
cover: depth 12
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -G DEPTH=4 -G PROBE_W=1 kd_pkg.sv kd_ram_1r1w.sv kd_rx_line_plan.sv kd_rx_msgbuf.sv kd_fv_rx_msgbuf.sv --top kd_fv_rx_msgbuf
prep -top kd_fv_rx_msgbuf
control: chformal -assert -remove kd_fv_rx_msgbuf/a_line_order kd_fv_rx_msgbuf/a_inv_store
order: chformal -assert -remove kd_fv_rx_msgbuf/a_line_progress
memory_map
opt -fast
order: techmap
order: opt -fast
opt_clean

[files]
../../rtl/pkg/kd_pkg.sv
../../rtl/common/kd_ram_1r1w.sv
../../rtl/link_rx/kd_rx_line_plan.sv
../../rtl/link_rx/kd_rx_msgbuf.sv
kd_fv_rx_msgbuf.sv

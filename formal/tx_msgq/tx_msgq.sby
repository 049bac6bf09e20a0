[tasks]
window
messages
order
cover

[options]
window: mode prove
window: depth 2
messages: mode prove
messages: depth 2
order: mode prove
order: depth 2
cover: mode cover
cover: depth 12
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -G DEPTH=4 -G PROBE_W=1 kd_pkg.sv kd_ltx_pkg.sv kd_ram_1r1w.sv kd_tx_msgq.sv kd_fv_tx_msgq.sv --top kd_fv_tx_msgq
prep -top kd_fv_tx_msgq
window: chformal -assert -remove kd_fv_tx_msgq/a_window_order kd_fv_tx_msgq/a_inv_probe kd_fv_tx_msgq/a_descriptors kd_fv_tx_msgq/a_inv_msgs
messages: chformal -assert -remove kd_fv_tx_msgq/a_window_order kd_fv_tx_msgq/a_inv_probe kd_fv_tx_msgq/a_window_bound kd_fv_tx_msgq/a_window_progress kd_fv_tx_msgq/a_window_eom kd_fv_tx_msgq/a_inv_end
order: chformal -assert -remove kd_fv_tx_msgq/a_descriptors kd_fv_tx_msgq/a_inv_msgs
memory_map
opt -fast
order: techmap
order: opt -fast
opt_clean

[files]
../../rtl/pkg/kd_pkg.sv
../../rtl/link_tx/kd_ltx_pkg.sv
../../rtl/common/kd_ram_1r1w.sv
../../rtl/link_tx/kd_tx_msgq.sv
kd_fv_tx_msgq.sv

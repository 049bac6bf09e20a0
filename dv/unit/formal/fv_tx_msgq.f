rtl/pkg/kd_pkg.sv
rtl/link_tx/kd_ltx_pkg.sv
rtl/common/kd_ram_1r1w.sv
rtl/link_tx/kd_tx_msgq.sv
formal/tx_msgq/kd_fv_tx_msgq.sv
dv/unit/formal/tb_fv_tx_msgq.sv

rtl/pkg/kd_pkg.sv
rtl/common/kd_ram_1r1w.sv
rtl/link_tx/kd_retry.sv
formal/retry_timer/kd_fv_retry_timer.sv
dv/unit/formal/tb_fv_retry_timer.sv

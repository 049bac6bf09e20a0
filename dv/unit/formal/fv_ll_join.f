rtl/pkg/kd_pkg.sv
rtl/common/kd_fifo.sv
rtl/link_rx/kd_ll_join.sv
formal/ll_join/kd_fv_ll_join.sv
dv/unit/formal/tb_fv_ll_join.sv

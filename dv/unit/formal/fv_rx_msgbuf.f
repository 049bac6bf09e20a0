rtl/pkg/kd_pkg.sv
rtl/common/kd_ram_1r1w.sv
rtl/link_rx/kd_rx_line_plan.sv
rtl/link_rx/kd_rx_msgbuf.sv
formal/rx_msgbuf/kd_fv_rx_msgbuf.sv
dv/unit/formal/tb_fv_rx_msgbuf.sv

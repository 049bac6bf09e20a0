rtl/pkg/kd_pkg.sv
rtl/common/kd_ram_1r1w.sv
rtl/link_rx/kd_rx_line_plan.sv
rtl/link_rx/kd_rx_msgbuf.sv
dv/unit/link_rx/tb_kd_rx_msgbuf.sv

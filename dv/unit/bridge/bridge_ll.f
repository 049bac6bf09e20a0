rtl/pkg/kd_pkg.sv
rtl/common/kd_fifo.sv
rtl/bridge/kd_ll_port.sv
dv/unit/bridge/tb_bridge_ll.sv

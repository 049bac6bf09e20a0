rtl/pkg/kd_pkg.sv
rtl/common/kd_fifo.sv
rtl/bridge/kd_stream.sv
dv/unit/bridge/tb_bridge_stream.sv

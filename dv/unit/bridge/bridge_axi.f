rtl/pkg/kd_pkg.sv
rtl/common/kd_fifo.sv
rtl/bridge/kd_axi_pkg.sv
rtl/bridge/kd_axi_pack.sv
rtl/bridge/kd_axi_unpack.sv
rtl/bridge/kd_axi_otab.sv
rtl/bridge/kd_axi_sub.sv
rtl/bridge/kd_axi_mgr.sv
rtl/bridge/kd_axi_bridge.sv
dv/unit/bridge/tb_bridge_axi.sv

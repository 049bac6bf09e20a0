rtl/bridge/kd_axi_pkg.sv
rtl/bridge/kd_axi_pack.sv
rtl/bridge/kd_axi_unpack.sv
rtl/bridge/kd_axi_otab.sv
rtl/bridge/kd_axi_sub.sv
rtl/bridge/kd_axi_mgr.sv
rtl/bridge/kd_axi_bridge.sv
rtl/bridge/kd_stream.sv
rtl/bridge/kd_ll_port.sv

rtl/pkg/kd_pkg.sv
rtl/bridge/kd_axi_pkg.sv
rtl/bridge/kd_axi_otab.sv
formal/axi_otab/kd_fv_axi_otab.sv
dv/unit/formal/tb_fv_axi_otab.sv

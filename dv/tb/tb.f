-f rtl/kd_adapter.f
+incdir+dv/tb
dv/tb/kd_tb_if.sv
dv/tb/kd_tb_pkg.sv
dv/tb/tb_top.sv

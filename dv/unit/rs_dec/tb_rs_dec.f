rtl/pkg/kd_pkg.sv
rtl/pkg/kd_gf_pkg.sv
rtl/common/kd_ram_1r1w.sv
-f rtl/rs_dec/rs_dec.f
dv/unit/rs_dec/tb_rs_dec.sv

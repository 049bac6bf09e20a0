rtl/pkg/kd_pkg.sv
rtl/pkg/kd_gf_pkg.sv

rtl/pkg/kd_pkg.sv
rtl/common/kd_fifo.sv
dv/unit/common/tb_kd_fifo.sv

rtl/pkg/kd_pkg.sv
rtl/common/kd_fifo.sv
formal/fifo/kd_fv_fifo.sv
dv/unit/formal/tb_fv_fifo.sv

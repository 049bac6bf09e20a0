rtl/pkg/kd_pkg.sv
formal/ack/kd_fv_ack.sv
dv/unit/formal/tb_fv_ack.sv

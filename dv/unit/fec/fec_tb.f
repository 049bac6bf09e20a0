-f rtl/pkg/pkg.f
rtl/common/kd_fifo.sv
-f rtl/fec/fec.f
dv/unit/fec/tb_kd_tx_fec.sv
dv/unit/fec/tb_kd_crc_rx.sv
dv/unit/fec/tb_kd_crc_fix.sv

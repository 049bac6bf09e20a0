rtl/fec/kd_fec_pkg.sv
rtl/fec/kd_crc_fix_table_pkg.sv
rtl/fec/kd_crc32_beat.sv
rtl/fec/kd_rs_enc.sv
rtl/fec/kd_tx_fec.sv
rtl/fec/kd_crc_rx.sv
rtl/fec/kd_crc_fix.sv

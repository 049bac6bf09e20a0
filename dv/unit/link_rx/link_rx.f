+incdir+dv/unit/link_rx
rtl/pkg/kd_pkg.sv
rtl/pkg/kd_gf_pkg.sv
rtl/common/kd_fifo.sv
rtl/common/kd_ram_1r1w.sv
rtl/fec/kd_fec_pkg.sv
rtl/fec/kd_crc_fix_table_pkg.sv
rtl/fec/kd_crc32_beat.sv
rtl/fec/kd_crc_rx.sv
rtl/fec/kd_crc_fix.sv
rtl/link_rx/kd_ll_join.sv
rtl/link_rx/kd_rx_order.sv
rtl/link_rx/kd_rx_line_plan.sv
rtl/link_rx/kd_rx_unpack.sv
rtl/link_rx/kd_rx_msgbuf.sv
rtl/link_rx/kd_link_rx.sv
dv/unit/link_rx/kd_link_rx_tb_pkg.sv
dv/unit/link_rx/tb_kd_link_rx.sv

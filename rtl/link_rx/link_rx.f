rtl/link_rx/kd_ll_join.sv
rtl/link_rx/kd_rx_order.sv
rtl/link_rx/kd_rx_line_plan.sv
rtl/link_rx/kd_rx_unpack.sv
rtl/link_rx/kd_rx_msgbuf.sv
rtl/link_rx/kd_link_rx.sv

rtl/lane/kd_lane_pkg.sv
rtl/lane/kd_lane_tx.sv
rtl/lane/kd_deskew.sv
rtl/lane/kd_lane_rx.sv
rtl/lane/kd_lane_err.sv
rtl/lane/kd_lane.sv

rtl/train/kd_sideband.sv
rtl/train/kd_lane_assign.sv
rtl/train/kd_train_lanes.sv
rtl/train/kd_train_repair.sv
rtl/train/kd_train_switch.sv
rtl/train/kd_train.sv

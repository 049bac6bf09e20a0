-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/lane/lane.f
-f rtl/train/train.f
dv/unit/train/tb_lane_train.sv

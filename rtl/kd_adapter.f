-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/lane/lane.f
-f rtl/train/train.f
-f rtl/regs/regs.f
-f rtl/fec/fec.f
-f rtl/rs_dec/rs_dec.f
-f rtl/link_tx/link_tx.f
-f rtl/link_rx/link_rx.f
-f rtl/bridge/bridge.f
rtl/kd_adapter.sv

-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/link_tx/link_tx.f
dv/unit/link_tx/tb_link_tx_packer.sv
dv/unit/link_tx/tb_link_tx_retry.sv

rtl/link_tx/kd_ltx_pkg.sv
rtl/link_tx/kd_tx_msgq.sv
rtl/link_tx/kd_credit_report.sv
rtl/link_tx/kd_pack_offer.sv
rtl/link_tx/kd_pack_beat.sv
rtl/link_tx/kd_pack_plan.sv
rtl/link_tx/kd_pack_slot.sv
rtl/link_tx/kd_pack_assembly.sv
rtl/link_tx/kd_flit_packer.sv
rtl/link_tx/kd_retry.sv
rtl/link_tx/kd_link_tx.sv

-f rtl/pkg/pkg.f
-f rtl/lane/lane.f
-f rtl/regs/regs.f
dv/unit/regs/tb_regs.sv

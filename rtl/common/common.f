rtl/common/kd_fifo.sv
rtl/common/kd_ram_1r1w.sv
rtl/common/kd_ram_1p.sv

[tasks]
prove_rd prove rd
prove_wr prove wr
cover_wr cover wr

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 1800

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
rd: read_slang -D FORMAL -G NEED_WDONE=0 kd_pkg.sv kd_axi_pkg.sv kd_axi_otab.sv kd_fv_axi_otab.sv --top kd_fv_axi_otab
wr: read_slang -D FORMAL -G NEED_WDONE=1 -G LEN_W=1 kd_pkg.sv kd_axi_pkg.sv kd_axi_otab.sv kd_fv_axi_otab.sv --top kd_fv_axi_otab
prep -top kd_fv_axi_otab

[files]
../../rtl/pkg/kd_pkg.sv
../../rtl/bridge/kd_axi_pkg.sv
../../rtl/bridge/kd_axi_otab.sv
kd_fv_axi_otab.sv

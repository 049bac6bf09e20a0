[tasks]
equal
function

[options]
equal: mode prove
equal: depth 2
function: mode bmc
function: depth 2
timeout 1200

[engines]
smtbmc bitwuzla

[script]
equal: read_slang -D FORMAL -D SYNTHESIS kd_pkg.sv kd_gf_pkg.sv kd_rs_pkg.sv kd_rs_bm_stage.sv kd_rs_bm_stage_mutant.sv kd_fv_rs_bm_21.sv --top kd_fv_rs_bm_21
function: read_slang -D FORMAL -D FUNCTION -D SYNTHESIS kd_pkg.sv kd_gf_pkg.sv kd_rs_pkg.sv kd_rs_bm_stage.sv kd_rs_bm_stage_mutant.sv kd_fv_rs_bm_21.sv --top kd_fv_rs_bm_21
prep -top kd_fv_rs_bm_21

[files]
../../../rtl/pkg/kd_pkg.sv
../../../rtl/pkg/kd_gf_pkg.sv
../../../rtl/rs_dec/kd_rs_pkg.sv
../../../rtl/rs_dec/kd_rs_bm_stage.sv
../../../rtl/rs_dec/kd_rs_bm_stage_mutant.sv
kd_fv_rs_bm_21.sv

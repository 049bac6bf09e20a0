rtl/rs_dec/kd_rs_pkg.sv
rtl/rs_dec/kd_rs_syndrome.sv
rtl/rs_dec/kd_rs_fast.sv
rtl/rs_dec/kd_rs_bm_stage.sv
rtl/rs_dec/kd_rs_bm.sv
rtl/rs_dec/kd_rs_chien.sv
rtl/rs_dec/kd_rs_forney.sv
rtl/rs_dec/kd_rs_flitbuf.sv
rtl/rs_dec/kd_rs_dec.sv

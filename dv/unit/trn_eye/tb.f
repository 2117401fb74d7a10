+incdir+dv/unit/trn_eye
rtl/fly_pkg.sv
rtl/fly_trn_pkg.sv
rtl/fly_trn_eye_if.sv
rtl/fly_trn_res_if.sv
rtl/fly_trn_code_if.sv
rtl/fly_trn_stat_if.sv
rtl/fly_trn_eye_bit.sv
rtl/fly_trn_eye_wr.sv
rtl/fly_trn_eye.sv
rtl/fly_trn_eye_chk.sv
formal/sva/fly_trn_eye_ref.sv
formal/sva/fly_trn_eye_sva.sv
dv/unit/trn_eye/tb_trn_eye.sv

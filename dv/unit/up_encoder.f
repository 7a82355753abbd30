+incdir+dv/unit
rtl/kk_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_tmr_counter.sv
rtl/kk_frame_timer.sv
rtl/kk_up_scrambler.sv
rtl/kk_up_rs_enc.sv
rtl/kk_up_encoder.sv
formal/up_encoder/kk_rs_check_pkg.sv
formal/up_encoder/kk_up_rs_enc_sva.sv
dv/unit/tb_up_encoder.sv

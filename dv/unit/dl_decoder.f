+incdir+dv/unit
rtl/kk_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_tmr_counter.sv
rtl/kk_dl_decoder.sv
dv/unit/tb_dl_ref_pkg.sv
dv/unit/tb_dl_decoder.sv

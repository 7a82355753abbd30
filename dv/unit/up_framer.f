+incdir+dv/unit
rtl/kk_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_tmr_counter.sv
rtl/kk_up_code.sv
rtl/kk_up_records.sv
rtl/kk_up_framer.sv
dv/unit/tb_up_framer.sv

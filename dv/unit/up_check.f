+incdir+dv/unit
rtl/kk_pkg.sv
rtl/kk_secded_pkg.sv
rtl/kk_gf_inverse_pkg.sv
rtl/kk_gf_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_tmr_counter.sv
rtl/kk_tmr_fsm.sv
rtl/kk_up_rs_syndrome.sv
rtl/kk_up_ribm.sv
rtl/kk_up_chien.sv
rtl/kk_up_rs_dec.sv
rtl/kk_up_find.sv
rtl/kk_up_pcheck.sv
rtl/kk_up_chk_counters.sv
rtl/kk_up_check.sv
dv/unit/tb_up_check.sv

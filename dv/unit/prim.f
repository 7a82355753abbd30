rtl/kk_pkg.sv
rtl/kk_secded_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_tmr_counter.sv
rtl/kk_tmr_fsm.sv
rtl/kk_secded_enc.sv
rtl/kk_secded_dec.sv
rtl/kk_sram_1p.sv
rtl/kk_reset_sync.sv
rtl/kk_reset_tmr.sv
dv/unit/tb_prim.sv

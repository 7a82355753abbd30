+define+KK_SRAM_MACRO
rtl/kk_pkg.sv
rtl/kk_secded_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_sram_1p.sv
syn/fakeram7_2048x39.sv
dv/unit/tb_sram_rows.sv

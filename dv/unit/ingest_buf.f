rtl/kk_pkg.sv
rtl/kk_secded_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_tmr_counter.sv
rtl/kk_tmr_fsm.sv
rtl/kk_secded_enc.sv
rtl/kk_secded_dec.sv
rtl/kk_sram_1p.sv
rtl/kk_ch_suppress.sv
rtl/kk_ch_ingest.sv
rtl/kk_buf_mgr.sv
dv/unit/tb_ingest_buf_pkg.sv
dv/unit/tb_ingest_buf_env.sv
dv/unit/tb_ingest_buf.sv

rtl/kk_pkg.sv
rtl/kk_secded_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_secded_enc.sv
rtl/kk_secded_dec.sv
rtl/kk_rd_sched.sv
rtl/kk_rd_scan.sv
rtl/kk_rd_ring.sv
rtl/kk_rd_head.sv
rtl/kk_rd_stage.sv
rtl/kk_readout.sv
dv/unit/tb_readout.sv

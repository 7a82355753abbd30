+incdir+dv/unit
rtl/kk_pkg.sv
rtl/kk_secded_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_tmr_counter.sv
rtl/kk_tmr_fsm.sv
rtl/kk_secded_enc.sv
rtl/kk_secded_dec.sv
rtl/kk_fc_timing.sv
rtl/kk_prio_queue.sv
rtl/kk_sc_agent.sv
rtl/kk_regfile_bcast.sv
rtl/kk_regfile_channels.sv
rtl/kk_regfile.sv
rtl/kk_seu_monitor.sv
dv/unit/tb_control.sv

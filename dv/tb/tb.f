tb_pkg.sv
tb_fe_source.sv
tb_dl_source.sv
tb_loop_source.sv
tb_clk_source.sv
tb_up_sink.sv
tb_fc_monitor.sv
tb_lock_monitor.sv
tb_bcnt_check.sv
tb_cfg_check.sv
tb_fe_receiver.sv
tb_upsets.sv
../../formal/fe_bcast/kk_fe_bcast_sva.sv
tb_top.sv

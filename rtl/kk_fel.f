rtl/kk_pkg.sv
rtl/kk_secded_pkg.sv
rtl/kk_gf_inverse_pkg.sv
rtl/kk_gf_pkg.sv
rtl/kk_tmr_copy.sv
rtl/kk_tmr_reg.sv
rtl/kk_tmr_counter.sv
rtl/kk_tmr_fsm.sv
rtl/kk_secded_enc.sv
rtl/kk_secded_dec.sv
rtl/kk_sram_1p.sv
rtl/kk_reset_sync.sv
rtl/kk_reset_tmr.sv
rtl/kk_frame_timer.sv
rtl/kk_ch_suppress.sv
rtl/kk_ch_ingest.sv
rtl/kk_buf_mgr.sv
rtl/kk_rd_scan.sv
rtl/kk_rd_sched.sv
rtl/kk_rd_ring.sv
rtl/kk_rd_head.sv
rtl/kk_rd_stage.sv
rtl/kk_readout.sv
rtl/kk_up_code.sv
rtl/kk_up_records.sv
rtl/kk_up_framer.sv
rtl/kk_up_scrambler.sv
rtl/kk_up_rs_enc.sv
rtl/kk_up_encoder.sv
rtl/kk_dl_align_core.sv
rtl/kk_dl_aligner.sv
rtl/kk_dl_decoder.sv
rtl/kk_fc_timing.sv
rtl/kk_prio_queue.sv
rtl/kk_sc_agent.sv
rtl/kk_regfile_bcast.sv
rtl/kk_regfile_channels.sv
rtl/kk_regfile.sv
rtl/kk_seu_monitor.sv
rtl/kk_up_rs_syndrome.sv
rtl/kk_up_ribm.sv
rtl/kk_up_chien.sv
rtl/kk_up_rs_dec.sv
rtl/kk_up_find.sv
rtl/kk_up_pcheck.sv
rtl/kk_up_chk_counters.sv
rtl/kk_up_check.sv
rtl/kk_sync_tmr.sv
rtl/kk_clk_mon_hist.sv
rtl/kk_clk_mon.sv
rtl/kk_fe_bcast.sv
rtl/kk_fel_top.sv

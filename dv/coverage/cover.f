dv/coverage/cover_bcast.sv
dv/coverage/cover_check.sv
dv/coverage/cover_clk_mon.sv
dv/coverage/cover_fc.sv
dv/coverage/cover_ingest.sv
dv/coverage/cover_prio_queue.sv
dv/coverage/cover_records.sv
dv/coverage/cover_sc_agent.sv
dv/coverage/cover_sched.sv
dv/coverage/cover_top.sv

module kk_fel_top
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic   [CFG.channels-1:0]      fe_valid_i,
    input  logic   [CFG.channels-1:0][7:0] fe_data_i,
    output logic   [KK_UP_WORD_W-1:0]      up_data_o,
    output logic                           up_frame_o,
    input  logic   [             7:0]      dl_data_i,
    output kk_fc_t                         fc_o,
    output logic   [            11:0]      bcnt_o,
    output logic   [KK_DL_USER_W-1:0]      dl_user_o,
    output logic                           dl_user_valid_o,
    output logic                           dl_locked_o,
    output logic                           seu_alarm_o,
    input  logic   [KK_UP_WORD_W-1:0]      up_loop_i,
    input  logic                           clk_mon_i,
    output logic   [CFG.channels-1:0]      fe_cfg_o
);

  localparam int unsigned Channels = CFG.channels;

  // reset tree
  kk_rst_t rst_n;
  logic    rst_vote_n;
  logic    reset_mismatch;

  kk_reset_tmr u_reset (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_no     (rst_n),
      .rst_vote_no(rst_vote_n)
  );

  assign reset_mismatch = (rst_n[0] != rst_n[1]) || (rst_n[1] != rst_n[2]);

  // frame timing
  logic frame_en;
  logic timer_mismatch;

  kk_frame_timer #(
      .CFG(CFG)
  ) u_timer (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .frame_en_o(frame_en),
      .mismatch_o(timer_mismatch)
  );

  // register file views
  kk_reg2hw_t                       reg2hw;
  kk_ch_reg2hw_t     [Channels-1:0] ch_reg2hw;
  kk_hw2reg_t                       hw2reg;
  kk_ch_hw2reg_t     [Channels-1:0] ch_hw2reg;
  kk_ch_hw2reg_t     [Channels-1:0] sched_ch_hw2reg;
  kk_chk_reg2hw_t                   chk_reg2hw;
  kk_chk_hw2reg_t                   chk_hw2reg;
  kk_clkmon_reg2hw_t                clkmon_reg2hw;
  kk_clkmon_hw2reg_t                clkmon_hw2reg;
  kk_bcast_reg2hw_t                 bcast_reg2hw;
  kk_bcast_hw2reg_t                 bcast_hw2reg;

  // channel ingest
  kk_ingest_status_t [Channels-1:0] ingest_status;
  kk_ingest_ctrl_t   [Channels-1:0] ingest_ctrl;
  logic              [Channels-1:0] wr_valid;
  kk_bank_wr_req_t   [Channels-1:0] wr_req;
  logic              [Channels-1:0] wr_ready;
  kk_open_word_t     [Channels-1:0] open_word;
  kk_byp_rsp_t       [Channels-1:0] byp_rsp;
  kk_suppress_t      [Channels-1:0] suppress;
  logic              [Channels-1:0] bad_packet;
  logic              [Channels-1:0] dropped;
  logic              [Channels-1:0] suppressed;
  logic              [Channels-1:0] ingest_mismatch;
  kk_rd_req_t                       rd_req;
  kk_rd_rsp_t                       rd_rsp;

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    assign suppress[c] = '{enable: ch_reg2hw[c].suppress, keep: reg2hw.suppress_keep};

    kk_ch_ingest #(
        .CFG    (CFG),
        .CHANNEL(c)
    ) u_ingest (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .rst_vote_ni (rst_vote_n),
        .frame_en_i  (frame_en),
        .fe_valid_i  (fe_valid_i[c]),
        .fe_data_i   (fe_data_i[c]),
        .ctrl_i      (ingest_ctrl[c]),
        .suppress_i  (suppress[c]),
        .status_o    (ingest_status[c]),
        .wr_valid_o  (wr_valid[c]),
        .wr_req_o    (wr_req[c]),
        .wr_ready_i  (wr_ready[c]),
        .open_o      (open_word[c]),
        .rd_req_i    (rd_req),
        .byp_o       (byp_rsp[c]),
        .bad_packet_o(bad_packet[c]),
        .drop_o      (dropped[c]),
        .suppressed_o(suppressed[c]),
        .mismatch_o  (ingest_mismatch[c])
    );

    always_comb begin
      ch_hw2reg[c] = sched_ch_hw2reg[c];
      ch_hw2reg[c].bad_packet_event = bad_packet[c];
      ch_hw2reg[c].drop_event = dropped[c];
      ch_hw2reg[c].suppress_event = suppressed[c];
    end
  end

  // buffer banks
  logic sram_sbe;
  logic sram_ded;
  logic buffer_mismatch;

  kk_buf_mgr #(
      .CFG(CFG)
  ) u_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .rst_vote_ni(rst_vote_n),
      .wr_valid_i (wr_valid),
      .wr_req_i   (wr_req),
      .wr_ready_o (wr_ready),
      .open_i     (open_word),
      .rd_req_i   (rd_req),
      .byp_i      (byp_rsp),
      .rd_rsp_o   (rd_rsp),
      .sbe_o      (sram_sbe),
      .ded_o      (sram_ded),
      .mismatch_o (buffer_mismatch)
  );

  // readout scheduler and staging
  logic         core_reset;
  logic         watchdog;
  kk_rec_head_t rec_head;
  kk_rec_pull_t rec_pull;
  kk_chm_t      channel_marker;
  logic         channel_marker_pop;
  logic         core_clear;
  kk_ch_t       active_channel;
  logic         active_valid;
  logic         prio_reset_pending;
  logic         sched_mismatch;
  logic         stage_mismatch;

  assign core_reset = reg2hw.core_reset || watchdog;

  kk_readout #(
      .CFG(CFG)
  ) u_readout (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .rst_vote_ni         (rst_vote_n),
      .frame_en_i          (frame_en),
      .ingest_i            (ingest_status),
      .ingest_o            (ingest_ctrl),
      .ch_reg_i            (ch_reg2hw),
      .ch_hw2reg_o         (sched_ch_hw2reg),
      .core_reset_i        (core_reset),
      .prio_reset_i        (reg2hw.prio_reset),
      .rd_req_o            (rd_req),
      .rd_rsp_i            (rd_rsp),
      .rec_head_o          (rec_head),
      .rec_pull_i          (rec_pull),
      .chm_o               (channel_marker),
      .chm_pop_i           (channel_marker_pop),
      .core_clear_o        (core_clear),
      .active_channel_o    (active_channel),
      .active_valid_o      (active_valid),
      .prio_reset_pending_o(prio_reset_pending),
      .mismatch_sched_o    (sched_mismatch),
      .mismatch_stage_o    (stage_mismatch)
  );

  // uplink code schedule
  kk_code_state_t code_state;
  kk_up_mode_e    up_mode;
  logic           announce_valid;
  kk_up_code_e    announce_code;
  kk_frame_num_t  announce_switch;
  logic           code_mismatch;

  kk_up_code #(
      .CFG(CFG)
  ) u_code (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .frame_en_i       (frame_en),
      .requested_i      (reg2hw.up_code),
      .mode_shadow_i    (reg2hw.up_mode),
      .state_o          (code_state),
      .mode_o           (up_mode),
      .announce_valid_o (announce_valid),
      .announce_code_o  (announce_code),
      .announce_switch_o(announce_switch),
      .mismatch_o       (code_mismatch)
  );

  // uplink frame builder and encoder
  logic                                       prio_valid;
  logic         [$clog2(KK_PRIO_DEPTH+1)-1:0] prio_count;
  kk_prio_msg_t                               prio_msg;
  logic                                       prio_pop;
  logic         [                       47:0] loop_data;
  kk_payload_t                                payload;
  logic                                       payload_valid;
  kk_up_code_e                                payload_code;
  logic                                       sc_lost;
  kk_saved_t                                  saved;
  logic                                       boundary;
  logic                                       framer_mismatch;
  logic                                       encoder_mismatch;

  kk_up_framer #(
      .CFG(CFG)
  ) u_framer (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .frame_en_i       (frame_en),
      .up_mode_i        (up_mode),
      .core_clear_i     (core_clear),
      .rec_head_i       (rec_head),
      .rec_pull_o       (rec_pull),
      .chm_i            (channel_marker),
      .chm_pop_o        (channel_marker_pop),
      .prio_valid_i     (prio_valid),
      .prio_count_i     (prio_count),
      .prio_msg_i       (prio_msg),
      .prio_pop_o       (prio_pop),
      .loop_data_i      (loop_data),
      .code_state_i     (code_state),
      .announce_valid_i (announce_valid),
      .announce_code_i  (announce_code),
      .announce_switch_i(announce_switch),
      .payload_o        (payload),
      .payload_valid_o  (payload_valid),
      .payload_code_o   (payload_code),
      .saved_o          (saved),
      .boundary_o       (boundary),
      .mismatch_o       (framer_mismatch)
  );

  kk_up_encoder #(
      .CFG(CFG)
  ) u_encoder (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .frame_en_i     (frame_en),
      .payload_i      (payload),
      .payload_valid_i(payload_valid),
      .payload_code_i (payload_code),
      .up_data_o      (up_data_o),
      .up_frame_o     (up_frame_o),
      .mismatch_o     (encoder_mismatch)
  );

  // uplink check unit
  logic check_mismatch;

  kk_up_check u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .rst_vote_ni    (rst_vote_n),
      .frame_en_i     (frame_en),
      .reg_i          (chk_reg2hw),
      .reg_o          (chk_hw2reg),
      .up_data_i      (up_data_o),
      .up_frame_i     (up_frame_o),
      .payload_i      (payload),
      .payload_valid_i(payload_valid),
      .payload_code_i (payload_code),
      .up_loop_i      (up_loop_i),
      .mismatch_o     (check_mismatch)
  );

  // downlink aligner and decoder
  kk_dl_frame_t                       dl_frame;
  logic                               verdict_valid;
  logic                               verdict_bad;
  logic                               dl_locked;
  logic          [KK_DL_OFFSET_W-1:0] dl_offset;
  logic          [               2:0] resync;
  kk_dl_fields_t                      fields;
  logic                               prbs_error;
  logic                               aligner_mismatch;
  logic                               decoder_mismatch;

  kk_dl_aligner #(
      .CFG(CFG)
  ) u_aligner (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .dl_data_i      (dl_data_i),
      .verdict_valid_i(verdict_valid),
      .verdict_bad_i  (verdict_bad),
      .frame_o        (dl_frame),
      .locked_o       (dl_locked),
      .offset_o       (dl_offset),
      .resync_o       (resync),
      .mismatch_o     (aligner_mismatch)
  );

  kk_dl_decoder #(
      .CFG(CFG)
  ) u_decoder (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .frame_i        (dl_frame),
      .locked_i       (dl_locked),
      .verdict_valid_o(verdict_valid),
      .verdict_bad_o  (verdict_bad),
      .fields_o       (fields),
      .prbs_check_i   (reg2hw.prbs_check),
      .prbs_error_o   (prbs_error),
      .loop_data_o    (loop_data),
      .mismatch_o     (decoder_mismatch)
  );

  // fast commands and bunch counter
  logic       fc_mismatch;
  logic [3:0] bcnt_step;

  kk_fc_timing #(
      .CFG(CFG)
  ) u_fc (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .fields_i       (fields),
      .fc_o           (fc_o),
      .bcnt_o         (bcnt_o),
      .bcnt_step_o    (bcnt_step),
      .dl_user_o      (dl_user_o),
      .dl_user_valid_o(dl_user_valid_o),
      .dl_locked_o    (dl_locked_o),
      .mismatch_o     (fc_mismatch)
  );

  // clock-phase monitor
  logic clock_alarm;
  logic clkmon_mismatch;

  kk_clk_mon u_clk_mon (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .frame_en_i   (frame_en),
      .clk_mon_i    (clk_mon_i),
      .dl_locked_i  (dl_locked),
      .dl_offset_i  (dl_offset),
      .reg2hw_i     (clkmon_reg2hw),
      .hw2reg_o     (clkmon_hw2reg),
      .clock_alarm_o(clock_alarm),
      .mismatch_o   (clkmon_mismatch)
  );

  // configuration broadcast
  logic bcast_mismatch;

  kk_fe_bcast #(
      .CFG(CFG)
  ) u_bcast (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .frame_en_i  (frame_en),
      .reg2hw_i    (bcast_reg2hw),
      .hw2reg_o    (bcast_hw2reg),
      .bcnt_i      (bcnt_o),
      .bcnt_step_i (bcnt_step),
      .core_clear_i(core_clear),
      .fe_cfg_o    (fe_cfg_o),
      .mismatch_o  (bcast_mismatch)
  );

  // slow control and registers
  kk_reg_req_t reg_req;
  kk_reg_rsp_t reg_rsp;
  logic        sc_crc_error;
  logic        sc_abort;
  logic        sc_duplicate;
  logic        sc_mismatch;
  logic        regfile_mismatch;

  kk_sc_agent #(
      .CFG  (CFG),
      .REQ_T(kk_reg_req_t),
      .RSP_T(kk_reg_rsp_t)
  ) u_sc (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .rst_vote_ni      (rst_vote_n),
      .frame_en_i       (frame_en),
      .fields_i         (fields),
      .reg_req_o        (reg_req),
      .reg_rsp_i        (reg_rsp),
      .prio_valid_o     (prio_valid),
      .prio_count_o     (prio_count),
      .prio_msg_o       (prio_msg),
      .prio_pop_i       (prio_pop),
      .status_interval_i(reg2hw.status_interval),
      .dl_locked_i      (dl_locked_o),
      .seu_alarm_i      (seu_alarm_o),
      .clock_alarm_i    (clock_alarm),
      .code_state_i     (code_state),
      .crc_error_o      (sc_crc_error),
      .abort_o          (sc_abort),
      .duplicate_o      (sc_duplicate),
      .lost_o           (sc_lost),
      .mismatch_o       (sc_mismatch)
  );

  kk_regfile #(
      .CFG  (CFG),
      .REQ_T(kk_reg_req_t),
      .RSP_T(kk_reg_rsp_t)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .frame_en_i     (frame_en),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp),
      .reg2hw_o       (reg2hw),
      .ch_reg2hw_o    (ch_reg2hw),
      .chk_reg2hw_o   (chk_reg2hw),
      .clkmon_reg2hw_o(clkmon_reg2hw),
      .bcast_reg2hw_o (bcast_reg2hw),
      .hw2reg_i       (hw2reg),
      .ch_hw2reg_i    (ch_hw2reg),
      .chk_hw2reg_i   (chk_hw2reg),
      .clkmon_hw2reg_i(clkmon_hw2reg),
      .bcast_hw2reg_i (bcast_hw2reg),
      .mismatch_o     (regfile_mismatch)
  );

  // upset monitor
  logic [KK_NUM_UNITS-1:0] unit_mismatch;
  logic [KK_NUM_UNITS-1:0] seu_event;
  logic                    monitor_mismatch;
  logic                    reset_window;

  always_comb begin
    unit_mismatch = '0;
    unit_mismatch[KK_UNIT_INGEST] = |ingest_mismatch;
    unit_mismatch[KK_UNIT_BUFFER] = buffer_mismatch;
    unit_mismatch[KK_UNIT_SCHED] = sched_mismatch;
    unit_mismatch[KK_UNIT_STAGE] = stage_mismatch;
    unit_mismatch[KK_UNIT_FRAMER] = framer_mismatch || timer_mismatch || code_mismatch;
    unit_mismatch[KK_UNIT_ENCODER] = encoder_mismatch;
    unit_mismatch[KK_UNIT_ALIGNER] = aligner_mismatch;
    unit_mismatch[KK_UNIT_DECODER] = decoder_mismatch;
    unit_mismatch[KK_UNIT_FC] = fc_mismatch;
    unit_mismatch[KK_UNIT_SC] = sc_mismatch;
    unit_mismatch[KK_UNIT_REGFILE] = regfile_mismatch;
    unit_mismatch[KK_UNIT_MONITOR] = monitor_mismatch;
    unit_mismatch[KK_UNIT_CHECK] = check_mismatch;
    unit_mismatch[KK_UNIT_CLKMON] = clkmon_mismatch;
    unit_mismatch[KK_UNIT_BCAST] = bcast_mismatch;
  end

  kk_seu_monitor #(
      .CFG(CFG)
  ) u_monitor (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .frame_en_i      (frame_en),
      .mismatch_i      (unit_mismatch),
      .boundary_i      (boundary),
      .record_mode_i   (up_mode != KK_MODE_PRBS && up_mode != KK_MODE_LOOPBACK),
      .alarm_clear_i   (reg2hw.alarm_clear),
      .reset_mismatch_i(reset_mismatch),
      .seu_event_o     (seu_event),
      .watchdog_o      (watchdog),
      .seu_alarm_o     (seu_alarm_o),
      .reset_window_o  (reset_window),
      .mismatch_o      (monitor_mismatch)
  );

  // status and counter events
  always_comb begin
    hw2reg = '0;
    hw2reg.counter_event[KK_CNT_DL_CORRECTED] = fields.valid && fields.corrected;
    hw2reg.counter_event[KK_CNT_DL_UNCORRECTABLE] = fields.valid && !fields.good;
    hw2reg.counter_event[KK_CNT_SC_CRC] = sc_crc_error;
    hw2reg.counter_event[KK_CNT_SC_ABORT] = sc_abort;
    hw2reg.counter_event[KK_CNT_SC_DUPLICATE] = sc_duplicate;
    hw2reg.counter_event[KK_CNT_SC_LOST] = sc_lost;
    hw2reg.counter_event[KK_CNT_SRAM_SBE] = sram_sbe;
    hw2reg.counter_event[KK_CNT_SRAM_DED] = sram_ded;
    hw2reg.counter_event[KK_CNT_DL_PRBS] = prbs_error;
    hw2reg.counter_event[KK_CNT_WATCHDOG] = watchdog;
    hw2reg.counter_event[KK_CNT_RESYNC0] = resync[0] && !reset_window;
    hw2reg.counter_event[KK_CNT_RESYNC1] = resync[1] && !reset_window;
    hw2reg.counter_event[KK_CNT_RESYNC2] = resync[2] && !reset_window;
    hw2reg.seu_event = seu_event;
    hw2reg.active_channel = active_channel;
    hw2reg.active_valid = active_valid;
    hw2reg.saved_channel = saved.channel;
    hw2reg.saved_valid = saved.valid;
    hw2reg.prio_reset_pending = prio_reset_pending;
    hw2reg.dl_locked = dl_locked;
    hw2reg.dl_offset = dl_offset;
    hw2reg.seu_alarm = seu_alarm_o;
    hw2reg.code_state = code_state;
  end

`ifndef SYNTHESIS
  // the uplink never stalls
  property p_frame_period;
    @(posedge clk_i) disable iff (!rst_ni) up_frame_o |=> !up_frame_o [* 8] ##1 up_frame_o;
  endproperty
  a_frame_period :
  assert property (p_frame_period);

  // fast commands only while locked
  a_fc_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fc_o != '0 |-> dl_locked_o || $past(
      dl_locked_o
  ));
`endif

endmodule

module kk_readout
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT
) (
    input  logic                                 clk_i,
    input  kk_rst_t                              rst_ni,
    input  logic                                 rst_vote_ni,
    input  logic                                 frame_en_i,
    input  kk_ingest_status_t [CFG.channels-1:0] ingest_i,
    output kk_ingest_ctrl_t   [CFG.channels-1:0] ingest_o,
    input  kk_ch_reg2hw_t     [CFG.channels-1:0] ch_reg_i,
    output kk_ch_hw2reg_t     [CFG.channels-1:0] ch_hw2reg_o,
    input  logic                                 core_reset_i,
    input  logic                                 prio_reset_i,
    output kk_rd_req_t                           rd_req_o,
    input  kk_rd_rsp_t                           rd_rsp_i,
    output kk_rec_head_t                         rec_head_o,
    input  kk_rec_pull_t                         rec_pull_i,
    output kk_chm_t                              chm_o,
    input  logic                                 chm_pop_i,
    output logic                                 core_clear_o,
    output kk_ch_t                               active_channel_o,
    output logic                                 active_valid_o,
    output logic                                 prio_reset_pending_o,
    output logic                                 mismatch_sched_o,
    output logic                                 mismatch_stage_o
);

  logic                        room;
  logic     [CFG.channels-1:0] staging;
  logic     [CFG.channels-1:0] holding;
  logic                        done_valid;
  kk_ch_t                      done_channel;
  kk_bptr_t                    done_read_ptr;
  logic     [             7:0] done_pkt_left;
  logic     [             2:0] done_since_flag;
  logic                        grant_valid;
  kk_ch_t                      grant_channel;
  kk_bptr_t                    grant_start;
  kk_bptr_t                    grant_commit;
  logic     [             7:0] grant_burst;
  logic     [             7:0] grant_pkt_left;
  logic     [             2:0] grant_since_flag;
  logic     [CFG.channels-1:0] channel_clear;

  for (genvar c = 0; c < CFG.channels; c++) begin : g_clear
    assign channel_clear[c] = ingest_o[c].clear;
  end

  kk_rd_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .frame_en_i          (frame_en_i),
      .ingest_i            (ingest_i),
      .ingest_o            (ingest_o),
      .ch_reg_i            (ch_reg_i),
      .ch_hw2reg_o         (ch_hw2reg_o),
      .core_reset_i        (core_reset_i),
      .prio_reset_i        (prio_reset_i),
      .room_i              (room),
      .staging_i           (staging),
      .holding_i           (holding),
      .done_valid_i        (done_valid),
      .done_channel_i      (done_channel),
      .done_read_ptr_i     (done_read_ptr),
      .done_pkt_left_i     (done_pkt_left),
      .done_since_flag_i   (done_since_flag),
      .grant_valid_o       (grant_valid),
      .grant_channel_o     (grant_channel),
      .grant_start_o       (grant_start),
      .grant_commit_o      (grant_commit),
      .grant_burst_o       (grant_burst),
      .grant_pkt_left_o    (grant_pkt_left),
      .grant_since_flag_o  (grant_since_flag),
      .core_clear_o        (core_clear_o),
      .chm_o               (chm_o),
      .chm_pop_i           (chm_pop_i),
      .active_channel_o    (active_channel_o),
      .active_valid_o      (active_valid_o),
      .prio_reset_pending_o(prio_reset_pending_o),
      .mismatch_o          (mismatch_sched_o)
  );

  kk_rd_stage #(
      .CFG(CFG)
  ) u_stage (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rst_vote_ni       (rst_vote_ni),
      .frame_en_i        (frame_en_i),
      .core_clear_i      (core_clear_o),
      .grant_valid_i     (grant_valid),
      .grant_channel_i   (grant_channel),
      .grant_start_i     (grant_start),
      .grant_commit_i    (grant_commit),
      .grant_burst_i     (grant_burst),
      .grant_pkt_left_i  (grant_pkt_left),
      .grant_since_flag_i(grant_since_flag),
      .channel_clear_i   (channel_clear),
      .room_o            (room),
      .staging_o         (staging),
      .holding_o         (holding),
      .done_valid_o      (done_valid),
      .done_channel_o    (done_channel),
      .done_read_ptr_o   (done_read_ptr),
      .done_pkt_left_o   (done_pkt_left),
      .done_since_flag_o (done_since_flag),
      .rd_req_o          (rd_req_o),
      .rd_rsp_i          (rd_rsp_i),
      .rec_head_o        (rec_head_o),
      .rec_pull_i        (rec_pull_i),
      .mismatch_o        (mismatch_stage_o)
  );

endmodule

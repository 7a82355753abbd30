module cover_top
  import kk_pkg::*;
#(
    parameter int unsigned Channels = 1
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 rst_vote_ni,
    input logic              [    Channels-1:0] fe_valid_i,
    input kk_ingest_status_t [    Channels-1:0] ingest_i,
    input kk_ingest_ctrl_t   [    Channels-1:0] ingest_ctrl_i,
    input kk_ch_hw2reg_t     [    Channels-1:0] channel_i,
    input logic                                 core_clear_i,
    input logic                                 prio_pending_i,
    input logic                                 staged_i,
    input logic              [KK_NUM_UNITS-1:0] unit_mismatch_i
);

  logic                traffic;
  logic [Channels-1:0] holds_data;
  logic [Channels-1:0] channel_pending;
  logic [Channels-1:0] channel_cleared_q;
  logic                core_cleared_q;
  logic                traffic_q;
  logic                chip_armed_q;

  initial begin
    traffic_q = 1'b0;
    chip_armed_q = 1'b0;
  end

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      holds_data[c] = ingest_i[c].commit_ptr != ingest_ctrl_i[c].read_ptr;
      channel_pending[c] = channel_i[c].reset_pending;
    end
  end

  assign traffic = |fe_valid_i && (staged_i || |holds_data);

  // chip reset entered under traffic, armed until the first cycle after its release
  always @(posedge clk_i) begin
    traffic_q <= rst_ni && rst_vote_ni && traffic;
    if (!rst_ni && traffic_q) begin
      chip_armed_q <= 1'b1;
    end else if (rst_ni && rst_vote_ni) begin
      chip_armed_q <= 1'b0;
    end
  end

  // the core reset clears every channel, so a channel clear alone excludes it
  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      channel_cleared_q <= '0;
      core_cleared_q <= 1'b0;
    end else begin
      for (int c = 0; c < Channels; c++) begin
        channel_cleared_q[c] <= ingest_ctrl_i[c].clear && !core_clear_i && holds_data[c] &&
            !prio_pending_i;
      end
      core_cleared_q <= core_clear_i && traffic && !prio_pending_i && channel_pending == '0;
    end
  end

  // chip reset under traffic, and a front-end byte in cycle 0 after it
  c_chip_reset_first_access :
  cover property (@(posedge clk_i) chip_armed_q && $rose(rst_vote_ni) && |fe_valid_i);

  // uplink core reset under traffic, and a byte in cycle T + 1
  c_core_reset_first_access :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) core_cleared_q && |fe_valid_i);

  // one channel cleared while holding data, and a byte of it in cycle T' + 1
  c_channel_reset_first_access :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) |(channel_cleared_q & fe_valid_i));

  // two voted groups of different units disagree in one cycle
  c_two_group_upsets :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) $countones(unit_mismatch_i) >= 2);

endmodule

bind kk_fel_top cover_top #(
    .Channels(Channels)
) u_cover_top (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rst_vote_ni    (rst_vote_n),
    .fe_valid_i     (fe_valid_i),
    .ingest_i       (ingest_status),
    .ingest_ctrl_i  (ingest_ctrl),
    .channel_i      (sched_ch_hw2reg),
    .core_clear_i   (core_clear),
    .prio_pending_i (prio_reset_pending),
    .staged_i       (rec_head.valid),
    .unit_mismatch_i(unit_mismatch)
);

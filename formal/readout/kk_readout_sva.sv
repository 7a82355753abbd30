module kk_readout_sva
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT,
    // enables with room that an eligible channel sees up to its grant
    parameter int unsigned SERVICE_BOUND = CFG.channels
) (
    input logic                                 clk_i,
    input kk_rst_t                              rst_ni,
    input logic                                 frame_en_i,
    input kk_ingest_status_t [CFG.channels-1:0] ingest_i,
    input kk_ingest_ctrl_t   [CFG.channels-1:0] ingest_o,
    input kk_ch_reg2hw_t     [CFG.channels-1:0] ch_reg_i,
    input kk_ch_hw2reg_t     [CFG.channels-1:0] ch_hw2reg_o,
    input logic                                 core_reset_i,
    input logic                                 prio_reset_i,
    input kk_rd_req_t                           rd_req_o,
    input kk_rd_rsp_t                           rd_rsp_i,
    input kk_rec_head_t                         rec_head_o,
    input kk_rec_pull_t                         rec_pull_i,
    input logic                                 core_clear_o,
    input kk_ch_t                               active_channel_o,
    input logic                                 active_valid_o,
    input logic                                 prio_reset_pending_o,
    input logic                                 room,
    input logic                                 grant_valid,
    input kk_ch_t                               grant_channel,
    input kk_bptr_t                             grant_start,
    input kk_bptr_t                             grant_commit,
    input logic              [             7:0] grant_burst,
    input logic              [             7:0] grant_length,
    input logic                                 done_valid,
    input kk_ch_t                               done_channel,
    input kk_bptr_t                             done_read_ptr,
    input kk_chm_t                              chm_o,
    input logic                                 chm_pop_i
);

  localparam int unsigned N = CFG.channels;
  localparam int unsigned Region = CFG.region_bytes;

  typedef logic [N-1:0] mask_t;

  logic rst_vote_n;

  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  // reads of each channel, answered three cycles later
  logic   [KK_RD_LATENCY-1:0] read_valid;
  kk_ch_t [KK_RD_LATENCY-1:0] read_channel;

  always_ff @(posedge clk_i or negedge rst_vote_n) begin
    if (!rst_vote_n) begin
      read_valid   <= '0;
      read_channel <= '0;
    end else begin
      read_valid   <= {read_valid[KK_RD_LATENCY-2:0], rd_req_o.valid};
      read_channel <= {read_channel[KK_RD_LATENCY-2:0], rd_req_o.channel};
    end
  end

  // reference: read pointer, the burst in staging and its age in enables
  kk_bptr_t [N-1:0]      read_ref;
  kk_bptr_t [N-1:0]      last_end;
  kk_bptr_t [N-1:0]      commit_seen;
  mask_t                 busy;
  mask_t                 cut;
  kk_bptr_t [N-1:0]      burst_start;
  kk_bptr_t [N-1:0]      burst_commit;
  logic     [N-1:0][7:0] burst_length;
  logic     [N-1:0][2:0] burst_age;
  kk_bptr_t [N-1:0]      burst_end;
  mask_t                 grant_here;
  mask_t                 done_here;
  mask_t                 eligible;
  logic     [N-1:0][3:0] waiting;
  logic                  disturbed;

  always_comb begin
    for (int c = 0; c < N; c++) begin
      grant_here[c] = grant_valid && 32'(grant_channel) == c;
      done_here[c] = done_valid && 32'(done_channel) == c;
      burst_end[c] = cut[c] ? burst_commit[c] : burst_start[c] + kk_bptr_t'(burst_length[c]);
      eligible[c] = ch_reg_i[c].enable && (!busy[c] || done_here[c]) &&
          ingest_i[c].commit_ptr != (done_here[c] ? burst_end[c] : read_ref[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_vote_n) begin
    if (!rst_vote_n) begin
      read_ref <= '0;
      last_end <= '0;
      commit_seen <= '0;
      busy <= '0;
      cut <= '0;
      burst_start <= '0;
      burst_commit <= '0;
      burst_length <= '0;
      burst_age <= '0;
    end else begin
      for (int c = 0; c < N; c++) begin
        if (frame_en_i) begin
          commit_seen[c] <= ingest_o[c].clear ? '0 : ingest_i[c].commit_ptr;
          if (busy[c]) begin
            burst_age[c] <= burst_age[c] + 3'd1;
          end
        end
        if (read_valid[KK_RD_LATENCY-1] && rd_rsp_i.ded && 32'(read_channel[KK_RD_LATENCY-1]) == c) begin
          cut[c] <= 1'b1;
        end
        if (done_here[c]) begin
          read_ref[c] <= burst_end[c];
          last_end[c] <= burst_end[c];
          busy[c] <= 1'b0;
        end
        if (grant_here[c]) begin
          busy[c] <= 1'b1;
          cut[c] <= 1'b0;
          burst_age[c] <= '0;
          burst_start[c] <= grant_start;
          burst_commit[c] <= grant_commit;
          burst_length[c] <= grant_length;
        end
        if (ingest_o[c].clear) begin
          read_ref[c] <= '0;
          last_end[c] <= '0;
          busy[c] <= 1'b0;
        end
      end
    end
  end

  // priority and core resets as they act at an enable, before its grant decision
  logic  prio_written;
  logic  core_written;
  logic  prio_waiting;
  logic  prio_ends;
  logic  prio_holds;
  logic  core_ends;
  mask_t reset_written;
  mask_t reset_waiting;
  mask_t staging;
  mask_t eligible_now;
  mask_t kept;

  assign prio_ends = frame_en_i && (prio_written || prio_waiting) && (busy & ~done_here) == '0;
  assign prio_holds = (prio_written || prio_waiting) && !prio_ends;
  assign core_ends = frame_en_i && core_written;

  // a reset written in the cycle of an enable waits for the next one
  always_ff @(posedge clk_i or negedge rst_vote_n) begin
    if (!rst_vote_n) begin
      prio_written <= 1'b0;
      core_written <= 1'b0;
      prio_waiting <= 1'b0;
    end else if (frame_en_i) begin
      prio_written <= prio_reset_i;
      core_written <= core_reset_i;
      prio_waiting <= (prio_written || prio_waiting) && !prio_ends && !core_ends;
    end else begin
      prio_written <= prio_written || prio_reset_i;
      core_written <= core_written || core_reset_i;
    end
  end

  // channel reset pending from the enable after its write until the channel is cleared
  always_ff @(posedge clk_i or negedge rst_vote_n) begin
    if (!rst_vote_n) begin
      reset_written <= '0;
      reset_waiting <= '0;
    end else begin
      for (int c = 0; c < N; c++) begin
        if (frame_en_i) begin
          reset_written[c] <= ch_reg_i[c].reset;
          reset_waiting[c] <= (reset_written[c] || reset_waiting[c]) && !ingest_o[c].clear;
        end else begin
          reset_written[c] <= reset_written[c] || ch_reg_i[c].reset;
        end
      end
    end
  end

  // Transfers that go on past the resets and step 1 of the grant rule at this enable. These
  // terms are kept in procedural code, because Verilator samples a net assigned inside the
  // channel loop wrongly here.
  always_comb begin
    for (int c = 0; c < N; c++) begin
      staging[c] = busy[c] && !done_here[c];
      eligible_now[c] = ch_reg_i[c].enable &&
          ingest_i[c].commit_ptr != (done_here[c] ? burst_end[c] : read_ref[c]) && !staging[c] &&
          !reset_written[c] && !reset_waiting[c] && !prio_holds && !core_written;
      kept[c] = ch_hw2reg_o[c].in_transfer && !prio_ends && !core_ends &&
          (staging[c] || eligible_now[c]);
    end
  end

  // configuration of the enable's grant, and the bursts left in each channel's transfer
  mask_t              kept_at_enable;
  logic  [N-1:0][7:0] burst_granted;
  logic  [N-1:0][7:0] count_granted;
  logic  [N-1:0][7:0] bursts_left;
  logic  [N-1:0][7:0] left_before;
  mask_t              fill;

  // a grant that leaves another channel's transfer active is a fill burst
  always_comb begin
    for (int c = 0; c < N; c++) begin
      fill[c] = active_valid_o && 32'(active_channel_o) != c;
      left_before[c] = kept_at_enable[c] ? bursts_left[c] : count_granted[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_vote_n) begin
    if (!rst_vote_n) begin
      kept_at_enable <= '0;
      burst_granted <= '0;
      count_granted <= '0;
      bursts_left <= '0;
    end else begin
      for (int c = 0; c < N; c++) begin
        if (frame_en_i) begin
          kept_at_enable[c] <= kept[c];
          burst_granted[c]  <= kept[c] ? ch_hw2reg_o[c].burst_active : ch_reg_i[c].burst_shadow;
          count_granted[c]  <= kept[c] ? ch_hw2reg_o[c].count_active : ch_reg_i[c].count_shadow;
        end
        if (grant_here[c] && !fill[c]) begin
          bursts_left[c] <= left_before[c] - 8'd1;
        end
      end
    end
  end

  // Service is counted for single-burst transfers only, because a longer transfer can hold the
  // grants for its whole count. Every reset or disable restarts the count.
  always_comb begin
    disturbed = core_reset_i || prio_reset_i || prio_reset_pending_o || core_clear_o;
    for (int c = 0; c < N; c++) begin
      disturbed |= !ch_reg_i[c].enable || ch_reg_i[c].reset || ch_hw2reg_o[c].reset_pending ||
          ch_hw2reg_o[c].count_active != 8'd1 || ch_reg_i[c].count_shadow != 8'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_vote_n) begin
    if (!rst_vote_n) begin
      waiting <= '0;
    end else begin
      for (int c = 0; c < N; c++) begin
        if (grant_here[c] || disturbed) begin
          waiting[c] <= '0;
        end else if (frame_en_i && room && eligible[c] && waiting[c] != '1) begin
          waiting[c] <= waiting[c] + 4'd1;
        end
      end
    end
  end

  for (genvar c = 0; c < N; c++) begin : g_channel
    kk_bptr_t available;
    logic [7:0] expected_length;

    assign available = grant_commit - read_ref[c];
    assign expected_length = (available < kk_bptr_t'(ch_hw2reg_o[c].burst_active)) ?
        available[7:0] : ch_hw2reg_o[c].burst_active;

    // no byte lost or read twice
    a_read_pointer :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n) ingest_o[c].read_ptr == read_ref[c]);

    a_grant_start :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        grant_here[c] |-> grant_start == read_ref[c]);

    a_grant_commit :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        grant_here[c] |-> grant_commit == commit_seen[c]);

    a_grant_bytes :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        grant_here[c] |-> available != '0 && available <= kk_bptr_t'(Region));

    a_grant_length :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        grant_here[c] |-> grant_length == expected_length);

    a_done_pointer :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        done_here[c] |-> done_read_ptr == burst_end[c]);

    // exact resume address
    a_grant_resume :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        grant_here[c] |-> grant_start == last_end[c]);

    // one burst staging per channel, ready at the fifth enable
    a_staged_once :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n) grant_here[c] |-> !busy[c]);

    a_done_staged :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        done_here[c] |-> busy[c] && burst_age[c] == 3'd4);

    a_clear_idle :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        ingest_o[c].clear && !core_clear_o |-> !busy[c]);

    // Configuration swaps at enables at which the channel is not in a transfer once the
    // enable's core reset, a completing priority reset and step 1 have acted, and only there.
    a_config_load :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        frame_en_i && !kept[c] |=>
        ch_hw2reg_o[c].burst_active == $past(
        ch_reg_i[c].burst_shadow
    ) && ch_hw2reg_o[c].count_active == $past(
        ch_reg_i[c].count_shadow
    ));

    a_config_held :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        !(frame_en_i && !kept[c]) |=>
        $stable(
        ch_hw2reg_o[c].burst_active
    ) && $stable(
        ch_hw2reg_o[c].count_active
    ));

    a_grant_burst :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        grant_here[c] |-> grant_burst == ch_hw2reg_o[c].burst_active);

    a_grant_config :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        grant_here[c] |-> grant_burst == burst_granted[c]);

    a_grant_transfer :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        grant_here[c] && !fill[c] |-> 32'(active_channel_o) == c && left_before[c] != '0 &&
        active_valid_o == (left_before[c] != 8'd1));

    // bounded service
    a_service :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n) 32'(waiting[c]) <= SERVICE_BOUND);
  end

  // one grant per frame enable
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      grant_valid |=> !grant_valid until frame_en_i);

  // records leave in grant order, and a cut record is followed by a marker that counts the
  // bytes up to the commit pointer seen at its grant
  typedef struct packed {
    kk_ch_t     channel;
    kk_bptr_t   start;
    kk_bptr_t   commit;
    logic [7:0] length;
    logic       cut;
  } held_t;

  held_t           [KK_STAGE_BURSTS-1:0]      held;
  kk_queue_index_t                            held_head;
  kk_queue_index_t                            held_tail;
  logic            [       KK_QUEUE_W:0]      held_count;
  kk_queue_index_t [              N-1:0]      held_entry;
  logic                                       marker_due;
  logic            [                7:0]      data_sent;
  logic            [                8:0]      taken;
  held_t                                      oldest;
  logic                                       oldest_cut;
  logic                                       damaged;
  logic                                       pulled;
  logic                                       pulled_last;
  logic                                       pop;
  kk_bptr_t                                   dropped;
  logic            [                3:0][7:0] marker_bytes;
  logic            [                3:0]      marker_ok;

  assign oldest = held[held_head];
  assign oldest_cut = oldest.cut ||
      (done_valid && held_entry[done_channel] == held_head && cut[done_channel]);
  assign pulled = rec_head_o.valid && (rec_pull_i.take != '0 || rec_pull_i.done);
  assign pulled_last = pulled && rec_pull_i.done;
  // the record being sent, marked by a double-bit ring word
  assign damaged = u_stage.u_head.window_q.damaged || u_stage.u_head.damage_q;
  assign pop = pulled_last && !(rec_head_o.kind == KK_REC_DATA && (oldest_cut || damaged));
  assign dropped = oldest.commit - oldest.start - kk_bptr_t'(data_sent);
  assign marker_bytes = {
    damaged ? KK_MARK_RING_DED : KK_MARK_DED,
    oldest_cut ? dropped[15:8] : 8'h00,
    oldest_cut ? dropped[7:0] : 8'h00,
    8'h00
  };

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      marker_ok[i] = i >= 32'(rec_pull_i.take) ||
          rec_head_o.bytes[31-8*i-:8] == marker_bytes[3-(32'(taken)+i)%4];
    end
  end

  always_ff @(posedge clk_i or negedge rst_vote_n) begin
    if (!rst_vote_n) begin
      held <= '0;
      held_head <= '0;
      held_tail <= '0;
      held_count <= '0;
      held_entry <= '0;
      marker_due <= 1'b0;
      data_sent <= '0;
      taken <= '0;
    end else if (core_clear_o) begin
      held_head <= '0;
      held_tail <= '0;
      held_count <= '0;
      marker_due <= 1'b0;
      data_sent <= '0;
      taken <= '0;
    end else begin
      if (grant_valid) begin
        held[held_tail] <= '{
            channel: grant_channel,
            start: grant_start,
            commit: grant_commit,
            length: grant_length,
            cut: 1'b0
        };
        held_entry[grant_channel] <= held_tail;
        held_tail <= held_tail + kk_queue_index_t'(1);
      end
      if (done_valid) begin
        held[held_entry[done_channel]].cut <= cut[done_channel];
      end
      if (pulled_last) begin
        taken <= '0;
        marker_due <= !pop;
        data_sent <= pop ? '0 : rec_head_o.length;
        if (pop) begin
          held_head <= held_head + kk_queue_index_t'(1);
        end
      end else if (pulled) begin
        taken <= taken + 9'(rec_pull_i.take);
      end
      held_count <= held_count + (KK_QUEUE_W + 1)'(grant_valid) - (KK_QUEUE_W + 1)'(pop);
    end
  end

  a_record_held :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n || core_clear_o)
      rec_head_o.valid |-> held_count != '0 && rec_head_o.channel == oldest.channel);

  a_record_length :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n || core_clear_o)
      rec_head_o.valid && rec_head_o.kind == KK_REC_DATA |-> !marker_due && (oldest_cut ?
      rec_head_o.length != '0 && rec_head_o.length < oldest.length :
      rec_head_o.length == oldest.length));

  a_marker_cut :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n || core_clear_o)
      rec_head_o.valid && rec_head_o.kind == KK_REC_MARKER |->
      (oldest_cut || damaged) && rec_head_o.length == 8'(KK_MARK_BYTES) && marker_ok == '1);

  // channel-reset markers: the bytes held at each clear, added to a marker still pending
  mask_t            marker_pending;
  kk_bptr_t [N-1:0] marker_count;
  mask_t            marker_popped;
  mask_t            marker_lowest;

  always_comb begin
    for (int c = 0; c < N; c++) begin
      marker_popped[c] = chm_pop_i && 32'(chm_o.channel) == c;
    end
    marker_lowest = marker_pending & (~marker_pending + mask_t'(1));
  end

  always_ff @(posedge clk_i or negedge rst_vote_n) begin
    if (!rst_vote_n) begin
      marker_pending <= '0;
      marker_count   <= '0;
    end else begin
      for (int c = 0; c < N; c++) begin
        if (core_clear_o) begin
          marker_pending[c] <= 1'b0;
        end else if (ingest_o[c].clear) begin
          marker_pending[c] <= 1'b1;
          marker_count[c] <= (marker_pending[c] && !marker_popped[c] ? marker_count[c] : '0) +
              ingest_i[c].held_ptr - read_ref[c];
        end else if (marker_popped[c]) begin
          marker_pending[c] <= 1'b0;
        end
      end
    end
  end

  a_marker_pending :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) chm_o.valid == (marker_pending != '0));

  a_marker_count :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      chm_o.valid |-> (mask_t'(1) << chm_o.channel) == marker_lowest &&
      chm_o.dropped == marker_count[chm_o.channel]);

endmodule

bind kk_readout kk_readout_sva #(
    .CFG(CFG)
) u_readout_sva (
    .*,
    .grant_length(u_stage.grant_length)
);

module kk_readout_fv
  import kk_pkg::*;
#(
    parameter int unsigned CHANNELS = 3,
    parameter int unsigned REGION = 64,
    // largest burst written to the shadow register, in bytes
    parameter int unsigned MAX_BURST = 128,
    // 0 free traffic with every reset, 1 enabled channels and no reset for the service bound,
    // 2 address-coded data and no reset for the records
    parameter int unsigned SCENARIO = 0,
    // longest transfer in the service setting, in bursts
    parameter int unsigned TRANSFER = 1,
    // enables with room that an eligible channel sees up to its grant
    parameter int unsigned SERVICE_BOUND = (CHANNELS - 1) * TRANSFER + 1,
    // 1 leaves the ring's error flags free, 0 assumes that no ring word is upset
    parameter bit RING_ERRORS = 1,
    // 1 adds the cover of a damaged record, which needs a record to leave
    parameter bit DAMAGE_COVER = 0
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic     [CHANNELS-1:0][7:0] advance_i,
    input logic     [CHANNELS-1:0]      enable_i,
    input logic     [CHANNELS-1:0]      channel_reset_i,
    input logic     [CHANNELS-1:0]      overflow_clear_i,
    input logic     [CHANNELS-1:0][7:0] burst_i,
    input logic     [CHANNELS-1:0][7:0] count_i,
    input logic                         core_reset_i,
    input logic                         prio_reset_i,
    input logic                         ded_i,
    input logic                         sbe_i,
    input kk_word_t                     data_i,
    input logic     [         2:0]      take_i,
    input logic                         done_i,
    input logic                         marker_pop_i
);

  localparam kk_cfg_t CFG = '{
      channels: CHANNELS,
      region_bytes: REGION,
      lock_count: 8,
      unlock_threshold: 8,
      unlock_window: 64,
      orbit_length: 3564,
      max_burst: MAX_BURST
  };

  localparam int unsigned FrameCycles = KK_FRAME_CYCLES;
  localparam int unsigned ScenarioService = 1;
  localparam int unsigned ScenarioRecords = 2;

  typedef logic [CHANNELS-1:0] mask_t;

  logic                             started = 1'b0;
  logic                             check;
  logic              [         3:0] phase;
  logic                             frame_en;

  kk_ingest_status_t [CHANNELS-1:0] ingest_status;
  kk_ingest_ctrl_t   [CHANNELS-1:0] ingest_ctrl;
  kk_ch_reg2hw_t     [CHANNELS-1:0] ch_reg;
  kk_ch_hw2reg_t     [CHANNELS-1:0] ch_hw2reg;
  kk_rd_req_t                       rd_req;
  kk_rd_rsp_t                       rd_rsp;
  kk_rec_head_t                     rec_head;
  kk_rec_pull_t                     rec_pull;
  kk_chm_t                          chm;
  logic                             core_clear;
  kk_ch_t                           active_channel;
  logic                             active_valid;
  logic                             prio_pending;
  logic                             mismatch_sched;
  logic                             mismatch_stage;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  assign check = started && rst_ni;

  // Frame enable every ninth cycle from cycle 0, high through reset. In the records setting the
  // first enable comes a cycle later, when a commit can already be seen, to reach the records
  // eight cycles sooner.
  localparam logic [3:0] PhaseStart = (SCENARIO == ScenarioRecords) ? 4'(FrameCycles - 1) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase <= PhaseStart;
    end else begin
      phase <= (phase == 4'(FrameCycles - 1)) ? '0 : phase + 4'd1;
    end
  end

  assign frame_en = phase == '0;

  // Ingest: commit pointers advance freely within the region and return to zero on a clear.
  // The pointer for a channel reset leads the one the scheduler sees by this cycle's advance.
  kk_bptr_t [CHANNELS-1:0] commit;
  kk_bptr_t [CHANNELS-1:0] commit_seen;
  kk_bptr_t [CHANNELS-1:0] commit_next;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      commit_next[c] = commit[c] + kk_bptr_t'(advance_i[c]);
      assume (commit_next[c] - ingest_ctrl[c].read_ptr <= kk_bptr_t'(REGION));
      ingest_status[c].commit_ptr = commit[c];
      ingest_status[c].held_ptr = commit_next[c];
      ingest_status[c].request = frame_en && commit[c] != commit_seen[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit <= '0;
      commit_seen <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        commit[c] <= ingest_ctrl[c].clear ? '0 : commit_next[c];
        if (frame_en) begin
          commit_seen[c] <= ingest_ctrl[c].clear ? '0 : commit[c];
        end
      end
    end
  end

  // register file: clamped shadow values and write-one pulses
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      ch_reg[c].enable = enable_i[c];
      ch_reg[c].reset = channel_reset_i[c];
      ch_reg[c].overflow_clear = overflow_clear_i[c];
      ch_reg[c].burst_shadow = burst_i[c];
      ch_reg[c].count_shadow = count_i[c];
      assume (burst_i[c] != '0 && burst_i[c] <= 8'(MAX_BURST));
      assume (count_i[c] != '0);
      if (SCENARIO == ScenarioService) begin
        assume (enable_i[c] && !channel_reset_i[c] && count_i[c] <= 8'(TRANSFER));
      end
      if (SCENARIO == ScenarioRecords) begin
        assume (!channel_reset_i[c]);
      end
    end
    if (SCENARIO != 0) begin
      assume (!core_reset_i && !prio_reset_i);
    end
  end

  // buffer manager: every read answered three cycles later
  logic [KK_RD_LATENCY-1:0] read_valid;
  kk_ch_t [KK_RD_LATENCY-1:0] read_channel;
  kk_waddr_t [KK_RD_LATENCY-1:0] read_addr;
  kk_word_t read_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid   <= '0;
      read_channel <= '0;
      read_addr    <= '0;
    end else begin
      read_valid   <= {read_valid[KK_RD_LATENCY-2:0], rd_req.valid};
      read_channel <= {read_channel[KK_RD_LATENCY-2:0], rd_req.channel};
      read_addr    <= {read_addr[KK_RD_LATENCY-2:0], rd_req.addr};
    end
  end

  assign rd_rsp = '{
          valid: read_valid[KK_RD_LATENCY-1],
          sbe: sbe_i && read_valid[KK_RD_LATENCY-1],
          ded: ded_i && read_valid[KK_RD_LATENCY-1],
          data: read_data
      };

  // In the records setting every byte holds its channel and region offset, so a byte that
  // leaves from the wrong place is seen.
  function automatic logic [7:0] coded(kk_ch_t channel, kk_bptr_t position);
    return 8'(32'(channel) * REGION + 32'(position) % REGION);
  endfunction

  always_comb begin
    read_data = data_i;
    if (SCENARIO == ScenarioRecords) begin
      for (int j = 0; j < KK_WORD_BYTES; j++) begin
        read_data[KK_WORD_W-1-8*j-:8] = coded(
          read_channel[KK_RD_LATENCY-1],
          kk_bptr_t'(32'(read_addr[KK_RD_LATENCY-1]) * KK_WORD_BYTES + j)
        );
      end
    end
  end

  // kk_rd_ring is a stand-in with free outputs here, so the solver carries neither the ring
  // words nor their check bits. In the records setting each read returns the data half of the
  // word last written at its index, which the shadow below holds as the channel and region word
  // of that write, because the written data is a function of those.
  localparam int unsigned ChannelW = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int unsigned RegionWordW = $clog2(REGION / KK_WORD_BYTES);

  typedef struct packed {
    logic                   written;
    logic [ChannelW-1:0]    channel;
    logic [RegionWordW-1:0] word;
  } ring_entry_t;

  function automatic kk_word_t expand(ring_entry_t entry);
    kk_word_t word;
    word = '0;
    if (entry.written) begin
      for (int j = 0; j < KK_WORD_BYTES; j++) begin
        word[KK_WORD_W-1-8*j-:8] =
            coded(kk_ch_t'(entry.channel), kk_bptr_t'(32'(entry.word) * KK_WORD_BYTES + j));
      end
    end
    return word;
  endfunction

  // a double-bit word always has a nonzero syndrome
  always_comb begin
    assume ((u_dut.u_stage.u_ring.read_double_o & ~u_dut.u_stage.u_ring.read_error_o) == '0);
  end

  if (!RING_ERRORS) begin : g_ring_clean
    // Every ring word is written through the encoder and none is upset here, so every read has
    // a zero syndrome. Ring errors are covered in the other settings.
    always_comb begin
      assume (u_dut.u_stage.u_ring.read_error_o == '0);
    end
  end

  if (SCENARIO == ScenarioRecords) begin : g_ring_read
    ring_entry_t [KK_RING_WORDS-1:0] shadow;
    ring_entry_t                     response;

    assign response = '{
            written: 1'b1,
            channel: ChannelW'(read_channel[KK_RD_LATENCY-1]),
            word: RegionWordW'(read_addr[KK_RD_LATENCY-1])
        };

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow <= '0;
      end else if (u_dut.u_stage.u_ring.write_i) begin
        shadow[u_dut.u_stage.u_ring.write_index_i] <= response;
      end
    end

    always_comb begin
      if (check && u_dut.u_stage.u_ring.write_i) begin
        a_ring_write_coded : assert (u_dut.u_stage.u_ring.write_data_i == expand(response));
      end
    end

    for (genvar r = 0; r < 3; r++) begin : g_port
      always_comb begin
        assume (u_dut.u_stage.u_ring.read_data_o[r] ==
                expand(shadow[u_dut.u_stage.u_ring.read_index_i[r]]));
      end
    end
  end

  // frame builder: takes up to four bytes a cycle and marks the last
  logic [7:0] taken;

  always_comb begin
    rec_pull.take = take_i;
    rec_pull.done = done_i;
    if (!rec_head.valid) begin
      assume (take_i == '0 && !done_i);
    end else if (done_i) begin
      assume (taken + 8'(take_i) == rec_head.length && take_i <= 3'd4);
    end else begin
      assume (taken + 8'(take_i) < rec_head.length && take_i <= 3'd4);
    end
    if (!chm.valid) begin
      assume (!marker_pop_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken <= '0;
    end else if (core_clear || (rec_head.valid && done_i)) begin
      taken <= '0;
    end else if (rec_head.valid) begin
      taken <= taken + 8'(take_i);
    end
  end

  kk_readout #(
      .CFG(CFG)
  ) u_dut (
      .clk_i               (clk_i),
      .rst_ni              ({3{rst_ni}}),
      .rst_vote_ni         (rst_ni),
      .frame_en_i          (frame_en),
      .ingest_i            (ingest_status),
      .ingest_o            (ingest_ctrl),
      .ch_reg_i            (ch_reg),
      .ch_hw2reg_o         (ch_hw2reg),
      .core_reset_i        (core_reset_i),
      .prio_reset_i        (prio_reset_i),
      .rd_req_o            (rd_req),
      .rd_rsp_i            (rd_rsp),
      .rec_head_o          (rec_head),
      .rec_pull_i          (rec_pull),
      .chm_o               (chm),
      .chm_pop_i           (marker_pop_i),
      .core_clear_o        (core_clear),
      .active_channel_o    (active_channel),
      .active_valid_o      (active_valid),
      .prio_reset_pending_o(prio_pending),
      .mismatch_sched_o    (mismatch_sched),
      .mismatch_stage_o    (mismatch_stage)
  );

  // grants and completions inside the readout
  logic           grant;
  kk_ch_t         grant_channel;
  kk_bptr_t       grant_start;
  kk_bptr_t       grant_commit;
  logic     [7:0] grant_burst;
  logic     [7:0] grant_length;
  logic           done;
  kk_ch_t         done_channel;
  kk_bptr_t       done_read_ptr;

  assign grant = u_dut.grant_valid;
  assign grant_channel = u_dut.grant_channel;
  assign grant_start = u_dut.grant_start;
  assign grant_commit = u_dut.grant_commit;
  assign grant_burst = u_dut.grant_burst;
  assign grant_length = u_dut.u_stage.grant_length;
  assign done = u_dut.done_valid;
  assign done_channel = u_dut.done_channel;
  assign done_read_ptr = u_dut.done_read_ptr;

  // reference: read pointer, the burst in staging and its age in enables, per channel
  kk_bptr_t [CHANNELS-1:0]      read_ref;
  kk_bptr_t [CHANNELS-1:0]      last_end;
  mask_t                        busy;
  mask_t                        cut;
  kk_bptr_t [CHANNELS-1:0]      burst_start;
  kk_bptr_t [CHANNELS-1:0]      burst_commit;
  logic     [CHANNELS-1:0][7:0] burst_length;
  logic     [CHANNELS-1:0][2:0] burst_age;
  logic     [         1:0]      grants_in_frame;
  kk_bptr_t [CHANNELS-1:0]      burst_end;
  kk_bptr_t [CHANNELS-1:0]      available;
  logic     [CHANNELS-1:0][7:0] expected_length;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      burst_end[c] = cut[c] ? burst_commit[c] : burst_start[c] + kk_bptr_t'(burst_length[c]);
      available[c] = grant_commit - read_ref[c];
      expected_length[c] = (available[c] < kk_bptr_t'(ch_hw2reg[c].burst_active)) ?
          available[c][7:0] : ch_hw2reg[c].burst_active;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ref <= '0;
      last_end <= '0;
      busy <= '0;
      cut <= '0;
      burst_start <= '0;
      burst_commit <= '0;
      burst_length <= '0;
      burst_age <= '0;
      grants_in_frame <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (frame_en && busy[c]) begin
          burst_age[c] <= burst_age[c] + 3'd1;
        end
        if (read_valid[KK_RD_LATENCY-1] && ded_i && 32'(read_channel[KK_RD_LATENCY-1]) == c) begin
          cut[c] <= 1'b1;
        end
        if (done && 32'(done_channel) == c) begin
          read_ref[c] <= burst_end[c];
          last_end[c] <= burst_end[c];
          busy[c] <= 1'b0;
        end
        if (grant && 32'(grant_channel) == c) begin
          busy[c] <= 1'b1;
          cut[c] <= 1'b0;
          burst_age[c] <= '0;
          burst_start[c] <= grant_start;
          burst_commit[c] <= grant_commit;
          burst_length[c] <= grant_length;
        end
        if (ingest_ctrl[c].clear) begin
          read_ref[c] <= '0;
          last_end[c] <= '0;
          busy[c] <= 1'b0;
        end
      end
      if (frame_en) begin
        grants_in_frame <= 2'(grant);
      end else if (grant && grants_in_frame != '1) begin
        grants_in_frame <= grants_in_frame + 2'd1;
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
  mask_t completing;

  assign completing = done ? mask_t'(1) << done_channel : '0;
  assign prio_ends  = frame_en && (prio_written || prio_waiting) && (busy & ~completing) == '0;
  assign prio_holds = (prio_written || prio_waiting) && !prio_ends;
  assign core_ends  = frame_en && core_written;

  // a reset written in the cycle of an enable waits for the next one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_written <= 1'b0;
      core_written <= 1'b0;
      prio_waiting <= 1'b0;
    end else if (frame_en) begin
      prio_written <= prio_reset_i;
      core_written <= core_reset_i;
      prio_waiting <= (prio_written || prio_waiting) && !prio_ends && !core_ends;
    end else begin
      prio_written <= prio_written || prio_reset_i;
      core_written <= core_written || core_reset_i;
    end
  end

  // byte accounting
  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    logic grant_here;
    logic done_here;

    assign grant_here = grant && 32'(grant_channel) == c;
    assign done_here  = done && 32'(done_channel) == c;

    always_comb begin
      if (check) begin
        a_read_pointer : assert (ingest_ctrl[c].read_ptr == read_ref[c]);
        a_done_staged : assert (!done_here || (busy[c] && burst_age[c] == 3'd4));
        a_done_pointer : assert (!done_here || done_read_ptr == burst_end[c]);
        a_staged_once : assert (!grant_here || !busy[c]);
        a_staging_bound : assert (!busy[c] || burst_age[c] <= 3'd4);
        a_clear_idle : assert (!ingest_ctrl[c].clear || !busy[c] || core_clear);
        if (grant_here) begin
          a_grant_start : assert (grant_start == read_ref[c]);
          a_grant_resume : assert (grant_start == last_end[c]);
          a_grant_commit : assert (grant_commit == commit_seen[c]);
          a_grant_bytes : assert (available[c] != '0 && available[c] <= kk_bptr_t'(REGION));
          a_grant_length : assert (grant_length == expected_length[c]);
          a_grant_burst : assert (grant_burst == ch_hw2reg[c].burst_active);
        end
      end
    end

    // channel reset pending from the enable after its write until the channel is cleared
    logic reset_written;
    logic reset_waiting;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reset_written <= 1'b0;
        reset_waiting <= 1'b0;
      end else if (frame_en) begin
        reset_written <= channel_reset_i[c];
        reset_waiting <= (reset_written || reset_waiting) && !ingest_ctrl[c].clear;
      end else begin
        reset_written <= reset_written || channel_reset_i[c];
      end
    end

    // step 1 of the grant rule at the enable
    logic staging;
    logic eligible_now;
    logic ends;

    assign staging = busy[c] && !done_here;
    assign eligible_now = enable_i[c] && commit[c] != (done_here ? burst_end[c] : read_ref[c]) &&
        !staging && !reset_written && !reset_waiting && !prio_holds && !core_written;
    assign ends = ch_hw2reg[c].in_transfer && !staging && !eligible_now;

    // The active burst and count load at an enable at which the channel is not in a transfer
    // once that enable's core reset, a completing priority reset and step 1 have acted, and
    // only there.
    logic       kept;
    logic [7:0] burst_before;
    logic [7:0] count_before;
    logic [7:0] burst_shadow_before;
    logic [7:0] count_shadow_before;
    logic       load_before;
    logic       checked_before;

    assign kept = ch_hw2reg[c].in_transfer && !prio_ends && !core_ends && !ends;

    always_ff @(posedge clk_i) begin
      burst_before <= ch_hw2reg[c].burst_active;
      count_before <= ch_hw2reg[c].count_active;
      burst_shadow_before <= burst_i[c];
      count_shadow_before <= count_i[c];
      load_before <= frame_en && !kept;
      checked_before <= check;
    end

    always_comb begin
      if (check && checked_before) begin
        if (load_before) begin
          a_config_load :
          assert (ch_hw2reg[c].burst_active == burst_shadow_before &&
              ch_hw2reg[c].count_active == count_shadow_before);
        end else begin
          a_config_held :
          assert (ch_hw2reg[c].burst_active == burst_before &&
              ch_hw2reg[c].count_active == count_before);
        end
      end
    end

    // configuration of the enable's grant, and the bursts left in the channel's transfer
    logic       kept_at_enable;
    logic [7:0] burst_granted;
    logic [7:0] count_granted;
    logic [7:0] bursts_left;
    logic [7:0] left_before;
    logic       fill;

    always_ff @(posedge clk_i) begin
      if (frame_en) begin
        kept_at_enable <= kept;
        burst_granted  <= kept ? ch_hw2reg[c].burst_active : burst_i[c];
        count_granted  <= kept ? ch_hw2reg[c].count_active : count_i[c];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bursts_left <= '0;
      end else if (grant_here && !fill) begin
        bursts_left <= left_before - 8'd1;
      end
    end

    // a grant that leaves another channel's transfer active is a fill burst
    assign fill = active_valid && 32'(active_channel) != c;
    assign left_before = kept_at_enable ? bursts_left : count_granted;

    always_comb begin
      if (check && grant_here) begin
        a_grant_config : assert (grant_burst == burst_granted);
        if (!fill) begin
          a_grant_transfer :
          assert (32'(active_channel) == c && left_before != '0 &&
              active_valid == (left_before != 8'd1));
        end
      end
    end
  end

  // the staging unit disagrees only in the cycle after a ring read with an error
  logic ring_error_before;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_error_before <= 1'b0;
    end else begin
      ring_error_before <= |u_dut.u_stage.u_ring.read_error_o;
    end
  end

  if (RING_ERRORS) begin : g_ring_error
    always_comb begin
      c_ring_error : cover (check && mismatch_stage);
    end
  end

  if (RING_ERRORS && DAMAGE_COVER) begin : g_damaged
    always_comb begin
      c_damaged_marker :
      cover (check && rec_head.valid && rec_head.kind == KK_REC_MARKER &&
          rec_head.bytes[31:24] == KK_MARK_RING_DED);
    end
  end

  always_comb begin
    if (check) begin
      a_one_grant : assert (!(grant && grants_in_frame != '0 && !frame_en));
      a_sched_agrees : assert (!mismatch_sched);
      a_stage_agrees : assert (!mismatch_stage || ring_error_before);
    end
  end

  // records: held bursts leave in grant order, each with the bytes its grant covers, and a cut
  // record is followed by a marker that counts the bytes up to the commit pointer of its grant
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
  kk_queue_index_t [       CHANNELS-1:0]      held_entry;
  logic                                       marker_due;
  logic            [                7:0]      data_sent;
  held_t                                      oldest;
  logic                                       oldest_cut;
  logic                                       pulled;
  kk_bptr_t                                   dropped;
  logic            [                3:0][7:0] marker_bytes;

  assign oldest = held[held_head];

  // the cut is copied at completion, and the record can be pulled in that cycle
  assign oldest_cut = oldest.cut ||
      (done && held_entry[done_channel] == held_head && cut[done_channel]);
  assign pulled = rec_head.valid && (take_i != '0 || done_i);
  assign dropped = oldest.commit - oldest.start - kk_bptr_t'(data_sent);
  assign marker_bytes = {KK_MARK_DED, dropped[15:8], dropped[7:0], 8'h00};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held <= '0;
      held_head <= '0;
      held_tail <= '0;
      held_count <= '0;
      held_entry <= '0;
      marker_due <= 1'b0;
      data_sent <= '0;
    end else begin
      if (grant) begin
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
      if (done) begin
        held[held_entry[done_channel]].cut <= cut[done_channel];
      end
      if (pulled && done_i) begin
        if (rec_head.kind == KK_REC_DATA && oldest_cut) begin
          marker_due <= 1'b1;
          data_sent  <= rec_head.length;
        end else begin
          marker_due <= 1'b0;
          data_sent  <= '0;
          held_head  <= held_head + kk_queue_index_t'(1);
        end
      end
      held_count <= held_count + (KK_QUEUE_W + 1)'(grant) -
          (KK_QUEUE_W + 1)'(pulled && done_i && !(rec_head.kind == KK_REC_DATA && oldest_cut));
    end
  end

  // bytes of this pull against their expected values
  logic [3:0] data_ok;
  logic [3:0] marker_ok;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      data_ok[i] = i >= 32'(take_i) || rec_head.bytes[31-8*i-:8] ==
          coded(oldest.channel, oldest.start + kk_bptr_t'(taken) + kk_bptr_t'(i));
      marker_ok[i] = i >= 32'(take_i) ||
          rec_head.bytes[31-8*i-:8] == marker_bytes[3-(32'(taken)+i)%4];
    end
  end

  if (SCENARIO == ScenarioRecords) begin : g_records
    always_comb begin
      if (check && rec_head.valid) begin
        a_record_held : assert (held_count != '0 && rec_head.channel == oldest.channel);
        a_record_kind : assert (rec_head.kind == KK_REC_DATA || rec_head.kind == KK_REC_MARKER);
        if (rec_head.kind == KK_REC_DATA) begin
          a_record_length :
          assert (!marker_due && (oldest_cut ?
              rec_head.length != '0 && rec_head.length < oldest.length :
              rec_head.length == oldest.length));
          a_record_bytes : assert (data_ok == '1);
        end
        if (rec_head.kind == KK_REC_MARKER) begin
          a_marker_cut : assert (oldest_cut && rec_head.length == 8'(KK_MARK_BYTES));
          a_marker_bytes : assert (marker_ok == '1);
        end
      end
      if (check) begin
        a_held_count : assert (held_count <= (KK_QUEUE_W + 1)'(KK_STAGE_BURSTS));
      end
    end

    always_comb begin
      c_second_record : cover (check && pulled && done_i && held_head == kk_queue_index_t'(1));
      c_marker : cover (check && pulled && rec_head.kind == KK_REC_MARKER);
    end
  end

  // service: opportunities are enables with room, counted per waiting channel
  logic                      opportunity;
  mask_t                     eligible;
  logic  [CHANNELS-1:0][3:0] waiting;

  assign opportunity = frame_en && u_dut.room;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      logic done_here;
      done_here = done && 32'(done_channel) == c;
      eligible[c] = commit[c] != (done_here ? burst_end[c] : read_ref[c]) &&
          !(busy[c] && !done_here);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (grant && 32'(grant_channel) == c) begin
          waiting[c] <= '0;
        end else if (opportunity && eligible[c] && waiting[c] != '1) begin
          waiting[c] <= waiting[c] + 4'd1;
        end
      end
    end
  end

  if (SCENARIO == ScenarioService) begin : g_service
    for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
      always_comb begin
        if (check) begin
          a_service : assert (32'(waiting[c]) <= SERVICE_BOUND);
        end
      end
    end
  end

  // channel-reset markers: the bytes held at each clear, added to a marker still pending
  mask_t                   marker_pending;
  kk_bptr_t [CHANNELS-1:0] marker_count;
  mask_t                   marker_popped;
  mask_t                   marker_lowest;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      marker_popped[c] = marker_pop_i && 32'(chm.channel) == c;
    end
    marker_lowest = marker_pending & (~marker_pending + mask_t'(1));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_pending <= '0;
      marker_count   <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (core_clear) begin
          marker_pending[c] <= 1'b0;
        end else if (ingest_ctrl[c].clear) begin
          marker_pending[c] <= 1'b1;
          marker_count[c] <= (marker_pending[c] && !marker_popped[c] ? marker_count[c] : '0) +
              ingest_status[c].held_ptr - read_ref[c];
        end else if (marker_popped[c]) begin
          marker_pending[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (check) begin
      a_marker_pending : assert (chm.valid == (marker_pending != '0));
      if (chm.valid) begin
        a_marker_lowest : assert ((mask_t'(1) << chm.channel) == marker_lowest);
        a_marker_count : assert (chm.dropped == marker_count[chm.channel]);
      end
    end
  end

  // a transfer that goes on past its first burst while another channel waits
  kk_ch_t active_seen;
  logic   active_seen_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_seen <= '0;
      active_seen_valid <= 1'b0;
    end else if (frame_en) begin
      active_seen <= active_channel;
      active_seen_valid <= active_valid;
    end
  end

  always_comb begin
    c_all_staging : cover (check && busy == '1);
    c_cut_staging : cover (check && (busy & cut) != '0);
  end

  if (TRANSFER == 1) begin : g_single
    always_comb begin
      c_service_bound : cover (check && waiting[CHANNELS-1] == 4'(SERVICE_BOUND));
    end
  end else begin : g_multiple
    always_comb begin
      c_transfer_goes_on :
      cover (check && grant && active_seen_valid && grant_channel == active_seen && waiting != '0);
    end
  end

endmodule

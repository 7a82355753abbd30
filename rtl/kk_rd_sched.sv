module kk_rd_sched
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT
) (
    input  logic                                 clk_i,
    input  kk_rst_t                              rst_ni,
    input  logic                                 frame_en_i,
    input  kk_ingest_status_t [CFG.channels-1:0] ingest_i,
    output kk_ingest_ctrl_t   [CFG.channels-1:0] ingest_o,
    input  kk_ch_reg2hw_t     [CFG.channels-1:0] ch_reg_i,
    output kk_ch_hw2reg_t     [CFG.channels-1:0] ch_hw2reg_o,
    input  logic                                 core_reset_i,
    input  logic                                 prio_reset_i,
    input  logic                                 room_i,
    input  logic              [CFG.channels-1:0] staging_i,
    input  logic              [CFG.channels-1:0] holding_i,
    input  logic                                 done_valid_i,
    input  kk_ch_t                               done_channel_i,
    input  kk_bptr_t                             done_read_ptr_i,
    input  logic              [             7:0] done_pkt_left_i,
    input  logic              [             2:0] done_since_flag_i,
    output logic                                 grant_valid_o,
    output kk_ch_t                               grant_channel_o,
    output kk_bptr_t                             grant_start_o,
    output kk_bptr_t                             grant_commit_o,
    output logic              [             7:0] grant_burst_o,
    output logic              [             7:0] grant_pkt_left_o,
    output logic              [             2:0] grant_since_flag_o,
    output logic                                 core_clear_o,
    output kk_chm_t                              chm_o,
    input  logic                                 chm_pop_i,
    output kk_ch_t                               active_channel_o,
    output logic                                 active_valid_o,
    output logic                                 prio_reset_pending_o,
    output logic                                 mismatch_o
);

  localparam int unsigned N = CFG.channels;
  localparam logic [2:0] SINCE_MAX = 3'd7;

  typedef logic [N-1:0] mask_t;

  typedef struct packed {
    kk_bptr_t   read_ptr;
    kk_bptr_t   commit_ptr;
    logic [7:0] pkt_left;
    logic [2:0] since_flag;
  } context_t;

  typedef struct packed {
    logic [7:0] burst;
    logic [7:0] count;
  } config_t;

  typedef struct packed {
    logic     pending;
    logic     overflow;
    logic     reset_request;
    logic     reset_pending;
    logic     marker_valid;
    kk_bptr_t marker_dropped;
  } status_t;

  typedef struct packed {
    kk_ch_t     rr;
    kk_ch_t     active;
    logic       in_transfer;
    logic [7:0] bursts_left;
    logic       prio_request;
    logic       prio_pending;
    logic       core_request;
  } control_t;

  // enable samples for the decision in the next cycle
  typedef struct packed {
    logic  decide;
    logic  room;
    logic  active_staging;
    mask_t eligible;
    mask_t request;
  } sample_t;

  typedef struct packed {
    mask_t  overflow_event;
    logic   apply;
    logic   grant;
    logic   start;
    logic   resume;
    logic   drop;
    kk_ch_t channel;
  } decision_t;

  typedef struct packed {
    logic       valid;
    kk_ch_t     channel;
    kk_bptr_t   start;
    kk_bptr_t   commit;
    logic [7:0] burst;
    logic [7:0] pkt_left;
    logic [2:0] since_flag;
  } grant_t;

  localparam context_t CONTEXT_RESET = '{
      read_ptr: '0,
      commit_ptr: '0,
      pkt_left: '0,
      since_flag: SINCE_MAX
  };
  localparam config_t CONFIG_RESET = '{burst: KK_BURST_RESET, count: KK_COUNT_RESET};

  function automatic kk_ch_t next_channel(kk_ch_t channel);
    return (int'(channel) == N - 1) ? kk_ch_t'(0) : channel + kk_ch_t'(1);
  endfunction

  function automatic mask_t lowest(mask_t bits);
    return bits & (~bits + mask_t'(1));
  endfunction

  function automatic kk_ch_t encode(mask_t onehot);
    kk_ch_t index;
    index = '0;
    for (int c = 0; c < N; c++) begin
      if (onehot[c]) begin
        index |= kk_ch_t'(c);
      end
    end
    return index;
  endfunction

  context_t  [N-1:0] context_q;
  context_t  [N-1:0] context_d;
  config_t   [N-1:0] config_q;
  config_t   [N-1:0] config_d;
  status_t   [N-1:0] status_q;
  status_t   [N-1:0] status_d;
  control_t          control_q;
  control_t          control_d;
  sample_t           sample_q;
  sample_t           sample_d;
  decision_t         decision_q;
  decision_t         decision_d;
  grant_t            grant_q;
  grant_t            grant_d;

  mask_t             channel_mismatch;
  logic      [  3:0] global_mismatch;

  // voted state
  for (genvar c = 0; c < N; c++) begin : g_channel
    logic [2:0] mismatch;

    kk_tmr_reg #(
        .T          (context_t),
        .RESET_VALUE(CONTEXT_RESET)
    ) u_context (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (context_d[c]),
        .q_o       (context_q[c]),
        .mismatch_o(mismatch[0])
    );

    kk_tmr_reg #(
        .T          (config_t),
        .RESET_VALUE(CONFIG_RESET)
    ) u_config (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (config_d[c]),
        .q_o       (config_q[c]),
        .mismatch_o(mismatch[1])
    );

    kk_tmr_reg #(
        .T(status_t)
    ) u_status (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (status_d[c]),
        .q_o       (status_q[c]),
        .mismatch_o(mismatch[2])
    );

    assign channel_mismatch[c] = |mismatch;
  end

  kk_tmr_reg #(
      .T(control_t)
  ) u_control (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (control_d),
      .q_o       (control_q),
      .mismatch_o(global_mismatch[0])
  );

  kk_tmr_reg #(
      .T(sample_t)
  ) u_sample (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (sample_d),
      .q_o       (sample_q),
      .mismatch_o(global_mismatch[1])
  );

  kk_tmr_reg #(
      .T(decision_t)
  ) u_decision (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (decision_d),
      .q_o       (decision_q),
      .mismatch_o(global_mismatch[2])
  );

  kk_tmr_reg #(
      .T(grant_t)
  ) u_grant (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (grant_d),
      .q_o       (grant_q),
      .mismatch_o(global_mismatch[3])
  );

  assign mismatch_o = |channel_mismatch || |global_mismatch;

  // channel-reset markers
  mask_t marker_valid;
  mask_t marker_first;
  mask_t popped;

  always_comb begin
    for (int c = 0; c < N; c++) begin
      marker_valid[c] = status_q[c].marker_valid;
    end
  end

  assign marker_first = lowest(marker_valid);
  assign popped = chm_pop_i ? marker_first : '0;

  always_comb begin
    chm_o = '0;
    chm_o.valid = |marker_valid;
    chm_o.channel = encode(marker_first);
    for (int c = 0; c < N; c++) begin
      if (marker_first[c]) begin
        chm_o.dropped |= status_q[c].marker_dropped;
      end
    end
  end

  // resets, completion and eligibility at the enable
  logic  core_now;
  logic  prio_now;
  logic  prio_done;
  mask_t reset_now;
  mask_t clear_now;
  mask_t eligible;

  assign core_now  = control_q.core_request;
  assign prio_now  = control_q.prio_pending || control_q.prio_request;
  assign prio_done = prio_now && !(|staging_i);

  always_comb begin
    for (int c = 0; c < N; c++) begin
      kk_bptr_t read_after;
      reset_now[c] = status_q[c].reset_request || status_q[c].reset_pending;
      clear_now[c] = frame_en_i && (core_now || (reset_now[c] && !holding_i[c]));
      read_after = (done_valid_i && int'(done_channel_i) == c) ? done_read_ptr_i
                                                                : context_q[c].read_ptr;
      eligible[c] = ch_reg_i[c].enable && ingest_i[c].commit_ptr != read_after &&
          !staging_i[c] && !reset_now[c] && !core_now && !(prio_now && !prio_done);
    end
  end

  // grant rule on the enable samples
  logic  drop;
  logic  keep;
  logic  resume;
  logic  fresh;
  mask_t active_bit;
  mask_t after_active;
  mask_t after_rr;
  mask_t upper;
  mask_t pick;
  mask_t granted;
  mask_t overflow_event;

  assign active_bit = mask_t'(1) << control_q.active;
  assign after_active = ~mask_t'(0) << next_channel(control_q.active);
  assign after_rr = ~mask_t'(0) << control_q.rr;
  assign drop = control_q.in_transfer && !sample_q.active_staging &&
      !(|(sample_q.eligible & active_bit));
  assign keep = control_q.in_transfer && !drop;
  assign resume = sample_q.room && keep && |(sample_q.eligible & active_bit);

  // a kept transfer is either resumed or staging, so its channel needs no mask here
  assign upper = sample_q.eligible & (drop ? after_active : after_rr);
  assign pick = (|upper) ? lowest(upper) : lowest(sample_q.eligible);
  assign fresh = sample_q.room && !resume && |sample_q.eligible;
  assign granted = !sample_q.decide ? '0 : resume ? active_bit : fresh ? pick : '0;

  always_comb begin
    for (int c = 0; c < N; c++) begin
      overflow_event[c] = sample_q.decide && sample_q.request[c] && status_q[c].pending &&
          !granted[c];
    end
  end

  always_comb begin
    decision_d = '0;
    if (sample_q.decide) begin
      decision_d.apply = 1'b1;
      decision_d.grant = resume || fresh;
      decision_d.start = fresh && !keep;
      decision_d.resume = resume;
      decision_d.drop = drop;
      decision_d.channel = encode(granted);
    end
    decision_d.overflow_event = overflow_event;
  end

  // context of the granted channel
  context_t granted_context;
  config_t  granted_config;

  always_comb begin
    granted_context = '0;
    granted_config  = '0;
    for (int c = 0; c < N; c++) begin
      if (decision_q.channel == kk_ch_t'(c)) begin
        granted_context = context_q[c];
        granted_config  = config_q[c];
      end
    end
  end

  // next state
  always_comb begin
    context_d = context_q;
    config_d = config_q;
    status_d = status_q;
    control_d = control_q;
    sample_d = '0;
    grant_d = '0;

    // write-one requests
    control_d.prio_request = control_q.prio_request || prio_reset_i;
    control_d.core_request = control_q.core_request || core_reset_i;
    for (int c = 0; c < N; c++) begin
      status_d[c].reset_request = status_q[c].reset_request || ch_reg_i[c].reset;
      status_d[c].overflow = (status_q[c].overflow || overflow_event[c]) &&
          !ch_reg_i[c].overflow_clear;
      if (popped[c]) begin
        status_d[c].marker_valid = 1'b0;
      end
    end

    // pending flags follow the decision
    if (sample_q.decide) begin
      for (int c = 0; c < N; c++) begin
        status_d[c].pending = sample_q.request[c] || (status_q[c].pending && !granted[c]);
      end
    end

    // transfer bookkeeping and grant
    if (decision_q.apply) begin
      if (decision_q.drop) begin
        control_d.in_transfer = 1'b0;
        control_d.rr = next_channel(control_q.active);
      end
      if (decision_q.resume) begin
        control_d.bursts_left = control_q.bursts_left - 8'd1;
        if (control_q.bursts_left == 8'd1) begin
          control_d.in_transfer = 1'b0;
          control_d.rr = next_channel(control_q.active);
        end
      end else if (decision_q.grant) begin
        control_d.rr = next_channel(decision_q.channel);
        if (decision_q.start) begin
          control_d.active = decision_q.channel;
          control_d.bursts_left = granted_config.count - 8'd1;
          control_d.in_transfer = granted_config.count != 8'd1;
        end
      end
      grant_d = '{
          valid: decision_q.grant,
          channel: decision_q.channel,
          start: granted_context.read_ptr,
          commit: granted_context.commit_ptr,
          burst: granted_config.burst,
          pkt_left: granted_context.pkt_left,
          since_flag: granted_context.since_flag
      };
    end

    if (frame_en_i) begin
      // requests written in this cycle wait for the next enable
      control_d.prio_request = prio_reset_i;
      control_d.core_request = core_reset_i;
      control_d.prio_pending = prio_now && !prio_done;
      if (prio_done) begin
        control_d.in_transfer = 1'b0;
        control_d.rr = '0;
      end

      for (int c = 0; c < N; c++) begin
        if (done_valid_i && int'(done_channel_i) == c) begin
          context_d[c].read_ptr   = done_read_ptr_i;
          context_d[c].pkt_left   = done_pkt_left_i;
          context_d[c].since_flag = done_since_flag_i;
        end
        context_d[c].commit_ptr = ingest_i[c].commit_ptr;

        if (!(control_q.in_transfer && !prio_done && !core_now && int'(control_q.active) == c &&
            (staging_i[c] || eligible[c]))) begin
          config_d[c] = '{burst: ch_reg_i[c].burst_shadow, count: ch_reg_i[c].count_shadow};
        end

        status_d[c].reset_request = ch_reg_i[c].reset;
        status_d[c].reset_pending = reset_now[c] && !clear_now[c];
        if (clear_now[c]) begin
          context_d[c] = CONTEXT_RESET;
          status_d[c].pending = 1'b0;
          status_d[c].marker_valid = !core_now;
          status_d[c].marker_dropped = ingest_i[c].held_ptr - context_q[c].read_ptr;
          if (status_q[c].marker_valid && !popped[c]) begin
            status_d[c].marker_dropped += status_q[c].marker_dropped;
          end
        end
      end

      sample_d = '{
          decide: !core_now,
          room: room_i,
          active_staging: |(staging_i & active_bit),
          eligible: eligible,
          request: '0
      };
      for (int c = 0; c < N; c++) begin
        sample_d.request[c] = ingest_i[c].request && !clear_now[c];
      end

      if (core_now) begin
        control_d = '0;
        control_d.prio_request = prio_reset_i;
        control_d.core_request = core_reset_i;
      end
    end
  end

  // outputs
  assign grant_valid_o = grant_q.valid;
  assign grant_channel_o = grant_q.channel;
  assign grant_start_o = grant_q.start;
  assign grant_commit_o = grant_q.commit;
  assign grant_burst_o = grant_q.burst;
  assign grant_pkt_left_o = grant_q.pkt_left;
  assign grant_since_flag_o = grant_q.since_flag;

  assign core_clear_o = frame_en_i && core_now;
  assign active_channel_o = control_q.active;
  assign active_valid_o = control_q.in_transfer;
  assign prio_reset_pending_o = control_q.prio_pending;

  always_comb begin
    for (int c = 0; c < N; c++) begin
      ingest_o[c] = '{
          read_ptr: context_q[c].read_ptr,
          discard: core_now || reset_now[c],
          clear: clear_now[c]
      };
      ch_hw2reg_o[c] = '{
          pending: status_q[c].pending,
          overflow: status_q[c].overflow,
          in_transfer: control_q.in_transfer && int'(control_q.active) == c,
          reset_pending: reset_now[c],
          overflow_event: decision_q.overflow_event[c],
          bad_packet_event: 1'b0,
          drop_event: 1'b0,
          suppress_event: 1'b0,
          burst_active: config_q[c].burst,
          count_active: config_q[c].count,
          read_ptr: context_q[c].read_ptr,
          commit_ptr: context_q[c].commit_ptr
      };
    end
  end

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  // one grant per frame, with room, to an eligible channel
  a_grant_once :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      grant_q.valid |=> !grant_q.valid [* 8]);
  a_grant_room :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      sample_q.decide && |granted |-> sample_q.room);
  a_grant_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      sample_q.decide |-> (granted & ~sample_q.eligible) == '0 && $onehot0(
      granted
  ));
  a_grant_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      grant_q.valid |-> grant_q.commit != grant_q.start && grant_q.burst != '0);

  // the active channel never gets a fill burst
  a_fill_elsewhere :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      sample_q.decide && keep && !resume |-> (granted & active_bit) == '0);

  // enables are nine cycles apart, so the pipeline never overlaps
  // the enable also stays high through reset into cycle 0, so the first one is left out
  a_enable_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) frame_en_i && $past(
      rst_vote_n
  ) |=> !frame_en_i [* 8]);

  a_marker_pop :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) chm_pop_i |-> chm_o.valid);

  // a pending priority reset holds every grant back
  a_prio_holds :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      frame_en_i && prio_now && !prio_done |=> sample_q.eligible == '0);

  // the register file clamps the shadow values
  for (genvar c = 0; c < N; c++) begin : g_config_checks
    a_config_legal :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        frame_en_i |-> ch_reg_i[c].burst_shadow inside {[8'd1 : 8'd128]} &&
        ch_reg_i[c].count_shadow != '0);
  end

  a_active_range :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      int'(control_q.active) < N && int'(control_q.rr) < N);
`endif

endmodule

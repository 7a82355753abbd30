module kk_clk_mon
  import kk_pkg::*;
(
    input  logic              clk_i,
    input  kk_rst_t           rst_ni,
    input  logic              frame_en_i,
    input  logic              clk_mon_i,
    input  logic              dl_locked_i,
    input  kk_dl_offset_t     dl_offset_i,
    input  kk_clkmon_reg2hw_t reg2hw_i,
    output kk_clkmon_hw2reg_t hw2reg_o,
    output logic              clock_alarm_o,
    output logic              mismatch_o
);

  localparam int unsigned Counters = KK_CLKMON_COUNTERS;
  localparam int unsigned SinceWidth = 4;
  localparam int unsigned FrameCycles = KK_FRAME_CYCLES;
  localparam kk_edge_cycle_t LastCycle = kk_edge_cycle_t'(FrameCycles - 1);
  // a sample is judged three cycles late, so the cycle of reset is phase 6 of the sample frame
  localparam kk_edge_cycle_t PhaseReset = kk_edge_cycle_t'(FrameCycles - KK_CLKMON_SYNC_DELAY);
  localparam logic [SinceWidth-1:0] SpacingMissing = SinceWidth'(KK_CLKMON_MISSING_SPACING);
  localparam logic [SinceWidth-1:0] SpacingMin = SinceWidth'(KK_CLKMON_SPACING_MIN);
  localparam logic [SinceWidth-1:0] DoubledMax = SinceWidth'(KK_CLKMON_DOUBLED_MAX);
  localparam int signed EdgeHalf = (FrameCycles - 1) / 2;
  localparam int signed OffsetHalf = KK_DL_OFFSETS / 2;
  localparam kk_offset_diff_t OffsetLow = kk_offset_diff_t'(-OffsetHalf);
  localparam kk_offset_diff_t OffsetHigh = kk_offset_diff_t'(OffsetHalf - 1);

  typedef logic signed [4:0] edge_wide_t;
  typedef logic signed [KK_DL_OFFSET_W:0] offset_wide_t;

  typedef struct packed {
    logic                       edge_enable;
    logic [KK_CLKMON_EXP_W-1:0] window_exp;
    kk_edge_cycle_t             edge_ref;
    logic [2:0]                 edge_limit;
  } settings_t;

  typedef struct packed {
    logic sample;
    logic previous;
  } samples_t;

  typedef struct packed {
    logic [SinceWidth-1:0] since;
    logic                  after_edge;
  } judge_t;

  typedef struct packed {
    kk_edge_diff_t  diff;
    kk_edge_cycle_t cycle;
  } phase_t;

  typedef struct packed {
    logic           valid;
    kk_edge_cycle_t cycle;
  } settled_t;

  typedef struct packed {
    logic            valid;
    kk_offset_diff_t diff;
    kk_dl_offset_t   offset;
  } offset_t;

  typedef struct packed {
    logic edge_alarm;
    logic offset_alarm;
    logic fault_alarm;
  } alarms_t;

  localparam settings_t SettingsReset = '{
      edge_enable: 1'b0,
      window_exp: '0,
      edge_ref: '0,
      edge_limit: 3'(KK_CLKMON_EDGE_LIMIT_MAX)
  };

  localparam samples_t SamplesReset = '{sample : 1'b1, previous: 1'b1};

  logic                            vote;
  samples_t                        samples_d;
  samples_t                        samples_q;
  logic                            found;
  logic             [         1:0] frame_delay_q;
  logic                            boundary;
  kk_edge_cycle_t                  phase_q;
  settings_t                       settings_in;
  settings_t                       staged_d;
  settings_t                       staged_q;
  settings_t                       judged_d;
  settings_t                       judged_q;
  logic                            running;
  logic                            starting;
  judge_t                          judge_d;
  judge_t                          judge_q;
  logic                            counted_edge;
  logic                            judged_edge;
  logic                            missing;
  logic                            doubled;
  logic                            early;
  logic                            good;
  edge_wide_t                      edge_raw;
  kk_edge_diff_t                   edge_diff;
  logic             [         2:0] edge_magnitude;
  phase_t                          phase_d;
  phase_t                          phase_rec_q;
  kk_edge_cycle_t                  settled_next;
  kk_edge_cycle_t                  settled_prev;
  logic                            near;
  logic                            edge_change;
  settled_t                        settled_d;
  settled_t                        settled_q;
  kk_edge_range_t                  edge_range_d;
  kk_edge_range_t                  edge_range_q;
  logic                            record;
  offset_wide_t                    offset_raw;
  kk_offset_diff_t                 offset_diff;
  logic             [         5:0] offset_magnitude;
  logic                            offset_change;
  offset_t                         offset_d;
  offset_t                         offset_q;
  kk_offset_range_t                offset_range_d;
  kk_offset_range_t                offset_range_q;
  alarms_t                         alarms_d;
  alarms_t                         alarms_q;
  logic                            window_lost;
  logic             [Counters-1:0] counter_event;
  logic             [Counters-1:0] counter_mismatch;
  logic                            samples_mismatch;
  logic                            delay_mismatch;
  logic                            phase_mismatch;
  logic                            staged_mismatch;
  logic                            judged_mismatch;
  logic                            judge_mismatch;
  logic                            phase_rec_mismatch;
  logic                            settled_mismatch;
  logic                            edge_range_mismatch;
  logic                            offset_mismatch;
  logic                            offset_range_mismatch;
  logic                            alarms_mismatch;
  logic                            hist_mismatch;

  // synchronizer and vote register
  kk_sync_tmr u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (clk_mon_i),
      .q_o   (vote)
  );

  assign samples_d.sample   = vote;
  assign samples_d.previous = samples_q.sample;

  kk_tmr_reg #(
      .T          (samples_t),
      .RESET_VALUE(SamplesReset)
  ) u_samples (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (samples_d),
      .q_o       (samples_q),
      .mismatch_o(samples_mismatch)
  );

  assign found = samples_q.sample && !samples_q.previous;

  // sample frame, three cycles behind the frame enable
  kk_tmr_reg #(
      .T(logic [1:0])
  ) u_frame_delay (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({frame_delay_q[0], frame_en_i}),
      .q_o       (frame_delay_q),
      .mismatch_o(delay_mismatch)
  );

  assign boundary = frame_delay_q[1];

  kk_tmr_counter #(
      .WIDTH      ($bits(kk_edge_cycle_t)),
      .MAX_VALUE  (LastCycle),
      .SATURATE   (1'b0),
      .RESET_VALUE(PhaseReset)
  ) u_phase (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (boundary),
      .load_i      (1'b0),
      .load_value_i('0),
      .inc_i       (1'b1),
      .q_o         (phase_q),
      .mismatch_o  (phase_mismatch)
  );

  // settings of a frame as they stand at its enable, then moved to its samples
  assign settings_in = '{
          edge_enable: reg2hw_i.edge_enable,
          window_exp: reg2hw_i.window_exp,
          edge_ref: reg2hw_i.edge_ref,
          edge_limit: reg2hw_i.edge_limit
      };
  assign staged_d = frame_en_i ? settings_in : staged_q;
  assign judged_d = boundary ? staged_q : judged_q;

  kk_tmr_reg #(
      .T          (settings_t),
      .RESET_VALUE(SettingsReset)
  ) u_staged (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (staged_d),
      .q_o       (staged_q),
      .mismatch_o(staged_mismatch)
  );

  kk_tmr_reg #(
      .T          (settings_t),
      .RESET_VALUE(SettingsReset)
  ) u_judged (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (judged_d),
      .q_o       (judged_q),
      .mismatch_o(judged_mismatch)
  );

  assign running = judged_q.edge_enable;
  assign starting = boundary && staged_q.edge_enable && !judged_q.edge_enable;

  // spacing from the last reference event
  assign counted_edge = running && found;
  assign judged_edge = counted_edge && judge_q.after_edge;
  assign missing = running && !found && judge_q.since == SpacingMissing;
  assign doubled = judged_edge && judge_q.since <= DoubledMax;
  assign early = judged_edge && judge_q.since > DoubledMax && judge_q.since < SpacingMin;
  assign good = judged_edge && judge_q.since >= SpacingMin;

  always_comb begin
    judge_d = judge_q;
    if (starting) begin
      judge_d.since = SinceWidth'(1);
      judge_d.after_edge = 1'b0;
    end else if (counted_edge || missing) begin
      judge_d.since = SinceWidth'(1);
      judge_d.after_edge = found;
    end else if (running) begin
      judge_d.since = judge_q.since + SinceWidth'(1);
    end
  end

  kk_tmr_reg #(
      .T(judge_t)
  ) u_judge (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (judge_d),
      .q_o       (judge_q),
      .mismatch_o(judge_mismatch)
  );

  // edge difference, wrapped to -4 to 4
  assign edge_raw = edge_wide_t'({1'b0, phase_q}) - edge_wide_t'({1'b0, judged_q.edge_ref});

  always_comb begin
    if (edge_raw > edge_wide_t'(EdgeHalf)) begin
      edge_diff = kk_edge_diff_t'(edge_raw - edge_wide_t'(FrameCycles));
    end else if (edge_raw < -edge_wide_t'(EdgeHalf)) begin
      edge_diff = kk_edge_diff_t'(edge_raw + edge_wide_t'(FrameCycles));
    end else begin
      edge_diff = kk_edge_diff_t'(edge_raw);
    end
  end

  assign edge_magnitude = edge_diff[3] ? 3'(-edge_diff) : 3'(edge_diff);

  // current edge phase
  assign phase_d = good ? '{diff: edge_diff, cycle: phase_q} : phase_rec_q;

  kk_tmr_reg #(
      .T(phase_t)
  ) u_edge_phase (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (phase_d),
      .q_o       (phase_rec_q),
      .mismatch_o(phase_rec_mismatch)
  );

  // settled cycle with a dead band of one cycle either side
  assign settled_next = settled_q.cycle == LastCycle ? '0 : settled_q.cycle + kk_edge_cycle_t'(1);
  assign settled_prev = settled_q.cycle == '0 ? LastCycle : settled_q.cycle - kk_edge_cycle_t'(1);
  assign near = phase_q == settled_q.cycle || phase_q == settled_next || phase_q == settled_prev;
  assign edge_change = good && settled_q.valid && !near;

  always_comb begin
    settled_d = settled_q;
    if (starting) begin
      settled_d = '0;
    end else if (good && (!settled_q.valid || !near)) begin
      settled_d.valid = 1'b1;
      settled_d.cycle = phase_q;
    end
  end

  kk_tmr_reg #(
      .T(settled_t)
  ) u_settled (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (settled_d),
      .q_o       (settled_q),
      .mismatch_o(settled_mismatch)
  );

  // edge range
  always_comb begin
    edge_range_d = edge_range_q;
    if (reg2hw_i.edge_range_clear) begin
      edge_range_d = '0;
    end else if (good) begin
      edge_range_d.valid = 1'b1;
      if (!edge_range_q.valid || $signed(edge_diff) < $signed(edge_range_q.minimum)) begin
        edge_range_d.minimum = edge_diff;
      end
      if (!edge_range_q.valid || $signed(edge_diff) > $signed(edge_range_q.maximum)) begin
        edge_range_d.maximum = edge_diff;
      end
    end
  end

  kk_tmr_reg #(
      .T(kk_edge_range_t)
  ) u_edge_range (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (edge_range_d),
      .q_o       (edge_range_q),
      .mismatch_o(edge_range_mismatch)
  );

  // downlink offset, wrapped to -36 to 35
  assign record = frame_en_i && reg2hw_i.offset_enable && dl_locked_i;
  assign offset_raw = offset_wide_t'({1'b0, dl_offset_i}) -
      offset_wide_t'({1'b0, reg2hw_i.offset_ref});

  always_comb begin
    if (offset_raw >= offset_wide_t'(OffsetHalf)) begin
      offset_diff = kk_offset_diff_t'(offset_raw - offset_wide_t'(KK_DL_OFFSETS));
    end else if (offset_raw < -offset_wide_t'(OffsetHalf)) begin
      offset_diff = kk_offset_diff_t'(offset_raw + offset_wide_t'(KK_DL_OFFSETS));
    end else begin
      offset_diff = kk_offset_diff_t'(offset_raw);
    end
  end

  assign offset_magnitude = offset_diff[KK_DL_OFFSET_W-1] ? 6'(-offset_diff) : 6'(offset_diff);
  assign offset_change = record && offset_q.valid && dl_offset_i != offset_q.offset;

  always_comb begin
    offset_d = offset_q;
    if (record) begin
      offset_d.valid  = 1'b1;
      offset_d.diff   = offset_diff;
      offset_d.offset = dl_offset_i;
    end
  end

  kk_tmr_reg #(
      .T(offset_t)
  ) u_offset (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (offset_d),
      .q_o       (offset_q),
      .mismatch_o(offset_mismatch)
  );

  always_comb begin
    offset_range_d = offset_range_q;
    if (reg2hw_i.offset_range_clear) begin
      offset_range_d = '0;
    end else if (record) begin
      offset_range_d.valid = 1'b1;
      if (!offset_range_q.valid || $signed(offset_diff) < $signed(offset_range_q.minimum)) begin
        offset_range_d.minimum = offset_diff;
      end
      if (!offset_range_q.valid || $signed(offset_diff) > $signed(offset_range_q.maximum)) begin
        offset_range_d.maximum = offset_diff;
      end
    end
  end

  kk_tmr_reg #(
      .T(kk_offset_range_t)
  ) u_offset_range (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (offset_range_d),
      .q_o       (offset_range_q),
      .mismatch_o(offset_range_mismatch)
  );

  // sticky alarms
  always_comb begin
    alarms_d = reg2hw_i.alarm_clear ? '0 : alarms_q;
    if (good && edge_magnitude > judged_q.edge_limit) begin
      alarms_d.edge_alarm = 1'b1;
    end
    if (record && offset_magnitude > reg2hw_i.offset_limit) begin
      alarms_d.offset_alarm = 1'b1;
    end
    if (missing || doubled || early) begin
      alarms_d.fault_alarm = 1'b1;
    end
  end

  kk_tmr_reg #(
      .T(alarms_t)
  ) u_alarms (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (alarms_d),
      .q_o       (alarms_q),
      .mismatch_o(alarms_mismatch)
  );

  assign clock_alarm_o = alarms_q.edge_alarm || alarms_q.offset_alarm || alarms_q.fault_alarm;

  // histogram windows and held copy
  kk_clk_mon_hist u_hist (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .boundary_i   (boundary),
      .edge_i       (counted_edge),
      .phase_i      (phase_q),
      .next_enable_i(staged_q.edge_enable),
      .next_exp_i   (staged_q.window_exp),
      .enable_i     (judged_q.edge_enable),
      .exp_i        (judged_q.window_exp),
      .release_i    (reg2hw_i.release_held),
      .held_o       (hw2reg_o.held),
      .held_exp_o   (hw2reg_o.held_exp),
      .held_window_o(hw2reg_o.held_window),
      .held_bins_o  (hw2reg_o.held_bins),
      .lost_o       (window_lost),
      .mismatch_o   (hist_mismatch)
  );

  // counters
  always_comb begin
    counter_event = '0;
    counter_event[KK_CLKMON_CNT_MISSING] = missing;
    counter_event[KK_CLKMON_CNT_DOUBLED] = doubled;
    counter_event[KK_CLKMON_CNT_EARLY] = early;
    counter_event[KK_CLKMON_CNT_EDGE_CHANGES] = edge_change;
    counter_event[KK_CLKMON_CNT_OFFSET_CHANGES] = offset_change;
    counter_event[KK_CLKMON_CNT_WINDOWS_LOST] = window_lost;
  end

  for (genvar k = 0; k < Counters; k++) begin : g_counter
    kk_tmr_counter #(
        .WIDTH    (KK_CNT_W),
        .MAX_VALUE('1),
        .SATURATE (1'b1)
    ) u_counter (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clr_i       (reg2hw_i.counter_clear[k]),
        .load_i      (1'b0),
        .load_value_i('0),
        .inc_i       (counter_event[k]),
        .q_o         (hw2reg_o.counter[k]),
        .mismatch_o  (counter_mismatch[k])
    );
  end

  // register view
  assign hw2reg_o.edge_alarm = alarms_q.edge_alarm;
  assign hw2reg_o.offset_alarm = alarms_q.offset_alarm;
  assign hw2reg_o.fault_alarm = alarms_q.fault_alarm;
  assign hw2reg_o.edge_diff = phase_rec_q.diff;
  assign hw2reg_o.edge_cycle = phase_rec_q.cycle;
  assign hw2reg_o.settled_valid = settled_q.valid;
  assign hw2reg_o.settled_cycle = settled_q.cycle;
  assign hw2reg_o.edge_range = edge_range_q;
  assign hw2reg_o.offset_valid = offset_q.valid;
  assign hw2reg_o.offset_diff = offset_q.diff;
  assign hw2reg_o.offset = offset_q.offset;
  assign hw2reg_o.offset_range = offset_range_q;

  assign mismatch_o = samples_mismatch || delay_mismatch || phase_mismatch || staged_mismatch ||
      judged_mismatch || judge_mismatch || phase_rec_mismatch || settled_mismatch ||
      edge_range_mismatch || offset_mismatch || offset_range_mismatch || alarms_mismatch ||
      hist_mismatch || (|counter_mismatch);

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  // the sample frame follows the enable by three cycles
  a_phase_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) boundary |-> phase_q == LastCycle);

  a_phase_range :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) phase_q <= LastCycle);

  // a reference event is never more than ten samples back
  a_since_range :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      running |-> judge_q.since >= SinceWidth'(1) && judge_q.since <= SpacingMissing);

  // an edge needs a low sample before it
  a_no_spacing_one :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      judged_edge |-> judge_q.since != SinceWidth'(1));

  // an edge at a good spacing is never a fault
  a_good_no_fault :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      good |-> !doubled && !early && !missing);

  a_one_event :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) $onehot0(
      {good, doubled, early, missing}
  ));

  a_edge_diff_range :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) $signed(
      phase_rec_q.diff
  ) >= -4 && $signed(
      phase_rec_q.diff
  ) <= 4);

  a_offset_diff_range :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) $signed(
      offset_q.diff
  ) >= $signed(
      OffsetLow
  ) && $signed(
      offset_q.diff
  ) <= $signed(
      OffsetHigh
  ));

  a_edge_range_order :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) edge_range_q.valid |-> $signed(
      edge_range_q.minimum
  ) <= $signed(
      edge_range_q.maximum
  ));

  a_offset_range_order :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) offset_range_q.valid |-> $signed(
      offset_range_q.minimum
  ) <= $signed(
      offset_range_q.maximum
  ));

  a_edge_range_empty :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      !edge_range_q.valid |-> edge_range_q == '0);

  a_offset_range_empty :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      !offset_range_q.valid |-> offset_range_q == '0);

  // alarms stay set until their clear
  a_alarms_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      !reg2hw_i.alarm_clear |=> (alarms_q & $past(
      alarms_q
  )) == $past(
      alarms_q
  ));

  a_settled_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) settled_q.cycle <= LastCycle);
`endif

endmodule

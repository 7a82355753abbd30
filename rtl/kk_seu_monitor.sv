module kk_seu_monitor
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT
) (
    input  logic                       clk_i,
    input  kk_rst_t                    rst_ni,
    input  logic                       frame_en_i,
    input  logic    [KK_NUM_UNITS-1:0] mismatch_i,
    input  logic                       boundary_i,
    input  logic                       record_mode_i,
    input  logic                       alarm_clear_i,
    input  logic                       reset_mismatch_i,
    output logic    [KK_NUM_UNITS-1:0] seu_event_o,
    output logic                       watchdog_o,
    output logic                       seu_alarm_o,
    output logic                       reset_window_o,
    output logic                       mismatch_o
);

  localparam int unsigned WatchdogFrames = 16;
  localparam int unsigned IdleWidth = $clog2(WatchdogFrames);

  typedef struct packed {
    logic reset_after;
    logic watchdog;
    logic alarm;
  } flags_t;

  logic   [KK_NUM_UNITS-1:0] events_d;
  logic   [   IdleWidth-1:0] idle_frames;
  logic                      idle_restart;
  logic                      expired;
  flags_t                    flags_d;
  flags_t                    flags_q;
  logic                      event_mismatch;
  logic                      idle_mismatch;
  logic                      flags_mismatch;

  // disagreement events
  // a copy reset by one synchronizer differs from the vote only where the state differs from
  // its reset value, so a reset-tree disagreement and the cycle after it count for this unit
  // alone to keep every counter independent of the state
  assign reset_window_o = reset_mismatch_i || flags_q.reset_after;

  always_comb begin
    events_d = mismatch_i;
    if (reset_window_o) begin
      events_d = '0;
      events_d[KK_UNIT_MONITOR] = 1'b1;
    end
  end

  kk_tmr_reg #(
      .T(logic [KK_NUM_UNITS-1:0])
  ) u_events (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (events_d),
      .q_o       (seu_event_o),
      .mismatch_o(event_mismatch)
  );

  // record watchdog
  assign idle_restart = boundary_i || !record_mode_i;
  assign expired = frame_en_i && !idle_restart && idle_frames == IdleWidth'(WatchdogFrames - 1);

  kk_tmr_counter #(
      .WIDTH    (IdleWidth),
      .MAX_VALUE(IdleWidth'(WatchdogFrames - 1)),
      .SATURATE (1'b0)
  ) u_idle (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (idle_restart),
      .load_i      (1'b0),
      .load_value_i('0),
      .inc_i       (frame_en_i),
      .q_o         (idle_frames),
      .mismatch_o  (idle_mismatch)
  );

  // alarm
  // an event in the cycle of a clear sets the alarm again to avoid losing it
  always_comb begin
    flags_d.reset_after = reset_mismatch_i;
    flags_d.watchdog = expired;
    flags_d.alarm = (flags_q.alarm && !alarm_clear_i) || (|seu_event_o) || flags_q.watchdog;
  end

  kk_tmr_reg #(
      .T(flags_t)
  ) u_flags (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (flags_d),
      .q_o       (flags_q),
      .mismatch_o(flags_mismatch)
  );

  assign watchdog_o  = flags_q.watchdog;
  assign seu_alarm_o = flags_q.alarm;
  assign mismatch_o  = event_mismatch || idle_mismatch || flags_mismatch;

  logic unused_cfg;
  assign unused_cfg = CFG.channels == '0;

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  a_watchdog_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) watchdog_o |=> !watchdog_o);

  a_watchdog_record_mode :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) watchdog_o |-> $past(record_mode_i));

  a_alarm_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      seu_alarm_o && !alarm_clear_i |=> seu_alarm_o);

  a_reset_window :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      reset_window_o |=> seu_event_o == KK_NUM_UNITS'(1) << KK_UNIT_MONITOR);

  a_alarm_cause :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) $rose(
      seu_alarm_o
  ) |-> $past(
      |seu_event_o || watchdog_o
  ));
`endif

endmodule

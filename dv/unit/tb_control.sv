`include "tb_common.svh"

`define TB_CHECK(COND, TEXT) \
  begin \
    checks++; \
    if (!(COND)) begin \
      report(TEXT); \
    end \
  end

// the reference model mixes int, longint and bus widths on purpose, its per-cycle process
// updates model state with blocking assignments on the falling edge, stimulus variables start
// from declared values, some returned status and index variables go unused, and that process
// also drives the reset nets
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET
module tb_control;

  import kk_pkg::*;

  localparam kk_cfg_t Cfg = KK_CFG_DEFAULT;
  localparam int unsigned ShortOrbit = 7;
  localparam kk_cfg_t CfgShort = '{
      channels: 24,
      region_bytes: 1024,
      lock_count: 8,
      unlock_threshold: 8,
      unlock_window: 64,
      orbit_length: ShortOrbit,
      max_burst: 128
  };
  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned FrameCycles = 9;
  localparam int unsigned FcDelay = 4;
  localparam int unsigned ExecDelay = 10;
  localparam int unsigned QueueDepth = 6;
  localparam int unsigned StoredWord = QueueDepth;
  localparam int unsigned StatusBytes = 7;
  localparam int unsigned LeadFrames = 16;
  localparam int unsigned WatchdogFrames = 16;
  localparam longint unsigned CycleLimit = 1_500_000;
  localparam int unsigned MaxReports = 30;

  // spec values typed in from the register map
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrVersion = 16'h0001;
  localparam logic [15:0] AddrBuild = 16'h0002;
  localparam logic [15:0] AddrControl = 16'h0004;
  localparam logic [15:0] AddrUpMode = 16'h0005;
  localparam logic [15:0] AddrInterval = 16'h0006;
  localparam logic [15:0] AddrDlControl = 16'h0007;
  localparam logic [15:0] AddrSchedStatus = 16'h0008;
  localparam logic [15:0] AddrDlStatus = 16'h0009;
  localparam logic [15:0] AddrSeuStatus = 16'h000A;
  localparam logic [15:0] AddrUpCode = 16'h000B;
  localparam logic [15:0] AddrUpSwitch = 16'h000C;
  localparam logic [15:0] AddrSuppressKeep = 16'h000D;
  localparam logic [15:0] VersionValue = 16'h0105;
  localparam logic [15:0] AddrCounters = 16'h0010;
  localparam logic [15:0] AddrSeu = 16'h0020;
  localparam logic [15:0] AddrChannels = 16'h0100;
  localparam logic [15:0] AddrCheckControl = 16'h0030;
  localparam logic [15:0] AddrCheckPatternHi = 16'h0031;
  localparam logic [15:0] AddrCheckPatternLo = 16'h0032;
  localparam logic [15:0] AddrCheckMask = 16'h0033;
  localparam logic [15:0] AddrCheckStatus = 16'h0034;
  localparam logic [15:0] AddrCheckCounters = 16'h0038;
  localparam logic [15:0] AddrClkmonControl = 16'h0040;
  localparam logic [15:0] AddrClkmonEdgeRef = 16'h0041;
  localparam logic [15:0] AddrClkmonEdgeLimit = 16'h0042;
  localparam logic [15:0] AddrClkmonOffsetRef = 16'h0043;
  localparam logic [15:0] AddrClkmonOffsetLimit = 16'h0044;
  localparam logic [15:0] AddrClkmonStatus = 16'h0045;
  localparam logic [15:0] AddrClkmonEdgePhase = 16'h0046;
  localparam logic [15:0] AddrClkmonEdgeRange = 16'h0047;
  localparam logic [15:0] AddrClkmonOffset = 16'h0048;
  localparam logic [15:0] AddrClkmonOffsetRange = 16'h0049;
  localparam logic [15:0] AddrClkmonHeldWindow = 16'h004A;
  localparam logic [15:0] AddrClkmonCommand = 16'h004B;
  localparam logic [15:0] AddrClkmonBins = 16'h0050;
  localparam logic [15:0] AddrClkmonCounters = 16'h0060;
  localparam logic [15:0] AddrBcastControl = 16'h0070;
  localparam logic [15:0] AddrBcastBunch = 16'h0071;
  localparam logic [15:0] AddrBcastLaunch = 16'h0072;
  localparam logic [15:0] AddrBcastMaskLow = 16'h0073;
  localparam logic [15:0] AddrBcastMaskHigh = 16'h0074;
  localparam logic [15:0] AddrBcastStart = 16'h0075;
  localparam logic [15:0] AddrBcastStatus = 16'h0076;
  localparam logic [15:0] AddrBcastSent = 16'h0077;
  localparam logic [15:0] AddrBcastRefused = 16'h0078;
  localparam logic [15:0] AddrBcastData = 16'h0080;
  localparam int unsigned BcastWords = 16;
  localparam int unsigned ClkmonBins = 9;
  localparam int unsigned ClkmonCounters = 6;
  localparam int unsigned NumCounters = 13;
  localparam int unsigned NumUnits = 15;
  localparam int unsigned CheckCounters = 8;
  localparam int unsigned CntDlCorrected = 0;
  localparam int unsigned CntScCrc = 2;
  localparam int unsigned CntScAbort = 3;
  localparam int unsigned CntScDuplicate = 4;
  localparam int unsigned CntScLost = 5;
  localparam int unsigned UnitFc = 8;
  localparam int unsigned UnitSc = 9;
  localparam int unsigned UnitRegfile = 10;
  localparam int unsigned UnitMonitor = 11;
  localparam int unsigned UnitCheck = 12;
  localparam int unsigned UnitClkmon = 13;
  localparam int unsigned UnitBcast = 14;
  localparam int unsigned ChannelCounters = 4;
  localparam int unsigned SuppressChannel = Channels - 1;
  localparam logic [15:0] AddrSuppressed = AddrChannels + 16'(16 * SuppressChannel) + 16'd11;

  typedef struct packed {
    logic [15:0] word;
    logic        good;
    logic        locked;
    logic [7:0]  gap;
  } tx_t;

  typedef struct packed {
    logic [4:0]      length;
    logic [7:0][7:0] bytes;
  } msg_t;

  typedef struct packed {
    logic [7:0]  seq;
    logic [3:0]  cmd;
    logic [15:0] addr;
    logic [15:0] data;
  } request_t;

  typedef struct packed {
    kk_fc_t      fc;
    logic [23:0] user;
    logic        user_valid;
    logic        locked;
  } fc_out_t;

  // CHECK_CONTROL bits 3:0, the pattern and the word mask
  typedef struct packed {
    logic [3:0]  control;
    logic [31:0] pattern;
    logic [8:0]  mask;
  } check_config_t;

  typedef struct packed {
    longint unsigned cycle;
    logic [7:0]      clear;
  } clear_log_t;

  // clock-phase monitor settings, as the shadow registers hold them
  typedef struct packed {
    logic       edge_enable;
    logic       offset_enable;
    logic [3:0] window_exp;
    logic [3:0] edge_ref;
    logic [2:0] edge_limit;
    logic [6:0] offset_ref;
    logic [5:0] offset_limit;
  } clkmon_config_t;

  // release, alarm clear, edge and offset range clears, counter clears
  typedef struct packed {
    longint unsigned cycle;
    logic [9:0]      pulses;
  } clkmon_log_t;

  // broadcast registers as read back, the two counters and the abort expected in this cycle
  typedef struct packed {
    logic [15:0]       control;
    logic [11:0]       bunch;
    logic [3:0]        launch;
    logic [31:0]       mask;
    logic [15:0][15:0] data;
    logic [15:0]       sent;
    logic [15:0]       refused;
    logic              abort_request;
  } bcast_model_t;

  // outcome of one access to the broadcast registers
  typedef struct packed {
    logic [7:0] status;
    logic       refused;
    logic       sent_clear;
    logic       refused_clear;
    logic       abort_request;
  } bcast_events_t;

  localparam bcast_model_t BcastReset = '{control: 16'h0001, default: '0};

  localparam clkmon_config_t ClkmonReset = '{
      edge_enable: 1'b0,
      offset_enable: 1'b0,
      window_exp: 4'd0,
      edge_ref: 4'd0,
      edge_limit: 3'd4,
      offset_ref: 7'd0,
      offset_limit: 6'd36
  };

  typedef enum int {
    M_WAIT,
    M_ARMED,
    M_ADDRESS,
    M_DATA,
    M_CHECK
  } model_state_e;

  // clock, reset and frame enable
  logic clk = 1'b0;
  always #5 clk = ~clk;

  kk_rst_t rst_n = '1;
  logic rst_vote_n;
  assign rst_vote_n = (rst_n[0] & rst_n[1]) | (rst_n[0] & rst_n[2]) | (rst_n[1] & rst_n[2]);

  logic frame_en = 1'b0;
  kk_dl_fields_t fields = '0;

  // units under test
  kk_fc_t fc;
  logic [11:0] bcnt;
  logic [23:0] dl_user;
  logic dl_user_valid;
  logic dl_locked;
  logic fc_mismatch;
  logic [3:0] bcnt_step;
  kk_fc_t fc_short;
  logic [11:0] bcnt_short;
  logic [23:0] dl_user_short;
  logic dl_user_valid_short;
  logic dl_locked_short;
  logic fc_short_mismatch;
  logic [3:0] bcnt_step_short;

  kk_fc_timing #(
      .CFG(Cfg)
  ) u_fc (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fields_i       (fields),
      .fc_o           (fc),
      .bcnt_o         (bcnt),
      .bcnt_step_o    (bcnt_step),
      .dl_user_o      (dl_user),
      .dl_user_valid_o(dl_user_valid),
      .dl_locked_o    (dl_locked),
      .mismatch_o     (fc_mismatch)
  );

  kk_fc_timing #(
      .CFG(CfgShort)
  ) u_fc_short (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fields_i       (fields),
      .fc_o           (fc_short),
      .bcnt_o         (bcnt_short),
      .bcnt_step_o    (bcnt_step_short),
      .dl_user_o      (dl_user_short),
      .dl_user_valid_o(dl_user_valid_short),
      .dl_locked_o    (dl_locked_short),
      .mismatch_o     (fc_short_mismatch)
  );

  kk_reg_req_t reg_req;
  kk_reg_rsp_t reg_rsp;
  logic prio_valid;
  logic [2:0] prio_count;
  kk_prio_msg_t prio_msg;
  logic prio_pop = 1'b0;
  logic status_locked = 1'b0;
  logic status_alarm = 1'b0;
  logic status_clock = 1'b0;
  logic sc_crc_error;
  logic sc_abort;
  logic sc_duplicate;
  logic sc_lost;
  logic sc_mismatch;
  kk_reg2hw_t reg2hw;
  kk_ch_reg2hw_t [Channels-1:0] ch_reg2hw;
  kk_hw2reg_t hw2reg;
  kk_ch_hw2reg_t [Channels-1:0] ch_hw2reg = '0;
  logic regfile_mismatch;
  logic [NumCounters-1:0] hw_counter_event = '0;
  logic [NumUnits-1:0] hw_seu_event = '0;
  logic [NumUnits-1:0] seu_event_in;
  kk_hw2reg_t hw_status = '0;
  kk_code_state_t code_state = '0;
  kk_chk_reg2hw_t chk_reg2hw;
  kk_chk_hw2reg_t chk_status = '0;
  kk_clkmon_reg2hw_t clkmon_reg2hw;
  kk_clkmon_hw2reg_t clkmon_status = '0;
  kk_bcast_reg2hw_t bcast_reg2hw;
  kk_bcast_hw2reg_t bcast_status = '0;

  kk_sc_agent #(
      .CFG  (Cfg),
      .REQ_T(kk_reg_req_t),
      .RSP_T(kk_reg_rsp_t)
  ) u_agent (
      .clk_i            (clk),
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
      .dl_locked_i      (status_locked),
      .seu_alarm_i      (status_alarm),
      .clock_alarm_i    (status_clock),
      .code_state_i     (code_state),
      .crc_error_o      (sc_crc_error),
      .abort_o          (sc_abort),
      .duplicate_o      (sc_duplicate),
      .lost_o           (sc_lost),
      .mismatch_o       (sc_mismatch)
  );

  // counter events wired as at the top, the rest driven here
  always_comb begin
    hw2reg = hw_status;
    hw2reg.counter_event = hw_counter_event;
    hw2reg.counter_event[CntScCrc] = sc_crc_error;
    hw2reg.counter_event[CntScAbort] = sc_abort;
    hw2reg.counter_event[CntScDuplicate] = sc_duplicate;
    hw2reg.counter_event[CntScLost] = sc_lost;
    hw2reg.seu_event = seu_event_in;
    hw2reg.code_state = code_state;
  end

  kk_regfile #(
      .CFG  (Cfg),
      .REQ_T(kk_reg_req_t),
      .RSP_T(kk_reg_rsp_t)
  ) u_regs (
      .clk_i          (clk),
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
      .chk_hw2reg_i   (chk_status),
      .clkmon_hw2reg_i(clkmon_status),
      .bcast_hw2reg_i (bcast_status),
      .mismatch_o     (regfile_mismatch)
  );

  logic [NumUnits-1:0] mon_mismatch = '0;
  logic mon_boundary = 1'b0;
  logic mon_record = 1'b1;
  logic mon_clear = 1'b0;
  logic [NumUnits-1:0] loop_mismatch;
  logic [NumUnits-1:0] mon_mismatch_in;
  logic mon_clear_in;
  logic [NumUnits-1:0] mon_seu_event;
  logic mon_watchdog;
  logic mon_alarm;
  logic mon_reset_mismatch;
  logic mon_reset_window;
  logic monitor_mismatch;

  assign mon_reset_mismatch = rst_n[0] != rst_n[1] || rst_n[1] != rst_n[2];

  // in loop mode the monitor watches the units here and feeds their counters, as at the top
  // the check unit is not built here, so its disagreement is driven directly
  bit seu_loop = 1'b0;
  logic check_mismatch = 1'b0;

  always_comb begin
    loop_mismatch = '0;
    loop_mismatch[UnitFc] = fc_mismatch;
    loop_mismatch[UnitSc] = sc_mismatch;
    loop_mismatch[UnitRegfile] = regfile_mismatch;
    loop_mismatch[UnitMonitor] = monitor_mismatch;
    loop_mismatch[UnitCheck] = check_mismatch;
  end

  assign mon_mismatch_in = seu_loop ? loop_mismatch : mon_mismatch;
  assign mon_clear_in = mon_clear || seu_loop && reg2hw.alarm_clear;

  kk_seu_monitor #(
      .CFG(Cfg)
  ) u_monitor (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .frame_en_i   (frame_en),
      .mismatch_i   (mon_mismatch_in),
      .boundary_i   (mon_boundary),
      .record_mode_i(mon_record),
      .alarm_clear_i   (mon_clear_in),
      .reset_mismatch_i(mon_reset_mismatch),
      .seu_event_o     (mon_seu_event),
      .watchdog_o      (mon_watchdog),
      .seu_alarm_o     (mon_alarm),
      .reset_window_o  (mon_reset_window),
      .mismatch_o      (monitor_mismatch)
  );

  assign seu_event_in = seu_loop ? mon_seu_event : hw_seu_event;

  // random source, the same on every simulator
  int unsigned rng_state = 32'h1;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return rand32() % limit;
  endfunction

  function automatic bit chance(int unsigned num, int unsigned den);
    return below(den) < num;
  endfunction

  // CRC-8 (0x07, init 0xFF), bit-serial
  function automatic logic [7:0] ref_crc8(input logic [7:0] data[6]);
    logic [7:0] crc;
    logic feedback;
    crc = 8'hFF;
    for (int i = 0; i < 6; i++) begin
      for (int b = 7; b >= 0; b--) begin
        feedback = crc[7] ^ data[i][b];
        crc = {crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
      end
    end
    return crc;
  endfunction

  function automatic logic [7:0] ref_crc8_string(string text);
    logic [7:0] crc;
    logic feedback;
    crc = 8'hFF;
    for (int i = 0; i < text.len(); i++) begin
      for (int b = 7; b >= 0; b--) begin
        feedback = crc[7] ^ text[i][b];
        crc = {crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
      end
    end
    return crc;
  endfunction

  function automatic logic [7:0] request_crc(request_t r);
    logic [7:0] data[6];
    data[0] = {4'hA, r.cmd};
    data[1] = r.seq;
    data[2] = r.addr[15:8];
    data[3] = r.addr[7:0];
    data[4] = r.data[15:8];
    data[5] = r.data[7:0];
    return ref_crc8(data);
  endfunction

  // bookkeeping
  longint unsigned cycle = 0;
  longint unsigned total_cycles = 0;
  int errors = 0;
  longint unsigned checks = 0;
  int tests_passed = 0;
  int tests_failed = 0;
  int test_errors_at_start = 0;
  string test_name = "";

  task automatic report(string text);
    errors++;
    if (errors <= MaxReports) begin
      $display("ERROR: [%s] cycle %0d: %s", test_name, cycle, text);
    end
  endtask

  task automatic begin_test(string name);
    test_name = name;
    test_errors_at_start = errors;
  endtask

  task automatic end_test();
    if (errors == test_errors_at_start) begin
      tests_passed++;
      $display("PASS %s", test_name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", test_name, errors - test_errors_at_start);
    end
  endtask

  task automatic expect_true(bit condition, string text);
    checks++;
    if (!condition) begin
      report(text);
    end
  endtask

  // stimulus knobs, written by the scenario on rising edges
  tx_t tx_q[$];
  int reset_hold = 0;
  int glitch_net = -1;
  bit in_reset = 1'b1;
  bit pop_enable = 1'b1;
  bit hw_random = 1'b0;
  bit hw_saturate = 1'b0;
  bit suppress_saturate = 1'b0;
  bit suppress_on_exec = 1'b0;
  int suppress_pulse = -1;
  bit event_on_exec = 1'b0;
  bit pop_on_exec = 1'b0;
  bit pop_anytime = 1'b0;
  bit bc0_enable = 1'b1;
  bit random_fields = 1'b1;
  bit monitor_random = 1'b0;
  int align_phase = -1;
  bit record_mode = 1'b1;
  bit boundary_request = 1'b0;
  bit clear_request = 1'b0;
  int glitch_recent = 0;
  bit upset_active = 1'b0;
  bit check_mismatch_at[longint unsigned];

  msg_t popped[$];
  longint unsigned popped_cycle[$];
  longint unsigned access_cycle[$];
  bit alarm_trace[longint unsigned];
  longint unsigned reset_split_cycle[$];
  int unsigned sc_mismatch_cycles = 0;
  msg_t none[$];
  longint unsigned inject_once_cycle[$];
  clear_log_t counter_clear_log[$];
  clkmon_log_t clkmon_log[$];
  logic [15:0] clkmon_gaps[6] = '{16'h004C, 16'h004F, 16'h0059, 16'h005F, 16'h0066, 16'h006F};

  // reference model of the agent, queue, register file, fast commands and monitor
  model_state_e m_state;
  request_t m_req;
  bit m_exec_valid;
  longint unsigned m_exec_cycle;
  request_t m_exec_req;
  bit m_stored_valid;
  request_t m_stored_req;
  msg_t m_stored_msg;
  msg_t m_queue[$];
  int m_fresh_position;
  longint unsigned m_fresh_cycle;
  bit m_lost_carry;
  int unsigned m_timer;
  int unsigned m_frame;
  int unsigned m_status_seq;
  logic m_up_code;
  kk_code_state_t m_sched;
  kk_code_state_t m_sched_after;
  bit m_sched_load;
  kk_code_state_t after_trace[int unsigned];

  logic [1:0] m_mode_shadow;
  logic [15:0] m_interval_shadow;
  logic [15:0] m_interval_active;
  logic m_prbs;
  logic [1:0] m_suppress_keep;
  logic [2:0] m_pulse;
  logic m_ch_enable[Channels];
  logic m_ch_suppress[Channels];
  logic [7:0] m_ch_burst[Channels];
  logic [7:0] m_ch_count[Channels];
  logic [1:0] m_ch_pulse[Channels];
  int unsigned m_counter[NumCounters];
  int unsigned m_seu[NumUnits];
  int unsigned m_ch_counter[Channels][ChannelCounters];
  check_config_t m_check_shadow;
  check_config_t m_check_active;
  check_config_t m_check_shadow_before;
  clkmon_config_t m_clkmon_shadow;
  clkmon_config_t m_clkmon_active;
  clkmon_config_t m_clkmon_shadow_before;
  bcast_model_t m_bcast;

  fc_out_t m_fc_pending[longint unsigned];
  fc_out_t m_fc_out;
  int unsigned m_bcnt;
  int unsigned m_phase;
  int unsigned m_bcnt_short;
  int unsigned m_phase_short;

  logic [NumUnits-1:0] m_mon_event;
  bit m_mon_watchdog;
  bit m_mon_alarm;
  bit m_mon_reset_after;
  int unsigned m_mon_idle;

  int unsigned m_total[4];
  int unsigned m_total_history[3][4];
  int unsigned dut_total[4];
  int unsigned stat_total[4];
  int unsigned bcnt_wraps;
  int unsigned bcnt_short_wraps;
  int unsigned watchdog_events;
  int unsigned double_drops;
  int unsigned pop_meets_full;
  int unsigned dut_watchdogs;
  logic [1:0] m_mode_shadow_before;
  logic [15:0] m_interval_shadow_before;

  // stand-in for the code schedule, by the steps of Code changes, or random states
  bit sched_random = 1'b0;

  function automatic kk_code_state_t schedule_reset();
    kk_code_state_t s;
    s = '0;
    s.frame_number = 16'hFFFF;
    return s;
  endfunction

  function automatic kk_code_state_t schedule_step(kk_code_state_t s, logic requested,
                                                   bit record);
    s.frame_number = s.frame_number + 16'd1;
    if (sched_random) begin
      s.code = kk_up_code_e'(chance(1, 2));
      s.pending = chance(1, 2);
      s.pending_code = kk_up_code_e'(chance(1, 2));
      s.switch_frame = 16'(rand32());
      return s;
    end
    if (s.pending && s.frame_number == s.switch_frame) begin
      s.code = s.pending_code;
      s.pending = 1'b0;
      s.pending_code = KK_CODE_STANDARD;
      s.switch_frame = '0;
    end
    if (!s.pending && record && requested != s.code) begin
      s.pending = 1'b1;
      s.pending_code = kk_up_code_e'(requested);
      s.switch_frame = s.frame_number + 16'(LeadFrames);
    end
    return s;
  endfunction

  task automatic model_reset();
    m_state = M_WAIT;
    m_req = '0;
    m_exec_valid = 1'b0;
    m_exec_cycle = 0;
    m_exec_req = '0;
    m_stored_valid = 1'b0;
    m_stored_req = '0;
    m_stored_msg = '0;
    m_queue.delete();
    m_fresh_position = -1;
    m_fresh_cycle = 0;
    m_lost_carry = 1'b0;
    m_timer = 0;
    m_frame = 0;
    m_status_seq = 0;
    m_up_code = 1'b0;
    m_sched = schedule_reset();
    m_sched_after = m_sched;
    m_sched_load = 1'b0;
    m_mode_shadow = 2'd0;
    m_interval_shadow = 16'd1024;
    m_interval_active = 16'd1024;
    m_prbs = 1'b0;
    m_suppress_keep = '0;
    m_pulse = '0;
    m_check_shadow = '0;
    m_check_active = '0;
    m_clkmon_shadow = ClkmonReset;
    m_clkmon_active = ClkmonReset;
    m_bcast = BcastReset;
    for (int c = 0; c < Channels; c++) begin
      m_ch_enable[c] = 1'b1;
      m_ch_suppress[c] = 1'b0;
      m_ch_burst[c]  = 8'd128;
      m_ch_count[c]  = 8'd1;
      m_ch_pulse[c]  = '0;
      for (int k = 0; k < ChannelCounters; k++) begin
        m_ch_counter[c][k] = 0;
      end
    end
    for (int i = 0; i < NumCounters; i++) begin
      m_counter[i] = 0;
    end
    for (int u = 0; u < NumUnits; u++) begin
      m_seu[u] = 0;
    end
    m_fc_pending.delete();
    m_fc_out = '0;
    m_bcnt = 0;
    m_phase = 0;
    m_bcnt_short = 0;
    m_phase_short = 0;
    m_mon_event = '0;
    m_mon_watchdog = 1'b0;
    m_mon_alarm = 1'b0;
    m_mon_reset_after = 1'b0;
    m_mon_idle = 0;
    for (int e = 0; e < 4; e++) begin
      m_total[e]   = 0;
      dut_total[e] = 0;
      for (int h = 0; h < 3; h++) begin
        m_total_history[h][e] = 0;
      end
    end
  endtask

  // register reads and writes as the register map defines them
  function automatic bit channel_address(logic [15:0] addr, output int channel, output int offset);
    channel = 0;
    offset  = 0;
    if (addr < AddrChannels || addr >= AddrChannels + 16'(16 * Channels)) begin
      return 1'b0;
    end
    channel = int'((addr - AddrChannels) / 16);
    offset  = int'(addr % 16);
    return offset <= 11;
  endfunction

  // UP_CODE bits 0 and 8 to 10, and UP_SWITCH
  function automatic logic [15:0] up_code_value(logic requested, kk_code_state_t s);
    return 16'(requested) | (16'(s.code == KK_CODE_FEC8) << 8) | (16'(s.pending) << 9) |
        (16'(s.pending && s.pending_code == KK_CODE_FEC8) << 10);
  endfunction

  function automatic logic [15:0] up_switch_value(kk_code_state_t s);
    return s.pending ? s.switch_frame : 16'h0000;
  endfunction

  // CHECK_STATUS: 0 locked, 1 code, 2 active, 7:4 phase
  function automatic logic [15:0] check_status_value(kk_chk_hw2reg_t s);
    return 16'(s.locked) | (16'(s.code == KK_CODE_FEC8) << 1) | (16'(s.active) << 2) |
        (16'(s.phase) << 4);
  endfunction

  function automatic check_config_t check_active_view();
    check_config_t view;
    view.control = {chk_reg2hw.prbs_check, chk_reg2hw.inject_every, chk_reg2hw.source,
                    chk_reg2hw.enable};
    view.pattern = chk_reg2hw.pattern;
    view.mask = chk_reg2hw.mask;
    return view;
  endfunction

  function automatic clkmon_config_t clkmon_active_view();
    return
    '{
        edge_enable: clkmon_reg2hw.edge_enable,
        offset_enable: clkmon_reg2hw.offset_enable,
        window_exp: clkmon_reg2hw.window_exp,
        edge_ref: clkmon_reg2hw.edge_ref,
        edge_limit: clkmon_reg2hw.edge_limit,
        offset_ref: clkmon_reg2hw.offset_ref,
        offset_limit: clkmon_reg2hw.offset_limit
    }
    ;
  endfunction

  function automatic logic [9:0] clkmon_pulse_view();
    return {
      clkmon_reg2hw.counter_clear,
      clkmon_reg2hw.offset_range_clear,
      clkmon_reg2hw.edge_range_clear,
      clkmon_reg2hw.alarm_clear,
      clkmon_reg2hw.release_held
    };
  endfunction

  // clock-phase registers by the bit positions of the register map
  function automatic bit clkmon_read(logic [15:0] addr, output logic [15:0] value);
    kk_clkmon_hw2reg_t s;
    s = clkmon_status;
    value = '0;
    case (addr)
      AddrClkmonControl:
      value = 16'(m_clkmon_shadow.edge_enable) | (16'(m_clkmon_shadow.offset_enable) << 1) |
          (16'(m_clkmon_shadow.window_exp) << 4);
      AddrClkmonEdgeRef: value = 16'(m_clkmon_shadow.edge_ref);
      AddrClkmonEdgeLimit: value = 16'(m_clkmon_shadow.edge_limit);
      AddrClkmonOffsetRef: value = 16'(m_clkmon_shadow.offset_ref);
      AddrClkmonOffsetLimit: value = 16'(m_clkmon_shadow.offset_limit);
      AddrClkmonStatus:
      value = 16'(s.edge_alarm) | (16'(s.offset_alarm) << 1) | (16'(s.fault_alarm) << 2) |
          (16'(s.held) << 3) | (16'(s.settled_valid) << 4) | (16'(s.edge_range.valid) << 5) |
          (16'(s.offset_range.valid) << 6) | (16'(s.offset_valid) << 7) |
          (16'(s.held_exp) << 12);
      AddrClkmonEdgePhase:
      value = 16'({s.edge_diff}) | (16'(s.edge_cycle) << 4) | (16'(s.settled_cycle) << 8);
      AddrClkmonEdgeRange:
      value = 16'({s.edge_range.minimum}) | (16'({s.edge_range.maximum}) << 8);
      AddrClkmonOffset: value = 16'({s.offset_diff}) | (16'(s.offset) << 8);
      AddrClkmonOffsetRange:
      value = 16'({s.offset_range.minimum}) | (16'({s.offset_range.maximum}) << 8);
      AddrClkmonHeldWindow: value = s.held_window;
      AddrClkmonCommand: value = '0;
      default: begin
        if (addr >= AddrClkmonBins && addr < AddrClkmonBins + 16'(ClkmonBins)) begin
          value = s.held_bins[addr-AddrClkmonBins];
        end else if (addr >= AddrClkmonCounters && addr < AddrClkmonCounters + 16'(ClkmonCounters))
        begin
          value = s.counter[addr-AddrClkmonCounters];
        end else begin
          return 1'b0;
        end
      end
    endcase
    return 1'b1;
  endfunction

  function automatic bit model_read(logic [15:0] addr, output logic [15:0] value);
    int channel;
    int offset;
    value = '0;
    if (addr == AddrId) begin
      value = 16'h4B46;
    end else if (addr == AddrVersion) begin
      value = VersionValue;
    end else if (addr == AddrBuild) begin
      value = 16'(Channels) | (16'd10 << 8);
    end else if (addr == AddrControl) begin
      value = '0;
    end else if (addr == AddrUpMode) begin
      value = 16'(m_mode_shadow);
    end else if (addr == AddrInterval) begin
      value = m_interval_shadow;
    end else if (addr == AddrDlControl) begin
      value = 16'(m_prbs);
    end else if (addr == AddrSchedStatus) begin
      value = 16'(hw_status.active_channel) | (16'(hw_status.active_valid) << 5) |
          (16'(hw_status.saved_channel) << 8) | (16'(hw_status.saved_valid) << 13) |
          (16'(hw_status.prio_reset_pending) << 14);
    end else if (addr == AddrDlStatus) begin
      value = 16'(hw_status.dl_locked) | (16'(hw_status.dl_offset) << 1);
    end else if (addr == AddrSeuStatus) begin
      value = 16'(hw_status.seu_alarm);
    end else if (addr == AddrUpCode) begin
      value = up_code_value(m_up_code, m_sched);
    end else if (addr == AddrUpSwitch) begin
      value = up_switch_value(m_sched);
    end else if (addr == AddrSuppressKeep) begin
      value = 16'(m_suppress_keep);
    end else if (addr >= AddrCounters && addr < AddrCounters + 16'(NumCounters)) begin
      value = 16'(m_counter[addr-AddrCounters]);
    end else if (addr >= AddrSeu && addr < AddrSeu + 16'(NumUnits)) begin
      value = 16'(m_seu[addr-AddrSeu]);
    end else if (addr == AddrCheckControl) begin
      value = 16'(m_check_shadow.control);
    end else if (addr == AddrCheckPatternHi) begin
      value = m_check_shadow.pattern[31:16];
    end else if (addr == AddrCheckPatternLo) begin
      value = m_check_shadow.pattern[15:0];
    end else if (addr == AddrCheckMask) begin
      value = 16'(m_check_shadow.mask);
    end else if (addr == AddrCheckStatus) begin
      value = check_status_value(chk_status);
    end else if (addr >= AddrCheckCounters && addr < AddrCheckCounters + 16'(CheckCounters)) begin
      value = chk_status.counter[addr-AddrCheckCounters];
    end else if (addr >= AddrClkmonControl && addr < AddrClkmonCounters + 16'h0010) begin
      return clkmon_read(addr, value);
    end else if (addr >= AddrBcastControl && addr < AddrBcastData + 16'(BcastWords)) begin
      return bcast_read(addr, value);
    end else if (channel_address(addr, channel, offset)) begin
      case (offset)
        0: value = 16'(m_ch_enable[channel]) | (16'(m_ch_suppress[channel]) << 2);
        1:
        value = 16'(ch_hw2reg[channel].pending) | (16'(ch_hw2reg[channel].overflow) << 1) |
            (16'(ch_hw2reg[channel].in_transfer) << 2) |
            (16'(ch_hw2reg[channel].reset_pending) << 3);
        2: value = 16'(ch_hw2reg[channel].burst_active);
        3: value = 16'(ch_hw2reg[channel].count_active);
        4: value = 16'(m_ch_count[channel]);
        5: value = 16'(m_ch_burst[channel]);
        6, 7, 8: value = 16'(m_ch_counter[channel][offset-6]);
        9: value = ch_hw2reg[channel].read_ptr;
        10: value = ch_hw2reg[channel].commit_ptr;
        default: value = 16'(m_ch_counter[channel][3]);
      endcase
    end else begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // outputs for the current cycle from the model state
  function automatic bit exec_now(output bit duplicate);
    duplicate = m_stored_valid && m_stored_req == m_exec_req;
    return m_exec_valid && m_exec_cycle == cycle;
  endfunction

  task automatic check_outputs();
    bit duplicate;
    bit executing;
    fc_out_t expected_fc;
    logic [2:0] pulse;
    bit check_write;
    logic expected_once;
    logic [CheckCounters-1:0] expected_clear;
    logic [9:0] expected_clkmon;

    // fast commands
    expected_fc = m_fc_out;
    `TB_CHECK(
        fc == expected_fc.fc && dl_user == expected_fc.user && dl_user_valid == expected_fc.user_valid && dl_locked == expected_fc.locked,
        $sformatf("fast command output %h/%h/%b/%b, expected %h/%h/%b/%b", fc, dl_user,
                  dl_user_valid, dl_locked, expected_fc.fc, expected_fc.user,
                  expected_fc.user_valid, expected_fc.locked))
    `TB_CHECK(
        fc_short == expected_fc.fc && dl_user_short == expected_fc.user && dl_user_valid_short == expected_fc.user_valid && dl_locked_short == expected_fc.locked,
        "short-orbit unit output differs")
    `TB_CHECK(bcnt == 12'(m_bcnt), $sformatf("bcnt %0d, expected %0d", bcnt, m_bcnt))
    `TB_CHECK(bcnt_short == 12'(m_bcnt_short), $sformatf("short bcnt %0d, expected %0d",
                                                         bcnt_short, m_bcnt_short))

    // register access
    executing = exec_now(duplicate);
    if (executing && !duplicate) begin
      `TB_CHECK(
          reg_req.valid && reg_req.write == (m_exec_req.cmd == 4'h1) && reg_req.addr == m_exec_req.addr && reg_req.wdata == m_exec_req.data,
          $sformatf("register request %p, expected access to %h", reg_req, m_exec_req.addr))
    end else begin
      `TB_CHECK(!reg_req.valid, "register request outside the access cycle")
    end

    // priority queue head
    `TB_CHECK(prio_count == 3'(m_queue.size()), $sformatf("prio_count %0d, model holds %0d",
                                                          prio_count, m_queue.size()))
    `TB_CHECK(prio_valid == (m_queue.size() != 0), $sformatf("prio_valid %b, model holds %0d",
                                                             prio_valid, m_queue.size()))
    if (prio_valid && m_queue.size() != 0) begin
      `TB_CHECK(prio_msg.length == m_queue[0].length,
                $sformatf("message length %0d, expected %0d", prio_msg.length, m_queue[0].length))
      for (int b = 0; b < 16; b++) begin
        logic [7:0] expected;
        expected = b < 8 && b < int'(m_queue[0].length) ? m_queue[0].bytes[b] : 8'h00;
        `TB_CHECK(prio_msg.bytes[b] == expected, $sformatf(
                  "message byte %0d is %h, expected %h", b, prio_msg.bytes[b], expected))
      end
    end

    // register outputs
    pulse = {reg2hw.core_reset, reg2hw.prio_reset, reg2hw.alarm_clear};
    `TB_CHECK(pulse == {m_pulse[0], m_pulse[1], m_pulse[2]},
              $sformatf("control pulses %b, expected %b", pulse, {
                        m_pulse[0], m_pulse[1], m_pulse[2]}))
    `TB_CHECK(reg2hw.up_mode == kk_up_mode_e'(m_mode_shadow),
              $sformatf("shadow mode %0d, expected %0d", reg2hw.up_mode, m_mode_shadow))
    `TB_CHECK(reg2hw.status_interval == m_interval_active,
              $sformatf("active interval %0d, expected %0d", reg2hw.status_interval,
                        m_interval_active))
    `TB_CHECK(reg2hw.prbs_check == m_prbs, "prbs_check differs")
    `TB_CHECK(reg2hw.suppress_keep == m_suppress_keep, $sformatf(
              "suppress_keep %0d, expected %0d", reg2hw.suppress_keep, m_suppress_keep))
    `TB_CHECK(reg2hw.up_code == kk_up_code_e'(m_up_code), $sformatf(
              "requested code %0d, expected %0d", reg2hw.up_code, m_up_code))

    // check unit outputs, pulses in the access cycle itself
    check_write = executing && !duplicate && m_exec_req.cmd == 4'h1;
    expected_once = check_write && m_exec_req.addr == AddrCheckControl && m_exec_req.data[8];
    expected_clear = '0;
    if (check_write && m_exec_req.addr >= AddrCheckCounters &&
        m_exec_req.addr < AddrCheckCounters + 16'(CheckCounters)) begin
      expected_clear[m_exec_req.addr-AddrCheckCounters] = 1'b1;
    end
    `TB_CHECK(check_active_view() == m_check_active,
              $sformatf("check active copies %p, expected %p", check_active_view(), m_check_active))
    `TB_CHECK(chk_reg2hw.inject_once == expected_once,
              $sformatf("inject_once %b, expected %b", chk_reg2hw.inject_once, expected_once))
    `TB_CHECK(chk_reg2hw.counter_clear == expected_clear,
              $sformatf("check counter clears %b, expected %b", chk_reg2hw.counter_clear,
                        expected_clear))

    // clock-phase outputs, pulses in the access cycle itself
    expected_clkmon = '0;
    if (check_write && m_exec_req.addr == AddrClkmonCommand) begin
      expected_clkmon[1:0] = m_exec_req.data[1:0];
    end
    expected_clkmon[2] = check_write && m_exec_req.addr == AddrClkmonEdgeRange;
    expected_clkmon[3] = check_write && m_exec_req.addr == AddrClkmonOffsetRange;
    if (check_write && m_exec_req.addr >= AddrClkmonCounters &&
        m_exec_req.addr < AddrClkmonCounters + 16'(ClkmonCounters)) begin
      expected_clkmon[4+m_exec_req.addr-AddrClkmonCounters] = 1'b1;
    end
    `TB_CHECK(clkmon_active_view() == m_clkmon_active,
              $sformatf("clock-phase active copies %p, expected %p", clkmon_active_view(),
                        m_clkmon_active))
    `TB_CHECK(clkmon_pulse_view() == expected_clkmon,
              $sformatf("clock-phase pulses %b, expected %b", clkmon_pulse_view(), expected_clkmon))
    check_bcast_outputs(check_write);
    for (int c = 0; c < Channels; c++) begin
      `TB_CHECK(
          ch_reg2hw[c].enable == m_ch_enable[c] &&
                      ch_reg2hw[c].suppress == m_ch_suppress[c] &&
                      ch_reg2hw[c].reset == m_ch_pulse[c][0] &&
                      ch_reg2hw[c].overflow_clear == m_ch_pulse[c][1] &&
                      ch_reg2hw[c].burst_shadow == m_ch_burst[c] &&
                      ch_reg2hw[c].count_shadow == m_ch_count[c],
          $sformatf("channel %0d outputs %p", c, ch_reg2hw[c]))
    end

    // copies disagree only around a single reset net pulse
    `TB_CHECK(
        glitch_recent > 0 || upset_active || !(fc_mismatch || fc_short_mismatch || sc_mismatch || regfile_mismatch || monitor_mismatch),
        "voted copies disagree without an injected fault")

    // monitor
    `TB_CHECK(
        mon_seu_event == m_mon_event && mon_watchdog == m_mon_watchdog && mon_alarm == m_mon_alarm && mon_reset_window == (mon_reset_mismatch || m_mon_reset_after),
        $sformatf("monitor %h/%b/%b, expected %h/%b/%b", mon_seu_event, mon_watchdog, mon_alarm,
                  m_mon_event, m_mon_watchdog, m_mon_alarm))
  endtask

  // (72,64) code as the register map gives it: weight-three bytes in ascending order for data
  // bits 0 to 55, 0x1F rotated left for data bits 56 to 63, unit columns for the check bits
  function automatic logic [7:0] ref_syndrome(kk_code_t flips);
    logic [7:0] columns[72];
    logic [7:0] syndrome;
    int n;
    n = 0;
    for (int value = 0; value < 256; value++) begin
      if ($countones(8'(value)) == 3) begin
        columns[n] = 8'(value);
        n++;
      end
    end
    for (int r = 0; r < 8; r++) begin
      columns[56+r] = 8'((16'h1F << r) | (16'h1F << r >> 8));
      columns[64+r] = 8'h01 << r;
    end
    syndrome = '0;
    for (int i = 0; i < 72; i++) begin
      if (flips[i]) syndrome ^= columns[i];
    end
    return syndrome;
  endfunction

  function automatic msg_t fresh_damage(msg_t message, int position);
    if (m_fresh_position == position && m_fresh_cycle == cycle) begin
      return damaged_message(message, '0);
    end
    return message;
  endfunction

  // one cycle of the reference
  task automatic model_step();
    bit duplicate;
    bit executing;
    int unsigned room;
    int unsigned start_size;
    int unsigned pushed;
    int drops;
    logic [2:0] next_pulse;
    logic [1:0] next_ch_pulse[Channels];
    bit counter_clear[NumCounters];
    bit seu_clear[NumUnits];
    bit ch_clear[Channels][ChannelCounters];
    bit events[4];
    msg_t reply;
    bit have_reply;
    fc_out_t issued;
    bit bc0;
    logic [NumUnits-1:0] seu_now;
    bcast_events_t bcast_events;

    for (int e = 0; e < 4; e++) begin
      events[e] = 1'b0;
    end
    for (int i = 0; i < NumCounters; i++) begin
      counter_clear[i] = 1'b0;
    end
    for (int u = 0; u < NumUnits; u++) begin
      seu_clear[u] = 1'b0;
    end
    next_pulse = '0;
    for (int c = 0; c < Channels; c++) begin
      next_ch_pulse[c] = '0;
      for (int k = 0; k < ChannelCounters; k++) begin
        ch_clear[c][k] = 1'b0;
      end
    end
    have_reply = 1'b0;
    reply = '0;
    bcast_events = '0;

    // code schedule at the enable, from the requested code before this cycle's write
    if (frame_en) begin
      m_sched_after = schedule_step(m_sched, m_up_code, m_mode_shadow_before == 2'd0);
      m_sched_load = 1'b1;
      after_trace[m_frame] = m_sched_after;
    end

    // request words
    if (fields.valid) begin
      case (m_state)
        M_WAIT: begin
          if (fields.good && fields.sc == 16'h0000) begin
            m_state = M_ARMED;
          end
        end
        M_ARMED: begin
          if (!fields.good) begin
            m_state = M_WAIT;
          end else if (fields.sc != 16'h0000) begin
            if (fields.sc[15:12] == 4'hA && (fields.sc[11:8] == 4'h1 || fields.sc[11:8] == 4'h2))
            begin
              m_state   = M_ADDRESS;
              m_req.seq = fields.sc[7:0];
              m_req.cmd = fields.sc[11:8];
            end else begin
              m_state   = M_WAIT;
              events[1] = 1'b1;
            end
          end
        end
        default: begin
          if (!fields.good) begin
            m_state   = M_WAIT;
            events[1] = 1'b1;
          end else if (m_state == M_ADDRESS) begin
            m_req.addr = fields.sc;
            m_state = M_DATA;
          end else if (m_state == M_DATA) begin
            m_req.data = fields.sc;
            m_state = M_CHECK;
          end else begin
            m_state = M_WAIT;
            if (fields.sc[15:8] == 8'h00 && fields.sc[7:0] == request_crc(m_req)) begin
              m_exec_valid = 1'b1;
              m_exec_cycle = cycle + ExecDelay;
              m_exec_req   = m_req;
            end else begin
              events[0] = 1'b1;
            end
          end
        end
      endcase
    end

    // register access
    executing = exec_now(duplicate);
    if (executing) begin
      m_exec_valid = 1'b0;
      have_reply   = 1'b1;
      if (duplicate) begin
        reply = m_stored_msg;
        events[2] = 1'b1;
      end else begin
        logic [15:0] value;
        bit hit;
        logic [7:0] reply_status;
        request_t r;
        int channel;
        int offset;
        r = m_exec_req;
        if (r.cmd == 4'h2) begin
          hit = model_read(r.addr, value);
        end else begin
          hit   = model_read(r.addr, value);
          value = r.data;
          if (r.addr == AddrUpMode) begin
            m_mode_shadow = r.data[1:0];
          end else if (r.addr == AddrInterval) begin
            m_interval_shadow = r.data < 16'd64 ? 16'd64 : r.data;
          end else if (r.addr == AddrDlControl) begin
            m_prbs = r.data[0];
          end else if (r.addr == AddrUpCode) begin
            m_up_code = r.data[0];
          end else if (r.addr == AddrSuppressKeep) begin
            m_suppress_keep = r.data[1:0];
          end else if (r.addr == AddrControl) begin
            next_pulse = {r.data[2], r.data[1], r.data[0]};
          end else if (r.addr == AddrCheckControl) begin
            m_check_shadow.control = r.data[3:0];
          end else if (r.addr == AddrCheckPatternHi) begin
            m_check_shadow.pattern[31:16] = r.data;
          end else if (r.addr == AddrCheckPatternLo) begin
            m_check_shadow.pattern[15:0] = r.data;
          end else if (r.addr == AddrCheckMask) begin
            m_check_shadow.mask = r.data[8:0];
          end else if (r.addr == AddrClkmonControl) begin
            m_clkmon_shadow.edge_enable = r.data[0];
            m_clkmon_shadow.offset_enable = r.data[1];
            m_clkmon_shadow.window_exp = r.data[7:4];
          end else if (r.addr == AddrClkmonEdgeRef) begin
            m_clkmon_shadow.edge_ref = r.data[3:0] > 4'd8 ? 4'd8 : r.data[3:0];
          end else if (r.addr == AddrClkmonEdgeLimit) begin
            m_clkmon_shadow.edge_limit = r.data[2:0] > 3'd4 ? 3'd4 : r.data[2:0];
          end else if (r.addr == AddrClkmonOffsetRef) begin
            m_clkmon_shadow.offset_ref = r.data[6:0] > 7'd71 ? 7'd71 : r.data[6:0];
          end else if (r.addr == AddrClkmonOffsetLimit) begin
            m_clkmon_shadow.offset_limit = r.data[5:0] > 6'd36 ? 6'd36 : r.data[5:0];
          end else if (r.addr >= AddrBcastControl && r.addr < AddrBcastData + 16'(BcastWords))
          begin
            bcast_write(r.addr, r.data, bcast_events);
          end else if (r.addr >= AddrCounters && r.addr < AddrCounters + 16'(NumCounters)) begin
            counter_clear[r.addr-AddrCounters] = 1'b1;
          end else if (r.addr >= AddrSeu && r.addr < AddrSeu + 16'(NumUnits)) begin
            seu_clear[r.addr-AddrSeu] = 1'b1;
          end else if (channel_address(r.addr, channel, offset)) begin
            case (offset)
              0: begin
                m_ch_enable[channel] = r.data[0];
                m_ch_suppress[channel] = r.data[2];
                next_ch_pulse[channel][0] = r.data[1];
              end
              1: next_ch_pulse[channel][1] = r.data[1];
              4: m_ch_count[channel] = r.data[7:0] == 8'd0 ? 8'd1 : r.data[7:0];
              5: begin
                if (r.data[7:0] == 8'd0) begin
                  m_ch_burst[channel] = 8'd1;
                end else if (r.data[7:0] > 8'd128) begin
                  m_ch_burst[channel] = 8'd128;
                end else begin
                  m_ch_burst[channel] = r.data[7:0];
                end
              end
              6, 7, 8: ch_clear[channel][offset-6] = 1'b1;
              11: ch_clear[channel][3] = 1'b1;
              default: ;
            endcase
          end
        end
        reply_status = hit ? bcast_events.status : 8'h01;
        if (!hit) begin
          value = r.cmd == 4'h2 ? 16'h0000 : r.data;
        end
        reply.length   = 5'd8;
        reply.bytes[0] = 8'h01;
        reply.bytes[1] = r.seq;
        reply.bytes[2] = {4'h0, r.cmd};
        reply.bytes[3] = r.addr[15:8];
        reply.bytes[4] = r.addr[7:0];
        reply.bytes[5] = value[15:8];
        reply.bytes[6] = value[7:0];
        reply.bytes[7] = reply_status;
        m_stored_valid = 1'b1;
        m_stored_req   = r;
        m_stored_msg   = reply;
      end
    end

    // queue, judged on its count at the start of the cycle
    // a message written into an entry in the cycle of a new double-bit upset goes out damaged
    room  = QueueDepth - m_queue.size();
    start_size = m_queue.size();
    pushed = 0;
    drops = 0;
    if (prio_pop && m_queue.size() != 0) begin
      void'(m_queue.pop_front());
    end
    if (have_reply) begin
      if (room > 0) begin
        m_queue.push_back(fresh_damage(reply, start_size + pushed));
        pushed++;
        room--;
      end else begin
        drops++;
      end
    end
    if (frame_en) begin
      if (m_timer + 1 >= int'(m_interval_active)) begin
        msg_t status;
        status = '0;
        status.length = 5'(StatusBytes);
        status.bytes[0] = 8'h02;
        status.bytes[1] = 8'(m_status_seq);
        status.bytes[2] = 8'(m_frame >> 8);
        status.bytes[3] = 8'(m_frame);
        status.bytes[4] = {
          3'b0,
          m_sched_after.pending && m_sched_after.pending_code == KK_CODE_FEC8,
          m_sched_after.pending,
          m_sched_after.code == KK_CODE_FEC8,
          status_alarm,
          status_locked
        };
        status.bytes[4][5] = status_clock;
        if (m_sched_after.pending) begin
          status.bytes[5] = m_sched_after.switch_frame[15:8];
          status.bytes[6] = m_sched_after.switch_frame[7:0];
        end
        m_status_seq++;
        m_timer = 0;
        if (room > 0) begin
          m_queue.push_back(fresh_damage(status, start_size + pushed));
          pushed++;
          room--;
        end else begin
          drops++;
        end
      end else begin
        m_timer++;
      end
      m_frame = (m_frame + 1) % 65536;
    end
    events[3] = drops > 0 || m_lost_carry;
    m_lost_carry = drops == 2;
    double_drops += int'(drops == 2);
    pop_meets_full += int'(prio_pop && have_reply && room == 0);

    // counters, where a clear beats an event in the same cycle
    for (int i = 0; i < NumCounters; i++) begin
      bit event_in;
      event_in = hw_counter_event[i];
      if (i == CntScCrc) event_in = events[0];
      if (i == CntScAbort) event_in = events[1];
      if (i == CntScDuplicate) event_in = events[2];
      if (i == CntScLost) event_in = events[3];
      if (counter_clear[i]) begin
        m_counter[i] = 0;
      end else if (event_in && m_counter[i] < 65535) begin
        m_counter[i]++;
      end
    end
    for (int u = 0; u < NumUnits; u++) begin
      if (seu_clear[u]) begin
        m_seu[u] = 0;
      end else if (seu_event_in[u] && m_seu[u] < 65535) begin
        m_seu[u]++;
      end
    end
    for (int c = 0; c < Channels; c++) begin
      bit ch_event[ChannelCounters];
      ch_event[0] = ch_hw2reg[c].overflow_event;
      ch_event[1] = ch_hw2reg[c].bad_packet_event;
      ch_event[2] = ch_hw2reg[c].drop_event;
      ch_event[3] = ch_hw2reg[c].suppress_event;
      for (int k = 0; k < ChannelCounters; k++) begin
        if (ch_clear[c][k]) begin
          m_ch_counter[c][k] = 0;
        end else if (ch_event[k] && m_ch_counter[c][k] < 65535) begin
          m_ch_counter[c][k]++;
        end
      end
      m_ch_pulse[c] = next_ch_pulse[c];
    end
    m_pulse = next_pulse;
    bcast_count(bcast_events);

    // active copies take the shadow as it was before this cycle's write
    if (frame_en) begin
      m_interval_active = m_interval_shadow_before;
      m_check_active = m_check_shadow_before;
      m_clkmon_active = m_clkmon_shadow_before;
    end

    for (int e = 0; e < 4; e++) begin
      m_total[e] += int'(events[e]);
    end
    for (int h = 2; h > 0; h--) begin
      m_total_history[h] = m_total_history[h-1];
    end
    for (int e = 0; e < 4; e++) begin
      m_total_history[0][e] = m_total[e];
    end

    // fast commands and bunch counters
    if (fields.valid) begin
      issued = '0;
      issued.locked = fields.locked;
      if (fields.good) begin
        issued.fc = fields.fc;
        issued.user_valid = fields.user_valid;
        issued.user = fields.user_valid ? fields.user : '0;
      end
      m_fc_pending[cycle+FcDelay] = issued;
    end
    if (m_fc_pending.exists(cycle + 1)) begin
      m_fc_out = m_fc_pending[cycle+1];
      m_fc_pending.delete(cycle + 1);
    end else begin
      m_fc_out.fc = '0;
      m_fc_out.user = '0;
      m_fc_out.user_valid = 1'b0;
    end
    bc0 = m_fc_out.fc.bc0;
    if (bc0) begin
      m_bcnt = 0;
      m_phase = 0;
      m_bcnt_short = 0;
      m_phase_short = 0;
    end else begin
      if (m_phase == FrameCycles - 1) begin
        if (m_bcnt == Cfg.orbit_length - 1) bcnt_wraps++;
        m_bcnt  = (m_bcnt + 1) % Cfg.orbit_length;
        m_phase = 0;
      end else begin
        m_phase++;
      end
      if (m_phase_short == FrameCycles - 1) begin
        if (m_bcnt_short == ShortOrbit - 1) bcnt_short_wraps++;
        m_bcnt_short  = (m_bcnt_short + 1) % ShortOrbit;
        m_phase_short = 0;
      end else begin
        m_phase_short++;
      end
    end

    // monitor
    m_mon_alarm = (m_mon_alarm && !mon_clear_in) || (|m_mon_event) || m_mon_watchdog;
    seu_now = mon_mismatch_in;
    if (mon_reset_mismatch || m_mon_reset_after) begin
      seu_now = NumUnits'(1) << UnitMonitor;
    end
    m_mon_event = seu_now;
    m_mon_reset_after = mon_reset_mismatch;
    m_mon_watchdog = 1'b0;
    if (mon_boundary || !mon_record) begin
      m_mon_idle = 0;
    end else if (frame_en) begin
      if (m_mon_idle == WatchdogFrames - 1) begin
        m_mon_watchdog = 1'b1;
        m_mon_idle = 0;
        watchdog_events++;
      end else begin
        m_mon_idle++;
      end
    end
  endtask

  // what a frame builder and a bus observer would see
  task automatic log_outputs();
    msg_t taken;
    if (prio_pop) begin
      taken.length = prio_msg.length;
      for (int b = 0; b < 8; b++) begin
        taken.bytes[b] = prio_msg.bytes[b];
      end
      popped.push_back(taken);
      popped_cycle.push_back(cycle);
    end
    if (reg_req.valid) begin
      access_cycle.push_back(cycle);
    end
    if (chk_reg2hw.inject_once) begin
      inject_once_cycle.push_back(cycle);
    end
    if (chk_reg2hw.counter_clear != '0) begin
      counter_clear_log.push_back('{cycle: cycle, clear: chk_reg2hw.counter_clear});
    end
    if (clkmon_pulse_view() != '0) begin
      clkmon_log.push_back('{cycle: cycle, pulses: clkmon_pulse_view()});
    end
    if (mon_watchdog) begin
      dut_watchdogs++;
    end
    if (seu_loop) begin
      alarm_trace[cycle] = mon_alarm;
    end
    if (mon_reset_mismatch) begin
      reset_split_cycle.push_back(cycle);
    end
    if (sc_mismatch) begin
      sc_mismatch_cycles++;
    end
  endtask

  // agent event pulses may trail the model by up to two cycles
  task automatic check_event_totals();
    string names[4];
    names = '{"crc", "abort", "duplicate", "lost"};
    dut_total[0] += int'(sc_crc_error);
    dut_total[1] += int'(sc_abort);
    dut_total[2] += int'(sc_duplicate);
    dut_total[3] += int'(sc_lost);
    stat_total[0] += int'(sc_crc_error);
    stat_total[1] += int'(sc_abort);
    stat_total[2] += int'(sc_duplicate);
    stat_total[3] += int'(sc_lost);
    for (int e = 0; e < 4; e++) begin
      `TB_CHECK(dut_total[e] <= m_total[e] && dut_total[e] >= m_total_history[2][e], $sformatf(
                "%s events %0d, model %0d", names[e], dut_total[e], m_total[e]))
    end
  endtask

  // stimulus for one cycle
  int frame_countdown = 0;

  task automatic drive_inputs();
    tx_t item;
    kk_dl_fields_t next;

    frame_en = cycle % FrameCycles == 0;

    // code schedule state, from the cycle after the enable
    if (m_sched_load) begin
      m_sched = m_sched_after;
      m_sched_load = 1'b0;
    end
    code_state = m_sched;

    // downlink frames
    next = '0;
    if (frame_countdown > 0) begin
      frame_countdown--;
    end
    if (frame_countdown == 0) begin
      item = '{word: 16'h0000, good: 1'b1, locked: 1'b1, gap: 8'd0};
      if (tx_q.size() != 0) begin
        item = tx_q[0];
      end
      if (item.gap != 0) begin
        tx_q[0].gap = 8'd0;
        frame_countdown = int'(item.gap);
      end else if (align_phase >= 0 && int'(cycle % FrameCycles) != align_phase) begin
        frame_countdown = 1;
      end else begin
        align_phase = -1;
        if (tx_q.size() != 0) begin
          void'(tx_q.pop_front());
        end
        next.valid = 1'b1;
        next.good = item.good;
        next.locked = item.locked;
        next.uncorrectable = !item.good;
        next.corrected = random_fields && chance(1, 8);
        next.sc = item.word;
        if (random_fields) begin
          next.user_valid = chance(3, 4);
          next.user = 24'(rand32());
          next.fc = kk_fc_t'(8'(rand32()));
          if (!bc0_enable || !chance(1, 6)) begin
            next.fc.bc0 = 1'b0;
          end
        end
        frame_countdown = FrameCycles;
      end
    end
    fields = next;

    // register file inputs
    hw_counter_event = '0;
    hw_seu_event = '0;
    if (hw_random) begin
      hw_counter_event = NumCounters'(rand32() & rand32() & rand32());
      hw_seu_event = NumUnits'(rand32() & rand32() & rand32());
      if (chance(1, 40)) begin
        hw_status = kk_hw2reg_t'($bits(kk_hw2reg_t)'({rand32(), rand32()}));
        status_locked = chance(1, 2);
        status_alarm = chance(1, 2);
        status_clock = chance(1, 2);
      end
      if (chance(1, 40)) begin
        clkmon_status = kk_clkmon_hw2reg_t'($bits(
            kk_clkmon_hw2reg_t
        )'({
          rand32(),
          rand32(),
          rand32(),
          rand32(),
          rand32(),
          rand32(),
          rand32(),
          rand32(),
          rand32(),
          rand32(),
          rand32(),
          rand32(),
          rand32()
        }));
      end
      if (chance(1, 40)) begin
        chk_status = kk_chk_hw2reg_t
            '($bits(kk_chk_hw2reg_t)'({rand32(), rand32(), rand32(), rand32(), rand32()}));
      end
      for (int c = 0; c < Channels; c++) begin
        kk_ch_hw2reg_t value;
        value = ch_hw2reg[c];
        if (chance(1, 60)) begin
          value = kk_ch_hw2reg_t'($bits(kk_ch_hw2reg_t)'({rand32(), rand32()}));
        end
        value.overflow_event = chance(1, 24);
        value.bad_packet_event = chance(1, 24);
        value.drop_event = chance(1, 24);
        value.suppress_event = chance(1, 24);
        ch_hw2reg[c] = value;
      end
    end else begin
      for (int c = 0; c < Channels; c++) begin
        ch_hw2reg[c].overflow_event = 1'b0;
        ch_hw2reg[c].bad_packet_event = 1'b0;
        ch_hw2reg[c].drop_event = 1'b0;
        ch_hw2reg[c].suppress_event = 1'b0;
      end
    end
    if (hw_saturate) begin
      hw_counter_event[CntDlCorrected] = 1'b1;
    end
    if (event_on_exec && m_exec_valid && m_exec_cycle == cycle) begin
      hw_counter_event[CntDlCorrected] = 1'b1;
    end
    if (suppress_saturate || suppress_on_exec && m_exec_valid && m_exec_cycle == cycle) begin
      ch_hw2reg[SuppressChannel].suppress_event = 1'b1;
    end
    if (suppress_pulse >= 0) begin
      ch_hw2reg[suppress_pulse].suppress_event = 1'b1;
      suppress_pulse = -1;
    end
    check_mismatch = check_mismatch_at.exists(cycle);

    // priority pops at frame enables, as the frame builder takes them
    prio_pop = (pop_enable && (frame_en || pop_anytime && chance(1, 6)) ||
                pop_on_exec && m_exec_valid && m_exec_cycle == cycle) && prio_valid;

    // monitor inputs
    mon_mismatch = '0;
    mon_clear = clear_request;
    mon_boundary = boundary_request;
    clear_request = 1'b0;
    boundary_request = 1'b0;
    if (monitor_random) begin
      if (chance(1, 50)) begin
        mon_mismatch = NumUnits'(1) << below(NumUnits);
      end
      mon_clear = chance(1, 30);
      mon_boundary = chance(1, 200);
      if (chance(1, 3000)) begin
        record_mode = !record_mode;
      end
    end
    mon_record = record_mode;
  endtask

  // per-cycle process on falling edges
  always @(negedge clk) begin
    total_cycles++;
    if (total_cycles > CycleLimit) begin
      $display("ERROR: cycle limit reached");
      $fatal(1, "watchdog");
    end
    if (reset_hold > 0) begin
      rst_n = '0;
      reset_hold--;
      in_reset = 1'b1;
      model_reset();
      code_state = m_sched;
      fields = '0;
      prio_pop = 1'b0;
      frame_en = 1'b0;
      frame_countdown = 0;
    end else begin
      if (in_reset) begin
        in_reset = 1'b0;
        cycle = 0;
      end else begin
        cycle++;
      end
      rst_n = '1;
      if (glitch_recent > 0) begin
        glitch_recent--;
      end
      // a second pulse before the first copy is repaired would be a double fault
      if (glitch_net >= 0 && glitch_recent == 0) begin
        rst_n[glitch_net] = 1'b0;
        glitch_recent = 3;
      end
      glitch_net = -1;
      drive_inputs();
      #1;
      check_outputs();
      log_outputs();
      m_mode_shadow_before = m_mode_shadow;
      m_interval_shadow_before = m_interval_shadow;
      m_check_shadow_before = m_check_shadow;
      m_clkmon_shadow_before = m_clkmon_shadow;
      model_step();
      check_event_totals();
    end
  end

  // scenario helpers, run on rising edges
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic send(logic [15:0] word, bit good = 1'b1, bit locked = 1'b1, int gap = 0);
    tx_q.push_back('{word: word, good: good, locked: locked, gap: 8'(gap)});
  endtask

  task automatic send_request(logic [3:0] cmd, logic [7:0] seq, logic [15:0] addr,
                              logic [15:0] data, bit idle_first = 1'b1);
    request_t r;
    r = '{seq: seq, cmd: cmd, addr: addr, data: data};
    if (idle_first) begin
      send(16'h0000);
    end
    send({4'hA, cmd, seq});
    send(addr);
    send(data);
    send({8'h00, request_crc(r)});
  endtask

  task automatic drain();
    while (tx_q.size() != 0) begin
      @(posedge clk);
    end
    wait_cycles(4 * FrameCycles);
  endtask

  task automatic do_reset(int cycles = 3);
    reset_hold = cycles;
    wait_cycles(cycles + 1);
  endtask

  int log_mark = 0;

  task automatic mark_log();
    log_mark = popped.size();
  endtask

  function automatic msg_t reply_bytes(logic [7:0] seq, logic [3:0] cmd, logic [15:0] addr,
                                       logic [15:0] data, logic [7:0] status);
    msg_t m;
    m = '0;
    m.length = 5'd8;
    m.bytes[0] = 8'h01;
    m.bytes[1] = seq;
    m.bytes[2] = {4'h0, cmd};
    m.bytes[3] = addr[15:8];
    m.bytes[4] = addr[7:0];
    m.bytes[5] = data[15:8];
    m.bytes[6] = data[7:0];
    m.bytes[7] = status;
    return m;
  endfunction

  // replies popped since the mark, status messages left out
  task automatic take_replies(output msg_t replies[$]);
    replies.delete();
    for (int i = log_mark; i < popped.size(); i++) begin
      if (popped[i].bytes[0] == 8'h01) begin
        replies.push_back(popped[i]);
      end
    end
  endtask

  task automatic expect_replies(msg_t expected[$]);
    msg_t got[$];
    take_replies(got);
    expect_true(got.size() == expected.size(), $sformatf(
                "%0d replies, expected %0d", got.size(), expected.size()));
    for (int i = 0; i < expected.size() && i < got.size(); i++) begin
      expect_true(got[i] == expected[i], $sformatf(
                  "reply %0d is %h, expected %h", i, got[i].bytes, expected[i].bytes));
    end
  endtask

  // one request and its reply value, read through the reply stream
  logic [7:0] next_seq = 8'd1;

  task automatic read_register(logic [15:0] addr, output logic [15:0] value,
                               output logic [7:0] status);
    msg_t got[$];
    mark_log();
    send_request(4'h2, next_seq, addr, 16'h0000);
    next_seq++;
    drain();
    take_replies(got);
    value  = '0;
    status = 8'hFF;
    if (got.size() == 1) begin
      value  = {got[0].bytes[5], got[0].bytes[6]};
      status = got[0].bytes[7];
    end else begin
      report($sformatf("read of %h returned %0d replies", addr, got.size()));
    end
  endtask

  task automatic write_register(logic [15:0] addr, logic [15:0] value);
    msg_t expected[$];
    mark_log();
    expected.push_back(reply_bytes(next_seq, 4'h1, addr, value, 8'h00));
    send_request(4'h1, next_seq, addr, value);
    next_seq++;
    drain();
    expect_replies(expected);
  endtask

  task automatic expect_read(logic [15:0] addr, logic [15:0] expected, string what);
    logic [15:0] value;
    logic [ 7:0] status;
    read_register(addr, value, status);
    expect_true(value == expected && status == 8'h00, $sformatf(
                "%s: read %h status %h, expected %h", what, value, status, expected));
  endtask

  // directed tests
  task automatic test_crc_reference();
    begin_test("crc_reference");
    expect_true(ref_crc8_string("123456789") == 8'hFB, "CRC-8 check value");
    end_test();
  endtask

  task automatic test_first_access();
    msg_t expected[$];
    begin_test("first_cycle_after_reset");
    reset_hold = 3;
    // the idle word is delivered in cycle 0
    tx_q.delete();
    tx_q.push_back('{word: 16'h0000, good: 1'b1, locked: 1'b1, gap: 8'd0});
    send_request(4'h2, 8'h11, AddrId, 16'h0000, 1'b0);
    wait_cycles(5);
    mark_log();
    drain();
    expected.push_back(reply_bytes(8'h11, 4'h2, AddrId, 16'h4B46, 8'h00));
    expect_replies(expected);
    expect_true(
        access_cycle.size() != 0 &&
                    access_cycle[access_cycle.size()-1] == 4 * FrameCycles + ExecDelay,
        "first request accessed in cycle t_last + 16 of its check word");
    end_test();
  endtask

  task automatic test_round_trip();
    begin_test("write_read_round_trip");
    write_register(AddrInterval, 16'd300);
    expect_read(AddrInterval, 16'd300, "status interval");
    write_register(AddrInterval, 16'd10);
    expect_read(AddrInterval, 16'd64, "status interval floor");
    write_register(AddrDlControl, 16'hFFFF);
    expect_read(AddrDlControl, 16'h0001, "DL_CONTROL reserved bits");
    write_register(AddrUpMode, 16'h0002);
    expect_read(AddrUpMode, 16'h0002, "UP_MODE");
    write_register(AddrChannels + 16'h0015, 16'd0);
    expect_read(AddrChannels + 16'h0015, 16'd1, "burst 0 stores 1");
    write_register(AddrChannels + 16'h0015, 16'h00FF);
    expect_read(AddrChannels + 16'h0015, 16'd128, "burst 255 stores 128");
    write_register(AddrChannels + 16'h0015, 16'd200);
    expect_read(AddrChannels + 16'h0015, 16'd128, "burst above 128 stores 128");
    write_register(AddrChannels + 16'h0015, 16'd77);
    expect_read(AddrChannels + 16'h0015, 16'd77, "burst");
    write_register(AddrChannels + 16'h0024, 16'd0);
    expect_read(AddrChannels + 16'h0024, 16'd1, "count 0 stores 1");
    write_register(AddrChannels + 16'h0024, 16'd9);
    expect_read(AddrChannels + 16'h0024, 16'd9, "count");
    write_register(AddrChannels + 16'h0030, 16'h0000);
    expect_read(AddrChannels + 16'h0030, 16'h0000, "channel 3 disabled");
    write_register(AddrChannels + 16'h0030, 16'h0003);
    expect_read(AddrChannels + 16'h0030, 16'h0001, "channel reset reads zero");
    write_register(AddrControl, 16'h0007);
    expect_read(AddrControl, 16'h0000, "CONTROL reads zero");
    expect_read(AddrId, 16'h4B46, "ID");
    expect_read(AddrVersion, VersionValue, "VERSION");
    expect_read(AddrBuild, 16'h0A18, "BUILD");
    end_test();
  endtask

  task automatic test_unknown_address();
    logic [15:0] value;
    logic [7:0] status;
    msg_t expected[$];
    begin_test("unknown_address");
    read_register(16'h0003, value, status);
    expect_true(value == 16'h0000 && status == 8'h01, "read of a gap");
    read_register(AddrSuppressKeep + 16'd1, value, status);
    expect_true(value == 16'h0000 && status == 8'h01, "read past SUPPRESS_KEEP");
    read_register(AddrCounters + 16'd13, value, status);
    expect_true(status == 8'h01, "read past the counters");
    read_register(AddrSeu + 16'(NumUnits), value, status);
    expect_true(status == 8'h01, "read past the unit counters");
    for (int a = 16'h0035; a <= 16'h0037; a++) begin
      read_register(16'(a), value, status);
      expect_true(value == 16'h0000 && status == 8'h01, $sformatf("read of the gap at %h", a));
    end
    read_register(AddrCheckCounters + 16'(CheckCounters), value, status);
    expect_true(status == 8'h00, "the clock-phase registers follow the check counters");
    read_register(AddrChannels + 16'(16 * Channels), value, status);
    expect_true(status == 8'h01, "read past the last channel");
    read_register(AddrChannels + 16'h000C, value, status);
    expect_true(value == 16'h0000 && status == 8'h01, "read of channel offset 12");
    mark_log();
    expected.push_back(reply_bytes(next_seq, 4'h1, 16'h1234, 16'hBEEF, 8'h01));
    send_request(4'h1, next_seq, 16'h1234, 16'hBEEF);
    next_seq++;
    drain();
    expect_replies(expected);
    end_test();
  endtask

  // suppress bit of one channel and KEEP, as the units see them
  function automatic logic [2:0] suppress_view(int channel);
    return {ch_reg2hw[channel].suppress, reg2hw.suppress_keep};
  endfunction

  task automatic expect_suppress_timing(logic [15:0] addr, logic [15:0] data, int channel,
                                        logic [2:0] expected, string what);
    longint unsigned write_cycle;
    logic [2:0] previous;
    logic [2:0] at_write;
    logic [2:0] after_write;
    bit seen;
    write_cycle = 0;
    at_write = '0;
    after_write = '0;
    previous = suppress_view(channel);
    send_request(4'h1, next_seq, addr, data);
    next_seq++;
    seen = 1'b0;
    for (int wait_count = 0; wait_count < 200 && !seen; wait_count++) begin
      @(negedge clk);
      #2;
      if (reg_req.valid) begin
        write_cycle = cycle;
        at_write = suppress_view(channel);
        @(negedge clk);
        #2;
        after_write = suppress_view(channel);
        seen = 1'b1;
      end
    end
    expect_true(seen, $sformatf("%s: no register access", what));
    expect_true(at_write == previous, $sformatf(
                "%s: %b in the access cycle %0d, expected %b", what, at_write, write_cycle,
                previous));
    expect_true(after_write == expected, $sformatf(
                "%s: %b in the cycle after the access, expected %b", what, after_write,
                expected));
    drain();
  endtask

  task automatic test_suppress_registers();
    logic [15:0] control;
    begin_test("suppress_registers");
    hw_random = 1'b0;
    do_reset(2);
    tx_q.delete();
    control = AddrChannels + 16'(16 * 5);

    // reset values
    expect_read(AddrSuppressKeep, 16'h0000, "SUPPRESS_KEEP reset");
    expect_read(control, 16'h0001, "CH_CONTROL reset");
    expect_read(control + 16'd11, 16'h0000, "SUPPRESSED reset");
    expect_true(reg2hw.suppress_keep == '0, "suppress_keep after reset");
    for (int c = 0; c < Channels; c++) begin
      expect_true(!ch_reg2hw[c].suppress, $sformatf("channel %0d suppress after reset", c));
    end

    // KEEP and the channel bit, from the cycle after the access
    expect_suppress_timing(AddrSuppressKeep, 16'hFFFE, 5, 3'b010, "KEEP 2");
    expect_read(AddrSuppressKeep, 16'h0002, "SUPPRESS_KEEP reserved bits");
    expect_suppress_timing(control, 16'h0007, 5, 3'b110, "suppress on");
    expect_read(control, 16'h0005, "CH_CONTROL suppression on");
    expect_true(!ch_reg2hw[4].suppress && !ch_reg2hw[6].suppress, "neighbours stay off");
    expect_suppress_timing(AddrSuppressKeep, 16'h0001, 5, 3'b101, "KEEP 1");
    expect_suppress_timing(control, 16'h0004, 5, 3'b101, "enable off");
    expect_true(!ch_reg2hw[5].enable, "enable follows bit 0");
    expect_read(control, 16'h0004, "CH_CONTROL suppression alone");
    expect_suppress_timing(control, 16'h0001, 5, 3'b001, "suppress off");
    expect_read(control, 16'h0001, "CH_CONTROL suppression off");

    // counter
    write_register(control + 16'd11, 16'h0000);
    for (int i = 0; i < 3; i++) begin
      suppress_pulse = 5;
      wait_cycles(1 + i);
    end
    drain();
    expect_read(control + 16'd11, 16'd3, "SUPPRESSED counts pulses");
    expect_read(control + 16'd7, 16'd0, "BAD_PACKETS untouched");
    write_register(control + 16'd11, 16'hABCD);
    expect_read(control + 16'd11, 16'd0, "SUPPRESSED cleared by a write");

    // reset clears the bits
    write_register(AddrSuppressKeep, 16'h0003);
    write_register(control, 16'h0004);
    do_reset(2);
    tx_q.delete();
    expect_read(AddrSuppressKeep, 16'h0000, "SUPPRESS_KEEP after reset");
    expect_read(control, 16'h0001, "CH_CONTROL after reset");
    end_test();
  endtask

  task automatic test_same_sequence();
    msg_t expected[$];
    begin_test("same_sequence_new_address");
    write_register(AddrCounters + 16'(CntScDuplicate), 16'h0000);
    mark_log();
    send_request(4'h2, 8'h05, AddrId, 16'h0000);
    send_request(4'h2, 8'h05, AddrVersion, 16'h0000);
    send_request(4'h2, 8'h05, AddrVersion, 16'h0001);
    drain();
    expected.push_back(reply_bytes(8'h05, 4'h2, AddrId, 16'h4B46, 8'h00));
    expected.push_back(reply_bytes(8'h05, 4'h2, AddrVersion, VersionValue, 8'h00));
    expected.push_back(reply_bytes(8'h05, 4'h2, AddrVersion, VersionValue, 8'h00));
    expect_replies(expected);
    expect_read(AddrCounters + 16'(CntScDuplicate), 16'd0, "no duplicates counted");
    end_test();
  endtask

  task automatic test_retry_replays();
    msg_t got[$];
    msg_t first;
    begin_test("identical_retry_replays");
    write_register(AddrCounters + 16'(CntScDuplicate), 16'h0000);
    mark_log();
    send_request(4'h1, 8'h07, AddrCounters + 16'(CntDlCorrected), 16'h5A5A);
    drain();
    // twenty events after the clear
    hw_saturate = 1'b1;
    wait_cycles(20);
    hw_saturate = 1'b0;
    send_request(4'h1, 8'h07, AddrCounters + 16'(CntDlCorrected), 16'h5A5A);
    drain();
    take_replies(got);
    expect_true(got.size() == 2, $sformatf("%0d replies to the retry pair", got.size()));
    if (got.size() == 2) begin
      first = reply_bytes(8'h07, 4'h1, AddrCounters + 16'(CntDlCorrected), 16'h5A5A, 8'h00);
      expect_true(got[0] == first, "first reply bytes");
      expect_true(got[1] == got[0], "replayed reply is identical");
    end
    expect_read(AddrCounters + 16'(CntDlCorrected), 16'd20, "counter not cleared by the retry");
    expect_read(AddrCounters + 16'(CntScDuplicate), 16'd1, "one duplicate counted");
    end_test();
  endtask

  task automatic test_first_after_reset();
    msg_t got[$];
    begin_test("first_request_after_reset_executes");
    send_request(4'h1, 8'h09, AddrCounters + 16'(CntDlCorrected), 16'h0000);
    drain();
    // reset while the next frames are in flight
    send(16'h0000);
    send(16'hA209);
    wait_cycles(FrameCycles + 3);
    do_reset(2);
    tx_q.delete();
    hw_saturate = 1'b1;
    wait_cycles(30);
    hw_saturate = 1'b0;
    mark_log();
    send_request(4'h1, 8'h09, AddrCounters + 16'(CntDlCorrected), 16'h0000);
    drain();
    take_replies(got);
    expect_true(got.size() == 1, "reply to the first request after reset");
    expect_read(AddrCounters + 16'(CntDlCorrected), 16'd0, "counter cleared, so executed");
    expect_read(AddrCounters + 16'(CntScDuplicate), 16'd0, "not taken for a duplicate");
    end_test();
  endtask

  task automatic test_bad_start();
    msg_t expected[$];
    request_t r;
    begin_test("bad_start_then_back_to_back");
    write_register(AddrCounters + 16'(CntScAbort), 16'h0000);
    mark_log();
    r = '{seq: 8'h21, cmd: 4'h2, addr: AddrVersion, data: 16'h1234};
    send(16'h0000);
    send({4'hA, 4'h2, 8'h21}, 1'b0, 1'b0, 0);
    send(r.addr, 1'b1, 1'b1, 6);
    send(r.data);
    send({8'h00, request_crc(r)});
    send_request(4'h2, 8'h22, AddrVersion, 16'h0000);
    send_request(4'h2, 8'h23, AddrId, 16'h0000);
    drain();
    expected.push_back(reply_bytes(8'h22, 4'h2, AddrVersion, VersionValue, 8'h00));
    expected.push_back(reply_bytes(8'h23, 4'h2, AddrId, 16'h4B46, 8'h00));
    expect_replies(expected);
    expect_read(AddrCounters + 16'(CntScAbort), 16'd0, "a lost start word is no abort");
    end_test();
  endtask

  task automatic test_abort_mid_request();
    msg_t expected[$];
    begin_test("abort_on_bad_frame");
    write_register(AddrCounters + 16'(CntScAbort), 16'h0000);
    mark_log();
    send(16'h0000);
    send(16'hA230);
    send(AddrId);
    send(16'h0000, 1'b0, 1'b0, 0);
    send(16'h00AA, 1'b1, 1'b1, 11);
    send_request(4'h2, 8'h31, AddrId, 16'h0000);
    // bad frame on the check word
    send(16'h0000);
    send(16'hA232);
    send(AddrId);
    send(16'h0000);
    send(16'h0000, 1'b0, 1'b1, 0);
    drain();
    expected.push_back(reply_bytes(8'h31, 4'h2, AddrId, 16'h4B46, 8'h00));
    expect_replies(expected);
    expect_read(AddrCounters + 16'(CntScAbort), 16'd2, "two aborts counted");
    end_test();
  endtask

  task automatic test_crc_error();
    request_t r;
    logic [15:0] interval;
    logic [7:0] status;
    begin_test("crc_error");
    read_register(AddrInterval, interval, status);
    write_register(AddrCounters + 16'(CntScCrc), 16'h0000);
    mark_log();
    r = '{seq: 8'h40, cmd: 4'h1, addr: AddrInterval, data: 16'd500};
    send(16'h0000);
    send({4'hA, r.cmd, r.seq});
    send(r.addr);
    send(r.data);
    send({8'h00, request_crc(r) ^ 8'h01});
    send(16'h0000);
    send({4'hA, r.cmd, r.seq});
    send(r.addr);
    send(r.data);
    send({8'h01, request_crc(r)});
    drain();
    expect_replies(none);
    expect_read(AddrCounters + 16'(CntScCrc), 16'd2, "two CRC errors counted");
    expect_read(AddrInterval, interval, "interval not written");
    end_test();
  endtask

  task automatic test_unknown_command();
    request_t r;
    begin_test("unknown_command");
    write_register(AddrCounters + 16'(CntScAbort), 16'h0000);
    mark_log();
    r = '{seq: 8'h50, cmd: 4'h3, addr: AddrVersion, data: 16'h1234};
    send(16'h0000);
    send({4'hA, r.cmd, r.seq});
    send(r.addr);
    send(r.data);
    send({8'h00, request_crc(r)});
    send(16'h0000);
    send(16'h1234);
    send(16'h0000);
    send(16'h0000);
    send(16'hA000);
    drain();
    expect_replies(none);
    expect_read(AddrCounters + 16'(CntScAbort), 16'd3, "unknown command and stray words");
    end_test();
  endtask

  task automatic test_queue_full();
    msg_t expected[$];
    logic [15:0] value;
    logic [7:0] status;
    begin_test("queue_full_counting");
    do_reset(2);
    tx_q.delete();
    pop_enable = 1'b0;
    mark_log();
    for (int i = 0; i < QueueDepth + 2; i++) begin
      send_request(4'h2, 8'(8'h60 + i), AddrVersion, 16'(i));
    end
    drain();
    expect_true(prio_count == 3'(QueueDepth), $sformatf("%0d messages held", prio_count));
    pop_enable = 1'b1;
    wait_cycles((QueueDepth + 2) * FrameCycles);
    for (int i = 0; i < QueueDepth; i++) begin
      expected.push_back(reply_bytes(8'(8'h60 + i), 4'h2, AddrVersion, VersionValue, 8'h00));
    end
    expect_replies(expected);
    read_register(AddrCounters + 16'(CntScLost), value, status);
    expect_true(value == 16'd2, $sformatf("SC_LOST %0d, expected 2", value));
    end_test();
  endtask

  // a pop in the cycle of a reply does not make room in a full queue
  task automatic test_pop_meets_full();
    msg_t got[$];
    int unsigned previous;
    begin_test("pop_in_cycle_of_full_queue");
    pop_enable = 1'b0;
    for (int i = 0; i < QueueDepth; i++) begin
      send_request(4'h2, next_seq, AddrId, 16'(i));
      next_seq++;
    end
    drain();
    expect_true(m_queue.size() == QueueDepth, "queue full before the test");
    previous = pop_meets_full;
    mark_log();
    align_phase = 8;
    wait_cycles(2 * FrameCycles);
    pop_on_exec = 1'b1;
    send_request(4'h2, next_seq, AddrVersion, 16'h0000);
    next_seq++;
    drain();
    pop_on_exec = 1'b0;
    expect_true(pop_meets_full == previous + 1, "the pop met a reply at a full queue");
    pop_enable = 1'b1;
    wait_cycles(6 * FrameCycles);
    take_replies(got);
    expect_true(got.size() == QueueDepth, $sformatf("%0d replies, expected %0d", got.size(),
                                                    QueueDepth));
    for (int i = 0; i < got.size(); i++) begin
      expect_true({got[i].bytes[3], got[i].bytes[4]} == AddrId, "the late reply was dropped");
    end
    end_test();
  endtask

  // a reply and a status message dropped in one cycle are both counted
  task automatic test_double_drop();
    int unsigned previous;
    logic [15:0] value;
    logic [7:0] status;
    begin_test("reply_and_status_dropped_together");
    write_register(AddrInterval, 16'd64);
    write_register(AddrCounters + 16'(CntScLost), 16'h0000);
    pop_enable = 1'b0;
    previous = double_drops;
    align_phase = 8;
    wait_cycles(2 * FrameCycles);
    for (int i = 0; i < 80 && double_drops == previous; i++) begin
      send_request(4'h2, next_seq, AddrId, 16'h0000);
      next_seq++;
      while (tx_q.size() > 2) begin
        @(posedge clk);
      end
    end
    drain();
    expect_true(double_drops > previous, "a reply and a status met a full queue");
    pop_enable = 1'b1;
    wait_cycles(6 * FrameCycles);
    read_register(AddrCounters + 16'(CntScLost), value, status);
    expect_true(value > 16'd4, $sformatf("SC_LOST %0d", value));
    write_register(AddrInterval, 16'd1024);
    end_test();
  endtask

  task automatic test_status_messages(logic [15:0] interval, int unsigned expected_spacing);
    int unsigned frames[$];
    int unsigned seqs  [$];
    begin_test($sformatf("status_interval_%0d", interval));
    write_register(AddrInterval, interval);
    wait_cycles(int'(expected_spacing) * FrameCycles * 4);
    for (int i = log_mark; i < popped.size(); i++) begin
      if (popped[i].bytes[0] == 8'h02) begin
        frames.push_back({popped[i].bytes[2], popped[i].bytes[3]});
        seqs.push_back(popped[i].bytes[1]);
      end
    end
    expect_true(frames.size() >= 3, $sformatf("%0d status messages", frames.size()));
    for (int i = 2; i < frames.size(); i++) begin
      expect_true((frames[i] - frames[i-1]) % 65536 == expected_spacing, $sformatf(
                  "status frames %0d and %0d", frames[i-1], frames[i]));
      expect_true((seqs[i] - seqs[i-1]) % 256 == 1, "status sequence steps by one");
    end
    end_test();
  endtask

  task automatic test_shadow_timing();
    longint unsigned write_cycle;
    longint unsigned change_cycle;
    logic [15:0] previous;
    begin_test("shadow_active_timing");
    for (int phase = 0; phase < 2; phase++) begin
      previous = reg2hw.status_interval;
      // fields in cycle 8 mod 9 put the access on a frame enable
      align_phase = phase == 0 ? 8 : 0;
      wait_cycles(2 * FrameCycles);
      mark_log();
      send_request(4'h1, next_seq, AddrInterval, previous ^ 16'h0001);
      next_seq++;
      write_cycle  = 0;
      change_cycle = 0;
      while (tx_q.size() != 0 || change_cycle == 0) begin
        @(negedge clk);
        #2;
        if (reg_req.valid && write_cycle == 0) write_cycle = cycle;
        if (write_cycle != 0 && change_cycle == 0 && reg2hw.status_interval != previous) begin
          change_cycle = cycle;
        end
        if (write_cycle != 0 && cycle > write_cycle + 30) break;
      end
      if (phase == 0) begin
        expect_true(write_cycle % FrameCycles == 0, "write lands on a frame enable");
        expect_true(change_cycle == write_cycle + FrameCycles + 1, $sformatf(
                    "write in %0d, active in %0d", write_cycle, change_cycle));
      end else begin
        expect_true(write_cycle % FrameCycles == 1, "write one cycle after an enable");
        expect_true(change_cycle == write_cycle + FrameCycles, $sformatf(
                    "write in %0d, active in %0d", write_cycle, change_cycle));
      end
      @(posedge clk);
      drain();
    end
    end_test();
  endtask

  task automatic test_counter_saturation();
    begin_test("counter_saturation_and_clear");
    write_register(AddrCounters + 16'(CntDlCorrected), 16'h0000);
    write_register(AddrSuppressed, 16'h0000);
    hw_saturate = 1'b1;
    suppress_saturate = 1'b1;
    wait_cycles(65600);
    hw_saturate = 1'b0;
    suppress_saturate = 1'b0;
    expect_read(AddrCounters + 16'(CntDlCorrected), 16'hFFFF, "saturated counter");
    expect_read(AddrSuppressed, 16'hFFFF, "saturated SUPPRESSED");
    // an event in the clearing cycle is lost
    event_on_exec = 1'b1;
    write_register(AddrCounters + 16'(CntDlCorrected), 16'h1234);
    expect_read(AddrCounters + 16'(CntDlCorrected), 16'd0, "clear wins over the event");
    expect_read(AddrCounters + 16'(CntDlCorrected), 16'd1, "event of the previous read");
    event_on_exec = 1'b0;
    suppress_on_exec = 1'b1;
    write_register(AddrSuppressed, 16'h1234);
    expect_read(AddrSuppressed, 16'd0, "SUPPRESSED clear wins over the event");
    expect_read(AddrSuppressed, 16'd1, "SUPPRESSED event of the previous read");
    suppress_on_exec = 1'b0;
    end_test();
  endtask

  task automatic test_bunch_counter();
    bit seen_top;
    bit seen_wrap;
    begin_test("bunch_counter_wrap");
    expect_true(bcnt_short_wraps > 0, "short orbit wrapped");
    bc0_enable = 1'b0;
    seen_top   = 1'b0;
    seen_wrap  = 1'b0;
    repeat (Cfg.orbit_length * FrameCycles + 20) begin
      @(negedge clk);
      #2;
      if (bcnt == 12'(Cfg.orbit_length - 1)) seen_top = 1'b1;
      if (seen_top && bcnt == 12'd0) seen_wrap = 1'b1;
    end
    @(posedge clk);
    expect_true(seen_top && seen_wrap, "bcnt reached orbit_length - 1 and wrapped");
    expect_true(bcnt_wraps > 0, "model saw the default orbit wrap");
    bc0_enable = 1'b1;
    end_test();
  endtask

  task automatic test_fast_commands();
    int unsigned issued;
    begin_test("fast_command_latency");
    issued = 0;
    for (int i = 0; i < 60; i++) begin
      send(16'h0000, chance(7, 8), 1'b1, chance(1, 4) ? 4 + int'(below(40)) : 0);
    end
    while (tx_q.size() != 0) begin
      @(negedge clk);
      #2;
      if (fc != '0) issued++;
    end
    @(posedge clk);
    expect_true(issued > 10, $sformatf("%0d fast commands issued", issued));
    end_test();
  endtask

  task automatic test_monitor();
    int unsigned previous;
    begin_test("seu_monitor");
    monitor_random = 1'b0;
    record_mode = 1'b1;
    boundary_request = 1'b1;
    wait_cycles(1);
    previous = dut_watchdogs;
    wait_cycles((WatchdogFrames - 1) * FrameCycles);
    expect_true(dut_watchdogs == previous, "no watchdog within 15 frames of a boundary");
    wait_cycles(2 * FrameCycles);
    expect_true(dut_watchdogs == previous + 1, "watchdog after 16 frames without a boundary");
    expect_true(mon_alarm, "watchdog raises the alarm");
    clear_request = 1'b1;
    wait_cycles(3);
    expect_true(!mon_alarm, "alarm clear");
    record_mode = 1'b0;
    previous = dut_watchdogs;
    wait_cycles(40 * FrameCycles);
    expect_true(dut_watchdogs == previous, "no watchdog outside record mode");
    record_mode = 1'b1;
    monitor_random = 1'b1;
    wait_cycles(20000);
    monitor_random = 1'b0;
    record_mode = 1'b1;
    end_test();
  endtask

  task automatic test_reset_net_glitch();
    begin_test("single_reset_net_masked");
    hw_random = 1'b1;
    for (int i = 0; i < 30; i++) begin
      send_request(4'h2, next_seq, AddrId, 16'h0000);
      next_seq++;
      wait_cycles(int'(below(50)));
      glitch_net = int'(below(3));
    end
    drain();
    hw_random = 1'b0;
    end_test();
  endtask

  // upsets for the loop tests, forced in mid-cycle and released before the edge that ends it
  localparam int unsigned UpsetBits = 16;
  logic [UpsetBits-1:0] upset_value;

  // returns at the falling edge that starts cycle target, ahead of that cycle's checks
  task automatic at_cycle(longint unsigned target);
    @(negedge clk);
    #2;
    while (cycle + 1 < target) begin
      @(negedge clk);
      #2;
    end
    expect_true(cycle + 1 == target, $sformatf("upset planned for cycle %0d is late", target));
    upset_active = 1'b1;
    @(negedge clk);
  endtask

  task automatic upset_cell(int site, int copy, int bit_index, longint unsigned target);
    at_cycle(target);
    case (site)
      0: `TB_COPY_UPSET(u_monitor.u_idle.u_reg, copy, bit_index, #2)
      1: `TB_COPY_UPSET(u_monitor.u_events, copy, bit_index, #2)
      2: `TB_COPY_UPSET(u_monitor.u_flags, copy, bit_index, #2)
      default: `TB_COPY_UPSET(u_regs.u_config, copy, bit_index, #2)
    endcase
    upset_active = 1'b0;
  endtask

  // flipped bits in a SEC-DED word of the agent, which rewrites it at the next edge
  // words 0 to 5 are the queue's slots and word 6 the stored request, and the reference learns
  // of a double-bit error as the word is read
  kk_code_t word_value;

  // a queued message whose word is read with two flipped bits goes out damaged, bytes as stored
  function automatic msg_t damaged_message(msg_t message, kk_code_t flips);
    msg_t damaged;
    damaged = '0;
    damaged.length = 5'd8;
    for (int b = 1; b < 8; b++) begin
      damaged.bytes[b] = (b < int'(message.length) ? message.bytes[b] : 8'h00) ^ flips[8*b+:8];
    end
    return damaged;
  endfunction

  task automatic upset_word_bits(int word, kk_code_t flips, longint unsigned target);
    int position;
    at_cycle(target);
    if ($countones(flips) == 2) begin
      if (word < QueueDepth) begin
        position = (word - int'(u_agent.u_queue.pointers_q.head) + QueueDepth) % QueueDepth;
        if (position < m_queue.size()) begin
          m_queue[position] = damaged_message(m_queue[position], flips);
        end else if (ref_syndrome(flips) != 8'h03) begin
          m_fresh_position = position;
          m_fresh_cycle = target;
        end
      end else begin
        m_stored_valid = 1'b0;
      end
    end
    case (word)
      0: begin
        word_value = u_agent.u_queue.code_q[0] ^ flips;
        force u_agent.u_queue.code_q[0] = word_value;
        #2 release u_agent.u_queue.code_q[0];
      end
      1: begin
        word_value = u_agent.u_queue.code_q[1] ^ flips;
        force u_agent.u_queue.code_q[1] = word_value;
        #2 release u_agent.u_queue.code_q[1];
      end
      2: begin
        word_value = u_agent.u_queue.code_q[2] ^ flips;
        force u_agent.u_queue.code_q[2] = word_value;
        #2 release u_agent.u_queue.code_q[2];
      end
      3: begin
        word_value = u_agent.u_queue.code_q[3] ^ flips;
        force u_agent.u_queue.code_q[3] = word_value;
        #2 release u_agent.u_queue.code_q[3];
      end
      4: begin
        word_value = u_agent.u_queue.code_q[4] ^ flips;
        force u_agent.u_queue.code_q[4] = word_value;
        #2 release u_agent.u_queue.code_q[4];
      end
      5: begin
        word_value = u_agent.u_queue.code_q[5] ^ flips;
        force u_agent.u_queue.code_q[5] = word_value;
        #2 release u_agent.u_queue.code_q[5];
      end
      default: begin
        word_value = u_agent.stored_code_q ^ flips;
        force u_agent.stored_code_q = word_value;
        #2 release u_agent.stored_code_q;
      end
    endcase
    upset_active = 1'b0;
  endtask

  task automatic upset_word(int word, int bit_index, longint unsigned target);
    upset_word_bits(word, kk_code_t'(1) << bit_index, target);
  endtask

  // expected alarm values from cycle from on, one character per cycle
  task automatic expect_alarm(longint unsigned from, string expected, string what);
    bit value;
    for (int i = 0; i < expected.len(); i++) begin
      value = expected[i] == "1";
      expect_true(alarm_trace.exists(from + i) && alarm_trace[from+i] == value, $sformatf(
                  "%s: alarm in cycle %0d, expected %b", what, from + i, value));
    end
  endtask

  task automatic expect_unit_counts(int unsigned expected[4], string what);
    for (int u = 0; u < 4; u++) begin
      expect_read(AddrSeu + 16'(UnitFc + u), 16'(expected[u]), $sformatf(
                  "%s: SEU counter of unit %0d", what, UnitFc + u));
    end
  endtask

  // the monitor counts the units here, its own cells and the agent's SEC-DED words
  task automatic test_upset_counting();
    longint unsigned t;
    longint unsigned w;
    longint unsigned r;
    int unsigned head;
    msg_t got[$];
    logic [15:0] value;
    logic [15:0] duplicates;
    logic [7:0] status;
    begin_test("upset_counting_loop");
    hw_random = 1'b0;
    monitor_random = 1'b0;
    pop_enable = 1'b1;
    // no record boundaries come here, so the watchdog is kept out of the alarm checks
    record_mode = 1'b0;
    drain();
    seu_loop = 1'b1;
    for (int u = UnitFc; u <= UnitMonitor; u++) write_register(AddrSeu + 16'(u), 16'h0000);
    write_register(AddrControl, 16'h0004);
    wait_cycles(4);
    expect_true(!mon_alarm, "alarm cleared through CONTROL");

    // monitor cells, where the alarm rises two cycles after the upset
    t = cycle + 3;
    upset_cell(0, 1, 2, t);
    wait_cycles(4);
    expect_alarm(t, "0011", "idle counter copy");
    expect_unit_counts('{0, 0, 0, 1}, "idle counter copy");
    upset_cell(1, 0, 3, cycle + 3);
    upset_cell(2, 2, 1, cycle + 5);
    upset_cell(2, 1, 0, cycle + 5);
    wait_cycles(4);
    expect_unit_counts('{0, 0, 0, 4}, "event and flag copies");

    // clear alone, low from the second cycle after the access
    write_register(AddrControl, 16'h0004);
    w = access_cycle[$];
    expect_alarm(w, "1100", "clear");

    // an upset in the access cycle keeps the alarm, one cycle later raises it again
    for (int offset = 0; offset < 2; offset++) begin
      upset_cell(3, offset, 0, cycle + 3);
      wait_cycles(4);
      expect_true(mon_alarm, "alarm set before the clear");
      mark_log();
      send_request(4'h1, next_seq, AddrControl, 16'h0004);
      next_seq++;
      while (!m_exec_valid) @(posedge clk);
      w = m_exec_cycle;
      upset_cell(3, 2 - offset, 1, w + longint'(offset));
      drain();
      expect_alarm(w, offset == 0 ? "1111" : "1101", $sformatf(
                   "upset %0d cycles after a clear", offset));
    end
    expect_unit_counts('{0, 0, 4, 4}, "register file copies");

    // a flipped bit in a queued reply
    pop_enable = 1'b0;
    mark_log();
    send_request(4'h2, next_seq, AddrVersion, 16'h0000);
    next_seq++;
    drain();
    expect_true(prio_valid, "reply held in the queue");
    head = int'(u_agent.u_queue.pointers_q.head);
    upset_word(head, 21, cycle + 3);
    pop_enable = 1'b1;
    wait_cycles(4 * FrameCycles);
    take_replies(got);
    expect_true(got.size() == 1 && got[0] == reply_bytes(next_seq - 8'd1, 4'h2, AddrVersion,
                                                         VersionValue, 8'h00), "corrected reply");

    // flipped bits in the stored request, which still answers a retry
    read_register(AddrCounters + 16'(CntScDuplicate), duplicates, status);
    read_register(AddrSeu + 16'(UnitSc), value, status);
    expect_true(value == 16'd1, $sformatf("SEU counter of unit 9 is %0d, expected 1", value));
    upset_word(StoredWord, 5, cycle + 3);
    upset_word(StoredWord, 70, cycle + 3);
    mark_log();
    send_request(4'h2, next_seq - 8'd1, AddrSeu + 16'(UnitSc), 16'h0000);
    drain();
    take_replies(got);
    expect_true(got.size() == 1 && got[0] == reply_bytes(next_seq - 8'd1, 4'h2, AddrSeu + 16'(
                UnitSc), 16'd1, 8'h00), "retry answered from the corrected stored reply");
    expect_read(AddrCounters + 16'(CntScDuplicate), duplicates + 16'd1, "retry counted");
    expect_unit_counts('{0, 3, 4, 4}, "SEC-DED words of the agent");

    // one reset net split, counted twice for the monitor and nowhere else
    write_register(AddrControl, 16'h0004);
    wait_cycles(4);
    glitch_net = 1;
    wait_cycles(8);
    r = reset_split_cycle[$];
    expect_alarm(r, "0011", "reset net split");
    expect_unit_counts('{0, 3, 4, 6}, "reset net split");

    seu_loop = 1'b0;
    record_mode = 1'b1;
    end_test();
  endtask

  // double-bit errors in the agent's SEC-DED words
  localparam kk_code_t FlipsReply = (kk_code_t'(1) << 13) | (kk_code_t'(1) << 45);
  localparam kk_code_t FlipsStatus = (kk_code_t'(1) << 20) | (kk_code_t'(1) << 33);
  localparam kk_code_t FlipsPoison = (kk_code_t'(1) << 64) | (kk_code_t'(1) << 65);
  localparam kk_code_t FlipsHeader = (kk_code_t'(1) << 10) | (kk_code_t'(1) << 28);
  localparam kk_code_t FlipsEmpty = (kk_code_t'(1) << 3) | (kk_code_t'(1) << 50);
  localparam kk_code_t FlipsStored = (kk_code_t'(1) << 5) | (kk_code_t'(1) << 40);
  localparam kk_code_t FlipSingle = kk_code_t'(1) << 27;

  function automatic int unsigned queue_slot(int position);
    return (int'(u_agent.u_queue.pointers_q.head) + position) % QueueDepth;
  endfunction

  // messages popped since the mark, status messages left out unless asked for
  task automatic take_messages(output msg_t messages[$], input bit with_status);
    messages.delete();
    for (int i = log_mark; i < popped.size(); i++) begin
      if (with_status || popped[i].bytes[0] != 8'h02) begin
        messages.push_back(popped[i]);
      end
    end
  endtask

  task automatic expect_counted(int unsigned from, int unsigned expected, string what);
    expect_true(sc_mismatch_cycles - from == expected, $sformatf(
                "%s: unit 9 disagreed in %0d cycles, expected %0d", what, sc_mismatch_cycles - from,
                expected));
  endtask

  // a reply and five status messages held in the queue: the reply and two status messages go out
  // damaged and three are corrected, and the word poisoned through check bits 0 and 1 alone is
  // never counted
  task automatic test_poisoned_messages();
    msg_t held[$];
    msg_t expected[$];
    msg_t got[$];
    kk_code_t flips[QueueDepth];
    int reply_position;
    int status_seen;
    int unsigned counted;
    logic [15:0] lost;
    logic [15:0] value;
    logic [7:0] status;
    begin_test("poisoned_queue_messages");
    hw_random = 1'b0;
    monitor_random = 1'b0;
    pop_enable = 1'b1;
    write_register(AddrInterval, 16'd64);
    read_register(AddrCounters + 16'(CntScLost), lost, status);
    pop_enable = 1'b0;
    mark_log();
    send_request(4'h2, next_seq, AddrVersion, 16'h0000);
    next_seq++;
    drain();
    while (m_queue.size() < QueueDepth) begin
      @(posedge clk);
    end

    // one upset per message, in queue order
    held = m_queue;
    reply_position = -1;
    status_seen = 0;
    for (int i = 0; i < QueueDepth; i++) begin
      if (held[i].bytes[0] == 8'h01) begin
        reply_position = i;
        flips[i] = FlipsReply;
      end else begin
        flips[i] = status_seen == 0 ? FlipsStatus : status_seen == 1 ? FlipsPoison : FlipSingle;
        status_seen++;
      end
    end
    expect_true(reply_position >= 0 && status_seen == QueueDepth - 1,
                "a reply and five status messages held");
    counted = sc_mismatch_cycles;
    for (int i = 0; i < QueueDepth; i++) begin
      upset_word_bits(queue_slot(i), flips[i], cycle + 2);
    end
    wait_cycles(5 * FrameCycles);
    expect_counted(counted, QueueDepth - 1, "five upsets outside check bits 0 and 1");

    for (int i = 0; i < QueueDepth; i++) begin
      expected.push_back($countones(flips[i]) == 2 ? damaged_message(held[i], flips[i]) :
                         held[i]);
    end
    pop_enable = 1'b1;
    wait_cycles(6 * FrameCycles);
    take_messages(got, 1'b1);
    expect_true(got.size() >= QueueDepth, $sformatf("%0d messages sent", got.size()));
    for (int i = 0; i < QueueDepth && i < got.size(); i++) begin
      expect_true(got[i] == expected[i], $sformatf(
                  "message %0d is %0d bytes %h, expected %0d bytes %h", i, got[i].length,
                  got[i].bytes, expected[i].length, expected[i].bytes));
    end
    expect_true(got.size() > reply_position && got[reply_position].bytes[0] == 8'h00 &&
                got[reply_position].length == 5'd8, "the reply went out as a damaged message");
    read_register(AddrCounters + 16'(CntScLost), value, status);
    expect_true(value == lost, $sformatf("SC_LOST %0d, was %0d", value, lost));
    write_register(AddrInterval, 16'd1024);
    end_test();
  endtask

  // the reply's fill bytes are written into an entry poisoned in the cycle after the access
  task automatic test_poisoned_fill();
    msg_t got[$];
    msg_t reply;
    longint unsigned w;
    int unsigned counted;
    int unsigned slot;
    begin_test("poisoned_entry_with_fill_pending");
    pop_enable = 1'b0;
    drain();
    mark_log();
    reply = reply_bytes(next_seq, 4'h2, AddrId, 16'h4B46, 8'h00);
    send_request(4'h2, next_seq, AddrId, 16'h0000);
    next_seq++;
    while (!m_exec_valid) begin
      @(posedge clk);
    end
    w = m_exec_cycle;
    slot = queue_slot(m_queue.size());
    counted = sc_mismatch_cycles;
    upset_word_bits(slot, FlipsHeader, w + 1);
    expect_true(u_agent.u_queue.pending_q.armed && u_agent.u_queue.pending_q.slot == slot,
                "the upset met the pending fill");
    drain();
    expect_counted(counted, 1, "double-bit error in the reply being filled");
    pop_enable = 1'b1;
    wait_cycles(4 * FrameCycles);
    take_messages(got, 1'b0);
    expect_true(got.size() == 1 && got[0] == damaged_message(reply, FlipsHeader), $sformatf(
                "%0d messages, first %h", got.size(), got.size() != 0 ? got[0].bytes : '0));
    end_test();
  endtask

  // an entry poisoned while empty is clean again once a new message replaces it
  task automatic test_poisoned_empty_entry();
    msg_t expected[$];
    msg_t got[$];
    int unsigned counted;
    longint unsigned t;
    begin_test("poisoned_empty_entry_overwritten");
    pop_enable = 1'b1;
    drain();
    expect_true(m_queue.size() == 0, "queue empty");
    counted = sc_mismatch_cycles;
    // away from frame enables, where a status message could be written in the upset cycle
    t = cycle + 2;
    if (t % FrameCycles == 0) t++;
    upset_word_bits(queue_slot(0), FlipsEmpty, t);
    wait_cycles(3 * FrameCycles);
    expect_counted(counted, 1, "double-bit error in an empty entry");
    mark_log();
    expected.push_back(reply_bytes(next_seq, 4'h2, AddrVersion, VersionValue, 8'h00));
    send_request(4'h2, next_seq, AddrVersion, 16'h0000);
    next_seq++;
    drain();
    expect_replies(expected);
    take_messages(got, 1'b1);
    for (int i = 0; i < got.size(); i++) begin
      expect_true(got[i].bytes[0] != 8'h00, $sformatf("message %0d went out damaged", i));
    end
    expect_counted(counted, 1, "nothing counted after the upset");
    end_test();
  endtask

  // a new double-bit upset of an empty entry poisons the message written into it in the same
  // cycle, and an upset that leaves the poisoned word's own syndrome does not
  task automatic test_upset_meets_write();
    msg_t got[$];
    msg_t reply;
    kk_code_t flips[2];
    longint unsigned w;
    int unsigned counted;
    int unsigned slot;
    begin_test("upset_meets_message_write");
    flips = '{FlipsEmpty, FlipsPoison};
    for (int i = 0; i < 2; i++) begin
      pop_enable = 1'b1;
      drain();
      expect_true(m_queue.size() == 0, "queue empty");
      mark_log();
      reply = reply_bytes(next_seq, 4'h2, AddrVersion, VersionValue, 8'h00);
      send_request(4'h2, next_seq, AddrVersion, 16'h0000);
      next_seq++;
      while (!m_exec_valid) begin
        @(posedge clk);
      end
      w = m_exec_cycle;
      slot = queue_slot(0);
      counted = sc_mismatch_cycles;
      upset_word_bits(slot, flips[i], w);
      expect_true(u_agent.u_queue.reply_take && u_agent.u_queue.tail == slot,
                  "the upset met the reply's write");
      drain();
      take_messages(got, 1'b0);
      expect_true(got.size() == 1 && got[0] == (i == 0 ? damaged_message(reply, '0) : reply),
                  $sformatf("syndrome %h: %0d messages, first %h", ref_syndrome(flips[i]),
                            got.size(), got.size() != 0 ? got[0].bytes : '0));
      expect_counted(counted, i == 0 ? 1 : 0, $sformatf("syndrome %h", ref_syndrome(flips[i])));
    end
    end_test();
  endtask

  // a double-bit error in the stored request clears it, so a retry executes again
  task automatic test_stored_double_error();
    msg_t got[$];
    msg_t first;
    longint unsigned w;
    int unsigned counted;
    int unsigned accesses;
    logic [15:0] addr;
    begin_test("stored_request_double_error");
    pop_enable = 1'b1;
    write_register(AddrCounters + 16'(CntScDuplicate), 16'h0000);
    addr = AddrCounters + 16'(CntDlCorrected);
    first = reply_bytes(next_seq, 4'h1, addr, 16'h5A5A, 8'h00);
    mark_log();
    send_request(4'h1, next_seq, addr, 16'h5A5A);
    drain();
    hw_saturate = 1'b1;
    wait_cycles(20);
    hw_saturate = 1'b0;
    counted = sc_mismatch_cycles;
    upset_word_bits(StoredWord, FlipsStored, cycle + 2);
    send_request(4'h1, next_seq, addr, 16'h5A5A);
    next_seq++;
    drain();
    take_replies(got);
    expect_true(got.size() == 2 && got[0] == first && got[1] == first, "both replies");
    expect_counted(counted, 1, "double-bit error in the stored request");
    expect_read(addr, 16'd0, "counter cleared again, so the retry executed");
    expect_read(AddrCounters + 16'(CntScDuplicate), 16'd0, "no duplicate counted");

    // around the duplicate test and the access, the retry executes unless its replay came first
    for (int offset = -2; offset <= 1; offset++) begin
      send_request(4'h2, next_seq, AddrId, 16'h0000);
      drain();
      mark_log();
      send_request(4'h2, next_seq, AddrId, 16'h0000);
      next_seq++;
      while (!m_exec_valid) begin
        @(posedge clk);
      end
      w = m_exec_cycle;
      accesses = access_cycle.size();
      counted = sc_mismatch_cycles;
      upset_word_bits(StoredWord, FlipsStored, w + longint'(offset));
      drain();
      expect_true((access_cycle.size() == accesses + 1 && access_cycle[$] == w) == (offset <= 0),
                  $sformatf("upset %0d cycles from the access: retry executed %b", offset,
                            access_cycle[$] == w));
      expect_counted(counted, 1, $sformatf("upset %0d cycles from the access", offset));
      take_replies(got);
      expect_true(got.size() == 1 && got[0] == reply_bytes(next_seq - 8'd1, 4'h2, AddrId,
                                                           16'h4B46, 8'h00), $sformatf(
                  "reply with the upset %0d cycles from the access", offset));
    end
    expect_read(AddrCounters + 16'(CntScDuplicate), 16'd1, "only the late upset left a replay");
    end_test();
  endtask

  // The stand-in schedule's frame number is moved to 8,536 frames before its wrap, so the test
  // sees both wraps in 17,000 frames instead of counting 65,536 frames from reset. Its sequence
  // number wraps every 256 messages of the 64-frame interval.
  localparam logic [15:0] StatusWrapStart = 16'd57000;
  localparam int unsigned StatusWrapFrames = 17000;
  localparam int unsigned StatusWrapMessages = 260;

  // The schedule and the model move together, outside the cycle after an enable, where the
  // schedule's next state is still to be loaded. A pending switch keeps its distance in frames.
  task automatic move_frame_number(logic [15:0] frame);
    logic [15:0] delta;
    while (m_sched_load) @(posedge clk);
    delta = frame - m_sched.frame_number;
    m_sched.frame_number = frame;
    if (m_sched.pending) m_sched.switch_frame = m_sched.switch_frame + delta;
    m_sched_after = m_sched;
    m_frame = (int'(frame) + 1) % 65536;
  endtask

  // status sequence and frame numbers wrap
  task automatic test_status_wrap();
    int unsigned seqs[$];
    int unsigned frames[$];
    int unsigned seq_wraps;
    int unsigned frame_wraps;
    begin_test("status_number_wrap");
    pop_enable = 1'b1;
    move_frame_number(StatusWrapStart);
    write_register(AddrInterval, 16'd64);
    mark_log();
    wait_cycles(StatusWrapFrames * FrameCycles);
    for (int i = log_mark; i < popped.size(); i++) begin
      if (popped[i].bytes[0] == 8'h02) begin
        seqs.push_back(popped[i].bytes[1]);
        frames.push_back({popped[i].bytes[2], popped[i].bytes[3]});
        expect_true(popped[i].length == 5'(StatusBytes), $sformatf(
                    "status message of %0d bytes", popped[i].length));
      end
    end
    expect_true(seqs.size() >= StatusWrapMessages, $sformatf("%0d status messages", seqs.size()));
    seq_wraps   = 0;
    frame_wraps = 0;
    for (int i = 1; i < seqs.size(); i++) begin
      expect_true((seqs[i] - seqs[i-1]) % 256 == 1, $sformatf(
                  "status sequence %0d after %0d", seqs[i], seqs[i-1]));
      if (seqs[i] < seqs[i-1]) seq_wraps++;
      if (i >= 2) begin
        expect_true((frames[i] - frames[i-1]) % 65536 == 64, $sformatf(
                    "status frame %0d after %0d", frames[i], frames[i-1]));
      end
      if (frames[i] < frames[i-1]) frame_wraps++;
    end
    expect_true(seq_wraps != 0, "status sequence wrapped from 255 to 0");
    expect_true(frame_wraps != 0, "frame number wrapped past 65535");
    write_register(AddrInterval, 16'd1024);
    end_test();
  endtask

  // UP_CODE and UP_SWITCH through one change to FEC8 and one back
  function automatic int unsigned acting_frame(longint unsigned access);
    return int'((access / FrameCycles + 1) % 65536);
  endfunction

  function automatic bit in_pending_window(longint unsigned read_access, int unsigned acting,
                                           int unsigned switch_frame);
    return read_access >= FrameCycles * acting + 1 && read_access <= FrameCycles * switch_frame;
  endfunction

  task automatic test_code_registers();
    int unsigned acting;
    int unsigned switch_frame;
    logic [15:0] value;
    logic [7:0] status;
    begin_test("up_code_registers");
    sched_random = 1'b0;
    pop_enable = 1'b1;
    write_register(AddrUpMode, 16'h0000);
    expect_read(AddrUpCode, 16'h0000, "UP_CODE reset value");
    expect_read(AddrUpSwitch, 16'h0000, "UP_SWITCH reset value");

    // to FEC8, read while pending and after the switch
    write_register(AddrUpCode, 16'hFFFF);
    acting = acting_frame(access_cycle[$]);
    switch_frame = (acting + LeadFrames) % 65536;
    read_register(AddrUpCode, value, status);
    expect_true(in_pending_window(access_cycle[$], acting, switch_frame),
                "UP_CODE read while the change is pending");
    expect_true(value == 16'h0601 && status == 8'h00, $sformatf(
                "UP_CODE pending FEC8 reads %h status %h, expected 0601", value, status));
    wait_cycles(4 * FrameCycles);
    read_register(AddrUpSwitch, value, status);
    expect_true(access_cycle[$] > FrameCycles * switch_frame, "UP_SWITCH read after the switch");
    expect_true(value == 16'h0000 && status == 8'h00, $sformatf(
                "UP_SWITCH after the switch reads %h, expected 0", value));
    expect_read(AddrUpCode, 16'h0101, "UP_CODE in FEC8");

    // read-only switch frame
    write_register(AddrUpSwitch, 16'h1234);
    expect_read(AddrUpSwitch, 16'h0000, "UP_SWITCH write has no effect");

    // back to standard
    write_register(AddrUpCode, 16'hFFFE);
    acting = acting_frame(access_cycle[$]);
    switch_frame = (acting + LeadFrames) % 65536;
    read_register(AddrUpSwitch, value, status);
    expect_true(in_pending_window(access_cycle[$], acting, switch_frame),
                "UP_SWITCH read while the change is pending");
    expect_true(value == 16'(switch_frame) && status == 8'h00, $sformatf(
                "UP_SWITCH reads %h, expected %h", value, 16'(switch_frame)));
    wait_cycles(10 * FrameCycles);
    expect_read(AddrUpCode, 16'h0000, "UP_CODE back in the standard code");
    expect_read(AddrUpSwitch, 16'h0000, "UP_SWITCH with no change pending");
    end_test();
  endtask

  // a read whose access falls in the cycle of enable n shows the state after enable n - 1
  task automatic test_enable_cycle_read();
    logic [15:0] addr;
    logic [15:0] value;
    logic [15:0] shown;
    logic [15:0] next;
    logic [7:0] status;
    longint unsigned access;
    int unsigned frame;
    int unsigned telling;
    begin_test("code_read_in_enable_cycle");
    sched_random = 1'b1;
    pop_enable = 1'b1;
    telling = 0;
    for (int i = 0; i < 12; i++) begin
      addr = i % 2 == 0 ? AddrUpCode : AddrUpSwitch;
      align_phase = 8;
      wait_cycles(2 * FrameCycles);
      read_register(addr, value, status);
      access = access_cycle[$];
      frame = int'((access / FrameCycles) % 65536);
      expect_true(access % FrameCycles == 0, $sformatf("access in cycle %0d, not an enable",
                                                       access));
      if (after_trace.exists((frame + 65535) % 65536) && after_trace.exists(frame)) begin
        shown = addr == AddrUpCode ? up_code_value(m_up_code, after_trace[(frame+65535)%65536]) :
            up_switch_value(after_trace[(frame+65535)%65536]);
        next = addr == AddrUpCode ? up_code_value(m_up_code, after_trace[frame]) :
            up_switch_value(after_trace[frame]);
        expect_true(value == shown && status == 8'h00, $sformatf(
                    "read of %h at enable %0d is %h, the state after the previous enable is %h",
                    addr, frame, value, shown));
        telling += int'(shown != next);
      end else begin
        report($sformatf("no schedule state recorded around frame %0d", frame));
      end
      @(posedge clk);
    end
    expect_true(telling >= 4, $sformatf("%0d reads told the two states apart", telling));
    sched_random = 1'b0;
    end_test();
  endtask

  // the status message of enable n carries the code state after the steps of enable n
  task automatic test_status_code_flags();
    kk_code_state_t s;
    kk_code_state_t previous;
    logic [7:0] flags;
    int unsigned frame;
    int unsigned messages;
    int unsigned telling;
    begin_test("status_code_flags");
    sched_random = 1'b1;
    pop_enable = 1'b1;
    write_register(AddrInterval, 16'd64);
    mark_log();
    wait_cycles(64 * 16 * FrameCycles);
    sched_random = 1'b0;
    messages = 0;
    telling = 0;
    for (int i = log_mark; i < popped.size(); i++) begin
      if (popped[i].bytes[0] != 8'h02) continue;
      messages++;
      frame = {popped[i].bytes[2], popped[i].bytes[3]};
      expect_true(popped[i].length == 5'(StatusBytes) && popped[i].bytes[7] == 8'h00, $sformatf(
                  "status message of %0d bytes %h", popped[i].length, popped[i].bytes));
      if (!after_trace.exists(frame) || !after_trace.exists((frame + 65535) % 65536)) begin
        report($sformatf("no schedule state recorded for frame %0d", frame));
        continue;
      end
      s = after_trace[frame];
      previous = after_trace[(frame+65535)%65536];
      flags = popped[i].bytes[4];
      expect_true(flags[7:2] == {3'b000, s.pending && s.pending_code == KK_CODE_FEC8, s.pending,
                                 s.code == KK_CODE_FEC8}, $sformatf(
                  "status flags %b of frame %0d, code state %p", flags, frame, s));
      expect_true({popped[i].bytes[5], popped[i].bytes[6]} == up_switch_value(s), $sformatf(
                  "status switch frame %h of frame %0d, expected %h", {popped[i].bytes[5],
                                                                       popped[i].bytes[6]},
                  frame, up_switch_value(s)));
      telling += int'(up_code_value(1'b0, s) != up_code_value(1'b0, previous) ||
                      up_switch_value(s) != up_switch_value(previous));
    end
    expect_true(messages >= 12, $sformatf("%0d status messages", messages));
    expect_true(telling >= 6, $sformatf("%0d messages told the two states apart", telling));
    write_register(AddrInterval, 16'd1024);
    end_test();
  endtask

  // active copies of the check unit's or the clock-phase monitor's settings, side by side
  function automatic logic [$bits(check_config_t)+$bits(clkmon_config_t)-1:0] active_views();
    return {check_active_view(), clkmon_active_view()};
  endfunction

  // a shadow write and the cycle from which its active copy changes
  task automatic load_timing(logic [15:0] addr, logic [15:0] data, bit on_enable);
    longint unsigned write_cycle;
    longint unsigned change_cycle;
    logic [$bits(check_config_t)+$bits(clkmon_config_t)-1:0] previous;
    previous = active_views();
    // fields in cycle 8 mod 9 put the access on a frame enable
    align_phase = on_enable ? 8 : 0;
    wait_cycles(2 * FrameCycles);
    mark_log();
    send_request(4'h1, next_seq, addr, data);
    next_seq++;
    write_cycle  = 0;
    change_cycle = 0;
    while (tx_q.size() != 0 || change_cycle == 0) begin
      @(negedge clk);
      #2;
      if (reg_req.valid && write_cycle == 0) write_cycle = cycle;
      if (write_cycle != 0 && change_cycle == 0 && active_views() != previous) begin
        change_cycle = cycle;
      end
      if (write_cycle != 0 && cycle > write_cycle + 30) break;
    end
    if (on_enable) begin
      expect_true(write_cycle % FrameCycles == 0, $sformatf("write of %h on an enable", addr));
      expect_true(change_cycle == write_cycle + FrameCycles + 1, $sformatf(
                  "write of %h in %0d, active in %0d", addr, write_cycle, change_cycle));
    end else begin
      expect_true(write_cycle % FrameCycles == 1, $sformatf(
                  "write of %h one cycle after an enable", addr));
      expect_true(change_cycle == write_cycle + FrameCycles, $sformatf(
                  "write of %h in %0d, active in %0d", addr, write_cycle, change_cycle));
    end
    @(posedge clk);
    drain();
  endtask

  // written after the falling-edge process, because a write at the rising edge races the flops
  task automatic drive_check_status(kk_chk_hw2reg_t value);
    @(negedge clk);
    #2;
    chk_status = value;
    @(posedge clk);
  endtask

  task automatic test_check_registers();
    logic [15:0] value;
    logic [7:0] status;
    kk_chk_hw2reg_t driven;
    begin_test("check_registers");
    hw_random = 1'b0;
    drive_check_status('0);
    do_reset(2);
    tx_q.delete();

    // reset values
    expect_read(AddrCheckControl, 16'h0000, "CHECK_CONTROL reset value");
    expect_read(AddrCheckPatternHi, 16'h0000, "CHECK_PATTERN_HI reset value");
    expect_read(AddrCheckPatternLo, 16'h0000, "CHECK_PATTERN_LO reset value");
    expect_read(AddrCheckMask, 16'h0000, "CHECK_MASK reset value");
    expect_read(AddrCheckStatus, 16'h0000, "CHECK_STATUS with the unit idle");
    expect_true(check_active_view() == '0 && !chk_reg2hw.inject_once &&
                    chk_reg2hw.counter_clear == '0, "check outputs after reset");

    // shadow values read back, reserved and write-one bits read zero
    write_register(AddrCheckControl, 16'hFEFA);
    expect_read(AddrCheckControl, 16'h000A, "CHECK_CONTROL keeps bits 3:0 only");
    write_register(AddrCheckPatternHi, 16'hDEAD);
    write_register(AddrCheckPatternLo, 16'hBEEF);
    write_register(AddrCheckMask, 16'hFE5A);
    expect_read(AddrCheckPatternHi, 16'hDEAD, "CHECK_PATTERN_HI");
    expect_read(AddrCheckPatternLo, 16'hBEEF, "CHECK_PATTERN_LO");
    expect_read(AddrCheckMask, 16'h005A, "CHECK_MASK keeps bits 8:0");
    expect_true(check_active_view() == '{control: 4'hA, pattern: 32'hDEADBEEF, mask: 9'h05A},
                "active copies after the frame enable");
    write_register(AddrCheckMask, 16'h01FF);
    expect_true(chk_reg2hw.mask == 9'h1FF, "all nine words in the active mask");

    // active copies load at the first enable after the write
    load_timing(AddrCheckControl, 16'h0005, 1'b1);
    load_timing(AddrCheckControl, 16'h0003, 1'b0);
    load_timing(AddrCheckPatternHi, 16'h1234, 1'b1);
    load_timing(AddrCheckPatternHi, 16'h8001, 1'b0);
    load_timing(AddrCheckPatternLo, 16'h5678, 1'b1);
    load_timing(AddrCheckPatternLo, 16'h0001, 1'b0);
    load_timing(AddrCheckMask, 16'h0100, 1'b1);
    load_timing(AddrCheckMask, 16'h0001, 1'b0);
    expect_true(check_active_view() == '{control: 4'h3, pattern: 32'h80010001, mask: 9'h001},
                "active copies after the timed writes");

    // inject once, a pulse in the access cycle that reads as zero
    inject_once_cycle.delete();
    write_register(AddrCheckControl, 16'h0109);
    expect_true(inject_once_cycle.size() == 1 && inject_once_cycle[0] == access_cycle[$],
                $sformatf("%0d inject_once pulses for one write", inject_once_cycle.size()));
    expect_read(AddrCheckControl, 16'h0009, "inject once reads zero");
    write_register(AddrCheckControl, 16'h0001);
    write_register(AddrCheckPatternHi, 16'h0100);
    expect_true(inject_once_cycle.size() == 1, "no pulse without bit 8 of CHECK_CONTROL");
    align_phase = 8;
    wait_cycles(2 * FrameCycles);
    write_register(AddrCheckControl, 16'h0100);
    expect_true(inject_once_cycle.size() == 2 && inject_once_cycle[1] == access_cycle[$] &&
                    access_cycle[$] % FrameCycles == 0, "inject once in an enable cycle");

    // status fields
    driven = '0;
    driven.locked = 1'b1;
    driven.code = KK_CODE_FEC8;
    driven.active = 1'b1;
    driven.phase = 4'd8;
    drive_check_status(driven);
    expect_read(AddrCheckStatus, 16'h0087, "CHECK_STATUS locked at phase 8 in FEC8");
    driven.locked = 1'b0;
    driven.code = KK_CODE_STANDARD;
    driven.phase = 4'd0;
    drive_check_status(driven);
    expect_read(AddrCheckStatus, 16'h0004, "CHECK_STATUS active and hunting");
    driven.locked = 1'b1;
    driven.active = 1'b0;
    driven.phase = 4'd5;
    drive_check_status(driven);
    expect_read(AddrCheckStatus, 16'h0051, "CHECK_STATUS locked at phase 5");
    driven.locked = 1'b0;
    driven.code = KK_CODE_FEC8;
    driven.phase = 4'd15;
    drive_check_status(driven);
    expect_read(AddrCheckStatus, 16'h00F2, "CHECK_STATUS code and phase field");
    write_register(AddrCheckStatus, 16'hFFFF);
    expect_read(AddrCheckStatus, 16'h00F2, "CHECK_STATUS write has no effect");

    // counters read directly, one clear pulse per counter
    for (int j = 0; j < CheckCounters; j++) begin
      driven.counter[j] = 16'(16'h1111 * (j + 1)) ^ 16'h8000;
    end
    driven.counter[0] = 16'hFFFF;
    drive_check_status(driven);
    for (int j = 0; j < CheckCounters; j++) begin
      expect_read(AddrCheckCounters + 16'(j), driven.counter[j], $sformatf("check counter %0d", j));
    end
    counter_clear_log.delete();
    write_register(AddrCheckStatus, 16'h0000);
    write_register(AddrCheckControl, 16'h0000);
    expect_true(counter_clear_log.size() == 0, "no clear from other check registers");
    for (int j = 0; j < CheckCounters; j++) begin
      write_register(AddrCheckCounters + 16'(j), j % 2 == 0 ? 16'hFFFF : 16'h0000);
      expect_true(counter_clear_log.size() == j + 1, $sformatf(
                  "%0d clear pulses after %0d counter writes", counter_clear_log.size(), j + 1));
      if (counter_clear_log.size() == j + 1) begin
        expect_true(counter_clear_log[j].cycle == access_cycle[$] &&
                        counter_clear_log[j].clear == 8'(1) << j, $sformatf(
                    "clear %b in cycle %0d for counter %0d written in %0d",
                    counter_clear_log[j].clear, counter_clear_log[j].cycle, j, access_cycle[$]));
      end
    end
    read_register(AddrCheckCounters + 16'd3, value, status);
    expect_true(value == driven.counter[3] && status == 8'h00,
                "counters are the unit's values, not cleared here");
    drive_check_status('0);
    end_test();
  endtask

  task automatic drive_clkmon_status(kk_clkmon_hw2reg_t value);
    @(negedge clk);
    #2;
    clkmon_status = value;
    @(posedge clk);
  endtask

  // one write and the pulses it must give, in its access cycle only
  task automatic expect_clkmon_pulses(logic [15:0] addr, logic [15:0] data, logic [9:0] expected,
                                      string what);
    clkmon_log.delete();
    write_register(addr, data);
    if (expected == '0) begin
      expect_true(clkmon_log.size() == 0, $sformatf("%s gives no pulse", what));
    end else begin
      expect_true(
          clkmon_log.size() == 1 && clkmon_log[0].cycle == access_cycle[$] &&
                      clkmon_log[0].pulses == expected,
          $sformatf(
          "%s: %0d pulse cycles, first %b, expected %b in the access cycle",
          what,
          clkmon_log.size(),
          clkmon_log.size() != 0 ? clkmon_log[0].pulses : 10'h0,
          expected
          ));
    end
  endtask

  // configuration broadcast registers
  // the unit itself is not built here, so its status bits and sent pulses are driven directly
  kk_bcast_hw2reg_t bcast_drive = '0;
  int bcast_sent_pulses = 0;

  always @(negedge clk) begin
    bcast_status <= bcast_drive;
    bcast_status.sent <= bcast_sent_pulses > 0;
    if (bcast_sent_pulses > 0) begin
      bcast_sent_pulses <= bcast_sent_pulses - 1;
    end
  end

  function automatic bit bcast_guarded(logic [15:0] addr);
    return (addr >= AddrBcastControl && addr <= AddrBcastStart) || addr >= AddrBcastData;
  endfunction

  function automatic bit bcast_read(logic [15:0] addr, output logic [15:0] value);
    value = '0;
    if (addr >= AddrBcastData) begin
      value = m_bcast.data[addr-AddrBcastData];
      return 1'b1;
    end
    case (addr)
      AddrBcastControl: value = m_bcast.control;
      AddrBcastBunch: value = 16'(m_bcast.bunch);
      AddrBcastLaunch: value = 16'(m_bcast.launch);
      AddrBcastMaskLow: value = m_bcast.mask[15:0];
      AddrBcastMaskHigh: value = m_bcast.mask[31:16];
      AddrBcastStart: value = '0;
      AddrBcastStatus:
      value = 16'(bcast_status.busy) | (16'(bcast_status.waiting) << 1) |
          (16'(bcast_status.aborted) << 2);
      AddrBcastSent: value = m_bcast.sent;
      AddrBcastRefused: value = m_bcast.refused;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic void bcast_write(logic [15:0] addr, logic [15:0] data,
                                      inout bcast_events_t events);
    logic [5:0] length;
    logic [15:0] ignored;
    if (!bcast_read(addr, ignored)) begin
      return;
    end
    if (addr == AddrBcastStart && data[1] && bcast_status.busy) begin
      events.abort_request = 1'b1;
    end else if (bcast_guarded(addr) && bcast_status.busy) begin
      events.status  = 8'h02;
      events.refused = 1'b1;
    end else if (addr == AddrBcastBunch && int'(data[11:0]) >= Cfg.orbit_length) begin
      events.status  = 8'h03;
      events.refused = 1'b1;
    end else if (addr >= AddrBcastData) begin
      m_bcast.data[addr-AddrBcastData] = data;
    end else begin
      case (addr)
        AddrBcastControl: begin
          length = data[5:0];
          if (length == 6'd0) begin
            length = 6'd1;
          end else if (length > 6'd32) begin
            length = 6'd32;
          end
          m_bcast.control = {3'b000, data[12:8], 2'b00, length};
        end
        AddrBcastBunch: m_bcast.bunch = data[11:0];
        AddrBcastLaunch: m_bcast.launch = data[3:0] > 4'd8 ? 4'd8 : data[3:0];
        AddrBcastMaskLow: m_bcast.mask[15:0] = data & 16'((64'd1 << Channels) - 1);
        AddrBcastMaskHigh: m_bcast.mask[31:16] = data & 16'(((64'd1 << Channels) - 1) >> 16);
        AddrBcastSent: events.sent_clear = 1'b1;
        AddrBcastRefused: events.refused_clear = 1'b1;
        default: ;
      endcase
    end
  endfunction

  // counters at the end of a cycle, where a clear beats an event
  function automatic void bcast_count(bcast_events_t events);
    m_bcast.abort_request = events.abort_request;
    if (events.sent_clear) begin
      m_bcast.sent = '0;
    end else if (bcast_status.sent && m_bcast.sent != 16'hFFFF) begin
      m_bcast.sent++;
    end
    if (events.refused_clear) begin
      m_bcast.refused = '0;
    end else if (events.refused && m_bcast.refused != 16'hFFFF) begin
      m_bcast.refused++;
    end
  endfunction

  task automatic check_bcast_outputs(bit write_now);
    logic expected_start;
    bit buffer_equal;
    expected_start = write_now && m_exec_req.addr == AddrBcastStart && m_exec_req.data[0] &&
        !bcast_status.busy;
    buffer_equal = 1'b1;
    for (int k = 0; k < BcastWords; k++) begin
      buffer_equal &= {bcast_reg2hw.buffer[2*k], bcast_reg2hw.buffer[2*k+1]} == m_bcast.data[k];
    end
    `TB_CHECK(bcast_reg2hw.start == expected_start && bcast_reg2hw.abort_request == m_bcast.abort_request,
              $sformatf("broadcast start %b and abort %b, expected %b and %b", bcast_reg2hw.start,
                        bcast_reg2hw.abort_request, expected_start, m_bcast.abort_request))
    `TB_CHECK(
        bcast_reg2hw.length == m_bcast.control[5:0] && bcast_reg2hw.repeat_count == m_bcast.control[11:8] && bcast_reg2hw.mode == kk_bcast_mode_e'(m_bcast.control[12]) && bcast_reg2hw.bunch == m_bcast.bunch && bcast_reg2hw.launch == m_bcast.launch && bcast_reg2hw.mask == m_bcast.mask && buffer_equal,
        $sformatf("broadcast registers %p, expected %p", bcast_reg2hw, m_bcast))
  endtask

  task automatic bcast_write_status(logic [15:0] addr, logic [15:0] value, logic [7:0] status,
                                    string what);
    msg_t expected[$];
    msg_t got[$];
    mark_log();
    expected.push_back(reply_bytes(next_seq, 4'h1, addr, value, status));
    send_request(4'h1, next_seq, addr, value);
    next_seq++;
    drain();
    take_replies(got);
    expect_true(got.size() == 1 && got[0] == expected[0], $sformatf(
                "%s: write of %h to %h got %0d replies, status %h, expected %h", what, value,
                addr, got.size(), got.size() == 1 ? got[0].bytes[7] : 8'hFF, status));
  endtask

  // start and abort as the unit sees them in the access cycle and the cycle after it
  task automatic expect_bcast_pulses(logic [15:0] data, bit start_expected, bit abort_expected,
                                     string what);
    bit seen;
    logic at_access;
    logic abort_at_access;
    logic abort_after;
    seen = 1'b0;
    at_access = 1'b0;
    abort_at_access = 1'b0;
    abort_after = 1'b0;
    send_request(4'h1, next_seq, AddrBcastStart, data);
    next_seq++;
    for (int wait_count = 0; wait_count < 200 && !seen; wait_count++) begin
      @(negedge clk);
      #2;
      if (reg_req.valid) begin
        at_access = bcast_reg2hw.start;
        abort_at_access = bcast_reg2hw.abort_request;
        @(negedge clk);
        #2;
        abort_after = bcast_reg2hw.abort_request;
        expect_true(!bcast_reg2hw.start, $sformatf("%s: start lasts one cycle", what));
        seen = 1'b1;
      end
    end
    expect_true(seen, $sformatf("%s: no register access", what));
    expect_true(at_access == start_expected && !abort_at_access, $sformatf(
                "%s: start %b and abort %b in the access cycle, expected %b and 0", what,
                at_access, abort_at_access, start_expected));
    expect_true(abort_after == abort_expected, $sformatf(
                "%s: abort %b in the cycle after the access, expected %b", what, abort_after,
                abort_expected));
    drain();
  endtask

  task automatic test_bcast_registers();
    logic [15:0] value;
    logic [7:0] status;
    logic [15:0] guarded[$];
    begin_test("bcast_registers");
    hw_random = 1'b0;
    bcast_drive = '0;
    do_reset(2);
    tx_q.delete();

    // reset values
    expect_read(AddrBcastControl, 16'h0001, "BCAST_CONTROL reset value");
    expect_read(AddrBcastBunch, 16'h0000, "BCAST_BUNCH reset value");
    expect_read(AddrBcastLaunch, 16'h0000, "BCAST_LAUNCH reset value");
    expect_read(AddrBcastMaskLow, 16'h0000, "BCAST_MASK_LOW reset value");
    expect_read(AddrBcastMaskHigh, 16'h0000, "BCAST_MASK_HIGH reset value");
    expect_read(AddrBcastStart, 16'h0000, "BCAST_START reads zero");
    expect_read(AddrBcastStatus, 16'h0000, "BCAST_STATUS with the unit idle");
    expect_read(AddrBcastSent, 16'h0000, "BCAST_SENT reset value");
    expect_read(AddrBcastRefused, 16'h0000, "BCAST_REFUSED reset value");
    for (int k = 0; k < BcastWords; k += 5) begin
      expect_read(AddrBcastData + 16'(k), 16'h0000, $sformatf("BCAST_DATA%0d reset value", k));
    end
    for (int a = 16'h0079; a <= 16'h007F; a += 3) begin
      read_register(16'(a), value, status);
      expect_true(value == 16'h0000 && status == 8'h01, $sformatf("read of the gap at %h", a));
    end
    read_register(AddrBcastData + 16'(BcastWords), value, status);
    expect_true(status == 8'h01, "read past BCAST_DATA15");
    expect_read(AddrSeu + 16'(UnitBcast), 16'h0000, "SEU_BCAST reset value");

    // fields and clamps
    write_register(AddrBcastControl, 16'h0040);
    expect_read(AddrBcastControl, 16'h0001, "length 0 stores 1");
    write_register(AddrBcastControl, 16'h0021);
    expect_read(AddrBcastControl, 16'h0020, "length 33 stores 32");
    write_register(AddrBcastControl, 16'hFFFF);
    expect_read(AddrBcastControl, 16'h1F20, "length 63 stores 32 beside repeat 15 and mode 1");
    write_register(AddrBcastControl, 16'h0A05);
    expect_read(AddrBcastControl, 16'h0A05, "length 5, repeat 10, mode 0");
    write_register(AddrBcastLaunch, 16'h0009);
    expect_read(AddrBcastLaunch, 16'h0008, "launch 9 stores 8");
    write_register(AddrBcastLaunch, 16'hFFF3);
    expect_read(AddrBcastLaunch, 16'h0003, "launch field of 0xFFF3");
    write_register(AddrBcastBunch, 16'h0DEB);
    expect_read(AddrBcastBunch, 16'h0DEB, "bunch 3563");
    bcast_write_status(AddrBcastBunch, 16'h0DEC, 8'h03, "bunch 3564");
    expect_read(AddrBcastBunch, 16'h0DEB, "bunch kept after a refused write");
    expect_read(AddrBcastRefused, 16'h0001, "a bunch out of range is counted");
    bcast_write_status(AddrBcastBunch, 16'h1FFF, 8'h03, "bunch 4095 with bit 12 set");
    write_register(AddrBcastBunch, 16'hF123);
    expect_read(AddrBcastBunch, 16'h0123, "bunch field of 0xF123");
    write_register(AddrBcastMaskLow, 16'hFFFF);
    expect_read(AddrBcastMaskLow, 16'hFFFF, "mask of channels 15 to 0");
    write_register(AddrBcastMaskHigh, 16'hFFFF);
    expect_read(AddrBcastMaskHigh, 16'h00FF, "mask bits of absent channels read zero");
    for (int k = 0; k < BcastWords; k++) begin
      write_register(AddrBcastData + 16'(k), 16'h1357 ^ 16'(k * 16'h0911));
    end
    for (int k = 0; k < BcastWords; k++) begin
      expect_read(AddrBcastData + 16'(k), 16'h1357 ^ 16'(k * 16'h0911),
                  $sformatf("BCAST_DATA%0d", k));
    end
    expect_true({bcast_reg2hw.buffer[0], bcast_reg2hw.buffer[1]} == 16'h1357 &&
                    {bcast_reg2hw.buffer[30], bcast_reg2hw.buffer[31]} ==
                    (16'h1357 ^ 16'(15 * 16'h0911)),
                "buffer byte 2k in bits 15:8 of BCAST_DATA k");
    write_register(AddrBcastStatus, 16'hFFFF);
    expect_read(AddrBcastStatus, 16'h0000, "BCAST_STATUS ignores writes");
    write_register(AddrBcastRefused, 16'h5555);
    expect_read(AddrBcastRefused, 16'h0000, "BCAST_REFUSED cleared by a write");

    // status bits as the unit drives them
    bcast_drive = '{busy: 1'b1, waiting: 1'b1, aborted: 1'b0, sent: 1'b0};
    expect_read(AddrBcastStatus, 16'h0003, "busy and waiting");
    bcast_drive = '{busy: 1'b1, waiting: 1'b0, aborted: 1'b1, sent: 1'b0};
    expect_read(AddrBcastStatus, 16'h0005, "busy after an abort was recorded");
    bcast_drive = '{busy: 1'b0, waiting: 1'b0, aborted: 1'b1, sent: 1'b0};
    expect_read(AddrBcastStatus, 16'h0004, "aborted");

    // sends counted and cleared
    bcast_sent_pulses = 3;
    wait_cycles(6);
    expect_read(AddrBcastSent, 16'h0003, "three sends counted");
    write_register(AddrBcastSent, 16'h0000);
    expect_read(AddrBcastSent, 16'h0000, "BCAST_SENT cleared by a write");

    // writes refused while busy, each with no effect and counted
    bcast_drive = '{busy: 1'b1, waiting: 1'b0, aborted: 1'b0, sent: 1'b0};
    guarded = '{AddrBcastControl, AddrBcastBunch, AddrBcastLaunch, AddrBcastMaskLow,
                AddrBcastMaskHigh, AddrBcastStart, AddrBcastData, AddrBcastData + 16'd15};
    foreach (guarded[i]) begin
      bcast_write_status(guarded[i], 16'h0001, 8'h02, $sformatf("write of %h while busy",
                                                                guarded[i]));
    end
    bcast_write_status(AddrBcastBunch, 16'h0FFF, 8'h02, "bunch out of range while busy");
    expect_read(AddrBcastControl, 16'h0A05, "BCAST_CONTROL kept while busy");
    expect_read(AddrBcastBunch, 16'h0123, "BCAST_BUNCH kept while busy");
    expect_read(AddrBcastLaunch, 16'h0003, "BCAST_LAUNCH kept while busy");
    expect_read(AddrBcastMaskLow, 16'hFFFF, "BCAST_MASK_LOW kept while busy");
    expect_read(AddrBcastMaskHigh, 16'h00FF, "BCAST_MASK_HIGH kept while busy");
    expect_read(AddrBcastData, 16'h1357, "BCAST_DATA0 kept while busy");
    expect_read(AddrBcastStatus, 16'h0001, "reads are never refused");
    expect_read(AddrBcastRefused, 16'(guarded.size() + 1), "refused writes counted");

    // abort while busy, never refused and not counted
    expect_bcast_pulses(16'h0002, 1'b0, 1'b1, "abort while busy");
    expect_bcast_pulses(16'h0003, 1'b0, 1'b1, "abort and start while busy");
    expect_read(AddrBcastRefused, 16'(guarded.size() + 1), "aborts are not counted");
    write_register(AddrBcastRefused, 16'h0000);
    expect_read(AddrBcastRefused, 16'h0000, "BCAST_REFUSED cleared while busy");
    bcast_write_status(AddrBcastData + 16'd3, 16'hBEEF, 8'h02, "data write while busy");
    expect_read(AddrBcastRefused, 16'h0001, "counting goes on after a clear");

    // start and abort while idle
    bcast_drive = '0;
    expect_bcast_pulses(16'h0001, 1'b1, 1'b0, "start while idle");
    expect_bcast_pulses(16'h0003, 1'b1, 1'b0, "start with the abort bit while idle");
    expect_bcast_pulses(16'h0002, 1'b0, 1'b0, "abort while idle");
    write_register(AddrBcastLaunch, 16'h0005);
    expect_read(AddrBcastLaunch, 16'h0005, "BCAST_LAUNCH written once the unit is idle");
    expect_read(AddrBcastRefused, 16'h0001, "nothing refused while idle");
    end_test();
  endtask

  task automatic test_clkmon_registers();
    logic [15:0] value;
    logic [7:0] status;
    kk_clkmon_hw2reg_t driven;
    begin_test("clkmon_registers");
    hw_random = 1'b0;
    drive_clkmon_status('0);
    do_reset(2);
    tx_q.delete();

    // reset values
    expect_read(AddrClkmonControl, 16'h0000, "CLKMON_CONTROL reset value");
    expect_read(AddrClkmonEdgeRef, 16'h0000, "CLKMON_EDGE_REF reset value");
    expect_read(AddrClkmonEdgeLimit, 16'h0004, "CLKMON_EDGE_LIMIT reset value");
    expect_read(AddrClkmonOffsetRef, 16'h0000, "CLKMON_OFFSET_REF reset value");
    expect_read(AddrClkmonOffsetLimit, 16'h0024, "CLKMON_OFFSET_LIMIT reset value");
    expect_read(AddrClkmonStatus, 16'h0000, "CLKMON_STATUS with the monitor idle");
    expect_read(AddrClkmonCommand, 16'h0000, "CLKMON_COMMAND reads zero");
    expect_true(clkmon_active_view() == ClkmonReset && clkmon_pulse_view() == '0,
                "clock-phase outputs after reset");

    // shadow values and clamps on each field
    write_register(AddrClkmonControl, 16'hFFFF);
    expect_read(AddrClkmonControl, 16'h00F3, "CLKMON_CONTROL keeps bits 7:4, 1 and 0");
    write_register(AddrClkmonEdgeRef, 16'h0009);
    expect_read(AddrClkmonEdgeRef, 16'h0008, "edge reference 9 stores 8");
    write_register(AddrClkmonEdgeRef, 16'hFFF7);
    expect_read(AddrClkmonEdgeRef, 16'h0007, "edge reference field of 0xFFF7");
    write_register(AddrClkmonEdgeLimit, 16'h0005);
    expect_read(AddrClkmonEdgeLimit, 16'h0004, "edge limit 5 stores 4");
    write_register(AddrClkmonEdgeLimit, 16'h000B);
    expect_read(AddrClkmonEdgeLimit, 16'h0003, "edge limit field of 0x000B");
    write_register(AddrClkmonOffsetRef, 16'h0048);
    expect_read(AddrClkmonOffsetRef, 16'h0047, "offset reference 72 stores 71");
    write_register(AddrClkmonOffsetRef, 16'h00C5);
    expect_read(AddrClkmonOffsetRef, 16'h0045, "offset reference field of 0x00C5");
    write_register(AddrClkmonOffsetLimit, 16'h0025);
    expect_read(AddrClkmonOffsetLimit, 16'h0024, "offset limit 37 stores 36");
    write_register(AddrClkmonOffsetLimit, 16'h0047);
    expect_read(AddrClkmonOffsetLimit, 16'h0007, "offset limit field of 0x0047");
    expect_true(clkmon_active_view() ==
                '{
                    edge_enable: 1'b1,
                    offset_enable: 1'b1,
                    window_exp: 4'hF,
                    edge_ref: 4'd7,
                    edge_limit: 3'd3,
                    offset_ref: 7'd69,
                    offset_limit: 6'd7
                },
                "clock-phase active copies after the writes");

    // active copies load at the first enable after the write
    load_timing(AddrClkmonControl, 16'h0052, 1'b1);
    load_timing(AddrClkmonControl, 16'h0001, 1'b0);
    load_timing(AddrClkmonEdgeRef, 16'h0002, 1'b1);
    load_timing(AddrClkmonEdgeLimit, 16'h0001, 1'b0);
    load_timing(AddrClkmonOffsetRef, 16'h0011, 1'b1);
    load_timing(AddrClkmonOffsetLimit, 16'h0010, 1'b0);

    // commands act in the access cycle and leave the settings alone
    expect_clkmon_pulses(AddrClkmonCommand, 16'h0001, 10'b0000_00_01, "release");
    expect_clkmon_pulses(AddrClkmonCommand, 16'h0002, 10'b0000_00_10, "alarm clear");
    expect_clkmon_pulses(AddrClkmonCommand, 16'hFFFF, 10'b0000_00_11, "both commands");
    expect_clkmon_pulses(AddrClkmonCommand, 16'hFFFC, '0, "command without bits 1:0");
    expect_read(AddrClkmonCommand, 16'h0000, "CLKMON_COMMAND reads zero after writes");
    expect_read(AddrClkmonControl, 16'h0001, "a command leaves CLKMON_CONTROL");
    expect_clkmon_pulses(AddrClkmonControl, 16'h0301, '0, "CLKMON_CONTROL bits 9:8");
    expect_clkmon_pulses(AddrControl, 16'h0004, '0, "global alarm clear");

    // range and counter clears, one pulse each
    expect_clkmon_pulses(AddrClkmonEdgeRange, 16'h0000, 10'b0000_01_00, "edge range clear");
    expect_clkmon_pulses(AddrClkmonOffsetRange, 16'hFFFF, 10'b0000_10_00, "offset range clear");
    expect_clkmon_pulses(AddrClkmonEdgePhase, 16'hFFFF, '0, "CLKMON_EDGE_PHASE write");
    expect_clkmon_pulses(AddrClkmonStatus, 16'hFFFF, '0, "CLKMON_STATUS write");
    expect_clkmon_pulses(AddrClkmonBins, 16'hFFFF, '0, "CLKMON_BIN0 write");
    for (int k = 0; k < ClkmonCounters; k++) begin
      expect_clkmon_pulses(AddrClkmonCounters + 16'(k), 16'(k * 16'h1111), 10'(1) << (4 + k),
                           $sformatf("clock-phase counter %0d clear", k));
    end

    // status fields
    driven = '0;
    driven.edge_alarm = 1'b1;
    driven.fault_alarm = 1'b1;
    driven.settled_valid = 1'b1;
    driven.offset_range.valid = 1'b1;
    driven.held_exp = 4'hA;
    driven.edge_diff = -4'sd4;
    driven.edge_cycle = 4'd8;
    driven.settled_cycle = 4'd7;
    driven.edge_range = '{valid: 1'b1, minimum: -4'sd3, maximum: 4'sd4};
    driven.offset_diff = -7'sd36;
    driven.offset = 7'd71;
    driven.offset_range = '{valid: 1'b1, minimum: -7'sd1, maximum: 7'sd35};
    driven.held_window = 16'hFFFE;
    for (int p = 0; p < ClkmonBins; p++) begin
      driven.held_bins[p] = 16'(p == 0 ? 16'h8000 : 16'h0101 * p);
    end
    for (int k = 0; k < ClkmonCounters; k++) begin
      driven.counter[k] = k == 5 ? 16'hFFFF : 16'h1000 + 16'(k);
    end
    drive_clkmon_status(driven);
    expect_read(AddrClkmonStatus, 16'hA075, "CLKMON_STATUS bits");
    expect_read(AddrClkmonEdgePhase, 16'h078C, "CLKMON_EDGE_PHASE at -4, cycle 8, settled 7");
    expect_read(AddrClkmonEdgeRange, 16'h040D, "CLKMON_EDGE_RANGE -3 to 4");
    expect_read(AddrClkmonOffset, 16'h475C, "CLKMON_OFFSET -36 at offset 71");
    expect_read(AddrClkmonOffsetRange, 16'h237F, "CLKMON_OFFSET_RANGE -1 to 35");
    expect_read(AddrClkmonHeldWindow, 16'hFFFE, "CLKMON_HELD_WINDOW");
    for (int p = 0; p < ClkmonBins; p++) begin
      expect_read(AddrClkmonBins + 16'(p), driven.held_bins[p], $sformatf("CLKMON_BIN%0d", p));
    end
    for (int k = 0; k < ClkmonCounters; k++) begin
      expect_read(AddrClkmonCounters + 16'(k), driven.counter[k], $sformatf(
                  "clock-phase counter %0d", k));
    end
    driven = '0;
    driven.offset_alarm = 1'b1;
    driven.held = 1'b1;
    driven.edge_range.valid = 1'b1;
    driven.offset_valid = 1'b1;
    driven.held_exp = 4'h5;
    drive_clkmon_status(driven);
    expect_read(AddrClkmonStatus, 16'h50AA, "CLKMON_STATUS other bits");
    write_register(AddrClkmonStatus, 16'h0000);
    expect_read(AddrClkmonStatus, 16'h50AA, "CLKMON_STATUS write has no effect");

    // gaps of the map answer with an error
    foreach (clkmon_gaps[i]) begin
      read_register(clkmon_gaps[i], value, status);
      expect_true(value == 16'h0000 && status == 8'h01, $sformatf(
                  "read of the gap at %h", clkmon_gaps[i]));
    end
    drive_clkmon_status('0);
    end_test();
  endtask

  // disagreements of the check unit count for unit 12 like those of any other unit
  task automatic test_check_seu_counter();
    longint unsigned t;
    longint unsigned r;
    begin_test("check_unit_seu_counter");
    hw_random = 1'b0;
    monitor_random = 1'b0;
    record_mode = 1'b0;
    drain();
    seu_loop = 1'b1;
    write_register(AddrSeu + 16'(UnitCheck), 16'h0000);
    write_register(AddrSeu + 16'(UnitMonitor), 16'h0000);
    write_register(AddrControl, 16'h0004);
    wait_cycles(4);
    expect_true(!mon_alarm, "alarm cleared");
    expect_read(AddrSeu + 16'(UnitCheck), 16'd0, "SEU_CHECK cleared");

    // one cycle, then two
    t = cycle + 3;
    check_mismatch_at[t] = 1'b1;
    wait_cycles(6);
    expect_alarm(t, "0011", "check unit disagreement");
    expect_read(AddrSeu + 16'(UnitCheck), 16'd1, "SEU_CHECK after one cycle");
    check_mismatch_at[cycle+3] = 1'b1;
    check_mismatch_at[cycle+4] = 1'b1;
    wait_cycles(7);
    expect_read(AddrSeu + 16'(UnitCheck), 16'd3, "SEU_CHECK after two more cycles");

    // inside the reset window only the monitor counts
    write_register(AddrControl, 16'h0004);
    wait_cycles(4);
    glitch_net = 2;
    t = cycle + 1;
    check_mismatch_at[t] = 1'b1;
    wait_cycles(8);
    r = reset_split_cycle[$];
    expect_true(r == t, $sformatf("reset split in %0d, disagreement in %0d", r, t));
    expect_read(AddrSeu + 16'(UnitCheck), 16'd3, "SEU_CHECK held in the reset window");
    expect_read(AddrSeu + 16'(UnitMonitor), 16'd2, "SEU_MONITOR counts the reset window");

    // a write clears it
    write_register(AddrSeu + 16'(UnitCheck), 16'h1234);
    expect_read(AddrSeu + 16'(UnitCheck), 16'd0, "SEU_CHECK cleared by a write");
    check_mismatch_at.delete();
    seu_loop = 1'b0;
    record_mode = 1'b1;
    end_test();
  endtask

  // random traffic
  function automatic logic [15:0] random_address();
    int unsigned pick;
    pick = below(12);
    case (pick)
      0: return 16'(below(16));
      1, 2: return AddrCounters + 16'(below(16));
      3: return AddrSeu + 16'(below(16));
      4, 5, 6: return AddrChannels + 16'(below(16 * (Channels + 2)));
      7: return chance(1, 2) ? AddrInterval : AddrSuppressKeep;
      8: return 16'(rand32());
      9: return AddrCheckControl + 16'(below(17));
      10: return AddrClkmonControl + 16'(below(48));
      default: return 16'(below(8));
    endcase
  endfunction

  task automatic random_request(ref request_t last);
    request_t r;
    int unsigned kind;
    r.seq  = 8'(rand32());
    r.cmd  = chance(1, 2) ? 4'h1 : 4'h2;
    r.addr = random_address();
    r.data = chance(1, 3) ? 16'(below(200)) : 16'(rand32());
    if (r.addr == AddrControl && chance(3, 4)) begin
      r.data = 16'h0004;
    end
    kind = below(20);
    if (kind < 4) begin
      r = last;
    end else if (kind < 6) begin
      r.seq = last.seq;
    end
    last = r;
    send(16'h0000);
    if (chance(1, 12)) begin
      send(16'h0000);
    end
    kind = below(25);
    send({4'hA, kind == 0 ? 4'(below(16)) : r.cmd, r.seq}, kind != 1, 1'b1, 0);
    send(r.addr, kind != 2, kind != 2, kind == 2 ? 5 : 0);
    send(r.data, kind != 3);
    send({kind == 4 ? 8'h80 : 8'h00, request_crc(r) ^ (kind == 5 ? 8'h10 : 8'h00)}, kind != 6);
    if (kind == 7) begin
      send(16'(rand32()));
    end
  endtask

  task automatic test_random(int unsigned requests);
    request_t last;
    begin_test("random_traffic");
    last = '{seq: 8'h00, cmd: 4'h2, addr: AddrId, data: 16'h0000};
    hw_random = 1'b1;
    monitor_random = 1'b1;
    pop_anytime = 1'b1;
    for (int unsigned i = 0; i < requests; i++) begin
      random_request(last);
      while (tx_q.size() > 6) begin
        @(posedge clk);
      end
      if (chance(1, 10)) begin
        pop_enable = !pop_enable;
      end
      if (chance(1, 60)) begin
        send(16'h0000, 1'b1, 1'b1, 3 + int'(below(60)));
      end
      if (chance(1, 150)) begin
        wait_cycles(int'(below(9 * 6)));
        reset_hold = 1 + int'(below(3));
      end
      if (chance(1, 40)) begin
        glitch_net = int'(below(3));
      end
      if (chance(1, 100)) begin
        sched_random = !sched_random;
      end
    end
    sched_random = 1'b0;
    pop_enable  = 1'b1;
    pop_anytime = 1'b0;
    drain();
    wait_cycles(8 * FrameCycles);
    hw_random = 1'b0;
    monitor_random = 1'b0;
    record_mode = 1'b1;
    end_test();
  endtask

  // main sequence
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed) && !$value$plusargs("verilator+seed+%d", seed)) begin
      seed = $urandom();
    end
    $display("seed %0d", seed);
    rng_state = seed == 0 ? 32'h1 : seed;
    for (int i = 0; i < 8; i++) begin
      void'(rand32());
    end
    model_reset();
    // reset goes low before the first clock edge
    #1 rst_n = '0;
    reset_hold = 4;
    wait_cycles(8);

    test_crc_reference();
    test_first_access();
    test_round_trip();
    test_code_registers();
    test_unknown_address();
    test_suppress_registers();
    test_same_sequence();
    test_retry_replays();
    test_first_after_reset();
    test_bad_start();
    test_abort_mid_request();
    test_crc_error();
    test_unknown_command();
    test_queue_full();
    test_pop_meets_full();
    test_double_drop();
    test_status_messages(16'd10, 64);
    test_status_messages(16'd100, 100);
    test_shadow_timing();
    test_check_registers();
    test_clkmon_registers();
    test_bcast_registers();
    test_enable_cycle_read();
    test_status_code_flags();
    test_counter_saturation();
    test_bunch_counter();
    test_fast_commands();
    test_monitor();
    test_reset_net_glitch();
    test_upset_counting();
    test_check_seu_counter();
    test_poisoned_messages();
    test_poisoned_fill();
    test_poisoned_empty_entry();
    test_upset_meets_write();
    test_stored_double_error();
    test_status_wrap();
    test_random(1500);

    $display(
        "cycles %0d, requests executed %0d, duplicates %0d, aborts %0d, CRC errors %0d, lost %0d",
        total_cycles, access_cycle.size(), stat_total[2], stat_total[1], stat_total[0],
        stat_total[3]);
    $display("%0d checks, %0d failed", checks, errors);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0 || errors != 0) begin
      $fatal(1, "%0d checks failed", errors);
    end
    $finish;
  end

endmodule

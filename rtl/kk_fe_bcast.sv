module kk_fe_bcast
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT
) (
    input  logic                                clk_i,
    input  kk_rst_t                             rst_ni,
    input  logic                                frame_en_i,
    input  kk_bcast_reg2hw_t                    reg2hw_i,
    output kk_bcast_hw2reg_t                    hw2reg_o,
    input  kk_bcnt_t                            bcnt_i,
    input  logic             [             3:0] bcnt_step_i,
    input  logic                                core_clear_i,
    output logic             [CFG.channels-1:0] fe_cfg_o,
    output logic                                mismatch_o
);

  localparam int unsigned Channels = CFG.channels;
  localparam int unsigned PhaseWidth = 4;
  localparam int unsigned QuietWidth = 7;
  localparam int unsigned IndexWidth = KK_BCAST_LENGTH_W;
  localparam int unsigned WordWidth = 10;
  localparam logic [PhaseWidth-1:0] PhaseLast = PhaseWidth'(KK_FRAME_CYCLES - 1);
  // the start is decided two cycles ahead of its launch, so ten frames of idle line need 88
  // counted cycles at the decision
  localparam logic [QuietWidth-1:0] QuietFull =
      QuietWidth'(KK_BCAST_IDLE_CYCLES - KK_BCAST_DECIDE_CYCLES);
  localparam logic [3:0] StepWindow = 4'(KK_BCAST_SAMPLE_DELAY + KK_BCAST_DECIDE_CYCLES);
  localparam kk_bcnt_t OrbitLast = KK_BCNT_W'(CFG.orbit_length - 1);
  localparam logic [WordWidth-1:0] IdleWord = '1;
  localparam logic [7:0] CrcInit = KK_CRC8_INIT;

  if (Channels > KK_MAX_CHANNELS) begin : g_bad_channels
    $error("kk_fe_bcast: %0d channels exceed the mask", Channels);
  end

  typedef enum logic [1:0] {
    IDLE,
    WAIT,
    SEND
  } state_e;

  localparam int unsigned NumStates = 3;

  // a character is the start bit, the byte with bit 7 first and the stop bit, sent from bit 9
  typedef struct packed {
    logic [WordWidth-1:0]         word;
    logic [WordWidth-1:0]         next_word;
    logic [3:0]                   bit_count;
    logic [IndexWidth-1:0]        byte_index;
    logic [KK_BCAST_REPEAT_W-1:0] send_count;
    logic [7:0]                   crc;
  } engine_t;

  typedef struct packed {
    logic hold;
    logic aborted;
    logic go;
    logic sent;
  } flags_t;

  state_e                    state_d;
  state_e                    state_q;
  engine_t                   engine_d;
  engine_t                   engine_q;
  engine_t                   engine_start;
  flags_t                    flags_d;
  flags_t                    flags_q;
  logic     [  Channels-1:0] line_d;
  logic     [  Channels-1:0] line_q;
  logic     [  Channels-1:0] mask;
  logic     [PhaseWidth-1:0] phase_q;
  logic     [QuietWidth-1:0] quiet_q;
  logic                      quiet_clear;

  logic     [PhaseWidth-1:0] arm_phase;
  logic     [PhaseWidth-1:0] advance_phase;
  logic                      arm;
  logic                      advance;
  logic     [IndexWidth-1:0] length;
  logic     [IndexWidth-1:0] last_index;
  logic                      in_gap;
  logic                      last_send;
  kk_bcnt_t                  bcnt_next;
  kk_bcnt_t                  bcnt_predicted;
  logic                      bunch_match;
  logic                      start_due;
  logic                      launching;
  logic                      finishing;
  logic                      abandon;
  logic                      stepping;
  logic     [ WordWidth-1:0] fetched;

  logic                      state_mismatch;
  logic                      state_illegal;
  logic                      engine_mismatch;
  logic                      flags_mismatch;
  logic                      line_mismatch;
  logic                      phase_mismatch;
  logic                      quiet_mismatch;

  // frame phase, 0 in the cycle of each frame enable
  kk_tmr_counter #(
      .WIDTH    (PhaseWidth),
      .MAX_VALUE(PhaseLast),
      .SATURATE (1'b0)
  ) u_phase (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .load_i      (frame_en_i),
      .load_value_i(PhaseWidth'(1)),
      .inc_i       (1'b1),
      .q_o         (phase_q),
      .mismatch_o  (phase_mismatch)
  );

  // launch strobes
  // the lines load at the end of the cycle before launch cycle L (advance), and a start is
  // decided one cycle earlier still (arm)
  assign advance_phase = reg2hw_i.launch == '0 ? PhaseLast : reg2hw_i.launch - 1'b1;
  assign arm_phase = reg2hw_i.launch < 4'd2 ? reg2hw_i.launch + PhaseLast - 1'b1 :
      reg2hw_i.launch - 4'd2;
  assign arm = phase_q == arm_phase;
  assign advance = phase_q == advance_phase;

  // message shape
  assign length = reg2hw_i.length;
  assign last_index = length + IndexWidth'(2);
  assign in_gap = engine_q.byte_index == last_index && engine_q.bit_count == '0;
  assign last_send = engine_q.send_count == reg2hw_i.repeat_count;

  // bunch count predicted for the front end's sample of the first bit
  assign bcnt_next = bcnt_i == OrbitLast ? '0 : bcnt_i + 1'b1;
  assign bcnt_predicted = bcnt_step_i <= StepWindow ? bcnt_next : bcnt_i;
  assign bunch_match = bcnt_predicted == reg2hw_i.bunch;

  // idle time since the last stop bit, abort or reset
  assign quiet_clear = state_q == SEND || flags_q.hold || abandon;

  kk_tmr_counter #(
      .WIDTH    (QuietWidth),
      .MAX_VALUE(QuietFull),
      .SATURATE (1'b1)
  ) u_quiet (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (quiet_clear),
      .load_i      (1'b0),
      .load_value_i('0),
      .inc_i       (1'b1),
      .q_o         (quiet_q),
      .mismatch_o  (quiet_mismatch)
  );

  // work in hand
  // a send whose stop bit ends in the cycle of a core reset or abort is complete, so the
  // finishing step wins over the abandon
  assign launching = state_q == WAIT && flags_q.go;
  assign finishing = state_q == SEND && advance && in_gap && last_send;
  assign abandon = (core_clear_i || reg2hw_i.abort_request) && state_q != IDLE && !finishing;
  assign stepping = advance && (state_q == SEND || launching) && !finishing && !abandon;
  assign start_due = state_q == WAIT && arm && quiet_q == QuietFull &&
      (reg2hw_i.mode == KK_BCAST_NOW || bunch_match);

  always_comb begin
    state_d = state_q;
    case (state_q)
      IDLE: if (reg2hw_i.start) state_d = WAIT;
      WAIT: begin
        if (abandon) begin
          state_d = IDLE;
        end else if (launching && advance) begin
          state_d = SEND;
        end
      end
      SEND: if (abandon || finishing) state_d = IDLE;
      default: state_d = IDLE;
    endcase
  end

  kk_tmr_fsm #(
      .T          (state_e),
      .RESET_STATE(IDLE),
      .NUM_STATES (NumStates)
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(state_mismatch),
      .illegal_o (state_illegal)
  );

  // flags
  always_comb begin
    flags_d.go = start_due && !abandon;
    flags_d.sent = state_q == SEND && arm && in_gap && !abandon;
    flags_d.hold = abandon ? !advance : flags_q.hold && !advance;
    flags_d.aborted = flags_q.aborted;
    if (reg2hw_i.start && state_q == IDLE) begin
      flags_d.aborted = 1'b0;
    end else if (abandon) begin
      flags_d.aborted = 1'b1;
    end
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

  // next character, from the byte after the one in hand
  always_comb begin
    if (engine_q.byte_index < length) begin
      fetched = {1'b0, reg2hw_i.buffer[engine_q.byte_index[4:0]], 1'b1};
    end else if (engine_q.byte_index == length) begin
      fetched = {1'b0, engine_q.crc, 1'b1};
    end else if (engine_q.byte_index == length + 1'b1) begin
      fetched = IdleWord;
    end else begin
      fetched = {1'b0, 8'(length), 1'b1};
    end
  end

  // bit engine
  // the CRC takes each byte at its start bit, and the character after the one in hand is
  // fetched in every cycle, so it is ready long before the stop bit
  always_comb begin
    engine_start = '0;
    engine_start.word = {1'b0, 8'(length), 1'b1};
    engine_start.crc = CrcInit;

    engine_d = engine_q;
    if (state_q != SEND && !launching) begin
      engine_d = engine_start;
    end
    if (stepping) begin
      if (engine_q.bit_count == '0) begin
        engine_d.crc = engine_q.byte_index <= length ?
            kk_crc8_byte(engine_q.crc, engine_q.word[8:1]) : CrcInit;
      end
      if (engine_q.bit_count == 4'd9) begin
        engine_d.word = engine_q.next_word;
        engine_d.bit_count = '0;
        if (engine_q.byte_index == last_index) begin
          engine_d.byte_index = '0;
          engine_d.send_count = engine_q.send_count + 1'b1;
        end else begin
          engine_d.byte_index = engine_q.byte_index + 1'b1;
        end
      end else begin
        engine_d.word = {engine_q.word[WordWidth-2:0], 1'b1};
        engine_d.bit_count = engine_q.bit_count + 1'b1;
      end
    end
    engine_d.next_word = fetched;
  end

  kk_tmr_reg #(
      .T(engine_t)
  ) u_engine (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (engine_d),
      .q_o       (engine_q),
      .mismatch_o(engine_mismatch)
  );

  // lines
  // a line changes only at an advance, so a bit cut short by an abandon is held to its end
  assign mask = reg2hw_i.mask[Channels-1:0];

  always_comb begin
    line_d = line_q;
    if (stepping) begin
      line_d = ~mask | {Channels{engine_q.word[WordWidth-1]}};
    end else if (advance) begin
      line_d = '1;
    end
  end

  kk_tmr_reg #(
      .T          (logic [Channels-1:0]),
      .RESET_VALUE('1)
  ) u_lines (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (line_d),
      .q_o       (line_q),
      .mismatch_o(line_mismatch)
  );

  assign fe_cfg_o = line_q;

  // status
  always_comb begin
    hw2reg_o = '0;
    hw2reg_o.busy = state_q != IDLE;
    hw2reg_o.waiting = state_q == WAIT;
    hw2reg_o.aborted = flags_q.aborted;
    hw2reg_o.sent = flags_q.sent;
  end

  assign mismatch_o = state_mismatch || engine_mismatch || flags_mismatch || line_mismatch ||
      phase_mismatch || quiet_mismatch;

  logic unused_bcast;
  assign unused_bcast = state_illegal ^ (^reg2hw_i.mask);

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  // longest send and longest wait of a start at once, in cycles
  int unsigned send_cycles;
  int unsigned wait_cycles;
  int unsigned send_limit;
  localparam int unsigned WaitLimit = KK_BCAST_IDLE_CYCLES + 2 * KK_FRAME_CYCLES;

  assign send_limit = KK_BCAST_IDLE_CYCLES * ((32'(length) + 2) * (32'(reg2hw_i.repeat_count) + 1) +
      32'(reg2hw_i.repeat_count));

  always_ff @(posedge clk_i or negedge rst_vote_n) begin
    if (!rst_vote_n) begin
      send_cycles <= 0;
      wait_cycles <= 0;
    end else begin
      send_cycles <= state_q == SEND ? send_cycles + 1 : 0;
      wait_cycles <= state_q == WAIT ? wait_cycles + 1 : 0;
    end
  end

  a_lines_idle :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      state_q != SEND && !flags_q.hold |-> fe_cfg_o == '1);

  a_unmasked_idle :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      state_q == SEND |-> (fe_cfg_o | mask) == '1);

  a_change_at_launch :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) !advance |=> $stable(fe_cfg_o));

  a_send_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      state_q == SEND |-> send_cycles < send_limit);

  a_wait_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      state_q == WAIT && reg2hw_i.mode == KK_BCAST_NOW |-> wait_cycles <= WaitLimit);

  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      reg2hw_i.start |-> state_q == IDLE && !reg2hw_i.abort_request);

  a_engine_range :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      state_q == SEND |-> engine_q.bit_count <= 4'd9 && engine_q.byte_index <= last_index &&
      engine_q.send_count <= reg2hw_i.repeat_count);

  a_sent_at_stop_end :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) flags_q.sent |-> advance);

  a_launch_low :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      launching && advance && !abandon |=> (fe_cfg_o | mask) == '1 && (fe_cfg_o & mask) == '0);
`endif

endmodule

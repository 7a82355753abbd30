module kk_up_check
  import kk_pkg::*;
(
    input  logic                              clk_i,
    input  kk_rst_t                           rst_ni,
    input  logic                              rst_vote_ni,
    input  logic                              frame_en_i,
    input  kk_chk_reg2hw_t                    reg_i,
    output kk_chk_hw2reg_t                    reg_o,
    input  logic           [KK_UP_WORD_W-1:0] up_data_i,
    input  logic                              up_frame_i,
    input  kk_payload_t                       payload_i,
    input  logic                              payload_valid_i,
    input  kk_up_code_e                       payload_code_i,
    input  logic           [KK_UP_WORD_W-1:0] up_loop_i,
    output logic                              mismatch_o
);

  localparam int unsigned Words = KK_UP_WORDS;
  localparam int unsigned WordWidth = KK_UP_WORD_W;
  localparam int unsigned IndexWidth = $clog2(Words);
  localparam int unsigned Latency = KK_CHK_LATENCY;
  localparam int unsigned Counters = KK_CHK_COUNTERS;
  localparam int unsigned AddWidth = $clog2(KK_UP_PAYLOAD_W + 1);
  localparam int unsigned PhaseWidth = $clog2(KK_FRAME_CYCLES);
  localparam int unsigned CodewordCountWidth = $clog2(KK_CHK_CODEWORDS + 1);
  localparam int unsigned SymbolCountWidth = $clog2(KK_CHK_CODEWORDS * KK_CHK_T_FEC8 + 1);

  // ages of a frame in cycles after its word 0
  localparam int unsigned AgeLast = 2 * Words;
  localparam int unsigned AgeDecide = AgeLast + 1;
  localparam int unsigned AgeSolve = KK_CHK_SOLVE_DELAY + 1;
  localparam int unsigned AgeResult = KK_CHK_DEC_LATENCY + 1;
  localparam int unsigned AgeHold = AgeResult + 2;

  // slot j holds a frame at ages 9j + 1 to 9j + 9
  localparam int unsigned Slots = (Latency + Words - 1) / Words;
  localparam int unsigned SlotDecided = AgeDecide / Words + 1;
  localparam int unsigned SlotResult = (AgeResult - 1) / Words;
  localparam int unsigned SlotCount = (Latency - 1) / Words;

  // payload n comes nine cycles before word 0 of its frame and shifts at every enable
  localparam int unsigned PayloadStages = (AgeResult + Words - 1) / Words + 1;

  // a write waits for its enable, then arms the frame of the next one
  typedef struct packed {
    logic requested;
    logic armed;
  } arm_t;

  typedef struct packed {
    logic enable;
    logic source;
  } selection_t;

  typedef struct packed {
    logic                 inject;
    logic [Words-1:1]     mask;
    logic [WordWidth-1:0] pattern;
  } injection_t;

  typedef struct packed {
    logic        valid;
    kk_up_code_e code;
  } payload_tag_t;

  typedef struct packed {
    logic        prbs;
    logic        consecutive;
    logic        prbs_previous;
    logic        compare;
    kk_up_code_e code;
    logic        header_error;
  } record_t;

  typedef record_t [Slots-1:0] slots_t;
  typedef logic [Latency:1] ages_t;

  selection_t                                          previous_d;
  selection_t                                          previous_q;
  logic                                                previous_mismatch;
  logic                                                active;
  logic                                                loopback;
  logic                                                word0_internal;

  arm_t                                                arm_d;
  arm_t                                                arm_q;
  logic                                                arm_hit;
  logic                                                arm_mismatch;
  logic                                                inject_now;
  logic                                                inject_word0;
  injection_t                                          injection_d;
  injection_t                                          injection_q;
  logic                                                injection_mismatch;
  logic         [         WordWidth-1:0]               inject_pattern;
  logic         [         WordWidth-1:0]               source_word;
  logic         [         WordWidth-1:0]               taken_word;

  logic                                                start;
  logic                                                locked;
  logic         [        PhaseWidth-1:0]               phase;
  logic                                                lock_loss;
  kk_up_code_e                                         decided_code;
  logic                                                header_error;
  logic                                                find_mismatch;

  ages_t                                               ages_d;
  ages_t                                               ages_q;
  logic                                                ages_mismatch;
  slots_t                                              slot_d;
  slots_t                                              slot_q;
  logic                                                slot_mismatch;

  payload_tag_t                                        tag_d;
  payload_tag_t                                        tag_q;
  logic                                                tag_mismatch;
  kk_payload_t  [     PayloadStages-1:0]               expected_q;

  logic         [         WordWidth-1:0]               word_q;
  logic                                                word_valid;
  logic         [        IndexWidth-1:0]               word_index;
  kk_chk_dec_t                                         result;
  logic                                                core_mismatch;

  logic         [CodewordCountWidth-1:0]               corrected;
  logic         [  SymbolCountWidth-1:0]               symbols;
  logic         [CodewordCountWidth-1:0]               uncorrectable;
  logic         [          AddWidth-1:0]               compare_count;
  logic         [          AddWidth-1:0]               prbs_count;

  logic                                                count;
  logic         [          Counters-1:0]               add_valid;
  logic         [          Counters-1:0][AddWidth-1:0] add;
  logic                                                counters_mismatch;
  kk_up_code_e                                         status_code_d;
  kk_up_code_e                                         status_code_q;
  logic                                                status_mismatch;

  // activity, from the active copies of this cycle and the last
  assign previous_d.enable = reg_i.enable;
  assign previous_d.source = reg_i.source;

  kk_tmr_reg #(
      .T(selection_t)
  ) u_previous (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (previous_d),
      .q_o       (previous_q),
      .mismatch_o(previous_mismatch)
  );

  assign active = reg_i.enable && previous_q.enable && reg_i.source == previous_q.source;
  assign loopback = reg_i.source;
  assign word0_internal = active && !loopback && up_frame_i;

  // inject-once arm
  // the arm is kept through the cycles held in reset, because a write that sets the enable and
  // the arm together must still inject into the first frame taken
  always_comb begin
    arm_d.requested = reg_i.inject_once || (arm_q.requested && !frame_en_i);
    arm_d.armed = frame_en_i ? arm_q.requested : arm_q.armed;
  end

  kk_tmr_reg #(
      .T(arm_t)
  ) u_arm (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (arm_d),
      .q_o       (arm_q),
      .mismatch_o(arm_mismatch)
  );

  assign arm_hit = arm_q.armed && frame_en_i;

  // injection, with the active values of the cycle of word 0
  assign inject_now = word0_internal && (reg_i.inject_every || arm_hit);

  always_comb begin
    injection_d = injection_q;
    if (word0_internal) begin
      injection_d.inject = inject_now;
      injection_d.mask = reg_i.mask[Words-1:1];
      injection_d.pattern = reg_i.pattern;
    end
    if (!active) begin
      injection_d = '0;
    end
  end

  kk_tmr_reg #(
      .T(injection_t)
  ) u_injection (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (injection_d),
      .q_o       (injection_q),
      .mismatch_o(injection_mismatch)
  );

  // word 0 of a frame gets the pattern whether or not the cycle is active, which keeps the
  // activity off the path from the port to the header class
  assign inject_word0 = !loopback && up_frame_i && (reg_i.inject_every || arm_hit);

  always_comb begin
    inject_pattern = '0;
    if (inject_word0 && reg_i.mask[0]) begin
      inject_pattern = reg_i.pattern;
    end
    for (int unsigned w = 1; w < Words; w++) begin
      if (injection_q.inject && injection_q.mask[w] && ages_q[w]) begin
        inject_pattern = injection_q.pattern;
      end
    end
  end

  assign source_word = loopback ? up_loop_i : up_data_i;
  assign taken_word  = source_word ^ inject_pattern;

  // frame finder and code of each frame
  kk_up_find u_find (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_en_i    (frame_en_i),
      .active_i      (active),
      .loopback_i    (loopback),
      .frame_i       (up_frame_i),
      .header_i      (taken_word[WordWidth-1-:$bits(KK_UP_HEADER)]),
      .frame_code_i  (tag_q.code),
      .ahead_i       (ages_q[Words]),
      .last_i        (ages_q[AgeLast]),
      .decide_i      (ages_q[AgeDecide]),
      .start_o       (start),
      .locked_o      (locked),
      .phase_o       (phase),
      .lock_loss_o   (lock_loss),
      .code_o        (decided_code),
      .header_error_o(header_error),
      .mismatch_o    (find_mismatch)
  );

  // frames in flight by age
  assign ages_d = active ? {ages_q[Latency-1:1], start} : '0;

  kk_tmr_reg #(
      .T(ages_t)
  ) u_ages (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (ages_d),
      .q_o       (ages_q),
      .mismatch_o(ages_mismatch)
  );

  // frame records, one slot for every nine cycles of age
  // the frame nine cycles older is still in slot 0 at a start, which gives its gap and PRBS bit
  always_comb begin
    slot_d = slot_q;
    if (start) begin
      slot_d[0] = '0;
      slot_d[0].prbs = reg_i.prbs_check;
      slot_d[0].consecutive = ages_q[Words];
      slot_d[0].prbs_previous = ages_q[Words] && slot_q[0].prbs;
      slot_d[0].compare = !loopback && tag_q.valid;
    end
    for (int unsigned j = 1; j < Slots; j++) begin
      if (ages_q[Words*j]) begin
        slot_d[j] = slot_q[j-1];
        if (j == SlotDecided) begin
          slot_d[j].code = decided_code;
          slot_d[j].header_error = header_error;
        end
      end
    end
    if (!active) begin
      slot_d = '0;
    end
  end

  kk_tmr_reg #(
      .T(slots_t)
  ) u_slot (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (slot_d),
      .q_o       (slot_q),
      .mismatch_o(slot_mismatch)
  );

  // payloads of the frame builder, delayed to the results of their frames
  // the line runs while the unit is held in reset, because the first frame's payload comes at
  // the enable before the first active cycle
  assign tag_d = frame_en_i ?
      '{valid: payload_valid_i, code: payload_valid_i ? payload_code_i : KK_CODE_STANDARD}
      : tag_q;

  kk_tmr_reg #(
      .T(payload_tag_t)
  ) u_tag (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (tag_d),
      .q_o       (tag_q),
      .mismatch_o(tag_mismatch)
  );

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      expected_q <= '0;
    end else if (frame_en_i) begin
      expected_q <= {expected_q[PayloadStages-2:0], payload_valid_i ? payload_i : kk_payload_t'(0)};
    end
  end

  // taken words to the decoding core, one cycle after the port
  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      word_q <= '0;
    end else begin
      word_q <= taken_word;
    end
  end

  always_comb begin
    word_index = '0;
    for (int unsigned w = 0; w < Words; w++) begin
      if (ages_q[w+1]) begin
        word_index = IndexWidth'(w);
      end
    end
  end

  assign word_valid = |ages_q[Words:1];

  kk_up_rs_dec u_core (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rst_vote_ni (rst_vote_ni),
      .clear_i     (!active),
      .word_valid_i(word_valid),
      .word_index_i(word_index),
      .word_i      (word_q),
      .solve_i     (ages_q[AgeSolve]),
      .solve_code_i(decided_code),
      .result_o    (result),
      .mismatch_o  (core_mismatch)
  );

  // descrambler, payload compare, PRBS check and bit counts
  kk_up_pcheck u_pcheck (
      .clk_i          (clk_i),
      .rst_vote_ni    (rst_vote_ni),
      .take_i         (ages_q[AgeResult]),
      .hold_i         (ages_q[AgeHold]),
      .result_i       (result),
      .code_i         (slot_q[SlotResult].code),
      .consecutive_i  (slot_q[SlotResult].consecutive),
      .prbs_i         (slot_q[SlotResult].prbs),
      .prbs_previous_i(slot_q[SlotResult].prbs_previous),
      .compare_i      (slot_q[SlotResult].compare),
      .payload_i      (expected_q[PayloadStages-1]),
      .corrected_o    (corrected),
      .symbols_o      (symbols),
      .uncorrectable_o(uncorrectable),
      .compare_o      (compare_count),
      .prbs_o         (prbs_count)
  );

  // counters
  assign count = ages_q[Latency] && active;

  always_comb begin
    add_valid = {Counters{count}};
    add_valid[KK_CHK_CNT_LOCK_LOSS] = lock_loss;
    add = '0;
    add[KK_CHK_CNT_FRAMES] = AddWidth'(1);
    add[KK_CHK_CNT_HEADER] = AddWidth'(slot_q[SlotCount].header_error);
    add[KK_CHK_CNT_CORRECTED] = AddWidth'(corrected);
    add[KK_CHK_CNT_SYMBOLS] = AddWidth'(symbols);
    add[KK_CHK_CNT_UNCORRECTABLE] = AddWidth'(uncorrectable);
    add[KK_CHK_CNT_COMPARE] = compare_count;
    add[KK_CHK_CNT_PRBS] = prbs_count;
    add[KK_CHK_CNT_LOCK_LOSS] = AddWidth'(1);
  end

  kk_up_chk_counters #(
      .ADD_W(AddWidth)
  ) u_counters (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (reg_i.counter_clear),
      .add_valid_i(add_valid),
      .add_i      (add),
      .count_o    (reg_o.counter),
      .mismatch_o (counters_mismatch)
  );

  // status
  assign status_code_d = count ? slot_q[SlotCount].code : status_code_q;

  kk_tmr_reg #(
      .T(kk_up_code_e)
  ) u_status_code (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (status_code_d),
      .q_o       (status_code_q),
      .mismatch_o(status_mismatch)
  );

  assign reg_o.locked = locked;
  assign reg_o.code = status_code_q;
  assign reg_o.active = active;
  assign reg_o.phase = phase;

  assign mismatch_o = previous_mismatch || arm_mismatch || injection_mismatch || find_mismatch ||
      ages_mismatch || slot_mismatch || tag_mismatch || counters_mismatch || status_mismatch ||
      core_mismatch;

  // the finder holds a decision from age 20 until the next frame's decision, at age 28 or later
  if (AgeSolve <= AgeDecide || AgeSolve > Words * SlotDecided) begin : g_bad_solve
    $error("kk_up_check: the solve must fall while the decision is held");
  end

  if (AgeHold >= Latency || AgeHold + Words < Latency) begin : g_bad_hold
    $error("kk_up_check: the counts must be held from the result to the counters");
  end

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  // fixed latency from word 0 to the counters
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      start ##1 active [* Latency] |-> count);

  a_result_latency :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) result.valid == ages_q[AgeResult]);

  a_result_code :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      result.valid |-> result.code == slot_q[SlotResult].code);

  // nothing moves while the unit is held in reset, except a clear
  for (genvar j = 0; j < Counters; j++) begin : g_held
    a_held :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        !active && !reg_i.counter_clear[j] |=> $stable(
        reg_o.counter[j]
    ));
  end

  a_status_held :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) !active |=> $stable(reg_o.code));

  a_inject_internal :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      active && inject_pattern != '0 |-> !loopback);

  a_payload_at_enable :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) payload_valid_i |-> frame_en_i);

  a_internal_phase :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) word0_internal |-> frame_en_i);

  // an inject-once write injects the frame whose word 0 comes one enable after its own, so
  // 10 to 18 cycles after the write; a history stands in for a delay range, which the team
  // simulator checked at a far higher cost
  logic [2*Words:1] once_history_q;

  always_ff @(posedge clk_i or negedge rst_vote_n) begin
    if (!rst_vote_n) begin
      once_history_q <= '0;
    end else begin
      once_history_q <= {once_history_q[2*Words-1:1], reg_i.inject_once};
    end
  end

  a_inject_once :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      word0_internal && |once_history_q[2*Words:Words+1] |-> inject_now);

  a_inject_only_armed :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      inject_now && !reg_i.inject_every |-> arm_hit);

  // the lock and phase clear after an unlock or a cycle held in reset
  a_status_clears :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      lock_loss || !active |=> !reg_o.locked && reg_o.phase == '0);

  a_lock_loss_active :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) lock_loss |-> active);
`endif

endmodule

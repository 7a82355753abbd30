module kk_up_find
  import kk_pkg::*;
(
    input  logic                                      clk_i,
    input  kk_rst_t                                   rst_ni,
    input  logic                                      frame_en_i,
    input  logic                                      active_i,
    input  logic                                      loopback_i,
    input  logic                                      frame_i,
    input  logic        [    $bits(KK_UP_HEADER)-1:0] header_i,
    input  kk_up_code_e                               frame_code_i,
    input  logic                                      ahead_i,
    input  logic                                      last_i,
    input  logic                                      decide_i,
    output logic                                      start_o,
    output logic                                      locked_o,
    output logic        [$clog2(KK_FRAME_CYCLES)-1:0] phase_o,
    output logic                                      lock_loss_o,
    output kk_up_code_e                               code_o,
    output logic                                      header_error_o,
    output logic                                      mismatch_o
);

  localparam int unsigned Phases = KK_FRAME_CYCLES;
  localparam int unsigned PhaseWidth = $bits(phase_o);
  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(Phases - 1);
  localparam int unsigned HuntWidth = $clog2(KK_CHK_LOCK_HEADERS);
  localparam int unsigned MissWidth = $clog2(KK_CHK_UNLOCK_HEADERS);
  localparam logic [HuntWidth-1:0] HuntLast = HuntWidth'(KK_CHK_LOCK_HEADERS - 1);
  localparam logic [MissWidth-1:0] MissLast = MissWidth'(KK_CHK_UNLOCK_HEADERS - 1);

  typedef struct packed {
    logic                             locked;
    logic [PhaseWidth-1:0]            phase;
    logic [MissWidth-1:0]             misses;
    logic [Phases-1:0][HuntWidth-1:0] hunt;
  } finder_t;

  // a frame from its header to the header after it
  typedef struct packed {
    logic          first;
    kk_hdr_class_e header;
    kk_up_code_e   code;
  } frame_t;

  // the same frame with the header of the next one
  typedef struct packed {
    frame_t        frame;
    kk_hdr_class_e next_header;
  } ahead_t;

  // and with the header after that, as far as the finder examined it while locked
  typedef struct packed {
    ahead_t        ahead;
    kk_hdr_class_e last_header;
  } last_t;

  typedef struct packed {
    kk_up_code_e code;
    logic        header_error;
  } decision_t;

  function automatic kk_hdr_class_e header_class(logic [$bits(KK_UP_HEADER)-1:0] header);
    logic near;
    near = $countones(header ^ KK_UP_HEADER) <= KK_CHK_NEAR_BITS ||
        $countones(header ^ KK_UP_HEADER_FEC8) <= KK_CHK_NEAR_BITS;
    if (header == KK_UP_HEADER) begin
      return KK_HDR_STANDARD;
    end else if (header == KK_UP_HEADER_FEC8) begin
      return KK_HDR_FEC8;
    end else if (near) begin
      return KK_HDR_NEAR;
    end
    return KK_HDR_NEITHER;
  endfunction

  function automatic kk_hdr_class_e code_header(kk_up_code_e code);
    return code == KK_CODE_FEC8 ? KK_HDR_FEC8 : KK_HDR_STANDARD;
  endfunction

  logic          [PhaseWidth-1:0] phase;
  logic                           phase_mismatch;
  kk_hdr_class_e                  header_class_now;
  logic                           exact;
  logic                           at_phase;
  logic          [ HuntWidth-1:0] hunt_now;
  logic                           lock;
  logic                           unlock;
  finder_t                        finder_d;
  finder_t                        finder_q;
  logic                           finder_mismatch;
  frame_t                         frame_d;
  frame_t                         frame_q;
  logic                           frame_mismatch;
  ahead_t                         ahead_d;
  ahead_t                         ahead_q;
  logic                           ahead_mismatch;
  last_t                          last_d;
  last_t                          last_q;
  logic                           last_mismatch;
  decision_t                      decision_d;
  decision_t                      decision_q;
  logic                           decision_mismatch;

  // phase of this cycle, zero at every frame enable
  kk_tmr_counter #(
      .WIDTH      (PhaseWidth),
      .MAX_VALUE  (LastPhase),
      .SATURATE   (1'b0),
      .RESET_VALUE('0)
  ) u_phase (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .load_i      (frame_en_i),
      .load_value_i(PhaseWidth'(1)),
      .inc_i       (1'b1),
      .q_o         (phase),
      .mismatch_o  (phase_mismatch)
  );

  // header class of the word taken in this cycle
  assign header_class_now = header_class(header_i);
  assign exact = header_class_now == KK_HDR_STANDARD || header_class_now == KK_HDR_FEC8;
  assign at_phase = finder_q.locked && finder_q.phase == phase;

  always_comb begin
    hunt_now = '0;
    for (int p = 0; p < Phases; p++) begin
      if (phase == PhaseWidth'(p)) begin
        hunt_now = finder_q.hunt[p];
      end
    end
  end

  // hunt, lock and unlock
  always_comb begin
    finder_d = finder_q;
    lock = 1'b0;
    unlock = 1'b0;
    start_o = 1'b0;
    if (!active_i) begin
      finder_d = '0;
    end else if (!loopback_i) begin
      if (frame_i) begin
        lock = !finder_q.locked;
        start_o = 1'b1;
        finder_d.locked = 1'b1;
        finder_d.phase = phase;
      end
    end else if (!finder_q.locked) begin
      if (exact && hunt_now == HuntLast) begin
        lock = 1'b1;
        start_o = 1'b1;
        finder_d = '0;
        finder_d.locked = 1'b1;
        finder_d.phase = phase;
      end else begin
        for (int p = 0; p < Phases; p++) begin
          if (phase == PhaseWidth'(p)) begin
            finder_d.hunt[p] = exact ? hunt_now + HuntWidth'(1) : '0;
          end
        end
      end
    end else if (at_phase) begin
      if (header_class_now != KK_HDR_NEITHER) begin
        start_o = 1'b1;
        finder_d.misses = '0;
      end else if (finder_q.misses == MissLast) begin
        unlock   = 1'b1;
        finder_d = '0;
      end else begin
        start_o = 1'b1;
        finder_d.misses = finder_q.misses + MissWidth'(1);
      end
    end
  end

  kk_tmr_reg #(
      .T(finder_t)
  ) u_finder (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (finder_d),
      .q_o       (finder_q),
      .mismatch_o(finder_mismatch)
  );

  assign locked_o = finder_q.locked;
  assign phase_o = finder_q.phase;
  assign lock_loss_o = unlock;

  // header classes of a frame and of the two headers after it
  // a header that the finder does not examine while locked counts as not exact, which is the
  // case for the header after an unlocking one
  always_comb begin
    frame_d = frame_q;
    ahead_d = ahead_q;
    last_d  = last_q;
    if (start_o) begin
      frame_d.first  = lock;
      frame_d.header = header_class_now;
      frame_d.code   = frame_code_i;
    end
    if (ahead_i) begin
      ahead_d.frame = frame_q;
      ahead_d.next_header = header_class_now;
    end
    if (last_i) begin
      last_d.ahead = ahead_q;
      last_d.last_header = finder_q.locked ? header_class_now : KK_HDR_NEITHER;
    end
    if (!active_i) begin
      frame_d = '0;
      ahead_d = '0;
      last_d  = '0;
    end
  end

  kk_tmr_reg #(
      .T(frame_t)
  ) u_frame (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (frame_d),
      .q_o       (frame_q),
      .mismatch_o(frame_mismatch)
  );

  kk_tmr_reg #(
      .T(ahead_t)
  ) u_ahead (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (ahead_d),
      .q_o       (ahead_q),
      .mismatch_o(ahead_mismatch)
  );

  kk_tmr_reg #(
      .T(last_t)
  ) u_last (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (last_d),
      .q_o       (last_q),
      .mismatch_o(last_mismatch)
  );

  // code of the frame, one cycle after the header two frames on, so that no source word
  // reaches the decision
  always_comb begin
    frame_t            frame;
    kk_up_code_e       previous;
    kk_up_code_e       other;
    logic        [1:0] votes;
    decision_d = decision_q;
    frame = last_q.ahead.frame;
    previous = decision_q.code;
    other = previous == KK_CODE_FEC8 ? KK_CODE_STANDARD : KK_CODE_FEC8;
    votes = 2'(frame.header == code_header(other)) +
        2'(last_q.ahead.next_header == code_header(other)) +
        2'(last_q.last_header == code_header(other));
    if (decide_i) begin
      if (!loopback_i) begin
        decision_d.code = frame.code;
      end else if (frame.first) begin
        decision_d.code = frame.header == KK_HDR_FEC8 ? KK_CODE_FEC8 : KK_CODE_STANDARD;
      end else if (frame.header != code_header(previous) && votes >= 2'd2) begin
        decision_d.code = other;
      end else begin
        decision_d.code = previous;
      end
      decision_d.header_error = frame.header != code_header(decision_d.code);
    end
    if (!active_i) begin
      decision_d = '0;
    end
  end

  kk_tmr_reg #(
      .T(decision_t)
  ) u_decision (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (decision_d),
      .q_o       (decision_q),
      .mismatch_o(decision_mismatch)
  );

  assign code_o = decision_q.code;
  assign header_error_o = decision_q.header_error;

  assign mismatch_o = phase_mismatch || finder_mismatch || frame_mismatch || ahead_mismatch ||
      last_mismatch || decision_mismatch;

`ifndef SYNTHESIS
  logic rst_vote_n;
  logic hunting;
  logic exact_word;

  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);
  assign hunting = active_i && loopback_i && !finder_q.locked;
  assign exact_word = active_i && exact;

  a_phase_at_enable :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) frame_en_i |-> phase == '0);

  // four exact headers at one phase from a hunting cycle lock within 28 cycles
  a_lock_bound :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      hunting && exact ##1 active_i [* 8] ##1 exact_word ##1 active_i [* 8] ##1 exact_word
      ##1 active_i [* 8] ##1 exact_word |=> finder_q.locked);

  a_lock_exact :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) hunting && !exact |=> !finder_q.locked);

  a_unlock_locked :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) lock_loss_o |-> at_phase);

  a_start_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      start_o |=> !start_o [* (KK_FRAME_CYCLES - 1)]);

  a_start_active :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) start_o |-> active_i);

  a_phase_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) !locked_o |-> phase_o == '0);

  // headers at the finder's own phase, entry i for the word taken i cycles ago
  localparam int unsigned History = (KK_CHK_LOCK_HEADERS - 1) * KK_FRAME_CYCLES;

  logic [History:1] hunt_exact_q;
  logic [History:1] miss_q;

  always_ff @(posedge clk_i or negedge rst_vote_n) begin
    if (!rst_vote_n) begin
      hunt_exact_q <= '0;
      miss_q <= '0;
    end else begin
      hunt_exact_q <= {hunt_exact_q[History-1:1], hunting && exact};
      miss_q <= {miss_q[History-1:1], active_i && at_phase && header_class_now == KK_HDR_NEITHER};
    end
  end

  // a lock follows exact headers at its phase in the three frames before, each taken hunting
  a_lock_headers :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      hunting && lock |-> hunt_exact_q[KK_FRAME_CYCLES] && hunt_exact_q[2*KK_FRAME_CYCLES] &&
      hunt_exact_q[History]);

  // an unlock follows three headers near neither at the locked phase in the frames before
  a_unlock_headers :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      lock_loss_o |-> miss_q[KK_FRAME_CYCLES] && miss_q[2*KK_FRAME_CYCLES] && miss_q[History]);
`endif

endmodule

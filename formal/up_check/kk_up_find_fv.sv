module kk_up_find_fv
  import kk_pkg::*;
#(
    // 0 lock bound, 1 lock only after four exact headers, 2 unlock only after four that are
    // near neither, 3 covers
    parameter int unsigned SCENARIO = 0
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 active_i,
    input logic                 loopback_i,
    input logic                 frame_i,
    input logic        [15:0]   header_i,
    input kk_up_code_e          frame_code_i,
    input logic                 ahead_i,
    input logic                 last_i,
    input logic                 decide_i
);

  localparam int unsigned Frame = KK_FRAME_CYCLES;
  localparam int unsigned Span = KK_CHK_LOCK_HEADERS * Frame - Frame + 1;
  localparam int unsigned NearBits = KK_CHK_NEAR_BITS;

  localparam int unsigned ScenarioLock = 0;
  localparam int unsigned ScenarioExact = 1;
  localparam int unsigned ScenarioUnlock = 2;
  localparam int unsigned ScenarioCover = 3;

  logic                  started = 1'b0;
  logic        [3:0]     phase;
  logic                  frame_en;
  logic                  awake;
  logic                  loopback_q;

  logic                  start;
  logic                  locked;
  logic        [3:0]     locked_phase;
  logic                  lock_loss;
  kk_up_code_e           code;
  logic                  header_error;
  logic                  mismatch;

  logic                  exact;
  logic                  neither;
  logic                  hunting;
  logic                  at_phase;
  logic        [Span:1]  chain_q;
  logic        [Span:1]  hunting_q;
  logic        [Span:1]  hunt_exact_q;
  logic        [Span:1]  held_q;
  logic        [Span:1]  miss_q;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  // frame enables as the frame timer gives them, from the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase <= '0;
      awake <= 1'b0;
      loopback_q <= 1'b0;
    end else begin
      phase <= phase == 4'(Frame - 1) ? '0 : phase + 4'd1;
      awake <= 1'b1;
      loopback_q <= loopback_i;
    end
  end

  assign frame_en = phase == '0;

  // the unit is active only with the same source as in the cycle before, and never in the
  // first cycle after reset, when the copy of the last cycle still holds its reset value
  always_comb begin
    if (active_i) begin
      assume (awake && loopback_i == loopback_q);
    end
  end

  kk_up_find u_dut (
      .clk_i         (clk_i),
      .rst_ni        ({3{rst_ni}}),
      .frame_en_i    (frame_en),
      .active_i      (active_i),
      .loopback_i    (loopback_i),
      .frame_i       (frame_i),
      .header_i      (header_i),
      .frame_code_i  (frame_code_i),
      .ahead_i       (ahead_i),
      .last_i        (last_i),
      .decide_i      (decide_i),
      .start_o       (start),
      .locked_o      (locked),
      .phase_o       (locked_phase),
      .lock_loss_o   (lock_loss),
      .code_o        (code),
      .header_error_o(header_error),
      .mismatch_o    (mismatch)
  );

  // header classes from the spec, apart from the finder's own
  assign exact = header_i == KK_UP_HEADER || header_i == KK_UP_HEADER_FEC8;
  assign neither = $countones(header_i ^ KK_UP_HEADER) > NearBits &&
      $countones(header_i ^ KK_UP_HEADER_FEC8) > NearBits;
  assign hunting = active_i && loopback_i && !locked;
  assign at_phase = active_i && loopback_i && locked && locked_phase == phase;

  // histories, entry i for i cycles ago
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
      hunting_q <= '0;
      hunt_exact_q <= '0;
      held_q <= '0;
      miss_q <= '0;
    end else begin
      chain_q[1] <= hunting && exact;
      for (int unsigned i = 1; i < Span; i++) begin
        chain_q[i+1] <= chain_q[i] && active_i && (i % Frame != 0 || exact);
      end
      hunting_q <= {hunting_q[Span-1:1], hunting};
      hunt_exact_q <= {hunt_exact_q[Span-1:1], hunting && exact};
      held_q <= {held_q[Span-1:1], active_i && loopback_i && locked};
      miss_q <= {miss_q[Span-1:1], at_phase && neither};
    end
  end

  always_comb begin
    if (started && rst_ni) begin
      a_no_mismatch : assert (!mismatch);
      a_phase : assert (u_dut.phase == phase);

      if (SCENARIO == ScenarioLock) begin
        // hunting with exact headers at t1, t1 + 9, t1 + 18 and t1 + 27, active throughout
        if (chain_q[Span]) begin
          a_lock_bound : assert (locked);
        end
      end

      if (SCENARIO == ScenarioExact) begin
        if (hunting && !exact) begin
          a_lock_exact : assert (!u_dut.finder_d.locked);
        end
        // a lock in the last cycle needs four exact headers at its phase while hunting
        if (hunting_q[1] && locked) begin
          a_lock_history :
          assert (hunt_exact_q[1] && hunt_exact_q[1+Frame] && hunt_exact_q[1+2*Frame] &&
              hunt_exact_q[Span] && &hunting_q);
          a_lock_phase : assert (locked_phase == (phase == '0 ? 4'(Frame - 1) : phase - 4'd1));
        end
      end

      if (SCENARIO == ScenarioUnlock) begin
        // the unlocking header and the three before it at the locked phase are near neither
        if (lock_loss) begin
          a_unlock_miss : assert (at_phase && neither);
          a_unlock_history :
          assert (miss_q[Frame] && miss_q[2*Frame] && miss_q[Span-1] && &held_q[Span-1:1]);
        end
      end
    end
  end

  if (SCENARIO == ScenarioCover) begin : g_cover
    always_comb begin
      if (started && rst_ni) begin
        // the bound is reached: still hunting in the cycle of the fourth header
        c_lock_late : cover (chain_q[Span] && hunting_q[1]);
        c_unlock : cover (lock_loss);
      end
    end
  end

endmodule

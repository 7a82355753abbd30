module kk_dl_aligner_fv
  import kk_pkg::*;
#(
    parameter int unsigned LOCK_COUNT = 3,
    parameter int unsigned UNLOCK_THRESHOLD = 3,
    parameter int unsigned UNLOCK_WINDOW = 8,
    // 0 headers at a fixed offset, 1 good verdicts since the lock, 2 bad verdicts only,
    // 3 bad verdicts only with the lock start lemma alone
    parameter int unsigned SCENARIO = 0,
    parameter bit ZERO_DATA = 1'b0
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic [               7:0] data_i,
    input logic [KK_DL_OFFSET_W-1:0] offset_i,
    input logic                      verdict_valid_i,
    input logic                      verdict_bad_i
);

  localparam kk_cfg_t CFG = '{
      channels: 8,
      region_bytes: 512,
      lock_count: LOCK_COUNT,
      unlock_threshold: UNLOCK_THRESHOLD,
      unlock_window: UNLOCK_WINDOW,
      orbit_length: 16,
      max_burst: 128
  };

  localparam int unsigned FrameBits = KK_DL_FRAME_BITS;
  localparam int unsigned FrameCycles = KK_DL_FRAME_BYTES;
  localparam int unsigned VerdictDelay = KK_VERDICT_LATENCY - 2;

  // a lock holds through the check of the offset, the frame's delivery and its verdict
  localparam int unsigned UnlockBound = FrameCycles * UNLOCK_THRESHOLD + 2;
  localparam int unsigned LockBound = FrameCycles * (LOCK_COUNT + 1);

  localparam int unsigned ScenarioLock = 0;
  localparam int unsigned ScenarioGood = 1;
  localparam int unsigned ScenarioBad = 2;
  localparam int unsigned ScenarioStart = 3;
  localparam bit AllBad = SCENARIO == ScenarioBad || SCENARIO == ScenarioStart;

  logic                              started = 1'b0;
  logic         [               7:0] stream;
  logic         [               3:0] phase;
  logic         [               7:0] cycle;
  logic                              seen_lock;
  logic         [  VerdictDelay-1:0] delivered;
  logic                              verdict_valid;
  logic                              verdict_bad;
  logic                              clean;
  logic                              was_locked;
  logic         [KK_DL_OFFSET_W-1:0] was_offset;
  logic         [               7:0] locked_cycles;
  int unsigned                       lock_cycle;

  kk_dl_frame_t                      frame;
  logic                              locked;
  logic         [KK_DL_OFFSET_W-1:0] offset;
  logic         [               2:0] resync;
  logic                              mismatch;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  // cycle count and frame phase from the end of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase <= '0;
      cycle <= '0;
    end else begin
      phase <= (phase == 4'(FrameCycles - 1)) ? '0 : phase + 4'd1;
      if (cycle != '1) begin
        cycle <= cycle + 8'd1;
      end
    end
  end

  // downlink bytes: the header at every bit k with k mod 72 = offset_i
  always_comb begin
    for (int j = 0; j < 8; j++) begin
      int unsigned position;
      position = (8 * 32'(phase) + 32'(j) + FrameBits - 32'(offset_i)) % FrameBits;
      if (SCENARIO == ScenarioLock && position < 8) begin
        stream[7-j] = KK_DL_HEADER[7-position];
      end else if (SCENARIO == ScenarioLock && ZERO_DATA) begin
        stream[7-j] = 1'b0;
      end else begin
        stream[7-j] = data_i[7-j];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (started) begin
      assume (offset_i == $past(offset_i));
    end
  end

  always_comb begin
    assume (offset_i < KK_DL_OFFSET_W'(KK_DL_OFFSETS));
  end

  // decoder: a verdict two cycles after each delivered frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delivered <= '0;
    end else begin
      delivered <= {delivered[VerdictDelay-2:0], frame.valid};
    end
  end

  // The good scenario takes free verdicts at any time while locked, which covers every decoder.
  always_comb begin
    verdict_valid = delivered[VerdictDelay-1] && locked;
    verdict_bad   = verdict_bad_i;
    if (SCENARIO == ScenarioGood) begin
      verdict_valid = verdict_valid_i && locked;
    end
    if (AllBad) begin
      verdict_bad = 1'b1;
    end
  end

  kk_dl_aligner #(
      .CFG(CFG)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         ({3{rst_ni}}),
      .dl_data_i      (stream),
      .verdict_valid_i(verdict_valid),
      .verdict_bad_i  (verdict_bad),
      .frame_o        (frame),
      .locked_o       (locked),
      .offset_o       (offset),
      .resync_o       (resync),
      .mismatch_o     (mismatch)
  );

  // observers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_lock <= 1'b0;
      was_locked <= 1'b0;
      was_offset <= '0;
      clean <= 1'b1;
      locked_cycles <= '0;
    end else begin
      seen_lock <= seen_lock || locked;
      was_locked <= locked;
      was_offset <= offset;
      clean <= !locked || (clean && !(verdict_valid && verdict_bad));
      locked_cycles <= !locked ? '0 : (locked_cycles == '1) ? locked_cycles : locked_cycles + 8'd1;
    end
  end

  // phase in the first locked cycle, one after the check of the locking header
  function automatic logic [3:0] start_phase(logic [KK_DL_OFFSET_W-1:0] lock_offset);
    return 4'(((32'(lock_offset) + 7) / 8 + 1) % FrameCycles);
  endfunction

  // last header check before the lock: header lock_count - 1 at the offset
  assign lock_cycle = (32'(offset_i) + FrameBits * (LOCK_COUNT - 1) + 7) / 8;

  always_comb begin
    if (started && rst_ni) begin
      a_no_mismatch : assert (mismatch == 1'b0);

      if (SCENARIO == ScenarioLock) begin
        if (32'(cycle) == LockBound) begin
          a_lock_bound : assert (seen_lock || locked);
        end
        if (32'(cycle) == lock_cycle + 1) begin
          a_lock_time : assert (seen_lock || locked);
        end
        if (ZERO_DATA && 32'(cycle) <= lock_cycle) begin
          a_no_early_lock : assert (!locked);
        end
        if (ZERO_DATA && 32'(cycle) == lock_cycle + 1) begin
          a_lock_offset : assert (locked && offset == offset_i);
        end
      end

      if (SCENARIO == ScenarioGood) begin
        if (was_locked && clean) begin
          a_hold : assert (locked && offset == was_offset);
        end
      end

      if (SCENARIO == ScenarioStart && locked && !was_locked) begin
        a_lock_start :
        assert (u_dut.vote.history == '0 && u_dut.vote.bad_count == '0 && delivered == '0 &&
            !frame.valid && u_dut.vote.phase == start_phase(
            offset
        ));
      end

      if (SCENARIO == ScenarioBad) begin
        a_unlock_bound : assert (32'(locked_cycles) <= UnlockBound);
        a_unlock_window : assert (32'(locked_cycles) <= FrameCycles * UNLOCK_WINDOW);
      end
    end
  end

  if (SCENARIO == ScenarioBad) begin : g_bad
    always_comb begin
      c_unlock_bound : cover (started && rst_ni && 32'(locked_cycles) == UnlockBound);
    end
  end

  if (SCENARIO == ScenarioGood) begin : g_good
    always_comb begin
      c_hold : cover (started && rst_ni && locked_cycles == 8'd40);
    end
  end

endmodule

module kk_dl_aligner_sva
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT
) (
    input logic                                             clk_i,
    input kk_rst_t                                          rst_ni,
    input logic         [                              7:0] dl_data_i,
    input logic                                             verdict_valid_i,
    input logic                                             verdict_bad_i,
    input kk_dl_frame_t                                     frame_o,
    input logic                                             locked_o,
    input logic         [               KK_DL_OFFSET_W-1:0] offset_o,
    input logic         [                              3:0] phase,
    input logic         [            CFG.unlock_window-1:0] history,
    input logic         [$clog2(CFG.unlock_window + 1)-1:0] bad_count
);

  localparam int unsigned Offsets = KK_DL_OFFSETS;
  localparam int unsigned FrameCycles = KK_DL_FRAME_BYTES;
  localparam int unsigned LockCount = CFG.lock_count;
  localparam int unsigned LockBound = FrameCycles * (LockCount + 1);
  localparam int unsigned UnlockBound = FrameCycles * CFG.unlock_threshold + 2;
  localparam int unsigned WindowBound = FrameCycles * CFG.unlock_window;

  logic               rst_vote_n;
  logic [        7:0] previous;
  logic [       14:0] window;
  logic [        6:0] first_start;
  logic [       15:0] cycle;
  logic [Offsets-1:0] exact;
  logic [Offsets-1:0] checked;
  logic [Offsets-1:0] clean_start;
  logic               seen_lock;
  logic               clean;
  logic               all_bad;
  logic [       15:0] locked_cycles;

  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  // header checks of this cycle: the frame starting at bit k = 8t - 7 + j, at offset k mod 72
  assign window = {previous[6:0], dl_data_i};

  always_comb begin
    exact   = '0;
    checked = '0;
    for (int j = 0; j < 8; j++) begin
      int unsigned offset;
      offset = (32'(first_start) + 32'(j)) % Offsets;
      if (cycle != '0 || j == 7) begin
        checked[offset] = 1'b1;
        exact[offset]   = window[14-j-:8] == KK_DL_HEADER;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_vote_n) begin
    if (!rst_vote_n) begin
      previous <= '0;
      first_start <= 7'(Offsets - 7);
      cycle <= '0;
      clean_start <= '1;
      seen_lock <= 1'b0;
    end else begin
      previous <= dl_data_i;
      first_start <= 7'((32'(first_start) + 8) % Offsets);
      if (cycle != '1) begin
        cycle <= cycle + 16'd1;
      end
      clean_start <= clean_start & (~checked | exact);
      seen_lock   <= seen_lock || locked_o;
    end
  end

  // verdicts since the lock
  always_ff @(posedge clk_i or negedge rst_vote_n) begin
    if (!rst_vote_n) begin
      clean <= 1'b1;
      all_bad <= 1'b1;
      locked_cycles <= '0;
    end else begin
      clean <= !locked_o || (clean && !(verdict_valid_i && verdict_bad_i));
      all_bad <= !locked_o || (all_bad && !(verdict_valid_i && !verdict_bad_i));
      locked_cycles <= !locked_o ? '0 : (locked_cycles == '1) ? locked_cycles : locked_cycles + 16'd1;
    end
  end

  // exact headers at one offset since reset lock by the check of header lock_count - 1
  for (genvar o = 0; o < Offsets; o++) begin : g_offset
    localparam int unsigned LockCycle = (o + KK_DL_FRAME_BITS * (LockCount - 1) + 7) / 8;

    a_lock_time :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        32'(cycle) == LockCycle && clean_start[o] && exact[o] |=> seen_lock || locked_o);
  end

  a_lock_bound :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      32'(cycle) == LockBound && (|clean_start) |-> seen_lock || locked_o);

  // good frames keep the lock and its offset
  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      locked_o && clean && !(verdict_valid_i && verdict_bad_i) |=> locked_o && $stable(
      offset_o
  ));

  // every lock starts with an empty history, one cycle after the check of its header
  a_lock_start :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) $rose(
      locked_o
  ) |-> history == '0 && bad_count == '0 && !frame_o.valid &&
      32'(phase) == ((32'(offset_o) + 7) / 8 + 1) % FrameCycles);

  // bad frames only drop the lock within the threshold, inside the window
  a_unlock_bound :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      locked_o && all_bad |-> 32'(locked_cycles) < UnlockBound);

  a_unlock_window :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      locked_o && all_bad |-> 32'(locked_cycles) < WindowBound);

endmodule

bind kk_dl_aligner kk_dl_aligner_sva #(
    .CFG(CFG)
) u_aligner_sva (
    .*,
    .phase    (vote.phase),
    .history  (vote.history),
    .bad_count(vote.bad_count)
);

module kk_dl_aligner
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT
) (
    input  logic                              clk_i,
    input  kk_rst_t                           rst_ni,
    input  logic         [               7:0] dl_data_i,
    input  logic                              verdict_valid_i,
    input  logic                              verdict_bad_i,
    output kk_dl_frame_t                      frame_o,
    output logic                              locked_o,
    output logic         [KK_DL_OFFSET_W-1:0] offset_o,
    output logic         [               2:0] resync_o,
    output logic                              mismatch_o
);

  localparam int unsigned Cores = 3;
  localparam int unsigned CountWidth = $clog2(CFG.lock_count + 1);
  localparam int unsigned BadWidth = $clog2(CFG.unlock_window + 1);
  localparam int unsigned PhaseWidth = $clog2(KK_DL_FRAME_BYTES);
  localparam int unsigned HeaderBits = 8;
  localparam int unsigned CheckWidth = 2 * HeaderBits - 1;
  localparam logic [2:0] HeaderLead = 3'(HeaderBits - 1);
  localparam int unsigned LastPhase = KK_DL_FRAME_BYTES - 1;
  localparam int unsigned HistoryBytes = KK_DL_FRAME_BYTES;
  localparam int unsigned StreamWidth = 8 * (HistoryBytes + 1);

  typedef struct packed {
    logic [PhaseWidth-1:0]                    phase;
    logic                                     locked;
    logic [KK_DL_OFFSET_W-1:0]                offset;
    logic [BadWidth-1:0]                      bad_count;
    logic [CFG.unlock_window-1:0]             history;
    logic [KK_DL_OFFSETS-1:0][CountWidth-1:0] count;
  } core_state_t;

  typedef logic [HistoryBytes-1:0][7:0] history_t;

  core_state_t                         state_q        [Cores];
  core_state_t                         state_d        [Cores];
  core_state_t                         vote;
  history_t                            bytes_q;
  history_t                            bytes_d;
  logic         [     StreamWidth-1:0] stream;
  logic         [      CheckWidth-1:0] window;
  logic         [      PhaseWidth-1:0] deliver_phase;
  logic         [                 2:0] start;
  logic         [KK_DL_FRAME_BITS-1:0] frame_bits;
  logic                                deliver;
  logic         [                 7:0] header_error;
  kk_dl_frame_t                        frame_d;
  logic                                bytes_mismatch;
  logic                                frame_mismatch;

  // received bytes, newest in byte 0
  assign bytes_d = {bytes_q[HistoryBytes-2:0], dl_data_i};
  assign stream  = {bytes_q, dl_data_i};
  assign window  = stream[CheckWidth-1:0];

  kk_tmr_reg #(
      .T(history_t)
  ) u_bytes (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (bytes_d),
      .q_o       (bytes_q),
      .mismatch_o(bytes_mismatch)
  );

  // three cores, every state bit voted across them
  // each core holds its state in its own copy cell instead of a voted register, because the
  // resync counters need every core compared with the vote
  assign vote = (state_q[0] & state_q[1]) | (state_q[0] & state_q[2]) | (state_q[1] & state_q[2]);

  for (genvar k = 0; k < Cores; k++) begin : g_core
    kk_dl_align_core #(
        .CFG(CFG)
    ) u_core (
        .window_i       (window),
        .verdict_valid_i(verdict_valid_i),
        .verdict_bad_i  (verdict_bad_i),
        .phase_i        (vote.phase),
        .count_i        (vote.count),
        .locked_i       (vote.locked),
        .offset_i       (vote.offset),
        .history_i      (vote.history),
        .bad_count_i    (vote.bad_count),
        .phase_o        (state_d[k].phase),
        .count_o        (state_d[k].count),
        .locked_o       (state_d[k].locked),
        .offset_o       (state_d[k].offset),
        .history_o      (state_d[k].history),
        .bad_count_o    (state_d[k].bad_count)
    );

    kk_tmr_copy #(
        .WIDTH($bits(core_state_t))
    ) u_state (
        .clk_i (clk_i),
        .rst_ni(rst_ni[k]),
        .d_i   (state_d[k]),
        .q_o   (state_q[k])
    );

    assign resync_o[k] = state_q[k] != vote;
  end

  assign locked_o = vote.locked;
  assign offset_o = vote.offset;

  // delivery of the locked frame in the cycle of its last bit
  always_comb begin
    logic [PhaseWidth-1:0] check_phase;
    check_phase = PhaseWidth'((vote.offset + KK_DL_OFFSET_W'(HeaderLead)) >> 3);
    if (check_phase == '0 || check_phase > PhaseWidth'(LastPhase)) begin
      deliver_phase = PhaseWidth'(LastPhase);
    end else begin
      deliver_phase = check_phase - PhaseWidth'(1);
    end
  end

  assign start = vote.offset[2:0] + HeaderLead;
  assign deliver = vote.locked && vote.phase == deliver_phase;
  assign frame_bits = KK_DL_FRAME_BITS'(stream >> (HeaderLead - start));
  assign header_error = frame_bits[KK_DL_FRAME_BITS-1-:HeaderBits] ^ KK_DL_HEADER;

  always_comb begin
    frame_d = frame_o;
    frame_d.valid = 1'b0;
    if (deliver) begin
      frame_d.valid = 1'b1;
      frame_d.header_ok = (header_error & (header_error - 8'd1)) == '0;
      frame_d.offset = vote.offset;
      frame_d.code = frame_bits[63:0];
    end
  end

  kk_tmr_reg #(
      .T(kk_dl_frame_t)
  ) u_frame (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (frame_d),
      .q_o       (frame_o),
      .mismatch_o(frame_mismatch)
  );

  assign mismatch_o = (|resync_o) || bytes_mismatch || frame_mismatch;

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  a_phase_range :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) vote.phase <= PhaseWidth'(LastPhase));

  a_offset_range :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      vote.locked |-> vote.offset < KK_DL_OFFSET_W'(KK_DL_OFFSETS));

  a_bad_count :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      vote.bad_count == BadWidth'($countones(
      vote.history
  )));

  a_below_threshold :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      vote.locked |-> vote.bad_count < BadWidth'(CFG.unlock_threshold));

  a_offset_held :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) vote.locked && $past(
      vote.locked
  ) |-> $stable(
      vote.offset
  ));

  a_frame_locked :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) frame_o.valid |-> locked_o);

  a_frame_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      frame_o.valid |=> !frame_o.valid [* KK_DL_FRAME_BYTES - 1]);

  a_locking_frame_exact :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) $rose(
      vote.locked
  ) |-> ##(KK_DL_FRAME_BYTES-1) frame_o.valid && frame_o.header_ok);

  a_verdict_locked :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) verdict_valid_i |-> vote.locked);
`endif

endmodule

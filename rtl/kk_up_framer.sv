module kk_up_framer
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT,
    parameter type HEAD_T = kk_rec_head_t,
    parameter type PULL_T = kk_rec_pull_t,
    parameter type MARK_T = kk_chm_t,
    parameter type MSG_T = kk_prio_msg_t
) (
    input  logic                                         clk_i,
    input  kk_rst_t                                      rst_ni,
    input  logic                                         frame_en_i,
    input  kk_up_mode_e                                  up_mode_i,
    input  logic                                         core_clear_i,
    input  HEAD_T                                        rec_head_i,
    output PULL_T                                        rec_pull_o,
    input  MARK_T                                        chm_i,
    output logic                                         chm_pop_o,
    input  logic                                         prio_valid_i,
    input  logic           [$clog2(KK_PRIO_DEPTH+1)-1:0] prio_count_i,
    input  MSG_T                                         prio_msg_i,
    output logic                                         prio_pop_o,
    input  logic           [        KK_DL_DATA_BITS-1:0] loop_data_i,
    input  kk_code_state_t                               code_state_i,
    input  logic                                         announce_valid_i,
    input  kk_up_code_e                                  announce_code_i,
    input  kk_frame_num_t                                announce_switch_i,
    output kk_payload_t                                  payload_o,
    output logic                                         payload_valid_o,
    output kk_up_code_e                                  payload_code_o,
    output kk_saved_t                                    saved_o,
    output logic                                         boundary_o,
    output logic                                         mismatch_o
);

  localparam int unsigned PayloadBytes = KK_UP_PAYLOAD_BYTES;
  localparam int unsigned PayloadWidth = KK_UP_PAYLOAD_W;
  localparam int unsigned Lanes = 8;
  localparam int unsigned SpaceWidth = $clog2(PayloadBytes + 1);
  localparam int unsigned StepWidth = $clog2(KK_FRAME_CYCLES);
  localparam int unsigned PrbsWidth = 31;
  localparam int unsigned PrbsTap = 28;
  localparam logic [7:0] IdleCheck = kk_crc8_byte(kk_crc8_byte(KK_CRC8_INIT, 8'h00), 8'h00);

  // the payload is built in the eight cycles after an enable and held through the next one
  localparam logic [StepWidth-1:0] LastBuildStep = StepWidth'(KK_FRAME_CYCLES - 2);
  localparam logic [StepWidth-1:0] IdleStep = StepWidth'(KK_FRAME_CYCLES - 1);
  localparam logic [SpaceWidth-1:0] FullPointer = SpaceWidth'(PayloadBytes);
  localparam logic [SpaceWidth-1:0] FullPointerFec8 = SpaceWidth'(KK_UP_PAYLOAD_BYTES_FEC8);
  localparam int unsigned Fec8Width = KK_UP_PAYLOAD_BYTES_FEC8 * 8;

  typedef logic [PrbsWidth-1:0] prbs_t;

  typedef struct packed {
    kk_up_mode_e           mode;
    kk_up_code_e           code;
    logic                  prbs_running;
    logic [SpaceWidth-1:0] pointer;
    logic                  valid;
  } frame_state_t;

  logic         [ StepWidth-1:0]      step;
  logic                               step_mismatch;
  frame_state_t                       state_d;
  frame_state_t                       state_q;
  logic                               state_mismatch;
  kk_payload_t                        payload_d;
  kk_payload_t                        payload_q;
  logic                               payload_mismatch;
  prbs_t                              prbs_d;
  prbs_t                              prbs_q;
  logic                               prbs_mismatch;
  logic                               records_mismatch;

  logic                               first_step;
  kk_up_mode_e                        mode;
  kk_up_code_e                        code;
  logic                               fec8;
  logic         [SpaceWidth-1:0]      full;
  logic                               unused_pending;
  logic                               record_mode;
  logic                               build;
  logic         [SpaceWidth-1:0]      space;
  logic         [SpaceWidth-1:0]      held_full;
  logic         [SpaceWidth-1:0]      fill_space;
  logic         [     Lanes-1:0][7:0] lanes;
  logic         [           3:0]      count;
  logic                               fill;
  prbs_t                              prbs_seed;
  prbs_t                              prbs_next;
  kk_payload_t                        prbs_payload;

  function automatic logic [1:0] mod3(logic [SpaceWidth-1:0] value);
    logic [3:0] sum;
    sum = '0;
    // 2^k mod 3 alternates 1, 2
    for (int unsigned k = 0; k < SpaceWidth; k++) begin
      sum = sum + (value[k] ? (k[0] ? 4'd2 : 4'd1) : 4'd0);
    end
    if (sum >= 4'd6) begin
      sum = sum - 4'd6;
    end
    if (sum >= 4'd3) begin
      sum = sum - 4'd3;
    end
    return sum[1:0];
  endfunction

  // step within the frame
  kk_tmr_counter #(
      .WIDTH      (StepWidth),
      .MAX_VALUE  (IdleStep),
      .SATURATE   (1'b1),
      .RESET_VALUE(IdleStep)
  ) u_step (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (frame_en_i),
      .load_i      (1'b0),
      .load_value_i('0),
      .inc_i       (1'b1),
      .q_o         (step),
      .mismatch_o  (step_mismatch)
  );

  // payload mode, taken in the first build cycle, when the enable's updates are visible
  assign first_step = step == '0;
  assign mode = first_step ? up_mode_i : state_q.mode;
  assign record_mode = mode == KK_MODE_RECORDS || mode == KK_MODE_RESERVED;

  // code of this payload, in force from the enable
  assign code = first_step ? code_state_i.code : state_q.code;
  assign fec8 = code == KK_CODE_FEC8;
  assign full = fec8 ? FullPointerFec8 : FullPointer;
  assign fill_space = full - state_q.pointer;

  // the records are fitted by the code held from the first build step, which keeps the code
  // input off the fit path; in that step the payload is empty and either size exceeds one pull
  assign held_full = state_q.code == KK_CODE_FEC8 ? FullPointerFec8 : FullPointer;
  assign space = held_full - state_q.pointer;
  assign build = record_mode && step <= LastBuildStep &&
      (first_step || state_q.pointer < held_full);

  // the pending change reaches the builder only through the announcement load
  assign unused_pending = ^{
    code_state_i.pending, code_state_i.pending_code, code_state_i.switch_frame
  };

  kk_up_records #(
      .CFG   (CFG),
      .HEAD_T(HEAD_T),
      .PULL_T(PULL_T),
      .MARK_T(MARK_T),
      .MSG_T (MSG_T)
  ) u_records (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .frame_en_i       (frame_en_i),
      .build_i          (build),
      .space_i          (space),
      .fill_space_i     (fill_space),
      .core_clear_i     (core_clear_i),
      .frame_number_i   (code_state_i.frame_number),
      .announce_valid_i (announce_valid_i),
      .announce_code_i  (announce_code_i),
      .announce_switch_i(announce_switch_i),
      .rec_head_i       (rec_head_i),
      .rec_pull_o       (rec_pull_o),
      .chm_i            (chm_i),
      .chm_pop_o        (chm_pop_o),
      .prio_valid_i     (prio_valid_i),
      .prio_count_i     (prio_count_i),
      .prio_msg_i       (prio_msg_i),
      .prio_pop_o       (prio_pop_o),
      .lanes_o          (lanes),
      .count_o          (count),
      .fill_o           (fill),
      .saved_o          (saved_o),
      .boundary_o       (boundary_o),
      .mismatch_o       (records_mismatch)
  );

  // prbs-31, one payload per frame
  assign prbs_seed = state_q.prbs_running ? prbs_q : '1;

  // the generator state after a payload is its last 31 bits, so an fec8 payload stops it early
  always_comb begin
    prbs_t history;
    logic  next_bit;
    history = prbs_seed;
    for (int unsigned i = 0; i < PayloadWidth; i++) begin
      next_bit = history[PrbsWidth-1] ^ history[PrbsTap-1];
      prbs_payload[PayloadWidth-1-i] = next_bit;
      history = {history[PrbsWidth-2:0], next_bit};
    end
    prbs_next = history;
    if (fec8) begin
      prbs_next = prbs_payload[PayloadWidth-Fec8Width+:PrbsWidth];
      prbs_payload[PayloadWidth-Fec8Width-1:0] = '0;
    end
  end

  assign prbs_d = first_step && mode == KK_MODE_PRBS ? prbs_next : prbs_q;

  kk_tmr_reg #(
      .T(prbs_t)
  ) u_prbs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (prbs_d),
      .q_o       (prbs_q),
      .mismatch_o(prbs_mismatch)
  );

  // payload bytes
  always_comb begin
    logic [SpaceWidth-1:0] distance;
    logic [           1:0] phase;
    distance = '0;
    phase = '0;
    payload_d = payload_q;
    if (first_step && mode == KK_MODE_PRBS) begin
      payload_d = prbs_payload;
    end else if (first_step && mode == KK_MODE_LOOPBACK) begin
      payload_d = {loop_data_i, (PayloadWidth - KK_DL_DATA_BITS)'(0)};
    end else if (build) begin
      for (int unsigned p = 0; p < PayloadBytes; p++) begin
        distance = SpaceWidth'(p) - state_q.pointer;
        if (p >= KK_UP_PAYLOAD_BYTES_FEC8 && fec8) begin
          payload_d[PayloadWidth-1-8*p-:8] = 8'h00;
        end else if (SpaceWidth'(p) >= state_q.pointer) begin
          if (fill) begin
            // idle records 00 00 check, repeating from the fill point
            phase = mod3(distance);
            payload_d[PayloadWidth-1-8*p-:8] = phase == 2'd2 ? IdleCheck : 8'h00;
          end else if (distance < SpaceWidth'(Lanes)) begin
            // lanes past the count are written too and rewritten by the next pull, which keeps
            // the count off the byte path
            payload_d[PayloadWidth-1-8*p-:8] = lanes[distance[2:0]];
          end
        end
      end
    end
  end

  kk_tmr_reg #(
      .T(kk_payload_t)
  ) u_payload (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (payload_d),
      .q_o       (payload_q),
      .mismatch_o(payload_mismatch)
  );

  // frame state
  always_comb begin
    state_d = state_q;
    state_d.valid = step == LastBuildStep;
    if (frame_en_i) begin
      state_d.pointer = '0;
    end
    if (first_step) begin
      state_d.mode = mode;
      state_d.code = code;
      state_d.prbs_running = mode == KK_MODE_PRBS;
      if (!record_mode) begin
        state_d.pointer = full;
      end
    end
    if (build) begin
      state_d.pointer = fill ? full : state_q.pointer + SpaceWidth'(count);
    end
  end

  kk_tmr_reg #(
      .T(frame_state_t)
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(state_mismatch)
  );

  assign payload_o = payload_q;
  assign payload_valid_o = state_q.valid;
  assign payload_code_o = state_q.code;
  assign mismatch_o = step_mismatch || state_mismatch || payload_mismatch || prbs_mismatch ||
      records_mismatch;

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  a_valid_at_enable :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) payload_valid_o |-> frame_en_i);

  a_enable_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) frame_en_i |-> step == IdleStep);

  a_payload_complete :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      payload_valid_o |-> state_q.pointer == (state_q.code == KK_CODE_FEC8 ? FullPointerFec8 :
      FullPointer));

  a_pointer_range :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) state_q.pointer <= FullPointer);

  a_fec8_tail :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      payload_valid_o && payload_code_o == KK_CODE_FEC8 |->
      payload_o[PayloadWidth-Fec8Width-1:0] == '0);

  a_count_fits :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      build && !fill |-> SpaceWidth'(count) <= fill_space);

  a_first_step_room :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      first_step |-> state_q.pointer == '0 && space >= SpaceWidth'(Lanes));
`endif

endmodule

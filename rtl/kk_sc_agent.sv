module kk_sc_agent
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG   = KK_CFG_DEFAULT,
    parameter type     REQ_T = kk_pkg::kk_reg_req_t,
    parameter type     RSP_T = kk_pkg::kk_reg_rsp_t
) (
    input  logic                                         clk_i,
    input  kk_rst_t                                      rst_ni,
    input  logic                                         rst_vote_ni,
    input  logic                                         frame_en_i,
    input  kk_dl_fields_t                                fields_i,
    output REQ_T                                         reg_req_o,
    input  RSP_T                                         reg_rsp_i,
    output logic                                         prio_valid_o,
    output logic           [$clog2(KK_PRIO_DEPTH+1)-1:0] prio_count_o,
    output kk_prio_msg_t                                 prio_msg_o,
    input  logic                                         prio_pop_i,
    input  logic           [                       15:0] status_interval_i,
    input  logic                                         dl_locked_i,
    input  logic                                         seu_alarm_i,
    input  logic                                         clock_alarm_i,
    input  kk_code_state_t                               code_state_i,
    output logic                                         crc_error_o,
    output logic                                         abort_o,
    output logic                                         duplicate_o,
    output logic                                         lost_o,
    output logic                                         mismatch_o
);

  localparam int unsigned WaitWidth = 4;
  localparam logic [WaitWidth-1:0] ExecDelay = WaitWidth'(KK_SC_LATENCY - KK_FIELDS_LATENCY);
  localparam logic [WaitWidth-1:0] ExecIssue = 4'd1;
  localparam logic [WaitWidth-1:0] ExecCompare = 4'd2;
  localparam int unsigned MsgBytes = KK_WORD_BYTES;

  typedef enum logic [2:0] {
    WAIT_IDLE,
    ARMED,
    ADDRESS,
    DATA,
    CHECK
  } word_state_e;

  localparam int unsigned NumWordStates = 5;

  typedef struct packed {
    logic [7:0]               seq;
    logic [3:0]               cmd;
    logic [KK_REG_ADDR_W-1:0] addr;
    logic [KK_REG_DATA_W-1:0] data;
  } request_t;

  // last executed request and its reply, held as one codeword
  typedef struct packed {
    logic                     valid;
    kk_reg_status_e           status;
    request_t                 request;
    logic [KK_REG_DATA_W-1:0] reply_data;
    logic                     pad;
  } stored_t;

  typedef struct packed {
    logic [WaitWidth-1:0] wait_count;
    logic                 duplicate;
    logic                 fill;
  } exec_t;

  typedef struct packed {
    logic crc_error;
    logic aborted;
    logic duplicate;
  } events_t;

  typedef logic [MsgBytes-1:0][7:0] message_t;

  word_state_e                     state_d;
  word_state_e                     state_q;
  request_t                        request_d;
  request_t                        request_q;
  exec_t                           exec_d;
  exec_t                           exec_q;
  events_t                         events_d;
  events_t                         events_q;
  logic                            state_mismatch;
  logic                            state_illegal;
  logic                            request_mismatch;
  logic                            exec_mismatch;
  logic                            events_mismatch;

  logic        [             15:0] word;
  logic                            good_word;
  logic                            bad_frame;
  logic                            start_valid;
  logic        [              7:0] crc;
  logic                            check_valid;
  logic                            execute;
  logic                            replay;
  logic                            access;
  logic                            matches_stored;

  kk_code_t                        stored_code_q;
  kk_code_t                        stored_code_d;
  kk_word_t                        stored_data;
  stored_t                         stored;
  stored_t                         stored_next;
  logic                            stored_sbe;
  logic                            stored_uncorrectable;
  logic                            stored_ded;
  logic        [   KK_CHECK_W-1:0] stored_syndrome;
  logic                            stored_error;

  logic        [             15:0] status_timer;
  logic        [              7:0] status_seq;
  logic                            status_due;
  logic                            status_push;
  logic                            timer_mismatch;
  logic                            seq_mismatch;
  logic                            queue_mismatch;

  message_t                        reply_msg;
  message_t                        status_msg;
  message_t                        status_fill;
  logic        [KK_REG_DATA_W-1:0] fill_data;
  logic        [              7:0] fill_status;

  // incoming word
  assign word = fields_i.sc;
  assign good_word = fields_i.valid && fields_i.good;
  assign bad_frame = fields_i.valid && !fields_i.good;
  assign start_valid = word[15:12] == KK_SC_START_TAG &&
      (word[11:8] == KK_SC_CMD_WRITE || word[11:8] == KK_SC_CMD_READ);

  always_comb begin
    crc = KK_CRC8_INIT;
    crc = kk_crc8_byte(crc, {KK_SC_START_TAG, request_q.cmd});
    crc = kk_crc8_byte(crc, request_q.seq);
    crc = kk_crc8_byte(crc, request_q.addr[15:8]);
    crc = kk_crc8_byte(crc, request_q.addr[7:0]);
    crc = kk_crc8_byte(crc, request_q.data[15:8]);
    crc = kk_crc8_byte(crc, request_q.data[7:0]);
  end

  assign check_valid = word[15:8] == 8'h00 && word[7:0] == crc;

  // request words
  always_comb begin
    state_d = state_q;
    request_d = request_q;
    events_d = '0;
    exec_d = exec_q;
    exec_d.fill = 1'b0;

    case (state_q)
      WAIT_IDLE: begin
        if (good_word && word == KK_SC_IDLE) begin
          state_d = ARMED;
        end
      end
      ARMED: begin
        if (bad_frame) begin
          state_d = WAIT_IDLE;
        end else if (good_word && word != KK_SC_IDLE) begin
          if (start_valid) begin
            state_d = ADDRESS;
            request_d.cmd = word[11:8];
            request_d.seq = word[7:0];
          end else begin
            state_d = WAIT_IDLE;
            events_d.aborted = 1'b1;
          end
        end
      end
      ADDRESS, DATA, CHECK: begin
        if (bad_frame) begin
          state_d = WAIT_IDLE;
          events_d.aborted = 1'b1;
        end else if (good_word) begin
          if (state_q == ADDRESS) begin
            state_d = DATA;
            request_d.addr = word;
          end else if (state_q == DATA) begin
            state_d = CHECK;
            request_d.data = word;
          end else begin
            state_d = WAIT_IDLE;
            events_d.crc_error = !check_valid;
          end
        end
      end
      default: state_d = WAIT_IDLE;
    endcase

    // execution slot
    if (exec_q.wait_count != '0) begin
      exec_d.wait_count = exec_q.wait_count - 1'b1;
    end
    if (state_q == CHECK && good_word && check_valid) begin
      exec_d.wait_count = ExecDelay;
    end
    if (exec_q.wait_count == ExecCompare) begin
      exec_d.duplicate = matches_stored;
    end
    if (access) begin
      exec_d.fill = 1'b1;
    end
    events_d.duplicate = replay;
  end

  kk_tmr_fsm #(
      .T          (word_state_e),
      .RESET_STATE(WAIT_IDLE),
      .NUM_STATES (NumWordStates)
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(state_mismatch),
      .illegal_o (state_illegal)
  );

  kk_tmr_reg #(
      .T(request_t)
  ) u_request (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (request_d),
      .q_o       (request_q),
      .mismatch_o(request_mismatch)
  );

  kk_tmr_reg #(
      .T(exec_t)
  ) u_exec (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (exec_d),
      .q_o       (exec_q),
      .mismatch_o(exec_mismatch)
  );

  kk_tmr_reg #(
      .T(events_t)
  ) u_events (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (events_d),
      .q_o       (events_q),
      .mismatch_o(events_mismatch)
  );

  assign crc_error_o = events_q.crc_error;
  assign abort_o = events_q.aborted;
  assign duplicate_o = events_q.duplicate;

  // register access
  // the duplicate test runs one cycle ahead to keep the codeword decode off the bus path, and a
  // stored request lost to a double-bit error in the issue cycle turns a replay into an access
  assign execute = exec_q.wait_count == ExecIssue;
  assign replay = execute && exec_q.duplicate && !stored_ded;
  assign access = execute && !replay;
  assign matches_stored = stored.valid && stored.request == request_q;

  always_comb begin
    reg_req_o = '0;
    reg_req_o.valid = access;
    reg_req_o.write = request_q.cmd == KK_SC_CMD_WRITE;
    reg_req_o.addr = request_q.addr;
    reg_req_o.wdata = request_q.data;
  end

  // stored request and reply
  kk_secded_dec u_stored_dec (
      .code_i(stored_code_q),
      .data_o(stored_data),
      .sbe_o (stored_sbe),
      .ded_o (stored_uncorrectable)
  );

  // a codeword with two flipped bits is dropped and written back clean, as after a reset
  assign stored = stored_ded ? '0 : stored_t'(stored_data);

  assign stored_syndrome = stored_code_q[KK_WORD_W+:KK_CHECK_W] ^ kk_secded_pkg::kk_secded_check(
      stored_code_q[KK_WORD_W-1:0]
  );
  assign stored_error = stored_syndrome != '0 && stored_syndrome != kk_secded_pkg::KK_SECDED_POISON;

  // every column of the code has odd weight, so a double-bit error leaves an even-weight
  // syndrome, and testing that keeps the decoder's column match off the bus path
  assign stored_ded = stored_syndrome != '0 && !(^stored_syndrome);

  always_comb begin
    stored_next = stored;
    if (exec_q.fill) begin
      stored_next = '0;
      stored_next.valid = 1'b1;
      stored_next.status = reg_rsp_i.status;
      stored_next.request = request_q;
      stored_next.reply_data = fill_data;
    end
  end

  kk_secded_enc u_stored_enc (
      .data_i(kk_word_t'(stored_next)),
      .code_o(stored_code_d)
  );

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      stored_code_q <= '0;
    end else begin
      stored_code_q <= stored_code_d;
    end
  end

  // reply message
  function automatic logic [7:0] reply_status(kk_reg_status_e status);
    case (status)
      KK_REG_BAD_ADDRESS: return KK_SC_BAD_ADDRESS;
      KK_REG_BUSY: return KK_SC_BUSY;
      KK_REG_RANGE: return KK_SC_RANGE;
      default: return KK_SC_OK;
    endcase
  endfunction

  // an executed reply is queued with its request fields and completed from the response in
  // the next cycle
  assign fill_data   = request_q.cmd == KK_SC_CMD_WRITE ? request_q.data : reg_rsp_i.rdata;
  assign fill_status = reply_status(reg_rsp_i.status);

  always_comb begin
    reply_msg = '0;
    reply_msg[0] = KK_MSG_REPLY;
    reply_msg[1] = request_q.seq;
    reply_msg[2] = {4'h0, request_q.cmd};
    reply_msg[3] = request_q.addr[15:8];
    reply_msg[4] = request_q.addr[7:0];
    if (exec_q.duplicate) begin
      reply_msg[5] = stored.reply_data[15:8];
      reply_msg[6] = stored.reply_data[7:0];
      reply_msg[7] = reply_status(stored.status);
    end
  end

  // status messages
  assign status_due  = {1'b0, status_timer} + 17'd1 >= {1'b0, status_interval_i};
  assign status_push = frame_en_i && status_due;

  kk_tmr_counter #(
      .WIDTH    (16),
      .MAX_VALUE(16'hFFFF),
      .SATURATE (1'b1)
  ) u_status_timer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (status_push),
      .load_i      (1'b0),
      .load_value_i('0),
      .inc_i       (frame_en_i),
      .q_o         (status_timer),
      .mismatch_o  (timer_mismatch)
  );

  kk_tmr_counter #(
      .WIDTH    (8),
      .MAX_VALUE(8'hFF),
      .SATURATE (1'b0)
  ) u_status_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .load_i      (1'b0),
      .load_value_i('0),
      .inc_i       (status_push),
      .q_o         (status_seq),
      .mismatch_o  (seq_mismatch)
  );

  // The code schedule shows the state after enable n only from the next cycle, so the queue
  // completes the frame number, code flags and switch frame of a status message one cycle late.
  always_comb begin
    status_msg = '0;
    status_msg[0] = KK_MSG_STATUS;
    status_msg[1] = status_seq;
    status_msg[4] = {2'b0, clock_alarm_i, 3'b0, seu_alarm_i, dl_locked_i};
  end

  always_comb begin
    status_fill = '0;
    status_fill[2] = code_state_i.frame_number[15:8];
    status_fill[3] = code_state_i.frame_number[7:0];
    status_fill[4] = {
      3'b0,
      code_state_i.pending && code_state_i.pending_code == KK_CODE_FEC8,
      code_state_i.pending,
      code_state_i.code == KK_CODE_FEC8,
      2'b00
    };
    if (code_state_i.pending) begin
      status_fill[5] = code_state_i.switch_frame[15:8];
      status_fill[6] = code_state_i.switch_frame[7:0];
    end
  end

  // priority queue
  kk_prio_queue u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rst_vote_ni   (rst_vote_ni),
      .reply_valid_i (execute),
      .reply_i       (kk_word_t'(reply_msg)),
      .reply_fill_i  (access),
      .fill_i        ({fill_data, fill_status}),
      .status_fill_i (kk_word_t'(status_fill)),
      .status_valid_i(status_push),
      .status_i      (kk_word_t'(status_msg)),
      .valid_o       (prio_valid_o),
      .count_o       (prio_count_o),
      .msg_o         (prio_msg_o),
      .pop_i         (prio_pop_i),
      .lost_o        (lost_o),
      .mismatch_o    (queue_mismatch)
  );

  assign mismatch_o = state_mismatch || request_mismatch || exec_mismatch || events_mismatch ||
      timer_mismatch || seq_mismatch || queue_mismatch || stored_error;

  logic unused_agent;
  assign unused_agent = state_illegal ^ stored_sbe ^ reg_rsp_i.valid ^ (^stored.pad) ^
      fields_i.locked ^ fields_i.uncorrectable ^ fields_i.corrected ^ fields_i.user_valid ^
      (^fields_i.user) ^ (^fields_i.fc) ^ (CFG.channels == '0) ^ stored_uncorrectable;

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  logic [KK_CHECK_W-1:0] written_syndrome;
  assign written_syndrome = stored_code_d[KK_WORD_W+:KK_CHECK_W] ^ kk_secded_pkg::kk_secded_check(
      stored_code_d[KK_WORD_W-1:0]
  );

  a_response_follows :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) access |=> reg_rsp_i.valid);

  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) reg_rsp_i.valid |-> exec_q.fill);

  a_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      state_q == CHECK && good_word && check_valid |-> exec_q.wait_count == '0);

  a_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      exec_q.wait_count != '0 || exec_q.fill |-> request_d == request_q);

  a_stored_written_clean :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) written_syndrome == '0);

  a_stored_double_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      stored_ded && !exec_q.fill |-> stored_code_d == '0);

  a_events_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) !(crc_error_o && abort_o));
`endif

endmodule

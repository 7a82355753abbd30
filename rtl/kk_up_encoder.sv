module kk_up_encoder
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT
) (
    input  logic                           clk_i,
    input  kk_rst_t                        rst_ni,
    input  logic                           frame_en_i,
    input  kk_payload_t                    payload_i,
    input  logic                           payload_valid_i,
    input  kk_up_code_e                    payload_code_i,
    output logic        [KK_UP_WORD_W-1:0] up_data_o,
    output logic                           up_frame_o,
    output logic                           mismatch_o
);

  localparam int unsigned WordWidth = KK_UP_WORD_W;
  localparam int unsigned HalfWidth = WordWidth / 2;
  localparam int unsigned PayloadWidth = KK_UP_PAYLOAD_W;
  localparam int unsigned PayloadWidthFec8 = 8 * KK_UP_PAYLOAD_BYTES_FEC8;
  localparam int unsigned ParityBytes = KK_UP_RS_N - KK_UP_RS_K;
  localparam int unsigned ParityBytesFec8 = KK_UP_RS_N - KK_UP_RS_K_FEC8;
  localparam int unsigned ParityWidth = 2 * 8 * ParityBytes;
  localparam int unsigned RsParityWidth = 8 * ParityBytesFec8;
  localparam int unsigned FullSteps = PayloadWidth / WordWidth;
  localparam int unsigned TailWidth = PayloadWidth - FullSteps * WordWidth;
  localparam int unsigned FullStepsFec8 = PayloadWidthFec8 / WordWidth;
  localparam int unsigned TailWidthFec8 = PayloadWidthFec8 - FullStepsFec8 * WordWidth;
  localparam int unsigned StepWidth = $clog2(KK_FRAME_CYCLES);

  // step 0 is the cycle after an enable, and the idle step is the enable itself
  localparam logic [StepWidth-1:0] LoadStep = StepWidth'(FullSteps + 1);
  localparam logic [StepWidth-1:0] IdleStep = StepWidth'(KK_FRAME_CYCLES - 1);

  typedef logic [PayloadWidth-1:0] hold_t;
  typedef logic [PayloadWidth-HalfWidth+ParityWidth-1:0] tx_t;

  typedef struct packed {
    logic                 frame;
    logic [WordWidth-1:0] data;
  } out_t;

  logic        [    StepWidth-1:0] step;
  logic                            step_mismatch;

  kk_up_code_e                     code_d;
  kk_up_code_e                     code_q;
  logic                            code_mismatch;
  logic        [    StepWidth-1:0] last_step;

  hold_t                           hold_d;
  hold_t                           hold_q;
  logic                            hold_mismatch;

  logic                            scramble_valid;
  logic                            scramble_half;
  logic        [    WordWidth-1:0] scrambled;
  logic                            scrambler_mismatch;

  logic                            rs_first;
  logic        [             15:0] rs_a_data;
  logic        [             15:0] rs_b_data;
  logic        [RsParityWidth-1:0] parity_a;
  logic        [RsParityWidth-1:0] parity_b;
  logic                            rs_a_mismatch;
  logic                            rs_b_mismatch;

  tx_t                             tx_d;
  tx_t                             tx_q;
  logic                            tx_mismatch;
  out_t                            out_d;
  out_t                            out_q;
  logic                            out_mismatch;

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

  // code of the frame, held from its enable to the next one
  // a missing payload is sent in the standard code, as frame 0 is
  assign code_d = frame_en_i ? (payload_valid_i ? payload_code_i : KK_CODE_STANDARD) : code_q;

  kk_tmr_reg #(
      .T(kk_up_code_e)
  ) u_code (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (code_d),
      .q_o       (code_q),
      .mismatch_o(code_mismatch)
  );

  // payload capture and in-place scrambling
  // a missing payload is sent as zeros, which also gives frame 0 its content
  assign last_step = code_q == KK_CODE_FEC8 ? StepWidth'(FullStepsFec8) : StepWidth'(FullSteps);
  assign scramble_valid = step <= last_step;
  assign scramble_half = step == last_step;

  always_comb begin
    hold_d = hold_q;
    if (frame_en_i) begin
      hold_d = payload_valid_i ? payload_i : '0;
    end else if (scramble_half) begin
      hold_d = {hold_q[PayloadWidth-HalfWidth-1:0], scrambled[WordWidth-1-:HalfWidth]};
    end else if (scramble_valid) begin
      hold_d = {hold_q[PayloadWidth-WordWidth-1:0], scrambled};
    end
  end

  kk_tmr_reg #(
      .T(hold_t)
  ) u_hold (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (hold_d),
      .q_o       (hold_q),
      .mismatch_o(hold_mismatch)
  );

  kk_up_scrambler u_scrambler (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (scramble_valid),
      .half_i    (scramble_half),
      .data_i    (hold_q[PayloadWidth-1-:WordWidth]),
      .data_o    (scrambled),
      .mismatch_o(scrambler_mismatch)
  );

  // even bytes to codeword A, odd bytes to codeword B
  assign rs_first  = step == '0;
  assign rs_a_data = {scrambled[31:24], scrambled[15:8]};
  assign rs_b_data = {scrambled[23:16], scrambled[7:0]};

  kk_up_rs_enc u_rs_a (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (scramble_valid),
      .first_i   (rs_first),
      .pair_i    (!scramble_half),
      .code_i    (code_q),
      .data_i    (rs_a_data),
      .parity_o  (parity_a),
      .mismatch_o(rs_a_mismatch)
  );

  kk_up_rs_enc u_rs_b (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (scramble_valid),
      .first_i   (rs_first),
      .pair_i    (!scramble_half),
      .code_i    (code_q),
      .data_i    (rs_b_data),
      .parity_o  (parity_b),
      .mismatch_o(rs_b_mismatch)
  );

  // header, interleave and gearbox
  // an FEC8 payload ends in the low bits of the hold register, below the unsent bytes
  always_comb begin
    tx_d = tx_q << WordWidth;
    out_d.frame = 1'b0;
    out_d.data = tx_q[$bits(tx_t)-1-:WordWidth];
    if (step == LoadStep) begin
      out_d.frame = 1'b1;
      if (code_q == KK_CODE_FEC8) begin
        out_d.data = {KK_UP_HEADER_FEC8, hold_q[PayloadWidthFec8-1-:HalfWidth]};
        tx_d[$bits(tx_t)-1-:PayloadWidthFec8-HalfWidth] = hold_q[PayloadWidthFec8-HalfWidth-1:0];
        for (int unsigned k = 0; k < ParityBytesFec8; k++) begin
          tx_d[8*(2*(ParityBytesFec8-k)-1)+:8] = parity_a[8*(ParityBytesFec8-1-k)+:8];
          tx_d[8*(2*(ParityBytesFec8-k)-2)+:8] = parity_b[8*(ParityBytesFec8-1-k)+:8];
        end
      end else begin
        out_d.data = {KK_UP_HEADER, hold_q[PayloadWidth-1-:HalfWidth]};
        tx_d[$bits(tx_t)-1-:PayloadWidth-HalfWidth] = hold_q[PayloadWidth-HalfWidth-1:0];
        for (int unsigned k = 0; k < ParityBytes; k++) begin
          tx_d[8*(2*(ParityBytes-k)-1)+:8] = parity_a[8*(ParityBytes-1-k)+:8];
          tx_d[8*(2*(ParityBytes-k)-2)+:8] = parity_b[8*(ParityBytes-1-k)+:8];
        end
      end
    end
  end

  kk_tmr_reg #(
      .T(tx_t)
  ) u_tx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (tx_d),
      .q_o       (tx_q),
      .mismatch_o(tx_mismatch)
  );

  kk_tmr_reg #(
      .T(out_t)
  ) u_out (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (out_d),
      .q_o       (out_q),
      .mismatch_o(out_mismatch)
  );

  assign up_data_o = out_q.data;
  assign up_frame_o = out_q.frame;

  assign mismatch_o = step_mismatch || code_mismatch || hold_mismatch || scrambler_mismatch ||
      rs_a_mismatch || rs_b_mismatch || tx_mismatch || out_mismatch;

  // one build serves every configuration
  kk_cfg_t unused_cfg;
  assign unused_cfg = CFG;

  if (TailWidth != HalfWidth || TailWidthFec8 != HalfWidth) begin : g_bad_split
    $error("kk_up_encoder: the payload must end with half a word");
  end

  if (PayloadWidthFec8 - HalfWidth + 2 * RsParityWidth != $bits(tx_t)) begin : g_bad_fec8
    $error("kk_up_encoder: both codes must fill the frame");
  end

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  a_payload_at_enable :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) payload_valid_i |-> frame_en_i);

  a_fec8_tail_zero :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      payload_valid_i && payload_code_i == KK_CODE_FEC8 |->
      payload_i[PayloadWidth-PayloadWidthFec8-1:0] == '0);

  a_enable_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) frame_en_i |-> step == IdleStep);

  a_frame_period :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      up_frame_o |=> !up_frame_o [* (KK_UP_WORDS - 1)] ##1 up_frame_o);
`endif

endmodule

// the decoder has no build option, but takes CFG like every other unit
/* verilator lint_off UNUSEDPARAM */
module kk_dl_decoder
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT
) (
    input  logic                                clk_i,
    input  kk_rst_t                             rst_ni,
    input  kk_dl_frame_t                        frame_i,
    input  logic                                locked_i,
    output logic                                verdict_valid_o,
    output logic                                verdict_bad_o,
    output kk_dl_fields_t                       fields_o,
    input  logic                                prbs_check_i,
    output logic                                prbs_error_o,
    output logic          [KK_DL_DATA_BITS-1:0] loop_data_o,
    output logic                                mismatch_o
);
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned Symbols = 8;
  localparam int unsigned DataSymbols = KK_DL_DATA_BITS / 8;
  localparam int unsigned Stages = 5;
  localparam int unsigned Tap = KK_DL_SCRAMBLER_TAP;
  localparam int unsigned Span = KK_DL_SCRAMBLER_W;
  localparam logic [7:0] FieldPoly = KK_GF_POLY[7:0];
  localparam int unsigned GapWidth = 4;
  localparam logic [GapWidth-1:0] AdjacentGap = GapWidth'(KK_DL_FRAME_BYTES - 1);

  typedef logic [KK_DL_DATA_BITS-1:0] data_t;

  // corrected frame, one cycle after delivery
  typedef struct packed {
    logic  good;
    logic  corrected;
    data_t data;
  } decoded_t;

  // frame flags and descrambled data of the last good frame
  typedef struct packed {
    logic  good;
    logic  corrected;
    logic  user_valid;
    data_t data;
  } result_t;

  typedef struct packed {
    logic            last_good;
    logic [Span-1:0] history;
  } descrambler_t;

  typedef struct packed {
    logic            primed;
    logic            error;
    logic [Span-1:0] history;
  } checker_t;

  typedef struct packed {
    logic verdict_bad;
    logic locked;
    logic prbs_error;
  } flags_t;

  function automatic logic [7:0] times_alpha(logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? FieldPoly : 8'h00);
  endfunction

  function automatic logic [7:0] scale(logic [7:0] value, int unsigned power);
    logic [7:0] result;
    result = value;
    for (int i = 0; i < power; i++) begin
      result = times_alpha(result);
    end
    return result;
  endfunction

  logic         [                     7:0] symbol               [Symbols];
  logic         [                     7:0] syndrome0;
  logic         [                     7:0] syndrome1;
  logic         [             Symbols-1:0] hit;
  logic                                    codeword_ok;
  decoded_t                                decoded_d;
  decoded_t                                decoded_q;
  logic         [              Stages-1:0] stage_d;
  logic         [              Stages-1:0] stage_q;
  logic         [            GapWidth-1:0] gap_q;
  logic         [Span+KK_DL_DATA_BITS-1:0] scrambled;
  data_t                                   descrambled;
  logic                                    adjacent;
  result_t                                 result_d;
  result_t                                 result_q;
  descrambler_t                            descrambler_d;
  descrambler_t                            descrambler_q;
  logic         [   Span+KK_DL_USER_W-1:0] checked;
  logic         [        KK_DL_USER_W-1:0] rule_error;
  logic         [        KK_DL_USER_W-1:0] rule_mask;
  logic                                    check;
  checker_t                                checker_d;
  checker_t                                checker_q;
  flags_t                                  flags_d;
  flags_t                                  flags_q;
  logic                                    decoded_mismatch;
  logic                                    stage_mismatch;
  logic                                    gap_mismatch;
  logic                                    result_mismatch;
  logic                                    descrambler_mismatch;
  logic                                    checker_mismatch;
  logic                                    flags_mismatch;
  logic                                    unused_offset;

  assign unused_offset = ^frame_i.offset;

  // syndromes, c0 is the highest-degree symbol
  always_comb begin
    syndrome0 = '0;
    syndrome1 = '0;
    for (int i = 0; i < Symbols; i++) begin
      symbol[i] = frame_i.code[8*(Symbols-1-i)+:8];
      syndrome0 = syndrome0 ^ symbol[i];
      syndrome1 = syndrome1 ^ scale(symbol[i], Symbols - 1 - i);
    end
  end

  // single-byte error locator
  for (genvar p = 0; p < Symbols; p++) begin : g_locate
    assign hit[p] = syndrome0 != '0 && syndrome1 == scale(syndrome0, Symbols - 1 - p);
  end

  assign codeword_ok = (syndrome0 == '0 && syndrome1 == '0) || (|hit);

  always_comb begin
    decoded_d = decoded_q;
    if (frame_i.valid) begin
      decoded_d.good = frame_i.header_ok && codeword_ok;
      decoded_d.corrected = |hit;
      for (int i = 0; i < DataSymbols; i++) begin
        decoded_d.data[8*(DataSymbols-1-i)+:8] = symbol[i] ^ (hit[i] ? syndrome0 : 8'h00);
      end
    end
  end

  kk_tmr_reg #(
      .T(decoded_t)
  ) u_decoded (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (decoded_d),
      .q_o       (decoded_q),
      .mismatch_o(decoded_mismatch)
  );

  // frame position in the pipeline
  assign stage_d = {stage_q[Stages-2:0], frame_i.valid};

  kk_tmr_reg #(
      .T(logic [Stages-1:0])
  ) u_stage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (stage_d),
      .q_o       (stage_q),
      .mismatch_o(stage_mismatch)
  );

  // cycles since the previous delivered frame
  kk_tmr_counter #(
      .WIDTH      (GapWidth),
      .MAX_VALUE  ('1),
      .SATURATE   (1'b1),
      .RESET_VALUE('1)
  ) u_gap (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (stage_q[0]),
      .load_i      (1'b0),
      .load_value_i('0),
      .inc_i       (1'b1),
      .q_o         (gap_q),
      .mismatch_o  (gap_mismatch)
  );

  // descrambler, continued from the previous frame
  assign scrambled = {descrambler_q.history, decoded_q.data};

  for (genvar i = 0; i < KK_DL_DATA_BITS; i++) begin : g_descramble
    assign descrambled[i] = scrambled[i] ^ scrambled[i+Tap] ^ scrambled[i+Span];
  end

  assign adjacent = descrambler_q.last_good && gap_q == AdjacentGap;

  always_comb begin
    result_d = result_q;
    descrambler_d = descrambler_q;
    if (stage_q[0]) begin
      result_d.good = decoded_q.good;
      result_d.corrected = decoded_q.corrected;
      result_d.user_valid = decoded_q.good && adjacent;
      if (decoded_q.good) begin
        result_d.data = descrambled;
      end
      descrambler_d.last_good = decoded_q.good;
      descrambler_d.history   = decoded_q.data[Span-1:0];
    end
  end

  kk_tmr_reg #(
      .T(result_t)
  ) u_result (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (result_d),
      .q_o       (result_q),
      .mismatch_o(result_mismatch)
  );

  kk_tmr_reg #(
      .T(descrambler_t)
  ) u_descrambler (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (descrambler_d),
      .q_o       (descrambler_q),
      .mismatch_o(descrambler_mismatch)
  );

  // prbs-23 rule over the stream of checked user bits
  // bits with fewer than 23 predecessors since reset or the last unchecked frame are not
  // checked, so the first checked frame only tests its last bit
  assign check = stage_q[1] && result_q.user_valid && prbs_check_i;
  assign checked = {checker_q.history, result_q.data[KK_DL_DATA_BITS-1-:KK_DL_USER_W]};
  assign rule_mask = checker_q.primed ? '1 : KK_DL_USER_W'(1);

  for (genvar i = 0; i < KK_DL_USER_W; i++) begin : g_rule
    assign rule_error[i] = checked[i] ^ checked[i+Tap] ^ checked[i+Span];
  end

  always_comb begin
    checker_d = checker_q;
    if (stage_q[1]) begin
      checker_d.error  = check && (|(rule_error & rule_mask));
      checker_d.primed = check;
    end
    if (check) begin
      checker_d.history = checked[Span-1:0];
    end
  end

  kk_tmr_reg #(
      .T(checker_t)
  ) u_checker (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (checker_d),
      .q_o       (checker_q),
      .mismatch_o(checker_mismatch)
  );

  // verdict, lock after the verdict and the PRBS event
  always_comb begin
    flags_d = flags_q;
    flags_d.prbs_error = 1'b0;
    if (stage_q[0]) begin
      flags_d.verdict_bad = !decoded_q.good;
    end
    if (stage_q[2]) begin
      flags_d.locked = locked_i;
    end
    if (stage_q[3]) begin
      flags_d.prbs_error = checker_q.error;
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

  assign verdict_valid_o = stage_q[1];
  assign verdict_bad_o = flags_q.verdict_bad;
  assign prbs_error_o = flags_q.prbs_error;
  assign loop_data_o = result_q.data;

  always_comb begin
    fields_o = '0;
    fields_o.valid = stage_q[4];
    fields_o.locked = flags_q.locked;
    fields_o.good = result_q.good;
    fields_o.uncorrectable = stage_q[4] && !result_q.good;
    fields_o.corrected = stage_q[4] && result_q.corrected;
    fields_o.user_valid = result_q.user_valid;
    {fields_o.user, fields_o.sc, fields_o.fc} = result_q.data;
  end

  assign mismatch_o = decoded_mismatch || stage_mismatch || gap_mismatch || result_mismatch ||
      descrambler_mismatch || checker_mismatch || flags_mismatch;

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  a_frame_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      frame_i.valid |=> !frame_i.valid [* KK_DL_FRAME_BYTES - 1]);

  a_single_locator :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) frame_i.valid |-> $onehot0(hit));

  a_verdict_latency :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      frame_i.valid |-> ##2 verdict_valid_o);

  a_fields_latency :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      frame_i.valid |-> ##(KK_FIELDS_LATENCY - 1) fields_o.valid);

  a_user_valid_good :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      fields_o.valid && fields_o.user_valid |-> fields_o.good);

  a_prbs_event :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      prbs_error_o |-> fields_o.valid && fields_o.user_valid);

  a_verdict_matches_fields :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      verdict_valid_o |-> ##3 fields_o.good == !$past(
      verdict_bad_o, 3
  ));
`endif

endmodule

module cover_check
  import kk_pkg::*;
#(
    parameter int unsigned ADD_W = 8
) (
    input logic                                                     clk_i,
    input logic                                                     rst_vote_ni,
    input logic                                                     active_i,
    input logic                                                     lock_i,
    input logic                                                     unlock_i,
    input logic                                                     loopback_i,
    input logic        [                 3:0]                       phase_i,
    input logic                                                     code_first_i,
    input logic                                                     once_first_i,
    input kk_chk_dec_t                                              result_i,
    input logic        [KK_CHK_CODEWORDS-1:0]                       search_first_i,
    input logic        [KK_CHK_CODEWORDS-1:0][KK_CHK_T_FEC8:0][7:0] locator_i,
    input logic        [ KK_CHK_COUNTERS-1:0]                       add_valid_i,
    input logic        [ KK_CHK_COUNTERS-1:0]                       clear_i,
    input logic        [ KK_CHK_COUNTERS-1:0][      ADD_W-1:0]      add_i,
    input logic        [ KK_CHK_COUNTERS-1:0][   KK_CNT_W-1:0]      count_i
);

  logic                        lost_q;
  logic [ KK_CHK_COUNTERS-1:0] saturate;
  logic [KK_CHK_CODEWORDS-1:0] outside_root;
  logic                        standard_t;
  logic                        fec8_t;
  logic                        standard_uncorrectable;
  logic                        fec8_uncorrectable;

  // unlocked on the loopback source and hunting since, without leaving activity
  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      lost_q <= 1'b0;
    end else if (!active_i || lock_i) begin
      lost_q <= 1'b0;
    end else if (unlock_i) begin
      lost_q <= 1'b1;
    end
  end

  // decoder outcomes by code
  always_comb begin
    standard_t = 1'b0;
    fec8_t = 1'b0;
    for (int k = 0; k < KK_CHK_CODEWORDS; k++) begin
      standard_t |= result_i.code == KK_CODE_STANDARD &&
          result_i.corrected[k] == 3'(KK_CHK_T_STANDARD);
      fec8_t |= result_i.code == KK_CODE_FEC8 && result_i.corrected[k] == 3'(KK_CHK_T_FEC8);
    end
  end

  assign standard_uncorrectable = result_i.code == KK_CODE_STANDARD && |result_i.uncorrectable;
  assign fec8_uncorrectable = result_i.code == KK_CODE_FEC8 && |result_i.uncorrectable;

  // the locator at the position ahead of the shortened codeword, the first one searched
  always_comb begin
    for (int k = 0; k < KK_CHK_CODEWORDS; k++) begin
      logic [7:0] value;
      value = '0;
      for (int i = 0; i <= KK_CHK_T_FEC8; i++) begin
        value ^= locator_i[k][i];
      end
      outside_root[k] = search_first_i[k] && value == 8'h00 && locator_i[k] != '0;
    end
  end

  // an addition that passes 0xFFFF
  always_comb begin
    for (int j = 0; j < KK_CHK_COUNTERS; j++) begin
      saturate[j] = add_valid_i[j] && !clear_i[j] &&
          {1'b0, count_i[j]} + (KK_CNT_W + 1)'(add_i[j]) > (KK_CNT_W + 1)'({KK_CNT_W{1'b1}});
    end
  end

  c_check_std_at_t :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) result_i.valid && standard_t);

  c_check_std_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      result_i.valid && standard_uncorrectable);

  c_check_fec8_at_t :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) result_i.valid && fec8_t);

  c_check_fec8_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) result_i.valid && fec8_uncorrectable);

  // a root at the position ahead of the shortened codeword, which the search must not count
  c_check_outside_root :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) |outside_root);

  // loopback locks by phase
  c_check_lock_phase0 :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      loopback_i && lock_i && phase_i == 4'd0);

  c_check_lock_phase1 :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      loopback_i && lock_i && phase_i == 4'd1);

  c_check_lock_phase2 :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      loopback_i && lock_i && phase_i == 4'd2);

  c_check_lock_phase3 :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      loopback_i && lock_i && phase_i == 4'd3);

  c_check_lock_phase4 :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      loopback_i && lock_i && phase_i == 4'd4);

  c_check_lock_phase5 :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      loopback_i && lock_i && phase_i == 4'd5);

  c_check_lock_phase6 :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      loopback_i && lock_i && phase_i == 4'd6);

  c_check_lock_phase7 :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      loopback_i && lock_i && phase_i == 4'd7);

  c_check_lock_phase8 :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      loopback_i && lock_i && phase_i == 4'd8);

  c_check_relock :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) loopback_i && lock_i && lost_q);

  c_check_code_first_frame :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) code_first_i);

  c_check_once_first_frame :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) once_first_i);

  c_check_saturate :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) |saturate);

endmodule

bind kk_up_check cover_check #(
    .ADD_W(AddWidth)
) u_cover_check (
    .clk_i(clk_i),
    .rst_vote_ni((rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2])),
    .active_i(active),
    .lock_i(u_find.lock),
    .unlock_i(lock_loss),
    .loopback_i(loopback),
    .phase_i(4'(u_find.phase)),
    .code_first_i(active && loopback && u_find.decide_i && !u_find.last_q.ahead.frame.first &&
                  u_find.decision_d.code != u_find.decision_q.code &&
                  !u_find.decision_d.header_error),
    .once_first_i(word0_internal && arm_hit && !reg_i.inject_every && !locked),
    .result_i(result),
    .search_first_i({
      u_core.g_codeword[1].u_chien.skip_first_i, u_core.g_codeword[0].u_chien.skip_first_i
    }),
    .locator_i({u_core.g_codeword[1].u_chien.lambda_q, u_core.g_codeword[0].u_chien.lambda_q}),
    .add_valid_i(add_valid),
    .clear_i(reg_i.counter_clear),
    .add_i(add),
    .count_i(reg_o.counter)
);

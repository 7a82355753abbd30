module kk_up_rs_dec
  import kk_pkg::*;
  import kk_gf_pkg::*;
(
    input  logic               clk_i,
    input  kk_rst_t            rst_ni,
    input  logic               rst_vote_ni,
    input  logic               clear_i,
    input  logic               word_valid_i,
    input  logic        [ 3:0] word_index_i,
    input  logic        [31:0] word_i,
    input  logic               solve_i,
    input  kk_up_code_e        solve_code_i,
    output kk_chk_dec_t        result_o,
    output logic               mismatch_o
);

  localparam int unsigned Codewords = KK_CHK_CODEWORDS;
  localparam int unsigned Symbols = KK_CHK_SYMBOLS;
  localparam int unsigned Pairs = KK_UP_WORDS;
  // The solvers load 20 cycles after word 0 and step until cycle 28. The search runs in cycles
  // 30 to 38 with three Forney stages behind it, so word m of the frame meets its error values
  // in cycle 33 + m, and the result leaves in cycle 42.
  localparam int unsigned SymbolDelay = KK_CHK_SOLVE_DELAY + 14;
  localparam logic [3:0] StageLast = 4'(Pairs);
  localparam logic [3:0] CollectStart = 4'd3;
  localparam logic [3:0] DecideCount = 4'(Pairs - 1);

  typedef logic [3:0] count_t;

  // control, voted

  typedef struct packed {
    logic        request;
    kk_up_code_e code;
  } solve_t;

  // a stage busy with one frame: count 1 to 9 over its nine cycles, 0 when idle
  typedef struct packed {
    count_t      count;
    kk_up_code_e code;
  } stage_t;

  typedef struct packed {
    logic        valid;
    kk_up_code_e code;
  } out_t;

  solve_t solve_d, solve_q;
  stage_t solver_d, solver_q;
  stage_t search_d, search_q;
  stage_t collect_d, collect_q;
  out_t out_d, out_q;
  logic [4:0] cell_mismatch;
  logic syndrome_mismatch;

  logic found;
  logic start;
  logic search_load;
  logic collect_start;
  logic [Codewords-1:0] solver_step;

  function automatic stage_t stage_next(stage_t stage, logic begin_frame, kk_up_code_e code);
    stage_t next;
    next = stage;
    if (begin_frame) begin
      next.count = 4'd1;
      next.code  = code;
    end else if (stage.count != 4'd0 && stage.count != StageLast) begin
      next.count = stage.count + 4'd1;
    end else begin
      next.count = 4'd0;
    end
    return next;
  endfunction

  assign start = solve_q.request && found;
  assign search_load = solver_q.count == StageLast;
  assign collect_start = search_q.count == CollectStart;

  always_comb begin
    solve_d   = '{request: solve_i, code: solve_code_i};
    solver_d  = stage_next(solver_q, start, solve_q.code);
    search_d  = stage_next(search_q, search_load, solver_q.code);
    collect_d = stage_next(collect_q, collect_start, search_q.code);
    out_d     = '{valid: collect_q.count == StageLast, code: collect_q.code};
    if (!out_d.valid) begin
      out_d.code = KK_CODE_STANDARD;
    end
    if (clear_i) begin
      solve_d   = '0;
      solver_d  = '0;
      search_d  = '0;
      collect_d = '0;
      out_d     = '0;
    end
  end

  kk_tmr_reg #(
      .T(solve_t)
  ) u_solve (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (solve_d),
      .q_o       (solve_q),
      .mismatch_o(cell_mismatch[0])
  );

  kk_tmr_reg #(
      .T(stage_t)
  ) u_solver_stage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (solver_d),
      .q_o       (solver_q),
      .mismatch_o(cell_mismatch[1])
  );

  kk_tmr_reg #(
      .T(stage_t)
  ) u_search_stage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (search_d),
      .q_o       (search_q),
      .mismatch_o(cell_mismatch[2])
  );

  kk_tmr_reg #(
      .T(stage_t)
  ) u_collect_stage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (collect_d),
      .q_o       (collect_q),
      .mismatch_o(cell_mismatch[3])
  );

  kk_tmr_reg #(
      .T(out_t)
  ) u_out (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (out_d),
      .q_o       (out_q),
      .mismatch_o(cell_mismatch[4])
  );

  assign mismatch_o = |cell_mismatch || syndrome_mismatch;

  // syndromes

  kk_gf_syndromes_t [Codewords-1:0] syndromes;

  kk_up_rs_syndrome u_syndrome (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rst_vote_ni (rst_vote_ni),
      .clear_i     (clear_i),
      .word_valid_i(word_valid_i),
      .word_index_i(word_index_i),
      .word_i      (word_i),
      .select_i    (solve_q.request),
      .found_o     (found),
      .syndromes_o (syndromes),
      .mismatch_o  (syndrome_mismatch)
  );

  // one solver and one search per codeword

  kk_gf_t [Codewords-1:0][1:0] error;
  logic [Codewords-1:0][4:0] roots;
  logic [Codewords-1:0] length_ok;
  logic [Codewords-1:0][2:0] length;

  for (genvar k = 0; k < Codewords; k++) begin : g_codeword
    kk_gf_locator_t         locator;
    kk_gf_evaluator_t       evaluator;
    logic                   solved_ok;
    logic             [2:0] solved_length;

    assign solver_step[k] = solver_q.count != 4'd0 && solver_q.count <= (solver_q.code ==
        KK_CODE_FEC8 ? 4'(2 * KK_CHK_T_FEC8) : 4'(2 * KK_CHK_T_STANDARD));

    kk_up_ribm u_ribm (
        .clk_i      (clk_i),
        .rst_vote_ni(rst_vote_ni),
        .load_i     (start),
        .load_code_i(solve_q.code),
        .syndromes_i(syndromes[k]),
        .step_i     (solver_step[k]),
        .code_i     (solver_q.code),
        .locator_o  (locator),
        .evaluator_o(evaluator),
        .length_ok_o(solved_ok),
        .length_o   (solved_length)
    );

    kk_up_chien u_chien (
        .clk_i        (clk_i),
        .rst_vote_ni  (rst_vote_ni),
        .load_i       (search_load),
        .load_code_i  (solver_q.code),
        .locator_i    (locator),
        .evaluator_i  (evaluator),
        .length_ok_i  (solved_ok),
        .length_i     (solved_length),
        .step_i       (search_q.count != 4'd0),
        .code_i       (search_q.code),
        .skip_first_i (search_q.count == 4'd1),
        .count_first_i(search_q.count == 4'd2),
        .error_o      (error[k]),
        .roots_o      (roots[k]),
        .length_ok_o  (length_ok[k]),
        .length_o     (length[k])
    );
  end

  // received symbols: a delay line of plain flops, then the collection registers

  logic [SymbolDelay-1:0][31:0] delay_q;
  kk_chk_codeword_t [Codewords-1:0] received_q;
  kk_chk_codeword_t [Codewords-1:0] error_q;
  logic [Codewords-1:0] correctable_q;
  logic [Codewords-1:0][2:0] corrected_q;
  logic [31:0] delayed_word;
  logic [3:0] pair;

  assign delayed_word = delay_q[SymbolDelay-1];
  assign pair = collect_q.count - 4'd1;

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      delay_q <= '0;
    end else begin
      delay_q <= {delay_q[SymbolDelay-2:0], word_i};
    end
  end

  // pair m holds positions 2m - 1 (bits 31:16, A then B) and 2m (bits 15:0)
  logic [Symbols-1:0] symbol_write;

  for (genvar j = 0; j < Symbols; j++) begin : g_symbol
    assign symbol_write[j] = collect_q.count != 4'd0 && pair == 4'((j + 1) / 2);
  end

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      received_q <= '0;
      error_q    <= '0;
    end else begin
      for (int j = 0; j < Symbols; j++) begin
        if (symbol_write[j]) begin
          for (int k = 0; k < Codewords; k++) begin
            received_q[k][j] <= delayed_word[16*(j%2)+8*(1-k)+:8];
            error_q[k][j]    <= error[k][1-j%2];
          end
        end
      end
    end
  end

  // a codeword is corrected when L <= t and the search found L distinct roots
  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      correctable_q <= '0;
      corrected_q   <= '0;
    end else if (collect_q.count == DecideCount) begin
      for (int k = 0; k < Codewords; k++) begin
        correctable_q[k] <= length_ok[k] && roots[k] == 5'(length[k]);
        corrected_q[k]   <= length[k];
      end
    end
  end

  // result, all zero between results

  always_comb begin
    result_o       = '0;
    result_o.valid = out_q.valid;
    if (out_q.valid) begin
      result_o.code = out_q.code;
      for (int k = 0; k < Codewords; k++) begin
        result_o.uncorrectable[k] = !correctable_q[k];
        if (correctable_q[k]) begin
          result_o.corrected[k] = corrected_q[k];
          result_o.codeword[k]  = received_q[k] ^ error_q[k];
        end else begin
          result_o.codeword[k] = received_q[k];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // the voted reset of the cells, a net of its own for the checks
  logic rst_check_n;
  assign rst_check_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  // frames seen at the ports: word 0, solve and clear histories
  localparam int unsigned Latency = KK_CHK_DEC_LATENCY;
  localparam int unsigned SolveAge = KK_CHK_DEC_LATENCY - KK_CHK_SOLVE_DELAY;

  logic [Latency:1] first_history_q;
  logic [SolveAge:1] solve_history_q;
  logic [Latency:1] clear_history_q;
  logic expect_valid;

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      first_history_q <= '0;
      solve_history_q <= '0;
      clear_history_q <= '0;
    end else begin
      first_history_q <= {first_history_q[Latency-1:1], word_valid_i && word_index_i == 4'd0};
      solve_history_q <= {solve_history_q[SolveAge-1:1], solve_i};
      clear_history_q <= {clear_history_q[Latency-1:1], clear_i};
    end
  end

  // a frame whose word 0 was 42 cycles ago and whose solve came 19 cycles after it, with no
  // clear in between, has its result now, and no other cycle has one
  assign expect_valid = first_history_q[Latency] && solve_history_q[SolveAge] &&
      clear_history_q == '0;

  a_latency :
  assert property (@(posedge clk_i) !rst_check_n || result_o.valid == expect_valid);

  // every codeword not flagged has zero syndromes in its code, and the count of corrected
  // symbols is the number changed, at most t
  logic [Codewords-1:0] count_ok;
  logic [2:0] code_t;

  assign code_t = result_o.code == KK_CODE_FEC8 ? 3'(KK_CHK_T_FEC8) : 3'(KK_CHK_T_STANDARD);

  for (genvar k = 0; k < Codewords; k++) begin : g_check
    assign count_ok[k] = result_o.uncorrectable[k] ? result_o.corrected[k] == 3'd0 :
        result_o.corrected[k] == changed(
        received_q[k], result_o.codeword[k]
    ) && result_o.corrected[k] <= code_t;

    a_codeword :
    assert property (@(posedge clk_i) !rst_check_n || !result_o.valid ||
                     result_o.uncorrectable[k] || kk_gf_is_codeword(
        result_o.codeword[k], result_o.code
    ));

    a_corrected :
    assert property (@(posedge clk_i) !rst_check_n || !result_o.valid || count_ok[k]);
  end

  function automatic logic [2:0] changed(kk_chk_codeword_t a, kk_chk_codeword_t b);
    logic [4:0] count;
    count = '0;
    for (int j = 0; j < Symbols; j++) begin
      count = count + 5'(a[j] != b[j]);
    end
    return count > 5'd7 ? 3'd7 : count[2:0];
  endfunction
`endif

endmodule

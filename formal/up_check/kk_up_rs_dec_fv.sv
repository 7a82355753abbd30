module kk_up_rs_dec_fv
  import kk_pkg::*;
  import kk_rs_check_pkg::*;
#(
    // code of the frame: 0 standard, 1 FEC8
    parameter int unsigned CODE = 0,
    // received word: 0 zero codeword plus ERRORS free symbols per codeword, 1 free bytes
    parameter int unsigned RECEIVED = 0,
    parameter int unsigned ERRORS = 2,
    // codewords with errors or free bytes, bit 0 for A and bit 1 for B; the others are zero
    parameter int unsigned DAMAGED = 3,
    // roots checked, one per task when the received bytes are free
    parameter int unsigned ROOT_LOW = 0,
    parameter int unsigned ROOT_HIGH = 7,
    // a frame in the other code with free bytes nine cycles ahead of the checked one
    parameter bit PREVIOUS = 1'b0
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic             [KK_CHK_CODEWORDS-1:0][ERRORS-1:0][4:0] position_i,
    input logic             [KK_CHK_CODEWORDS-1:0][ERRORS-1:0][7:0] value_i,
    input kk_chk_codeword_t [KK_CHK_CODEWORDS-1:0]                  free_i,
    input logic             [                15:0]                  header_i
);

  localparam int unsigned Symbols = KK_CHK_SYMBOLS;
  localparam int unsigned Codewords = KK_CHK_CODEWORDS;
  localparam int unsigned Words = KK_UP_WORDS;
  localparam int unsigned FirstWord = PREVIOUS ? KK_UP_WORDS : 0;
  localparam int unsigned SolveCycle = FirstWord + KK_CHK_SOLVE_DELAY;
  localparam int unsigned ResultCycle = FirstWord + KK_CHK_DEC_LATENCY;
  localparam kk_up_code_e Code = CODE == 1 ? KK_CODE_FEC8 : KK_CODE_STANDARD;
  localparam kk_up_code_e OtherCode = CODE == 1 ? KK_CODE_STANDARD : KK_CODE_FEC8;
  localparam int unsigned Roots = CODE == 1 ? 2 * KK_CHK_T_FEC8 : 2 * KK_CHK_T_STANDARD;

  logic                                     started = 1'b0;
  logic             [Codewords-1:0][ERRORS-1:0][4:0] position;
  logic             [Codewords-1:0][ERRORS-1:0][7:0] value;
  kk_chk_codeword_t [Codewords-1:0]                  free;
  logic             [                15:0]            header;
  logic             [                  5:0] cycle;
  // symbol j of codeword k in received[k][j], as in the result
  kk_chk_codeword_t [        Codewords-1:0] received;
  logic             [        Codewords-1:0][4:0] weight;
  logic                                     word_valid;
  logic                                     solve_request;
  kk_up_code_e                              solve_code;
  logic                                     result_due;
  logic                                     checked;
  logic             [                  3:0] word_index;
  logic             [                 31:0] word;
  kk_chk_dec_t                              result;
  logic                                     mismatch;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  // reset in step 0 only, so the schedule below is fixed
  always_comb begin
    assume (rst_ni == started);
  end

  // the received frame is taken in reset and held, so every step shares the same variables
  always_ff @(posedge clk_i) begin
    if (!started) begin
      position <= position_i;
      value <= value_i;
      free <= free_i;
      header <= header_i;
    end
  end

  // received codewords, symbol 0 first
  always_comb begin
    received = '0;
    weight = '0;
    for (int unsigned k = 0; k < Codewords; k++) begin
      if (DAMAGED[k] == 1'b0) begin
        received[k] = '0;
      end else if (RECEIVED == 1) begin
        received[k] = free[k];
      end else begin
        for (int unsigned e = 0; e < ERRORS; e++) begin
          assume (position[k][e] < 5'(Symbols));
          for (int unsigned m = 0; m < e; m++) begin
            assume (position[k][e] != position[k][m]);
          end
          received[k][position[k][e]] = value[k][e];
          weight[k] = weight[k] + 5'(value[k][e] != '0);
        end
      end
    end
  end

  // frames of nine words from the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= '0;
    end else if (cycle != '1) begin
      cycle <= cycle + 6'd1;
    end
  end

  always_comb begin
    word_valid = 32'(cycle) < FirstWord + Words;
    word_index = 4'(32'(cycle) % Words);
    word = '0;
    if (32'(cycle) < FirstWord) begin
      word = word_index == 4'd0 ? {header, free[0][0], free[1][0]} :
          {free[0][2*word_index-1], free[1][2*word_index-1], free[0][2*word_index],
           free[1][2*word_index]};
    end else if (word_valid && word_index == 4'd0) begin
      word = {header, received[0][0], received[1][0]};
    end else if (word_valid) begin
      word = {received[0][2*word_index-1], received[1][2*word_index-1], received[0][2*word_index],
              received[1][2*word_index]};
    end
  end

  assign solve_request = 32'(cycle) == SolveCycle ||
      (PREVIOUS && 32'(cycle) == KK_CHK_SOLVE_DELAY);
  assign solve_code = 32'(cycle) == SolveCycle ? Code : OtherCode;
  assign result_due = 32'(cycle) == ResultCycle ||
      (PREVIOUS && 32'(cycle) == KK_CHK_DEC_LATENCY);

  kk_up_rs_dec u_dut (
      .clk_i       (clk_i),
      .rst_ni      ({3{rst_ni}}),
      .rst_vote_ni (rst_ni),
      .clear_i     (1'b0),
      .word_valid_i(word_valid),
      .word_index_i(word_index),
      .word_i      (word),
      .solve_i     (solve_request),
      .solve_code_i(solve_code),
      .result_o    (result),
      .mismatch_o  (mismatch)
  );

  assign checked = started && 32'(cycle) == ResultCycle;

  // value at alpha^root, symbol j the coefficient of x^(16 - j)
  function automatic logic [7:0] syndrome(kk_chk_codeword_t codeword, int unsigned root);
    logic [7:0] value;
    value = '0;
    for (int unsigned j = 0; j < Symbols; j++) begin
      value = value ^ times_power(codeword[j], root * (Symbols - 1 - j));
    end
    return value;
  endfunction

  always_comb begin
    if (started) begin
      a_no_mismatch : assert (!mismatch);
      a_valid : assert (result.valid == result_due);
      if (checked) begin
        a_code : assert (result.code == Code);
      end
    end
  end

  for (genvar k = 0; k < Codewords; k++) begin : g_codeword
    // within t symbols the stronger check below applies, so this one is left to the free bytes
    if (RECEIVED == 1) begin : g_free
      for (genvar i = ROOT_LOW; i <= ROOT_HIGH && i < Roots; i++) begin : g_root
        always_comb begin
          if (checked && !result.uncorrectable[k]) begin
            a_zero_syndrome : assert (syndrome(result.codeword[k], i) == '0);
          end
        end
      end
    end

    // within t symbols of the zero codeword every received word decodes to it
    if (RECEIVED == 0) begin : g_within
      always_comb begin
        if (checked) begin
          a_corrected :
          assert (!result.uncorrectable[k] && result.codeword[k] == '0 &&
              32'(result.corrected[k]) == 32'(weight[k]));
        end
      end
    end

    if (DAMAGED[k] == 1'b1) begin : g_cover
      always_comb begin
        if (RECEIVED == 0) begin
          c_corrected : cover (checked && 32'(result.corrected[k]) == ERRORS);
        end else begin
          c_uncorrectable : cover (checked && result.uncorrectable[k]);
        end
      end
    end
  end

endmodule

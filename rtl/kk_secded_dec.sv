module kk_secded_dec (
    input  kk_pkg::kk_code_t code_i,
    output kk_pkg::kk_word_t data_o,
    output logic             sbe_o,
    output logic             ded_o
);

  localparam int unsigned DATA_W = kk_pkg::KK_WORD_W;
  localparam int unsigned CHECK_W = kk_pkg::KK_CHECK_W;

  kk_pkg::kk_word_t               data;
  logic             [CHECK_W-1:0] check;
  logic             [CHECK_W-1:0] syndrome;
  logic             [ DATA_W-1:0] flip;
  logic                           check_error;

  assign data = code_i[DATA_W-1:0];
  assign check = code_i[DATA_W+:CHECK_W];
  assign syndrome = check ^ kk_secded_pkg::kk_secded_check(data);

  // single-bit location
  always_comb begin
    for (int unsigned i = 0; i < DATA_W; i++) begin
      flip[i] = syndrome == kk_secded_pkg::KK_SECDED_COLUMN[i];
    end
  end

  assign check_error = $onehot(syndrome);

  assign data_o = data ^ flip;
  assign sbe_o = (|flip) || check_error;
  assign ded_o = (syndrome != '0) && !sbe_o;

endmodule

// Stands in for kk_secded_dec in the ingest proofs, because the SystemVerilog front end of
// Yosys lacks $onehot.
// No word is upset in these proofs, and the harness asserts a zero syndrome on every decoded
// word, which is where this stand-in and the decoder agree.
module kk_secded_dec (
    input  kk_pkg::kk_code_t code_i,
    output kk_pkg::kk_word_t data_o,
    output logic             sbe_o,
    output logic             ded_o
);

  localparam int unsigned DataW = kk_pkg::KK_WORD_W;
  localparam int unsigned CheckW = kk_pkg::KK_CHECK_W;

  logic [CheckW-1:0] syndrome;

  assign syndrome = code_i[DataW+:CheckW] ^ kk_secded_pkg::kk_secded_check(code_i[DataW-1:0]);

  assign data_o = code_i[DataW-1:0];
  assign sbe_o = 1'b0;
  assign ded_o = syndrome != '0;

endmodule

module kk_secded_enc (
    input  kk_pkg::kk_word_t data_i,
    output kk_pkg::kk_code_t code_o
);

  assign code_o = {kk_secded_pkg::kk_secded_check(data_i), data_i};

endmodule

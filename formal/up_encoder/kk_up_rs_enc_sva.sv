module kk_up_rs_enc_sva
  import kk_rs_check_pkg::*;
(
    input logic                       clk_i,
    input kk_pkg::kk_rst_t            rst_ni,
    input logic                       valid_i,
    input logic                       first_i,
    input logic                       pair_i,
    input kk_pkg::kk_up_code_e        code_i,
    input logic                [15:0] data_i,
    input parity_t                    parity_o
);

  logic      rst_vote_n;
  logic      fec8;
  logic      codeword_fec8;
  syndrome_t data_syndrome;
  syndrome_t data_next;
  syndrome_t codeword_syndrome;
  logic      codeword_zero;

  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);
  assign fec8 = code_i == kk_pkg::KK_CODE_FEC8;

  // data part of the codeword syndrome, restarted by the first byte
  for (genvar j = 0; j < ROOTS; j++) begin : g_data
    logic [7:0] parity_syndrome;

    assign data_next[j] = syndrome_update(data_syndrome[j], first_i, pair_i, fec8, data_i, j);
    assign parity_syndrome = codeword_fec8 ? parity_value(
        parity_o, j, PARITY_BYTES
    ) : parity_value(
        parity_o, j, STANDARD_BYTES
    );
    assign codeword_syndrome[j] = data_syndrome[j] ^ parity_syndrome;
  end

  always_ff @(posedge clk_i or negedge rst_vote_n) begin
    if (!rst_vote_n) begin
      data_syndrome <= '0;
      codeword_fec8 <= 1'b0;
    end else if (valid_i) begin
      data_syndrome <= data_next;
      codeword_fec8 <= fec8;
    end
  end

  // roots alpha^0 to alpha^7 in FEC8, and alpha^0 to alpha^3 with the high bytes clear otherwise
  assign codeword_zero = codeword_fec8 ? codeword_syndrome == '0 :
      codeword_syndrome[STANDARD_BYTES-1:0] == '0 &&
      parity_o[PARITY_BYTES-1:STANDARD_BYTES] == '0;

  a_zero_syndrome :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) valid_i |=> codeword_zero);

endmodule

bind kk_up_rs_enc kk_up_rs_enc_sva u_rs_sva (.*);

module kk_up_rs_enc_sva
  import kk_rs_check_pkg::*;
(
    input logic                   clk_i,
    input kk_pkg::kk_rst_t        rst_ni,
    input logic                   valid_i,
    input logic                   first_i,
    input logic                   pair_i,
    input logic            [15:0] data_i,
    input logic            [31:0] parity_o
);

  logic      rst_vote_n;
  syndrome_t data_syndrome;
  syndrome_t data_next;
  syndrome_t codeword_syndrome;

  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  // data part of the codeword syndrome, restarted by the first byte
  for (genvar j = 0; j < ROOTS; j++) begin : g_data
    logic [7:0] start;
    logic [7:0] after_first;

    assign start = first_i ? '0 : data_syndrome[j];
    assign after_first = data_step(start, data_i[15:8], j);
    assign data_next[j] = pair_i ? data_step(after_first, data_i[7:0], j) : after_first;
    assign codeword_syndrome[j] = data_syndrome[j] ^ parity_value(parity_o, j);
  end

  always_ff @(posedge clk_i or negedge rst_vote_n) begin
    if (!rst_vote_n) begin
      data_syndrome <= '0;
    end else if (valid_i) begin
      data_syndrome <= data_next;
    end
  end

  a_zero_syndrome :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) valid_i |=> codeword_syndrome == '0);

endmodule

bind kk_up_rs_enc kk_up_rs_enc_sva u_rs_sva (.*);

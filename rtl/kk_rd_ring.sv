module kk_rd_ring
  import kk_pkg::*;
#(
    parameter int unsigned READS = 3
) (
    input  logic                       clk_i,
    input  logic                       rst_vote_ni,
    input  logic                       write_i,
    input  kk_ring_index_t             write_index_i,
    input  kk_word_t                   write_data_i,
    input  kk_ring_index_t [READS-1:0] read_index_i,
    output kk_word_t       [READS-1:0] read_data_o,
    output logic           [READS-1:0] read_error_o,
    output logic           [READS-1:0] read_double_o
);

  kk_code_t word_q[KK_RING_WORDS];
  kk_code_t write_code;

  kk_secded_enc u_enc (
      .data_i(write_data_i),
      .code_o(write_code)
  );

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      for (int w = 0; w < KK_RING_WORDS; w++) begin
        word_q[w] <= '0;
      end
    end else if (write_i) begin
      word_q[write_index_i] <= write_code;
    end
  end

  // read ports
  for (genvar r = 0; r < READS; r++) begin : g_read
    kk_code_t                  code;
    logic     [KK_CHECK_W-1:0] syndrome;
    /* verilator lint_off UNUSEDSIGNAL */
    logic                      sbe;
    /* verilator lint_on UNUSEDSIGNAL */

    assign code = word_q[read_index_i[r]];

    kk_secded_dec u_dec (
        .code_i(code),
        .data_o(read_data_o[r]),
        .sbe_o (sbe),
        .ded_o (read_double_o[r])
    );

    // any error, taken from the syndrome because the decoder's flags settle after its data
    assign syndrome = code[KK_WORD_W+:KK_CHECK_W] ^ kk_secded_pkg::kk_secded_check(
        code[KK_WORD_W-1:0]
    );
    assign read_error_o[r] = syndrome != '0;
  end

`ifndef SYNTHESIS
  a_write_known :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni) write_i |-> !$isunknown(
      write_index_i
  ) && !$isunknown(
      write_data_i
  ));
`endif

endmodule

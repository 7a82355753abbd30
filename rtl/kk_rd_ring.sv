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
    output kk_word_t       [READS-1:0] read_data_o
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

  // upsets in the ring are corrected on the way out, and the error flags are not counted
  for (genvar r = 0; r < READS; r++) begin : g_read
    logic [1:0] unused_flags;

    kk_secded_dec u_dec (
        .code_i(word_q[read_index_i[r]]),
        .data_o(read_data_o[r]),
        .sbe_o (unused_flags[0]),
        .ded_o (unused_flags[1])
    );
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

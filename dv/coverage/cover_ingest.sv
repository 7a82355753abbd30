module cover_ingest (
    input logic clk_i,
    input logic rst_vote_ni,
    input logic drop_i
);

  // a packet that does not fit in the full region is dropped
  c_buffer_full :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) drop_i);

endmodule

bind kk_ch_ingest cover_ingest u_cover_ingest (
    .clk_i      (clk_i),
    .rst_vote_ni(rst_vote_ni),
    .drop_i     (drop_o)
);

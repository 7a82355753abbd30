module cover_prio_queue #(
    parameter int unsigned Depth = 1,
    parameter int unsigned CountWidth = 1
) (
    input logic                  clk_i,
    input logic                  rst_vote_ni,
    input logic [CountWidth-1:0] count_i
);

  c_prio_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) count_i == CountWidth'(Depth));

endmodule

bind kk_prio_queue cover_prio_queue #(
    .Depth     (Depth),
    .CountWidth(CountWidth)
) u_cover_prio_queue (
    .clk_i      (clk_i),
    .rst_vote_ni(rst_vote_ni),
    .count_i    (count_o)
);

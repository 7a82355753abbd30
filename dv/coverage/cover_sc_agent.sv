module cover_sc_agent (
    input logic clk_i,
    input logic rst_vote_ni,
    input logic in_request_i,
    input logic bad_frame_i,
    input logic duplicate_i,
    input logic replay_i
);

  // a slip breaks the downlink in the middle of a request
  c_slip_in_request :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) in_request_i && bad_frame_i);

  c_duplicate :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) duplicate_i);

  c_replay :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) replay_i);

endmodule

bind kk_sc_agent cover_sc_agent u_cover_sc_agent (
    .clk_i       (clk_i),
    .rst_vote_ni (rst_vote_ni),
    .in_request_i(state_q == ADDRESS || state_q == DATA || state_q == CHECK),
    .bad_frame_i (bad_frame),
    .duplicate_i (duplicate_o),
    .replay_i    (replay)
);

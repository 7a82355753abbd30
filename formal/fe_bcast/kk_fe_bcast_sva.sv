module kk_fe_bcast_sva (
    input logic clk_i,
    input logic rst_vote_ni,
    input logic state_illegal_i,
    input logic hold_i
);

  int unsigned hold_cycles;

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      hold_cycles <= 0;
    end else begin
      hold_cycles <= hold_i ? hold_cycles + 1 : 0;
    end
  end

  a_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni) !state_illegal_i);

  // one launch write can land in the held bit, because accesses are at least four frames apart
  a_hold_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni)
      hold_i |-> hold_cycles < 2 * kk_pkg::KK_FRAME_CYCLES);

endmodule

// the synthesized netlist keeps none of these nets
`ifndef KK_GATES
bind kk_fe_bcast kk_fe_bcast_sva u_fe_bcast_sva (
    .clk_i          (clk_i),
    .rst_vote_ni    (rst_vote_n),
    .state_illegal_i(state_illegal),
    .hold_i         (flags_q.hold)
);
`endif

module cover_sched
  import kk_pkg::*;
#(
    parameter int unsigned N = 1
) (
    input logic                  clk_i,
    input logic                  rst_vote_ni,
    input logic                  frame_en_i,
    input kk_ch_reg2hw_t [N-1:0] ch_reg_i,
    input logic                  in_transfer_i,
    input kk_ch_t                active_i,
    input logic                  prio_held_i,
    input logic                  prio_done_i,
    input logic                  core_now_i,
    input logic          [N-1:0] reset_now_i,
    input logic                  grant_valid_i
);

  logic [N-1:0][15:0] shadow_q;
  logic [N-1:0]       shadow_changed;

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      shadow_q <= '0;
    end else begin
      for (int c = 0; c < N; c++) begin
        shadow_q[c] <= {ch_reg_i[c].burst_shadow, ch_reg_i[c].count_shadow};
      end
    end
  end

  always_comb begin
    for (int c = 0; c < N; c++) begin
      shadow_changed[c] = shadow_q[c] != {ch_reg_i[c].burst_shadow, ch_reg_i[c].count_shadow};
    end
  end

  // the active channel's shadow configuration changes in mid-transfer
  c_shadow_in_transfer :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      in_transfer_i && shadow_changed[active_i]);

  // a priority reset held back by staging ends alone, and the same enable grants a burst
  c_prio_reset_then_grant :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      frame_en_i && prio_held_i && prio_done_i && !core_now_i && reset_now_i == '0
      ##3 grant_valid_i);

endmodule

bind kk_rd_sched cover_sched #(
    .N(N)
) u_cover_sched (
    .clk_i        (clk_i),
    .rst_vote_ni  ((rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2])),
    .frame_en_i   (frame_en_i),
    .ch_reg_i     (ch_reg_i),
    .in_transfer_i(active_valid_o),
    .active_i     (active_channel_o),
    .prio_held_i  (prio_reset_pending_o),
    .prio_done_i  (prio_done),
    .core_now_i   (core_now),
    .reset_now_i  (reset_now),
    .grant_valid_i(grant_valid_o)
);

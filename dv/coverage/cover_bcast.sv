module cover_bcast
  import kk_pkg::*;
#(
    parameter int unsigned OrbitLength = 3564
) (
    input logic                                     clk_i,
    input logic                                     rst_vote_ni,
    input logic             [                  1:0] state_i,
    input logic                                     launch_i,
    input logic                                     abandon_i,
    input logic                                     send_end_i,
    input logic                                     sent_i,
    input logic             [KK_BCAST_REPEAT_W-1:0] send_count_i,
    input logic                                     core_clear_i,
    input kk_bcast_reg2hw_t                         reg2hw_i,
    input kk_bcnt_t                                 bcnt_i,
    input kk_reg_rsp_t                              reg_rsp_i
);

  localparam logic [1:0] StateWait = 2'd1;
  localparam logic [1:0] StateSend = 2'd2;
  localparam kk_bcnt_t OrbitLast = KK_BCNT_W'(OrbitLength - 1);

  logic bunch_wait_last;

  initial begin
    bunch_wait_last = 1'b0;
  end

  // a start of mode 1 still waiting as the bunch count wraps
  always @(posedge clk_i) begin
    bunch_wait_last <= state_i == StateWait && reg2hw_i.mode == KK_BCAST_BUNCH &&
        bcnt_i == OrbitLast;
  end

  // starts
  c_bcast_start_now :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      launch_i && reg2hw_i.mode == KK_BCAST_NOW);

  c_bcast_start_bunch :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      launch_i && reg2hw_i.mode == KK_BCAST_BUNCH);

  c_bcast_wait_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      bunch_wait_last && state_i == StateWait && bcnt_i == '0);

  // message shape
  c_bcast_length_one :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) launch_i && reg2hw_i.length == 6'd1);

  c_bcast_length_max :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      launch_i && reg2hw_i.length == 6'(KK_BCAST_BYTES));

  c_bcast_launch_0 :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) launch_i && reg2hw_i.launch == '0);

  c_bcast_launch_8 :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      launch_i && reg2hw_i.launch == 4'(KK_BCAST_LAUNCH_MAX));

  c_bcast_repeat :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) sent_i && send_count_i != '0);

  // aborts and core resets
  c_bcast_abort_sending :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      abandon_i && reg2hw_i.abort_request && state_i == StateSend);

  c_bcast_abort_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      abandon_i && reg2hw_i.abort_request && state_i == StateWait);

  c_bcast_reset_sending :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      abandon_i && core_clear_i && state_i == StateSend);

  c_bcast_reset_at_end :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) send_end_i && core_clear_i);

  // refused writes
  c_bcast_refused_busy :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      reg_rsp_i.valid && reg_rsp_i.status == KK_REG_BUSY);

  c_bcast_refused_range :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      reg_rsp_i.valid && reg_rsp_i.status == KK_REG_RANGE);

endmodule

bind kk_fel_top cover_bcast #(
    .OrbitLength(CFG.orbit_length)
) u_cover_bcast (
    .clk_i       (clk_i),
    .rst_vote_ni (rst_vote_n),
    .state_i     (u_bcast.state_q),
    .launch_i    (u_bcast.launching && u_bcast.advance && !u_bcast.abandon),
    .abandon_i   (u_bcast.abandon),
    .send_end_i  (u_bcast.state_q == 2'd2 && u_bcast.advance && u_bcast.in_gap),
    .sent_i      (u_bcast.flags_q.sent),
    .send_count_i(u_bcast.engine_q.send_count),
    .core_clear_i(core_clear),
    .reg2hw_i    (bcast_reg2hw),
    .bcnt_i      (bcnt_o),
    .reg_rsp_i   (reg_rsp)
);

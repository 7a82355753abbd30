module kk_up_chk_counters
  import kk_pkg::*;
#(
    parameter int unsigned ADD_W = 8
) (
    input  logic                                        clk_i,
    input  kk_rst_t                                     rst_ni,
    input  logic    [KK_CHK_COUNTERS-1:0]               clear_i,
    input  logic    [KK_CHK_COUNTERS-1:0]               add_valid_i,
    input  logic    [KK_CHK_COUNTERS-1:0][   ADD_W-1:0] add_i,
    output logic    [KK_CHK_COUNTERS-1:0][KK_CNT_W-1:0] count_o,
    output logic                                        mismatch_o
);

  localparam int unsigned Counters = KK_CHK_COUNTERS;
  localparam int unsigned Width = KK_CNT_W;

  typedef logic [Width-1:0] count_t;
  typedef logic [Width:0] sum_t;

  logic [Counters-1:0] counter_mismatch;

  for (genvar j = 0; j < Counters; j++) begin : g_counter
    sum_t   sum;
    count_t count_d;

    // a carry out saturates, and a clear wins over the addition
    // the sum is formed whether or not it is taken, so the late valid and clear only select
    assign sum = sum_t'(count_o[j]) + sum_t'(add_i[j]);

    always_comb begin
      count_d = count_o[j];
      if (clear_i[j]) begin
        count_d = '0;
      end else if (add_valid_i[j]) begin
        count_d = sum[Width] ? '1 : sum[Width-1:0];
      end
    end

    kk_tmr_reg #(
        .T(count_t)
    ) u_count (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (count_d),
        .q_o       (count_o[j]),
        .mismatch_o(counter_mismatch[j])
    );

`ifndef SYNTHESIS
    logic rst_vote_n;
    assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

    a_clear :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n) clear_i[j] |=> count_o[j] == '0);

    a_add :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        !clear_i[j] && add_valid_i[j] && !sum[Width] |=>
        count_o[j] == $past(
        count_o[j]
    ) + count_t'($past(
        add_i[j]
    )));

    a_saturate :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        !clear_i[j] && add_valid_i[j] && sum[Width] |=> count_o[j] == '1);

    a_hold :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        !clear_i[j] && !add_valid_i[j] |=> $stable(
        count_o[j]
    ));

    a_never_wraps :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n) !clear_i[j] |=> count_o[j] >= $past(
        count_o[j]
    ));
`endif
  end

  assign mismatch_o = |counter_mismatch;

  if (ADD_W >= Width) begin : g_bad_width
    $error("kk_up_chk_counters: an addition must be narrower than the counter");
  end

endmodule

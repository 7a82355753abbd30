(* keep_hierarchy *)
module kk_tmr_reg #(
    parameter type T = logic,
    parameter T RESET_VALUE = T'(0)
) (
`ifdef KK_TMR_FREE
    input  logic            [2:0] free_sel_i,
    input  T                      free_d_i,
`endif
    input  logic                  clk_i,
    // assertions sample the reset in disable iff, which Verilator counts as synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  kk_pkg::kk_rst_t       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  T                      d_i,
    output T                      q_o,
    output logic                  mismatch_o
);

  localparam int unsigned WIDTH = $bits(T);
  localparam int unsigned COPIES = 3;

  typedef logic [WIDTH-1:0] word_t;

  word_t copy_d[COPIES];
  word_t copy_q[COPIES];
  word_t vote;

  // copy inputs, where only the formal harness sets KK_TMR_FREE to let one copy load a free value
  for (genvar k = 0; k < COPIES; k++) begin : g_copy_d
`ifdef KK_TMR_FREE
    assign copy_d[k] = free_sel_i[k] ? word_t'(free_d_i) : word_t'(d_i);
`else
    assign copy_d[k] = word_t'(d_i);
`endif
  end

  // copies
  kk_tmr_copy #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(word_t'(RESET_VALUE))
  ) u_copy0 (
      .clk_i (clk_i),
      .rst_ni(rst_ni[0]),
      .d_i   (copy_d[0]),
      .q_o   (copy_q[0])
  );

  kk_tmr_copy #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(word_t'(RESET_VALUE))
  ) u_copy1 (
      .clk_i (clk_i),
      .rst_ni(rst_ni[1]),
      .d_i   (copy_d[1]),
      .q_o   (copy_q[1])
  );

  kk_tmr_copy #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(word_t'(RESET_VALUE))
  ) u_copy2 (
      .clk_i (clk_i),
      .rst_ni(rst_ni[2]),
      .d_i   (copy_d[2]),
      .q_o   (copy_q[2])
  );

  // bitwise majority
  assign vote = (copy_q[0] & copy_q[1]) | (copy_q[0] & copy_q[2]) | (copy_q[1] & copy_q[2]);
  assign q_o = T'(vote);
  assign mismatch_o = (copy_q[0] != copy_q[1]) || (copy_q[1] != copy_q[2]);

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  // one corrupted copy never reaches the vote
  a_masked :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) rst_vote_n |=> q_o == $past(d_i));

  // a disagreeing copy reloads from the vote within two edges, because a testbench force spans one
  for (genvar k = 0; k < COPIES; k++) begin : g_repair
    a_repaired :
    assert property (@(posedge clk_i) disable iff (!rst_ni[k])
        copy_q[k] != vote |-> ##[1:2] copy_q[k] == vote);
  end
`endif

endmodule

module kk_reset_tmr (
    input  logic            clk_i,
    // assertions sample the reset in disable iff, which Verilator counts as synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output kk_pkg::kk_rst_t rst_no,
    output logic            rst_vote_no
);

  kk_reset_sync u_sync0 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no[0])
  );

  kk_reset_sync u_sync1 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no[1])
  );

  kk_reset_sync u_sync2 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no[2])
  );

  // all three product terms stay, so one net changing alone cannot glitch the vote
  assign rst_vote_no = (rst_no[0] & rst_no[1]) | (rst_no[0] & rst_no[2]) | (rst_no[1] & rst_no[2]);

endmodule

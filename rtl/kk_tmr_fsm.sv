module kk_tmr_fsm #(
    parameter type T = logic [1:0],
    parameter T RESET_STATE = T'(0),
    parameter int unsigned NUM_STATES = 4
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
    output logic                  mismatch_o,
    output logic                  illegal_o
);

  localparam int unsigned WIDTH = $bits(T);

  // one bit wider than the state, so that NUM_STATES = 2**WIDTH fits
  typedef logic [WIDTH:0] code_t;

  localparam code_t STATE_LIMIT = code_t'(NUM_STATES);

  if (NUM_STATES < 1 || NUM_STATES > 2 ** WIDTH) begin : g_bad_states
    $error("kk_tmr_fsm: NUM_STATES %0d does not fit %0d state bits", NUM_STATES, WIDTH);
  end

  if (code_t'(RESET_STATE) >= STATE_LIMIT) begin : g_bad_reset
    $error("kk_tmr_fsm: RESET_STATE is not a legal state");
  end

  T state_d;

  // an illegal voted state needs two upsets, so it restarts the machine
  assign illegal_o = code_t'(q_o) >= STATE_LIMIT;
  assign state_d   = illegal_o ? RESET_STATE : d_i;

  kk_tmr_reg #(
      .T          (T),
      .RESET_VALUE(RESET_STATE)
  ) u_reg (
`ifdef KK_TMR_FREE
      .free_sel_i(free_sel_i),
      .free_d_i  (free_d_i),
`endif
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (state_d),
      .q_o       (q_o),
      .mismatch_o(mismatch_o)
  );

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  a_recover :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      rst_vote_n && illegal_o |=> q_o == RESET_STATE);

  // a reset held low from time zero gives the copies no falling edge, so they first clear on
  // the first clock edge, which is therefore not checked
  bit past_first_edge;

  initial begin
    past_first_edge = 1'b0;
  end

  always @(posedge clk_i) begin
    past_first_edge <= 1'b1;
  end

  a_reset_legal :
  assert property (@(posedge clk_i) past_first_edge && !rst_vote_n |-> !illegal_o);
`endif

endmodule

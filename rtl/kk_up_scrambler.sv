module kk_up_scrambler
  import kk_pkg::*;
(
    input  logic                       clk_i,
    input  kk_rst_t                    rst_ni,
    input  logic                       valid_i,
    input  logic                       half_i,
    input  logic    [KK_UP_WORD_W-1:0] data_i,
    output logic    [KK_UP_WORD_W-1:0] data_o,
    output logic                       mismatch_o
);

  localparam int unsigned Width = KK_UP_WORD_W;
  localparam int unsigned HalfWidth = Width / 2;
  localparam int unsigned Depth = KK_UP_SCRAMBLER_W;
  localparam int unsigned Tap = KK_UP_SCRAMBLER_TAP;

  typedef logic [Depth-1:0] history_t;

  history_t history_d;
  history_t history_q;

  // bit 0 of the history is the latest scrambled bit, and both taps reach past the word, so
  // every output bit is one three-input xor
  always_comb begin
    for (int unsigned j = 0; j < Width; j++) begin
      data_o[Width-1-j] = data_i[Width-1-j] ^ history_q[Tap-1-j] ^ history_q[Depth-1-j];
    end
  end

  always_comb begin
    history_d = history_q;
    if (valid_i) begin
      if (half_i) begin
        history_d = {history_q[Depth-HalfWidth-1:0], data_o[Width-1-:HalfWidth]};
      end else begin
        history_d = {history_q[Depth-Width-1:0], data_o};
      end
    end
  end

  kk_tmr_reg #(
      .T          (history_t),
      .RESET_VALUE('1)
  ) u_history (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (history_d),
      .q_o       (history_q),
      .mismatch_o(mismatch_o)
  );

  if (Tap <= Width) begin : g_bad_tap
    $error("kk_up_scrambler: a tap inside the word needs a chained xor");
  end

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  a_half_valid :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) half_i |-> valid_i);
`endif

endmodule

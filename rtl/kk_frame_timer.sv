module kk_frame_timer
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT
) (
    input  logic    clk_i,
    input  kk_rst_t rst_ni,
    output logic    frame_en_o,
    output logic    mismatch_o
);

  localparam int unsigned PhaseWidth = $clog2(KK_FRAME_CYCLES);
  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(KK_FRAME_CYCLES - 1);

  logic [PhaseWidth-1:0] phase;

  // phase 0 is the enable, so cycle 0 after reset carries the first one
  kk_tmr_counter #(
      .WIDTH      (PhaseWidth),
      .MAX_VALUE  (LastPhase),
      .SATURATE   (1'b0),
      .RESET_VALUE('0)
  ) u_phase (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .load_i      (1'b0),
      .load_value_i('0),
      .inc_i       (1'b1),
      .q_o         (phase),
      .mismatch_o  (mismatch_o)
  );

  assign frame_en_o = phase == '0;

  // the configuration does not change the frame length
  kk_cfg_t unused_cfg;
  assign unused_cfg = CFG;

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  a_phase_range :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) phase <= LastPhase);

  // the first enable after reset is left out, because the reset state holds in cycle 0
  a_period :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) frame_en_o && $past(
      rst_vote_n
  ) |=> !frame_en_o [* (KK_FRAME_CYCLES - 1)] ##1 frame_en_o);
`endif

endmodule

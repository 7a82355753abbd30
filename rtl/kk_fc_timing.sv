module kk_fc_timing
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT
) (
    input  logic                             clk_i,
    input  kk_rst_t                          rst_ni,
    input  kk_dl_fields_t                    fields_i,
    output kk_fc_t                           fc_o,
    output logic          [            11:0] bcnt_o,
    output logic          [             3:0] bcnt_step_o,
    output logic          [KK_DL_USER_W-1:0] dl_user_o,
    output logic                             dl_user_valid_o,
    output logic                             dl_locked_o,
    output logic                             mismatch_o
);

  localparam int unsigned BcntWidth = 12;
  localparam int unsigned PhaseWidth = 4;
  localparam int unsigned HoldStages = KK_FC_LATENCY - KK_FIELDS_LATENCY - 1;
  localparam logic [BcntWidth-1:0] OrbitLast = BcntWidth'(CFG.orbit_length - 1);
  localparam logic [PhaseWidth-1:0] PhaseLast = PhaseWidth'(KK_FRAME_CYCLES - 1);

  if (CFG.orbit_length < 2 || CFG.orbit_length > 2 ** BcntWidth) begin : g_bad_orbit
    $error("kk_fc_timing: orbit_length %0d does not fit the bunch counter", CFG.orbit_length);
  end

  typedef struct packed {
    logic                    good;
    logic                    user_valid;
    logic                    locked;
    logic [KK_DL_USER_W-1:0] user;
    kk_fc_t                  fc;
  } frame_t;

  typedef struct packed {
    kk_fc_t                  fc;
    logic [KK_DL_USER_W-1:0] user;
    logic                    user_valid;
    logic                    locked;
  } out_t;

  frame_t                  frame_d;
  frame_t                  frame_q;
  logic   [HoldStages-1:0] delay_d;
  logic   [HoldStages-1:0] delay_q;
  out_t                    out_d;
  out_t                    out_q;
  logic                    issue;
  logic                    bc0_issue;
  logic   [PhaseWidth-1:0] phase_q;
  logic                    frame_mismatch;
  logic                    delay_mismatch;
  logic                    out_mismatch;
  logic                    phase_mismatch;
  logic                    bcnt_mismatch;

  // capture the delivered frame
  always_comb begin
    frame_d = frame_q;
    if (fields_i.valid) begin
      frame_d.good = fields_i.good;
      frame_d.user_valid = fields_i.user_valid;
      frame_d.locked = fields_i.locked;
      frame_d.user = fields_i.user;
      frame_d.fc = fields_i.fc;
    end
  end

  kk_tmr_reg #(
      .T(frame_t)
  ) u_frame (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (frame_d),
      .q_o       (frame_q),
      .mismatch_o(frame_mismatch)
  );

  // fixed delay to the issue cycle
  assign delay_d = {delay_q[HoldStages-2:0], fields_i.valid};
  assign issue   = delay_q[HoldStages-1];

  kk_tmr_reg #(
      .T(logic [HoldStages-1:0])
  ) u_delay (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (delay_d),
      .q_o       (delay_q),
      .mismatch_o(delay_mismatch)
  );

  // output register
  always_comb begin
    out_d = '0;
    out_d.locked = out_q.locked;
    if (issue) begin
      out_d.locked = frame_q.locked;
      if (frame_q.good) begin
        out_d.fc = frame_q.fc;
        out_d.user_valid = frame_q.user_valid;
        out_d.user = frame_q.user_valid ? frame_q.user : '0;
      end
    end
  end

  kk_tmr_reg #(
      .T(out_t)
  ) u_out (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (out_d),
      .q_o       (out_q),
      .mismatch_o(out_mismatch)
  );

  assign fc_o = out_q.fc;
  assign dl_user_o = out_q.user;
  assign dl_user_valid_o = out_q.user_valid;
  assign dl_locked_o = out_q.locked;

  // bunch counter
  // bc0 clears the counter and the phase on the edge that issues it, so bcnt_o is zero in
  // the cycle fc_o carries it and the next step comes nine cycles later
  assign bc0_issue = issue && frame_q.good && frame_q.fc.bc0;

  kk_tmr_counter #(
      .WIDTH    (PhaseWidth),
      .MAX_VALUE(PhaseLast),
      .SATURATE (1'b0)
  ) u_phase (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (bc0_issue),
      .load_i      (1'b0),
      .load_value_i('0),
      .inc_i       (1'b1),
      .q_o         (phase_q),
      .mismatch_o  (phase_mismatch)
  );

  kk_tmr_counter #(
      .WIDTH    (BcntWidth),
      .MAX_VALUE(OrbitLast),
      .SATURATE (1'b0)
  ) u_bcnt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (bc0_issue),
      .load_i      (1'b0),
      .load_value_i('0),
      .inc_i       (phase_q == PhaseLast),
      .q_o         (bcnt_o),
      .mismatch_o  (bcnt_mismatch)
  );

  // cycles until bcnt_o shows its next value, counting on without a BC0
  assign bcnt_step_o = 4'(KK_FRAME_CYCLES) - phase_q;

  assign mismatch_o = frame_mismatch || delay_mismatch || out_mismatch || phase_mismatch ||
      bcnt_mismatch;

  logic unused_fields;
  assign unused_fields = fields_i.uncorrectable ^ fields_i.corrected ^ (^fields_i.sc);

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  // the held frame must outlive its delay
  a_frame_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      fields_i.valid |-> delay_q[HoldStages-2:0] == '0);

  a_fc_only_good :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) fc_o != '0 |-> $past(issue));

  a_user_qualified :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) !dl_user_valid_o |-> dl_user_o == '0);

  a_bcnt_range :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) 32'(bcnt_o) < CFG.orbit_length);

  a_phase_range :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) phase_q <= PhaseLast);

  a_bc0_zero :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) fc_o.bc0 |-> bcnt_o == '0);
`endif

endmodule

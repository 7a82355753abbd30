module kk_up_code
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT
) (
    input  logic           clk_i,
    input  kk_rst_t        rst_ni,
    input  logic           frame_en_i,
    input  kk_up_code_e    requested_i,
    input  kk_up_mode_e    mode_shadow_i,
    output kk_code_state_t state_o,
    output kk_up_mode_e    mode_o,
    output logic           announce_valid_o,
    output kk_up_code_e    announce_code_o,
    output kk_frame_num_t  announce_switch_o,
    output logic           mismatch_o
);

  localparam kk_frame_num_t Lead = kk_frame_num_t'(KK_CODE_LEAD_FRAMES);

  typedef struct packed {
    kk_code_state_t state;
    kk_up_mode_e    mode;
    logic           load;
  } schedule_t;

  // the frame number resets to the number before enable 0, so the count needs no second register
  localparam schedule_t ResetValue = '{
      state: '{
          frame_number: '1,
          code: KK_CODE_STANDARD,
          pending: 1'b0,
          pending_code: KK_CODE_STANDARD,
          switch_frame: '0
      },
      mode: KK_MODE_RECORDS,
      load: 1'b0
  };

  schedule_t     schedule_d;
  schedule_t     schedule_q;
  kk_frame_num_t frame_number;
  logic          record_mode;

  assign frame_number = schedule_q.state.frame_number + kk_frame_num_t'(1);

  // examination at the enable
  always_comb begin
    schedule_d = schedule_q;
    schedule_d.load = 1'b0;
    record_mode = 1'b0;
    if (frame_en_i) begin
      schedule_d.state.frame_number = frame_number;

      // switch
      if (schedule_q.state.pending && schedule_q.state.switch_frame == frame_number) begin
        schedule_d.state.code = schedule_q.state.pending_code;
        schedule_d.state.pending = 1'b0;
        schedule_d.state.pending_code = KK_CODE_STANDARD;
        schedule_d.state.switch_frame = '0;
      end

      // payload mode, held while a change is pending
      if (!schedule_d.state.pending) begin
        schedule_d.mode = mode_shadow_i;
      end
      record_mode = schedule_d.mode == KK_MODE_RECORDS || schedule_d.mode == KK_MODE_RESERVED;

      // new change, never over a pending one
      if (!schedule_d.state.pending && record_mode && requested_i != schedule_d.state.code) begin
        schedule_d.state.pending = 1'b1;
        schedule_d.state.pending_code = requested_i;
        schedule_d.state.switch_frame = frame_number + Lead;
        schedule_d.load = 1'b1;
      end
    end
  end

  kk_tmr_reg #(
      .T          (schedule_t),
      .RESET_VALUE(ResetValue)
  ) u_schedule (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (schedule_d),
      .q_o       (schedule_q),
      .mismatch_o(mismatch_o)
  );

  assign state_o = schedule_q.state;
  assign mode_o = schedule_q.mode;
  assign announce_valid_o = schedule_q.load;
  assign announce_code_o = schedule_q.state.pending_code;
  assign announce_switch_o = schedule_q.state.switch_frame;

  // the code schedule does not depend on the build
  kk_cfg_t unused_cfg;
  assign unused_cfg = CFG;

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  a_load_after_enable :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) announce_valid_o |-> $past(
      frame_en_i
  ) && state_o.pending);

  a_state_at_enable :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) !frame_en_i |=> $stable(state_o));

  a_switch_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      state_o.pending |-> state_o.switch_frame != state_o.frame_number);

  a_mode_held :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      frame_en_i && state_o.pending && state_o.switch_frame != frame_number |=> $stable(
      mode_o
  ));

  a_pending_kept :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      frame_en_i && state_o.pending && state_o.switch_frame != frame_number |=>
      state_o.pending && $stable(
      state_o.pending_code
  ) && $stable(
      state_o.switch_frame
  ));

  a_change_in_record_mode :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      announce_valid_o |-> mode_o == KK_MODE_RECORDS || mode_o == KK_MODE_RESERVED);

  a_idle_fields :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      !state_o.pending |-> state_o.pending_code == KK_CODE_STANDARD && state_o.switch_frame == '0);
`endif

endmodule

module kk_fe_bcast_fv
  import kk_pkg::*;
#(
    parameter int unsigned CHANNELS   = 2,
    // 0 lines and state, 1 length of a send, 2 length of a wait and of a held bit
    parameter int unsigned SCENARIO   = 0,
    // longest message and most repeats that the harness writes
    parameter int unsigned MAX_LENGTH = KK_BCAST_BYTES,
    parameter int unsigned MAX_REPEAT = 2 ** KK_BCAST_REPEAT_W - 1
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   first_frame_i,
    input kk_bcast_reg2hw_t       reg2hw_i,
    input kk_bcnt_t               bcnt_i,
    input logic             [3:0] bcnt_step_i,
    input logic                   core_reset_i
);

  localparam kk_cfg_t CFG = '{
      channels: CHANNELS,
      region_bytes: 1024,
      lock_count: 8,
      unlock_threshold: 8,
      unlock_window: 64,
      orbit_length: 3564,
      max_burst: 128
  };

  localparam int unsigned Frame = KK_FRAME_CYCLES;
  localparam int unsigned Byte = 10;
  localparam int unsigned ScenarioLines = 0;
  localparam int unsigned ScenarioSend = 1;
  localparam int unsigned ScenarioWait = 2;
  localparam int unsigned WaitLimit = KK_BCAST_IDLE_CYCLES + 2 * Frame;

  // state codes of the unit
  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StateWait = 2'd1;
  localparam logic [1:0] StateSend = 2'd2;

  typedef logic [CHANNELS-1:0] lines_t;

  logic                    started = 1'b0;
  logic             [ 3:0] frame_phase;
  logic                    frame_seen;
  logic                    frame_en;
  logic                    core_clear;
  kk_bcast_reg2hw_t        reg2hw_past;
  logic                    written;
  logic             [ 4:0] write_gap;
  kk_bcast_hw2reg_t        hw2reg;
  lines_t                  fe_cfg;
  logic                    mismatch;

  logic             [ 1:0] state;
  lines_t                  mask;
  lines_t                  lines_past;
  lines_t                  mask_past;
  logic                    checked;
  logic                    advance_past;
  logic                    launch_past;
  logic             [15:0] send_cycles;
  logic             [ 7:0] wait_cycles;
  logic             [ 4:0] hold_cycles;
  logic             [15:0] send_limit;
  logic             [15:0] steps;
  logic             [ 3:0] since_launch;
  logic             [ 5:0] message_bytes;
  logic             [ 3:0] to_advance;
  logic             [ 3:0] to_arm;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // frame enables every nine cycles, the first at a free cycle of the first frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_phase <= '0;
      frame_seen  <= 1'b0;
    end else begin
      frame_phase <= frame_en ? 4'd1 : frame_phase == 4'(Frame - 1) ? '0 : frame_phase + 4'd1;
      frame_seen  <= frame_seen || frame_en;
    end
  end

  assign frame_en = rst_ni && (frame_seen ? frame_phase == '0 :
      first_frame_i || frame_phase == 4'(Frame - 1));

  // the core reset ends the unit's work only at a frame enable
  assign core_clear = core_reset_i && frame_en;

  // register file
  // stored registers hold while the unit is busy, and a start comes only while it is idle
  // a request takes four frames of slow control, so two accesses are at least two frames
  // apart, and one launch write can move the end of a cut bit once
  always_ff @(posedge clk_i) begin
    reg2hw_past <= reg2hw_i;
  end

  assign written = reg2hw_i.buffer != reg2hw_past.buffer || reg2hw_i.mask != reg2hw_past.mask ||
      reg2hw_i.length != reg2hw_past.length || reg2hw_i.repeat_count != reg2hw_past.repeat_count ||
      reg2hw_i.mode != reg2hw_past.mode || reg2hw_i.bunch != reg2hw_past.bunch ||
      reg2hw_i.launch != reg2hw_past.launch || reg2hw_i.start || reg2hw_i.abort_request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_gap <= '0;
    end else if (written) begin
      write_gap <= '0;
    end else if (write_gap != '1) begin
      write_gap <= write_gap + 5'd1;
    end
  end

  always_comb begin
    assume (reg2hw_i.length >= KK_BCAST_LENGTH_W'(1));
    assume (reg2hw_i.length <= KK_BCAST_LENGTH_W'(MAX_LENGTH));
    assume (reg2hw_i.repeat_count <= KK_BCAST_REPEAT_W'(MAX_REPEAT));
    assume (reg2hw_i.launch <= kk_launch_t'(KK_BCAST_LAUNCH_MAX));
    assume (reg2hw_i.bunch < kk_bcnt_t'(CFG.orbit_length));
    assume (bcnt_i < kk_bcnt_t'(CFG.orbit_length));
    if (reg2hw_i.start) begin
      assume (state == StateIdle && !reg2hw_i.abort_request);
    end
    if (started && write_gap < 5'(2 * Frame - 1)) begin
      assume (!written);
    end
    if (started && state != StateIdle) begin
      assume (reg2hw_i.buffer == reg2hw_past.buffer && reg2hw_i.mask == reg2hw_past.mask &&
          reg2hw_i.length == reg2hw_past.length &&
          reg2hw_i.repeat_count == reg2hw_past.repeat_count && reg2hw_i.mode == reg2hw_past.mode &&
          reg2hw_i.bunch == reg2hw_past.bunch && reg2hw_i.launch == reg2hw_past.launch);
    end
  end

  kk_fe_bcast #(
      .CFG(CFG)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      ({3{rst_ni}}),
      .frame_en_i  (frame_en),
      .reg2hw_i    (reg2hw_i),
      .hw2reg_o    (hw2reg),
      .bcnt_i      (bcnt_i),
      .bcnt_step_i (bcnt_step_i),
      .core_clear_i(core_clear),
      .fe_cfg_o    (fe_cfg),
      .mismatch_o  (mismatch)
  );

  // history for the properties
  assign state = u_dut.state_q;
  assign mask  = reg2hw_i.mask[CHANNELS-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked <= 1'b0;
      lines_past <= '1;
      mask_past <= '0;
      advance_past <= 1'b0;
      launch_past <= 1'b0;
      send_cycles <= '0;
      wait_cycles <= '0;
      hold_cycles <= '0;
    end else begin
      checked <= 1'b1;
      lines_past <= fe_cfg;
      mask_past <= mask;
      advance_past <= u_dut.advance;
      launch_past <= u_dut.launching && u_dut.advance && !u_dut.abandon;
      send_cycles <= state == StateSend ? send_cycles + 16'd1 : '0;
      wait_cycles <= state == StateWait ? wait_cycles + 8'd1 : '0;
      hold_cycles <= u_dut.flags_q.hold ? hold_cycles + 5'd1 : '0;
    end
  end

  // a send lasts 90 (M (R + 1) + R) cycles, M = n + 2 bytes
  assign message_bytes = reg2hw_i.length + 6'd2;
  assign send_limit = 16'(KK_BCAST_IDLE_CYCLES) * (16'(message_bytes) *
      (16'(reg2hw_i.repeat_count) + 16'd1) + 16'(reg2hw_i.repeat_count));

  // bits sent since the launch, and cycles since the last of them
  assign steps = 16'(Byte) * ((16'(message_bytes) + 16'd1) * 16'(u_dut.engine_q.send_count) +
      16'(u_dut.engine_q.byte_index)) + 16'(u_dut.engine_q.bit_count);
  assign since_launch = u_dut.phase_q >= reg2hw_i.launch ? u_dut.phase_q - reg2hw_i.launch :
      u_dut.phase_q + 4'(Frame) - reg2hw_i.launch;

  if (SCENARIO == ScenarioLines) begin : g_lines
    always_comb begin
      if (rst_ni && checked) begin
        if (!advance_past) begin
          assert (fe_cfg == lines_past);
        end
        if (state == StateSend) begin
          assert ((fe_cfg | mask) == '1);
        end
        if (state != StateSend && !u_dut.flags_q.hold) begin
          assert (fe_cfg == '1);
        end
        if (launch_past) begin
          assert (fe_cfg == ~mask_past);
        end

        // state
        assert (!u_dut.state_illegal);
        if (u_dut.flags_q.sent) begin
          assert (u_dut.advance);
        end
      end
    end
  end

  if (SCENARIO == ScenarioSend) begin : g_send
    always_comb begin
      if (rst_ni && checked) begin
        if (state == StateSend) begin
          assert (send_cycles < send_limit);
          assert (u_dut.engine_q.bit_count <= 4'd9);
          assert (u_dut.engine_q.byte_index <= u_dut.last_index);
          assert (u_dut.engine_q.send_count <= reg2hw_i.repeat_count);
        end

        // position of the engine, which closes the induction
        if (state == StateSend) begin
          assert (frame_seen);
          assert (steps != '0);
          assert (send_cycles == 16'(Frame) * (steps - 16'd1) + 16'(since_launch));
        end
        if (state == StateWait) begin
          assert (send_cycles == '0);
          assert (u_dut.engine_q.bit_count == '0 && u_dut.engine_q.byte_index == '0 &&
              u_dut.engine_q.send_count == '0);
        end
        assert (u_dut.phase_q == frame_phase);
        if (!frame_seen) begin
          assert (u_dut.quiet_q <= 7'(frame_phase) && !u_dut.flags_q.go);
        end
      end
    end
  end

  if (SCENARIO == ScenarioWait) begin : g_wait
    // cycles to the next advance and to the next decision, 0 in their own cycle
    assign to_advance = u_dut.advance_phase >= u_dut.phase_q ?
        u_dut.advance_phase - u_dut.phase_q : u_dut.advance_phase + 4'(Frame) - u_dut.phase_q;
    assign to_arm = u_dut.arm_phase >= u_dut.phase_q ? u_dut.arm_phase - u_dut.phase_q :
        u_dut.arm_phase + 4'(Frame) - u_dut.phase_q;

    always_comb begin
      if (rst_ni && checked) begin
        if (state == StateWait && reg2hw_i.mode == KK_BCAST_NOW) begin
          assert (wait_cycles <= 8'(WaitLimit));
        end
        if (u_dut.flags_q.hold) begin
          assert (hold_cycles < 5'(2 * Frame));
        end

        // a held bit ends at the first advance after its cut or after a launch write
        assert (u_dut.phase_q == frame_phase);
        if (!frame_seen) begin
          assert (u_dut.quiet_q <= 7'(frame_phase) && !u_dut.flags_q.go);
        end
        if (u_dut.flags_q.hold) begin
          assert (5'(to_advance) + hold_cycles <= 5'(Frame - 1) ||
              (written && hold_cycles <= 5'(Frame - 1)) || (write_gap < hold_cycles && write_gap + 5'(to_advance) + 5'd1 <= 5'(Frame - 1) &&
              hold_cycles <= write_gap + 5'(Frame)));
        end
        if (u_dut.flags_q.go) begin
          assert (state == StateWait && u_dut.advance);
        end

        // a wait runs with the idle time, from at most eight cycles before the last cut ended
        if (state == StateWait) begin
          if (u_dut.flags_q.hold) begin
            assert (wait_cycles + 8'(to_advance) <= 8'(Frame - 1));
          end else if (u_dut.quiet_q != u_dut.QuietFull) begin
            assert (wait_cycles <= 8'(u_dut.quiet_q) + 8'(Frame - 1));
          end else if (reg2hw_i.mode == KK_BCAST_NOW && !u_dut.flags_q.go) begin
            assert (wait_cycles + 8'(to_arm) <= 8'(u_dut.QuietFull) + 8'(2 * Frame - 2));
          end else if (reg2hw_i.mode == KK_BCAST_NOW) begin
            assert (wait_cycles <= 8'(u_dut.QuietFull) + 8'(2 * Frame - 1));
          end
        end
      end
    end
  end

  logic unused_fv;
  assign unused_fv = mismatch ^ (^hw2reg) ^ reg2hw_past.start ^ reg2hw_past.abort_request;

endmodule

module kk_clk_mon_hist
  import kk_pkg::*;
(
    input  logic                                                      clk_i,
    input  kk_rst_t                                                   rst_ni,
    input  logic                                                      boundary_i,
    input  logic                                                      edge_i,
    input  kk_edge_cycle_t                                            phase_i,
    input  logic                                                      next_enable_i,
    input  logic           [       KK_CLKMON_EXP_W-1:0]               next_exp_i,
    input  logic                                                      enable_i,
    input  logic           [       KK_CLKMON_EXP_W-1:0]               exp_i,
    input  logic                                                      release_i,
    output logic                                                      held_o,
    output logic           [       KK_CLKMON_EXP_W-1:0]               held_exp_o,
    output logic           [KK_CLKMON_WINDOW_NUM_W-1:0]               held_window_o,
    output logic           [        KK_CLKMON_BINS-1:0][KK_CNT_W-1:0] held_bins_o,
    output logic                                                      lost_o,
    output logic                                                      mismatch_o
);

  localparam int unsigned Bins = KK_CLKMON_BINS;
  localparam int unsigned FrameWidth = 2 ** KK_CLKMON_EXP_W - 1;
  localparam int unsigned NumberWidth = KK_CLKMON_WINDOW_NUM_W;

  typedef logic [FrameWidth-1:0] frame_t;
  typedef logic [FrameWidth:0] length_t;
  typedef logic [Bins-1:0][KK_CNT_W-1:0] bins_t;

  typedef struct packed {
    logic                       valid;
    logic [KK_CLKMON_EXP_W-1:0] exp;
    logic [NumberWidth-1:0]     window;
  } held_t;

  frame_t                   frame_q;
  frame_t                   frame_d;
  frame_t                   last_frame;
  bins_t                    bins_q;
  bins_t                    bins_d;
  bins_t                    bins_next;
  bins_t                    held_bins_q;
  bins_t                    held_bins_d;
  held_t                    held_q;
  held_t                    held_d;
  logic   [NumberWidth-1:0] number_q;
  logic                     at_last;
  logic                     finish;
  logic                     start;
  logic                     keep;
  logic                     frame_mismatch;
  logic                     bins_mismatch;
  logic                     held_mismatch;
  logic                     held_bins_mismatch;
  logic                     number_mismatch;

  // window frames
  // the window is open exactly while its frames run the edge monitor, so the enable is its state
  assign last_frame = frame_t'((length_t'(1) << exp_i) - length_t'(1));
  assign at_last = frame_q == last_frame;
  assign finish = boundary_i && enable_i && at_last;
  assign start = boundary_i && next_enable_i && (!enable_i || next_exp_i != exp_i || at_last);

  always_comb begin
    frame_d = frame_q;
    if (start) begin
      frame_d = '0;
    end else if (boundary_i && enable_i) begin
      frame_d = frame_q + frame_t'(1);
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

  // bins
  for (genvar p = 0; p < Bins; p++) begin : g_bin
    assign bins_next[p] = bins_q[p] + KK_CNT_W'(edge_i && phase_i == kk_edge_cycle_t'(p));
  end

  assign bins_d = start ? '0 : bins_next;

  kk_tmr_reg #(
      .T(bins_t)
  ) u_bins (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (bins_d),
      .q_o       (bins_q),
      .mismatch_o(bins_mismatch)
  );

  // held copy
  assign keep   = finish && (!held_q.valid || release_i);
  assign lost_o = finish && held_q.valid && !release_i;

  always_comb begin
    held_d = held_q;
    held_bins_d = held_bins_q;
    if (keep) begin
      held_d.valid = 1'b1;
      held_d.exp = exp_i;
      held_d.window = number_q;
      held_bins_d = bins_next;
    end else if (release_i) begin
      held_d.valid = 1'b0;
    end
  end

  kk_tmr_reg #(
      .T(held_t)
  ) u_held (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (held_d),
      .q_o       (held_q),
      .mismatch_o(held_mismatch)
  );

  kk_tmr_reg #(
      .T(bins_t)
  ) u_held_bins (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (held_bins_d),
      .q_o       (held_bins_q),
      .mismatch_o(held_bins_mismatch)
  );

  // window numbers, used up by every finished window
  kk_tmr_counter #(
      .WIDTH    (NumberWidth),
      .MAX_VALUE('1),
      .SATURATE (1'b0)
  ) u_number (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .load_i      (1'b0),
      .load_value_i('0),
      .inc_i       (finish),
      .q_o         (number_q),
      .mismatch_o  (number_mismatch)
  );

  assign held_o = held_q.valid;
  assign held_exp_o = held_q.exp;
  assign held_window_o = held_q.window;
  assign held_bins_o = held_bins_q;

  assign mismatch_o = frame_mismatch || bins_mismatch || held_mismatch || held_bins_mismatch ||
      number_mismatch;

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  // no frame index past the window
  a_frame_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) enable_i |-> frame_q <= last_frame);

  // a bin counts at most one edge per frame of its window
  for (genvar p = 0; p < Bins; p++) begin : g_check_bin
    a_bin_bound :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        enable_i |-> 32'(bins_q[p]) <= 32'(frame_q) + 32'd1);

    a_bin_window :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        enable_i |-> 32'(bins_q[p]) <= 32'd1 << exp_i);
  end

  a_held_stable :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      held_q.valid && !release_i |=> held_q.valid && $stable(
      held_q
  ) && $stable(
      held_bins_q
  ));

  a_keep_or_lose :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) finish |-> keep != lost_o);

  a_edges_only_running :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) edge_i |-> enable_i);
`endif

endmodule

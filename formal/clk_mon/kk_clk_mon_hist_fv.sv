module kk_clk_mon_hist_fv
  import kk_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       edge_i,
    input logic                       next_enable_i,
    input logic [KK_CLKMON_EXP_W-1:0] next_exp_i,
    input logic                       release_i
);

  localparam int unsigned Frame = KK_FRAME_CYCLES;
  localparam int unsigned ExpMax = 2;

  typedef struct packed {
    logic                       enable;
    logic [KK_CLKMON_EXP_W-1:0] exp;
  } settings_t;

  logic                                                      started = 1'b0;
  kk_edge_cycle_t                                            phase;
  logic                                                      boundary;
  settings_t                                                 settings;
  logic                                                      held;
  logic           [       KK_CLKMON_EXP_W-1:0]               held_exp;
  logic           [KK_CLKMON_WINDOW_NUM_W-1:0]               held_window;
  logic           [        KK_CLKMON_BINS-1:0][KK_CNT_W-1:0] held_bins;
  logic                                                      lost;
  logic                                                      mismatch;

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

  // sample phases and the settings of each frame, which change only at its boundary
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase <= kk_edge_cycle_t'(Frame - KK_CLKMON_SYNC_DELAY);
      settings <= '0;
    end else begin
      phase <= phase == kk_edge_cycle_t'(Frame - 1) ? '0 : phase + kk_edge_cycle_t'(1);
      if (boundary) begin
        settings <= '{enable: next_enable_i, exp: next_exp_i};
      end
    end
  end

  assign boundary = phase == kk_edge_cycle_t'(Frame - 1);

  always_comb begin
    assume (next_exp_i <= KK_CLKMON_EXP_W'(ExpMax));
    if (!settings.enable) begin
      assume (!edge_i);
    end
  end

  kk_clk_mon_hist u_dut (
      .clk_i        (clk_i),
      .rst_ni       ({3{rst_ni}}),
      .boundary_i   (boundary),
      .edge_i       (edge_i),
      .phase_i      (phase),
      .next_enable_i(next_enable_i),
      .next_exp_i   (next_exp_i),
      .enable_i     (settings.enable),
      .exp_i        (settings.exp),
      .release_i    (release_i),
      .held_o       (held),
      .held_exp_o   (held_exp),
      .held_window_o(held_window),
      .held_bins_o  (held_bins),
      .lost_o       (lost),
      .mismatch_o   (mismatch)
  );

  // facts that make the bound inductive
  always_comb begin
    if (rst_ni) begin
      assert (phase <= kk_edge_cycle_t'(Frame - 1));
      assert (settings.exp <= KK_CLKMON_EXP_W'(ExpMax));
      if (held) begin
        assert (held_exp <= KK_CLKMON_EXP_W'(ExpMax));
      end
      if (settings.enable) begin
        assert (u_dut.frame_q <= u_dut.last_frame);
      end
    end
  end

  // no bin of an open window or of the held copy exceeds 2^W of its window, and a bin counts
  // at most one edge in each frame of its window
  for (genvar p = 0; p < KK_CLKMON_BINS; p++) begin : g_bin
    always_comb begin
      if (rst_ni) begin
        if (settings.enable) begin
          assert (u_dut.bins_q[p] <= KK_CNT_W'(1) << settings.exp);
          assert (u_dut.bins_q[p] <= KK_CNT_W'(u_dut.frame_q) + KK_CNT_W'(p < phase));
        end
        if (held) begin
          assert (held_bins[p] <= KK_CNT_W'(1) << held_exp);
        end
      end
    end
  end

  logic unused_fv;
  assign unused_fv = lost ^ mismatch ^ (^held_window);

endmodule

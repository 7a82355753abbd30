module kk_clk_mon_fv
  import kk_pkg::*;
#(
    // 0 edges at good spacings count no fault, 1 bins and held bins stay within their window
    parameter int unsigned SCENARIO = 0
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              clk_mon_i,
    input logic              dl_locked_i,
    input kk_dl_offset_t     dl_offset_i,
    input kk_clkmon_reg2hw_t reg2hw_i
);

  localparam int unsigned Frame = KK_FRAME_CYCLES;
  localparam int unsigned ExpMax = 2;
  localparam int unsigned ScenarioSpacing = 0;
  localparam int unsigned ScenarioBins = 1;

  logic                    started = 1'b0;
  logic              [3:0] phase;
  logic                    frame_en;
  logic                    previous;
  logic                    seen;
  logic              [3:0] gap;
  logic                    rising;
  kk_clkmon_hw2reg_t       hw2reg;
  logic                    clock_alarm;
  logic                    mismatch;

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

  // frame enables as the frame timer gives them, from the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase <= '0;
    end else begin
      phase <= phase == 4'(Frame - 1) ? '0 : phase + 4'd1;
    end
  end

  assign frame_en = rst_ni && phase == '0;

  // rising edges of the input as the first flops sample it, counted from sample -1
  assign rising   = clk_mon_i && !previous;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous <= 1'b1;
      seen <= 1'b0;
      gap <= 4'd1;
    end else begin
      previous <= clk_mon_i;
      seen <= seen || rising;
      gap <= rising ? 4'd1 : gap + 4'd1;
    end
  end

  kk_clk_mon u_dut (
      .clk_i        (clk_i),
      .rst_ni       ({3{rst_ni}}),
      .frame_en_i   (frame_en),
      .clk_mon_i    (clk_mon_i),
      .dl_locked_i  (dl_locked_i),
      .dl_offset_i  (dl_offset_i),
      .reg2hw_i     (reg2hw_i),
      .hw2reg_o     (hw2reg),
      .clock_alarm_o(clock_alarm),
      .mismatch_o   (mismatch)
  );

  if (SCENARIO == ScenarioSpacing) begin : g_spacing
    // the edge monitor runs from the first frame, and every edge comes 8 to 10 samples after
    // the one before it, the first within 10 samples of the start
    always_comb begin
      assume (reg2hw_i.edge_enable);
      if (rst_ni && rising) begin
        assume (gap <= 4'd10);
        assume (!seen || gap >= 4'd8);
      end
      if (rst_ni && gap >= 4'd10) begin
        assume (rising);
      end
    end

    always_comb begin
      if (rst_ni) begin
        assert (!u_dut.missing && !u_dut.doubled && !u_dut.early);
        assert (!hw2reg.fault_alarm);
        assert (hw2reg.counter[KK_CLKMON_CNT_MISSING] == '0);
        assert (hw2reg.counter[KK_CLKMON_CNT_DOUBLED] == '0);
        assert (hw2reg.counter[KK_CLKMON_CNT_EARLY] == '0);
      end
    end
  end

  if (SCENARIO == ScenarioBins) begin : g_bins
    // any input and any settings, with windows of up to four frames
    always_comb begin
      assume (reg2hw_i.window_exp <= 4'(ExpMax));
    end

    for (genvar p = 0; p < KK_CLKMON_BINS; p++) begin : g_bin
      always_comb begin
        if (rst_ni) begin
          if (u_dut.judged_q.edge_enable) begin
            assert (u_dut.u_hist.bins_q[p] <= KK_CNT_W'(1) << u_dut.judged_q.window_exp);
          end
          if (hw2reg.held) begin
            assert (hw2reg.held_bins[p] <= KK_CNT_W'(1) << hw2reg.held_exp);
          end
        end
      end
    end
  end

  logic unused_fv;
  assign unused_fv = clock_alarm ^ mismatch;

endmodule

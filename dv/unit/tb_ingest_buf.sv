module tb_ingest_buf;

  import kk_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned PLANS = 3;

  localparam kk_cfg_t CFG_WIDE = '{
      channels: 32,
      region_bytes: 4096,
      lock_count: 8,
      unlock_threshold: 8,
      unlock_window: 64,
      orbit_length: 3564,
      max_burst: 128
  };

  localparam kk_cfg_t CFG_NARROW = '{
      channels: 8,
      region_bytes: 512,
      lock_count: 8,
      unlock_threshold: 8,
      unlock_window: 64,
      orbit_length: 3564,
      max_burst: 128
  };

  logic        clk;
  logic        done  [PLANS];
  int unsigned passed[PLANS];
  int unsigned failed[PLANS];

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // the build's own configuration, 32 channels with every next word on one bank, and a small build
  tb_ingest_buf_env #(
      .CFG (KK_CFG_DEFAULT),
      .SEED(1),
      .PLAN(0)
  ) u_default (
      .clk_i   (clk),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  tb_ingest_buf_env #(
      .CFG (CFG_WIDE),
      .SEED(2),
      .PLAN(1)
  ) u_wide (
      .clk_i   (clk),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  tb_ingest_buf_env #(
      .CFG (CFG_NARROW),
      .SEED(3),
      .PLAN(2)
  ) u_narrow (
      .clk_i   (clk),
      .done_o  (done[2]),
      .passed_o(passed[2]),
      .failed_o(failed[2])
  );

  initial begin
    int unsigned total_passed;
    int unsigned total_failed;

    @(posedge clk);
    fork
      begin
        wait (done[0] && done[1] && done[2]);
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      end
    join_any
    disable fork;

    total_passed = 0;
    total_failed = 0;
    for (int unsigned p = 0; p < PLANS; p++) begin
      total_passed += passed[p];
      total_failed += failed[p];
    end
    if (total_passed == 0) total_failed++;
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) begin
      $fatal(1, "tb_ingest_buf: %0d checks failed", total_failed);
    end
    $finish;
  end

endmodule

`include "tb_common.svh"

module tb_up_check;

  import kk_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned MAX_LINES = 400000;
  localparam int unsigned MAX_PAYLOADS = 48000;
  localparam int unsigned MAX_EVENTS = 120000;
  localparam int unsigned NUM_TESTS = 16;
  localparam int unsigned LINE_W = 144;
  localparam int unsigned EVENT_W = 176;
  localparam int unsigned STATE_W = $bits(kk_chk_hw2reg_t);

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [EVENT_W-1:0] event_t;

  // one cycle of stimulus, as written by check_ref.py
  typedef struct packed {
    logic [7:0]                   test;
    logic                         vote_reset;
    logic [2:0]                   copy_reset;
    logic                         quiet;
    logic                         frame_en;
    logic                         up_frame;
    logic                         payload_valid;
    logic [KK_UP_WORD_W-1:0]      up_data;
    logic [KK_UP_WORD_W-1:0]      up_loop;
    logic [31:0]                  pattern;
    logic [KK_UP_WORDS-1:0]       mask;
    logic [KK_CHK_COUNTERS-1:0]   counter_clear;
    logic                         inject_once;
    logic                         prbs_check;
    logic                         inject_every;
    logic                         source;
    logic                         enable;
    kk_up_code_e                  payload_code;
    logic [1:0]                   unused;
    logic [1:0]                   upset_copy;
    logic [4:0]                   upset_site;
  } stimulus_t;

  string test_names[NUM_TESTS] = '{
      "single_symbol",
      "random_within_t",
      "random_beyond_t",
      "header",
      "injection",
      "loop_lock",
      "loop_unlock",
      "loop_code",
      "internal_code",
      "activity",
      "saturation",
      "copy_reset",
      "outside_root",
      "clear_add",
      "chip_reset",
      "copy_upsets"
  };

  string counter_names[KK_CHK_COUNTERS] = '{
      "CHECK_FRAMES",
      "CHECK_HEADER",
      "CHECK_CORRECTED",
      "CHECK_SYMBOLS",
      "CHECK_UNCORRECTABLE",
      "CHECK_COMPARE",
      "CHECK_PRBS",
      "CHECK_LOCK_LOSS"
  };

  logic                              clk;
  kk_rst_t                           rst_n;
  logic                              rst_vote_n;
  logic                              frame_en;
  kk_chk_reg2hw_t                    reg_in;
  kk_chk_hw2reg_t                    reg_out;
  logic           [KK_UP_WORD_W-1:0] up_data;
  logic                              up_frame;
  kk_payload_t                       payload;
  logic                              payload_valid;
  kk_up_code_e                       payload_code;
  logic           [KK_UP_WORD_W-1:0] up_loop;
  logic                              mismatch;

  line_t                             stimulus        [   MAX_LINES];
  kk_payload_t                       payloads        [MAX_PAYLOADS];
  event_t                            events          [  MAX_EVENTS];
  logic           [            31:0] sizes           [           3];

  int unsigned                       max_reports = 40;
  int unsigned                       passed;
  int unsigned                       failed;
  int unsigned                       test_passed     [   NUM_TESTS];
  int unsigned                       test_failed     [   NUM_TESTS];
  int unsigned                       test_cycles     [   NUM_TESTS];
  int unsigned                       line_index;
  int unsigned                       segment_cycle;
  int unsigned                       current_test;
  logic           [            15:0] offset          [KK_CHK_COUNTERS];
  logic           [KK_CHK_COUNTERS-1:0] cleared;
  bit                                status_wrong    [           5];

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  kk_up_check u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rst_vote_ni    (rst_vote_n),
      .frame_en_i     (frame_en),
      .reg_i          (reg_in),
      .reg_o          (reg_out),
      .up_data_i      (up_data),
      .up_frame_i     (up_frame),
      .payload_i      (payload),
      .payload_valid_i(payload_valid),
      .payload_code_i (payload_code),
      .up_loop_i      (up_loop),
      .mismatch_o     (mismatch)
  );

  function automatic void pass();
    passed++;
    test_passed[current_test]++;
  endfunction

  function automatic void fail(input bit silent, input string message);
    failed++;
    test_failed[current_test]++;
    if (!silent && failed <= max_reports) begin
      $display("FAIL %s cycle %0d (line %0d): %s", test_names[current_test], segment_cycle,
               line_index, message);
    end
  endfunction

  `TB_FIND_FILE("up_check", "dv/unit/check_ref.py")

  // counters, each failure counted once: the offset follows the design until a clear
  task automatic check_counters(input kk_chk_hw2reg_t expected);
    logic [15:0] seen;
    for (int j = 0; j < KK_CHK_COUNTERS; j++) begin
      if (cleared[j]) offset[j] = '0;
      seen = reg_out.counter[j] - offset[j];
      if (seen == expected.counter[j]) begin
        pass();
      end else begin
        fail(1'b0, $sformatf("%s is %0d, expected %0d", counter_names[j], seen,
                             expected.counter[j]));
        offset[j] = reg_out.counter[j] - expected.counter[j];
      end
    end
  endtask

  // status fields and the disagreement flag, a wrong run of cycles reported at its start
  task automatic check_status(input kk_chk_hw2reg_t expected, input bit quiet);
    bit right[5];
    right[0] = reg_out.locked === expected.locked;
    right[1] = reg_out.code === expected.code;
    right[2] = reg_out.active === expected.active;
    right[3] = reg_out.phase === expected.phase;
    right[4] = quiet || mismatch === 1'b0;
    for (int k = 0; k < 5; k++) begin
      if (right[k]) begin
        pass();
      end else begin
        fail(status_wrong[k], $sformatf(
             "status locked %b code %0d active %b phase %0d mismatch %b, expected %b %0d %b %0d 0",
             reg_out.locked, reg_out.code, reg_out.active, reg_out.phase, mismatch,
             expected.locked, expected.code, expected.active, expected.phase));
      end
      status_wrong[k] = !right[k];
    end
  endtask

  // one copy of a voted cell of the unit, flipped in its lowest bit from mid-cycle to just
  // before the edge, which then repairs it from the vote
  localparam int unsigned UpsetBits = 64;
  logic [UpsetBits-1:0] upset_value;

  task automatic upset(input logic [4:0] site, input logic [1:0] copy);
    case (site)
      5'd1: `TB_COPY_UPSET(u_dut.u_ages, copy, 0, #(HALF_PERIOD - 2))
      5'd2: `TB_COPY_UPSET(u_dut.u_arm, copy, 0, #(HALF_PERIOD - 2))
      5'd3: `TB_COPY_UPSET(u_dut.u_core.u_collect_stage, copy, 0, #(HALF_PERIOD - 2))
      5'd4: `TB_COPY_UPSET(u_dut.u_core.u_out, copy, 0, #(HALF_PERIOD - 2))
      5'd5: `TB_COPY_UPSET(u_dut.u_core.u_search_stage, copy, 0, #(HALF_PERIOD - 2))
      5'd6: `TB_COPY_UPSET(u_dut.u_core.u_solve, copy, 0, #(HALF_PERIOD - 2))
      5'd7: `TB_COPY_UPSET(u_dut.u_core.u_solver_stage, copy, 0, #(HALF_PERIOD - 2))
      5'd8: `TB_COPY_UPSET(u_dut.u_core.u_syndrome.g_age[0].u_age.u_reg, copy, 0, #(HALF_PERIOD - 2))
      5'd9: `TB_COPY_UPSET(u_dut.u_core.u_syndrome.g_age[1].u_age.u_reg, copy, 0, #(HALF_PERIOD - 2))
      5'd10: `TB_COPY_UPSET(u_dut.u_core.u_syndrome.g_age[2].u_age.u_reg, copy, 0, #(HALF_PERIOD - 2))
      5'd11: `TB_COPY_UPSET(u_dut.u_core.u_syndrome.u_current, copy, 0, #(HALF_PERIOD - 2))
      5'd12: `TB_COPY_UPSET(u_dut.u_counters.g_counter[0].u_count, copy, 0, #(HALF_PERIOD - 2))
      5'd13: `TB_COPY_UPSET(u_dut.u_counters.g_counter[1].u_count, copy, 0, #(HALF_PERIOD - 2))
      5'd14: `TB_COPY_UPSET(u_dut.u_counters.g_counter[2].u_count, copy, 0, #(HALF_PERIOD - 2))
      5'd15: `TB_COPY_UPSET(u_dut.u_counters.g_counter[3].u_count, copy, 0, #(HALF_PERIOD - 2))
      5'd16: `TB_COPY_UPSET(u_dut.u_counters.g_counter[4].u_count, copy, 0, #(HALF_PERIOD - 2))
      5'd17: `TB_COPY_UPSET(u_dut.u_counters.g_counter[5].u_count, copy, 0, #(HALF_PERIOD - 2))
      5'd18: `TB_COPY_UPSET(u_dut.u_counters.g_counter[6].u_count, copy, 0, #(HALF_PERIOD - 2))
      5'd19: `TB_COPY_UPSET(u_dut.u_counters.g_counter[7].u_count, copy, 0, #(HALF_PERIOD - 2))
      5'd20: `TB_COPY_UPSET(u_dut.u_find.u_ahead, copy, 0, #(HALF_PERIOD - 2))
      5'd21: `TB_COPY_UPSET(u_dut.u_find.u_decision, copy, 0, #(HALF_PERIOD - 2))
      5'd22: `TB_COPY_UPSET(u_dut.u_find.u_finder, copy, 0, #(HALF_PERIOD - 2))
      5'd23: `TB_COPY_UPSET(u_dut.u_find.u_frame, copy, 0, #(HALF_PERIOD - 2))
      5'd24: `TB_COPY_UPSET(u_dut.u_find.u_last, copy, 0, #(HALF_PERIOD - 2))
      5'd25: `TB_COPY_UPSET(u_dut.u_find.u_phase.u_reg, copy, 0, #(HALF_PERIOD - 2))
      5'd26: `TB_COPY_UPSET(u_dut.u_injection, copy, 0, #(HALF_PERIOD - 2))
      5'd27: `TB_COPY_UPSET(u_dut.u_previous, copy, 0, #(HALF_PERIOD - 2))
      5'd28: `TB_COPY_UPSET(u_dut.u_slot, copy, 0, #(HALF_PERIOD - 2))
      5'd29: `TB_COPY_UPSET(u_dut.u_status_code, copy, 0, #(HALF_PERIOD - 2))
      5'd30: `TB_COPY_UPSET(u_dut.u_tag, copy, 0, #(HALF_PERIOD - 2))
      default: $fatal(1, "upset of unknown site %0d", site);
    endcase
  endtask

  task automatic drive(input stimulus_t line, inout int unsigned payload_index);
    rst_n = ~line.copy_reset;
    rst_vote_n = ~line.vote_reset;
    frame_en = line.frame_en;
    up_frame = line.up_frame;
    up_data = line.up_data;
    up_loop = line.up_loop;
    reg_in.enable = line.enable;
    reg_in.source = line.source;
    reg_in.inject_every = line.inject_every;
    reg_in.prbs_check = line.prbs_check;
    reg_in.pattern = line.pattern;
    reg_in.mask = line.mask;
    reg_in.inject_once = line.inject_once;
    reg_in.counter_clear = line.counter_clear;
    payload_valid = line.payload_valid;
    // outside its valid cycle the payload is noise
    if (line.payload_valid) begin
      payload = payloads[payload_index];
      payload_code = line.payload_code;
      payload_index++;
    end else begin
      for (int i = 0; i < KK_UP_PAYLOAD_W / 32; i++) payload[32*i+:32] = $urandom;
      payload_code = kk_up_code_e'($urandom_range(1));
    end
  endtask

  initial begin
    int unsigned    line_count;
    int unsigned    payload_count;
    int unsigned    event_count;
    int unsigned    payload_index;
    int unsigned    event_index;
    stimulus_t      line;
    kk_chk_hw2reg_t expected;
    bit             in_reset;

    passed = 0;
    failed = 0;
    void'($value$plusargs("max_reports=%d", max_reports));
    rst_n = '0;
    rst_vote_n = 1'b0;
    frame_en = 1'b0;
    reg_in = '0;
    up_data = '0;
    up_frame = 1'b0;
    up_loop = '0;
    payload = '0;
    payload_valid = 1'b0;
    payload_code = KK_CODE_STANDARD;
    for (int k = 0; k < NUM_TESTS; k++) begin
      test_passed[k] = 0;
      test_failed[k] = 0;
      test_cycles[k] = 0;
    end
    for (int k = 0; k < 5; k++) status_wrong[k] = 1'b0;
    for (int j = 0; j < KK_CHK_COUNTERS; j++) offset[j] = '0;
    cleared = '0;

    $readmemh(find_file("up_check_sizes.hex"), sizes);
    line_count = sizes[0];
    payload_count = sizes[1];
    event_count = sizes[2];
    if (line_count > MAX_LINES || payload_count > MAX_PAYLOADS || event_count > MAX_EVENTS) begin
      $fatal(1, "reference files larger than the testbench arrays");
    end
    $readmemh(find_file("up_check_stimulus.hex"), stimulus);
    $readmemh(find_file("up_check_payloads.hex"), payloads);
    $readmemh(find_file("up_check_expected.hex"), events);

    payload_index = 0;
    event_index = 0;
    expected = '0;
    segment_cycle = 0;
    for (line_index = 0; line_index < line_count; line_index++) begin
      @(negedge clk);
      line = stimulus[line_index];
      current_test = int'(line.test) < NUM_TESTS ? int'(line.test) : 0;
      test_cycles[current_test]++;
      while (event_index < event_count && events[event_index][EVENT_W-1-:32] == line_index) begin
        expected = events[event_index][STATE_W-1:0];
        event_index++;
      end
      in_reset = line.copy_reset == '1 && line.vote_reset;

      // outputs are checked after the drive, because the active bit follows this cycle's
      // register copies and a reset acts at once
      drive(line, payload_index);
      if (line.upset_site != '0) begin
        fork
          upset(line.upset_site, line.upset_copy);
        join_none
      end
      #1;
      if (line.upset_site != '0) begin
        if (mismatch === 1'b1) begin
          pass();
        end else begin
          fail(1'b0, $sformatf("no disagreement for an upset of copy %0d of site %0d",
                               line.upset_copy, line.upset_site));
        end
      end
      if (in_reset) begin
        for (int j = 0; j < KK_CHK_COUNTERS; j++) offset[j] = '0;
        segment_cycle = 0;
        check_status(expected, 1'b1);
      end else begin
        check_status(expected, line.quiet);
        segment_cycle++;
      end
      check_counters(expected);
      cleared = line.counter_clear;
    end
    @(negedge clk);

    if (event_index == event_count && payload_index == payload_count) begin
      pass();
    end else begin
      fail(1'b0, $sformatf("read %0d of %0d output changes and %0d of %0d payloads", event_index,
                           event_count, payload_index, payload_count));
    end
    for (int k = 0; k < NUM_TESTS; k++) begin
      $display("tb_up_check: %s: %0d cycles, %0d checks, %0d failed", test_names[k],
               test_cycles[k], test_passed[k] + test_failed[k], test_failed[k]);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_up_check: %0d checks failed", failed);
    end
    $finish;
  end

endmodule

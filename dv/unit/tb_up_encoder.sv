`include "tb_common.svh"

module tb_up_encoder;

  import kk_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned MAX_RUNS = 16;
  localparam int unsigned MAX_PAYLOADS = 4096;
  localparam int unsigned MAX_FRAMES = 4096;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned FRAME_W = 8 * KK_UP_FRAME_BYTES;
  localparam int unsigned CODE_BYTES = KK_UP_RS_N;
  localparam int unsigned NUM_CELLS = 9;
  localparam int unsigned UpsetBits = 256;

  // per cycle, in parts per 10,000, during the upset run
  localparam int unsigned P_UPSET = 400;

  typedef logic [FRAME_W-1:0] frame_t;
  typedef logic [7:0] byte_t;

  logic                           clk;
  kk_rst_t                        rst_n;
  logic                           frame_en;
  logic                           timer_mismatch;
  kk_payload_t                    payload;
  logic                           payload_valid;
  kk_up_code_e                    payload_code;
  logic        [KK_UP_WORD_W-1:0] up_data;
  logic                           up_frame;
  logic                           encoder_mismatch;

  logic        [            31:0] runs             [    MAX_RUNS];
  kk_payload_t                    payloads         [MAX_PAYLOADS];
  logic        [             3:0] codes            [MAX_PAYLOADS];
  frame_t                         frames           [  MAX_FRAMES];

  int unsigned                    passed;
  int unsigned                    failed;
  int unsigned                    cycle_total;
  int unsigned                    mismatch_cycles;
  int unsigned                    upsets;
  int unsigned                    fec8_frames;
  int unsigned                    to_fec8;
  int unsigned                    to_standard;
  bit                             upset_run;
  bit                             in_reset;
  logic        [   UpsetBits-1:0] upset_value;

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  always @(posedge clk) begin
    cycle_total <= cycle_total + 1;
    if (cycle_total > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
    if (encoder_mismatch || timer_mismatch) begin
      mismatch_cycles <= mismatch_cycles + 1;
    end
  end

  // units under test
  kk_frame_timer u_timer (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .frame_en_o(frame_en),
      .mismatch_o(timer_mismatch)
  );

  kk_up_encoder u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .frame_en_i     (frame_en),
      .payload_i      (payload),
      .payload_valid_i(payload_valid),
      .payload_code_i (payload_code),
      .up_data_o      (up_data),
      .up_frame_o     (up_frame),
      .mismatch_o     (encoder_mismatch)
  );

  // reference arithmetic, written apart from the design
  function automatic byte_t gf_mul(byte_t a, byte_t b);
    byte_t product;
    byte_t shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product ^= shifted;
      shifted = shifted[7] ? byte_t'({shifted[6:0], 1'b0} ^ 8'h1D) : byte_t'({shifted[6:0], 1'b0});
    end
    return product;
  endfunction

  // syndrome j is the codeword at alpha^j, first byte the highest power
  function automatic bit syndromes_zero(byte_t code[CODE_BYTES], int unsigned roots);
    byte_t root;
    byte_t sum;
    root = 8'h01;
    for (int unsigned j = 0; j < roots; j++) begin
      sum = '0;
      for (int i = 0; i < CODE_BYTES; i++) begin
        sum = gf_mul(sum, root) ^ code[i];
      end
      if (sum != '0) return 1'b0;
      root = gf_mul(root, 8'h02);
    end
    return 1'b1;
  endfunction

  function automatic kk_payload_t random_payload();
    kk_payload_t value;
    for (int i = 0; i < KK_UP_PAYLOAD_BYTES; i++) begin
      value[8*i+:8] = 8'($urandom);
    end
    return value;
  endfunction

  task automatic report_failure(input string message);
    failed++;
    if (failed <= MAX_REPORTS) begin
      $display("FAIL cycle %0d: %s", cycle_total, message);
    end
  endtask

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      report_failure(message);
    end
  endtask

  `TB_FIND_FILE("up_encoder", "dv/unit/rs_ref.py")

  // one upset in a random cell, copy and bit
  task automatic inject_upset();
    int unsigned target;
    int unsigned copy;
    int unsigned bit_index;
    target = $urandom_range(NUM_CELLS - 1);
    copy = $urandom_range(2);
    bit_index = $urandom;
    upsets++;
    // the upset value is held at the widest cell's width and cut to each copy by the force
    // verilator lint_off WIDTHTRUNC
    case (target)
      0: `TB_COPY_UPSET(u_dut.u_hold, copy, bit_index, @(posedge clk))
      1: `TB_COPY_UPSET(u_dut.u_tx, copy, bit_index, @(posedge clk))
      2: `TB_COPY_UPSET(u_dut.u_out, copy, bit_index, @(posedge clk))
      3: `TB_COPY_UPSET(u_dut.u_scrambler.u_history, copy, bit_index, @(posedge clk))
      4: `TB_COPY_UPSET(u_dut.u_rs_a.u_parity, copy, bit_index, @(posedge clk))
      5: `TB_COPY_UPSET(u_dut.u_rs_b.u_parity, copy, bit_index, @(posedge clk))
      6: `TB_COPY_UPSET(u_dut.u_step.u_reg, copy, bit_index, @(posedge clk))
      7: `TB_COPY_UPSET(u_dut.u_code, copy, bit_index, @(posedge clk))
      default: `TB_COPY_UPSET(u_timer.u_phase.u_reg, copy, bit_index, @(posedge clk))
    endcase
    // verilator lint_on WIDTHTRUNC
  endtask

  always @(posedge clk) begin
    if (upset_run && !in_reset && $urandom_range(9999) < P_UPSET) begin
      inject_upset();
    end
  end

  // one run from reset with frame 0, one frame per payload and one frame without a payload
  task automatic run_frames(input int unsigned count, input int unsigned payload_base,
                            input int unsigned frame_base);
    int unsigned        last_cycle;
    int unsigned        cut_cycle;
    int unsigned        frame_index;
    int unsigned        word_index;
    frame_t             seen;
    frame_t             expected;
    kk_up_code_e        frame_code;
    kk_up_code_e        cut_code;
    kk_payload_t        cut_payload;
    kk_up_code_e        last_code;
    logic        [15:0] header;
    int unsigned        roots;
    byte_t              code_a      [CODE_BYTES];
    byte_t              code_b      [CODE_BYTES];

    // reset at a random point in a cycle, held for a random time
    // the delay is at least one time unit, so the zero-delay scheduling is never needed
    // verilator lint_off ZERODLY
    #($urandom_range(1, 2 * HALF_PERIOD - 1));
    // verilator lint_on ZERODLY
    rst_n = '0;
    in_reset = 1'b1;
    payload_valid <= 1'b0;
    repeat ($urandom_range(
        2, 12
    )) begin
      @(posedge clk);
      check(!up_frame && up_data == '0, "uplink not quiet in reset");
    end
    rst_n <= '1;
    in_reset = 1'b0;

    last_cycle = KK_FRAME_CYCLES * (count + 2) + KK_FRAME_CYCLES - 1;
    cut_cycle = last_cycle + 1 + $urandom_range(2 * KK_FRAME_CYCLES);
    seen = '0;
    for (int unsigned cycle = 0; cycle <= cut_cycle; cycle++) begin
      // inputs of this cycle
      if (cycle % KK_FRAME_CYCLES == 0 && cycle / KK_FRAME_CYCLES >= 1 &&
          cycle / KK_FRAME_CYCLES <= count) begin
        payload_valid <= 1'b1;
        payload <= payloads[payload_base+cycle/KK_FRAME_CYCLES-1];
        payload_code <= kk_up_code_e'(codes[payload_base+cycle/KK_FRAME_CYCLES-1][0]);
      end else if (cycle == KK_FRAME_CYCLES * (count + 2)) begin
        // traffic that the reset cuts
        cut_code = kk_up_code_e'($urandom_range(1));
        cut_payload = random_payload();
        if (cut_code == KK_CODE_FEC8) begin
          cut_payload[8*(KK_UP_PAYLOAD_BYTES-KK_UP_PAYLOAD_BYTES_FEC8)-1:0] = '0;
        end
        payload_valid <= 1'b1;
        payload <= cut_payload;
        payload_code <= cut_code;
      end else begin
        payload_valid <= 1'b0;
        payload <= random_payload();
        payload_code <= kk_up_code_e'($urandom_range(1));
      end
      @(posedge clk);

      // outputs of this cycle
      check(frame_en == (cycle % KK_FRAME_CYCLES == 0), $sformatf(
            "frame enable wrong in cycle %0d", cycle));
      if (cycle < KK_FRAME_CYCLES) begin
        check(!up_frame && up_data == '0, $sformatf("uplink not quiet in cycle %0d", cycle));
      end else if (cycle <= last_cycle) begin
        frame_index = (cycle - KK_FRAME_CYCLES) / KK_FRAME_CYCLES;
        word_index = (cycle - KK_FRAME_CYCLES) % KK_FRAME_CYCLES;
        seen[FRAME_W-1-KK_UP_WORD_W*word_index-:KK_UP_WORD_W] = up_data;
        if (up_frame != (word_index == 0)) begin
          report_failure($sformatf("frame marker wrong in cycle %0d", cycle));
        end
        if (word_index == KK_UP_WORDS - 1) begin
          // frame 0 and the frame after the last payload carry no payload, so standard
          if (frame_index >= 1 && frame_index <= count) begin
            frame_code = kk_up_code_e'(codes[payload_base+frame_index-1][0]);
          end else begin
            frame_code = KK_CODE_STANDARD;
          end
          header = frame_code == KK_CODE_FEC8 ? KK_UP_HEADER_FEC8 : KK_UP_HEADER;
          roots = frame_code == KK_CODE_FEC8 ? KK_UP_RS_N - KK_UP_RS_K_FEC8 :
              KK_UP_RS_N - KK_UP_RS_K;
          expected = frames[frame_base+frame_index];
          check(seen == expected, $sformatf(
                "frame %0d of a run, code %0d: got %h, expected %h",
                frame_index,
                frame_code,
                seen,
                expected
                ));
          check(seen[FRAME_W-1-:16] == header, $sformatf(
                "frame %0d header %h", frame_index, seen[FRAME_W-1-:16]));
          for (int i = 0; i < CODE_BYTES; i++) begin
            code_a[i] = seen[FRAME_W-1-8*(2+2*i)-:8];
            code_b[i] = seen[FRAME_W-1-8*(3+2*i)-:8];
          end
          check(syndromes_zero(code_a, roots), $sformatf(
                "frame %0d codeword A syndrome", frame_index));
          check(syndromes_zero(code_b, roots), $sformatf(
                "frame %0d codeword B syndrome", frame_index));

          // code changes and their scrambler history, checked by the frame comparison above
          if (frame_code == KK_CODE_FEC8) fec8_frames++;
          if (frame_index > 0 && frame_code != last_code && seen == expected) begin
            if (frame_code == KK_CODE_FEC8) to_fec8++;
            else to_standard++;
          end
          last_code = frame_code;
        end
      end else if (cycle == last_cycle + 1) begin
        check(up_frame, "frame after the last checked one missing");
      end
    end
  endtask

  initial begin
    int unsigned payload_base;
    int unsigned frame_base;
    int unsigned run_count;

    passed = 0;
    failed = 0;
    cycle_total = 0;
    mismatch_cycles = 0;
    upsets = 0;
    fec8_frames = 0;
    to_fec8 = 0;
    to_standard = 0;
    upset_run = 1'b0;
    in_reset = 1'b1;
    rst_n = '1;
    payload = '0;
    payload_valid = 1'b0;
    payload_code = KK_CODE_STANDARD;
    #1 rst_n = '0;

    $readmemh(find_file("up_encoder_segments.hex"), runs);
    $readmemh(find_file("up_encoder_payloads.hex"), payloads);
    $readmemh(find_file("up_encoder_codes.hex"), codes);
    $readmemh(find_file("up_encoder_frames.hex"), frames);

    payload_base = 0;
    frame_base = 0;
    run_count = 0;
    for (int unsigned run = 0; run < MAX_RUNS && runs[run] != 0; run++) begin
      upset_run = run >= 2;
      run_frames(runs[run], payload_base, frame_base);
      payload_base += runs[run];
      frame_base += runs[run] + 2;
      run_count++;
    end
    upset_run = 1'b0;

    check(run_count >= 2, "fewer runs than expected in the reference files");
    check(upsets > 0 && mismatch_cycles > 0, $sformatf(
          "upsets %0d, disagreement cycles %0d", upsets, mismatch_cycles));
    check(fec8_frames > 0 && to_fec8 > 0 && to_standard > 0, $sformatf(
          "FEC8 frames %0d, changes to FEC8 %0d, changes to standard %0d",
          fec8_frames,
          to_fec8,
          to_standard
          ));
    $display("tb_up_encoder: %0d runs, %0d frames, %0d upsets", run_count, frame_base, upsets);
    $display("tb_up_encoder: %0d FEC8 frames, %0d changes to FEC8, %0d changes to standard",
             fec8_frames, to_fec8, to_standard);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_up_encoder: %0d checks failed", failed);
    end
    $finish;
  end

endmodule

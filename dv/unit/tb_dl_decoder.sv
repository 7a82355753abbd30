`include "tb_common.svh"

// testbench waivers: the reference model counts cycles in 64 bits, keeps its state with
// blocking assignments in a clocked process, starts from declared values and hands the
// scrambler history to the reference package by reference
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
module tb_dl_decoder;
  import kk_pkg::*;
  import tb_dl_ref_pkg::*;

  localparam int FrameCycles = 9;
  localparam int VerdictDelay = 2;
  localparam int LockDelay = 3;
  localparam int FieldsDelay = 5;

  logic                                clk = 1'b0;
  kk_rst_t                             rst_n = '0;
  kk_dl_frame_t                        frame = '0;
  logic                                locked = 1'b0;
  logic                                prbs_check = 1'b0;
  logic                                verdict_valid;
  logic                                verdict_bad;
  kk_dl_fields_t                       fields;
  logic                                prbs_error;
  logic          [KK_DL_DATA_BITS-1:0] loop_data;
  logic                                mismatch;

  always #1 clk = ~clk;

  kk_dl_decoder #(
      .CFG(KK_CFG_DEFAULT)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .frame_i        (frame),
      .locked_i       (locked),
      .verdict_valid_o(verdict_valid),
      .verdict_bad_o  (verdict_bad),
      .fields_o       (fields),
      .prbs_check_i   (prbs_check),
      .prbs_error_o   (prbs_error),
      .loop_data_o    (loop_data),
      .mismatch_o     (mismatch)
  );

  `TB_CHECK_HELPERS

  // transmitter side
  logic [22:0] tx_history = 23'h2A55AA;
  logic [22:0] prbs_state = 23'h7FFFFF;
  bit          prbs_payload = 1'b0;

  function automatic logic [23:0] prbs_user();
    logic [23:0] value;
    logic bit_out;
    for (int n = 0; n < 24; n++) begin
      bit_out = prbs_state[17] ^ prbs_state[22];
      value[23-n] = bit_out;
      prbs_state = {prbs_state[21:0], bit_out};
    end
    return value;
  endfunction

  // reference decoder, written from the interface specification
  typedef struct {
    longint      cycle;
    bit          good;
    bit          corrected;
    bit          user_valid;
    bit          data_known;
    logic [47:0] data;
    bit          sent_known;
    logic [47:0] sent;
    bit          prbs_error;
    bit          locked;
  } expect_t;

  expect_t        pending                     [$];
  bit             last_good = 1'b0;
  longint         last_cycle = -100;
  logic    [22:0] rx_history = '0;
  bit             checked_bits                [$];
  bit             in_reset = 1'b1;
  bit             sent_valid = 1'b0;
  logic    [47:0] sent_data;
  logic    [47:0] sent_data_scrambled;
  logic    [47:0] last_good_data;
  bit             last_good_user_valid = 1'b0;
  bit             loop_known = 1'b0;
  longint         corrected_frames = 0;
  longint         uncorrectable_frames = 0;
  longint         miscorrected_frames = 0;
  longint         prbs_events = 0;
  longint         dut_prbs_events = 0;
  longint         user_valid_frames = 0;

  function automatic void model_reset();
    pending.delete();
    last_good  = 1'b0;
    last_cycle = -100;
    checked_bits.delete();
    loop_known = 1'b0;
  endfunction

  function automatic void model_frame();
    expect_t item;
    rs_result_t decoded;
    logic [22:0] history;
    decoded = rs_decode(frame.code);
    item.cycle = cycle;
    item.good = frame.header_ok && decoded.ok;
    item.corrected = decoded.ok && decoded.corrected;
    item.user_valid = item.good && last_good && last_cycle == cycle - FrameCycles;
    history = rx_history;
    item.data = descramble(decoded.code[63:16], history);
    item.data_known = item.good;
    item.sent_known = sent_valid && item.good && decoded.code[63:16] == sent_data_scrambled;
    item.sent = sent_data;
    item.prbs_error = 1'b0;
    item.locked = 1'b0;
    if (decoded.ok && decoded.corrected) corrected_frames++;
    if (!item.good) uncorrectable_frames++;
    if (item.user_valid) user_valid_frames++;
    rx_history = decoded.code[38:16];
    last_good  = item.good;
    last_cycle = cycle;
    pending.push_back(item);
  endfunction

  function automatic bit prbs_rule(logic [23:0] user);
    bit value;
    bit error;
    error = 1'b0;
    for (int n = 0; n < 24; n++) begin
      value = user[23-n];
      if (checked_bits.size() >= 23) begin
        if (value != (checked_bits[checked_bits.size()-18] ^ checked_bits[checked_bits.size()-23]))
          error = 1'b1;
      end
      checked_bits.push_back(value);
    end
    while (checked_bits.size() > 23) void'(checked_bits.pop_front());
    return error;
  endfunction

  function automatic void compare_outputs();
    bit want_verdict;
    bit want_fields;
    int index;
    want_verdict = 1'b0;
    want_fields = 1'b0;
    index = -1;
    foreach (pending[i]) begin
      if (pending[i].cycle + VerdictDelay == cycle) begin
        want_verdict = 1'b1;
        if (verdict_bad !== !pending[i].good) cycle_error("verdict differs");
      end
      if (pending[i].cycle + FieldsDelay == cycle) begin
        want_fields = 1'b1;
        index = i;
      end
    end
    if (verdict_valid !== want_verdict) cycle_error("verdict valid differs");
    if (fields.valid !== want_fields) cycle_error("fields valid differs");
    if (!want_fields && prbs_error !== 1'b0) cycle_error("prbs event outside a frame");
    if (want_fields && prbs_error !== pending[index].prbs_error) cycle_error("prbs event differs");
    if (mismatch !== 1'b0) cycle_error("mismatch without an upset");
    if (!want_fields) return;

    begin
      expect_t item;
      item = pending[index];
      if (fields.locked !== item.locked) cycle_error("locked differs");
      if (fields.good !== item.good) cycle_error("good differs");
      if (fields.uncorrectable !== !item.good) cycle_error("uncorrectable differs");
      if (fields.corrected !== item.corrected) cycle_error("corrected differs");
      if (fields.user_valid !== item.user_valid) cycle_error("user_valid differs");
      if (item.good) begin
        if ({fields.sc, fields.fc} !== item.data[23:0])
          cycle_error("slow control or fast command differs");
        if (item.user_valid && fields.user !== item.data[47:24]) cycle_error("user bits differ");
        if (item.sent_known && {fields.sc, fields.fc} !== item.sent[23:0]) begin
          cycle_error("fields differ from the data sent");
        end
        if (item.sent_known && item.user_valid && fields.user !== item.sent[47:24]) begin
          cycle_error("user bits differ from the data sent");
        end
        last_good_data = item.data;
        last_good_user_valid = item.user_valid;
        loop_known = 1'b1;
      end
      if (loop_known) begin
        if (loop_data[23:0] !== last_good_data[23:0]) cycle_error("loop data differs");
        if (last_good_user_valid && loop_data[47:24] !== last_good_data[47:24]) begin
          cycle_error("loop user bits differ");
        end
      end
      if (item.prbs_error) prbs_events++;
      void'(pending.pop_front());
    end
  endfunction

  always @(posedge clk) begin
    if (!in_reset) begin
      if (prbs_error === 1'b1) dut_prbs_events++;
      compare_outputs();
      foreach (pending[i]) begin
        if (pending[i].cycle + LockDelay == cycle) pending[i].locked = locked;
        if (pending[i].cycle + VerdictDelay == cycle) begin
          if (pending[i].good && pending[i].user_valid && prbs_check) begin
            pending[i].prbs_error = prbs_rule(pending[i].data[47:24]);
          end else begin
            checked_bits.delete();
          end
        end
      end
      if (frame.valid) model_frame();
    end
    cycle++;
  end

  // stimulus, always on the falling edge
  longint watchdog_limit = 2_000_000;

  always @(posedge clk) begin
    if (cycle > watchdog_limit) $fatal(1, "watchdog: test ran past %0d cycles", watchdog_limit);
  end

  task automatic send(logic [47:0] data, bit header_ok, logic [63:0] error, int gap);
    logic [63:0] code;
    @(negedge clk);
    code = rs_encode(scramble(data, tx_history));
    sent_valid = 1'b1;
    sent_data = data;
    sent_data_scrambled = code[63:16];
    frame.valid = 1'b1;
    frame.header_ok = header_ok;
    frame.offset = KK_DL_OFFSET_W'($urandom_range(71));
    frame.code = code ^ error;
    @(negedge clk);
    frame.valid = 1'b0;
    frame.code  = 64'($urandom()) << 32 | 64'($urandom());
    repeat (gap - 2) @(negedge clk);
  endtask

  function automatic logic [47:0] random_data();
    if (prbs_payload) return {prbs_user(), 24'($urandom())};
    return {16'($urandom()), 32'($urandom())};
  endfunction

  function automatic logic [63:0] byte_error(int position, logic [7:0] value);
    logic [63:0] error;
    error = '0;
    error[63-8*position-:8] = value;
    return error;
  endfunction

  task automatic reset_pulse(int cycles);
    @(negedge clk);
    rst_n = '0;
    in_reset = 1'b1;
    model_reset();
    repeat (cycles) @(negedge clk);
    rst_n = '1;
    in_reset = 1'b0;
  endtask

  task automatic settle();
    repeat (FieldsDelay + 2) @(negedge clk);
  endtask

  // every single-byte error on random codewords
  task automatic single_errors();
    int errors_before;
    longint corrected_before;
    errors_before = cycle_errors;
    corrected_before = corrected_frames;
    for (int position = 0; position < 8; position++) begin
      for (int value = 1; value < 256; value++) begin
        send(random_data(), 1'b1, byte_error(position, 8'(value)), FrameCycles);
      end
    end
    settle();
    check(
        corrected_frames - corrected_before == 8 * 255, $sformatf(
        "single errors: %0d of 2040 corrected by the reference", corrected_frames - corrected_before
        ));
    check(cycle_errors == errors_before, "single errors: every one corrected");
  endtask

  // random double-byte errors
  task automatic double_errors(int count);
    int errors_before;
    longint bad_before;
    longint corrected_before;
    int first;
    int second;
    errors_before = cycle_errors;
    bad_before = uncorrectable_frames;
    corrected_before = corrected_frames;
    for (int n = 0; n < count; n++) begin
      first = $urandom_range(7);
      do second = $urandom_range(7); while (second == first);
      send(random_data(), 1'b1, byte_error(first, 8'($urandom_range(1, 255))) ^ byte_error(
           second, 8'($urandom_range(1, 255))), FrameCycles);
    end
    settle();
    miscorrected_frames = corrected_frames - corrected_before;
    check(uncorrectable_frames - bad_before + miscorrected_frames == count,
          "double errors: every one uncorrectable or miscorrected");
    check(cycle_errors == errors_before, "double errors: outputs follow the reference decoder");
    $display("double errors: %0d frames, %0d uncorrectable, %0d miscorrected", count,
             uncorrectable_frames - bad_before, miscorrected_frames);
  endtask

  // rejected headers, gaps and bad frames against the user-valid rule
  task automatic user_valid_rule(int count);
    int errors_before;
    longint valid_before;
    int choice;
    errors_before = cycle_errors;
    valid_before  = user_valid_frames;
    for (int n = 0; n < count; n++) begin
      choice = $urandom_range(9);
      case (choice)
        0: send(random_data(), 1'b0, '0, FrameCycles);
        1: send(random_data(), 1'b1, byte_error(1, 8'h11) ^ byte_error(6, 8'h22), FrameCycles);
        2: send(random_data(), 1'b1, '0, FrameCycles + $urandom_range(1, 12));
        3:
        send(random_data(), 1'b0, byte_error($urandom_range(7), 8'($urandom_range(1, 255))),
             FrameCycles);
        default: send(random_data(), 1'b1, '0, FrameCycles);
      endcase
    end
    settle();
    check(user_valid_frames > valid_before, "user-valid rule: valid user bits seen");
    check(cycle_errors == errors_before, "user-valid rule: outputs follow the reference");
  endtask

  // PRBS-23 user bits with and without the check, with planted errors
  task automatic prbs_run(int count);
    int errors_before;
    longint events_before;
    logic [47:0] data;
    errors_before = cycle_errors;
    events_before = prbs_events;
    prbs_payload  = 1'b1;
    for (int n = 0; n < count; n++) begin
      data = random_data();
      if ($urandom_range(15) == 0) data[24+$urandom_range(23)] ^= 1'b1;
      if (n % 200 == 100) begin
        repeat (3) @(negedge clk);
        prbs_check = !prbs_check;
      end
      send(data, 1'b1, $urandom_range(7) == 0 ? byte_error($urandom_range(7), 8'h5A) : '0,
           FrameCycles);
    end
    settle();
    prbs_payload = 1'b0;
    check(prbs_events > events_before, $sformatf(
          "prbs: %0d error events", prbs_events - events_before));
    check(cycle_errors == errors_before, "prbs: events follow the reference");
  endtask

  // every kind of gap in a clean PRBS stream, then one planted error after the restart
  task automatic prbs_gap_restart();
    int errors_before;
    longint events_before;
    logic [47:0] data;
    errors_before = cycle_errors;
    prbs_payload  = 1'b1;
    prbs_check    = 1'b1;
    for (int n = 0; n < 6; n++) send(random_data(), 1'b1, '0, FrameCycles);
    for (int kind = 0; kind < 4; kind++) begin
      for (int n = 0; n < 6; n++) send(random_data(), 1'b1, '0, FrameCycles);
      events_before = dut_prbs_events;
      case (kind)
        0: send(random_data(), 1'b0, '0, FrameCycles);
        1: begin
          void'(random_data());
          repeat (FrameCycles) @(negedge clk);
        end
        2: send(random_data(), 1'b1, '0, FrameCycles + 4);
        default: begin
          prbs_check = 1'b0;
          send(random_data(), 1'b1, '0, FrameCycles);
          prbs_check = 1'b1;
        end
      endcase
      for (int n = 0; n < 6; n++) send(random_data(), 1'b1, '0, FrameCycles);
      check(dut_prbs_events == events_before, $sformatf(
            "prbs gap %0d: %0d events without an error", kind, dut_prbs_events - events_before));
      events_before = dut_prbs_events;
      data = random_data();
      data[24+$urandom_range(23)] ^= 1'b1;
      send(data, 1'b1, '0, FrameCycles);
      for (int n = 0; n < 4; n++) send(random_data(), 1'b1, '0, FrameCycles);
      check(dut_prbs_events > events_before && dut_prbs_events <= events_before + 2, $sformatf(
            "prbs gap %0d: %0d events for one planted error", kind, dut_prbs_events - events_before
            ));
    end
    settle();
    prbs_payload = 1'b0;
    check(cycle_errors == errors_before, "prbs gaps: events follow the reference");
  endtask

  // lock input toggling around the sampling cycle
  initial begin
    forever begin
      repeat ($urandom_range(1, 30)) @(negedge clk);
      locked = !locked;
    end
  end

  initial begin
    int doubles;
    if (!$value$plusargs("doubles=%d", doubles)) doubles = 3000;
    rs_build_patterns();
    foreach (KnownCodewords[i]) begin
      check(rs_encode(KnownCodewords[i][63:16]) == KnownCodewords[i], $sformatf(
            "reference encoder against known answer %0d", i));
    end

    reset_pulse(3);
    for (int n = 0; n < 50; n++) send(random_data(), 1'b1, '0, FrameCycles);
    single_errors();

    reset_pulse(2);
    double_errors(doubles);

    // reset in mid-traffic, then a frame in the first cycle after it
    for (int n = 0; n < 5; n++) begin
      fork
        for (int m = 0; m < 40; m++) send(random_data(), 1'b1, '0, FrameCycles);
        begin
          repeat ($urandom_range(20, 300)) @(negedge clk);
          reset_pulse($urandom_range(1, 4));
        end
      join
      settle();
    end
    reset_pulse(2);
    send(random_data(), 1'b1, '0, FrameCycles);
    for (int n = 0; n < 20; n++) send(random_data(), 1'b1, '0, FrameCycles);
    settle();
    check(cycle_errors == 0, "resets in mid-traffic: outputs follow the reference");

    user_valid_rule(3000);
    prbs_gap_restart();
    prbs_check = 1'b1;
    prbs_run(2000);

    check(cycle_errors == 0, $sformatf("%0d cycle mismatches in total", cycle_errors));
    $display("%0d corrected, %0d bad, %0d with valid user bits, %0d prbs events", corrected_frames,
             uncorrectable_frames, user_valid_frames, prbs_events);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "decoder test failed");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
/* verilator lint_on WIDTHEXPAND */

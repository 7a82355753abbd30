`include "tb_common.svh"

// testbench waivers: the reference model indexes with 64-bit counters, keeps its state with
// blocking assignments in a clocked process, starts from declared values and hands the
// scrambler history to the reference package by reference
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
module tb_dl_aligner;
  import kk_pkg::*;
  import tb_dl_ref_pkg::*;

  localparam kk_cfg_t CFG = KK_CFG_DEFAULT;
  localparam int LockCount = int'(CFG.lock_count);
  localparam int Threshold = int'(CFG.unlock_threshold);
  localparam int Window = int'(CFG.unlock_window);
  localparam int Offsets = 72;
  localparam int FrameCycles = 9;
  localparam int LockTarget = 10;
  localparam int RelockTarget = 20;
  localparam int GiveUpFrames = 60;
  localparam int RxDepth = 1024;
  localparam int CountWidth = $clog2(LockCount + 1);
  localparam int BadWidth = $clog2(Window + 1);
  localparam int StateBits = 4 + 1 + 7 + BadWidth + Window + Offsets * CountWidth;

  logic                              clk = 1'b0;
  kk_rst_t                           rst_n = '0;
  logic         [               7:0] dl_data = '0;
  logic                              verdict_valid = 1'b0;
  logic                              verdict_bad = 1'b0;
  kk_dl_frame_t                      frame;
  logic                              locked;
  logic         [KK_DL_OFFSET_W-1:0] offset;
  logic         [               2:0] resync;
  logic                              mismatch;

  always #1 clk = ~clk;

  kk_dl_aligner #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dl_data_i      (dl_data),
      .verdict_valid_i(verdict_valid),
      .verdict_bad_i  (verdict_bad),
      .frame_o        (frame),
      .locked_o       (locked),
      .offset_o       (offset),
      .resync_o       (resync),
      .mismatch_o     (mismatch)
  );

  // results
  `TB_CHECK_HELPERS

  // transmitter: frames, slips and bit errors
  typedef struct {
    bit value;
    int serial;
  } tx_bit_t;

  tx_bit_t        tx_queue                       [$];
  logic    [22:0] scrambler_history = 23'h5A5A5A;
  int             frame_serial = 0;
  bit             constant_payload = 1'b0;
  logic    [47:0] constant_data = '0;
  int             ber_per_million = 0;
  longint         bits_flipped = 0;
  bit             record_frames = 1'b0;
  int             corrupt_frames = 0;
  bit             planted_header = 1'b0;
  logic    [63:0] sent_code                      [int];
  int             sent_serial                    [longint];
  longint         k_next = 0;

  function automatic void push_frame();
    logic [47:0] data;
    logic [63:0] code;
    logic [71:0] bits;
    int first;
    int second;
    data = constant_payload ? constant_data : {16'($urandom()), 32'($urandom())};
    code = rs_encode(scramble(data, scrambler_history));
    if (planted_header) code = rs_encode({Header, data[39:0]});
    if (corrupt_frames > 0) begin
      first  = $urandom_range(1);
      second = planted_header ? $urandom_range(2, 3) : $urandom_range(2, 7);
      code[8*first+:8] ^= 8'($urandom_range(1, 255));
      code[8*second+:8] ^= 8'($urandom_range(1, 255));
      corrupt_frames--;
    end
    bits = {Header, code};
    for (int i = 0; i < FrameBits; i++) begin
      tx_queue.push_back('{bits[FrameBits-1-i], i == 0 ? frame_serial : -1});
    end
    if (record_frames) sent_code[frame_serial] = code;
    frame_serial++;
  endfunction

  function automatic logic [7:0] next_byte();
    logic [7:0] value;
    tx_bit_t entry;
    for (int i = 0; i < 8; i++) begin
      if (tx_queue.size() == 0) push_frame();
      entry = tx_queue.pop_front();
      if (record_frames && entry.serial >= 0) sent_serial[k_next] = entry.serial;
      if (ber_per_million > 0 && $urandom_range(999_999) < ber_per_million) begin
        entry.value = !entry.value;
        bits_flipped++;
      end
      value[7-i] = entry.value;
      k_next++;
    end
    return value;
  endfunction

  function automatic void insert_bits(int count);
    for (int i = 0; i < count; i++) tx_queue.push_front('{1'($urandom()), -1});
  endfunction

  function automatic void delete_bits(int count);
    for (int i = 0; i < count; i++) begin
      if (tx_queue.size() == 0) push_frame();
      void'(tx_queue.pop_front());
    end
  endfunction

  // reference aligner, written from the interface specification
  typedef struct {
    longint cycle;
    bit     bad;
  } verdict_t;

  bit                 rx                     [RxDepth];
  int                 model_count            [Offsets];
  bit                 model_locked;
  int                 model_offset;
  bit                 model_history          [      $];
  verdict_t           verdicts               [      $];
  bit                 expect_valid;
  kk_dl_frame_t       expect_frame;
  longint             expect_start;
  bit                 drive_valid = 1'b0;
  bit                 drive_bad = 1'b0;
  logic         [2:0] expect_resync = '0;
  bit                 expect_mismatch = 1'b0;
  bit                 running = 1'b0;
  bit                 reset_request = 1'b1;
  int                 align_request = -1;
  longint             delivered = 0;
  longint             bad_frames = 0;
  longint             latency_checks = 0;
  longint             unlock_events = 0;
  bit                 previous_locked = 1'b0;

  function automatic logic [7:0] rx_header(longint k);
    logic [7:0] value;
    for (int i = 0; i < 8; i++) value[7-i] = rx[(k+i)%RxDepth];
    return value;
  endfunction

  function automatic logic [63:0] rx_code(longint k);
    logic [63:0] value;
    for (int i = 0; i < 64; i++) value[63-i] = rx[(k+8+i)%RxDepth];
    return value;
  endfunction

  function automatic void model_reset();
    foreach (model_count[o]) model_count[o] = 0;
    model_locked = 1'b0;
    model_offset = 0;
    model_history.delete();
    verdicts.delete();
    expect_valid = 1'b0;
  endfunction

  function automatic void model_step(logic [7:0] value);
    bit was_locked;
    bit lock;
    int lock_offset;
    longint start_of[Offsets];
    int bad_in_window;
    rs_result_t decoded;

    was_locked = model_locked;
    for (int i = 0; i < 8; i++) rx[(8*cycle+i)%RxDepth] = value[7-i];

    // the locked frame whose last bit arrived in this cycle
    expect_valid = 1'b0;
    if (was_locked) begin
      for (longint k = 8 * cycle - 71; k <= 8 * cycle - 64; k++) begin
        if (k >= 0 && k % Offsets == model_offset) begin
          expect_valid = 1'b1;
          expect_frame.valid = 1'b1;
          expect_frame.header_ok = distance(rx_header(k), Header) <= 1;
          expect_frame.offset = KK_DL_OFFSET_W'(model_offset);
          expect_frame.code = rx_code(k);
          expect_start = k;
          decoded = rs_decode(expect_frame.code);
          verdicts.push_back('{cycle + 3, !expect_frame.header_ok || !decoded.ok});
        end
      end
    end

    // starts whose eighth bit arrived, taken in offset order
    foreach (start_of[o]) start_of[o] = -1;
    for (longint k = 8 * cycle - 7; k <= 8 * cycle; k++) begin
      if (k >= 0) start_of[k%Offsets] = k;
    end
    lock = 1'b0;
    lock_offset = 0;
    for (int o = 0; o < Offsets; o++) begin
      if (start_of[o] < 0) continue;
      if (rx_header(start_of[o]) == Header) begin
        if (model_count[o] < LockCount) model_count[o]++;
        if (!was_locked && !lock && model_count[o] == LockCount) begin
          lock = 1'b1;
          lock_offset = o;
        end
      end else begin
        model_count[o] = 0;
      end
    end

    // verdict presented in this cycle
    if (drive_valid) begin
      if (!was_locked) begin
        cycle_error("verdict scheduled while unlocked");
      end else begin
        model_history.push_back(drive_bad);
        if (model_history.size() > Window) void'(model_history.pop_front());
        bad_in_window = 0;
        foreach (model_history[i]) bad_in_window += int'(model_history[i]);
        if (bad_in_window >= Threshold) begin
          model_locked = 1'b0;
          model_count[model_offset] = 0;
          model_history.delete();
        end
      end
    end

    if (lock) begin
      model_locked = 1'b1;
      model_offset = lock_offset;
      model_history.delete();
    end
  endfunction

  function automatic void compare_outputs();
    if (locked !== model_locked)
      cycle_error($sformatf("locked %b, expected %b", locked, model_locked));
    if (offset !== KK_DL_OFFSET_W'(model_offset)) begin
      cycle_error($sformatf("offset %0d, expected %0d", offset, model_offset));
    end
    if (frame.valid !== expect_valid) begin
      cycle_error($sformatf("frame valid %b, expected %b", frame.valid, expect_valid));
    end else if (expect_valid) begin
      delivered++;
      if (frame.header_ok !== expect_frame.header_ok) cycle_error("header_ok differs");
      if (frame.offset !== expect_frame.offset) cycle_error("frame offset differs");
      if (frame.code !== expect_frame.code) cycle_error("codeword differs");
      if (record_frames && sent_serial.exists(expect_start)) begin
        latency_checks++;
        if (frame.code !== sent_code[sent_serial[expect_start]]) begin
          cycle_error("delivered codeword is not the one sent");
        end
      end
    end
    if (resync !== expect_resync) begin
      cycle_error($sformatf("resync %b, expected %b", resync, expect_resync));
    end
    if (mismatch !== (expect_mismatch || expect_resync != '0)) cycle_error("mismatch differs");
    if (previous_locked && !locked) unlock_events++;
    previous_locked = locked;
  endfunction

  // one process per edge: check, step the model, then drive the next cycle
  always @(posedge clk) begin
    if (running) begin
      compare_outputs();
      model_step(dl_data);
      cycle++;
    end

    if (reset_request) begin
      rst_n <= '0;
      running = 1'b0;
    end else if (!running) begin
      rst_n <= '1;
      running = 1'b1;
      cycle = 0;
      k_next = 0;
      previous_locked = 1'b0;
      model_reset();
      sent_serial.delete();
      sent_code.delete();
      if (align_request >= 0) begin
        tx_queue.delete();
        insert_bits(align_request);
        align_request = -1;
      end
    end

    dl_data <= next_byte();
    drive_valid = 1'b0;
    drive_bad   = 1'b0;
    if (running && verdicts.size() != 0 && verdicts[0].cycle == cycle) begin
      drive_valid = 1'b1;
      drive_bad   = verdicts[0].bad;
      bad_frames += longint'(drive_bad);
      void'(verdicts.pop_front());
    end
    verdict_valid <= drive_valid;
    verdict_bad   <= drive_bad;
  end

  // sequencing, always on the falling edge
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic restart(int align);
    @(negedge clk);
    reset_request = 1'b1;
    align_request = align;
    wait_cycles(2 + $urandom_range(3));
    reset_request = 1'b0;
    @(negedge clk);
  endtask

  // frames from the start cycle until locked at the wanted offset, or -1
  task automatic wait_lock(int wanted, int previous, longint start_cycle, output real frames,
                           output bit wrong);
    wrong  = 1'b0;
    frames = -1.0;
    while (cycle - start_cycle < longint'(GiveUpFrames * FrameCycles)) begin
      if (locked) begin
        if (int'(offset) == wanted) begin
          frames = real'(cycle - start_cycle) / FrameCycles;
          return;
        end
        if (int'(offset) != previous) wrong = 1'b1;
      end
      @(negedge clk);
    end
  endtask

  // lock from every offset after a reset in mid-traffic
  task automatic lock_sweep(string name, output real worst, output real mean);
    real frames;
    bit  wrong;
    int  errors_before;
    worst = 0.0;
    mean = 0.0;
    errors_before = cycle_errors;
    for (int o = 0; o < Offsets; o++) begin
      restart(o);
      wait_lock(o, -1, 0, frames, wrong);
      check(!wrong, $sformatf("%s: locked to a wrong offset before offset %0d", name, o));
      check(frames >= 0.0 && frames <= LockTarget, $sformatf(
            "%s: offset %0d locked after %0.1f frames", name, o, frames));
      if (frames > worst) worst = frames;
      mean += frames / Offsets;
      wait_cycles(6 * FrameCycles);
      check(locked && int'(offset) == o, $sformatf("%s: lock at offset %0d not kept", name, o));
    end
    check(cycle_errors == errors_before, $sformatf("%s: outputs follow the reference", name));
  endtask

  // relock after a slip of every size, inserted and deleted
  task automatic slip_sweep(string name, output real worst, output real mean);
    real frames;
    bit wrong;
    int current;
    int wanted;
    int slips;
    longint slip_cycle;
    int errors_before;
    worst = 0.0;
    mean = 0.0;
    slips = 0;
    errors_before = cycle_errors;
    current = $urandom_range(Offsets - 1);
    restart(current);
    wait_lock(current, -1, 0, frames, wrong);
    check(frames >= 0.0, $sformatf("%s: first lock", name));
    for (int direction = 0; direction < 2; direction++) begin
      for (int size = 1; size < Offsets; size++) begin
        wait_cycles($urandom_range(4 * FrameCycles, 6 * FrameCycles));
        if (direction == 0) begin
          insert_bits(size);
          wanted = (current + size) % Offsets;
        end else begin
          delete_bits(size);
          wanted = (current + Offsets - size) % Offsets;
        end
        slip_cycle = cycle + 1;
        wait_lock(wanted, current, slip_cycle, frames, wrong);
        check(!wrong, $sformatf("%s: slip %0d/%0d locked to a wrong offset", name, direction, size
              ));
        check(frames >= 0.0 && frames <= RelockTarget, $sformatf(
              "%s: slip %0d/%0d relocked after %0.1f frames", name, direction, size, frames));
        if (frames > worst) worst = frames;
        mean += frames;
        slips++;
        current = wanted;
      end
    end
    mean = mean / slips;
    check(cycle_errors == errors_before, $sformatf("%s: outputs follow the reference", name));
  endtask

  // uncorrectable codewords behind intact headers drop the lock, and the count restarts
  task automatic codeword_burst(int bursts);
    real frames;
    bit wrong;
    int start;
    longint unlocks_before;
    int errors_before;
    int relocked;
    errors_before = cycle_errors;
    relocked = 0;
    for (int n = 0; n < bursts; n++) begin
      start = $urandom_range(Offsets - 1);
      restart(start);
      wait_lock(start, -1, 0, frames, wrong);
      wait_cycles($urandom_range(2 * FrameCycles, 20 * FrameCycles));
      unlocks_before = unlock_events;
      corrupt_frames = Threshold + 3 + $urandom_range(3);
      while (corrupt_frames > 0) @(negedge clk);
      wait_cycles((LockCount + 12) * FrameCycles);
      check(unlock_events == unlocks_before + 1, $sformatf(
            "burst at offset %0d: %0d unlocks", start, unlock_events - unlocks_before));
      if (locked && int'(offset) == start) relocked++;
    end
    check(relocked == bursts, $sformatf("bursts: relocked in %0d of %0d", relocked, bursts));
    check(cycle_errors == errors_before, "bursts: outputs follow the reference");
  endtask

  // a second header in every frame keeps its count saturated while the first one is locked
  task automatic planted_second_header(int rounds);
    real frames;
    bit  wrong;
    int  start;
    int  errors_before;
    int  moved;
    errors_before = cycle_errors;
    moved = 0;
    planted_header = 1'b1;
    for (int n = 0; n < rounds; n++) begin
      start = $urandom_range(Offsets - 9);
      restart(start);
      wait_lock(start, -1, 0, frames, wrong);
      wait_cycles($urandom_range(16 * FrameCycles, 48 * FrameCycles));
      corrupt_frames = Threshold + 3;
      wait_lock(start + 8, start, cycle, frames, wrong);
      if (frames >= 0.0) moved++;
      wait_cycles(40 * FrameCycles);
    end
    planted_header = 1'b0;
    corrupt_frames = 0;
    check(moved == rounds, $sformatf("planted header: lock moved in %0d of %0d", moved, rounds));
    check(cycle_errors == errors_before, "planted header: outputs follow the reference");
  endtask

  // two upsets in one cycle, in two voter groups of two different cores
  // force takes its value from static variables, which stay put until the release
  logic [StateBits-1:0] forced_state[3];
  logic [71:0] forced_bytes;

  task automatic force_core(int core, logic [StateBits-1:0] mask);
    case (core)
      0: begin
        forced_state[0] = dut.g_core[0].u_state.q ^ mask;
        force dut.g_core[0].u_state.q = forced_state[0];
      end
      1: begin
        forced_state[1] = dut.g_core[1].u_state.q ^ mask;
        force dut.g_core[1].u_state.q = forced_state[1];
      end
      default: begin
        forced_state[2] = dut.g_core[2].u_state.q ^ mask;
        force dut.g_core[2].u_state.q = forced_state[2];
      end
    endcase
  endtask

  task automatic release_cores();
    release dut.g_core[0].u_state.q;
    release dut.g_core[1].u_state.q;
    release dut.g_core[2].u_state.q;
  endtask

  task automatic upset_campaign(int events);
    int first;
    int second;
    int bit_a;
    int bit_b;
    int errors_before;
    int repaired;
    int kept;
    logic [StateBits-1:0] mask;
    errors_before = cycle_errors;
    repaired = 0;
    kept = 0;
    for (int n = 0; n < events; n++) begin
      wait_cycles($urandom_range(1, 3 * FrameCycles));
      first  = $urandom_range(2);
      second = (first + 1 + $urandom_range(1)) % 3;
      bit_a  = $urandom_range(StateBits - 1);
      do bit_b = $urandom_range(StateBits - 1); while (bit_b == bit_a);
      mask = '0;
      mask[bit_a] = 1'b1;
      force_core(first, mask);
      mask = '0;
      mask[bit_b] = 1'b1;
      force_core(second, mask);
      release_cores();
      expect_resync = 3'(1 << first) | 3'(1 << second);
      @(negedge clk);
      expect_resync = '0;
      if (dut.g_core[0].u_state.q == dut.g_core[1].u_state.q &&
          dut.g_core[1].u_state.q == dut.g_core[2].u_state.q) begin
        repaired++;
      end
      if (locked) kept++;
    end
    check(repaired == events, $sformatf("upsets: %0d of %0d repaired", repaired, events));
    check(kept == events, $sformatf("upsets: lock kept in %0d of %0d", kept, events));
    check(cycle_errors == errors_before, "upsets: outputs unchanged");
  endtask

  // upsets in one copy of the data registers, and single reset nets
  task automatic data_upsets(int events);
    int errors_before;
    errors_before = cycle_errors;
    for (int n = 0; n < events; n++) begin
      wait_cycles($urandom_range(1, 2 * FrameCycles));
      forced_bytes = dut.u_bytes.u_copy1.q;
      forced_bytes[$urandom_range(71)] ^= 1'b1;
      force dut.u_bytes.u_copy1.q = forced_bytes;
      release dut.u_bytes.u_copy1.q;
      expect_mismatch = 1'b1;
      @(negedge clk);
      expect_mismatch = 1'b0;
    end
    for (int n = 0; n < events; n++) begin
      int net;
      int length;
      wait_cycles($urandom_range(1, 2 * FrameCycles));
      net = $urandom_range(2);
      length = $urandom_range(1, 4);
      rst_n[net] = 1'b0;
      expect_resync = 3'(1 << net);
      expect_mismatch = 1'b1;
      wait_cycles(length);
      rst_n[net] = 1'b1;
      @(negedge clk);
      expect_resync   = '0;
      expect_mismatch = 1'b0;
      check(locked, $sformatf("reset net %0d alone: lock kept", net));
    end
    check(cycle_errors == errors_before, "data upsets and reset nets: outputs unchanged");
  endtask

  // lock kept at a bit error rate of 1e-3
  task automatic ber_run(int frames);
    real lock_frames;
    bit wrong;
    longint unlocks_before;
    longint bad_before;
    int errors_before;
    int start;
    start = $urandom_range(Offsets - 1);
    restart(start);
    wait_lock(start, -1, 0, lock_frames, wrong);
    wait_cycles(FrameCycles * 12);
    check(locked, "ber: locked before the run");
    unlocks_before = unlock_events;
    bad_before = bad_frames;
    errors_before = cycle_errors;
    bits_flipped = 0;
    ber_per_million = 1000;
    wait_cycles(frames * FrameCycles);
    ber_per_million = 0;
    check(unlock_events == unlocks_before, $sformatf(
          "ber: %0d unlocks in %0d frames", unlock_events - unlocks_before, frames));
    check(cycle_errors == errors_before, "ber: outputs follow the reference");
    $display("ber 1e-3: %0d frames, %0d bits flipped, %0d bad frames, %0d unlocks", frames,
             bits_flipped, bad_frames - bad_before, unlock_events - unlocks_before);
  endtask

  // payload patterns for the static-content sweeps
  task automatic set_constant(logic [47:0] data, bit zero_history);
    constant_payload = 1'b1;
    constant_data = data;
    if (zero_history) scrambler_history = '0;
  endtask

  longint watchdog_limit;
  longint total_cycles = 0;

  always @(posedge clk) begin
    total_cycles++;
    if (total_cycles > watchdog_limit) begin
      $fatal(1, "watchdog: test ran past %0d cycles", watchdog_limit);
    end
  end

  initial begin
    int  ber_frames;
    int  upsets;
    real worst;
    real mean;

    if (!$value$plusargs("ber_frames=%d", ber_frames)) ber_frames = 200_000;
    if (!$value$plusargs("upsets=%d", upsets)) upsets = 300;
    watchdog_limit = longint'(ber_frames + 40_000) * FrameCycles;
    if ($bits(dut.g_core[0].u_state.q) != StateBits) $fatal(1, "core state width differs");
    rs_build_patterns();
    foreach (KnownCodewords[i]) begin
      check(rs_encode(KnownCodewords[i][63:16]) == KnownCodewords[i], $sformatf(
            "reference encoder against known answer %0d", i));
    end

    record_frames = 1'b1;
    lock_sweep("lock, random payload", worst, mean);
    $display("lock from every offset, random payload: worst %0.2f frames, mean %0.2f", worst, mean);
    check(latency_checks >= Offsets * 5, $sformatf(
          "%0d frames checked against the sent ones", latency_checks));
    record_frames = 1'b0;

    set_constant('0, 1'b0);
    lock_sweep("lock, zero payload", worst, mean);
    $display("lock from every offset, zero payload: worst %0.2f frames, mean %0.2f", worst, mean);
    set_constant({6{Header}}, 1'b0);
    lock_sweep("lock, header payload", worst, mean);
    $display("lock from every offset, header payload: worst %0.2f frames, mean %0.2f", worst, mean);
    set_constant('0, 1'b1);
    lock_sweep("lock, static frames", worst, mean);
    $display("lock from every offset, static frames: worst %0.2f frames, mean %0.2f", worst, mean);
    scrambler_history = 23'h1B3C5D;

    constant_payload  = 1'b0;
    slip_sweep("slip, random payload", worst, mean);
    $display("relock after every slip, random payload: worst %0.2f frames, mean %0.2f", worst,
             mean);
    set_constant(48'hFFFFFF_0000_00, 1'b0);
    slip_sweep("slip, constant payload", worst, mean);
    $display("relock after every slip, constant payload: worst %0.2f frames, mean %0.2f", worst,
             mean);
    constant_payload = 1'b0;

    codeword_burst(20);
    planted_second_header(16);

    restart($urandom_range(Offsets - 1));
    wait_cycles(12 * FrameCycles);
    check(locked, "upsets: locked before the campaign");
    upset_campaign(upsets);
    data_upsets(upsets / 10);

    ber_run(ber_frames);

    check(cycle_errors == 0, $sformatf("%0d cycle mismatches in total", cycle_errors));
    $display("%0d frames delivered, %0d checked against the sent codeword", delivered,
             latency_checks);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "aligner test failed");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */

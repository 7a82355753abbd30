package tb_ingest_buf_pkg;

  // traffic modes
  localparam int unsigned TX_OFF = 0;
  localparam int unsigned TX_RANDOM = 1;
  localparam int unsigned TX_SCRIPT = 2;

  // receive states
  localparam int unsigned RX_HUNT = 0;
  localparam int unsigned RX_SYNC = 1;
  localparam int unsigned RX_BODY = 2;
  localparam int unsigned RX_DROP = 3;

  localparam int unsigned FRAME = 9;
  localparam int unsigned FRAME_BYTES = 4;
  localparam int unsigned COMMIT_DELAY = 4;

  // xorshift64*, the same sequence in every simulator
  class tb_random;
    logic [63:0] state;

    function new(logic [63:0] seed);
      state = seed ^ 64'h9E3779B97F4A7C15;
      if (state == '0) state = 64'd1;
    endfunction

    function int unsigned below(int unsigned bound);
      logic [63:0] x;
      x = state;
      x ^= x >> 12;
      x ^= x << 25;
      x ^= x >> 27;
      state = x;
      x = x * 64'h2545F4914F6CDD1D;
      return (bound == 0) ? 0 : int'(x[63:32] % bound);
    endfunction
  endclass

  // crc-16, bit by bit from the polynomial
  function automatic logic [15:0] crc16(byte unsigned bytes[$]);
    logic [15:0] crc;
    logic        feedback;
    crc = 16'hFFFF;
    foreach (bytes[i]) begin
      for (int k = 7; k >= 0; k--) begin
        feedback = crc[15] ^ bytes[i][k];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc = crc ^ 16'h1021;
      end
    end
    return crc;
  endfunction

  localparam logic [7:0] POISON_SYNDROME = 8'h03;

  // Hsiao (72,64) column of data bit i, rebuilt from its rule: the bytes of weight three in
  // ascending order for bits 0 to 55, then 8'h1F rotated left by i - 56
  function automatic logic [7:0] secded_column(int unsigned bit_index);
    int unsigned found;
    if (bit_index >= 56) return 8'((16'h1F1F << (bit_index - 56)) >> 8);
    found = 0;
    for (int unsigned value = 0; value < 256; value++) begin
      if ($countones(8'(value)) == 3) begin
        if (found == bit_index) return 8'(value);
        found++;
      end
    end
    return '0;
  endfunction

  function automatic bit secded_correctable(logic [7:0] syndrome);
    if ($countones(syndrome) == 1) return 1'b1;
    for (int unsigned i = 0; i < 64; i++) begin
      if (syndrome == secded_column(i)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // one channel's receiver as the specification describes it
  class channel_ref;
    int unsigned         region_bytes;
    int unsigned         state;
    int unsigned         left;
    byte unsigned        packet               [    $];
    logic         [ 7:0] lfsr;
    int unsigned         skip;
    bit                  hunted;
    bit                  after_packet;
    logic         [15:0] commit;
    byte unsigned        stream               [65536];
    int unsigned         commit_cycles        [    $];
    logic         [15:0] commit_ptrs          [    $];
    logic         [15:0] visible;
    logic         [15:0] visible_last_enable;
    int unsigned         bad_events           [    $];
    int unsigned         drop_events          [    $];
    int unsigned         bad_total;
    int unsigned         drop_total;
    int unsigned         commit_total;
    int unsigned         back_to_back;

    // zero suppression
    bit                  latched_enable;
    int unsigned         latched_keep;
    int unsigned         suppress_events      [    $];
    int unsigned         removed_cycles       [    $];
    logic         [15:0] commit_steps         [    $];
    logic         [15:0] visible_step;
    bit                  removed_due;
    int                  last_suppress_cycle;
    int unsigned         suppress_total;
    int unsigned         removed_total;
    int unsigned         shortened_total;
    int unsigned         word_again_total;
    int unsigned         suppress_then_length;

    function new(int unsigned region);
      region_bytes = region;
      bad_total = 0;
      drop_total = 0;
      commit_total = 0;
      back_to_back = 0;
      suppress_total = 0;
      removed_total = 0;
      shortened_total = 0;
      word_again_total = 0;
      suppress_then_length = 0;
      reset();
    endfunction

    function void reset();
      state = RX_HUNT;
      left  = 0;
      packet.delete();
      lfsr = 8'hA5;
      skip = 0;
      hunted = 1'b1;
      after_packet = 1'b0;
      commit = '0;
      commit_cycles.delete();
      commit_ptrs.delete();
      visible = '0;
      visible_last_enable = '0;
      bad_events.delete();
      drop_events.delete();
      latched_enable = 1'b0;
      latched_keep   = 0;
      suppress_events.delete();
      removed_cycles.delete();
      commit_steps.delete();
      visible_step = '0;
      removed_due = 1'b0;
      last_suppress_cycle = -10;
    endfunction

    // position of the next byte to store: the length byte and payload of a packet in progress
    // count, its crc bytes do not
    function logic [15:0] write_pointer();
      int unsigned stored;
      if (state != RX_BODY) return commit;
      stored = packet.size();
      if (stored > int'(packet[0]) + 1) stored = int'(packet[0]) + 1;
      return commit + 16'(stored);
    endfunction

    // packets whose last byte came at least four cycles ago, once a cycle
    function void update_visible(int unsigned cycle);
      visible_step = '0;
      while (commit_cycles.size() != 0 && commit_cycles[0] + COMMIT_DELAY <= cycle) begin
        visible = commit_ptrs[0];
        visible_step += commit_steps[0];
        void'(commit_cycles.pop_front());
        void'(commit_ptrs.pop_front());
        void'(commit_steps.pop_front());
      end
      removed_due = 1'b0;
      while (removed_cycles.size() != 0 && removed_cycles[0] + COMMIT_DELAY <= cycle) begin
        removed_due = removed_cycles[0] + COMMIT_DELAY == cycle;
        void'(removed_cycles.pop_front());
      end
    endfunction

    function void store(byte unsigned bytes[$], int unsigned cycle);
      foreach (bytes[i]) stream[16'(commit+16'(i))] = bytes[i];
      commit = commit + 16'(bytes.size());
      commit_cycles.push_back(cycle);
      commit_ptrs.push_back(commit);
      commit_steps.push_back(16'(bytes.size()));
    endfunction

    // latched suppression on, more payload than KEEP and nothing but zeros after the header
    function bit suppressed(byte unsigned bytes[$]);
      int unsigned length;
      length = int'(bytes[0]);
      if (!latched_enable || length <= latched_keep) return 1'b0;
      for (int unsigned i = latched_keep; i < length; i++) begin
        if (bytes[1+i] != 8'h00) return 1'b0;
      end
      return 1'b1;
    endfunction

    function void finish_packet(int unsigned cycle);
      int unsigned length;
      logic [15:0] received;
      length   = int'(packet[0]);
      received = {packet[length+1], packet[length+2]};
      packet   = packet[0:length];
      if (crc16(packet) != received) begin
        bad_events.push_back(cycle);
        bad_total++;
        if (hunted) begin
          lfsr = {lfsr[6:0], lfsr[7] ^ lfsr[5] ^ lfsr[4] ^ lfsr[3]};
          skip = int'(lfsr[2:0]);
        end else begin
          skip = 0;
        end
        hunted = 1'b1;
        state  = RX_HUNT;
        return;
      end

      // a suppressed packet is removed, or kept as its length byte KEEP and header
      if (suppressed(packet)) begin
        suppress_events.push_back(cycle);
        suppress_total++;
        last_suppress_cycle = int'(cycle);
        if (latched_keep == 0) begin
          removed_cycles.push_back(cycle);
          removed_total++;
        end else begin
          if (int'(commit[2:0]) + latched_keep + 1 >= 8) word_again_total++;
          packet = packet[0:latched_keep];
          packet[0] = 8'(latched_keep);
          store(packet, cycle);
          shortened_total++;
        end
      end else begin
        store(packet, cycle);
        commit_total++;
      end
      hunted = 1'b0;
      state = RX_SYNC;
      after_packet = 1'b1;
    endfunction

    // read_ptr is the read pointer after every advance made two or more cycles ago, and a stored
    // length byte latches the suppression pair given with it
    function void receive(byte unsigned data, int unsigned cycle, logic [15:0] read_ptr,
                          bit suppress_enable, int unsigned keep);
      int used;
      int length;
      bit follows_packet;

      follows_packet = after_packet;
      after_packet   = 1'b0;
      case (state)
        RX_HUNT: begin
          if (data == 8'h00) begin
            if (skip != 0) skip--;
            else state = RX_SYNC;
          end
        end

        RX_SYNC: begin
          if (data != 8'h00) begin
            if (int'(cycle) == last_suppress_cycle + 1) suppress_then_length++;
            length = int'(data);
            used   = int'(16'(commit - read_ptr));
            left   = length + 2;
            if (length + 1 <= int'(region_bytes) - used) begin
              packet.delete();
              packet.push_back(data);
              latched_enable = suppress_enable;
              latched_keep = keep;
              state = RX_BODY;
              if (follows_packet) back_to_back++;
            end else begin
              state = RX_DROP;
              drop_events.push_back(cycle);
              drop_total++;
            end
          end
        end

        RX_BODY: begin
          packet.push_back(data);
          left--;
          if (left == 0) finish_packet(cycle);
        end

        default: begin
          left--;
          if (left == 0) state = RX_SYNC;
        end
      endcase
    endfunction
  endclass

  // one channel's front end: a byte queue, paced at most four bytes per frame of its own timing
  class channel_source;
    tb_random     rng;
    byte unsigned queue      [$];
    int unsigned  mode;
    int unsigned  rate;
    int unsigned  phase;
    int unsigned  window;
    bit           force_next;
    int unsigned  bad_share;
    int unsigned  zero_share;
    int unsigned  sent;

    function new(tb_random generator);
      rng = generator;
      mode = TX_OFF;
      rate = 500;
      phase = rng.below(FRAME);
      window = 0;
      force_next = 1'b0;
      bad_share = 8;
      zero_share = 0;
      sent = 0;
    endfunction

    function void payload(ref byte unsigned bytes[$], input int unsigned length, input bit nonzero);
      bytes.delete();
      for (int unsigned i = 0; i < length; i++) begin
        bytes.push_back(nonzero ? 8'(1 + rng.below(255)) : 8'(rng.below(256)));
      end
    endfunction

    function void idles(int unsigned count);
      repeat (count) queue.push_back(8'h00);
    endfunction

    function void packet(byte unsigned body[$], bit corrupt);
      byte unsigned bytes[$];
      logic [15:0] crc;
      bytes.push_back(8'(body.size()));
      foreach (body[i]) bytes.push_back(body[i]);
      crc = crc16(bytes);
      if (corrupt) crc = crc ^ 16'(1 + rng.below(32'hFFFF));
      bytes.push_back(crc[15:8]);
      bytes.push_back(crc[7:0]);
      foreach (bytes[i]) queue.push_back(bytes[i]);
    endfunction

    function void random_packet(int unsigned length, bit corrupt);
      byte unsigned body[$];
      payload(body, length, 1'b0);
      packet(body, corrupt);
    endfunction

    // an empty event: a header of up to three bytes, then zeros, now and then with one stray byte
    function void event_packet(int unsigned length, bit corrupt);
      byte unsigned body[$];
      int unsigned header;
      header = rng.below(2) == 0 ? 0 : 1 + rng.below(3);
      for (int unsigned i = 0; i < length; i++) begin
        body.push_back(i < header ? 8'(rng.below(256)) : 8'h00);
      end
      if (rng.below(100) < 25) body[rng.below(length)] = 8'(1 + rng.below(255));
      packet(body, corrupt);
    endfunction

    // gaps of 0 to 20 idles, now and then a few stray bytes, lengths 1 to 255, some bad crcs
    function void refill();
      int unsigned pick;
      int unsigned length;
      pick = rng.below(100);
      idles(pick < 40 ? 0 : pick < 80 ? 1 + rng.below(3) : 4 + rng.below(17));
      if (rng.below(100) < 2) begin
        repeat (1 + rng.below(3)) queue.push_back(8'(1 + rng.below(255)));
      end
      pick = rng.below(100);
      length = pick < 50 ? 1 + rng.below(16) : pick < 80 ? 17 + rng.below(48) : 65 + rng.below(191);
      if (zero_share != 0 && rng.below(100) < zero_share) begin
        event_packet(length, rng.below(100) < bad_share);
      end else begin
        random_packet(length, rng.below(100) < bad_share);
      end
    endfunction

    // periodic 16-byte packets with 00 10 at payload bytes 4 and 5 and one idle after each
    function void resync_pattern(int unsigned packets, int unsigned first_byte);
      byte unsigned body[$];
      byte unsigned bytes[$];
      logic [15:0] crc;
      for (int unsigned p = 0; p < packets; p++) begin
        payload(body, 16, 1'b1);
        body[4] = 8'h00;
        body[5] = 8'h10;
        bytes.delete();
        bytes.push_back(8'd16);
        foreach (body[i]) bytes.push_back(body[i]);
        crc = crc16(bytes);
        bytes.push_back(crc[15:8]);
        bytes.push_back(crc[7:0]);
        bytes.push_back(8'h00);
        for (int unsigned i = (p == 0) ? first_byte : 0; i < bytes.size(); i++) begin
          queue.push_back(bytes[i]);
        end
      end
    endfunction

    function bit next(int unsigned cycle, output byte unsigned data);
      if ((cycle + phase) % FRAME == 0) window = 0;
      if (queue.size() == 0 && mode == TX_RANDOM) refill();
      data = 8'(rng.below(256));
      if (queue.size() != 0 && window < FRAME_BYTES && (force_next || rng.below(1000) < rate)) begin
        data = queue.pop_front();
        window++;
        sent++;
        force_next = 1'b0;
        return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

endpackage

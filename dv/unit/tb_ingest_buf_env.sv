module tb_ingest_buf_env
  import kk_pkg::*;
  import tb_ingest_buf_pkg::*;
#(
    parameter kk_cfg_t     CFG  = KK_CFG_DEFAULT,
    parameter int unsigned SEED = 1,
    parameter int unsigned PLAN = 0
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned REGION_BYTES = CFG.region_bytes;
  localparam int unsigned REGION_WORDS = REGION_BYTES / 8;
  localparam int unsigned TOTAL_WORDS = CHANNELS * REGION_WORDS;
  localparam int unsigned ROWS = TOTAL_WORDS / 4;
  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned READ_LATENCY = 3;
  localparam int unsigned MAX_BURST = 128;
  localparam int unsigned OPEN_HISTORY = 4;

  // plans
  localparam int unsigned PLAN_DEFAULT = 0;
  localparam int unsigned PLAN_CONGESTION = 1;
  localparam int unsigned PLAN_SCRUB = 2;

  // response flag expectations
  localparam int unsigned FLAG_CLEAR = 0;
  localparam int unsigned FLAG_SET = 1;
  localparam int unsigned FLAG_ANY = 2;

  // design under test
  kk_rst_t                                rst_n;
  logic                                   rst_vote_n;
  logic                                   frame_en;
  logic              [CHANNELS-1:0]       fe_valid;
  logic              [CHANNELS-1:0][ 7:0] fe_data;
  kk_ingest_ctrl_t   [CHANNELS-1:0]       ctrl;
  kk_suppress_t      [CHANNELS-1:0]       suppress;
  kk_ingest_status_t [CHANNELS-1:0]       status;
  logic              [CHANNELS-1:0]       wr_valid;
  kk_bank_wr_req_t   [CHANNELS-1:0]       wr_req;
  logic              [CHANNELS-1:0]       wr_ready;
  kk_open_word_t     [CHANNELS-1:0]       open_word;
  kk_byp_rsp_t       [CHANNELS-1:0]       byp;
  logic              [CHANNELS-1:0]       bad_packet;
  logic              [CHANNELS-1:0]       drop;
  logic              [CHANNELS-1:0]       suppressed;
  logic              [CHANNELS-1:0]       ingest_mismatch;
  kk_rd_req_t                             rd_req;
  kk_rd_rsp_t                             rd_rsp;
  logic                                   sbe;
  logic                                   ded;
  logic                                   buffer_mismatch;

  // upsets of the ingest's SEC-DED words
  event                                   word_upset_start;
  bit                                     word_upset_on;
  int unsigned                            word_upset_cycle;
  int unsigned                            word_upset_channel;
  bit                                     word_upset_rollback;
  logic              [        71:0]       word_upset_mask;
  int unsigned                            word_upset_counted;
  bit                                     word_upset_expected;

  // internal views, used to pick stimulus and to count coverage, never for expected values
  logic              [CHANNELS-1:0][15:0] view_write_ptr;
  logic              [CHANNELS-1:0][ 2:0] view_queue_count;
  logic              [CHANNELS-1:0]       view_rollback_trim;
  kk_code_t          [CHANNELS-1:0]       view_open_code;
  kk_code_t          [CHANNELS-1:0]       view_rollback_code;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_ch
    kk_ch_ingest #(
        .CFG    (CFG),
        .CHANNEL(c)
    ) u_ingest (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .rst_vote_ni (rst_vote_n),
        .frame_en_i  (frame_en),
        .fe_valid_i  (fe_valid[c]),
        .fe_data_i   (fe_data[c]),
        .ctrl_i      (ctrl[c]),
        .suppress_i  (suppress[c]),
        .status_o    (status[c]),
        .wr_valid_o  (wr_valid[c]),
        .wr_req_o    (wr_req[c]),
        .wr_ready_i  (wr_ready[c]),
        .open_o      (open_word[c]),
        .rd_req_i    (rd_req),
        .byp_o       (byp[c]),
        .bad_packet_o(bad_packet[c]),
        .drop_o      (drop[c]),
        .suppressed_o(suppressed[c]),
        .mismatch_o  (ingest_mismatch[c])
    );

    assign view_write_ptr[c] = u_ingest.write_ptr;
    assign view_queue_count[c] = u_ingest.queue_q.count;
    assign view_rollback_trim[c] = u_ingest.rollback && (u_ingest.rollback_trim != '0);
    assign view_open_code[c] = u_ingest.open_code_q;
    assign view_rollback_code[c] = u_ingest.rollback_code_q;

    // flipped bits in the open or roll-back word, forced after the falling edge and released
    // before the next rising edge, which writes back the corrected word
    kk_code_t upset_value;

    always @(word_upset_start) begin
      if (word_upset_channel == c) begin
        if (word_upset_rollback) begin
          upset_value = u_ingest.rollback_code_q ^ word_upset_mask;
          force u_ingest.rollback_code_q = upset_value;
          #2 release u_ingest.rollback_code_q;
        end else begin
          upset_value = u_ingest.open_code_q ^ word_upset_mask;
          force u_ingest.open_code_q = upset_value;
          #2 release u_ingest.open_code_q;
        end
      end
    end
  end

  kk_buf_mgr #(
      .CFG(CFG)
  ) u_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .rst_vote_ni(rst_vote_n),
      .wr_valid_i (wr_valid),
      .wr_req_i   (wr_req),
      .wr_ready_o (wr_ready),
      .open_i     (open_word),
      .rd_req_i   (rd_req),
      .byp_i      (byp),
      .rd_rsp_o   (rd_rsp),
      .sbe_o      (sbe),
      .ded_o      (ded),
      .mismatch_o (buffer_mismatch)
  );

  logic        view_scrub_cancel;
  logic        view_scrub_skip;
  logic        view_scrub_write;
  logic [13:0] view_scrub_index;
  logic [ 1:0] view_scrub_state;
  logic        view_scrub_sbe;
  logic        view_scrub_ded;

  assign view_scrub_cancel = u_buf.write_hit && ((u_buf.scrub_state_q == 2'd2 && u_buf.scrub_sbe)
                                                 || u_buf.scrub_state_q == 2'd3);
  assign view_scrub_skip = u_buf.scrub_state_q == 2'd0 && u_buf.open_hit;
  assign view_scrub_write = u_buf.scrub_write;
  assign view_scrub_index = 14'(u_buf.scrub_index);
  assign view_scrub_state = u_buf.scrub_state_q;
  assign view_scrub_sbe = u_buf.scrub_found && u_buf.scrub_sbe;
  assign view_scrub_ded = u_buf.scrub_found && u_buf.scrub_ded;

  // bank words by hierarchical access
  function automatic logic [71:0] bank_word(int unsigned bank, int unsigned row);
    case (bank)
      0: return u_buf.g_bank[0].u_sram.mem[row];
      1: return u_buf.g_bank[1].u_sram.mem[row];
      2: return u_buf.g_bank[2].u_sram.mem[row];
      default: return u_buf.g_bank[3].u_sram.mem[row];
    endcase
  endfunction

  function automatic void set_bank_word(int unsigned bank, int unsigned row, logic [71:0] value);
    case (bank)
      0: u_buf.g_bank[0].u_sram.mem[row] = value;
      1: u_buf.g_bank[1].u_sram.mem[row] = value;
      2: u_buf.g_bank[2].u_sram.mem[row] = value;
      default: u_buf.g_bank[3].u_sram.mem[row] = value;
    endcase
  endfunction

  // byte p of channel c sits in word c * R/8 + (p mod R) / 8, held in bank (word + c) mod 4
  function automatic int unsigned flat_address(int unsigned channel, logic [15:0] position);
    return channel * REGION_WORDS + (int'(position) % REGION_BYTES) / 8;
  endfunction

  function automatic int unsigned bank_of(int unsigned channel, int unsigned addr);
    return (addr + channel) % 4;
  endfunction

  // state
  tb_random             rng;
  channel_ref           refs             [CHANNELS];
  channel_source        sources          [CHANNELS];
  int unsigned          cycle;
  int unsigned          passed;
  int unsigned          failed;

  // scheduler side: the read pointer now, as driven, and at the end of the last two cycles
  logic          [15:0] read_ptr         [CHANNELS];
  logic          [15:0] read_ptr_driven  [CHANNELS];
  logic          [15:0] read_ptr_end1    [CHANNELS];
  logic          [15:0] read_ptr_end2    [CHANNELS];
  logic          [15:0] visible_at_enable[CHANNELS];
  int unsigned          discard_until    [CHANNELS];
  bit                   discard_on       [CHANNELS];
  int unsigned          clear_at         [CHANNELS];
  bit                   clear_on         [CHANNELS];
  int unsigned          inject_at        [CHANNELS];
  bit                   inject_on        [CHANNELS];
  bit                   inject_idle      [CHANNELS];

  // reader, standing in for the staging engine
  typedef struct {
    int unsigned due;
    int unsigned channel;
    int unsigned addr;
    logic [7:0]  mask;
    logic [63:0] data;
    int unsigned expect_sbe;
    int unsigned expect_ded;
  } expect_t;

  expect_t            expect_q           [          $];
  bit                 reader_on;
  int unsigned        reader_gap;
  int unsigned        reread_share;
  bit                 burst_on;
  int unsigned        burst_channel;
  logic        [15:0] burst_word;
  logic        [15:0] burst_end;
  int unsigned        reader_next;
  bit                 advance_on         [   CHANNELS];
  int unsigned        advance_after      [   CHANNELS];
  logic        [15:0] advance_len        [   CHANNELS];
  int unsigned        response_sbe_mode;
  bit                 hammer_on;
  int unsigned        hammer_channel;
  logic        [15:0] hammer_word;
  bit                 directed_on;
  int unsigned        directed_channel;
  logic        [15:0] directed_word;
  int unsigned        directed_sbe;
  int unsigned        directed_ded;
  int                 last_write         [TOTAL_WORDS];
  bit                 flipped            [TOTAL_WORDS];
  bit                 flip_ahead;

  // coverage
  int unsigned        cov_bypass;
  int unsigned        cov_bank;
  int unsigned        cov_written_before;
  int unsigned        cov_queued_head;
  int unsigned        cov_lap_alias;
  int unsigned        cov_rollback_trim;
  int unsigned        cov_scrub_cancel;
  int unsigned        cov_scrub_skip;
  int unsigned        cov_scrub_write;
  int unsigned        cov_queue_max;
  int unsigned        sbe_count;
  int unsigned        ded_count;
  int unsigned        sbe_found;
  int unsigned        ded_found;

  // each channel's partly filled word from the reference, as a flat word or -1, newest first
  int                 open_history       [   CHANNELS] [OPEN_HISTORY];
  int unsigned        cov_open_met;

  // per-bank round-robin: the channel after the last one granted goes first
  int unsigned        rr_pointer         [          4];

  // Poisoned words as the ingest should hold them. The ingest takes each byte a cycle after the
  // reference, so the reference's step of one cycle is applied at the edge that ends the next.
  bit                 open_poisoned      [   CHANNELS];
  bit                 rollback_poisoned  [   CHANNELS];
  logic        [15:0] open_position      [   CHANNELS];
  bit                 word_poisoned      [TOTAL_WORDS];
  bit                 fresh_open         [   CHANNELS];
  bit                 fresh_rollback     [   CHANNELS];
  bit                 step_store         [   CHANNELS];
  bit                 step_commit        [   CHANNELS];
  bit                 step_rollback      [   CHANNELS];
  logic        [15:0] step_position      [   CHANNELS];
  logic        [15:0] step_pointer       [   CHANNELS];
  bit                 step_shorten       [   CHANNELS];
  logic        [15:0] step_base          [   CHANNELS];

  // Suppression pairs. A register access in cycle w is driven from cycle w + 1 and applies to a
  // length byte in cycle w, so the pair planned while the reference takes the bytes of a cycle is
  // driven in the next one. Scripted writes wait for a given byte of a channel's stream.
  typedef struct {
    int unsigned  at_byte;
    kk_suppress_t value;
  } suppress_write_t;

  kk_suppress_t                         suppress_next   [CHANNELS];
  suppress_write_t                      suppress_writes [CHANNELS] [$];
  bit                                   write_pending   [CHANNELS];
  kk_suppress_t                         write_value     [CHANNELS];
  int unsigned                          suppress_rate;
  int unsigned                          script_commit   [CHANNELS];

  // commit pointer growth that the reference expects in this cycle, for the assertions
  logic            [CHANNELS-1:0]       armed;
  logic            [CHANNELS-1:0][15:0] growth;
  logic            [CHANNELS-1:0]       removal_due;
  int unsigned                          cov_advance;
  int unsigned                          cov_removal_due;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) $error("plan %0d cycle %0d: %s", PLAN, cycle, what);
    end
  endfunction

  function automatic void reset_channel(int unsigned c);
    refs[c].reset();
    read_ptr[c] = '0;
    read_ptr_end1[c] = '0;
    read_ptr_end2[c] = '0;
    visible_at_enable[c] = '0;
    advance_on[c] = 1'b0;
    for (int unsigned k = 0; k < OPEN_HISTORY; k++) open_history[c][k] = -1;
    step_store[c] = 1'b0;
    step_commit[c] = 1'b0;
    step_rollback[c] = 1'b0;
    step_position[c] = '0;
    step_pointer[c] = '0;
    step_shorten[c] = 1'b0;
    step_base[c] = '0;
  endfunction

  // check bit j covers the data bits whose column has bit j set
  logic [63:0] syndrome_mask[8];

  function automatic logic [7:0] code_syndrome(logic [71:0] code);
    logic [7:0] syndrome;
    for (int unsigned j = 0; j < 8; j++)
    syndrome[j] = code[64+j] ^ (^(code[63:0] & syndrome_mask[j]));
    return syndrome;
  endfunction

  function automatic void reset_poison(int unsigned c);
    open_poisoned[c] = 1'b0;
    rollback_poisoned[c] = 1'b0;
    open_position[c] = '0;
  endfunction

  // Syndrome of a word read in this cycle. The open word is served by the ingest while it is less
  // than a region ahead of the read pointer, and a flip forced in the request's cycle is seen.
  function automatic logic [7:0] read_syndrome(int unsigned c, int unsigned addr);
    logic [12:0] lead;
    logic [ 7:0] syndrome;
    lead = open_position[c][15:3] - read_ptr_driven[c][15:3];
    if (flat_address(c, open_position[c]) != addr || 32'(lead) >= REGION_WORDS) begin
      return word_poisoned[addr] ? POISON_SYNDROME : '0;
    end
    syndrome = open_poisoned[c] ? POISON_SYNDROME : '0;
    if (word_upset_on && cycle == word_upset_cycle && word_upset_channel == c
        && !word_upset_rollback) begin
      syndrome ^= code_syndrome(word_upset_mask);
    end
    return syndrome;
  endfunction

  // The edge that ends this cycle: a forced flip, then the byte the reference took a cycle ago,
  // then a clear. A new double-bit upset poisons its word whatever the edge writes into it.
  function automatic void poison_cycle();
    logic [7:0] syndrome;
    bit         poisoned;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      fresh_open[c] = 1'b0;
      fresh_rollback[c] = 1'b0;
      if (word_upset_on && cycle == word_upset_cycle && word_upset_channel == c) begin
        poisoned = word_upset_rollback ? rollback_poisoned[c] : open_poisoned[c];
        syndrome = (poisoned ? POISON_SYNDROME : '0) ^ code_syndrome(word_upset_mask);
        word_upset_expected = syndrome != '0 && syndrome != POISON_SYNDROME;
        poisoned = syndrome != '0 && !secded_correctable(syndrome);
        if (word_upset_rollback) begin
          rollback_poisoned[c] = poisoned;
          fresh_rollback[c] = poisoned && word_upset_expected;
        end else begin
          open_poisoned[c] = poisoned;
          fresh_open[c] = poisoned && word_upset_expected;
        end
      end

      if (step_rollback[c]) begin
        open_poisoned[c] = rollback_poisoned[c];
      end else if (step_shorten[c]) begin
        // the header goes over the roll-back copy, and a word that it completes is queued again
        open_poisoned[c] = step_base[c][2:0] == 3'd0 ? 1'b0 : rollback_poisoned[c];
        if (step_pointer[c][15:3] != step_base[c][15:3]) begin
          word_poisoned[flat_address(c, step_base[c])] = open_poisoned[c];
        end
        rollback_poisoned[c] = open_poisoned[c];
      end else if (step_commit[c]) begin
        rollback_poisoned[c] = open_poisoned[c];
      end else if (step_store[c]) begin
        if (step_position[c][2:0] == 3'd0) open_poisoned[c] = 1'b0;
        if (step_position[c][2:0] == 3'd7) begin
          word_poisoned[flat_address(c, step_position[c])] = open_poisoned[c];
        end
      end
      open_position[c] = step_pointer[c];
      if (ctrl[c].clear) reset_poison(c);
      if (fresh_open[c]) open_poisoned[c] = 1'b1;
      if (fresh_rollback[c]) rollback_poisoned[c] = 1'b1;
    end
  endfunction

  // Both words of every channel hold the syndrome that the reference gives them. The checks that
  // run in every cycle format their message only on a mismatch, to save simulation time.
  function automatic void check_poison();
    bit ok;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      if (word_upset_on && cycle == word_upset_cycle && word_upset_channel == c) continue;
      ok = code_syndrome(view_open_code[c]) == (open_poisoned[c] ? POISON_SYNDROME : '0);
      check(ok, ok ? "" : $sformatf(
            "channel %0d open word syndrome %h, expected %0s",
            c,
            code_syndrome(
                view_open_code[c]
            ),
            open_poisoned[c] ? "poisoned" : "clean"
            ));
      ok = code_syndrome(view_rollback_code[c]) == (rollback_poisoned[c] ? POISON_SYNDROME : '0);
      check(ok, ok ? "" : $sformatf(
            "channel %0d roll-back word syndrome %h, expected %0s",
            c,
            code_syndrome(
                view_rollback_code[c]
            ),
            rollback_poisoned[c] ? "poisoned" : "clean"
            ));
    end
  endfunction

  // expected bytes of one word: those between the read pointer and the visible commit pointer
  function automatic void expect_word(int unsigned c, logic [15:0] word, int unsigned sbe_mode,
                                      int unsigned ded_mode);
    expect_t        entry;
    logic    [15:0] position;
    logic    [15:0] committed;
    logic    [ 7:0] syndrome;

    committed = visible_at_enable[c] - read_ptr_driven[c];
    entry.due = cycle + READ_LATENCY;
    entry.channel = c;
    entry.addr = flat_address(c, {word[12:0], 3'b000});
    entry.mask = '0;
    entry.data = '0;
    for (int k = 0; k < 8; k++) begin
      position = {word[12:0], 3'b000} + 16'(k);
      if (16'(position - read_ptr_driven[c]) < committed) begin
        entry.mask[7-k] = 1'b1;
        entry.data[(7-k)*8+:8] = refs[c].stream[position];
      end
    end
    syndrome = read_syndrome(c, entry.addr);
    if (syndrome != '0 && secded_correctable(syndrome)) begin
      if (sbe_mode != FLAG_ANY) sbe_mode = FLAG_SET;
    end else if (syndrome != '0) begin
      ded_mode = FLAG_SET;
      if (sbe_mode != FLAG_ANY) sbe_mode = FLAG_CLEAR;
    end
    entry.expect_sbe = sbe_mode;
    entry.expect_ded = ded_mode;
    expect_q.push_back(entry);

    rd_req.valid = 1'b1;
    rd_req.channel = kk_ch_t'(c);
    rd_req.addr = kk_waddr_t'(entry.addr);

    // how the word is held in this cycle
    if (wr_valid[c] && int'(wr_req[c].addr) == int'(entry.addr)) cov_queued_head++;
    if (last_write[entry.addr] == int'(cycle) - 1) cov_written_before++;
    if (open_word[c].open_valid && int'(open_word[c].open_addr) == int'(entry.addr)
        && view_write_ptr[c][15:3] != word[12:0]) begin
      cov_lap_alias++;
    end
  endfunction

  function automatic bit reader_eligible(int unsigned c);
    return !advance_on[c] && read_ptr_driven[c] == read_ptr[c] && !discard_on[c] && !clear_on[c]
        && visible_at_enable[c] != read_ptr_driven[c];
  endfunction

  // bursts of up to 128 bytes from the read pointer, which advances at a later frame enable
  function automatic void drive_reader();
    int unsigned c;
    logic [15:0] committed;
    logic [15:0] length;

    rd_req = '0;
    if (directed_on) begin
      expect_word(directed_channel, directed_word, directed_sbe, directed_ded);
      directed_on = 1'b0;
      return;
    end
    if (hammer_on) begin
      expect_word(hammer_channel, hammer_word, response_sbe_mode, FLAG_CLEAR);
      return;
    end
    if (!reader_on) return;

    if (!burst_on && rng.below(100) >= reader_gap) begin
      for (int unsigned k = 0; k < CHANNELS; k++) begin
        c = (reader_next + k) % CHANNELS;
        if (reader_eligible(c)) begin
          committed = visible_at_enable[c] - read_ptr_driven[c];
          length = (PLAN == PLAN_CONGESTION) ? 16'(MAX_BURST) : 16'(1 + rng.below(MAX_BURST));
          if (length > committed) length = committed;
          burst_on = 1'b1;
          burst_channel = c;
          burst_word = read_ptr_driven[c] >> 3;
          burst_end = read_ptr_driven[c] + length;
          advance_len[c] = length;
          reader_next = (c + 1) % CHANNELS;
          break;
        end
      end
    end

    if (burst_on) begin
      c = burst_channel;
      expect_word(c, burst_word, response_sbe_mode, FLAG_CLEAR);
      burst_word = burst_word + 16'd1;
      if (16'({burst_word[12:0], 3'b000} - read_ptr_driven[c])
          >= 16'(burst_end - read_ptr_driven[c])) begin
        burst_on = 1'b0;
        advance_on[c] = 1'b1;
        advance_after[c] = cycle;
      end
    end else if (rng.below(100) < reread_share) begin
      c = rng.below(CHANNELS);
      committed = visible_at_enable[c] - read_ptr_driven[c];
      if (committed != 0 && !discard_on[c] && !clear_on[c]) begin
        if (committed > 16'(MAX_BURST)) committed = 16'(MAX_BURST);
        length = 16'(rng.below(int'(committed)));
        expect_word(c, 16'(read_ptr_driven[c] + length) >> 3, response_sbe_mode, FLAG_CLEAR);
      end
    end
  endfunction

  // one cycle: drive at the falling edge, sample just before the rising edge, then step the reference
  function automatic void drive_cycle();
    byte unsigned data;

    frame_en = (cycle % FRAME) == 0;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      read_ptr_driven[c] = read_ptr[c];
      armed[c] = cycle != 0 && !clear_on[c];
      refs[c].update_visible(cycle);
      growth[c] = refs[c].visible_step;
      removal_due[c] = refs[c].removed_due;
      suppress[c] = suppress_next[c];
      discard_on[c] = discard_until[c] >= cycle && discard_until[c] != 0;
      clear_on[c] = clear_at[c] == cycle && clear_at[c] != 0;
    end

    if (frame_en) begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        visible_at_enable[c] = refs[c].visible;
        if (advance_on[c] && advance_after[c] < cycle) begin
          read_ptr[c]   = read_ptr[c] + advance_len[c];
          advance_on[c] = 1'b0;
        end
        if (clear_on[c]) begin
          read_ptr[c] = '0;
          advance_on[c] = 1'b0;
          visible_at_enable[c] = '0;
          if (burst_on && burst_channel == c) burst_on = 1'b0;
        end
      end
    end

    for (int unsigned c = 0; c < CHANNELS; c++) begin
      ctrl[c].read_ptr = read_ptr_driven[c];
      ctrl[c].discard = discard_on[c];
      ctrl[c].clear = clear_on[c];

      if (inject_on[c] && inject_at[c] == cycle) begin
        sources[c].queue.delete();
        if (inject_idle[c]) sources[c].idles(1);
        sources[c].random_packet(1 + rng.below(12), 1'b0);
        sources[c].window = 0;
        sources[c].force_next = 1'b1;
        inject_on[c] = 1'b0;
      end
      fe_valid[c] = sources[c].next(cycle, data);
      fe_data[c]  = data;
    end

    drive_reader();
  endfunction

  // single-bit upset in the old contents of the word two ahead of a word just written
  function automatic void flip_ahead_of(int unsigned c, int unsigned addr);
    int unsigned target;
    int unsigned bank;
    int unsigned row;
    target = c * REGION_WORDS + (addr - c * REGION_WORDS + 2) % REGION_WORDS;
    if (flipped[target]) return;
    bank = bank_of(c, target);
    row  = target / 4;
    set_bank_word(bank, row, bank_word(bank, row) ^ (72'd1 << rng.below(72)));
    flipped[target] = 1'b1;
  endfunction

  function automatic void check_events(int unsigned c);
    bit expect_suppressed;

    if (bad_packet[c]) begin
      check(refs[c].bad_events.size() != 0 && refs[c].bad_events[0] + 2 >= cycle, $sformatf(
            "channel %0d bad-packet event without a bad packet", c));
      if (refs[c].bad_events.size() != 0) void'(refs[c].bad_events.pop_front());
    end
    if (refs[c].bad_events.size() != 0) begin
      check(refs[c].bad_events[0] + 2 >= cycle, $sformatf("channel %0d bad packet not reported", c
            ));
    end
    if (drop[c]) begin
      check(refs[c].drop_events.size() != 0 && refs[c].drop_events[0] + 2 >= cycle, $sformatf(
            "channel %0d drop event without a dropped packet", c));
      if (refs[c].drop_events.size() != 0) void'(refs[c].drop_events.pop_front());
    end
    if (refs[c].drop_events.size() != 0) begin
      check(refs[c].drop_events[0] + 2 >= cycle, $sformatf("channel %0d drop not reported", c));
    end

    expect_suppressed = refs[c].suppress_events.size() != 0
        && refs[c].suppress_events[0] + 1 == cycle;
    check(suppressed[c] == expect_suppressed, suppressed[c] == expect_suppressed ? "" : $sformatf(
          "channel %0d suppressed event %b, expected %b", c, suppressed[c], expect_suppressed));
    while (refs[c].suppress_events.size() != 0 && refs[c].suppress_events[0] + 1 <= cycle) begin
      void'(refs[c].suppress_events.pop_front());
    end
  endfunction

  function automatic void check_response();
    expect_t entry;
    bit      ok;

    if (expect_q.size() == 0 || expect_q[0].due != cycle) begin
      check(!rd_rsp.valid, "read response without a request");
      return;
    end
    entry = expect_q.pop_front();
    check(rd_rsp.valid, "read response missing");
    if (entry.expect_ded != FLAG_ANY) begin
      check(rd_rsp.ded == (entry.expect_ded == FLAG_SET), $sformatf(
            "read of word %0d: ded %b", entry.addr, rd_rsp.ded));
    end
    if (entry.expect_sbe != FLAG_ANY) begin
      check(rd_rsp.sbe == (entry.expect_sbe == FLAG_SET), $sformatf(
            "read of word %0d: sbe %b", entry.addr, rd_rsp.sbe));
    end
    if (entry.expect_ded == FLAG_SET) return;
    for (int k = 0; k < 8; k++) begin
      if (entry.mask[k]) begin
        ok = rd_rsp.data[k*8+:8] == entry.data[k*8+:8];
        check(ok, ok ? "" : $sformatf(
              "channel %0d word %0d byte %0d: read %h, expected %h",
              entry.channel,
              entry.addr,
              7 - k,
              rd_rsp.data[k*8+:8],
              entry.data[k*8+:8]
              ));
      end
    end
  endfunction

  // a staging read takes its bank, then one write per bank in round-robin order
  function automatic void check_arbitration();
    logic        [CHANNELS-1:0] expected;
    int unsigned                read_bank;
    int unsigned                c;

    expected  = '0;
    read_bank = rd_req.valid ? bank_of(32'(rd_req.channel), 32'(rd_req.addr)) : 4;
    for (int unsigned b = 0; b < 4; b++) begin
      if (b == read_bank) continue;
      for (int unsigned k = 0; k < CHANNELS; k++) begin
        c = (rr_pointer[b] + k) % CHANNELS;
        if (wr_valid[c] && bank_of(c, 32'(wr_req[c].addr)) == b) begin
          expected[c]   = 1'b1;
          rr_pointer[b] = (c + 1) % CHANNELS;
          break;
        end
      end
    end
    check(wr_ready == expected, wr_ready == expected ? "" : $sformatf(
          "write grants %h, expected %h", wr_ready, expected));
  endfunction

  // The flat word that channel c has held partly filled in each of the last cycles, or -1. The
  // window spans the ingest's pipeline, so only a word open for all of it must be skipped.
  function automatic int steady_open_word(int unsigned c);
    for (int unsigned k = 1; k < OPEN_HISTORY; k++) begin
      if (open_history[c][k] != open_history[c][0]) return -1;
    end
    return open_history[c][0];
  endfunction

  function automatic bit row_open(int unsigned bank, int unsigned row);
    int word;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      word = steady_open_word(c);
      if (word >= 0 && bank_of(c, word) == bank && word / 4 == row) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a scrub read reaching a bank never takes a row with an open word
  function automatic void check_scrub_rows();
    for (int unsigned b = 0; b < 4; b++) begin
      if (u_buf.cmd_q[b].req && u_buf.cmd_q[b].scrub && !u_buf.cmd_q[b].we) begin
        check(!row_open(b, int'(u_buf.cmd_q[b].row)), $sformatf(
              "scrub read of bank %0d row %0d, which holds an open word", b, u_buf.cmd_q[b].row));
      end
    end
    if (view_scrub_state == 2'd0 && row_open(view_scrub_index % 4, view_scrub_index / 4)) begin
      cov_open_met++;
    end
  endfunction

  function automatic void update_open_history();
    logic [15:0] position;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      for (int unsigned k = OPEN_HISTORY - 1; k > 0; k--) open_history[c][k] = open_history[c][k-1];
      position = refs[c].write_pointer();
      open_history[c][0] = position[2:0] != 3'd0 ? int'(flat_address(c, position)) : -1;
    end
  endfunction

  function automatic void check_cycle();
    bit                  expect_request;
    logic [CHANNELS-1:0] expect_mismatch;
    bit                  ok;

    for (int unsigned c = 0; c < CHANNELS; c++) begin
      ok = status[c].commit_ptr == refs[c].visible;
      check(ok, ok ? "" : $sformatf(
            "channel %0d commit pointer %h, expected %h", c, status[c].commit_ptr, refs[c].visible
            ));
      expect_request = frame_en && (refs[c].visible != refs[c].visible_last_enable);
      ok = status[c].request == expect_request;
      check(ok, ok ? "" : $sformatf(
            "channel %0d request %b, expected %b", c, status[c].request, expect_request));
      if (frame_en) refs[c].visible_last_enable = refs[c].visible;
      check_events(c);
      if (armed[c] && growth[c] != '0) cov_advance++;
      if (armed[c] && removal_due[c]) cov_removal_due++;

      if (32'(view_queue_count[c]) > cov_queue_max) cov_queue_max = 32'(view_queue_count[c]);
      if (view_rollback_trim[c]) cov_rollback_trim++;
      if (wr_valid[c] && wr_ready[c]) begin
        last_write[int'(wr_req[c].addr)] = int'(cycle);
        flipped[int'(wr_req[c].addr)] = 1'b0;
        if (flip_ahead) flip_ahead_of(c, 32'(wr_req[c].addr));
      end
    end

    check_response();
    check_arbitration();

    // path taken by the request of the previous cycle
    foreach (expect_q[i]) begin
      if (expect_q[i].due == cycle + READ_LATENCY - 1) begin
        if (byp[expect_q[i].channel].hit) cov_bypass++;
        else cov_bank++;
      end
    end

    if (view_scrub_cancel) cov_scrub_cancel++;
    if (view_scrub_skip) cov_scrub_skip++;
    if (view_scrub_write) cov_scrub_write++;
    if (sbe) sbe_count++;
    if (ded) ded_count++;
    if (view_scrub_sbe) sbe_found++;
    if (view_scrub_ded) ded_found++;
    if (rd_rsp.valid && rd_rsp.sbe) sbe_found++;
    if (rd_rsp.valid && rd_rsp.ded) ded_found++;
    // a flipped word counts in the cycle after its upset unless it is left poisoned by a flip
    // to syndrome 0x03, and nothing else disagrees
    expect_mismatch = '0;
    if (word_upset_on && cycle == word_upset_cycle + 1) begin
      expect_mismatch[word_upset_channel] = word_upset_expected;
      if (ingest_mismatch[word_upset_channel]) word_upset_counted++;
      word_upset_on = 1'b0;
    end
    ok = ingest_mismatch == expect_mismatch;
    check(ok, ok ? "" : $sformatf(
          "ingest disagreement %h, expected %h", ingest_mismatch, expect_mismatch));
    check(!buffer_mismatch, "voted copies of the buffer manager disagree");
    check_scrub_rows();
    check_poison();
  endfunction

  // register writes whose access is in this cycle: random ones, then those of the scenarios
  function automatic void suppress_writes_cycle();
    kk_keep_t    keep;
    int unsigned c;

    if (suppress_rate != 0 && rng.below(1000) < suppress_rate) begin
      if (rng.below(2) == 0) begin
        keep = kk_keep_t'(rng.below(4));
        for (int unsigned k = 0; k < CHANNELS; k++) suppress_next[k].keep = keep;
      end else begin
        c = rng.below(CHANNELS);
        suppress_next[c].enable = rng.below(4) != 0;
      end
    end

    for (int unsigned k = 0; k < CHANNELS; k++) begin
      if (write_pending[k]) begin
        suppress_next[k] = write_value[k];
        write_pending[k] = 1'b0;
      end
      while (fe_valid[k] && suppress_writes[k].size() != 0
             && suppress_writes[k][0].at_byte == sources[k].sent - 1) begin
        suppress_next[k] = suppress_writes[k].pop_front().value;
      end
    end
  endfunction

  function automatic void model_cycle();
    logic        [15:0] pointer_before;
    logic        [15:0] commit_before;
    int unsigned        commits;
    int unsigned        bads;
    int unsigned        removals;
    int unsigned        shortenings;

    poison_cycle();
    suppress_writes_cycle();
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      pointer_before = refs[c].write_pointer();
      commit_before = refs[c].commit;
      commits = refs[c].commit_total;
      bads = refs[c].bad_total;
      removals = refs[c].removed_total;
      shortenings = refs[c].shortened_total;
      if (fe_valid[c] && !ctrl[c].discard && !ctrl[c].clear) begin
        refs[c].receive(fe_data[c], cycle, read_ptr_end2[c], suppress_next[c].enable,
                        int'(suppress_next[c].keep));
      end
      if (ctrl[c].clear) begin
        reset_channel(c);
      end else begin
        read_ptr_end2[c] = read_ptr_end1[c];
        read_ptr_end1[c] = read_ptr[c];
        step_store[c] = refs[c].write_pointer() == pointer_before + 16'd1;
        step_commit[c] = refs[c].commit_total != commits;
        step_rollback[c] = refs[c].bad_total != bads || refs[c].removed_total != removals;
        step_shorten[c] = refs[c].shortened_total != shortenings;
        step_base[c] = commit_before;
        step_position[c] = pointer_before;
        step_pointer[c] = refs[c].write_pointer();
      end
    end
    update_open_history();
  endfunction

  // the cycle engine; scenarios wait for cycle_done and change its state in between
  event cycle_done;
  bit   engine_on;

  always @(negedge clk_i) begin
    if (engine_on) begin
      drive_cycle();
      if (word_upset_on && cycle == word_upset_cycle)->word_upset_start;
      #(HALF_PERIOD - 1);
      check_cycle();
      model_cycle();
      cycle++;
      ->cycle_done;
    end
  end

  task automatic step();
    @(cycle_done);
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) step();
  endtask

  // reset in mid-traffic; the byte streams carry on into cycle 0
  task automatic apply_reset(int unsigned hold);
    @(posedge clk_i);
    #2;
    engine_on = 1'b0;
    armed = '0;
    rst_n = '0;
    rst_vote_n = 1'b0;
    fe_valid = '0;
    rd_req = '0;
    repeat (hold) @(posedge clk_i);
    #1;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      reset_channel(c);
      reset_poison(c);
      read_ptr_driven[c] = '0;
      discard_until[c] = 0;
      clear_at[c] = 0;
      inject_on[c] = 1'b0;
      sources[c].window = 0;
    end
    expect_q.delete();
    burst_on = 1'b0;
    directed_on = 1'b0;
    hammer_on = 1'b0;
    word_upset_on = 1'b0;
    for (int unsigned b = 0; b < 4; b++) rr_pointer[b] = 0;
    sbe_count = sbe_found;
    ded_count = ded_found;
    cycle = 0;
    for (int unsigned a = 0; a < TOTAL_WORDS; a++) last_write[a] = -10;
    rst_n = '1;
    rst_vote_n = 1'b1;
    engine_on = 1'b1;
  endtask

  // channel reset as the scheduler drives it: discard, then clear at a frame enable
  function automatic int unsigned next_enable(int unsigned after);
    return ((after + FRAME) / FRAME) * FRAME;
  endfunction

  function automatic void schedule_clear(int unsigned c, int unsigned lead, bit inject, bit idle);
    int unsigned at;
    at = next_enable(cycle + lead);
    discard_until[c] = at;
    clear_at[c] = at;
    inject_on[c] = inject;
    inject_at[c] = at + 1;
    inject_idle[c] = idle;
  endfunction

  task automatic wait_cleared(int unsigned c);
    while (cycle <= clear_at[c]) step();
  endtask

  task automatic wait_quiet(int unsigned cycles);
    bit busy;
    for (int unsigned c = 0; c < CHANNELS; c++) sources[c].mode = TX_OFF;
    for (int unsigned limit = 0; limit < 20000; limit++) begin
      busy = 1'b0;
      for (int unsigned c = 0; c < CHANNELS; c++) busy |= sources[c].queue.size() != 0;
      if (!busy) break;
      step();
    end
    run(cycles);
  endtask

  task automatic set_traffic(int unsigned mode, int unsigned rate_low, int unsigned rate_span);
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      sources[c].mode = mode;
      sources[c].rate = rate_low + rng.below(rate_span + 1);
    end
  endtask

  task automatic read_one(int unsigned c, logic [15:0] word, int unsigned sbe_mode,
                          int unsigned ded_mode);
    directed_on = 1'b1;
    directed_channel = c;
    directed_word = word;
    directed_sbe = sbe_mode;
    directed_ded = ded_mode;
    run(READ_LATENCY + 2);
  endtask

  // upsets in a committed bank word: one data bit, one check bit, then two bits
  task automatic upset_tests();
    int unsigned        c;
    int unsigned        addr;
    int unsigned        bank;
    int unsigned        row;
    logic        [15:0] word;
    logic        [71:0] original;
    logic        [71:0] upset;
    int unsigned        events_before;
    bit                 found;
    int unsigned        pass_limit;
    int unsigned        low;
    int unsigned        high;

    reader_on = 1'b0;
    run(10);
    pass_limit = 8 * TOTAL_WORDS;

    for (int unsigned trial = 0; trial < 3; trial++) begin
      found = 1'b0;
      for (int unsigned k = 0; k < CHANNELS && !found; k++) begin
        c = (trial * 7 + k) % CHANNELS;
        word = (read_ptr[c] + 16'd7) >> 3;
        if (16'({word[12:0], 3'b000} + 16'd8 - read_ptr[c]) <= 16'(refs[c].visible - read_ptr[c])
            && (int'(view_write_ptr[c][15:3]) % REGION_WORDS) != (int'(word[12:0]) % REGION_WORDS))
        begin
          found = 1'b1;
        end
      end
      check(found, "no committed bank word for the upset test");
      if (!found) continue;

      addr = flat_address(c, {word[12:0], 3'b000});
      bank = bank_of(c, addr);
      row = addr / 4;
      original = bank_word(bank, row);

      if (trial < 2) begin
        upset = original ^ (72'd1 << (trial == 0 ? rng.below(64) : 64 + rng.below(8)));
        events_before = sbe_count;
        set_bank_word(bank, row, upset);
        read_one(c, word, FLAG_SET, FLAG_CLEAR);
        for (int unsigned n = 0; n < pass_limit && bank_word(bank, row) != original; n++) step();
        check(bank_word(bank, row) == original, "scrub did not write back the corrected word");
        run(4);
        check(sbe_count - events_before == 2, $sformatf(
              "single-bit upset counted %0d times, expected 2", sbe_count - events_before));
      end else begin
        low = rng.below(72);
        high = (low + 1 + rng.below(71)) % 72;
        upset = original ^ (72'd1 << low) ^ (72'd1 << high);
        events_before = ded_count;
        set_bank_word(bank, row, upset);
        read_one(c, word, FLAG_CLEAR, FLAG_SET);
        for (int unsigned n = 0; n < pass_limit && ded_count - events_before < 2; n++) step();
        check(ded_count - events_before == 2, $sformatf(
              "double-bit upset counted %0d times, expected 2", ded_count - events_before));
        check(bank_word(bank, row) == upset, "scrub changed a double-bit word");
        set_bank_word(bank, row, original);
        read_one(c, word, FLAG_CLEAR, FLAG_CLEAR);
      end
    end
    reader_on = 1'b1;
  endtask

  task automatic upset_word(int unsigned c, bit rollback, logic [71:0] mask, int unsigned lead);
    int unsigned counted_before;
    word_upset_channel = c;
    word_upset_rollback = rollback;
    word_upset_mask = mask;
    word_upset_cycle = cycle + lead;
    word_upset_on = 1'b1;
    counted_before = word_upset_counted;
    while (word_upset_on) step();
    check(word_upset_counted == counted_before + 32'(word_upset_expected), $sformatf(
          "channel %0d %s word upset counted %0d times, expected %0d",
          c,
          rollback ? "roll-back" : "open",
          word_upset_counted - counted_before,
          word_upset_expected
          ));
  endtask

  // Seven committed bytes in the open word, one bit of them flipped in the open word or in the
  // roll-back word, then a bad packet when the roll-back word is hit, then a good one. The whole
  // word must read back exactly.
  task automatic word_upset_case(bit rollback);
    int unsigned c;
    int unsigned limit;
    int unsigned bad_before;

    script_start(c);
    sources[c].random_packet(6, 1'b0);
    sources[c].idles(8);
    if (rollback) begin
      sources[c].random_packet(1, 1'b1);
      sources[c].idles(8);
    end
    sources[c].random_packet(20, 1'b0);

    bad_before = refs[c].bad_total;
    limit = 0;
    while (refs[c].commit != 16'd7 && limit < 200) begin
      step();
      limit++;
    end
    check(limit < 200, "first packet of the word upset case not committed");
    upset_word(c, rollback, 72'd1 << (8 + rng.below(56)), 3);
    check(refs[c].commit == 16'd7, "word upset came after the next packet");

    while (sources[c].queue.size() != 0) step();
    run(2 * FRAME + 4);
    check(refs[c].commit == 16'd28, "packet after the word upset not committed");
    check(refs[c].bad_total - bad_before == 32'(rollback), "roll-back of the word upset case");
    read_one(c, 16'd0, FLAG_CLEAR, FLAG_CLEAR);
    read_one(c, 16'd1, FLAG_CLEAR, FLAG_CLEAR);
    sources[c].mode = TX_RANDOM;
    reader_on = 1'b1;
  endtask

  // Single and double flips of either word under random traffic. A double flip of two check bits
  // leaves the data intact but poisons the word. A channel with a poisoned word is not hit again,
  // because a second upset of one word is outside the single-upset model.
  task automatic word_upset_traffic(int unsigned count);
    logic        [71:0] mask;
    int unsigned        low;
    int unsigned        c;
    for (int unsigned n = 0; n < count; n++) begin
      if (n % 4 == 3) begin
        low  = rng.below(8);
        mask = (72'd1 << (64 + low)) | (72'd1 << (64 + (low + 1 + rng.below(7)) % 8));
      end else begin
        mask = 72'd1 << rng.below(72);
      end
      c = rng.below(CHANNELS);
      for (
          int unsigned k = 0; k < CHANNELS && (open_poisoned[c] || rollback_poisoned[c]); k++
      ) begin
        c = (c + 1) % CHANNELS;
      end
      upset_word(c, rng.below(2) != 0, mask, 1 + rng.below(20));
    end
  endtask

  // two data bits in bytes first_byte to last_byte of a word, never the poison syndrome itself
  function automatic logic [71:0] double_mask(int unsigned first_byte, int unsigned last_byte);
    int unsigned low;
    int unsigned span;
    int unsigned first;
    int unsigned second;
    low  = 56 - 8 * last_byte;
    span = 8 * (last_byte - first_byte + 1);
    do begin
      first  = low + rng.below(span);
      second = low + rng.below(span);
    end while (first == second || (secded_column(
        first
    ) ^ secded_column(
        second
    )) == POISON_SYNDROME);
    return (72'd1 << first) | (72'd1 << second);
  endfunction

  // an emptied channel under a scripted stream, with the reader stopped
  task automatic script_start(output int unsigned c);
    reader_on = 1'b0;
    run(READ_LATENCY + 2);
    c = rng.below(CHANNELS);
    schedule_clear(c, 2, 1'b0, 1'b0);
    wait_cleared(c);
    sources[c].mode = TX_SCRIPT;
    sources[c].rate = 1000;
    sources[c].queue.delete();
    sources[c].idles(1);
  endtask

  task automatic script_finish(int unsigned c, logic [15:0] commit);
    while (sources[c].queue.size() != 0) step();
    run(2 * FRAME + 4);
    check(refs[c].commit == commit, $sformatf(
          "channel %0d committed %0d bytes, expected %0d", c, refs[c].commit, commit));
    while (wr_valid[c]) step();
    run(2);
  endtask

  // stops the stream once the reference has the given write and commit pointers
  task automatic hold_at(int unsigned c, logic [15:0] position, logic [15:0] commit);
    int unsigned limit;
    limit = 0;
    while (!(refs[c].write_pointer() == position && refs[c].commit == commit) && limit < 400) begin
      step();
      limit++;
    end
    check(limit < 400, $sformatf("channel %0d never reached byte %0d", c, position));
    sources[c].rate = 0;
    run(4);
  endtask

  // a bank word against the syndrome and the committed bytes with the given flips
  function automatic void check_bank_word(int unsigned c, int unsigned word, logic [7:0] syndrome,
                                          logic [63:0] flips);
    int unsigned        addr;
    logic        [71:0] code;
    logic        [63:0] expected;
    addr = flat_address(c, 16'(8 * word));
    code = bank_word(bank_of(c, addr), addr / 4);
    for (int unsigned k = 0; k < 8; k++) begin
      expected[(7-k)*8+:8] = refs[c].stream[16'(8*word+k)];
    end
    expected ^= flips;
    check(code_syndrome(code) == syndrome, $sformatf(
          "channel %0d bank word %0d: syndrome %h, expected %h",
          c,
          word,
          code_syndrome(
              code
          ),
          syndrome
          ));
    check(code[63:0] == expected, $sformatf(
          "channel %0d bank word %0d: data %h, expected %h", c, word, code[63:0], expected));
  endfunction

  task automatic read_open(int unsigned c, logic [15:0] word, int unsigned ded_mode);
    int unsigned bypass_before;
    check(open_word[c].open_valid && int'(open_word[c].open_addr) == int'(flat_address(
          c, {word[12:0], 3'b000})), $sformatf("channel %0d word %0d not open", c, word));
    bypass_before = cov_bypass;
    read_one(c, word, FLAG_CLEAR, ded_mode);
    check(cov_bypass != bypass_before, $sformatf(
          "channel %0d word %0d not served by the ingest", c, word));
  endtask

  // Two data bits of word 1 flipped while the second packet is written into it. The word is read
  // through the bypass before it completes and from its bank after, and the first byte of word 2
  // leaves the open word clean.
  task automatic poison_open_case();
    int unsigned        c;
    logic        [71:0] mask;

    script_start(c);
    sources[c].random_packet(10, 1'b0);
    sources[c].idles(8);
    sources[c].random_packet(20, 1'b0);
    hold_at(c, 16'd13, 16'd11);
    mask = double_mask(0, 2);
    upset_word(c, 1'b0, mask, 1);
    check(word_upset_expected, "double flip of the open word not counted by the reference");
    run(2);
    read_open(c, 16'd1, FLAG_SET);
    read_one(c, 16'd0, FLAG_CLEAR, FLAG_CLEAR);

    sources[c].rate = 1000;
    script_finish(c, 16'd32);
    check_bank_word(c, 0, '0, '0);
    check_bank_word(c, 1, POISON_SYNDROME, mask[63:0]);
    check_bank_word(c, 2, '0, '0);
    check_bank_word(c, 3, '0, '0);
    read_one(c, 16'd1, FLAG_CLEAR, FLAG_SET);
    read_one(c, 16'd2, FLAG_CLEAR, FLAG_CLEAR);
    read_one(c, 16'd3, FLAG_CLEAR, FLAG_CLEAR);
    sources[c].mode = TX_RANDOM;
    reader_on = 1'b1;
  endtask

  // the open word poisoned in mid-packet and copied by the commit, so that a roll-back restores it
  task automatic poison_commit_case();
    int unsigned        c;
    logic        [71:0] mask;
    int unsigned        bad_before;

    script_start(c);
    sources[c].random_packet(10, 1'b0);
    sources[c].idles(8);
    sources[c].random_packet(2, 1'b0);
    sources[c].idles(8);
    sources[c].random_packet(1, 1'b1);
    sources[c].idles(8);
    sources[c].random_packet(20, 1'b0);
    hold_at(c, 16'd12, 16'd11);
    mask = double_mask(0, 2);
    upset_word(c, 1'b0, mask, 1);
    run(2);
    bad_before = refs[c].bad_total;
    sources[c].rate = 1000;
    for (int unsigned n = 0; n < 400 && refs[c].bad_total == bad_before; n++) step();
    check(refs[c].bad_total == bad_before + 1, "bad packet of the commit case not received");
    hold_at(c, 16'd14, 16'd14);
    read_open(c, 16'd1, FLAG_SET);
    sources[c].rate = 1000;
    script_finish(c, 16'd35);
    check_bank_word(c, 1, POISON_SYNDROME, mask[63:0]);
    check_bank_word(c, 2, '0, '0);
    read_one(c, 16'd1, FLAG_CLEAR, FLAG_SET);
    read_one(c, 16'd2, FLAG_CLEAR, FLAG_CLEAR);
    sources[c].mode = TX_RANDOM;
    reader_on = 1'b1;
  endtask

  // a word boundary at a commit, the open word poisoned while it holds only the old word
  task automatic poison_first_byte_case();
    int unsigned c;

    script_start(c);
    sources[c].random_packet(15, 1'b0);
    sources[c].idles(8);
    sources[c].random_packet(7, 1'b0);
    hold_at(c, 16'd16, 16'd16);
    upset_word(c, 1'b0, double_mask(0, 7), 2);
    run(2);
    sources[c].rate = 1000;
    script_finish(c, 16'd24);
    check_bank_word(c, 1, '0, '0);
    check_bank_word(c, 2, '0, '0);
    read_one(c, 16'd1, FLAG_CLEAR, FLAG_CLEAR);
    read_one(c, 16'd2, FLAG_CLEAR, FLAG_CLEAR);
    sources[c].mode = TX_RANDOM;
    reader_on = 1'b1;
  endtask

  // reference steps that a flip can be made to meet at the ingest's next edge
  localparam int unsigned STEP_STORE = 0;
  localparam int unsigned STEP_COMMIT = 1;
  localparam int unsigned STEP_ROLLBACK = 2;

  task automatic wait_step(int unsigned c, int unsigned kind, logic [15:0] position);
    bit          found;
    int unsigned limit;
    found = 1'b0;
    for (limit = 0; limit < 400 && !found; limit++) begin
      step();
      case (kind)
        STEP_STORE: found = step_store[c] && step_position[c] == position;
        STEP_COMMIT: found = step_commit[c];
        default: found = step_rollback[c];
      endcase
    end
    check(found, $sformatf("channel %0d: step %0d of the coincidence case never came", c, kind));
  endtask

  // Double-bit upsets in the cycle in which the ingest writes the word: the first byte of a new
  // word, a commit, a roll-back of either word and a clear. The word is poisoned all the same, and
  // so is the copy taken in that cycle.
  task automatic poison_same_cycle_case(int unsigned kind, bit rollback_word);
    int unsigned        c;
    logic        [71:0] mask;

    script_start(c);
    mask = double_mask(0, 2);
    sources[c].random_packet(10, 1'b0);
    sources[c].idles(8);
    case (kind)
      STEP_STORE: begin
        sources[c].random_packet(20, 1'b0);
        wait_step(c, STEP_STORE, 16'd16);
        upset_word(c, 1'b0, mask, 0);
        sources[c].rate = 1000;
        script_finish(c, 16'd32);
        check_bank_word(c, 1, '0, '0);
        check_bank_word(c, 2, POISON_SYNDROME, '0);
        check_bank_word(c, 3, '0, '0);
        read_one(c, 16'd2, FLAG_CLEAR, FLAG_SET);
      end

      STEP_COMMIT: begin
        sources[c].random_packet(1, 1'b1);
        sources[c].idles(8);
        sources[c].random_packet(10, 1'b0);
        wait_step(c, STEP_COMMIT, '0);
        upset_word(c, 1'b0, mask, 0);
        wait_step(c, STEP_ROLLBACK, '0);
        hold_at(c, 16'd11, 16'd11);
        read_open(c, 16'd1, FLAG_SET);
        sources[c].rate = 1000;
        script_finish(c, 16'd22);
        check_bank_word(c, 1, POISON_SYNDROME, mask[63:0]);
      end

      STEP_ROLLBACK: begin
        sources[c].random_packet(2, 1'b1);
        sources[c].idles(8);
        sources[c].random_packet(10, 1'b0);
        wait_step(c, STEP_ROLLBACK, '0);
        upset_word(c, rollback_word, mask, 0);
        sources[c].rate = 0;
        run(4);
        read_open(c, 16'd1, FLAG_SET);
        sources[c].rate = 1000;
        script_finish(c, 16'd22);
        check_bank_word(c, 1, POISON_SYNDROME, rollback_word ? mask[63:0] : '0);
      end

      default: begin
        sources[c].queue.delete();
        schedule_clear(c, 2, 1'b0, 1'b0);
        upset_word(c, rollback_word, mask, clear_at[c] - cycle);
        check(cycle == clear_at[c] + 2, "flip of the clear case not in the cycle of the clear");
        check(rollback_word ? rollback_poisoned[c] : open_poisoned[c],
              "word flipped in the cycle of a clear not poisoned by the reference");
        sources[c].idles(1);
        sources[c].random_packet(10, 1'b0);
        script_finish(c, 16'd11);
        check_bank_word(c, 0, '0, '0);
        read_open(c, 16'd1, FLAG_CLEAR);
      end
    endcase
    read_one(c, 16'd0, FLAG_CLEAR, FLAG_CLEAR);
    sources[c].mode = TX_RANDOM;
    reader_on = 1'b1;
  endtask

  // Two bits of the committed bytes of the roll-back word flipped. A commit replaces it with the
  // clean open word, while a roll-back copies it into the open word, which then completes poisoned.
  task automatic poison_rollback_case(bit commit_first);
    int unsigned        c;
    logic        [71:0] mask;
    int unsigned        bad_before;

    script_start(c);
    sources[c].random_packet(10, 1'b0);
    sources[c].idles(8);
    if (commit_first) begin
      sources[c].random_packet(2, 1'b0);
      sources[c].idles(8);
      sources[c].random_packet(1, 1'b1);
      sources[c].idles(8);
      sources[c].random_packet(20, 1'b0);
    end else begin
      sources[c].random_packet(3, 1'b1);
      sources[c].idles(8);
      sources[c].random_packet(10, 1'b0);
    end
    hold_at(c, 16'd11, 16'd11);
    mask = double_mask(0, 2);
    upset_word(c, 1'b1, mask, 1);
    run(2);
    bad_before = refs[c].bad_total;
    sources[c].rate = 1000;

    if (commit_first) begin
      script_finish(c, 16'd35);
      check(refs[c].bad_total == bad_before + 1, "bad packet of the roll-back case not received");
      check_bank_word(c, 1, '0, '0);
      read_one(c, 16'd1, FLAG_CLEAR, FLAG_CLEAR);
    end else begin
      for (int unsigned n = 0; n < 400 && refs[c].bad_total == bad_before; n++) step();
      check(refs[c].bad_total == bad_before + 1, "bad packet of the roll-back case not received");
      hold_at(c, 16'd11, 16'd11);
      read_open(c, 16'd1, FLAG_SET);
      sources[c].rate = 1000;
      script_finish(c, 16'd22);
      check_bank_word(c, 1, POISON_SYNDROME, mask[63:0]);
      read_one(c, 16'd1, FLAG_CLEAR, FLAG_SET);
      read_open(c, 16'd2, FLAG_CLEAR);
    end
    sources[c].mode = TX_RANDOM;
    reader_on = 1'b1;
  endtask

  // reset in mid-packet of a periodic stream that plants a false idle and length
  task automatic false_resync_case(int unsigned c);
    int unsigned bad_before;
    int unsigned commits_before;
    int unsigned at;
    int unsigned recovered;
    int unsigned period;

    period = 20 * FRAME / FRAME_BYTES;
    schedule_clear(c, 2, 1'b0, 1'b0);
    wait_cleared(c);
    sources[c].mode = TX_SCRIPT;
    sources[c].rate = 1000;
    sources[c].queue.delete();
    sources[c].idles(1);
    sources[c].resync_pattern(8, 0);
    run(8 * period);
    check(refs[c].commit_total >= 6, "periodic packets not received before the reset");

    // the stream resumes at payload byte 2
    schedule_clear(c, 1, 1'b0, 1'b0);
    wait_cleared(c);
    at = cycle;
    bad_before = refs[c].bad_total;
    commits_before = refs[c].commit_total;
    sources[c].queue.delete();
    sources[c].window = 0;
    sources[c].resync_pattern(30, 3);
    recovered = 0;
    for (int unsigned n = 0; n < 16 * period && recovered == 0; n++) begin
      step();
      if (refs[c].commit_total != commits_before) recovered = cycle - at;
    end
    check(refs[c].bad_total - bad_before >= 1, "the reset did not cause a false resynchronization");
    check(recovered != 0 && recovered <= 8 * period, $sformatf(
          "packets received again after %0d cycles", recovered));
    run(20 * period);
    check(refs[c].commit_total - commits_before >= 15, "periodic packets lost after recovery");
    sources[c].mode = TX_RANDOM;
  endtask

  // seven committed bytes in the open word, then 1-byte packets with a bad crc
  task automatic rollback_case(int unsigned c);
    byte unsigned body[$];
    int unsigned bad_before;

    schedule_clear(c, 2, 1'b0, 1'b0);
    wait_cleared(c);
    sources[c].mode = TX_SCRIPT;
    sources[c].rate = 1000;
    sources[c].queue.delete();
    sources[c].idles(1);
    sources[c].random_packet(6, 1'b0);
    sources[c].idles(2);
    for (int unsigned p = 0; p < 40; p++) begin
      sources[c].random_packet(1, 1'b1);
      sources[c].idles(8);
    end
    bad_before = refs[c].bad_total;
    while (sources[c].queue.size() != 0) step();
    run(20);
    check(refs[c].commit == 16'd7, "roll-back case did not start from seven committed bytes");
    check(refs[c].bad_total - bad_before == 40, "roll-back case packets not all received");
    sources[c].random_packet(20, 1'b0);
    while (sources[c].queue.size() != 0) step();
    run(20);
    check(refs[c].commit == 16'd28, "packet after the roll-backs not committed");
    sources[c].mode = TX_RANDOM;
  endtask

  // every channel cleared at the first enable two or more cycles ahead
  task automatic clear_all();
    int unsigned at;
    at = next_enable(cycle + 2);
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      discard_until[c] = at;
      clear_at[c] = at;
    end
    while (cycle <= at) step();
  endtask

  // every channel at once, so that completed words wait for their bank when the crc fails
  task automatic rollback_all_case();
    int unsigned trim_before;
    int unsigned bad_before;
    int unsigned bad_after;

    clear_all();

    bad_before = 0;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      bad_before += refs[c].bad_total;
      sources[c].mode   = TX_SCRIPT;
      sources[c].rate   = 1000;
      sources[c].phase  = 0;
      sources[c].window = 0;
      sources[c].queue.delete();
      sources[c].idles(1);
      sources[c].random_packet(6, 1'b0);
      sources[c].idles(2);
      for (int unsigned p = 0; p < 30; p++) begin
        sources[c].random_packet(1, 1'b1);
        sources[c].idles(8);
      end
    end
    trim_before = cov_rollback_trim;
    while (sources[0].queue.size() != 0) step();
    run(20);

    bad_after = 0;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      bad_after += refs[c].bad_total;
      check(refs[c].commit == 16'd7, "roll-back case did not start from seven committed bytes");
    end
    check(bad_after - bad_before == 30 * CHANNELS, "roll-back case packets not all received");
    check(cov_rollback_trim != trim_before, "no queued word was dropped by a roll-back");
  endtask

  // every next word on one bank, each good one-word packet followed by a bad one, so that a
  // roll-back finds committed words still waiting behind the other channels
  task automatic rollback_queued_case();
    int unsigned at;
    int unsigned preamble;
    int unsigned trim_before;

    clear_all();

    for (int unsigned c = 0; c < CHANNELS; c++) begin
      sources[c].mode   = TX_SCRIPT;
      sources[c].rate   = 1000;
      sources[c].phase  = 0;
      sources[c].window = 0;
      sources[c].queue.delete();
      sources[c].idles(1);
      for (int unsigned p = 0; p < (4 - c % 4) % 4; p++) sources[c].random_packet(7, 1'b0);
    end
    run(200);
    at = next_enable(cycle);
    while (cycle < at) step();

    trim_before = cov_rollback_trim;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      for (int unsigned p = 0; p < 30; p++) begin
        sources[c].random_packet(7, 1'b0);
        sources[c].random_packet(7, 1'b1);
        sources[c].idles(8);
      end
    end
    while (sources[0].queue.size() != 0) step();
    run(40);
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      preamble = (4 - c % 4) % 4;
      check(refs[c].commit == 16'(8 * (preamble + 30)), "good packets between roll-backs lost");
    end
    check(cov_rollback_trim != trim_before, "no queued word was dropped by a roll-back");
  endtask

  task automatic clear_case(int unsigned count);
    int unsigned c;
    int unsigned commits_before;
    for (int unsigned n = 0; n < count; n++) begin
      c = rng.below(CHANNELS);
      sources[c].rate = 1000;
      schedule_clear(c, 1 + rng.below(20), 1'b1, rng.below(4) != 0);
      commits_before = refs[c].commit_total;
      while (cycle <= clear_at[c] + 60) step();
      if (inject_idle[c]) begin
        check(refs[c].commit_total != commits_before, "packet after the clear not received");
      end
      run(rng.below(40));
    end
  endtask

  // all next words on one bank at peak input, reads back to back
  task automatic congestion_case();
    byte unsigned body  [$];
    int unsigned  start;

    for (int unsigned c = 0; c < CHANNELS; c++) begin
      sources[c].mode  = TX_SCRIPT;
      sources[c].rate  = 1000;
      sources[c].phase = 0;
      sources[c].queue.delete();
      sources[c].idles(1);
      for (int unsigned p = 0; p < (4 - c % 4) % 4; p++) sources[c].random_packet(7, 1'b0);
    end
    run(200);
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      check(refs[c].commit == 16'(8 * ((4 - c % 4) % 4)), "congestion preamble not committed");
    end

    reader_gap = 0;
    reread_share = 100;
    start = next_enable(cycle);
    while (cycle < start) step();
    for (int unsigned round = 0; round < 24; round++) begin
      for (int unsigned c = 0; c < CHANNELS; c++) sources[c].random_packet(255, 1'b0);
      while (sources[0].queue.size() != 0) step();
    end
    check(cov_queue_max >= 2, $sformatf("queue depth reached only %0d", cov_queue_max));
  endtask

  // full regions: the reader stops while traffic runs at peak, then catches up
  task automatic fill_case(int unsigned cycles);
    set_traffic(TX_RANDOM, 900, 100);
    reader_on = 1'b0;
    run(cycles);
    reader_on = 1'b1;
    run(2 * cycles);
  endtask

  // a write-back held off by reads on its bank while the ingest completes the same word
  task automatic scrub_cancel_case();
    int unsigned        c;
    int unsigned        x_addr;
    int unsigned        x_bank;
    int unsigned        x_row;
    int unsigned        x_index;
    logic        [15:0] word;
    bit                 found;
    int unsigned        cancels_before;
    int unsigned        limit;

    wait_quiet(50);
    reader_on = 1'b0;
    run(READ_LATENCY + 2);
    c = rng.below(CHANNELS);
    schedule_clear(c, 1, 1'b0, 1'b0);
    wait_cleared(c);

    // word 1 of the emptied region, whose old contents get an upset
    x_addr  = flat_address(c, 16'd8);
    x_bank  = bank_of(c, x_addr);
    x_row   = x_addr / 4;
    x_index = x_row * 4 + x_bank;

    // a word of another channel on the same bank, committed if there is one
    found   = 1'b0;
    for (int unsigned d = 0; d < CHANNELS && !found; d++) begin
      if (d == c) continue;
      for (int unsigned k = 0; k < 16 && !found; k++) begin
        word = (read_ptr[d] >> 3) + 16'(k);
        if (16'({word[12:0], 3'b000} - read_ptr[d]) < 16'(refs[d].visible - read_ptr[d]) && bank_of(
                d, flat_address(d, {word[12:0], 3'b000})
            ) == x_bank) begin
          found = 1'b1;
          hammer_channel = d;
          hammer_word = word;
        end
      end
    end
    for (int unsigned k = 0; k < 4 && !found; k++) begin
      hammer_channel = (c + 1) % CHANNELS;
      hammer_word = (read_ptr[hammer_channel] >> 3) + 16'(k);
      found = bank_of(hammer_channel, flat_address(hammer_channel, {hammer_word[12:0], 3'b000})) ==
          x_bank;
    end
    check(found, "no word on the bank of the scrub case");
    if (!found) return;

    set_bank_word(x_bank, x_row, 72'd1 << rng.below(72));
    limit = 0;
    while (!(view_scrub_index == 14'(x_index) && view_scrub_state == 2'd1)
           && limit < 8 * TOTAL_WORDS) begin
      step();
      limit++;
    end
    check(limit < 8 * TOTAL_WORDS, "scrubber never read the upset word");
    hammer_on = 1'b1;
    run(3);
    check(view_scrub_state == 2'd3, "scrub write-back not pending");

    sources[c].mode = TX_SCRIPT;
    sources[c].rate = 1000;
    sources[c].queue.delete();
    sources[c].idles(8);
    sources[c].random_packet(24, 1'b0);
    limit = 0;
    while (!(wr_valid[c] && int'(wr_req[c].addr) == int'(x_addr)) && limit < 400) begin
      step();
      limit++;
    end
    check(limit < 400, "word of the scrub case never queued");
    cancels_before = cov_scrub_cancel;
    hammer_on = 1'b0;
    run(6);
    check(cov_scrub_cancel != cancels_before, "scrub write-back not cancelled by the later write");
    while (sources[c].queue.size() != 0) step();
    run(20);
    check(refs[c].commit == 16'd25, "packet of the scrub case not committed");
    read_one(c, 16'd1, FLAG_CLEAR, FLAG_CLEAR);
    sources[c].mode = TX_RANDOM;
    reader_on = 1'b1;
  endtask

  // a region filled to two bytes past a lap from a read pointer in mid-word, so that the open
  // word shares its row with the oldest unread word
  task automatic shared_row_case();
    int unsigned c;

    reader_on = 1'b0;
    run(READ_LATENCY + 2);
    c = rng.below(CHANNELS);
    schedule_clear(c, 1, 1'b0, 1'b0);
    wait_cleared(c);
    sources[c].mode = TX_SCRIPT;
    sources[c].rate = 1000;
    sources[c].queue.delete();
    sources[c].idles(1);
    sources[c].random_packet(3, 1'b0);
    while (sources[c].queue.size() != 0) step();
    run(2 * FRAME);
    advance_on[c] = 1'b1;
    advance_len[c] = 16'd4;
    advance_after[c] = cycle;
    run(2 * FRAME);
    check(read_ptr[c] == 16'd4, "read pointer of the shared-row case not advanced");

    repeat ((REGION_BYTES - 2) / 256) sources[c].random_packet(255, 1'b0);
    sources[c].random_packet((REGION_BYTES - 2) % 256 - 1, 1'b0);
    while (sources[c].queue.size() != 0) step();
    run(2 * FRAME);
    check(refs[c].commit == 16'(REGION_BYTES + 2), "region not filled two bytes past a lap");
    read_one(c, 16'd0, FLAG_CLEAR, FLAG_CLEAR);
    sources[c].mode = TX_RANDOM;
    reader_on = 1'b1;
  endtask

  // a packet whose idle comes in cycle 0 after a reset
  task automatic first_cycle_case();
    sources[0].rate = 1000;
    sources[0].queue.delete();
    sources[0].idles(1);
    sources[0].random_packet(5, 1'b0);
    sources[0].force_next = 1'b1;
    apply_reset(1 + rng.below(3));
    run(40);
    check(refs[0].commit_total != 0 && refs[0].commit == 16'd6, "packet from cycle 0 not received");
  endtask

  // zero suppression scenarios

  task automatic write_suppress(int unsigned c, bit enable, int unsigned keep);
    write_pending[c] = 1'b1;
    write_value[c]   = '{enable: enable, keep: kk_keep_t'(keep)};
  endtask

  // a write whose access is in the cycle of the given byte of the channel's stream
  function automatic void write_at(int unsigned c, int unsigned at_byte, bit enable,
                                   int unsigned keep);
    suppress_write_t entry;
    entry.at_byte = at_byte;
    entry.value   = '{enable: enable, keep: kk_keep_t'(keep)};
    suppress_writes[c].push_back(entry);
  endfunction

  function automatic int unsigned next_byte(int unsigned c);
    return sources[c].sent + sources[c].queue.size();
  endfunction

  // empty events under random traffic, with every enable and KEEP written now and then
  task automatic suppress_traffic(bit on);
    int unsigned keep;
    keep = rng.below(4);
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      sources[c].zero_share = on ? 30 : 0;
      write_suppress(c, on && rng.below(4) != 0, on ? keep : 0);
    end
    suppress_rate = on ? 20 : 0;
  endtask

  // size of a packet in the stream, from the rule of zero suppression
  function automatic int unsigned kept_bytes(byte unsigned body[$], bit enable, int unsigned keep);
    bit empty;
    empty = enable && body.size() > keep;
    for (int unsigned i = keep; i < body.size(); i++) begin
      if (body[i] != 8'h00) empty = 1'b0;
    end
    if (!empty) return body.size() + 1;
    return keep == 0 ? 0 : keep + 1;
  endfunction

  function automatic void script_packet(int unsigned c, byte unsigned body[$], bit enable,
                                        int unsigned keep);
    sources[c].packet(body, 1'b0);
    script_commit[c] += kept_bytes(body, enable, keep);
  endfunction

  // every channel emptied at one enable, then fed at peak input with the reader stopped
  task automatic script_start_all();
    reader_on = 1'b0;
    suppress_rate = 0;
    run(READ_LATENCY + 2);
    clear_all();
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      sources[c].mode = TX_SCRIPT;
      sources[c].rate = 1000;
      sources[c].queue.delete();
      sources[c].idles(1);
      script_commit[c] = 0;
    end
  endtask

  // completed words of a scripted channel against the reference, in their banks
  function automatic void check_words(int unsigned c);
    int unsigned commit;
    int unsigned first;
    commit = script_commit[c];
    check(int'(refs[c].commit) == int'(commit), $sformatf(
          "channel %0d: reference committed %0d bytes, the case %0d", c, refs[c].commit, commit));
    check(suppress_writes[c].size() == 0, $sformatf(
          "channel %0d: %0d suppression writes never made", c, suppress_writes[c].size()));
    first = commit > REGION_BYTES ? (commit - REGION_BYTES + 7) / 8 : 0;
    for (int unsigned w = first; w < commit / 8; w++) check_bank_word(c, w, '0, '0);
  endfunction

  // the end of a scripted stream on every channel: every completed word in its bank and every
  // partly filled one read through the ingest
  task automatic finish_all();
    bit          busy;
    int unsigned limit;

    for (limit = 0; limit < 20000; limit++) begin
      busy = 1'b0;
      for (int unsigned c = 0; c < CHANNELS; c++) busy |= sources[c].queue.size() != 0;
      if (!busy) break;
      step();
    end
    run(2 * FRAME + 4);
    for (limit = 0; limit < 400 && wr_valid != '0; limit++) step();
    check(wr_valid == '0, "queued words never written");
    run(2);

    for (int unsigned c = 0; c < CHANNELS; c++) check_words(c);
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      if (script_commit[c] % 8 != 0) read_open(c, 16'(script_commit[c] / 8), FLAG_CLEAR);
    end
    for (int unsigned c = 0; c < CHANNELS; c++) sources[c].mode = TX_RANDOM;
    reader_on = 1'b1;
  endtask

  // KEEP 0 to 3 on channels c mod 4, each with lengths 1 to KEEP + 2 under every pattern of zero
  // and non-zero payload bytes, and 255-byte packets with one non-zero byte at chosen positions
  task automatic keep_length_case();
    byte unsigned body     [$];
    int unsigned  turn     [4];
    int unsigned  positions[$];
    int unsigned  c;

    script_start_all();
    for (int unsigned k = 0; k < CHANNELS; k++) write_suppress(k, 1'b1, k % 4);
    run(1);

    for (int unsigned keep = 0; keep < 4; keep++) begin
      turn[keep] = 0;
      for (int unsigned length = 1; length <= keep + 2; length++) begin
        for (int unsigned pattern = 0; pattern < (1 << length); pattern++) begin
          body.delete();
          for (int unsigned i = 0; i < length; i++) begin
            body.push_back(((pattern >> i) & 1) != 0 ? 8'(1 + rng.below(255)) : 8'h00);
          end
          c = keep + 4 * (turn[keep] % ((CHANNELS - keep + 3) / 4));
          turn[keep]++;
          sources[c].idles(rng.below(3));
          script_packet(c, body, 1'b1, keep);
        end
      end

      positions = '{255, 0, 1, 2, 3, 4, 127, 253, 254};
      positions.push_back(5 + rng.below(122));
      positions.push_back(128 + rng.below(125));
      foreach (positions[n]) begin
        body.delete();
        for (int unsigned i = 0; i < 255; i++) body.push_back(8'h00);
        if (positions[n] < 255) body[positions[n]] = 8'(1 + rng.below(255));
        c = keep + 4 * (turn[keep] % ((CHANNELS - keep + 3) / 4));
        turn[keep]++;
        sources[c].idles(rng.below(3));
        script_packet(c, body, 1'b1, keep);
      end
    end
    finish_all();
  endtask

  // A suppressed packet followed at once by another, shifted by up to three idles so that its
  // second crc byte and the next length byte fall in one front-end frame. Then four suppressed
  // packets back to back at four bytes a frame.
  task automatic follow_case();
    byte unsigned body   [$];
    int unsigned  keep;
    int unsigned  length;
    int unsigned  follows[CHANNELS];

    script_start_all();
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      keep = c % 4;
      follows[c] = refs[c].suppress_then_length;
      write_suppress(c, 1'b1, keep);
      for (int unsigned slot = 0; slot < 4; slot++) begin
        length = keep + 1 + rng.below(3);
        sources[c].idles((slot + 4 - (next_byte(c) + length + 2) % 4) % 4);
        sources[c].payload(body, length, 1'b0);
        for (int unsigned i = keep; i < length; i++) body[i] = 8'h00;
        script_packet(c, body, 1'b1, keep);
        sources[c].payload(body, 1 + rng.below(6), 1'b1);
        script_packet(c, body, 1'b1, keep);
      end

      sources[c].idles(2);
      for (int unsigned n = 0; n < 4; n++) begin
        sources[c].payload(body, keep + 1, 1'b0);
        body[keep] = 8'h00;
        script_packet(c, body, 1'b1, keep);
      end
      sources[c].payload(body, 1 + rng.below(6), 1'b1);
      script_packet(c, body, 1'b1, keep);
    end
    run(1);
    finish_all();
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      check(refs[c].suppress_then_length - follows[c] >= 3, $sformatf(
            "channel %0d: %0d length bytes right after a suppressed packet, expected 3 or more",
            c,
            refs[c].suppress_then_length - follows[c]
            ));
    end
  endtask

  // A write of the enable or of KEEP in the cycle of each byte around a 3-byte packet, from the
  // idle before its length byte to the idle after its crc. Only a write made at the length byte or
  // earlier decides the packet. Four rounds, each one byte later, move the bytes over the slots of
  // a front-end frame.
  task automatic write_position_case();
    byte unsigned body       [$];
    int unsigned  kind;
    int unsigned  base;
    int unsigned  old_keep;
    int unsigned  new_keep;
    bit           old_enable;
    bit           new_enable;
    bit           enable;
    int unsigned  keep;

    script_start_all();
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      kind = c % 6;
      old_enable = kind != 0;
      new_enable = kind != 1;
      old_keep = kind == 2 || kind == 4 ? 0 : kind == 5 ? 3 : 1;
      new_keep = kind == 3 || kind == 5 ? 0 : kind == 4 ? 3 : 1;
      body = '{8'h00, 8'h00, 8'h00};
      if (kind < 4) body[0] = 8'(1 + rng.below(255));
      for (int unsigned round = 0; round < 4; round++) begin
        for (int position = -1; position <= 6; position++) begin
          base = next_byte(c);
          write_at(c, base, old_enable, old_keep);
          write_at(c, base + 3 + position, new_enable, new_keep);
          enable = position <= 0 ? new_enable : old_enable;
          keep   = position <= 0 ? new_keep : old_keep;
          sources[c].idles(3);
          script_packet(c, body, enable, keep);
          sources[c].idles(1);
        end
        sources[c].idles(1);
      end
    end
    finish_all();
  endtask

  // an all-zero payload with a bad crc, then a good empty event, for KEEP 0 and 2
  task automatic bad_crc_zero_case();
    byte unsigned body            [$];
    int unsigned  c;
    int unsigned  bad_before;
    int unsigned  suppress_before;

    suppress_rate = 0;
    script_start(c);
    script_commit[c] = 0;
    bad_before = refs[c].bad_total;
    suppress_before = refs[c].suppress_total;
    for (int unsigned keep = 0; keep < 4; keep += 2) begin
      write_at(c, next_byte(c), 1'b1, keep);
      sources[c].idles(1);
      body = '{8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
      sources[c].packet(body, 1'b1);
      sources[c].idles(12);
      sources[c].payload(body, 5, 1'b1);
      script_packet(c, body, 1'b1, keep);
      body = '{8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
      if (keep != 0) body[0] = 8'(1 + rng.below(255));
      script_packet(c, body, 1'b1, keep);
      sources[c].idles(2);
    end
    script_finish(c, 16'(script_commit[c]));
    check(refs[c].bad_total - bad_before == 2, "bad all-zero packets not both bad");
    check(refs[c].suppress_total - suppress_before == 2, "empty events after the bad ones");
    check_words(c);
    if (script_commit[c] % 8 != 0) read_open(c, 16'(script_commit[c] / 8), FLAG_CLEAR);
    sources[c].mode = TX_RANDOM;
    reader_on = 1'b1;
  endtask

  // A region filled to five bytes short of full. An empty event that fits exactly is removed, one
  // a byte longer is dropped, a shortened one and a 1-byte packet fill the region, and an empty
  // 1-byte event no longer fits.
  task automatic nearly_full_case();
    byte unsigned body            [$];
    int unsigned  c;
    int unsigned  remaining;
    int unsigned  length;
    int unsigned  drop_before;
    int unsigned  suppress_before;

    suppress_rate = 0;
    script_start(c);
    script_commit[c] = 0;
    write_at(c, next_byte(c), 1'b1, 0);
    remaining = REGION_BYTES - 5;
    while (remaining != 0) begin
      length = remaining >= 258 ? 255 : remaining == 257 ? 127 : remaining - 1;
      sources[c].payload(body, length, 1'b1);
      script_packet(c, body, 1'b1, 0);
      sources[c].idles(1);
      remaining -= length + 1;
    end
    drop_before = refs[c].drop_total;
    suppress_before = refs[c].suppress_total;

    body = '{8'h00, 8'h00, 8'h00, 8'h00};
    script_packet(c, body, 1'b1, 0);
    body.push_back(8'h00);
    sources[c].packet(body, 1'b0);

    write_at(c, next_byte(c), 1'b1, 2);
    sources[c].idles(1);
    body = '{8'h00, 8'h00, 8'h00, 8'h00};
    body[0] = 8'(1 + rng.below(255));
    body[1] = 8'(1 + rng.below(255));
    script_packet(c, body, 1'b1, 2);
    body = '{8'h00};
    body[0] = 8'(1 + rng.below(255));
    script_packet(c, body, 1'b1, 2);

    write_at(c, next_byte(c), 1'b1, 0);
    sources[c].idles(1);
    body = '{8'h00};
    sources[c].packet(body, 1'b0);
    sources[c].idles(2);

    script_finish(c, 16'(REGION_BYTES));
    check(script_commit[c] == REGION_BYTES, "nearly full case does not fill the region");
    check(refs[c].drop_total - drop_before == 2, $sformatf(
          "nearly full case: %0d packets dropped, expected 2", refs[c].drop_total - drop_before));
    check(refs[c].suppress_total - suppress_before == 2, $sformatf(
          "nearly full case: %0d packets suppressed, expected 2",
          refs[c].suppress_total - suppress_before
          ));
    check_words(c);
    read_one(c, 16'(REGION_BYTES / 8 - 1), FLAG_CLEAR, FLAG_CLEAR);
    sources[c].mode = TX_RANDOM;
    reader_on = 1'b1;
  endtask

  // A packet completes the word that holds the commit pointer, two bits of that word's bank copy
  // are flipped, and the packet's second crc byte in cycle t fails or has it removed or shortened.
  // The word is read in every cycle from t - 1 to t + 3. Up to t + 1 the read is looked up before
  // the roll-back and finds the bank copy, after it the ingest's word. Every byte position of the
  // commit pointer, with a bad crc and with KEEP 0 to 3.
  localparam int unsigned EDGE_BAD_CRC = 4;
  localparam int unsigned EDGE_READS = 5;

  function automatic bit bank_holds(int unsigned bank, int unsigned row, logic [63:0] data);
    logic [71:0] code;
    code = bank_word(bank, row);
    return code[63:0] == data && code_syndrome(code) == '0;
  endfunction

  task automatic commit_word_case();
    byte unsigned        body        [         $];
    byte unsigned        stored      [         $];
    int unsigned         c;
    int unsigned         distance;
    int unsigned         keep;
    bit                  bad;
    bit                  again;
    logic         [15:0] word;
    int unsigned         addr;
    int unsigned         bank;
    int unsigned         row;
    logic         [63:0] held;
    int unsigned         events;
    bit                  taken;
    int unsigned         crc_cycle;
    int unsigned         ded_expected[EDGE_READS];
    bit                  hit         [EDGE_READS];
    int unsigned         limit;
    int unsigned         drops;

    suppress_rate = 0;
    script_start(c);
    script_commit[c] = 0;
    drops = refs[c].drop_total;
    for (int unsigned position = 0; position < 8; position++) begin
      for (int unsigned kind = 0; kind <= EDGE_BAD_CRC; kind++) begin
        bad   = kind == EDGE_BAD_CRC;
        keep  = bad ? 0 : kind;
        again = !bad && keep != 0 && position + keep + 1 >= 8;

        // a good packet that leaves the commit pointer at this byte position
        sources[c].idles(1);
        write_at(c, next_byte(c), !bad, keep);
        distance = (position + 8 - script_commit[c] % 8) % 8;
        if (distance < 2) distance += 8;
        sources[c].payload(body, distance - 1, 1'b1);
        script_packet(c, body, !bad, keep);
        sources[c].idles(1);
        word = 16'(script_commit[c] / 8);
        addr = flat_address(c, 16'(script_commit[c]));
        bank = bank_of(c, addr);
        row  = addr / 4;

        // twelve payload bytes, all zero after the header when the crc is good
        sources[c].payload(body, 12, 1'b0);
        if (bad) begin
          sources[c].packet(body, 1'b1);
        end else begin
          for (int unsigned i = keep; i < 12; i++) body[i] = 8'h00;
          script_packet(c, body, 1'b1, keep);
        end
        stored = body;
        stored.push_front(8'd12);

        // all but the second crc byte, and the completed word in its bank
        for (limit = 0; limit < 400 && sources[c].queue.size() > 1; limit++) step();
        sources[c].rate = 0;
        for (int unsigned k = 0; k < 8; k++) begin
          held[(7-k)*8+:8] = k < position ? refs[c].stream[16'(8*word+k)] : stored[k-position];
        end
        for (; limit < 400 && !bank_holds(bank, row, held); limit++) step();
        check(limit < 400, $sformatf(
              "channel %0d word %0d: completed word never reached its bank", c, word));
        run(FRAME);
        set_bank_word(bank, row, bank_word(bank, row) ^ double_mask(0, 7));
        // the reference reads a poisoned bank word as a double-bit error
        word_poisoned[addr] = 1'b1;

        for (int unsigned offset = 0; offset <= EDGE_READS; offset++) begin
          if (offset < EDGE_READS) begin
            directed_on = 1'b1;
            directed_channel = c;
            directed_word = word;
            directed_sbe = FLAG_CLEAR;
            directed_ded = FLAG_CLEAR;
          end
          if (offset == 1) begin
            sources[c].force_next = 1'b1;
            crc_cycle = cycle;
            events = refs[c].bad_total + refs[c].suppress_total;
          end
          step();
          if (offset < EDGE_READS) ded_expected[offset] = expect_q[$].expect_ded;
          if (offset > 0) hit[offset-1] = byp[c].hit;
          if (offset == 1) begin
            taken = refs[c].bad_total + refs[c].suppress_total == events + 1;
            check(taken && sources[c].queue.size() == 0, $sformatf(
                  "channel %0d: second crc byte not taken in cycle %0d", c, crc_cycle));
          end
        end

        // the rule as the reference applies it, and the source that the ingest reports
        for (int unsigned j = 0; j < EDGE_READS; j++) begin
          check(ded_expected[j] == (j < 3 ? FLAG_SET : FLAG_CLEAR), $sformatf(
                "channel %0d byte %0d kind %0d: %0s expected in cycle %0d, crc in %0d",
                c,
                position,
                kind,
                ded_expected[j] == FLAG_SET ? "the bank copy" : "the ingest",
                crc_cycle + j - 1,
                crc_cycle
                ));
          if (j < EDGE_READS - 1 || !again) begin
            check(hit[j] == (j >= 3), $sformatf(
                  "channel %0d byte %0d kind %0d: bypass hit %b in cycle %0d, crc in %0d",
                  c,
                  position,
                  kind,
                  hit[j],
                  crc_cycle + j - 1,
                  crc_cycle
                  ));
          end
        end
        run(READ_LATENCY);
        sources[c].rate = 1000;
      end
    end

    // a last packet writes the final word again over its flipped bank copy
    sources[c].idles(1);
    write_at(c, next_byte(c), 1'b0, 0);
    sources[c].payload(body, 7 + rng.below(8), 1'b1);
    script_packet(c, body, 1'b0, 0);
    sources[c].idles(1);
    script_finish(c, 16'(script_commit[c]));
    check(refs[c].drop_total == drops, "packet dropped in the commit word case");
    check_words(c);
    if (script_commit[c] % 8 != 0) read_open(c, 16'(script_commit[c] / 8), FLAG_CLEAR);
    sources[c].mode = TX_RANDOM;
    reader_on = 1'b1;
  endtask

  task automatic final_checks();
    int unsigned back_to_back;
    int unsigned drops;
    int unsigned removed;
    int unsigned shortened;
    int unsigned word_again;
    int unsigned follows;

    reader_on = 1'b0;
    run(READ_LATENCY + 2);
    back_to_back = 0;
    drops = 0;
    removed = 0;
    shortened = 0;
    word_again = 0;
    follows = 0;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      back_to_back += refs[c].back_to_back;
      drops += refs[c].drop_total;
      removed += refs[c].removed_total;
      shortened += refs[c].shortened_total;
      word_again += refs[c].word_again_total;
      follows += refs[c].suppress_then_length;
    end
    run(4);
    check(expect_q.size() == 0, "read responses outstanding at the end");
    check(sbe_count == sbe_found, $sformatf(
          "%0d corrected words reported, %0d found", sbe_count, sbe_found));
    check(ded_count == ded_found, $sformatf(
          "%0d double-bit words reported, %0d found", ded_count, ded_found));
    check(back_to_back != 0, "no back-to-back packets");
    check(drops != 0 || PLAN == PLAN_CONGESTION, "no packet dropped for lack of space");
    check(cov_bypass != 0, "no read served by the ingest");
    check(cov_bank != 0, "no read served by a bank");
    if (PLAN != PLAN_CONGESTION) begin
      check(cov_written_before != 0, "no read of a word written in the request's cycle");
      check(cov_lap_alias != 0, "no read of a row shared with the open word");
    end
    check(cov_queued_head != 0, "no read of a word waiting for its bank");
    check(cov_scrub_write != 0 || PLAN == PLAN_CONGESTION, "no scrub write-back");
    check(cov_scrub_skip != 0, "scrubber never skipped an open word");
    check(cov_open_met != 0, "scrubber never reached a row with an open word");
    check(removed != 0 && shortened != 0, "no packet both removed and shortened");
    check(cov_advance != 0 && cov_removal_due != 0,
          "commit pointer assertions never met a commit and a removal");
    if (PLAN == PLAN_CONGESTION) begin
      check(word_again != 0, "no shortened packet completed its word again");
      check(follows != 0, "no length byte right after a suppressed packet");
    end
    $display(
        "plan %0d, %0d channels of %0d bytes: bypass %0d, bank %0d, written before %0d, queued %0d, shared row %0d, drops %0d, scrub write-backs %0d, cancels %0d, skips %0d, open rows met %0d, deepest queue %0d, corrected %0d, double %0d",
        PLAN, CHANNELS, REGION_BYTES, cov_bypass, cov_bank, cov_written_before, cov_queued_head,
        cov_lap_alias, drops, cov_scrub_write, cov_scrub_cancel, cov_scrub_skip, cov_open_met,
        cov_queue_max, sbe_count, ded_count);
    $display(
        "plan %0d suppression: removed %0d, shortened %0d, word completed again %0d, length right after %0d, commit steps %0d, removals met %0d",
        PLAN, removed, shortened, word_again, follows, cov_advance, cov_removal_due);
  endtask

  // Every change of a channel's visible commit pointer is the size that the reference gives the
  // packet made visible in that cycle, and a packet removed with KEEP 0 moves nothing. The cycle
  // after a clear is exempt, because the clear returns the pointer to zero.
  default clocking @(posedge clk_i);
  endclocking

  for (genvar c = 0; c < CHANNELS; c++) begin : g_advance
    a_commit_advance :
    assert property (armed[c] |-> status[c].commit_ptr == growth[c] + $past(status[c].commit_ptr))
    else check(1'b0, $sformatf("channel %0d commit pointer step unlike the packet's", c));

    a_removal_still :
    assert property (armed[c] && removal_due[c] |-> $stable(status[c].commit_ptr))
    else check(1'b0, $sformatf("channel %0d commit pointer moved for a removed packet", c));
  end

  int unsigned seed_arg;

  initial begin
    logic [63:0] seed;
    byte unsigned digits[$];
    logic [7:0] column;

    seed = (64'(SEED) << 32) ^ 64'(PLAN + 1);
    // the simulator's seed picks the stimulus, and +tb_seed gives the same stimulus in any simulator
    if ($value$plusargs("tb_seed=%d", seed_arg)) begin
      seed ^= 64'(seed_arg) * 64'hD1B54A32D192ED03;
    end else begin
      seed ^= 64'($urandom()) * 64'hD1B54A32D192ED03;
    end
    rng = new(seed);
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      refs[c] = new(REGION_BYTES);
      sources[c] = new(rng);
      for (int unsigned k = 0; k < OPEN_HISTORY; k++) open_history[c][k] = -1;
    end
    passed = 0;
    failed = 0;
    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    engine_on = 1'b0;
    cycle = 0;
    frame_en = 1'b0;
    fe_valid = '0;
    fe_data = '0;
    ctrl = '0;
    rd_req = '0;
    directed_on = 1'b0;
    hammer_on = 1'b0;
    word_upset_on = 1'b0;
    word_upset_counted = 0;
    reader_on = 1'b1;
    reader_gap = 30;
    reread_share = 40;
    reader_next = 0;
    response_sbe_mode = FLAG_CLEAR;
    flip_ahead = 1'b0;
    suppress = '0;
    suppress_rate = 0;
    armed = '0;
    growth = '0;
    removal_due = '0;
    cov_advance = 0;
    cov_removal_due = 0;
    burst_on = 1'b0;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      advance_on[c] = 1'b0;
      discard_until[c] = 0;
      clear_at[c] = 0;
      inject_on[c] = 1'b0;
      suppress_next[c] = '0;
      write_pending[c] = 1'b0;
      script_commit[c] = 0;
    end
    for (int unsigned a = 0; a < TOTAL_WORDS; a++) flipped[a] = 1'b0;
    sbe_count = 0;
    ded_count = 0;
    sbe_found = 0;
    ded_found = 0;

    // a falling edge on every reset net, whatever the start state
    rst_n = '1;
    rst_vote_n = 1'b1;
    #1;
    rst_n = '0;
    rst_vote_n = 1'b0;

    // the banks power up unknown; start from zero words so that scrub counts are exact
    for (int unsigned row = 0; row < ROWS; row++) begin
      for (int unsigned bank = 0; bank < 4; bank++) set_bank_word(bank, row, '0);
    end

    for (int unsigned j = 0; j < 8; j++) syndrome_mask[j] = '0;
    for (int unsigned i = 0; i < 64; i++) begin
      column = secded_column(i);
      for (int unsigned j = 0; j < 8; j++) syndrome_mask[j][i] = column[j];
    end

    for (int unsigned i = 0; i < 9; i++) digits.push_back(8'h31 + 8'(i));
    check(crc16(digits) == 16'h29B1, "reference crc check value");

    repeat (3) @(posedge clk_i);
    apply_reset(2);

    case (PLAN)
      PLAN_CONGESTION: begin
        congestion_case();
        rollback_all_case();
        rollback_queued_case();
        keep_length_case();
        follow_case();
        write_position_case();
        bad_crc_zero_case();
        set_traffic(TX_RANDOM, 300, 700);
        suppress_traffic(1'b1);
        reader_gap   = 20;
        reread_share = 40;
        run(6000);
      end

      PLAN_SCRUB: begin
        response_sbe_mode = FLAG_ANY;
        flip_ahead = 1'b1;
        set_traffic(TX_RANDOM, 600, 400);
        run(10000);
        apply_reset(1 + rng.below(3));
        suppress_traffic(1'b1);
        run(5000);
        fill_case(2000);
        suppress_traffic(1'b0);
        flip_ahead = 1'b0;
        scrub_cancel_case();
        shared_row_case();
        nearly_full_case();
        commit_word_case();
        set_traffic(TX_RANDOM, 300, 700);
        suppress_traffic(1'b1);
        run(3000);
      end

      PLAN_DEFAULT: begin
        set_traffic(TX_RANDOM, 200, 800);
        run(8000);
        first_cycle_case();
        suppress_traffic(1'b1);
        run(7000);
        // a write in every cycle, so that a pair taken a cycle early or late is seen
        suppress_rate = 1000;
        run(2000);
        suppress_rate = 20;
        run(3000);
        clear_case(12);
        suppress_traffic(1'b0);
        rollback_case(5);
        false_resync_case(9);
        for (int unsigned c = 0; c < CHANNELS; c++) sources[c].bad_share = 3;
        fill_case(3000);
        wait_quiet(300);
        upset_tests();
        shared_row_case();
        word_upset_case(1'b0);
        word_upset_case(1'b1);
        poison_open_case();
        poison_first_byte_case();
        poison_commit_case();
        poison_rollback_case(1'b1);
        poison_rollback_case(1'b0);
        poison_same_cycle_case(STEP_STORE, 1'b0);
        poison_same_cycle_case(STEP_COMMIT, 1'b0);
        poison_same_cycle_case(STEP_ROLLBACK, 1'b0);
        poison_same_cycle_case(STEP_ROLLBACK, 1'b1);
        poison_same_cycle_case(STEP_ROLLBACK + 1, 1'b0);
        poison_same_cycle_case(STEP_ROLLBACK + 1, 1'b1);
        set_traffic(TX_RANDOM, 300, 700);
        word_upset_traffic(16);
        run(2000);
      end

      default: begin
        check(1'b0, "unknown plan");
      end
    endcase

    wait_quiet(200);
    final_checks();
    passed_o = passed;
    failed_o = failed;
    done_o   = 1'b1;
  end

endmodule

module kk_rd_stage
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT
) (
    input  logic                            clk_i,
    input  kk_rst_t                         rst_ni,
    // assertions sample the reset in disable iff, which Verilator counts as synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_vote_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            frame_en_i,
    input  logic                            core_clear_i,
    input  logic                            grant_valid_i,
    input  kk_ch_t                          grant_channel_i,
    input  kk_bptr_t                        grant_start_i,
    input  kk_bptr_t                        grant_commit_i,
    input  logic         [             7:0] grant_burst_i,
    input  logic         [             7:0] grant_pkt_left_i,
    input  logic         [             2:0] grant_since_flag_i,
    output logic                            slot_free_o,
    output logic         [CFG.channels-1:0] staging_o,
    output logic         [CFG.channels-1:0] holding_o,
    output logic                            done_valid_o,
    output kk_ch_t                          done_channel_o,
    output kk_bptr_t                        done_read_ptr_o,
    output logic         [             7:0] done_pkt_left_o,
    output logic         [             2:0] done_since_flag_o,
    output kk_rd_req_t                      rd_req_o,
    // single-bit corrections are counted by the buffer manager
    /* verilator lint_off UNUSEDSIGNAL */
    input  kk_rd_rsp_t                      rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output kk_rec_head_t                    rec_head_o,
    input  kk_rec_pull_t                    rec_pull_i,
    output logic                            mismatch_o
);

  localparam int unsigned SLOTS = KK_STAGE_SLOTS;
  localparam int unsigned WORDS = KK_SLOT_WORDS;
  localparam int unsigned REGION_WORDS = CFG.region_bytes / KK_WORD_BYTES;
  localparam int unsigned REGION_W = $clog2(REGION_WORDS);
  localparam logic [2:0] SINCE_MAX = 3'd7;
  localparam logic [2:0] LAST_AGE = 3'(KK_STAGE_FRAMES - 1);

  typedef logic [CFG.channels-1:0] channel_mask_t;
  typedef logic [1:0] slot_index_t;
  typedef logic [4:0] word_index_t;
  typedef logic [REGION_W-1:0] region_word_t;

  typedef struct packed {
    logic       occupied;
    logic       issued;
    logic       staged;
    logic       ready;
    logic       cut;
    logic       flag;
    logic [2:0] age;
    kk_ch_t     channel;
    kk_bptr_t   start;
    kk_bptr_t   commit;
    kk_bptr_t   finish;
    kk_bptr_t   dropped;
    logic [7:0] length;
    logic [7:0] cut_length;
    logic [7:0] pkt_left;
    logic [2:0] since_flag;
    logic [8:0] entry;
    logic [7:0] pkt_after;
  } slot_t;

  typedef struct packed {
    slot_index_t head;
    slot_index_t tail;
    logic [1:0]  count;
  } queue_t;

  typedef struct packed {
    slot_index_t slot;
    word_index_t word;
  } engine_t;

  // one read in flight, from request to response
  typedef struct packed {
    logic        valid;
    slot_index_t slot;
    word_index_t word;
    logic        last;
    logic [2:0]  end_pos;
  } tag_t;


  typedef struct packed {
    logic        loaded;
    logic        marker;
    kk_word_t    current;
    kk_word_t    upcoming;
    logic [2:0]  offset;
    word_index_t fetch;
  } window_t;

  function automatic channel_mask_t channel_bit(kk_ch_t channel);
    return channel_mask_t'(1) << channel;
  endfunction

  function automatic slot_t select_slot(slot_t [SLOTS-1:0] slots, slot_index_t index);
    slot_t chosen;
    chosen = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (index == slot_index_t'(s)) begin
        chosen = slots[s];
      end
    end
    return chosen;
  endfunction

  function automatic slot_index_t next_slot(slot_index_t slot);
    return (slot == slot_index_t'(SLOTS - 1)) ? '0 : slot + slot_index_t'(1);
  endfunction

  slot_t      [SLOTS-1:0] slot_q;
  slot_t      [SLOTS-1:0] slot_d;
  queue_t                 queue_q;
  queue_t                 queue_d;
  engine_t                engine_q;
  engine_t                engine_d;
  kk_rd_req_t             request_q;
  kk_rd_req_t             request_d;
  tag_t       [      3:0] tag_q;
  tag_t       [      3:0] tag_d;
  window_t                window_q;
  window_t                window_d;

  logic       [SLOTS-1:0] slot_mismatch;
  logic       [      5:0] misc_mismatch;

  // voted state
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    kk_tmr_reg #(
        .T(slot_t)
    ) u_slot (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (slot_d[s]),
        .q_o       (slot_q[s]),
        .mismatch_o(slot_mismatch[s])
    );
  end

  kk_tmr_reg #(
      .T(queue_t)
  ) u_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (queue_d),
      .q_o       (queue_q),
      .mismatch_o(misc_mismatch[0])
  );

  kk_tmr_reg #(
      .T(engine_t)
  ) u_engine (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (engine_d),
      .q_o       (engine_q),
      .mismatch_o(misc_mismatch[1])
  );

  kk_tmr_reg #(
      .T(kk_rd_req_t)
  ) u_request (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (request_d),
      .q_o       (request_q),
      .mismatch_o(misc_mismatch[2])
  );

  kk_tmr_reg #(
      .T(tag_t[3:0])
  ) u_tag (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (tag_d),
      .q_o       (tag_q),
      .mismatch_o(misc_mismatch[3])
  );

  kk_tmr_reg #(
      .T(window_t)
  ) u_window (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (window_d),
      .q_o       (window_q),
      .mismatch_o(misc_mismatch[4])
  );

  assign mismatch_o = |slot_mismatch || |misc_mismatch;

  // slots picked by index, each read for a few of its fields
  slot_index_t head;
  slot_index_t load_slot;
  slot_index_t completing;
  slot_index_t scan_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t       reading;
  slot_t       head_slot;
  slot_t       loading;
  slot_t       responding;
  slot_t       scanning;
  slot_t       finishing;
  /* verilator lint_on UNUSEDSIGNAL */

  assign reading = select_slot(slot_q, engine_q.slot);
  assign head_slot = select_slot(slot_q, head);
  assign loading = select_slot(slot_q, load_slot);
  assign responding = select_slot(slot_q, tag_q[3].slot);
  assign scanning = select_slot(slot_q, scan_slot);
  assign finishing = select_slot(slot_q, completing);

  // slot words as codewords
  kk_code_t word_q[SLOTS][WORDS];
  kk_code_t response_code;

  kk_secded_enc u_response_enc (
      .data_i(rd_rsp_i.data),
      .code_o(response_code)
  );

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int w = 0; w < WORDS; w++) begin
          word_q[s][w] <= '0;
        end
      end
    end else if (tag_q[3].valid) begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int w = 0; w < WORDS; w++) begin
          if (tag_q[3].slot == slot_index_t'(s) && tag_q[3].word == word_index_t'(w)) begin
            word_q[s][w] <= response_code;
          end
        end
      end
    end
  end

  // read engine
  kk_ch_t            read_channel;
  kk_bptr_t          read_start;
  logic        [8:0] span;
  word_index_t       last_word;
  logic              issue;
  logic              issue_last;

  assign read_channel = reading.channel;
  assign read_start = reading.start;
  assign span = 9'(read_start[2:0]) + 9'(reading.length) - 9'd1;
  assign last_word = word_index_t'(span[8:3]);
  assign issue = reading.occupied && !reading.issued && !core_clear_i;
  assign issue_last = engine_q.word == last_word;

  always_comb begin
    region_word_t region_word;
    region_word = region_word_t'(read_start[KK_BPTR_W-1:3] + 13'(engine_q.word));

    engine_d = engine_q;
    request_d = '0;
    tag_d = {tag_q[2:0], tag_t'('0)};
    if (issue) begin
      request_d = '{
          valid: 1'b1,
          channel: read_channel,
          addr: kk_waddr_t'({read_channel, region_word})
      };
      tag_d[0] = '{
          valid: 1'b1,
          slot: engine_q.slot,
          word: engine_q.word,
          last: issue_last,
          end_pos: issue_last ? span[2:0] : 3'd7
      };
      if (issue_last) begin
        engine_d = '{slot: next_slot(engine_q.slot), word: '0};
      end else begin
        engine_d.word = engine_q.word + word_index_t'(1);
      end
    end
    if (core_clear_i) begin
      engine_d = '0;
      tag_d = '0;
    end
  end

  assign rd_req_o = request_q;

  // packet starts
  logic       scan_done;
  logic [7:0] scan_pkt_left;

  kk_rd_scan u_scan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (core_clear_i),
      .word_valid_i(tag_q[3].valid),
      .word_slot_i (tag_q[3].slot),
      .word_first_i(tag_q[3].word == '0),
      .word_last_i (tag_q[3].last),
      .word_end_i  (tag_q[3].end_pos),
      .word_data_i (rd_rsp_i.data),
      .entry_i     (scanning.entry),
      .cut_i       (scanning.cut),
      .scan_slot_o (scan_slot),
      .done_o      (scan_done),
      .pkt_left_o  (scan_pkt_left),
      .mismatch_o  (misc_mismatch[5])
  );

  // record head
  logic           head_due;
  logic           head_valid;
  logic           release_head;
  kk_word_t       load_first;
  kk_word_t       load_second;
  kk_word_t       fetched;
  logic     [1:0] unused_load_flags;
  logic     [1:0] unused_second_flags;
  logic     [1:0] unused_fetch_flags;
  kk_code_t       load_first_code;
  kk_code_t       load_second_code;
  kk_code_t       fetch_code;

  assign head = queue_q.head;
  assign head_due = frame_en_i && !head_slot.ready && head_slot.age == LAST_AGE;
  assign head_valid = window_q.loaded && head_slot.occupied && (head_slot.ready || head_due);
  assign load_slot = window_q.loaded ? next_slot(head) : head;
  assign release_head = head_valid && rec_pull_i.done && (window_q.marker || !head_slot.cut);

  always_comb begin
    load_first_code  = '0;
    load_second_code = '0;
    fetch_code       = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (load_slot == slot_index_t'(s)) begin
        load_first_code  = word_q[s][0];
        load_second_code = word_q[s][1];
      end
      for (int w = 0; w < WORDS; w++) begin
        if (head == slot_index_t'(s) && window_q.fetch == word_index_t'(w)) begin
          fetch_code = word_q[s][w];
        end
      end
    end
  end

  // upsets in the slot words are corrected here
  kk_secded_dec u_load_first (
      .code_i(load_first_code),
      .data_o(load_first),
      .sbe_o (unused_load_flags[0]),
      .ded_o (unused_load_flags[1])
  );

  kk_secded_dec u_load_second (
      .code_i(load_second_code),
      .data_o(load_second),
      .sbe_o (unused_second_flags[0]),
      .ded_o (unused_second_flags[1])
  );

  kk_secded_dec u_fetch (
      .code_i(fetch_code),
      .data_o(fetched),
      .sbe_o (unused_fetch_flags[0]),
      .ded_o (unused_fetch_flags[1])
  );

  function automatic window_t load_window(logic cut, logic [7:0] cut_length, logic [2:0] offset,
                                          kk_word_t first, kk_word_t second);
    window_t window;
    window.loaded = 1'b1;
    window.marker = cut && cut_length == '0;
    window.current = first;
    window.upcoming = second;
    window.offset = window.marker ? '0 : offset;
    window.fetch = word_index_t'(2);
    return window;
  endfunction

  always_comb begin
    logic [3:0] moved;
    window_d = window_q;
    moved = 4'(window_q.offset) + 4'(rec_pull_i.take);
    if (!window_q.loaded) begin
      if (head_slot.occupied && head_slot.staged) begin
        window_d = load_window(head_slot.cut, head_slot.cut_length, head_slot.start[2:0],
                               load_first, load_second);
      end
    end else if (head_valid && rec_pull_i.done) begin
      if (release_head) begin
        window_d.loaded = 1'b0;
        if (loading.occupied && loading.staged) begin
          window_d = load_window(loading.cut, loading.cut_length, loading.start[2:0], load_first,
                                 load_second);
        end
      end else begin
        window_d.marker = 1'b1;
        window_d.offset = '0;
      end
    end else if (head_valid) begin
      window_d.offset = moved[2:0];
      if (moved[3] && !window_q.marker) begin
        window_d.current = window_q.upcoming;
        window_d.upcoming = fetched;
        window_d.fetch = window_q.fetch + word_index_t'(1);
      end
    end
    if (core_clear_i) begin
      window_d = '0;
    end
  end

  logic [7:0] record_length;

  assign record_length = window_q.marker ? 8'(KK_MARK_BYTES) :
                         head_slot.cut   ? head_slot.cut_length : head_slot.length;

  always_comb begin
    logic [2*KK_WORD_W-1:0] pair;
    logic [           31:0] marker_bytes;
    pair = {window_q.current, window_q.upcoming};
    marker_bytes = {KK_MARK_DED, head_slot.dropped, 8'h00} << (8 * window_q.offset);
    rec_head_o = '{
        valid: head_valid,
        kind: window_q.marker ? KK_REC_MARKER : KK_REC_DATA,
        channel: head_slot.channel,
        start_flag: !window_q.marker && head_slot.flag,
        start_offset: window_q.marker ? '0 : head_slot.pkt_left,
        length: record_length,
        bytes: pair[2*KK_WORD_W-1-8*window_q.offset-:32]
    };
    if (window_q.marker) begin
      rec_head_o.bytes = marker_bytes;
    end
  end

  // slots
  logic     [SLOTS-1:0] due;
  logic     [      7:0] available_short;
  logic     [      7:0] grant_length;
  kk_bptr_t             available;

  assign available = grant_commit_i - grant_start_i;
  assign available_short = available[7:0];
  assign grant_length = (available >= kk_bptr_t'(grant_burst_i)) ? grant_burst_i : available_short;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      due[s] = frame_en_i && slot_q[s].occupied && !slot_q[s].ready && slot_q[s].age == LAST_AGE;
    end
  end

  always_comb begin
    slot_d  = slot_q;
    queue_d = queue_q;

    for (int s = 0; s < SLOTS; s++) begin
      logic [7:0] kept;
      kept = slot_q[s].cut ? slot_q[s].cut_length : slot_q[s].length;

      // registered a cycle after the grant or the cut to keep these adders off the enable paths
      slot_d[s].finish = slot_q[s].start + kk_bptr_t'(slot_q[s].length);
      slot_d[s].dropped = slot_q[s].commit - slot_q[s].start - kk_bptr_t'(slot_q[s].cut_length);
      slot_d[s].flag = slot_q[s].since_flag == SINCE_MAX && slot_q[s].pkt_left < kept;

      // staging completes at the fifth enable after the grant
      if (frame_en_i && slot_q[s].occupied && !slot_q[s].ready) begin
        if (due[s]) begin
          slot_d[s].ready = 1'b1;
        end else begin
          slot_d[s].age = slot_q[s].age + 3'd1;
        end
      end
    end

    // reads issued
    if (issue && issue_last) begin
      slot_d[engine_q.slot].issued = 1'b1;
    end

    // a double-bit error cuts the record before its word
    if (tag_q[3].valid && rd_rsp_i.ded && !responding.cut) begin
      slot_d[tag_q[3].slot].cut = 1'b1;
      slot_d[tag_q[3].slot].cut_length = (tag_q[3].word == '0) ? '0 :
          {tag_q[3].word[4:0], 3'b000} - 8'(responding.start[2:0]);
    end

    if (scan_done) begin
      slot_d[scan_slot].staged = 1'b1;
      slot_d[scan_slot].pkt_after = scan_pkt_left;
    end

    // grant into the tail slot
    if (grant_valid_i) begin
      slot_d[queue_q.tail] = '{
          occupied: 1'b1,
          issued: 1'b0,
          staged: 1'b0,
          ready: 1'b0,
          cut: 1'b0,
          flag: 1'b0,
          age: '0,
          channel: grant_channel_i,
          start: grant_start_i,
          commit: grant_commit_i,
          finish: '0,
          dropped: '0,
          length: grant_length,
          cut_length: '0,
          pkt_left: grant_pkt_left_i,
          since_flag: grant_since_flag_i,
          entry: 9'(grant_start_i[2:0]) + 9'(grant_pkt_left_i),
          pkt_after: '0
      };
      queue_d.tail = next_slot(queue_q.tail);
    end

    // release when the record and its marker are taken
    if (release_head) begin
      slot_d[head] = '0;
      queue_d.head = next_slot(head);
    end
    queue_d.count = queue_q.count + 2'(grant_valid_i) - 2'(release_head);

    if (core_clear_i) begin
      slot_d  = '0;
      queue_d = '0;
    end
  end

  // scheduler view
  always_comb begin
    completing = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (due[s]) begin
        completing = slot_index_t'(s);
      end
    end
  end

  assign slot_free_o = queue_q.count != 2'(SLOTS);
  assign done_valid_o = |due;
  assign done_channel_o = finishing.channel;
  assign done_read_ptr_o = finishing.cut ? finishing.commit : finishing.finish;
  assign done_pkt_left_o = finishing.cut ? '0 : finishing.pkt_after;
  assign done_since_flag_o = finishing.cut ? SINCE_MAX :
                             finishing.flag ? '0 :
                             (finishing.since_flag == SINCE_MAX) ? SINCE_MAX :
                             finishing.since_flag + 3'd1;

  always_comb begin
    staging_o = '0;
    holding_o = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_q[s].occupied) begin
        holding_o |= channel_bit(slot_q[s].channel);
        if (!slot_q[s].ready && !due[s]) begin
          staging_o |= channel_bit(slot_q[s].channel);
        end
      end
    end
  end

`ifndef SYNTHESIS
  // every burst is staged, and the head record loaded, before its ready enable
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_checks
    a_staged_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_vote_ni)
        due[s] |-> slot_q[s].staged && (slot_index_t'(s) != head || window_q.loaded));
  end

  a_one_due :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni) $onehot0(due));

  a_grant_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni)
      grant_valid_i |-> queue_q.count != 2'(SLOTS) && !slot_q[queue_q.tail].occupied);

  a_grant_not_in_clear :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni)
      grant_valid_i |-> !core_clear_i && grant_length != '0);

  a_response_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni) tag_q[3].valid |-> rd_rsp_i.valid);

  a_slot_words :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni)
      tag_q[3].valid |-> int'(tag_q[3].word) < WORDS);

  // framer handshake
  logic [7:0] taken_q;

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      taken_q <= '0;
    end else if (core_clear_i || (head_valid && rec_pull_i.done)) begin
      taken_q <= '0;
    end else if (head_valid) begin
      taken_q <= taken_q + 8'(rec_pull_i.take);
    end
  end

  a_pull_valid :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni)
      rec_pull_i.take != '0 || rec_pull_i.done |-> head_valid);

  a_pull_size :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni)
      head_valid && !rec_pull_i.done |->
      rec_pull_i.take <= 3'd4 && taken_q + 8'(rec_pull_i.take) < rec_head_o.length);

  a_pull_done :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni)
      head_valid && rec_pull_i.done |-> taken_q + 8'(rec_pull_i.take) == rec_head_o.length);

  a_queue_order :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni)
      queue_q.count != '0 |-> slot_q[queue_q.head].occupied);
`endif

endmodule

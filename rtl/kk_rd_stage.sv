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
    input  logic         [CFG.channels-1:0] channel_clear_i,
    output logic                            room_o,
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

  localparam int unsigned BURSTS = KK_STAGE_BURSTS;
  localparam int unsigned REGION_WORDS = CFG.region_bytes / KK_WORD_BYTES;
  localparam int unsigned REGION_W = $clog2(REGION_WORDS);
  localparam logic [2:0] SINCE_MAX = 3'd7;
  localparam logic [2:0] LAST_AGE = 3'(KK_STAGE_FRAMES - 1);

  // room: used words at most the ring less the largest burst, and the words still to be
  // requested at the enable at most the backlog limit plus the four requests before the grant
  localparam kk_ring_ptr_t USED_MAX = kk_ring_ptr_t'(KK_RING_WORDS - KK_BURST_WORDS_MAX);
  localparam kk_ring_ptr_t WAITING_MAX = kk_ring_ptr_t'(KK_READ_BACKLOG_MAX + 4);

  typedef logic [CFG.channels-1:0] channel_mask_t;
  typedef logic [KK_QUEUE_W:0] count_t;
  typedef logic [REGION_W-1:0] region_word_t;

  typedef struct packed {
    kk_queue_index_t head;
    kk_queue_index_t tail;
    count_t          count;
  } queue_t;

  // ring pointers carry one wrap bit
  typedef struct packed {
    kk_ring_ptr_t head;
    kk_ring_ptr_t tail;
  } ring_t;

  typedef struct packed {
    kk_queue_index_t burst;
    logic [4:0]      word;
    kk_ring_ptr_t    issue;
  } engine_t;

  // one read in flight, from request to response
  typedef struct packed {
    logic            valid;
    kk_queue_index_t burst;
    logic [4:0]      word;
    kk_ring_index_t  ring;
    logic            last;
    logic [2:0]      end_pos;
  } tag_t;

  function automatic channel_mask_t channel_bit(kk_ch_t channel);
    return channel_mask_t'(1) << channel;
  endfunction

  kk_rd_burst_t  [BURSTS-1:0] burst_q;
  kk_rd_burst_t  [BURSTS-1:0] burst_d;
  queue_t                     queue_q;
  queue_t                     queue_d;
  ring_t                      ring_q;
  ring_t                      ring_d;
  engine_t                    engine_q;
  engine_t                    engine_d;
  kk_rd_req_t                 request_q;
  kk_rd_req_t                 request_d;
  tag_t          [       3:0] tag_q;
  tag_t          [       3:0] tag_d;
  channel_mask_t              flag_due_q;
  channel_mask_t              flag_due_d;

  logic          [BURSTS-1:0] burst_mismatch;
  logic          [       7:0] misc_mismatch;
  logic                       ring_error_taken;

  // voted state
  for (genvar b = 0; b < BURSTS; b++) begin : g_burst
    kk_tmr_reg #(
        .T(kk_rd_burst_t)
    ) u_burst (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (burst_d[b]),
        .q_o       (burst_q[b]),
        .mismatch_o(burst_mismatch[b])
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
      .T(ring_t)
  ) u_ring_ptr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (ring_d),
      .q_o       (ring_q),
      .mismatch_o(misc_mismatch[1])
  );

  kk_tmr_reg #(
      .T(engine_t)
  ) u_engine (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (engine_d),
      .q_o       (engine_q),
      .mismatch_o(misc_mismatch[2])
  );

  kk_tmr_reg #(
      .T(kk_rd_req_t)
  ) u_request (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (request_d),
      .q_o       (request_q),
      .mismatch_o(misc_mismatch[3])
  );

  kk_tmr_reg #(
      .T(tag_t[3:0])
  ) u_tag (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (tag_d),
      .q_o       (tag_q),
      .mismatch_o(misc_mismatch[4])
  );

  kk_tmr_reg #(
      .T(channel_mask_t)
  ) u_flag_due (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (flag_due_d),
      .q_o       (flag_due_q),
      .mismatch_o(misc_mismatch[7])
  );

  // ring words read with an error count as disagreements
  assign mismatch_o = |burst_mismatch || |misc_mismatch || ring_error_taken;

  // bursts picked by index, each read for a few of its fields
  kk_queue_index_t head;
  kk_queue_index_t completing;
  kk_queue_index_t scan_burst;
  /* verilator lint_off UNUSEDSIGNAL */
  kk_rd_burst_t    reading;
  kk_rd_burst_t    responding;
  kk_rd_burst_t    scanning;
  kk_rd_burst_t    finishing;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head = queue_q.head;
  assign reading = burst_q[engine_q.burst];
  assign responding = burst_q[tag_q[3].burst];
  assign scanning = burst_q[scan_burst];
  assign finishing = burst_q[completing];

  // read engine
  logic [2:0] last_pos;
  logic       issue;
  logic       issue_last;

  assign last_pos = reading.start[2:0] + reading.length[2:0] - 3'd1;
  assign issue = reading.held && !reading.issued && !core_clear_i;
  assign issue_last = engine_q.word == reading.words - 5'd1;

  always_comb begin
    region_word_t region_word;
    region_word = region_word_t'(reading.start[KK_BPTR_W-1:3] + 13'(engine_q.word));

    engine_d = engine_q;
    request_d = '0;
    tag_d = {tag_q[2:0], tag_t'('0)};
    if (issue) begin
      request_d = '{
          valid: 1'b1,
          channel: reading.channel,
          addr: kk_waddr_t'({reading.channel, region_word})
      };
      tag_d[0] = '{
          valid: 1'b1,
          burst: engine_q.burst,
          word: engine_q.word,
          ring: kk_ring_index_t'(engine_q.issue),
          last: issue_last,
          end_pos: issue_last ? last_pos : 3'd7
      };
      engine_d.issue = engine_q.issue + kk_ring_ptr_t'(1);
      if (issue_last) begin
        engine_d.burst = engine_q.burst + kk_queue_index_t'(1);
        engine_d.word  = '0;
      end else begin
        engine_d.word = engine_q.word + 5'd1;
      end
    end
    if (core_clear_i) begin
      engine_d = '0;
      tag_d = '0;
    end
  end

  assign rd_req_o = request_q;

  // ring words and record head
  kk_ring_index_t  [2:0] ring_index;
  kk_word_t        [2:0] ring_data;
  logic            [2:0] ring_error;
  logic            [2:0] ring_double;
  logic                  head_loaded;
  logic                  release_head;
  logic                  damage_found;
  logic                  due_taken;
  kk_ch_t                due_channel;
  kk_queue_index_t       next;

  assign next = head + kk_queue_index_t'(1);

  kk_rd_ring #(
      .READS(3)
  ) u_ring (
      .clk_i        (clk_i),
      .rst_vote_ni  (rst_vote_ni),
      .write_i      (tag_q[3].valid),
      .write_index_i(tag_q[3].ring),
      .write_data_i (rd_rsp_i.data),
      .read_index_i (ring_index),
      .read_data_o  (ring_data),
      .read_error_o (ring_error),
      .read_double_o(ring_double)
  );

  // records that take the forced start flag if loaded now, found per entry to keep the channel
  // lookup off the head selection
  logic [BURSTS-1:0] forcing;

  always_comb begin
    for (int b = 0; b < BURSTS; b++) begin
      forcing[b] = burst_q[b].starts && |(flag_due_q & channel_bit(burst_q[b].channel));
    end
  end

  kk_rd_head u_head (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_en_i   (frame_en_i),
      .core_clear_i (core_clear_i),
      .head_i       (burst_q[head]),
      .next_i       (burst_q[next]),
      .head_force_i (forcing[head]),
      .next_force_i (forcing[next]),
      .ring_index_o (ring_index),
      .ring_data_i  (ring_data),
      .ring_error_i (ring_error),
      .ring_double_i(ring_double),
      .rec_head_o   (rec_head_o),
      .rec_pull_i   (rec_pull_i),
      .loaded_o     (head_loaded),
      .release_o    (release_head),
      .ring_error_o (ring_error_taken),
      .damage_o     (damage_found),
      .due_taken_o  (due_taken),
      .due_channel_o(due_channel),
      .mismatch_o   (misc_mismatch[5])
  );

  // flag-due channels
  // The damaged record is still the head in the cycle after its word is read, so that cycle sets
  // the head's channel. The set lands a cycle after the damage is found, which no load of the
  // channel can see, because its next record loads only after the damaged burst is released.
  always_comb begin
    flag_due_d = flag_due_q & ~channel_clear_i;
    if (due_taken) begin
      flag_due_d &= ~channel_bit(due_channel);
    end
    if (damage_found) begin
      flag_due_d |= channel_bit(burst_q[head].channel);
    end
    if (core_clear_i) begin
      flag_due_d = '0;
    end
  end

  // packet starts
  logic       scan_done;
  logic [7:0] scan_pkt_left;

  kk_rd_scan u_scan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (core_clear_i),
      .word_valid_i(tag_q[3].valid),
      .word_burst_i(tag_q[3].burst),
      .word_first_i(tag_q[3].word == '0),
      .word_last_i (tag_q[3].last),
      .word_end_i  (tag_q[3].end_pos),
      .word_data_i (rd_rsp_i.data),
      .entry_i     (scanning.entry),
      .cut_i       (scanning.cut),
      .scan_burst_o(scan_burst),
      .done_o      (scan_done),
      .pkt_left_o  (scan_pkt_left),
      .mismatch_o  (misc_mismatch[6])
  );

  // grant
  kk_bptr_t available;
  logic [7:0] grant_length;
  logic [4:0] grant_words;

  assign available = grant_commit_i - grant_start_i;
  assign grant_length = (available >= kk_bptr_t'(grant_burst_i)) ? grant_burst_i : available[7:0];
  assign grant_words = 5'((9'(grant_start_i[2:0]) + 9'(grant_length) + 9'd7) >> 3);

  // bursts
  logic [BURSTS-1:0] due;

  always_comb begin
    for (int b = 0; b < BURSTS; b++) begin
      due[b] = frame_en_i && burst_q[b].held && !burst_q[b].ready && burst_q[b].age == LAST_AGE;
    end
  end

  always_comb begin
    burst_d = burst_q;
    queue_d = queue_q;
    ring_d  = ring_q;

    for (int b = 0; b < BURSTS; b++) begin
      logic [7:0] kept;
      kept = burst_q[b].cut ? burst_q[b].cut_length : burst_q[b].length;

      // registered a cycle after the grant or the cut to keep these adders off the enable paths
      burst_d[b].finish = burst_q[b].start + kk_bptr_t'(burst_q[b].length);
      burst_d[b].dropped = burst_q[b].commit - burst_q[b].start - kk_bptr_t'(burst_q[b].cut_length);
      burst_d[b].starts = burst_q[b].pkt_left < kept;
      burst_d[b].flag = burst_q[b].since_flag == SINCE_MAX && burst_q[b].pkt_left < kept;

      // staging completes at the fifth enable after the grant
      if (frame_en_i && burst_q[b].held && !burst_q[b].ready) begin
        if (due[b]) begin
          burst_d[b].ready = 1'b1;
        end else begin
          burst_d[b].age = burst_q[b].age + 3'd1;
        end
      end
    end

    if (issue && issue_last) begin
      burst_d[engine_q.burst].issued = 1'b1;
    end

    // a double-bit error cuts the record before its word
    if (tag_q[3].valid && rd_rsp_i.ded && !responding.cut) begin
      burst_d[tag_q[3].burst].cut = 1'b1;
      burst_d[tag_q[3].burst].cut_length = (tag_q[3].word == '0) ? '0 :
          {tag_q[3].word, 3'b000} - 8'(responding.start[2:0]);
    end

    if (scan_done) begin
      burst_d[scan_burst].staged = 1'b1;
      burst_d[scan_burst].pkt_after = scan_pkt_left;
    end

    // a grant takes the tail entry and the ring words after the last burst
    if (grant_valid_i) begin
      burst_d[queue_q.tail] = '{
          held: 1'b1,
          issued: 1'b0,
          staged: 1'b0,
          ready: 1'b0,
          cut: 1'b0,
          flag: 1'b0,
          starts: 1'b0,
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
          pkt_after: '0,
          first: kk_ring_index_t'(ring_q.tail),
          words: grant_words
      };
      queue_d.tail = queue_q.tail + kk_queue_index_t'(1);
      ring_d.tail = ring_q.tail + kk_ring_ptr_t'(grant_words);
    end

    // release when the record and its marker are taken
    if (release_head) begin
      burst_d[head] = '0;
      queue_d.head  = head + kk_queue_index_t'(1);
      ring_d.head   = ring_q.head + kk_ring_ptr_t'(burst_q[head].words);
    end
    queue_d.count = queue_q.count + count_t'(grant_valid_i) - count_t'(release_head);

    if (core_clear_i) begin
      burst_d = '0;
      queue_d = '0;
      ring_d  = '0;
    end
  end

  // scheduler view
  kk_ring_ptr_t used;
  kk_ring_ptr_t waiting;

  assign used = ring_q.tail - ring_q.head;
  assign waiting = ring_q.tail - engine_q.issue;
  assign room_o = queue_q.count != count_t'(BURSTS) && used <= USED_MAX && waiting <= WAITING_MAX;

  always_comb begin
    completing = '0;
    for (int b = 0; b < BURSTS; b++) begin
      if (due[b]) begin
        completing = kk_queue_index_t'(b);
      end
    end
  end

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
    for (int b = 0; b < BURSTS; b++) begin
      if (burst_q[b].held) begin
        holding_o |= channel_bit(burst_q[b].channel);
        if (!burst_q[b].ready && !due[b]) begin
          staging_o |= channel_bit(burst_q[b].channel);
        end
      end
    end
  end

`ifndef SYNTHESIS
  // every burst is staged, and the head record loaded, before its completion enable
  for (genvar b = 0; b < BURSTS; b++) begin : g_burst_checks
    a_staged_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_vote_ni)
        due[b] |-> burst_q[b].staged && (kk_queue_index_t'(b) != head || head_loaded));
  end

  a_one_due :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni) $onehot0(due));

  a_grant_room :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni)
      grant_valid_i |-> queue_q.count != count_t'(BURSTS) && !burst_q[queue_q.tail].held &&
      used + kk_ring_ptr_t'(grant_words) <= kk_ring_ptr_t'(KK_RING_WORDS));

  a_grant_not_in_clear :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni)
      grant_valid_i |-> !core_clear_i && grant_length != '0);

  a_response_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni) tag_q[3].valid |-> rd_rsp_i.valid);

  a_burst_words :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni)
      tag_q[3].valid |-> tag_q[3].word < responding.words);

  a_queue_order :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni)
      queue_q.count != '0 |-> burst_q[queue_q.head].held);

  a_ring_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni)
      used <= kk_ring_ptr_t'(KK_RING_WORDS) && waiting <= used);

  a_flag_due_channel :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni)
      damage_found |-> burst_q[head].held && int'(burst_q[head].channel) < CFG.channels);

  a_empty_ring :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni) queue_q.count == '0 |-> used == '0);
`endif

endmodule

module kk_rd_head
  import kk_pkg::*;
(
    input  logic                 clk_i,
    input  kk_rst_t              rst_ni,
    input  logic                 frame_en_i,
    input  logic                 core_clear_i,
    // the head and the burst after it are each read for a few of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  kk_rd_burst_t         head_i,
    input  kk_rd_burst_t         next_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 head_force_i,
    input  logic                 next_force_i,
    output kk_ring_index_t [2:0] ring_index_o,
    input  kk_word_t       [2:0] ring_data_i,
    input  logic           [2:0] ring_error_i,
    input  logic           [2:0] ring_double_i,
    output kk_rec_head_t         rec_head_o,
    input  kk_rec_pull_t         rec_pull_i,
    output logic                 loaded_o,
    output logic                 release_o,
    output logic                 ring_error_o,
    output logic                 damage_o,
    output logic                 due_taken_o,
    output kk_ch_t               due_channel_o,
    output logic                 mismatch_o
);

  localparam logic [2:0] LAST_AGE = 3'(KK_STAGE_FRAMES - 1);

  // the two payload words in view and the ring word that follows them
  typedef struct packed {
    logic           loaded;
    logic           marker;
    logic           damaged;
    logic           forced;
    kk_word_t       current;
    kk_word_t       upcoming;
    logic [2:0]     offset;
    kk_ring_index_t fetch;
  } window_t;

  window_t            window_q;
  window_t            window_d;
  /* verilator lint_off UNUSEDSIGNAL */
  kk_rd_burst_t       loading;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               head_due;
  logic               head_valid;
  logic         [2:0] ring_take;
  logic               ring_error_d;
  logic               damage_d;
  logic               damage_q;
  logic               window_mismatch;
  logic               error_mismatch;
  logic               damage_mismatch;

  kk_tmr_reg #(
      .T(window_t)
  ) u_window (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (window_d),
      .q_o       (window_q),
      .mismatch_o(window_mismatch)
  );

  // ring errors of the words taken, counted a cycle later to keep the decoders off the monitor
  kk_tmr_reg #(
      .T(logic)
  ) u_ring_error (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (ring_error_d),
      .q_o       (ring_error_o),
      .mismatch_o(error_mismatch)
  );

  // A double-bit word of the record marks it damaged one cycle after its read, because the
  // take position that selects the word leaves no time for the flag in the same cycle. The
  // record's last take comes at least one cycle after its last read, so the marker is decided
  // with the late flag included.
  kk_tmr_reg #(
      .T(logic)
  ) u_damage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (damage_d),
      .q_o       (damage_q),
      .mismatch_o(damage_mismatch)
  );

  assign mismatch_o = window_mismatch || error_mismatch || damage_mismatch;

  // ring reads: first two words of the burst to load, and the next word of the head
  assign loading = window_q.loaded ? next_i : head_i;
  assign ring_index_o[0] = loading.first;
  assign ring_index_o[1] = loading.first + kk_ring_index_t'(1);
  assign ring_index_o[2] = window_q.fetch;

  assign head_due = frame_en_i && !head_i.ready && head_i.age == LAST_AGE;
  assign head_valid = window_q.loaded && head_i.held && (head_i.ready || head_due);
  assign release_o = head_valid && rec_pull_i.done &&
      (window_q.marker || !head_i.cut && !window_q.damaged && !damage_q);
  assign loaded_o = window_q.loaded;
  assign damage_o = damage_q;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic window_t load_window(kk_rd_burst_t burst, logic forced, kk_word_t first,
                                          kk_word_t second);
    window_t window;
    window.loaded = 1'b1;
    window.marker = burst.cut && burst.cut_length == '0;
    window.damaged = 1'b0;
    window.forced = forced;
    window.current = first;
    window.upcoming = second;
    window.offset = window.marker ? '0 : burst.start[2:0];
    window.fetch = burst.first + kk_ring_index_t'(2);
    return window;
  endfunction

  // word k of a burst carries record bytes if the kept bytes reach past its first byte. A cut
  // that keeps bytes ends on a word boundary, so the kept words are the cut length in whole
  // words plus one when the burst starts inside a word, and no adder is needed.
  function automatic logic carries(kk_rd_burst_t burst, kk_ring_index_t word);
    logic [5:0] cut_words;
    cut_words = 6'(burst.cut_length[7:3]);
    if (!burst.cut) begin
      return word < 6'(burst.words);
    end else if (burst.cut_length == '0) begin
      return 1'b0;
    end else if (burst.start[2:0] != '0) begin
      return word <= cut_words;
    end
    return word < cut_words;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    logic [3:0] moved;
    window_d = window_q;
    ring_take = '0;
    due_taken_o = 1'b0;
    moved = 4'(window_q.offset) + 4'(rec_pull_i.take);
    if (!window_q.loaded) begin
      if (head_i.held && head_i.staged) begin
        window_d = load_window(head_i, head_force_i, ring_data_i[0], ring_data_i[1]);
        ring_take[0] = carries(head_i, kk_ring_index_t'(0));
        ring_take[1] = carries(head_i, kk_ring_index_t'(1));
        due_taken_o = window_d.forced;
      end
    end else if (head_valid && rec_pull_i.done) begin
      if (release_o) begin
        window_d.loaded = 1'b0;
        if (next_i.held && next_i.staged) begin
          window_d = load_window(next_i, next_force_i, ring_data_i[0], ring_data_i[1]);
          ring_take[0] = carries(next_i, kk_ring_index_t'(0));
          ring_take[1] = carries(next_i, kk_ring_index_t'(1));
          due_taken_o = window_d.forced;
        end
      end else begin
        window_d.marker = 1'b1;
        window_d.offset = '0;
      end
    end else if (head_valid) begin
      window_d.offset = moved[2:0];
      if (moved[3] && !window_q.marker) begin
        window_d.current = window_q.upcoming;
        window_d.upcoming = ring_data_i[2];
        window_d.fetch = window_q.fetch + kk_ring_index_t'(1);
        ring_take[2] = carries(head_i, window_q.fetch - head_i.first);
      end
    end

    // a double-bit word read in the cycle before marks the record damaged
    window_d.damaged = window_d.damaged || damage_q;

    if (core_clear_i) begin
      window_d    = '0;
      ring_take   = '0;
      due_taken_o = 1'b0;
    end
  end

  assign due_channel_o = loading.channel;

  assign ring_error_d = |(ring_take & ring_error_i);
  assign damage_d = |(ring_take & ring_double_i);

  // record head
  logic [7:0] record_length;
  logic [7:0] marker_reason;
  kk_bptr_t marker_dropped;

  assign record_length = window_q.marker ? 8'(KK_MARK_BYTES) :
                         head_i.cut      ? head_i.cut_length : head_i.length;
  assign marker_reason = window_q.damaged ? KK_MARK_RING_DED : KK_MARK_DED;
  assign marker_dropped = head_i.cut ? head_i.dropped : '0;

  always_comb begin
    logic [2*KK_WORD_W-1:0] pair;
    logic [           31:0] marker_bytes;
    pair = {window_q.current, window_q.upcoming};
    marker_bytes = {marker_reason, marker_dropped, 8'h00} << (8 * window_q.offset);
    rec_head_o = '{
        valid: head_valid,
        kind: window_q.marker ? KK_REC_MARKER : KK_REC_DATA,
        channel: head_i.channel,
        start_flag: !window_q.marker && (head_i.flag || window_q.forced),
        start_offset: window_q.marker ? '0 : head_i.pkt_left,
        length: record_length,
        bytes: pair[2*KK_WORD_W-1-8*window_q.offset-:32]
    };
    if (window_q.marker) begin
      rec_head_o.bytes = marker_bytes;
    end
  end

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  // bytes of the record already taken, from the window position
  kk_ring_index_t       steps;
  logic           [8:0] taken;
  logic           [8:0] words_passed;

  assign steps = window_q.fetch - head_i.first - kk_ring_index_t'(2);
  assign words_passed = 9'(steps);
  assign taken = window_q.marker ? 9'(window_q.offset) :
                 (words_passed << 3) + 9'(window_q.offset) - 9'(head_i.start[2:0]);

  a_pull_valid :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      rec_pull_i.take != '0 || rec_pull_i.done |-> head_valid);

  a_pull_size :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      head_valid && !rec_pull_i.done |->
      rec_pull_i.take <= 3'd4 && taken + 9'(rec_pull_i.take) < 9'(rec_head_o.length));

  a_pull_done :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      head_valid && rec_pull_i.done |-> taken + 9'(rec_pull_i.take) == 9'(rec_head_o.length));

  a_damaged_marker :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      release_o && window_q.damaged |-> window_q.marker);

  a_damage_in_record :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      !window_q.damaged && window_d.damaged |-> window_d.loaded && !window_q.marker);

  a_forced_start :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      head_valid && window_q.forced |-> head_i.starts);

  a_window_in_burst :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      head_valid && !window_q.marker |-> words_passed < 9'(head_i.words));
`endif

endmodule

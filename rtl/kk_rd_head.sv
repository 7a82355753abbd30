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
    output kk_ring_index_t [2:0] ring_index_o,
    input  kk_word_t       [2:0] ring_data_i,
    output kk_rec_head_t         rec_head_o,
    input  kk_rec_pull_t         rec_pull_i,
    output logic                 loaded_o,
    output logic                 release_o,
    output logic                 mismatch_o
);

  localparam logic [2:0] LAST_AGE = 3'(KK_STAGE_FRAMES - 1);

  // the two payload words in view and the ring word that follows them
  typedef struct packed {
    logic           loaded;
    logic           marker;
    kk_word_t       current;
    kk_word_t       upcoming;
    logic [2:0]     offset;
    kk_ring_index_t fetch;
  } window_t;

  window_t      window_q;
  window_t      window_d;
  /* verilator lint_off UNUSEDSIGNAL */
  kk_rd_burst_t loading;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         head_due;
  logic         head_valid;

  kk_tmr_reg #(
      .T(window_t)
  ) u_window (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (window_d),
      .q_o       (window_q),
      .mismatch_o(mismatch_o)
  );

  // ring reads: first two words of the burst to load, and the next word of the head
  assign loading = window_q.loaded ? next_i : head_i;
  assign ring_index_o[0] = loading.first;
  assign ring_index_o[1] = loading.first + kk_ring_index_t'(1);
  assign ring_index_o[2] = window_q.fetch;

  assign head_due = frame_en_i && !head_i.ready && head_i.age == LAST_AGE;
  assign head_valid = window_q.loaded && head_i.held && (head_i.ready || head_due);
  assign release_o = head_valid && rec_pull_i.done && (window_q.marker || !head_i.cut);
  assign loaded_o = window_q.loaded;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic window_t load_window(kk_rd_burst_t burst, kk_word_t first, kk_word_t second);
    window_t window;
    window.loaded = 1'b1;
    window.marker = burst.cut && burst.cut_length == '0;
    window.current = first;
    window.upcoming = second;
    window.offset = window.marker ? '0 : burst.start[2:0];
    window.fetch = burst.first + kk_ring_index_t'(2);
    return window;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    logic [3:0] moved;
    window_d = window_q;
    moved = 4'(window_q.offset) + 4'(rec_pull_i.take);
    if (!window_q.loaded) begin
      if (head_i.held && head_i.staged) begin
        window_d = load_window(head_i, ring_data_i[0], ring_data_i[1]);
      end
    end else if (head_valid && rec_pull_i.done) begin
      if (release_o) begin
        window_d.loaded = 1'b0;
        if (next_i.held && next_i.staged) begin
          window_d = load_window(next_i, ring_data_i[0], ring_data_i[1]);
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
      end
    end
    if (core_clear_i) begin
      window_d = '0;
    end
  end

  // record head
  logic [7:0] record_length;

  assign record_length = window_q.marker ? 8'(KK_MARK_BYTES) :
                         head_i.cut      ? head_i.cut_length : head_i.length;

  always_comb begin
    logic [2*KK_WORD_W-1:0] pair;
    logic [           31:0] marker_bytes;
    pair = {window_q.current, window_q.upcoming};
    marker_bytes = {KK_MARK_DED, head_i.dropped, 8'h00} << (8 * window_q.offset);
    rec_head_o = '{
        valid: head_valid,
        kind: window_q.marker ? KK_REC_MARKER : KK_REC_DATA,
        channel: head_i.channel,
        start_flag: !window_q.marker && head_i.flag,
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

  a_window_in_burst :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      head_valid && !window_q.marker |-> words_passed < 9'(head_i.words));
`endif

endmodule

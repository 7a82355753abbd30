module kk_prio_queue
  import kk_pkg::*;
(
    input  logic                                       clk_i,
    input  kk_rst_t                                    rst_ni,
    input  logic                                       rst_vote_ni,
    input  logic                                       reply_valid_i,
    input  kk_word_t                                   reply_i,
    input  logic                                       reply_fill_i,
    input  logic         [                       23:0] fill_i,
    input  logic                                       status_valid_i,
    input  kk_word_t                                   status_i,
    output logic                                       valid_o,
    output logic         [$clog2(KK_PRIO_DEPTH+1)-1:0] count_o,
    output kk_prio_msg_t                               msg_o,
    input  logic                                       pop_i,
    output logic                                       lost_o,
    output logic                                       mismatch_o
);

  localparam int unsigned Depth = KK_PRIO_DEPTH;
  localparam int unsigned IndexWidth = $clog2(Depth);
  localparam int unsigned CountWidth = IndexWidth + 1;
  localparam int unsigned EntryBytes = KK_WORD_BYTES;
  localparam int unsigned FillBytes = 3;
  localparam int unsigned FillFirst = KK_REPLY_BYTES - FillBytes;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [EntryBytes-1:0][7:0] entry_t;

  typedef struct packed {
    index_t head;
    count_t count;
  } pointers_t;

  typedef struct packed {
    logic   armed;
    index_t slot;
    logic   lost_extra;
  } pending_t;

  pointers_t             pointers_d;
  pointers_t             pointers_q;
  pending_t              pending_d;
  pending_t              pending_q;
  logic                  pointers_mismatch;
  logic                  pending_mismatch;

  kk_code_t              code_q            [Depth];
  kk_code_t              code_d            [Depth];
  entry_t                entry             [Depth];
  entry_t                entry_next        [Depth];
  logic      [Depth-1:0] entry_sbe;
  logic      [Depth-1:0] entry_ded;

  index_t                tail;
  index_t                status_slot;
  logic                  reply_take;
  logic                  status_take;
  logic      [      1:0] drops;
  logic                  pop;
  entry_t                head_entry;

  // admission
  // a message that finds the queue full is dropped even when a pop happens in the same
  // cycle, and a reply goes ahead of a status message
  assign tail = pointers_q.head + index_t'(pointers_q.count);
  assign reply_take = reply_valid_i && pointers_q.count < count_t'(Depth);
  assign status_take = status_valid_i &&
      (pointers_q.count + count_t'(reply_take)) < count_t'(Depth);
  assign status_slot = tail + index_t'(reply_take);
  assign drops = 2'(reply_valid_i && !reply_take) + 2'(status_valid_i && !status_take);
  assign pop = pop_i && valid_o;

  always_comb begin
    pointers_d.head = pointers_q.head + index_t'(pop);
    pointers_d.count = pointers_q.count - count_t'(pop) + count_t'(reply_take) +
        count_t'(status_take);
  end

  kk_tmr_reg #(
      .T(pointers_t)
  ) u_pointers (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (pointers_d),
      .q_o       (pointers_q),
      .mismatch_o(pointers_mismatch)
  );

  // reply completion and second drop
  // replies and status messages each come at most once per frame, which keeps a drop
  // carried into the next cycle clear of any other
  always_comb begin
    pending_d.armed = reply_take && reply_fill_i;
    pending_d.slot = tail;
    pending_d.lost_extra = drops == 2'd2;
  end

  kk_tmr_reg #(
      .T(pending_t)
  ) u_pending (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (pending_d),
      .q_o       (pending_q),
      .mismatch_o(pending_mismatch)
  );

  assign lost_o = drops != '0 || pending_q.lost_extra;

  // message store, rewritten every cycle to repair single upsets
  for (genvar k = 0; k < Depth; k++) begin : g_entry
    kk_word_t data;
    kk_code_t code;

    kk_secded_dec u_dec (
        .code_i(code_q[k]),
        .data_o(data),
        .sbe_o (entry_sbe[k]),
        .ded_o (entry_ded[k])
    );

    assign entry[k] = entry_t'(data);

    always_comb begin
      entry_next[k] = entry[k];
      if (pending_q.armed && pending_q.slot == index_t'(k)) begin
        for (int unsigned b = 0; b < FillBytes; b++) begin
          entry_next[k][FillFirst+b] = fill_i[8*(FillBytes-1-b)+:8];
        end
      end
      if (reply_take && tail == index_t'(k)) begin
        entry_next[k] = entry_t'(reply_i);
      end
      if (status_take && status_slot == index_t'(k)) begin
        entry_next[k] = entry_t'(status_i);
      end
    end

    kk_secded_enc u_enc (
        .data_i(kk_word_t'(entry_next[k])),
        .code_o(code)
    );

    assign code_d[k] = code;

    always_ff @(posedge clk_i or negedge rst_vote_ni) begin
      if (!rst_vote_ni) begin
        code_q[k] <= '0;
      end else begin
        code_q[k] <= code_d[k];
      end
    end
  end

  // head message
  always_comb begin
    head_entry = entry[pointers_q.head];
    if (pending_q.armed && pending_q.slot == pointers_q.head) begin
      for (int unsigned b = 0; b < FillBytes; b++) begin
        head_entry[FillFirst+b] = fill_i[8*(FillBytes-1-b)+:8];
      end
    end
  end

  always_comb begin
    msg_o = '0;
    msg_o.length = head_entry[0] == KK_MSG_STATUS ? 5'(KK_STATUS_BYTES) : 5'(KK_REPLY_BYTES);
    for (int unsigned b = 0; b < EntryBytes; b++) begin
      msg_o.bytes[b] = head_entry[b];
    end
  end

  assign valid_o = pointers_q.count != '0;
  assign count_o = pointers_q.count;
  // a corrected entry is an upset like a disagreeing copy
  assign mismatch_o = pointers_mismatch || pending_mismatch || (|entry_sbe) || (|entry_ded);

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) pointers_q.count <= count_t'(Depth));

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) pop_i |-> valid_o);

  a_fill_slot_kept :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      pending_q.armed |-> !(reply_take && tail == pending_q.slot) &&
      !(status_take && status_slot == pending_q.slot));

  a_lost_extra_alone :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) pending_q.lost_extra |-> drops == '0);

  a_no_double_upset :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) entry_ded == '0);

  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      status_take && reply_valid_i |-> reply_take);
`endif

endmodule

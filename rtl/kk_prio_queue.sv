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
    input  kk_word_t                                   status_fill_i,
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
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned EntryBytes = KK_WORD_BYTES;
  localparam int unsigned FillBytes = 3;
  localparam int unsigned FillFirst = KK_REPLY_BYTES - FillBytes;
  localparam int unsigned DamagedBytes = EntryBytes;
  localparam int unsigned SumWidth = IndexWidth + 2;

  // status bytes written in the cycle after the message: frame number, code flags, switch frame
  localparam kk_word_t StatusFillMask = 64'h00FF_FF1C_FFFF_0000;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [EntryBytes-1:0][7:0] entry_t;
  typedef logic [KK_CHECK_W-1:0] check_t;

  typedef struct packed {
    index_t head;
    count_t count;
  } pointers_t;

  typedef struct packed {
    logic   armed;
    index_t slot;
    logic   status_armed;
    index_t status_slot;
    logic   lost_extra;
  } pending_t;

  pointers_t             pointers_d;
  pointers_t             pointers_q;
  pending_t              pending_d;
  pending_t              pending_q;
  logic                  pointers_mismatch;
  logic                  pending_mismatch;

  kk_code_t              code_q              [Depth];
  kk_code_t              code_d              [Depth];
  entry_t                entry               [Depth];
  entry_t                entry_kept          [Depth];
  logic      [Depth-1:0] entry_sbe;
  logic      [Depth-1:0] entry_uncorrectable;
  logic      [Depth-1:0] entry_ded;
  logic      [Depth-1:0] entry_upset;
  logic      [Depth-1:0] entry_error;
  kk_code_t              reply_code;
  kk_code_t              status_code;

  index_t                tail;
  index_t                status_slot;
  logic                  reply_take;
  logic                  status_take;
  logic      [      1:0] drops;
  logic                  pop;
  entry_t                head_entry;
  logic                  head_damaged;

  function automatic index_t wrap(logic [SumWidth-1:0] sum);
    return sum >= SumWidth'(Depth) ? index_t'(sum - SumWidth'(Depth)) : index_t'(sum);
  endfunction

  function automatic entry_t status_filled(entry_t stored, kk_word_t fill);
    return entry_t'((kk_word_t'(stored) & ~StatusFillMask) | (fill & StatusFillMask));
  endfunction

  // admission
  // a message that finds the queue full is dropped even when a pop happens in the same
  // cycle, and a reply goes ahead of a status message
  assign tail = wrap(SumWidth'(pointers_q.head) + SumWidth'(pointers_q.count));
  assign reply_take = reply_valid_i && pointers_q.count < count_t'(Depth);
  assign status_take = status_valid_i &&
      (pointers_q.count + count_t'(reply_take)) < count_t'(Depth);
  assign status_slot = wrap(SumWidth'(tail) + SumWidth'(reply_take));
  assign drops = 2'(reply_valid_i && !reply_take) + 2'(status_valid_i && !status_take);
  assign pop = pop_i && valid_o;

  always_comb begin
    pointers_d.head = wrap(SumWidth'(pointers_q.head) + SumWidth'(pop));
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

  // reply and status completion, second drop
  // replies and status messages each come at most once per frame, which keeps a drop
  // carried into the next cycle clear of any other
  always_comb begin
    pending_d.armed = reply_take && reply_fill_i;
    pending_d.slot = tail;
    pending_d.status_armed = status_take;
    pending_d.status_slot = status_slot;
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

  // new messages, encoded before the slot is chosen
  kk_secded_enc u_reply_enc (
      .data_i(reply_i),
      .code_o(reply_code)
  );

  kk_secded_enc u_status_enc (
      .data_i(status_i),
      .code_o(status_code)
  );

  // message store, rewritten every cycle to repair single upsets
  // An entry read with a double-bit error is written back poisoned, fill bytes included, until a
  // new message replaces it. A new upset, one not yet poisoned, also poisons a message written in
  // its cycle, so that the write cannot hide it.
  for (genvar k = 0; k < Depth; k++) begin : g_entry
    kk_word_t data;
    kk_code_t kept_code;
    check_t   syndrome;
    check_t   kept_poison;
    check_t   new_poison;

    kk_secded_dec u_dec (
        .code_i(code_q[k]),
        .data_o(data),
        .sbe_o (entry_sbe[k]),
        .ded_o (entry_uncorrectable[k])
    );

    assign entry[k] = entry_t'(data);
    assign syndrome = code_q[k][KK_WORD_W+:KK_CHECK_W] ^ kk_secded_pkg::kk_secded_check(
        code_q[k][KK_WORD_W-1:0]
    );
    assign entry_error[k] = syndrome != '0 && syndrome != kk_secded_pkg::KK_SECDED_POISON;

    // every column of the code has odd weight, so a double-bit error leaves an even-weight
    // syndrome, found without waiting for the column match that sets ded_o
    assign entry_ded[k] = syndrome != '0 && !(^syndrome);
    assign entry_upset[k] = entry_ded[k] && syndrome != kk_secded_pkg::KK_SECDED_POISON;

    always_comb begin
      entry_kept[k] = entry[k];
      if (pending_q.armed && pending_q.slot == index_t'(k)) begin
        for (int unsigned b = 0; b < FillBytes; b++) begin
          entry_kept[k][FillFirst+b] = fill_i[8*(FillBytes-1-b)+:8];
        end
      end
      if (pending_q.status_armed && pending_q.status_slot == index_t'(k)) begin
        entry_kept[k] = status_filled(entry[k], status_fill_i);
      end
    end

    kk_secded_enc u_enc (
        .data_i(kk_word_t'(entry_kept[k])),
        .code_o(kept_code)
    );

    assign kept_poison = entry_ded[k] ? kk_secded_pkg::KK_SECDED_POISON : '0;
    assign new_poison  = entry_upset[k] ? kk_secded_pkg::KK_SECDED_POISON : '0;

    always_comb begin
      code_d[k] = kept_code ^ {kept_poison, KK_WORD_W'(0)};
      if (reply_take && tail == index_t'(k)) begin
        code_d[k] = reply_code ^ {new_poison, KK_WORD_W'(0)};
      end
      if (status_take && status_slot == index_t'(k)) begin
        code_d[k] = status_code ^ {new_poison, KK_WORD_W'(0)};
      end
    end

    always_ff @(posedge clk_i or negedge rst_vote_ni) begin
      if (!rst_vote_ni) begin
        code_q[k] <= '0;
      end else begin
        code_q[k] <= code_d[k];
      end
    end
  end

  // head message
  // a poisoned head goes out whole as a damaged message, whatever its type byte reads
  always_comb begin
    head_entry   = '0;
    head_damaged = 1'b0;
    for (int unsigned k = 0; k < Depth; k++) begin
      if (pointers_q.head == index_t'(k)) begin
        head_entry   = entry[k];
        head_damaged = entry_ded[k];
      end
    end
    if (pending_q.armed && pending_q.slot == pointers_q.head) begin
      for (int unsigned b = 0; b < FillBytes; b++) begin
        head_entry[FillFirst+b] = fill_i[8*(FillBytes-1-b)+:8];
      end
    end
    if (pending_q.status_armed && pending_q.status_slot == pointers_q.head) begin
      head_entry = status_filled(head_entry, status_fill_i);
    end
  end

  always_comb begin
    msg_o = '0;
    for (int unsigned b = 0; b < EntryBytes; b++) begin
      msg_o.bytes[b] = head_entry[b];
    end
    if (head_damaged) begin
      msg_o.length   = 5'(DamagedBytes);
      msg_o.bytes[0] = KK_MSG_DAMAGED;
    end else if (head_entry[0] == KK_MSG_STATUS) begin
      msg_o.length = 5'(KK_STATUS_BYTES);
    end else begin
      msg_o.length = 5'(KK_REPLY_BYTES);
    end
  end

  assign valid_o = pointers_q.count != '0;
  assign count_o = pointers_q.count;
  // a corrected or newly poisoned entry is an upset like a disagreeing copy
  assign mismatch_o = pointers_mismatch || pending_mismatch || (|entry_error);

  // errors are counted and judged from the syndrome
  logic unused_queue;
  assign unused_queue = ^{entry_sbe, entry_uncorrectable};

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) pointers_q.count <= count_t'(Depth));

  a_head_range :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) pointers_q.head < index_t'(Depth));

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) pop_i |-> valid_o);

  a_fill_slot_kept :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      pending_q.armed |-> !(reply_take && tail == pending_q.slot) &&
      !(status_take && status_slot == pending_q.slot));

  a_status_slot_kept :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      pending_q.status_armed |-> !(reply_take && tail == pending_q.status_slot) &&
      !status_take && !(pending_q.armed && pending_q.slot == pending_q.status_slot));

  a_lost_extra_alone :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) pending_q.lost_extra |-> drops == '0);

  a_damaged_head :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      valid_o && head_damaged |-> msg_o.length == 5'(DamagedBytes) &&
      msg_o.bytes[0] == KK_MSG_DAMAGED);

  a_message_type :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      valid_o |-> msg_o.bytes[0] inside {KK_MSG_REPLY, KK_MSG_STATUS, KK_MSG_DAMAGED});

  for (genvar k = 0; k < Depth; k++) begin : g_entry_check
    check_t written_syndrome;
    logic   replaced;

    assign written_syndrome = code_d[k][KK_WORD_W+:KK_CHECK_W] ^ kk_secded_pkg::kk_secded_check(
        code_d[k][KK_WORD_W-1:0]
    );
    assign replaced = reply_take && tail == index_t'(k) ||
        status_take && status_slot == index_t'(k);

    a_written_poisoned :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        entry_upset[k] || entry_ded[k] && !replaced |->
        written_syndrome == kk_secded_pkg::KK_SECDED_POISON);

    a_written_clean :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        !entry_upset[k] && (!entry_ded[k] || replaced) |-> written_syndrome == '0);
  end

  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      status_take && reply_valid_i |-> reply_take);
`endif

endmodule

module kk_up_pcheck
  import kk_pkg::*;
(
    input  logic                                                       clk_i,
    input  logic                                                       rst_vote_ni,
    input  logic                                                       take_i,
    input  logic                                                       hold_i,
    input  kk_chk_dec_t                                                result_i,
    input  kk_up_code_e                                                code_i,
    input  logic                                                       consecutive_i,
    input  logic                                                       prbs_i,
    input  logic                                                       prbs_previous_i,
    input  logic                                                       compare_i,
    input  kk_payload_t                                                payload_i,
    output logic        [              $clog2(KK_CHK_CODEWORDS+1)-1:0] corrected_o,
    output logic        [$clog2(KK_CHK_CODEWORDS*KK_CHK_T_FEC8+1)-1:0] symbols_o,
    output logic        [              $clog2(KK_CHK_CODEWORDS+1)-1:0] uncorrectable_o,
    output logic        [               $clog2(KK_UP_PAYLOAD_W+1)-1:0] compare_o,
    output logic        [               $clog2(KK_UP_PAYLOAD_W+1)-1:0] prbs_o
);

  localparam int unsigned Bits = KK_UP_PAYLOAD_W;
  localparam int unsigned Bytes = KK_UP_PAYLOAD_BYTES;
  localparam int unsigned BitsFec8 = 8 * KK_UP_PAYLOAD_BYTES_FEC8;
  localparam int unsigned Codewords = KK_CHK_CODEWORDS;
  localparam int unsigned Span = KK_UP_SCRAMBLER_W;
  localparam int unsigned Tap = KK_UP_SCRAMBLER_TAP;
  localparam int unsigned PrbsSpan = 31;
  localparam int unsigned PrbsTap = 28;
  localparam int unsigned Groups = 4;
  localparam int unsigned GroupBytes = (Bytes + Groups - 1) / Groups;
  localparam int unsigned ByteCountWidth = $clog2(8 + 1);
  localparam int unsigned GroupWidth = $clog2(8 * GroupBytes + 1);
  localparam int unsigned CountWidth = $bits(compare_o);

  typedef logic [Bits-1:0] bits_t;
  typedef logic [Bytes-1:0][ByteCountWidth-1:0] byte_counts_t;
  typedef logic [Groups-1:0][GroupWidth-1:0] group_counts_t;

  typedef struct packed {
    logic [$bits(corrected_o)-1:0]     corrected;
    logic [$bits(symbols_o)-1:0]       symbols;
    logic [$bits(uncorrectable_o)-1:0] uncorrectable;
  } words_t;

  // stream bit i of a frame sits at position Bits - 1 - i, as in the payload
  function automatic bits_t bits_from(int unsigned first);
    bits_t mask;
    for (int unsigned i = 0; i < Bits; i++) begin
      mask[Bits-1-i] = i >= first;
    end
    return mask;
  endfunction

  function automatic bits_t bits_below(int unsigned last);
    bits_t mask;
    for (int unsigned i = 0; i < Bits; i++) begin
      mask[Bits-1-i] = i < last;
    end
    return mask;
  endfunction

  // validity rules
  // a bit needs the Span bits before it in the stream since the last gap to be descrambled,
  // and PrbsSpan descrambled bits before it in PRBS-checked frames to be checked
  localparam bits_t FullStandard = bits_below(Bits);
  localparam bits_t FullFec8 = bits_below(BitsFec8);
  localparam bits_t AfterGap = bits_from(Span);
  localparam bits_t AfterPrbsStart = bits_from(PrbsSpan);
  localparam bits_t AfterGapPrbs = bits_from(Span + PrbsSpan);

  function automatic logic [ByteCountWidth-1:0] byte_ones(logic [7:0] value);
    return ByteCountWidth'($countones(value));
  endfunction

  logic                              unused_tag;
  bits_t                             stream;
  logic          [         Span-1:0] stream_history_q;
  logic          [         Span-1:0] stream_history_d;
  logic          [    Span+Bits-1:0] scrambled;
  bits_t                             descrambled;
  logic          [     PrbsSpan-1:0] prbs_history_q;
  logic          [     PrbsSpan-1:0] prbs_history_d;
  logic          [PrbsSpan+Bits-1:0] checked;
  bits_t                             in_frame;
  bits_t                             valid;
  bits_t                             prbs_mask;
  bits_t                             compare_bits;
  bits_t                             prbs_bits;
  words_t                            words_d;
  byte_counts_t                      compare_bytes_d;
  byte_counts_t                      prbs_bytes_d;
  byte_counts_t                      compare_bytes_q;
  byte_counts_t                      prbs_bytes_q;
  words_t                            words_q;
  group_counts_t                     compare_groups_d;
  group_counts_t                     prbs_groups_d;
  group_counts_t                     compare_groups_q;
  group_counts_t                     prbs_groups_q;
  words_t                            words_group_q;
  logic          [   CountWidth-1:0] compare_total;
  logic          [   CountWidth-1:0] prbs_total;

  // the unit's own record gives the frame and its code
  assign unused_tag = result_i.valid ^ result_i.code;

  // payload bytes after correction, even bytes from codeword A
  always_comb begin
    stream = '0;
    for (int unsigned i = 0; i < Bytes; i++) begin
      stream[Bits-1-8*i-:8] = result_i.codeword[i%Codewords][i/Codewords];
    end
    if (code_i == KK_CODE_FEC8) begin
      stream = stream & FullFec8;
    end
  end

  // descrambler, bit 0 of the history being the last stream bit of the previous frame
  assign scrambled = {stream_history_q, stream};

  assign descrambled = scrambled[Bits-1:0] ^ scrambled[Tap+:Bits] ^ scrambled[Span+:Bits];

  // prbs-31 rule on the descrambled stream
  assign checked = {prbs_history_q, descrambled};

  assign prbs_bits = prbs_mask & (checked[Bits-1:0] ^ checked[PrbsTap+:Bits] ^
      checked[PrbsSpan+:Bits]);

  // bits that are compared and checked
  always_comb begin
    in_frame = code_i == KK_CODE_FEC8 ? FullFec8 : FullStandard;
    valid = in_frame & (consecutive_i ? '1 : AfterGap);
    if (!prbs_i) begin
      prbs_mask = '0;
    end else if (!consecutive_i) begin
      prbs_mask = in_frame & AfterGapPrbs;
    end else if (!prbs_previous_i) begin
      prbs_mask = in_frame & AfterPrbsStart;
    end else begin
      prbs_mask = in_frame;
    end
  end

  assign compare_bits = compare_i ? valid & (descrambled ^ payload_i) : '0;

  // history for the next frame, which ends earlier in fec8
  always_comb begin
    stream_history_d = stream_history_q;
    prbs_history_d   = prbs_history_q;
    if (take_i) begin
      if (code_i == KK_CODE_FEC8) begin
        stream_history_d = stream[Bits-BitsFec8+:Span];
        prbs_history_d   = descrambled[Bits-BitsFec8+:PrbsSpan];
      end else begin
        stream_history_d = stream[Span-1:0];
        prbs_history_d   = descrambled[PrbsSpan-1:0];
      end
    end
  end

  // codeword counts
  always_comb begin
    words_d = '0;
    for (int unsigned k = 0; k < Codewords; k++) begin
      if (result_i.uncorrectable[k]) begin
        words_d.uncorrectable += 1'b1;
      end else if (result_i.corrected[k] != '0) begin
        words_d.corrected += 1'b1;
        words_d.symbols = words_d.symbols + 4'(result_i.corrected[k]);
      end
    end
  end

  // bit counts, bytes in the first stage
  always_comb begin
    for (int unsigned i = 0; i < Bytes; i++) begin
      compare_bytes_d[i] = byte_ones(compare_bits[Bits-1-8*i-:8]);
      prbs_bytes_d[i] = byte_ones(prbs_bits[Bits-1-8*i-:8]);
    end
  end

  // then groups of bytes, then the frame
  always_comb begin
    compare_groups_d = '0;
    prbs_groups_d = '0;
    for (int unsigned i = 0; i < Bytes; i++) begin
      compare_groups_d[i/GroupBytes] += GroupWidth'(compare_bytes_q[i]);
      prbs_groups_d[i/GroupBytes] += GroupWidth'(prbs_bytes_q[i]);
    end
  end

  always_comb begin
    compare_total = '0;
    prbs_total = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      compare_total += CountWidth'(compare_groups_q[g]);
      prbs_total += CountWidth'(prbs_groups_q[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      stream_history_q <= '0;
      prbs_history_q <= '0;
      compare_bytes_q <= '0;
      prbs_bytes_q <= '0;
      words_q <= '0;
      compare_groups_q <= '0;
      prbs_groups_q <= '0;
      words_group_q <= '0;
    end else begin
      stream_history_q <= stream_history_d;
      prbs_history_q <= prbs_history_d;
      compare_bytes_q <= compare_bytes_d;
      prbs_bytes_q <= prbs_bytes_d;
      words_q <= words_d;
      compare_groups_q <= compare_groups_d;
      prbs_groups_q <= prbs_groups_d;
      words_group_q <= words_q;
    end
  end

  // totals held until the counters take them
  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      corrected_o <= '0;
      symbols_o <= '0;
      uncorrectable_o <= '0;
      compare_o <= '0;
      prbs_o <= '0;
    end else if (hold_i) begin
      corrected_o <= words_group_q.corrected;
      symbols_o <= words_group_q.symbols;
      uncorrectable_o <= words_group_q.uncorrectable;
      compare_o <= compare_total;
      prbs_o <= prbs_total;
    end
  end

  // one frame of history serves both rules only if the shorter frame holds both spans
  if (BitsFec8 < Span + PrbsSpan) begin : g_bad_span
    $error("kk_up_pcheck: the histories must fit one frame");
  end

`ifndef SYNTHESIS
  a_compare_bound :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni) compare_o <= CountWidth'(Bits));

  a_prbs_bound :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni) prbs_o <= CountWidth'(Bits));

  a_symbols_bound :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni) symbols_o <= $bits(
      symbols_o
  )'(Codewords * KK_CHK_T_FEC8));
`endif

endmodule

module kk_ch_suppress
  import kk_pkg::*;
(
    input  logic               clk_i,
    input  kk_rst_t            rst_ni,
    input  kk_suppress_t       suppress_i,
    input  logic               length_i,
    input  logic               payload_i,
    input  logic         [7:0] data_i,
    input  kk_bptr_t           commit_ptr_i,
    input  kk_word_t           rollback_data_i,
    input  logic               rollback_ded_i,
    output logic               hit_o,
    output logic               shorten_o,
    output kk_bptr_t           end_ptr_o,
    output kk_word_t           word_o,
    output logic               word_poison_o,
    output logic               refill_o,
    output kk_word_t           refill_word_o,
    output logic               mismatch_o
);

  localparam int unsigned Lanes = KK_WORD_BYTES;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned KeepMax = 2 ** KK_KEEP_W - 1;

  typedef logic [LaneW-1:0] lane_t;

  typedef struct packed {
    logic                    armed;
    kk_keep_t                keep;
    kk_keep_t                taken;
    logic                    nonzero;
    logic [KeepMax-1:0][7:0] kept;
  } header_t;

  header_t header_q;
  header_t header_d;

  // pair latched at the length byte, then header bytes and zero check over the payload
  always_comb begin
    header_d = header_q;
    if (length_i) begin
      header_d.armed = suppress_i.enable && data_i > 8'(suppress_i.keep);
      header_d.keep = suppress_i.keep;
      header_d.taken = '0;
      header_d.nonzero = 1'b0;
    end else if (payload_i) begin
      if (header_q.taken < header_q.keep) begin
        for (int k = 0; k < KeepMax; k++) begin
          if (header_q.taken == KK_KEEP_W'(k)) begin
            header_d.kept[k] = data_i;
          end
        end
        header_d.taken = header_q.taken + kk_keep_t'(1);
      end else if (data_i != 8'h00) begin
        header_d.nonzero = 1'b1;
      end
    end
  end

  kk_tmr_reg #(
      .T(header_t)
  ) u_header (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (header_d),
      .q_o       (header_q),
      .mismatch_o(mismatch_o)
  );

  assign hit_o = header_q.armed && !header_q.nonzero;
  assign shorten_o = hit_o && header_q.keep != '0;

  // short packet from the commit pointer
  lane_t                  index;
  logic  [KeepMax:0][7:0] short_bytes;
  logic  [Lanes-1:0]      in_short;

  assign index = commit_ptr_i[LaneW-1:0];
  assign short_bytes = {header_q.kept, 8'(header_q.keep)};

  always_comb begin
    word_o = rollback_data_i;
    refill_word_o = rollback_data_i;
    for (int j = 0; j < Lanes; j++) begin
      lane_t offset;
      offset = lane_t'(j) - index;
      in_short[j] = header_q.keep != '0 && offset <= lane_t'(header_q.keep);
      if (in_short[j]) begin
        word_o[(Lanes-1-j)*8+:8] = short_bytes[offset[KK_KEEP_W-1:0]];
        if (lane_t'(j) >= index) begin
          refill_word_o[(Lanes-1-j)*8+:8] = short_bytes[offset[KK_KEEP_W-1:0]];
        end
      end
    end
  end

  assign end_ptr_o = commit_ptr_i + (header_q.keep != '0 ? kk_bptr_t'(header_q.keep) + 1'b1 : '0);
  assign refill_o = header_q.keep != '0 &&
      ({1'b0, index} + (LaneW + 1)'(header_q.keep)) >= (LaneW + 1)'(Lanes - 1);

  // a short packet that starts a new word leaves only its own bytes in it
  assign word_poison_o = rollback_ded_i && !in_short[0];

`ifndef SYNTHESIS
  logic check_rst_n;
  assign check_rst_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  a_taken_bound :
  assert property (@(posedge clk_i) disable iff (!check_rst_n) header_q.taken <= header_q.keep);

  // the last short byte lands in the word after the one holding the commit pointer at most
  a_short_span :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      refill_o |-> index >= lane_t'(Lanes - 1 - KeepMax));
`endif

endmodule

module kk_rd_scan
  import kk_pkg::*;
(
    input  logic                  clk_i,
    input  kk_rst_t               rst_ni,
    input  logic                  clear_i,
    input  logic                  word_valid_i,
    input  kk_queue_index_t       word_burst_i,
    input  logic                  word_first_i,
    input  logic                  word_last_i,
    input  logic            [2:0] word_end_i,
    input  kk_word_t              word_data_i,
    input  logic            [8:0] entry_i,
    input  logic                  cut_i,
    output kk_queue_index_t       scan_burst_o,
    output logic                  done_o,
    output logic            [7:0] pkt_left_o,
    output logic                  mismatch_o
);

  localparam int unsigned POS_W = 9;

  typedef logic [POS_W-1:0] position_t;

  // one burst word on its way through the scan
  typedef struct packed {
    logic                          valid;
    kk_queue_index_t               burst;
    logic                          first;
    logic                          last;
    logic [2:0]                    end_pos;
    position_t [KK_WORD_BYTES-1:0] hop;
  } scan_t;

  scan_t           hops_q;
  scan_t           hops_d;
  scan_t           jumps_q;
  scan_t           jumps_d;
  position_t       run_q;
  position_t       run_d;
  logic      [2:0] mismatch;

  kk_tmr_reg #(
      .T(scan_t)
  ) u_hops (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (hops_d),
      .q_o       (hops_q),
      .mismatch_o(mismatch[0])
  );

  kk_tmr_reg #(
      .T(scan_t)
  ) u_jumps (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (jumps_d),
      .q_o       (jumps_q),
      .mismatch_o(mismatch[1])
  );

  kk_tmr_reg #(
      .T(position_t)
  ) u_run (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (run_d),
      .q_o       (run_q),
      .mismatch_o(mismatch[2])
  );

  assign mismatch_o = |mismatch;

  // hop[j] is where the length byte at j points, counted from the start of its word
  always_comb begin
    hops_d = '0;
    hops_d.valid = word_valid_i && !clear_i;
    hops_d.burst = word_burst_i;
    hops_d.first = word_first_i;
    hops_d.last = word_last_i;
    hops_d.end_pos = word_end_i;
    for (int j = 0; j < KK_WORD_BYTES; j++) begin
      logic [7:0] value;
      value = word_data_i[KK_WORD_W-1-8*j-:8];
      hops_d.hop[j] = (3'(j) <= word_end_i) ? position_t'(j + 1) + position_t'(value)
                                           : position_t'(j);
    end
  end

  // four hops cover a word, because every packet takes at least two bytes
  function automatic position_t follow(position_t [KK_WORD_BYTES-1:0] hop, position_t pos);
    return (pos < position_t'(KK_WORD_BYTES)) ? hop[pos[2:0]] : pos;
  endfunction

  always_comb begin
    position_t [KK_WORD_BYTES-1:0] twice;
    jumps_d = hops_q;
    jumps_d.valid = hops_q.valid && !clear_i;
    for (int j = 0; j < KK_WORD_BYTES; j++) begin
      twice[j] = follow(hops_q.hop, hops_q.hop[j]);
    end
    for (int j = 0; j < KK_WORD_BYTES; j++) begin
      jumps_d.hop[j] = follow(twice, twice[j]);
    end
  end

  // the words of a burst arrive in order, one a cycle at most
  position_t entry;
  position_t leave;

  assign entry = jumps_q.first ? entry_i : run_q;
  assign leave = follow(jumps_q.hop, entry);
  assign run_d = (jumps_q.valid && !jumps_q.last) ? leave - position_t'(KK_WORD_BYTES) : run_q;

  assign scan_burst_o = jumps_q.burst;
  assign done_o = jumps_q.valid && jumps_q.last;
  assign pkt_left_o = 8'(leave - position_t'(jumps_q.end_pos) - position_t'(1));

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  // a word inside a burst holds committed packets only, so the scan leaves it
  a_scan_leaves_word :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      jumps_q.valid && !jumps_q.last && !cut_i |-> leave >= position_t'(KK_WORD_BYTES));

`endif

endmodule

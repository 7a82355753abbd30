module cover_records
  import kk_pkg::*;
(
    input logic         clk_i,
    input logic         rst_vote_ni,
    input logic         frame_en_i,
    input logic         data_in_flight_i,
    input logic         start_i,
    input logic         head_valid_i,
    input kk_rec_kind_e head_kind_i,
    input kk_ch_t       head_channel_i,
    input logic         pull_done_i,
    input logic         prio_pop_i
);

  logic   span_q;
  logic   cut_q;
  kk_ch_t cut_channel_q;

  // frame that began inside a data record
  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      span_q <= 1'b0;
    end else if (frame_en_i) begin
      span_q <= data_in_flight_i;
    end
  end

  // last data record finished, waiting for the next staged record
  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      cut_q <= 1'b0;
      cut_channel_q <= '0;
    end else if (pull_done_i && head_kind_i == KK_REC_DATA) begin
      cut_q <= 1'b1;
      cut_channel_q <= head_channel_i;
    end else if (start_i && head_valid_i) begin
      cut_q <= 1'b0;
    end
  end

  // a priority message displaces a staged record in a frame that a data record spans into
  c_span_preempt :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) span_q && prio_pop_i && head_valid_i);

  // staged markers carry only double-bit cuts, so this is a cut burst and its marker
  c_ded_cut_marker :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      cut_q && start_i && head_valid_i && head_kind_i == KK_REC_MARKER &&
      head_channel_i == cut_channel_q);

endmodule

bind kk_up_records cover_records u_cover_records (
    .clk_i(clk_i),
    .rst_vote_ni((rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2])),
    .frame_en_i(frame_en_i),
    .data_in_flight_i(record_q.active && record_q.source == SRC_STAGE && !record_q.zero &&
                      record_q.payload_left != '0),
    .start_i(build_i && starting && take_stage),
    .head_valid_i(rec_head_i.valid),
    .head_kind_i(rec_head_i.kind),
    .head_channel_i(rec_head_i.channel),
    .pull_done_i(rec_pull_o.done),
    .prio_pop_i(prio_pop_o)
);

module cover_clk_mon
  import kk_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_vote_ni,
    input logic                 good_i,
    input logic                 doubled_i,
    input logic                 early_i,
    input logic                 missing_i,
    input logic           [3:0] since_i,
    input kk_edge_cycle_t       phase_i,
    input kk_edge_cycle_t       settled_i,
    input logic                 edge_change_i,
    input logic                 edge_alarm_i,
    input logic                 starting_i,
    input logic                 record_i,
    input kk_dl_offset_t        offset_i,
    input logic                 last_valid_i,
    input kk_dl_offset_t        last_offset_i,
    input logic                 offset_alarm_i,
    input logic                 boundary_i,
    input logic                 finish_i,
    input logic                 start_i,
    input logic                 enable_i,
    input logic                 next_enable_i,
    input logic                 at_last_i,
    input logic           [3:0] exp_i,
    input logic                 held_i,
    input logic                 keep_i,
    input logic                 lost_i,
    input logic                 release_i
);

  logic across;

  // a change whose short way round crosses from cycle 8 to cycle 0
  assign across = phase_i > settled_i ? phase_i - settled_i > 4'd4 : settled_i - phase_i > 4'd4;

  // edge spacing
  c_clkmon_dither_8_to_0 :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      good_i && phase_i == 4'd0 && since_i == 4'd10);

  c_clkmon_dither_0_to_8 :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      good_i && phase_i == 4'd8 && since_i == 4'd8);

  c_clkmon_doubled :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) doubled_i);

  c_clkmon_early :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) early_i);

  c_clkmon_missing :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) missing_i);

  // edge phase
  c_clkmon_edge_change :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) edge_change_i && !across);

  c_clkmon_change_across_frame :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) edge_change_i && across);

  c_clkmon_edge_alarm :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) edge_alarm_i);

  c_clkmon_restart :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) starting_i);

  // downlink offset
  c_clkmon_offset_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      record_i && last_valid_i && last_offset_i == 7'd71 && offset_i == 7'd0);

  c_clkmon_offset_alarm :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) offset_alarm_i);

  // windows
  c_clkmon_window_held :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) keep_i && !release_i);

  c_clkmon_window_lost :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) lost_i);

  c_clkmon_release_at_finish :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) finish_i && held_i && release_i);

  c_clkmon_release_empty :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) release_i && !held_i && !finish_i);

  c_clkmon_abandon_exp :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      boundary_i && enable_i && !at_last_i && start_i);

  c_clkmon_abandon_enable :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni)
      boundary_i && enable_i && !at_last_i && !next_enable_i);

  c_clkmon_window_max :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) finish_i && exp_i == 4'd15);

endmodule

bind kk_clk_mon cover_clk_mon u_cover_clk_mon (
    .clk_i(clk_i),
    .rst_vote_ni((rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2])),
    .good_i(good),
    .doubled_i(doubled),
    .early_i(early),
    .missing_i(missing),
    .since_i(judge_q.since),
    .phase_i(phase_q),
    .settled_i(settled_q.cycle),
    .edge_change_i(edge_change),
    .edge_alarm_i(good && edge_magnitude > judged_q.edge_limit),
    .starting_i(starting),
    .record_i(record),
    .offset_i(dl_offset_i),
    .last_valid_i(offset_q.valid),
    .last_offset_i(offset_q.offset),
    .offset_alarm_i(record && offset_magnitude > reg2hw_i.offset_limit),
    .boundary_i(boundary),
    .finish_i(u_hist.finish),
    .start_i(u_hist.start),
    .enable_i(judged_q.edge_enable),
    .next_enable_i(staged_q.edge_enable),
    .at_last_i(u_hist.at_last),
    .exp_i(judged_q.window_exp),
    .held_i(u_hist.held_q.valid),
    .keep_i(u_hist.keep),
    .lost_i(u_hist.lost_o),
    .release_i(reg2hw_i.release_held)
);

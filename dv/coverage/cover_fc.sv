module cover_fc (
    input logic clk_i,
    input logic rst_vote_ni,
    input logic uncorrectable_i,
    input logic command_i
);

  // an uncorrectable frame whose fast-command field is not zero, which must not be issued
  c_uncorrectable_fc :
  cover property (@(posedge clk_i) disable iff (!rst_vote_ni) uncorrectable_i && command_i);

endmodule

bind kk_fc_timing cover_fc u_cover_fc (
    .clk_i          (clk_i),
    .rst_vote_ni    ((rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2])),
    .uncorrectable_i(fields_i.valid && fields_i.locked && fields_i.uncorrectable),
    .command_i      (fields_i.fc != '0)
);

module tb_bcnt_check #(
    parameter int unsigned Orbit = 3564
) (
    input logic           clk,
    input logic           enable,
    input logic [11:0]    bcnt,
    input kk_pkg::kk_fc_t fc
);

  import kk_pkg::*;
  import tb_pkg::*;

  int count;
  int phase;

  task automatic restart();
    count = 0;
    phase = 0;
  endtask

  task automatic sample(input int cycle);
    if (fc.bc0) begin
      count = 0;
      phase = 0;
    end
    check(CheckBcnt, bcnt == 12'(count), $sformatf("cycle %0d: bcnt_o expected %0d, seen %0d", cycle,
                                                    count, bcnt));
    phase++;
    if (phase == KK_FRAME_CYCLES) begin
      phase = 0;
      count = (count + 1 == int'(Orbit)) ? 0 : count + 1;
    end
  endtask

  bcnt_known :
  assert property (@(posedge clk) disable iff (!enable) !$isunknown(bcnt))
  else check(CheckBcnt, 1'b0, "assertion: bcnt_o unknown");

endmodule

module tb_cfg_check #(
    parameter int Channels = 24
) (
    input logic                clk,
    input logic                enable,
    input logic [Channels-1:0] fe_cfg
);

  import tb_pkg::*;

  typedef struct packed {
    logic [31:0] cycle;
    logic [31:0] value;
  } change_t;

  change_t changes[];
  int next;
  logic [Channels-1:0] expected;
  int changed;

  task automatic load(input string dir);
    int fd;
    int count;
    change_t line;
    fd = open_vector(dir, "cfg.hex");
    if ($fscanf(fd, "%h", count) != 1) short_vector("cfg.hex", 0, 1);
    changes = new[count];
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h", line) != 1) short_vector("cfg.hex", i + 1, count + 1);
      if (i > 0 && line.cycle <= changes[i-1].cycle) $fatal(1, "cfg.hex is not in cycle order at line %0d", i + 1);
      changes[i] = line;
    end
    close_vector(fd, "cfg.hex", count + 1);
    if (count == 0 || changes[0].cycle != 0) $fatal(1, "cfg.hex does not start in cycle 0");
  endtask

  task automatic restart();
    next = 0;
    expected = '1;
  endtask

  // called in every cycle, with the outputs stable
  task automatic sample(input int cycle);
    while (next < changes.size() && int'(changes[next].cycle) == cycle) begin
      expected = changes[next].value[Channels-1:0];
      next++;
    end
    if (fe_cfg !== expected) begin
      changed++;
      check(CheckCfg, 1'b0, $sformatf("cycle %0d: fe_cfg_o expected %h, seen %h", cycle, expected, fe_cfg));
    end else begin
      check(CheckCfg, 1'b1, "");
    end
  endtask

  cfg_known :
  assert property (@(posedge clk) disable iff (!enable) !$isunknown(fe_cfg))
  else check(CheckCfg, 1'b0, "assertion: fe_cfg_o unknown");

endmodule

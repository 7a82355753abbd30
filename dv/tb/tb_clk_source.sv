module tb_clk_source (
    output logic clk_mon
);

  import tb_pkg::*;

  typedef struct packed {
    logic [47:0] time_ps;
    logic [7:0]  level;
  } clk_change_t;

  clk_change_t changes[];
  int generation;

  initial clk_mon = 1'b0;

  task automatic load(input string dir);
    int fd;
    int count;
    clk_change_t line;
    fd = open_vector(dir, "clk.hex");
    if ($fscanf(fd, "%h", count) != 1) short_vector("clk.hex", 0, 1);
    changes = new[count];
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h", line) != 1) short_vector("clk.hex", i + 1, count + 1);
      if (line.level > 1) $fatal(1, "clk.hex line %0d has level %0d", i + 1, line.level);
      if (i > 0 && line.time_ps <= changes[i-1].time_ps) begin
        $fatal(1, "clk.hex is not in time order at line %0d", i + 1);
      end
      changes[i] = line;
    end
    close_vector(fd, "clk.hex", count + 1);
  endtask

  // low while the block is in reset, and a running player is stopped
  task automatic quiet();
    generation++;
    clk_mon = 1'b0;
  endtask

  // play the changes with times taken from now, the start of cycle 0
  task automatic restart();
    longint origin;
    generation++;
    origin = longint'($time);
    clk_mon = 1'b0;
    fork
      play(generation, origin);
    join_none
  endtask

  task automatic play(input int owner, input longint origin);
    longint due;
    foreach (changes[i]) begin
      due = origin + longint'(changes[i].time_ps);
      // the wait is never zero, because it is taken only for a later time
      // verilator lint_off ZERODLY
      if (due > longint'($time)) #(due - longint'($time));
      // verilator lint_on ZERODLY
      if (generation != owner) return;
      clk_mon = changes[i].level[0];
    end
  endtask

endmodule

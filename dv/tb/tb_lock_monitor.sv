module tb_lock_monitor (
    input logic clk,
    input logic enable,
    input logic locked
);

  import tb_pkg::*;

  typedef struct packed {
    logic [31:0] cycle;
    logic [6:0]  zero;
    logic        locked;
  } lock_line_t;

  lock_line_t expected[];
  int next;
  logic previous;
  int rises[$];
  int falls[$];

  task automatic load(input string dir, input int count);
    int fd;
    lock_line_t line;
    fd = open_vector(dir, "lock.hex");
    expected = new[count];
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h", line) != 1) short_vector("lock.hex", i, count);
      if (i > 0 && line.cycle <= expected[i-1].cycle) $fatal(1, "lock.hex is not in cycle order at line %0d", i);
      expected[i] = line;
    end
    close_vector(fd, "lock.hex", count);
  endtask

  task automatic restart();
    next = 0;
    previous = 1'b0;
    rises.delete();
    falls.delete();
  endtask

  task automatic sample(input int cycle);
    bit due;
    bit moved;
    due   = next < expected.size() && expected[next].cycle == cycle;
    moved = locked != previous;
    if (due) begin
      check(CheckLock, moved && locked == expected[next].locked, $sformatf(
            "cycle %0d: dl_locked_o expected to change to %0b, seen %0b", cycle,
            expected[next].locked, locked));
      next++;
    end else if (moved) begin
      check(CheckLock, 1'b0, $sformatf("cycle %0d: dl_locked_o changed to %0b", cycle, locked));
    end
    if (moved && locked) rises.push_back(cycle);
    if (moved && !locked) falls.push_back(cycle);
    previous = locked;
  endtask

  task automatic close(input int end_cycle);
    while (next < expected.size() && int'(expected[next].cycle) < end_cycle) begin
      check(CheckLock, 1'b0, $sformatf("lock change of cycle %0d never checked", expected[next].cycle));
      next++;
    end
  endtask

  function automatic int first_rise_after(int cycle);
    foreach (rises[i]) if (rises[i] > cycle) return rises[i];
    return -1;
  endfunction

  function automatic bit fell_between(int first, int last);
    foreach (falls[i]) if (falls[i] > first && falls[i] <= last) return 1'b1;
    return 1'b0;
  endfunction

  lock_known :
  assert property (@(posedge clk) disable iff (!enable) !$isunknown(locked))
  else check(CheckLock, 1'b0, "assertion: dl_locked_o unknown");

endmodule

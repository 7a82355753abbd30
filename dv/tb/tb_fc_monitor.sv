module tb_fc_monitor (
    input logic           clk,
    input logic           enable,
    input kk_pkg::kk_fc_t fc,
    input logic           user_valid,
    input logic [23:0]    user
);

  import kk_pkg::*;
  import tb_pkg::*;

  localparam int MatchWindow = 8;

  typedef struct packed {
    logic [31:0] cycle;
    logic [6:0]  zero;
    logic        user_valid;
    kk_fc_t      fc;
    logic [23:0] user;
  } fc_line_t;

  fc_line_t expected[];
  int next;

  // events that did not land on their cycle, kept to measure the latency shift
  fc_line_t missing[$];
  fc_line_t extra[$];

  task automatic load(input string dir, input int count);
    int fd;
    fc_line_t line;
    fd = open_vector(dir, "fc.hex");
    expected = new[count];
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h", line) != 1) short_vector("fc.hex", i, count);
      if (i > 0 && line.cycle <= expected[i-1].cycle) $fatal(1, "fc.hex is not in cycle order at line %0d", i);
      if (line.fc == '0 && !line.user_valid) $fatal(1, "fc.hex line %0d holds no event", i);
      expected[i] = line;
    end
    close_vector(fd, "fc.hex", count);
  endtask

  task automatic restart();
    next = 0;
  endtask

  function automatic bit same(fc_line_t a, fc_line_t b);
    return a.fc == b.fc && a.user_valid == b.user_valid && (!a.user_valid || a.user == b.user);
  endfunction

  task automatic sample(input int cycle);
    fc_line_t seen;
    bit due;
    seen = '{cycle: cycle, zero: '0, user_valid: user_valid, fc: fc, user: user};
    due = next < expected.size() && expected[next].cycle == cycle;
    if (due) begin
      check(CheckFc, same(seen, expected[next]), $sformatf(
            "cycle %0d: expected fc %02h user %0b/%06h, seen fc %02h user %0b/%06h", cycle,
            expected[next].fc, expected[next].user_valid, expected[next].user, fc, user_valid, user));
      if (!same(seen, expected[next])) begin
        missing.push_back(expected[next]);
        if (fc != '0 || user_valid) extra.push_back(seen);
      end
      next++;
    end else if (fc != '0 || user_valid) begin
      check(CheckFc, 1'b0, $sformatf("cycle %0d: unexpected fc %02h user %0b/%06h", cycle, fc,
                                     user_valid, user));
      extra.push_back(seen);
    end
  endtask

  // events before the end of a pass that never came out
  task automatic close(input int end_cycle);
    while (next < expected.size() && int'(expected[next].cycle) < end_cycle) begin
      check(CheckFc, 1'b0, $sformatf("fast command of cycle %0d never checked", expected[next].cycle));
      next++;
    end
  endtask

  function automatic int changed();
    return missing.size() + extra.size();
  endfunction

  function automatic int distance(fc_line_t a, fc_line_t b);
    return (a.cycle > b.cycle) ? int'(a.cycle - b.cycle) : int'(b.cycle - a.cycle);
  endfunction

  // Pair every missed event with an extra one carrying the same command nearby.
  // The spread of those shifts, zero for exact matches, is the latency spread.
  function automatic void latency_spread(output int spread, output int unpaired);
    int low;
    int high;
    int best;
    int shift;
    bit used[];
    low = 0;
    high = 0;
    unpaired = 0;
    used = new[extra.size()];
    foreach (missing[i]) begin
      best = -1;
      foreach (extra[j]) begin
        if (!used[j] && same(extra[j], missing[i]) && distance(extra[j], missing[i]) <= MatchWindow &&
            (best < 0 || distance(extra[j], missing[i]) < distance(extra[best], missing[i]))) begin
          best = j;
        end
      end
      if (best < 0) begin
        unpaired++;
      end else begin
        used[best] = 1'b1;
        shift = int'(extra[best].cycle) - int'(missing[i].cycle);
        if (shift < low) low = shift;
        if (shift > high) high = shift;
      end
    end
    foreach (used[j]) if (!used[j]) unpaired++;
    spread = high - low;
  endfunction

  fc_known :
  assert property (@(posedge clk) disable iff (!enable) !$isunknown({fc, user_valid}))
  else check(CheckFc, 1'b0, "assertion: fast-command outputs unknown");

  user_known :
  assert property (@(posedge clk) disable iff (!enable) user_valid |-> !$isunknown(user))
  else check(CheckFc, 1'b0, "assertion: user bits unknown while valid");

endmodule

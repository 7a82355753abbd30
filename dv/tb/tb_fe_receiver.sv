module tb_fe_receiver #(
    parameter int Lines = 24,
    parameter int Index = 0
) (
    input logic             fe_clk,
    input logic [Lines-1:0] lines
);

  import tb_pkg::*;

  localparam longint CyclePs = 2778;

  typedef enum int {
    Idle,
    Data,
    Stop,
    WaitHigh
  } state_e;

  bit used;
  bit active;
  int line;
  longint skew;
  longint setup;
  longint hold;
  int unsigned seed;
  int limit;

  longint origin;
  longint last_change;
  logic level_q;
  int generation;
  int samples;
  int violations;
  int unknown;
  string events[$];
  int passes;

  state_e state;
  logic [7:0] shift;
  int count;
  int start_cycle;

  initial begin
    used = 1'b0;
    active = 1'b0;
    line = 0;
    last_change = -(longint'(1) << 40);
    level_q = 1'b1;
  end

  task automatic configure(input int line_index, input longint skew_ps, input longint setup_ps,
                           input longint hold_ps, input int unsigned run_seed, input int last_cycle);
    if (line_index < 0 || line_index >= Lines) $fatal(1, "receiver %0d on line %0d of %0d", Index, line_index, Lines);
    if (skew_ps < 0 || setup_ps < 0 || hold_ps < 0 || skew_ps + hold_ps >= 9 * CyclePs) begin
      $fatal(1, "receiver %0d: skew %0d, setup %0d and hold %0d ps", Index, skew_ps, setup_ps, hold_ps);
    end
    used = 1'b1;
    line = line_index;
    skew = skew_ps;
    setup = setup_ps;
    hold = hold_ps;
    seed = run_seed;
    limit = last_cycle;
  endtask

  task automatic restart();
    if (!used) return;
    generation++;
    origin = longint'($time);
    samples = 0;
    violations = 0;
    unknown = 0;
    state = Idle;
    passes++;
    events.push_back($sformatf("P %0d", passes));
    active = 1'b1;
  endtask

  task automatic stop();
    if (!used || !active) return;
    active = 1'b0;
    generation++;
    events.push_back($sformatf("N %0d %0d %0d", samples, violations, unknown));
  endtask

  task automatic write(input string dir);
    int fd;
    if (!used) return;
    fd = $fopen($sformatf("%s/rx%0d.txt", dir, Index), "w");
    if (fd == 0) $fatal(1, "cannot write %s/rx%0d.txt", dir, Index);
    foreach (events[i]) $fdisplay(fd, "%s", events[i]);
    $fclose(fd);
  endtask

  // the value of a sample with a transition in its window, as the model draws it
  function automatic bit mix(input int unsigned number);
    int unsigned x;
    x = (seed * 32'h9E37_79B1) ^ (int'(Index + 1) * 32'h85EB_CA6B) ^ ((number + 1) * 32'hC2B2_AE35);
    x ^= x >> 16;
    x = x * 32'h7FEB_352D;
    x ^= x >> 15;
    x = x * 32'h846C_A68B;
    x ^= x >> 16;
    return x[0];
  endfunction

  always @(lines) begin
    if (lines[line] !== level_q) begin
      last_change = longint'($time);
      level_q = lines[line];
    end
  end

  always @(posedge fe_clk) begin
    if (active) begin
      fork
        take(generation);
      join_none
    end
  end

  task automatic take(input int owner);
    longint at;
    logic value;
    bit violated;
    int number;
    int cycle;
    // verilator lint_off ZERODLY
    if (skew > 0) #(skew);
    // verilator lint_on ZERODLY
    if (generation != owner) return;
    at = longint'($time);
    cycle = int'((at - origin) / CyclePs);
    if (cycle >= limit) return;
    number = samples++;
    value = lines[line];
    violated = last_change >= at - setup;
    // verilator lint_off ZERODLY
    if (hold > 0) #(hold);
    // verilator lint_on ZERODLY
    if (generation != owner) return;
    violated |= last_change >= at;
    if (violated) begin
      violations++;
      value = mix(number);
    end else if ($isunknown(value)) begin
      unknown++;
      value = 1'b1;
    end
    shift_in(cycle, value);
  endtask

  task automatic shift_in(input int cycle, input logic value);
    case (state)
      Idle: begin
        if (!value) begin
          state = Data;
          shift = '0;
          count = 0;
          start_cycle = cycle;
        end
      end
      Data: begin
        shift = {shift[6:0], value};
        count++;
        if (count == 8) state = Stop;
      end
      Stop: begin
        events.push_back($sformatf("%s %0d %02h", value ? "B" : "F", start_cycle, shift));
        state = value ? Idle : WaitHigh;
      end
      default: if (value) state = Idle;
    endcase
  endtask

endmodule

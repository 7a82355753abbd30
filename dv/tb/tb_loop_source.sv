module tb_loop_source (
    output logic [31:0] loop_data
);

  import tb_pkg::*;

  typedef struct packed {
    logic [31:0] cycle;
    logic [7:0]  kind;
    logic [31:0] argument;
  } loop_event_t;

  localparam logic [7:0] LoopOn = 8'd1;
  localparam logic [7:0] LoopOff = 8'd2;
  localparam logic [7:0] LoopError = 8'd3;
  localparam logic [7:0] LoopDrop = 8'd4;
  localparam int LatencyMax = 20;
  localparam int HistoryWords = 32;

  loop_event_t events[];
  logic [31:0] history[HistoryWords];
  int next_event;
  int last_cycle;
  bit on;
  int latency;
  int dropped;

  task automatic load(input string dir);
    int fd;
    int count;
    loop_event_t line;
    fd = open_vector(dir, "loop.hex");
    if ($fscanf(fd, "%h", count) != 1) short_vector("loop.hex", 0, 1);
    events = new[count];
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h", line) != 1) short_vector("loop.hex", i + 1, count + 1);
      if (!(line.kind inside {LoopOn, LoopOff, LoopError, LoopDrop})) begin
        $fatal(1, "loop.hex line %0d has unknown kind %0d", i + 1, line.kind);
      end
      if (line.kind == LoopOn && line.argument > LatencyMax) begin
        $fatal(1, "loop.hex line %0d has latency %0d", i + 1, line.argument);
      end
      if (i > 0 && line.cycle < events[i-1].cycle) $fatal(1, "loop.hex is not in cycle order at line %0d", i + 1);
      events[i] = line;
    end
    close_vector(fd, "loop.hex", count + 1);
  endtask

  task automatic restart();
    next_event = 0;
    last_cycle = -1;
    on = 1'b0;
    latency = 0;
    dropped = 0;
    loop_data = '0;
  endtask

  task automatic quiet();
    loop_data = '0;
  endtask

  // called once a cycle, in cycle order, with up_data_o of that cycle
  task automatic drive(input int cycle, input logic [31:0] up_data);
    logic [31:0] error;
    int index;
    if (cycle != last_cycle + 1) $fatal(1, "loopback source driven in cycle %0d after %0d", cycle, last_cycle);
    last_cycle = cycle;
    history[cycle%HistoryWords] = up_data;

    error = '0;
    while (next_event < events.size() && int'(events[next_event].cycle) == cycle) begin
      case (events[next_event].kind)
        LoopOn: begin
          on = 1'b1;
          latency = int'(events[next_event].argument);
          dropped = 0;
        end
        LoopOff: on = 1'b0;
        LoopError: error ^= events[next_event].argument;
        default: dropped++;
      endcase
      next_event++;
    end

    index = cycle - latency + dropped;
    if (!on || index < 0) begin
      loop_data = '0;
    end else begin
      if (index > cycle || cycle - index >= HistoryWords) begin
        $fatal(1, "loopback word of cycle %0d asked for in cycle %0d", index, cycle);
      end
      loop_data = history[index%HistoryWords] ^ error;
    end
  endtask

endmodule

module tb_up_sink (
    input logic        clk,
    input logic        enable,
    input logic [31:0] up_data,
    input logic        up_frame
);

  import kk_pkg::*;
  import tb_pkg::*;

  localparam int FrameBits = KK_UP_FRAME_BYTES * 8;
  localparam int FirstFrameCycle = KK_FRAME_CYCLES;

  logic [FrameBits-1:0] expected[];
  logic [FrameBits-1:0] captured[$];
  logic [FrameBits-1:0] assembly;
  int word;
  int changed;
  bit start_quiet;

  task automatic load(input string dir, input int count);
    int fd;
    logic [FrameBits-1:0] line;
    fd = open_vector(dir, "up.hex");
    expected = new[count];
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h", line) != 1) short_vector("up.hex", i, count);
      expected[i] = line;
    end
    close_vector(fd, "up.hex", count);
  endtask

  task automatic restart();
    captured.delete();
    word = KK_UP_WORDS;
    start_quiet = 1'b1;
  endtask

  // called in every cycle, with the outputs stable
  task automatic sample(input int cycle);
    bit frame_due;
    int index;
    frame_due = cycle >= FirstFrameCycle && (cycle - FirstFrameCycle) % KK_FRAME_CYCLES == 0;

    if (cycle < FirstFrameCycle) begin
      if (up_frame || up_data != '0) start_quiet = 1'b0;
      if (cycle == FirstFrameCycle - 1) begin
        check(CheckFrame, start_quiet, "uplink not quiet in cycles 0 to 8");
      end
      return;
    end

    if (up_frame != frame_due) begin
      check(CheckFrame, 1'b0, $sformatf("up_frame_o is %0b in cycle %0d", up_frame, cycle));
    end

    if (frame_due) begin
      word = 0;
      assembly = '0;
    end
    if (word < KK_UP_WORDS) begin
      assembly[FrameBits-1-KK_UP_WORD_W*word-:KK_UP_WORD_W] = up_data;
      word++;
      if (word == KK_UP_WORDS) begin
        index = captured.size();
        captured.push_back(assembly);
        if (index < expected.size()) begin
          if (assembly != expected[index]) changed++;
          check(CheckFrame, assembly == expected[index], $sformatf(
                "uplink frame %0d from cycle %0d\n  expected %h\n  seen     %h",
                index, cycle - KK_UP_WORDS + 1, expected[index], assembly));
        end
      end
    end
  endtask

  // frames the vectors promise must all have been seen by the end of a full pass
  task automatic close(input bit complete);
    if (complete) begin
      for (int i = captured.size(); i < expected.size(); i++) begin
        check(CheckFrame, 1'b0, $sformatf("uplink frame %0d never arrived", i));
      end
    end
  endtask

  task automatic write(input string dir);
    int fd;
    fd = $fopen({dir, "/up.hex"}, "w");
    if (fd == 0) $fatal(1, "cannot write %s/up.hex", dir);
    foreach (captured[i]) $fdisplay(fd, "%072h", captured[i]);
    $fclose(fd);
  endtask

  function automatic int last_frame_cycle();
    return KK_FRAME_CYCLES * expected.size() + FirstFrameCycle;
  endfunction

  // word 0 every ninth cycle, once out of the quiet start
  frame_period :
  assert property (@(posedge clk) disable iff (!enable) up_frame |=> !up_frame [* 8] ##1 up_frame)
  else check(CheckFrame, 1'b0, "assertion: uplink frame period is not nine cycles");

  outputs_known :
  assert property (@(posedge clk) disable iff (!enable) !$isunknown({up_frame, up_data}))
  else check(CheckFrame, 1'b0, "assertion: uplink outputs unknown");

endmodule

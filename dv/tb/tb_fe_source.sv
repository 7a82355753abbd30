module tb_fe_source #(
    parameter int unsigned Channels = 24
) (
    output logic [Channels-1:0]      fe_valid,
    output logic [Channels-1:0][7:0] fe_data
);

  localparam int ValidBase = 256;

  logic [287:0] lines[];

  task automatic load(input string dir, input int count);
    int fd;
    logic [287:0] line;
    fd = tb_pkg::open_vector(dir, "fe.hex");
    lines = new[count];
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h", line) != 1) tb_pkg::short_vector("fe.hex", i, count);
      if ((line >> (ValidBase + Channels)) != '0) begin
        $fatal(1, "fe.hex line %0d drives channels beyond %0d", i, Channels);
      end
      lines[i] = line;
    end
    tb_pkg::close_vector(fd, "fe.hex", count);
  endtask

  task automatic drive(input int cycle);
    logic [287:0] line;
    line = (cycle >= 0 && cycle < lines.size()) ? lines[cycle] : '0;
    for (int c = 0; c < Channels; c++) begin
      fe_valid[c] = line[ValidBase+c];
      fe_data[c]  = line[8*c+:8];
    end
  endtask

  task automatic quiet();
    fe_valid = '0;
    fe_data  = '0;
  endtask

endmodule

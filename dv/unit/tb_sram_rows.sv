module tb_sram_rows;

  import kk_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned WIDTH = KK_CODE_W;
  localparam int unsigned DEPTH = 4096;
  localparam int unsigned ADDR_W = 12;
  localparam int unsigned MACRO_DEPTH = 2048;
  localparam int unsigned WORDS = 64;
  localparam int unsigned PAIR_SPACING = MACRO_DEPTH / (WORDS / 2);
  localparam int unsigned ROUNDS = 200;
  localparam int unsigned MAX_REPORTS = 20;

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [ADDR_W-1:0] addr_t;

  logic        clk;
  kk_rst_t     rst_n;
  logic        req;
  logic        we;
  addr_t       addr;
  word_t       wdata;
  word_t       rdata;
  logic        mismatch;

  // forced value, static because force tracks its right-hand side
  logic        row_force;

  int unsigned passed;
  int unsigned failed;
  addr_t       addresses [WORDS];
  word_t       contents  [WORDS];

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  kk_sram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .req_i     (req),
      .we_i      (we),
      .addr_i    (addr),
      .wdata_i   (wdata),
      .rdata_o   (rdata),
      .mismatch_o(mismatch)
  );

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) $error("%s", what);
    end
  endfunction

  function automatic word_t random_word();
    return {8'($urandom()), $urandom(), $urandom()};
  endfunction

  // one access, driven at the falling edge
  task automatic ram_access(bit write, addr_t where, word_t data);
    @(negedge clk);
    req   = 1'b1;
    we    = write;
    addr  = where;
    wdata = data;
    @(negedge clk);
    req = 1'b0;
    we  = 1'b0;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic force_row(int unsigned copy, logic value);
    row_force = value;
    case (copy)
      0: force u_dut.g_rows.u_read_row.u_copy0.q = row_force;
      1: force u_dut.g_rows.u_read_row.u_copy1.q = row_force;
      default: force u_dut.g_rows.u_read_row.u_copy2.q = row_force;
    endcase
  endtask

  task automatic release_row(int unsigned copy);
    case (copy)
      0: release u_dut.g_rows.u_read_row.u_copy0.q;
      1: release u_dut.g_rows.u_read_row.u_copy1.q;
      default: release u_dut.g_rows.u_read_row.u_copy2.q;
    endcase
  endtask

  initial begin
    int unsigned pick;
    int unsigned copy;
    logic        row;

    passed = 0;
    failed = 0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    // the row register starts from whatever the simulator gives it
    rst_n = '1;
    #1;
    rst_n = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = '1;
    idle(2);
    check(mismatch === 1'b0, "row register copies disagree after reset");

    // pairs of words at one macro address in both rows, each pair at its own address
    for (int unsigned i = 0; i < WORDS; i++) begin
      addresses[i] = (i % 2 == 0) ?
          addr_t'(i / 2 * PAIR_SPACING + $urandom_range(PAIR_SPACING - 1, 0)) :
          addresses[i-1] + addr_t'(MACRO_DEPTH);
      contents[i] = random_word();
      ram_access(1'b1, addresses[i], contents[i]);
      check(mismatch === 1'b0, "row register copies disagree after a write");
    end

    // reads in random order, with an upset in one copy of the row register after some
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      pick = $urandom_range(WORDS - 1, 0);
      ram_access(1'b0, addresses[pick], '0);
      check(rdata === contents[pick], $sformatf(
            "read of %0d returned %h, expected %h", addresses[pick], rdata, contents[pick]));
      check(mismatch === 1'b0, "row register copies disagree after a read");
      if (round % 4 == 3) begin
        copy = $urandom_range(2, 0);
        row  = addresses[pick] >= addr_t'(MACRO_DEPTH);
        force_row(copy, !row);
        #1;
        check(mismatch === 1'b1, $sformatf(
              "upset in copy %0d of the row register not reported", copy));
        check(rdata === contents[pick], "upset in one copy of the row register reached the data");
        @(posedge clk);
        #1;
        release_row(copy);
        idle(1);
        @(posedge clk);
        #1;
        check(mismatch === 1'b0, $sformatf("copy %0d of the row register not repaired", copy));
        check(rdata === contents[pick], "data changed after the row register was repaired");
      end
    end

    // a reset between reads returns the register to row 0
    ram_access(1'b0, addresses[1], '0);
    @(negedge clk);
    rst_n = '0;
    idle(2);
    rst_n = '1;
    idle(1);
    check(mismatch === 1'b0, "row register copies disagree after the second reset");
    check(u_dut.g_rows.read_row_q === 1'b0, "row register not back at row 0 after reset");

    if (passed == 0) failed++;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sram_rows: %0d checks failed", failed);
    $finish;
  end

endmodule

module kk_sram_1p #(
    parameter  int unsigned WIDTH  = 72,
    parameter  int unsigned DEPTH  = 768,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1
) (
    input  logic                         clk_i,
    input  kk_pkg::kk_rst_t              rst_ni,
    input  logic                         req_i,
    input  logic                         we_i,
    input  logic            [ADDR_W-1:0] addr_i,
    input  logic            [ WIDTH-1:0] wdata_i,
    output logic            [ WIDTH-1:0] rdata_o,
    output logic                         mismatch_o
);

`ifdef KK_SRAM_MACRO

  // fakeram7_2048x39 tiles, side by side for the width and stacked for the depth
  localparam int unsigned MACRO_WIDTH = 39;
  localparam int unsigned MACRO_DEPTH = 2048;
  localparam int unsigned MACRO_ADDR_W = 11;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? unsigned'($clog2(ROWS)) : 1;
  localparam int unsigned TILE_W = COLUMNS * MACRO_WIDTH;

  typedef logic [ROW_W-1:0] row_t;

  logic [MACRO_ADDR_W-1:0] macro_addr;
  logic [      TILE_W-1:0] macro_wdata;
  logic [      TILE_W-1:0] macro_rdata [ROWS];
  row_t                    row;

  assign macro_wdata = TILE_W'(wdata_i);

  if (ROWS > 1) begin : g_rows
    row_t read_row_q;

    assign row = row_t'(addr_i >> MACRO_ADDR_W);
    assign macro_addr = addr_i[MACRO_ADDR_W-1:0];

    // the row of the last read steers the output, and it is voted because one upset
    // would return a clean codeword from another row
    kk_tmr_reg #(
        .T(row_t)
    ) u_read_row (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       ((req_i && !we_i) ? row : read_row_q),
        .q_o       (read_row_q),
        .mismatch_o(mismatch_o)
    );

    assign rdata_o = macro_rdata[read_row_q][WIDTH-1:0];
  end else begin : g_one_row
    kk_pkg::kk_rst_t unused_reset;

    assign unused_reset = rst_ni;
    assign row = '0;
    assign macro_addr = MACRO_ADDR_W'(addr_i);
    assign rdata_o = macro_rdata[0][WIDTH-1:0];
    assign mismatch_o = 1'b0;
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i && (row == row_t'(r))),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (macro_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out (macro_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

`else

  logic [WIDTH-1:0] mem[DEPTH];
  kk_pkg::kk_rst_t unused_reset;

  assign unused_reset = rst_ni;
  assign mismatch_o   = 1'b0;

  // testbenches flip bits of mem by hierarchical access, which Verilator takes for a second driver
  /* verilator lint_off MULTIDRIVEN */
  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem[addr_i];
      end
    end
  end
  /* verilator lint_on MULTIDRIVEN */

`endif

`ifndef SYNTHESIS
  a_address :
  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < DEPTH);
`endif

endmodule

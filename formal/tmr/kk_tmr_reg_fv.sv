module kk_tmr_reg_fv #(
    parameter int unsigned WIDTH = 4,
    parameter logic [WIDTH-1:0] RESET_VALUE = WIDTH'(10)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [WIDTH-1:0] d_i,
    input logic [      1:0] free_copy_i,
    input logic             free_i,
    input logic [WIDTH-1:0] free_d_i,
    input logic             free_rst_ni
);

  localparam int unsigned COPIES = 3;

  typedef logic [WIDTH-1:0] word_t;

  logic                         started = 1'b0;
  logic            [       1:0] free_copy_q;
  logic                         free_q;
  logic            [COPIES-1:0] free_sel;
  kk_pkg::kk_rst_t              cell_rst_n;
  word_t                        q;
  logic                         mismatch;
  word_t                        ref_q;
  word_t                        copy_q         [COPIES];

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
    free_copy_q <= free_copy_i;
    free_q <= free_i;
  end

  // one copy, fixed for the run, loads a free value and takes a free reset while free_i is set
  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
    assume (free_copy_i < 2'(COPIES));
    if (started) begin
      assume (free_copy_i == free_copy_q);
    end
  end

  assign free_sel = free_i ? COPIES'(1) << free_copy_i : '0;

  for (genvar k = 0; k < COPIES; k++) begin : g_reset
    assign cell_rst_n[k] = free_sel[k] ? free_rst_ni : rst_ni;
  end

  kk_tmr_reg #(
      .T          (word_t),
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (cell_rst_n),
      .d_i       (d_i),
      .q_o       (q),
      .mismatch_o(mismatch),
      .free_sel_i(free_sel),
      .free_d_i  (free_d_i)
  );

  // uncorrupted reference
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q <= RESET_VALUE;
    end else begin
      ref_q <= d_i;
    end
  end

  assign copy_q[0] = u_dut.u_copy0.q;
  assign copy_q[1] = u_dut.u_copy1.q;
  assign copy_q[2] = u_dut.u_copy2.q;

  always_comb begin
    a_masked : assert (q == ref_q);
    if (!free_q && !free_i) begin
      a_repaired : assert (copy_q[free_copy_i] == q);
    end
    a_mismatch : assert (mismatch == (copy_q[free_copy_i] != q));
    c_corrupted :
    cover (started && !free_i && copy_q[free_copy_i] != ref_q
        && copy_q[free_copy_i] != RESET_VALUE);
  end

  // the other two copies never leave the reference
  for (genvar k = 0; k < COPIES; k++) begin : g_follow
    always_comb begin
      if (k != 32'(free_copy_i)) begin
        a_follow : assert (copy_q[k] == ref_q);
      end
    end
  end

endmodule

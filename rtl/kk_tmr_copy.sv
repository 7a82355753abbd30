(* keep_hierarchy *)
module kk_tmr_copy #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  (* keep *) logic [WIDTH-1:0] q;

  // testbenches force and release q, which Verilator takes for a second driver
  /* verilator lint_off MULTIDRIVEN */
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q <= RESET_VALUE;
    end else begin
      q <= d_i;
    end
  end
  /* verilator lint_on MULTIDRIVEN */

  assign q_o = q;

endmodule

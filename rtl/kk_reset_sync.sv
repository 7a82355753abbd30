(* keep_hierarchy *)
module kk_reset_sync (
    input  logic clk_i,
    // assertions sample the reset in disable iff, which Verilator counts as synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    output logic rst_no
    /* verilator lint_on SYNCASYNCNET */
);

  (* keep, async_reg *)
  logic meta_q;

  (* keep, async_reg *)
  logic sync_q;

  // testbenches force and release these flops, which Verilator takes for a second driver
  /* verilator lint_off MULTIDRIVEN */
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end
  /* verilator lint_on MULTIDRIVEN */

  assign rst_no = sync_q;

`ifndef SYNTHESIS
  // a reset held low from time zero gives the flops no falling edge, so they first clear on
  // the first clock edge, which is therefore not checked
  bit past_first_edge;

  initial begin
    past_first_edge = 1'b0;
  end

  always @(posedge clk_i) begin
    past_first_edge <= 1'b1;
  end

  a_assert :
  assert property (@(posedge clk_i) past_first_edge && !rst_ni |-> !rst_no);

  a_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rst_no |-> ##[1:2] rst_no);
`endif

endmodule

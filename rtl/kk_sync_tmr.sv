(* keep_hierarchy *)
module kk_sync_tmr (
    input  logic            clk_i,
    // assertions sample the reset in disable iff, which Verilator counts as synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  kk_pkg::kk_rst_t rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic            d_i,
    output logic            q_o
);

  localparam int unsigned Copies = 3;

  logic [Copies-1:0] sync;

  // three two-flop synchronizers, each reset by its own copy of the reset
  for (genvar k = 0; k < Copies; k++) begin : g_copy
    (* keep, async_reg *)
    logic meta_q;

    (* keep, async_reg *)
    logic sync_q;

    always_ff @(posedge clk_i or negedge rst_ni[k]) begin
      if (!rst_ni[k]) begin
        meta_q <= 1'b1;
        sync_q <= 1'b1;
      end else begin
        meta_q <= d_i;
        sync_q <= meta_q;
      end
    end

    assign sync[k] = sync_q;
  end

  // majority of the copies
  assign q_o = (sync[0] & sync[1]) | (sync[0] & sync[2]) | (sync[1] & sync[2]);

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  // each copy follows the input two edges later, once two edges have passed since its own reset,
  // which an upset in a reset synchronizer can pulse between two samples of the assertion
  for (genvar k = 0; k < Copies; k++) begin : g_check
    logic [1:0] age;

    always_ff @(posedge clk_i or negedge rst_ni[k]) begin
      if (!rst_ni[k]) begin
        age <= '0;
      end else if (age != 2'd2) begin
        age <= age + 2'd1;
      end
    end

    a_delay :
    assert property (@(posedge clk_i) disable iff (!rst_ni[k]) age == 2'd2 |-> sync[k] == $past(
        d_i, 2
    ));
  end

  // the vote follows copies that agree
  a_vote :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      sync[0] == sync[1] && sync[1] == sync[2] |-> q_o == sync[0]);
`endif

endmodule

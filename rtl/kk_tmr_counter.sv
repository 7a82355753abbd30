module kk_tmr_counter #(
    parameter int unsigned WIDTH = 8,
    parameter logic [WIDTH-1:0] MAX_VALUE = '1,
    parameter bit SATURATE = 1'b1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
`ifdef KK_TMR_FREE
    input  logic            [      2:0] free_sel_i,
    input  logic            [WIDTH-1:0] free_d_i,
`endif
    input  logic                        clk_i,
    // assertions sample the reset in disable iff, which Verilator counts as synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  kk_pkg::kk_rst_t             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        clr_i,
    input  logic                        load_i,
    input  logic            [WIDTH-1:0] load_value_i,
    input  logic                        inc_i,
    output logic            [WIDTH-1:0] q_o,
    output logic                        mismatch_o
);

  typedef logic [WIDTH-1:0] count_t;

  count_t count_d;
  logic   at_max;

  // next value from the voted count
  assign at_max = q_o >= MAX_VALUE;

  always_comb begin
    count_d = q_o;
    if (clr_i) begin
      count_d = '0;
    end else if (load_i) begin
      count_d = load_value_i;
    end else if (inc_i) begin
      if (!at_max) begin
        count_d = q_o + count_t'(1);
      end else if (SATURATE) begin
        count_d = MAX_VALUE;
      end else begin
        count_d = '0;
      end
    end
  end

  kk_tmr_reg #(
      .T          (count_t),
      .RESET_VALUE(RESET_VALUE)
  ) u_reg (
`ifdef KK_TMR_FREE
      .free_sel_i(free_sel_i),
      .free_d_i  (free_d_i),
`endif
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (count_d),
      .q_o       (q_o),
      .mismatch_o(mismatch_o)
  );

`ifndef SYNTHESIS
  localparam count_t LIMIT_VALUE = SATURATE ? MAX_VALUE : '0;

  logic   rst_n;
  logic   clearing;
  logic   loading;
  logic   stepping;
  logic   limiting;
  logic   holding;
  count_t incremented;

  assign rst_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);
  assign incremented = q_o + count_t'(1);

  // the sampled reset in each antecedent skips the edge on which the reset is released
  assign clearing = rst_n && clr_i;
  assign loading = rst_n && !clr_i && load_i;
  assign stepping = rst_n && !clr_i && !load_i && inc_i && !at_max;
  assign limiting = rst_n && !clr_i && !load_i && inc_i && at_max;
  assign holding = rst_n && !clr_i && !load_i && !inc_i;

  a_clear :
  assert property (@(posedge clk_i) disable iff (!rst_n) clearing |=> q_o == '0);

  a_load :
  assert property (@(posedge clk_i) disable iff (!rst_n) loading |=> q_o == $past(load_value_i));

  a_increment :
  assert property (@(posedge clk_i) disable iff (!rst_n) stepping |=> q_o == $past(incremented));

  a_limit :
  assert property (@(posedge clk_i) disable iff (!rst_n) limiting |=> q_o == LIMIT_VALUE);

  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_n) holding |=> $stable(q_o));
`endif

endmodule

module kk_up_rs_enc
  import kk_pkg::*;
(
    input  logic           clk_i,
    input  kk_rst_t        rst_ni,
    input  logic           valid_i,
    input  logic           first_i,
    input  logic           pair_i,
    input  logic    [15:0] data_i,
    output logic    [31:0] parity_o,
    output logic           mismatch_o
);

  localparam int unsigned ParityBytes = KK_UP_RS_N - KK_UP_RS_K;

  typedef logic [ParityBytes-1:0][7:0] parity_t;

  // generator (x - a^0)(x - a^1)(x - a^2)(x - a^3), coefficients of x^3 down to x^0
  localparam parity_t GENERATOR = {8'h0F, 8'h36, 8'h78, 8'h40};

  parity_t parity_d;
  parity_t parity_q;
  parity_t first_step;
  parity_t second_step;
  parity_t start;

  function automatic logic [7:0] gf_times_alpha(logic [7:0] a);
    return a[7] ? {a[6:0], 1'b0} ^ KK_GF_POLY[7:0] : {a[6:0], 1'b0};
  endfunction

  // multiply by a constant, which synthesis reduces to an xor tree
  function automatic logic [7:0] gf_mul_const(logic [7:0] a, logic [7:0] coefficient);
    logic [7:0] power;
    logic [7:0] product;
    power   = a;
    product = '0;
    for (int unsigned i = 0; i < 8; i++) begin
      if (coefficient[i]) begin
        product = product ^ power;
      end
      power = gf_times_alpha(power);
    end
    return product;
  endfunction

  // one data byte through the division register, highest degree first
  function automatic parity_t divide_step(parity_t remainder, logic [7:0] data);
    logic [7:0] feedback;
    parity_t next;
    feedback = data ^ remainder[ParityBytes-1];
    for (int unsigned k = ParityBytes - 1; k > 0; k--) begin
      next[k] = remainder[k-1] ^ gf_mul_const(feedback, GENERATOR[k]);
    end
    next[0] = gf_mul_const(feedback, GENERATOR[0]);
    return next;
  endfunction

  assign start = first_i ? '0 : parity_q;
  assign first_step = divide_step(start, data_i[15:8]);
  assign second_step = divide_step(first_step, data_i[7:0]);

  always_comb begin
    parity_d = parity_q;
    if (valid_i) begin
      parity_d = pair_i ? second_step : first_step;
    end
  end

  kk_tmr_reg #(
      .T(parity_t)
  ) u_parity (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (parity_d),
      .q_o       (parity_q),
      .mismatch_o(mismatch_o)
  );

  assign parity_o = parity_q;

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  a_first_valid :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) first_i |-> valid_i);
`endif

endmodule

module kk_up_rs_enc
  import kk_pkg::*;
(
    input  logic                                             clk_i,
    input  kk_rst_t                                          rst_ni,
    input  logic                                             valid_i,
    input  logic                                             first_i,
    input  logic                                             pair_i,
    input  kk_up_code_e                                      code_i,
    input  logic        [                              15:0] data_i,
    output logic        [8*(KK_UP_RS_N-KK_UP_RS_K_FEC8)-1:0] parity_o,
    output logic                                             mismatch_o
);

  localparam int unsigned ParityBytes = KK_UP_RS_N - KK_UP_RS_K_FEC8;
  localparam int unsigned StandardBytes = KK_UP_RS_N - KK_UP_RS_K;

  typedef logic [ParityBytes-1:0][7:0] parity_t;

  // generator coefficients below the leading one, x^(n-k-1) first
  localparam parity_t GENERATOR_STANDARD = {32'h0, 8'h0F, 8'h36, 8'h78, 8'h40};
  localparam parity_t GENERATOR_FEC8 = {8'hFF, 8'h0B, 8'h51, 8'h36, 8'hEF, 8'hAD, 8'hC8, 8'h18};

  function automatic logic [7:0] gf_times_alpha(logic [7:0] a);
    return a[7] ? {a[6:0], 1'b0} ^ KK_GF_POLY[7:0] : {a[6:0], 1'b0};
  endfunction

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

  // one data byte through a division register of the given degree, highest degree first
  function automatic parity_t divide_step(parity_t remainder, logic [7:0] data, parity_t generator,
                                          int unsigned degree);
    logic [7:0] feedback;
    parity_t next;
    feedback = data ^ remainder[degree-1];
    next = '0;
    for (int unsigned k = 0; k < degree; k++) begin
      next[k] = gf_mul_const(feedback, generator[k]);
      if (k > 0) begin
        next[k] ^= remainder[k-1];
      end
    end
    return next;
  endfunction

  parity_t parity_d;
  parity_t parity_q;
  parity_t start;
  parity_t first_standard;
  parity_t second_standard;
  parity_t first_fec8;
  parity_t second_fec8;

  // Synthesis flattens the two bytes of each code into one xor tree per parity bit, so the
  // series form below costs no depth.
  assign start = first_i ? '0 : parity_q;
  assign first_standard = divide_step(start, data_i[15:8], GENERATOR_STANDARD, StandardBytes);
  assign second_standard = divide_step(
      first_standard, data_i[7:0], GENERATOR_STANDARD, StandardBytes
  );
  assign first_fec8 = divide_step(start, data_i[15:8], GENERATOR_FEC8, ParityBytes);
  assign second_fec8 = divide_step(first_fec8, data_i[7:0], GENERATOR_FEC8, ParityBytes);

  always_comb begin
    parity_d = parity_q;
    if (valid_i) begin
      if (code_i == KK_CODE_FEC8) begin
        parity_d = pair_i ? second_fec8 : first_fec8;
      end else begin
        parity_d = pair_i ? second_standard : first_standard;
      end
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

  a_code_per_codeword :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) valid_i && !first_i |-> $stable(
      code_i
  ));
`endif

endmodule

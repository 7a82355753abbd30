module kk_up_chien
  import kk_pkg::*;
  import kk_gf_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_vote_ni,
    input  logic                   load_i,
    input  kk_up_code_e            load_code_i,
    input  kk_gf_locator_t         locator_i,
    input  kk_gf_evaluator_t       evaluator_i,
    input  logic                   length_ok_i,
    input  logic             [2:0] length_i,
    input  logic                   step_i,
    input  kk_up_code_e            code_i,
    input  logic                   skip_first_i,
    input  logic                   count_first_i,
    output kk_gf_t           [1:0] error_o,
    output logic             [4:0] roots_o,
    output logic                   length_ok_o,
    output logic             [2:0] length_o
);

  // the riBM error value is X^(-2t) Omega(X^-1) / Lambda_odd(X^-1), with
  // Lambda_odd(x) = x Lambda'(x) and X = alpha^(16-j) for symbol j
  localparam int unsigned T = KK_GF_T_MAX;
  localparam int unsigned TStandard = KK_CHK_T_STANDARD;
  // the first pair of the search holds position -1, so the terms start at X^-1 = alpha^-17
  localparam int First = -17;

  // search registers: Lambda_i X^-i and Omega_i X^-(2t+i) at the first position of the pair
  kk_gf_t [  T:0] lambda_q;
  kk_gf_t [T-1:0] omega_q;
  logic           length_ok_q;
  logic   [  2:0] length_q;

  kk_gf_t [  T:0] lambda_load;
  kk_gf_t [T-1:0] omega_load;
  kk_gf_t [  T:0] lambda_next;
  kk_gf_t [T-1:0] omega_next;

  always_comb begin
    for (int i = 0; i <= T; i++) begin
      lambda_load[i] = kk_gf_mul_const(locator_i[i], First * i);
      lambda_next[i] = kk_gf_mul_const(lambda_q[i], 2 * i);
    end
    for (int i = 0; i < T; i++) begin
      if (load_code_i == KK_CODE_FEC8) begin
        omega_load[i] = kk_gf_mul_const(evaluator_i[i], First * (2 * int'(T) + i));
      end else begin
        omega_load[i] = kk_gf_mul_const(evaluator_i[i], First * (2 * int'(TStandard) + i));
      end
      if (code_i == KK_CODE_FEC8) begin
        omega_next[i] = kk_gf_mul_const(omega_q[i], 2 * (2 * int'(T) + i));
      end else begin
        omega_next[i] = kk_gf_mul_const(omega_q[i], 2 * (2 * int'(TStandard) + i));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      lambda_q    <= '0;
      omega_q     <= '0;
      length_ok_q <= 1'b0;
      length_q    <= '0;
    end else if (load_i) begin
      lambda_q    <= lambda_load;
      omega_q     <= omega_load;
      length_ok_q <= length_ok_i;
      length_q    <= length_i;
    end else if (step_i) begin
      lambda_q <= lambda_next;
      omega_q  <= omega_next;
    end
  end

  // evaluation at the two positions of the pair, the second one a factor alpha^i on
  kk_gf_t [1:0] sum;
  kk_gf_t [1:0] odd;
  kk_gf_t [1:0] numerator;

  always_comb begin
    sum       = '0;
    odd       = '0;
    numerator = '0;
    for (int i = 0; i <= T; i++) begin
      sum[0] ^= lambda_q[i];
      sum[1] ^= kk_gf_mul_const(lambda_q[i], i);
      if (i % 2 == 1) begin
        odd[0] ^= lambda_q[i];
        odd[1] ^= kk_gf_mul_const(lambda_q[i], i);
      end
    end
    for (int i = 0; i < T; i++) begin
      numerator[0] ^= omega_q[i];
      if (code_i == KK_CODE_FEC8) begin
        numerator[1] ^= kk_gf_mul_const(omega_q[i], 2 * int'(T) + i);
      end else begin
        numerator[1] ^= kk_gf_mul_const(omega_q[i], 2 * int'(TStandard) + i);
      end
    end
  end

  // Forney stages: root flags and sums, inverse, error value
  logic   [1:0] root1_q;
  kk_gf_t [1:0] odd1_q;
  kk_gf_t [1:0] numerator1_q;
  logic   [1:0] root2_q;
  kk_gf_t [1:0] inverse2_q;
  kk_gf_t [1:0] numerator2_q;
  kk_gf_t [1:0] error3_q;

  logic   [4:0] roots_q;
  logic   [4:0] roots_found;
  logic         count_ok_q;
  logic   [2:0] count_length_q;

  assign roots_found = 5'(root1_q[0]) + 5'(root1_q[1]);

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      root1_q        <= '0;
      odd1_q         <= '0;
      numerator1_q   <= '0;
      root2_q        <= '0;
      inverse2_q     <= '0;
      numerator2_q   <= '0;
      error3_q       <= '0;
      roots_q        <= '0;
      count_ok_q     <= 1'b0;
      count_length_q <= '0;
    end else begin
      root1_q[0]   <= sum[0] == 8'h00 && !skip_first_i;
      root1_q[1]   <= sum[1] == 8'h00;
      odd1_q       <= odd;
      numerator1_q <= numerator;
      root2_q      <= root1_q;
      numerator2_q <= numerator1_q;
      for (int p = 0; p < 2; p++) begin
        inverse2_q[p] <= kk_gf_inv(odd1_q[p]);
        error3_q[p]   <= root2_q[p] ? kk_gf_mul(numerator2_q[p], inverse2_q[p]) : 8'h00;
      end
      if (count_first_i) begin
        roots_q        <= roots_found;
        count_ok_q     <= length_ok_q;
        count_length_q <= length_q;
      end else begin
        roots_q <= roots_q + roots_found;
      end
    end
  end

  assign error_o     = error3_q;
  assign roots_o     = roots_q;
  assign length_ok_o = count_ok_q;
  assign length_o    = count_length_q;

`ifndef SYNTHESIS
  // the generated table holds the inverse of every odd part it is asked for
  for (genvar p = 0; p < 2; p++) begin : g_inverse
    a_inverse :
    assert property (@(posedge clk_i) !rst_vote_ni || odd1_q[p] == 8'h00 || kk_gf_mul(
        odd1_q[p], kk_gf_inv(odd1_q[p])
    ) == 8'h01);
  end
`endif

endmodule

module kk_up_ribm
  import kk_pkg::*;
  import kk_gf_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_vote_ni,
    input  logic                   load_i,
    input  kk_up_code_e            load_code_i,
    input  kk_gf_syndromes_t       syndromes_i,
    input  logic                   step_i,
    input  kk_up_code_e            code_i,
    output kk_gf_locator_t         locator_o,
    output kk_gf_evaluator_t       evaluator_o,
    output logic                   length_ok_o,
    output logic             [2:0] length_o
);

  localparam int unsigned Cells = KK_GF_CELLS;
  localparam int unsigned TStandard = KK_CHK_T_STANDARD;
  localparam int unsigned TFec8 = KK_CHK_T_FEC8;

  typedef logic signed [4:0] k_t;

  kk_gf_t [Cells-1:0] delta_q;
  kk_gf_t [Cells-1:0] theta_q;
  kk_gf_t             gamma_q;
  k_t                 k_q;

  kk_gf_t [Cells-1:0] delta_init;
  kk_gf_t [Cells-1:0] delta_step;
  kk_gf_t [Cells-1:0] delta_above;
  logic               swap;

  always_comb begin
    for (int i = 0; i < Cells; i++) begin
      if (load_code_i == KK_CODE_FEC8) begin
        delta_init[i] = i < 2 * TFec8 ? syndromes_i[i] : (i == 3 * TFec8 ? 8'h01 : 8'h00);
      end else begin
        delta_init[i] = i < 2 * TStandard ? syndromes_i[i] : (i == 3 * TStandard ? 8'h01 : 8'h00);
      end
      delta_above[i] = i + 1 < Cells ? delta_q[i+1] : 8'h00;
      delta_step[i]  = kk_gf_mul(gamma_q, delta_above[i]) ^ kk_gf_mul(delta_q[0], theta_q[i]);
    end
  end

  // the discrepancy delta_0 updates the auxiliary cells when non-zero and k >= 0
  assign swap = delta_q[0] != 8'h00 && !k_q[4];

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      delta_q <= '0;
      theta_q <= '0;
      gamma_q <= 8'h01;
      k_q     <= '0;
    end else if (load_i) begin
      delta_q <= delta_init;
      theta_q <= delta_init;
      gamma_q <= 8'h01;
      k_q     <= '0;
    end else if (step_i) begin
      delta_q <= delta_step;
      if (swap) begin
        theta_q <= delta_above;
        gamma_q <= delta_q[0];
        k_q     <= -k_q - k_t'(1);
      end else begin
        k_q <= k_q + k_t'(1);
      end
    end
  end

  // after 2t steps Lambda sits in cells t to 2t, Omega in cells 0 to t - 1, and k is 2t - 2L
  always_comb begin
    locator_o   = '0;
    evaluator_o = '0;
    if (code_i == KK_CODE_FEC8) begin
      for (int i = 0; i <= TFec8; i++) begin
        locator_o[i] = delta_q[TFec8+i];
      end
      for (int i = 0; i < TFec8; i++) begin
        evaluator_o[i] = delta_q[i];
      end
    end else begin
      for (int i = 0; i <= TStandard; i++) begin
        locator_o[i] = delta_q[TStandard+i];
      end
      for (int i = 0; i < TStandard; i++) begin
        evaluator_o[i] = delta_q[i];
      end
    end
  end

  assign length_ok_o = !k_q[4];
  assign length_o = (code_i == KK_CODE_FEC8 ? 3'(TFec8) : 3'(TStandard)) - 3'(k_q[3:1]);

`ifndef SYNTHESIS
  // |k| never exceeds the 2t steps taken
  a_k_range :
  assert property (@(posedge clk_i) !rst_vote_ni || (k_q >= -k_t'(2 * TFec8) && k_q <= k_t'(2 * TFec8)));

  // the cells above 3t stay zero while the standard code iterates
  a_standard_top :
  assert property (@(posedge clk_i) !rst_vote_ni || !step_i || code_i != KK_CODE_STANDARD ||
                   (delta_q[Cells-1:3*TStandard+1] == '0 && theta_q[Cells-1:3*TStandard+1] == '0));
`endif

endmodule

package kk_gf_pkg;

  import kk_pkg::*;
  import kk_gf_inverse_pkg::*;

  typedef logic [7:0] kk_gf_t;

  // decoder sizes, for the larger code (FEC8, t = 4)
  localparam int unsigned KK_GF_T_MAX = KK_CHK_T_FEC8;
  localparam int unsigned KK_GF_SYNDROMES = 2 * KK_GF_T_MAX;
  localparam int unsigned KK_GF_CELLS = 3 * KK_GF_T_MAX + 1;

  typedef kk_gf_t [KK_GF_SYNDROMES-1:0] kk_gf_syndromes_t;
  typedef kk_gf_t [KK_GF_T_MAX:0] kk_gf_locator_t;
  typedef kk_gf_t [KK_GF_T_MAX-1:0] kk_gf_evaluator_t;

  function automatic kk_gf_t kk_gf_times_alpha(kk_gf_t a);
    return a[7] ? {a[6:0], 1'b0} ^ KK_GF_POLY[7:0] : {a[6:0], 1'b0};
  endfunction

  // general product: eight partial products of a times alpha^i, selected by the bits of b
  function automatic kk_gf_t kk_gf_mul(kk_gf_t a, kk_gf_t b);
    kk_gf_t power;
    kk_gf_t product;
    power   = a;
    product = '0;
    for (int unsigned i = 0; i < 8; i++) begin
      if (b[i]) begin
        product = product ^ power;
      end
      power = kk_gf_times_alpha(power);
    end
    return product;
  endfunction

  // alpha^exponent for any integer exponent, for elaboration-time constants
  function automatic kk_gf_t kk_gf_alpha_pow(int exponent);
    int     reduced;
    kk_gf_t value;
    reduced = exponent % 255;
    if (reduced < 0) begin
      reduced = reduced + 255;
    end
    value = 8'h01;
    for (int i = 0; i < reduced; i++) begin
      value = kk_gf_times_alpha(value);
    end
    return value;
  endfunction

  // product with alpha^exponent: a fixed xor network once the exponent is a constant
  function automatic kk_gf_t kk_gf_mul_const(kk_gf_t a, int exponent);
    return kk_gf_mul(a, kk_gf_alpha_pow(exponent));
  endfunction

  function automatic kk_gf_t kk_gf_inv(kk_gf_t a);
    return KK_GF_INVERSE[a];
  endfunction

  // S_i = r(alpha^i) of one received codeword, symbol 0 the highest degree
  function automatic kk_gf_syndromes_t kk_gf_syndromes(kk_chk_codeword_t codeword);
    kk_gf_syndromes_t syndromes;
    for (int unsigned i = 0; i < KK_GF_SYNDROMES; i++) begin
      syndromes[i] = '0;
      for (int unsigned j = 0; j < KK_CHK_SYMBOLS; j++) begin
        syndromes[i] = kk_gf_mul_const(syndromes[i], int'(i)) ^ codeword[j];
      end
    end
    return syndromes;
  endfunction

  // every syndrome of the code is zero: S0 to S3 in the standard code, S0 to S7 in FEC8
  function automatic logic kk_gf_is_codeword(kk_chk_codeword_t codeword, kk_up_code_e code);
    kk_gf_syndromes_t syndromes;
    logic             zero;
    syndromes = kk_gf_syndromes(codeword);
    zero = 1'b1;
    for (int unsigned i = 0; i < KK_GF_SYNDROMES; i++) begin
      if (i < 2 * KK_CHK_T_STANDARD || code == KK_CODE_FEC8) begin
        zero = zero && syndromes[i] == '0;
      end
    end
    return zero;
  endfunction

endpackage

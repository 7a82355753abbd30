package kk_rs_check_pkg;

  // field x^8 + x^4 + x^3 + x^2 + 1, roots alpha^0 to alpha^3 with alpha = 2
  localparam logic [8:0] FIELD_POLY = 9'h11D;
  localparam int unsigned ROOTS = 4;
  localparam int unsigned PARITY_BYTES = 4;

  typedef logic [ROOTS-1:0][7:0] syndrome_t;
  typedef logic [PARITY_BYTES-1:0][7:0] parity_t;

  function automatic logic [7:0] gf_mul(logic [7:0] a, logic [7:0] b);
    logic [14:0] product;
    product = '0;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) begin
        product = product ^ (15'(a) << i);
      end
    end
    for (int i = 14; i >= 8; i--) begin
      if (product[i]) begin
        product = product ^ (15'(FIELD_POLY) << (i - 8));
      end
    end
    return product[7:0];
  endfunction

  function automatic logic [7:0] alpha_power(int unsigned exponent);
    logic [7:0] value;
    value = 8'h01;
    for (int unsigned i = 0; i < exponent; i++) begin
      value = gf_mul(value, 8'h02);
    end
    return value;
  endfunction

  function automatic logic [7:0] times_power(logic [7:0] a, int unsigned exponent);
    return gf_mul(a, alpha_power(exponent));
  endfunction

  // value at alpha^root of the parity bytes, the term of byte k being byte * alpha^(root * k)
  function automatic logic [7:0] parity_value(parity_t parity, int unsigned root);
    logic [7:0] low;
    logic [7:0] high;
    low  = times_power(parity[0], 0) ^ times_power(parity[1], root);
    high = times_power(parity[2], 2 * root) ^ times_power(parity[3], 3 * root);
    return low ^ high;
  endfunction

  // Contribution of the data bytes to the codeword syndrome, highest degree first. A data
  // byte sits four places above the parity, so it enters multiplied by alpha^(4 * root).
  function automatic logic [7:0] data_step(logic [7:0] value, logic [7:0] data, int unsigned root);
    return times_power(value, root) ^ times_power(data, PARITY_BYTES * root);
  endfunction

endpackage

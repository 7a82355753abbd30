package kk_rs_check_pkg;

  // field x^8 + x^4 + x^3 + x^2 + 1 with alpha = 2, roots alpha^0 to alpha^7 at most
  localparam logic [8:0] FIELD_POLY = 9'h11D;
  localparam int unsigned ROOTS = 8;
  localparam int unsigned PARITY_BYTES = 8;
  localparam int unsigned STANDARD_BYTES = 4;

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
    for (int unsigned i = 0; i < exponent % 255; i++) begin
      value = value[7] ? {value[6:0], 1'b0} ^ FIELD_POLY[7:0] : {value[6:0], 1'b0};
    end
    return value;
  endfunction

  function automatic logic [7:0] times_power(logic [7:0] a, int unsigned exponent);
    return gf_mul(a, alpha_power(exponent));
  endfunction

  // value at alpha^root of the low parity bytes, the term of byte k being byte * alpha^(root * k)
  function automatic logic [7:0] parity_value(parity_t parity, int unsigned root,
                                              int unsigned bytes);
    logic [7:0] value;
    value = '0;
    for (int unsigned k = 0; k < bytes; k++) begin
      value = value ^ times_power(parity[k], root * k);
    end
    return value;
  endfunction

  // Contribution of the data bytes to the codeword syndrome, highest degree first. A data
  // byte sits as many places above the parity as the code has parity bytes.
  function automatic logic [7:0] data_step(logic [7:0] value, logic [7:0] data, int unsigned root,
                                           int unsigned bytes);
    return times_power(value, root) ^ times_power(data, bytes * root);
  endfunction

  // data part of the syndrome after one cycle of the encoder, restarted by the first byte
  function automatic logic [7:0] syndrome_update(logic [7:0] value, logic first, logic pair,
                                                 logic fec8, logic [15:0] data, int unsigned root);
    logic [7:0] start;
    logic [7:0] after_first;
    logic [7:0] after_second;
    start = first ? '0 : value;
    if (fec8) begin
      after_first  = data_step(start, data[15:8], root, PARITY_BYTES);
      after_second = data_step(after_first, data[7:0], root, PARITY_BYTES);
    end else begin
      after_first  = data_step(start, data[15:8], root, STANDARD_BYTES);
      after_second = data_step(after_first, data[7:0], root, STANDARD_BYTES);
    end
    return pair ? after_second : after_first;
  endfunction

endpackage

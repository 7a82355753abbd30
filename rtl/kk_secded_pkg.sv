package kk_secded_pkg;

  localparam int unsigned KK_SECDED_DATA_W = 64;
  localparam int unsigned KK_SECDED_CHECK_W = 8;

  // check bits inverted in a poisoned word, read back as a double-bit error
  localparam logic [KK_SECDED_CHECK_W-1:0] KK_SECDED_POISON = 8'h03;

  // Hsiao (72,64) parity-check columns: data bit i < 56 takes the i-th byte of weight three
  // in ascending order and data bit 56 + r takes 8'h1F rotated left by r, which gives every
  // row 26 ones, and check bit j has the unit column 1 << j
  // verilog_format: off
  localparam logic [KK_SECDED_CHECK_W-1:0] KK_SECDED_COLUMN[KK_SECDED_DATA_W] = '{
      8'h07, 8'h0B, 8'h0D, 8'h0E, 8'h13, 8'h15, 8'h16, 8'h19,
      8'h1A, 8'h1C, 8'h23, 8'h25, 8'h26, 8'h29, 8'h2A, 8'h2C,
      8'h31, 8'h32, 8'h34, 8'h38, 8'h43, 8'h45, 8'h46, 8'h49,
      8'h4A, 8'h4C, 8'h51, 8'h52, 8'h54, 8'h58, 8'h61, 8'h62,
      8'h64, 8'h68, 8'h70, 8'h83, 8'h85, 8'h86, 8'h89, 8'h8A,
      8'h8C, 8'h91, 8'h92, 8'h94, 8'h98, 8'hA1, 8'hA2, 8'hA4,
      8'hA8, 8'hB0, 8'hC1, 8'hC2, 8'hC4, 8'hC8, 8'hD0, 8'hE0,
      8'h1F, 8'h3E, 8'h7C, 8'hF8, 8'hF1, 8'hE3, 8'hC7, 8'h8F
  };
  // verilog_format: on

  function automatic logic [KK_SECDED_CHECK_W-1:0] kk_secded_check(
      logic [KK_SECDED_DATA_W-1:0] data);
    logic [KK_SECDED_CHECK_W-1:0] check;
    check = '0;
    for (int unsigned i = 0; i < KK_SECDED_DATA_W; i++) begin
      if (data[i]) begin
        check ^= KK_SECDED_COLUMN[i];
      end
    end
    return check;
  endfunction

endpackage

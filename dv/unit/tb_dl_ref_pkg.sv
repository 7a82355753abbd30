// used by both downlink testbenches, each of which needs only part of it
/* verilator lint_off UNUSEDPARAM */
package tb_dl_ref_pkg;

  localparam logic [7:0] Header = 8'hE4;
  localparam logic [8:0] FieldPoly = 9'h11D;
  localparam int FrameBits = 72;
  localparam int DataBits = 48;
  localparam int ScramblerSpan = 23;
  localparam int ScramblerTap = 18;

  // known answers printed by dl_ref.py (reedsolo)
  localparam int KnownCount = 16;
  localparam logic [63:0] KnownCodewords[KnownCount] = '{
      64'h0000000000000000,
      64'hFFFFFFFFFFFFA1A1,
      64'h0000000000010302,
      64'h4420823CFDE65697,
      64'hF1C26B30F90EF46B,
      64'hC7DD01E488753133,
      64'h34A20F0B0D04C15A,
      64'hC36ED80E71E07993,
      64'hFD77B07670EB68BF,
      64'h940BD5335F978938,
      64'h3DAAD8619B9187A3,
      64'hFFC911F57CCE0969,
      64'hD458BBBF2CE07632,
      64'h3753C9BDFA0F6287,
      64'hF0169DC957562695,
      64'h74066676CFB06974
  };

  typedef struct {
    bit          ok;
    bit          corrected;
    logic [63:0] code;
  } rs_result_t;

  function automatic logic [7:0] gf_mul(logic [7:0] a, logic [7:0] b);
    logic [8:0] x;
    logic [7:0] product;
    x = {1'b0, a};
    product = '0;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product ^= x[7:0];
      x = x << 1;
      if (x[8]) x ^= FieldPoly;
    end
    return product;
  endfunction

  // systematic encoding by long division by (x + 1)(x + 2), data bytes first
  function automatic logic [63:0] rs_encode(logic [47:0] data);
    logic [7:0] remainder[2];
    logic [7:0] feedback;
    logic [7:0] g1;
    logic [7:0] g0;
    g1 = 8'd1 ^ 8'd2;
    g0 = gf_mul(8'd1, 8'd2);
    remainder[0] = '0;
    remainder[1] = '0;
    for (int i = 0; i < 6; i++) begin
      feedback = data[47-8*i-:8] ^ remainder[0];
      remainder[0] = remainder[1] ^ gf_mul(feedback, g1);
      remainder[1] = gf_mul(feedback, g0);
    end
    return {data, remainder[0], remainder[1]};
  endfunction

  // single-byte error patterns by the parity change they cause
  int unsigned pattern_position[logic [15:0]];
  logic [7:0] pattern_value[logic [15:0]];

  function automatic void rs_build_patterns();
    logic [47:0] data;
    logic [15:0] change;
    pattern_position.delete();
    pattern_value.delete();
    for (int p = 0; p < 8; p++) begin
      for (int e = 1; e < 256; e++) begin
        if (p < 6) begin
          data = '0;
          data[47-8*p-:8] = e[7:0];
          change = 16'(rs_encode(data));
        end else begin
          change = p == 6 ? {e[7:0], 8'h00} : {8'h00, e[7:0]};
        end
        if (pattern_position.exists(change)) begin
          $fatal(1, "single-byte patterns collide at position %0d", p);
        end
        pattern_position[change] = p;
        pattern_value[change] = e[7:0];
      end
    end
  endfunction

  // nearest codeword within one byte, or none
  function automatic rs_result_t rs_decode(logic [63:0] received);
    rs_result_t result;
    logic [15:0] change;
    int unsigned p;
    change = rs_encode(received[63:16]) [15:0] ^ received[15:0];
    result.code = received;
    result.corrected = 1'b0;
    result.ok = 1'b1;
    if (change == '0) return result;
    if (!pattern_position.exists(change)) begin
      result.ok = 1'b0;
      return result;
    end
    p = pattern_position[change];
    result.code[63-8*p-:8] ^= pattern_value[change];
    result.corrected = 1'b1;
    return result;
  endfunction

  function automatic int distance(logic [7:0] a, logic [7:0] b);
    return $countones(a ^ b);
  endfunction

  // self-synchronizing scrambler over a bit stream, history[0] newest
  function automatic logic [47:0] scramble(logic [47:0] data, ref logic [22:0] history);
    logic [47:0] result;
    logic bit_out;
    for (int n = 0; n < DataBits; n++) begin
      bit_out = data[47-n] ^ history[ScramblerTap-1] ^ history[ScramblerSpan-1];
      result[47-n] = bit_out;
      history = {history[21:0], bit_out};
    end
    return result;
  endfunction

  function automatic logic [47:0] descramble(logic [47:0] received, ref logic [22:0] history);
    logic [47:0] result;
    for (int n = 0; n < DataBits; n++) begin
      result[47-n] = received[47-n] ^ history[ScramblerTap-1] ^ history[ScramblerSpan-1];
      history = {history[21:0], received[47-n]};
    end
    return result;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */

// A solver cannot close the GF(2) identity of a whole division step at once, so the proof is
// layered. The facts tasks prove the generator root on the register and the field identities
// on free bytes, for every value in one cycle. The steps tasks assume those identities at the
// register's own bytes and prove the step lemma of one byte, the updates tasks prove from it
// the syndrome update of a whole cycle, and the prove tasks assume that update only.
`ifdef KK_RS_FACTS
`define KK_RS_FACT assert
`elsif KK_RS_STEPS
`define KK_RS_FACT assume
`define KK_RS_STEP assert
`elsif KK_RS_UPDATES
`define KK_RS_STEP assume
`endif

module kk_rs_step_fv
  import kk_rs_check_pkg::*;
#(
    parameter int unsigned ROOT  = 1,
    parameter int unsigned BYTES = PARITY_BYTES
) (
    input logic          check_i,
    input parity_t       before_i,
    input parity_t       after_i,
    input logic    [7:0] data_i,
    input logic    [7:0] free_a_i,
    input logic    [7:0] free_b_i
);

  localparam int unsigned R = ROOT;
  localparam int unsigned B = BYTES;

  logic    [7:0] feedback;
  parity_t       product;
  parity_t       partial;

  // generator products, and the value at alpha^R of the low bytes of the register before
  always_comb begin
    feedback = data_i ^ before_i[B-1];
    product = '0;
    partial = '0;
    product[0] = after_i[0];
    partial[0] = times_power(before_i[0], 0);
    for (int unsigned k = 1; k < B; k++) begin
      product[k] = after_i[k] ^ before_i[k-1];
      partial[k] = partial[k-1] ^ times_power(before_i[k], R * k);
    end
  end

`ifdef KK_RS_FACT
  // generator root, as the division register implements it
  always_comb begin
    if (check_i) begin
      a_root : `KK_RS_FACT (parity_value(product, R, B) == times_power(feedback, B * R));
      a_term_0 : `KK_RS_FACT (times_power(after_i[0], 0) == times_power(product[0], 0));
      a_partial : `KK_RS_FACT (partial[B-1] == parity_value(before_i, R, B));
    end
  end
`endif

`ifdef KK_RS_FACTS
  // linearity and powers of each multiplier used below, for every pair of bytes
  always_comb begin
    if (check_i) begin
      a_linear_root :
      assert (times_power(free_a_i ^ free_b_i, R) ==
          (times_power(free_a_i, R) ^ times_power(free_b_i, R)));

      a_linear_top :
      assert (times_power(free_a_i ^ free_b_i, B * R) ==
          (times_power(free_a_i, B * R) ^ times_power(free_b_i, B * R)));
    end
  end

  for (genvar k = 1; k <= B; k++) begin : g_identity
    always_comb begin
      if (check_i) begin
        a_linear :
        assert (times_power(free_a_i ^ free_b_i, R * k) ==
            (times_power(free_a_i, R * k) ^ times_power(free_b_i, R * k)));

        a_power :
        assert (times_power(free_a_i, R * k) ==
            times_power(times_power(free_a_i, R * (k - 1)), R));
      end
    end
  end
`endif

`ifdef KK_RS_STEPS
  // the identities above at the register's bytes
  always_comb begin
    if (check_i) begin
      a_feedback :
      assume (times_power(feedback, B * R) ==
          (times_power(data_i, B * R) ^ times_power(before_i[B-1], B * R)));
    end
  end

  for (genvar k = 1; k < B; k++) begin : g_term
    always_comb begin
      if (check_i) begin
        a_term :
        assume (times_power(after_i[k], R * k) ==
            (times_power(before_i[k-1], R * k) ^ times_power(product[k], R * k)));

        a_split :
        assume (times_power(partial[k], R) ==
            (times_power(partial[k-1], R) ^ times_power(times_power(before_i[k], R * k), R)));
      end
    end
  end

  for (genvar k = 1; k <= B; k++) begin : g_shift
    always_comb begin
      if (check_i) begin
        a_shift :
        assume (times_power(before_i[k-1], R * k) ==
            times_power(times_power(before_i[k-1], R * (k - 1)), R));
      end
    end
  end
`endif

`ifdef KK_RS_STEP
  // one byte moves the value at alpha^R as the data part of the syndrome does
  always_comb begin
    if (check_i) begin
      a_step :
      `KK_RS_STEP (parity_value(after_i, R, B) ==
          data_step(parity_value(before_i, R, B), data_i, R, B));
    end
  end
`endif

endmodule

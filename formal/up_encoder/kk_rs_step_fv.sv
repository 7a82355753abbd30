// A solver cannot close the GF(2) identity of a whole division step at once, so the proof is
// layered. The facts task proves the small facts for every value, from a free state in one
// cycle. The steps task proves the step lemma from them in the same way, and the prove task
// assumes the step lemma only.
`ifdef KK_RS_FACTS
`define KK_RS_FACT assert
`elsif KK_RS_STEPS
`define KK_RS_FACT assume
`define KK_RS_STEP assert
`else
`define KK_RS_STEP assume
`endif

module kk_rs_step_fv
  import kk_rs_check_pkg::*;
#(
    parameter int unsigned ROOT = 1
) (
    input logic          check_i,
    input parity_t       before_i,
    input parity_t       after_i,
    input logic    [7:0] data_i
);

  localparam int unsigned R = ROOT;

  logic    [7:0] feedback;
  parity_t       product;
  logic    [7:0] low;
  logic    [7:0] high;

  always_comb begin
    feedback = data_i ^ before_i[3];
    product[0] = after_i[0];
    for (int k = 1; k < 4; k++) begin
      product[k] = after_i[k] ^ before_i[k-1];
    end
    low  = times_power(before_i[0], 0) ^ times_power(before_i[1], R);
    high = times_power(before_i[2], 2 * R) ^ times_power(before_i[3], 3 * R);
  end

`ifdef KK_RS_FACT
  // generator roots, as the division register implements them
  always_comb begin
    if (check_i) begin
      a_root :
      `KK_RS_FACT (((times_power(product[0], 0) ^ times_power(product[1], R)) ^
          (times_power(product[2], 2 * R) ^ times_power(product[3], 3 * R))) ==
          times_power(feedback, 4 * R));
    end
  end

  // field identities, at most two bytes each
  always_comb begin
    if (check_i) begin
      a_feedback :
      `KK_RS_FACT (times_power(feedback, 4 * R) ==
          (times_power(data_i, 4 * R) ^ times_power(before_i[3], 4 * R)));

      a_shift_top :
      `KK_RS_FACT (times_power(times_power(before_i[3], 3 * R), R) ==
          times_power(before_i[3], 4 * R));

      a_split_low :
      `KK_RS_FACT (times_power(low, R) == (times_power(times_power(before_i[0], 0), R) ^
          times_power(times_power(before_i[1], R), R)));

      a_split_high :
      `KK_RS_FACT (times_power(high, R) == (times_power(times_power(before_i[2], 2 * R), R) ^
          times_power(times_power(before_i[3], 3 * R), R)));

      a_split_all :
      `KK_RS_FACT (times_power(low ^ high, R) == (times_power(low, R) ^ times_power(high, R)));

      a_term_0 :
      `KK_RS_FACT (times_power(after_i[0], 0) == times_power(product[0], 0));
    end
  end

  for (genvar k = 1; k < 4; k++) begin : g_term
    always_comb begin
      if (check_i) begin
        a_term :
        `KK_RS_FACT (times_power(after_i[k], R * k) ==
            (times_power(before_i[k-1], R * k) ^ times_power(product[k], R * k)));

        a_shift :
        `KK_RS_FACT (times_power(before_i[k-1], R * k) ==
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
      `KK_RS_STEP (parity_value(after_i, R) == data_step(parity_value(before_i, R), data_i, R));
    end
  end
`endif

endmodule

`ifdef KK_RS_UPDATES
`define KK_RS_UPDATE assert
`elsif KK_RS_FREE
// the facts and steps tasks leave the update out
`else
`define KK_RS_UPDATE assume
`endif

module kk_up_rs_enc_fv
  import kk_rs_check_pkg::*;
#(
    // roots checked, one per prove task to keep each solver call small
    parameter int unsigned ROOT_LOW  = 0,
    parameter int unsigned ROOT_HIGH = ROOTS - 1
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        valid_i,
    input logic        first_i,
    input logic        pair_i,
    input logic        fec8_i,
    input logic [15:0] data_i,
    input logic [ 7:0] free_a_i,
    input logic [ 7:0] free_b_i
);

  logic                      started = 1'b0;
  logic                      check;
  parity_t                   parity;
  logic                      mismatch;
  logic                      codeword_fec8;
  logic                      fec8_seen;
  syndrome_t                 data_syndrome;
  syndrome_t                 data_next;
  logic                [4:0] bytes_fed;
  kk_pkg::kk_up_code_e       code;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  // environment, where the code changes only with the first bytes of a codeword
  always_comb begin
`ifndef KK_RS_FREE
    if (!started) begin
      assume (!rst_ni);
    end
`endif
    assume (!first_i || valid_i);
    assume (!valid_i || first_i || fec8_i == codeword_fec8);
  end

  assign code = fec8_i ? kk_pkg::KK_CODE_FEC8 : kk_pkg::KK_CODE_STANDARD;

  kk_up_rs_enc u_dut (
      .clk_i     (clk_i),
      .rst_ni    ({3{rst_ni}}),
      .valid_i   (valid_i),
      .first_i   (first_i),
      .pair_i    (pair_i),
      .code_i    (code),
      .data_i    (data_i),
      .parity_o  (parity),
      .mismatch_o(mismatch)
  );

  // data part of the codeword syndrome, restarted by the first byte
  for (genvar j = 0; j < ROOTS; j++) begin : g_data
    assign data_next[j] = syndrome_update(data_syndrome[j], first_i, pair_i, fec8_i, data_i, j);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_syndrome <= '0;
      codeword_fec8 <= 1'b0;
      fec8_seen <= 1'b0;
      bytes_fed <= '0;
    end else if (valid_i) begin
      data_syndrome <= data_next;
      codeword_fec8 <= fec8_i;
      if (first_i) begin
        fec8_seen <= fec8_seen || codeword_fec8;
        bytes_fed <= pair_i ? 5'd2 : 5'd1;
      end else if (bytes_fed < 5'd16) begin
        bytes_fed <= bytes_fed + (pair_i ? 5'd2 : 5'd1);
      end
    end
  end

`ifdef KK_RS_FREE
  assign check = 1'b1;
`else
  assign check = started && rst_ni;
`endif

  // the data so far followed by the parity is a codeword of the code in use, at every length
  for (genvar j = ROOT_LOW; j <= ROOT_HIGH; j++) begin : g_root
    logic [7:0] parity_syndrome;

    assign parity_syndrome = codeword_fec8 ? parity_value(parity, j, PARITY_BYTES) :
        parity_value(parity, j, STANDARD_BYTES);

`ifndef KK_RS_FREE
    always_comb begin
      if (check && (codeword_fec8 || j < STANDARD_BYTES)) begin
        a_zero_syndrome : assert ((data_syndrome[j] ^ parity_syndrome) == '0);
      end
    end
`endif

    // the register's syndrome moves as the data part does, in the code of the cycle
    logic [7:0] register_value;
    logic [7:0] register_next;

    assign register_value = fec8_i ? parity_value(u_dut.parity_q, j, PARITY_BYTES) :
        parity_value(u_dut.parity_q, j, STANDARD_BYTES);
    assign register_next = fec8_i ? parity_value(u_dut.parity_d, j, PARITY_BYTES) :
        parity_value(u_dut.parity_d, j, STANDARD_BYTES);

`ifdef KK_RS_UPDATE
    always_comb begin
      if (check && valid_i && (fec8_i || j < STANDARD_BYTES)) begin
        a_update :
        `KK_RS_UPDATE (register_next ==
            syndrome_update(register_value, first_i, pair_i, fec8_i, data_i, j));
      end
    end
`endif

    kk_rs_step_fv #(
        .ROOT (j),
        .BYTES(PARITY_BYTES)
    ) u_fec8_first (
        .check_i (check),
        .before_i(u_dut.start),
        .after_i (u_dut.first_fec8),
        .data_i  (data_i[15:8]),
        .free_a_i(free_a_i),
        .free_b_i(free_b_i)
    );

    kk_rs_step_fv #(
        .ROOT (j),
        .BYTES(PARITY_BYTES)
    ) u_fec8_second (
        .check_i (check),
        .before_i(u_dut.first_fec8),
        .after_i (u_dut.second_fec8),
        .data_i  (data_i[7:0]),
        .free_a_i(free_a_i),
        .free_b_i(free_b_i)
    );

    if (j < STANDARD_BYTES) begin : g_standard
      kk_rs_step_fv #(
          .ROOT (j),
          .BYTES(STANDARD_BYTES)
      ) u_first (
          .check_i (check),
          .before_i(u_dut.start),
          .after_i (u_dut.first_standard),
          .data_i  (data_i[15:8]),
          .free_a_i(free_a_i),
          .free_b_i(free_b_i)
      );

      kk_rs_step_fv #(
          .ROOT (j),
          .BYTES(STANDARD_BYTES)
      ) u_second (
          .check_i (check),
          .before_i(u_dut.first_standard),
          .after_i (u_dut.second_standard),
          .data_i  (data_i[7:0]),
          .free_a_i(free_a_i),
          .free_b_i(free_b_i)
      );
    end
  end

  always_comb begin
`ifndef KK_RS_FREE
    if (check) begin
      a_no_mismatch : assert (!mismatch);
      a_standard_high_clear : assert (codeword_fec8 || parity[PARITY_BYTES-1:STANDARD_BYTES] == '0);
    end
`endif
    c_fec8_codeword : cover (check && codeword_fec8 && bytes_fed == 5'd9 && parity != '0);
    c_standard_after_fec8 :
    cover (check && !codeword_fec8 && fec8_seen && bytes_fed == 5'd13 && parity != '0);
  end

endmodule

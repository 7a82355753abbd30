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
    input logic [15:0] data_i
);

  logic            started = 1'b0;
  logic            check;
  parity_t         parity;
  logic            mismatch;
  syndrome_t       data_syndrome;
  syndrome_t       data_next;
  logic      [4:0] bytes_fed;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  // environment
  always_comb begin
`ifndef KK_RS_FREE
    if (!started) begin
      assume (!rst_ni);
    end
`endif
    assume (!first_i || valid_i);
  end

  kk_up_rs_enc u_dut (
      .clk_i     (clk_i),
      .rst_ni    ({3{rst_ni}}),
      .valid_i   (valid_i),
      .first_i   (first_i),
      .pair_i    (pair_i),
      .data_i    (data_i),
      .parity_o  (parity),
      .mismatch_o(mismatch)
  );

  // data part of the codeword syndrome, restarted by the first byte
  for (genvar j = 0; j < ROOTS; j++) begin : g_data
    logic [7:0] start;
    logic [7:0] after_first;

    assign start = first_i ? '0 : data_syndrome[j];
    assign after_first = data_step(start, data_i[15:8], j);
    assign data_next[j] = pair_i ? data_step(after_first, data_i[7:0], j) : after_first;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_syndrome <= '0;
      bytes_fed <= '0;
    end else if (valid_i) begin
      data_syndrome <= data_next;
      if (first_i) begin
        bytes_fed <= pair_i ? 5'd2 : 5'd1;
      end else if (bytes_fed < 5'd16) begin
        bytes_fed <= bytes_fed + (pair_i ? 5'd2 : 5'd1);
      end
    end
  end

  // the data so far followed by the parity is a codeword, at every length
`ifdef KK_RS_FREE
  assign check = 1'b1;
`else
  assign check = started && rst_ni;
`endif

  for (genvar j = ROOT_LOW; j <= ROOT_HIGH; j++) begin : g_root
`ifndef KK_RS_FREE
    always_comb begin
      if (check) begin
        a_zero_syndrome : assert ((data_syndrome[j] ^ parity_value(parity, j)) == '0);
      end
    end
`endif

    kk_rs_step_fv #(
        .ROOT(j)
    ) u_first (
        .check_i (check),
        .before_i(u_dut.start),
        .after_i (u_dut.first_step),
        .data_i  (data_i[15:8])
    );

    kk_rs_step_fv #(
        .ROOT(j)
    ) u_second (
        .check_i (check),
        .before_i(u_dut.first_step),
        .after_i (u_dut.second_step),
        .data_i  (data_i[7:0])
    );
  end

  always_comb begin
`ifndef KK_RS_FREE
    if (check) begin
      a_no_mismatch : assert (!mismatch);
    end
`endif
    c_full_codeword : cover (check && bytes_fed == 5'd13 && parity != '0);
  end

endmodule

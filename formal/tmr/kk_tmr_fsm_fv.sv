module kk_tmr_fsm_fv (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [2:0] d_i,
    input logic [1:0] free_copy_i,
    input logic       free_i,
    input logic [2:0] free_d_i,
    input logic       free_rst_ni
);

  localparam int unsigned COPIES = 3;
  localparam int unsigned NUM_STATES = 5;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_HEAD,
    ST_BODY,
    ST_TAIL,
    ST_WAIT
  } state_e;

  localparam state_e RESET_STATE = ST_HEAD;

  logic                         started = 1'b0;
  logic            [       1:0] free_copy_q;
  logic                         free_q;
  logic            [COPIES-1:0] free_sel;
  kk_pkg::kk_rst_t              cell_rst_n;
  state_e                       q;
  logic                         mismatch;
  logic                         illegal;
  state_e                       ref_q;
  logic                         ref_illegal;
  logic            [       2:0] copy_q         [COPIES];

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
    free_copy_q <= free_copy_i;
    free_q <= free_i;
  end

  // one copy, fixed for the run, loads a free value and takes a free reset while free_i is set
  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
    assume (free_copy_i < 2'(COPIES));
    if (started) begin
      assume (free_copy_i == free_copy_q);
    end
  end

  assign free_sel = free_i ? COPIES'(1) << free_copy_i : '0;

  for (genvar k = 0; k < COPIES; k++) begin : g_reset
    assign cell_rst_n[k] = free_sel[k] ? free_rst_ni : rst_ni;
  end

  // d_i is free too, so the next state may itself be illegal
  kk_tmr_fsm #(
      .T          (state_e),
      .RESET_STATE(RESET_STATE),
      .NUM_STATES (NUM_STATES)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (cell_rst_n),
      .d_i       (state_e'(d_i)),
      .q_o       (q),
      .mismatch_o(mismatch),
      .illegal_o (illegal),
      .free_sel_i(free_sel),
      .free_d_i  (state_e'(free_d_i))
  );

  // uncorrupted reference
  assign ref_illegal = 32'(ref_q) >= NUM_STATES;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q <= RESET_STATE;
    end else if (ref_illegal) begin
      ref_q <= RESET_STATE;
    end else begin
      ref_q <= state_e'(d_i);
    end
  end

  assign copy_q[0] = u_dut.u_reg.u_copy0.q;
  assign copy_q[1] = u_dut.u_reg.u_copy1.q;
  assign copy_q[2] = u_dut.u_reg.u_copy2.q;

  always_comb begin
    a_masked : assert (q == ref_q);
    a_illegal : assert (illegal == ref_illegal);
    if (!free_q && !free_i) begin
      a_repaired : assert (copy_q[free_copy_i] == q);
    end
    a_mismatch : assert (mismatch == (copy_q[free_copy_i] != q));
    c_corrupted :
    cover (started && !free_i && copy_q[free_copy_i] != ref_q
        && copy_q[free_copy_i] != RESET_STATE);
    c_illegal : cover (started && ref_illegal && free_q);
  end

  // the other two copies never leave the reference
  for (genvar k = 0; k < COPIES; k++) begin : g_follow
    always_comb begin
      if (k != 32'(free_copy_i)) begin
        a_follow : assert (copy_q[k] == ref_q);
      end
    end
  end

endmodule

module kk_up_rs_syndrome
  import kk_pkg::*;
  import kk_gf_pkg::*;
(
    input  logic                                    clk_i,
    input  kk_rst_t                                 rst_ni,
    input  logic                                    rst_vote_ni,
    input  logic                                    clear_i,
    input  logic                                    word_valid_i,
    input  logic             [                 3:0] word_index_i,
    input  logic             [                31:0] word_i,
    // the solve of a frame, one cycle after solve_i, picks the slot filled SelectAge cycles ago
    input  logic                                    select_i,
    output logic                                    found_o,
    output kk_gf_syndromes_t [KK_CHK_CODEWORDS-1:0] syndromes_o,
    output logic                                    mismatch_o
);

  localparam int unsigned Slots = 3;
  localparam int unsigned AgeWidth = 5;
  localparam int unsigned SelectAge = KK_CHK_SOLVE_DELAY + 1;
  // a slot past its solve may be filled again
  localparam int unsigned FreeAge = SelectAge + 1;
  localparam logic [AgeWidth-1:0] AgeIdle = '1;

  typedef logic [AgeWidth-1:0] age_t;
  typedef logic [1:0] slot_t;

  // control: the age of each slot in cycles since its word 0, and the slot being filled
  age_t [Slots-1:0] age_q;
  logic [Slots-1:0] age_mismatch;
  slot_t current_q;
  slot_t current_d;
  logic current_mismatch;

  logic first_word;
  logic next_word;
  logic [Slots-1:0] free;
  slot_t allocate;
  logic [Slots-1:0] select_hit;

  assign first_word = word_valid_i && word_index_i == 4'd0;
  assign next_word  = word_valid_i && word_index_i != 4'd0;

  always_comb begin
    allocate = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      free[s] = age_q[s] >= age_t'(FreeAge);
      if (free[s]) begin
        allocate = slot_t'(s);
      end
      select_hit[s] = age_q[s] == age_t'(SelectAge);
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_age
    kk_tmr_counter #(
        .WIDTH      (AgeWidth),
        .MAX_VALUE  (AgeIdle),
        .SATURATE   (1'b1),
        .RESET_VALUE(AgeIdle)
    ) u_age (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clr_i       (1'b0),
        .load_i      (clear_i || (first_word && allocate == slot_t'(s))),
        .load_value_i(clear_i ? AgeIdle : age_t'(1)),
        .inc_i       (1'b1),
        .q_o         (age_q[s]),
        .mismatch_o  (age_mismatch[s])
    );
  end

  always_comb begin
    current_d = current_q;
    if (clear_i) begin
      current_d = '0;
    end else if (first_word) begin
      current_d = allocate;
    end
  end

  kk_tmr_reg #(
      .T(slot_t)
  ) u_current (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (current_d),
      .q_o       (current_q),
      .mismatch_o(current_mismatch)
  );

  assign mismatch_o = |age_mismatch || current_mismatch;

  // datapath: syndromes of each slot and codeword, plain flops
  kk_gf_syndromes_t [Slots-1:0][KK_CHK_CODEWORDS-1:0] syndrome_q;
  kk_gf_syndromes_t [Slots-1:0][KK_CHK_CODEWORDS-1:0] syndrome_d;
  logic [Slots-1:0] slot_write;
  kk_gf_t [KK_CHK_CODEWORDS-1:0] first_symbol;
  kk_gf_t [KK_CHK_CODEWORDS-1:0] odd_symbol;
  kk_gf_t [KK_CHK_CODEWORDS-1:0] even_symbol;

  // symbols of each word, after the header in word 0
  assign first_symbol = {word_i[7:0], word_i[15:8]};
  assign odd_symbol   = {word_i[23:16], word_i[31:24]};
  assign even_symbol  = {word_i[7:0], word_i[15:8]};

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    logic start;
    logic step;
    assign start = first_word && allocate == slot_t'(s);
    assign step  = next_word && current_q == slot_t'(s);

    for (genvar k = 0; k < KK_CHK_CODEWORDS; k++) begin : g_codeword
      for (genvar i = 0; i < KK_GF_SYNDROMES; i++) begin : g_syndrome
        // Horner over two symbols, S alpha^(2i) + a alpha^i + b, and a two-way select so
        // that synthesis leaves no unknown default in the reference
        assign syndrome_d[s][k][i] = start ? first_symbol[k] : kk_gf_mul_const(
            syndrome_q[s][k][i], 2 * i
        ) ^ kk_gf_mul_const(
            odd_symbol[k], i
        ) ^ even_symbol[k];
      end
    end

    assign slot_write[s] = start || step;
  end

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      syndrome_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (slot_write[s]) begin
          syndrome_q[s] <= syndrome_d[s];
        end
      end
    end
  end

  always_comb begin
    found_o = 1'b0;
    syndromes_o = '0;
    for (int s = 0; s < Slots; s++) begin
      if (select_i && select_hit[s]) begin
        found_o = 1'b1;
        syndromes_o = syndrome_q[s];
      end
    end
  end

`ifndef SYNTHESIS
  // the voted reset of the cells, a net of its own for the checks
  logic rst_check_n;
  assign rst_check_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  // a frame's word 0 always finds a slot past its solve, because frames are nine cycles apart
  a_slot_free :
  assert property (@(posedge clk_i) !rst_check_n || !first_word || clear_i || |free);

  // no two slots wait for the same solve
  a_select_unique :
  assert property (@(posedge clk_i) !rst_check_n || (select_hit & (select_hit - 1'b1)) == '0);
`endif

endmodule

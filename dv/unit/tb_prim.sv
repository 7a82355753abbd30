// copy access by cell path and copy number
`define TB_PRIM_COPY(PATH, K) \
  ((K) == 0 ? 64'(PATH.u_copy0.q) : (K) == 1 ? 64'(PATH.u_copy1.q) : 64'(PATH.u_copy2.q))

`define TB_PRIM_FORCE(PATH, K, VALUE) \
  case (K) \
    0: force PATH.u_copy0.q = VALUE; \
    1: force PATH.u_copy1.q = VALUE; \
    default: force PATH.u_copy2.q = VALUE; \
  endcase

`define TB_PRIM_CHECK(COND, MESSAGE) \
  if (COND) begin \
    passed++; \
  end else begin \
    report_failure(MESSAGE); \
  end

`define TB_PRIM_RELEASE(PATH, K) \
  case (K) \
    0: release PATH.u_copy0.q; \
    1: release PATH.u_copy1.q; \
    default: release PATH.u_copy2.q; \
  endcase

// indexes and value containers here are wider than the bits they use
// verilator lint_off UNUSEDSIGNAL
module tb_prim;

  import kk_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned TRAFFIC_CYCLES = 40000;
  localparam int unsigned WATCHDOG_CYCLES = 60000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned COPIES = 3;

  // cells
  localparam int unsigned CELL_REG = 0;
  localparam int unsigned CELL_BIT = 1;
  localparam int unsigned CELL_SAT = 2;
  localparam int unsigned CELL_WRAP = 3;
  localparam int unsigned CELL_BCNT = 4;
  localparam int unsigned CELL_FSM = 5;
  localparam int unsigned NUM_CELLS = 6;

  // register cell
  typedef struct packed {
    logic [3:0]  tag;
    logic [11:0] value;
  } word_t;

  localparam word_t REG_RESET = '{tag: 4'hA, value: 12'h5C3};

  // counters, held in 12-bit containers
  localparam int unsigned NUM_COUNTERS = 3;
  localparam int unsigned CNT_W = 12;
  localparam int unsigned SAT_W = 4;
  localparam int unsigned WRAP_W = 4;
  localparam int unsigned BCNT_W = 12;

  typedef logic [CNT_W-1:0] count_t;

  localparam int unsigned CNT_WIDTH[NUM_COUNTERS] = '{SAT_W, WRAP_W, BCNT_W};
  localparam count_t CNT_MAX[NUM_COUNTERS] = '{12'd11, 12'd9, 12'd3563};
  localparam bit CNT_SATURATE[NUM_COUNTERS] = '{1'b1, 1'b0, 1'b0};
  localparam count_t CNT_RESET[NUM_COUNTERS] = '{12'd3, 12'd0, 12'd0};

  // state machine
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_HEAD,
    ST_BODY,
    ST_TAIL,
    ST_WAIT
  } state_e;

  localparam int unsigned FSM_STATES = 5;
  localparam state_e FSM_RESET = ST_HEAD;

  // memory
  localparam int unsigned RAM_DEPTH = 768;
  localparam int unsigned RAM_ADDR_W = 10;

  // probabilities, per cycle, in parts per 10,000
  localparam int unsigned P_UPSET = 300;
  localparam int unsigned P_RESET = 4;
  localparam int unsigned P_SYNC_PULSE = 10;
  localparam int unsigned P_FSM_DOUBLE = 10;
  localparam int unsigned P_RAM_FLIP = 200;

  logic                         clk;
  // verilator lint_off SYNCASYNCNET
  logic                         rst_n;
  // verilator lint_on SYNCASYNCNET
  kk_rst_t                      rst_tmr_n;
  logic                         rst_vote_n;
  logic        [           1:0] ref_sync;
  logic                         ref_rst_n;

  word_t                        reg_d;
  word_t                        reg_q;
  logic                         reg_mismatch;
  logic                         bit_d;
  logic                         bit_q;
  logic                         bit_mismatch;

  logic                         cnt_clr        [NUM_COUNTERS];
  logic                         cnt_load       [NUM_COUNTERS];
  count_t                       cnt_load_value [NUM_COUNTERS];
  logic                         cnt_inc        [NUM_COUNTERS];
  count_t                       cnt_q          [NUM_COUNTERS];
  logic                         cnt_mismatch   [NUM_COUNTERS];

  state_e                       fsm_d;
  state_e                       fsm_q;
  logic                         fsm_mismatch;
  logic                         fsm_illegal;

  kk_word_t                     enc_data;
  kk_code_t                     enc_code;
  kk_code_t                     dec_code;
  kk_word_t                     dec_data;
  logic                         dec_sbe;
  logic                         dec_ded;

  logic                         ram_req;
  logic                         ram_we;
  logic        [RAM_ADDR_W-1:0] ram_addr;
  kk_word_t                     ram_wdata_word;
  kk_code_t                     ram_wdata;
  kk_code_t                     ram_rdata;
  kk_word_t                     ram_data;
  logic                         ram_sbe;
  logic                         ram_ded;
  logic                         ram_unused;

  int unsigned                  passed;
  int unsigned                  failed;
  int unsigned                  cycle;

  // forced values, static because force tracks its right-hand side
  word_t                        reg_force;
  logic                         bit_force;
  logic        [     SAT_W-1:0] sat_force;
  logic        [    WRAP_W-1:0] wrap_force;
  logic        [    BCNT_W-1:0] bcnt_force;
  logic        [           2:0] fsm_force;

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // reset tree
  kk_reset_tmr u_reset (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rst_no     (rst_tmr_n),
      .rst_vote_no(rst_vote_n)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_sync <= '0;
    end else begin
      ref_sync <= {ref_sync[0], 1'b1};
    end
  end

  assign ref_rst_n = ref_sync[1];

  // cells under test
  kk_tmr_reg #(
      .T          (word_t),
      .RESET_VALUE(REG_RESET)
  ) u_reg (
      .clk_i     (clk),
      .rst_ni    (rst_tmr_n),
      .d_i       (reg_d),
      .q_o       (reg_q),
      .mismatch_o(reg_mismatch)
  );

  kk_tmr_reg u_bit (
      .clk_i     (clk),
      .rst_ni    (rst_tmr_n),
      .d_i       (bit_d),
      .q_o       (bit_q),
      .mismatch_o(bit_mismatch)
  );

  kk_tmr_counter #(
      .WIDTH      (SAT_W),
      .MAX_VALUE  (CNT_MAX[0][SAT_W-1:0]),
      .SATURATE   (CNT_SATURATE[0]),
      .RESET_VALUE(CNT_RESET[0][SAT_W-1:0])
  ) u_cnt_sat (
      .clk_i       (clk),
      .rst_ni      (rst_tmr_n),
      .clr_i       (cnt_clr[0]),
      .load_i      (cnt_load[0]),
      .load_value_i(cnt_load_value[0][SAT_W-1:0]),
      .inc_i       (cnt_inc[0]),
      .q_o         (cnt_q[0][SAT_W-1:0]),
      .mismatch_o  (cnt_mismatch[0])
  );

  kk_tmr_counter #(
      .WIDTH      (WRAP_W),
      .MAX_VALUE  (CNT_MAX[1][WRAP_W-1:0]),
      .SATURATE   (CNT_SATURATE[1]),
      .RESET_VALUE(CNT_RESET[1][WRAP_W-1:0])
  ) u_cnt_wrap (
      .clk_i       (clk),
      .rst_ni      (rst_tmr_n),
      .clr_i       (cnt_clr[1]),
      .load_i      (cnt_load[1]),
      .load_value_i(cnt_load_value[1][WRAP_W-1:0]),
      .inc_i       (cnt_inc[1]),
      .q_o         (cnt_q[1][WRAP_W-1:0]),
      .mismatch_o  (cnt_mismatch[1])
  );

  kk_tmr_counter #(
      .WIDTH      (BCNT_W),
      .MAX_VALUE  (CNT_MAX[2]),
      .SATURATE   (CNT_SATURATE[2]),
      .RESET_VALUE(CNT_RESET[2])
  ) u_cnt_bcnt (
      .clk_i       (clk),
      .rst_ni      (rst_tmr_n),
      .clr_i       (cnt_clr[2]),
      .load_i      (cnt_load[2]),
      .load_value_i(cnt_load_value[2]),
      .inc_i       (cnt_inc[2]),
      .q_o         (cnt_q[2]),
      .mismatch_o  (cnt_mismatch[2])
  );

  assign cnt_q[0][CNT_W-1:SAT_W]  = '0;
  assign cnt_q[1][CNT_W-1:WRAP_W] = '0;

  kk_tmr_fsm #(
      .T          (state_e),
      .RESET_STATE(FSM_RESET),
      .NUM_STATES (FSM_STATES)
  ) u_fsm (
      .clk_i     (clk),
      .rst_ni    (rst_tmr_n),
      .d_i       (fsm_d),
      .q_o       (fsm_q),
      .mismatch_o(fsm_mismatch),
      .illegal_o (fsm_illegal)
  );

  kk_secded_enc u_enc (
      .data_i(enc_data),
      .code_o(enc_code)
  );

  kk_secded_dec u_dec (
      .code_i(dec_code),
      .data_o(dec_data),
      .sbe_o (dec_sbe),
      .ded_o (dec_ded)
  );

  // memory with codewords
  kk_secded_enc u_ram_enc (
      .data_i(ram_wdata_word),
      .code_o(ram_wdata)
  );

  kk_sram_1p #(
      .WIDTH(KK_CODE_W),
      .DEPTH(RAM_DEPTH)
  ) u_sram (
      .clk_i     (clk),
      .rst_ni    (rst_tmr_n),
      .req_i     (ram_req),
      .we_i      (ram_we),
      .addr_i    (ram_addr),
      .wdata_i   (ram_wdata),
      .rdata_o   (ram_rdata),
      .mismatch_o(ram_unused)
  );

  kk_secded_dec u_ram_dec (
      .code_i(ram_rdata),
      .data_o(ram_data),
      .sbe_o (ram_sbe),
      .ded_o (ram_ded)
  );

  // checking
  function automatic void report_failure(input string what);
    failed++;
    if (failed <= MAX_REPORTS) begin
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic bit chance(input int unsigned parts);
    return ($urandom % 10000) < parts;
  endfunction

  // reference parity-check matrix, built from the column rule
  logic [7:0] ref_column[KK_WORD_W];

  function automatic void build_reference_matrix();
    int unsigned n;
    n = 0;
    for (int unsigned value = 0; value < 256; value++) begin
      if ($countones(value[7:0]) == 3) begin
        ref_column[n] = value[7:0];
        n++;
      end
    end
    for (int unsigned r = 0; r < 8; r++) begin
      ref_column[56+r] = 8'((16'h1F1F << r) >> 8);
    end
    `TB_PRIM_CHECK(n == 56, "reference matrix: 56 columns of weight three")
  endfunction

  function automatic logic [7:0] ref_check_bits(input kk_word_t data);
    logic [7:0] check_bits;
    check_bits = '0;
    for (int unsigned i = 0; i < KK_WORD_W; i++) begin
      if (data[i]) begin
        check_bits ^= ref_column[i];
      end
    end
    return check_bits;
  endfunction

  function automatic kk_code_t ref_encode(input kk_word_t data);
    return {ref_check_bits(data), data};
  endfunction

  function automatic kk_word_t random_word();
    return {$urandom, $urandom};
  endfunction

  // sec-ded: encoder against the reference, every single error, double errors
  task automatic test_secded();
    kk_word_t words[$];
    kk_code_t code;
    int unsigned singles;
    int unsigned doubles;

    build_reference_matrix();
    for (int unsigned i = 0; i < KK_WORD_W; i++) begin
      `TB_PRIM_CHECK(($countones(ref_column[i]) % 2) == 1 && $countones(ref_column[i]) > 1,
                     "reference matrix: odd weight above one")
      for (int unsigned j = 0; j < i; j++) begin
        `TB_PRIM_CHECK(ref_column[i] != ref_column[j], "reference matrix: distinct columns")
      end
    end

    words.push_back('0);
    words.push_back('1);
    words.push_back(64'hAAAA_AAAA_AAAA_AAAA);
    for (int unsigned i = 0; i < KK_WORD_W; i++) begin
      words.push_back(kk_word_t'(1) << i);
    end
    for (int unsigned i = 0; i < 200; i++) begin
      words.push_back(random_word());
    end

    singles = 0;
    foreach (words[w]) begin
      enc_data = words[w];
      #1;
      `TB_PRIM_CHECK(enc_code == ref_encode(words[w]), $sformatf("encode %h", words[w]))
      dec_code = enc_code;
      #1;
      `TB_PRIM_CHECK(dec_data == words[w] && !dec_sbe && !dec_ded, $sformatf(
                     "clean decode %h", words[w]))
      for (int unsigned bit_index = 0; bit_index < KK_CODE_W; bit_index++) begin
        dec_code = ref_encode(words[w]) ^ (kk_code_t'(1) << bit_index);
        #1;
        `TB_PRIM_CHECK(dec_data == words[w] && dec_sbe && !dec_ded, $sformatf(
                       "single error at %0d in %h", bit_index, words[w]))
        singles++;
      end
    end
    enc_data = '0;
    #1;
    `TB_PRIM_CHECK(enc_code == '0, "all-zero word has all-zero check bits")

    doubles = 0;
    for (int unsigned w = 0; w < 4; w++) begin
      code = ref_encode(w == 0 ? '0 : random_word());
      for (int unsigned a = 0; a < KK_CODE_W; a++) begin
        for (int unsigned b = a + 1; b < KK_CODE_W; b++) begin
          dec_code = code ^ (kk_code_t'(1) << a) ^ (kk_code_t'(1) << b);
          #1;
          `TB_PRIM_CHECK(dec_ded && !dec_sbe, $sformatf("double error %0d,%0d in %h", a, b, code))
          doubles++;
        end
      end
    end
    $display("sec-ded: %0d words, %0d single errors, %0d double errors", words.size(), singles,
             doubles);
  endtask

  // generic cell access
  function automatic logic [63:0] cell_copy(input int unsigned cell_id, input int unsigned k);
    case (cell_id)
      CELL_REG:  return `TB_PRIM_COPY(u_reg, k);
      CELL_BIT:  return `TB_PRIM_COPY(u_bit, k);
      CELL_SAT:  return `TB_PRIM_COPY(u_cnt_sat.u_reg, k);
      CELL_WRAP: return `TB_PRIM_COPY(u_cnt_wrap.u_reg, k);
      CELL_BCNT: return `TB_PRIM_COPY(u_cnt_bcnt.u_reg, k);
      default:   return `TB_PRIM_COPY(u_fsm.u_reg, k);
    endcase
  endfunction

  function automatic logic [63:0] cell_vote(input int unsigned cell_id);
    case (cell_id)
      CELL_REG:  return 64'(reg_q);
      CELL_BIT:  return 64'(bit_q);
      CELL_SAT:  return 64'(cnt_q[0]);
      CELL_WRAP: return 64'(cnt_q[1]);
      CELL_BCNT: return 64'(cnt_q[2]);
      default:   return 64'(fsm_q);
    endcase
  endfunction

  function automatic logic cell_mismatch(input int unsigned cell_id);
    case (cell_id)
      CELL_REG:  return reg_mismatch;
      CELL_BIT:  return bit_mismatch;
      CELL_SAT:  return cnt_mismatch[0];
      CELL_WRAP: return cnt_mismatch[1];
      CELL_BCNT: return cnt_mismatch[2];
      default:   return fsm_mismatch;
    endcase
  endfunction

  function automatic int unsigned cell_width(input int unsigned cell_id);
    case (cell_id)
      CELL_REG:  return $bits(word_t);
      CELL_BIT:  return 1;
      CELL_SAT:  return SAT_W;
      CELL_WRAP: return WRAP_W;
      CELL_BCNT: return BCNT_W;
      default:   return $bits(state_e);
    endcase
  endfunction

  task automatic force_copy(input int unsigned cell_id, input int unsigned k,
                            input logic [63:0] value);
    case (cell_id)
      CELL_REG: begin
        reg_force = word_t'(value[$bits(word_t)-1:0]);
        `TB_PRIM_FORCE(u_reg, k, reg_force)
      end
      CELL_BIT: begin
        bit_force = value[0];
        `TB_PRIM_FORCE(u_bit, k, bit_force)
      end
      CELL_SAT: begin
        sat_force = value[SAT_W-1:0];
        `TB_PRIM_FORCE(u_cnt_sat.u_reg, k, sat_force)
      end
      CELL_WRAP: begin
        wrap_force = value[WRAP_W-1:0];
        `TB_PRIM_FORCE(u_cnt_wrap.u_reg, k, wrap_force)
      end
      CELL_BCNT: begin
        bcnt_force = value[BCNT_W-1:0];
        `TB_PRIM_FORCE(u_cnt_bcnt.u_reg, k, bcnt_force)
      end
      default: begin
        fsm_force = value[2:0];
        `TB_PRIM_FORCE(u_fsm.u_reg, k, fsm_force)
      end
    endcase
  endtask

  task automatic release_copy(input int unsigned cell_id, input int unsigned k);
    case (cell_id)
      CELL_REG:  `TB_PRIM_RELEASE(u_reg, k)
      CELL_BIT:  `TB_PRIM_RELEASE(u_bit, k)
      CELL_SAT:  `TB_PRIM_RELEASE(u_cnt_sat.u_reg, k)
      CELL_WRAP: `TB_PRIM_RELEASE(u_cnt_wrap.u_reg, k)
      CELL_BCNT: `TB_PRIM_RELEASE(u_cnt_bcnt.u_reg, k)
      default:   `TB_PRIM_RELEASE(u_fsm.u_reg, k)
    endcase
  endtask

  // reference models
  function automatic count_t count_next(input int unsigned n, input count_t current);
    if (cnt_clr[n]) begin
      return '0;
    end else if (cnt_load[n]) begin
      return cnt_load_value[n];
    end else if (cnt_inc[n]) begin
      if (current < CNT_MAX[n]) begin
        return current + 1'b1;
      end
      return CNT_SATURATE[n] ? CNT_MAX[n] : '0;
    end
    return current;
  endfunction

  function automatic count_t random_load_value(input int unsigned n);
    count_t limit;
    limit = count_t'((1 << CNT_WIDTH[n]) - 1);
    case ($urandom % 4)
      0: return CNT_MAX[n];
      1: return CNT_MAX[n] - count_t'($urandom % 3);
      2: return count_t'($urandom) & limit;
      default: return (CNT_MAX[n] + count_t'($urandom % 4)) & limit;
    endcase
  endfunction

  // upset bookkeeping
  typedef struct {
    int unsigned phase;
    int unsigned copy;
    logic [63:0] value;
  } upset_t;

  upset_t upset[NUM_CELLS];

  word_t reg_exp;
  logic bit_exp;
  count_t cnt_exp[NUM_COUNTERS];
  state_e fsm_exp;
  state_e fsm_prev_exp;

  kk_word_t ref_data[RAM_DEPTH];
  kk_code_t ref_flip[RAM_DEPTH];
  bit ref_written[RAM_DEPTH];
  kk_code_t ram_exp;
  kk_word_t ram_exp_data;
  int unsigned ram_exp_flips;
  bit ram_exp_valid;

  int unsigned reset_left;
  bit prev_ref_rst_n;
  int unsigned sync_phase;
  int unsigned sync_index;
  bit sync_meta;
  int unsigned fsm_double_phase;

  int unsigned cover_upsets[NUM_CELLS][COPIES];
  int unsigned cover_simultaneous;
  int unsigned cover_resets;
  int unsigned cover_first_cycle;
  int unsigned cover_sync_pulses[COPIES];
  int unsigned cover_fsm_double;
  int unsigned cover_fsm_illegal_d;
  int unsigned cover_saturate;
  int unsigned cover_wrap[NUM_COUNTERS];
  int unsigned cover_priority;
  int unsigned cover_above_max;
  int unsigned cover_ram_single;
  int unsigned cover_ram_double;
  int unsigned cover_ram_hold;

  function automatic void check_outputs();
    `TB_PRIM_CHECK(rst_vote_n == ref_rst_n, "voted reset follows the reference synchronizer")
    if (sync_phase == 0) begin
      `TB_PRIM_CHECK(rst_tmr_n == {COPIES{ref_rst_n}},
                     "reset nets follow the reference synchronizer")
    end
    `TB_PRIM_CHECK(reg_q == reg_exp, $sformatf("register %h, expected %h", reg_q, reg_exp))
    `TB_PRIM_CHECK(bit_q == bit_exp, "bit register")
    for (int unsigned n = 0; n < NUM_COUNTERS; n++) begin
      `TB_PRIM_CHECK(cnt_q[n] == cnt_exp[n], $sformatf(
                     "counter %0d is %0d, expected %0d", n, cnt_q[n], cnt_exp[n]))
    end
    `TB_PRIM_CHECK(fsm_q == fsm_exp, $sformatf("state %0d, expected %0d", fsm_q, fsm_exp))
    `TB_PRIM_CHECK(fsm_illegal == (32'(fsm_exp) >= FSM_STATES), "illegal flag")
    if (ram_exp_valid) begin
      `TB_PRIM_CHECK(ram_rdata == ram_exp, $sformatf("memory read %h, expected %h", ram_rdata,
                                                     ram_exp))
      if (ram_exp_flips < 2) begin
        `TB_PRIM_CHECK(ram_data == ram_exp_data && ram_sbe == (ram_exp_flips == 1) && !ram_ded,
                       "memory word corrected")
      end else begin
        `TB_PRIM_CHECK(ram_ded && !ram_sbe, "memory double error detected")
      end
    end
  endfunction

  // mismatch is quiet when no upset is in flight
  task automatic check_upsets();
    for (int unsigned cell_id = 0; cell_id < NUM_CELLS; cell_id++) begin
      case (upset[cell_id].phase)
        1: begin
          `TB_PRIM_CHECK(cell_copy(cell_id, upset[cell_id].copy) == upset[cell_id].value,
                         "forced copy holds")
          `TB_PRIM_CHECK(cell_mismatch(cell_id) == (upset[cell_id].value != cell_vote(cell_id)),
                         $sformatf("cell %0d reports the forced copy", cell_id))
          release_copy(cell_id, upset[cell_id].copy);
          upset[cell_id].phase = 2;
        end
        2: begin
          `TB_PRIM_CHECK(cell_copy(cell_id, upset[cell_id].copy) == cell_vote(cell_id), $sformatf(
                         "cell %0d copy %0d repaired", cell_id, upset[cell_id].copy))
          `TB_PRIM_CHECK(!cell_mismatch(cell_id), $sformatf("cell %0d agrees after repair", cell_id
                         ))
          upset[cell_id].phase = 3;
        end
        3: begin
          // one quiet edge, so that the repair assertion sees the repaired copy
          upset[cell_id].phase = 0;
        end
        default: begin
          if (sync_phase == 0 && !(cell_id == CELL_FSM && fsm_double_phase != 0)) begin
            `TB_PRIM_CHECK(!cell_mismatch(cell_id), $sformatf("cell %0d agrees", cell_id))
            for (int unsigned k = 0; k < COPIES; k++) begin
              `TB_PRIM_CHECK(cell_copy(cell_id, k) == cell_vote(cell_id), "copies agree")
            end
          end
        end
      endcase
    end
  endtask

  function automatic bit upsets_in_flight();
    for (int unsigned cell_id = 0; cell_id < NUM_CELLS; cell_id++) begin
      if (upset[cell_id].phase != 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // one synchronizer flop forced low for a cycle
  task automatic step_sync_pulse();
    case (sync_phase)
      0: begin
        if (!upsets_in_flight() && fsm_double_phase == 0 && ref_rst_n && chance(P_SYNC_PULSE)) begin
          sync_index = $urandom % COPIES;
          sync_meta  = 1'($urandom);
          cover_sync_pulses[sync_index]++;
          case ({
            sync_meta, 2'(sync_index)
          })
            3'b000:  force u_reset.u_sync0.sync_q = 1'b0;
            3'b001:  force u_reset.u_sync1.sync_q = 1'b0;
            3'b010:  force u_reset.u_sync2.sync_q = 1'b0;
            3'b100:  force u_reset.u_sync0.meta_q = 1'b0;
            3'b101:  force u_reset.u_sync1.meta_q = 1'b0;
            default: force u_reset.u_sync2.meta_q = 1'b0;
          endcase
          sync_phase = 1;
        end
      end
      1: begin
        case ({
          sync_meta, 2'(sync_index)
        })
          3'b000:  release u_reset.u_sync0.sync_q;
          3'b001:  release u_reset.u_sync1.sync_q;
          3'b010:  release u_reset.u_sync2.sync_q;
          3'b100:  release u_reset.u_sync0.meta_q;
          3'b101:  release u_reset.u_sync1.meta_q;
          default: release u_reset.u_sync2.meta_q;
        endcase
        if (!sync_meta) begin
          `TB_PRIM_CHECK(rst_tmr_n[sync_index] == 1'b0, "forced synchronizer drives its net low")
        end
        sync_phase = 2;
      end
      default: begin
        // the net is back high, then every copy it reset reloads within two edges
        if (sync_phase == (sync_meta ? 6 : 5)) begin
          `TB_PRIM_CHECK(rst_tmr_n == {COPIES{ref_rst_n}}, "reset nets agree after the pulse")
          sync_phase = 0;
        end else begin
          sync_phase++;
        end
      end
    endcase
  endtask

  task automatic step_reset();
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n = 1'b1;
      end
    end else if (chance(P_RESET)) begin
      rst_n = 1'b0;
      reset_left = 1 + $urandom % 4;
      cover_resets++;
    end
  endtask

  task automatic start_upsets();
    logic [63:0] vote_before[NUM_CELLS];
    logic [63:0] mask;
    int unsigned started;
    if (sync_phase != 0) begin
      return;
    end
    started = 0;
    for (int unsigned cell_id = 0; cell_id < NUM_CELLS; cell_id++) begin
      vote_before[cell_id] = cell_vote(cell_id);
      if (upset[cell_id].phase == 0 && !(cell_id == CELL_FSM && fsm_double_phase != 0) && chance(
              P_UPSET
          )) begin
        mask = '0;
        while (mask == '0) begin
          mask = {$urandom, $urandom} & ((64'd1 << cell_width(cell_id)) - 1);
        end
        upset[cell_id].copy  = $urandom % COPIES;
        upset[cell_id].value = cell_vote(cell_id) ^ mask;
        upset[cell_id].phase = 1;
        force_copy(cell_id, upset[cell_id].copy, upset[cell_id].value);
        cover_upsets[cell_id][upset[cell_id].copy]++;
        started++;
      end
    end
    if (started > 1) begin
      cover_simultaneous++;
    end
    #1;
    for (int unsigned cell_id = 0; cell_id < NUM_CELLS; cell_id++) begin
      `TB_PRIM_CHECK(cell_vote(cell_id) == vote_before[cell_id], $sformatf(
                     "cell %0d vote unchanged by upset", cell_id))
    end
  endtask

  // two copies of the state machine upset at once, so the vote itself goes illegal
  task automatic step_fsm_double();
    int unsigned spared;
    if (fsm_double_phase == 1) begin
      `TB_PRIM_CHECK(fsm_q == FSM_RESET && !fsm_illegal && !fsm_mismatch, "illegal state recovered")
      $asserton(0, tb_prim.u_fsm.u_reg);
      fsm_double_phase = 0;
    end else if (sync_phase == 0 && upset[CELL_FSM].phase == 0 && ref_rst_n
        && 32'(fsm_prev_exp) < FSM_STATES && chance(
            P_FSM_DOUBLE
        )) begin
      $assertkill(0, tb_prim.u_fsm.u_reg);
      spared = $urandom % COPIES;
      fsm_force = 3'(FSM_STATES + $urandom % (8 - FSM_STATES));
      for (int unsigned k = 0; k < COPIES; k++) begin
        if (k != spared) begin
          `TB_PRIM_FORCE(u_fsm.u_reg, k, fsm_force)
        end
      end
      #1;
      `TB_PRIM_CHECK(fsm_illegal && fsm_q == state_e'(fsm_force), "two upsets give an illegal vote")
      for (int unsigned k = 0; k < COPIES; k++) begin
        if (k != spared) begin
          `TB_PRIM_RELEASE(u_fsm.u_reg, k)
        end
      end
      fsm_double_phase = 1;
      cover_fsm_double++;
    end
  endtask

  task automatic step_ram_flip();
    int unsigned address;
    int unsigned bit_index;
    if (chance(P_RAM_FLIP) == 0) begin
      return;
    end
    address = $urandom % 16;
    if (!ref_written[address] || $countones(ref_flip[address]) >= 2) begin
      return;
    end
    bit_index = $urandom % KK_CODE_W;
    if (ref_flip[address][bit_index]) begin
      return;
    end
    u_sram.mem[address][bit_index] = ~u_sram.mem[address][bit_index];
    ref_flip[address][bit_index]   = 1'b1;
  endtask

  // next inputs and the values expected after the coming edge
  task automatic drive_and_predict();
    bit edge_in_reset;
    edge_in_reset = !ref_rst_n;

    reg_d = ($urandom % 3 == 0) ? word_t'($urandom) : reg_q;
    reg_exp = edge_in_reset ? REG_RESET : reg_d;

    bit_d = 1'($urandom);
    bit_exp = edge_in_reset ? 1'b0 : bit_d;

    for (int unsigned n = 0; n < NUM_COUNTERS; n++) begin
      cnt_clr[n] = chance(500);
      cnt_load[n] = chance(n == 2 ? 300 : 1000);
      cnt_load_value[n] = random_load_value(n);
      cnt_inc[n] = chance(7000);
      if (!edge_in_reset) begin
        if (cnt_clr[n] && cnt_load[n] && cnt_inc[n]) begin
          cover_priority++;
        end
        if (!cnt_clr[n] && !cnt_load[n] && cnt_inc[n] && cnt_exp[n] >= CNT_MAX[n]) begin
          if (CNT_SATURATE[n]) begin
            cover_saturate++;
          end else begin
            cover_wrap[n]++;
          end
          if (cnt_exp[n] > CNT_MAX[n]) begin
            cover_above_max++;
          end
        end
      end
      cnt_exp[n] = edge_in_reset ? CNT_RESET[n] : count_next(n, cnt_exp[n]);
    end

    if (chance(300)) begin
      fsm_d = state_e'(3'(FSM_STATES + $urandom % (8 - FSM_STATES)));
      cover_fsm_illegal_d++;
    end else begin
      fsm_d = state_e'(3'($urandom % FSM_STATES));
    end
    // an illegal state sampled on the last edge must read as the reset state on the next one
    fsm_prev_exp = fsm_exp;
    if (edge_in_reset || fsm_double_phase != 0 || 32'(fsm_exp) >= FSM_STATES) begin
      fsm_exp = FSM_RESET;
    end else begin
      fsm_exp = fsm_d;
    end

    ram_req = chance(6000);
    ram_we = 1'($urandom);
    ram_addr = RAM_ADDR_W'(($urandom % 2 == 0) ? $urandom % 16 : $urandom % RAM_DEPTH);
    ram_wdata_word = random_word();
    if (ram_req && ram_we) begin
      ref_data[ram_addr] = ram_wdata_word;
      ref_flip[ram_addr] = '0;
      ref_written[ram_addr] = 1'b1;
    end else if (ram_req) begin
      ram_exp_valid = ref_written[ram_addr];
      ram_exp = ref_encode(ref_data[ram_addr]) ^ ref_flip[ram_addr];
      ram_exp_data = ref_data[ram_addr];
      ram_exp_flips = $countones(ref_flip[ram_addr]);
      if (ram_exp_flips == 1) begin
        cover_ram_single++;
      end else if (ram_exp_flips == 2) begin
        cover_ram_double++;
      end
    end else if (ram_exp_valid) begin
      cover_ram_hold++;
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    reg_d = '0;
    bit_d = 1'b0;
    fsm_d = ST_IDLE;
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata_word = '0;
    enc_data = '0;
    dec_code = '0;
    for (int unsigned n = 0; n < NUM_COUNTERS; n++) begin
      cnt_clr[n] = 1'b0;
      cnt_load[n] = 1'b0;
      cnt_load_value[n] = '0;
      cnt_inc[n] = 1'b0;
    end
    for (int unsigned a = 0; a < RAM_DEPTH; a++) begin
      ref_written[a] = 1'b0;
      ref_flip[a] = '0;
      ref_data[a] = '0;
    end
    for (int unsigned cell_id = 0; cell_id < NUM_CELLS; cell_id++) begin
      upset[cell_id].phase = 0;
    end
    ram_exp_valid = 1'b0;
    reset_left = 0;
    prev_ref_rst_n = 1'b1;
    sync_phase = 0;
    fsm_double_phase = 0;

    test_secded();

    // reset values, asynchronously
    #1;
    `TB_PRIM_CHECK(rst_tmr_n == '0 && !rst_vote_n, "reset nets low in reset")
    `TB_PRIM_CHECK(reg_q == REG_RESET && fsm_q == FSM_RESET && cnt_q[0] == CNT_RESET[0],
                   "reset values")

    // release: exactly two edges later
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    `TB_PRIM_CHECK(rst_tmr_n == '0, "reset held one edge after release")
    @(negedge clk);
    `TB_PRIM_CHECK(rst_tmr_n == '1 && rst_vote_n, "reset released on the second edge")

    reg_exp = REG_RESET;
    bit_exp = 1'b0;
    for (int unsigned n = 0; n < NUM_COUNTERS; n++) begin
      cnt_exp[n] = CNT_RESET[n];
    end
    fsm_exp = FSM_RESET;
    fsm_prev_exp = FSM_RESET;
    drive_and_predict();

    for (int unsigned i = 0; i < TRAFFIC_CYCLES; i++) begin
      @(negedge clk);
      check_outputs();
      check_upsets();
      step_sync_pulse();
      step_reset();
      #1;
      if (!rst_n) begin
        `TB_PRIM_CHECK(rst_tmr_n == '0 && !rst_vote_n, "reset asserts asynchronously")
        `TB_PRIM_CHECK(reg_q == REG_RESET && bit_q == 1'b0 && fsm_q == FSM_RESET,
                       "cells reset asynchronously")
      end
      if (!prev_ref_rst_n && ref_rst_n) begin
        cover_first_cycle++;
      end
      prev_ref_rst_n = ref_rst_n;
      start_upsets();
      step_fsm_double();
      step_ram_flip();
      drive_and_predict();
    end

    // let the last upsets finish
    for (int unsigned i = 0; i < 8; i++) begin
      @(negedge clk);
      check_outputs();
      check_upsets();
      if (sync_phase != 0) begin
        step_sync_pulse();
      end
      if (fsm_double_phase != 0) begin
        step_fsm_double();
      end
      drive_and_predict();
    end

    // coverage of the stated cases
    for (int unsigned cell_id = 0; cell_id < NUM_CELLS; cell_id++) begin
      for (int unsigned k = 0; k < COPIES; k++) begin
        `TB_PRIM_CHECK(cover_upsets[cell_id][k] > 0, $sformatf(
                       "cover: upset in cell %0d copy %0d", cell_id, k))
      end
    end
    for (int unsigned k = 0; k < COPIES; k++) begin
      `TB_PRIM_CHECK(cover_sync_pulses[k] > 0, $sformatf("cover: pulse on synchronizer %0d", k))
    end
    `TB_PRIM_CHECK(cover_simultaneous > 0, "cover: upsets in two voter groups at once")
    `TB_PRIM_CHECK(cover_resets > 0, "cover: reset in mid-traffic")
    `TB_PRIM_CHECK(cover_first_cycle > 0, "cover: traffic in the first cycle after reset")
    `TB_PRIM_CHECK(cover_fsm_double > 0, "cover: two copies of the state upset")
    `TB_PRIM_CHECK(cover_fsm_illegal_d > 0, "cover: illegal next state")
    `TB_PRIM_CHECK(cover_saturate > 0, "cover: saturation")
    `TB_PRIM_CHECK(cover_wrap[1] > 0 && cover_wrap[2] > 0, "cover: wrap")
    `TB_PRIM_CHECK(cover_priority > 0, "cover: clear, load and increment together")
    `TB_PRIM_CHECK(cover_above_max > 0, "cover: increment above the maximum")
    `TB_PRIM_CHECK(cover_ram_single > 0 && cover_ram_double > 0, "cover: memory bit errors")
    `TB_PRIM_CHECK(cover_ram_hold > 0, "cover: read data held")

    $display("upsets %0d, resets %0d, synchronizer pulses %0d, illegal states %0d", sum_upsets(),
             cover_resets, cover_sync_pulses.sum(), cover_fsm_double);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_prim: %0d checks failed", failed);
    end
    $finish;
  end

  function automatic int unsigned sum_upsets();
    int unsigned total;
    total = 0;
    for (int unsigned cell_id = 0; cell_id < NUM_CELLS; cell_id++) begin
      for (int unsigned k = 0; k < COPIES; k++) begin
        total += cover_upsets[cell_id][k];
      end
    end
    return total;
  endfunction

endmodule

module kk_regfile
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG   = KK_CFG_DEFAULT,
    parameter type     REQ_T = kk_pkg::kk_reg_req_t,
    parameter type     RSP_T = kk_pkg::kk_reg_rsp_t
) (
    input  logic                                 clk_i,
    input  kk_rst_t                              rst_ni,
    input  logic                                 frame_en_i,
    input  REQ_T                                 reg_req_i,
    output RSP_T                                 reg_rsp_o,
    output kk_reg2hw_t                           reg2hw_o,
    output kk_ch_reg2hw_t     [CFG.channels-1:0] ch_reg2hw_o,
    output kk_chk_reg2hw_t                       chk_reg2hw_o,
    output kk_clkmon_reg2hw_t                    clkmon_reg2hw_o,
    output kk_bcast_reg2hw_t                     bcast_reg2hw_o,
    input  kk_hw2reg_t                           hw2reg_i,
    input  kk_ch_hw2reg_t     [CFG.channels-1:0] ch_hw2reg_i,
    input  kk_chk_hw2reg_t                       chk_hw2reg_i,
    input  kk_clkmon_hw2reg_t                    clkmon_hw2reg_i,
    input  kk_bcast_hw2reg_t                     bcast_hw2reg_i,
    output logic                                 mismatch_o
);

  localparam int unsigned Channels = CFG.channels;
  localparam int unsigned DataWidth = KK_REG_DATA_W;
  localparam int unsigned CellsGlobal = 10;
  localparam int unsigned NumCells = CellsGlobal + KK_NUM_COUNTERS + KK_NUM_UNITS;
  localparam logic [3:0] RegionLog2 = 4'(unsigned'($clog2(CFG.region_bytes)));
  localparam logic [DataWidth-1:0] BuildValue = {4'h0, RegionLog2, 2'b00, 6'(Channels)};

  typedef logic [DataWidth-1:0] data_t;

  typedef struct packed {
    logic [1:0] up_mode;
    data_t      status_interval;
    logic       prbs_check;
    logic       up_code;
    kk_keep_t   suppress_keep;
  } config_t;

  typedef struct packed {data_t status_interval;} active_t;

  typedef struct packed {
    logic core_reset;
    logic prio_reset;
    logic alarm_clear;
  } pulse_t;

  typedef struct packed {
    logic                    enable;
    logic                    source;
    logic                    inject_every;
    logic                    prbs_check;
    logic [KK_UP_WORD_W-1:0] pattern;
    logic [KK_UP_WORDS-1:0]  mask;
  } check_config_t;

  typedef struct packed {
    logic                       edge_enable;
    logic                       offset_enable;
    logic [KK_CLKMON_EXP_W-1:0] window_exp;
    kk_edge_cycle_t             edge_ref;
    logic [2:0]                 edge_limit;
    kk_dl_offset_t              offset_ref;
    logic [5:0]                 offset_limit;
  } clkmon_config_t;

  localparam config_t ConfigReset = '{
      up_mode: 2'(KK_MODE_RECORDS),
      status_interval: KK_STATUS_INTERVAL_RESET,
      prbs_check: 1'b0,
      up_code: 1'(KK_CODE_STANDARD),
      suppress_keep: '0
  };

  localparam active_t ActiveReset = '{status_interval: KK_STATUS_INTERVAL_RESET};

  localparam clkmon_config_t ClkmonConfigReset = '{
      edge_enable: 1'b0,
      offset_enable: 1'b0,
      window_exp: '0,
      edge_ref: '0,
      edge_limit: 3'(KK_CLKMON_EDGE_LIMIT_RESET),
      offset_ref: '0,
      offset_limit: 6'(KK_CLKMON_OFFSET_LIMIT_RESET)
  };

  logic           [       NumCells-1:0]                cell_mismatch;

  logic                                                write;
  logic           [  KK_REG_ADDR_W-1:0]                addr;
  data_t                                               wdata;
  logic                                                global_page;
  logic           [                7:0]                global_offset;

  config_t                                             config_d;
  config_t                                             config_q;
  active_t                                             active_d;
  active_t                                             active_q;
  pulse_t                                              pulse_d;
  pulse_t                                              pulse_q;
  check_config_t                                       check_shadow_d;
  check_config_t                                       check_shadow_q;
  check_config_t                                       check_active_d;
  check_config_t                                       check_active_q;
  clkmon_config_t                                      clkmon_shadow_d;
  clkmon_config_t                                      clkmon_shadow_q;
  clkmon_config_t                                      clkmon_active_d;
  clkmon_config_t                                      clkmon_active_q;
  RSP_T                                                rsp_d;

  logic           [KK_NUM_COUNTERS-1:0][DataWidth-1:0] counter_value;
  logic           [   KK_NUM_UNITS-1:0][DataWidth-1:0] seu_value;

  logic                                                hit;
  data_t          [               15:0]                counter_table;
  data_t          [               15:0]                seu_table;
  data_t          [               15:0]                bin_table;
  data_t          [                7:0]                clkmon_counter_table;
  data_t                                               read_value;
  kk_code_state_t                                      code_state;
  logic                                                pending_fec8;
  kk_frame_num_t                                       switch_frame;
  logic                                                bcast_hit;
  data_t                                               bcast_read;
  kk_reg_status_e                                      bcast_status;
  logic                                                channel_hit;
  data_t                                               channel_read;

  // request decode
  assign write = reg_req_i.valid && reg_req_i.write;
  assign addr = reg_req_i.addr;
  assign wdata = reg_req_i.wdata;
  assign global_page = addr[KK_REG_ADDR_W-1:8] == '0;
  assign global_offset = addr[7:0];

  function automatic logic write_to(logic write_en, logic [KK_REG_ADDR_W-1:0] address,
                                    logic [KK_REG_ADDR_W-1:0] target);
    return write_en && address == target;
  endfunction

  // global configuration
  always_comb begin
    config_d = config_q;
    if (write_to(write, addr, KK_ADDR_UP_MODE)) begin
      config_d.up_mode = wdata[1:0];
    end
    if (write_to(write, addr, KK_ADDR_STATUS_INTERVAL)) begin
      config_d.status_interval = wdata < KK_STATUS_INTERVAL_MIN ? KK_STATUS_INTERVAL_MIN : wdata;
    end
    if (write_to(write, addr, KK_ADDR_DL_CONTROL)) begin
      config_d.prbs_check = wdata[0];
    end
    if (write_to(write, addr, KK_ADDR_UP_CODE)) begin
      config_d.up_code = wdata[0];
    end
    if (write_to(write, addr, KK_ADDR_SUPPRESS_KEEP)) begin
      config_d.suppress_keep = wdata[KK_KEEP_W-1:0];
    end
  end

  kk_tmr_reg #(
      .T          (config_t),
      .RESET_VALUE(ConfigReset)
  ) u_config (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (config_d),
      .q_o       (config_q),
      .mismatch_o(cell_mismatch[0])
  );

  // shadows load at every frame enable, which is the first one after any write, and a write
  // in the enable cycle itself lands one enable later
  always_comb begin
    active_d = active_q;
    if (frame_en_i) begin
      active_d.status_interval = config_q.status_interval;
    end
  end

  kk_tmr_reg #(
      .T          (active_t),
      .RESET_VALUE(ActiveReset)
  ) u_active (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (active_d),
      .q_o       (active_q),
      .mismatch_o(cell_mismatch[1])
  );

  // control pulses
  always_comb begin
    pulse_d = '0;
    if (write_to(write, addr, KK_ADDR_CONTROL)) begin
      pulse_d.core_reset  = wdata[KK_CTRL_CORE_RESET];
      pulse_d.prio_reset  = wdata[KK_CTRL_PRIO_RESET];
      pulse_d.alarm_clear = wdata[KK_CTRL_ALARM_CLEAR];
    end
  end

  kk_tmr_reg #(
      .T(pulse_t)
  ) u_pulse (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (pulse_d),
      .q_o       (pulse_q),
      .mismatch_o(cell_mismatch[2])
  );

  always_comb begin
    reg2hw_o = '0;
    reg2hw_o.core_reset = pulse_q.core_reset;
    reg2hw_o.prio_reset = pulse_q.prio_reset;
    reg2hw_o.alarm_clear = pulse_q.alarm_clear;
    reg2hw_o.up_mode = kk_up_mode_e'(config_q.up_mode);
    reg2hw_o.status_interval = active_q.status_interval;
    reg2hw_o.prbs_check = config_q.prbs_check;
    reg2hw_o.up_code = kk_up_code_e'(config_q.up_code);
    reg2hw_o.suppress_keep = config_q.suppress_keep;
  end

  // uplink check configuration
  always_comb begin
    check_shadow_d = check_shadow_q;
    if (write_to(write, addr, KK_ADDR_CHECK_CONTROL)) begin
      check_shadow_d.enable = wdata[KK_CHK_CTRL_ENABLE];
      check_shadow_d.source = wdata[KK_CHK_CTRL_SOURCE];
      check_shadow_d.inject_every = wdata[KK_CHK_CTRL_INJECT_EVERY];
      check_shadow_d.prbs_check = wdata[KK_CHK_CTRL_PRBS_CHECK];
    end
    if (write_to(write, addr, KK_ADDR_CHECK_PATTERN_HI)) begin
      check_shadow_d.pattern[KK_UP_WORD_W-1:DataWidth] = wdata;
    end
    if (write_to(write, addr, KK_ADDR_CHECK_PATTERN_LO)) begin
      check_shadow_d.pattern[DataWidth-1:0] = wdata;
    end
    if (write_to(write, addr, KK_ADDR_CHECK_MASK)) begin
      check_shadow_d.mask = wdata[KK_UP_WORDS-1:0];
    end
  end

  kk_tmr_reg #(
      .T(check_config_t)
  ) u_check_shadow (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (check_shadow_d),
      .q_o       (check_shadow_q),
      .mismatch_o(cell_mismatch[4])
  );

  assign check_active_d = frame_en_i ? check_shadow_q : check_active_q;

  kk_tmr_reg #(
      .T(check_config_t)
  ) u_check_active (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (check_active_d),
      .q_o       (check_active_q),
      .mismatch_o(cell_mismatch[5])
  );

  // the check unit counts in its own cells, so its pulses leave in the cycle of the access
  always_comb begin
    chk_reg2hw_o = '0;
    chk_reg2hw_o.enable = check_active_q.enable;
    chk_reg2hw_o.source = check_active_q.source;
    chk_reg2hw_o.inject_every = check_active_q.inject_every;
    chk_reg2hw_o.prbs_check = check_active_q.prbs_check;
    chk_reg2hw_o.pattern = check_active_q.pattern;
    chk_reg2hw_o.mask = check_active_q.mask;
    chk_reg2hw_o.inject_once = write_to(write, addr, KK_ADDR_CHECK_CONTROL) &&
        wdata[KK_CHK_CTRL_INJECT_ONCE];
    for (int j = 0; j < KK_CHK_COUNTERS; j++) begin
      chk_reg2hw_o.counter_clear[j] = write_to(write, addr, KK_ADDR_CHECK_COUNTER_BASE + 16'(j));
    end
  end

  // clock-phase monitor configuration, each field clamped to its largest value
  always_comb begin
    clkmon_shadow_d = clkmon_shadow_q;
    if (write_to(write, addr, KK_ADDR_CLKMON_CONTROL)) begin
      clkmon_shadow_d.edge_enable = wdata[KK_CLKMON_CTRL_EDGE_ENABLE];
      clkmon_shadow_d.offset_enable = wdata[KK_CLKMON_CTRL_OFFSET_ENABLE];
      clkmon_shadow_d.window_exp = wdata[KK_CLKMON_CTRL_EXP_LSB+:KK_CLKMON_EXP_W];
    end
    if (write_to(write, addr, KK_ADDR_CLKMON_EDGE_REF)) begin
      clkmon_shadow_d.edge_ref = wdata[3:0] > 4'(KK_CLKMON_EDGE_REF_MAX) ?
          4'(KK_CLKMON_EDGE_REF_MAX) : wdata[3:0];
    end
    if (write_to(write, addr, KK_ADDR_CLKMON_EDGE_LIMIT)) begin
      clkmon_shadow_d.edge_limit = wdata[2:0] > 3'(KK_CLKMON_EDGE_LIMIT_MAX) ?
          3'(KK_CLKMON_EDGE_LIMIT_MAX) : wdata[2:0];
    end
    if (write_to(write, addr, KK_ADDR_CLKMON_OFFSET_REF)) begin
      clkmon_shadow_d.offset_ref = wdata[6:0] > 7'(KK_CLKMON_OFFSET_REF_MAX) ?
          7'(KK_CLKMON_OFFSET_REF_MAX) : wdata[6:0];
    end
    if (write_to(write, addr, KK_ADDR_CLKMON_OFFSET_LIMIT)) begin
      clkmon_shadow_d.offset_limit = wdata[5:0] > 6'(KK_CLKMON_OFFSET_LIMIT_MAX) ?
          6'(KK_CLKMON_OFFSET_LIMIT_MAX) : wdata[5:0];
    end
  end

  kk_tmr_reg #(
      .T          (clkmon_config_t),
      .RESET_VALUE(ClkmonConfigReset)
  ) u_clkmon_shadow (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (clkmon_shadow_d),
      .q_o       (clkmon_shadow_q),
      .mismatch_o(cell_mismatch[6])
  );

  assign clkmon_active_d = frame_en_i ? clkmon_shadow_q : clkmon_active_q;

  kk_tmr_reg #(
      .T          (clkmon_config_t),
      .RESET_VALUE(ClkmonConfigReset)
  ) u_clkmon_active (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (clkmon_active_d),
      .q_o       (clkmon_active_q),
      .mismatch_o(cell_mismatch[7])
  );

  // the monitor keeps its own counters and ranges, so its pulses leave in the cycle of the access
  always_comb begin
    clkmon_reg2hw_o = '0;
    clkmon_reg2hw_o.edge_enable = clkmon_active_q.edge_enable;
    clkmon_reg2hw_o.offset_enable = clkmon_active_q.offset_enable;
    clkmon_reg2hw_o.window_exp = clkmon_active_q.window_exp;
    clkmon_reg2hw_o.edge_ref = clkmon_active_q.edge_ref;
    clkmon_reg2hw_o.edge_limit = clkmon_active_q.edge_limit;
    clkmon_reg2hw_o.offset_ref = clkmon_active_q.offset_ref;
    clkmon_reg2hw_o.offset_limit = clkmon_active_q.offset_limit;
    clkmon_reg2hw_o.release_held = write_to(write, addr, KK_ADDR_CLKMON_COMMAND) &&
        wdata[KK_CLKMON_CMD_RELEASE];
    clkmon_reg2hw_o.alarm_clear = write_to(write, addr, KK_ADDR_CLKMON_COMMAND) &&
        wdata[KK_CLKMON_CMD_ALARM_CLEAR];
    clkmon_reg2hw_o.edge_range_clear = write_to(write, addr, KK_ADDR_CLKMON_EDGE_RANGE);
    clkmon_reg2hw_o.offset_range_clear = write_to(write, addr, KK_ADDR_CLKMON_OFFSET_RANGE);
    for (int k = 0; k < KK_CLKMON_COUNTERS; k++) begin
      clkmon_reg2hw_o.counter_clear[k] =
          write_to(write, addr, KK_ADDR_CLKMON_COUNTER_BASE + 16'(k));
    end
  end

  // configuration broadcast registers
  kk_regfile_bcast #(
      .CFG(CFG)
  ) u_bcast (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .write_i   (write && global_page),
      .addr_i    (addr),
      .wdata_i   (wdata),
      .hw2reg_i  (bcast_hw2reg_i),
      .reg2hw_o  (bcast_reg2hw_o),
      .hit_o     (bcast_hit),
      .read_o    (bcast_read),
      .status_o  (bcast_status),
      .mismatch_o(cell_mismatch[8])
  );

  // global counters
  for (genvar i = 0; i < KK_NUM_COUNTERS; i++) begin : g_counter
    kk_tmr_counter #(
        .WIDTH    (DataWidth),
        .MAX_VALUE('1),
        .SATURATE (1'b1)
    ) u_counter (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clr_i       (write_to(write, addr, KK_ADDR_COUNTER_BASE + 16'(i))),
        .load_i      (1'b0),
        .load_value_i('0),
        .inc_i       (hw2reg_i.counter_event[i]),
        .q_o         (counter_value[i]),
        .mismatch_o  (cell_mismatch[CellsGlobal+i])
    );
  end

  for (genvar u = 0; u < KK_NUM_UNITS; u++) begin : g_seu
    kk_tmr_counter #(
        .WIDTH    (DataWidth),
        .MAX_VALUE('1),
        .SATURATE (1'b1)
    ) u_counter (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clr_i       (write_to(write, addr, KK_ADDR_SEU_BASE + 16'(u))),
        .load_i      (1'b0),
        .load_value_i('0),
        .inc_i       (hw2reg_i.seu_event[u]),
        .q_o         (seu_value[u]),
        .mismatch_o  (cell_mismatch[CellsGlobal+KK_NUM_COUNTERS+u])
    );
  end

  // channel registers
  kk_regfile_channels #(
      .CFG(CFG)
  ) u_channels (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .write_i   (write),
      .addr_i    (addr),
      .wdata_i   (wdata),
      .hw2reg_i  (ch_hw2reg_i),
      .reg2hw_o  (ch_reg2hw_o),
      .hit_o     (channel_hit),
      .read_o    (channel_read),
      .mismatch_o(cell_mismatch[9])
  );

  // read data
  // the views are padded to a power of two so that no index runs past an array
  always_comb begin
    counter_table = '0;
    seu_table = '0;
    counter_table[KK_NUM_COUNTERS-1:0] = counter_value;
    seu_table[KK_NUM_UNITS-1:0] = seu_value;
  end

  always_comb begin
    bin_table = '0;
    clkmon_counter_table = '0;
    bin_table[KK_CLKMON_BINS-1:0] = clkmon_hw2reg_i.held_bins;
    clkmon_counter_table[KK_CLKMON_COUNTERS-1:0] = clkmon_hw2reg_i.counter;
  end

  // code schedule view
  assign code_state   = hw2reg_i.code_state;
  assign pending_fec8 = code_state.pending && code_state.pending_code == KK_CODE_FEC8;
  assign switch_frame = code_state.pending ? code_state.switch_frame : '0;

  always_comb begin
    hit = 1'b0;
    read_value = '0;
    if (global_page) begin
      hit = 1'b1;
      case (global_offset)
        KK_ADDR_ID[7:0]: read_value = KK_ID_VALUE;
        KK_ADDR_VERSION[7:0]: read_value = KK_VERSION_VALUE;
        KK_ADDR_BUILD[7:0]: read_value = BuildValue;
        KK_ADDR_CONTROL[7:0]: read_value = '0;
        KK_ADDR_UP_MODE[7:0]: read_value = data_t'(config_q.up_mode);
        KK_ADDR_STATUS_INTERVAL[7:0]: read_value = config_q.status_interval;
        KK_ADDR_DL_CONTROL[7:0]: read_value = data_t'(config_q.prbs_check);
        KK_ADDR_SCHED_STATUS[7:0]: begin
          read_value = data_t'({
            hw2reg_i.prio_reset_pending,
            hw2reg_i.saved_valid,
            hw2reg_i.saved_channel,
            2'b00,
            hw2reg_i.active_valid,
            hw2reg_i.active_channel
          });
        end
        KK_ADDR_DL_STATUS[7:0]: read_value = data_t'({hw2reg_i.dl_offset, hw2reg_i.dl_locked});
        KK_ADDR_SEU_STATUS[7:0]: read_value = data_t'(hw2reg_i.seu_alarm);
        KK_ADDR_UP_CODE[7:0]: begin
          read_value = data_t'({
            pending_fec8,
            code_state.pending,
            code_state.code == KK_CODE_FEC8,
            7'b0,
            config_q.up_code
          });
        end
        KK_ADDR_UP_SWITCH[7:0]: read_value = switch_frame;
        KK_ADDR_SUPPRESS_KEEP[7:0]: read_value = data_t'(config_q.suppress_keep);
        KK_ADDR_CHECK_CONTROL[7:0]: begin
          read_value = data_t'({
            check_shadow_q.prbs_check,
            check_shadow_q.inject_every,
            check_shadow_q.source,
            check_shadow_q.enable
          });
        end
        KK_ADDR_CHECK_PATTERN_HI[7:0]:
        read_value = check_shadow_q.pattern[KK_UP_WORD_W-1:DataWidth];
        KK_ADDR_CHECK_PATTERN_LO[7:0]: read_value = check_shadow_q.pattern[DataWidth-1:0];
        KK_ADDR_CHECK_MASK[7:0]: read_value = data_t'(check_shadow_q.mask);
        KK_ADDR_CHECK_STATUS[7:0]: begin
          read_value = data_t'({
            chk_hw2reg_i.phase,
            1'b0,
            chk_hw2reg_i.active,
            chk_hw2reg_i.code == KK_CODE_FEC8,
            chk_hw2reg_i.locked
          });
        end
        KK_ADDR_CLKMON_CONTROL[7:0]: begin
          read_value = data_t'({
            clkmon_shadow_q.window_exp,
            2'b00,
            clkmon_shadow_q.offset_enable,
            clkmon_shadow_q.edge_enable
          });
        end
        KK_ADDR_CLKMON_EDGE_REF[7:0]: read_value = data_t'(clkmon_shadow_q.edge_ref);
        KK_ADDR_CLKMON_EDGE_LIMIT[7:0]: read_value = data_t'(clkmon_shadow_q.edge_limit);
        KK_ADDR_CLKMON_OFFSET_REF[7:0]: read_value = data_t'(clkmon_shadow_q.offset_ref);
        KK_ADDR_CLKMON_OFFSET_LIMIT[7:0]: read_value = data_t'(clkmon_shadow_q.offset_limit);
        KK_ADDR_CLKMON_STATUS[7:0]: begin
          read_value = data_t'({
            clkmon_hw2reg_i.held_exp,
            4'b0000,
            clkmon_hw2reg_i.offset_valid,
            clkmon_hw2reg_i.offset_range.valid,
            clkmon_hw2reg_i.edge_range.valid,
            clkmon_hw2reg_i.settled_valid,
            clkmon_hw2reg_i.held,
            clkmon_hw2reg_i.fault_alarm,
            clkmon_hw2reg_i.offset_alarm,
            clkmon_hw2reg_i.edge_alarm
          });
        end
        KK_ADDR_CLKMON_EDGE_PHASE[7:0]: begin
          read_value = data_t'({
            clkmon_hw2reg_i.settled_cycle, clkmon_hw2reg_i.edge_cycle, clkmon_hw2reg_i.edge_diff
          });
        end
        KK_ADDR_CLKMON_EDGE_RANGE[7:0]: begin
          read_value = data_t'({
            clkmon_hw2reg_i.edge_range.maximum, 4'b0000, clkmon_hw2reg_i.edge_range.minimum
          });
        end
        KK_ADDR_CLKMON_OFFSET[7:0]: begin
          read_value = data_t'({clkmon_hw2reg_i.offset, 1'b0, clkmon_hw2reg_i.offset_diff});
        end
        KK_ADDR_CLKMON_OFFSET_RANGE[7:0]: begin
          read_value = data_t'({
            clkmon_hw2reg_i.offset_range.maximum, 1'b0, clkmon_hw2reg_i.offset_range.minimum
          });
        end
        KK_ADDR_CLKMON_HELD_WINDOW[7:0]: read_value = clkmon_hw2reg_i.held_window;
        KK_ADDR_CLKMON_COMMAND[7:0]: read_value = '0;
        default: begin
          if (global_offset >= KK_ADDR_COUNTER_BASE[7:0] &&
              global_offset < KK_ADDR_COUNTER_BASE[7:0] + 8'(KK_NUM_COUNTERS)) begin
            read_value = counter_table[global_offset[3:0]];
          end else if (global_offset >= KK_ADDR_SEU_BASE[7:0] &&
              global_offset < KK_ADDR_SEU_BASE[7:0] + 8'(KK_NUM_UNITS)) begin
            read_value = seu_table[global_offset[3:0]];
          end else if (global_offset >= KK_ADDR_CHECK_COUNTER_BASE[7:0] &&
              global_offset < KK_ADDR_CHECK_COUNTER_BASE[7:0] + 8'(KK_CHK_COUNTERS)) begin
            read_value = chk_hw2reg_i.counter[global_offset[2:0]];
          end else if (global_offset >= KK_ADDR_CLKMON_BIN_BASE[7:0] &&
              global_offset < KK_ADDR_CLKMON_BIN_BASE[7:0] + 8'(KK_CLKMON_BINS)) begin
            read_value = bin_table[global_offset[3:0]];
          end else if (global_offset >= KK_ADDR_CLKMON_COUNTER_BASE[7:0] &&
              global_offset < KK_ADDR_CLKMON_COUNTER_BASE[7:0] + 8'(KK_CLKMON_COUNTERS)) begin
            read_value = clkmon_counter_table[global_offset[2:0]];
          end else if (bcast_hit) begin
            read_value = bcast_read;
          end else begin
            hit = 1'b0;
          end
        end
      endcase
    end else if (channel_hit) begin
      hit = 1'b1;
      read_value = channel_read;
    end
  end

  // response
  always_comb begin
    rsp_d = '0;
    rsp_d.valid = reg_req_i.valid;
    if (reg_req_i.valid && !hit) begin
      rsp_d.status = KK_REG_BAD_ADDRESS;
    end else if (write) begin
      rsp_d.status = bcast_status;
    end
    rsp_d.rdata = reg_req_i.valid && !reg_req_i.write ? read_value : '0;
  end

  kk_tmr_reg #(
      .T(RSP_T)
  ) u_response (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (rsp_d),
      .q_o       (reg_rsp_o),
      .mismatch_o(cell_mismatch[3])
  );

  assign mismatch_o = |cell_mismatch;

  // the frame number has no register
  logic unused_regfile;
  assign unused_regfile = ^code_state.frame_number;

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  a_response_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) reg_rsp_o.valid == $past(
      reg_req_i.valid
  ));

  a_error_reads_zero :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      reg_rsp_o.status != KK_REG_OK |-> reg_rsp_o.rdata == '0);

  a_check_active_at_enable :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) !frame_en_i |=> $stable(
      check_active_q
  ));

  a_clkmon_active_at_enable :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) !frame_en_i |=> $stable(
      clkmon_active_q
  ));

  a_clkmon_clamped :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      clkmon_shadow_q.edge_ref <= 4'(KK_CLKMON_EDGE_REF_MAX) &&
      clkmon_shadow_q.edge_limit <= 3'(KK_CLKMON_EDGE_LIMIT_MAX) &&
      clkmon_shadow_q.offset_ref <= 7'(KK_CLKMON_OFFSET_REF_MAX) &&
      clkmon_shadow_q.offset_limit <= 6'(KK_CLKMON_OFFSET_LIMIT_MAX));

  a_interval_floor :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      config_q.status_interval >= KK_STATUS_INTERVAL_MIN);
`endif

endmodule

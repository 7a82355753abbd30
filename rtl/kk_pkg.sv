package kk_pkg;

  // build configuration
  typedef struct packed {
    int unsigned channels;
    int unsigned region_bytes;
    int unsigned lock_count;
    int unsigned unlock_threshold;
    int unsigned unlock_window;
    int unsigned orbit_length;
    int unsigned max_burst;
  } kk_cfg_t;

  // a build selects its sizes with these defines
`ifndef KK_CHANNELS
`define KK_CHANNELS 24
`endif
`ifndef KK_REGION
`define KK_REGION 1024
`endif
`ifndef KK_LOCK
`define KK_LOCK 8
`endif
`ifndef KK_UNLOCK
`define KK_UNLOCK 8
`endif
`ifndef KK_WINDOW
`define KK_WINDOW 64
`endif
`ifndef KK_ORBIT
`define KK_ORBIT 3564
`endif
`ifndef KK_STAGE_BURSTS
`define KK_STAGE_BURSTS 8
`endif
`ifndef KK_RING_WORDS
`define KK_RING_WORDS 64
`endif

  localparam kk_cfg_t KK_CFG_DEFAULT = '{
      channels: `KK_CHANNELS,
      region_bytes: `KK_REGION,
      lock_count: `KK_LOCK,
      unlock_threshold: `KK_UNLOCK,
      unlock_window: `KK_WINDOW,
      orbit_length: `KK_ORBIT,
      max_burst: 128
  };

  // fixed widths, sized for the largest build
  localparam int unsigned KK_MAX_CHANNELS = 32;
  localparam int unsigned KK_CH_W = 5;
  localparam int unsigned KK_BPTR_W = 16;
  localparam int unsigned KK_WADDR_W = 14;
  localparam int unsigned KK_BANKS = 4;
  localparam int unsigned KK_BANK_W = 2;
  localparam int unsigned KK_ROW_W = KK_WADDR_W - KK_BANK_W;
  localparam int unsigned KK_WORD_W = 64;
  localparam int unsigned KK_CHECK_W = 8;
  localparam int unsigned KK_CODE_W = KK_WORD_W + KK_CHECK_W;
  localparam int unsigned KK_WORD_BYTES = KK_WORD_W / 8;
  localparam int unsigned KK_WAIT_WORDS = 4;
  localparam int unsigned KK_CNT_W = 16;

  typedef logic [2:0] kk_rst_t;
  typedef logic [KK_CH_W-1:0] kk_ch_t;
  typedef logic [KK_BPTR_W-1:0] kk_bptr_t;
  typedef logic [KK_WADDR_W-1:0] kk_waddr_t;
  typedef logic [KK_WORD_W-1:0] kk_word_t;
  typedef logic [KK_CODE_W-1:0] kk_code_t;

  // frame timing
  localparam int unsigned KK_FRAME_CYCLES = 9;
  localparam int unsigned KK_COMMIT_CYCLES = 4;
  localparam int unsigned KK_UP_LATENCY_FRAMES = 2;
  localparam int unsigned KK_FC_LATENCY = 10;
  localparam int unsigned KK_FIELDS_LATENCY = 6;
  localparam int unsigned KK_VERDICT_LATENCY = 4;
  localparam int unsigned KK_SC_LATENCY = 16;

  // uplink frame
  localparam int unsigned KK_UP_PAYLOAD_BYTES = 26;
  localparam int unsigned KK_UP_PAYLOAD_BYTES_FEC8 = 18;
  localparam int unsigned KK_UP_PAYLOAD_W = KK_UP_PAYLOAD_BYTES * 8;
  localparam int unsigned KK_UP_FRAME_BYTES = 36;
  localparam int unsigned KK_UP_WORD_W = 32;
  localparam int unsigned KK_UP_WORDS = 9;
  localparam logic [15:0] KK_UP_HEADER = 16'hF628;
  localparam logic [15:0] KK_UP_HEADER_FEC8 = 16'hF990;
  localparam int unsigned KK_UP_RS_N = 17;
  localparam int unsigned KK_UP_RS_K = 13;
  localparam int unsigned KK_UP_RS_K_FEC8 = 9;
  localparam int unsigned KK_UP_SCRAMBLER_W = 58;
  localparam int unsigned KK_UP_SCRAMBLER_TAP = 39;
  localparam logic [8:0] KK_GF_POLY = 9'h11D;

  typedef logic [KK_UP_PAYLOAD_W-1:0] kk_payload_t;

  // downlink frame
  localparam int unsigned KK_DL_FRAME_BITS = 72;
  localparam int unsigned KK_DL_FRAME_BYTES = 9;
  localparam logic [7:0] KK_DL_HEADER = 8'hE4;
  localparam int unsigned KK_DL_DATA_BITS = 48;
  localparam int unsigned KK_DL_USER_W = 24;
  localparam int unsigned KK_DL_SC_W = 16;
  localparam int unsigned KK_DL_FC_W = 8;
  localparam int unsigned KK_DL_OFFSETS = 72;
  localparam int unsigned KK_DL_OFFSET_W = 7;
  localparam int unsigned KK_DL_SCRAMBLER_W = 23;
  localparam int unsigned KK_DL_SCRAMBLER_TAP = 18;

  // front-end packets
  localparam logic [7:0] KK_IDLE_BYTE = 8'h00;
  localparam logic [15:0] KK_CRC16_POLY = 16'h1021;
  localparam logic [15:0] KK_CRC16_INIT = 16'hFFFF;
  localparam logic [7:0] KK_CRC8_POLY = 8'h07;
  localparam logic [7:0] KK_CRC8_INIT = 8'hFF;
  localparam logic [7:0] KK_SKIP_LFSR_SEED = 8'hA5;

  // readout
  localparam int unsigned KK_STAGE_FRAMES = 5;
  // both sizes must be powers of two, because the queue and ring indices wrap
  localparam int unsigned KK_STAGE_BURSTS = `KK_STAGE_BURSTS;
  localparam int unsigned KK_QUEUE_W = $clog2(KK_STAGE_BURSTS);
  localparam int unsigned KK_RING_WORDS = `KK_RING_WORDS;
  localparam int unsigned KK_RING_W = $clog2(KK_RING_WORDS);
  localparam int unsigned KK_BURST_WORDS_MAX = 17;
  localparam int unsigned KK_READ_BACKLOG_MAX = 16;
  localparam int unsigned KK_RD_LATENCY = 3;
  localparam int unsigned KK_FLAG_PERIOD = 8;

  // record stream
  typedef enum logic [1:0] {
    KK_REC_IDLE   = 2'd0,
    KK_REC_DATA   = 2'd1,
    KK_REC_MARKER = 2'd2,
    KK_REC_PRIO   = 2'd3
  } kk_rec_kind_e;

  typedef struct packed {
    kk_rec_kind_e kind;
    logic         start_flag;
    kk_ch_t       channel;
  } kk_rec_tag_t;

  localparam logic [7:0] KK_MARK_DED = 8'h01;
  localparam logic [7:0] KK_MARK_CHANNEL_RESET = 8'h02;
  localparam logic [7:0] KK_MARK_CORE_RESET = 8'h03;
  localparam logic [7:0] KK_MARK_RING_DED = 8'h04;
  localparam int unsigned KK_MARK_BYTES = 3;

  localparam logic [7:0] KK_MSG_REPLY = 8'h01;
  localparam logic [7:0] KK_MSG_STATUS = 8'h02;
  localparam logic [7:0] KK_MSG_DAMAGED = 8'h00;
  localparam logic [7:0] KK_MSG_ANNOUNCE = 8'h03;
  localparam int unsigned KK_REPLY_BYTES = 8;
  localparam int unsigned KK_STATUS_BYTES = 7;
  localparam int unsigned KK_ANNOUNCE_BYTES = 6;
  localparam int unsigned KK_PRIO_MAX_BYTES = 16;
  localparam int unsigned KK_PRIO_DEPTH = 6;

  // uplink payload select
  typedef enum logic [1:0] {
    KK_MODE_RECORDS  = 2'd0,
    KK_MODE_PRBS     = 2'd1,
    KK_MODE_LOOPBACK = 2'd2,
    KK_MODE_RESERVED = 2'd3
  } kk_up_mode_e;

  // uplink code
  typedef enum logic {
    KK_CODE_STANDARD = 1'b0,
    KK_CODE_FEC8     = 1'b1
  } kk_up_code_e;

  localparam int unsigned KK_FRAME_NUM_W = 16;
  localparam int unsigned KK_CODE_LEAD_FRAMES = 16;

  typedef logic [KK_FRAME_NUM_W-1:0] kk_frame_num_t;

  // code schedule, as examined at the last frame enable
  typedef struct packed {
    kk_frame_num_t frame_number;
    kk_up_code_e   code;
    logic          pending;
    kk_up_code_e   pending_code;
    kk_frame_num_t switch_frame;
  } kk_code_state_t;

  // uplink check unit
  localparam int unsigned KK_CHK_SYMBOLS = 17;
  localparam int unsigned KK_CHK_CODEWORDS = 2;
  localparam int unsigned KK_CHK_T_STANDARD = 2;
  localparam int unsigned KK_CHK_T_FEC8 = 4;
  localparam int unsigned KK_CHK_SOLVE_DELAY = 19;
  localparam int unsigned KK_CHK_DEC_LATENCY = 42;
  localparam int unsigned KK_CHK_LATENCY = 54;
  localparam int unsigned KK_CHK_LOCK_HEADERS = 4;
  localparam int unsigned KK_CHK_UNLOCK_HEADERS = 4;
  localparam int unsigned KK_CHK_NEAR_BITS = 3;
  localparam int unsigned KK_CHK_COUNTERS = 8;

  typedef logic [KK_CHK_SYMBOLS-1:0][7:0] kk_chk_codeword_t;

  // decoder core result, one frame
  typedef struct packed {
    logic                                      valid;
    kk_up_code_e                               code;
    logic [KK_CHK_CODEWORDS-1:0]               uncorrectable;
    logic [KK_CHK_CODEWORDS-1:0][2:0]          corrected;
    logic [KK_CHK_CODEWORDS-1:0][KK_CHK_SYMBOLS-1:0][7:0] codeword;
  } kk_chk_dec_t;

  // header class of one frame
  typedef enum logic [1:0] {
    KK_HDR_NEITHER  = 2'd0,
    KK_HDR_NEAR     = 2'd1,
    KK_HDR_STANDARD = 2'd2,
    KK_HDR_FEC8     = 2'd3
  } kk_hdr_class_e;

  // check counters, offsets from KK_ADDR_CHECK_COUNTER_BASE
  typedef enum logic [2:0] {
    KK_CHK_CNT_FRAMES        = 3'd0,
    KK_CHK_CNT_HEADER        = 3'd1,
    KK_CHK_CNT_CORRECTED     = 3'd2,
    KK_CHK_CNT_SYMBOLS       = 3'd3,
    KK_CHK_CNT_UNCORRECTABLE = 3'd4,
    KK_CHK_CNT_COMPARE       = 3'd5,
    KK_CHK_CNT_PRBS          = 3'd6,
    KK_CHK_CNT_LOCK_LOSS     = 3'd7
  } kk_chk_counter_e;

  // register file to check unit, active copies and pulses
  typedef struct packed {
    logic                        enable;
    logic                        source;
    logic                        inject_every;
    logic                        prbs_check;
    logic [31:0]                 pattern;
    logic [KK_UP_WORDS-1:0]      mask;
    logic                        inject_once;
    logic [KK_CHK_COUNTERS-1:0]  counter_clear;
  } kk_chk_reg2hw_t;

  // check unit to register file
  typedef struct packed {
    logic                                    locked;
    kk_up_code_e                             code;
    logic                                    active;
    logic [3:0]                              phase;
    logic [KK_CHK_COUNTERS-1:0][KK_CNT_W-1:0] counter;
  } kk_chk_hw2reg_t;

  // clock-phase monitor
  localparam int unsigned KK_CLKMON_SYNC_DELAY = 3;
  localparam int unsigned KK_CLKMON_BINS = 9;
  localparam int unsigned KK_CLKMON_EXP_W = 4;
  localparam int unsigned KK_CLKMON_SPACING_MIN = 8;
  localparam int unsigned KK_CLKMON_SPACING_MAX = 10;
  localparam int unsigned KK_CLKMON_DOUBLED_MAX = 4;
  localparam int unsigned KK_CLKMON_MISSING_SPACING = 10;
  localparam int unsigned KK_CLKMON_SETTLE_DISTANCE = 2;
  localparam int unsigned KK_CLKMON_EDGE_REF_MAX = 8;
  localparam int unsigned KK_CLKMON_EDGE_LIMIT_MAX = 4;
  localparam int unsigned KK_CLKMON_OFFSET_REF_MAX = 71;
  localparam int unsigned KK_CLKMON_OFFSET_LIMIT_MAX = 36;
  localparam int unsigned KK_CLKMON_COUNTERS = 6;
  localparam int unsigned KK_CLKMON_WINDOW_NUM_W = 16;

  typedef logic [3:0] kk_edge_cycle_t;
  typedef logic signed [3:0] kk_edge_diff_t;
  typedef logic [KK_DL_OFFSET_W-1:0] kk_dl_offset_t;
  typedef logic signed [KK_DL_OFFSET_W-1:0] kk_offset_diff_t;

  // clock-phase counters, offsets from KK_ADDR_CLKMON_COUNTER_BASE
  typedef enum logic [2:0] {
    KK_CLKMON_CNT_MISSING        = 3'd0,
    KK_CLKMON_CNT_DOUBLED        = 3'd1,
    KK_CLKMON_CNT_EARLY          = 3'd2,
    KK_CLKMON_CNT_EDGE_CHANGES   = 3'd3,
    KK_CLKMON_CNT_OFFSET_CHANGES = 3'd4,
    KK_CLKMON_CNT_WINDOWS_LOST   = 3'd5
  } kk_clkmon_counter_e;

  // register file to clock-phase monitor, active copies and pulses
  typedef struct packed {
    logic                          edge_enable;
    logic                          offset_enable;
    logic [KK_CLKMON_EXP_W-1:0]    window_exp;
    kk_edge_cycle_t                edge_ref;
    logic [2:0]                    edge_limit;
    kk_dl_offset_t                 offset_ref;
    logic [5:0]                    offset_limit;
    logic                          release_held;
    logic                          alarm_clear;
    logic                          edge_range_clear;
    logic                          offset_range_clear;
    logic [KK_CLKMON_COUNTERS-1:0] counter_clear;
  } kk_clkmon_reg2hw_t;

  // minimum and maximum since the last clear
  typedef struct packed {
    logic          valid;
    kk_edge_diff_t minimum;
    kk_edge_diff_t maximum;
  } kk_edge_range_t;

  typedef struct packed {
    logic            valid;
    kk_offset_diff_t minimum;
    kk_offset_diff_t maximum;
  } kk_offset_range_t;

  // clock-phase monitor to register file
  typedef struct packed {
    logic                                        edge_alarm;
    logic                                        offset_alarm;
    logic                                        fault_alarm;
    logic                                        held;
    logic [KK_CLKMON_EXP_W-1:0]                  held_exp;
    logic [KK_CLKMON_WINDOW_NUM_W-1:0]           held_window;
    logic [KK_CLKMON_BINS-1:0][KK_CNT_W-1:0]     held_bins;
    kk_edge_diff_t                               edge_diff;
    kk_edge_cycle_t                              edge_cycle;
    logic                                        settled_valid;
    kk_edge_cycle_t                              settled_cycle;
    kk_edge_range_t                              edge_range;
    logic                                        offset_valid;
    kk_offset_diff_t                             offset_diff;
    kk_dl_offset_t                               offset;
    kk_offset_range_t                            offset_range;
    logic [KK_CLKMON_COUNTERS-1:0][KK_CNT_W-1:0] counter;
  } kk_clkmon_hw2reg_t;

  // configuration broadcast
  localparam int unsigned KK_BCAST_BYTES = 32;
  localparam int unsigned KK_BCAST_WORDS = KK_BCAST_BYTES / 2;
  localparam int unsigned KK_BCAST_LENGTH_W = 6;
  localparam int unsigned KK_BCAST_REPEAT_W = 4;
  localparam int unsigned KK_BCAST_LAUNCH_MAX = KK_FRAME_CYCLES - 1;
  localparam int unsigned KK_BCAST_IDLE_CYCLES = 90;
  localparam int unsigned KK_BCAST_SAMPLE_DELAY = 4;
  localparam int unsigned KK_BCAST_DECIDE_CYCLES = 2;
  localparam int unsigned KK_BCNT_W = 12;

  typedef logic [KK_BCNT_W-1:0] kk_bcnt_t;
  typedef logic [3:0] kk_launch_t;

  // control register fields
  localparam int unsigned KK_BCAST_CTRL_REPEAT_LSB = 8;
  localparam int unsigned KK_BCAST_CTRL_MODE = 12;

  // start register bits, write one
  localparam int unsigned KK_BCAST_START_GO = 0;
  localparam int unsigned KK_BCAST_START_ABORT = 1;

  // status register bits
  localparam int unsigned KK_BCAST_STAT_BUSY = 0;
  localparam int unsigned KK_BCAST_STAT_WAITING = 1;
  localparam int unsigned KK_BCAST_STAT_ABORTED = 2;

  localparam logic [15:0] KK_BCAST_CONTROL_RESET = 16'h0001;

  // start modes
  typedef enum logic {
    KK_BCAST_NOW   = 1'b0,
    KK_BCAST_BUNCH = 1'b1
  } kk_bcast_mode_e;

  // register file to broadcast, stored registers and pulses
  typedef struct packed {
    logic [KK_BCAST_BYTES-1:0][7:0] buffer;
    logic [KK_MAX_CHANNELS-1:0]     mask;
    logic [KK_BCAST_LENGTH_W-1:0]   length;
    logic [KK_BCAST_REPEAT_W-1:0]   repeat_count;
    kk_bcast_mode_e                 mode;
    kk_bcnt_t                       bunch;
    kk_launch_t                     launch;
    logic                           start;
    logic                           abort_request;
  } kk_bcast_reg2hw_t;

  // broadcast to register file
  typedef struct packed {
    logic busy;
    logic waiting;
    logic aborted;
    logic sent;
  } kk_bcast_hw2reg_t;

  // slow control words
  localparam logic [3:0] KK_SC_START_TAG = 4'hA;
  localparam logic [3:0] KK_SC_CMD_WRITE = 4'h1;
  localparam logic [3:0] KK_SC_CMD_READ = 4'h2;
  localparam logic [15:0] KK_SC_IDLE = 16'h0000;
  localparam int unsigned KK_SC_REQUEST_WORDS = 4;
  localparam logic [7:0] KK_SC_OK = 8'h00;
  localparam logic [7:0] KK_SC_BAD_ADDRESS = 8'h01;
  localparam logic [7:0] KK_SC_BUSY = 8'h02;
  localparam logic [7:0] KK_SC_RANGE = 8'h03;

  typedef struct packed {
    logic [3:0] tag;
    logic [3:0] cmd;
    logic [7:0] seq;
  } kk_sc_start_t;

  // fast command field
  typedef struct packed {
    logic [2:0] user;
    logic       calib;
    logic       ocr;
    logic       ecr;
    logic       bc0;
    logic       l1a;
  } kk_fc_t;

  // register bus
  localparam int unsigned KK_REG_ADDR_W = 16;
  localparam int unsigned KK_REG_DATA_W = 16;

  typedef struct packed {
    logic                     valid;
    logic                     write;
    logic [KK_REG_ADDR_W-1:0] addr;
    logic [KK_REG_DATA_W-1:0] wdata;
  } kk_reg_req_t;

  // outcome of a register access, in the order of the reply status codes
  typedef enum logic [1:0] {
    KK_REG_OK          = 2'd0,
    KK_REG_BAD_ADDRESS = 2'd1,
    KK_REG_BUSY        = 2'd2,
    KK_REG_RANGE       = 2'd3
  } kk_reg_status_e;

  typedef struct packed {
    logic                     valid;
    kk_reg_status_e           status;
    logic [KK_REG_DATA_W-1:0] rdata;
  } kk_reg_rsp_t;

  // register map
  localparam logic [15:0] KK_ADDR_ID = 16'h0000;
  localparam logic [15:0] KK_ADDR_VERSION = 16'h0001;
  localparam logic [15:0] KK_ADDR_BUILD = 16'h0002;
  localparam logic [15:0] KK_ADDR_CONTROL = 16'h0004;
  localparam logic [15:0] KK_ADDR_UP_MODE = 16'h0005;
  localparam logic [15:0] KK_ADDR_STATUS_INTERVAL = 16'h0006;
  localparam logic [15:0] KK_ADDR_DL_CONTROL = 16'h0007;
  localparam logic [15:0] KK_ADDR_SCHED_STATUS = 16'h0008;
  localparam logic [15:0] KK_ADDR_DL_STATUS = 16'h0009;
  localparam logic [15:0] KK_ADDR_SEU_STATUS = 16'h000A;
  localparam logic [15:0] KK_ADDR_UP_CODE = 16'h000B;
  localparam logic [15:0] KK_ADDR_UP_SWITCH = 16'h000C;
  localparam logic [15:0] KK_ADDR_SUPPRESS_KEEP = 16'h000D;
  localparam logic [15:0] KK_ADDR_COUNTER_BASE = 16'h0010;
  localparam logic [15:0] KK_ADDR_SEU_BASE = 16'h0020;
  localparam logic [15:0] KK_ADDR_CHECK_CONTROL = 16'h0030;
  localparam logic [15:0] KK_ADDR_CHECK_PATTERN_HI = 16'h0031;
  localparam logic [15:0] KK_ADDR_CHECK_PATTERN_LO = 16'h0032;
  localparam logic [15:0] KK_ADDR_CHECK_MASK = 16'h0033;
  localparam logic [15:0] KK_ADDR_CHECK_STATUS = 16'h0034;
  localparam logic [15:0] KK_ADDR_CHECK_COUNTER_BASE = 16'h0038;
  localparam logic [15:0] KK_ADDR_CLKMON_CONTROL = 16'h0040;
  localparam logic [15:0] KK_ADDR_CLKMON_EDGE_REF = 16'h0041;
  localparam logic [15:0] KK_ADDR_CLKMON_EDGE_LIMIT = 16'h0042;
  localparam logic [15:0] KK_ADDR_CLKMON_OFFSET_REF = 16'h0043;
  localparam logic [15:0] KK_ADDR_CLKMON_OFFSET_LIMIT = 16'h0044;
  localparam logic [15:0] KK_ADDR_CLKMON_STATUS = 16'h0045;
  localparam logic [15:0] KK_ADDR_CLKMON_EDGE_PHASE = 16'h0046;
  localparam logic [15:0] KK_ADDR_CLKMON_EDGE_RANGE = 16'h0047;
  localparam logic [15:0] KK_ADDR_CLKMON_OFFSET = 16'h0048;
  localparam logic [15:0] KK_ADDR_CLKMON_OFFSET_RANGE = 16'h0049;
  localparam logic [15:0] KK_ADDR_CLKMON_HELD_WINDOW = 16'h004A;
  localparam logic [15:0] KK_ADDR_CLKMON_COMMAND = 16'h004B;
  localparam logic [15:0] KK_ADDR_CLKMON_BIN_BASE = 16'h0050;
  localparam logic [15:0] KK_ADDR_CLKMON_COUNTER_BASE = 16'h0060;
  localparam logic [15:0] KK_ADDR_BCAST_CONTROL = 16'h0070;
  localparam logic [15:0] KK_ADDR_BCAST_BUNCH = 16'h0071;
  localparam logic [15:0] KK_ADDR_BCAST_LAUNCH = 16'h0072;
  localparam logic [15:0] KK_ADDR_BCAST_MASK_LOW = 16'h0073;
  localparam logic [15:0] KK_ADDR_BCAST_MASK_HIGH = 16'h0074;
  localparam logic [15:0] KK_ADDR_BCAST_START = 16'h0075;
  localparam logic [15:0] KK_ADDR_BCAST_STATUS = 16'h0076;
  localparam logic [15:0] KK_ADDR_BCAST_SENT = 16'h0077;
  localparam logic [15:0] KK_ADDR_BCAST_REFUSED = 16'h0078;
  localparam logic [15:0] KK_ADDR_BCAST_DATA_BASE = 16'h0080;
  localparam logic [15:0] KK_ADDR_CHANNEL_BASE = 16'h0100;
  localparam int unsigned KK_CHANNEL_STRIDE = 16;

  localparam logic [15:0] KK_ID_VALUE = 16'h4B46;
  localparam logic [15:0] KK_VERSION_VALUE = 16'h0105;
  localparam logic [15:0] KK_STATUS_INTERVAL_RESET = 16'd1024;
  localparam logic [15:0] KK_STATUS_INTERVAL_MIN = 16'd64;

  // control register bits
  localparam int unsigned KK_CTRL_CORE_RESET = 0;
  localparam int unsigned KK_CTRL_PRIO_RESET = 1;
  localparam int unsigned KK_CTRL_ALARM_CLEAR = 2;

  // check control register bits
  localparam int unsigned KK_CHK_CTRL_ENABLE = 0;
  localparam int unsigned KK_CHK_CTRL_SOURCE = 1;
  localparam int unsigned KK_CHK_CTRL_INJECT_EVERY = 2;
  localparam int unsigned KK_CHK_CTRL_PRBS_CHECK = 3;
  localparam int unsigned KK_CHK_CTRL_INJECT_ONCE = 8;

  // clock-phase control register bits
  localparam int unsigned KK_CLKMON_CTRL_EDGE_ENABLE = 0;
  localparam int unsigned KK_CLKMON_CTRL_OFFSET_ENABLE = 1;
  localparam int unsigned KK_CLKMON_CTRL_EXP_LSB = 4;

  // clock-phase command register bits, write one
  localparam int unsigned KK_CLKMON_CMD_RELEASE = 0;
  localparam int unsigned KK_CLKMON_CMD_ALARM_CLEAR = 1;

  localparam logic [15:0] KK_CLKMON_EDGE_LIMIT_RESET = 16'd4;
  localparam logic [15:0] KK_CLKMON_OFFSET_LIMIT_RESET = 16'd36;

  // clock-phase status register bits
  localparam int unsigned KK_CLKMON_STAT_EDGE_ALARM = 0;
  localparam int unsigned KK_CLKMON_STAT_OFFSET_ALARM = 1;
  localparam int unsigned KK_CLKMON_STAT_FAULT_ALARM = 2;
  localparam int unsigned KK_CLKMON_STAT_HELD = 3;
  localparam int unsigned KK_CLKMON_STAT_SETTLED_VALID = 4;
  localparam int unsigned KK_CLKMON_STAT_EDGE_RANGE_VALID = 5;
  localparam int unsigned KK_CLKMON_STAT_OFFSET_RANGE_VALID = 6;
  localparam int unsigned KK_CLKMON_STAT_OFFSET_VALID = 7;
  localparam int unsigned KK_CLKMON_STAT_HELD_EXP_LSB = 12;

  // status message flag bits
  localparam int unsigned KK_STATUS_FLAG_CLOCK_ALARM = 5;

  // global counters, offsets from KK_ADDR_COUNTER_BASE
  typedef enum logic [3:0] {
    KK_CNT_DL_CORRECTED     = 4'd0,
    KK_CNT_DL_UNCORRECTABLE = 4'd1,
    KK_CNT_SC_CRC           = 4'd2,
    KK_CNT_SC_ABORT         = 4'd3,
    KK_CNT_SC_DUPLICATE     = 4'd4,
    KK_CNT_SC_LOST          = 4'd5,
    KK_CNT_SRAM_SBE         = 4'd6,
    KK_CNT_SRAM_DED         = 4'd7,
    KK_CNT_DL_PRBS          = 4'd8,
    KK_CNT_WATCHDOG         = 4'd9,
    KK_CNT_RESYNC0          = 4'd10,
    KK_CNT_RESYNC1          = 4'd11,
    KK_CNT_RESYNC2          = 4'd12
  } kk_counter_e;
  localparam int unsigned KK_NUM_COUNTERS = 13;

  // units with their own disagreement counter, offsets from KK_ADDR_SEU_BASE
  typedef enum logic [3:0] {
    KK_UNIT_INGEST  = 4'd0,
    KK_UNIT_BUFFER  = 4'd1,
    KK_UNIT_SCHED   = 4'd2,
    KK_UNIT_STAGE   = 4'd3,
    KK_UNIT_FRAMER  = 4'd4,
    KK_UNIT_ENCODER = 4'd5,
    KK_UNIT_ALIGNER = 4'd6,
    KK_UNIT_DECODER = 4'd7,
    KK_UNIT_FC      = 4'd8,
    KK_UNIT_SC      = 4'd9,
    KK_UNIT_REGFILE = 4'd10,
    KK_UNIT_MONITOR = 4'd11,
    KK_UNIT_CHECK   = 4'd12,
    KK_UNIT_CLKMON  = 4'd13,
    KK_UNIT_BCAST   = 4'd14
  } kk_unit_e;
  localparam int unsigned KK_NUM_UNITS = 15;

  // per-channel register offsets
  localparam logic [3:0] KK_CH_CONTROL = 4'd0;
  localparam logic [3:0] KK_CH_STATUS = 4'd1;
  localparam logic [3:0] KK_CH_BURST_ACTIVE = 4'd2;
  localparam logic [3:0] KK_CH_COUNT_ACTIVE = 4'd3;
  localparam logic [3:0] KK_CH_COUNT_SHADOW = 4'd4;
  localparam logic [3:0] KK_CH_BURST_SHADOW = 4'd5;
  localparam logic [3:0] KK_CH_OVERFLOWS = 4'd6;
  localparam logic [3:0] KK_CH_BAD_PACKETS = 4'd7;
  localparam logic [3:0] KK_CH_DROPPED = 4'd8;
  localparam logic [3:0] KK_CH_READ_POINTER = 4'd9;
  localparam logic [3:0] KK_CH_COMMIT_POINTER = 4'd10;
  localparam logic [3:0] KK_CH_SUPPRESSED = 4'd11;

  localparam logic [7:0] KK_BURST_RESET = 8'd128;
  localparam logic [7:0] KK_COUNT_RESET = 8'd1;

  // register file to units
  typedef struct packed {
    logic       enable;
    logic       reset;
    logic       overflow_clear;
    logic       suppress;
    logic [7:0] burst_shadow;
    logic [7:0] count_shadow;
  } kk_ch_reg2hw_t;

  // zero suppression of one channel, taken at each length byte
  localparam int unsigned KK_KEEP_W = 2;

  typedef logic [KK_KEEP_W-1:0] kk_keep_t;

  typedef struct packed {
    logic     enable;
    kk_keep_t keep;
  } kk_suppress_t;

  typedef struct packed {
    logic        core_reset;
    logic        prio_reset;
    logic        alarm_clear;
    kk_up_mode_e up_mode;
    kk_up_code_e up_code;
    logic [15:0] status_interval;
    logic        prbs_check;
    kk_keep_t    suppress_keep;
  } kk_reg2hw_t;

  // units to register file
  typedef struct packed {
    logic     pending;
    logic     overflow;
    logic     in_transfer;
    logic     reset_pending;
    logic     overflow_event;
    logic     bad_packet_event;
    logic     drop_event;
    logic     suppress_event;
    logic [7:0] burst_active;
    logic [7:0] count_active;
    kk_bptr_t read_ptr;
    kk_bptr_t commit_ptr;
  } kk_ch_hw2reg_t;

  typedef struct packed {
    logic [KK_NUM_COUNTERS-1:0] counter_event;
    logic [KK_NUM_UNITS-1:0]    seu_event;
    kk_ch_t                     active_channel;
    logic                       active_valid;
    kk_ch_t                     saved_channel;
    logic                       saved_valid;
    logic                       prio_reset_pending;
    logic                       dl_locked;
    logic [KK_DL_OFFSET_W-1:0]  dl_offset;
    logic                       seu_alarm;
    kk_code_state_t             code_state;
  } kk_hw2reg_t;

  // bank access
  typedef struct packed {
    kk_waddr_t addr;
    kk_code_t  code;
  } kk_bank_wr_req_t;

  typedef struct packed {
    logic      valid;
    kk_ch_t    channel;
    kk_waddr_t addr;
  } kk_rd_req_t;

  typedef struct packed {
    logic     valid;
    logic     sbe;
    logic     ded;
    kk_word_t data;
  } kk_rd_rsp_t;

  typedef struct packed {
    logic     hit;
    kk_code_t code;
  } kk_byp_rsp_t;

  // ingest to scheduler, per channel
  typedef struct packed {
    kk_bptr_t commit_ptr;
    kk_bptr_t held_ptr;
    logic     request;
  } kk_ingest_status_t;

  // scheduler to ingest, per channel
  typedef struct packed {
    kk_bptr_t read_ptr;
    logic     discard;
    logic     clear;
  } kk_ingest_ctrl_t;

  // ingest to buffer manager, per channel
  typedef struct packed {
    logic      open_valid;
    kk_waddr_t open_addr;
  } kk_open_word_t;

  // staging queue entry, one held burst
  typedef logic [KK_QUEUE_W-1:0] kk_queue_index_t;
  typedef logic [KK_RING_W-1:0] kk_ring_index_t;
  typedef logic [KK_RING_W:0] kk_ring_ptr_t;

  typedef struct packed {
    logic           held;
    logic           issued;
    logic           staged;
    logic           ready;
    logic           cut;
    logic           flag;
    logic           starts;
    logic [2:0]     age;
    kk_ch_t         channel;
    kk_bptr_t       start;
    kk_bptr_t       commit;
    kk_bptr_t       finish;
    kk_bptr_t       dropped;
    logic [7:0]     length;
    logic [7:0]     cut_length;
    logic [7:0]     pkt_left;
    logic [2:0]     since_flag;
    logic [8:0]     entry;
    logic [7:0]     pkt_after;
    kk_ring_index_t first;
    logic [4:0]     words;
  } kk_rd_burst_t;

  // staging to framer
  typedef struct packed {
    logic         valid;
    kk_rec_kind_e kind;
    kk_ch_t       channel;
    logic         start_flag;
    logic [7:0]   start_offset;
    logic [7:0]   length;
    logic [31:0]  bytes;
  } kk_rec_head_t;

  typedef struct packed {
    logic [2:0] take;
    logic       done;
  } kk_rec_pull_t;

  // pending channel-reset marker, lowest channel first
  typedef struct packed {
    logic     valid;
    kk_ch_t   channel;
    kk_bptr_t dropped;
  } kk_chm_t;

  // channel displaced by a priority record
  typedef struct packed {
    logic   valid;
    kk_ch_t channel;
  } kk_saved_t;

  // priority messages
  typedef struct packed {
    logic [4:0]                              length;
    logic [KK_PRIO_MAX_BYTES-1:0][7:0]       bytes;
  } kk_prio_msg_t;

  // downlink aligner to decoder
  typedef struct packed {
    logic                      valid;
    logic                      header_ok;
    logic [KK_DL_OFFSET_W-1:0] offset;
    logic [63:0]               code;
  } kk_dl_frame_t;

  // downlink decoder to consumers
  typedef struct packed {
    logic                    valid;
    logic                    locked;
    logic                    good;
    logic                    uncorrectable;
    logic                    corrected;
    logic                    user_valid;
    logic [KK_DL_USER_W-1:0] user;
    logic [KK_DL_SC_W-1:0]   sc;
    kk_fc_t                  fc;
  } kk_dl_fields_t;

  // helpers
  function automatic int unsigned kk_region_words(kk_cfg_t cfg);
    return cfg.region_bytes / KK_WORD_BYTES;
  endfunction

  function automatic int unsigned kk_total_words(kk_cfg_t cfg);
    return cfg.channels * kk_region_words(cfg);
  endfunction

  function automatic int unsigned kk_bank_rows(kk_cfg_t cfg);
    return kk_total_words(cfg) / KK_BANKS;
  endfunction

  function automatic logic [7:0] kk_crc8_byte(logic [7:0] crc, logic [7:0] data);
    logic [7:0] c;
    c = crc ^ data;
    for (int i = 0; i < 8; i++) begin
      c = c[7] ? {c[6:0], 1'b0} ^ KK_CRC8_POLY : {c[6:0], 1'b0};
    end
    return c;
  endfunction

  function automatic logic [15:0] kk_crc16_byte(logic [15:0] crc, logic [7:0] data);
    logic [15:0] c;
    c = crc ^ {data, 8'h00};
    for (int i = 0; i < 8; i++) begin
      c = c[15] ? {c[14:0], 1'b0} ^ KK_CRC16_POLY : {c[14:0], 1'b0};
    end
    return c;
  endfunction

endpackage

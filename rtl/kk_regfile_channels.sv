module kk_regfile_channels
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT
) (
    input  logic                              clk_i,
    input  kk_rst_t                           rst_ni,
    input  logic                              write_i,
    input  logic          [KK_REG_ADDR_W-1:0] addr_i,
    input  logic          [KK_REG_DATA_W-1:0] wdata_i,
    input  kk_ch_hw2reg_t [ CFG.channels-1:0] hw2reg_i,
    output kk_ch_reg2hw_t [ CFG.channels-1:0] reg2hw_o,
    output logic                              hit_o,
    output logic          [KK_REG_DATA_W-1:0] read_o,
    output logic                              mismatch_o
);

  localparam int unsigned Channels = CFG.channels;
  localparam int unsigned DataWidth = KK_REG_DATA_W;
  localparam int unsigned ChannelIndexWidth = KK_REG_ADDR_W - 4;
  localparam int unsigned ChannelCounters = 4;
  localparam int unsigned CellsPerChannel = 2 + ChannelCounters;
  localparam int unsigned Cells = Channels * CellsPerChannel;

  typedef logic [DataWidth-1:0] data_t;

  typedef struct packed {
    logic       enable;
    logic       suppress;
    logic [7:0] burst;
    logic [7:0] count;
  } config_t;

  typedef struct packed {
    logic reset;
    logic overflow_clear;
  } pulse_t;

  localparam config_t ConfigReset = '{
      enable: 1'b1,
      suppress: 1'b0,
      burst: KK_BURST_RESET,
      count: KK_COUNT_RESET
  };

  logic    [            Cells-1:0]                      cell_mismatch;

  logic    [ChannelIndexWidth-1:0]                      channel_index;
  logic                                                 channel_page;
  logic    [                  3:0]                      register_offset;

  config_t [         Channels-1:0]                      config_q;
  pulse_t  [         Channels-1:0]                      pulse_q;
  data_t   [         Channels-1:0][ChannelCounters-1:0] counter_value;
  logic    [         Channels-1:0]                      channel_write;
  data_t   [         Channels-1:0]                      channel_read;
  data_t   [  KK_MAX_CHANNELS-1:0]                      channel_table;

  // access decode
  assign channel_index = ChannelIndexWidth'((addr_i - KK_ADDR_CHANNEL_BASE) >> 4);
  assign channel_page = addr_i >= KK_ADDR_CHANNEL_BASE &&
      channel_index < ChannelIndexWidth'(Channels);
  assign register_offset = addr_i[3:0];

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    localparam int unsigned CellBase = c * CellsPerChannel;

    config_t                            config_d;
    pulse_t                             pulse_d;
    logic    [ChannelCounters-1:0]      counter_event;
    logic    [ChannelCounters-1:0][3:0] counter_offset;

    assign channel_write[c] = write_i && channel_page && channel_index == ChannelIndexWidth'(c);

    // stored registers, with the shadow burst and count clamped to their range
    always_comb begin
      config_d = config_q[c];
      pulse_d  = '0;
      if (channel_write[c]) begin
        case (register_offset)
          KK_CH_CONTROL: begin
            config_d.enable   = wdata_i[0];
            pulse_d.reset     = wdata_i[1];
            config_d.suppress = wdata_i[2];
          end
          KK_CH_STATUS: pulse_d.overflow_clear = wdata_i[1];
          KK_CH_COUNT_SHADOW: config_d.count = wdata_i[7:0] == '0 ? 8'd1 : wdata_i[7:0];
          KK_CH_BURST_SHADOW: begin
            if (wdata_i[7:0] == '0) begin
              config_d.burst = 8'd1;
            end else if (wdata_i[7:0] > KK_BURST_RESET) begin
              config_d.burst = KK_BURST_RESET;
            end else begin
              config_d.burst = wdata_i[7:0];
            end
          end
          default: ;
        endcase
      end
    end

    kk_tmr_reg #(
        .T          (config_t),
        .RESET_VALUE(ConfigReset)
    ) u_config (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (config_d),
        .q_o       (config_q[c]),
        .mismatch_o(cell_mismatch[CellBase])
    );

    kk_tmr_reg #(
        .T(pulse_t)
    ) u_pulse (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (pulse_d),
        .q_o       (pulse_q[c]),
        .mismatch_o(cell_mismatch[CellBase+1])
    );

    // counters
    assign counter_event = {
      hw2reg_i[c].suppress_event,
      hw2reg_i[c].drop_event,
      hw2reg_i[c].bad_packet_event,
      hw2reg_i[c].overflow_event
    };
    assign counter_offset = {KK_CH_SUPPRESSED, KK_CH_DROPPED, KK_CH_BAD_PACKETS, KK_CH_OVERFLOWS};

    for (genvar k = 0; k < ChannelCounters; k++) begin : g_counter
      kk_tmr_counter #(
          .WIDTH    (DataWidth),
          .MAX_VALUE('1),
          .SATURATE (1'b1)
      ) u_counter (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .clr_i       (channel_write[c] && register_offset == counter_offset[k]),
          .load_i      (1'b0),
          .load_value_i('0),
          .inc_i       (counter_event[k]),
          .q_o         (counter_value[c][k]),
          .mismatch_o  (cell_mismatch[CellBase+2+k])
      );
    end

    // scheduler and ingest view
    always_comb begin
      reg2hw_o[c] = '0;
      reg2hw_o[c].enable = config_q[c].enable;
      reg2hw_o[c].reset = pulse_q[c].reset;
      reg2hw_o[c].overflow_clear = pulse_q[c].overflow_clear;
      reg2hw_o[c].suppress = config_q[c].suppress;
      reg2hw_o[c].burst_shadow = config_q[c].burst;
      reg2hw_o[c].count_shadow = config_q[c].count;
    end

    // read view
    always_comb begin
      case (register_offset)
        KK_CH_CONTROL: channel_read[c] = data_t'({config_q[c].suppress, 1'b0, config_q[c].enable});
        KK_CH_STATUS:
        channel_read[c] = data_t'({
          hw2reg_i[c].reset_pending,
          hw2reg_i[c].in_transfer,
          hw2reg_i[c].overflow,
          hw2reg_i[c].pending
        });
        KK_CH_BURST_ACTIVE: channel_read[c] = data_t'(hw2reg_i[c].burst_active);
        KK_CH_COUNT_ACTIVE: channel_read[c] = data_t'(hw2reg_i[c].count_active);
        KK_CH_COUNT_SHADOW: channel_read[c] = data_t'(config_q[c].count);
        KK_CH_BURST_SHADOW: channel_read[c] = data_t'(config_q[c].burst);
        KK_CH_OVERFLOWS: channel_read[c] = counter_value[c][0];
        KK_CH_BAD_PACKETS: channel_read[c] = counter_value[c][1];
        KK_CH_DROPPED: channel_read[c] = counter_value[c][2];
        KK_CH_READ_POINTER: channel_read[c] = hw2reg_i[c].read_ptr;
        KK_CH_COMMIT_POINTER: channel_read[c] = hw2reg_i[c].commit_ptr;
        KK_CH_SUPPRESSED: channel_read[c] = counter_value[c][3];
        default: channel_read[c] = '0;
      endcase
    end
  end

  assign mismatch_o = |cell_mismatch;

  // the view is padded to the largest build so that no index runs past the array
  always_comb begin
    channel_table = '0;
    channel_table[Channels-1:0] = channel_read;
  end

  assign hit_o  = channel_page && register_offset <= KK_CH_SUPPRESSED;
  assign read_o = channel_table[channel_index[KK_CH_W-1:0]];

  // every channel field fits in the low byte
  logic unused_wdata;
  assign unused_wdata = ^wdata_i[DataWidth-1:8];

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  for (genvar c = 0; c < Channels; c++) begin : g_check_channel
    a_burst_range :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n)
        config_q[c].burst >= 8'd1 && config_q[c].burst <= KK_BURST_RESET);

    a_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_vote_n) config_q[c].count != '0);
  end
`endif

endmodule

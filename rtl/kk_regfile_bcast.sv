module kk_regfile_bcast
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT
) (
    input  logic                                 clk_i,
    input  kk_rst_t                              rst_ni,
    input  logic                                 write_i,
    input  logic             [KK_REG_ADDR_W-1:0] addr_i,
    input  logic             [KK_REG_DATA_W-1:0] wdata_i,
    input  kk_bcast_hw2reg_t                     hw2reg_i,
    output kk_bcast_reg2hw_t                     reg2hw_o,
    output logic                                 hit_o,
    output logic             [KK_REG_DATA_W-1:0] read_o,
    output kk_reg_status_e                       status_o,
    output logic                                 mismatch_o
);

  localparam int unsigned DataWidth = KK_REG_DATA_W;
  localparam int unsigned Channels = CFG.channels;
  localparam int unsigned LengthWidth = KK_BCAST_LENGTH_W;
  localparam logic [LengthWidth-1:0] LengthMax = LengthWidth'(KK_BCAST_BYTES);
  localparam kk_launch_t LaunchMax = 4'(KK_BCAST_LAUNCH_MAX);
  localparam logic [KK_BCNT_W:0] OrbitLength = (KK_BCNT_W + 1)'(CFG.orbit_length);
  localparam logic [KK_MAX_CHANNELS-1:0] MaskValid = KK_MAX_CHANNELS'((64'd1 << Channels) - 1);
  localparam int unsigned Cells = 5;

  typedef logic [DataWidth-1:0] data_t;

  typedef struct packed {
    logic [KK_MAX_CHANNELS-1:0]   mask;
    logic [LengthWidth-1:0]       length;
    logic [KK_BCAST_REPEAT_W-1:0] repeat_count;
    kk_bcast_mode_e               mode;
    kk_bcnt_t                     bunch;
    kk_launch_t                   launch;
  } settings_t;

  typedef logic [KK_BCAST_BYTES-1:0][7:0] buffer_t;

  localparam settings_t SettingsReset = '{
      mask: '0,
      length: LengthWidth'(KK_BCAST_CONTROL_RESET),
      repeat_count: '0,
      mode: KK_BCAST_NOW,
      bunch: '0,
      launch: '0
  };

  settings_t                    settings_d;
  settings_t                    settings_q;
  buffer_t                      buffer_d;
  buffer_t                      buffer_q;
  logic                         abort_q;
  data_t                        sent_count;
  data_t                        refused_count;
  logic       [      Cells-1:0] cell_mismatch;

  logic                         data_page;
  logic       [            3:0] data_index;
  logic                         guarded;
  logic                         start_write;
  logic                         abort_now;
  logic                         refused_busy;
  logic                         refused_range;
  logic                         accepted;
  logic       [LengthWidth-1:0] length_written;
  kk_launch_t                   launch_written;

  // access decode
  // every write that could change a message in flight is refused while busy, except an abort
  assign data_page = addr_i[KK_REG_ADDR_W-1:4] == KK_ADDR_BCAST_DATA_BASE[KK_REG_ADDR_W-1:4];
  assign data_index = addr_i[3:0];
  assign guarded = data_page || (addr_i >= KK_ADDR_BCAST_CONTROL && addr_i <= KK_ADDR_BCAST_START);
  assign start_write = write_i && addr_i == KK_ADDR_BCAST_START;
  assign abort_now = start_write && wdata_i[KK_BCAST_START_ABORT] && hw2reg_i.busy;
  assign refused_busy = write_i && guarded && hw2reg_i.busy && !abort_now;
  assign refused_range = write_i && addr_i == KK_ADDR_BCAST_BUNCH && !hw2reg_i.busy &&
      {1'b0, wdata_i[KK_BCNT_W-1:0]} >= OrbitLength;
  assign accepted = write_i && !hw2reg_i.busy && !refused_range;

  always_comb begin
    status_o = KK_REG_OK;
    if (refused_busy) begin
      status_o = KK_REG_BUSY;
    end else if (refused_range) begin
      status_o = KK_REG_RANGE;
    end
  end

  // stored registers, clamped like the burst fields
  assign length_written = wdata_i[LengthWidth-1:0];
  assign launch_written = wdata_i[3:0];

  always_comb begin
    settings_d = settings_q;
    if (accepted) begin
      case (addr_i)
        KK_ADDR_BCAST_CONTROL: begin
          if (length_written == '0) begin
            settings_d.length = LengthWidth'(1);
          end else if (length_written > LengthMax) begin
            settings_d.length = LengthMax;
          end else begin
            settings_d.length = length_written;
          end
          settings_d.repeat_count = wdata_i[KK_BCAST_CTRL_REPEAT_LSB+:KK_BCAST_REPEAT_W];
          settings_d.mode = kk_bcast_mode_e'(wdata_i[KK_BCAST_CTRL_MODE]);
        end
        KK_ADDR_BCAST_BUNCH: settings_d.bunch = wdata_i[KK_BCNT_W-1:0];
        KK_ADDR_BCAST_LAUNCH:
        settings_d.launch = launch_written > LaunchMax ? LaunchMax : launch_written;
        KK_ADDR_BCAST_MASK_LOW: settings_d.mask[15:0] = wdata_i & MaskValid[15:0];
        KK_ADDR_BCAST_MASK_HIGH: settings_d.mask[31:16] = wdata_i & MaskValid[31:16];
        default: ;
      endcase
    end
  end

  kk_tmr_reg #(
      .T          (settings_t),
      .RESET_VALUE(SettingsReset)
  ) u_settings (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (settings_d),
      .q_o       (settings_q),
      .mismatch_o(cell_mismatch[0])
  );

  // message buffer, two bytes a register with the first in the high byte
  always_comb begin
    buffer_d = buffer_q;
    if (accepted && data_page) begin
      buffer_d[2*data_index]   = wdata_i[15:8];
      buffer_d[2*data_index+1] = wdata_i[7:0];
    end
  end

  kk_tmr_reg #(
      .T(buffer_t)
  ) u_buffer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (buffer_d),
      .q_o       (buffer_q),
      .mismatch_o(cell_mismatch[1])
  );

  // the abort acts in the cycle after its access, like a written core reset at its enable
  kk_tmr_reg #(
      .T(logic)
  ) u_abort (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (abort_now),
      .q_o       (abort_q),
      .mismatch_o(cell_mismatch[2])
  );

  // counters
  kk_tmr_counter #(
      .WIDTH    (DataWidth),
      .MAX_VALUE('1),
      .SATURATE (1'b1)
  ) u_sent (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (write_i && addr_i == KK_ADDR_BCAST_SENT),
      .load_i      (1'b0),
      .load_value_i('0),
      .inc_i       (hw2reg_i.sent),
      .q_o         (sent_count),
      .mismatch_o  (cell_mismatch[3])
  );

  kk_tmr_counter #(
      .WIDTH    (DataWidth),
      .MAX_VALUE('1),
      .SATURATE (1'b1)
  ) u_refused (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (write_i && addr_i == KK_ADDR_BCAST_REFUSED),
      .load_i      (1'b0),
      .load_value_i('0),
      .inc_i       (refused_busy || refused_range),
      .q_o         (refused_count),
      .mismatch_o  (cell_mismatch[4])
  );

  assign mismatch_o = |cell_mismatch;

  // broadcast view
  // the start leaves in the cycle of its access, so the unit is busy from the next cycle
  always_comb begin
    reg2hw_o = '0;
    reg2hw_o.buffer = buffer_q;
    reg2hw_o.mask = settings_q.mask;
    reg2hw_o.length = settings_q.length;
    reg2hw_o.repeat_count = settings_q.repeat_count;
    reg2hw_o.mode = settings_q.mode;
    reg2hw_o.bunch = settings_q.bunch;
    reg2hw_o.launch = settings_q.launch;
    reg2hw_o.start = start_write && wdata_i[KK_BCAST_START_GO] && !hw2reg_i.busy;
    reg2hw_o.abort_request = abort_q;
  end

  // read view
  always_comb begin
    hit_o  = 1'b1;
    read_o = '0;
    if (data_page) begin
      read_o = {buffer_q[2*data_index], buffer_q[2*data_index+1]};
    end else begin
      case (addr_i)
        KK_ADDR_BCAST_CONTROL: begin
          read_o[LengthWidth-1:0] = settings_q.length;
          read_o[KK_BCAST_CTRL_REPEAT_LSB+:KK_BCAST_REPEAT_W] = settings_q.repeat_count;
          read_o[KK_BCAST_CTRL_MODE] = settings_q.mode;
        end
        KK_ADDR_BCAST_BUNCH: read_o = data_t'(settings_q.bunch);
        KK_ADDR_BCAST_LAUNCH: read_o = data_t'(settings_q.launch);
        KK_ADDR_BCAST_MASK_LOW: read_o = settings_q.mask[15:0];
        KK_ADDR_BCAST_MASK_HIGH: read_o = settings_q.mask[31:16];
        KK_ADDR_BCAST_START: read_o = '0;
        KK_ADDR_BCAST_STATUS: begin
          read_o[KK_BCAST_STAT_BUSY] = hw2reg_i.busy;
          read_o[KK_BCAST_STAT_WAITING] = hw2reg_i.waiting;
          read_o[KK_BCAST_STAT_ABORTED] = hw2reg_i.aborted;
        end
        KK_ADDR_BCAST_SENT: read_o = sent_count;
        KK_ADDR_BCAST_REFUSED: read_o = refused_count;
        default: hit_o = 1'b0;
      endcase
    end
  end

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  a_stable_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) hw2reg_i.busy |=> $stable(
      settings_q
  ) && $stable(
      buffer_q
  ));

  a_fields_clamped :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      settings_q.length >= LengthWidth'(1) && settings_q.length <= LengthMax &&
      settings_q.launch <= LaunchMax && {1'b0, settings_q.bunch} < OrbitLength &&
      (settings_q.mask & ~MaskValid) == '0);

  a_start_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) reg2hw_o.start |-> !hw2reg_i.busy);

  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) !(refused_busy && refused_range));
`endif

endmodule

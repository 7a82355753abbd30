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

// bank array of the buffer manager, the one place that knows its hierarchy
`define KK_BANK_MEM(bank) dut.u_buf.g_bank[bank].u_sram.mem

// record-boundary input of the watchdog, the one place that knows its hierarchy
`define KK_WATCHDOG_BOUNDARY dut.u_monitor.boundary_i

module tb_top;

  import kk_pkg::*;
  import tb_pkg::*;

  localparam kk_cfg_t CFG = '{
      channels: `KK_CHANNELS,
      region_bytes: `KK_REGION,
      lock_count: `KK_LOCK,
      unlock_threshold: `KK_UNLOCK,
      unlock_window: `KK_WINDOW,
      orbit_length: KK_CFG_DEFAULT.orbit_length,
      max_burst: KK_CFG_DEFAULT.max_burst
  };
  localparam int Channels = CFG.channels;
  localparam int RegionWords = CFG.region_bytes / KK_WORD_BYTES;

  // 360 MHz, in the default time unit of 1 ps
  localparam int HalfPeriod = 1389;
  localparam int ResetCycles = 6;
  localparam int ResetSkew = 377;
  localparam int WatchdogSlack = 1000;
  localparam int FrameCycles = KK_FRAME_CYCLES;
  localparam int Receivers = 8;

  typedef struct packed {
    logic [31:0] cycle;
    logic [7:0]  kind;
    logic [23:0] arg;
  } action_t;

  localparam logic [7:0] ActFlip = 8'd1;
  localparam logic [7:0] ActRing = 8'd2;
  localparam logic [7:0] ActOpen = 8'd3;
  localparam logic [7:0] ActRollback = 8'd4;
  localparam logic [7:0] ActPrio = 8'd5;
  localparam logic [7:0] ActHold = 8'd6;

  logic                      clk_i;
  logic                      rst_ni;
  logic [Channels-1:0]       fe_valid_i;
  logic [Channels-1:0][7:0]  fe_data_i;
  logic [KK_UP_WORD_W-1:0]   up_data_o;
  logic                      up_frame_o;
  logic [KK_UP_WORD_W-1:0]   up_loop_i;
  logic [7:0]                dl_data_i;
  kk_fc_t                    fc_o;
  logic [11:0]               bcnt_o;
  logic [KK_DL_USER_W-1:0]   dl_user_o;
  logic                      dl_user_valid_o;
  logic                      dl_locked_o;
  logic                      seu_alarm_o;
  logic                      clk_mon_i;
  logic [Channels-1:0]       fe_cfg_o;
  logic                      checking;

  // the netlist is synthesized at the default configuration and takes no parameter
`ifdef KK_GATES
  kk_fel_top dut (
`else
  kk_fel_top #(
      .CFG(CFG)
  ) dut (
`endif
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .fe_valid_i(fe_valid_i),
      .fe_data_i(fe_data_i),
      .up_data_o(up_data_o),
      .up_frame_o(up_frame_o),
      .up_loop_i(up_loop_i),
      .dl_data_i(dl_data_i),
      .fc_o(fc_o),
      .bcnt_o(bcnt_o),
      .dl_user_o(dl_user_o),
      .dl_user_valid_o(dl_user_valid_o),
      .dl_locked_o(dl_locked_o),
      .seu_alarm_o(seu_alarm_o),
      .clk_mon_i(clk_mon_i),
      .fe_cfg_o(fe_cfg_o)
  );

  tb_fe_source #(
      .Channels(Channels)
  ) u_fe (
      .fe_valid(fe_valid_i),
      .fe_data(fe_data_i)
  );

  tb_dl_source u_dl (.dl_data(dl_data_i));

  tb_loop_source u_loop (.loop_data(up_loop_i));

  tb_clk_source u_clk (.clk_mon(clk_mon_i));

  tb_up_sink u_up (
      .clk(clk_i),
      .enable(checking),
      .up_data(up_data_o),
      .up_frame(up_frame_o)
  );

  tb_fc_monitor u_fc (
      .clk(clk_i),
      .enable(checking),
      .fc(fc_o),
      .user_valid(dl_user_valid_o),
      .user(dl_user_o)
  );

  tb_lock_monitor u_lock (
      .clk(clk_i),
      .enable(checking),
      .locked(dl_locked_o)
  );

  tb_bcnt_check #(
      .Orbit(CFG.orbit_length)
  ) u_bcnt (
      .clk(clk_i),
      .enable(checking),
      .bcnt(bcnt_o),
      .fc(fc_o)
  );

  tb_cfg_check #(
      .Channels(Channels)
  ) u_cfg (
      .clk(clk_i),
      .enable(checking),
      .fe_cfg(fe_cfg_o)
  );

  for (genvar r = 0; r < Receivers; r++) begin : g_receiver
    tb_fe_receiver #(
        .Lines(Channels),
        .Index(r)
    ) u_receiver (
        .fe_clk(clk_mon_i),
        .lines(fe_cfg_o)
    );
  end

  tb_upsets u_upsets ();

  // run settings
  string vec_dir;
  string out_dir;
  int unsigned seed;
  int reset_at;
  int upsets;
  int lock_target;
  int relock_target;
  int unlock_target;
  int relocks_min;
  int spread_target;
  string plan_path;

  logic [31:0] meta[MetaWords];
  action_t actions[];
  int next_action;
  int cycles;
  int end_cycle;
  int cycle;
  int slips[$];
  int first_phase;
  bit running;
  bit alarm_seen;
  logic alarm_last;
  bit alarm_check;
  int hold_end;
  int alarm_changes[$];
  logic alarm_values[$];

  initial begin
    clk_i = 1'b0;
    forever #(HalfPeriod) clk_i = ~clk_i;
  end

  // vectors
  task automatic load_meta();
    int fd;
    fd = open_vector(vec_dir, "meta.hex");
    for (int i = 0; i < MetaWords; i++) begin
      if ($fscanf(fd, "%h", meta[i]) != 1) short_vector("meta.hex", i, MetaWords);
    end
    close_vector(fd, "meta.hex", MetaWords);
    cycles = int'(meta[MetaCycles]);
    $display("vectors: %0d cycles, %0d frames, %0d fast-command and %0d lock events, %0d actions, seed %0d",
             cycles, meta[MetaFrames], meta[MetaFcEvents], meta[MetaLockEvents], meta[MetaActions],
             meta[MetaSeed]);
  endtask

  // front-end receivers: count and last cycle, then line, skew, setup and hold in ps, one receiver a line
  int receivers;

  task automatic load_receivers();
    int fd;
    int line_index;
    longint skew_ps;
    longint setup_ps;
    longint hold_ps;
    int limit;
    fd = open_vector(vec_dir, "rx.txt");
    if ($fscanf(fd, "%d %d", receivers, limit) != 2) short_vector("rx.txt", 0, 1);
    if (receivers < 0 || receivers > Receivers) $fatal(1, "rx.txt asks for %0d receivers of %0d", receivers, Receivers);
    for (int i = 0; i < receivers; i++) begin
      if ($fscanf(fd, "%d %d %d %d", line_index, skew_ps, setup_ps, hold_ps) != 4) begin
        short_vector("rx.txt", i + 1, receivers + 1);
      end
      configure_receiver(i, line_index, skew_ps, setup_ps, hold_ps, limit);
    end
    close_vector(fd, "rx.txt", receivers + 1);
  endtask

  task automatic configure_receiver(input int index, input int line_index, input longint skew_ps,
                                    input longint setup_ps, input longint hold_ps, input int limit);
    case (index)
      0: g_receiver[0].u_receiver.configure(line_index, skew_ps, setup_ps, hold_ps, seed, limit);
      1: g_receiver[1].u_receiver.configure(line_index, skew_ps, setup_ps, hold_ps, seed, limit);
      2: g_receiver[2].u_receiver.configure(line_index, skew_ps, setup_ps, hold_ps, seed, limit);
      3: g_receiver[3].u_receiver.configure(line_index, skew_ps, setup_ps, hold_ps, seed, limit);
      4: g_receiver[4].u_receiver.configure(line_index, skew_ps, setup_ps, hold_ps, seed, limit);
      5: g_receiver[5].u_receiver.configure(line_index, skew_ps, setup_ps, hold_ps, seed, limit);
      6: g_receiver[6].u_receiver.configure(line_index, skew_ps, setup_ps, hold_ps, seed, limit);
      default: g_receiver[7].u_receiver.configure(line_index, skew_ps, setup_ps, hold_ps, seed, limit);
    endcase
  endtask

  task automatic restart_receivers();
    g_receiver[0].u_receiver.restart();
    g_receiver[1].u_receiver.restart();
    g_receiver[2].u_receiver.restart();
    g_receiver[3].u_receiver.restart();
    g_receiver[4].u_receiver.restart();
    g_receiver[5].u_receiver.restart();
    g_receiver[6].u_receiver.restart();
    g_receiver[7].u_receiver.restart();
  endtask

  task automatic stop_receivers();
    g_receiver[0].u_receiver.stop();
    g_receiver[1].u_receiver.stop();
    g_receiver[2].u_receiver.stop();
    g_receiver[3].u_receiver.stop();
    g_receiver[4].u_receiver.stop();
    g_receiver[5].u_receiver.stop();
    g_receiver[6].u_receiver.stop();
    g_receiver[7].u_receiver.stop();
  endtask

  task automatic write_receivers(input string dir);
    g_receiver[0].u_receiver.write(dir);
    g_receiver[1].u_receiver.write(dir);
    g_receiver[2].u_receiver.write(dir);
    g_receiver[3].u_receiver.write(dir);
    g_receiver[4].u_receiver.write(dir);
    g_receiver[5].u_receiver.write(dir);
    g_receiver[6].u_receiver.write(dir);
    g_receiver[7].u_receiver.write(dir);
  endtask

  task automatic match_build(input int index, input int value, input string what);
    if (int'(meta[index]) != value) begin
      $fatal(1, "vectors were made for %s %0d, this build has %0d", what, meta[index], value);
    end
  endtask

  task automatic load_actions(input int count);
    int fd;
    action_t line;
    fd = open_vector(vec_dir, "act.hex");
    actions = new[count];
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h", line) != 1) short_vector("act.hex", i, count);
      if (!(line.kind inside {ActFlip, ActRing, ActOpen, ActRollback, ActPrio, ActHold})) begin
        $fatal(1, "act.hex line %0d has unknown kind %0d", i, line.kind);
      end
      if (i > 0 && line.cycle < actions[i-1].cycle) $fatal(1, "act.hex is not in cycle order at line %0d", i);
      actions[i] = line;
    end
    close_vector(fd, "act.hex", count);
  endtask

`ifdef KK_GATES
  localparam int ProgressCycles = 500;

  // A bank word of the netlist lies across two fakeram7_2048x39 macros of one row,
  // bits 0 to 38 in column 0 and the rest in column 1. The macro model holds the array.
  localparam int MacroWidth = 39;
  localparam int MacroDepth = 2048;

  task automatic flip_macro_bit(input int bank, input int row, input int bit_index);
    int column;
    int macro_bit;
    if (row >= MacroDepth) $fatal(1, "bank row %0d is past the one macro row of the netlist", row);
    column = bit_index / MacroWidth;
    macro_bit = bit_index % MacroWidth;
    case (bank * 2 + column)
      0: flip_word(dut.\u_buf.g_bank[0].u_sram.g_row[0].g_column[0].u_macro .mem[row], macro_bit);
      1: flip_word(dut.\u_buf.g_bank[0].u_sram.g_row[0].g_column[1].u_macro .mem[row], macro_bit);
      2: flip_word(dut.\u_buf.g_bank[1].u_sram.g_row[0].g_column[0].u_macro .mem[row], macro_bit);
      3: flip_word(dut.\u_buf.g_bank[1].u_sram.g_row[0].g_column[1].u_macro .mem[row], macro_bit);
      4: flip_word(dut.\u_buf.g_bank[2].u_sram.g_row[0].g_column[0].u_macro .mem[row], macro_bit);
      5: flip_word(dut.\u_buf.g_bank[2].u_sram.g_row[0].g_column[1].u_macro .mem[row], macro_bit);
      6: flip_word(dut.\u_buf.g_bank[3].u_sram.g_row[0].g_column[0].u_macro .mem[row], macro_bit);
      default: flip_word(dut.\u_buf.g_bank[3].u_sram.g_row[0].g_column[1].u_macro .mem[row], macro_bit);
    endcase
  endtask

  task automatic flip_word(ref logic [MacroWidth-1:0] word, input int bit_index);
    word[bit_index] = ~word[bit_index];
  endtask
`endif

  // bank actions
  task automatic flip_bank_bit(input int word, input int bit_index);
    int channel;
    int bank;
    int row;
    channel = word / RegionWords;
    bank = (word + channel) % KK_BANKS;
    row = word / KK_BANKS;
    if (channel >= Channels || bit_index >= KK_CODE_W) begin
      $fatal(1, "bank action out of range: word %0d bit %0d", word, bit_index);
    end
`ifdef KK_GATES
    flip_macro_bit(bank, row, bit_index);
`else
    case (bank)
      0: `KK_BANK_MEM(0)[row][bit_index] = ~`KK_BANK_MEM(0)[row][bit_index];
      1: `KK_BANK_MEM(1)[row][bit_index] = ~`KK_BANK_MEM(1)[row][bit_index];
      2: `KK_BANK_MEM(2)[row][bit_index] = ~`KK_BANK_MEM(2)[row][bit_index];
      default: `KK_BANK_MEM(3)[row][bit_index] = ~`KK_BANK_MEM(3)[row][bit_index];
    endcase
`endif
  endtask

  // register word actions: the bit is inverted in mid-cycle, so the word's decoder
  // sees it in this cycle and the edge that ends the cycle writes the word back
`ifndef KK_GATES
  kk_code_t open_flips[Channels];
  kk_code_t rollback_flips[Channels];
  event     word_flips;

  initial begin
    for (int c = 0; c < Channels; c++) begin
      open_flips[c] = '0;
      rollback_flips[c] = '0;
    end
  end

  for (genvar c = 0; c < Channels; c++) begin : g_word_flip
    always @(word_flips) begin
      if (open_flips[c] != '0) begin
        dut.g_channel[c].u_ingest.open_code_q = dut.g_channel[c].u_ingest.open_code_q ^ open_flips[c];
        open_flips[c] = '0;
      end
      if (rollback_flips[c] != '0) begin
        dut.g_channel[c].u_ingest.rollback_code_q =
            dut.g_channel[c].u_ingest.rollback_code_q ^ rollback_flips[c];
        rollback_flips[c] = '0;
      end
    end
  end
`endif

  task automatic flip_register_bit(input logic [7:0] kind, input int index, input int bit_index);
    if (bit_index >= KK_CODE_W) $fatal(1, "word action out of range: bit %0d", bit_index);
`ifdef KK_GATES
    $fatal(1, "word action of kind %0d needs the RTL, not the netlist", kind);
`else
    case (kind)
      ActRing: begin
        if (index >= KK_RING_WORDS) $fatal(1, "ring action out of range: word %0d", index);
        dut.u_readout.u_stage.u_ring.word_q[index][bit_index] =
            ~dut.u_readout.u_stage.u_ring.word_q[index][bit_index];
      end
      ActPrio: begin
        if (index >= KK_PRIO_DEPTH) $fatal(1, "priority action out of range: entry %0d", index);
        dut.u_sc.u_queue.code_q[index][bit_index] = ~dut.u_sc.u_queue.code_q[index][bit_index];
      end
      ActOpen: begin
        if (index >= Channels) $fatal(1, "open-word action out of range: channel %0d", index);
        open_flips[index][bit_index] = ~open_flips[index][bit_index];
      end
      default: begin
        if (index >= Channels) $fatal(1, "roll-back action out of range: channel %0d", index);
        rollback_flips[index][bit_index] = ~rollback_flips[index][bit_index];
      end
    endcase
`endif
  endtask

  // The watchdog's boundary input is held low from cycle now for the given cycles,
  // while the frame builder and the uplink go on untouched.
  task automatic hold_boundary(input int now, input int length);
    if (length <= 0 || hold_end >= 0) $fatal(1, "boundary hold of %0d cycles in cycle %0d", length, now);
`ifdef KK_GATES
    $fatal(1, "boundary hold needs the RTL, not the netlist");
`else
    force `KK_WATCHDOG_BOUNDARY = 1'b0;
`endif
    hold_end = now + length;
  endtask

  task automatic release_boundary();
`ifndef KK_GATES
    release `KK_WATCHDOG_BOUNDARY;
`endif
    hold_end = -1;
  endtask

  task automatic play_actions(input int now);
    bit registers;
    registers = 1'b0;
    if (hold_end == now) release_boundary();
    while (next_action < actions.size() && int'(actions[next_action].cycle) == now) begin
      if (actions[next_action].kind == ActHold) begin
        hold_boundary(now, int'(actions[next_action].arg));
      end else if (actions[next_action].kind == ActFlip) begin
        flip_bank_bit(int'(actions[next_action].arg[23:8]), int'(actions[next_action].arg[7:0]));
      end else begin
        flip_register_bit(actions[next_action].kind, int'(actions[next_action].arg[23:8]),
                          int'(actions[next_action].arg[7:0]));
        registers = 1'b1;
      end
      next_action++;
    end
`ifndef KK_GATES
    if (registers) ->word_flips;
`endif
  endtask

  // reset
  task automatic reset_outputs_quiet();
    check(CheckReset, !up_frame_o && up_data_o == '0 && fc_o == '0 && !dl_user_valid_o && fe_cfg_o == '1,
          $sformatf("outputs not quiet in reset: frame %0b data %h fc %h user valid %0b lines %h", up_frame_o,
                    up_data_o, fc_o, dl_user_valid_o, fe_cfg_o));
  endtask

  // The netlist starts from unknown register values, so every output is checked
  // in reset and in every cycle from the release of rst_ni to the end of a pass.
  // The user bits count only while they are valid.
  task automatic check_outputs_known(input int at);
    bit known;
    known = !$isunknown({up_data_o, up_frame_o, fc_o, bcnt_o, dl_user_valid_o, dl_locked_o, seu_alarm_o, fe_cfg_o})
        && !(dl_user_valid_o && $isunknown(dl_user_o));
    if (known) begin
      check(CheckKnown, 1'b1, "");
    end else begin
      check(CheckKnown, 1'b0, $sformatf(
            "cycle %0d: output unknown: frame %b data %h fc %h bcnt %h user %b/%h locked %b alarm %b lines %h",
            at, up_frame_o, up_data_o, fc_o, bcnt_o, dl_user_valid_o, dl_user_o, dl_locked_o, seu_alarm_o,
            fe_cfg_o));
    end
  endtask

  // Inputs go on with the vectors after a reset in mid-traffic, so the block must
  // ignore them until cycle 0. rst_ni is released in mid-cycle, and cycle 0
  // starts at the second rising edge after it.
  task automatic power_up(input int traffic_from);
    if (traffic_from < 0) begin
      u_fe.quiet();
      u_dl.quiet();
    end
    u_loop.quiet();
    u_clk.quiet();
    for (int i = 0; i < ResetCycles; i++) begin
      @(negedge clk_i);
      if (traffic_from >= 0) begin
        u_fe.drive(traffic_from + i);
        u_dl.drive(traffic_from + i);
      end
    end
    reset_outputs_quiet();
    check_outputs_known(-2);
    rst_ni = 1'b1;
    @(posedge clk_i);
    @(negedge clk_i);
    check_outputs_known(-1);
    if (traffic_from >= 0) begin
      u_fe.drive(traffic_from + ResetCycles);
      u_dl.drive(traffic_from + ResetCycles);
    end
    @(posedge clk_i);
  endtask

  // one pass over the vectors; a pass that is cut short ends with rst_ni asserted
  task automatic run_pass(input int stop_at, input int traffic_from);
    int last;
    last = (stop_at >= 0) ? stop_at : end_cycle;
    u_up.restart();
    u_fc.restart();
    u_lock.restart();
    u_bcnt.restart();
    u_cfg.restart();
    u_upsets.restart();
    u_loop.restart();
    next_action = 0;
    hold_end = -1;
    alarm_last = 1'b0;
    alarm_changes.delete();
    alarm_values.delete();
    power_up(traffic_from);
    u_clk.restart();
    restart_receivers();
    checking = 1'b1;
    for (cycle = 0; cycle < last; cycle++) begin
      @(negedge clk_i);
      check_outputs_known(cycle);
      u_up.sample(cycle);
      if (cycle < cycles) begin
        u_fc.sample(cycle);
        u_lock.sample(cycle);
        u_bcnt.sample(cycle);
        u_cfg.sample(cycle);
      end
      u_fe.drive(cycle);
      u_dl.drive(cycle);
      u_loop.drive(cycle, up_data_o);
      if (u_upsets.injected > 0 && seu_alarm_o) alarm_seen = 1'b1;
      if (seu_alarm_o !== alarm_last) begin
        alarm_changes.push_back(cycle);
        alarm_values.push_back(seu_alarm_o);
      end
      alarm_last = seu_alarm_o;
      play_actions(cycle);
      u_upsets.apply(cycle);
`ifdef KK_GATES
      if (cycle % ProgressCycles == 0) $display("cycle %0d of %0d", cycle, last);
`endif
      @(posedge clk_i);
    end
    checking = 1'b0;
    stop_receivers();
    if (hold_end >= 0) release_boundary();
    u_up.close(stop_at < 0);
    u_fc.close(last < cycles ? last : cycles);
    u_lock.close(last < cycles ? last : cycles);
    if (stop_at >= 0) begin
      @(negedge clk_i);
      u_fe.drive(stop_at);
      u_dl.drive(stop_at);
      #(ResetSkew) rst_ni = 1'b0;
      $display("rst_ni asserted in cycle %0d", stop_at);
      // the lines go high as rst_ni is asserted, well before the next clock edge
      #(ResetSkew);
      check(CheckReset, fe_cfg_o == '1, $sformatf("fe_cfg_o is %h just after rst_ni is asserted", fe_cfg_o));
    end
  endtask

  // figures
  task automatic figure(input string name, input string value, input string target, input bit ok);
    $display("FIGURE %s %s %s", name, value, target);
    check(CheckFigure, ok, $sformatf("%s is %s against %s", name, value, target));
  endtask

  task automatic report_figures();
    int first;
    int worst;
    int rise;
    int relocks;
    int spread;
    int unpaired;
    int unlocks;
    if (lock_target > 0) begin
      first = u_lock.first_rise_after(-1);
      if (first < 0) figure("lock_frames", "none", $sformatf("<=%0d", lock_target), 1'b0);
      else figure("lock_frames", frames_text(first), $sformatf("<=%0d", lock_target),
                  first <= lock_target * FrameCycles);
    end
    if (relock_target > 0) begin
      worst = -1;
      foreach (slips[i]) begin
        rise = u_lock.first_rise_after(slips[i]);
        if (rise < 0) worst = -2;
        else if (worst != -2 && rise - slips[i] > worst) worst = rise - slips[i];
      end
      if (worst < 0) figure("relock_frames", "none", $sformatf("<=%0d", relock_target), 1'b0);
      else figure("relock_frames", frames_text(worst), $sformatf("<=%0d", relock_target),
                  worst <= relock_target * FrameCycles);
      $display("slips in the stimulus: %0d", slips.size());
    end
    if (unlock_target >= 0) begin
      unlocks = u_lock.falls.size();
      figure("unlocks", $sformatf("%0d", unlocks), $sformatf("<=%0d", unlock_target), unlocks <= unlock_target);
    end
    if (spread_target >= 0) begin
      u_fc.latency_spread(spread, unpaired);
      relocks = (u_lock.rises.size() > 0) ? u_lock.rises.size() - 1 : 0;
      figure("fc_latency_spread", $sformatf("%0d", spread), $sformatf("<=%0d", spread_target),
             spread <= spread_target);
      if (unpaired > 0) $display("fast-command events without a shifted partner: %0d", unpaired);
      figure("relocks", $sformatf("%0d", relocks), $sformatf(">=%0d", relocks_min), relocks >= relocks_min);
    end
    if (upsets > 0) begin
      check(CheckAlarm, alarm_seen, "seu_alarm_o never rose after the first upset");
      figure("seu_changed", $sformatf("%0d", u_up.changed + u_fc.changed() + u_cfg.changed), "<=0",
             u_up.changed + u_fc.changed() + u_cfg.changed == 0);
      $display("upsets injected: %0d in %0d events over %0d sites", u_upsets.injected, u_upsets.events,
               u_upsets.site_count());
    end
  endtask

  // first pass of an upset test, which only draws the schedule for the model
  task automatic draw_upset_plan();
    int frames;
    seed   = int'(plusarg_int("SEED", 1));
    upsets = plusarg_int("UPSETS", 0);
    frames = plusarg_int("UPSET_FRAMES", 0);
    if (upsets <= 0 || frames <= 0) $fatal(1, "+UPSET_PLAN_ONLY needs +UPSETS=n and +UPSET_FRAMES=n");
    if (!$value$plusargs("UPSET_PLAN=%s", plan_path)) $fatal(1, "+UPSET_PLAN_ONLY needs +UPSET_PLAN=file");
    random_seed(seed);
    u_upsets.plan(upsets, frames * FrameCycles, plusarg_int("UPSET_UNIT", -1));
    u_upsets.write_plan(plan_path);
    $finish;
  endtask

  // cycles in which seu_alarm_o changed, for comparison with the model
  task automatic write_alarm_changes(input string dir);
    int fd;
    fd = $fopen({dir, "/alarm.txt"}, "w");
    if (fd == 0) $fatal(1, "cannot write %s/alarm.txt", dir);
    foreach (alarm_changes[i]) $fdisplay(fd, "%0d %b", alarm_changes[i], alarm_values[i]);
    $fclose(fd);
  endtask

  function automatic int plusarg_int(input string name, input int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // A falling edge is needed for the asynchronous reset to act on flops that
  // start from a random state, so rst_ni is asserted shortly after time zero.
  initial begin
    rst_ni   = 1'b1;
    checking = 1'b0;
    running  = 1'b0;
    #(ResetSkew) rst_ni = 1'b0;
    cycle   = -1;
    // In Verilator $finish takes effect at the end of the time step, so the
    // process stops here rather than go on without vectors.
    if ($test$plusargs("UPSET_PLAN_ONLY")) begin
      draw_upset_plan();
      wait (1'b0);
    end
    if (!$value$plusargs("VEC=%s", vec_dir)) $fatal(1, "+VEC=dir is required");
    if (!$value$plusargs("OUT=%s", out_dir)) out_dir = ".";
    seed          = int'(plusarg_int("SEED", 1));
    reset_at      = plusarg_int("RESET_AT", -1);
    upsets        = plusarg_int("UPSETS", 0);
    lock_target   = plusarg_int("LOCK_TARGET", 0);
    relock_target = plusarg_int("RELOCK_TARGET", 0);
    unlock_target = plusarg_int("UNLOCK_TARGET", -1);
    spread_target = plusarg_int("SPREAD_TARGET", -1);
    relocks_min   = plusarg_int("RELOCKS_MIN", 0);
    alarm_check   = plusarg_int("ALARM_CHECK", 0) != 0;
    random_seed(seed);

    load_meta();
    match_build(MetaChannels, CFG.channels, "channels");
    match_build(MetaRegion, CFG.region_bytes, "region bytes");
    match_build(MetaLockCount, CFG.lock_count, "lock count");
    match_build(MetaUnlockThreshold, CFG.unlock_threshold, "unlock threshold");
    match_build(MetaUnlockWindow, CFG.unlock_window, "unlock window");
    match_build(MetaOrbit, CFG.orbit_length, "orbit length");
    u_fe.load(vec_dir, cycles);
    u_dl.load(vec_dir, cycles);
    u_loop.load(vec_dir);
    u_clk.load(vec_dir);
    u_cfg.load(vec_dir);
    load_receivers();
    u_up.load(vec_dir, int'(meta[MetaFrames]));
    u_fc.load(vec_dir, int'(meta[MetaFcEvents]));
    u_lock.load(vec_dir, int'(meta[MetaLockEvents]));
    load_actions(int'(meta[MetaActions]));
    u_dl.find_slips(slips, first_phase);
    $display("downlink frames start at bit %0d of the stimulus", first_phase);
    end_cycle = u_up.last_frame_cycle();
    if (end_cycle < cycles) end_cycle = cycles;
    if (reset_at >= end_cycle) $fatal(1, "+RESET_AT=%0d is past the end of the vectors", reset_at);
    if (upsets > 0) u_upsets.plan(upsets, cycles, plusarg_int("UPSET_UNIT", -1));
    if (upsets > 0 && $value$plusargs("UPSET_PLAN=%s", plan_path)) u_upsets.check_plan(plan_path);

    running = 1'b1;
    if (reset_at >= 0) run_pass(reset_at, -1);
    run_pass(-1, reset_at >= 0 ? reset_at + 1 : -1);
    running = 1'b0;

    u_up.write(out_dir);
    write_receivers(out_dir);
    if (upsets > 0 || alarm_check) write_alarm_changes(out_dir);
    report_figures();
    report();
    $display("%0d passed, %0d failed", total_passed(), total_failed());
    if (total_failed() != 0) $fatal(1, "%0d checks failed", total_failed());
    $finish;
  end

  alarm_known :
  assert property (@(posedge clk_i) disable iff (!checking) !$isunknown(seu_alarm_o))
  else check(CheckAlarm, 1'b0, "assertion: seu_alarm_o unknown");

  // cycle watchdog
  initial begin
    int limit;
    wait (running);
    limit = 2 * (end_cycle + ResetCycles + 2) + WatchdogSlack;
    repeat (limit) @(posedge clk_i);
    if (running) $fatal(1, "watchdog: no end after %0d cycles", limit);
  end

endmodule

`include "tb_common.svh"

// the model's classes live with the testbench, and Verilator reports their members as unused
// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL
module tb_up_framer;

  import kk_pkg::*;

  localparam kk_cfg_t CFG = KK_CFG_DEFAULT;
  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned FRAME = KK_FRAME_CYCLES;
  localparam int unsigned PAYLOAD_BYTES = KK_UP_PAYLOAD_BYTES;
  localparam int unsigned PAYLOAD_BYTES_FEC8 = 18;
  localparam int unsigned LEAD = 16;
  localparam int unsigned LATEST_START = 8;
  localparam int unsigned SLOTS = KK_STAGE_BURSTS;
  localparam int unsigned QUEUE_DEPTH = KK_PRIO_DEPTH;
  localparam int unsigned MESSAGE_BYTES = KK_PRIO_MAX_BYTES;
  localparam int unsigned MAX_FRAMES = 8192;
  localparam int unsigned WATCHDOG_CYCLES = 1200000;
  localparam int unsigned UpsetBits = 512;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned COUNT_W = $clog2(KK_PRIO_DEPTH + 1);
  localparam int unsigned NUM_CELLS = 9;

  typedef logic [7:0] byte_t;

  // record kinds and marker reasons as the specification numbers them
  localparam byte_t KIND_IDLE = 8'd0;
  localparam byte_t KIND_DATA = 8'd1;
  localparam byte_t KIND_MARKER = 8'd2;
  localparam byte_t KIND_PRIO = 8'd3;
  localparam byte_t REASON_DED = 8'h01;
  localparam byte_t REASON_CHANNEL = 8'h02;
  localparam byte_t REASON_CORE = 8'h03;
  localparam byte_t MESSAGE_ANNOUNCE = 8'h03;

  // stimulus mix of one run, probabilities in parts per 1,000
  typedef struct {
    string       name;
    int unsigned frames;
    int unsigned stage;
    int unsigned short_burst;
    int unsigned start_flag;
    int unsigned ded;
    int unsigned several;
    int unsigned prio;
    int unsigned channel_marker;
    int unsigned mode_change;
    int unsigned core_clear;
    int unsigned core_clear_in_record;
    int unsigned upset;
    // code writes in parts per 10,000 cycles, and the code requested from the reset
    int unsigned code_change;
    bit          start_fec8;
  } profile_t;

  class staged_record;
    byte_t  kind;
    bit     flag;
    byte_t  offset;
    kk_ch_t channel;
    byte_t  data    [$];
  endclass

  class prio_message;
    int unsigned length;
    byte_t       data   [MESSAGE_BYTES];
    int unsigned cycle;
  endclass

  logic                           clk;
  kk_rst_t                        rst_n;
  logic                           frame_en;
  kk_up_mode_e                    mode_shadow;
  kk_up_mode_e                    up_mode;
  logic                           core_clear;
  kk_rec_head_t                   rec_head;
  kk_rec_pull_t                   rec_pull;
  kk_chm_t                        chm;
  logic                           chm_pop;
  logic                           prio_valid;
  logic           [  COUNT_W-1:0] prio_count;
  kk_prio_msg_t                   prio_msg;
  logic                           prio_pop;
  logic           [         47:0] loop_data;
  kk_payload_t                    payload;
  logic                           payload_valid;
  kk_saved_t                      saved;
  logic                           boundary;
  logic                           mismatch;
  kk_up_code_e                    requested;
  kk_code_state_t                 code_state;
  logic                           announce_valid;
  kk_up_code_e                    announce_code;
  kk_frame_num_t                  announce_switch;
  kk_up_code_e                    payload_code;
  logic                           code_mismatch;

  // bus models of the staging slots, the marker list and the priority queue
  staged_record                   stage_list             [         $];
  int unsigned                    stage_taken;
  bit                             mark_pending           [  CHANNELS];
  logic           [         15:0] mark_dropped           [  CHANNELS];
  prio_message                    queue                  [         $];

  // reference model of the record stream
  staged_record                   model_stage            [         $];
  prio_message                    model_prio             [         $];
  bit                             model_mark             [  CHANNELS];
  logic           [         15:0] model_dropped          [  CHANNELS];
  byte_t                          flight_byte            [         $];
  bit                             flight_payload         [         $];
  byte_t                          flight_kind;
  int unsigned                    core_next;
  kk_saved_t                      model_saved;
  bit                             prbs_running;
  bit                             prbs_history           [         $];

  // reference model of the code schedule
  bit                             model_code;
  bit                             model_pending;
  bit                             model_pending_code;
  logic           [         15:0] model_switch;
  bit                             model_announce;
  bit                             model_announce_code;
  logic           [         15:0] model_announce_switch;
  int unsigned                    model_announce_from;
  kk_up_mode_e                    model_mode;
  bit                             model_disturbed;
  bit                             requested_driven;
  bit                             expected_code          [MAX_FRAMES];
  kk_code_state_t                 expected_state         [MAX_FRAMES];
  kk_up_mode_e                    expected_mode          [MAX_FRAMES];

  kk_payload_t                    expected               [MAX_FRAMES];
  kk_saved_t                      expected_saved         [MAX_FRAMES];
  bit                             expected_bound         [MAX_FRAMES];
  bit                             record_frame           [MAX_FRAMES];

  int unsigned                    passed;
  int unsigned                    failed;
  int unsigned                    cycle_total;
  int unsigned                    mismatch_cycles;
  int unsigned                    upsets;
  bit                             in_reset;
  bit                             upsets_on;
  logic           [UpsetBits-1:0] upset_value;

  // coverage of the stimulus, checked at the end
  int unsigned                    seen_payloads;
  int unsigned                    seen_data;
  int unsigned                    seen_flags;
  int unsigned                    seen_ded;
  int unsigned                    seen_prio;
  int unsigned                    seen_double_prio;
  int unsigned                    seen_channel_markers;
  int unsigned                    seen_core_markers;
  int unsigned                    seen_clear_in_data;
  int unsigned                    seen_clear_in_prio;
  int unsigned                    seen_saved;
  int unsigned                    seen_prbs;
  int unsigned                    seen_loopback;
  int unsigned                    seen_no_boundary;
  int unsigned                    seen_resets;
  int unsigned                    seen_fec8;
  int unsigned                    seen_switches;
  int unsigned                    seen_span;
  int unsigned                    seen_announce;
  int unsigned                    seen_announce_first;
  int unsigned                    seen_announce_wait;
  int unsigned                    late_announcements;
  int unsigned                    seen_pending_write;
  int unsigned                    seen_second_change;
  int unsigned                    seen_pending_rewrite;
  int unsigned                    seen_mode_held;
  int unsigned                    seen_mode_after_switch;
  int unsigned                    seen_outside;
  int unsigned                    seen_prbs_fec8;
  int unsigned                    seen_loop_fec8;
  int unsigned                    seen_reset_pending;
  int unsigned                    seen_clear_pending;
  int unsigned                    seen_wrap;

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  always @(posedge clk) begin
    cycle_total <= cycle_total + 1;
    if (cycle_total > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
    if (mismatch) begin
      mismatch_cycles <= mismatch_cycles + 1;
    end
  end

  kk_up_framer #(
      .CFG(CFG)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .frame_en_i       (frame_en),
      .up_mode_i        (up_mode),
      .core_clear_i     (core_clear),
      .rec_head_i       (rec_head),
      .rec_pull_o       (rec_pull),
      .chm_i            (chm),
      .chm_pop_o        (chm_pop),
      .prio_valid_i     (prio_valid),
      .prio_count_i     (prio_count),
      .prio_msg_i       (prio_msg),
      .prio_pop_o       (prio_pop),
      .loop_data_i      (loop_data),
      .code_state_i     (code_state),
      .announce_valid_i (announce_valid),
      .announce_code_i  (announce_code),
      .announce_switch_i(announce_switch),
      .payload_o        (payload),
      .payload_valid_o  (payload_valid),
      .payload_code_o   (payload_code),
      .saved_o          (saved),
      .boundary_o       (boundary),
      .mismatch_o       (mismatch)
  );

  kk_up_code #(
      .CFG(CFG)
  ) u_code (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .frame_en_i       (frame_en),
      .requested_i      (requested),
      .mode_shadow_i    (mode_shadow),
      .state_o          (code_state),
      .mode_o           (up_mode),
      .announce_valid_o (announce_valid),
      .announce_code_o  (announce_code),
      .announce_switch_o(announce_switch),
      .mismatch_o       (code_mismatch)
  );

  task automatic report_failure(input string message);
    failed++;
    if (failed <= MAX_REPORTS) begin
      $display("FAIL cycle %0d: %s", cycle_total, message);
    end
  endtask

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      report_failure(message);
    end
  endtask

  function automatic bit chance(input int unsigned parts);
    return $urandom_range(999) < parts;
  endfunction

  // crc-8, polynomial 0x07, initial value 0xff
  function automatic byte_t crc8(input byte_t data[$]);
    byte_t crc;
    crc = 8'hFF;
    foreach (data[i]) begin
      crc ^= data[i];
      for (int k = 0; k < 8; k++) begin
        crc = crc[7] ? byte_t'({crc[6:0], 1'b0} ^ 8'h07) : byte_t'({crc[6:0], 1'b0});
      end
    end
    return crc;
  endfunction

  // reference model

  function automatic void model_clear();
    model_stage.delete();
    model_prio.delete();
    flight_byte.delete();
    flight_payload.delete();
    flight_kind = KIND_IDLE;
    core_next = CHANNELS;
    model_saved = '0;
    prbs_running = 1'b0;
    prbs_history.delete();
    model_code = 1'b0;
    model_pending = 1'b0;
    model_pending_code = 1'b0;
    model_switch = '0;
    model_announce = 1'b0;
    model_announce_code = 1'b0;
    model_announce_switch = '0;
    model_announce_from = 0;
    model_mode = KK_MODE_RECORDS;
    model_disturbed = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      model_mark[c] = 1'b0;
      model_dropped[c] = '0;
    end
  endfunction

  function automatic void model_begin(input byte_t kind, input bit flag, input int unsigned channel,
                                      input byte_t offset, input byte_t data[$]);
    byte_t header[$];
    header.push_back({kind[1:0], flag, 5'(channel)});
    header.push_back(byte_t'(data.size()));
    if (flag) begin
      header.push_back(offset);
    end
    header.push_back(crc8(header));
    foreach (header[i]) begin
      flight_byte.push_back(header[i]);
      flight_payload.push_back(1'b0);
    end
    foreach (data[i]) begin
      flight_byte.push_back(data[i]);
      flight_payload.push_back(1'b1);
    end
    flight_kind = kind;
  endfunction

  // the code schedule at enable n, with the payload mode it holds
  function automatic void model_schedule(input int unsigned frame, input bit requested_code,
                                         input kk_up_mode_e shadow);
    logic        [15:0] number;
    bit                 record;
    bit                 switched;
    int unsigned        slot;
    number = 16'(frame);
    slot = frame % MAX_FRAMES;
    switched = 1'b0;
    if (model_pending && model_switch == number) begin
      model_code = model_pending_code;
      model_pending = 1'b0;
      switched = 1'b1;
      seen_switches++;
      if (flight_byte.size() > 0 && flight_kind != KIND_IDLE) seen_span++;
      if (shadow != model_mode) seen_mode_after_switch++;
      if (model_disturbed && requested_code == model_code) seen_pending_rewrite++;
    end
    if (model_pending) begin
      if (shadow != model_mode) seen_mode_held++;
      if (requested_code != model_pending_code) begin
        model_disturbed = 1'b1;
        seen_pending_write++;
      end
    end else begin
      model_mode = shadow;
      model_disturbed = 1'b0;
    end
    record = model_mode == KK_MODE_RECORDS || model_mode == KK_MODE_RESERVED;
    if (!model_pending && !record && requested_code != model_code) seen_outside++;
    if (!model_pending && record && requested_code != model_code) begin
      if (switched) seen_second_change++;
      model_pending = 1'b1;
      model_pending_code = requested_code;
      model_switch = number + 16'(LEAD);
      model_announce = 1'b1;
      model_announce_code = requested_code;
      model_announce_switch = model_switch;
      model_announce_from = frame + 1;
    end
    expected_state[slot].frame_number = number;
    expected_state[slot].code = kk_up_code_e'(model_code);
    expected_state[slot].pending = model_pending;
    expected_state[slot].pending_code = kk_up_code_e'(model_pending && model_pending_code);
    expected_state[slot].switch_frame = model_pending ? model_switch : 16'h0000;
    expected_mode[slot] = model_mode;
    expected_code[slot] = model_code;
    if (model_code) seen_fec8++;
    if (frame >= 65536 && number == 16'h0000) seen_wrap++;
  endfunction

  // the payload of enable n, from the state the model holds at that enable
  function automatic void model_payload(input int unsigned frame, input kk_up_mode_e mode,
                                        input bit clear, input logic [47:0] loop_value,
                                        input int unsigned enable_cycle);
    byte_t              bytes         [$];
    byte_t              data          [$];
    int unsigned        available;
    int unsigned        boundaries;
    int unsigned        prio_here;
    int unsigned        payload_bytes;
    int unsigned        slot;
    logic        [15:0] number;
    kk_payload_t        value;

    slot = frame % MAX_FRAMES;
    number = 16'(frame);
    payload_bytes = model_code ? PAYLOAD_BYTES_FEC8 : PAYLOAD_BYTES;
    value = '0;

    if (clear) begin
      if (flight_kind == KIND_DATA || flight_kind == KIND_MARKER) begin
        if (flight_kind == KIND_DATA && flight_byte.size() > 2) seen_clear_in_data++;
        foreach (flight_byte[i]) begin
          if (flight_payload[i]) flight_byte[i] = 8'h00;
        end
      end else if (flight_kind == KIND_PRIO && flight_byte.size() > 0) begin
        seen_clear_in_prio++;
      end
      if (model_pending || model_announce) seen_clear_pending++;
      core_next   = 0;
      model_saved = '0;
      model_stage.delete();
      for (int c = 0; c < CHANNELS; c++) model_mark[c] = 1'b0;
    end

    boundaries = 0;
    prio_here = 0;
    record_frame[slot] = 1'b0;
    if (mode == KK_MODE_PRBS) begin
      if (!prbs_running) begin
        prbs_history.delete();
        repeat (31) prbs_history.push_back(1'b1);
      end
      prbs_running = 1'b1;
      for (int i = 0; i < 8 * payload_bytes; i++) begin
        bit b;
        b = prbs_history[prbs_history.size()-31] ^ prbs_history[prbs_history.size()-28];
        prbs_history.push_back(b);
        prbs_history.pop_front();
        value[8*PAYLOAD_BYTES-1-i] = b;
      end
      seen_prbs++;
      if (model_code) seen_prbs_fec8++;
    end else if (mode == KK_MODE_LOOPBACK) begin
      prbs_running = 1'b0;
      value[8*PAYLOAD_BYTES-1-:48] = loop_value;
      seen_loopback++;
      if (model_code) seen_loop_fec8++;
    end else begin
      prbs_running = 1'b0;
      record_frame[slot] = 1'b1;
      available = 0;
      foreach (model_prio[i]) begin
        if (model_prio[i].cycle < enable_cycle) available++;
      end
      while (bytes.size() < payload_bytes) begin
        if (flight_byte.size() > 0) begin
          bytes.push_back(flight_byte.pop_front());
          void'(flight_payload.pop_front());
          continue;
        end
        boundaries++;
        data.delete();
        if (model_announce && frame >= model_announce_from) begin
          model_announce = 1'b0;
          if (16'(model_announce_switch - number) < 16'(LATEST_START)) late_announcements++;
          if (frame > model_announce_from) seen_announce_wait++;
          data = '{
              MESSAGE_ANNOUNCE,
              byte_t'(model_announce_code),
              model_announce_switch[15:8],
              model_announce_switch[7:0],
              number[15:8],
              number[7:0]
          };
          model_begin(KIND_PRIO, 1'b0, 0, 8'h00, data);
          if (model_stage.size() > 0) begin
            model_saved.valid   = 1'b1;
            model_saved.channel = model_stage[0].channel;
          end
          if (core_next < CHANNELS || available > 0) seen_announce_first++;
          seen_announce++;
        end else if (core_next < CHANNELS) begin
          data = '{REASON_CORE, 8'h00, 8'h00};
          model_begin(KIND_MARKER, 1'b0, core_next, 8'h00, data);
          core_next++;
          seen_core_markers++;
        end else if (available > 0) begin
          prio_message message;
          message = model_prio.pop_front();
          available--;
          for (int i = 0; i < message.length; i++) data.push_back(message.data[i]);
          model_begin(KIND_PRIO, 1'b0, 0, 8'h00, data);
          if (model_stage.size() > 0) begin
            model_saved.valid   = 1'b1;
            model_saved.channel = model_stage[0].channel;
            seen_saved++;
          end
          prio_here++;
          seen_prio++;
        end else if (lowest_mark() >= 0) begin
          int channel;
          channel = lowest_mark();
          model_mark[channel] = 1'b0;
          data = '{REASON_CHANNEL, model_dropped[channel][15:8], model_dropped[channel][7:0]};
          model_begin(KIND_MARKER, 1'b0, channel, 8'h00, data);
          seen_channel_markers++;
        end else if (model_stage.size() > 0) begin
          staged_record record;
          record = model_stage.pop_front();
          model_begin(record.kind, record.flag, 32'(record.channel), record.offset, record.data);
          model_saved = '0;
          if (record.kind == KIND_DATA) seen_data++;
          if (record.flag) seen_flags++;
          if (record.kind == KIND_MARKER) seen_ded++;
        end else begin
          model_begin(KIND_IDLE, 1'b0, 0, 8'h00, data);
        end
      end
      for (int i = 0; i < payload_bytes; i++) begin
        value[8*(PAYLOAD_BYTES-1-i)+:8] = bytes[i];
      end
      if (prio_here >= 2) seen_double_prio++;
      if (boundaries == 0) seen_no_boundary++;
    end
    expected[slot] = value;
    expected_saved[slot] = model_saved;
    expected_bound[slot] = boundaries != 0;
  endfunction

  function automatic int lowest_mark();
    for (int c = 0; c < CHANNELS; c++) begin
      if (model_mark[c]) return c;
    end
    return -1;
  endfunction

  // bus models

  function automatic void models_clear();
    stage_list.delete();
    stage_taken = 0;
    queue.delete();
    for (int c = 0; c < CHANNELS; c++) begin
      mark_pending[c] = 1'b0;
      mark_dropped[c] = '0;
    end
  endfunction

  function automatic kk_rec_head_t head_view();
    kk_rec_head_t head;
    head = kk_rec_head_t'({$urandom, $urandom});
    head.valid = 1'b0;
    if (stage_list.size() > 0) begin
      staged_record record;
      record = stage_list[0];
      head.valid = 1'b1;
      head.kind = kk_rec_kind_e'(record.kind[1:0]);
      head.channel = record.channel;
      head.start_flag = record.flag;
      head.start_offset = record.offset;
      head.length = byte_t'(record.data.size());
      for (int k = 0; k < 4; k++) begin
        if (stage_taken + k < record.data.size()) begin
          head.bytes[31-8*k-:8] = record.data[stage_taken+k];
        end
      end
    end
    return head;
  endfunction

  function automatic kk_chm_t mark_view();
    kk_chm_t view;
    view = kk_chm_t'($urandom);
    view.valid = 1'b0;
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (mark_pending[c]) begin
        view.valid   = 1'b1;
        view.channel = kk_ch_t'(c);
        view.dropped = mark_dropped[c];
      end
    end
    return view;
  endfunction

  function automatic kk_prio_msg_t message_view();
    kk_prio_msg_t view;
    for (int i = 0; i < MESSAGE_BYTES; i++) view.bytes[i] = byte_t'($urandom);
    view.length = 5'($urandom);
    if (queue.size() > 0) begin
      view.length = 5'(queue[0].length);
      for (int i = 0; i < MESSAGE_BYTES; i++) view.bytes[i] = queue[0].data[i];
    end
    return view;
  endfunction

  task automatic drive_views();
    rec_head <= head_view();
    chm <= mark_view();
    prio_valid <= queue.size() > 0;
    prio_count <= COUNT_W'(queue.size());
    prio_msg <= message_view();
  endtask

  // what the design took in the cycle that just ended
  task automatic apply_handshakes(input int unsigned cycle);
    if (rec_pull.take != '0 || rec_pull.done) begin
      if (stage_list.size() == 0) begin
        report_failure($sformatf("pull with no staged record in cycle %0d", cycle));
      end else begin
        int unsigned left;
        left = stage_list[0].data.size() - stage_taken;
        if (32'(rec_pull.take) > left) begin
          report_failure($sformatf("pull of %0d bytes with %0d left", rec_pull.take, left));
        end else begin
          stage_taken += 32'(rec_pull.take);
          left -= 32'(rec_pull.take);
          check(rec_pull.done == (left == 0), $sformatf(
                "done %0b with %0d bytes left in cycle %0d", rec_pull.done, left, cycle));
          if (rec_pull.done) begin
            void'(stage_list.pop_front());
            stage_taken = 0;
          end
        end
      end
    end
    if (chm_pop) begin
      kk_chm_t view;
      view = mark_view();
      if (!view.valid) begin
        report_failure("marker pop with none pending");
      end else begin
        mark_pending[32'(view.channel)] = 1'b0;
      end
    end
    if (prio_pop) begin
      if (queue.size() == 0) begin
        report_failure("priority pop on an empty queue");
      end else begin
        void'(queue.pop_front());
      end
    end
  endtask

  // stimulus

  function automatic staged_record new_record(input profile_t profile);
    staged_record record;
    int unsigned  length;
    record = new();
    record.kind = KIND_DATA;
    record.channel = kk_ch_t'($urandom_range(CHANNELS - 1));
    if (chance(profile.short_burst)) begin
      length = $urandom_range(1, 6);
    end else if (chance(300)) begin
      length = CFG.max_burst;
    end else begin
      length = $urandom_range(1, CFG.max_burst);
    end
    for (int i = 0; i < length; i++) record.data.push_back(byte_t'($urandom));
    record.flag   = chance(profile.start_flag);
    record.offset = record.flag ? byte_t'($urandom_range(length - 1)) : 8'h00;
    return record;
  endfunction

  function automatic staged_record new_ded_marker(input kk_ch_t channel);
    staged_record record;
    logic [15:0] dropped;
    record = new();
    record.kind = KIND_MARKER;
    record.channel = channel;
    record.flag = 1'b0;
    record.offset = 8'h00;
    dropped = 16'($urandom);
    record.data = '{REASON_DED, dropped[15:8], dropped[7:0]};
    return record;
  endfunction

  function automatic void add_record(input staged_record record);
    stage_list.push_back(record);
    model_stage.push_back(record);
  endfunction

  // slots are taken from the grant until the record and its marker are done
  function automatic int unsigned slots_used();
    int unsigned used;
    used = 0;
    foreach (stage_list[i]) begin
      if (stage_list[i].kind == KIND_DATA || i == 0 || stage_list[i-1].kind != KIND_DATA ||
          stage_list[i-1].channel != stage_list[i].channel) begin
        used++;
      end
    end
    return used;
  endfunction

  function automatic void add_staged(input profile_t profile);
    int unsigned grants;
    grants = chance(profile.several) ? $urandom_range(1, SLOTS) : 1;
    for (int g = 0; g < grants; g++) begin
      if (slots_used() < SLOTS && chance(profile.stage)) begin
        staged_record record;
        record = new_record(profile);
        if (chance(profile.ded / 2)) begin
          // a burst cut to zero bytes sends its marker alone
          add_record(new_ded_marker(record.channel));
        end else begin
          add_record(record);
          if (chance(profile.ded)) add_record(new_ded_marker(record.channel));
        end
      end
    end
  endfunction

  function automatic void add_channel_markers(input profile_t profile);
    int unsigned count;
    count = chance(profile.several) ? $urandom_range(1, 4) : 1;
    for (int m = 0; m < count; m++) begin
      if (chance(profile.channel_marker)) begin
        int unsigned channel;
        channel = $urandom_range(CHANNELS - 1);
        if (!mark_pending[channel] && !model_mark[channel]) begin
          logic [15:0] dropped;
          dropped = 16'($urandom);
          mark_pending[channel] = 1'b1;
          mark_dropped[channel] = dropped;
          model_mark[channel] = 1'b1;
          model_dropped[channel] = dropped;
        end
      end
    end
  endfunction

  function automatic void push_message(input int unsigned cycle);
    prio_message message;
    message = new();
    case ($urandom_range(
        3
    ))
      0: message.length = KK_STATUS_BYTES;
      1: message.length = KK_REPLY_BYTES;
      default: message.length = $urandom_range(1, MESSAGE_BYTES);
    endcase
    for (int i = 0; i < MESSAGE_BYTES; i++) message.data[i] = byte_t'($urandom);
    message.cycle = cycle;
    queue.push_back(message);
    model_prio.push_back(message);
  endfunction

  function automatic kk_up_mode_e pick_mode(input kk_up_mode_e current, input profile_t profile);
    if (!chance(profile.mode_change)) return current;
    case ($urandom_range(
        5
    ))
      0: return KK_MODE_PRBS;
      1: return KK_MODE_LOOPBACK;
      2: return KK_MODE_RESERVED;
      default: return KK_MODE_RECORDS;
    endcase
  endfunction

  // upsets

  task automatic inject_upset();
    int unsigned target;
    int unsigned copy;
    int unsigned bit_index;
    target = $urandom_range(NUM_CELLS - 1);
    copy = $urandom_range(2);
    bit_index = $urandom;
    upsets++;
    // the upset value is held at the widest cell's width and cut to each copy by the force
    // verilator lint_off WIDTHTRUNC
    case (target)
      0: `TB_COPY_UPSET(u_dut.u_state, copy, bit_index, @(posedge clk))
      1: `TB_COPY_UPSET(u_dut.u_payload, copy, bit_index, @(posedge clk))
      2: `TB_COPY_UPSET(u_dut.u_prbs, copy, bit_index, @(posedge clk))
      3: `TB_COPY_UPSET(u_dut.u_step.u_reg, copy, bit_index, @(posedge clk))
      4: `TB_COPY_UPSET(u_dut.u_records.u_record, copy, bit_index, @(posedge clk))
      5: `TB_COPY_UPSET(u_dut.u_records.u_inner, copy, bit_index, @(posedge clk))
      6: `TB_COPY_UPSET(u_dut.u_records.u_announce, copy, bit_index, @(posedge clk))
      7: `TB_COPY_UPSET(u_code.u_schedule, copy, bit_index, @(posedge clk))
      default: `TB_COPY_UPSET(u_dut.u_records.u_control, copy, bit_index, @(posedge clk))
    endcase
    // verilator lint_on WIDTHTRUNC
  endtask

  int unsigned upset_parts;

  always @(posedge clk) begin
    if (upsets_on && !in_reset && $urandom_range(9999) < upset_parts) begin
      inject_upset();
    end
  end

  // one run from reset

  task automatic run(input profile_t profile);
    int unsigned        end_cycle;
    kk_up_mode_e        mode;
    bit                 clear_next;
    bit                 clear_now;
    logic        [47:0] loop_value;

    // asynchronous reset at a random point in a cycle
    // the delay is at least one time unit, so the zero-delay scheduling is never needed
    // verilator lint_off ZERODLY
    #($urandom_range(1, 2 * HALF_PERIOD - 1));
    // verilator lint_on ZERODLY
    rst_n = '0;
    in_reset = 1'b1;
    seen_resets++;
    repeat ($urandom_range(
        2, 10
    )) begin
      @(posedge clk);
      check(!payload_valid && rec_pull == '0 && !chm_pop && !prio_pop, "outputs active in reset");
    end
    if (model_pending || model_announce) seen_reset_pending++;
    models_clear();
    model_clear();

    // cycle 0 inputs, applied with the release
    mode = KK_MODE_RECORDS;
    loop_value = 48'({$urandom, $urandom});
    clear_next = 1'b0;
    clear_now = 1'b0;
    rst_n <= '1;
    in_reset = 1'b0;
    upsets_on = profile.upset != 0;
    upset_parts = profile.upset;
    frame_en <= 1'b1;
    core_clear <= 1'b0;
    mode_shadow <= mode;
    loop_data <= loop_value;
    requested_driven = profile.start_fec8;
    requested <= kk_up_code_e'(requested_driven);
    drive_views();

    end_cycle = FRAME * profile.frames + $urandom_range(2 * FRAME);
    for (int unsigned cycle = 0; cycle < end_cycle; cycle++) begin
      int unsigned frame;
      @(posedge clk);

      // outputs of this cycle
      frame = cycle / FRAME;
      if (cycle >= FRAME && cycle % FRAME == 0) begin
        int unsigned built;
        built = (frame - 1) % MAX_FRAMES;
        check(payload_code == kk_up_code_e'(expected_code[built]), $sformatf(
              "%s payload %0d code %0d, expected %0d",
              profile.name,
              frame - 1,
              payload_code,
              expected_code[built]
              ));
        check(payload_valid, $sformatf("payload %0d not valid in cycle %0d", built, cycle));
        check(payload == expected[built], $sformatf(
              "%s payload %0d: got %h, expected %h", profile.name, built, payload, expected[built]
              ));
        check(saved == expected_saved[built], $sformatf(
              "payload %0d saved channel %0b/%0d, expected %0b/%0d",
              built,
              saved.valid,
              saved.channel,
              expected_saved[built].valid,
              expected_saved[built].channel
              ));
        check(boundary == expected_bound[built], $sformatf(
              "payload %0d boundary %0b, expected %0b", built, boundary, expected_bound[built]
              ));
        seen_payloads++;
      end else if (payload_valid) begin
        report_failure($sformatf("payload valid in cycle %0d", cycle));
      end
      if (cycle % FRAME == 1) begin
        check(up_mode == expected_mode[frame%MAX_FRAMES], $sformatf(
              "%s enable %0d active mode %0d, expected %0d",
              profile.name,
              frame,
              up_mode,
              expected_mode[frame%MAX_FRAMES]
              ));
        check(code_state == expected_state[frame%MAX_FRAMES], $sformatf(
              "%s enable %0d code state %h, expected %h",
              profile.name,
              frame,
              code_state,
              expected_state[frame%MAX_FRAMES]
              ));
      end
      if (cycle % FRAME != 0 && boundary) begin
        report_failure($sformatf("boundary outside an enable in cycle %0d", cycle));
      end
      if (cycle % FRAME == 0 || !record_frame[frame%MAX_FRAMES]) begin
        if (rec_pull != '0 || chm_pop || prio_pop) begin
          report_failure($sformatf("handshake outside a record build in cycle %0d", cycle));
        end
      end
      apply_handshakes(cycle);

      // stimulus placed at the end of this cycle
      if (chance(profile.prio) && queue.size() < QUEUE_DEPTH) begin
        push_message(cycle);
      end
      if (chance(50)) begin
        loop_value = 48'({$urandom, $urandom});
      end
      if (cycle % FRAME == 0) begin
        // what becomes ready at enable n is seen by payload n
        // a core clear empties the slots and the marker list, and nothing is granted with it
        clear_now = clear_next;
        if (clear_now) begin
          stage_list.delete();
          stage_taken = 0;
          for (int c = 0; c < CHANNELS; c++) mark_pending[c] = 1'b0;
        end else begin
          add_staged(profile);
          add_channel_markers(profile);
        end
        model_schedule(frame, requested_driven, mode);
        model_payload(frame, model_mode, clear_now, loop_value, cycle);
      end
      // a shadow write may land in any cycle, the enable's own included
      if ($urandom_range(FRAME - 1) == 0) begin
        mode = pick_mode(mode, profile);
      end
      if (cycle % FRAME == FRAME - 1) begin
        clear_next = chance(profile.core_clear) || (flight_kind == KIND_DATA && flight_byte.size() >
                                                    8 && chance(profile.core_clear_in_record)) ||
            (flight_kind == KIND_PRIO && flight_byte.size() > 2 &&
             chance(profile.core_clear_in_record));
      end

      // inputs of the next cycle
      frame_en <= (cycle + 1) % FRAME == 0;
      core_clear <= (cycle + 1) % FRAME == 0 && clear_next;
      mode_shadow <= mode;
      loop_data <= loop_value;
      // a write shortly before the end leaves a change pending at the next reset
      if ($urandom_range(
              9999
          ) < profile.code_change ||
              (profile.code_change != 0 && cycle == end_cycle - 5 * FRAME)) begin
        requested_driven = !requested_driven;
      end
      requested <= kk_up_code_e'(requested_driven);
      drive_views();
    end
    upsets_on = 1'b0;
  endtask

  initial begin
    profile_t profiles[$];

    passed = 0;
    failed = 0;
    cycle_total = 0;
    mismatch_cycles = 0;
    upsets = 0;
    upsets_on = 1'b0;
    upset_parts = 0;
    in_reset = 1'b1;
    rst_n = '1;
    frame_en = 1'b0;
    mode_shadow = KK_MODE_RECORDS;
    core_clear = 1'b0;
    rec_head = '0;
    chm = '0;
    prio_valid = 1'b0;
    prio_count = '0;
    prio_msg = '0;
    loop_data = '0;
    requested = KK_CODE_STANDARD;
    for (int i = 0; i < MAX_FRAMES; i++) begin
      record_frame[i] = 1'b0;
    end
    #1 rst_n = '0;

    // name, frames, stage, short, flag, ded, several, prio, marker, mode, clear, clear in record,
    // upset, code writes, FEC8 from reset
    profiles.push_back('{"records", 500, 700, 150, 300, 40, 0, 15, 20, 0, 0, 0, 0, 0, 0});
    profiles.push_back('{"short", 600, 950, 900, 500, 60, 500, 40, 60, 0, 0, 0, 0, 0, 0});
    profiles.push_back('{"clears", 700, 800, 300, 300, 40, 200, 25, 40, 0, 8, 150, 0, 0, 0});
    profiles.push_back('{"modes", 700, 700, 200, 300, 40, 200, 25, 30, 60, 10, 60, 0, 0, 0});
    profiles.push_back('{"idle", 200, 40, 500, 300, 0, 0, 5, 5, 0, 0, 0, 0, 0, 0});
    profiles.push_back('{"upsets", 900, 800, 300, 300, 40, 200, 25, 30, 40, 6, 80, 300, 0, 0});
    profiles.push_back('{"mixed", 1500, 750, 350, 300, 50, 300, 30, 40, 30, 6, 60, 0, 0, 0});
    profiles.push_back('{"fec8", 800, 750, 300, 300, 50, 300, 30, 40, 0, 0, 0, 0, 0, 1});
    profiles.push_back('{"switches", 1500, 800, 300, 300, 40, 200, 25, 30, 0, 6, 80, 0, 40, 0});
    profiles.push_back('{"fec8 modes", 1500, 700, 250, 300, 40, 200, 25, 30, 25, 6, 60, 0, 40, 1});
    profiles.push_back('{"fec8 short", 600, 950, 900, 500, 60, 500, 40, 60, 0, 8, 150, 0, 25, 1});
    profiles.push_back('{"fec8 upsets", 900, 800, 300, 300, 40, 200, 25, 30, 40, 6, 80, 300, 30, 1
                       });
    profiles.push_back('{"wrap", 66000, 40, 500, 300, 0, 0, 5, 5, 5, 1, 0, 0, 2, 0});

    foreach (profiles[p]) begin
      run(profiles[p]);
    end

    // the stimulus reached the cases it is meant for
    check(seen_data > 1000 && seen_flags > 200, $sformatf(
          "data records %0d, flags %0d", seen_data, seen_flags));
    check(seen_ded > 20, $sformatf("double-bit markers %0d", seen_ded));
    check(seen_prio > 200 && seen_double_prio > 5, $sformatf(
          "priority records %0d, payloads with two %0d", seen_prio, seen_double_prio));
    check(seen_channel_markers > 50, $sformatf("channel markers %0d", seen_channel_markers));
    check(seen_core_markers >= 5 * CHANNELS, $sformatf("core markers %0d", seen_core_markers));
    check(seen_clear_in_data > 5 && seen_clear_in_prio > 2, $sformatf(
          "clears in data %0d, in priority %0d", seen_clear_in_data, seen_clear_in_prio));
    check(seen_saved > 20, $sformatf("saved channels %0d", seen_saved));
    check(seen_prbs > 20 && seen_loopback > 20, $sformatf(
          "prbs %0d, loopback %0d", seen_prbs, seen_loopback));
    check(seen_no_boundary > 20, $sformatf("payloads without a boundary %0d", seen_no_boundary));
    check(upsets > 20 && mismatch_cycles > 0, $sformatf(
          "upsets %0d, disagreement cycles %0d", upsets, mismatch_cycles));
    check(seen_fec8 > 2000 && seen_switches > 50 && seen_span > 20, $sformatf(
          "fec8 payloads %0d, switches %0d, records across a switch %0d",
          seen_fec8,
          seen_switches,
          seen_span
          ));
    check(late_announcements == 0, $sformatf(
          "%0d announcements begin later than %0d frames before their switch",
          late_announcements,
          LATEST_START
          ));
    check(seen_announce > 50 && seen_announce_first > 5 && seen_announce_wait > 5, $sformatf(
          "announcements %0d, ahead of other records %0d, after a record in flight %0d",
          seen_announce,
          seen_announce_first,
          seen_announce_wait
          ));
    check(seen_pending_write > 10 && seen_second_change > 5 && seen_pending_rewrite > 2, $sformatf(
          "writes while pending %0d, second changes %0d, pending code written back %0d",
          seen_pending_write,
          seen_second_change,
          seen_pending_rewrite
          ));
    check(seen_mode_held > 10 && seen_mode_after_switch > 2 && seen_outside > 10, $sformatf(
          "modes held %0d, loaded after a switch %0d, writes outside record mode %0d",
          seen_mode_held,
          seen_mode_after_switch,
          seen_outside
          ));
    check(seen_prbs_fec8 > 20 && seen_loop_fec8 > 20, $sformatf(
          "prbs in fec8 %0d, loopback in fec8 %0d", seen_prbs_fec8, seen_loop_fec8));
    check(seen_reset_pending > 1 && seen_clear_pending > 5 && seen_wrap > 0, $sformatf(
          "resets while pending %0d, clears while pending %0d, frame number wraps %0d",
          seen_reset_pending,
          seen_clear_pending,
          seen_wrap
          ));

    $display("tb_up_framer: %0d payloads, %0d data, %0d flags, %0d ded, %0d prio (%0d doubled)",
             seen_payloads, seen_data, seen_flags, seen_ded, seen_prio, seen_double_prio);
    $display("tb_up_framer: %0d channel markers, %0d core markers, clears %0d/%0d, saved %0d",
             seen_channel_markers, seen_core_markers, seen_clear_in_data, seen_clear_in_prio,
             seen_saved);
    $display("tb_up_framer: prbs %0d, loopback %0d, no boundary %0d, resets %0d, upsets %0d",
             seen_prbs, seen_loopback, seen_no_boundary, seen_resets, upsets);
    $display("tb_up_framer: fec8 %0d, switches %0d (%0d spanned), announcements %0d (%0d first)",
             seen_fec8, seen_switches, seen_span, seen_announce, seen_announce_first);
    $display("tb_up_framer: announcements after a record %0d, prbs/loopback in fec8 %0d/%0d",
             seen_announce_wait, seen_prbs_fec8, seen_loop_fec8);
    $display("tb_up_framer: writes while pending %0d, second changes %0d, written back %0d",
             seen_pending_write, seen_second_change, seen_pending_rewrite);
    $display("tb_up_framer: modes held %0d, loaded after a switch %0d, outside record mode %0d",
             seen_mode_held, seen_mode_after_switch, seen_outside);
    $display("tb_up_framer: pending at reset %0d, at core clear %0d, frame number wraps %0d",
             seen_reset_pending, seen_clear_pending, seen_wrap);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_up_framer: %0d checks failed", failed);
    end
    $finish;
  end

endmodule

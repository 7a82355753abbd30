module kk_up_records
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT,
    parameter type HEAD_T = kk_rec_head_t,
    parameter type PULL_T = kk_rec_pull_t,
    parameter type MARK_T = kk_chm_t,
    parameter type MSG_T = kk_prio_msg_t
) (
    input  logic                                                   clk_i,
    input  kk_rst_t                                                rst_ni,
    input  logic                                                   frame_en_i,
    input  logic                                                   build_i,
    input  logic          [$clog2(KK_UP_PAYLOAD_BYTES+1)-1:0]      space_i,
    input  logic          [$clog2(KK_UP_PAYLOAD_BYTES+1)-1:0]      fill_space_i,
    input  logic                                                   core_clear_i,
    input  kk_frame_num_t                                          frame_number_i,
    input  logic                                                   announce_valid_i,
    input  kk_up_code_e                                            announce_code_i,
    input  kk_frame_num_t                                          announce_switch_i,
    input  HEAD_T                                                  rec_head_i,
    output PULL_T                                                  rec_pull_o,
    input  MARK_T                                                  chm_i,
    output logic                                                   chm_pop_o,
    input  logic                                                   prio_valid_i,
    input  logic          [      $clog2(KK_PRIO_DEPTH+1)-1:0]      prio_count_i,
    input  MSG_T                                                   prio_msg_i,
    output logic                                                   prio_pop_o,
    output logic          [                              7:0][7:0] lanes_o,
    output logic          [                              3:0]      count_o,
    output logic                                                   fill_o,
    output kk_saved_t                                              saved_o,
    output logic                                                   boundary_o,
    output logic                                                   mismatch_o
);

  localparam int unsigned Lanes = 8;
  localparam int unsigned PullBytes = 4;
  localparam int unsigned HeaderBytes = 4;
  localparam int unsigned InnerBytes = KK_PRIO_MAX_BYTES;
  localparam int unsigned TakenWidth = $clog2(KK_PRIO_MAX_BYTES);
  localparam int unsigned SpaceWidth = $clog2(KK_UP_PAYLOAD_BYTES + 1);
  localparam int unsigned CountWidth = $clog2(KK_PRIO_DEPTH + 1);
  localparam int unsigned IdleBytes = 3;
  localparam kk_ch_t LastChannel = kk_ch_t'(CFG.channels - 1);
  localparam logic [7:0] IdleCheck = kk_crc8_byte(kk_crc8_byte(KK_CRC8_INIT, 8'h00), 8'h00);
  localparam logic [7:0] MarkerLength = 8'(KK_MARK_BYTES);
  localparam logic [7:0] AnnounceLength = 8'(KK_ANNOUNCE_BYTES);
  localparam logic [7:0] AnnounceTag = {KK_REC_PRIO, 6'd0};
  localparam logic [7:0] AnnounceCheck = kk_crc8_byte(
      kk_crc8_byte(KK_CRC8_INIT, AnnounceTag), AnnounceLength
  );
  localparam kk_frame_num_t MinLead = kk_frame_num_t'(8);

  typedef enum logic [1:0] {
    SRC_IDLE  = 2'd0,
    SRC_STAGE = 2'd1,
    SRC_PRIO  = 2'd2,
    SRC_MARK  = 2'd3
  } source_e;

  typedef logic [HeaderBytes-1:0][7:0] header_t;
  typedef logic [InnerBytes-1:0][7:0] inner_t;

  // the next header byte sits in the top lane, and taken counts the inner bytes sent
  // fresh marks an announcement placed in the register ahead of its boundary
  typedef struct packed {
    logic                  active;
    logic                  fresh;
    source_e               source;
    logic                  zero;
    logic [2:0]            header_left;
    header_t               header;
    logic [7:0]            payload_left;
    logic [TakenWidth-1:0] taken;
  } record_t;

  typedef struct packed {
    logic [2:0] header_count;
    logic [2:0] payload_count;
    logic       last;
  } fit_t;

  typedef struct packed {
    logic          valid;
    logic          available;
    kk_up_code_e   code;
    kk_frame_num_t switch_frame;
  } announce_t;

  typedef struct packed {
    logic                  core_pending;
    kk_ch_t                core_channel;
    logic [CountWidth-1:0] prio_available;
    kk_saved_t             saved;
    logic                  boundary;
  } control_t;

  record_t                          record_d;
  record_t                          record_q;
  logic                             record_mismatch;
  inner_t                           inner_d;
  inner_t                           inner_q;
  logic                             inner_mismatch;
  control_t                         control_d;
  control_t                         control_q;
  logic                             control_mismatch;
  announce_t                        announce_d;
  announce_t                        announce_q;
  logic                             announce_mismatch;
  logic                             place_announce;

  logic                             starting;
  logic                             take_core;
  logic                             take_prio;
  logic                             take_mark;
  logic                             take_stage;
  logic                             take_idle;

  kk_rec_tag_t                      tag;
  logic        [          7:0]      length;
  logic        [          7:0]      offset;
  logic        [          7:0]      check;
  record_t                          other;
  inner_t                           other_inner;
  record_t                          announce_record;
  inner_t                           announce_inner;
  record_t                          current;
  inner_t                           current_inner;

  logic        [PullBytes-1:0][7:0] payload_lanes;
  fit_t                             flight_fit;
  fit_t                             other_fit;
  fit_t                             counts;
  logic                             stage_long;
  logic                             stage_fits;
  logic        [          2:0]      stage_room;
  logic                             stage_whole;
  logic        [          2:0]      header_count;
  logic        [          2:0]      payload_count;
  logic        [          1:0]      idle_rest;
  logic                             unused_last;

  function automatic logic [1:0] mod3(logic [SpaceWidth-1:0] value);
    logic [3:0] sum;
    sum = '0;
    // 2^k mod 3 alternates 1, 2
    for (int unsigned k = 0; k < SpaceWidth; k++) begin
      sum = sum + (value[k] ? (k[0] ? 4'd2 : 4'd1) : 4'd0);
    end
    if (sum >= 4'd6) begin
      sum = sum - 4'd6;
    end
    if (sum >= 4'd3) begin
      sum = sum - 4'd3;
    end
    return sum[1:0];
  endfunction

  // selection at a record boundary
  assign starting   = !record_q.active;
  assign take_core  = control_q.core_pending;
  assign take_prio  = !take_core && control_q.prio_available != '0 && prio_valid_i;
  assign take_mark  = !take_core && !take_prio && chm_i.valid;
  assign take_stage = !take_core && !take_prio && !take_mark && rec_head_i.valid;
  assign take_idle  = !take_core && !take_prio && !take_mark && !take_stage;

  // announcement record, stamped with its send frame in the cycle that it begins
  always_comb begin
    announce_record = '0;
    announce_record.active = 1'b1;
    announce_record.fresh = 1'b1;
    announce_record.source = SRC_PRIO;
    announce_record.header_left = 3'd3;
    announce_record.header = {AnnounceTag, AnnounceLength, AnnounceCheck, 8'h00};
    announce_record.payload_left = AnnounceLength;
    announce_inner = '0;
    announce_inner[0] = KK_MSG_ANNOUNCE;
    announce_inner[1] = 8'(announce_q.code);
    announce_inner[2] = announce_q.switch_frame[15:8];
    announce_inner[3] = announce_q.switch_frame[7:0];
  end

  // header of any other record that would start now
  always_comb begin
    tag = '0;
    length = '0;
    offset = '0;
    other = '0;
    other_inner = '0;
    if (take_core) begin
      tag.kind = KK_REC_MARKER;
      tag.channel = control_q.core_channel;
      length = MarkerLength;
      other.source = SRC_MARK;
      other_inner[0] = KK_MARK_CORE_RESET;
    end else if (take_prio) begin
      tag.kind = KK_REC_PRIO;
      length = 8'(prio_msg_i.length);
      other.source = SRC_PRIO;
      other_inner = prio_msg_i.bytes;
    end else if (take_mark) begin
      tag.kind = KK_REC_MARKER;
      tag.channel = chm_i.channel;
      length = MarkerLength;
      other.source = SRC_MARK;
      other_inner[0] = KK_MARK_CHANNEL_RESET;
      other_inner[1] = chm_i.dropped[15:8];
      other_inner[2] = chm_i.dropped[7:0];
    end else if (take_stage) begin
      tag.kind = rec_head_i.kind;
      tag.start_flag = rec_head_i.start_flag && rec_head_i.kind == KK_REC_DATA;
      tag.channel = rec_head_i.channel;
      length = rec_head_i.length;
      offset = rec_head_i.start_offset;
      other.source = SRC_STAGE;
    end

    check = kk_crc8_byte(kk_crc8_byte(KK_CRC8_INIT, tag), length);
    if (tag.start_flag) begin
      check = kk_crc8_byte(check, offset);
      other.header = {tag, length, offset, check};
      other.header_left = 3'd4;
    end else begin
      other.header = {tag, length, check, 8'h00};
      other.header_left = 3'd3;
    end
    other.payload_left = length;
    other.active = 1'b1;
  end

  assign current = starting ? other : record_q;
  assign current_inner = starting ? other_inner : inner_q;

  // payload bytes of this cycle
  always_comb begin
    for (int unsigned k = 0; k < PullBytes; k++) begin
      if (current.zero) begin
        payload_lanes[k] = '0;
      end else if (current.source == SRC_STAGE) begin
        payload_lanes[k] = rec_head_i.bytes[8*(PullBytes-1-k)+:8];
      end else if (starting) begin
        payload_lanes[k] = other_inner[k];
      end else begin
        payload_lanes[k] = inner_q[record_q.taken+TakenWidth'(k)];
      end
    end
  end

  // bytes that fit, the header first and then up to four payload bytes
  function automatic fit_t fit(logic [2:0] header_left, logic [7:0] payload_left,
                               logic [SpaceWidth-1:0] space);
    fit_t                  result;
    logic [SpaceWidth-1:0] space_after_header;
    result.header_count = header_left;
    if (SpaceWidth'(header_left) > space) begin
      result.header_count = 3'(space);
    end
    space_after_header   = space - SpaceWidth'(result.header_count);
    result.payload_count = 3'(PullBytes);
    if (payload_left < 8'(PullBytes)) begin
      result.payload_count = 3'(payload_left);
    end
    if (SpaceWidth'(result.payload_count) > space_after_header) begin
      result.payload_count = 3'(space_after_header);
    end
    result.last = result.header_count == header_left && 8'(result.payload_count) == payload_left;
    return result;
  endfunction

  assign flight_fit = fit(record_q.header_left, record_q.payload_left, space_i);
  assign other_fit = fit(other.header_left, other.payload_left, space_i);
  assign counts = starting ? other_fit : flight_fit;
  assign header_count = counts.header_count;
  assign payload_count = counts.payload_count;

  // room for payload bytes behind a header, at most one pull
  function automatic logic [2:0] room_after(logic [SpaceWidth-1:0] space, logic [2:0] header);
    logic [2:0] room;
    room = '0;
    if (space >= SpaceWidth'(header) + SpaceWidth'(PullBytes)) begin
      room = 3'(PullBytes);
    end else if (space > SpaceWidth'(header)) begin
      room = 3'(space - SpaceWidth'(header));
    end
    return room;
  endfunction

  // the pull of a staged record that starts now is sized apart from the selection, which
  // only gates it, to keep the path from the inputs back to the staging side short; the room
  // behind either header size comes from the space alone, so the head's fields only select
  assign stage_long  = rec_head_i.start_flag && rec_head_i.kind == KK_REC_DATA;
  assign stage_fits  = stage_long ? space_i >= SpaceWidth'(4) : space_i >= SpaceWidth'(3);
  assign stage_room  = stage_long ? room_after(space_i, 3'd4) : room_after(space_i, 3'd3);
  assign stage_whole = rec_head_i.length <= 8'(stage_room);

  assign unused_last = counts.last;

  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      lanes_o[k] = '0;
      if (k < HeaderBytes && 3'(k) < current.header_left) begin
        lanes_o[k] = current.header[HeaderBytes-1-k];
      end else begin
        for (int unsigned j = 0; j < PullBytes; j++) begin
          if (4'(k) == 4'(j) + 4'(current.header_left)) begin
            lanes_o[k] = payload_lanes[j];
          end
        end
      end
    end
  end

  assign count_o = 4'(header_count) + 4'(payload_count);
  assign fill_o  = build_i && starting && take_idle;

  // handshakes
  always_comb begin
    rec_pull_o = '0;
    if (build_i && starting && take_stage) begin
      rec_pull_o.take = stage_whole ? 3'(rec_head_i.length) : stage_room;
      rec_pull_o.done = stage_fits && stage_whole;
    end else if (build_i && !starting && record_q.source == SRC_STAGE && !record_q.zero) begin
      rec_pull_o.take = flight_fit.payload_count;
      rec_pull_o.done = flight_fit.last;
    end
  end

  assign prio_pop_o = build_i && starting && take_prio;
  assign chm_pop_o = build_i && starting && take_mark;

  // record state
  // an idle fill runs to the end of the payload, and the last idle record may carry over
  assign idle_rest = mod3(fill_space_i);

  // an announcement available at the end of a record is placed in the record register, so it
  // begins at the next boundary without entering the selection; the end is taken from the record
  // in flight, because one that starts now never meets an available announcement
  assign place_announce = frame_en_i ? announce_q.valid && !record_q.active :
      announce_q.available && build_i && !starting && flight_fit.last;

  always_comb begin
    record_d = record_q;
    inner_d  = inner_q;
    if (build_i) begin
      if (starting && take_idle) begin
        record_d = '0;
        record_d.source = SRC_IDLE;
        if (idle_rest == 2'd1) begin
          record_d.active = 1'b1;
          record_d.header_left = 3'(IdleBytes - 1);
          record_d.header = {8'h00, IdleCheck, 16'h0000};
        end else if (idle_rest == 2'd2) begin
          record_d.active = 1'b1;
          record_d.header_left = 3'd1;
          record_d.header = {IdleCheck, 24'h000000};
        end
      end else begin
        record_d = current;
        record_d.header = current.header << (8 * header_count);
        record_d.header_left = current.header_left - header_count;
        record_d.payload_left = current.payload_left - 8'(payload_count);
        record_d.active = record_d.header_left != '0 || record_d.payload_left != '0;
        record_d.taken = current.taken + TakenWidth'(payload_count);
        record_d.fresh = 1'b0;
        inner_d = current_inner;
        if (record_q.fresh) begin
          inner_d[4] = frame_number_i[15:8];
          inner_d[5] = frame_number_i[7:0];
        end
      end
    end
    if (place_announce) begin
      record_d = announce_record;
      inner_d  = announce_inner;
    end
    if (core_clear_i && record_d.active &&
        (record_d.source == SRC_STAGE || record_d.source == SRC_MARK)) begin
      record_d.zero = 1'b1;
    end
  end

  kk_tmr_reg #(
      .T(record_t)
  ) u_record (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (record_d),
      .q_o       (record_q),
      .mismatch_o(record_mismatch)
  );

  kk_tmr_reg #(
      .T(inner_t)
  ) u_inner (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (inner_d),
      .q_o       (inner_q),
      .mismatch_o(inner_mismatch)
  );

  // core-reset markers, priority credit, saved channel
  always_comb begin
    control_d = control_q;
    // a record begun in any build step of the payload is reported once, at the next enable
    control_d.boundary = (control_q.boundary && !frame_en_i) || (build_i && (starting || record_q.fresh));
    if (build_i && starting && take_core) begin
      if (control_q.core_channel == LastChannel) begin
        control_d.core_pending = 1'b0;
      end else begin
        control_d.core_channel = control_q.core_channel + kk_ch_t'(1);
      end
    end
    if (frame_en_i) begin
      control_d.prio_available = prio_count_i;
    end else if (prio_pop_o) begin
      control_d.prio_available = control_q.prio_available - CountWidth'(1);
    end
    if (build_i && (starting && take_prio || record_q.fresh) && rec_head_i.valid) begin
      control_d.saved.valid   = 1'b1;
      control_d.saved.channel = rec_head_i.channel;
    end
    if (build_i && starting && take_stage) begin
      control_d.saved = '0;
    end
    if (core_clear_i) begin
      control_d.core_pending = 1'b1;
      control_d.core_channel = '0;
      control_d.saved = '0;
    end
  end

  kk_tmr_reg #(
      .T(control_t)
  ) u_control (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (control_d),
      .q_o       (control_q),
      .mismatch_o(control_mismatch)
  );

  // announcement register, kept through a core clear
  always_comb begin
    announce_d = announce_q;
    if (announce_valid_i) begin
      announce_d.valid = 1'b1;
      announce_d.available = 1'b0;
      announce_d.code = announce_code_i;
      announce_d.switch_frame = announce_switch_i;
    end
    if (frame_en_i && announce_q.valid) begin
      announce_d.available = 1'b1;
    end
    if (place_announce) begin
      announce_d.valid = 1'b0;
      announce_d.available = 1'b0;
    end
  end

  kk_tmr_reg #(
      .T(announce_t)
  ) u_announce (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (announce_d),
      .q_o       (announce_q),
      .mismatch_o(announce_mismatch)
  );

  assign saved_o = control_q.saved;
  assign boundary_o = frame_en_i && control_q.boundary;
  assign mismatch_o = record_mismatch || inner_mismatch || control_mismatch || announce_mismatch;

`ifndef SYNTHESIS
  logic rst_vote_n;
  assign rst_vote_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  a_pull_valid :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      rec_pull_o.take != '0 || rec_pull_o.done |-> rec_head_i.valid);

  a_pull_size :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) rec_pull_o.take <= 3'(PullBytes));

  a_stage_length :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      build_i && starting && take_stage |-> rec_head_i.length != '0);

  a_prio_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) prio_pop_o |-> prio_valid_i);

  a_prio_length :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      prio_pop_o |-> prio_msg_i.length != '0 && prio_msg_i.length <= 5'(InnerBytes));

  a_mark_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) chm_pop_o |-> chm_i.valid);

  a_core_clear_at_enable :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) core_clear_i |-> frame_en_i);

  a_no_build_at_enable :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) frame_en_i |-> !build_i);

  a_credit_covers_pop :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      prio_pop_o |-> control_q.prio_available != '0);

  a_idle_state :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      !record_q.active |-> record_q.header_left == '0 && record_q.payload_left == '0);

  a_header_range :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      record_q.header_left <= 3'(HeaderBytes));

  a_announce_load :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      announce_valid_i |-> !frame_en_i && !announce_q.valid && !record_q.fresh);

  a_announce_placed :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      announce_q.available |-> record_q.active);

  a_announce_after_load :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) announce_valid_i |=> !announce_q.available);

  a_announce_at_enable :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) $rose(
      announce_q.available
  ) |-> $past(
      frame_en_i
  ));

  a_announce_begins :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n)
      build_i && record_q.fresh |-> kk_frame_num_t'({inner_q[2], inner_q[3]} - frame_number_i) >=
      MinLead);

  a_progress :
  assert property (@(posedge clk_i) disable iff (!rst_vote_n) build_i && !fill_o |-> count_o != '0);
`endif

endmodule

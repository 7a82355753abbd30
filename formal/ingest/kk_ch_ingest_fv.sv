module kk_ch_ingest_fv
  import kk_pkg::*;
  import kk_secded_pkg::*;
#(
    // 0 commit pointer, 1 stored bytes, 2 covers
    parameter int unsigned SCENARIO = 0
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  frame_en_i,
    input logic                  fe_valid_i,
    input logic            [7:0] fe_data_i,
    input kk_ingest_ctrl_t       ctrl_i,
    input kk_suppress_t          suppress_i,
    input logic                  wr_ready_i,
    input kk_rd_req_t            rd_req_i,
    input kk_bptr_t              probe_i
);

  localparam kk_cfg_t CFG = '{
      channels: 8,
      region_bytes: 512,
      lock_count: 8,
      unlock_threshold: 8,
      unlock_window: 64,
      orbit_length: 3564,
      max_burst: 128
  };

  localparam int unsigned ByteW = $clog2(KK_WORD_BYTES);
  localparam int unsigned RegionWords = CFG.region_bytes / KK_WORD_BYTES;
  localparam int unsigned RegionAddrW = $clog2(RegionWords);
  localparam int unsigned QueueDepth = KK_WAIT_WORDS;
  localparam int unsigned SlotW = $clog2(QueueDepth);

  localparam int unsigned ScenarioPointer = 0;
  localparam int unsigned ScenarioCover = 2;

  // receive states of the ingest
  localparam logic [2:0] StatePayload = 3'd2;
  localparam logic [2:0] StateCrcHigh = 3'd3;
  localparam logic [2:0] StateCrcLow = 3'd4;

  typedef logic [RegionAddrW-1:0] region_word_t;
  typedef logic [SlotW-1:0] slot_t;

  typedef enum logic [1:0] {
    Outside = 2'd0,
    Payload = 2'd1,
    CrcHigh = 2'd2,
    CrcLow  = 2'd3
  } part_e;

  logic started = 1'b0;
  logic check;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      m_reset_first : assume (!rst_ni);
    end
  end

  assign check = started && rst_ni;

  kk_ingest_status_t status;
  logic              wr_valid;
  kk_bank_wr_req_t   wr_req;
  kk_open_word_t     open;
  kk_byp_rsp_t       bypass;
  logic              bad_packet;
  logic              drop;
  logic              suppressed;
  logic              mismatch;

  kk_ch_ingest #(
      .CFG    (CFG),
      .CHANNEL(0)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      ({3{rst_ni}}),
      .rst_vote_ni (rst_ni),
      .frame_en_i  (frame_en_i),
      .fe_valid_i  (fe_valid_i),
      .fe_data_i   (fe_data_i),
      .ctrl_i      (ctrl_i),
      .suppress_i  (suppress_i),
      .status_o    (status),
      .wr_valid_o  (wr_valid),
      .wr_req_o    (wr_req),
      .wr_ready_i  (wr_ready_i),
      .open_o      (open),
      .rd_req_i    (rd_req_i),
      .byp_o       (bypass),
      .bad_packet_o(bad_packet),
      .drop_o      (drop),
      .suppressed_o(suppressed),
      .mismatch_o  (mismatch)
  );

  // crc-16 with polynomial 0x1021, written apart from the package function
  function automatic logic [15:0] crc_step(logic [15:0] crc, logic [7:0] data);
    logic [15:0] value;
    value = crc ^ {data, 8'h00};
    for (int i = 0; i < 8; i++) begin
      value = value[15] ? {value[14:0], 1'b0} ^ 16'h1021 : {value[14:0], 1'b0};
    end
    return value;
  endfunction

  function automatic logic [7:0] lane_byte(kk_word_t word, logic [ByteW-1:0] lane);
    logic [7:0] value;
    value = '0;
    for (int j = 0; j < KK_WORD_BYTES; j++) begin
      if (lane == ByteW'(j)) begin
        value = word[KK_WORD_W-1-8*j-:8];
      end
    end
    return value;
  endfunction

  function automatic logic clean(kk_code_t code);
    return code[KK_WORD_W+:KK_CHECK_W] == kk_secded_check(code[KK_WORD_W-1:0]);
  endfunction

  // bytes as the ingest takes them, a cycle after the port
  logic       byte_valid;
  logic [7:0] byte_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      byte_valid <= 1'b0;
      byte_data  <= '0;
    end else begin
      byte_valid <= fe_valid_i && !ctrl_i.discard && !ctrl_i.clear;
      byte_data  <= fe_data_i;
    end
  end

  // reference packet and commit pointer
  part_e               part;
  logic         [ 7:0] length;
  kk_suppress_t        pair;
  logic         [ 7:0] left;
  logic         [15:0] crc;
  kk_keep_t            taken;
  logic                zero;
  kk_bptr_t            written;
  kk_bptr_t            commit;

  logic                length_byte;
  logic         [15:0] crc_next;
  logic                good_end;
  logic                good_last;
  logic                hit;
  kk_bptr_t            commit_next;

  assign length_byte = byte_valid && byte_data != '0 && part == Outside && u_dut.store;
  assign crc_next = crc_step(part == Outside ? 16'hFFFF : crc, byte_data);
  assign good_end = byte_valid && part == CrcLow && crc_next == '0 && !ctrl_i.clear;
  assign good_last = byte_valid && part == CrcLow && crc_next == '0;

  // zero suppression rule, with the pair taken at the length byte
  assign hit = pair.enable && length > 8'(pair.keep) && zero;

  always_comb begin
    commit_next = commit + kk_bptr_t'(length) + kk_bptr_t'(1);
    if (hit) begin
      commit_next = pair.keep == '0 ? commit : commit + kk_bptr_t'(pair.keep) + kk_bptr_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part <= Outside;
      length <= '0;
      pair <= '0;
      left <= '0;
      crc <= '0;
      taken <= '0;
      zero <= 1'b0;
      written <= '0;
      commit <= '0;
    end else if (ctrl_i.clear) begin
      part   <= Outside;
      commit <= '0;
    end else if (byte_valid) begin
      case (part)
        Outside: begin
          if (length_byte) begin
            part <= Payload;
            length <= byte_data;
            pair <= suppress_i;
            left <= byte_data;
            crc <= crc_next;
            taken <= '0;
            zero <= 1'b1;
            written <= commit + kk_bptr_t'(1);
          end
        end
        Payload: begin
          left <= left - 8'd1;
          crc <= crc_next;
          written <= written + kk_bptr_t'(1);
          if (taken < pair.keep) begin
            taken <= taken + kk_keep_t'(1);
          end else if (byte_data != '0) begin
            zero <= 1'b0;
          end
          if (left == 8'd1) begin
            part <= CrcHigh;
          end
        end
        CrcHigh: begin
          crc  <= crc_next;
          part <= CrcLow;
        end
        default: begin
          part <= Outside;
          if (good_end) begin
            commit <= commit_next;
          end
        end
      endcase
    end
  end

  always_comb begin
    if (check) begin
      a_commit : assert (u_dut.commit_q == commit);

      // the pointer shown for a channel reset counts the packet of the last byte, clear or not
      a_held : assert (status.held_ptr == (good_last ? commit_next : commit));

      a_length_byte : assert (!(part == Outside && u_dut.store) || (byte_valid && byte_data != '0));

      // lemmas on the reference, for the induction
      if (part != Outside) begin
        a_written_length :
        assert (written - commit + kk_bptr_t'(left) == kk_bptr_t'(length) + kk_bptr_t'(1));
      end
      if (part == Payload) begin
        a_payload_left : assert (left != '0 && left <= length);
      end else if (part != Outside) begin
        a_crc_left : assert (left == '0);
      end

      // lemmas on the receive state of the ingest
      if (part != Outside) begin
        a_crc_state : assert (u_dut.packet_q.crc == crc);
        a_keep_state : assert (u_dut.u_suppress.header_q.keep == pair.keep);
        a_armed_state :
        assert (u_dut.u_suppress.header_q.armed == (pair.enable && length > 8'(pair.keep)));
        a_taken_state : assert (u_dut.u_suppress.header_q.taken == taken);
        a_zero_state : assert (u_dut.u_suppress.header_q.nonzero == !zero);
      end
      if (part == Payload) begin
        a_left_state : assert (u_dut.packet_q.remaining == 9'(left));
      end

      case (part)
        Outside: begin
          a_state_outside :
          assert (!(u_dut.state_q inside {StatePayload, StateCrcHigh, StateCrcLow}));
          a_write_outside : assert (u_dut.write_ptr == commit);
        end
        Payload: begin
          a_state_payload : assert (u_dut.state_q == StatePayload);
          a_write_payload : assert (u_dut.write_ptr == written);
        end
        CrcHigh: begin
          a_state_crc_high : assert (u_dut.state_q == StateCrcHigh);
          a_write_crc_high : assert (u_dut.write_ptr == written);
        end
        default: begin
          a_state_crc_low : assert (u_dut.state_q == StateCrcLow);
          a_write_crc_low : assert (u_dut.write_ptr == written);
        end
      endcase
    end
  end

  // stored bytes, checked at the one byte pointer probe_i that the solver fixes
  if (SCENARIO != ScenarioPointer) begin : g_bytes
    logic         [      7:0] probed;
    logic                     checking;
    logic         [      7:0] expected;
    logic                     banked;
    logic         [      7:0] banked_byte;

    region_word_t             probe_word;
    logic         [ByteW-1:0] probe_lane;
    region_word_t             open_word;
    region_word_t             distance;
    slot_t                    slot;
    logic                     in_open;
    logic                     in_queue;
    logic                     in_range;
    logic                     holding;
    logic         [      7:0] stored;
    kk_bptr_t                 probe_q;

    always_ff @(posedge clk_i) begin
      probe_q <= probe_i;
    end

    always_comb begin
      if (started) begin
        m_probe_fixed : assume (probe_i == probe_q);
      end
    end

    // write wait bound of the bank port
    always_comb begin
      if (u_dut.push && u_dut.queue_q.count == QueueDepth) begin
        m_write_wait : assume (wr_ready_i);
      end
    end

    assign probe_word = probe_i[ByteW+:RegionAddrW];
    assign probe_lane = probe_i[ByteW-1:0];
    assign in_range   = probe_i - commit < commit_next - commit;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        probed <= '0;
        checking <= 1'b0;
        expected <= '0;
        banked <= 1'b0;
        banked_byte <= '0;
      end else begin
        checking <= good_end && in_range;
        expected <= (hit && probe_i == commit) ? 8'(pair.keep) : probed;
        // channel 0 has region base 0
        if (wr_valid && wr_ready_i && wr_req.addr == kk_waddr_t'(probe_word)) begin
          banked <= 1'b1;
          banked_byte <= lane_byte(wr_req.code[KK_WORD_W-1:0], probe_lane);
        end
        if (!ctrl_i.clear && length_byte) begin
          banked <= 1'b0;
        end
        if (!ctrl_i.clear && byte_valid && ((length_byte && probe_i == commit) ||
                                            (part == Payload && probe_i == written))) begin
          probed <= byte_data;
        end
      end
    end

    // a byte below the write pointer is in the open word, a queued word or its bank
    assign open_word = u_dut.write_ptr[ByteW+:RegionAddrW];
    assign distance = open_word - probe_word;
    assign slot = u_dut.queue_q.head + slot_t'(u_dut.queue_q.count) - slot_t'(distance);
    assign in_open = distance == '0;
    assign in_queue = !in_open && distance <= region_word_t'(u_dut.queue_q.count);

    always_comb begin
      stored = banked_byte;
      if (in_open) begin
        stored = lane_byte(u_dut.open_code_q[KK_WORD_W-1:0], probe_lane);
      end else if (in_queue) begin
        for (int s = 0; s < QueueDepth; s++) begin
          if (slot == slot_t'(s)) begin
            stored = lane_byte(u_dut.slot_code_q[s][KK_WORD_W-1:0], probe_lane);
          end
        end
      end
    end

    assign holding = part != Outside && probe_i - commit < written - commit;

    always_comb begin
      if (check) begin
        a_queue_count : assert (u_dut.queue_q.count <= QueueDepth);
        a_open_clean : assert (clean(u_dut.open_code_q));
        a_rollback_clean : assert (clean(u_dut.rollback_code_q));
        if (wr_valid) begin
          a_write_clean : assert (clean(wr_req.code));
        end

        // lemmas on the probed byte while its packet is received
        if (holding) begin
          a_held_place : assert (in_open || in_queue || banked);
          a_held_byte : assert (stored == probed);
        end

        if (checking) begin
          a_stored_place : assert (in_open || in_queue || banked);
          a_stored_byte : assert (stored == expected);
        end
      end
    end

    for (genvar s = 0; s < QueueDepth; s++) begin : g_slot
      always_comb begin
        if (check) begin
          a_slot_clean : assert (clean(u_dut.slot_code_q[s]));
        end
      end
    end

    // header bytes kept by the ingest for a short packet, which follow the length byte
    always_comb begin
      if (check && part != Outside) begin
        a_taken_bound : assert (taken <= pair.keep);
        a_taken_written :
        assert (written - commit - kk_bptr_t'(1) == kk_bptr_t'(taken) ||
            (taken == pair.keep && written - commit - kk_bptr_t'(1) > kk_bptr_t'(taken)));
      end
    end

    for (genvar k = 0; k < 2 ** KK_KEEP_W - 1; k++) begin : g_kept
      always_comb begin
        if (check && part != Outside && kk_keep_t'(k) < taken &&
            probe_i == commit + kk_bptr_t'(k + 1)) begin
          a_kept_byte : assert (u_dut.u_suppress.header_q.kept[k] == probed);
        end
      end
    end

    if (SCENARIO == ScenarioCover) begin : g_cover
      logic shortened;
      logic refilled;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          shortened <= 1'b0;
          refilled  <= 1'b0;
        end else begin
          shortened <= hit;
          refilled  <= u_dut.refill;
        end
      end

      always_comb begin
        if (check) begin
          c_removed : cover (good_end && hit && pair.keep == '0);
          c_refill : cover (checking && in_queue && refilled);
          c_short_open : cover (checking && in_open && shortened && probe_lane == '0);
          c_whole_bank : cover (checking && !in_open && !in_queue);
        end
      end
    end
  end

endmodule

module kk_ch_ingest
  import kk_pkg::*;
  import kk_secded_pkg::*;
#(
    parameter kk_cfg_t     CFG     = KK_CFG_DEFAULT,
    parameter int unsigned CHANNEL = 0
) (
    input  logic                    clk_i,
    input  kk_rst_t                 rst_ni,
    input  logic                    rst_vote_ni,
    input  logic                    frame_en_i,
    input  logic                    fe_valid_i,
    input  logic              [7:0] fe_data_i,
    input  kk_ingest_ctrl_t         ctrl_i,
    input  kk_suppress_t            suppress_i,
    output kk_ingest_status_t       status_o,
    output logic                    wr_valid_o,
    output kk_bank_wr_req_t         wr_req_o,
    input  logic                    wr_ready_i,
    output kk_open_word_t           open_o,
    input  kk_rd_req_t              rd_req_i,
    output kk_byp_rsp_t             byp_o,
    output logic                    bad_packet_o,
    output logic                    drop_o,
    output logic                    suppressed_o,
    output logic                    mismatch_o
);

  localparam int unsigned RegionWords = CFG.region_bytes / KK_WORD_BYTES;
  localparam int unsigned RegionAddrW = $clog2(RegionWords);
  localparam int unsigned ByteW = $clog2(KK_WORD_BYTES);
  localparam kk_waddr_t RegionBase = kk_waddr_t'(CHANNEL * RegionWords);
  localparam logic [KK_BPTR_W:0] RegionBytes = (KK_BPTR_W + 1)'(CFG.region_bytes);
  localparam int unsigned QueueDepth = KK_WAIT_WORDS;
  localparam int unsigned SlotW = $clog2(QueueDepth);
  localparam int unsigned CountW = SlotW + 1;
  localparam int unsigned LengthW = 9;
  localparam int unsigned CrcW = 16;
  localparam int unsigned WordIndexW = KK_BPTR_W - ByteW;
  localparam kk_code_t PoisonMask = {KK_SECDED_POISON, KK_WORD_W'(0)};

  typedef logic [RegionAddrW-1:0] region_word_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [CountW-1:0] count_t;

  typedef enum logic [2:0] {
    RxHunt    = 3'd0,
    RxSync    = 3'd1,
    RxPayload = 3'd2,
    RxCrcHigh = 3'd3,
    RxCrcLow  = 3'd4,
    RxDrop    = 3'd5
  } rx_state_e;

  localparam int unsigned RxStates = 6;

  typedef struct packed {
    logic [LengthW-1:0] remaining;
    logic [CrcW-1:0]    crc;
  } packet_t;

  typedef struct packed {
    logic [7:0] lfsr;
    logic [2:0] count;
    logic       hunted;
  } skip_t;

  localparam skip_t SkipReset = '{lfsr: KK_SKIP_LFSR_SEED, count: 3'd0, hunted: 1'b1};

  typedef struct packed {
    logic       valid;
    logic [7:0] data;
    kk_bptr_t   read_ptr;
  } input_stage_t;

  typedef struct packed {
    kk_bptr_t   visible;
    logic [1:0] pipe;
    logic       changed;
  } visibility_t;

  typedef struct packed {
    slot_t  head;
    count_t count;
  } queue_t;

  input_stage_t        input_q;
  input_stage_t        input_d;
  rx_state_e           state_q;
  rx_state_e           state_d;
  kk_bptr_t            write_ptr;
  kk_bptr_t            commit_q;
  kk_bptr_t            commit_d;
  kk_bptr_t            read_ptr_q;
  kk_bptr_t            read_ptr_d;
  packet_t             packet_q;
  packet_t             packet_d;
  skip_t               skip_q;
  skip_t               skip_d;
  visibility_t         visibility_q;
  visibility_t         visibility_d;
  queue_t              queue_q;
  queue_t              queue_d;
  logic                bad_packet;
  logic                drop;
  logic                suppressed;

  logic         [10:0] mismatch;
  logic                state_illegal;

  // input stage
  // Front-end bytes are registered before the ingest logic, and only the commit look-ahead reads
  // the port. The stage keeps the read pointer of the byte's own cycle for the fit test, and the
  // commit pipeline and the events are one cycle shorter, so the timing at the ports is unchanged.
  assign input_d = '{
          valid: fe_valid_i && !ctrl_i.discard && !ctrl_i.clear,
          data: fe_data_i,
          read_ptr: read_ptr_q
      };

  kk_tmr_reg #(
      .T(input_stage_t)
  ) u_input (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (input_d),
      .q_o       (input_q),
      .mismatch_o(mismatch[8])
  );

  logic       byte_valid;
  logic       byte_idle;
  logic [7:0] byte_data;

  assign byte_valid = input_q.valid;
  assign byte_data  = input_q.data;
  assign byte_idle  = byte_data == KK_IDLE_BYTE;

  // crc over length, payload and the received crc
  logic [CrcW-1:0] crc_in;
  logic [CrcW-1:0] crc_out;

  assign crc_in  = (state_q == RxSync) ? KK_CRC16_INIT : packet_q.crc;
  assign crc_out = kk_crc16_byte(crc_in, byte_data);

  // The step of a byte leaves zero exactly when the register holds {byte, 0x00}, so the match at
  // the last crc byte is a compare of registers. It steers the wide word selects, which the
  // stepped value reaches too late.
  logic crc_match;

  assign crc_match = byte_data == packet_q.crc[CrcW-1:8] && packet_q.crc[7:0] == '0;

  // fit test
  kk_bptr_t               used_bytes;
  logic     [KK_BPTR_W:0] needed_bytes;
  logic                   packet_fits;

  assign used_bytes   = write_ptr - input_q.read_ptr;
  assign needed_bytes = {1'b0, used_bytes} + (KK_BPTR_W + 1)'(byte_data);
  assign packet_fits  = needed_bytes < RegionBytes;

  // zero suppression, decided before the crc
  logic suppress_hit;
  logic shorten;

  // receive state
  logic store;
  logic packet_end;
  logic commit;
  logic rollback;
  logic restore;

  always_comb begin
    state_d = state_q;
    packet_d = packet_q;
    skip_d = skip_q;
    store = 1'b0;
    packet_end = 1'b0;
    commit = 1'b0;
    rollback = 1'b0;
    bad_packet = 1'b0;
    drop = 1'b0;
    suppressed = 1'b0;

    case (state_q)
      RxHunt: begin
        if (byte_valid && byte_idle) begin
          if (skip_q.count != '0) begin
            skip_d.count = skip_q.count - 3'd1;
          end else begin
            state_d = RxSync;
          end
        end
      end

      RxSync: begin
        if (byte_valid && !byte_idle) begin
          if (packet_fits) begin
            store = 1'b1;
            packet_d.crc = crc_out;
            packet_d.remaining = LengthW'(byte_data);
            state_d = RxPayload;
          end else begin
            drop = 1'b1;
            packet_d.remaining = LengthW'(byte_data) + LengthW'(2);
            state_d = RxDrop;
          end
        end
      end

      RxPayload: begin
        if (byte_valid) begin
          store = 1'b1;
          packet_d.crc = crc_out;
          packet_d.remaining = packet_q.remaining - LengthW'(1);
          if (packet_q.remaining == LengthW'(1)) begin
            state_d = RxCrcHigh;
          end
        end
      end

      RxCrcHigh: begin
        if (byte_valid) begin
          packet_d.crc = crc_out;
          state_d = RxCrcLow;
        end
      end

      RxCrcLow: begin
        if (byte_valid) begin
          packet_end   = 1'b1;
          packet_d.crc = crc_out;
          if (crc_match) begin
            commit = !suppress_hit || shorten;
            suppressed = suppress_hit;
            skip_d.hunted = 1'b0;
            state_d = RxSync;
          end else begin
            rollback   = 1'b1;
            bad_packet = 1'b1;
            if (skip_q.hunted) begin
              skip_d.lfsr = {
                skip_q.lfsr[6:0], skip_q.lfsr[7] ^ skip_q.lfsr[5] ^ skip_q.lfsr[4] ^ skip_q.lfsr[3]
              };
              skip_d.count = skip_d.lfsr[2:0];
            end else begin
              skip_d.count = '0;
            end
            skip_d.hunted = 1'b1;
            state_d = RxHunt;
          end
        end
      end

      RxDrop: begin
        if (byte_valid) begin
          packet_d.remaining = packet_q.remaining - LengthW'(1);
          if (packet_q.remaining == LengthW'(1)) begin
            state_d = RxSync;
          end
        end
      end

      default: begin
        state_d = RxHunt;
      end
    endcase

    if (ctrl_i.clear || state_illegal) begin
      state_d = RxHunt;
      skip_d  = SkipReset;
    end
  end

  // a suppressed packet restarts from the commit pointer like a roll-back
  assign restore = rollback || suppressed;

  kk_tmr_fsm #(
      .T          (rx_state_e),
      .RESET_STATE(RxHunt),
      .NUM_STATES (RxStates)
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(mismatch[0]),
      .illegal_o (state_illegal)
  );

  kk_tmr_reg #(
      .T(packet_t)
  ) u_packet (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (packet_d),
      .q_o       (packet_q),
      .mismatch_o(mismatch[1])
  );

  kk_tmr_reg #(
      .T          (skip_t),
      .RESET_VALUE(SkipReset)
  ) u_skip (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (skip_d),
      .q_o       (skip_q),
      .mismatch_o(mismatch[2])
  );

  // write and commit pointers
  kk_bptr_t short_end;
  kk_bptr_t restart_ptr;

  assign restart_ptr = crc_match ? short_end : commit_q;

  kk_tmr_counter #(
      .WIDTH   (KK_BPTR_W),
      .SATURATE(1'b0)
  ) u_write_ptr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (ctrl_i.clear),
      .load_i      (restore),
      .load_value_i(restart_ptr),
      .inc_i       (store),
      .q_o         (write_ptr),
      .mismatch_o  (mismatch[3])
  );

  always_comb begin
    commit_d   = commit_q;
    read_ptr_d = ctrl_i.read_ptr;
    if (ctrl_i.clear) begin
      commit_d   = '0;
      read_ptr_d = '0;
    end else if (commit) begin
      commit_d = suppress_hit ? short_end : write_ptr;
    end
  end

  kk_tmr_reg #(
      .T(logic [2*KK_BPTR_W-1:0])
  ) u_pointers (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({commit_d, read_ptr_d}),
      .q_o       ({commit_q, read_ptr_q}),
      .mismatch_o(mismatch[4])
  );

  // commits are at least four bytes apart, so one delayed copy of the pointer is enough
  always_comb begin
    visibility_d.pipe = {visibility_q.pipe[0], commit};
    visibility_d.visible = visibility_q.pipe[1] ? commit_q : visibility_q.visible;
    visibility_d.changed = visibility_q.pipe[1] || (visibility_q.changed && !frame_en_i);
    if (ctrl_i.clear) begin
      visibility_d = '0;
    end
  end

  kk_tmr_reg #(
      .T(visibility_t)
  ) u_visibility (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (visibility_d),
      .q_o       (visibility_q),
      .mismatch_o(mismatch[5])
  );

  assign status_o.commit_ptr = visibility_q.visible;
  assign status_o.request = frame_en_i && visibility_q.changed;

  // commit pointer a cycle ahead
  // The byte at the port is matched against the crc that it will meet, so the pointer shown in
  // cycle T already holds a packet whose last byte came in T - 1. A clear in T overrides that
  // commit here, and the scheduler reports the packet from this pointer.
  logic     [CrcW-1:0] crc_ahead;
  logic                crc_low_next;
  logic                commit_ahead;
  kk_bptr_t            held_q;
  kk_bptr_t            held_d;

  assign crc_ahead = state_q == RxCrcHigh ? crc_out : packet_q.crc;
  assign crc_low_next = state_q == RxCrcHigh ? byte_valid : state_q == RxCrcLow && !byte_valid;
  assign commit_ahead = crc_low_next && input_d.valid && input_d.data == crc_ahead[CrcW-1:8] &&
      crc_ahead[7:0] == '0 && (!suppress_hit || shorten);

  always_comb begin
    held_d = commit_d;
    if (commit_ahead) begin
      held_d = suppress_hit ? short_end : write_ptr;
    end
  end

  kk_tmr_reg #(
      .T(kk_bptr_t)
  ) u_held (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (held_d),
      .q_o       (held_q),
      .mismatch_o(mismatch[10])
  );

  assign status_o.held_ptr = held_q;

  // open word and roll-back copy, held as codewords and corrected every cycle
  kk_code_t open_code_q;
  kk_code_t rollback_code_q;
  kk_code_t open_code_d;
  kk_code_t rollback_code_d;
  kk_code_t open_clean;
  kk_code_t rollback_clean;
  kk_word_t open_data;
  kk_word_t rollback_data;
  kk_word_t open_next;
  kk_word_t rollback_next;
  kk_word_t inserted;
  logic open_sbe;
  logic open_ded;
  logic rollback_sbe;
  logic rollback_ded;
  logic open_poison_next;
  logic rollback_poison_next;
  logic [1:0] word_error;

  kk_secded_dec u_open_dec (
      .code_i(open_code_q),
      .data_o(open_data),
      .sbe_o (open_sbe),
      .ded_o (open_ded)
  );

  kk_secded_dec u_rollback_dec (
      .code_i(rollback_code_q),
      .data_o(rollback_data),
      .sbe_o (rollback_sbe),
      .ded_o (rollback_ded)
  );

  logic [ByteW-1:0] byte_index;

  assign byte_index = write_ptr[ByteW-1:0];

  always_comb begin
    inserted = open_data;
    inserted[(KK_WORD_BYTES-1-32'(byte_index))*8+:8] = byte_data;
  end

  // syndrome of each word, to tell a new double-bit upset from a word already poisoned
  logic [KK_CHECK_W-1:0] open_syndrome;
  logic [KK_CHECK_W-1:0] rollback_syndrome;
  logic                  open_upset;
  logic                  rollback_upset;

  assign open_syndrome = open_code_q[KK_WORD_W+:KK_CHECK_W] ^ kk_secded_check(
      open_code_q[KK_WORD_W-1:0]
  );
  assign rollback_syndrome = rollback_code_q[KK_WORD_W+:KK_CHECK_W] ^ kk_secded_check(
      rollback_code_q[KK_WORD_W-1:0]
  );
  assign open_upset = open_ded && open_syndrome != KK_SECDED_POISON;
  assign rollback_upset = rollback_ded && rollback_syndrome != KK_SECDED_POISON;

  // short packet, built from the roll-back word
  logic     suppress_mismatch;
  logic     short_refill;
  kk_word_t short_word;
  logic     short_poison;
  kk_word_t refill_word;

  kk_ch_suppress u_suppress (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .suppress_i     (suppress_i),
      .length_i       (state_q == RxSync && byte_valid && !byte_idle),
      .payload_i      (state_q == RxPayload && byte_valid),
      .data_i         (byte_data),
      .commit_ptr_i   (commit_q),
      .rollback_data_i(rollback_data),
      .rollback_ded_i (rollback_ded),
      .hit_o          (suppress_hit),
      .shorten_o      (shorten),
      .end_ptr_o      (short_end),
      .word_o         (short_word),
      .word_poison_o  (short_poison),
      .refill_o       (short_refill),
      .refill_word_o  (refill_word),
      .mismatch_o     (suppress_mismatch)
  );

  // the word and poison that a good packet leaves, so that the crc is the last select
  kk_word_t end_word;
  logic     end_poison;

  assign end_word   = suppress_hit ? short_word : open_data;
  assign end_poison = suppress_hit ? short_poison : open_ded;

  // A completed word stays in the open register as filler for the next one. A word read with a
  // double-bit error is written back poisoned with its data as read, until the first byte of a new
  // word turns the rest into filler. A new upset poisons its word whatever this cycle writes into
  // it, even a clear, so that no write in the upset cycle hides it.
  always_comb begin
    open_next = open_data;
    rollback_next = rollback_data;
    open_poison_next = open_ded;
    rollback_poison_next = rollback_ded;
    if (ctrl_i.clear) begin
      open_next = '0;
      rollback_next = '0;
      open_poison_next = 1'b0;
      rollback_poison_next = 1'b0;
    end else if (packet_end) begin
      open_next = crc_match ? end_word : rollback_data;
      open_poison_next = crc_match ? end_poison : rollback_ded;
      rollback_next = open_next;
      rollback_poison_next = open_poison_next;
    end
    if (open_upset) begin
      open_poison_next = 1'b1;
    end
    if (rollback_upset) begin
      rollback_poison_next = 1'b1;
    end
  end

  // A stored byte and a word completed again by a short packet share one encoder, whose code
  // feeds the queue and the open word, so the fit test selects after the encoder.
  kk_word_t push_word;
  logic     push_poison;
  kk_code_t push_clean;
  kk_code_t push_code;

  assign push_word   = packet_end ? refill_word : inserted;
  assign push_poison = packet_end ? rollback_ded : (open_ded && byte_index != '0) || open_upset;

  kk_secded_enc u_push_enc (
      .data_i(push_word),
      .code_o(push_clean)
  );

  kk_secded_enc u_open_enc (
      .data_i(open_next),
      .code_o(open_clean)
  );

  kk_secded_enc u_rollback_enc (
      .data_i(rollback_next),
      .code_o(rollback_clean)
  );

  // the poison goes on after the encoder, off the data path of the loop
  assign push_code = push_poison ? push_clean ^ PoisonMask : push_clean;
  assign open_code_d = store && !ctrl_i.clear ? push_code :
      open_poison_next ? open_clean ^ PoisonMask : open_clean;
  assign rollback_code_d = rollback_poison_next ? rollback_clean ^ PoisonMask : rollback_clean;

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      open_code_q <= '0;
      rollback_code_q <= '0;
    end else begin
      open_code_q <= open_code_d;
      rollback_code_q <= rollback_code_d;
    end
  end

  // word errors, registered to keep the syndrome off the monitor path
  // a poisoned word was counted in the cycle of its upset and counts nothing after it
  assign word_error[0] = open_sbe || open_upset;
  assign word_error[1] = rollback_sbe || rollback_upset;

  logic word_error_q;

  kk_tmr_reg #(
      .T(logic)
  ) u_word_error (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (|word_error),
      .q_o       (word_error_q),
      .mismatch_o(mismatch[9])
  );

  // queued words
  logic                      push;
  logic                      pop;
  logic                      refill;
  slot_t                     push_slot;
  slot_t                     refill_slot;
  count_t                    count_popped;
  logic     [WordIndexW-1:0] uncommitted_words;
  count_t                    queued_committed;
  count_t                    kept_words;
  kk_code_t                  slot_code_q       [QueueDepth];

  assign push = store && (byte_index == ByteW'(KK_WORD_BYTES - 1));
  assign pop = wr_valid_o && wr_ready_i;
  assign push_slot = queue_q.head + slot_t'(queue_q.count);
  assign count_popped = queue_q.count - count_t'(pop);

  // Words completed since the last commit leave on a roll-back. The committed words are counted
  // before this cycle's pop, which is the last select, so the bank grant has a short path.
  assign uncommitted_words = write_ptr[KK_BPTR_W-1:ByteW] - commit_q[KK_BPTR_W-1:ByteW];
  assign queued_committed = uncommitted_words >= WordIndexW'(queue_q.count) ? '0 :
      queue_q.count - count_t'(uncommitted_words);
  assign kept_words = pop && queued_committed != '0 ? queued_committed - 1'b1 : queued_committed;

  // A short packet that reaches the end of the word at the commit pointer queues that word again
  // behind the committed words. The packet had completed the same word, so the queue has room.
  // The head stays when the popped word is the one queued again.
  assign refill = suppressed && short_refill;
  assign refill_slot = queue_q.head + slot_t'(queued_committed);

  always_comb begin
    queue_d.head  = queue_q.head + slot_t'(pop);
    queue_d.count = queue_q.count + count_t'(push) - count_t'(pop);
    if (ctrl_i.clear) begin
      queue_d = '0;
    end else if (restore) begin
      queue_d.count = kept_words + count_t'(refill);
      if (refill && queued_committed == '0) begin
        queue_d.head = queue_q.head;
      end
    end
  end

  kk_tmr_reg #(
      .T(queue_t)
  ) u_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (queue_d),
      .q_o       (queue_q),
      .mismatch_o(mismatch[6])
  );

  for (genvar s = 0; s < QueueDepth; s++) begin : g_slot
    always_ff @(posedge clk_i or negedge rst_vote_ni) begin
      if (!rst_vote_ni) begin
        slot_code_q[s] <= '0;
      end else if ((push && push_slot == slot_t'(s)) || (refill && refill_slot == slot_t'(s))) begin
        slot_code_q[s] <= push_code;
      end
    end
  end

  // oldest queued word to its bank
  region_word_t open_word;
  region_word_t head_word;

  assign open_word = write_ptr[ByteW+:RegionAddrW];
  assign head_word = open_word - region_word_t'(queue_q.count);

  assign wr_valid_o = queue_q.count != '0;
  assign wr_req_o.addr = RegionBase | kk_waddr_t'(head_word);
  assign wr_req_o.code = slot_code_q[queue_q.head];

  assign open_o.open_valid = byte_index != '0;
  assign open_o.open_addr = RegionBase | kk_waddr_t'(open_word);

  // bypass lookup, before this cycle's pop
  logic                          request_here;
  region_word_t                  distance;
  logic         [WordIndexW-1:0] open_lead;
  logic                          open_current;
  logic                          hit_open;
  logic                          hit_queue;
  slot_t                         hit_slot;
  kk_code_t                      bypass_code_q;
  kk_code_t                      bypass_code_d;

  assign request_here = rd_req_i.valid && (rd_req_i.channel == kk_ch_t'(CHANNEL))
      && (rd_req_i.addr[KK_WADDR_W-1:RegionAddrW] == RegionBase[KK_WADDR_W-1:RegionAddrW]);
  assign distance = open_word - rd_req_i.addr[RegionAddrW-1:0];

  // serve the open word's row from the bank while the read pointer is a lap behind, because in a
  // nearly full region that row still holds the oldest unread word
  assign open_lead = write_ptr[KK_BPTR_W-1:ByteW] - ctrl_i.read_ptr[KK_BPTR_W-1:ByteW];
  assign open_current = open_lead < WordIndexW'(RegionWords);
  assign hit_open = (distance == '0) && open_current;
  assign hit_queue = (distance != '0) && (distance <= region_word_t'(queue_q.count));
  assign hit_slot = queue_q.head + slot_t'(queue_q.count) - slot_t'(distance);
  assign bypass_code_d = hit_open ? open_code_q : slot_code_q[hit_slot];

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      bypass_code_q <= '0;
    end else if (request_here) begin
      bypass_code_q <= bypass_code_d;
    end
  end

  logic bypass_hit_q;

  kk_tmr_reg #(
      .T(logic)
  ) u_bypass_hit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (request_here && (hit_open || hit_queue)),
      .q_o       (bypass_hit_q),
      .mismatch_o(mismatch[7])
  );

  assign byp_o.hit = bypass_hit_q;
  assign byp_o.code = bypass_code_q;

  // the input stage stands in for the event register
  assign bad_packet_o = bad_packet;
  assign drop_o = drop;
  assign suppressed_o = suppressed;

  assign mismatch_o = (|mismatch) || suppress_mismatch || word_error_q;

`ifndef SYNTHESIS
  logic check_rst_n;
  assign check_rst_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  // a full queue never receives a fifth word
  a_queue_overflow :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      push |-> queue_q.count < count_t'(QueueDepth));

  a_queue_count :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      queue_q.count <= count_t'(QueueDepth));

  a_write_handshake :
  assert property (@(posedge clk_i) disable iff (!check_rst_n) wr_ready_i |-> wr_valid_o);

  // the oldest word only leaves through a write, a roll-back, a suppression or a clear
  logic write_waits;
  assign write_waits = wr_valid_o && !wr_ready_i && !ctrl_i.clear && !restore;

  a_write_kept :
  assert property (@(posedge clk_i) disable iff (!check_rst_n) write_waits |=> wr_valid_o);

  a_write_stable :
  assert property (@(posedge clk_i) disable iff (!check_rst_n) write_waits |=> $stable(wr_req_o));

  // outside a clear the pointer ahead holds this cycle's commit
  a_held_pointer :
  assert property (@(posedge clk_i) disable iff (!check_rst_n) !ctrl_i.clear |-> held_q == commit_d);

  a_commit_spacing :
  assert property (@(posedge clk_i) disable iff (!check_rst_n) commit |-> visibility_q.pipe == '0);

  a_packet_span :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      (write_ptr - commit_q) <= kk_bptr_t'(256));

  a_region_bound :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      state_q == RxSync |-> (write_ptr - read_ptr_q) <= kk_bptr_t'(CFG.region_bytes));

  a_word_error_counted :
  assert property (@(posedge clk_i) disable iff (!check_rst_n) (|word_error) |=> mismatch_o);

  // a word with a double-bit error is written back poisoned
  logic [KK_CHECK_W-1:0] open_written_syndrome;
  assign open_written_syndrome = open_code_d[KK_WORD_W+:KK_CHECK_W] ^ kk_secded_check(
      open_code_d[KK_WORD_W-1:0]
  );

  a_open_poisoned :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      open_ded && !ctrl_i.clear && !restore && !(store && byte_index == '0)
      |-> open_written_syndrome == KK_SECDED_POISON);

  a_open_upset_poisoned :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      open_upset |-> open_written_syndrome == KK_SECDED_POISON);

  a_rollback_poisoned :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      rollback && rollback_ded && !ctrl_i.clear |-> open_written_syndrome == KK_SECDED_POISON);

  a_store_in_packet :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      store |-> state_q inside {RxSync, RxPayload});

  logic [KK_CHECK_W-1:0] refill_syndrome;
  assign refill_syndrome = push_code[KK_WORD_W+:KK_CHECK_W] ^ kk_secded_check(
      push_code[KK_WORD_W-1:0]
  );

  a_refill_poisoned :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      refill && rollback_ded |-> refill_syndrome == KK_SECDED_POISON);

  // the words that a roll-back trims from the queue after this cycle's pop
  logic   trim_all;
  count_t rollback_trim;

  assign trim_all = uncommitted_words >= WordIndexW'(count_popped);
  assign rollback_trim = trim_all ? count_popped : count_t'(uncommitted_words);

  a_kept_words :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      kept_words == count_popped - rollback_trim);

  a_refill_room :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      refill && !ctrl_i.clear |-> kept_words < count_t'(QueueDepth));

  // the word queued again is the newest one
  slot_t newest_slot;
  assign newest_slot = queue_q.head + slot_t'(queue_q.count) - slot_t'(1);

  a_refill_newest :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      refill && !ctrl_i.clear |=> queue_q.count != '0 && newest_slot == $past(
      refill_slot
  ));

  a_crc_match :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      packet_end |-> crc_match == (crc_out == '0));

  a_suppressed_event :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      suppressed_o |-> packet_end && crc_match && !bad_packet_o);

  // every packet end leaves the write pointer at the commit pointer
  a_packet_end_pointers :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      packet_end && !ctrl_i.clear |=> write_ptr == commit_q);

  // length byte and suppression pair of the packet in reception, recorded apart from the ingest
  logic [7:0] check_length;
  kk_suppress_t check_pair;

  always_ff @(posedge clk_i) begin
    if (store && state_q == RxSync) begin
      check_length <= byte_data;
      check_pair   <= suppress_i;
    end
  end

  logic     check_armed;
  kk_bptr_t check_step;
  kk_bptr_t check_commit;

  assign check_armed = check_pair.enable && check_length > 8'(check_pair.keep);
  assign check_step = !suppressed ? kk_bptr_t'(check_length) + 1'b1 :
      check_pair.keep == '0 ? '0 : kk_bptr_t'(check_pair.keep) + 1'b1;
  assign check_commit = commit_q + check_step;

  a_suppressed_pair :
  assert property (@(posedge clk_i) disable iff (!check_rst_n) suppressed |-> check_armed);

  // a good packet commits L + 1 bytes, KEEP + 1 when shortened and none when removed
  a_commit_step :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      packet_end && crc_match && !ctrl_i.clear |=> commit_q == $past(
      check_commit
  ));
`endif

endmodule

// channel numbers, sizes and word indexes travel as int and use only their low bits
// verilator lint_off UNUSEDSIGNAL
module tb_readout;

  import kk_pkg::*;

  localparam kk_cfg_t CFG = KK_CFG_DEFAULT;
  localparam int N = CFG.channels;
  localparam int R = CFG.region_bytes;
  localparam int REGION_WORDS = R / KK_WORD_BYTES;
  localparam int FRAME = KK_FRAME_CYCLES;
  localparam int BURSTS = KK_STAGE_BURSTS;
  localparam int RING_WORDS = KK_RING_WORDS;
  localparam int USED_MAX = KK_RING_WORDS - KK_BURST_WORDS_MAX;
  localparam int BACKLOG_MAX = KK_READ_BACKLOG_MAX;
  localparam int STAGE_CYCLES = KK_STAGE_FRAMES * KK_FRAME_CYCLES;
  localparam int PAYLOAD_BYTES = KK_UP_PAYLOAD_BYTES;
  localparam int HALF_PERIOD = 5;
  localparam longint WATCHDOG_CYCLES = 6_000_000;
  localparam int MAX_REPORTS = 30;
  localparam int DRAIN_FRAMES = N * R / 24 + 500;
  localparam int RANDOM_RUNS = 6;
  localparam int RANDOM_FRAMES = 1500;
  localparam int RELOAD_FRAMES = 1200;

  // framer pull policies
  localparam int PULL_GREEDY = 0;
  localparam int PULL_RANDOM = 1;
  localparam int PULL_PACED = 2;

  // model of one held burst and the records it carries
  typedef struct {
    int        id;
    int        channel;
    int        words;
    int        first;
    bit [15:0] start;
    bit [15:0] commit;
    int        length;
    int        pkt_left;
    int        since_flag;
    longint    ready_cycle;
    bit        complete;
    bit        cut;
    bit        damaged;
    int        kept;
    bit        flag;
    bit        decided;
    bit        forced;
    bit [15:0] dropped;
    bit [15:0] next_read;
    int        next_pkt_left;
    int        next_since_flag;
    bit        data_done;
  } model_slot_t;

  typedef struct {
    int        channel;
    bit [15:0] start;
    bit [15:0] commit;
    longint    cycle;
  } model_grant_t;

  // dut ports
  logic                      clk;
  kk_rst_t                   rst_n;
  logic                      rst_vote_n;
  logic                      frame_en;
  kk_ingest_status_t [N-1:0] ingest_status;
  kk_ingest_ctrl_t   [N-1:0] ingest_ctrl;
  kk_ch_reg2hw_t     [N-1:0] ch_reg;
  kk_ch_hw2reg_t     [N-1:0] ch_hw2reg;
  logic                      core_reset;
  logic                      prio_reset;
  kk_rd_req_t                rd_req;
  kk_rd_rsp_t                rd_rsp;
  kk_rec_head_t              rec_head;
  kk_rec_pull_t              rec_pull;
  kk_chm_t                   chm;
  logic                      chm_pop;
  logic                      core_clear;
  kk_ch_t                    active_channel;
  logic                      active_valid;
  logic                      prio_pending;
  logic                      mismatch_sched;
  logic                      mismatch_stage;

  kk_readout #(
      .CFG(CFG)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .rst_vote_ni         (rst_vote_n),
      .frame_en_i          (frame_en),
      .ingest_i            (ingest_status),
      .ingest_o            (ingest_ctrl),
      .ch_reg_i            (ch_reg),
      .ch_hw2reg_o         (ch_hw2reg),
      .core_reset_i        (core_reset),
      .prio_reset_i        (prio_reset),
      .rd_req_o            (rd_req),
      .rd_rsp_i            (rd_rsp),
      .rec_head_o          (rec_head),
      .rec_pull_i          (rec_pull),
      .chm_o               (chm),
      .chm_pop_i           (chm_pop),
      .core_clear_o        (core_clear),
      .active_channel_o    (active_channel),
      .active_valid_o      (active_valid),
      .prio_reset_pending_o(prio_pending),
      .mismatch_sched_o    (mismatch_sched),
      .mismatch_stage_o    (mismatch_stage)
  );

  // bookkeeping
  longint              cycle;
  longint              total_cycles;
  int                  errors;
  int                  reports;
  int                  passed;
  int                  failed;
  int unsigned         rng;

  // register file side
  bit                  enable              [     N];
  bit           [ 7:0] shadow_burst        [     N];
  bit           [ 7:0] shadow_count        [     N];
  bit                  pulse_reset         [     N];
  bit                  pulse_overflow_clear[     N];
  bit                  pulse_core;
  bit                  pulse_prio;

  // fake ingest and buffer
  bit           [15:0] commit              [     N];
  bit           [15:0] shown               [     N];
  bit           [ 7:0] stream              [     N] [       65536];
  bit           [ 7:0] region              [     N] [           R];
  bit                  region_bad          [     N] [REGION_WORDS];
  bit                  poisoned            [     N] [        8192];
  bit                  poison_next         [     N];
  kk_rd_rsp_t          response_pipe       [     3];

  // traffic
  bit                  traffic_on;
  bit                  traffic_mask        [     N];
  int                  traffic_load;
  int                  length_min;
  int                  length_max;
  int                  poison_rate;

  // model
  bit           [15:0] m_read              [     N];
  bit           [15:0] m_commit            [     N];
  int                  m_pkt_left          [     N];
  int                  m_since_flag        [     N];
  bit                  m_pending           [     N];
  bit                  m_overflow          [     N];
  bit                  m_reset_request     [     N];
  bit                  m_reset_pending     [     N];
  bit                  m_marker_valid      [     N];
  bit                  m_flag_due          [     N];
  bit           [15:0] m_marker_dropped    [     N];
  int                  m_burst             [     N];
  int                  m_count             [     N];
  int                  m_events            [     N];
  int                  m_rr;
  int                  m_active;
  int                  m_bursts_left;
  bit                  m_in_transfer;
  bit                  m_prio_request;
  bit                  m_prio_pending;
  bit                  m_core_request;
  bit                  m_reloaded          [     N];
  int                  m_backlog;
  int                  m_last_words;
  int                  m_ring_tail;
  model_slot_t         m_slots             [     $];
  model_grant_t        m_grants            [     $];

  // statistics that directed cases read
  int                  grants_to           [     N];
  int                  dut_grants_to       [     N];
  longint              last_grant_cycle    [     N];
  int                  markers_ded;
  int                  markers_ring;
  int                  due_taken;
  int                  forced_flags;
  bit           [15:0] forced_starts       [     $];
  int                  markers_reset       [     N];
  int                  core_clears;
  int                  event_pulses        [     N];
  int                  full_pauses;
  int                  ring_holds;
  int                  backlog_holds;
  int                  queue_holds;
  int                  wrapped_grants;
  int                  wrap_cuts;
  bit                  poison_wrap;
  int                  max_held;
  int                  max_used;
  int                  m_grants_total;
  int                  ring_laps;
  int                  moved_drops;
  int                  marker_merges;
  bit                  measure_slots;
  int                  idle_slot_enables;
  longint              clear_cycle         [     N];
  int                  min_stage_slack;
  longint              staged_cycle        [BURSTS];

  // shadow loads at an enable whose priority reset or step 1 ended the transfer
  int                  prio_restarts;
  int                  drop_reloads;

  // one transfer followed from its start: model grants, data records seen at the record head,
  // and what the ports show of it
  int                  follow_channel;
  int                  follow_first;
  bit                  follow_open;
  int                  follow_expected     [     $];
  int                  follow_seen         [     $];
  int                  follow_enables;
  bit                  follow_counting;
  int                  follow_bursts;
  int                  follow_first_grant;
  int                  follow_port_burst;
  int                  follow_port_count;
  int                  follow_model_burst;
  int                  follow_model_count;

  // ring upsets: flipped words not yet read, those of them with two bits flipped, reads of
  // those past the record, and the disagreement pulses due and seen
  bit                  ring_watch;
  bit                  ring_flipped        [int];
  bit                  ring_double         [int];
  int                  double_reads_past;
  longint              ring_pulses_due     [     $];
  longint              ring_pulses_seen    [     $];

  // framer
  int                  pull_mode;
  int                  pause_rate;
  longint              pause_until;
  bit                  in_record;
  int                  taken;
  int                  budget;
  bit                  measure_idle;
  int                  idle_records;
  bit                  pull_done;
  bit                  pull_marker;

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  always @(posedge clk) begin
    total_cycles <= total_cycles + 1;
    if (total_cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // random numbers from a fixed seed
  function automatic int unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(next_random() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(next_random() % 100) < percent;
  endfunction

  task automatic fail(string message);
    errors++;
    if (reports < MAX_REPORTS) begin
      reports++;
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic int next_channel(int channel);
    return (channel + 1) % N;
  endfunction

  // fake ingest: append one packet of payload length
  task automatic add_packet(int channel, int length);
    bit [15:0] position;
    position = commit[channel];
    for (int i = 0; i <= length; i++) begin
      bit [7:0] value;
      int       word;
      value = (i == 0) ? 8'(length) : 8'(next_random());
      word  = int'(position) >> 3;
      if (position[2:0] == 3'd0) begin
        poisoned[channel][word] = poison_next[channel] ||
            (poison_rate > 0 && int'(next_random() % 1000) < poison_rate);
        poison_next[channel] = 1'b0;
      end
      stream[channel][position] = value;
      region[channel][int'(position)%R] = value;
      region_bad[channel][(int'(position)%R)/KK_WORD_BYTES] = poisoned[channel][word];
      position++;
    end
    commit[channel] = position;
  endtask

  function automatic bit fits(int channel, int length);
    bit [15:0] used;
    used = commit[channel] + 16'(length + 1) - (m_read[channel] & 16'hFFF8);
    return int'(used) <= R;
  endfunction

  task automatic offer_packet(int channel, int length);
    if (fits(channel, length)) add_packet(channel, length);
  endtask

  // pad the stream to a word boundary
  task automatic align_stream(int channel);
    int gap;
    gap = (8 - int'(commit[channel][2:0])) % 8;
    if (gap == 1) add_packet(channel, 8);
    else if (gap > 1) add_packet(channel, gap - 1);
  endtask

  function automatic bit discarding(int channel);
    return m_core_request || m_reset_request[channel] || m_reset_pending[channel];
  endfunction

  task automatic clear_ingest(int channel);
    commit[channel] = '0;
    shown[channel] = '0;
    poison_next[channel] = 1'b0;
  endtask

  function automatic bit holding(int channel);
    foreach (m_slots[i]) begin
      if (m_slots[i].channel == channel) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit staging(int channel);
    foreach (m_slots[i]) begin
      if (m_slots[i].channel == channel && !m_slots[i].complete) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int used_words();
    int used;
    used = 0;
    foreach (m_slots[i]) used += m_slots[i].words;
    return used;
  endfunction

  // room for a grant at this enable: queue entry, ring words and read backlog
  function automatic bit room();
    return m_slots.size() < BURSTS && used_words() <= USED_MAX && m_backlog <= BACKLOG_MAX;
  endfunction

  function automatic bit staging_any();
    foreach (m_slots[i]) begin
      if (!m_slots[i].complete) return 1'b1;
    end
    return 1'b0;
  endfunction

  // model reset, as after rst_ni
  task automatic model_reset();
    for (int c = 0; c < N; c++) begin
      m_read[c] = '0;
      m_commit[c] = '0;
      m_pkt_left[c] = 0;
      m_since_flag[c] = 7;
      m_pending[c] = 1'b0;
      m_overflow[c] = 1'b0;
      m_reset_request[c] = 1'b0;
      m_reset_pending[c] = 1'b0;
      m_marker_valid[c] = 1'b0;
      m_marker_dropped[c] = '0;
      m_flag_due[c] = 1'b0;
      m_burst[c] = 128;
      m_count[c] = 1;
      m_events[c] = 0;
      event_pulses[c] = 0;
      clear_ingest(c);
    end
    m_rr = 0;
    m_active = 0;
    m_bursts_left = 0;
    m_in_transfer = 1'b0;
    m_prio_request = 1'b0;
    m_prio_pending = 1'b0;
    m_core_request = 1'b0;
    m_backlog = 0;
    m_last_words = 0;
    m_ring_tail = 0;
    m_slots.delete();
    m_grants.delete();
    in_record = 1'b0;
    taken = 0;
    budget = 0;
    for (int k = 0; k < 3; k++) begin
      response_pipe[k] = '0;
    end
  endtask

  // a granted burst: its records and the context after it, from the stream
  function automatic model_slot_t make_slot(int channel, bit [15:0] visible);
    model_slot_t        slot;
    bit          [15:0] difference;
    int                 words;
    int                 remaining;
    slot.id = m_grants_total;
    slot.channel = channel;
    slot.start = m_read[channel];
    slot.commit = visible;
    difference = visible - m_read[channel];
    slot.length = (int'(difference) < m_burst[channel]) ? int'(difference) : m_burst[channel];
    slot.pkt_left = m_pkt_left[channel];
    slot.since_flag = m_since_flag[channel];
    slot.ready_cycle = cycle + longint'(STAGE_CYCLES);
    slot.complete = 1'b0;
    slot.data_done = 1'b0;
    slot.cut = 1'b0;
    slot.damaged = 1'b0;
    slot.kept = slot.length;
    words = (int'(slot.start[2:0]) + slot.length + 7) / 8;
    slot.words = words;
    slot.first = m_ring_tail;

    // a double-bit error planted in the first word past the end of the ring
    if (slot.first + words > RING_WORDS) begin
      wrapped_grants++;
      if (poison_wrap) begin
        int word;
        word = (int'(slot.start) / 8 + RING_WORDS - slot.first) % 8192;
        poisoned[channel][word] = 1'b1;
        region_bad[channel][word%REGION_WORDS] = 1'b1;
        wrap_cuts++;
      end
    end

    for (int w = 0; w < words; w++) begin
      int word;
      word = (int'(slot.start) / 8 + w) % 8192;
      if (!slot.cut && poisoned[channel][word]) begin
        slot.cut  = 1'b1;
        slot.kept = (w == 0) ? 0 : 8 * w - int'(slot.start[2:0]);
      end
    end
    slot.flag = slot.since_flag == 7 && slot.pkt_left < slot.kept;
    slot.decided = 1'b0;
    slot.forced = 1'b0;
    slot.dropped = slot.commit - (slot.start + 16'(slot.kept));
    if (slot.cut) begin
      slot.next_read = slot.commit;
      slot.next_pkt_left = 0;
      slot.next_since_flag = 7;
    end else begin
      remaining = slot.pkt_left;
      for (int i = 0; i < slot.length; i++) begin
        bit [15:0] position;
        position = slot.start + 16'(i);
        if (remaining == 0) remaining = int'(stream[channel][position]);
        else remaining--;
      end
      slot.next_read = slot.start + 16'(slot.length);
      slot.next_pkt_left = remaining;
      slot.next_since_flag = slot.flag ? 0 : (slot.since_flag == 7 ? 7 : slot.since_flag + 1);
    end
    return slot;
  endfunction

  // shadow set into the active set of every channel out of a transfer
  task automatic load_shadows();
    for (int c = 0; c < N; c++) begin
      m_reloaded[c] = 1'b0;
      if (!(m_in_transfer && m_active == c)) begin
        m_reloaded[c] = m_burst[c] != int'(shadow_burst[c]) || m_count[c] != int'(shadow_count[c]);
        m_burst[c] = int'(shadow_burst[c]);
        m_count[c] = int'(shadow_count[c]);
      end
    end
  endtask

  function automatic int first_from(bit eligible[N], int start);
    for (int i = 0; i < N; i++) begin
      if (eligible[(start+i)%N]) return (start + i) % N;
    end
    return -1;
  endfunction

  // model of one frame enable
  task automatic model_enable();
    bit [15:0] visible     [N];
    bit        request     [N];
    bit        reset_now   [N];
    bit        eligible    [N];
    bit        prio_now;
    bit        prio_done;
    int        granted;
    int        reset_ended;
    int        drop_ended;

    // read backlog after the previous enable's grant
    m_backlog = m_backlog + m_last_words - FRAME;
    if (m_backlog < 0) m_backlog = 0;
    m_last_words = 0;

    // completions
    foreach (m_slots[i]) begin
      if (!m_slots[i].complete && m_slots[i].ready_cycle == cycle) begin
        m_slots[i].complete = 1'b1;
        m_read[m_slots[i].channel] = m_slots[i].next_read;
        m_pkt_left[m_slots[i].channel] = m_slots[i].next_pkt_left;
        m_since_flag[m_slots[i].channel] = m_slots[i].next_since_flag;
      end
    end

    for (int c = 0; c < N; c++) begin
      if (pulse_overflow_clear[c]) m_overflow[c] = 1'b0;
      visible[c] = commit[c];
      request[c] = commit[c] != shown[c];
      shown[c] = commit[c];
      m_commit[c] = visible[c];
      m_events[c] = 0;
    end

    // priority reset
    prio_now = m_prio_pending || m_prio_request;
    prio_done = prio_now && !staging_any();
    reset_ended = -1;
    if (prio_done) begin
      if (m_in_transfer) reset_ended = m_active;
      m_in_transfer = 1'b0;
      m_rr = 0;
    end
    m_prio_pending = prio_now && !prio_done;
    m_prio_request = 1'b0;

    // uplink core reset
    if (m_core_request) begin
      core_clears++;
      for (int c = 0; c < N; c++) begin
        m_read[c] = '0;
        m_commit[c] = '0;
        m_pkt_left[c] = 0;
        m_since_flag[c] = 7;
        m_pending[c] = 1'b0;
        m_reset_request[c] = 1'b0;
        m_reset_pending[c] = 1'b0;
        m_marker_valid[c] = 1'b0;
        m_flag_due[c] = 1'b0;
        clear_ingest(c);
      end
      m_slots.delete();
      m_rr = 0;
      m_active = 0;
      m_bursts_left = 0;
      m_in_transfer = 1'b0;
      m_prio_pending = 1'b0;
      m_core_request = 1'b0;
      m_backlog = 0;
      m_ring_tail = 0;
      in_record = 1'b0;
      taken = 0;
      follow_open = 1'b0;
      load_shadows();
      return;
    end

    // channel resets
    for (int c = 0; c < N; c++) begin
      reset_now[c] = m_reset_request[c] || m_reset_pending[c];
      m_reset_request[c] = 1'b0;
      m_reset_pending[c] = 1'b0;
      if (reset_now[c] && !holding(c)) begin
        if (m_marker_valid[c]) marker_merges++;
        m_marker_dropped[c] = (m_marker_valid[c] ? m_marker_dropped[c] : 16'd0) +
            (visible[c] - m_read[c]);
        m_marker_valid[c] = 1'b1;
        markers_reset[c]++;
        clear_cycle[c] = cycle;
        m_read[c] = '0;
        m_commit[c] = '0;
        m_pkt_left[c] = 0;
        m_since_flag[c] = 7;
        m_flag_due[c] = 1'b0;
        m_pending[c] = 1'b0;
        request[c] = 1'b0;
        clear_ingest(c);
      end else if (reset_now[c]) begin
        m_reset_pending[c] = 1'b1;
      end
    end

    // eligibility
    for (int c = 0; c < N; c++) begin
      eligible[c] = enable[c] && visible[c] != m_read[c] && !staging(c) && !reset_now[c] &&
          !m_prio_pending;
    end

    // grant rule
    granted = -1;
    drop_ended = -1;
    if (m_in_transfer && !staging(m_active) && !eligible[m_active]) begin
      if (room() && first_from(
              eligible, m_rr
          ) != first_from(
              eligible, next_channel(m_active)
          )) begin
        moved_drops++;
      end
      m_in_transfer = 1'b0;
      m_rr = next_channel(m_active);
      drop_ended = m_active;
    end

    // The shadow set loads after the priority reset and step 1 have ended their transfers, so
    // a channel whose transfer ended at this enable is granted on its new configuration.
    load_shadows();
    if (reset_ended >= 0 || drop_ended >= 0) follow_open = 1'b0;

    if (!room() && first_from(eligible, 0) >= 0) begin
      if (m_slots.size() == BURSTS) queue_holds++;
      else if (used_words() > USED_MAX) ring_holds++;
      else backlog_holds++;
    end
    if (room()) begin
      if (m_in_transfer && eligible[m_active]) begin
        granted = m_active;
        m_bursts_left--;
        if (m_bursts_left == 0) begin
          m_in_transfer = 1'b0;
          m_rr = next_channel(m_active);
        end
      end else begin
        for (int i = 0; i < N; i++) begin
          int c;
          c = (m_rr + i) % N;
          if (granted < 0 && eligible[c] && !(m_in_transfer && c == m_active)) granted = c;
        end
        if (granted >= 0) begin
          m_rr = next_channel(granted);
          if (!m_in_transfer) begin
            m_active = granted;
            m_bursts_left = m_count[granted] - 1;
            m_in_transfer = m_bursts_left > 0;
          end
        end
      end
    end

    if (measure_slots && granted < 0 && room()) idle_slot_enables++;

    if (granted >= 0) begin
      model_grant_t grant;
      model_slot_t  slot;
      slot = make_slot(granted, visible[granted]);
      m_slots.push_back(slot);
      m_last_words = slot.words;
      if (m_ring_tail + slot.words >= RING_WORDS) ring_laps++;
      m_ring_tail = (m_ring_tail + slot.words) % RING_WORDS;
      if (m_slots.size() > max_held) max_held = m_slots.size();
      if (used_words() > max_used) max_used = used_words();
      m_grants_total++;
      grant.channel = granted;
      grant.start   = m_read[granted];
      grant.commit  = visible[granted];
      grant.cycle   = cycle;
      m_grants.push_back(grant);
      grants_to[granted]++;
      last_grant_cycle[granted] = cycle;
      if (follow_open && granted == follow_channel) follow_expected.push_back(slot.kept);
      if (granted == reset_ended && m_reloaded[granted]) prio_restarts++;
    end
    if (drop_ended >= 0 && m_reloaded[drop_ended]) drop_reloads++;
    follow_open = follow_open && m_in_transfer && m_active == follow_channel;

    // pending and overflow
    for (int c = 0; c < N; c++) begin
      if (request[c] && m_pending[c] && granted != c) begin
        m_overflow[c] = 1'b1;
        m_events[c]   = 1;
      end
      m_pending[c] = request[c] || (m_pending[c] && granted != c);
    end
  endtask

  // expected head record
  function automatic bit head_ready();
    return m_slots.size() > 0 && m_slots[0].ready_cycle <= cycle;
  endfunction

  function automatic bit head_is_marker();
    return m_slots[0].data_done || m_slots[0].kept == 0;
  endfunction

  // a cut or damaged record is followed by a marker from the same burst
  function automatic bit marker_follows(model_slot_t slot);
    return slot.cut || slot.damaged;
  endfunction

  function automatic int head_length();
    return head_is_marker() ? KK_MARK_BYTES : m_slots[0].kept;
  endfunction

  function automatic bit [7:0] head_byte(int index);
    bit [23:0] marker;
    marker = {
      m_slots[0].damaged ? KK_MARK_RING_DED : KK_MARK_DED,
      m_slots[0].cut ? m_slots[0].dropped : 16'h0000
    };
    if (head_is_marker()) return marker[23-8*index-:8];
    return stream[m_slots[0].channel][m_slots[0].start+16'(index)];
  endfunction

  // A data record of a flag-due channel with a packet start in its kept bytes carries the start
  // flag. Nothing changes the channel's flag-due state between the release of the burst ahead and
  // the load, so the choice is made at whichever of the two the model meets first.
  task automatic decide_flag(int slot);
    int channel;
    if (m_slots[slot].decided) return;
    channel = m_slots[slot].channel;
    m_slots[slot].decided = 1'b1;
    if (m_flag_due[channel] && m_slots[slot].pkt_left < m_slots[slot].kept) begin
      m_slots[slot].forced = 1'b1;
      m_flag_due[channel]  = 1'b0;
      due_taken++;
    end
  endtask

  function automatic bit head_flag();
    return !head_is_marker() && (m_slots[0].flag || m_slots[0].forced);
  endfunction

  function automatic int header_bytes();
    return head_flag() ? 4 : 3;
  endfunction

  // fake framer: checks the head and pulls bytes
  task automatic framer_act();
    bit expected;
    bit core_now;
    int take;
    int limit;
    rec_pull  = '0;
    chm_pop   = 1'b0;
    pull_done = 1'b0;
    core_now  = frame_en && m_core_request;
    expected  = head_ready();
    if (expected) decide_flag(0);

    if (frame_en) begin
      budget = (budget + PAYLOAD_BYTES > PAYLOAD_BYTES) ? PAYLOAD_BYTES : budget + PAYLOAD_BYTES;
    end

    if (rec_head.valid !== expected) begin
      fail($sformatf("record valid %0b, expected %0b", rec_head.valid, expected));
    end
    if (in_record && !expected) begin
      in_record = 1'b0;
      return;
    end
    if (expected && rec_head.valid === 1'b1) begin
      kk_rec_kind_e kind;
      int           base;
      base = in_record ? taken : 0;
      kind = head_is_marker() ? KK_REC_MARKER : KK_REC_DATA;
      if (rec_head.kind !== kind || int'(rec_head.channel) != m_slots[0].channel ||
          int'(rec_head.length) != head_length() ||
          rec_head.start_flag !== head_flag() ||
          (rec_head.start_flag && int'(rec_head.start_offset) != m_slots[0].pkt_left)) begin
        fail($sformatf(
             "record head kind %0d channel %0d length %0d flag %0b offset %0d, expected %0d %0d %0d %0b %0d",
             rec_head.kind,
             rec_head.channel,
             rec_head.length,
             rec_head.start_flag,
             rec_head.start_offset,
             kind,
             m_slots[0].channel,
             head_length(),
             head_flag(),
             m_slots[0].pkt_left
             ));
      end
      for (int i = 0; i < 4 && base + i < head_length(); i++) begin
        if (rec_head.bytes[31-8*i-:8] !== head_byte(base + i)) begin
          fail($sformatf(
               "record channel %0d byte %0d is %02x, expected %02x",
               m_slots[0].channel,
               base + i,
               rec_head.bytes[31-8*i-:8],
               head_byte(
                   base + i
               )
               ));
        end
      end
    end
    if (core_now || rec_head.valid !== 1'b1 && !in_record && chm.valid !== 1'b1) begin
      if (!core_now && pull_mode == PULL_PACED && budget >= 3 && cycle >= pause_until) begin
        budget -= 3;
        if (measure_idle) idle_records++;
      end
      return;
    end

    // record boundary
    if (!in_record) begin
      if (cycle < pause_until) return;
      if (pause_rate > 0 && chance(pause_rate)) begin
        pause_until = cycle + longint'(pick(FRAME, 10 * FRAME));
        if (!room()) full_pauses++;
        return;
      end
      if (pull_mode == PULL_RANDOM && !chance(75)) return;
      if (chm.valid === 1'b1 && (!expected || chance(50))) begin
        if (pull_mode == PULL_PACED) begin
          if (budget < 3) return;
          budget -= 3 + KK_MARK_BYTES;
        end
        chm_pop = 1'b1;
        return;
      end
      if (!expected) return;
      if (pull_mode == PULL_PACED) begin
        if (budget < header_bytes()) return;
        budget -= header_bytes();
      end
      in_record = 1'b1;
      taken = 0;
      if (m_slots[0].channel == follow_channel && m_slots[0].id >= follow_first &&
          !head_is_marker()) begin
        follow_seen.push_back(rec_head.valid === 1'b1 ? int'(rec_head.length) : -1);
      end
      if (head_flag() && !m_slots[0].flag) begin
        forced_flags++;
        forced_starts.push_back(m_slots[0].start);
      end
    end

    // payload bytes
    limit = head_length() - taken;
    if (limit > 4) limit = 4;
    case (pull_mode)
      PULL_GREEDY: take = limit;
      PULL_RANDOM: take = chance(20) ? pick(0, limit) : limit;
      default: begin
        take = (budget < limit) ? budget : limit;
        if (take < 0) take = 0;
        budget -= take;
      end
    endcase
    rec_pull.take = 3'(take);
    if (taken + take == head_length()) begin
      rec_pull.done = 1'b1;
      pull_done = 1'b1;
      pull_marker = head_is_marker();
    end
    note_ring_reads(taken, take, rec_pull.done);
    taken += take;
  endtask

  // ring words that the record head reads in this cycle; a double-bit word of the record
  // damages it
  task automatic note_ring_read(int slot, int word);
    int index;
    bit carries;
    index = (m_slots[slot].first + word) % RING_WORDS;
    carries = m_slots[slot].kept > 0 && 8 * word < int'(m_slots[slot].start[2:0]) + m_slots[slot].kept;
    if (ring_double.exists(index) && !carries) double_reads_past++;
    if (!ring_flipped.exists(index) || !carries) return;
    if (ring_double.exists(index)) begin
      m_slots[slot].damaged = 1'b1;
      m_flag_due[m_slots[slot].channel] = 1'b1;
    end
    ring_flipped.delete(index);
    ring_double.delete(index);
    if (ring_pulses_due.size() == 0 || ring_pulses_due[$] != cycle + 1) begin
      ring_pulses_due.push_back(cycle + 1);
    end
  endtask

  task automatic note_ring_reads(int previous, int take, bit done);
    int position;
    if (done && (head_is_marker() || !marker_follows(m_slots[0])) && m_slots.size() > 1) begin
      decide_flag(1);
    end
    if (!ring_watch) return;

    // a release loads the next burst's first two words
    if (done) begin
      if ((head_is_marker() || !marker_follows(
              m_slots[0]
          )) && m_slots.size() > 1 && m_slots[1].ready_cycle <= cycle) begin
        note_ring_read(1, 0);
        note_ring_read(1, 1);
      end
      return;
    end

    // a take into word k - 1 fetches word k
    if (head_is_marker()) return;
    position = int'(m_slots[0].start[2:0]) + previous;
    if ((position + take) / 8 != position / 8) note_ring_read(0, (position + take) / 8 + 1);
  endtask

  // outputs that are not records
  task automatic check_outputs();
    bit expected_clear;
    int lowest;

    if (frame_en) begin
      if (m_grants.size() != 0) begin
        fail($sformatf(
             "grant to channel %0d at cycle %0d never seen", m_grants[0].channel, m_grants[0].cycle
             ));
        m_grants.delete();
      end
      for (int c = 0; c < N; c++) begin
        if (ch_hw2reg[c].pending !== m_pending[c] || ch_hw2reg[c].overflow !== m_overflow[c] ||
            ch_hw2reg[c].in_transfer !== (m_in_transfer && m_active == c) ||
            ch_hw2reg[c].reset_pending !== (m_reset_request[c] || m_reset_pending[c]) ||
            int'(ch_hw2reg[c].burst_active) != m_burst[c] ||
            int'(ch_hw2reg[c].count_active) != m_count[c] ||
            ch_hw2reg[c].read_ptr !== m_read[c] || ch_hw2reg[c].commit_ptr !== m_commit[c] ||
            ch_hw2reg[c].bad_packet_event !== 1'b0 || ch_hw2reg[c].drop_event !== 1'b0) begin
          fail($sformatf(
               "channel %0d status %0b%0b%0b%0b burst %0d count %0d P %0d K %0d, expected %0b%0b%0b%0b %0d %0d %0d %0d",
               c,
               ch_hw2reg[c].pending,
               ch_hw2reg[c].overflow,
               ch_hw2reg[c].in_transfer,
               ch_hw2reg[c].reset_pending,
               ch_hw2reg[c].burst_active,
               ch_hw2reg[c].count_active,
               ch_hw2reg[c].read_ptr,
               ch_hw2reg[c].commit_ptr,
               m_pending[c],
               m_overflow[c],
               m_in_transfer && m_active == c,
               m_reset_request[c] || m_reset_pending[c],
               m_burst[c],
               m_count[c],
               m_read[c],
               m_commit[c]
               ));
        end
        if (event_pulses[c] != m_events[c]) begin
          fail($sformatf(
               "channel %0d overflow events %0d, expected %0d", c, event_pulses[c], m_events[c]));
        end
        event_pulses[c] = 0;
      end
      // followed channel at the ports
      if (follow_channel >= 0) begin
        follow_enables++;
        if (follow_enables == 1) begin
          follow_port_burst  = int'(ch_hw2reg[follow_channel].burst_active);
          follow_port_count  = int'(ch_hw2reg[follow_channel].count_active);
          follow_model_burst = m_burst[follow_channel];
          follow_model_count = m_count[follow_channel];
        end
        if (follow_bursts > 0 && ch_hw2reg[follow_channel].in_transfer !== 1'b1) begin
          follow_counting = 1'b0;
        end
      end
      if (active_valid !== m_in_transfer || (m_in_transfer && int'(active_channel) != m_active)) begin
        fail($sformatf(
             "active %0b/%0d, expected %0b/%0d",
             active_valid,
             active_channel,
             m_in_transfer,
             m_active
             ));
      end
    end

    for (int c = 0; c < N; c++) begin
      if (ch_hw2reg[c].overflow_event === 1'b1) event_pulses[c]++;
      expected_clear = frame_en && (m_core_request ||
          ((m_reset_request[c] || m_reset_pending[c]) && !holding(c)));
      if (ingest_ctrl[c].read_ptr !== m_read[c] || ingest_ctrl[c].discard !== discarding(
              c
          ) || ingest_ctrl[c].clear !== expected_clear) begin
        fail($sformatf(
             "ingest %0d control P %0d discard %0b clear %0b, expected %0d %0b %0b",
             c,
             ingest_ctrl[c].read_ptr,
             ingest_ctrl[c].discard,
             ingest_ctrl[c].clear,
             m_read[c],
             discarding(
                 c
             ),
             expected_clear
             ));
      end
    end

    if (core_clear !== (frame_en && m_core_request)) begin
      fail($sformatf("core clear %0b, expected %0b", core_clear, frame_en && m_core_request));
    end
    if (prio_pending !== m_prio_pending) begin
      fail($sformatf("priority reset pending %0b, expected %0b", prio_pending, m_prio_pending));
    end
    if (mismatch_sched !== 1'b0 || (mismatch_stage !== 1'b0 && !ring_watch)) begin
      fail("voter mismatch without an upset");
    end
    if (ring_watch && mismatch_stage === 1'b1) ring_pulses_seen.push_back(cycle);
    if (ring_watch && mismatch_stage !== 1'b1 && mismatch_stage !== 1'b0) begin
      fail("staging mismatch unknown");
    end

    // staging slack, seen on the queue entries
    for (int b = 0; b < BURSTS; b++) begin
      if (dut.u_stage.burst_q[b].held && dut.u_stage.burst_d[b].staged &&
          !dut.u_stage.burst_q[b].staged) begin
        staged_cycle[b] = cycle;
      end
      if (dut.u_stage.due[b] && int'(cycle - staged_cycle[b]) < min_stage_slack) begin
        min_stage_slack = int'(cycle - staged_cycle[b]);
      end
    end

    // channel-reset markers, lowest channel first
    lowest = -1;
    for (int c = N - 1; c >= 0; c--) begin
      if (m_marker_valid[c]) lowest = c;
    end
    if (chm.valid !== (lowest >= 0) ||
        (lowest >= 0 && (int'(chm.channel) != lowest || chm.dropped !== m_marker_dropped[lowest]))) begin
      fail($sformatf(
           "channel marker %0b/%0d/%0d, expected %0b/%0d/%0d",
           chm.valid,
           chm.channel,
           chm.dropped,
           lowest >= 0,
           lowest,
           lowest >= 0 ? m_marker_dropped[lowest] : 0
           ));
    end

    // grants, in order and inside their frame
    if (dut.grant_valid === 1'b1) begin
      dut_grants_to[dut.grant_channel]++;
      if (follow_counting && follow_first_grant < 0) follow_first_grant = int'(dut.grant_channel);
      if (follow_counting && int'(dut.grant_channel) == follow_channel) follow_bursts++;
      if (m_grants.size() == 0) begin
        fail($sformatf("unexpected grant to channel %0d", dut.grant_channel));
      end else begin
        if (int'(dut.grant_channel) != m_grants[0].channel || dut.grant_start !== m_grants[0].start ||
            dut.grant_commit !== m_grants[0].commit || cycle - m_grants[0].cycle >= longint'(FRAME)) begin
          fail($sformatf(
               "grant %0d P %0d K %0d, expected %0d P %0d K %0d from cycle %0d",
               dut.grant_channel,
               dut.grant_start,
               dut.grant_commit,
               m_grants[0].channel,
               m_grants[0].start,
               m_grants[0].commit,
               m_grants[0].cycle
               ));
        end
        void'(m_grants.pop_front());
      end
    end
  endtask

  // fake buffer: three-cycle reads, double-bit errors from the poisoned words
  task automatic buffer_act();
    kk_rd_rsp_t response;
    response = '0;
    if (rd_req.valid === 1'b1) begin
      int channel;
      int word;
      channel = int'(rd_req.addr) / REGION_WORDS;
      word = int'(rd_req.addr) % REGION_WORDS;
      if (channel >= N || channel != int'(rd_req.channel)) begin
        fail($sformatf("read of word %0d for channel %0d", rd_req.addr, rd_req.channel));
        channel = 0;
      end
      response.valid = 1'b1;
      response.ded   = region_bad[channel][word];
      response.sbe   = chance(5);
      for (int b = 0; b < KK_WORD_BYTES; b++) begin
        response.data[63-8*b-:8] = region[channel][word*KK_WORD_BYTES+b];
      end
    end
    response_pipe[2] = response_pipe[1];
    response_pipe[1] = response_pipe[0];
    response_pipe[0] = response;
  endtask

  // traffic generator
  task automatic traffic_act();
    if (!traffic_on) return;
    for (int c = 0; c < N; c++) begin
      if (traffic_mask[c] && !discarding(c) && int'(next_random() % 900) < traffic_load) begin
        int length;
        length = pick(length_min, length_max);
        if (fits(c, length)) add_packet(c, length);
      end
    end
  endtask

  // one clock cycle, run by the engine below
  task automatic cycle_body();
    frame_en = (cycle % longint'(FRAME)) == 0;
    for (int c = 0; c < N; c++) begin
      ingest_status[c].commit_ptr = commit[c];
      ingest_status[c].held_ptr = commit[c];
      ingest_status[c].request = frame_en ? commit[c] != shown[c] : next_random() % 2 == 0;
      ch_reg[c] = '{
          enable: enable[c],
          reset: pulse_reset[c],
          overflow_clear: pulse_overflow_clear[c],
          suppress: 1'b0,
          burst_shadow: shadow_burst[c],
          count_shadow: shadow_count[c]
      };
    end
    core_reset = pulse_core;
    prio_reset = pulse_prio;
    rd_rsp = response_pipe[2];
    rec_pull = '0;
    chm_pop = 1'b0;
    #1;

    framer_act();
    #1;
    check_outputs();
    buffer_act();

    // release with the last byte of the record, or of the marker that follows it
    if (pull_done && dut.u_stage.release_head !== (pull_marker || !marker_follows(
            m_slots[0]
        ))) begin
      fail($sformatf(
           "release %0b at the end of a %s of channel %0d",
           dut.u_stage.release_head,
           pull_marker ? "marker" : "record",
           m_slots[0].channel
           ));
    end

    // model of the edge that ends this cycle
    if (chm_pop) begin
      for (int c = 0; c < N; c++) begin
        if (c == int'(chm.channel)) m_marker_valid[c] = 1'b0;
      end
    end
    if (frame_en) model_enable();
    if (pull_done) begin
      in_record = 1'b0;
      if (!pull_marker && marker_follows(m_slots[0])) m_slots[0].data_done = 1'b1;
      else begin
        if (pull_marker && m_slots[0].damaged) markers_ring++;
        else if (pull_marker) markers_ded++;
        void'(m_slots.pop_front());
      end
    end
    for (int c = 0; c < N; c++) begin
      if (pulse_reset[c]) m_reset_request[c] = 1'b1;
      if (pulse_overflow_clear[c] && !frame_en) m_overflow[c] = 1'b0;
    end
    if (pulse_prio) m_prio_request = 1'b1;
    if (pulse_core) m_core_request = 1'b1;
    traffic_act();
  endtask

  // cases ask this one process for cycles, because Verilator inlines a task at every call site
  longint steps_requested;
  longint steps_done;

  initial begin
    steps_requested = 0;
    steps_done = 0;
    forever begin
      wait (steps_done < steps_requested);
      cycle_body();
      @(posedge clk);
      #1;
      cycle++;
      for (int c = 0; c < N; c++) begin
        pulse_reset[c] = 1'b0;
        pulse_overflow_clear[c] = 1'b0;
      end
      pulse_core = 1'b0;
      pulse_prio = 1'b0;
      steps_done++;
    end
  end

  task automatic step();
    steps_requested++;
    wait (steps_done == steps_requested);
  endtask

  task automatic run_frames(int frames);
    for (int i = 0; i < frames * FRAME; i++) step();
  endtask

  task automatic run_to_enable();
    while (cycle % longint'(FRAME) != 0) step();
  endtask

  // stop traffic and let every record out
  task automatic drain();
    int quiet;
    traffic_on  = 1'b0;
    pause_rate  = 0;
    pause_until = 0;
    pull_mode   = PULL_GREEDY;
    for (int c = 0; c < N; c++) set_config(c, 128, 1);
    quiet = 0;
    for (int f = 0; f < DRAIN_FRAMES && quiet < 8; f++) begin
      run_frames(1);
      if (m_slots.size() == 0 && m_grants.size() == 0 && chm.valid !== 1'b1) quiet++;
      else quiet = 0;
    end
    if (quiet < 8) fail("records still pending after the drain");
  endtask

  // rst_ni in the middle of whatever runs
  task automatic apply_reset(int cycles);
    rst_n = '0;
    rst_vote_n = 1'b0;
    for (int c = 0; c < N; c++) begin
      pulse_reset[c] = 1'b0;
      pulse_overflow_clear[c] = 1'b0;
      enable[c] = 1'b1;
      shadow_burst[c] = KK_BURST_RESET;
      shadow_count[c] = KK_COUNT_RESET;
    end
    pulse_core = 1'b0;
    pulse_prio = 1'b0;
    rec_pull = '0;
    chm_pop = 1'b0;
    frame_en = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = '1;
    rst_vote_n = 1'b1;
    cycle = 0;
    model_reset();
  endtask

  task automatic set_config(int channel, int burst, int count);
    shadow_burst[channel] = 8'(burst);
    shadow_count[channel] = 8'(count);
  endtask

  task automatic start_case(int seed);
    rng = 32'h9E37_79B9 ^ (32'(seed) * 32'd2654435761);
    if (rng == 0) rng = 1;
    traffic_on = 1'b0;
    traffic_load = 0;
    length_min = 1;
    length_max = 40;
    poison_rate = 0;
    pull_mode = PULL_GREEDY;
    pause_rate = 0;
    pause_until = 0;
    measure_idle = 1'b0;
    idle_records = 0;
    full_pauses = 0;
    ring_holds = 0;
    backlog_holds = 0;
    queue_holds = 0;
    wrapped_grants = 0;
    wrap_cuts = 0;
    poison_wrap = 1'b0;
    max_held = 0;
    max_used = 0;
    m_grants_total = 0;
    ring_laps = 0;
    moved_drops = 0;
    marker_merges = 0;
    measure_slots = 1'b0;
    idle_slot_enables = 0;
    markers_ded = 0;
    markers_ring = 0;
    due_taken = 0;
    forced_flags = 0;
    forced_starts.delete();
    core_clears = 0;
    min_stage_slack = 1000;
    ring_watch = 1'b0;
    ring_pulses_due.delete();
    ring_pulses_seen.delete();
    ring_flipped.delete();
    ring_double.delete();
    double_reads_past = 0;
    prio_restarts = 0;
    drop_reloads = 0;
    follow_channel = -1;
    follow_open = 1'b0;
    follow_counting = 1'b0;
    for (int c = 0; c < N; c++) begin
      grants_to[c] = 0;
      dut_grants_to[c] = 0;
      last_grant_cycle[c] = -1;
      markers_reset[c] = 0;
      clear_cycle[c] = -1;
      poison_next[c] = 1'b0;
      traffic_mask[c] = 1'b1;
    end
    apply_reset(3);
  endtask

  function automatic bit all_served(int channels);
    for (int c = 0; c < channels; c++) begin
      if (grants_to[c] == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // cases
  task automatic case_round_robin();
    start_case(11);
    for (int c = 0; c < N; c++) set_config(c, 16 + 8 * (c % 4), 1 + c % 4);
    run_frames(2);
    traffic_on   = 1'b1;
    traffic_load = 60;
    length_min   = 1;
    length_max   = 60;
    run_frames(250);
    drain();
    if (!all_served(N)) fail("round-robin left a channel without a grant");
  endtask

  task automatic case_shadow_write();
    bit seen_transfer;
    start_case(12);
    set_config(0, 16, 8);
    for (int c = 0; c < 4; c++) begin
      repeat (20) offer_packet(c, pick(20, 40));
    end
    run_frames(1);
    traffic_on   = 1'b1;
    traffic_load = 300;
    length_min   = 20;
    length_max   = 40;
    while (!(m_in_transfer && m_active == 0 && m_bursts_left > 3)) step();
    run_to_enable();
    step();
    set_config(0, 64, 2);

    // the active set holds until this transfer ends
    seen_transfer = 1'b0;
    for (int f = 0; f < 80 && m_in_transfer && m_active == 0; f++) begin
      run_to_enable();
      if (m_in_transfer && m_active == 0) begin
        seen_transfer = 1'b1;
        if (ch_hw2reg[0].burst_active !== 8'd16 || ch_hw2reg[0].count_active !== 8'd8) begin
          fail("shadow write reached the active set during a transfer");
        end
      end
      step();
    end
    if (!seen_transfer || m_in_transfer && m_active == 0) fail("transfer did not end");
    run_frames(2);
    if (m_burst[0] != 64 || ch_hw2reg[0].burst_active !== 8'd64) begin
      fail("shadow burst size never loaded");
    end
    drain();
  endtask

  task automatic case_disable_enable();
    longint disabled_at;
    int     after;
    start_case(13);
    for (int c = 0; c < 4; c++) set_config(c, 32, 4);
    traffic_on   = 1'b1;
    traffic_load = 300;
    length_min   = 10;
    length_max   = 50;
    for (int c = 4; c < N; c++) enable[c] = 1'b0;
    run_frames(30);
    while (!(m_in_transfer && m_active == 1)) step();
    step();
    enable[1]   = 1'b0;
    disabled_at = cycle;
    for (int i = 0; i < 30 * FRAME; i++) begin
      if (dut.grant_valid === 1'b1 && dut.grant_channel == 5'd1 && cycle > disabled_at + 4) begin
        fail("grant to a disabled channel");
      end
      step();
    end
    after = grants_to[1];
    enable[1] = 1'b1;
    run_frames(30);
    if (grants_to[1] == after) fail("channel not served after it was enabled again");
    drain();
  endtask

  // transfers that end because the active channel stops being eligible, with the channel after
  // it skipped by the fill bursts and eligible again when the transfer ends
  task automatic case_transfer_drop();
    start_case(22);
    for (int c = 0; c < N; c++) begin
      set_config(c, 64, 1);
      traffic_mask[c] = c < 8;
      enable[c] = c < 8;
    end
    traffic_on   = 1'b1;
    traffic_load = 15;
    length_min   = 5;
    length_max   = 30;
    for (int k = 0; k < 14; k++) begin
      int victim;
      int skipped;
      victim = k % 7;
      skipped = victim + 1;
      traffic_mask[skipped] = 1'b0;
      set_config(victim, 16, 8);
      repeat (10) offer_packet(victim, 20);
      while (!(m_in_transfer && m_active == victim && m_bursts_left < 6 &&
               m_read[skipped] == commit[skipped] && !holding(
          skipped
      ))) begin
        step();
      end
      if (k % 2 == 0) enable[victim] = 1'b0;
      else pulse_reset[victim] = 1'b1;
      add_packet(skipped, 10);
      while (m_in_transfer && m_active == victim) step();
      enable[victim] = 1'b1;
      traffic_mask[skipped] = 1'b1;
      set_config(victim, 64, 1);
      run_frames(2);
    end
    $display("transfer drop: %0d drops decided by the restart point", moved_drops);
    if (moved_drops == 0) fail("no dropped transfer where the restart point changes the grant");
    drain();
  endtask

  task automatic case_preemption();
    start_case(14);
    for (int c = 0; c < N; c++) set_config(c, 128, 2);
    traffic_on = 1'b1;
    traffic_load = 200;
    length_min = 100;
    length_max = 255;
    pull_mode = PULL_PACED;
    pause_rate = 15;
    run_frames(400);
    if (full_pauses == 0) fail("no pause reached a staging engine without room");
    drain();
  endtask

  task automatic case_prio_reset();
    bit seen;
    start_case(15);
    for (int c = 0; c < N; c++) set_config(c, 64, 4);
    traffic_on   = 1'b1;
    traffic_load = 200;
    length_min   = 10;
    length_max   = 90;
    run_frames(30);
    seen = 1'b0;
    for (int k = 0; k < 3; k++) begin
      while (!staging_any() || cycle % longint'(FRAME) != 4) step();
      pulse_prio = 1'b1;
      step();
      for (int i = 0; i < 12 * FRAME; i++) begin
        if (prio_pending === 1'b1) seen = 1'b1;
        step();
      end
      if (prio_pending !== 1'b0) fail("priority reset never took effect");
    end
    if (!seen) fail("priority reset never waited for a burst");
    drain();
  endtask

  task automatic case_overflow();
    start_case(16);
    enable[2] = 1'b0;
    run_frames(1);
    step();
    add_packet(2, 10);
    run_to_enable();
    step();
    if (ch_hw2reg[2].pending !== 1'b0) fail("pending flag before the decision");
    step();
    step();
    if (ch_hw2reg[2].pending !== 1'b1 || ch_hw2reg[2].overflow !== 1'b0) fail("pending flag");
    add_packet(2, 10);
    run_to_enable();
    step();
    step();
    step();
    if (ch_hw2reg[2].overflow !== 1'b1) fail("overflow flag not set");

    // a clear in the enable cycle loses to the event there
    pulse_overflow_clear[2] = 1'b1;
    step();
    if (ch_hw2reg[2].overflow !== 1'b0) fail("overflow flag not cleared");
    add_packet(2, 10);
    run_to_enable();
    pulse_overflow_clear[2] = 1'b1;
    step();
    step();
    if (ch_hw2reg[2].overflow !== 1'b1) fail("event lost to a clear in the same enable");

    // a clear in the cycle after the enable wins
    add_packet(2, 10);
    run_to_enable();
    step();
    pulse_overflow_clear[2] = 1'b1;
    step();
    step();
    if (ch_hw2reg[2].overflow !== 1'b0) fail("clear after the enable did not win");

    enable[2] = 1'b1;
    run_frames(2);
    if (ch_hw2reg[2].pending !== 1'b0) fail("grant did not clear the pending flag");
    drain();
  endtask

  task automatic case_ded_cut();
    int previous;
    start_case(17);
    set_config(3, 128, 1);
    enable[3] = 1'b0;
    add_packet(3, 20);
    add_packet(3, 3);
    poison_next[3] = 1'b1;
    add_packet(3, 40);
    add_packet(3, 10);
    add_packet(3, 15);
    run_frames(1);
    enable[3] = 1'b1;
    run_frames(12);
    if (markers_ded != 1) fail("no double-bit marker");
    previous = grants_to[3];
    add_packet(3, 30);
    add_packet(3, 7);
    run_frames(12);
    if (grants_to[3] == previous) fail("stream did not resume after the cut");

    // a cut in the first word leaves only the marker
    align_stream(3);
    run_frames(12);
    poison_next[3] = 1'b1;
    add_packet(3, 50);
    run_frames(12);
    if (markers_ded != 2) fail("no marker for a cut in the first word");

    // random cuts with traffic
    traffic_on   = 1'b1;
    traffic_load = 150;
    poison_rate  = 40;
    length_min   = 1;
    length_max   = 120;
    run_frames(300);
    drain();
  endtask

  task automatic case_channel_reset();
    int            target;
    longint        written;
    bit     [15:0] granted_start;
    start_case(18);
    target = 5;
    for (int c = 0; c < N; c++) begin
      set_config(c, 64, 1);
      traffic_mask[c] = c == target;
    end
    traffic_on   = 1'b1;
    traffic_load = 40;
    length_min   = 10;
    length_max   = 60;
    repeat (30) offer_packet(target, pick(30, 60));
    run_frames(10);
    for (int k = 0; k < 4; k++) begin
      while (!(staging(target) && cycle - last_grant_cycle[target] == 6)) step();
      pulse_reset[target] = 1'b1;
      written = cycle;
      step();
      while (clear_cycle[target] < written) step();

      // traffic in the first cycle after the clear
      add_packet(target, 1);
      run_to_enable();
      step();
      granted_start = 16'hFFFF;
      for (int i = 0; i < FRAME; i++) begin
        if (dut.grant_valid === 1'b1 && int'(dut.grant_channel) == target) begin
          granted_start = dut.grant_start;
        end
        step();
      end
      if (granted_start !== 16'd0) fail("packet after the channel reset not granted at once");
      repeat (20) offer_packet(target, pick(30, 60));
      run_frames(8);
    end
    if (markers_reset[target] != 4) fail("channel reset markers missing");

    // two resets before the framer takes the first marker
    traffic_on = 1'b0;
    enable[target] = 1'b0;
    while (holding(target)) step();
    pause_until = cycle + 40 * FRAME;
    for (int k = 0; k < 2; k++) begin
      repeat (3) offer_packet(target, pick(10, 40));
      run_frames(2);
      pulse_reset[target] = 1'b1;
      written = cycle;
      step();
      while (clear_cycle[target] < written) step();
    end
    if (marker_merges != 1) fail("second reset did not meet a pending marker");
    enable[target] = 1'b1;
    drain();
  endtask

  task automatic case_three_grants();
    start_case(19);
    for (int c = 0; c < 3; c++) begin
      set_config(c, 128, 1);
      add_packet(c, 6);
    end
    run_frames(12);
    pull_mode = PULL_GREEDY;

    // 128 bytes from byte 7 of a word span 17 words
    run_to_enable();
    step();
    for (int c = 0; c < 3; c++) begin
      if (m_read[c] != 16'd7) fail("setup did not leave the pointer at 7");
      add_packet(c, 200);
    end
    run_frames(12);
    if (min_stage_slack < 1) fail("a burst was not staged before its ready enable");
    $display("three grants: staging slack %0d cycles", min_stage_slack);
    drain();
  endtask

  task automatic case_fill_bursts();
    start_case(20);
    for (int c = 0; c < N; c++) begin
      set_config(c, 32, 8);
      repeat (10) offer_packet(c, pick(20, 80));
    end
    traffic_on = 1'b1;
    traffic_load = 900;
    length_min = 20;
    length_max = 80;
    pull_mode = PULL_PACED;
    run_frames(20);
    measure_slots = 1'b1;
    measure_idle  = 1'b1;
    run_frames(300);
    measure_slots = 1'b0;
    measure_idle  = 1'b0;
    if (idle_slot_enables != 0) begin
      fail($sformatf("%0d enables left a slot free with every channel backlogged", idle_slot_enables
           ));
    end
    $display("fill bursts: %0d idle records in 300 frames at burst 32", idle_records);
    drain();
  endtask

  task automatic case_core_reset();
    start_case(21);
    for (int c = 0; c < N; c++) set_config(c, pick(8, 128), pick(1, 4));
    traffic_on = 1'b1;
    traffic_load = 150;
    length_min = 1;
    length_max = 100;
    pull_mode = PULL_RANDOM;
    for (int k = 0; k < 4; k++) begin
      run_frames(pick(20, 60));
      repeat (pick(0, 8)) step();
      pulse_core = 1'b1;
      if (k == 2) begin
        for (int c = 0; c < N; c += 3) pulse_reset[c] = 1'b1;
      end
      step();
      run_to_enable();
      step();
    end
    if (core_clears != 4) fail($sformatf("%0d core clears, expected 4", core_clears));
    run_frames(30);

    // rst_ni in mid-traffic, then a packet in the first cycle
    apply_reset(2);
    step();
    add_packet(0, 12);
    run_to_enable();
    step();
    step();
    step();
    if (dut.grant_valid !== 1'b1 || dut.grant_channel !== 5'd0) begin
      fail("packet from the first cycle after reset not granted");
    end
    drain();
  endtask

  // three large bursts at consecutive enables fill the read backlog, and a fourth fills the ring
  task automatic case_full_ring();
    int sizes[4];
    start_case(23);
    sizes = '{128, 128, 96, 128};
    for (int c = 0; c < N; c++) enable[c] = c < 4;
    for (int c = 0; c < 4; c++) begin
      set_config(c, sizes[c], 1);
      add_packet(c, 6);
    end
    run_frames(14);
    for (int c = 0; c < 4; c++) begin
      if (m_read[c] != 16'd7) fail("setup did not leave the pointer at 7");
    end

    // 17, 17 and 13 words, then 17 more that wait for the backlog
    pause_until = cycle + 40 * FRAME;
    for (int c = 0; c < 4; c++) begin
      add_packet(c, 250);
      run_to_enable();
      step();
    end
    run_frames(12);
    $display("full ring: %0d backlog holds, %0d ring holds, %0d words used at most", backlog_holds,
             ring_holds, max_used);
    if (backlog_holds == 0) fail("no grant held back by the read backlog");
    if (ring_holds == 0) fail("no grant held back by a full ring");
    if (max_used != RING_WORDS) fail("the ring never filled");
    drain();
  endtask

  // short bursts behind a paused framer fill the queue, and its indexes wrap many times
  task automatic case_queue_wrap();
    start_case(24);
    for (int c = 0; c < N; c++) begin
      set_config(c, 12, 1);
      traffic_mask[c] = c < 12;
      enable[c] = c < 12;
    end
    traffic_on = 1'b1;
    traffic_load = 400;
    length_min = 5;
    length_max = 20;
    pull_mode = PULL_PACED;
    for (int k = 0; k < 8; k++) begin
      pause_until = cycle + 12 * FRAME;
      run_frames(25);
    end
    $display("queue wrap: %0d grants, %0d queue holds, %0d held at most, %0d ring laps",
             m_grants_total, queue_holds, max_held, ring_laps);
    if (queue_holds == 0 || max_held != BURSTS) fail("the queue never filled");
    if (m_grants_total < 4 * BURSTS) fail("too few grants to wrap the queue");
    if (ring_laps < 2) fail("too few laps of the ring");
    drain();
  endtask

  // double-bit errors in words that lie past the end of the ring
  task automatic case_ring_cut();
    start_case(25);
    for (int c = 0; c < N; c++) begin
      set_config(c, 61, 1);
      traffic_mask[c] = c == 4 || c == 9;
      enable[c] = c == 4 || c == 9;
    end
    traffic_on = 1'b1;
    traffic_load = 600;
    length_min = 20;
    length_max = 60;
    pull_mode = PULL_PACED;
    run_frames(10);
    poison_wrap = 1'b1;
    for (int f = 0; f < 600 && wrap_cuts < 4; f++) run_frames(1);
    if (wrap_cuts < 4) fail("too few bursts wrapped around the ring");
    poison_wrap = 1'b0;
    run_frames(20);
    $display(
        "ring cut: %0d grants, %0d ring laps, %0d cuts past the ring end, %0d double-bit markers",
        m_grants_total, ring_laps, wrap_cuts, markers_ded);
    if (markers_ded < wrap_cuts) fail("a cut past the ring end sent no marker");
    drain();
  endtask

  // a channel reset while several ready bursts of the channel wait in the queue
  task automatic case_reset_queued();
    int     target;
    int     queued;
    longint written;
    start_case(26);
    target = 6;
    for (int c = 0; c < N; c++) begin
      set_config(c, 16, 8);
      traffic_mask[c] = c == target || c == target + 1;
      enable[c] = c == target || c == target + 1;
    end
    for (int k = 0; k < 2; k++) begin
      repeat (20) offer_packet(target, pick(20, 40));
      repeat (20) offer_packet(target + 1, pick(20, 40));
      traffic_on = 1'b1;
      traffic_load = 300;
      length_min = 20;
      length_max = 40;
      pull_mode = PULL_PACED;
      run_frames(4);
      pause_until = cycle + 30 * FRAME;
      run_frames(24);
      queued = 0;
      foreach (m_slots[i]) begin
        if (m_slots[i].channel == target) queued++;
      end
      pulse_reset[target] = 1'b1;
      written = cycle;
      step();
      while (clear_cycle[target] < written) step();
      $display("reset with queued bursts: %0d held at the write, cleared %0d cycles later", queued,
               clear_cycle[target] - written);
      if (queued < 2) fail("fewer than two bursts of the channel held at the reset");
      if (holding(target)) fail("channel cleared while it held a burst");
      run_frames(10);
    end
    if (markers_reset[target] != 2) fail("channel reset markers missing");
    drain();
  endtask

  // every channel backlogged: no idle record in steady state at 32, 64 and 128 bytes
  task automatic case_link_fill();
    int sizes[3];
    sizes = '{32, 64, 128};
    for (int k = 0; k < 3; k++) begin
      start_case(27 + k);
      for (int c = 0; c < N; c++) begin
        set_config(c, sizes[k], sizes[k] == 128 ? 1 : 8);
        repeat (10) offer_packet(c, pick(20, 80));
      end
      traffic_on = 1'b1;
      traffic_load = 900;
      length_min = 20;
      length_max = 80;
      pull_mode = PULL_PACED;
      run_frames(60);
      measure_idle = 1'b1;
      run_frames(400);
      measure_idle = 1'b0;
      $display("link fill: %0d idle records in 400 frames at burst %0d, %0d held at most",
               idle_records, sizes[k], max_held);
      if (idle_records != 0) fail($sformatf("idle records at burst %0d", sizes[k]));
      drain();
    end
  endtask

  task automatic case_random(int seed);
    start_case(seed);
    for (int c = 0; c < N; c++) set_config(c, pick(1, 128), pick(1, 6));
    traffic_on = 1'b1;
    traffic_load = pick(50, 400);
    length_min = 1;
    length_max = pick(10, 255);
    poison_rate = pick(0, 20);
    pull_mode = pick(PULL_GREEDY, PULL_PACED);
    pause_rate = pick(0, 5);
    for (int f = 0; f < RANDOM_FRAMES; f++) begin
      for (int i = 0; i < FRAME; i++) begin
        if (chance(1)) begin
          int c;
          c = pick(0, N - 1);
          case (pick(
              0, 7
          ))
            0: set_config(c, pick(1, 128), pick(1, 8));
            1: enable[c] = !enable[c] || chance(50);
            2: pulse_reset[c] = 1'b1;
            3: pulse_overflow_clear[c] = 1'b1;
            4: pulse_prio = 1'b1;
            5: if (chance(20)) pulse_core = 1'b1;
            6: pull_mode = pick(PULL_GREEDY, PULL_PACED);
            default: traffic_load = pick(20, 500);
          endcase
        end
        step();
      end
      if (chance(1) && next_random() % 4 == 0) begin
        apply_reset(pick(1, 4));
        step();
        add_packet(pick(0, N - 1), pick(1, 30));
      end
    end
    for (int c = 0; c < N; c++) enable[c] = 1'b1;
    drain();
    begin
      int grants;
      int clears;
      grants = 0;
      clears = 0;
      for (int c = 0; c < N; c++) begin
        grants += grants_to[c];
        clears += markers_reset[c];
      end
      $display("random seed %0d: %0d grants, %0d cuts, %0d channel clears, %0d core clears", seed,
               grants, markers_ded, clears, core_clears);
    end
  endtask

  // flip one or two bits of a ring word of a held burst; record bytes under a double-bit error
  // are expected as stored
  task automatic flip_ring(model_slot_t slot, int word, int first_bit, int second_bit = -1);
    int       index;
    int       bits  [2];
    kk_code_t code;
    index = (slot.first + word) % RING_WORDS;
    bits  = '{first_bit, second_bit};
    code  = dut.u_stage.u_ring.word_q[index];
    for (int i = 0; i < 2; i++) begin
      if (bits[i] >= 0) code[bits[i]] = !code[bits[i]];
      if (second_bit >= 0 && bits[i] >= 0 && bits[i] < KK_WORD_W) begin
        bit [15:0] position;
        position = (slot.start & 16'hFFF8) + 16'(8 * word + 7 - bits[i] / 8);
        if (int'(16'(position - slot.start)) < slot.kept) begin
          stream[slot.channel][position][bits[i]%8] = !stream[slot.channel][position][bits[i]%8];
        end
      end
    end
    dut.u_stage.u_ring.word_q[index] = code;
    ring_flipped[index] = 1'b1;
    if (second_bit >= 0) ring_double[index] = 1'b1;
  endtask

  // single and double upsets in the ring words of four held bursts, queued as A (channel 1),
  // C (channel 2), D (channel 3) and B (channel 1, from byte 5 of a word)
  task automatic case_ring_upset();
    model_slot_t slot_a;
    model_slot_t slot_b;
    model_slot_t slot_c;
    model_slot_t slot_d;
    int          wait_cycles;
    start_case(31);
    for (int c = 0; c < N; c++) enable[c] = c >= 1 && c <= 3;
    set_config(1, 128, 1);
    pause_until = cycle + 40 * FRAME;
    add_packet(1, 100);
    add_packet(2, 30);
    add_packet(3, 20);
    run_frames(2);
    add_packet(1, 60);
    wait_cycles = 0;
    while (!(m_slots.size() == 4 && m_slots[3].ready_cycle <= cycle) && wait_cycles < 30 * FRAME) begin
      step();
      wait_cycles++;
    end
    if (m_slots.size() != 4 || m_slots[3].ready_cycle > cycle || cycle >= pause_until) begin
      fail("four ready bursts not held behind the paused framer");
      drain();
      return;
    end
    slot_a = m_slots[0];
    slot_c = m_slots[1];
    slot_d = m_slots[2];
    slot_b = m_slots[3];
    if (slot_a.channel != 1 || slot_a.words != 13 || slot_c.channel != 2 || slot_c.words != 4 ||
        slot_d.channel != 3 || slot_d.words != 3 || slot_b.channel != 1 || slot_b.words != 9 ||
        slot_b.start[2:0] != 3'd5) begin
      fail("ring upset setup gave other bursts than planned");
    end

    // A: word 0 is already in the record head, word 5 is fetched by a take
    ring_watch = 1'b1;
    flip_ring(slot_a, 0, 5);
    flip_ring(slot_a, 5, 17);

    // C: word 0 is also fetched past the end of A's record, where it must not count
    flip_ring(slot_c, 0, 66);

    // D: two corrected words loaded in one cycle count once
    flip_ring(slot_d, 0, 40);
    flip_ring(slot_d, 1, 7);

    // B: double-bit words at the load and at a take, and a word past its record
    flip_ring(slot_b, 1, 3, 60);
    flip_ring(slot_b, 7, 9, 33);
    flip_ring(slot_b, 9, 20);

    pause_until = 0;
    for (int i = 0; i < 30 * FRAME && m_slots.size() != 0; i++) step();
    step();
    if (m_slots.size() != 0) fail("ring upset records not sent");
    if (ring_pulses_due.size() != 5) begin
      fail($sformatf(
           "%0d ring reads with an error seen by the model, expected 5", ring_pulses_due.size()));
    end
    check_ring_pulses();
    $display("ring upset: staging mismatch in cycles %p", ring_pulses_seen);
    ring_watch = 1'b0;
    drain();
  endtask

  // hold ready bursts of the given channels behind a paused framer, one packet each
  task automatic hold_bursts(int channels[], int lengths[], output bit ok);
    int wait_cycles;
    for (int c = 0; c < N; c++) enable[c] = 1'b0;
    pause_until = cycle + 40 * FRAME;
    foreach (channels[i]) begin
      enable[channels[i]] = 1'b1;
      set_config(channels[i], 128, 1);
      add_packet(channels[i], lengths[i]);
    end
    wait_cycles = 0;
    while (!(m_slots.size() == channels.size() && m_slots[$].ready_cycle <= cycle) &&
           wait_cycles < 30 * FRAME) begin
      step();
      wait_cycles++;
    end
    ok = m_slots.size() == channels.size() && m_slots[$].ready_cycle <= cycle &&
        cycle < pause_until;
    foreach (channels[i]) begin
      if (ok && m_slots[i].channel != channels[i]) ok = 1'b0;
    end
    if (!ok) fail("bursts not held behind the paused framer as planned");
  endtask

  // staging disagreements seen against the cycles of the model's ring reads with an error
  task automatic check_ring_pulses();
    if (ring_pulses_seen != ring_pulses_due) begin
      fail($sformatf("staging mismatch in cycles %p, expected %p", ring_pulses_seen, ring_pulses_due
           ));
    end
  endtask

  // let the held records out and compare the markers and disagreements with the model
  task automatic release_bursts(int ring_markers, int cut_markers, int pulses);
    pause_until = 0;
    for (int i = 0; i < 30 * FRAME && m_slots.size() != 0; i++) step();
    step();
    if (m_slots.size() != 0) fail("held records not sent");
    if (markers_ring != ring_markers || markers_ded != cut_markers) begin
      fail($sformatf(
           "%0d ring and %0d cut markers, expected %0d and %0d",
           markers_ring,
           markers_ded,
           ring_markers,
           cut_markers
           ));
    end
    if (ring_pulses_due.size() != pulses) begin
      fail($sformatf(
           "%0d ring reads with an error seen by the model, expected %0d",
           ring_pulses_due.size(),
           pulses
           ));
    end
    check_ring_pulses();
    ring_watch = 1'b0;
    ring_flipped.delete();
    ring_double.delete();
  endtask

  // double-bit ring words in four held bursts: P (channel 1) at a take, Q (channel 2) in word 0
  // and R (channel 3) in words 1 and 3 before their loads, and S (channel 4) with two corrected
  // words and a double-bit error in the free word after it. The last fetches of P and S read
  // Q's word 0 and the free word past their records.
  task automatic case_ring_damage();
    bit ok;
    start_case(32);
    hold_bursts('{1, 2, 3, 4}, '{100, 30, 40, 20}, ok);
    if (!ok) begin
      drain();
      return;
    end
    if (m_slots[0].words != 13 || m_slots[1].words != 4 || m_slots[2].words != 6 ||
        m_slots[3].words != 3) begin
      fail("ring damage setup gave other bursts than planned");
    end

    ring_watch = 1'b1;
    flip_ring(m_slots[0], 4, 10, 50);
    flip_ring(m_slots[1], 0, 3, 68);
    flip_ring(m_slots[2], 1, 8, 9);
    flip_ring(m_slots[2], 3, 0, 63);
    flip_ring(m_slots[3], 0, 30);
    flip_ring(m_slots[3], 2, 64);
    flip_ring(m_slots[3], 3, 12, 44);
    release_bursts(3, 0, 6);
    if (double_reads_past != 2) begin
      fail($sformatf("%0d reads of a double-bit word past a record, expected 2", double_reads_past
           ));
    end
    $display("ring damage: staging mismatch in cycles %p", ring_pulses_seen);

    // the channels go on after the damaged records
    for (int c = 1; c <= 4; c++) add_packet(c, 25);
    drain();
  endtask

  // bursts of channels 5 and 6 cut at word 4 by a bank error: channel 5 damaged in word 2,
  // which gives one marker of reason 0x04 with the cut's count, and channel 6 with a double-bit
  // ring word past the cut, which its last fetch reads and which leaves the marker of the cut
  task automatic case_ring_damage_cut();
    bit ok;
    start_case(33);
    for (int c = 5; c <= 6; c++) begin
      enable[c] = 1'b0;
      add_packet(c, 30);
      poison_next[c] = 1'b1;
    end
    hold_bursts('{5, 6}, '{40, 40}, ok);
    if (!ok) begin
      drain();
      return;
    end
    if (!m_slots[0].cut || m_slots[0].kept != 32 || !m_slots[1].cut || m_slots[1].kept != 32) begin
      fail("ring damage cut setup gave other cuts than planned");
    end

    ring_watch = 1'b1;
    flip_ring(m_slots[0], 2, 20, 21);
    flip_ring(m_slots[1], 4, 5, 70);
    release_bursts(1, 1, 1);
    if (double_reads_past != 1) begin
      fail($sformatf("%0d reads of a double-bit word past a cut, expected 1", double_reads_past));
    end
    drain();
  endtask

  // an uplink core reset between a damaged record and its marker discards the burst and the
  // marker, and the channels start again from a clean ring
  task automatic case_ring_damage_reset();
    bit ok;
    int wait_cycles;
    start_case(34);
    hold_bursts('{7, 8}, '{60, 30}, ok);
    if (!ok) begin
      drain();
      return;
    end

    ring_watch = 1'b1;
    flip_ring(m_slots[0], 3, 1, 2);
    flip_ring(m_slots[1], 1, 40, 41);
    pause_until = 0;
    wait_cycles = 0;
    while (!(m_slots.size() != 0 && m_slots[0].data_done) && wait_cycles < 10 * FRAME) begin
      step();
      wait_cycles++;
    end
    if (m_slots.size() == 0 || !m_slots[0].data_done || !m_slots[0].damaged) begin
      fail("damaged record of channel 7 not sent as planned");
    end
    pause_until = cycle + 20 * FRAME;
    pulse_core  = 1'b1;
    step();
    run_to_enable();
    step();
    if (m_slots.size() != 0 || core_clears != 1) fail("core reset did not discard the held bursts");
    pause_until = 0;
    run_frames(2);
    if (markers_ring != 0) fail("marker of a discarded burst sent");
    check_ring_pulses();
    ring_watch = 1'b0;
    ring_flipped.delete();
    ring_double.delete();

    for (int c = 7; c <= 8; c++) add_packet(c, 45);
    drain();
  endtask

  // flag-due state of a channel, in the model and in the staging unit
  task automatic check_flag_due(int channel, bit expected, string when);
    if (m_flag_due[channel] != expected || dut.u_stage.flag_due_q[channel] !== expected) begin
      fail($sformatf(
           "channel %0d flag-due %0b in the model and %0b in the design %s, expected %0b",
           channel,
           m_flag_due[channel],
           dut.u_stage.flag_due_q[channel],
           when,
           expected
           ));
    end
  endtask

  // hold the given number of ready bursts behind a paused framer
  task automatic hold_ready(int count, output bit ok);
    int wait_cycles;
    pause_until = cycle + 60 * FRAME;
    wait_cycles = 0;
    while (!(m_slots.size() >= count && m_slots[count-1].ready_cycle <= cycle) &&
           wait_cycles < 40 * FRAME) begin
      step();
      wait_cycles++;
    end
    ok = m_slots.size() >= count && m_slots[count-1].ready_cycle <= cycle && cycle < pause_until;
    if (!ok) fail($sformatf("%0d ready bursts not held behind the paused framer", count));
  endtask

  task automatic clear_marker_counts();
    markers_ring = 0;
    markers_ded  = 0;
    ring_pulses_due.delete();
    ring_pulses_seen.delete();
  endtask

  task automatic bad_word(int channel, int word);
    poisoned[channel][word] = 1'b1;
    region_bad[channel][word%REGION_WORDS] = 1'b1;
  endtask

  task automatic check_flags(int taken, int forced, bit [15:0] first_start = '0);
    if (due_taken != taken || forced_flags != forced ||
        forced != 0 && forced_starts[0] != first_start) begin
      fail($sformatf(
           "%0d flag-due loads and %0d forced flags (first at %p), expected %0d and %0d at %0d",
           due_taken,
           forced_flags,
           forced_starts,
           taken,
           forced,
           first_start
           ));
    end
  endtask

  // Channel 1 is damaged in its first record. Its second record holds no packet start and keeps
  // the channel flag-due, its third carries the forced flag at since_flag 1 and its fourth none.
  // Channel 2's records in between are not affected.
  task automatic case_damage_flag();
    bit ok;
    start_case(35);
    for (int c = 0; c < N; c++) enable[c] = 1'b0;
    set_config(1, 32, 1);
    set_config(2, 32, 1);
    add_packet(1, 10);
    add_packet(1, 60);
    add_packet(1, 40);
    add_packet(1, 30);
    add_packet(1, 20);
    repeat (6) add_packet(2, 9);
    enable[1] = 1'b1;
    enable[2] = 1'b1;
    hold_ready(8, ok);
    if (!ok) begin
      drain();
      return;
    end
    if (m_slots[0].channel != 1 || m_slots[0].start != 0 || m_slots[2].start != 32 ||
        m_slots[2].pkt_left != 40 || m_slots[4].start != 64 || m_slots[4].since_flag != 1) begin
      fail("damage flag setup gave other bursts than planned");
    end

    ring_watch = 1'b1;
    flip_ring(m_slots[0], 2, 64, 70);
    release_bursts(1, 0, 1);
    check_flags(1, 1, 16'd64);
    check_flag_due(1, 1'b0, "after the forced flag");

    // later records keep the normal rule
    repeat (12) add_packet(1, 14);
    drain();
    check_flags(1, 1, 16'd64);
  endtask

  // Channel 4's second record takes the forced flag at its load and is damaged in word 0 read at
  // that load, so the channel stays flag-due and its third record is forced as well.
  task automatic case_damage_load();
    bit ok;
    start_case(39);
    for (int c = 0; c < N; c++) enable[c] = c == 4;
    set_config(4, 32, 1);
    repeat (11) add_packet(4, 9);
    hold_ready(4, ok);
    if (!ok) begin
      drain();
      return;
    end
    if (m_slots[1].start != 32 || m_slots[1].since_flag != 0 || m_slots[2].since_flag != 1) begin
      fail("damage load setup gave other bursts than planned");
    end

    ring_watch = 1'b1;
    flip_ring(m_slots[0], 2, 64, 70);
    flip_ring(m_slots[1], 0, 65, 68);
    release_bursts(2, 0, 2);
    check_flags(2, 2, 16'd32);
    if (forced_starts.size() != 2 || forced_starts[1] != 16'd64) begin
      fail($sformatf("forced flags at %p, expected at 32 and 64", forced_starts));
    end
    check_flag_due(4, 1'b0, "after the third record");
    drain();
  endtask

  // a damage of channel 3 at every since_flag: the record after it carries the flag, forced
  // unless its since_flag is 7
  task automatic case_damage_since_flag();
    bit ok;
    for (int since = 0; since < 8; since++) begin
      int damaged;
      damaged = (since == 7) ? 0 : since + 1;
      start_case(36 + since);
      for (int c = 0; c < N; c++) enable[c] = c == 3;
      set_config(3, 32, 1);
      repeat ((32 * (damaged + 3) + 9) / 10) add_packet(3, 9);
      hold_ready(damaged + 1, ok);
      if (!ok) break;
      if (m_slots[damaged].since_flag != since) begin
        fail($sformatf(
             "damaged burst at since_flag %0d, expected %0d", m_slots[damaged].since_flag, since));
      end

      ring_watch = 1'b1;
      flip_ring(m_slots[damaged], 2, 65, 71);
      pause_until = 0;
      for (int i = 0; i < 40 * FRAME && (m_slots.size() != 0 || commit[3] != m_read[3]); i++) begin
        step();
      end
      step();
      if (markers_ring != 1) fail($sformatf("%0d ring markers, expected 1", markers_ring));
      check_ring_pulses();
      check_flags(1, (damaged == 7) ? 0 : 1, 16'(32 * (damaged + 1)));
      ring_watch = 1'b0;
      ring_flipped.delete();
      ring_double.delete();
      drain();
    end
  endtask

  // Channel 5's first record is cut by a bank error at word 4 and damaged at word 2, which gives
  // one marker of reason 0x04, and its next record carries the flag from since_flag 7. Channel
  // 6's record after its damaged one is cut at word 2, before its first packet start, so it
  // carries no flag and the channel stays flag-due until its next record.
  task automatic case_damage_cut_flag();
    bit ok;
    start_case(37);
    for (int c = 0; c < N; c++) enable[c] = 1'b0;
    set_config(5, 64, 1);
    add_packet(5, 30);
    add_packet(5, 40);
    add_packet(5, 20);
    bad_word(5, 4);
    enable[5] = 1'b1;
    hold_ready(1, ok);
    if (!ok) begin
      drain();
      return;
    end
    if (!m_slots[0].cut || m_slots[0].kept != 32) fail("channel 5 cut other than planned");
    ring_watch = 1'b1;
    flip_ring(m_slots[0], 2, 66, 69);
    release_bursts(1, 0, 1);
    check_flag_due(5, 1'b1, "after a cut and damaged record");
    repeat (10) add_packet(5, 9);
    drain();
    check_flags(1, 0);
    check_flag_due(5, 1'b0, "after the next record");

    enable[5] = 1'b0;
    clear_marker_counts();
    set_config(6, 64, 1);
    add_packet(6, 10);
    add_packet(6, 80);
    add_packet(6, 20);
    add_packet(6, 30);
    bad_word(6, 10);
    enable[6] = 1'b1;
    hold_ready(2, ok);
    if (!ok) begin
      drain();
      return;
    end
    if (m_slots[1].cut != 1'b1 || m_slots[1].kept != 16 || m_slots[1].pkt_left != 28) begin
      fail("channel 6 cut other than planned");
    end
    ring_watch = 1'b1;
    flip_ring(m_slots[0], 2, 64, 67);
    release_bursts(1, 1, 1);
    check_flag_due(6, 1'b1, "after a cut record without a packet start");
    repeat (10) add_packet(6, 9);
    drain();
    check_flags(2, 0);
    check_flag_due(6, 1'b0, "after the next record");
  endtask

  // Channel 2's record after its damaged one ends exactly at the next length byte
  // (pkt_left equal to its length), so it holds no packet start, carries no flag and keeps the
  // channel flag-due. The record after it starts with that length byte and takes the forced flag.
  task automatic case_damage_flag_edge();
    bit ok;
    start_case(47);
    for (int c = 0; c < N; c++) enable[c] = 1'b0;
    set_config(2, 32, 1);
    add_packet(2, 20);
    add_packet(2, 42);
    add_packet(2, 30);
    enable[2] = 1'b1;
    hold_ready(3, ok);
    if (!ok) begin
      drain();
      return;
    end
    if (m_slots[1].start != 32 || m_slots[1].kept != 32 || m_slots[1].pkt_left != 32 ||
        m_slots[2].start != 64 || m_slots[2].pkt_left != 0 || m_slots[2].since_flag == 7) begin
      fail("damage flag edge setup gave other bursts than planned");
    end

    ring_watch = 1'b1;
    flip_ring(m_slots[0], 2, 64, 70);
    release_bursts(1, 0, 1);
    check_flags(1, 1, 16'd64);
    check_flag_due(2, 1'b0, "after the forced flag");
    drain();
  endtask

  // a damaged record, then a channel reset, an uplink core reset or rst_ni while the channel is
  // flag-due
  task automatic damage_one(int channel, output bit ok);
    clear_marker_counts();
    for (int c = 0; c < N; c++) enable[c] = c == channel;
    set_config(channel, 32, 1);
    repeat (4) add_packet(channel, 7);
    hold_ready(1, ok);
    if (!ok) return;
    ring_watch = 1'b1;
    flip_ring(m_slots[0], 2, 64, 71);
    release_bursts(1, 0, 1);
    check_flag_due(channel, 1'b1, "after a damaged record");
  endtask

  task automatic case_damage_flag_reset();
    bit ok;
    start_case(38);
    damage_one(9, ok);
    if (!ok) begin
      drain();
      return;
    end
    pulse_reset[9] = 1'b1;
    step();
    run_to_enable();
    step();
    if (markers_reset[9] != 1) fail("channel 9 not cleared");
    check_flag_due(9, 1'b0, "after a channel reset");
    repeat (10) add_packet(9, 9);
    drain();
    check_flags(0, 0);

    damage_one(10, ok);
    if (!ok) begin
      drain();
      return;
    end
    pulse_core = 1'b1;
    step();
    run_to_enable();
    step();
    if (core_clears != 1) fail("no uplink core reset");
    check_flag_due(10, 1'b0, "after an uplink core reset");
    repeat (10) add_packet(10, 9);
    drain();
    check_flags(0, 0);

    // Channel 12's record starts two cycles before the enable of a core reset, so its damaged
    // word 2 is read by the second take in the cycle before that enable.
    clear_marker_counts();
    for (int c = 0; c < N; c++) enable[c] = c == 12;
    set_config(12, 32, 1);
    repeat (4) add_packet(12, 7);
    hold_ready(1, ok);
    if (!ok) begin
      drain();
      return;
    end
    ring_watch = 1'b1;
    flip_ring(m_slots[0], 2, 64, 71);
    run_to_enable();
    step();
    pulse_core  = 1'b1;
    pause_until = cycle + longint'(FRAME - 3);
    step();
    run_to_enable();
    step();
    if (core_clears != 2 || ring_pulses_due.size() != 1 || ring_pulses_due[0] != cycle - 1) begin
      fail("damaged word of channel 12 not read in the cycle before the core reset");
    end
    check_ring_pulses();
    check_flag_due(12, 1'b0, "after a core reset at the cycle after a damage");
    ring_watch = 1'b0;
    ring_flipped.delete();
    ring_double.delete();
    repeat (10) add_packet(12, 9);
    drain();
    check_flags(0, 0);

    damage_one(11, ok);
    if (!ok) begin
      drain();
      return;
    end
    apply_reset(3);
    step();
    check_flag_due(11, 1'b0, "after rst_ni");
    repeat (10) add_packet(11, 9);
    drain();
    check_flags(0, 0);
  endtask

  // watch one channel's active set at the ports from the next enable
  task automatic watch_config(int channel);
    follow_channel = channel;
    follow_first = m_grants_total;
    follow_open = 1'b0;
    follow_expected.delete();
    follow_seen.delete();
    follow_enables = 0;
    follow_counting = 1'b0;
    follow_bursts = 0;
    follow_first_grant = -1;
  endtask

  task automatic check_config(string label);
    $display("%s: channel %0d active burst %0d count %0d at the ports, expected %0d %0d", label,
             follow_channel, follow_port_burst, follow_port_count, follow_model_burst,
             follow_model_count);
    if (follow_enables == 0 || follow_port_burst != follow_model_burst ||
        follow_port_count != follow_model_count) begin
      fail($sformatf(
           "%s: active configuration %0d/%0d, expected %0d/%0d",
           label,
           follow_port_burst,
           follow_port_count,
           follow_model_burst,
           follow_model_count
           ));
    end
  endtask

  // follow the transfer that the model started at the enable just run
  task automatic begin_follow(int channel);
    watch_config(channel);
    follow_first = m_slots[$].id;
    follow_open  = m_in_transfer && m_active == channel;
    follow_expected.push_back(m_slots[$].kept);
    follow_counting = 1'b1;
  endtask

  function automatic bit following();
    return follow_open || follow_counting || follow_seen.size() < follow_expected.size();
  endfunction

  // The design's transfer ends at the first enable after one of its grants at which the port
  // shows the channel out of a transfer. Records are compared in grant order.
  task automatic finish_follow(string label);
    string seen;
    string expected;
    for (int f = 0; f < 150 && following(); f++) run_frames(1);
    check_config(label);
    seen = "";
    expected = "";
    foreach (follow_expected[i]) begin
      seen = {seen, $sformatf(" %0d", i < follow_seen.size() ? follow_seen[i] : -1)};
      expected = {expected, $sformatf(" %0d", follow_expected[i])};
    end
    $display("%s: first grant to %0d, %0d bursts, record lengths%s, expected %0d, %0d,%s", label,
             follow_first_grant, follow_bursts, seen, follow_channel, follow_expected.size(),
             expected);
    if (follow_first_grant != follow_channel) begin
      fail($sformatf(
           "%s: first grant to channel %0d, expected %0d", label, follow_first_grant, follow_channel
           ));
    end
    if (follow_counting || follow_bursts != follow_expected.size()) begin
      fail($sformatf(
           "%s: %0d bursts in the transfer%s, expected %0d",
           label,
           follow_bursts,
           follow_counting ? " and not ended" : "",
           follow_expected.size()
           ));
    end
    foreach (follow_expected[i]) begin
      if (i >= follow_seen.size() || follow_seen[i] != follow_expected[i]) begin
        fail($sformatf("%s: record lengths%s, expected%s", label, seen, expected));
        break;
      end
    end
    follow_channel  = -1;
    follow_open     = 1'b0;
    follow_counting = 1'b0;
  endtask

  // New shadows are written in a transfer of channel 0, then a priority reset, which completes
  // at the enable where the channel's staged burst completes. The channel is granted again there
  // and its new transfer must run on the new shadows. With other set, that channel receives data
  // only once the reset is pending, so it takes no fill burst, and the round-robin pointer left
  // at it would pick it if the reset did not restart at channel 0.
  task automatic prio_reload(int other, string label);
    longint granted_at;
    longint restart;
    int     pointer;
    bit     waiting;
    start_case(other < 0 ? 48 : 49);
    for (int c = 0; c < N; c++) enable[c] = c == 0 || c == other;
    set_config(0, 16, 12);
    if (other >= 0) set_config(other, 24, 2);
    repeat (4) offer_packet(0, pick(200, 255));
    while (!(m_in_transfer && m_active == 0 && m_bursts_left == 10)) step();
    granted_at = last_grant_cycle[0];
    repeat (2) step();
    shadow_burst[0] = 8'd40;
    step();
    shadow_count[0] = 8'd3;
    step();
    pulse_prio = 1'b1;
    step();
    if (other >= 0) begin
      run_to_enable();
      step();
      repeat (3) offer_packet(other, pick(60, 120));
    end

    restart = -1;
    pointer = -1;
    for (int f = 0; f < 12 && restart < 0; f++) begin
      run_to_enable();
      waiting = m_prio_request || m_prio_pending;
      pointer = m_rr;
      step();
      if (waiting && !m_prio_pending) restart = cycle - 1;
    end
    if (restart != granted_at + longint'(STAGE_CYCLES) || last_grant_cycle[0] != restart ||
        !m_in_transfer || m_active != 0 || m_burst[0] != 40 || m_count[0] != 3 ||
        prio_restarts != 1 || (other >= 0 && (pointer != other || m_read[other] == commit[other]))) begin
      fail($sformatf(
           "%s: priority reset at cycle %0d gave another restart than planned", label, restart));
    end else begin
      begin_follow(0);
      finish_follow(label);
    end
    drain();
  endtask

  // Channel 0 runs out of committed data in a transfer of eight bursts, so step 1 ends the
  // transfer at the enable where its last burst completes. Its shadows are written during the
  // transfer in the first round and in the cycle of that enable in the second. The ports must
  // show the new active set from the next enable, and the next transfer runs on it.
  task automatic case_drop_reload();
    int     bursts  [2];
    int     counts  [2];
    longint drop_at;
    start_case(50);
    bursts = '{48, 24};
    counts = '{2, 3};
    for (int c = 0; c < N; c++) enable[c] = c == 0;
    for (int k = 0; k < 2; k++) begin
      string label;
      label = $sformatf("drop reload %0d", k);
      set_config(0, 16, 8);
      run_frames(1);
      add_packet(0, 39);
      while (!(m_slots.size() > 0 && m_slots[$].channel == 0 &&
               m_slots[$].start + 16'(m_slots[$].length) == commit[0])) begin
        step();
      end
      drop_at = last_grant_cycle[0] + longint'(STAGE_CYCLES);
      if (k == 0) set_config(0, bursts[k], counts[k]);
      while (cycle < drop_at) step();
      if (k == 1) set_config(0, bursts[k], counts[k]);
      step();
      watch_config(0);
      if (m_in_transfer || drop_reloads != k + 1 || m_burst[0] != bursts[k] ||
          m_count[0] != counts[k]) begin
        fail($sformatf("%s: step 1 at cycle %0d gave another end than planned", label, drop_at));
        break;
      end
      run_frames(1);
      check_config(label);

      // eligible again, with exactly the bytes of its new transfer
      add_packet(0, bursts[k] * counts[k] - 1);
      run_to_enable();
      step();
      if (!m_in_transfer || m_active != 0 || last_grant_cycle[0] != cycle - 1) begin
        fail($sformatf("%s: new transfer not started as planned", label));
        break;
      end
      begin_follow(0);
      finish_follow(label);
    end
    drain();
  endtask

  // An uplink core reset ends a transfer of channel 0 whose shadows were written during it. The
  // ports must show the new active set from the enable after the reset.
  task automatic case_core_reload();
    start_case(51);
    for (int c = 0; c < N; c++) enable[c] = c == 0;
    set_config(0, 16, 12);
    repeat (3) offer_packet(0, pick(200, 255));
    while (!(m_in_transfer && m_active == 0 && m_bursts_left == 10)) step();
    set_config(0, 32, 4);
    repeat (3) step();
    pulse_core = 1'b1;
    step();
    run_to_enable();
    step();
    watch_config(0);
    if (core_clears != 1 || m_in_transfer || m_burst[0] != 32 || m_count[0] != 4) begin
      fail("core reload: core reset gave another end than planned");
    end else begin
      run_frames(1);
      check_config("core reload");
      add_packet(0, 127);
      run_to_enable();
      step();
      if (!m_in_transfer || m_active != 0 || last_grant_cycle[0] != cycle - 1) begin
        fail("core reload: new transfer not started as planned");
      end else begin
        begin_follow(0);
        finish_follow("core reload");
      end
    end
    drain();
  endtask

  // shadow writes and priority resets at random enables, on four channels that run dry and
  // fill again, with every grant checked against the model
  task automatic case_reload_random(int seed);
    start_case(seed);
    for (int c = 0; c < N; c++) begin
      enable[c] = c < 4;
      traffic_mask[c] = c < 4;
      if (c < 4) set_config(c, pick(8, 64), pick(2, 8));
    end
    traffic_on = 1'b1;
    length_min = 10;
    length_max = 120;
    for (int f = 0; f < RELOAD_FRAMES; f++) begin
      int write_at;
      int reset_at;
      if (f % 60 == 0) traffic_load = pick(5, 60);
      write_at = chance(30) ? (chance(50) ? 0 : pick(1, FRAME - 1)) : -1;
      reset_at = chance(12) ? pick(0, FRAME - 1) : -1;
      for (int i = 0; i < FRAME; i++) begin
        if (i == write_at) set_config(pick(0, 3), pick(1, 128), pick(1, 8));
        if (i == reset_at) pulse_prio = 1'b1;
        step();
      end
    end
    drain();
    $display("reload random seed %0d: %0d grants, %0d restarts and %0d step 1 ends on new shadows",
             seed, m_grants_total, prio_restarts, drop_reloads);
    if (prio_restarts == 0 || drop_reloads == 0) fail("no load at an enable that ended a transfer");
  endtask

  localparam int DIRECTED_CASES = 32;
  localparam string CASE_NAMES[DIRECTED_CASES] = '{
      "round_robin",
      "shadow_write",
      "disable_enable",
      "preemption",
      "prio_reset",
      "overflow",
      "ded_cut",
      "channel_reset",
      "three_grants",
      "fill_bursts",
      "core_reset",
      "transfer_drop",
      "full_ring",
      "queue_wrap",
      "ring_cut",
      "reset_queued",
      "link_fill",
      "ring_upset",
      "ring_damage",
      "ring_damage_cut",
      "ring_damage_reset",
      "damage_flag",
      "damage_since_flag",
      "damage_cut_flag",
      "damage_flag_reset",
      "damage_load",
      "damage_flag_edge",
      "prio_reload",
      "prio_reload_order",
      "drop_reload",
      "core_reload",
      "reload_random"
  };

  task automatic run_case(string name, int index, int seed);
    int previous;
    previous = errors;
    reports  = 0;
    case (index)
      0: case_round_robin();
      1: case_shadow_write();
      2: case_disable_enable();
      3: case_preemption();
      4: case_prio_reset();
      5: case_overflow();
      6: case_ded_cut();
      7: case_channel_reset();
      8: case_three_grants();
      9: case_fill_bursts();
      10: case_core_reset();
      11: case_transfer_drop();
      12: case_full_ring();
      13: case_queue_wrap();
      14: case_ring_cut();
      15: case_reset_queued();
      16: case_link_fill();
      17: case_ring_upset();
      18: case_ring_damage();
      19: case_ring_damage_cut();
      20: case_ring_damage_reset();
      21: case_damage_flag();
      22: case_damage_since_flag();
      23: case_damage_cut_flag();
      24: case_damage_flag_reset();
      25: case_damage_load();
      26: case_damage_flag_edge();
      27: prio_reload(-1, "prio reload");
      28: prio_reload(1, "prio reload order");
      29: case_drop_reload();
      30: case_core_reload();
      31: case_reload_random(seed);
      default: case_random(seed);
    endcase
    if (errors == previous) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - previous);
    end
  endtask

  initial begin
    string only;
    int    seed;
    errors = 0;
    passed = 0;
    failed = 0;
    total_cycles = 0;
    rst_n = '0;
    rst_vote_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom % 1000);
    $display("tb_readout: %0d channels, %0d-byte regions, seed %0d", N, R, seed);
    if (!$value$plusargs("case=%s", only)) only = "all";
    rng = 1;
    model_reset();

    for (int k = 0; k < DIRECTED_CASES + RANDOM_RUNS; k++) begin
      string name;
      int    case_seed;
      name = (k < DIRECTED_CASES) ? CASE_NAMES[k] : "random";
      case_seed = 1000 * seed + k;
      if (only == "all" || only == name) begin
        if (k >= DIRECTED_CASES) name = $sformatf("random seed %0d", case_seed);
        run_case(name, k, case_seed);
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) begin
      $fatal(1, "tb_readout: %0d cases failed", failed);
    end
    $finish;
  end

endmodule

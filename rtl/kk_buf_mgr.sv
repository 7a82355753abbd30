module kk_buf_mgr
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT
) (
    input  logic                               clk_i,
    input  kk_rst_t                            rst_ni,
    input  logic                               rst_vote_ni,
    input  logic            [CFG.channels-1:0] wr_valid_i,
    input  kk_bank_wr_req_t [CFG.channels-1:0] wr_req_i,
    output logic            [CFG.channels-1:0] wr_ready_o,
    input  kk_open_word_t   [CFG.channels-1:0] open_i,
    input  kk_rd_req_t                         rd_req_i,
    input  kk_byp_rsp_t     [CFG.channels-1:0] byp_i,
    output kk_rd_rsp_t                         rd_rsp_o,
    output logic                               sbe_o,
    output logic                               ded_o,
    output logic                               mismatch_o
);

  localparam int unsigned Channels = CFG.channels;
  localparam int unsigned TotalWords = kk_total_words(CFG);
  localparam int unsigned Rows = TotalWords / KK_BANKS;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned ScrubW = $clog2(TotalWords);
  localparam int unsigned PointerW = $clog2(Channels);
  localparam int unsigned RegionWords = kk_region_words(CFG);
  localparam int unsigned RegionAddrW = $clog2(RegionWords);
  localparam int unsigned RegionRowW = RegionAddrW - KK_BANK_W;

  typedef logic [KK_BANK_W-1:0] bank_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [Channels-1:0] channel_vec_t;
  typedef logic [PointerW-1:0] pointer_t;
  typedef logic [ScrubW-1:0] scrub_index_t;
  typedef logic [RegionAddrW:0] fill_t;
  typedef logic [RowW-RegionRowW-1:0] region_t;

  typedef struct packed {
    logic req;
    logic we;
    logic scrub;
    row_t row;
  } bank_cmd_t;

  typedef struct packed {
    logic  valid;
    bank_t bank;
  } read_access_t;

  typedef struct packed {
    logic  valid;
    bank_t bank;
    logic  hit;
  } read_stage_t;

  typedef struct packed {
    logic valid;
    logic sbe;
    logic ded;
  } read_flags_t;

  typedef struct packed {
    logic sbe;
    logic ded;
  } pending_t;

  typedef enum logic [1:0] {
    ScrubIdle  = 2'd0,
    ScrubRead  = 2'd1,
    ScrubCheck = 2'd2,
    ScrubWrite = 2'd3
  } scrub_state_e;

  // word a of channel c sits in bank (a + c) mod 4
  function automatic bank_t bank_of(bank_t word, bank_t channel);
    return word + channel;
  endfunction

  function automatic row_t row_of(kk_waddr_t addr);
    return row_t'(addr >> KK_BANK_W);
  endfunction

  // lowest request at or above the pointer, else the lowest request
  function automatic channel_vec_t round_robin(channel_vec_t request, pointer_t pointer);
    channel_vec_t upper;
    channel_vec_t candidates;
    channel_vec_t below;
    upper = request & (channel_vec_t'('1) << pointer);
    candidates = (upper != '0) ? upper : request;
    below = candidates;
    for (int unsigned step = 1; step < Channels; step = step * 2) begin
      below = below | (below << step);
    end
    return candidates & ~(below << 1);
  endfunction

  function automatic pointer_t pointer_after(channel_vec_t winner);
    pointer_t pointer;
    pointer = '0;
    for (int unsigned c = 0; c < Channels; c++) begin
      if (winner[c]) begin
        pointer = pointer | pointer_t'((c + 1) % Channels);
      end
    end
    return pointer;
  endfunction

  logic [14:0] mismatch;
  logic [KK_BANKS-1:0] sram_mismatch;

  // staging read
  bank_t read_bank;
  row_t read_row;

  assign read_bank = bank_of(rd_req_i.addr[KK_BANK_W-1:0], rd_req_i.channel[KK_BANK_W-1:0]);
  assign read_row  = row_of(rd_req_i.addr);

  // scrub position
  scrub_index_t scrub_index;
  scrub_state_e scrub_state_q;
  scrub_state_e scrub_state_d;
  bank_t        scrub_bank;
  row_t         scrub_row;
  logic         scrub_read;
  logic         scrub_write;

  assign scrub_bank = scrub_index[KK_BANK_W-1:0];
  assign scrub_row  = scrub_index[ScrubW-1:KK_BANK_W];

  // per-bank arbitration: staging read, then ingest write, then scrub
  channel_vec_t grant        [KK_BANKS];
  logic         slot_free    [KK_BANKS];
  bank_cmd_t    cmd_q        [KK_BANKS];
  kk_code_t     write_code_q [KK_BANKS];
  kk_code_t     bank_rdata   [KK_BANKS];
  kk_code_t     scrub_code_q;

  for (genvar b = 0; b < KK_BANKS; b++) begin : g_bank
    logic         read_here;
    channel_vec_t request;
    channel_vec_t winner;
    kk_waddr_t    grant_addr;
    kk_code_t     grant_code;
    bank_cmd_t    cmd_d;
    pointer_t     pointer_q;
    pointer_t     pointer_d;

    assign read_here = rd_req_i.valid && (read_bank == bank_t'(b));

    always_comb begin
      for (int unsigned c = 0; c < Channels; c++) begin
        request[c] = wr_valid_i[c] &&
            (bank_of(wr_req_i[c].addr[KK_BANK_W-1:0], bank_t'(c)) == bank_t'(b));
      end
    end

    // the read only masks the result, to keep it off the arbitration path
    assign winner = round_robin(request, pointer_q);
    assign grant[b] = read_here ? '0 : winner;
    assign slot_free[b] = !read_here && (request == '0);
    assign pointer_d = (grant[b] != '0) ? pointer_after(winner) : pointer_q;

    always_comb begin
      grant_addr = '0;
      grant_code = '0;
      for (int unsigned c = 0; c < Channels; c++) begin
        if (winner[c]) begin
          grant_addr = grant_addr | wr_req_i[c].addr;
          grant_code = grant_code | wr_req_i[c].code;
        end
      end
    end

    always_comb begin
      cmd_d = '0;
      if (read_here) begin
        cmd_d = '{req: 1'b1, we: 1'b0, scrub: 1'b0, row: read_row};
      end else if (request != '0) begin
        cmd_d = '{req: 1'b1, we: 1'b1, scrub: 1'b0, row: row_of(grant_addr)};
      end else if (scrub_bank == bank_t'(b) && (scrub_read || scrub_write)) begin
        cmd_d = '{req: 1'b1, we: scrub_write, scrub: 1'b1, row: scrub_row};
      end
    end

    kk_tmr_reg #(
        .T(pointer_t)
    ) u_pointer (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (pointer_d),
        .q_o       (pointer_q),
        .mismatch_o(mismatch[b])
    );

    kk_tmr_reg #(
        .T(bank_cmd_t)
    ) u_cmd (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (cmd_d),
        .q_o       (cmd_q[b]),
        .mismatch_o(mismatch[KK_BANKS+b])
    );

    always_ff @(posedge clk_i or negedge rst_vote_ni) begin
      if (!rst_vote_ni) begin
        write_code_q[b] <= '0;
      end else if (!read_here && request != '0) begin
        write_code_q[b] <= grant_code;
      end
    end

    kk_sram_1p #(
        .WIDTH(KK_CODE_W),
        .DEPTH(Rows)
    ) u_sram (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .req_i     (cmd_q[b].req),
        .we_i      (cmd_q[b].we),
        .addr_i    (cmd_q[b].row),
        .wdata_i   (cmd_q[b].scrub ? scrub_code_q : write_code_q[b]),
        .rdata_o   (bank_rdata[b]),
        .mismatch_o(sram_mismatch[b])
    );
  end

  always_comb begin
    wr_ready_o = '0;
    for (int unsigned b = 0; b < KK_BANKS; b++) begin
      wr_ready_o = wr_ready_o | grant[b];
    end
  end

  // words written per region since reset
  // a channel writes its region in order from word 0, so every word below the mark holds a
  // codeword, and a roll-back or channel reset leaves the mark alone
  fill_t        filled_q        [Channels];
  channel_vec_t filled_mismatch;

  for (genvar c = 0; c < Channels; c++) begin : g_filled
    fill_t filled_next;
    fill_t filled_d;

    assign filled_next = fill_t'(wr_req_i[c].addr[RegionAddrW-1:0]) + fill_t'(1);
    assign filled_d = (wr_ready_o[c] && filled_next > filled_q[c]) ? filled_next : filled_q[c];

    kk_tmr_reg #(
        .T(fill_t)
    ) u_filled (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (filled_d),
        .q_o       (filled_q[c]),
        .mismatch_o(filled_mismatch[c])
    );
  end

  // read pipeline: bank access, bypass merge, correction
  read_access_t stage1_q;
  read_access_t stage1_d;
  read_stage_t  stage2_q;
  read_stage_t  stage2_d;
  channel_vec_t bypass_hits;
  logic         bypass_hit;
  kk_code_t     bypass_code;
  kk_code_t     bypass_code_q;

  assign stage1_d = '{valid: rd_req_i.valid, bank: read_bank};

  always_comb begin
    bypass_code = '0;
    for (int unsigned c = 0; c < Channels; c++) begin
      bypass_hits[c] = byp_i[c].hit;
      if (byp_i[c].hit) begin
        bypass_code = bypass_code | byp_i[c].code;
      end
    end
  end

  assign bypass_hit = bypass_hits != '0;

  assign stage2_d = '{
          valid: stage1_q.valid,
          bank: stage1_q.bank,
          hit: stage1_q.valid && bypass_hit
      };

  kk_tmr_reg #(
      .T(read_access_t)
  ) u_stage1 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (stage1_d),
      .q_o       (stage1_q),
      .mismatch_o(mismatch[8])
  );

  kk_tmr_reg #(
      .T(read_stage_t)
  ) u_stage2 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (stage2_d),
      .q_o       (stage2_q),
      .mismatch_o(mismatch[9])
  );

  kk_code_t    read_code;
  kk_word_t    read_data;
  logic        read_sbe;
  logic        read_ded;
  kk_code_t    response_code_d;
  kk_code_t    response_code_q;
  read_flags_t flags_d;
  read_flags_t flags_q;

  assign read_code = stage2_q.hit ? bypass_code_q : bank_rdata[stage2_q.bank];

  kk_secded_dec u_read_dec (
      .code_i(read_code),
      .data_o(read_data),
      .sbe_o (read_sbe),
      .ded_o (read_ded)
  );

  kk_secded_enc u_read_enc (
      .data_i(read_data),
      .code_o(response_code_d)
  );

  assign flags_d = '{
          valid: stage2_q.valid,
          sbe: stage2_q.valid && read_sbe,
          ded: stage2_q.valid && read_ded
      };

  kk_tmr_reg #(
      .T(read_flags_t)
  ) u_flags (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (flags_d),
      .q_o       (flags_q),
      .mismatch_o(mismatch[10])
  );

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      bypass_code_q   <= '0;
      response_code_q <= '0;
    end else begin
      if (stage1_q.valid) begin
        bypass_code_q <= bypass_code;
      end
      if (stage2_q.valid) begin
        response_code_q <= response_code_d;
      end
    end
  end

  // the response register is corrected again on its way out
  kk_word_t    response_data;
  logic [1:0]  unused_response;

  kk_secded_dec u_response_dec (
      .code_i(response_code_q),
      .data_o(response_data),
      .sbe_o (unused_response[0]),
      .ded_o (unused_response[1])
  );

  assign rd_rsp_o = '{
          valid: flags_q.valid,
          sbe: flags_q.sbe,
          ded: flags_q.ded,
          data: response_data
      };

  // scrubber
  logic         open_hit;
  logic         write_hit;
  logic         scrub_advance;
  kk_word_t     scrub_data;
  logic         scrub_sbe;
  logic         scrub_ded;
  kk_code_t     scrub_code_d;
  pending_t     pending_q;
  pending_t     pending_d;

  channel_vec_t open_rows;
  bank_t        open_bank;
  row_t         open_row;

  always_comb begin
    for (int unsigned c = 0; c < Channels; c++) begin
      open_bank = bank_of(open_i[c].open_addr[KK_BANK_W-1:0], bank_t'(c));
      open_row = row_of(open_i[c].open_addr);
      open_rows[c] = open_i[c].open_valid && open_bank == scrub_bank && open_row == scrub_row;
    end
  end

  assign open_hit = open_rows != '0;

  // scrubbed word written
  // the mark is sampled in the read cycle, since a write granted then lands after the read
  region_t scrub_region;
  fill_t   scrub_word;
  fill_t   scrub_filled;
  logic    scrub_written;

  assign scrub_region = scrub_row[RowW-1:RegionRowW];
  assign scrub_word   = fill_t'({scrub_row[RegionRowW-1:0], scrub_bank - bank_t'(scrub_region)});

  always_comb begin
    scrub_filled = '0;
    for (int unsigned c = 0; c < Channels; c++) begin
      if (32'(scrub_region) == c) begin
        scrub_filled = filled_q[c];
      end
    end
  end

  kk_tmr_reg #(
      .T(logic)
  ) u_scrub_written (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (scrub_word < scrub_filled),
      .q_o       (scrub_written),
      .mismatch_o(mismatch[14])
  );

  // an ingest write that lands after the scrub read cancels the write-back
  assign write_hit = cmd_q[scrub_bank].req && cmd_q[scrub_bank].we && !cmd_q[scrub_bank].scrub
      && (cmd_q[scrub_bank].row == scrub_row);

  kk_secded_dec u_scrub_dec (
      .code_i(bank_rdata[scrub_bank]),
      .data_o(scrub_data),
      .sbe_o (scrub_sbe),
      .ded_o (scrub_ded)
  );

  kk_secded_enc u_scrub_enc (
      .data_i(scrub_data),
      .code_o(scrub_code_d)
  );

  always_comb begin
    scrub_state_d = scrub_state_q;
    scrub_read = 1'b0;
    scrub_write = 1'b0;
    scrub_advance = 1'b0;

    case (scrub_state_q)
      ScrubIdle: begin
        if (open_hit) begin
          scrub_advance = 1'b1;
        end else if (pending_q == '0 && slot_free[scrub_bank]) begin
          scrub_read = 1'b1;
          scrub_state_d = ScrubRead;
        end
      end

      ScrubRead: begin
        scrub_state_d = ScrubCheck;
      end

      ScrubCheck: begin
        if (scrub_written && scrub_sbe && !write_hit) begin
          scrub_state_d = ScrubWrite;
        end else begin
          scrub_advance = 1'b1;
          scrub_state_d = ScrubIdle;
        end
      end

      ScrubWrite: begin
        if (write_hit) begin
          scrub_advance = 1'b1;
          scrub_state_d = ScrubIdle;
        end else if (slot_free[scrub_bank]) begin
          scrub_write   = 1'b1;
          scrub_advance = 1'b1;
          scrub_state_d = ScrubIdle;
        end
      end

      default: begin
        scrub_state_d = ScrubIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      scrub_code_q <= '0;
    end else if (scrub_state_q == ScrubCheck && scrub_written) begin
      scrub_code_q <= scrub_code_d;
    end
  end

  logic unused_illegal;

  kk_tmr_fsm #(
      .T          (scrub_state_e),
      .RESET_STATE(ScrubIdle),
      .NUM_STATES (4)
  ) u_scrub_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (scrub_state_d),
      .q_o       (scrub_state_q),
      .mismatch_o(mismatch[11]),
      .illegal_o (unused_illegal)
  );

  kk_tmr_counter #(
      .WIDTH    (ScrubW),
      .MAX_VALUE(scrub_index_t'(TotalWords - 1)),
      .SATURATE (1'b0)
  ) u_scrub_index (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (1'b0),
      .load_i      (1'b0),
      .load_value_i('0),
      .inc_i       (scrub_advance),
      .q_o         (scrub_index),
      .mismatch_o  (mismatch[12])
  );

  // error events, a scrub event waits while a readout event of its kind goes out
  logic scrub_found;

  assign scrub_found   = scrub_state_q == ScrubCheck && scrub_written;
  assign pending_d.sbe = (scrub_found && scrub_sbe) || (pending_q.sbe && flags_q.sbe);
  assign pending_d.ded = (scrub_found && scrub_ded) || (pending_q.ded && flags_q.ded);

  kk_tmr_reg #(
      .T(pending_t)
  ) u_pending (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (pending_d),
      .q_o       (pending_q),
      .mismatch_o(mismatch[13])
  );

  assign sbe_o = flags_q.sbe || pending_q.sbe;
  assign ded_o = flags_q.ded || pending_q.ded;

  assign mismatch_o = |mismatch || |filled_mismatch || |sram_mismatch;

`ifndef SYNTHESIS
  logic check_rst_n;
  assign check_rst_n = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

  for (genvar b = 0; b < KK_BANKS; b++) begin : g_bank_checks
    a_grant_onehot :
    assert property (@(posedge clk_i) disable iff (!check_rst_n) $onehot0(grant[b]));
  end

  a_ready_valid :
  assert property (@(posedge clk_i) disable iff (!check_rst_n) (wr_ready_o & ~wr_valid_i) == '0);

  a_bypass_onehot :
  assert property (@(posedge clk_i) disable iff (!check_rst_n) $onehot0(bypass_hits));

  a_bypass_requested :
  assert property (@(posedge clk_i) disable iff (!check_rst_n) bypass_hit |-> stage1_q.valid);

  a_read_latency :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      rd_req_i.valid |-> ##3 rd_rsp_o.valid);

  a_response_only :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      !rd_req_i.valid |-> ##3 !rd_rsp_o.valid);

  a_scrub_skips_open :
  assert property (@(posedge clk_i) disable iff (!check_rst_n) scrub_read |-> !open_hit);

  a_scrub_event_free :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      scrub_found && (scrub_sbe || scrub_ded) |-> pending_q == '0);

  a_scrub_write_clean :
  assert property (@(posedge clk_i) disable iff (!check_rst_n)
      scrub_write |-> !write_hit && scrub_state_q == ScrubWrite);
`endif

endmodule

// kept apart so that synthesis cannot merge the three cores, which see the same voted inputs
(* keep_hierarchy *)
module kk_dl_align_core
  import kk_pkg::*;
#(
    parameter kk_cfg_t CFG = KK_CFG_DEFAULT,
    localparam int unsigned CountWidth = $clog2(CFG.lock_count + 1),
    localparam int unsigned BadWidth = $clog2(CFG.unlock_window + 1),
    localparam int unsigned PhaseWidth = $clog2(KK_DL_FRAME_BYTES),
    localparam int unsigned HeaderBits = 8,
    localparam int unsigned CheckWidth = 2 * HeaderBits - 1
) (
    input  logic [       CheckWidth-1:0]                 window_i,
    input  logic                                         verdict_valid_i,
    input  logic                                         verdict_bad_i,
    input  logic [       PhaseWidth-1:0]                 phase_i,
    input  logic [    KK_DL_OFFSETS-1:0][CountWidth-1:0] count_i,
    input  logic                                         locked_i,
    input  logic [   KK_DL_OFFSET_W-1:0]                 offset_i,
    input  logic [CFG.unlock_window-1:0]                 history_i,
    input  logic [         BadWidth-1:0]                 bad_count_i,
    output logic [       PhaseWidth-1:0]                 phase_o,
    output logic [    KK_DL_OFFSETS-1:0][CountWidth-1:0] count_o,
    output logic                                         locked_o,
    output logic [   KK_DL_OFFSET_W-1:0]                 offset_o,
    output logic [CFG.unlock_window-1:0]                 history_o,
    output logic [         BadWidth-1:0]                 bad_count_o
);

  localparam int unsigned Window = CFG.unlock_window;
  localparam int unsigned Starts = CheckWidth - HeaderBits + 1;
  localparam int unsigned LastPhase = KK_DL_FRAME_BYTES - 1;
  localparam logic [CountWidth-1:0] LockCount = CountWidth'(CFG.lock_count);
  localparam logic [BadWidth-1:0] Threshold = BadWidth'(CFG.unlock_threshold);

  // frame start k = 8t - 7 + j is checked in cycle t, so offset o has a fixed phase and start
  function automatic int unsigned check_phase(int unsigned offset);
    return ((offset + HeaderBits - 1) / 8) % KK_DL_FRAME_BYTES;
  endfunction

  function automatic int unsigned check_start(int unsigned offset);
    return (offset + HeaderBits - 1) % 8;
  endfunction

  logic [        Starts-1:0] match;
  logic [ KK_DL_OFFSETS-1:0] ready;
  logic [      BadWidth-1:0] bad_sum;
  logic                      apply;
  logic                      drop;
  logic                      lock;
  logic [KK_DL_OFFSET_W-1:0] lock_offset;

  // exact header checks
  for (genvar j = 0; j < Starts; j++) begin : g_match
    assign match[j] = window_i[CheckWidth-1-j-:HeaderBits] == KK_DL_HEADER;
  end

  // sliding window of bad frames
  assign apply = locked_i && verdict_valid_i;
  assign bad_sum = bad_count_i + BadWidth'(verdict_bad_i) - BadWidth'(history_i[Window-1]);
  assign drop = apply && bad_sum >= Threshold;

  // per-offset match counts
  for (genvar o = 0; o < KK_DL_OFFSETS; o++) begin : g_offset
    localparam int unsigned Phase = check_phase(o);
    localparam int unsigned Start = check_start(o);

    logic checked;
    logic full;

    assign checked = phase_i == PhaseWidth'(Phase);
    assign full = count_i[o] >= LockCount - CountWidth'(1);
    assign ready[o] = checked && match[Start] && full;

    always_comb begin
      count_o[o] = count_i[o];
      if (checked) begin
        if (!match[Start]) begin
          count_o[o] = '0;
        end else if (full) begin
          count_o[o] = LockCount;
        end else begin
          count_o[o] = count_i[o] + CountWidth'(1);
        end
      end
      if (drop && offset_i == KK_DL_OFFSET_W'(o)) begin
        count_o[o] = '0;
      end
    end
  end

  // lowest ready offset
  always_comb begin
    lock_offset = '0;
    for (int o = KK_DL_OFFSETS - 1; o >= 0; o--) begin
      if (ready[o]) begin
        lock_offset = KK_DL_OFFSET_W'(o);
      end
    end
  end

  assign lock = !locked_i && (|ready);

  // lock state
  always_comb begin
    phase_o = phase_i >= PhaseWidth'(LastPhase) ? '0 : phase_i + PhaseWidth'(1);
    locked_o = locked_i;
    offset_o = offset_i;
    history_o = history_i;
    bad_count_o = bad_count_i;

    if (apply) begin
      history_o   = {history_i[Window-2:0], verdict_bad_i};
      bad_count_o = bad_sum;
    end

    if (drop) begin
      locked_o = 1'b0;
      history_o = '0;
      bad_count_o = '0;
    end else if (lock) begin
      locked_o = 1'b1;
      offset_o = lock_offset;
      history_o = '0;
      bad_count_o = '0;
    end
  end

endmodule

module tb_dl_source (
    output logic [7:0] dl_data
);

  import kk_pkg::*;

  localparam longint FrameBits = longint'(KK_DL_FRAME_BITS);
  localparam longint ConfirmFrames = 3;

  logic [7:0] bytes[];

  task automatic load(input string dir, input int count);
    int fd;
    logic [7:0] value;
    fd = tb_pkg::open_vector(dir, "dl.hex");
    bytes = new[count];
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h", value) != 1) tb_pkg::short_vector("dl.hex", i, count);
      bytes[i] = value;
    end
    tb_pkg::close_vector(fd, "dl.hex", count);
  endtask

  task automatic drive(input int cycle);
    dl_data = (cycle >= 0 && cycle < bytes.size()) ? bytes[cycle] : 8'h00;
  endtask

  task automatic quiet();
    dl_data = 8'h00;
  endtask

  // header bit errors of the window starting at stream bit k, bit 7 of cycle 0 first
  function automatic int header_errors(longint k);
    logic [15:0] pair;
    int index;
    int shift;
    index = int'(k >> 3);
    shift = int'(k & 7);
    pair = {bytes[index], (index + 1 < bytes.size()) ? bytes[index+1] : 8'h00};
    return $countones(pair[15-shift-:8] ^ KK_DL_HEADER);
  endfunction

  function automatic bit phase_holds(longint k);
    for (longint j = 0; j < ConfirmFrames; j++) begin
      if (header_errors(k + j * FrameBits) != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Follow the true frame phase of the stimulus and return the cycle after the
  // last good header before every change of phase. The figure taken from it is
  // an upper bound, because the slip may come up to one frame later.
  function automatic void find_slips(ref int slips[$], output int first_phase);
    longint total;
    longint position;
    longint last_good;
    longint found;
    slips.delete();
    first_phase = -1;
    total = longint'(bytes.size()) * 8;
    for (longint o = 0; o < FrameBits && first_phase < 0; o++) begin
      if (o + ConfirmFrames * FrameBits + 8 <= total && phase_holds(o)) first_phase = int'(o);
    end
    if (first_phase < 0) return;
    position  = longint'(first_phase);
    last_good = position;
    while (position + ConfirmFrames * FrameBits + 8 <= total) begin
      if (header_errors(position) <= 1) begin
        last_good = position;
        position += FrameBits;
      end else begin
        found = -1;
        for (longint d = 1; d < FrameBits && found < 0; d++) begin
          if (position - d > last_good && phase_holds(position - d)) found = position - d;
          else if (phase_holds(position + d)) found = position + d;
        end
        if (found >= 0) begin
          slips.push_back(int'((last_good + 8) >> 3));
          last_good = found;
          position  = found + FrameBits;
        end else begin
          position += FrameBits;
        end
      end
    end
  endfunction

endmodule

`ifndef TB_COMMON_SVH
`define TB_COMMON_SVH

// upset one copy of a voted cell, held until HOLD has passed
// the includer declares upset_value with UpsetBits bits, as wide as its widest cell
`define TB_COPY_UPSET(PATH, K, BIT, HOLD) \
  begin \
    case (K) \
      0: begin \
        upset_value = UpsetBits'(PATH.u_copy0.q); \
        upset_value[(BIT) % PATH.u_copy0.WIDTH] ^= 1'b1; \
        force PATH.u_copy0.q = upset_value; \
        HOLD; \
        release PATH.u_copy0.q; \
      end \
      1: begin \
        upset_value = UpsetBits'(PATH.u_copy1.q); \
        upset_value[(BIT) % PATH.u_copy1.WIDTH] ^= 1'b1; \
        force PATH.u_copy1.q = upset_value; \
        HOLD; \
        release PATH.u_copy1.q; \
      end \
      default: begin \
        upset_value = UpsetBits'(PATH.u_copy2.q); \
        upset_value[(BIT) % PATH.u_copy2.WIDTH] ^= 1'b1; \
        force PATH.u_copy2.q = upset_value; \
        HOLD; \
        release PATH.u_copy2.q; \
      end \
    endcase \
  end

// pass and fail counts, and errors found in one cycle against a reference
`define TB_CHECK_HELPERS \
  int passed = 0; \
  int failed = 0; \
  int cycle_errors = 0; \
  longint cycle = 0; \
\
  function automatic void check(bit condition, string what); \
    if (condition) begin \
      passed++; \
    end else begin \
      failed++; \
      $display("ERROR: %s", what); \
    end \
  endfunction \
\
  function automatic void cycle_error(string what); \
    cycle_errors++; \
    if (cycle_errors <= 20) $display("ERROR: cycle %0d: %s", cycle, what); \
  endfunction

// hex files of a unit's reference script, found by +hex_dir, in the run folder or under
// build/unit/UNIT
`define TB_FIND_FILE(UNIT, SCRIPT) \
  function automatic string find_file(string name); \
    int    handle; \
    string directory; \
    string path; \
    if ($value$plusargs("hex_dir=%s", directory)) begin \
      path = {directory, "/", name}; \
    end else begin \
      path   = name; \
      handle = $fopen(path, "r"); \
      if (handle == 0) begin \
        path = {"build/unit/", UNIT, "/", name}; \
      end else begin \
        $fclose(handle); \
      end \
    end \
    handle = $fopen(path, "r"); \
    if (handle == 0) begin \
      $fatal(1, "missing %s: run %s first", path, SCRIPT); \
    end \
    $fclose(handle); \
    return path; \
  endfunction

`endif

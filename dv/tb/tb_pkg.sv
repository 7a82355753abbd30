package tb_pkg;

  typedef enum int {
    CheckFrame,
    CheckFc,
    CheckLock,
    CheckBcnt,
    CheckReset,
    CheckAlarm,
    CheckKnown,
    CheckCfg,
    CheckFigure
  } check_e;

  localparam int CheckKinds = 9;
  localparam int MessageLimit = 30;

  // meta.hex entries
  localparam int MetaCycles = 0;
  localparam int MetaChannels = 1;
  localparam int MetaRegion = 2;
  localparam int MetaFrames = 3;
  localparam int MetaFcEvents = 4;
  localparam int MetaLockEvents = 5;
  localparam int MetaActions = 6;
  localparam int MetaLockCount = 7;
  localparam int MetaUnlockThreshold = 8;
  localparam int MetaUnlockWindow = 9;
  localparam int MetaOrbit = 10;
  localparam int MetaSeed = 11;
  localparam int MetaWords = 12;

  int passed[CheckKinds];
  int failed[CheckKinds];
  int messages;

  function automatic string check_name(check_e kind);
    case (kind)
      CheckFrame: return "uplink frames";
      CheckFc: return "fast commands";
      CheckLock: return "lock changes";
      CheckBcnt: return "bunch counter";
      CheckReset: return "reset outputs";
      CheckAlarm: return "upset alarm";
      CheckKnown: return "known outputs";
      CheckCfg: return "configuration lines";
      default: return "figures";
    endcase
  endfunction

  function automatic void check(check_e kind, bit ok, string what);
    if (ok) begin
      passed[kind]++;
    end else begin
      failed[kind]++;
      if (messages < MessageLimit) $display("FAIL %s", what);
      if (messages == MessageLimit) $display("further failures are counted but not shown");
      messages++;
    end
  endfunction

  function automatic int total_passed();
    int sum = 0;
    for (int k = 0; k < CheckKinds; k++) sum += passed[k];
    return sum;
  endfunction

  function automatic int total_failed();
    int sum = 0;
    for (int k = 0; k < CheckKinds; k++) sum += failed[k];
    return sum;
  endfunction

  function automatic void report();
    for (int k = 0; k < CheckKinds; k++) begin
      if (passed[k] + failed[k] > 0) begin
        $display("  %s: %0d passed, %0d failed", check_name(check_e'(k)), passed[k], failed[k]);
      end
    end
  endfunction

  // vector files
  function automatic int open_vector(string dir, string name);
    int fd;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/%s", dir, name);
    return fd;
  endfunction

  // a file must hold exactly the lines that meta.hex announces
  function automatic void close_vector(int fd, string name, int count);
    logic [287:0] extra;
    if ($fscanf(fd, "%h", extra) == 1) begin
      $fatal(1, "%s holds more than the %0d lines given in meta.hex", name, count);
    end
    $fclose(fd);
  endfunction

  function automatic void short_vector(string name, int line, int count);
    $fatal(1, "%s ends at line %0d of %0d", name, line, count);
  endfunction

  // seeded generator, identical in every simulator
  int unsigned random_state = 32'h2545_f491;

  function automatic void random_seed(int unsigned seed);
    random_state = seed ^ 32'h2545_f491;
    if (random_state == 0) random_state = 32'h1;
    for (int i = 0; i < 8; i++) void'(random_next());
  endfunction

  function automatic int unsigned random_next();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned random_below(int unsigned bound);
    return (bound == 0) ? 0 : random_next() % bound;
  endfunction

  function automatic string frames_text(int cycles);
    int tenths;
    tenths = (cycles * 10 + 4) / 9;
    return $sformatf("%0d.%0d", tenths / 10, tenths % 10);
  endfunction

endpackage

-- readout pipeline at frame enables: two data channels and the priority queue
-- commit, grant, staging with its countdown, completion and read-pointer
-- write-back, double-bit cut, channel reset, priority reset and record choice

const
  CHANNELS: 2;
  REGION: 4;
  BURST: 2;
  SLOTS: 2;
  STAGE: 2;
  UNITS: 3;
  FRAMER_GAP: 2;
  SERVICE_BOUND: 10;
  DED_FAULTS: 1;
  CHANNEL_RESETS: 1;
  PRIO_MESSAGES: 1;
  PRIO_RESETS: 1;
  COUNT_MAX: 15;

type
  ch_t: 0..CHANNELS-1;
  slot_t: 0..SLOTS-1;
  count_t: 0..COUNT_MAX;
  len_t: 0..BURST;
  step_t: 0..STAGE;

  slot_r: record
    busy: boolean;
    ready: boolean;
    channel: ch_t;
    start: count_t;
    length: len_t;
    commit_at_grant: count_t;
    countdown: step_t;
    cut: boolean;
    marker_due: boolean;
    stale: boolean;
    order: 0..SLOTS;
  end;

var
  committed: array [ch_t] of count_t;
  read_ptr: array [ch_t] of count_t;
  produced: array [ch_t] of 0..UNITS;
  reset_pending: array [ch_t] of boolean;
  cleared_marker: array [ch_t] of boolean;
  cleared_dropped: array [ch_t] of count_t;
  cleared_at: array [ch_t] of count_t;
  slots: array [slot_t] of slot_r;
  rr: ch_t;
  prio_reset_pending: boolean;
  prio_queue: 0..PRIO_MESSAGES;
  prio_sent: 0..PRIO_MESSAGES;
  ded_faults: 0..DED_FAULTS;
  channel_resets: 0..CHANNEL_RESETS;
  prio_resets: 0..PRIO_RESETS;

  since_boundary: 0..FRAMER_GAP;
  waiting: array [ch_t] of 0..SERVICE_BOUND+1;

  -- back end view
  expected: array [ch_t] of count_t;

function staging(c: ch_t): boolean;
begin
  for s: slot_t do
    if slots[s].busy & slots[s].channel = c & !slots[s].ready then return true; endif;
  endfor;
  return false;
end;

function holds(c: ch_t): boolean;
begin
  for s: slot_t do
    if slots[s].busy & slots[s].channel = c then return true; endif;
  endfor;
  return false;
end;

function any_staging(): boolean;
begin
  for s: slot_t do
    if slots[s].busy & !slots[s].ready then return true; endif;
  endfor;
  return false;
end;

function eligible(c: ch_t): boolean;
begin
  return committed[c] > read_ptr[c] & !staging(c) & !reset_pending[c] & !prio_reset_pending;
end;

procedure renumber(freed: slot_t);
begin
  for s: slot_t do
    if slots[s].busy & slots[s].ready & slots[s].order > slots[freed].order then
      slots[s].order := slots[s].order - 1;
    endif;
  endfor;
end;

function ready_count(): 0..SLOTS;
var n: 0..SLOTS;
begin
  n := 0;
  for s: slot_t do
    if slots[s].busy & slots[s].ready then n := n + 1; endif;
  endfor;
  return n;
end;

startstate "reset"
begin
  for c: ch_t do
    committed[c] := 0;
    read_ptr[c] := 0;
    produced[c] := 0;
    reset_pending[c] := false;
    cleared_marker[c] := false;
    cleared_dropped[c] := 0;
    cleared_at[c] := 0;
    expected[c] := 0;
  endfor;
  for s: slot_t do
    slots[s].busy := false;
    undefine slots[s].ready;
    undefine slots[s].channel;
    undefine slots[s].start;
    undefine slots[s].length;
    undefine slots[s].commit_at_grant;
    undefine slots[s].countdown;
    undefine slots[s].cut;
    undefine slots[s].marker_due;
    undefine slots[s].stale;
    undefine slots[s].order;
  endfor;
  rr := 0;
  since_boundary := 0;
  for k: ch_t do waiting[k] := 0; endfor;
  prio_reset_pending := false;
  prio_queue := 0;
  prio_sent := 0;
  ded_faults := 0;
  channel_resets := 0;
  prio_resets := 0;
end;

-- a packet becomes visible: one or two units, if the region has room
ruleset c: ch_t; n: 1..2 do
  rule "commit"
    produced[c] + n <= UNITS & committed[c] - read_ptr[c] + n <= REGION & !reset_pending[c]
  ==>
  begin
    produced[c] := produced[c] + n;
    committed[c] := committed[c] + n;
  end;
endruleset;

-- a word of a staging burst has a double-bit error
ruleset s: slot_t do
  rule "double-bit error"
    slots[s].busy & !slots[s].ready & !slots[s].cut & ded_faults < DED_FAULTS & slots[s].length > 0
  ==>
  begin
    ded_faults := ded_faults + 1;
    slots[s].cut := true;
    slots[s].length := slots[s].length - 1;
    slots[s].marker_due := true;
  end;
endruleset;

ruleset c: ch_t do
  rule "channel reset"
    channel_resets < CHANNEL_RESETS & !reset_pending[c]
  ==>
  begin
    channel_resets := channel_resets + 1;
    reset_pending[c] := true;
  end;
endruleset;

rule "priority reset"
  prio_resets < PRIO_RESETS & !prio_reset_pending
==>
begin
  prio_resets := prio_resets + 1;
  prio_reset_pending := true;
end;

rule "priority message"
  prio_sent < PRIO_MESSAGES
==>
begin
  prio_sent := prio_sent + 1;
  prio_queue := prio_queue + 1;
end;

-- frame enable: completion, clears, priority reset, grant, countdown
-- the frame builder passes a record boundary at least every other frame
rule "frame enable"
  since_boundary < FRAMER_GAP
==>
var granted: boolean;
    c: ch_t;
    free: boolean;
    target: slot_t;
begin
  -- completion and write-back of the read pointer
  for s: slot_t do
    if slots[s].busy & !slots[s].ready & slots[s].countdown = 0 then
      slots[s].ready := true;
      slots[s].order := ready_count();
      if slots[s].cut then
        read_ptr[slots[s].channel] := slots[s].commit_at_grant;
      else
        read_ptr[slots[s].channel] := slots[s].start + slots[s].length;
      endif;
    endif;
  endfor;

  -- channel reset completes once nothing of the channel is staged
  for k: ch_t do
    if reset_pending[k] & !holds(k) then
      cleared_marker[k] := true;
      cleared_dropped[k] := committed[k] - read_ptr[k];
      read_ptr[k] := committed[k];
      cleared_at[k] := committed[k];
      reset_pending[k] := false;
    endif;
  endfor;

  -- priority reset after the bursts in flight
  if prio_reset_pending & !any_staging() then
    prio_reset_pending := false;
    rr := 0;
  endif;

  -- one grant into a free slot, round-robin
  free := false;
  for s: slot_t do
    if !slots[s].busy then free := true; target := s; endif;
  endfor;
  granted := false;
  if free then
    for i: 0..CHANNELS-1 do
      c := (rr + i) % CHANNELS;
      if !granted & eligible(c) then
        granted := true;
        slots[target].busy := true;
        slots[target].ready := false;
        slots[target].channel := c;
        slots[target].start := read_ptr[c];
        slots[target].length := (committed[c] - read_ptr[c] > BURST ? BURST : committed[c] - read_ptr[c]);
        slots[target].commit_at_grant := committed[c];
        slots[target].countdown := STAGE;
        slots[target].cut := false;
        slots[target].marker_due := false;
        slots[target].stale := false;
        slots[target].order := 0;
        rr := (c + 1) % CHANNELS;
      endif;
    endfor;
  endif;

  -- service bound of a channel with data that is not staging
  for k: ch_t do
    if granted & c = k then
      waiting[k] := 0;
    elsif committed[k] > read_ptr[k] & !staging(k) & !reset_pending[k] then
      if waiting[k] <= SERVICE_BOUND then waiting[k] := waiting[k] + 1; endif;
    else
      waiting[k] := 0;
    endif;
  endfor;
  since_boundary := since_boundary + 1;

  -- staging progress
  for s: slot_t do
    if slots[s].busy & !slots[s].ready & !(granted & s = target) & slots[s].countdown > 0 then
      slots[s].countdown := slots[s].countdown - 1;
    endif;
  endfor;
end;

-- record boundary: priority, channel-reset marker, oldest ready record
rule "record boundary"
  true
==>
var done: boolean;
begin
  done := false;
  since_boundary := 0;
  if prio_queue > 0 then
    prio_queue := prio_queue - 1;
    done := true;
  endif;
  for k: ch_t do
    if !done & cleared_marker[k] then
      assert expected[k] + cleared_dropped[k] = cleared_at[k] "marker after a channel reset misses bytes";
      expected[k] := expected[k] + cleared_dropped[k];
      cleared_marker[k] := false;
      cleared_dropped[k] := 0;
      cleared_at[k] := 0;
      done := true;
    endif;
  endfor;
  for s: slot_t do
    if !done & slots[s].busy & slots[s].ready & slots[s].order = 1 then
      assert !slots[s].stale "stale bytes sent";
      if slots[s].length > 0 then
        assert slots[s].start = expected[slots[s].channel] "data record out of order";
        expected[slots[s].channel] := slots[s].start + slots[s].length;
      endif;
      if slots[s].marker_due then
        expected[slots[s].channel] := slots[s].commit_at_grant;
      endif;
      renumber(s);
      slots[s].busy := false;
      undefine slots[s].ready;
      undefine slots[s].channel;
      undefine slots[s].start;
      undefine slots[s].length;
      undefine slots[s].commit_at_grant;
      undefine slots[s].countdown;
      undefine slots[s].cut;
      undefine slots[s].marker_due;
      undefine slots[s].stale;
      undefine slots[s].order;
      done := true;
    endif;
  endfor;
end;

invariant "region never overfilled"
  forall c: ch_t do committed[c] - read_ptr[c] <= REGION endforall;

invariant "one burst staging per channel"
  forall s: slot_t do forall t: slot_t do
    (s != t & slots[s].busy & slots[t].busy & !slots[s].ready & !slots[t].ready) -> slots[s].channel != slots[t].channel
  endforall endforall;

invariant "back end never ahead of the read pointer"
  forall c: ch_t do expected[c] <= committed[c] endforall;

invariant "bounded service"
  forall c: ch_t do waiting[c] <= SERVICE_BOUND endforall;

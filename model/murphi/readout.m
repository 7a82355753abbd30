-- readout at frame enables: two data channels, the staging ring and queue, the priority queue
-- commit, room, grant, word requests with one enable of latency, completion and read-pointer
-- write-back, double-bit cut with its marker, release, channel, priority and core resets

const
  CHANNELS: 2;
  UNITS: 3;
  REGION: 4;
  WORD: 2;
  BURST: 2;
  MAX_WORDS: 2;
  -- five ring words let the queue entries bind alone; make model also runs the ring one word
  -- smaller, where the ring words bind alone
  RING: 5;
  ENTRIES_BIND: true;
  ENTRIES: 3;
  STAGE: 2;
  BACKLOG: 0;
  FRAMER_GAP: 2;
  SERVICE_BOUND: 9;
  DED_FAULTS: 1;
  CHANNEL_RESETS: 1;
  PRIO_MESSAGES: 1;
  PRIO_RESETS: 1;
  CORE_RESETS: 1;
  COUNT_MAX: 7;

type
  ch_t: 0..CHANNELS-1;
  entry_t: 0..ENTRIES-1;
  ring_t: 0..RING-1;
  count_t: 0..COUNT_MAX;
  len_t: 0..BURST;
  words_t: 0..MAX_WORDS;
  step_t: 0..STAGE;

  -- a queue entry describes one held burst
  entry_r: record
    channel: ch_t;
    start: count_t;
    length: len_t;
    commit_at_grant: count_t;
    first: ring_t;
    words: words_t;
    requested: words_t;
    landed: words_t;
    countdown: step_t;
    ready: boolean;
    bad_word: words_t;
    cut: len_t;
    data_due: boolean;
    marker_due: boolean;
  end;

  -- a ring word holds one region word of one channel
  ring_r: record
    owner: entry_t;
    written: boolean;
    channel: ch_t;
    word: count_t;
  end;

  flight_r: record
    valid: boolean;
    entry: entry_t;
    slot: ring_t;
    channel: ch_t;
    word: count_t;
  end;

var
  committed: array [ch_t] of count_t;
  read_ptr: array [ch_t] of count_t;
  produced: array [ch_t] of 0..UNITS;
  reset_pending: array [ch_t] of boolean;
  cleared_marker: array [ch_t] of boolean;
  cleared_at: array [ch_t] of count_t;
  cleared_dropped: array [ch_t] of count_t;
  core_marker: array [ch_t] of boolean;
  core_at: array [ch_t] of count_t;

  queue: array [entry_t] of entry_r;
  head: entry_t;
  held: 0..ENTRIES;
  ring: array [ring_t] of ring_r;
  ring_busy: array [ring_t] of boolean;
  tail: ring_t;
  backlog: 0..BACKLOG+MAX_WORDS;
  flight: flight_r;

  rr: ch_t;
  prio_reset_pending: boolean;
  core_pending: boolean;
  prio_queue: 0..PRIO_MESSAGES;
  prio_sent: 0..PRIO_MESSAGES;
  ded_faults: 0..DED_FAULTS;
  channel_resets: 0..CHANNEL_RESETS;
  prio_resets: 0..PRIO_RESETS;
  core_resets: 0..CORE_RESETS;

  since_boundary: 0..FRAMER_GAP;
  waiting: array [ch_t] of 0..SERVICE_BOUND+1;

  -- back end view
  expected: array [ch_t] of count_t;

function slot_of(e: entry_t; index: words_t): ring_t;
begin
  return (queue[e].first + index) % RING;
end;

function entry_at(position: 0..ENTRIES): entry_t;
begin
  return (head + position) % ENTRIES;
end;

function staging(c: ch_t): boolean;
begin
  for i: 0..ENTRIES-1 do
    if i < held then
      if queue[entry_at(i)].channel = c & !queue[entry_at(i)].ready then return true; endif;
    endif;
  endfor;
  return false;
end;

function holds(c: ch_t): boolean;
begin
  for i: 0..ENTRIES-1 do
    if i < held then
      if queue[entry_at(i)].channel = c then return true; endif;
    endif;
  endfor;
  return false;
end;

function any_staging(): boolean;
begin
  for i: 0..ENTRIES-1 do
    if i < held then
      if !queue[entry_at(i)].ready then return true; endif;
    endif;
  endfor;
  return false;
end;

function used_words(): 0..ENTRIES*MAX_WORDS;
var n: 0..ENTRIES*MAX_WORDS;
begin
  n := 0;
  for i: 0..ENTRIES-1 do
    if i < held then n := n + queue[entry_at(i)].words; endif;
  endfor;
  return n;
end;

function unrequested(): 0..ENTRIES*MAX_WORDS;
var n: 0..ENTRIES*MAX_WORDS;
begin
  n := 0;
  for i: 0..ENTRIES-1 do
    if i < held then
      n := n + queue[entry_at(i)].words - queue[entry_at(i)].requested;
    endif;
  endfor;
  return n;
end;

function room(): boolean;
begin
  return held < ENTRIES & RING - used_words() >= MAX_WORDS & backlog <= BACKLOG;
end;

function eligible(c: ch_t): boolean;
begin
  return committed[c] > read_ptr[c] & !staging(c) & !reset_pending[c] & !prio_reset_pending
         & !core_pending;
end;

procedure free_entry(e: entry_t);
begin
  undefine queue[e];
end;

procedure free_slot(r: ring_t);
begin
  ring_busy[r] := false;
  undefine ring[r];
end;

-- the oldest held burst leaves the queue and gives back its ring words
procedure release();
begin
  for k: 0..MAX_WORDS-1 do
    if k < queue[head].words then free_slot(slot_of(head, k)); endif;
  endfor;
  free_entry(head);
  head := (head + 1) % ENTRIES;
  held := held - 1;
end;

procedure drop_flight();
begin
  flight.valid := false;
  undefine flight.entry;
  undefine flight.slot;
  undefine flight.channel;
  undefine flight.word;
end;

startstate "reset"
begin
  for c: ch_t do
    committed[c] := 0;
    read_ptr[c] := 0;
    produced[c] := 0;
    reset_pending[c] := false;
    cleared_marker[c] := false;
    cleared_at[c] := 0;
    cleared_dropped[c] := 0;
    core_marker[c] := false;
    core_at[c] := 0;
    expected[c] := 0;
    waiting[c] := 0;
  endfor;
  for e: entry_t do free_entry(e); endfor;
  for r: ring_t do free_slot(r); endfor;
  head := 0;
  held := 0;
  tail := 0;
  backlog := 0;
  drop_flight();
  rr := 0;
  since_boundary := 0;
  prio_reset_pending := false;
  core_pending := false;
  prio_queue := 0;
  prio_sent := 0;
  ded_faults := 0;
  channel_resets := 0;
  prio_resets := 0;
  core_resets := 0;
end;

-- a packet becomes visible: one or two units, if the region has room
ruleset c: ch_t; n: 1..2 do
  rule "commit"
    produced[c] + n <= UNITS & committed[c] - read_ptr[c] + n <= REGION & !reset_pending[c]
    & !core_pending
  ==>
  begin
    produced[c] := produced[c] + n;
    committed[c] := committed[c] + n;
  end;
endruleset;

-- a bank word of a burst that has not been requested yet has a double-bit error
ruleset i: 0..ENTRIES-1; k: 0..MAX_WORDS-1 do
  rule "double-bit error"
    i < held & ded_faults < DED_FAULTS & !queue[entry_at(i)].ready
    & k < queue[entry_at(i)].words & k >= queue[entry_at(i)].requested
  ==>
  begin
    ded_faults := ded_faults + 1;
    if k < queue[entry_at(i)].bad_word then queue[entry_at(i)].bad_word := k; endif;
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

rule "uplink core reset"
  core_resets < CORE_RESETS & !core_pending
==>
begin
  core_resets := core_resets + 1;
  core_pending := true;
end;

rule "priority message"
  prio_sent < PRIO_MESSAGES
==>
begin
  prio_sent := prio_sent + 1;
  prio_queue := prio_queue + 1;
end;

-- frame enable; the frame builder passes a record boundary at least every other frame
rule "frame enable"
  since_boundary < FRAMER_GAP
==>
var granted: boolean;
    chosen: ch_t;
    c: ch_t;
    e: entry_t;
    w: words_t;
    done: boolean;
begin
  granted := false;
  chosen := 0;

  -- core reset: every held burst and the read in flight are discarded
  if core_pending then
    for i: 0..ENTRIES-1 do
      if held > 0 then
        for k: 0..MAX_WORDS-1 do
          if k < queue[head].words then free_slot(slot_of(head, k)); endif;
        endfor;
        free_entry(head);
        head := (head + 1) % ENTRIES;
        held := held - 1;
      endif;
    endfor;
    drop_flight();
    backlog := 0;
    rr := 0;
    prio_reset_pending := false;
    for k: ch_t do
      read_ptr[k] := committed[k];
      reset_pending[k] := false;
      cleared_marker[k] := false;
      cleared_at[k] := 0;
      cleared_dropped[k] := 0;
      core_marker[k] := true;
      core_at[k] := committed[k];
    endfor;
    core_pending := false;
  endif;

  -- the word requested at the previous enable lands in its ring word
  if flight.valid then
    assert ring_busy[flight.slot] & ring[flight.slot].owner = flight.entry
      "read data lands in a ring word its burst does not own";
    ring[flight.slot].written := true;
    ring[flight.slot].channel := flight.channel;
    ring[flight.slot].word := flight.word;
    queue[flight.entry].landed := queue[flight.entry].landed + 1;
    drop_flight();
  endif;

  -- completion and write-back of the read pointer
  for i: 0..ENTRIES-1 do
    if i < held then
      e := entry_at(i);
      if !queue[e].ready & queue[e].countdown = 0 then
        assert queue[e].landed = queue[e].words "burst completes before its words are staged";
        queue[e].ready := true;
        if queue[e].bad_word < queue[e].words then
          if queue[e].bad_word = 0 then
            queue[e].cut := 0;
          else
            queue[e].cut := WORD * queue[e].bad_word - queue[e].start % WORD;
          endif;
          queue[e].marker_due := true;
          read_ptr[queue[e].channel] := queue[e].commit_at_grant;
        else
          queue[e].cut := queue[e].length;
          queue[e].marker_due := false;
          read_ptr[queue[e].channel] := queue[e].start + queue[e].length;
        endif;
        queue[e].data_due := queue[e].cut > 0;
      endif;
    endif;
  endfor;

  -- channel reset completes once the channel holds no burst
  for k: ch_t do
    if reset_pending[k] & !holds(k) then
      cleared_marker[k] := true;
      cleared_at[k] := committed[k];
      cleared_dropped[k] := committed[k] - read_ptr[k];
      read_ptr[k] := committed[k];
      reset_pending[k] := false;
    endif;
  endfor;

  -- priority reset once no burst is staging
  if prio_reset_pending & !any_staging() then
    prio_reset_pending := false;
    rr := 0;
  endif;

  -- one grant, round-robin, if the engine has room
  if room() then
    for i: 0..CHANNELS-1 do
      c := (rr + i) % CHANNELS;
      if !granted & eligible(c) then
        granted := true;
        chosen := c;
      endif;
    endfor;
  endif;
  if granted then
    e := entry_at(held);
    queue[e].channel := chosen;
    queue[e].start := read_ptr[chosen];
    queue[e].length := (committed[chosen] - read_ptr[chosen] > BURST
                        ? BURST : committed[chosen] - read_ptr[chosen]);
    queue[e].commit_at_grant := committed[chosen];
    queue[e].words := (queue[e].start % WORD + queue[e].length + WORD - 1) / WORD;
    queue[e].first := tail;
    queue[e].requested := 0;
    queue[e].landed := 0;
    queue[e].countdown := STAGE - 1;
    queue[e].ready := false;
    queue[e].bad_word := MAX_WORDS;
    undefine queue[e].cut;
    queue[e].data_due := false;
    queue[e].marker_due := false;
    for k: 0..MAX_WORDS-1 do
      if k < queue[e].words then
        assert !ring_busy[slot_of(e, k)] "ring word granted twice";
        ring_busy[slot_of(e, k)] := true;
        ring[slot_of(e, k)].owner := e;
        ring[slot_of(e, k)].written := false;
      endif;
    endfor;
    tail := (tail + queue[e].words) % RING;
    held := held + 1;
    rr := (chosen + 1) % CHANNELS;
  endif;

  -- one word request per enable, oldest burst first
  done := false;
  for i: 0..ENTRIES-1 do
    if !done & i < held then
      e := entry_at(i);
      if queue[e].requested < queue[e].words then
        flight.valid := true;
        flight.entry := e;
        flight.slot := slot_of(e, queue[e].requested);
        flight.channel := queue[e].channel;
        flight.word := queue[e].start / WORD + queue[e].requested;
        queue[e].requested := queue[e].requested + 1;
        done := true;
      endif;
    endif;
  endfor;

  -- read backlog after this enable, from the rule and from the requests
  if granted then w := queue[entry_at(held - 1)].words; else w := 0; endif;
  if backlog + w > 1 then backlog := backlog + w - 1; else backlog := 0; endif;
  assert backlog = unrequested() "read backlog differs from the words still to request";

  -- staging progress
  for i: 0..ENTRIES-1 do
    if i < held then
      e := entry_at(i);
      if !queue[e].ready & !(granted & i = held - 1) then
        queue[e].countdown := queue[e].countdown - 1;
      endif;
    endif;
  endfor;

  -- service bound of a channel with data that is not staging
  for k: ch_t do
    if granted & chosen = k then
      waiting[k] := 0;
    elsif committed[k] > read_ptr[k] & !staging(k) & !reset_pending[k] then
      if waiting[k] <= SERVICE_BOUND then waiting[k] := waiting[k] + 1; endif;
    else
      waiting[k] := 0;
    endif;
  endfor;
  since_boundary := since_boundary + 1;
end;

-- record boundary: core markers, priority, channel-reset marker, next record of the oldest burst
rule "record boundary"
  true
==>
var done: boolean;
    e: entry_t;
    c: ch_t;
    u: count_t;
begin
  done := false;
  since_boundary := 0;
  for k: ch_t do
    if !done & core_marker[k] then
      expected[k] := core_at[k];
      core_marker[k] := false;
      core_at[k] := 0;
      done := true;
    endif;
  endfor;
  if !done & prio_queue > 0 then
    prio_queue := prio_queue - 1;
    done := true;
  endif;
  for k: ch_t do
    if !done & cleared_marker[k] then
      assert expected[k] + cleared_dropped[k] = cleared_at[k]
        "channel-reset marker misses bytes";
      expected[k] := cleared_at[k];
      cleared_marker[k] := false;
      cleared_at[k] := 0;
      cleared_dropped[k] := 0;
      done := true;
    endif;
  endfor;
  if !done & held > 0 then
    e := head;
    c := queue[e].channel;
    if queue[e].ready & queue[e].data_due then
      assert queue[e].start = expected[c] "data record out of order";
      for k: 0..BURST-1 do
        if k < queue[e].cut then
          u := queue[e].start + k;
          assert ring[slot_of(e, u / WORD - queue[e].start / WORD)].written
            & ring[slot_of(e, u / WORD - queue[e].start / WORD)].channel = c
            & ring[slot_of(e, u / WORD - queue[e].start / WORD)].word = u / WORD
            "record byte read from the wrong ring word";
        endif;
      endfor;
      expected[c] := queue[e].start + queue[e].cut;
      queue[e].data_due := false;
      if !queue[e].marker_due then release(); endif;
      done := true;
    elsif queue[e].ready & queue[e].marker_due then
      assert queue[e].start + queue[e].cut = expected[c] "marker does not follow its cut record";
      expected[c] := queue[e].commit_at_grant;
      release();
      done := true;
    endif;
  endif;
end;

invariant "region never overfilled"
  forall c: ch_t do committed[c] - read_ptr[c] <= REGION endforall;

invariant "ring words of held bursts"
  used_words() <= RING
  & forall r: ring_t do
      ring_busy[r] -> (exists i: 0..ENTRIES-1 do i < held & entry_at(i) = ring[r].owner endexists)
    endforall;

invariant "one burst staging per channel"
  forall i: 0..ENTRIES-1 do forall j: 0..ENTRIES-1 do
    (i < j & j < held & !queue[entry_at(i)].ready & !queue[entry_at(j)].ready)
      -> queue[entry_at(i)].channel != queue[entry_at(j)].channel
  endforall endforall;

invariant "back end never ahead of the commit pointer"
  forall c: ch_t do expected[c] <= committed[c] endforall;

invariant "bounded service"
  forall c: ch_t do waiting[c] <= SERVICE_BOUND endforall;

-- each limit of the room rule stops a grant on its own, and the resets meet held bursts
cover "queue entries alone stop a grant"
  !ENTRIES_BIND
  | (held = ENTRIES & RING - used_words() >= MAX_WORDS & backlog <= BACKLOG
     & exists c: ch_t do eligible(c) endexists);

cover "ring words alone stop a grant"
  ENTRIES_BIND
  | (held < ENTRIES & RING - used_words() < MAX_WORDS & backlog <= BACKLOG
     & exists c: ch_t do eligible(c) endexists);

cover "read backlog alone stops a grant"
  held < ENTRIES & RING - used_words() >= MAX_WORDS & backlog > BACKLOG
  & exists c: ch_t do eligible(c) endexists;

cover "held burst wraps the ring"
  exists i: 0..ENTRIES-1 do i < held & queue[entry_at(i)].first + queue[entry_at(i)].words > RING
  endexists;

cover "cut burst with a later burst queued behind it"
  exists i: 0..ENTRIES-2 do i + 1 < held & queue[entry_at(i)].marker_due endexists;

cover "channel reset waits for a ready burst and a staging burst"
  exists c: ch_t do reset_pending[c]
    & exists i: 0..ENTRIES-1 do i < held & queue[entry_at(i)].channel = c & queue[entry_at(i)].ready
      endexists
    & staging(c)
  endexists;

cover "core reset with bursts held and a read in flight"
  core_pending & held >= 2 & flight.valid;

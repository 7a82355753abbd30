-- slow-control request, retry and replay protocol
-- one back end, one agent, words over the downlink, replies over the uplink

const
  SEQ_COUNT: 4;
  ADDR_COUNT: 2;
  REQUESTS: 3;
  FAULTS: 2;
  RESETS: 1;
  QUEUE_DEPTH: 2;
  REUSE_SEQ: false;

type
  seq_t: 0..SEQ_COUNT-1;
  addr_t: 0..ADDR_COUNT-1;
  bit_t: 0..1;
  req_id_t: 0..REQUESTS-1;
  cmd_t: enum {CMD_WRITE, CMD_READ};
  word_t: enum {W_IDLE, W_START, W_ADDR, W_DATA, W_CHECK, W_BAD};
  agent_state_t: enum {A_WAIT_IDLE, A_READY, A_ADDR, A_DATA, A_CHECK};
  back_state_t: enum {B_SEND, B_WAIT, B_DONE};

  request_t: record
    seq: seq_t;
    cmd: cmd_t;
    addr: addr_t;
    data: bit_t;
  end;

  reply_t: record
    seq: seq_t;
    cmd: cmd_t;
    addr: addr_t;
    data: bit_t;
  end;

var
  -- back end
  back: back_state_t;
  current: request_t;
  current_id: req_id_t;
  word_index: 0..4;
  faults: 0..FAULTS;
  resets: 0..RESETS;

  -- agent
  agent: agent_state_t;
  captured: request_t;
  last_valid: boolean;
  last: request_t;
  last_reply: reply_t;
  registers: array [addr_t] of bit_t;

  -- uplink priority queue
  queue: array [0..QUEUE_DEPTH-1] of reply_t;
  queue_count: 0..QUEUE_DEPTH;

  -- ghost state
  executed: array [req_id_t] of 0..2;
  read_value: array [req_id_t] of bit_t;
  reset_since: array [req_id_t] of boolean;

procedure push_reply(r: reply_t);
begin
  if queue_count < QUEUE_DEPTH then
    queue[queue_count] := r;
    queue_count := queue_count + 1;
  endif;
end;

procedure pop_reply();
begin
  for i: 0..QUEUE_DEPTH-2 do
    queue[i] := queue[i+1];
  endfor;
  undefine queue[QUEUE_DEPTH-1];
  queue_count := queue_count - 1;
end;

function same_request(a: request_t; b: request_t): boolean;
begin
  return a.seq = b.seq & a.cmd = b.cmd & a.addr = b.addr & a.data = b.data;
end;

procedure execute();
var r: reply_t;
begin
  if last_valid & same_request(captured, last) then
    push_reply(last_reply);
  else
    r.seq := captured.seq;
    r.cmd := captured.cmd;
    r.addr := captured.addr;
    if captured.cmd = CMD_WRITE then
      registers[captured.addr] := captured.data;
      r.data := captured.data;
    else
      r.data := registers[captured.addr];
    endif;
    last := captured;
    last_valid := true;
    last_reply := r;
    push_reply(r);
    -- ghost: the back end's current request is the only one on the wire
    if same_request(captured, current) then
      executed[current_id] := executed[current_id] + 1;
      read_value[current_id] := r.data;
    endif;
  endif;
end;

-- agent takes one word; every state must know every word
procedure agent_word(w: word_t);
begin
  switch agent
  case A_WAIT_IDLE:
    if w = W_IDLE then agent := A_READY; endif;
  case A_READY:
    switch w
    case W_IDLE:
    case W_START:
      captured.seq := current.seq;
      captured.cmd := current.cmd;
      agent := A_ADDR;
    case W_BAD:
      agent := A_WAIT_IDLE;
    case W_ADDR, W_DATA, W_CHECK:
      -- a non-idle word that is no start word aborts
      agent := A_WAIT_IDLE;
    endswitch;
  case A_ADDR:
    if w = W_ADDR then
      captured.addr := current.addr;
      agent := A_DATA;
    elsif w = W_BAD then
      agent := A_WAIT_IDLE;
    else
      error "agent: unexpected word after start";
    endif;
  case A_DATA:
    if w = W_DATA then
      captured.data := current.data;
      agent := A_CHECK;
    elsif w = W_BAD then
      agent := A_WAIT_IDLE;
    else
      error "agent: unexpected word after address";
    endif;
  case A_CHECK:
    if w = W_CHECK then
      execute();
      agent := A_WAIT_IDLE;
    elsif w = W_BAD then
      agent := A_WAIT_IDLE;
    else
      error "agent: unexpected word after data";
    endif;
  endswitch;
end;

function word_at(i: 0..4): word_t;
begin
  switch i
  case 0: return W_IDLE;
  case 1: return W_START;
  case 2: return W_ADDR;
  case 3: return W_DATA;
  else return W_CHECK;
  endswitch;
end;

startstate "power up"
begin
  back := B_SEND;
  current.seq := 0;
  current.cmd := CMD_WRITE;
  current.addr := 0;
  current.data := 1;
  current_id := 0;
  word_index := 0;
  faults := 0;
  resets := 0;
  agent := A_WAIT_IDLE;
  undefine captured;
  last_valid := false;
  undefine last;
  undefine last_reply;
  for a: addr_t do registers[a] := 0; endfor;
  undefine queue;
  queue_count := 0;
  for k: req_id_t do
    executed[k] := 0;
    read_value[k] := 0;
    reset_since[k] := false;
  endfor;
end;

-- downlink: the back end's next word arrives in a good frame
rule "deliver word"
  back = B_SEND
==>
begin
  agent_word(word_at(word_index));
  if word_index = 4 then
    back := B_WAIT;
    word_index := 0;
  else
    word_index := word_index + 1;
  endif;
end;

-- downlink: the frame is bad (corrupted, or lost in a loss of lock)
rule "bad frame"
  back = B_SEND & faults < FAULTS
==>
begin
  faults := faults + 1;
  agent_word(W_BAD);
  if word_index = 4 then
    back := B_WAIT;
    word_index := 0;
  else
    word_index := word_index + 1;
  endif;
end;

-- downlink idle words while the back end waits
rule "idle word"
  back != B_SEND
==>
begin
  agent_word(W_IDLE);
end;

-- uplink: a reply is lost
rule "lose reply"
  queue_count > 0 & faults < FAULTS
==>
begin
  faults := faults + 1;
  pop_reply();
end;

-- back end takes a reply: a stale one is discarded
rule "receive reply"
  queue_count > 0
==>
begin
  if back = B_WAIT & queue[0].seq = current.seq & queue[0].cmd = current.cmd & queue[0].addr = current.addr then
    assert executed[current_id] >= 1 "reply to a request never executed";
    if current.cmd = CMD_READ then
      assert queue[0].data = read_value[current_id] "reply carries another execution's data";
    endif;
    if current_id = REQUESTS-1 then
      back := B_DONE;
    else
      -- next request
      current_id := current_id + 1;
      if !REUSE_SEQ then
        current.seq := (current.seq + 1) % SEQ_COUNT;
      endif;
      -- two reads of a register that the hardware changes
      current.cmd := CMD_READ;
      current.addr := 1;
      current.data := 0;
          word_index := 0;
      back := B_SEND;
    endif;
  endif;
  pop_reply();
end;

-- back end times out and sends the same request again
rule "retry"
  back = B_WAIT
==>
begin
  word_index := 0;
  back := B_SEND;
end;

-- status register changed by the hardware
rule "hardware update"
  true
==>
begin
  registers[1] := 1 - registers[1];
end;

-- full reset of the block
rule "reset"
  resets < RESETS
==>
begin
  resets := resets + 1;
  agent := A_WAIT_IDLE;
  undefine captured;
  last_valid := false;
  undefine last;
  undefine last_reply;
  for a: addr_t do registers[a] := 0; endfor;
  undefine queue;
  queue_count := 0;
  for k: req_id_t do reset_since[k] := true; endfor;
end;

invariant "executed at most once without a reset"
  forall k: req_id_t do executed[k] <= 1 | reset_since[k] endforall;

invariant "queue bounded"
  queue_count <= QUEUE_DEPTH;

liveness "every run can finish its requests"
  back = B_DONE;

const
  CHUNKS: 3;
  BUFFER: 2;
  DEPTH: 2;
  TIMEOUT: 2;

type
  index_t: 0 .. CHUNKS - 1;
  count_t: 0 .. CHUNKS;
  credit_t: 0 .. BUFFER;
  fill_t: 0 .. DEPTH;
  tick_t: 0 .. TIMEOUT + 2;
  owed_t: 0 .. 2;

  -- current marks a message that belongs to the resync in progress
  command_kind_t: enum { REQUEST, CREDIT };
  command_t: record
    kind: command_kind_t;
    current: boolean;
  end;

  chunk_t: record
    current: boolean;
    index: index_t;
    last: boolean;
    crc_good: boolean;
    data_good: boolean;
  end;

  frame_kind_t: enum { START, CHUNK_HEAD, CHUNK_TAIL, COMMIT, ABORT };
  frame_t: record
    kind: frame_kind_t;
    index: index_t;
    last: boolean;
    data_good: boolean;
  end;

  slot_t: record
    index: index_t;
    last: boolean;
    data_good: boolean;
  end;

  health_t: enum { ISOLATED, RESYNC, PROBATION };
  phase_t: enum { IDLE, RUN, HOLD, CLOSE };
  job_t: enum { NO_JOB, SENDING, SENT };
  load_t: enum { WAITING, LOADING, LOADED };
  fault_t: enum { BAD_CRC, BAD_INDEX, NO_CREDIT, BAD_DATA, EARLY_LAST };

var
  to_donor: array [0 .. DEPTH - 1] of command_t;
  to_donor_fill: fill_t;
  from_donor: array [0 .. DEPTH - 1] of chunk_t;
  from_donor_fill: fill_t;
  to_rejoiner: array [0 .. DEPTH - 1] of frame_t;
  to_rejoiner_fill: fill_t;

  engine: record
    phase: phase_t;
    request_owed: boolean;
    credits_owed: credit_t;
    credits_out: credit_t;
    expected: count_t;
    last_in: boolean;
    last_out: boolean;
    crc_good: boolean;
    buffer: array [0 .. BUFFER - 1] of slot_t;
    buffer_fill: 0 .. BUFFER;
    hash_wait: owed_t;
    ticks: tick_t;
    commit: boolean;
    forwarded: count_t;
    forwarded_good: boolean;
  end;

  -- rejoiner link state outlives the transfer
  start_owed: boolean;
  frame_open: boolean;

  decisions_owed: owed_t;
  health: health_t;

  donor: record
    job: job_t;
    current: boolean;
    next: index_t;
    credits: 0 .. BUFFER + 1;
    fault_used: boolean;
  end;

  rejoiner: record
    load: load_t;
    next: count_t;
    data_good: boolean;
    got_last: boolean;
    in_frame: boolean;
  end;

-- links

procedure send_donor(kind: command_kind_t);
begin
  assert to_donor_fill < DEPTH "link to donor full";
  to_donor[to_donor_fill].kind := kind;
  to_donor[to_donor_fill].current := true;
  to_donor_fill := to_donor_fill + 1;
end;

procedure send_rejoiner(kind: frame_kind_t);
begin
  assert to_rejoiner_fill < DEPTH "link to rejoiner full";
  to_rejoiner[to_rejoiner_fill].kind := kind;
  to_rejoiner_fill := to_rejoiner_fill + 1;
end;

procedure send_chunk(index: index_t; last: boolean; crc_good: boolean; data_good: boolean);
begin
  assert from_donor_fill < DEPTH "link from donor full";
  from_donor[from_donor_fill].current := donor.current;
  from_donor[from_donor_fill].index := index;
  from_donor[from_donor_fill].last := last;
  from_donor[from_donor_fill].crc_good := crc_good;
  from_donor[from_donor_fill].data_good := data_good;
  from_donor_fill := from_donor_fill + 1;
end;

-- engine steps

procedure start_resync();
begin
  undefine engine;
  engine.phase := RUN;
  engine.request_owed := true;
  engine.credits_owed := BUFFER;
  engine.credits_out := 0;
  engine.expected := 0;
  engine.last_in := false;
  engine.last_out := false;
  engine.crc_good := true;
  engine.buffer_fill := 0;
  engine.hash_wait := decisions_owed;
  engine.ticks := 0;
  engine.forwarded := 0;
  engine.forwarded_good := true;
  start_owed := true;

  -- whatever the donor has sent or been sent so far names an older cycle
  donor.current := false;
  for i: 0 .. DEPTH - 1 do
    if i < to_donor_fill then
      to_donor[i].current := false;
    endif;
    if i < from_donor_fill then
      from_donor[i].current := false;
    endif;
  endfor;
end;

procedure hold(commit: boolean);
var ticks: tick_t;
begin
  ticks := engine.ticks;
  undefine engine;
  engine.phase := HOLD;
  engine.commit := commit;
  engine.ticks := ticks;
end;

procedure verify();
begin
  if engine.last_out & engine.hash_wait = 0 then
    if engine.crc_good then
      assert engine.forwarded = CHUNKS & engine.forwarded_good "commit of a wrong snapshot";
    endif;
    hold(engine.crc_good);
  endif;
end;

procedure take_result(commit: boolean);
begin
  assert health = RESYNC "resync result for a channel not in RESYNC";
  if commit then
    health := PROBATION;
  else
    health := ISOLATED;
  endif;
  undefine engine;
  engine.phase := CLOSE;
  engine.commit := commit;
end;

startstate "reset"
begin
  undefine to_donor;
  to_donor_fill := 0;
  undefine from_donor;
  from_donor_fill := 0;
  undefine to_rejoiner;
  to_rejoiner_fill := 0;
  undefine engine;
  engine.phase := IDLE;
  start_owed := false;
  frame_open := false;
  decisions_owed := 0;
  health := ISOLATED;
  undefine donor;
  donor.job := NO_JOB;
  donor.current := false;
  undefine rejoiner;
  rejoiner.load := WAITING;
  rejoiner.in_frame := false;
end;

-- ticks and health decisions

ruleset pair_ready: boolean do
  rule "tick"
    decisions_owed < 2
  ==>
  begin
    decisions_owed := decisions_owed + 1;
    switch engine.phase
    case IDLE:
      if health = RESYNC & pair_ready then
        start_resync();
      endif;
    case RUN:
      engine.ticks := engine.ticks + 1;
      if engine.ticks = TIMEOUT then
        hold(false);
      endif;
    case HOLD:
      engine.ticks := engine.ticks + 1;
    else
    endswitch;
  end;
end;

ruleset fault: boolean; agree: boolean; command: boolean; probation_fault: boolean do
  rule "decision"
    decisions_owed > 0
  ==>
  var before: health_t;
  var mismatch: boolean;
  begin
    decisions_owed := decisions_owed - 1;
    before := health;

    -- pair hashes of the snapshot cycle
    mismatch := false;
    if engine.phase = RUN & engine.hash_wait > 0 then
      engine.hash_wait := engine.hash_wait - 1;
      if engine.hash_wait = 0 then
        mismatch := !agree;
        if agree then
          verify();
        endif;
      endif;
    endif;

    -- donor or pair fault wins over a commit taken at the same decision
    switch engine.phase
    case RUN:
      if fault | mismatch then
        take_result(false);
      endif;
    case HOLD:
      take_result(engine.commit & !fault);
    case IDLE:
      if fault & health = RESYNC then
        health := ISOLATED;
      endif;
    else
    endswitch;

    if before = PROBATION & probation_fault then
      health := ISOLATED;
    elsif before = ISOLATED & command then
      health := RESYNC;
    endif;
  end;
end;

-- engine

rule "engine sends start"
  start_owed & to_rejoiner_fill < DEPTH
==>
begin
  send_rejoiner(START);
  start_owed := false;
end;

rule "engine sends request"
  engine.phase = RUN & engine.request_owed & to_donor_fill < DEPTH
==>
begin
  send_donor(REQUEST);
  engine.request_owed := false;
end;

rule "engine sends credit"
  engine.phase = RUN & !engine.request_owed & engine.credits_owed > 0
  & to_donor_fill < DEPTH
==>
begin
  send_donor(CREDIT);
  engine.credits_owed := engine.credits_owed - 1;
  engine.credits_out := engine.credits_out + 1;
end;

rule "engine forwards chunk head"
  engine.phase = RUN & !start_owed & !frame_open & engine.buffer_fill > 0
  & to_rejoiner_fill < DEPTH
==>
begin
  send_rejoiner(CHUNK_HEAD);
  to_rejoiner[to_rejoiner_fill - 1].index := engine.buffer[0].index;
  to_rejoiner[to_rejoiner_fill - 1].last := engine.buffer[0].last;
  to_rejoiner[to_rejoiner_fill - 1].data_good := engine.buffer[0].data_good;
  frame_open := true;
end;

rule "engine forwards chunk tail"
  frame_open & to_rejoiner_fill < DEPTH
==>
var last: boolean;
begin
  send_rejoiner(CHUNK_TAIL);
  frame_open := false;

  -- after an abort the frame is only completed
  if engine.phase = RUN then
    last := engine.buffer[0].last;
    engine.forwarded := engine.forwarded + 1;
    engine.forwarded_good := engine.forwarded_good & engine.buffer[0].data_good;
    engine.buffer[0] := engine.buffer[1];
    undefine engine.buffer[BUFFER - 1];
    engine.buffer_fill := engine.buffer_fill - 1;
    if !engine.last_in then
      engine.credits_owed := engine.credits_owed + 1;
    endif;
    if last then
      engine.last_out := true;
      verify();
    endif;
  endif;
end;

rule "engine sends marker"
  engine.phase = CLOSE & !start_owed & !frame_open & to_rejoiner_fill < DEPTH
==>
begin
  if engine.commit then
    send_rejoiner(COMMIT);
  else
    send_rejoiner(ABORT);
  endif;
  undefine engine;
  engine.phase := IDLE;
end;

rule "chunk arrives"
  from_donor_fill > 0
==>
var chunk: chunk_t;
begin
  chunk := from_donor[0];
  from_donor[0] := from_donor[1];
  undefine from_donor[DEPTH - 1];
  from_donor_fill := from_donor_fill - 1;

  switch engine.phase
  case RUN:
    if chunk.crc_good & !chunk.current then
    elsif !chunk.crc_good | chunk.index != engine.expected | engine.credits_out = 0 then
      hold(false);
    else
      assert chunk.current "chunk of an older cycle accepted";
      assert engine.buffer_fill < BUFFER "chunk buffer overflow";
      engine.buffer[engine.buffer_fill].index := chunk.index;
      engine.buffer[engine.buffer_fill].last := chunk.last;
      engine.buffer[engine.buffer_fill].data_good := chunk.data_good;
      engine.buffer_fill := engine.buffer_fill + 1;
      engine.credits_out := engine.credits_out - 1;
      engine.expected := engine.expected + 1;

      -- the crc-64 matches the pair hash only for the whole snapshot of the cycle
      engine.crc_good := engine.crc_good & chunk.data_good
                         & (chunk.last = (chunk.index = CHUNKS - 1));
      if chunk.last then
        engine.last_in := true;
        engine.credits_owed := 0;
      endif;
    endif;
  case HOLD:
    if engine.commit & (!chunk.crc_good | chunk.current) then
      engine.commit := false;
    endif;
  else
  endswitch;
end;

-- donor

rule "donor receives"
  to_donor_fill > 0
==>
var command: command_t;
begin
  command := to_donor[0];
  to_donor[0] := to_donor[1];
  undefine to_donor[DEPTH - 1];
  to_donor_fill := to_donor_fill - 1;

  switch command.kind
  case REQUEST:
    donor.job := SENDING;
    donor.current := command.current;
    donor.next := 0;
    donor.credits := 0;
    donor.fault_used := false;
  case CREDIT:
    switch donor.job
    case SENDING:
      assert donor.fault_used | donor.credits < BUFFER "donor holds more credits than the buffer";
      donor.credits := donor.credits + 1;
    case SENT:
    else
      error "credit with no snapshot to send";
    endswitch;
  endswitch;
end;

procedure donor_advance(last: boolean);
begin
  if last then
    donor.job := SENT;
    undefine donor.next;
    donor.credits := 0;
  else
    donor.next := donor.next + 1;
  endif;
end;

rule "donor sends chunk"
  donor.job = SENDING & donor.credits > 0 & from_donor_fill < DEPTH
==>
var last: boolean;
begin
  last := donor.next = CHUNKS - 1;
  send_chunk(donor.next, last, true, true);
  donor.credits := donor.credits - 1;
  donor_advance(last);
end;

ruleset fault: fault_t do
  rule "donor misbehaves"
    donor.job = SENDING & !donor.fault_used & from_donor_fill < DEPTH
    & (fault = NO_CREDIT ? donor.credits = 0 : donor.credits > 0)
    & (fault = EARLY_LAST -> donor.next < CHUNKS - 1)
  ==>
  var last: boolean;
  begin
    donor.fault_used := true;
    last := donor.next = CHUNKS - 1;
    switch fault
    case BAD_CRC:
      send_chunk(donor.next, last, false, true);
    case BAD_INDEX:
      send_chunk((donor.next + 1) % CHUNKS, last, true, true);
    case NO_CREDIT:
      send_chunk(donor.next, last, true, true);
    case BAD_DATA:
      send_chunk(donor.next, last, true, false);
    case EARLY_LAST:
      last := true;
      send_chunk(donor.next, last, true, true);
    endswitch;
    if fault != NO_CREDIT then
      donor.credits := donor.credits - 1;
    endif;
    donor_advance(last);
  end;
end;

-- rejoining channel

rule "rejoiner receives"
  to_rejoiner_fill > 0
==>
var frame: frame_t;
begin
  frame := to_rejoiner[0];
  to_rejoiner[0] := to_rejoiner[1];
  undefine to_rejoiner[DEPTH - 1];
  to_rejoiner_fill := to_rejoiner_fill - 1;

  if rejoiner.in_frame & frame.kind != CHUNK_TAIL then
    error "chunk frame cut";
  endif;

  switch frame.kind
  case START:
    if rejoiner.load = LOADING then
      error "START during a transfer";
    endif;
    rejoiner.load := LOADING;
    rejoiner.next := 0;
    rejoiner.data_good := true;
    rejoiner.got_last := false;
  case CHUNK_HEAD:
    if rejoiner.load != LOADING | rejoiner.got_last then
      error "chunk outside a transfer";
    endif;
    if frame.index != rejoiner.next then
      error "chunk twice or out of order";
    endif;
    rejoiner.in_frame := true;
    rejoiner.next := rejoiner.next + 1;
    rejoiner.data_good := rejoiner.data_good & frame.data_good;
    rejoiner.got_last := frame.last;
  case CHUNK_TAIL:
    if !rejoiner.in_frame then
      error "chunk tail outside a frame";
    endif;
    rejoiner.in_frame := false;
  case COMMIT, ABORT:
    if rejoiner.load != LOADING then
      error "marker outside a transfer";
    endif;
    if frame.kind = COMMIT then
      assert rejoiner.got_last & rejoiner.next = CHUNKS & rejoiner.data_good
        "COMMIT without the donor's snapshot";
      rejoiner.load := LOADED;
    else
      rejoiner.load := WAITING;
    endif;
    undefine rejoiner.next;
    undefine rejoiner.data_good;
    undefine rejoiner.got_last;
  endswitch;
end;

-- properties

function commit_on_the_way(): boolean;
begin
  if engine.phase = CLOSE & engine.commit then
    return true;
  endif;
  for i: 0 .. DEPTH - 1 do
    if i < to_rejoiner_fill & to_rejoiner[i].kind = COMMIT then
      return true;
    endif;
  endfor;
  return false;
end;

invariant "granted credits and buffered chunks fit the buffer"
  engine.phase = RUN -> engine.credits_owed + engine.credits_out + engine.buffer_fill <= BUFFER;

invariant "result taken within the timeout"
  (engine.phase = RUN | engine.phase = HOLD) -> engine.ticks <= TIMEOUT + 1;

invariant "probation only with the snapshot loaded or committing"
  health = PROBATION -> rejoiner.load = LOADED | commit_on_the_way();

liveness "a resync can always complete"
  health = PROBATION;

liveness "the engine can always return to idle"
  engine.phase = IDLE & to_rejoiner_fill = 0;

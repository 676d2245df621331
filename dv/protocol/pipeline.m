const
  CHANNELS: 2;
  WORDS: 2;
  PERIOD: 8;
  OPEN: 1;
  CLOSE_EARLY: 3;
  CLOSE_LATE: 6;

  -- software addresses channel 0 only, channel 1 sends a whole frame in each window or none
  COMMANDED: 0;
  ORDERLY: 1;

type
  channel_t: 0 .. CHANNELS - 1;
  word_t: 0 .. WORDS - 1;
  offset_t: 0 .. PERIOD - 1;
  age_t: 0 .. 1;

  state_t: enum { ACTIVE, ISOLATED, RESYNC, PROBATION };
  phase_t: enum { EVAL_IDLE, COMPARE, SNAPSHOT, WRITE, AGREED, VOTE };
  engine_phase_t: enum { ENGINE_IDLE, ENGINE_RUN, ENGINE_DONE };
  command_t: enum { NO_COMMAND, ISOLATE, RESYNC_REQUEST, RESTART, ACKNOWLEDGE, CONFIG_COMMIT };
  outcome_t: enum { NO_OUTCOME, OUTCOME_COMMIT, OUTCOME_ABORT };

  requests_t: record
    isolate: boolean;
    resync: boolean;
    restart: boolean;
    result: boolean;
  end;

  owed_t: record
    isolate: 0 .. 2;
    resync: 0 .. 2;
    restart: 0 .. 2;
    result: 0 .. 2;
  end;

var
  offset: offset_t;
  started: boolean;

  -- window close of the current cycle, latched at its tick from the active configuration
  close: offset_t;
  config_late: boolean;
  config_pending: boolean;

  receiver: array [channel_t] of record
    beat: word_t;
    writing: boolean;
    ended: boolean;
    passed: boolean;
    fault: boolean;
    seen: boolean;
  end;

  -- ghost: the bank holds the whole frame of its cycle, untouched since, by cycle age
  intact: array [age_t] of array [channel_t] of boolean;

  evaluation: record
    phase: phase_t;
    step: word_t;
    lag: age_t;
    compared: array [channel_t] of boolean;
    fault: array [channel_t] of boolean;
    next: array [channel_t] of state_t;
    took: requests_t;
    trip: boolean;
  end;

  health: array [channel_t] of state_t;
  tripped: boolean;
  pending: requests_t;

  -- ghost: requests not yet applied, an arrival while one is pending merges into it
  owed: owed_t;

  engine: record
    phase: engine_phase_t;
    channel: channel_t;
    commit: boolean;
    due: boolean;
  end;

function expected(state: state_t): boolean;
begin
  return state = ACTIVE | state = PROBATION;
end;

function any_voter(): boolean;
begin
  return exists ch: channel_t do health[ch] = ACTIVE end;
end;

procedure clear_requests(var requests: requests_t);
begin
  requests.isolate := false;
  requests.resync := false;
  requests.restart := false;
  requests.result := false;
end;

-- sweep reads

procedure read_banks(var reading: array [channel_t] of boolean);
begin
  for ch: channel_t do
    if evaluation.compared[ch] then
      assert intact[evaluation.lag][ch] "evaluation reads a frame that is not its cycle's";
      reading[ch] := true;
    endif;
  endfor;
end;

-- health decision, snapshot clock

procedure snapshot();
var voters: boolean;
var restart: boolean;
var all_clean: boolean;
begin
  evaluation.took := pending;
  evaluation.took.result := engine.phase = ENGINE_DONE;
  clear_requests(pending);

  voters := any_voter();
  restart := evaluation.took.restart & tripped & !voters;
  all_clean := forall ch: channel_t do evaluation.compared[ch] end;

  for ch: channel_t do
    evaluation.next[ch] := health[ch];
    if restart then
      evaluation.next[ch] := PROBATION;
    elsif ch = COMMANDED & evaluation.took.isolate then
      evaluation.next[ch] := ISOLATED;
    else
      switch health[ch]
      case ACTIVE:
        if evaluation.fault[ch] then
          evaluation.next[ch] := ISOLATED;
        endif;
      case ISOLATED:
        if ch = COMMANDED & evaluation.took.resync then
          evaluation.next[ch] := RESYNC;
        endif;
      case RESYNC:
        if evaluation.took.result & engine.channel = ch then
          evaluation.next[ch] := engine.commit ? PROBATION : ISOLATED;
        endif;
      case PROBATION:
        -- start-up probation holds on a fault, later probation isolates
        if !voters then
          if all_clean then
            evaluation.next[ch] := ACTIVE;
          endif;
        elsif evaluation.fault[ch] then
          evaluation.next[ch] := ISOLATED;
        endif;
      endswitch;
    endif;
  endfor;

  evaluation.trip := forall ch: channel_t do evaluation.next[ch] != ACTIVE end;
  undefine evaluation.fault;
end;

-- health decision, write clock

procedure write_back(var trip: boolean);
begin
  if evaluation.took.isolate then
    assert owed.isolate > 0 "isolate applied twice";
    owed.isolate := owed.isolate - 1;
  endif;
  if evaluation.took.resync then
    assert owed.resync > 0 "resync request applied twice";
    owed.resync := owed.resync - 1;
  endif;
  if evaluation.took.restart then
    assert owed.restart > 0 "restart applied twice";
    owed.restart := owed.restart - 1;
  endif;
  if evaluation.took.result then
    assert owed.result > 0 "resync result applied twice";
    assert health[engine.channel] = RESYNC "resync result for a channel not in RESYNC";
    owed.result := owed.result - 1;
  endif;

  health := evaluation.next;
  trip := evaluation.trip;

  -- a resync whose channel left RESYNC ends here, a result produced after the snapshot is dropped
  if engine.phase != ENGINE_IDLE then
    if evaluation.took.result | health[engine.channel] != RESYNC then
      if engine.phase = ENGINE_DONE & !evaluation.took.result then
        owed.result := owed.result - 1;
      endif;
      undefine engine.channel;
      undefine engine.commit;
      engine.phase := ENGINE_IDLE;
    endif;
  endif;
  undefine evaluation.next;
  undefine evaluation.took;
  undefine evaluation.trip;
end;

-- receivers

procedure record_fault(ch: channel_t);
begin
  receiver[ch].fault := true;
  receiver[ch].seen := true;
end;

procedure receive(ch: channel_t; in_window: boolean; reading: boolean; verdict_taken: boolean);
var position: word_t;
begin
  position := receiver[ch].beat;
  if position = 0 then
    receiver[ch].writing := false;
    if !in_window then
      record_fault(ch);
    elsif receiver[ch].ended then
      -- babble, never written
      record_fault(ch);
    else
      receiver[ch].writing := true;
    endif;
  elsif receiver[ch].writing & !in_window then
    receiver[ch].writing := false;
    record_fault(ch);
  endif;

  if receiver[ch].writing then
    assert !(evaluation.phase != EVAL_IDLE & evaluation.lag = 0 & evaluation.compared[ch])
      "bank written while its evaluation reads it";
    assert !reading "bank read and written in one clock";
    if !verdict_taken then
      intact[0][ch] := position = WORDS - 1;
    endif;
    if position = WORDS - 1 then
      receiver[ch].ended := true;
      receiver[ch].passed := true;
      receiver[ch].writing := false;
    endif;
  endif;

  if position = WORDS - 1 then
    receiver[ch].beat := 0;
  else
    receiver[ch].beat := position + 1;
  endif;
end;

startstate "reset"
begin
  offset := 0;
  started := false;
  close := CLOSE_EARLY;
  config_late := false;
  for ch: channel_t do
    receiver[ch].beat := 0;
    receiver[ch].writing := false;
    receiver[ch].ended := false;
    receiver[ch].passed := false;
    receiver[ch].fault := false;
    receiver[ch].seen := false;
    intact[0][ch] := false;
    health[ch] := PROBATION;
  endfor;
  undefine intact[1];
  undefine evaluation;
  evaluation.phase := EVAL_IDLE;
  tripped := true;
  clear_requests(pending);
  owed.isolate := 0;
  owed.resync := 0;
  owed.restart := 0;
  owed.result := 0;
  undefine engine;
  engine.phase := ENGINE_IDLE;
  engine.due := false;
  config_pending := false;
end;

ruleset beat0: boolean; beat1: boolean; command: command_t; outcome: outcome_t do
  rule "clock"
    (outcome != NO_OUTCOME -> engine.phase = ENGINE_RUN)
    & (command = RESTART | command = ACKNOWLEDGE -> tripped)
    & (command = CONFIG_COMMIT -> !config_pending)
    & (beat0 -> offset <= close + 1)
    & (beat1 -> offset >= OPEN & offset <= close
               & (receiver[ORDERLY].beat > 0 | !receiver[ORDERLY].ended & offset < close))
  ==>
  var in_window: boolean;
  var was_idle: boolean;
  var was_deciding: boolean;
  var was_tripped: boolean;
  var had_voter: boolean;
  var trip: boolean;
  var old_health: array [channel_t] of state_t;
  var reading: array [channel_t] of boolean;
  var read_current: boolean;
  begin
    in_window := offset >= OPEN & offset <= close;
    was_idle := evaluation.phase = EVAL_IDLE;
    was_deciding := evaluation.phase = SNAPSHOT | evaluation.phase = WRITE;
    was_tripped := tripped;
    had_voter := any_voter();
    old_health := health;
    trip := false;
    for ch: channel_t do
      reading[ch] := false;
    endfor;
    read_current := !was_idle & evaluation.lag = 0;

    -- evaluation step
    switch evaluation.phase
    case COMPARE:
      read_banks(reading);
      if evaluation.step = WORDS - 1 then
        evaluation.phase := SNAPSHOT;
        undefine evaluation.step;
      else
        evaluation.step := evaluation.step + 1;
      endif;
    case SNAPSHOT:
      snapshot();
      evaluation.phase := WRITE;
    case WRITE:
      write_back(trip);
      evaluation.phase := AGREED;
    case AGREED:
      read_banks(reading);
      evaluation.phase := VOTE;
    case VOTE:
      read_banks(reading);
      for ch: channel_t do
        undefine intact[evaluation.lag][ch];
      endfor;
      undefine evaluation;
      evaluation.phase := EVAL_IDLE;

      -- the clock after the last vote word is the configuration boundary
      if config_pending then
        assert evaluation.phase = EVAL_IDLE "configuration swapped during an evaluation";
        config_late := !config_late;
        config_pending := false;
      endif;
    else
    endswitch;

    -- evaluation start, after the previous evaluation has ended
    if was_idle & !started
       & (offset > close
          | (exists ch: channel_t do expected(health[ch]) end)
            & forall ch: channel_t do !expected(health[ch]) | receiver[ch].ended end) then
      evaluation.phase := COMPARE;
      evaluation.step := 0;
      evaluation.lag := 0;
      for ch: channel_t do
        assert !(expected(health[ch]) & receiver[ch].writing & offset <= close)
          "evaluation started while an expected frame was arriving in its window";

        -- verdict, a fault found from this clock on goes into the next one
        evaluation.compared[ch] := expected(health[ch]) & receiver[ch].passed & !receiver[ch].fault;
        evaluation.fault[ch] := expected(health[ch]) & !evaluation.compared[ch];
        receiver[ch].fault := false;
        receiver[ch].seen := false;
        if !evaluation.compared[ch] then
          undefine intact[0][ch];
        endif;
      endfor;
      started := true;
    endif;

    -- receivers
    if beat0 then
      receive(0, in_window, reading[0] & read_current, started);
    endif;
    if beat1 then
      receive(1, in_window, reading[1] & read_current, started);
    endif;

    -- resync engine, no start from a snapshot to its write
    if engine.phase = ENGINE_RUN & outcome != NO_OUTCOME then
      engine.phase := ENGINE_DONE;
      engine.commit := outcome = OUTCOME_COMMIT;
      owed.result := owed.result + 1;
    endif;
    if engine.due & !was_deciding then
      engine.due := false;
      for ch: channel_t do
        if engine.phase = ENGINE_IDLE & old_health[ch] = RESYNC then
          engine.phase := ENGINE_RUN;
          engine.channel := ch;
        endif;
      endfor;
    endif;

    -- software
    switch command
    case ISOLATE:
      if !pending.isolate then
        owed.isolate := owed.isolate + 1;
      endif;
      pending.isolate := true;
    case RESYNC_REQUEST:
      if !pending.resync then
        owed.resync := owed.resync + 1;
      endif;
      pending.resync := true;
    case RESTART:
      if !pending.restart then
        owed.restart := owed.restart + 1;
      endif;
      pending.restart := true;
    case CONFIG_COMMIT:
      config_pending := true;
    else
    endswitch;

    -- tick
    if offset = PERIOD - 1 then
      assert started "evaluation of cycle k not started by tick k+1";
      if evaluation.phase != EVAL_IDLE then
        assert evaluation.lag = 0 "evaluation of cycle k still running at tick k+2";
        evaluation.lag := 1;
      endif;
      offset := 0;
      started := false;
      close := config_late ? CLOSE_LATE : CLOSE_EARLY;
      if evaluation.phase = EVAL_IDLE then
        undefine intact[1];
      else
        intact[1] := intact[0];
      endif;
      for ch: channel_t do
        receiver[ch].ended := false;
        receiver[ch].passed := false;
        intact[0][ch] := false;
      endfor;
      engine.due := true;
    else
      offset := offset + 1;
    endif;

    -- trip latch, a cause in the same clock wins over the acknowledge
    if trip then
      tripped := true;
    elsif command = ACKNOWLEDGE & was_tripped & had_voter then
      tripped := false;
    endif;
  end;
end;

-- properties

function taking(): boolean;
begin
  return evaluation.phase = WRITE;
end;

function instances(pending: boolean; took: boolean): 0 .. 2;
begin
  return (pending ? 1 : 0) + (took ? 1 : 0);
end;

invariant "every request applied once"
  owed.isolate = instances(pending.isolate, taking() & evaluation.took.isolate)
  & owed.resync = instances(pending.resync, taking() & evaluation.took.resync)
  & owed.restart = instances(pending.restart, taking() & evaluation.took.restart)
  & owed.result = instances(false, engine.phase = ENGINE_DONE | taking() & evaluation.took.result);

invariant "every receiver fault reaches a verdict"
  forall ch: channel_t do receiver[ch].seen -> receiver[ch].fault end;

invariant "resync runs only for a channel in RESYNC"
  engine.phase != ENGINE_IDLE -> health[engine.channel] = RESYNC;

invariant "trip released only with a voting channel"
  !tripped -> any_voter();

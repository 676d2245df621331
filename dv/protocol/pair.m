const
  MAX_EPOCH: 2;
  WDOG: 3;
  DEPTH: 2;
  SKEW: 1;
  LAPSE: 2;
  BOUND: 6;
  FAULTS: 1;
  TRIPS: 1;

  SIDE_A: 0;
  SIDE_B: 1;
  NOBODY: 2;

type
  side_t: 0 .. 1;
  who_t: 0 .. 2;
  epoch_t: 0 .. MAX_EPOCH;
  silence_t: 0 .. WDOG;
  vacant_t: 0 .. BOUND + 1;

  role_t: enum { PRIMARY, STANDBY };

  -- ASKED to ACKED on the releasing side, ACKING and REFUSED on the taking side
  phase_t: enum { IDLE, ASKED, ANNOUNCED, ACKED, RELEASED, ACKING, REFUSED };

  kind_t: enum { DECISION, TRIP, STATUS, RELEASE };
  answer_t: enum { NO_ANSWER, ACK, REFUSE };
  rx_t: enum { RX_OK, RX_FAILED, RX_STARTUP, RX_LEARNED };

  -- bad marks a telegram that fails the sequence check unless the receiver relearns
  telegram_t: record
    kind: kind_t;
    epoch: epoch_t;
    tripped: boolean;
    announce: boolean;
    answer: answer_t;
    bad: boolean;
    old: boolean;
  end;

  hub_t: record
    up: boolean;
    role: role_t;
    epoch: epoch_t;
    ready: boolean;
    tripped: boolean;
    cause: boolean;
    phase: phase_t;
    silence: silence_t;
    rx: rx_t;
    lead: 0 .. SKEW;
    waited: 0 .. LAPSE;
    seen_off: boolean;
    first: boolean;
  end;

  -- link into a hub, numbered by the receiving side
  link_t: record
    queue: array [0 .. DEPTH - 1] of telegram_t;
    fill: 0 .. DEPTH;
    gap: boolean;
  end;

var
  hub: array [side_t] of hub_t;
  link: array [side_t] of link_t;

  -- history
  claimer: array [1 .. MAX_EPOCH] of who_t;
  clean: array [side_t] of boolean;
  followed: who_t;
  outputs_off: boolean;
  demand: boolean;
  release_tripped: boolean;
  vacant: array [side_t] of vacant_t;
  at_limit: boolean;
  faults: 0 .. FAULTS;
  trips: 0 .. TRIPS;

function peer(side: side_t): side_t;
begin
  return 1 - side;
end;

-- side A takes odd epochs and side B even ones
function next_epoch(side: side_t; epoch: epoch_t): 0 .. MAX_EPOCH + 2;
begin
  if (epoch + 1) % 2 = (side = SIDE_A ? 1 : 0) then
    return epoch + 1;
  else
    return epoch + 2;
  endif;
end;

function leader(): who_t;
var best: who_t;
begin
  best := NOBODY;
  for side: side_t do
    if hub[side].up & hub[side].role = PRIMARY then
      if best = NOBODY then
        best := side;
      elsif hub[side].epoch > hub[best].epoch then
        best := side;
      endif;
    endif;
  endfor;
  return best;
end;

-- links

procedure send(source: side_t; kind: kind_t; announce: boolean; answer: answer_t);
var dest: side_t;
begin
  dest := peer(source);
  -- a full transport loses the telegram
  if link[dest].fill = DEPTH then
    link[dest].gap := true;
    return;
  endif;

  alias t: link[dest].queue[link[dest].fill] do
    t.kind := kind;
    t.epoch := hub[source].epoch;
    t.bad := link[dest].gap;
    t.old := false;
    if kind = DECISION | kind = RELEASE then
      t.tripped := hub[source].tripped;
    endif;
    if kind = DECISION then
      t.announce := announce;
    endif;
    if kind = STATUS then
      t.answer := answer;
    endif;
  end;
  link[dest].fill := link[dest].fill + 1;
  link[dest].gap := false;
end;

function stale(side: side_t): boolean;
begin
  return link[side].fill > 0 & link[side].queue[0].old;
end;

procedure pop(side: side_t);
begin
  for i: 0 .. DEPTH - 2 do
    link[side].queue[i] := link[side].queue[i + 1];
  endfor;
  undefine link[side].queue[DEPTH - 1];
  link[side].fill := link[side].fill - 1;
end;

-- history checks

procedure set_epoch(side: side_t; epoch: epoch_t);
begin
  assert epoch >= hub[side].epoch "epoch of a hub fell";
  hub[side].epoch := epoch;
end;

procedure claim(side: side_t; epoch: epoch_t);
begin
  set_epoch(side, epoch);
  hub[side].role := PRIMARY;
  hub[side].phase := IDLE;
  undefine hub[side].waited;
  hub[side].ready := false;
  clean[side] := false;
  hub[side].cause := false;
  undefine hub[side].silence;
  -- the first output frame waits for a readback taken after the claim
  hub[side].first := true;
  hub[side].seen_off := outputs_off;
  if claimer[epoch] = NOBODY then
    claimer[epoch] := side;
  else
    assert claimer[epoch] = side "two hubs claimed PRIMARY for one epoch";
  endif;
end;

-- a trip of the followed hub de-energizes the outputs at once
procedure plant();
var now: who_t;
begin
  now := leader();
  if now != NOBODY then
    if hub[now].tripped then
      outputs_off := true;
    endif;
  endif;
  followed := now;
end;

procedure lose_readiness(side: side_t);
begin
  hub[side].ready := false;
  clean[side] := false;
end;

-- roles

procedure step_down(side: side_t; epoch: epoch_t);
begin
  set_epoch(side, epoch);
  hub[side].role := STANDBY;
  hub[side].phase := IDLE;
  undefine hub[side].waited;
  hub[side].silence := 0;
  hub[side].cause := false;
  lose_readiness(side);
end;

procedure take_over(side: side_t);
var epoch: 0 .. MAX_EPOCH + 2;
begin
  epoch := next_epoch(side, hub[side].epoch);
  if epoch > MAX_EPOCH then
    at_limit := true;
    return;
  endif;

  assert !clean[side] | hub[side].ready "takeover by a standby that was ready at the last decision trips";
  if !hub[side].ready then
    hub[side].tripped := true;
  endif;
  claim(side, epoch);
  send(side, DECISION, false, NO_ANSWER);
end;

procedure resume(side: side_t);
begin
  claim(side, hub[side].epoch);
  send(side, DECISION, false, NO_ANSWER);
end;

-- receive

procedure track(side: side_t; t: telegram_t);
begin
  alias h: hub[side] do
    if t.epoch > h.epoch then
      set_epoch(side, t.epoch);
    endif;
    h.silence := 0;
    h.cause := t.tripped;
    if t.tripped then
      h.tripped := true;
    endif;

    -- readiness is judged here and holds until the next decision
    h.ready := h.rx = RX_OK & h.tripped = t.tripped;
    clean[side] := h.ready;

    if t.announce then
      if h.ready & !h.tripped & h.phase = IDLE then
        h.phase := ACKING;
        h.waited := 0;
      endif;
    elsif h.phase = ACKING | h.phase = REFUSED then
      h.phase := IDLE;
      undefine h.waited;
    endif;
  end;
end;

procedure take_decision(side: side_t; t: telegram_t);
begin
  alias h: hub[side] do
    if h.role = PRIMARY then
      if t.epoch > h.epoch then
        step_down(side, t.epoch);
        track(side, t);
      elsif t.epoch = h.epoch then
        error "decision from a second PRIMARY of this epoch";
      endif;
    elsif h.phase = RELEASED then
      if t.epoch > h.epoch then
        h.phase := IDLE;
        track(side, t);
      endif;
    elsif t.epoch >= h.epoch then
      track(side, t);
    endif;
  end;
end;

procedure take_status(side: side_t; t: telegram_t);
begin
  alias h: hub[side] do
    if h.role = PRIMARY then
      if t.answer = ACK & h.phase = ANNOUNCED then
        h.phase := ACKED;
      endif;
    elsif h.phase = RELEASED then
      if t.answer = REFUSE then
        resume(side);
      endif;
    else
      -- the standby whose side claimed the epoch the peer holds waits for the peer
      if t.epoch >= h.epoch & (t.epoch % 2 = 0) = (side = SIDE_B) then
        h.silence := 0;
      endif;
      if t.epoch > h.epoch then
        set_epoch(side, t.epoch);
      endif;
    endif;
  end;
end;

procedure take_release(side: side_t; t: telegram_t);
begin
  alias h: hub[side] do
    if h.role = STANDBY & t.epoch = h.epoch then
      h.silence := 0;
      if h.phase = ACKING then
        if h.ready then
          assert clean[side] "handover to a standby that is not ready";
          undefine h.waited;
          claim(side, next_epoch(side, t.epoch));
          if t.tripped then
            h.tripped := true;
          endif;
          assert !release_tripped | h.tripped "release of a tripped primary taken untripped";
        else
          h.phase := REFUSED;
          undefine h.waited;
        endif;
      endif;
    endif;
  end;
end;

procedure receive(side: side_t; t: telegram_t);
begin
  alias h: hub[side] do
    switch h.rx
    case RX_FAILED:
      return;
    case RX_STARTUP:
      -- a telegram taken on relearn may be stale and only sets the sequence number
      h.rx := RX_LEARNED;
      return;
    case RX_OK, RX_LEARNED:
      if t.bad then
        h.rx := RX_FAILED;
        lose_readiness(side);
        return;
      endif;
      h.rx := RX_OK;
    endswitch;

    switch t.kind
    case DECISION:
      take_decision(side, t);
    case TRIP:
      if h.role = STANDBY & h.phase != RELEASED & t.epoch = h.epoch then
        h.cause := true;
        h.tripped := true;
      endif;
    case STATUS:
      take_status(side, t);
    case RELEASE:
      take_release(side, t);
    endswitch;
  end;
end;

-- reset

procedure stop(side: side_t);
begin
  undefine hub[side];
  hub[side].up := false;
  clean[side] := false;
end;

procedure start(side: side_t);
begin
  undefine hub[side];
  hub[side].up := true;
  hub[side].role := STANDBY;
  hub[side].epoch := 0;
  hub[side].ready := false;
  hub[side].tripped := true;
  hub[side].cause := false;
  hub[side].phase := IDLE;
  hub[side].silence := 0;
  hub[side].rx := RX_STARTUP;
  hub[side].lead := 0;
  hub[side].seen_off := outputs_off;
  hub[side].first := false;
  if hub[peer(side)].up then
    hub[peer(side)].lead := 0;
  endif;
  clean[side] := false;
end;

startstate "both hubs start"
begin
  outputs_off := true;
  for side: side_t do
    undefine hub[side];
    hub[side].up := false;
  endfor;
  for side: side_t do
    start(side);
    undefine link[side];
    link[side].fill := 0;
    link[side].gap := false;
  endfor;
  for epoch: 1 .. MAX_EPOCH do
    claimer[epoch] := NOBODY;
  endfor;
  followed := NOBODY;
  outputs_off := true;
  demand := false;
  release_tripped := false;
  for side: side_t do
    vacant[side] := 0;
  endfor;
  at_limit := false;
  faults := 0;
  trips := 0;
end;

-- ticks

ruleset side: side_t do
  rule "tick"
    hub[side].up
    & (hub[side].lead < SKEW | !hub[peer(side)].up)
    & (faults < FAULTS | !stale(side))
  ==>
  var emits: boolean;
  begin
    emits := followed = side;
    alias h: hub[side] do
      if hub[peer(side)].up then
        if hub[peer(side)].lead > 0 then
          hub[peer(side)].lead := hub[peer(side)].lead - 1;
        else
          h.lead := h.lead + 1;
        endif;
      endif;

      -- automatic restart of the pair link, once per cycle
      if h.rx = RX_FAILED then
        h.rx := RX_STARTUP;
      endif;

      -- a telegram may wait across one tick, and one that waits longer expires the round
      -- trip watchdog, which fails the link but leaves readiness as it was
      if stale(side) then
        faults := faults + 1;
        while link[side].fill > 0 & link[side].queue[0].old do
          pop(side);
        endwhile;
        link[side].gap := link[side].fill = 0;
        h.rx := RX_FAILED;
      endif;
      for i: 0 .. DEPTH - 1 do
        if i < link[side].fill then
          link[side].queue[i].old := true;
        endif;
      endfor;

      -- readback of the previous cycle against the own vote
      if (h.role = STANDBY | h.first) & h.seen_off & !h.tripped then
        h.tripped := true;
        if h.role = STANDBY then
          lose_readiness(side);
        endif;
      endif;
      h.first := false;

      -- output frame of the cycle that ends here
      if emits & !h.tripped & outputs_off then
        assert !demand "outputs re-energized after a trip demand without an acknowledge";
        outputs_off := false;
      endif;
      h.seen_off := outputs_off;

      if h.role = PRIMARY then
        switch h.phase
        case ASKED:
          h.phase := ANNOUNCED;
          send(side, DECISION, true, NO_ANSWER);
        case ANNOUNCED:
          h.phase := IDLE;
          send(side, DECISION, false, NO_ANSWER);
        case ACKED:
          h.role := STANDBY;
          h.phase := RELEASED;
          h.silence := 0;
          release_tripped := h.tripped;
          send(side, RELEASE, false, NO_ANSWER);
        else
          send(side, DECISION, false, NO_ANSWER);
        endswitch;
      else
        if h.silence < WDOG then
          h.silence := h.silence + 1;
        endif;
        -- a release is taken only in the cycle it names
        if h.phase = ACKING then
          h.waited := h.waited + 1;
          if h.waited = LAPSE then
            h.phase := IDLE;
            undefine h.waited;
          endif;
        endif;
        if h.silence = WDOG then
          if h.phase = RELEASED then
            resume(side);
          else
            take_over(side);
          endif;
        endif;
        if h.role = STANDBY then
          switch h.phase
          case RELEASED:
            send(side, RELEASE, false, NO_ANSWER);
          case ACKING:
            send(side, STATUS, false, ACK);
          case REFUSED:
            send(side, STATUS, false, REFUSE);
          else
            send(side, STATUS, false, NO_ANSWER);
          endswitch;
        endif;
      endif;
    end;

    if leader() = NOBODY then
      if vacant[side] <= BOUND then
        vacant[side] := vacant[side] + 1;
      endif;
    else
      for other: side_t do
        vacant[other] := 0;
      endfor;
    endif;
    plant();
  end;

  rule "telegram arrives"
    link[side].fill > 0
  ==>
  var t: telegram_t;
  begin
    t := link[side].queue[0];
    pop(side);
    if hub[side].up then
      receive(side, t);
    endif;
    plant();
  end;

  -- software

  rule "software trip"
    hub[side].up & !hub[side].tripped & trips < TRIPS
  ==>
  begin
    trips := trips + 1;
    alias h: hub[side] do
      h.tripped := true;
      if h.role = PRIMARY then
        send(side, TRIP, false, NO_ANSWER);
        if h.phase = ASKED | h.phase = ANNOUNCED | h.phase = ACKED then
          h.phase := IDLE;
        endif;
      else
        lose_readiness(side);
      endif;
    end;
    plant();
    if followed = side then
      demand := true;
    endif;
  end;

  rule "acknowledge"
    hub[side].up & hub[side].tripped & !hub[side].cause
  ==>
  begin
    hub[side].tripped := false;
    if followed = side then
      demand := false;
    endif;
    if hub[side].role = STANDBY then
      lose_readiness(side);
    endif;
    plant();
  end;

  rule "handover command"
    hub[side].up & hub[side].role = PRIMARY & hub[side].phase = IDLE
    & !hub[side].tripped & hub[side].epoch < MAX_EPOCH
  ==>
  begin
    hub[side].phase := ASKED;
  end;

  rule "cycle does not match"
    hub[side].up & hub[side].role = STANDBY & hub[side].ready
  ==>
  begin
    lose_readiness(side);
  end;

  -- loss and return

  rule "hub lost"
    hub[side].up & faults < FAULTS
  ==>
  begin
    faults := faults + 1;
    -- in a split the modules fall back to a primary that never saw the trip
    if followed = side & hub[peer(side)].up & hub[peer(side)].role = PRIMARY then
      demand := false;
    endif;
    stop(side);
    if hub[peer(side)].up then
      hub[peer(side)].lead := 0;
    endif;
    for other: side_t do
      vacant[other] := 0;
    endfor;
    plant();
  end;

  rule "hub returns"
    !hub[side].up
  ==>
  begin
    start(side);
    for other: side_t do
      vacant[other] := 0;
    endfor;
    plant();
  end;

  -- faults of the link into this side

  rule "telegram lost"
    link[side].fill > 0 & faults < FAULTS
  ==>
  begin
    faults := faults + 1;
    pop(side);
    if link[side].fill > 0 then
      link[side].queue[0].bad := true;
    else
      link[side].gap := true;
    endif;
  end;

  rule "telegram repeated"
    link[side].fill > 0 & link[side].fill < DEPTH & faults < FAULTS
  ==>
  begin
    faults := faults + 1;
    link[side].queue[link[side].fill] := link[side].queue[link[side].fill - 1];
    link[side].queue[link[side].fill].bad := true;
    link[side].fill := link[side].fill + 1;
  end;

  rule "telegrams swapped"
    link[side].fill = 2 & faults < FAULTS
  ==>
  var t: telegram_t;
  begin
    faults := faults + 1;
    t := link[side].queue[0];
    link[side].queue[0] := link[side].queue[1];
    link[side].queue[1] := t;
    link[side].queue[0].bad := true;
    link[side].queue[1].bad := true;
  end;
end;

-- properties

invariant "at most one PRIMARY of each epoch"
  !(hub[SIDE_A].up & hub[SIDE_B].up & hub[SIDE_A].role = PRIMARY
    & hub[SIDE_B].role = PRIMARY & hub[SIDE_A].epoch = hub[SIDE_B].epoch);

invariant "a PRIMARY within the bound while a hub runs"
  forall side: side_t do vacant[side] <= BOUND endforall | at_limit;

-- sizes
const
  SLOTS: 3;
  L1A_DEPTH: 4;
  BUSY_LEVEL: 3;
  RUN_DEPTH: 2;
  RUN_LENGTH: 3;
  LOST_LENGTH: 2;
  PENDING: 6;

  -- event numbers wrap here, at 2**24 in the design, and an exact number never reaches it
  EVN_WRAP: RUN_LENGTH + LOST_LENGTH + 1;

type
  evn_t: 0..RUN_LENGTH-1;
  run_evn_t: 0..EVN_WRAP-1;
  fifo_index_t: 0..L1A_DEPTH-1;
  fifo_count_t: 0..L1A_DEPTH;
  run_index_t: 0..RUN_DEPTH-1;
  run_count_t: 0..RUN_DEPTH;
  pending_index_t: 0..PENDING-1;
  pending_count_t: 0..PENDING;

  event_kind_t: enum { EVENT_NORMAL, EVENT_EMPTY };
  decision_t: enum { DECIDE_NONE, DECIDE_PASS, DECIDE_REJECT };
  fragment_t: enum { FRAGMENT_NORMAL, FRAGMENT_EMPTY, FRAGMENT_REJECT,
                     FRAGMENT_LOST, FRAGMENT_FLUSHED };
  beat_t: enum { BEAT_NONE, BEAT_HEADER, BEAT_BODY, BEAT_TRAILER, BEAT_TRUNCATED };
  command_t: enum { COMMAND_NONE, COMMAND_L1A, COMMAND_ECR, COMMAND_ECR_L1A,
                    COMMAND_RESYNC, COMMAND_RESYNC_L1A };
  -- what the slot side delivers in one cycle, for the oldest event that waits for it
  slot_input_t: enum { SLOT_NONE, SLOT_PASS, SLOT_REJECT, SLOT_BLOCKS };

  -- L1A FIFO entry with its place in the decision queue and block completion
  entry_t: record
    kind: event_kind_t;
    evn: evn_t;
    decision: decision_t;
    blocks: boolean;
  end;

  run_t: record
    first: run_evn_t;
    count: pending_count_t;
    flushed: boolean;
    renumbered: boolean;
  end;

  beat_view_t: record
    beat: beat_t;
    kind: fragment_t;
    evn: run_evn_t;
    renumbered: boolean;
  end;

  chip_t: record
    next_evn: run_evn_t;
    lost_since_resync: boolean;
    fifo: array [fifo_index_t] of entry_t;
    fifo_count: fifo_count_t;
    -- lost L1As, which all come after the newest entry
    lost: pending_count_t;
    runs: array [run_index_t] of run_t;
    run_count: run_count_t;
    run_open: boolean;

    -- fragment register of the output handler
    beat: beat_t;
    kind: fragment_t;
    evn: run_evn_t;
    renumbered: boolean;
    truncate: boolean;

    -- event numbers of L1As whose fragment header has not been accepted
    ghost: array [pending_index_t] of run_evn_t;
    ghost_count: pending_count_t;
  end;

var
  chip: chip_t;

-- helpers

function slots_in_use(var c: chip_t): fifo_count_t;
var total: fifo_count_t;
begin
  total := 0;
  for i: fifo_index_t do
    if i < c.fifo_count then
      if c.fifo[i].kind = EVENT_NORMAL then
        if c.fifo[i].decision = DECIDE_NONE
           | (c.fifo[i].decision = DECIDE_PASS & !c.fifo[i].blocks) then
          total := total + 1;
        endif;
      endif;
    endif;
  endfor;
  return total;
end;

function throttle_full(var c: chip_t): boolean;
begin
  return c.lost_since_resync | c.run_count = RUN_DEPTH;
end;

function throttle_busy(var c: chip_t): boolean;
begin
  return throttle_full(c) | c.fifo_count >= BUSY_LEVEL;
end;

function first_undecided(var c: chip_t): fifo_count_t;
begin
  for i: fifo_index_t do
    if i < c.fifo_count then
      if c.fifo[i].kind = EVENT_NORMAL & c.fifo[i].decision = DECIDE_NONE then
        return i;
      endif;
    endif;
  endfor;
  return c.fifo_count;
end;

function first_building(var c: chip_t): fifo_count_t;
begin
  for i: fifo_index_t do
    if i < c.fifo_count then
      if c.fifo[i].kind = EVENT_NORMAL & c.fifo[i].decision = DECIDE_PASS
         & !c.fifo[i].blocks then
        return i;
      endif;
    endif;
  endfor;
  return c.fifo_count;
end;

function can_select(var c: chip_t): boolean;
begin
  if c.run_count = 0 then
    return false;
  endif;
  if c.runs[0].flushed then
    return true;
  endif;
  if c.fifo_count = 0 then
    if c.lost = 0 then
      error "unflushed run with no L1A FIFO entry and no lost L1A";
    endif;
    return true;
  endif;
  if c.fifo[0].kind = EVENT_EMPTY then
    return true;
  endif;
  switch c.fifo[0].decision
  case DECIDE_NONE:
    return false;
  case DECIDE_REJECT:
    return true;
  else
    return c.fifo[0].blocks;
  endswitch;
end;

function beat_view(var c: chip_t): beat_view_t;
var view: beat_view_t;
begin
  view.beat := c.beat;
  if c.beat = BEAT_NONE then
    undefine view.kind;
    undefine view.evn;
    undefine view.renumbered;
  else
    view.kind := c.kind;
    view.evn := c.evn;
    view.renumbered := c.renumbered;
  endif;
  return view;
end;

function pending_in_runs(var c: chip_t): 0..RUN_DEPTH*PENDING;
var total: 0..RUN_DEPTH*PENDING;
begin
  total := 0;
  for i: run_index_t do
    if i < c.run_count then
      total := total + c.runs[i].count;
    endif;
  endfor;
  return total;
end;

function pending_unflushed(var c: chip_t): 0..RUN_DEPTH*PENDING;
var total: 0..RUN_DEPTH*PENDING;
begin
  total := 0;
  for i: run_index_t do
    if i < c.run_count then
      if !c.runs[i].flushed then
        total := total + c.runs[i].count;
      endif;
    endif;
  endfor;
  return total;
end;

function is_l1a(command: command_t): boolean;
begin
  return command = COMMAND_L1A | command = COMMAND_ECR_L1A
         | command = COMMAND_RESYNC_L1A;
end;

function own_number(kind: fragment_t; renumbered: boolean): boolean;
begin
  return !renumbered | kind = FRAGMENT_NORMAL | kind = FRAGMENT_EMPTY
         | kind = FRAGMENT_REJECT;
end;

-- run queue

procedure run_consume(var c: chip_t; evn: run_evn_t);
begin
  c.runs[0].count := c.runs[0].count - 1;
  c.runs[0].first := (evn + 1) % EVN_WRAP;
  if c.runs[0].count = 0 then
    for i: run_index_t do
      if i + 1 < c.run_count then
        c.runs[i] := c.runs[i + 1];
      endif;
    endfor;
    c.run_count := c.run_count - 1;
    undefine c.runs[c.run_count];
    if c.run_count = 0 then
      c.run_open := false;
    endif;
  endif;
end;

-- a full queue takes no new run, so two runs become one renumbered run
procedure run_append(var c: chip_t);
begin
  if c.run_open then
    c.runs[c.run_count - 1].count := c.runs[c.run_count - 1].count + 1;
    return;
  endif;

  if c.run_count = RUN_DEPTH then
    if c.runs[1].flushed then
      c.runs[0].count := c.runs[0].count + c.runs[1].count;
      c.runs[0].renumbered := true;
      for i: run_index_t do
        if i >= 1 & i + 1 < c.run_count then
          c.runs[i] := c.runs[i + 1];
        endif;
      endfor;
      c.run_count := c.run_count - 1;
      undefine c.runs[c.run_count];
    else
      c.runs[c.run_count - 1].count := c.runs[c.run_count - 1].count + 1;
      c.runs[c.run_count - 1].renumbered := true;
      c.run_open := true;
      return;
    endif;
  endif;

  c.runs[c.run_count].first := c.next_evn;
  c.runs[c.run_count].count := 1;
  c.runs[c.run_count].flushed := false;
  c.runs[c.run_count].renumbered := false;
  c.run_count := c.run_count + 1;
  c.run_open := true;
end;

-- output handler selects the next fragment

procedure select_fragment(var c: chip_t);
var entry: entry_t;
begin
  c.renumbered := c.runs[0].renumbered;
  c.truncate := false;
  c.evn := c.runs[0].first;
  if c.runs[0].flushed then
    c.kind := FRAGMENT_FLUSHED;
  elsif c.fifo_count = 0 then
    c.kind := FRAGMENT_LOST;
    c.lost := c.lost - 1;
  else
    entry := c.fifo[0];
    if !c.runs[0].renumbered & entry.evn != c.runs[0].first then
      error "L1A FIFO and run queue disagree on the event number";
    endif;
    for i: fifo_index_t do
      if i + 1 < c.fifo_count then
        c.fifo[i] := c.fifo[i + 1];
      endif;
    endfor;
    c.fifo_count := c.fifo_count - 1;
    undefine c.fifo[c.fifo_count];
    c.evn := entry.evn;
    if entry.kind = EVENT_EMPTY then
      c.kind := FRAGMENT_EMPTY;
    elsif entry.decision = DECIDE_REJECT then
      c.kind := FRAGMENT_REJECT;
    else
      c.kind := FRAGMENT_NORMAL;
    endif;
  endif;
  run_consume(c, c.evn);
  c.beat := BEAT_HEADER;
end;

-- one clock cycle

procedure cycle(var c: chip_t; command: command_t; tready: boolean;
                input: slot_input_t);
var before: beat_view_t;
    fifo_seen: fifo_count_t;
    normal: boolean;
    found: fifo_count_t;
begin
  before := beat_view(c);

  -- resync first, so an L1A in the same crossing is event 0
  if command = COMMAND_RESYNC | command = COMMAND_RESYNC_L1A then
    for i: run_index_t do
      if i < c.run_count then
        c.runs[i].flushed := true;
      endif;
    endfor;
    c.run_open := false;
    c.fifo_count := 0;
    undefine c.fifo;
    c.lost := 0;
    c.next_evn := 0;
    c.lost_since_resync := false;
    if c.beat = BEAT_HEADER | c.beat = BEAT_BODY then
      c.truncate := true;
    endif;
  endif;

  -- deferred after a loss, and the resync that ends it zeroes the number anyway
  if (command = COMMAND_ECR | command = COMMAND_ECR_L1A) & !c.lost_since_resync then
    c.next_evn := 0;
    c.run_open := false;
  endif;

  -- the L1A sees the FIFO and the throttle as they are before this cycle's pop
  fifo_seen := c.fifo_count;
  normal := slots_in_use(c) < SLOTS & !throttle_busy(c);

  -- output handshake
  if c.beat != BEAT_NONE & tready then
    switch c.beat
    case BEAT_HEADER:
      if c.ghost_count = 0 then
        error "fragment without an L1A";
      endif;
      if own_number(c.kind, c.renumbered) & c.ghost[0] != c.evn then
        error "fragment carries another event number";
      endif;
      for i: pending_index_t do
        if i + 1 < c.ghost_count then
          c.ghost[i] := c.ghost[i + 1];
        endif;
      endfor;
      c.ghost_count := c.ghost_count - 1;
      undefine c.ghost[c.ghost_count];
      if c.truncate then
        c.beat := BEAT_TRUNCATED;
      elsif c.kind = FRAGMENT_NORMAL then
        c.beat := BEAT_BODY;
      else
        c.beat := BEAT_TRAILER;
      endif;
    case BEAT_BODY:
      if c.truncate then
        c.beat := BEAT_TRUNCATED;
      else
        c.beat := BEAT_TRAILER;
      endif;
    case BEAT_TRAILER, BEAT_TRUNCATED:
      c.beat := BEAT_NONE;
      undefine c.kind;
      undefine c.evn;
      undefine c.renumbered;
      undefine c.truncate;
    endswitch;
  endif;

  -- the next fragment can be selected in the cycle its predecessor ends
  if c.beat = BEAT_NONE & can_select(c) then
    select_fragment(c);
  endif;

  -- L1A, lost from the first loss until the next resync
  if is_l1a(command) then
    c.ghost[c.ghost_count] := c.next_evn;
    c.ghost_count := c.ghost_count + 1;
    run_append(c);
    if fifo_seen < L1A_DEPTH & !c.lost_since_resync then
      c.fifo[c.fifo_count].evn := c.next_evn;
      if normal then
        c.fifo[c.fifo_count].kind := EVENT_NORMAL;
        c.fifo[c.fifo_count].decision := DECIDE_NONE;
        c.fifo[c.fifo_count].blocks := false;
      else
        c.fifo[c.fifo_count].kind := EVENT_EMPTY;
        undefine c.fifo[c.fifo_count].decision;
        undefine c.fifo[c.fifo_count].blocks;
      endif;
      c.fifo_count := c.fifo_count + 1;
    else
      c.lost := c.lost + 1;
      c.lost_since_resync := true;
    endif;
    c.next_evn := c.next_evn + 1;
  endif;

  -- decision queue and block completion
  switch input
  case SLOT_PASS, SLOT_REJECT:
    found := first_undecided(c);
    if found = c.fifo_count then
      error "decision with no undecided normal event";
    endif;
    if input = SLOT_PASS then
      c.fifo[found].decision := DECIDE_PASS;
    else
      c.fifo[found].decision := DECIDE_REJECT;
    endif;
  case SLOT_BLOCKS:
    found := first_building(c);
    if found = c.fifo_count then
      error "blocks completed for no passed event";
    endif;
    c.fifo[found].blocks := true;
  else
  endswitch;

  -- AXI4-Stream holds a beat until it is taken
  if before.beat != BEAT_NONE & !tready then
    if beat_view(c) != before then
      error "beat changed under backpressure";
    endif;
  endif;
end;

-- with a ready output, no fast commands and the slot side answering, every
-- cycle lowers this measure, so everything pending leaves
function drain_measure(var c: chip_t): 0..255;
var total: 0..255;
begin
  total := 10 * pending_in_runs(c);
  switch c.beat
  case BEAT_HEADER:
    total := total + 4;
  case BEAT_BODY:
    total := total + 3;
  case BEAT_TRAILER, BEAT_TRUNCATED:
    total := total + 2;
  else
  endswitch;
  for i: fifo_index_t do
    if i < c.fifo_count then
      if c.fifo[i].kind = EVENT_NORMAL then
        if c.fifo[i].decision = DECIDE_NONE then
          total := total + 3;
        elsif c.fifo[i].decision = DECIDE_PASS & !c.fifo[i].blocks then
          total := total + 1;
        endif;
      endif;
    endif;
  endfor;
  return total;
end;

function drain_input(var c: chip_t): slot_input_t;
begin
  if first_undecided(c) < c.fifo_count then
    return SLOT_PASS;
  elsif first_building(c) < c.fifo_count then
    return SLOT_BLOCKS;
  else
    return SLOT_NONE;
  endif;
end;

ruleset command: command_t; tready: boolean; input: slot_input_t do
  rule "clock cycle"
    -- the slot side is cleared by resync and answers only events that wait
    ((input = SLOT_PASS | input = SLOT_REJECT)
       -> first_undecided(chip) < chip.fifo_count)
    & (input = SLOT_BLOCKS -> first_building(chip) < chip.fifo_count)
    & ((command = COMMAND_RESYNC | command = COMMAND_RESYNC_L1A)
       -> input = SLOT_NONE)
    -- bounded run lengths, lost L1As and L1As in flight
    & (command = COMMAND_L1A & !chip.lost_since_resync
       -> chip.next_evn < RUN_LENGTH)
    & ((command = COMMAND_L1A | command = COMMAND_ECR_L1A) & chip.lost_since_resync
       -> chip.next_evn < RUN_LENGTH + LOST_LENGTH)
    & (is_l1a(command) -> chip.ghost_count < PENDING)
  ==>
  var before: 0..255;
      draining: boolean;
  begin
    draining := command = COMMAND_NONE & tready & input = drain_input(chip)
              & (chip.run_count > 0 | chip.beat != BEAT_NONE);
    before := drain_measure(chip);
    cycle(chip, command, tready, input);
    if draining & drain_measure(chip) >= before then
      error "pending events do not drain with a ready output";
    endif;
  end;
endruleset;

startstate
begin
  chip.next_evn := 0;
  chip.lost_since_resync := false;
  undefine chip.fifo;
  chip.fifo_count := 0;
  chip.lost := 0;
  undefine chip.runs;
  chip.run_count := 0;
  chip.run_open := false;
  chip.beat := BEAT_NONE;
  undefine chip.kind;
  undefine chip.evn;
  undefine chip.renumbered;
  undefine chip.truncate;
  undefine chip.ghost;
  chip.ghost_count := 0;
end;

-- properties

invariant "one fragment owed per L1A"
  pending_in_runs(chip) + (chip.beat = BEAT_HEADER ? 1 : 0) = chip.ghost_count;

invariant "unflushed runs cover the L1A FIFO and the lost L1As"
  pending_unflushed(chip) = chip.fifo_count + chip.lost;

invariant "lost L1As only after a loss"
  chip.lost > 0 -> chip.lost_since_resync;

invariant "run queue order"
  forall i: run_index_t do
    i < chip.run_count ->
      (chip.runs[i].count > 0
       & (i > 0 -> chip.runs[i].first = 0)
       & (i > 0 & chip.runs[i].flushed -> chip.runs[i - 1].flushed))
  endforall;

invariant "derandomizer slots are never overcommitted"
  slots_in_use(chip) <= SLOTS;

cover "lost fragment"
  chip.beat = BEAT_HEADER & chip.kind = FRAGMENT_LOST;

cover "lost fragment after the L1A FIFO has drained"
  chip.beat = BEAT_HEADER & chip.kind = FRAGMENT_LOST & chip.fifo_count = 0
  & chip.lost > 0;

cover "flushed fragment"
  chip.beat = BEAT_HEADER & chip.kind = FRAGMENT_FLUSHED;

cover "reject fragment"
  chip.beat = BEAT_HEADER & chip.kind = FRAGMENT_REJECT;

cover "truncated trailer"
  chip.beat = BEAT_TRUNCATED;

cover "flush runs of two resyncs"
  chip.run_count >= 2 & chip.runs[1].flushed;

cover "run queue full"
  chip.run_count = RUN_DEPTH;

cover "run queue full and every L1A FIFO entry in use"
  chip.run_count = RUN_DEPTH & chip.fifo_count = L1A_DEPTH;

cover "L1A FIFO full and a lost L1A after an event-counter reset"
  chip.run_count >= 2 & !chip.runs[0].flushed & chip.fifo_count = L1A_DEPTH
  & chip.lost > 0 & chip.runs[chip.run_count - 1].count = chip.lost;

cover "flushed runs merged"
  chip.run_count >= 1 & chip.runs[0].flushed & chip.runs[0].renumbered;

cover "L1A joined the newest unflushed run"
  chip.run_count >= 2 & !chip.runs[chip.run_count - 1].flushed
  & chip.runs[chip.run_count - 1].renumbered;

cover "renumbered empty fragment"
  chip.beat = BEAT_HEADER & chip.renumbered & chip.kind = FRAGMENT_EMPTY;

cover "renumbered lost fragment with another number"
  chip.beat = BEAT_HEADER & chip.renumbered & chip.kind = FRAGMENT_LOST
  & chip.ghost_count > 0 & chip.ghost[0] != chip.evn;

cover "renumbered flushed fragment with another number"
  chip.beat = BEAT_HEADER & chip.renumbered & chip.kind = FRAGMENT_FLUSHED
  & chip.ghost_count > 0 & chip.ghost[0] != chip.evn;

-- sizes
const
  LINKS: 2;
  SLOTS: 3;
  HISTORY: 3;
  -- packets per link with channel decisions in flight
  DECIDING: 3;

type
  -- builder b owns link b
  link_t: scalarset(LINKS);
  slot_t: 0..SLOTS-1;
  ring_count_t: 0..SLOTS;
  event_t: 0..HISTORY-1;
  event_count_t: 0..HISTORY;
  decision_index_t: 0..DECIDING-1;
  decision_count_t: 0..DECIDING;

  -- good is a clean trailer, bad is missing, timed out, CRC or length error
  -- an ended packet waits for its channel decisions before it closes
  link_state_t: enum { LINK_FREE, LINK_OPEN, LINK_FILLING,
                       LINK_ENDED, LINK_GOOD, LINK_BAD };
  decision_t: enum { DECIDE_NONE, DECIDE_PASS, DECIDE_REJECT };
  event_kind_t: enum { EVENT_NORMAL, EVENT_NO_DATA };

  -- an event without data is empty, lost or flushed
  event_record_t: record
    kind: event_kind_t;
    decision: decision_t;
  end;

  slot_record_t: record
    event: event_t;
    link: array [link_t] of link_state_t;
    passed: array [link_t] of boolean;
  end;

  -- one entry per packet whose decisions are in flight, oldest first
  -- event is not in the design, it tells whose packet the decisions came
  -- from, and HISTORY marks an event whose fragment has been sent
  channel_t: record
    target: slot_t;
    event: event_count_t;
  end;

  rin_t: record
    filling: boolean;
    target: slot_t;
    pipe: array [decision_index_t] of channel_t;
    pipe_count: decision_count_t;
  end;

  block_fifo_t: record
    event: array [event_t] of event_t;
    count: event_count_t;
  end;

var
  -- L1As whose packet or fragment is outstanding, oldest first
  event: array [event_t] of event_record_t;
  event_count: event_count_t;
  front_next: array [link_t] of event_count_t;
  out_next: event_count_t;

  ring_head: slot_t;
  ring_count: ring_count_t;
  slot: array [slot_t] of slot_record_t;

  rin: array [link_t] of rin_t;
  block: array [link_t] of block_fifo_t;

-- helpers

function ring_slot(position: slot_t): slot_t;
begin
  return (ring_head + position) % SLOTS;
end;

function allocated(s: slot_t): boolean;
begin
  return (s + SLOTS - ring_head) % SLOTS < ring_count;
end;

function closed(state: link_state_t): boolean;
begin
  return state = LINK_GOOD | state = LINK_BAD;
end;

function ended(state: link_state_t): boolean;
begin
  return state = LINK_ENDED;
end;

-- slots that a header is matched with and that can time out
function in_open_set(state: link_state_t): boolean;
begin
  return state = LINK_OPEN | state = LINK_FILLING;
end;

function decisions_pending(l: link_t; s: slot_t): boolean;
begin
  for i: decision_index_t do
    if i < rin[l].pipe_count then
      if rin[l].pipe[i].target = s then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function decision_of(s: slot_t): decision_t;
begin
  return event[slot[s].event].decision;
end;

function builder_position(b: link_t): ring_count_t;
begin
  for position: slot_t do
    if position < ring_count then
      if !slot[ring_slot(position)].passed[b] then
        return position;
      endif;
    endif;
  endfor;
  return ring_count;
end;

function filter_position(): ring_count_t;
begin
  for position: slot_t do
    if position < ring_count then
      if decision_of(ring_slot(position)) = DECIDE_NONE then
        return position;
      endif;
    endif;
  endfor;
  return ring_count;
end;

function timeout_position(): ring_count_t;
begin
  for position: slot_t do
    if position < ring_count then
      if exists l: link_t do in_open_set(slot[ring_slot(position)].link[l]) endexists then
        return position;
      endif;
    endif;
  endfor;
  return ring_count;
end;

function all_links_closed(s: slot_t): boolean;
begin
  return forall l: link_t do closed(slot[s].link[l]) endforall;
end;

function all_links_good(s: slot_t): boolean;
begin
  return forall l: link_t do slot[s].link[l] = LINK_GOOD endforall;
end;

-- event window

procedure events_trim();
var low: event_count_t;
begin
  low := out_next;
  for l: link_t do
    if front_next[l] < low then
      low := front_next[l];
    endif;
  endfor;
  -- a rejected event can be sent before its builders let go of the slot
  for s: slot_t do
    if allocated(s) then
      if slot[s].event < low then
        low := slot[s].event;
      endif;
    endif;
  endfor;
  if low > 0 then
    for i: event_t do
      if i + low < event_count then
        event[i] := event[i + low];
      else
        undefine event[i];
      endif;
    endfor;
    for s: slot_t do
      if allocated(s) then
        slot[s].event := slot[s].event - low;
      endif;
    endfor;
    for b: link_t do
      for i: event_t do
        if i < block[b].count then
          block[b].event[i] := block[b].event[i] - low;
        endif;
      endfor;
    endfor;
    for l: link_t do
      for i: decision_index_t do
        if i < rin[l].pipe_count then
          if rin[l].pipe[i].event != HISTORY then
            if rin[l].pipe[i].event < low then
              rin[l].pipe[i].event := HISTORY;
            else
              rin[l].pipe[i].event := rin[l].pipe[i].event - low;
            endif;
          endif;
        endif;
      endfor;
    endfor;
    event_count := event_count - low;
    out_next := out_next - low;
    for l: link_t do
      front_next[l] := front_next[l] - low;
    endfor;
  endif;
end;

-- messages to the slot table

procedure slot_release_ready();
var s: slot_t;
    done: boolean;
begin
  done := false;
  while !done do
    done := true;
    if ring_count > 0 then
      s := ring_head;
      if decision_of(s) != DECIDE_NONE
         & forall b: link_t do slot[s].passed[b] endforall then
        for l: link_t do
          if !closed(slot[s].link[l]) then
            error "release of a slot that a link still holds";
          endif;
          if rin[l].filling then
            if rin[l].target = s then
              error "release of a slot that a link writes";
            endif;
          endif;
          if decisions_pending(l, s) then
            error "release of a slot with decisions in flight";
          endif;
          slot[s].link[l] := LINK_FREE;
        endfor;
        undefine slot[s].event;
        undefine slot[s].passed;
        ring_head := (ring_head + 1) % SLOTS;
        ring_count := ring_count - 1;
        done := false;
      endif;
    endif;
  endwhile;
end;

procedure slot_allocate(e: event_t);
var s: slot_t;
begin
  s := (ring_head + ring_count) % SLOTS;
  if !isundefined(slot[s].event) then
    error "allocation of a slot that holds an event";
  endif;
  ring_count := ring_count + 1;
  slot[s].event := e;
  for l: link_t do
    slot[s].passed[l] := false;
    -- broadcast to every readout input
    if slot[s].link[l] != LINK_FREE then
      error "slot broadcast to a link that still holds it";
    endif;
    if rin[l].filling then
      if rin[l].target = s then
        error "slot broadcast while the link writes it";
      endif;
    endif;
    if decisions_pending(l, s) then
      error "slot broadcast with decisions in flight for it";
    endif;
    slot[s].link[l] := LINK_OPEN;
  endfor;
end;

procedure builder_pass(b: link_t; s: slot_t);
begin
  if slot[s].passed[b] then
    error "builder passed an event twice";
  endif;
  if decision_of(s) = DECIDE_NONE then
    error "builder passed an undecided event";
  endif;
  slot[s].passed[b] := true;
  slot_release_ready();
end;

procedure block_publish(b: link_t; s: slot_t);
begin
  if decision_of(s) != DECIDE_PASS then
    error "block published before the filter passed its event";
  endif;
  if block[b].count = HISTORY then
    error "block published into a full block FIFO";
  endif;
  block[b].event[block[b].count] := slot[s].event;
  block[b].count := block[b].count + 1;
end;

-- the decision enters the per-event queue read by the output handler
procedure filter_decide(s: slot_t; decision: decision_t);
begin
  if !all_links_closed(s) then
    error "decision before every link closed the slot";
  endif;
  if decision_of(s) != DECIDE_NONE then
    error "second decision for one event";
  endif;
  for b: link_t do
    if slot[s].passed[b] then
      error "decision after a builder passed the event";
    endif;
  endfor;
  event[slot[s].event].decision := decision;
  slot_release_ready();
end;

-- messages to a readout input

-- closing a slot on one link notifies its builder and the filter
procedure rin_close(l: link_t; s: slot_t; state: link_state_t);
begin
  if !allocated(s) then
    error "close of a free slot";
  endif;
  if closed(slot[s].link[l]) then
    error "close of a slot that is already closed on this link";
  endif;
  if slot[s].passed[l] then
    error "close after the builder passed the event";
  endif;
  if decision_of(s) != DECIDE_NONE then
    error "close after the filter decided the event";
  endif;
  if decisions_pending(l, s) then
    error "close while channel decisions for the slot are in flight";
  endif;
  slot[s].link[l] := state;
end;

procedure rin_close_missing(l: link_t; s: slot_t);
begin
  if ended(slot[s].link[l]) then
    error "slot closed as missing after its packet ended";
  endif;
  if slot[s].link[l] != LINK_OPEN then
    error "slot closed as missing while its packet is in progress";
  endif;
  rin_close(l, s, LINK_BAD);
end;

-- a timeout or an error drops the decisions in flight for its slot
procedure rin_drop_decisions(l: link_t; s: slot_t);
var kept: decision_count_t;
begin
  kept := 0;
  for i: decision_index_t do
    if i < rin[l].pipe_count then
      if rin[l].pipe[i].target != s then
        rin[l].pipe[kept] := rin[l].pipe[i];
        kept := kept + 1;
      endif;
    endif;
  endfor;
  for i: decision_index_t do
    if i >= kept then
      undefine rin[l].pipe[i];
    endif;
  endfor;
  rin[l].pipe_count := kept;
end;

-- the packet ends on its trailer, a header marker inside it or an error
procedure rin_end(l: link_t; good: boolean);
var s: slot_t;
begin
  if !rin[l].filling then
    error "end of a packet with no packet in progress";
  endif;
  s := rin[l].target;
  if slot[s].link[l] != LINK_FILLING then
    error "end of a packet in a slot that is not filling";
  endif;
  rin[l].filling := false;
  undefine rin[l].target;
  if !good then
    -- an error closes at once and drops the packet's decisions in flight
    rin_drop_decisions(l, s);
    rin_close(l, s, LINK_BAD);
  elsif decisions_pending(l, s) then
    slot[s].link[l] := LINK_ENDED;
  else
    rin_close(l, s, LINK_GOOD);
  endif;
end;

-- numbered is false for a header whose number matches no event
procedure rin_header(l: link_t; numbered: boolean; e: event_t);
var s: slot_t;
    found: ring_count_t;
begin
  -- a header inside a packet ends it with a length error
  if rin[l].filling then
    rin_end(l, false);
  endif;

  found := ring_count;
  if numbered then
    for position: slot_t do
      if position < ring_count & found = ring_count then
        s := ring_slot(position);
        if in_open_set(slot[s].link[l]) & slot[s].event = e then
          found := position;
        endif;
      endif;
    endfor;
  endif;

  -- no match is an empty event or a late packet, discarded
  if found < ring_count then
    for position: slot_t do
      if position < found then
        s := ring_slot(position);
        if in_open_set(slot[s].link[l]) then
          rin_close_missing(l, s);
        endif;
      endif;
    endfor;
    s := ring_slot(found);
    if slot[s].link[l] != LINK_OPEN then
      error "packet written into a slot that is not open on its link";
    endif;
    slot[s].link[l] := LINK_FILLING;
    rin[l].filling := true;
    rin[l].target := s;
  endif;
end;

function channel_can_enter(l: link_t): boolean;
begin
  if !rin[l].filling then
    return false;
  endif;
  if rin[l].pipe_count = 0 then
    return true;
  endif;
  return rin[l].pipe[rin[l].pipe_count - 1].target != rin[l].target
         & rin[l].pipe_count < DECIDING;
end;

procedure rin_channel(l: link_t);
var s: slot_t;
begin
  if !rin[l].filling then
    error "channel with no packet in progress";
  endif;
  if rin[l].pipe_count = DECIDING then
    error "channel into a full decision pipeline";
  endif;
  s := rin[l].target;
  rin[l].pipe[rin[l].pipe_count].target := s;
  rin[l].pipe[rin[l].pipe_count].event := slot[s].event;
  rin[l].pipe_count := rin[l].pipe_count + 1;
end;

-- the last decision of the oldest packet in flight retires, and its kept
-- channels are written to the derandomizer and the masks of its slot
procedure rin_retire(l: link_t);
var channel: channel_t;
    s: slot_t;
begin
  if rin[l].pipe_count = 0 then
    error "decision retired from an empty pipeline";
  endif;
  channel := rin[l].pipe[0];
  for i: decision_index_t do
    if i + 1 < rin[l].pipe_count then
      rin[l].pipe[i] := rin[l].pipe[i + 1];
    endif;
  endfor;
  rin[l].pipe_count := rin[l].pipe_count - 1;
  undefine rin[l].pipe[rin[l].pipe_count];

  s := channel.target;
  if slot[s].link[l] = LINK_FILLING | ended(slot[s].link[l]) then
    if slot[s].event != channel.event then
      error "decision landed in the slot of another event";
    endif;

    -- the last decision publishes an ended slot
    if !decisions_pending(l, s) then
      if slot[s].link[l] = LINK_ENDED then
        rin_close(l, s, LINK_GOOD);
      endif;
    endif;
  endif;
end;

procedure rin_trailer(l: link_t; good: boolean);
begin
  if !rin[l].filling then
    error "trailer with no packet in progress";
  endif;
  rin_end(l, good);
end;

procedure slot_timeout(s: slot_t);
begin
  for l: link_t do
    if in_open_set(slot[s].link[l]) then
      if ended(slot[s].link[l]) then
        error "slot timed out after its packet ended";
      endif;
      if slot[s].link[l] = LINK_FILLING then
        if !rin[l].filling then
          error "filling slot with no packet in progress";
        endif;
        if rin[l].target != s then
          error "filling slot that the link does not write";
        endif;
        rin[l].filling := false;
        undefine rin[l].target;
      endif;
      rin_drop_decisions(l, s);
      rin_close(l, s, LINK_BAD);
    endif;
  endfor;
end;

-- guards of the units that drain the event pipeline

function can_time_out(): boolean;
begin
  return timeout_position() < ring_count;
end;

function can_decide(): boolean;
begin
  return filter_position() < ring_count
       & all_links_closed(ring_slot(filter_position()));
end;

function can_publish(b: link_t): boolean;
begin
  return builder_position(b) < ring_count
       & closed(slot[ring_slot(builder_position(b))].link[b])
       & decision_of(ring_slot(builder_position(b))) = DECIDE_PASS;
end;

-- a reject aborts the block being written, or skips it if not started
function can_drop_block(b: link_t): boolean;
begin
  return builder_position(b) < ring_count
       & decision_of(ring_slot(builder_position(b))) = DECIDE_REJECT;
end;

function can_send(): boolean;
begin
  if out_next = event_count then
    return false;
  endif;
  if event[out_next].kind = EVENT_NO_DATA then
    return true;
  endif;
  switch event[out_next].decision
  case DECIDE_NONE:
    return false;
  case DECIDE_REJECT:
    return true;
  else
    return forall b: link_t do block[b].count > 0 endforall;
  endswitch;
end;

-- trigger and timing

ruleset normal: boolean do
  rule "L1A"
    event_count < HISTORY & (normal -> ring_count < SLOTS)
  ==>
  begin
    if normal then
      event[event_count].kind := EVENT_NORMAL;
      event[event_count].decision := DECIDE_NONE;
      slot_allocate(event_count);
    else
      event[event_count].kind := EVENT_NO_DATA;
      undefine event[event_count].decision;
    endif;
    event_count := event_count + 1;
  end;
endruleset;

rule "resync"
  ring_count > 0
  | exists l: link_t do rin[l].filling | rin[l].pipe_count > 0 endexists
  | exists i: event_t do
      i >= out_next & i < event_count & event[i].kind = EVENT_NORMAL
    endexists
==>
begin
  -- pending events are flushed
  for i: event_t do
    if i >= out_next & i < event_count then
      event[i].kind := EVENT_NO_DATA;
      undefine event[i].decision;
    endif;
  endfor;

  ring_head := 0;
  ring_count := 0;
  for s: slot_t do
    undefine slot[s].event;
    undefine slot[s].passed;
    for l: link_t do
      slot[s].link[l] := LINK_FREE;
    endfor;
  endfor;
  for b: link_t do
    block[b].count := 0;
    undefine block[b].event;
  endfor;

  -- packets in progress and their decisions are dropped
  for l: link_t do
    rin[l].filling := false;
    undefine rin[l].target;
    rin[l].pipe_count := 0;
    undefine rin[l].pipe;
  endfor;
end;

-- front ends

ruleset l: link_t do
  rule "packet dropped"
    front_next[l] < event_count
  ==>
  begin
    front_next[l] := front_next[l] + 1;
    events_trim();
  end;

  rule "packet header"
    front_next[l] < event_count
  ==>
  begin
    front_next[l] := front_next[l] + 1;
    rin_header(l, true, front_next[l] - 1);
    events_trim();
  end;

  -- a corrupted number matches nothing, or carries the next event's number
  ruleset next: boolean do
    rule "packet header with a wrong event number"
      front_next[l] < event_count & (next -> front_next[l] + 1 < event_count)
    ==>
    begin
      front_next[l] := front_next[l] + 1;
      if next then
        rin_header(l, true, front_next[l]);
      else
        rin_header(l, false, 0);
      endif;
      events_trim();
    end;
  endruleset;

  ruleset good: boolean do
    rule "packet trailer"
      rin[l].filling
    ==>
    begin
      rin_trailer(l, good);
    end;
  endruleset;
endruleset;

-- decision pipeline of each readout input, in channel order

ruleset l: link_t do
  rule "channel enters the decision pipeline"
    channel_can_enter(l)
  ==>
  begin
    rin_channel(l);
  end;

  rule "channel decision retires"
    rin[l].pipe_count > 0
  ==>
  begin
    rin_retire(l);
  end;
endruleset;

-- readout inputs, oldest slot first

rule "slot timeout"
  can_time_out()
==>
begin
  slot_timeout(ring_slot(timeout_position()));
end;

-- readout energy filter, in event order

ruleset reject: boolean do
  rule "filter decides"
    can_decide()
    & (reject -> all_links_good(ring_slot(filter_position())))
  ==>
  begin
    if reject then
      filter_decide(ring_slot(filter_position()), DECIDE_REJECT);
    else
      filter_decide(ring_slot(filter_position()), DECIDE_PASS);
    endif;
  end;
endruleset;

-- block builders, in event order

ruleset b: link_t do
  rule "builder publishes"
    can_publish(b)
  ==>
  var s: slot_t;
  begin
    s := ring_slot(builder_position(b));
    block_publish(b, s);
    builder_pass(b, s);
  end;

  rule "builder drops a rejected block"
    can_drop_block(b)
  ==>
  begin
    builder_pass(b, ring_slot(builder_position(b)));
  end;
endruleset;

-- output handler, in L1A order

rule "output handler sends a fragment"
  can_send()
==>
begin
  if event[out_next].kind = EVENT_NORMAL then
    if event[out_next].decision = DECIDE_PASS then
      for b: link_t do
        if block[b].event[0] != out_next then
          error "normal fragment with the block of another event";
        endif;
        for i: event_t do
          if i + 1 < block[b].count then
            block[b].event[i] := block[b].event[i + 1];
          endif;
        endfor;
        block[b].count := block[b].count - 1;
        undefine block[b].event[block[b].count];
      endfor;
    endif;
  endif;
  out_next := out_next + 1;
  events_trim();
end;

startstate
begin
  undefine event;
  event_count := 0;
  out_next := 0;
  ring_head := 0;
  ring_count := 0;
  for s: slot_t do
    undefine slot[s].event;
    undefine slot[s].passed;
    for l: link_t do
      slot[s].link[l] := LINK_FREE;
    endfor;
  endfor;
  for l: link_t do
    front_next[l] := 0;
    rin[l].filling := false;
    undefine rin[l].target;
    rin[l].pipe_count := 0;
    undefine rin[l].pipe;
    block[l].count := 0;
    undefine block[l].event;
  endfor;
end;

-- properties

invariant "slot ownership"
  forall s: slot_t do
    allocated(s)
      ? (slot[s].event < event_count
         & event[slot[s].event].kind = EVENT_NORMAL
         & forall l: link_t do
             slot[s].link[l] != LINK_FREE
             & (slot[s].link[l] = LINK_FILLING
                -> (rin[l].filling & rin[l].target = s))
             & (decision_of(s) != DECIDE_NONE -> closed(slot[s].link[l]))
           endforall)
      : (isundefined(slot[s].event)
         & forall l: link_t do slot[s].link[l] = LINK_FREE endforall)
  endforall;

invariant "a link writes only the slot it fills"
  forall l: link_t do
    (rin[l].filling ->
       (allocated(rin[l].target) & slot[rin[l].target].link[l] = LINK_FILLING))
    & forall s: slot_t do
        slot[s].link[l] = LINK_FILLING -> (rin[l].filling & rin[l].target = s)
      endforall
  endforall;

invariant "decisions in flight belong to a filling or ended slot of their own event"
  forall l: link_t do forall i: decision_index_t do
    i < rin[l].pipe_count ->
      (allocated(rin[l].pipe[i].target)
       & (slot[rin[l].pipe[i].target].link[l] = LINK_FILLING
          | ended(slot[rin[l].pipe[i].target].link[l]))
       & slot[rin[l].pipe[i].target].event = rin[l].pipe[i].event
       & (i > 0 -> rin[l].pipe[i - 1].event < rin[l].pipe[i].event))
  endforall endforall;

invariant "an ended slot waits only for its decisions"
  forall s: slot_t do forall l: link_t do
    ended(slot[s].link[l]) -> decisions_pending(l, s)
  endforall endforall;

invariant "blocks wait in event order for passed events"
  forall b: link_t do forall i: event_t do
    i < block[b].count ->
      (block[b].event[i] >= out_next & block[b].event[i] < event_count
       & event[block[b].event[i]].kind = EVENT_NORMAL
       & event[block[b].event[i]].decision = DECIDE_PASS
       & (i > 0 -> block[b].event[i - 1] < block[b].event[i]))
  endforall endforall;

invariant "a state that has not drained can take a drain step"
  (out_next = event_count & ring_count = 0)
  | exists l: link_t do
      front_next[l] < event_count | rin[l].filling | rin[l].pipe_count > 0
    endexists
  | can_send() | can_time_out() | can_decide()
  | exists l: link_t do can_publish(l) | can_drop_block(l) endexists;

cover "every slot in use"
  ring_count = SLOTS;

cover "one link good and the other bad"
  exists s: slot_t do
    allocated(s)
    & exists l: link_t do slot[s].link[l] = LINK_GOOD endexists
    & exists l: link_t do slot[s].link[l] = LINK_BAD endexists
  endexists;

cover "two blocks waiting"
  exists b: link_t do block[b].count = 2 endexists;

cover "reject sent while its builders still hold the slot"
  exists s: slot_t do allocated(s) & slot[s].event < out_next endexists;

cover "packet in progress into a younger slot"
  exists l: link_t do
    rin[l].filling & rin[l].target != ring_head
  endexists;

cover "next packet filling while the previous one waits for its decisions"
  exists l: link_t do
    rin[l].filling
    & exists s: slot_t do ended(slot[s].link[l]) endexists
  endexists;

cover "two ended slots on one link"
  exists l: link_t do
    exists s: slot_t do exists t: slot_t do
      s != t & ended(slot[s].link[l]) & ended(slot[t].link[l])
    endexists endexists
  endexists;

cover "every packet entry of the decision pipeline in use"
  exists l: link_t do rin[l].pipe_count = DECIDING endexists;

cover "timeout of a filling slot with decisions in flight"
  exists l: link_t do
    rin[l].filling & decisions_pending(l, rin[l].target)
    & timeout_position() < ring_count
    & ring_slot(timeout_position()) = rin[l].target
  endexists;

cover "packet filling behind a bad close while an older packet decides"
  exists l: link_t do
    rin[l].filling
    & exists s: slot_t do exists t: slot_t do
        ended(slot[s].link[l]) & slot[t].link[l] = LINK_BAD
        & slot[s].event < slot[t].event
        & slot[t].event < slot[rin[l].target].event
      endexists endexists
  endexists;

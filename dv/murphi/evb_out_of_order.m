-- Out-of-order opens and ID order

const
  PORT_COUNT: 2;
  HANDLE_COUNT: 3;
  CLASS_COUNT: 2;
  PLACE_COUNT: 2;
  ID_COUNT: 8;
  ID_HALF: 4;
  ID_QUARTER: 2;
  ID_SEND_SPAN: 3;

type
  port_t: 0..PORT_COUNT-1;
  handle_t: scalarset(HANDLE_COUNT);
  class_t: 0..CLASS_COUNT-1;
  id_t: 0..ID_COUNT-1;
  place_count_t: 0..PLACE_COUNT;
  handle_count_t: 0..HANDLE_COUNT;
  queue_index_t: 0..HANDLE_COUNT-1;

  handle_state_t: enum {HANDLE_FREE, HANDLE_OPEN, HANDLE_CLOSED};
  fragment_state_t: enum {FRAGMENT_NONE, FRAGMENT_IN, FRAGMENT_OUT, FRAGMENT_RECORDED};
  port_state_t: enum {PORT_IDLE, PORT_LOOKUP, PORT_RETRY};

  class_config_t: record
    enabled: boolean;
    lossless: boolean;
    discard_on_timeout: boolean;
  end;

  port_rec_t: record
    state: port_state_t;
    next: id_t;
    id: id_t;
    wake: boolean;
  end;

  handle_rec_t: record
    state: handle_state_t;
    id: id_t;
    class: class_t;
    fragment: array [port_t] of fragment_state_t;
    out_of_order: boolean;
    in_set: boolean;
    linked: boolean;
    retired: boolean;
    watermark_pending: boolean;
    discard: boolean;
    finished: boolean;
  end;

  id_register_t: record
    valid: boolean;
    id: id_t;
  end;

  queue_t: record
    count: handle_count_t;
    entry: array [queue_index_t] of handle_t;
  end;

  ghost_event_t: enum {EVENT_NEW, EVENT_OPENED, EVENT_DROPPED};

var
  config: array [class_t] of class_config_t;

  source_valid: boolean;
  newest: id_t;
  class_of: array [id_t] of class_t;

  port: array [port_t] of port_rec_t;
  handle: array [handle_t] of handle_rec_t;
  watermark: array [class_t] of id_register_t;
  newest_open: array [class_t] of id_register_t;

  free_places: place_count_t;
  places_held: array [class_t] of place_count_t;
  places_returning: array [class_t] of place_count_t;

  queue: array [class_t] of queue_t;
  last_emitted: array [class_t] of id_register_t;

  ghost: array [id_t] of ghost_event_t;

-- Serial arithmetic on event IDs

function distance(a: id_t; b: id_t): id_t;
begin
  return (a + ID_COUNT - b) % ID_COUNT;
end;

function newer(a: id_t; b: id_t): boolean;
begin
  return distance(a, b) > 0 & distance(a, b) < ID_HALF;
end;

function sendable(x: id_t): boolean;
begin
  return distance(newest, x) < ID_SEND_SPAN;
end;

-- Wake every retrying port

procedure release();
begin
  for p: port_t do
    if port[p].state = PORT_RETRY then
      port[p].wake := true;
    end;
  end;
end;

-- Handles and places

function free_handle_count(): handle_count_t;
var n: handle_count_t;
begin
  n := 0;
  for h: handle_t do
    if handle[h].state = HANDLE_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function place_allowed(c: class_t): boolean;
var reserved: place_count_t;
begin
  reserved := 0;
  for d: class_t do
    if d != c & config[d].enabled & config[d].lossless & places_held[d] = 0 then
      reserved := reserved + 1;
    end;
  end;
  return free_places > reserved;
end;

function place_count(c: class_t): place_count_t;
var n: place_count_t;
begin
  n := places_returning[c];
  for h: handle_t do
    if handle[h].state != HANDLE_FREE & handle[h].class = c & handle[h].out_of_order
       & !handle[h].finished then
      n := n + 1;
    end;
  end;
  return n;
end;

function open_in_flight(c: class_t): boolean;
begin
  return exists h: handle_t do
    handle[h].state != HANDLE_FREE & handle[h].class = c
    & handle[h].out_of_order & !handle[h].in_set & !handle[h].finished
  end;
end;

-- Table lookup

function table_hit(id: id_t; c: class_t): boolean;
begin
  return exists h: handle_t do
    handle[h].state != HANDLE_FREE & !handle[h].retired
    & handle[h].id = id & handle[h].class = c
  end;
end;

function table_handle(id: id_t; c: class_t): handle_t;
begin
  for h: handle_t do
    if handle[h].state != HANDLE_FREE & !handle[h].retired
       & handle[h].id = id & handle[h].class = c then
      return h;
    end;
  end;
  error "no table entry";
end;

procedure advance(var r: id_register_t; id: id_t);
begin
  if !r.valid | newer(id, r.id) then
    r.valid := true;
    r.id := id;
  end;
end;

-- Unlink a handle from its queue or the set

procedure unlink(h: handle_t);
var c: class_t;
begin
  c := handle[h].class;
  if handle[h].linked then
    assert queue[c].count > 0 & queue[c].entry[0] = h "dispatch of a linked event not at the head";
    for i: queue_index_t do
      if i + 1 < queue[c].count then
        queue[c].entry[i] := queue[c].entry[i + 1];
      end;
    end;
    queue[c].count := queue[c].count - 1;
    undefine queue[c].entry[queue[c].count];
    handle[h].linked := false;
  end;

  -- Return the place to the lane a few cycles later
  if handle[h].out_of_order then
    assert handle[h].in_set "dispatch of an out-of-order event not in the set";
    places_returning[c] := places_returning[c] + 1;
  end;
end;


-- Pick the older of the linked head and the oldest set entry

function in_set(h: handle_t; c: class_t): boolean;
begin
  return handle[h].state != HANDLE_FREE & handle[h].class = c
       & handle[h].in_set & !handle[h].finished;
end;

function candidate_valid(c: class_t): boolean;
begin
  return queue[c].count > 0 | exists h: handle_t do in_set(h, c) end;
end;

function candidate(c: class_t): handle_t;
var best: handle_t; found: boolean;
begin
  found := false;
  if queue[c].count > 0 then
    best := queue[c].entry[0];
    found := true;
  end;
  for h: handle_t do
    if in_set(h, c) then
      if !found | newer(handle[best].id, handle[h].id) then
        best := h;
        found := true;
      end;
    end;
  end;
  assert found "no candidate";
  return best;
end;

-- Close commit of one handle

procedure commit(h: handle_t; timed_out: boolean);
begin
  handle[h].state := HANDLE_CLOSED;
  handle[h].watermark_pending := true;
  if timed_out & config[handle[h].class].discard_on_timeout then
    handle[h].discard := true;
  end;
end;

-- Configuration

startstate "configure"
begin
  config[0].enabled := true;
  config[0].lossless := true;
  config[0].discard_on_timeout := true;
  config[1].enabled := true;
  config[1].lossless := false;
  config[1].discard_on_timeout := false;

  source_valid := false;
  undefine newest;
  undefine class_of;
  for p: port_t do
    port[p].state := PORT_IDLE;
    undefine port[p].next;
    undefine port[p].id;
    undefine port[p].wake;
  end;
  for h: handle_t do
    undefine handle[h];
    handle[h].state := HANDLE_FREE;
  end;
  for c: class_t do
    watermark[c].valid := false;
    undefine watermark[c].id;
    newest_open[c].valid := false;
    undefine newest_open[c].id;
    last_emitted[c].valid := false;
    undefine last_emitted[c].id;
    places_held[c] := 0;
    places_returning[c] := 0;
    queue[c].count := 0;
    undefine queue[c].entry;
  end;
  free_places := PLACE_COUNT;
  undefine ghost;
end;

-- Issue the next event ID

ruleset c: class_t do
rule "issue event"
  !source_valid
  | ((forall h: handle_t do
        handle[h].state = HANDLE_FREE | distance(newest, handle[h].id) < ID_SEND_SPAN - 1
      end)
     & (forall p: port_t do
          port[p].state = PORT_IDLE | distance(newest, port[p].id) < ID_SEND_SPAN - 1
        end))
==>
var n: id_t; old: id_t;
begin
  if source_valid then
    n := (newest + 1) % ID_COUNT;
  else
    n := 0;
    for p: port_t do
      port[p].next := 0;
    end;
  end;
  source_valid := true;
  newest := n;
  class_of[n] := c;
  ghost[n] := EVENT_NEW;

  -- Forget the event leaving the send span
  old := (n + ID_COUNT - ID_SEND_SPAN) % ID_COUNT;
  undefine class_of[old];
  undefine ghost[old];
  for p: port_t do
    if port[p].next = old then
      port[p].next := (old + 1) % ID_COUNT;
    end;
  end;

  -- Clear registers that fall far behind
  for d: class_t do
    if watermark[d].valid & distance(n, watermark[d].id) > ID_QUARTER then
      watermark[d].valid := false;
      undefine watermark[d].id;
    end;
    if newest_open[d].valid & distance(n, newest_open[d].id) > ID_QUARTER then
      newest_open[d].valid := false;
      undefine newest_open[d].id;
    end;
    if last_emitted[d].valid & distance(n, last_emitted[d].id) > ID_QUARTER then
      last_emitted[d].valid := false;
      undefine last_emitted[d].id;
    end;
  end;
end;
end;

-- Port sends a header, losing the fragments of the IDs it skips

ruleset p: port_t; back: 0..ID_SEND_SPAN-1 do
rule "port header"
  source_valid
  & port[p].state = PORT_IDLE
  & sendable((newest + ID_COUNT - back) % ID_COUNT)
  & distance((newest + ID_COUNT - back) % ID_COUNT, port[p].next) < ID_SEND_SPAN
  & distance(newest, port[p].next) < ID_SEND_SPAN
==>
var id: id_t;
begin
  id := (newest + ID_COUNT - back) % ID_COUNT;
  port[p].state := PORT_LOOKUP;
  port[p].id := id;
  port[p].next := (id + 1) % ID_COUNT;
  undefine port[p].wake;
end;
end;

-- Port re-sends a header after a release

ruleset p: port_t do
rule "port retry wake"
  port[p].state = PORT_RETRY & port[p].wake
==>
begin
  port[p].state := PORT_LOOKUP;
  undefine port[p].wake;
end;
end;

-- ID lane decision

ruleset p: port_t; n: handle_t do
rule "lane header"
  port[p].state = PORT_LOOKUP
  & (handle[n].state = HANDLE_FREE | free_handle_count() = 0)
==>
var id: id_t; c: class_t; h: handle_t; out_of_order: boolean; done: boolean;
begin
  id := port[p].id;
  c := class_of[id];
  done := true;

  if table_hit(id, c) then
    h := table_handle(id, c);
    if handle[h].state = HANDLE_OPEN then
      assert handle[h].fragment[p] = FRAGMENT_NONE "port sent one event twice";
      assert ghost[id] = EVENT_OPENED "header accepted into a dropped event";
      handle[h].fragment[p] := FRAGMENT_IN;
    end;
  elsif watermark[c].valid & !newer(id, watermark[c].id) then
    -- Late
  elsif newest_open[c].valid & distance(newest_open[c].id, id) > ID_QUARTER
        & distance(newest_open[c].id, id) < ID_HALF then
    -- Late, too far behind the newest opened ID
  else
    out_of_order := newest_open[c].valid & newer(newest_open[c].id, id);
    if handle[n].state = HANDLE_FREE & (!out_of_order | place_allowed(c)) then
      assert ghost[id] != EVENT_OPENED "double open of one event ID";
      assert ghost[id] != EVENT_DROPPED "dropped event reopened";
      ghost[id] := EVENT_OPENED;

      -- Open the event
      undefine handle[n];
      handle[n].state := HANDLE_OPEN;
      handle[n].id := id;
      handle[n].class := c;
      for q: port_t do
        handle[n].fragment[q] := FRAGMENT_NONE;
      end;
      handle[n].fragment[p] := FRAGMENT_IN;
      handle[n].out_of_order := out_of_order;
      handle[n].in_set := false;
      handle[n].retired := false;
      handle[n].watermark_pending := false;
      handle[n].discard := false;
      handle[n].linked := false;
      handle[n].finished := false;

      -- Take a place, or link in order
      if out_of_order then
        free_places := free_places - 1;
        places_held[c] := places_held[c] + 1;
      else
        queue[c].entry[queue[c].count] := n;
        queue[c].count := queue[c].count + 1;
        handle[n].linked := true;
      end;
      advance(newest_open[c], id);
    elsif config[c].lossless then
      -- A retry waits for a release after this decision
      port[p].wake := false;
      port[p].state := PORT_RETRY;
      done := false;
    else
      -- Drop the whole lossy event
      assert ghost[id] = EVENT_NEW "dropping an event that was opened";
      ghost[id] := EVENT_DROPPED;
      advance(watermark[c], id);
    end;
  end;

  if done then
    port[p].state := PORT_IDLE;
    undefine port[p].id;
    undefine port[p].wake;
  end;
end;
end;

ruleset h: handle_t do

-- Out-of-order open reaches the set
rule "set fill"
  handle[h].state != HANDLE_FREE & handle[h].out_of_order & !handle[h].in_set
  & !handle[h].finished
==>
begin
  handle[h].in_set := true;
end;

-- Close commit
rule "commit complete"
  handle[h].state = HANDLE_OPEN
  & (forall p: port_t do handle[h].fragment[p] = FRAGMENT_IN end)
==>
begin
  commit(h, false);
end;

rule "commit timeout"
  handle[h].state = HANDLE_OPEN
==>
begin
  commit(h, true);
end;

-- Retire and move the watermark
rule "watermark update"
  handle[h].state = HANDLE_CLOSED & handle[h].watermark_pending
==>
begin
  handle[h].watermark_pending := false;
  handle[h].retired := true;
  advance(watermark[handle[h].class], handle[h].id);
end;

-- Free the handle once it has left and its close has retired
rule "free handle"
  handle[h].state = HANDLE_CLOSED & handle[h].finished & !handle[h].watermark_pending
==>
begin
  for p: port_t do
    assert handle[h].fragment[p] != FRAGMENT_IN "accepted fragment lost";
  end;
  undefine handle[h];
  handle[h].state := HANDLE_FREE;
  release();
end;

end;

-- Places return to the lane

ruleset c: class_t do
rule "place return"
  places_returning[c] > 0
==>
begin
  places_returning[c] := places_returning[c] - 1;
  places_held[c] := places_held[c] - 1;
  free_places := free_places + 1;
  release();
end;

-- Skip a discarded event in its place
rule "scheduler skip"
  candidate_valid(c)
  & handle[candidate(c)].state = HANDLE_CLOSED
  & handle[candidate(c)].discard
==>
var h: handle_t;
begin
  h := candidate(c);
  unlink(h);
  for p: port_t do
    if handle[h].fragment[p] = FRAGMENT_IN then
      handle[h].fragment[p] := FRAGMENT_RECORDED;
    end;
  end;
  handle[h].finished := true;
end;

-- Offer once the close has moved the watermark and no out-of-order open is in flight
rule "egress send"
  candidate_valid(c)
  & handle[candidate(c)].state = HANDLE_CLOSED
  & !handle[candidate(c)].discard
  & !handle[candidate(c)].watermark_pending
  & !open_in_flight(c)
==>
var h: handle_t;
begin
  h := candidate(c);
  if last_emitted[c].valid then
    assert newer(handle[h].id, last_emitted[c].id) "ID order broken at the destination";
  end;
  last_emitted[c].valid := true;
  last_emitted[c].id := handle[h].id;

  unlink(h);
  for p: port_t do
    if handle[h].fragment[p] = FRAGMENT_IN then
      handle[h].fragment[p] := FRAGMENT_OUT;
    end;
  end;
  handle[h].finished := true;
end;
end;

-- Invariants

invariant "places balance"
  free_places + places_held[0] + places_held[1] = PLACE_COUNT
  & forall c: class_t do places_held[c] = place_count(c) end;

invariant "lossless class keeps a place"
  forall c: class_t do
    (config[c].lossless & places_held[c] = 0)
    -> free_places >= 1
  end;

invariant "linked queues ascend"
  forall c: class_t do
    forall i: queue_index_t do
      i + 1 < queue[c].count
      -> newer(handle[queue[c].entry[i + 1]].id, handle[queue[c].entry[i]].id)
    end
  end;

invariant "queued events are in use"
  forall h: handle_t do
    handle[h].state != HANDLE_FREE
    | forall c: class_t do
        forall i: queue_index_t do i < queue[c].count -> queue[c].entry[i] != h end
      end
  end;

invariant "one table entry per event"
  forall h: handle_t do
    forall k: handle_t do
      (h != k & handle[h].state != HANDLE_FREE & handle[k].state != HANDLE_FREE)
      -> handle[h].id != handle[k].id
    end
  end;

invariant "a sleeping port has a release to come"
  forall p: port_t do
    (port[p].state = PORT_RETRY & !port[p].wake)
    -> ((exists h: handle_t do handle[h].state != HANDLE_FREE end)
        | places_returning[0] > 0 | places_returning[1] > 0)
  end;

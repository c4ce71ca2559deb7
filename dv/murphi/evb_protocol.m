-- Event table message protocol

const
  PORT_COUNT: 2;
  HANDLE_COUNT: 2;
  CLASS_COUNT: 2;
  ID_COUNT: 8;
  ID_HALF: 4;
  ID_QUARTER: 2;
  ID_WINDOW: 1;
  ID_LIVE_SPAN: 2;
  ID_SEND_SPAN: 1;
  ID_EXPIRY_SPAN: 2;
  WAY_COUNT: 2;
  FIFO_DEPTH: 1;
  SHARE_POOL: 3;
  BURST_LIMIT: 2;
  CLASS_SETUP: 0;

type
  port_t: scalarset(PORT_COUNT);
  handle_t: scalarset(HANDLE_COUNT);
  way_index_t: 0..WAY_COUNT-1;
  queue_index_t: 0..HANDLE_COUNT-1;
  class_t: 0..CLASS_COUNT-1;
  id_t: 0..ID_COUNT-1;
  share_t: 0..SHARE_POOL;
  fifo_index_t: 0..FIFO_DEPTH-1;
  fifo_count_t: 0..FIFO_DEPTH;
  queue_count_t: 0..HANDLE_COUNT;
  burst_t: 0..BURST_LIMIT;

  mode_t: enum {TRIGGER_DRIVEN, DATA_DRIVEN};
  way_state_t: enum {WAY_FREE, WAY_OPEN, WAY_TOMB};
  reason_t: enum {CLOSE_COMPLETE, CLOSE_TIMEOUT};
  handle_state_t: enum {HANDLE_FREE, HANDLE_OPEN, HANDLE_CLOSED};
  fragment_state_t: enum {FRAGMENT_NONE, FRAGMENT_OPEN, FRAGMENT_IN, FRAGMENT_LATE, FRAGMENT_OUT};
  port_state_t: enum {PORT_IDLE, PORT_LOOKUP, PORT_RETRY, PORT_FRAGMENT};
  response_t: enum {RESPONSE_ACCEPT, RESPONSE_RETRY, RESPONSE_LATE, RESPONSE_ORPHAN,
                    RESPONSE_DUPLICATE, RESPONSE_EVENT_DROPPED, RESPONSE_WAIT,
                    RESPONSE_OUT_OF_WINDOW};

  class_config_t: record
    enabled: boolean;
    lossless: boolean;
    id_ordered: boolean;
    discard_on_timeout: boolean;
  end;

  port_rec_t: record
    state: port_state_t;
    id: id_t;
    class: class_t;
    handle: handle_t;
    wake: boolean;
    expired: boolean;
    agreement: boolean;
    corrupt: boolean;
  end;

  header_mark_t: record
    valid: boolean;
    id: id_t;
    port: port_t;
  end;

  descriptor_t: record
    valid: boolean;
    id: id_t;
  end;

  handle_rec_t: record
    state: handle_state_t;
    id: id_t;
    class: class_t;
    seen: array [port_t] of boolean;
    done: array [port_t] of boolean;
    fragment: array [port_t] of fragment_state_t;
    late_walk: array [port_t] of boolean;
    discard: boolean;
    linked: boolean;
    finished: boolean;
    walk_pending: boolean;
    way: way_index_t;
  end;

  expiry_t: record
    valid: boolean;
    id: id_t;
  end;

  way_t: record
    state: way_state_t;
    id: id_t;
    class: class_t;
    handle: handle_t;
  end;

  id_register_t: record
    valid: boolean;
    id: id_t;
  end;

  accept_t: record
    id: id_t;
    class: class_t;
  end;

  queue_t: record
    count: queue_count_t;
    entry: array [queue_index_t] of handle_t;
  end;

  ghost_event_t: record
    opened: boolean;
    closed: boolean;
    dropped: boolean;
  end;

var
  mode: mode_t;
  config: array [class_t] of class_config_t;

  source_valid: boolean;
  newest: id_t;
  burst: burst_t;
  class_of: array [id_t] of class_t;
  fifo: array [fifo_index_t] of accept_t;
  fifo_count: fifo_count_t;

  port: array [port_t] of port_rec_t;
  handle: array [handle_t] of handle_rec_t;
  descriptor: array [handle_t] of array [port_t] of descriptor_t;
  expiry: array [handle_t] of expiry_t;
  way: array [way_index_t] of way_t;
  watermark: array [class_t] of id_register_t;
  newest_open: array [class_t] of id_register_t;
  newest_accepted: array [class_t] of id_register_t;
  newest_processed: id_register_t;
  newest_id: id_register_t;
  candidate: header_mark_t;
  free_shares: array [class_t] of share_t;

  queue: array [class_t] of queue_t;
  last_emitted: array [class_t] of id_register_t;

  ghost: array [id_t] of ghost_event_t;
  faulty_port: header_mark_t;
  candidate_corrupt: boolean;
  first_ids: boolean;

-- Serial arithmetic on event IDs

function distance(a: id_t; b: id_t): id_t;
begin
  return (a + ID_COUNT - b) % ID_COUNT;
end;

function newer(a: id_t; b: id_t): boolean;
begin
  return distance(a, b) > 0 & distance(a, b) < ID_HALF;
end;

function live(x: id_t): boolean;
begin
  return distance((newest + 1) % ID_COUNT, x) <= ID_LIVE_SPAN;
end;

function within_window(a: id_t; b: id_t): boolean;
begin
  return distance(a, b) <= ID_WINDOW | distance(b, a) <= ID_WINDOW;
end;

function beyond_window(id: id_t): boolean;
begin
  return newest_id.valid & newer(id, newest_id.id) & distance(id, newest_id.id) > ID_WINDOW;
end;

-- Confirm the candidate from another port, as every class expects both ports

function confirms(id: id_t; p: port_t): boolean;
begin
  return candidate.valid & candidate.port != p & within_window(id, candidate.id)
       & (!newest_id.valid | !newer(id, newest_id.id) | distance(id, newest_id.id) <= ID_QUARTER);
end;

-- Wake every port retrying for space

procedure release();
begin
  for p: port_t do
    if port[p].state = PORT_RETRY & !port[p].agreement then
      port[p].wake := true;
    end;
  end;
end;

-- Wake every port waiting for agreement

procedure wake_waiting();
begin
  for p: port_t do
    if port[p].state = PORT_RETRY & port[p].agreement then
      port[p].wake := true;
    end;
  end;
end;

-- Clear a register that has left the live span, the scaled 2^30 rule

procedure forget(var r: id_register_t; n: id_t);
begin
  if r.valid & distance(n, r.id) > ID_LIVE_SPAN then
    r.valid := false;
    undefine r.id;
  end;
end;

procedure advance(var r: id_register_t; id: id_t);
begin
  if !r.valid | newer(id, r.id) then
    r.valid := true;
    r.id := id;
  end;
end;

-- Move the newest ID and clear what it leaves behind

procedure move_newest(id: id_t);
begin
  if !newest_id.valid | newer(id, newest_id.id) then
    newest_id.valid := true;
    newest_id.id := id;
    for d: class_t do
      forget(watermark[d], id);
      forget(newest_open[d], id);
      forget(newest_accepted[d], id);
    end;
    forget(newest_processed, id);

    -- Force the expiry of a tombstone half the ID space behind
    for w: way_index_t do
      if way[w].state = WAY_TOMB & distance(id, way[w].id) >= ID_HALF then
        way[w].state := WAY_FREE;
        undefine way[w].id;
        undefine way[w].class;
      end;
    end;
    first_ids := false;
  end;

  -- Drop a candidate that the newest ID has passed
  if candidate.valid & !newer(candidate.id, newest_id.id) then
    candidate.valid := false;
    undefine candidate.id;
    undefine candidate.port;
    undefine candidate_corrupt;
  end;

  -- End the wait for agreement
  wake_waiting();
end;

-- Admission checks

function handles_in_use(c: class_t): queue_count_t;
var n: queue_count_t;
begin
  n := 0;
  for h: handle_t do
    if handle[h].state != HANDLE_FREE & handle[h].class = c then
      n := n + 1;
    end;
  end;
  return n;
end;

function free_handle_count(): queue_count_t;
var n: queue_count_t;
begin
  n := 0;
  for h: handle_t do
    if handle[h].state = HANDLE_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function reserved_for_others(c: class_t): queue_count_t;
var n: queue_count_t;
begin
  n := 0;
  for d: class_t do
    if d != c & config[d].enabled & config[d].lossless & handles_in_use(d) = 0 then
      n := n + 1;
    end;
  end;
  return n;
end;

function admissible(c: class_t): boolean;
begin
  return free_handle_count() > reserved_for_others(c)
       & (exists w: way_index_t do way[w].state != WAY_OPEN end)
       & free_shares[c] >= PORT_COUNT;
end;

-- Lookup of the open events and tombstones

function covers(r: id_register_t; id: id_t): boolean;
begin
  return r.valid & (r.id = id | newer(r.id, id));
end;

function hit_open(id: id_t): boolean;
begin
  return exists w: way_index_t do way[w].state = WAY_OPEN & way[w].id = id end;
end;

function open_way(id: id_t): way_index_t;
begin
  for w: way_index_t do
    if way[w].state = WAY_OPEN & way[w].id = id then
      return w;
    end;
  end;
  error "no open way holds the ID";
end;

function hit_tomb(id: id_t): boolean;
begin
  return exists w: way_index_t do way[w].state = WAY_TOMB & way[w].id = id end;
end;

-- Pick the first free way, else the first tombstone

function choose_way(id: id_t): way_index_t;
begin
  assert !hit_open(id) & !hit_tomb(id) "open or drop of an ID that a way holds";
  for w: way_index_t do
    if way[w].state = WAY_FREE then
      return w;
    end;
  end;
  for w: way_index_t do
    if way[w].state = WAY_TOMB then
      return w;
    end;
  end;
  error "no way for the open";
end;

-- Open an event

procedure open_event(id: id_t; c: class_t; h: handle_t);
var w: way_index_t;
begin
  assert !ghost[id].opened "double open of one event ID";
  assert !ghost[id].dropped "dropped event reopened";
  ghost[id].opened := true;

  assert handle[h].state = HANDLE_FREE "open of a handle in use";

  -- Take a way
  w := choose_way(id);
  way[w].state := WAY_OPEN;
  way[w].id := id;
  way[w].class := c;
  way[w].handle := h;
  handle[h].way := w;

  -- Set up the handle record
  handle[h].state := HANDLE_OPEN;
  handle[h].id := id;
  handle[h].class := c;
  for p: port_t do
    handle[h].seen[p] := false;
    handle[h].done[p] := false;
    handle[h].fragment[p] := FRAGMENT_NONE;
    handle[h].late_walk[p] := false;
  end;
  handle[h].discard := false;
  handle[h].linked := false;
  handle[h].finished := false;
  handle[h].walk_pending := false;

  -- Reserve one share per expected port
  free_shares[c] := free_shares[c] - PORT_COUNT;

  -- Link an ID-ordered event at open
  if config[c].id_ordered then
    queue[c].entry[queue[c].count] := h;
    queue[c].count := queue[c].count + 1;
    handle[h].linked := true;
  end;
end;

-- Drop a whole event of a lossy class at open

procedure drop_event(id: id_t; c: class_t);
var w: way_index_t;
begin
  assert !ghost[id].opened "dropping an event that was opened";
  ghost[id].dropped := true;
  ghost[id].closed := true;

  -- Write a tombstone only where a way is not open
  if exists x: way_index_t do way[x].state != WAY_OPEN end then
    w := choose_way(id);
    way[w].state := WAY_TOMB;
    way[w].id := id;
    way[w].class := c;
    undefine way[w].handle;
  end;
  advance(watermark[c], id);
end;

-- Close commit of one handle

procedure commit(h: handle_t; reason: reason_t);
var c: class_t; w: way_index_t;
begin
  c := handle[h].class;
  handle[h].state := HANDLE_CLOSED;
  ghost[handle[h].id].closed := true;

  -- Capture the received mask
  for p: port_t do
    if handle[h].done[p] then
      assert handle[h].fragment[p] = FRAGMENT_OPEN "done flag without an open fragment";
      handle[h].fragment[p] := FRAGMENT_IN;
    end;
  end;

  -- Return the shares of expected ports never seen
  for p: port_t do
    if !handle[h].seen[p] then
      free_shares[c] := free_shares[c] + 1;
    end;
  end;

  -- Retire the way to a tombstone with the watermark update
  w := handle[h].way;
  assert way[w].state = WAY_OPEN & way[w].handle = h "commit of a handle the way does not hold";
  way[w].state := WAY_TOMB;
  undefine way[w].handle;
  advance(watermark[c], handle[h].id);

  -- Hand the event on
  if reason = CLOSE_TIMEOUT & config[c].discard_on_timeout then
    handle[h].discard := true;
    handle[h].walk_pending := true;
  elsif !config[c].id_ordered then
    queue[c].entry[queue[c].count] := h;
    queue[c].count := queue[c].count + 1;
    handle[h].linked := true;
  end;
  release();
end;

-- Unlink the head of a queue

procedure pop(c: class_t);
begin
  handle[queue[c].entry[0]].linked := false;
  for i: queue_index_t do
    if i + 1 < queue[c].count then
      queue[c].entry[i] := queue[c].entry[i + 1];
    end;
  end;
  queue[c].count := queue[c].count - 1;
  undefine queue[c].entry[queue[c].count];
end;

-- Return a fragment's share when its cells are freed

procedure retire_fragment(h: handle_t; p: port_t; expected: fragment_state_t);
begin
  assert handle[h].fragment[p] = expected "fragment retired from an unexpected state";
  assert descriptor[h][p].valid & descriptor[h][p].id = handle[h].id
         "descriptor belongs to another event";
  handle[h].fragment[p] := FRAGMENT_OUT;
  undefine descriptor[h][p];
  descriptor[h][p].valid := false;
  free_shares[handle[h].class] := free_shares[handle[h].class] + 1;
  release();
end;

-- Reset to a clean run

procedure clear_run();
begin
  for c: class_t do
    watermark[c].valid := false;
    undefine watermark[c].id;
    newest_open[c].valid := false;
    undefine newest_open[c].id;
    newest_accepted[c].valid := false;
    undefine newest_accepted[c].id;
    last_emitted[c].valid := false;
    undefine last_emitted[c].id;
  end;
  newest_processed.valid := false;
  undefine newest_processed.id;
  newest_id.valid := false;
  undefine newest_id.id;
  undefine candidate;
  candidate.valid := false;
  undefine candidate_corrupt;
  undefine faulty_port;
  faulty_port.valid := false;
  first_ids := true;
  for w: way_index_t do
    way[w].state := WAY_FREE;
    undefine way[w].id;
    undefine way[w].class;
    undefine way[w].handle;
  end;
  source_valid := false;
  undefine newest;
  burst := 0;
  undefine class_of;
  undefine ghost;
end;

-- Idle handle record

procedure clear_handle(h: handle_t);
begin
  undefine handle[h];
  handle[h].state := HANDLE_FREE;
end;

-- Drained block

function drained(): boolean;
begin
  return fifo_count = 0
       & (forall h: handle_t do handle[h].state = HANDLE_FREE & !expiry[h].valid end)
       & (forall p: port_t do port[p].state = PORT_IDLE end);
end;

-- Shares held per class

function ledger_total(c: class_t): 0..SHARE_POOL * 4;
var n: 0..SHARE_POOL * 4;
begin
  n := free_shares[c];
  for h: handle_t do
    if handle[h].state != HANDLE_FREE & handle[h].class = c then
      for p: port_t do
        if handle[h].state = HANDLE_OPEN & !handle[h].seen[p] then
          n := n + 1;
        end;
        if handle[h].fragment[p] = FRAGMENT_OPEN
           | handle[h].fragment[p] = FRAGMENT_IN
           | handle[h].fragment[p] = FRAGMENT_LATE then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

-- Configurations

-- Each class setup is checked in a run of its own, which the run script selects
ruleset selected_mode: mode_t do
startstate "configure"
var lossy_class: boolean;
begin
  lossy_class := CLASS_SETUP = 1;
  mode := selected_mode;
  config[0].enabled := true;
  config[0].lossless := true;
  config[0].id_ordered := !lossy_class;
  config[0].discard_on_timeout := !lossy_class;
  config[1].enabled := lossy_class;
  config[1].lossless := false;
  config[1].id_ordered := false;
  config[1].discard_on_timeout := false;

  for c: class_t do
    free_shares[c] := SHARE_POOL;
    queue[c].count := 0;
    undefine queue[c].entry;
  end;
  fifo_count := 0;
  undefine fifo;
  for p: port_t do
    undefine port[p];
    port[p].state := PORT_IDLE;
  end;
  for h: handle_t do
    undefine handle[h];
    handle[h].state := HANDLE_FREE;
    expiry[h].valid := false;
    undefine expiry[h].id;
    for p: port_t do
      descriptor[h][p].valid := false;
      undefine descriptor[h][p].id;
    end;
  end;
  clear_run();
end;
end;

-- Start of run, accepted only while drained

rule "start of run"
  drained() & source_valid
==>
begin
  clear_run();
end;

-- Issue the next event ID, once no tombstone or corrupted header holds it

ruleset c: class_t do
rule "issue event"
  config[c].enabled
  & (burst < BURST_LIMIT | drained())
  & (mode = DATA_DRIVEN | fifo_count < FIFO_DEPTH)
  & (!source_valid | !hit_tomb((newest + 1) % ID_COUNT))
  & (forall p: port_t do port[p].state = PORT_IDLE | !port[p].corrupt end)
  & (!source_valid | !newest_id.valid
     | distance((newest + 1) % ID_COUNT, newest_id.id) <= ID_QUARTER)
  & (!source_valid
     | ((forall h: handle_t do handle[h].state = HANDLE_FREE | live(handle[h].id) end)
        & (forall p: port_t do port[p].state = PORT_IDLE | live(port[p].id) end)
        & (forall i: fifo_index_t do i >= fifo_count | live(fifo[i].id) end)))
==>
var n: id_t;
begin
  if source_valid then
    n := (newest + 1) % ID_COUNT;
  else
    n := 0;
  end;
  source_valid := true;
  newest := n;
  if distance(n, 0) > ID_WINDOW then
    first_ids := false;
  end;
  if drained() then
    burst := 1;
  else
    burst := burst + 1;
  end;
  class_of[n] := c;

  -- Forget the event leaving the live span
  undefine class_of[(n + ID_COUNT - ID_SEND_SPAN) % ID_COUNT];
  undefine ghost[(n + ID_COUNT - ID_LIVE_SPAN - 1) % ID_COUNT];
  ghost[n].opened := false;
  ghost[n].closed := false;
  ghost[n].dropped := false;

  -- Clear the order checks that leave the live span
  for d: class_t do
    if last_emitted[d].valid & !live(last_emitted[d].id) then
      last_emitted[d].valid := false;
      undefine last_emitted[d].id;
    end;
  end;

  -- Queue the trigger accept
  if mode = TRIGGER_DRIVEN then
    fifo[fifo_count].id := n;
    fifo[fifo_count].class := c;
    fifo_count := fifo_count + 1;
  end;
end;
end;

-- Port sends a header for the newest event

ruleset p: port_t; back: 0..ID_SEND_SPAN-1 do
rule "port header"
  source_valid
  & port[p].state = PORT_IDLE
  & !isundefined(class_of[(newest + ID_COUNT - back) % ID_COUNT])
==>
var id: id_t;
begin
  id := (newest + ID_COUNT - back) % ID_COUNT;
  port[p].state := PORT_LOOKUP;
  port[p].id := id;
  port[p].class := class_of[id];
  port[p].expired := false;
  port[p].corrupt := false;
  undefine port[p].wake;
  port[p].agreement := false;
end;
end;

-- One faulty port sends a header whose ID no real event has, beyond the window

-- The newest ID moves no further than the newest issued ID, so the corrupted ID stays beyond the window.
ruleset p: port_t; c: class_t do
rule "port corrupted header"
  mode = DATA_DRIVEN & source_valid & config[c].enabled & !config[1].enabled
  & port[p].state = PORT_IDLE
  & (!faulty_port.valid | faulty_port.port = p)
  & (newest_id.valid -> distance(newest, newest_id.id) <= ID_WINDOW)
  & (!newest_id.valid -> first_ids)
==>
begin
  faulty_port.valid := true;
  faulty_port.port := p;
  port[p].state := PORT_LOOKUP;
  port[p].id := (newest + ID_WINDOW + 1) % ID_COUNT;
  port[p].class := c;
  port[p].expired := false;
  port[p].corrupt := true;
  undefine port[p].wake;
  port[p].agreement := false;
end;
end;

-- Port re-sends a header after a retry

ruleset p: port_t do
rule "port retry wake"
  port[p].state = PORT_RETRY & port[p].wake
==>
begin
  port[p].state := PORT_LOOKUP;
  undefine port[p].wake;
end;

-- The wait is timed from the first answer, so a re-send does not restart it.
-- A corrupted header judged after the wait sets the newest ID unchecked, so it is left out.
rule "port orphan wait limit"
  port[p].state = PORT_RETRY & !port[p].expired
  & (mode = TRIGGER_DRIVEN | (port[p].agreement & !port[p].corrupt))
==>
begin
  port[p].state := PORT_LOOKUP;
  port[p].expired := true;
  undefine port[p].wake;
end;

-- Port closes its fragment with a descriptor write and a done flag write

rule "port close"
  port[p].state = PORT_FRAGMENT
==>
var h: handle_t;
begin
  h := port[p].handle;
  assert handle[h].state != HANDLE_FREE "close reached a free handle";
  assert handle[h].id = port[p].id "close reached a reopened handle";
  assert handle[h].seen[p] & !handle[h].done[p] "close from a port not accepted";
  assert handle[h].fragment[p] = FRAGMENT_OPEN "close of a fragment not open";
  assert !descriptor[h][p].valid "descriptor overwritten while in use";

  descriptor[h][p].valid := true;
  descriptor[h][p].id := port[p].id;
  handle[h].done[p] := true;
  if handle[h].state = HANDLE_CLOSED then
    handle[h].fragment[p] := FRAGMENT_LATE;
    handle[h].late_walk[p] := true;
  end;

  port[p].state := PORT_IDLE;
  undefine port[p].id;
  undefine port[p].class;
  undefine port[p].handle;
  undefine port[p].expired;
  undefine port[p].wake;
  undefine port[p].corrupt;
end;
end;

-- ID lane, header slot

ruleset p: port_t; n: handle_t do
rule "lane header"
  port[p].state = PORT_LOOKUP
  & (handle[n].state = HANDLE_FREE | free_handle_count() = 0)
==>
var id: id_t; c: class_t; h: handle_t; response: response_t; judged: boolean; confirming: boolean;
    marks_before: array [class_t] of id_register_t; ways_before: array [way_index_t] of way_t;
    newest_before: id_register_t;
begin
  id := port[p].id;
  c := port[p].class;
  marks_before := watermark;
  ways_before := way;
  newest_before := newest_id;
  confirming := !hit_open(id) & !hit_tomb(id) & (!newest_id.valid | beyond_window(id)) & confirms(id, p);

  if port[p].corrupt then
    assert !hit_open(id) & !hit_tomb(id) "corrupted ID held by the table";
  end;

  if hit_open(id) then
    h := way[open_way(id)].handle;
    assert handle[h].state = HANDLE_OPEN "table entry points at a handle not open";
    assert handle[h].id = id "table entry and handle disagree";
    if handle[h].seen[p] then
      response := RESPONSE_DUPLICATE;
    else
      handle[h].seen[p] := true;
      handle[h].fragment[p] := FRAGMENT_OPEN;
      response := RESPONSE_ACCEPT;
    end;
  elsif hit_tomb(id) then
    assert ghost[id].closed "header of a new event dropped by the tombstone of an earlier use of its ID";
    -- Late and refused fragments end alike, so the tombstone keeps no close reason
    response := RESPONSE_LATE;
  elsif mode = DATA_DRIVEN & !newest_id.valid & !port[p].expired & !confirms(id, p) then
    response := RESPONSE_WAIT;
  elsif mode = DATA_DRIVEN & beyond_window(id) & !confirms(id, p) then
    response := RESPONSE_OUT_OF_WINDOW;
  elsif port[p].corrupt then
    error "corrupted header judged";
  elsif covers(watermark[c], id) then
    response := RESPONSE_LATE;
  elsif mode = TRIGGER_DRIVEN then
    if (!newest_processed.valid | newer(id, newest_processed.id)) & !port[p].expired then
      response := RESPONSE_RETRY;
    else
      response := RESPONSE_ORPHAN;
    end;
  elsif config[c].id_ordered & newest_open[c].valid & newer(newest_open[c].id, id) then
    response := RESPONSE_LATE;
  elsif admissible(c) then
    h := n;
    open_event(id, c, h);
    handle[h].seen[p] := true;
    handle[h].fragment[p] := FRAGMENT_OPEN;
    advance(newest_open[c], id);
    response := RESPONSE_ACCEPT;
  elsif config[c].lossless then
    response := RESPONSE_RETRY;
  else
    drop_event(id, c);
    response := RESPONSE_EVENT_DROPPED;
  end;

  -- Move the newest ID by a judged data-driven header
  judged := mode = DATA_DRIVEN & response != RESPONSE_WAIT & response != RESPONSE_OUT_OF_WINDOW;
  if judged then
    if confirming then
      candidate.valid := false;
      undefine candidate.id;
      undefine candidate.port;
      undefine candidate_corrupt;
    end;
    move_newest(id);
  end;

  -- Hold the header as the candidate until another port agrees
  if response = RESPONSE_WAIT then
    if !(candidate.valid & candidate.port = p & candidate.id = id) then
      wake_waiting();
    end;
    candidate.valid := true;
    candidate.id := id;
    candidate.port := p;
    candidate_corrupt := port[p].corrupt;
  end;

  -- Make an out-of-window header the jump candidate
  if response = RESPONSE_OUT_OF_WINDOW & newest_id.valid then
    if !port[p].corrupt then
      assert !(candidate.valid & !candidate_corrupt & candidate.port != p
               & within_window(id, candidate.id))
             "a real jump cost out-of-window fragments from two ports";
    end;
    candidate.valid := true;
    candidate.id := id;
    candidate.port := p;
    candidate_corrupt := port[p].corrupt;
  end;

  -- Check that a corrupted header moved nothing
  if port[p].corrupt then
    assert newest_id = newest_before "corrupted header moved the newest ID";
    assert watermark = marks_before "corrupted header moved a watermark";
    assert way = ways_before "corrupted header changed a remembered event";
  end;

  -- Respond to the port
  switch response
  case RESPONSE_ACCEPT:
    assert !ghost[id].dropped "header accepted into a dropped event";
    port[p].handle := h;
    port[p].state := PORT_FRAGMENT;
    undefine port[p].agreement;
  case RESPONSE_RETRY, RESPONSE_WAIT:
    -- A retry waits for a release after this decision, not after the response arrives
    port[p].wake := false;
    port[p].agreement := response = RESPONSE_WAIT;
    port[p].state := PORT_RETRY;
  else
    port[p].state := PORT_IDLE;
    undefine port[p].id;
    undefine port[p].class;
    undefine port[p].expired;
    undefine port[p].wake;
    undefine port[p].corrupt;
    undefine port[p].agreement;
  end;
end;
end;

-- ID lane, accept slot

ruleset n: handle_t do
rule "lane accept"
  mode = TRIGGER_DRIVEN & fifo_count > 0
  & (handle[n].state = HANDLE_FREE | free_handle_count() = 0)
  & (admissible(fifo[0].class) | !config[fifo[0].class].lossless
     | (newest_accepted[fifo[0].class].valid
        & !newer(fifo[0].id, newest_accepted[fifo[0].class].id))
     | hit_open(fifo[0].id) | hit_tomb(fifo[0].id))
==>
var id: id_t; c: class_t;
begin
  id := fifo[0].id;
  c := fifo[0].class;
  if newest_accepted[c].valid & !newer(id, newest_accepted[c].id) then
    -- Rejected and recorded
  elsif hit_open(id) | hit_tomb(id) then
    -- Rejected and recorded, which the accept of a new event must never meet
    error "accept of a new event rejected by an open or remembered event";
  elsif admissible(c) then
    open_event(id, c, n);
    advance(newest_accepted[c], id);
  else
    drop_event(id, c);
  end;
  advance(newest_processed, id);
  move_newest(id);
  release();

  -- Pop the trigger FIFO
  for i: fifo_index_t do
    if i + 1 < fifo_count then
      fifo[i] := fifo[i + 1];
    end;
  end;
  fifo_count := fifo_count - 1;
  undefine fifo[fifo_count];
end;
end;

-- Tombstone expiry, allowed once the newest ID is more than 1 past it and forced before its ID returns

ruleset w: way_index_t do
rule "expire tombstone"
  way[w].state = WAY_TOMB & newest_id.valid & distance(newest_id.id, way[w].id) > ID_EXPIRY_SPAN
==>
begin
  way[w].state := WAY_FREE;
  undefine way[w].id;
  undefine way[w].class;
end;
end;

-- Timeout scanner and close commit

ruleset h: handle_t do
rule "scanner expiry"
  handle[h].state = HANDLE_OPEN & !expiry[h].valid
==>
begin
  expiry[h].valid := true;
  expiry[h].id := handle[h].id;
end;

rule "commit expiry"
  expiry[h].valid
==>
begin
  if handle[h].state = HANDLE_OPEN then
    assert handle[h].id = expiry[h].id "stale expiry matched a reopened handle";
    commit(h, CLOSE_TIMEOUT);
  end;
  expiry[h].valid := false;
  undefine expiry[h].id;
end;

rule "commit complete"
  handle[h].state = HANDLE_OPEN
  & (forall p: port_t do handle[h].done[p] end)
==>
begin
  commit(h, CLOSE_COMPLETE);
end;

-- Walker

rule "walker discard"
  handle[h].state = HANDLE_CLOSED & handle[h].walk_pending
==>
begin
  assert handle[h].state = HANDLE_CLOSED & handle[h].discard "walk of an event not discarded";
  for p: port_t do
    if handle[h].fragment[p] = FRAGMENT_IN then
      retire_fragment(h, p, FRAGMENT_IN);
    end;
  end;
  handle[h].walk_pending := false;
  handle[h].finished := true;
end;

ruleset p: port_t do
rule "walker late fragment"
  handle[h].state != HANDLE_FREE & handle[h].late_walk[p]
==>
begin
  retire_fragment(h, p, FRAGMENT_LATE);
  handle[h].late_walk[p] := false;
end;
end;

-- Handle free

rule "free handle"
  handle[h].state = HANDLE_CLOSED
  & handle[h].finished
  & !handle[h].linked
  & !expiry[h].valid
  & (forall p: port_t do
       handle[h].fragment[p] != FRAGMENT_OPEN & !handle[h].late_walk[p]
     end)
==>
begin
  for p: port_t do
    assert handle[h].fragment[p] = FRAGMENT_NONE | handle[h].fragment[p] = FRAGMENT_OUT
           "handle freed with a fragment not yet emitted or recorded";
    assert handle[h].seen[p] = (handle[h].fragment[p] = FRAGMENT_OUT)
           "accepted fragment lost";
  end;
  clear_handle(h);
  release();
end;
end;

-- Scheduler and egress

ruleset c: class_t do
rule "scheduler skip discarded head"
  queue[c].count > 0 & handle[queue[c].entry[0]].discard
==>
begin
  pop(c);
end;

rule "egress send head"
  queue[c].count > 0
  & handle[queue[c].entry[0]].state = HANDLE_CLOSED
  & !handle[queue[c].entry[0]].discard
==>
var h: handle_t;
begin
  h := queue[c].entry[0];
  pop(c);

  -- Check ID order per destination
  if config[c].id_ordered then
    if last_emitted[c].valid then
      assert newer(handle[h].id, last_emitted[c].id) "ID order broken at the destination";
    end;
    last_emitted[c].valid := true;
    last_emitted[c].id := handle[h].id;
  end;

  -- Emit the received fragments and free their cells
  for p: port_t do
    if handle[h].fragment[p] = FRAGMENT_IN then
      retire_fragment(h, p, FRAGMENT_IN);
    end;
  end;
  handle[h].finished := true;
end;
end;

-- Invariants

invariant "one table entry per open handle"
  forall h: handle_t do
    handle[h].state = HANDLE_OPEN
    -> (way[handle[h].way].state = WAY_OPEN
        & way[handle[h].way].handle = h
        & way[handle[h].way].id = handle[h].id)
  end;

invariant "one ID in one way"
  forall v: way_index_t do
    forall w: way_index_t do
      (v < w & way[v].state != WAY_FREE & way[w].state != WAY_FREE) -> way[v].id != way[w].id
    end
  end;

invariant "share ledger balances"
  forall c: class_t do ledger_total(c) = SHARE_POOL end;

invariant "ID-ordered queues ascend"
  forall c: class_t do
    config[c].id_ordered
    -> forall i: queue_index_t do
         i + 1 < queue[c].count
         -> newer(handle[queue[c].entry[i + 1]].id, handle[queue[c].entry[i]].id)
       end
  end;

invariant "linked handles are in use"
  forall c: class_t do
    forall i: queue_index_t do
      i < queue[c].count
      -> (handle[queue[c].entry[i]].state != HANDLE_FREE
          & handle[queue[c].entry[i]].linked
          & handle[queue[c].entry[i]].class = c)
    end
  end;

-- Event table ID lane, cycle by cycle

const
  PORT_COUNT: 2;
  HANDLE_COUNT: 2;
  EVENT_COUNT: 3;
  SHARE_POOL: 4;
  ID_WINDOW: 1;

type
  port_t: 0..PORT_COUNT-1;
  handle_t: 0..HANDLE_COUNT-1;
  id_t: 0..EVENT_COUNT-1;
  cursor_t: -1..EVENT_COUNT-1;
  accept_cursor_t: 0..EVENT_COUNT;
  share_t: 0..SHARE_POOL;
  mask_t: 0..3;
  stage_t: 1..4;

  mode_t: enum {TRIGGER_DRIVEN, DATA_DRIVEN};
  slot_t: enum {SLOT_ACCEPT, SLOT_HEADER};
  way_state_t: enum {WAY_FREE, WAY_OPEN, WAY_TOMB};
  hit_t: enum {HIT_NONE, HIT_OPEN, HIT_TOMB};
  result_t: enum {RESULT_ACCEPT, RESULT_OPEN, RESULT_DUPLICATE, RESULT_LATE,
                  RESULT_RETRY, RESULT_ORPHAN, RESULT_REJECT, RESULT_HOLD,
                  RESULT_DROP, RESULT_REFUSED, RESULT_WAIT, RESULT_OUT_OF_WINDOW};
  port_state_t: enum {PORT_IDLE, PORT_LOOKUP, PORT_FRAGMENT};
  event_state_t: enum {EVENT_NONE, EVENT_OPEN, EVENT_CLOSED, EVENT_DROPPED};

  op_t: record
    valid: boolean;
    port: port_t;
    id: id_t;
    tag_valid: boolean;
    tag: id_t;
    hit: hit_t;
    tomb_dropped: boolean;
    handle: handle_t;
    result: result_t;
    in_way: boolean;
    released: boolean;
    forgotten: boolean;
    forgotten_dropped: boolean;
    close_race: boolean;
  end;

  table_t: record
    way_state: way_state_t;
    way_tag_valid: boolean;
    way_tag: id_t;
    way_dropped: boolean;
    way_handle: handle_t;
    cam_valid: boolean;
    cam_id: id_t;
    cam_handle: handle_t;
  end;

  register_t: record
    valid: boolean;
    id: id_t;
  end;

  header_mark_t: record
    valid: boolean;
    id: id_t;
    port: port_t;
  end;

  port_rec_t: record
    state: port_state_t;
    cursor: cursor_t;
    id: id_t;
    handle: handle_t;
  end;

  reference_event_t: record
    state: event_state_t;
    handle: handle_t;
    seen: array [port_t] of boolean;
    received: array [port_t] of boolean;
  end;

var
  mode: mode_t;
  lossless: boolean;

  -- Pipeline registers
  lane: array [slot_t] of array [stage_t] of op_t;

  -- Tables of the design
  tag_ram_valid: boolean;
  tag_ram: id_t;
  way_state: way_state_t;
  way_dropped: boolean;
  way_handle: handle_t;
  cam_valid: boolean;
  cam_id: id_t;
  cam_handle: handle_t;
  seen_ram: array [handle_t] of array [port_t] of boolean;
  event_id: array [handle_t] of id_t;
  handle_used: array [handle_t] of boolean;
  closed: array [handle_t] of boolean;
  done: array [handle_t] of array [port_t] of boolean;
  capture_pending: array [handle_t] of boolean;
  captured: array [handle_t] of boolean;
  received: array [handle_t] of array [port_t] of boolean;
  ledger: share_t;
  watermark: register_t;
  newest_open: register_t;
  newest_accepted: register_t;
  newest_processed: register_t;

  -- Window registers, written in stage 4 in reference order
  newest_id: register_t;
  candidate: header_mark_t;

  -- Sources
  port: array [port_t] of port_rec_t;
  next_accept: accept_cursor_t;

  -- Atomic reference
  reference: array [id_t] of reference_event_t;
  reference_ledger: share_t;
  reference_watermark: register_t;
  reference_newest_open: register_t;
  reference_newest_accepted: register_t;
  reference_newest_processed: register_t;

-- Mask bits

function bit(mask: mask_t; i: 0..1): boolean;
begin
  if i = 0 then
    return mask % 2 = 1;
  end;
  return mask >= 2;
end;

function older_or_equal(r: register_t; id: id_t): boolean;
begin
  return r.valid & id <= r.id;
end;

function older(r: register_t; id: id_t): boolean;
begin
  return r.valid & id < r.id;
end;

procedure advance(var r: register_t; id: id_t);
begin
  if !r.valid | id > r.id then
    r.valid := true;
    r.id := id;
  end;
end;

-- Header ID window in data-driven mode

function within_window(a: id_t; b: id_t): boolean;
begin
  return a <= b + ID_WINDOW & b <= a + ID_WINDOW;
end;

function confirms(o: op_t; jump: header_mark_t): boolean;
begin
  return jump.valid & jump.port != o.port & within_window(o.id, jump.id);
end;

function window_result(o: op_t; newest: register_t; jump: header_mark_t): result_t;
begin
  if !newest.valid & !confirms(o, jump) then
    return RESULT_WAIT;
  end;
  if newest.valid & o.id > newest.id + ID_WINDOW & !confirms(o, jump) then
    return RESULT_OUT_OF_WINDOW;
  end;
  return RESULT_OPEN;
end;

-- Move the window registers by one header result

procedure window_update(var newest: register_t; var jump: header_mark_t; o: op_t);
begin
  if o.result = RESULT_WAIT | o.result = RESULT_OUT_OF_WINDOW then
    jump.valid := true;
    jump.id := o.id;
    jump.port := o.port;
  else
    -- Clear a candidate that this header confirmed or that the newest ID reaches
    if jump.valid & ((!newest.valid | o.id > newest.id + ID_WINDOW) | jump.id <= o.id) then
      undefine jump;
      jump.valid := false;
    end;
    advance(newest, o.id);
  end;
end;

-- Apply a decided open or drop to a table view

procedure view_write(var t: table_t; o: op_t);
begin
  if o.valid & o.result = RESULT_OPEN then
    if o.in_way then
      t.way_state := WAY_OPEN;
      t.way_tag_valid := true;
      t.way_tag := o.id;
      undefine t.way_dropped;
      t.way_handle := o.handle;
    else
      t.cam_valid := true;
      t.cam_id := o.id;
      t.cam_handle := o.handle;
    end;
  end;
  if o.valid & o.result = RESULT_DROP & o.in_way then
    t.way_state := WAY_TOMB;
    t.way_tag_valid := true;
    t.way_tag := o.id;
    t.way_dropped := true;
    undefine t.way_handle;
  end;
end;

-- Table as stored in flops and RAM

procedure stored_table(var t: table_t);
begin
  t.way_state := way_state;
  t.way_tag_valid := tag_ram_valid;
  if tag_ram_valid then
    t.way_tag := tag_ram;
  else
    undefine t.way_tag;
  end;
  if way_state = WAY_TOMB then
    t.way_dropped := way_dropped;
  else
    undefine t.way_dropped;
  end;
  if way_state = WAY_OPEN then
    t.way_handle := way_handle;
  else
    undefine t.way_handle;
  end;
  t.cam_valid := cam_valid;
  if cam_valid then
    t.cam_id := cam_id;
    t.cam_handle := cam_handle;
  else
    undefine t.cam_id;
    undefine t.cam_handle;
  end;
end;

-- Compare one ID against a table view

procedure compare(t: table_t; var o: op_t);
begin
  undefine o.tomb_dropped;
  if t.way_state = WAY_OPEN & t.way_tag_valid & t.way_tag = o.id then
    o.hit := HIT_OPEN;
    o.handle := t.way_handle;
  elsif t.cam_valid & t.cam_id = o.id then
    o.hit := HIT_OPEN;
    o.handle := t.cam_handle;
  elsif t.way_state = WAY_TOMB & t.way_tag_valid & t.way_tag = o.id then
    o.hit := HIT_TOMB;
    o.tomb_dropped := t.way_dropped;
    undefine o.handle;
  else
    o.hit := HIT_NONE;
    undefine o.handle;
  end;
end;

-- Admission of a lossy or lossless open

function refusal(slot: slot_t): result_t;
begin
  if lossless & slot = SLOT_ACCEPT then
    return RESULT_HOLD;
  elsif lossless then
    return RESULT_RETRY;
  end;
  return RESULT_DROP;
end;

-- Reference result of one operation

function reference_result(slot: slot_t; o: op_t; remembered: boolean; dropped: boolean): result_t;
var e: reference_event_t; free_handle: boolean; open_count: 0..EVENT_COUNT; window: result_t;
begin
  e := reference[o.id];
  open_count := 0;
  for i: id_t do
    if reference[i].state = EVENT_OPEN then
      open_count := open_count + 1;
    end;
  end;
  free_handle := (exists h: handle_t do !handle_used[h] end) & open_count < 2;

  if slot = SLOT_ACCEPT then
    if older_or_equal(reference_newest_accepted, o.id) | e.state = EVENT_OPEN | remembered then
      return RESULT_REJECT;
    end;
    if reference_ledger >= PORT_COUNT & free_handle then
      return RESULT_OPEN;
    end;
    if lossless then
      return RESULT_HOLD;
    end;
    return RESULT_DROP;
  end;

  if e.state = EVENT_OPEN then
    if e.seen[o.port] then
      return RESULT_DUPLICATE;
    end;
    return RESULT_ACCEPT;
  end;
  if remembered then
    if dropped then
      return RESULT_REFUSED;
    end;
    return RESULT_LATE;
  end;
  if mode = DATA_DRIVEN then
    window := window_result(o, newest_id, candidate);
    if window != RESULT_OPEN then
      return window;
    end;
  end;
  if e.state = EVENT_CLOSED | e.state = EVENT_DROPPED | older_or_equal(reference_watermark, o.id) then
    return RESULT_LATE;
  end;
  if mode = TRIGGER_DRIVEN then
    if !reference_newest_processed.valid | o.id > reference_newest_processed.id then
      return RESULT_RETRY;
    end;
    return RESULT_ORPHAN;
  end;
  if older(reference_newest_open, o.id) then
    return RESULT_LATE;
  end;
  if reference_ledger >= PORT_COUNT & free_handle then
    return RESULT_OPEN;
  end;
  if lossless then
    return RESULT_RETRY;
  end;
  return RESULT_DROP;
end;

-- Stage 3 decision

procedure decide(slot: slot_t; var o: op_t; ahead: table_t; opening: op_t; s4_accept: op_t; s4_header: op_t);
var seen: boolean; free_handle: boolean; h: handle_t;
    used: array [handle_t] of boolean; shares: 0..SHARE_POOL; opened: register_t;
    mark: register_t; processed: register_t;
    newest: register_t; jump: header_mark_t;
begin
  -- Take the handle, shares and registers of an open or drop ahead
  used := handle_used;
  shares := ledger;
  opened := newest_open;
  mark := watermark;
  processed := newest_processed;
  newest := newest_id;
  jump := candidate;
  if mode = DATA_DRIVEN & s4_header.valid then
    window_update(newest, jump, s4_header);
  end;
  if s4_accept.valid & s4_accept.result != RESULT_HOLD then
    advance(processed, s4_accept.id);
  end;
  for s: slot_t do
    if s = SLOT_ACCEPT & s4_accept.valid & s4_accept.result = RESULT_OPEN then
      used[s4_accept.handle] := true;
      shares := shares - PORT_COUNT;
    end;
    if s = SLOT_HEADER & s4_header.valid & s4_header.result = RESULT_OPEN then
      used[s4_header.handle] := true;
      shares := shares - PORT_COUNT;
      advance(opened, s4_header.id);
    end;
  end;
  for s: slot_t do
    if s = SLOT_ACCEPT & s4_accept.valid & s4_accept.result = RESULT_DROP then
      advance(mark, s4_accept.id);
    end;
    if s = SLOT_HEADER & s4_header.valid & s4_header.result = RESULT_DROP then
      advance(mark, s4_header.id);
    end;
  end;
  if slot = SLOT_HEADER & opening.valid & opening.result = RESULT_DROP then
    advance(mark, opening.id);
  end;
  free_handle := exists x: handle_t do !used[x] end;

  -- Take the seen bit from the stored state or the write ahead
  if slot = SLOT_HEADER & o.hit = HIT_OPEN then
    if (opening.valid & opening.result = RESULT_OPEN & opening.handle = o.handle)
       | (s4_accept.valid & s4_accept.result = RESULT_OPEN & s4_accept.handle = o.handle)
       | (s4_header.valid & s4_header.result = RESULT_OPEN & s4_header.handle = o.handle) then
      seen := false;
    else
      seen := seen_ram[o.handle][o.port];
    end;
    if s4_header.valid & s4_header.port = o.port
       & (s4_header.result = RESULT_ACCEPT | s4_header.result = RESULT_OPEN)
       & s4_header.handle = o.handle then
      seen := true;
    end;
  end;

  if slot = SLOT_ACCEPT then
    if older_or_equal(newest_accepted, o.id) | o.hit != HIT_NONE then
      o.result := RESULT_REJECT;
    elsif shares >= PORT_COUNT & free_handle & (ahead.way_state != WAY_OPEN | !ahead.cam_valid) then
      o.result := RESULT_OPEN;
    else
      o.result := refusal(slot);
    end;
  elsif o.hit = HIT_OPEN then
    if seen then
      o.result := RESULT_DUPLICATE;
    else
      o.result := RESULT_ACCEPT;
    end;
  elsif o.hit = HIT_TOMB then
    if o.tomb_dropped then
      o.result := RESULT_REFUSED;
    else
      o.result := RESULT_LATE;
    end;
  elsif mode = DATA_DRIVEN & window_result(o, newest, jump) != RESULT_OPEN then
    o.result := window_result(o, newest, jump);
  elsif older_or_equal(mark, o.id) then
    o.result := RESULT_LATE;
  elsif mode = TRIGGER_DRIVEN then
    if !processed.valid | o.id > processed.id then
      o.result := RESULT_RETRY;
    else
      o.result := RESULT_ORPHAN;
    end;
  elsif older(opened, o.id) then
    o.result := RESULT_LATE;
  elsif shares >= PORT_COUNT & free_handle & (ahead.way_state != WAY_OPEN | !ahead.cam_valid) then
    o.result := RESULT_OPEN;
  else
    o.result := refusal(slot);
  end;

  o.close_race := false;
  undefine o.hit;
  undefine o.tomb_dropped;

  -- Pick the lowest free handle and the way before the CAM
  if o.result = RESULT_OPEN then
    h := 0;
    while used[h] do
      h := h + 1;
    end;
    o.handle := h;
    o.in_way := ahead.way_state != WAY_OPEN;
  elsif o.result = RESULT_DROP then
    -- Choose the way of the tombstone now, so a retire before the write does not add one
    o.in_way := ahead.way_state != WAY_OPEN;
  else
    undefine o.in_way;
  end;
end;

-- Note a tombstone forgotten while an operation of its ID is in the lane

procedure note_forgotten(var o: op_t; id: id_t; dropped: boolean);
begin
  if o.valid then
    if o.id = id then
      o.forgotten := true;
      o.forgotten_dropped := dropped;
    end;
  end;
end;

-- Tombstone held in the stored way, if any

function stored_tomb(var id: id_t; var dropped: boolean): boolean;
begin
  if way_state = WAY_TOMB & tag_ram_valid then
    id := tag_ram;
    dropped := way_dropped;
    return true;
  end;
  return false;
end;

-- Stage 4 write and the reference step

procedure write_back(slot: slot_t; var o: op_t);
var expected: result_t; h: handle_t; remembered: boolean;
begin
  -- Turn a hit on a handle committed since stage 3 into a late drop
  if (o.result = RESULT_ACCEPT | o.result = RESULT_DUPLICATE) & closed[o.handle] then
    o.result := RESULT_LATE;
  end;

  -- Take the remembered event from the stored table, which stage 4 writes in order
  remembered := way_state = WAY_TOMB & tag_ram_valid & tag_ram = o.id;
  if remembered then
    expected := reference_result(slot, o, true, way_dropped);
  else
    expected := reference_result(slot, o, false, false);
  end;

  -- An orphan decided in the cycle a close moved the watermark past its ID may also be late
  if o.close_race & o.result = RESULT_ORPHAN & expected = RESULT_LATE then
    expected := o.result;
  end;

  -- A tombstone forgotten since stage 1 leaves both outcomes free
  if o.forgotten & !remembered then
    if o.result = reference_result(slot, o, true, o.forgotten_dropped) then
      expected := o.result;
    end;
  end;
  if o.result = RESULT_ACCEPT then
    assert handle_used[o.handle] & event_id[o.handle] = o.id "header accepted into another event";
    assert !closed[o.handle] "header accepted into a closed event after its commit";
  end;
  if o.result = RESULT_OPEN then
    assert !handle_used[o.handle] "open of a handle in use";
    assert reference[o.id].state = EVENT_NONE "double open of one event ID";
    assert ledger >= PORT_COUNT "ledger overdrawn";
  end;
  if o.result = RESULT_DROP then
    assert reference[o.id].state = EVENT_NONE "drop of an event already opened or dropped";
  end;
  -- A refusal decided before a release carries the old release count, so the port re-sends at once.
  -- A lossy class drops on the admission state of its decision.
  if (o.result = RESULT_RETRY | o.result = RESULT_HOLD | o.result = RESULT_DROP)
     & expected = RESULT_OPEN then
    assert o.released "refused on stale admission state with no release to wake the port";
  else
    assert o.result = expected "pipelined result differs from the atomic reference";
  end;

  switch o.result
  case RESULT_OPEN:
    h := o.handle;
    handle_used[h] := true;
    event_id[h] := o.id;
    closed[h] := false;
    for p: port_t do
      seen_ram[h][p] := false;
      done[h][p] := false;
    end;
    ledger := ledger - PORT_COUNT;
    if o.in_way then
      assert way_state != WAY_OPEN "open overwrote an open way";
      tag_ram_valid := true;
      tag_ram := o.id;
      way_state := WAY_OPEN;
      undefine way_dropped;
      way_handle := h;
    else
      assert !cam_valid "open overwrote a valid CAM entry";
      cam_valid := true;
      cam_id := o.id;
      cam_handle := h;
    end;

    reference[o.id].state := EVENT_OPEN;
    reference[o.id].handle := h;
    for p: port_t do
      reference[o.id].seen[p] := false;
      reference[o.id].received[p] := false;
    end;
    reference_ledger := reference_ledger - PORT_COUNT;
    if slot = SLOT_ACCEPT then
      advance(newest_accepted, o.id);
      advance(reference_newest_accepted, o.id);
    else
      seen_ram[h][o.port] := true;
      reference[o.id].seen[o.port] := true;
      advance(newest_open, o.id);
      advance(reference_newest_open, o.id);
    end;
  case RESULT_ACCEPT:
    h := o.handle;
    seen_ram[h][o.port] := true;
    reference[o.id].seen[o.port] := true;
  case RESULT_DROP:
    -- Write the tombstone in the way chosen by the decision, together with the watermark update
    if o.in_way then
      assert way_state != WAY_OPEN "tombstone overwrote an open way";
      tag_ram_valid := true;
      tag_ram := o.id;
      way_state := WAY_TOMB;
      way_dropped := true;
      undefine way_handle;
    end;
    advance(watermark, o.id);
    reference[o.id].state := EVENT_DROPPED;
    advance(reference_watermark, o.id);
    if slot = SLOT_ACCEPT then
      advance(newest_accepted, o.id);
      advance(reference_newest_accepted, o.id);
    end;
  end;

  -- Mark an accept processed
  if slot = SLOT_ACCEPT & o.result != RESULT_HOLD then
    advance(newest_processed, o.id);
    advance(reference_newest_processed, o.id);
  end;

  -- Move the window registers
  if slot = SLOT_HEADER & mode = DATA_DRIVEN then
    window_update(newest_id, candidate, o);
  end;

  -- Respond to the port or requeue the accept
  if slot = SLOT_HEADER then
    if o.result = RESULT_ACCEPT | o.result = RESULT_OPEN then
      port[o.port].state := PORT_FRAGMENT;
      port[o.port].handle := o.handle;
    else
      port[o.port].state := PORT_IDLE;
      undefine port[o.port].id;
      if o.result = RESULT_RETRY | o.result = RESULT_WAIT then
        port[o.port].cursor := o.id - 1;
      end;
    end;
  elsif o.result = RESULT_HOLD then
    next_accept := o.id;
  end;
end;

-- Close commit of one handle

procedure commit(h: handle_t);
var id: id_t;
begin
  id := event_id[h];
  closed[h] := true;

  -- Retire the way or free the CAM entry
  if way_state = WAY_OPEN & way_handle = h then
    way_state := WAY_TOMB;
    way_dropped := false;
    undefine way_handle;
  else
    assert cam_valid & cam_handle = h "commit of a handle the table does not hold";
    cam_valid := false;
    undefine cam_id;
    undefine cam_handle;
  end;
  advance(watermark, id);
  capture_pending[h] := true;

  assert reference[id].state = EVENT_OPEN "commit of an event not open";
  reference[id].state := EVENT_CLOSED;
  for p: port_t do
    if !reference[id].seen[p] then
      reference_ledger := reference_ledger + 1;
    end;
  end;
  advance(reference_watermark, id);
end;

-- Configurations

ruleset selected_mode: mode_t; selected_lossless: boolean do
startstate "configure"
begin
  mode := selected_mode;
  lossless := selected_lossless;
  for s: slot_t do
    for k: stage_t do
      undefine lane[s][k];
      lane[s][k].valid := false;
    end;
  end;

  -- Start with a tombstone of an earlier event with ID 0, which the table may forget at any cycle
  tag_ram_valid := true;
  tag_ram := 0;
  way_state := WAY_TOMB;
  way_dropped := false;
  undefine way_handle;
  cam_valid := false;
  undefine cam_id;
  undefine cam_handle;
  undefine seen_ram;
  undefine event_id;
  undefine closed;
  undefine done;
  undefine received;
  for h: handle_t do
    handle_used[h] := false;
    capture_pending[h] := false;
    captured[h] := false;
  end;
  ledger := SHARE_POOL;
  watermark.valid := false;
  undefine watermark.id;
  reference_watermark.valid := false;
  undefine reference_watermark.id;
  newest_open.valid := false;
  undefine newest_open.id;
  newest_accepted.valid := false;
  undefine newest_accepted.id;
  newest_processed.valid := false;
  undefine newest_processed.id;
  newest_id.valid := false;
  undefine newest_id.id;
  undefine candidate;
  candidate.valid := false;
  for p: port_t do
    port[p].state := PORT_IDLE;
    port[p].cursor := -1;
    undefine port[p].id;
    undefine port[p].handle;
  end;
  if mode = TRIGGER_DRIVEN then
    next_accept := 0;
  else
    next_accept := EVENT_COUNT;
  end;
  for i: id_t do
    reference[i].state := EVENT_NONE;
    undefine reference[i].handle;
    undefine reference[i].seen;
    undefine reference[i].received;
  end;
  reference_ledger := SHARE_POOL;
  reference_newest_open.valid := false;
  undefine reference_newest_open.id;
  reference_newest_accepted.valid := false;
  undefine reference_newest_accepted.id;
  reference_newest_processed.valid := false;
  undefine reference_newest_processed.id;
end;
end;

-- One clock cycle

ruleset header_port: 0..PORT_COUNT; header_id: id_t; accept_in: boolean;
        close_mask: mask_t; expire_mask: mask_t do
rule "cycle"
  (header_port = PORT_COUNT
   -> header_id = 0)
  & (header_port < PORT_COUNT
     -> (port[header_port].state = PORT_IDLE & header_id > port[header_port].cursor))
  & (accept_in
     -> (next_accept < EVENT_COUNT
         & !(exists k: stage_t do lane[SLOT_ACCEPT][k].valid end)))
  & (forall p: port_t do bit(close_mask, p) -> port[p].state = PORT_FRAGMENT end)
  & (forall h: handle_t do bit(expire_mask, h) -> (handle_used[h] & !closed[h]) end)
==>
var
  s1: array [slot_t] of op_t;
  s2: array [slot_t] of op_t;
  s3: array [slot_t] of op_t;
  s4: array [slot_t] of op_t;
  ahead: table_t;
  commit_now: array [handle_t] of boolean;
  capture_now: array [handle_t] of boolean;
  freed_now: array [handle_t] of boolean;
  release_now: boolean;
  tomb_before: boolean;
  tomb_id: id_t;
  tomb_dropped: boolean;
  tomb_after: boolean;
  after_id: id_t;
  after_dropped: boolean;
begin
  -- Take the stage registers
  for s: slot_t do
    s1[s] := lane[s][1];
    s2[s] := lane[s][2];
    s3[s] := lane[s][3];
    s4[s] := lane[s][4];
  end;

  -- Pick the commits of this cycle from complete and expired handles
  for h: handle_t do
    commit_now[h] := handle_used[h] & !closed[h]
                     & ((forall p: port_t do done[h][p] end) | bit(expire_mask, h));
    capture_now[h] := capture_pending[h];
  end;

  -- Decide in stage 3 with the stage 4 writes forwarded
  stored_table(ahead);
  view_write(ahead, s4[SLOT_ACCEPT]);
  view_write(ahead, s4[SLOT_HEADER]);
  if s3[SLOT_ACCEPT].valid then
    decide(SLOT_ACCEPT, s3[SLOT_ACCEPT], ahead, s3[SLOT_HEADER], s4[SLOT_ACCEPT], s4[SLOT_HEADER]);
  end;
  view_write(ahead, s3[SLOT_ACCEPT]);
  if s3[SLOT_HEADER].valid then
    -- Compare a miss again with the accept decided in this cycle forwarded
    if s3[SLOT_HEADER].hit = HIT_NONE then
      compare(ahead, s3[SLOT_HEADER]);
    end;
    decide(SLOT_HEADER, s3[SLOT_HEADER], ahead, s3[SLOT_ACCEPT], s4[SLOT_ACCEPT], s4[SLOT_HEADER]);
  end;
  view_write(ahead, s3[SLOT_HEADER]);

  -- Compare in stage 2 against the tag read in stage 1, with later results forwarded
  for s: slot_t do
    if s2[s].valid then
      stored_table(ahead);
      ahead.way_tag_valid := s2[s].tag_valid;
      if s2[s].tag_valid then
        ahead.way_tag := s2[s].tag;
      else
        undefine ahead.way_tag;
      end;
      view_write(ahead, s4[SLOT_ACCEPT]);
      view_write(ahead, s4[SLOT_HEADER]);
      view_write(ahead, s3[SLOT_ACCEPT]);
      view_write(ahead, s3[SLOT_HEADER]);
      compare(ahead, s2[s]);
      undefine s2[s].tag_valid;
      undefine s2[s].tag;
    end;
  end;

  -- Read the tag in stage 1 with the stage 4 write forwarded
  for s: slot_t do
    if s1[s].valid then
      stored_table(ahead);
      view_write(ahead, s4[SLOT_ACCEPT]);
      view_write(ahead, s4[SLOT_HEADER]);
      s1[s].tag_valid := ahead.way_tag_valid;
      if ahead.way_tag_valid then
        s1[s].tag := ahead.way_tag;
      end;
    end;
  end;

  -- Write stage 4, accept slot first, and note a tombstone that an open or drop replaces
  for s: slot_t do
    if s4[s].valid then
      tomb_before := stored_tomb(tomb_id, tomb_dropped);
      write_back(s, s4[s]);
      tomb_after := stored_tomb(after_id, after_dropped);
      if tomb_before & !(tomb_after & after_id = tomb_id) then
        for t: slot_t do
          note_forgotten(s1[t], tomb_id, tomb_dropped);
          note_forgotten(s2[t], tomb_id, tomb_dropped);
          note_forgotten(s3[t], tomb_id, tomb_dropped);
          if t = SLOT_HEADER & s = SLOT_ACCEPT then
            note_forgotten(s4[t], tomb_id, tomb_dropped);
          end;
        end;
      end;
    end;
  end;

  -- Read the received mask the cycle after the commit
  for h: handle_t do
    if capture_now[h] then
      for p: port_t do
        received[h][p] := done[h][p];
        assert received[h][p] = reference[event_id[h]].received[p]
               "received mask differs from the atomic reference";
      end;
      capture_pending[h] := false;
      captured[h] := true;

      -- Return the shares of ports not seen, after the last stage 4 write before the commit
      for p: port_t do
        if !seen_ram[h][p] then
          ledger := ledger + 1;
        end;
      end;
    end;
  end;

  -- Write done flags; a close after the commit cycle is late
  for p: port_t do
    if bit(close_mask, p) then
      assert handle_used[port[p].handle] & seen_ram[port[p].handle][p]
             "close from a port not accepted";
      assert event_id[port[p].handle] = port[p].id "close reached another event";
      done[port[p].handle][p] := true;
      if reference[port[p].id].state = EVENT_OPEN then
        reference[port[p].id].received[p] := true;
      end;
      port[p].state := PORT_IDLE;
      undefine port[p].id;
      undefine port[p].handle;
    end;
  end;

  -- Commit after the stage 4 writes and the done flags of this cycle
  for h: handle_t do
    if commit_now[h] then
      commit(h);
    end;
  end;

  -- Note an orphan decided in the cycle a close moved the watermark past its ID
  for s: slot_t do
    if s3[s].valid then
      if s3[s].result = RESULT_ORPHAN & older_or_equal(watermark, s3[s].id) then
        s3[s].close_race := true;
      end;
    end;
  end;

  -- Free a handle once every accepted port has closed
  for h: handle_t do
    freed_now[h] := captured[h] & !capture_now[h]
                    & (forall p: port_t do seen_ram[h][p] -> done[h][p] end);
    if freed_now[h] then
      for p: port_t do
        if seen_ram[h][p] then
          ledger := ledger + 1;
          reference_ledger := reference_ledger + 1;
        end;
      end;
      handle_used[h] := false;
      captured[h] := false;
      undefine seen_ram[h];
      undefine done[h];
      undefine received[h];
      undefine closed[h];
      undefine event_id[h];
    end;
  end;

  -- Mark refusals decided before this cycle's releases
  release_now := (exists h: handle_t do commit_now[h] | capture_now[h] | freed_now[h] end);
  for s: slot_t do
    if s3[s].valid then
      s3[s].released := release_now;
    end;
  end;

  -- Advance the pipeline
  for s: slot_t do
    lane[s][4] := s3[s];
    lane[s][3] := s2[s];
    lane[s][2] := s1[s];
    undefine lane[s][1];
    lane[s][1].valid := false;
  end;

  -- Take this cycle's inputs into stage 1
  if header_port < PORT_COUNT then
    port[header_port].state := PORT_LOOKUP;
    port[header_port].cursor := header_id;
    port[header_port].id := header_id;
    lane[SLOT_HEADER][1].valid := true;
    lane[SLOT_HEADER][1].port := header_port;
    lane[SLOT_HEADER][1].id := header_id;
    lane[SLOT_HEADER][1].forgotten := false;
  end;
  if accept_in then
    lane[SLOT_ACCEPT][1].valid := true;
    lane[SLOT_ACCEPT][1].id := next_accept;
    lane[SLOT_ACCEPT][1].forgotten := false;
    next_accept := next_accept + 1;
  end;
end;
end;

-- Tombstone expiry at the end of a cycle, by a direct write of the way state

-- A retire or lossy drop of that cycle can be expired at once, which stands for the write of a free way.
-- Only operations of the tombstone's ID can see the expiry, so it is taken only while one is in the lane.
rule "expire tombstone"
  way_state = WAY_TOMB & tag_ram_valid
  & (exists s: slot_t do
       exists k: stage_t do lane[s][k].valid & lane[s][k].id = tag_ram end
     end)
==>
var id: id_t; dropped: boolean;
begin
  id := tag_ram;
  dropped := way_dropped;
  way_state := WAY_FREE;
  undefine way_dropped;

  -- Clear the tag as well, which no compare reads in a free way
  tag_ram_valid := false;
  undefine tag_ram;

  -- Note the expiry in the operations that may have seen the tombstone
  for s: slot_t do
    for k: stage_t do
      if k > 1 then
        note_forgotten(lane[s][k], id, dropped);
      end;
    end;
  end;
end;

-- Invariants

invariant "ledger matches the atomic reference"
  (forall h: handle_t do !capture_pending[h] end) -> ledger = reference_ledger;

invariant "one table entry per open event"
  !(way_state = WAY_OPEN & cam_valid & way_handle = cam_handle);

invariant "one ID in one table entry"
  !(way_state != WAY_FREE & tag_ram_valid & cam_valid & tag_ram = cam_id);

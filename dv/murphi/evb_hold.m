-- Held events of monitoring copies and the spy

const
  HANDLE_COUNT: 2;
  CELL_COUNT: 2;
  PLACE_COUNT: 2;
  MON_CELLS: 4;
  SPY_CELLS: 4;
  STRAND_LIMIT: 2;
  WITH_RESET: 1;

type
  handle_t: scalarset(HANDLE_COUNT);
  cell_index_t: 0..CELL_COUNT-1;
  position_t: 0..CELL_COUNT;
  place_index_t: 0..PLACE_COUNT-1;
  place_count_t: 0..PLACE_COUNT;
  charge_count_t: 0..MON_CELLS;
  spy_charge_count_t: 0..SPY_CELLS;
  strand_count_t: 0..STRAND_LIMIT;

  event_state_t: enum {EVENT_FREE, EVENT_SENDING};
  choice_state_t: enum {CHOICE_NONE, CHOICE_PENDING, CHOICE_SETTLED};
  primary_state_t: enum {PRIMARY_WAITING, PRIMARY_TAKEN, PRIMARY_READING, PRIMARY_DONE};
  copy_state_t: enum {COPY_NONE, COPY_QUEUED, COPY_READING, COPY_DONE_SENT, COPY_FINISHED};
  walk_state_t: enum {WALK_NONE, WALK_OWED, WALK_ISSUED, WALK_RUNNING};
  cell_state_t: enum {CELL_USED, CELL_FREED, CELL_STRANDED};

  cell_rec_t: record
    state: cell_state_t;
    credited: boolean;
    reported: boolean;
  end;

  handle_rec_t: record
    state: event_state_t;
    choice: choice_state_t;
    own_mon: boolean;
    monitored: boolean;
    primary: primary_state_t;
    primary_position: position_t;
    copy: copy_state_t;
    copy_position: position_t;
    holder: boolean;
    kept: boolean;
    copy_kept: boolean;
    primary_done: boolean;
    walk: walk_state_t;
    walk_position: position_t;
    charged: boolean;
    spy_charged: boolean;
    broken: boolean;
    cell: array [cell_index_t] of cell_rec_t;
  end;

  queue_t: record
    count: place_count_t;
    entry: array [place_index_t] of handle_t;
  end;

var
  handle: array [handle_t] of handle_rec_t;
  queue: queue_t;
  mon_charged: charge_count_t;
  spy_armed: boolean;
  spy_frozen: boolean;
  frozen_handle: handle_t;
  release_sent: boolean;
  spy_charged: spy_charge_count_t;
  leaked_count: strand_count_t;
  stranded: strand_count_t;
  stranded_reported: strand_count_t;

-- Return to the state after reset

procedure clear_block();
begin
  for h: handle_t do
    undefine handle[h];
    handle[h].state := EVENT_FREE;
  end;
  queue.count := 0;
  undefine queue.entry;
  mon_charged := 0;
  spy_armed := false;
  spy_frozen := false;
  undefine frozen_handle;
  release_sent := false;
  spy_charged := 0;
  leaked_count := 0;
  stranded := 0;
  stranded_reported := 0;
end;

-- Readers that can still reach a cell

function copy_may_read(h: handle_t; i: cell_index_t): boolean;
begin
  return handle[h].copy = COPY_QUEUED
       | (handle[h].copy = COPY_READING & handle[h].copy_position <= i);
end;

function primary_may_read(h: handle_t; i: cell_index_t): boolean;
begin
  return handle[h].primary = PRIMARY_WAITING | handle[h].primary = PRIMARY_TAKEN
       | (handle[h].primary = PRIMARY_READING & handle[h].primary_position <= i);
end;

function walk_may_read(h: handle_t; i: cell_index_t): boolean;
begin
  return handle[h].walk = WALK_OWED | handle[h].walk = WALK_ISSUED
       | (handle[h].walk = WALK_RUNNING & handle[h].walk_position <= i);
end;

-- Frozen spy reads any cell of its event, its places kept past a later break

function spy_holds(h: handle_t): boolean;
begin
  if spy_frozen then
    return frozen_handle = h;
  end;
  return false;
end;

-- Cell frees, with held frees returning nothing to the class

procedure free_cell(h: handle_t; i: cell_index_t; held: boolean);
begin
  assert handle[h].cell[i].state = CELL_USED "free of a cell that is not allocated";
  if held then
    assert !primary_may_read(h, i) "held free of a cell the primary may still read";
  else
    assert !walk_may_read(h, i) "free of a cell a release walk may still read";
    assert !handle[h].cell[i].credited "cell returned to its class twice";
    handle[h].cell[i].credited := true;
  end;
  assert !copy_may_read(h, i) "free of a cell the copy may still read";
  assert !spy_holds(h) "free of a cell the frozen spy may still read";
  handle[h].cell[i].state := CELL_FREED;
end;

procedure read_cell(h: handle_t; i: cell_index_t);
begin
  assert handle[h].cell[i].state = CELL_USED "read of a freed cell";
end;

-- Charge returns and handle releases

procedure return_charge(h: handle_t);
begin
  assert handle[h].charged "charge returned with none outstanding";
  handle[h].charged := false;
  mon_charged := mon_charged - CELL_COUNT;
end;

procedure return_spy_charge(h: handle_t);
begin
  assert handle[h].spy_charged "spy charge returned with none outstanding";
  handle[h].spy_charged := false;
  spy_charged := spy_charged - CELL_COUNT;
end;

-- Owe the release walk once the primary and both holders are done

procedure owe_walk(h: handle_t);
begin
  if handle[h].primary_done & !handle[h].holder & !spy_holds(h) then
    assert handle[h].walk = WALK_NONE "second release walk owed";
    handle[h].primary_done := false;
    handle[h].walk := WALK_OWED;
  end;
end;

-- Judge a registered copy done or release

procedure judge_copy_done(h: handle_t);
begin
  assert handle[h].copy = COPY_DONE_SENT & handle[h].holder "copy done of an event with no holder";
  handle[h].holder := false;
  handle[h].copy := COPY_FINISHED;
  if handle[h].primary = PRIMARY_WAITING then
    return_charge(h);
  else
    assert handle[h].copy_kept "copy finished after a primary not kept for it started";
  end;
end;

procedure judge_release();
begin
  assert spy_frozen & release_sent "release judged with no event frozen";
  spy_frozen := false;
  release_sent := false;
  undefine frozen_handle;
end;

procedure release_handle(h: handle_t);
begin
  assert handle[h].state = EVENT_SENDING "release of a free handle";
  assert handle[h].primary = PRIMARY_DONE "handle released before its primary is done";
  assert handle[h].copy = COPY_NONE | handle[h].copy = COPY_FINISHED
         "handle released while its copy waits or is sent";
  assert !handle[h].holder & !handle[h].kept & !handle[h].copy_kept & !handle[h].primary_done
         "handle released with hold flags set";
  assert handle[h].walk = WALK_NONE "handle released before its release walk";
  assert !handle[h].charged "handle released with its charge outstanding";
  assert !handle[h].spy_charged "handle released with its spy charge outstanding";
  assert !spy_holds(h) "handle released while frozen";
  assert !handle[h].monitored "handle released with its monitored flag set";

  -- Account for every cell of the event
  for i: cell_index_t do
    switch handle[h].cell[i].state
    case CELL_USED:
      error "cell neither freed nor left behind a broken link";
    case CELL_FREED:
      assert handle[h].cell[i].credited & !handle[h].cell[i].reported
             "freed cell not returned to its class once";
    case CELL_STRANDED:
      assert handle[h].broken "cell left behind an intact link";
      assert handle[h].cell[i].credited = handle[h].cell[i].reported
             "leaked cell counted by both its class and the leak count, or by neither";
      stranded := stranded + 1;
      if handle[h].cell[i].reported then
        stranded_reported := stranded_reported + 1;
      end;
    end;
  end;

  undefine handle[h];
  handle[h].state := EVENT_FREE;
end;

-- Count the charges and broken chains

function charge_count(): charge_count_t;
var n: charge_count_t;
begin
  n := 0;
  for h: handle_t do
    if handle[h].state = EVENT_SENDING & handle[h].charged then
      n := n + 1;
    end;
  end;
  return n;
end;

function spy_charge_count(): spy_charge_count_t;
var n: spy_charge_count_t;
begin
  n := 0;
  for h: handle_t do
    if handle[h].state = EVENT_SENDING & handle[h].spy_charged then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Count the allocated cells that no class counts

function held_count(): 0..HANDLE_COUNT * CELL_COUNT;
var n: 0..HANDLE_COUNT * CELL_COUNT;
begin
  n := 0;
  for h: handle_t do
    if handle[h].state = EVENT_SENDING then
      for i: cell_index_t do
        if handle[h].cell[i].credited
           & (handle[h].cell[i].state = CELL_USED
              | (handle[h].cell[i].state = CELL_STRANDED & !handle[h].cell[i].reported)) then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

function broken_count(): strand_count_t;
var n: strand_count_t;
begin
  n := 0;
  for h: handle_t do
    if handle[h].state = EVENT_SENDING & handle[h].broken then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Start of the run

startstate "reset"
begin
  clear_block();
end;

-- Reset at any point

rule "reset"
  WITH_RESET = 1
==>
begin
  clear_block();
end;

-- Sweep the leaked cells on entry to drained

rule "drain sweep"
  (forall h: handle_t do handle[h].state = EVENT_FREE end)
  & (stranded > 0 | leaked_count > 0)
==>
begin
  assert leaked_count = stranded_reported "leak count differs from the cells the walks left";
  assert mon_charged = 0 & spy_charged = 0 "charges outstanding while drained";
  leaked_count := 0;
  stranded := 0;
  stranded_reported := 0;
end;

-- Spy register writes, one access at a time

rule "arm write"
  !spy_armed
==>
begin
  spy_armed := true;
end;

rule "disarm write"
  spy_armed
==>
begin
  spy_armed := false;
end;

-- Release write is ignored unless an event was frozen before it

rule "release write"
  !release_sent
==>
begin
  if spy_frozen then
    release_sent := true;
  end;
end;

-- Release judged alone, or with the copy done of the frozen event

ruleset with_copy: boolean do
rule "release judged"
  release_sent
  & (!with_copy | handle[frozen_handle].copy = COPY_DONE_SENT)
==>
var h: handle_t;
begin
  h := frozen_handle;
  judge_release();
  if with_copy then
    judge_copy_done(h);
  end;
  owe_walk(h);
end;
end;

ruleset h: handle_t do

-- Event closes with one chain of cells, chosen for monitoring or not

ruleset chosen: boolean; own_mon: boolean do
rule "event close"
  handle[h].state = EVENT_FREE
  & (chosen | !own_mon)
==>
begin
  undefine handle[h];
  handle[h].state := EVENT_SENDING;
  if chosen then
    handle[h].choice := CHOICE_PENDING;
    handle[h].own_mon := own_mon;
  else
    handle[h].choice := CHOICE_NONE;
  end;
  handle[h].monitored := false;
  handle[h].primary := PRIMARY_WAITING;
  handle[h].copy := COPY_NONE;
  handle[h].holder := false;
  handle[h].kept := false;
  handle[h].copy_kept := false;
  handle[h].primary_done := false;
  handle[h].walk := WALK_NONE;
  handle[h].charged := false;
  handle[h].spy_charged := false;
  handle[h].broken := false;
  for i: cell_index_t do
    handle[h].cell[i].state := CELL_USED;
    handle[h].cell[i].credited := false;
    handle[h].cell[i].reported := false;
  end;
end;
end;

-- Copy decision a cycle after the choice

rule "decide copy"
  handle[h].state = EVENT_SENDING & handle[h].choice = CHOICE_PENDING
  & queue.count < PLACE_COUNT & mon_charged + CELL_COUNT <= MON_CELLS
  & !handle[h].own_mon
==>
begin
  handle[h].choice := CHOICE_SETTLED;
  handle[h].charged := true;
  mon_charged := mon_charged + CELL_COUNT;
  queue.entry[queue.count] := h;
  queue.count := queue.count + 1;
  handle[h].copy := COPY_QUEUED;
  handle[h].holder := true;
end;

rule "skip copy"
  handle[h].state = EVENT_SENDING & handle[h].choice = CHOICE_PENDING
  & !handle[h].own_mon
==>
begin
  handle[h].choice := CHOICE_SETTLED;
end;

rule "monitored at its own destination"
  handle[h].state = EVENT_SENDING & handle[h].choice = CHOICE_PENDING
  & handle[h].own_mon
==>
begin
  handle[h].choice := CHOICE_SETTLED;
  handle[h].monitored := true;
end;

-- Primary taken, with the keep bit read from the holder flag

rule "primary take"
  handle[h].state = EVENT_SENDING & handle[h].primary = PRIMARY_WAITING
  & handle[h].choice != CHOICE_PENDING
==>
begin
  handle[h].kept := handle[h].holder;
  handle[h].copy_kept := handle[h].holder;
  handle[h].monitored := false;
  handle[h].primary := PRIMARY_TAKEN;
end;

-- Spy match a step after the take, before the output issues a read

rule "primary dispatch"
  handle[h].state = EVENT_SENDING & handle[h].primary = PRIMARY_TAKEN
==>
begin
  handle[h].primary := PRIMARY_READING;
  handle[h].primary_position := 0;
end;

rule "spy freeze"
  handle[h].state = EVENT_SENDING & handle[h].primary = PRIMARY_TAKEN
  & spy_armed & !spy_frozen & spy_charged + CELL_COUNT <= SPY_CELLS
==>
begin
  assert !handle[h].spy_charged "second spy charge on one handle";
  handle[h].spy_charged := true;
  spy_charged := spy_charged + CELL_COUNT;
  handle[h].kept := true;
  spy_armed := false;
  spy_frozen := true;
  frozen_handle := h;
  handle[h].primary := PRIMARY_READING;
  handle[h].primary_position := 0;
end;

-- Primary reads its next cell, freeing it unless kept

rule "primary read"
  handle[h].state = EVENT_SENDING & handle[h].primary = PRIMARY_READING
  & handle[h].primary_position < CELL_COUNT
==>
var i: cell_index_t;
begin
  i := handle[h].primary_position;
  read_cell(h, i);
  if !handle[h].kept then
    free_cell(h, i, false);
  end;

  -- Abandon the chain at a broken link
  if handle[h].broken & i = 0 then
    if !handle[h].kept then
      for j: cell_index_t do
        if j > i then
          handle[h].cell[j].state := CELL_STRANDED;
        end;
      end;
    end;
    handle[h].primary_position := CELL_COUNT;
  else
    handle[h].primary_position := i + 1;
  end;

  -- Credit the whole fragment of a kept primary to its class
  if handle[h].kept & handle[h].primary_position = CELL_COUNT then
    for j: cell_index_t do
      assert !handle[h].cell[j].credited "kept cell returned to its class twice";
      handle[h].cell[j].credited := true;
    end;
  end;
end;

-- Primary done reaches the hold, with a registered copy done and release

ruleset with_release: boolean do
rule "primary done"
  handle[h].state = EVENT_SENDING & handle[h].primary = PRIMARY_READING
  & handle[h].primary_position = CELL_COUNT
  & (!with_release | (release_sent & frozen_handle = h))
==>
begin
  handle[h].primary := PRIMARY_DONE;
  undefine handle[h].primary_position;
  if handle[h].kept then
    assert handle[h].walk = WALK_NONE "primary done with a walk owed";
    if handle[h].copy = COPY_DONE_SENT then
      judge_copy_done(h);
    end;
    if with_release then
      judge_release();
    end;
    handle[h].primary_done := true;
    owe_walk(h);
  else
    assert !handle[h].holder "primary done without keep while a copy holds the event";
    assert !spy_holds(h) "primary done without keep while the spy holds the event";
    release_handle(h);
  end;
end;
end;

-- Copy taken at the head of the monitor queue frees its place

rule "copy take"
  queue.count > 0 & queue.entry[0] = h
==>
begin
  assert handle[h].state = EVENT_SENDING & handle[h].copy = COPY_QUEUED
         "copy taken for an event that holds none";
  for k: place_index_t do
    if k + 1 < queue.count then
      queue.entry[k] := queue.entry[k + 1];
    end;
  end;
  queue.count := queue.count - 1;
  undefine queue.entry[queue.count];
  handle[h].copy := COPY_READING;
  handle[h].copy_position := 0;
end;

-- Copy reads its next cell with keep

rule "copy read"
  handle[h].state = EVENT_SENDING & handle[h].copy = COPY_READING
  & handle[h].copy_position < CELL_COUNT
==>
var i: cell_index_t;
begin
  i := handle[h].copy_position;
  read_cell(h, i);
  if handle[h].broken & i = 0 then
    handle[h].copy_position := CELL_COUNT;
  else
    handle[h].copy_position := i + 1;
  end;
end;

-- Copy done is registered once before the hold judges it

rule "copy done"
  handle[h].state = EVENT_SENDING & handle[h].copy = COPY_READING
  & handle[h].copy_position = CELL_COUNT
==>
begin
  handle[h].copy := COPY_DONE_SENT;
  undefine handle[h].copy_position;
end;

rule "copy done judged"
  handle[h].state = EVENT_SENDING & handle[h].copy = COPY_DONE_SENT
==>
begin
  judge_copy_done(h);
  owe_walk(h);
end;

-- Hold issues one owed walk at a time, held until the walker takes it

rule "walk issue"
  handle[h].state = EVENT_SENDING & handle[h].walk = WALK_OWED
  & !exists k: handle_t do handle[k].state = EVENT_SENDING & handle[k].walk = WALK_ISSUED end
==>
begin
  assert handle[h].kept & handle[h].primary = PRIMARY_DONE & !handle[h].holder
         & !spy_holds(h) "release walk of an event still read";
  handle[h].walk := WALK_ISSUED;
end;

rule "walker take"
  handle[h].state = EVENT_SENDING & handle[h].walk = WALK_ISSUED
  & !exists k: handle_t do handle[k].state = EVENT_SENDING & handle[k].walk = WALK_RUNNING end
==>
begin
  handle[h].walk := WALK_RUNNING;
  handle[h].walk_position := 0;
end;

-- Walker frees the next cell, leaving the cells behind a broken link

rule "walker free"
  handle[h].state = EVENT_SENDING & handle[h].walk = WALK_RUNNING
  & handle[h].walk_position < CELL_COUNT
==>
var i: cell_index_t;
begin
  i := handle[h].walk_position;
  free_cell(h, i, true);
  if handle[h].broken & i = 0 then
    for j: cell_index_t do
      if j > i then
        handle[h].cell[j].state := CELL_STRANDED;
        handle[h].cell[j].reported := true;
      end;
    end;
    handle[h].walk_position := CELL_COUNT;
  else
    handle[h].walk_position := i + 1;
  end;
end;

-- Walk done releases the handle and returns each charge whole with the leak

rule "walk done"
  handle[h].state = EVENT_SENDING & handle[h].walk = WALK_RUNNING
  & handle[h].walk_position = CELL_COUNT
==>
begin
  assert handle[h].kept "walk done of an event that was not kept";
  for j: cell_index_t do
    if handle[h].cell[j].reported then
      leaked_count := leaked_count + 1;
    end;
  end;
  assert handle[h].charged = handle[h].copy_kept "copy charge not kept for the walk";
  assert handle[h].charged | handle[h].spy_charged "release walk with no charge";
  if handle[h].charged then
    return_charge(h);
  end;
  if handle[h].spy_charged then
    return_spy_charge(h);
  end;
  handle[h].kept := false;
  handle[h].copy_kept := false;
  handle[h].walk := WALK_NONE;
  undefine handle[h].walk_position;
  release_handle(h);
end;

-- Link word of the first cell turns uncorrectable, bounded by the cells left until a drain

rule "link error"
  handle[h].state = EVENT_SENDING & !handle[h].broken
  & handle[h].cell[0].state = CELL_USED
  & stranded + (CELL_COUNT - 1) * (broken_count() + 1) <= STRAND_LIMIT
==>
begin
  handle[h].broken := true;
end;

end;

-- Invariants

invariant "charge count matches the charges held"
  mon_charged = CELL_COUNT * charge_count()
  & spy_charged = CELL_COUNT * spy_charge_count();

invariant "charges within their caps"
  mon_charged <= MON_CELLS & spy_charged <= SPY_CELLS;

invariant "held cells within the charges in use"
  held_count() <= mon_charged + spy_charged;

invariant "frozen event is kept and charged"
  spy_frozen
  -> (handle[frozen_handle].state = EVENT_SENDING & handle[frozen_handle].kept
      & handle[frozen_handle].spy_charged & handle[frozen_handle].walk = WALK_NONE
      & handle[frozen_handle].primary != PRIMARY_WAITING
      & handle[frozen_handle].primary != PRIMARY_TAKEN);

invariant "release registered only while frozen"
  release_sent -> spy_frozen;

invariant "spy charge only on a kept event"
  forall h: handle_t do
    (handle[h].state = EVENT_SENDING & handle[h].spy_charged) -> handle[h].kept
  end;

invariant "walk owed exactly when the primary and both holders are done"
  forall h: handle_t do
    (handle[h].state = EVENT_SENDING & handle[h].kept)
    -> ((handle[h].walk != WALK_NONE)
        = (handle[h].primary = PRIMARY_DONE & !handle[h].holder & !spy_holds(h)))
  end;

invariant "holder only while the copy is in flight"
  forall h: handle_t do
    handle[h].state = EVENT_SENDING
    -> (handle[h].holder
        = (handle[h].copy = COPY_QUEUED | handle[h].copy = COPY_READING
             | handle[h].copy = COPY_DONE_SENT))
  end;

invariant "credited cells are covered by the charge"
  forall h: handle_t do
    handle[h].state = EVENT_SENDING
    -> forall i: cell_index_t do
         ((handle[h].cell[i].state = CELL_USED
           | (handle[h].cell[i].state = CELL_STRANDED & !handle[h].cell[i].reported))
          & handle[h].cell[i].credited)
         -> (handle[h].charged | handle[h].spy_charged)
       end
  end;

invariant "monitor queue holds the queued copies"
  forall h: handle_t do
    (handle[h].state = EVENT_SENDING & handle[h].copy = COPY_QUEUED)
    = exists k: place_index_t do k < queue.count & queue.entry[k] = h end
  end;

invariant "leak count matches the cells the walks left"
  leaked_count = stranded_reported & stranded_reported <= stranded;

liveness "every hold ends"
  WITH_RESET = 1
  | forall h: handle_t do
      handle[h].state = EVENT_FREE
      | (!handle[h].holder & !handle[h].kept & handle[h].walk = WALK_NONE
         & !handle[h].charged & !handle[h].spy_charged & !spy_holds(h)
         & handle[h].copy != COPY_QUEUED
         & handle[h].copy != COPY_READING & handle[h].copy != COPY_DONE_SENT)
    end;

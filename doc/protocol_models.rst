Event table protocol models
===========================

The event table's open, lookup, close, expiry, retire, late and free protocol,
with the newest ID and its header ID window, is model-checked in Murphi with
rumur. Three models cover it. The message model checks the protocol between
the units as asynchronous messages. The ID lane model checks the four-stage
lookup pipeline cycle by cycle against an atomic reference. The out-of-order
model checks, also as messages, the out-of-order opens of an ID-ordered class
in data-driven mode, the scheduler's out-of-order set and its places, the
watermark and the offer delay. All are small on purpose: they use the
smallest sizes at which requests meet on one handle, one set, one table entry,
one out-of-order place and one jump candidate.

A fourth model, the held event model, checks the holds of events copied for
monitoring or frozen by the spy: the copy decision and its charge, the spy's
match and freeze with its charge, the keep bit, the release, the release walk,
the charge returns and the handle release.

Running the models
------------------

You run the models with ``make model``. The target calls ``dv/murphi/run.sh``,
which generates each verifier with rumur, compiles it with ``cc -O2 -mcx16``
under ``build/murphi/`` and runs it with a limit of five minutes. The message
model is checked in two runs, one per class setup, because both setups
together take longer than that. The held event model is checked in two runs
as well, with and without reset, because a reset reaches the start state from
every state and would hide a deadlock. The script sets the model's
``CLASS_SETUP`` or ``WITH_RESET`` constant in a copy under ``build/murphi/``
for each run. It prints each step and fails if rumur or the compiler is
missing, a model does not compile, an invariant or assertion fails, or a run
does not complete. The full verifier
output, with any error trace, is left in ``build/murphi/<model>.log``. The
models are not part of CI.

Install rumur from the Debian package of that name. The verifiers use every
core of the machine they are generated on, unless you limit their threads with
``MODEL_THREADS`` (for example ``make model MODEL_THREADS=2``). You can put the
build folder elsewhere with ``MODEL_BUILD_DIR`` and run a subset with
``MODEL_NAMES`` (for example ``MODEL_NAMES=evb_id_lane``).

Message model
-------------

``evb_protocol.m`` models the ports, the trigger and its FIFO, the ID lane as one
atomic step per header or accept, the timeout scanner and the close commit, the
scheduler queues, one egress, the walker and the handle free. Expiries are
queued per handle and committed later, so any open event can time out at any
moment, including after its completion. A message that a receiver does not
expect fails an assertion (a close for a free or reopened handle, a close from a
port that was not accepted, a commit of a handle the table does not hold, a walk
of an event that was not discarded, a descriptor read that belongs to another
event).

Headers and accepts are matched by ID alone. A close retires its way to a
tombstone that holds the ID and class, and a lossy refusal writes a tombstone
where a way is not open. Late and refused fragments end alike in this model,
so a tombstone keeps no close reason. For as long as a tombstone is held, a
header that hits it is late and an accept that hits it is rejected, whatever
the watermarks. An open or refusal takes the first free way, else the first
tombstone.

The block's newest ID is a register of its own. Accepts move it in
trigger-driven mode and judged headers move it in data-driven mode. The model
has no accepts in data-driven mode, where they move nothing. The table forgets
a tombstone by expiry, which frees its way. The model can free a tombstone at
any step once the newest ID is more than 2 past it, the scaled counterpart of
2^30, and frees it in the step that moves the newest ID 4 past it, the
counterpart of 2^31. It also issues no ID while a tombstone of it is held.
The class registers are cleared in the step that moves the newest ID more
than 2 past them.

It checks:

* ownership: one table entry per open handle, a close or expiry never reaches a
  reopened handle, a descriptor is never overwritten before it is read;
* data: every accepted fragment ends exactly once, as emitted or as a late or
  timed-out record, before its handle is freed, and the class share ledger
  balances in every state;
* whole-event drop: no header is accepted into an event a lossy class dropped,
  and no event ID is opened twice within its span;
* tombstones: no two ways hold one ID, no open or refusal finds its own ID in
  a way, the header of a new event is never dropped by the tombstone of an
  earlier use of its ID, and the accept of a new event never meets an open
  event or a tombstone;
* order: the ID-ordered queue ascends in serial arithmetic and the destination
  sees ascending IDs;
* progress: no state is left without an enabled rule, and, in a separate run
  outside ``make model`` (see below), the block can drain from every state.

.. list-table:: Message model sizes
   :header-rows: 1

   * - Item
     - Size
   * - Ports
     - 2, both expected by every class
   * - Handles
     - 2
   * - Table
     - 1 set of 2 ways and no CAM, so every ID collides
   * - Event IDs
     - modulo 8 (newer means 1 to 3 ahead). Registers more than 2 behind the
       newest ID are cleared when it moves. A tombstone can be freed once the
       newest ID is more than 2 past it, and is freed when the newest ID moves
       4 past it or before its ID is issued again
   * - ID window
     - 1. A header 2 newer than the newest ID is beyond the window, and one 3
       newer is always out of window
   * - Classes
     - class 0 lossless, class 1 lossy and completion-ordered where enabled
   * - Shares
     - 3 per class, 2 reserved per open event
   * - Trigger FIFO
     - 1 entry
   * - Destinations
     - 1
   * - Events
     - at most 2 issued between drained states

Four configurations are checked in two runs. Each run takes one class setup
in trigger-driven and in data-driven building. Setup 0 has class 0 ID-ordered
and discarding on timeout. Setup 1 has class 0 completion-ordered and
forwarding partial events, beside the lossy class 1. A start-of-run command is
accepted whenever the block is drained.

The message model leaves out the following, to finish within five minutes:

* ports send only the newest event ID, so a slow port that sends an older ID
  after a newer one exists is not covered here (the out-of-order model covers
  it in data-driven mode);
* IDs advance only while every open event, port and queued accept stays within
  the live span of the 3 newest IDs, and while the newest ID is at most 2
  behind. Registers do not hold IDs back, and a tombstone holds back only the
  issue of its own ID until it is freed. A real jump of more than 2^30, which
  the specification says needs a run start, is not covered;
* the CAM. With 2 handles and 2 ways the table never runs out of entries, so
  the CAM reservation and a lossless refusal for want of a table entry are not
  covered here (the ID lane model keeps 1 way and 1 CAM entry);
* liveness. A liveness run takes longer than the safety run, which is
  already close to the five-minute limit, so ``make model`` checks safety
  only. The property that the block can drain from every state was checked
  by hand, with the line ``liveness "block drains" drained();`` added to a
  copy of the model and two verifier threads. Because a port waiting for
  agreement is not drained, it also shows that every such wait can end. It
  held for setup 0 (6,291,151 states in 426 s) and setup 1 (6,522,187 states
  in 424 s);
* a single destination, with no destination policy and no deficit round robin;
* cells are counted as shares, with one share per fragment;
* the release counter is modelled as a wake flag set by every later release, and
  the orphan wait limit may pass at any time;
* the configuration load while drained, BUSY, and link faults other than lost
  fragments and repeated headers.

Header ID window
~~~~~~~~~~~~~~~~

In data-driven mode every header that misses the open events and tombstones
goes through the window before it is judged. The model keeps the jump
candidate as one register of ID and port, which also serves as the header
waiting for agreement while there is no newest ID. The ID space is scaled
from 2^32 to 8, so 2^31 becomes 4, 2^30 becomes 2 and ``ID_WINDOW`` is 1, the
scaled counterpart of its largest value, 2^29. A header 2 newer than the newest
ID is beyond the window and a header 3 newer is more than 2^30 ahead and
always out of window. Both classes expect both ports, so only a header from
the other port can confirm the candidate.

With a newest ID, a header beyond the window that does not confirm the
candidate is dropped as out of window and becomes the candidate. A header
that confirms it is judged, moves the newest ID and clears the candidate. The
candidate is cleared in the step that moves the newest ID to it or past it.
With no newest ID, after the start state or a run start, a header that does
not confirm the candidate is answered retry for agreement and becomes the
candidate. A port holding such a header is woken when the candidate changes
or the newest ID is set. Its wait limit (``ORPHAN_WAIT``) can pass at any step
while it holds the header, whether or not it has been woken since, because
the wait counts from the first retry answer. The header it then sends is
judged as usual.

The source issues a new ID only while it is at most 2 newer than the newest
ID, so a real jump of the IDs stays within 2^30 and can be followed. A real
jump happens whenever the ports lose the headers of an ID or a newer header
is looked up before an older one. One faulty port, the same for the whole
run, can send corrupted headers in the class setup without the lossy class.
A corrupted header carries the ID 2 past the newest issued ID, which no real
event has. It is sent only while the newest ID is at most 1 behind the newest
issued ID, or among the first two IDs of a run with no newest ID, so its ID
stays beyond the window until it is looked up. The source issues no ID while a
port holds a corrupted header. The faulty port can repeat its corruption, so
it also stands for a link with a constant offset on its IDs.

The window adds these checks:

* a corrupted header is never judged, hits no open event or tombstone, and
  leaves the newest ID, the watermarks and the ways as they were;
* a real jump costs one out-of-window fragment. A real header is never out of
  window while the candidate is a real header of the other port within the
  window of its ID;
* a port waiting for agreement always has an enabled step. Deadlock detection
  covers it, with the wait limit as the step that ends a wait that nothing
  agrees with, and the liveness run (see the list above) shows that every
  wait can end, also with two ports of which one is faulty.

The data check above also covers the window. Every header ends in exactly one
answer, and a real fragment dropped as out of window is counted as dropped,
so every fragment of a real event is built or accounted for.

Agreement at a run start, a wait ended by its limit, a waiting header
replaced by one of another port, a corrupted header that waits or is out of
window, a real header out of window and a real jump confirmed are all
reached. This was confirmed by a run of setup 0 with an error placed on each
of these outcomes.

For the window the model also leaves out the following:

* the wait limit of a corrupted header. The header would then be judged and
  set the newest ID, which *Brandenburg-EVB interface specification*, section
  Header ID window, lists as a case the window does not cover (see case 13);
* corrupted headers in setup 1, and corrupted IDs within the window or behind
  the newest ID, which are judged as real ones;
* the drops before the window (a disabled port, a port not expected by its
  class, a duplicate of the port's previous ID) and classes with one expected
  port, so a port never confirms its own candidate.

ID lane model
-------------

``evb_id_lane.m`` advances the ID lane, the done flags and the close commit by
one clock cycle per rule. The header slot and the accept slot each have four
stages:

1. read the set's tag, with the stage 4 write forwarded;
2. compare with the way (state in flops) and the CAM, with the stage 3 decision
   and the stage 4 write forwarded;
3. read the per-event seen mask and decide, with the stage 4 write (the
   newest processed accept included) and the accept decided in the same cycle
   forwarded (a header that missed in stage 2 compares again with that
   accept);
4. write the tag, way state, CAM, per-event state, ledger and, for a lossy
   refusal, the tombstone and watermark, and respond.

The close commit takes every complete or expired handle in the cycle (two
handles, so at most two per cycle), marks it closed, retires the way to a
tombstone or frees the CAM entry by a direct write and updates the watermark in
the same cycle. In the next cycle it reads the done flags as the received mask
and returns the shares of the ports not seen. A handle is freed once its
received mask is read and every accepted port has closed.

A tombstone hit always counts. The header is late, or refused where the
tombstone is that of a lossy refusal, and the accept is rejected. The table
forgets a tombstone by a direct write of the way state, as for a retire. The
model can make that write at the end of any cycle in which an operation of
the tombstone's ID is in the lane, after the commits of the cycle, so a
retire or a lossy refusal can also leave a free way. Traffic of other sets
moves the newest ID at any time, so every tombstone is treated as one whose
expiry is due. No other operation can see the expiry, and the tag of a freed
way is cleared, as no compare reads it. The way starts with a tombstone of an
earlier event with ID 0. Operations of ID 0 one to three stages behind its
expiry can find the tombstone or miss, and those behind an open of ID 0 that
follows the miss must see the open. A lossy refusal chooses its tombstone's
way in stage 3 and writes it in stage 4 with its watermark update. The next
decide takes both forwarded from stage 4, and a header decided in the same
cycle as a refused accept takes both from the accept. Both slots compare, so
an accept that meets an open event or a tombstone is rejected.

An atomic reference steps in the same order: the stage 4 results of a cycle
(accept slot first), then the done flags written in that cycle, then the
commits. The model checks that every stage 4 result equals the reference
result, that the received mask equals the reference's, that the ledger equals
the reference ledger whenever no received mask is pending, that no handle or
table entry is opened twice, that the way and the CAM never hold one ID, and
that no header is accepted into an event after its commit. The reference
counts a header of a closed or refused event as late or as refused from the
tombstone that the stored table holds when it steps. Where a tombstone of an
operation's ID was freed, or replaced by an open or a refusal, while the
operation was in the lane, the specification leaves the outcome free, and the
result may equal the reference result with or without that tombstone. An
orphan decided in the cycle that a commit moves the watermark past its ID may
also be late (see case 12). A refusal (a retry, a held accept or a lossy drop)
may differ from the reference only where a release happened between stage 3
and stage 4 (see test case 6).

In data-driven mode the lane also holds the newest ID and the jump candidate,
which stage 4 writes in the order of the reference. Stage 3 judges a header
that missed against both, with the stage 4 write forwarded. With no newest ID
the header is answered retry for agreement unless it confirms the candidate.
With a newest ID, a header more than 1 newer is out of window unless it
confirms the candidate, and both answers make the header the candidate. A
judged header moves the newest ID. The reference judges the window in the
same way when it steps, so every window answer must equal the reference
answer. A wait, a waiting header replaced, agreement, an out-of-window answer
and a confirmed jump are all reached, as a run with an error placed on each
showed.

.. list-table:: ID lane model sizes
   :header-rows: 1

   * - Item
     - Size
   * - Ports
     - 2
   * - Handles
     - 2
   * - Table
     - 1 set of 1 way and 1 CAM entry, the way starting with a tombstone of
       an earlier event with ID 0
   * - Event IDs
     - 0 to 2, sent in ascending order by each port, no wrap
   * - Classes
     - 1, ID-ordered, lossless or lossy
   * - Shares
     - 4
   * - Accepts
     - 0 to 2 in order, one in the lane at a time
   * - ID window
     - 1, in data-driven mode

Both building modes, each with the class lossless or lossy, are checked in
one run. The ID lane model leaves out ID wraparound and the 2^30 rule (the
expiry can come at any cycle, and the starting tombstone stands for an earlier
use of ID 0), the newest ID in trigger-driven mode, the wake and the wait
limit of a header waiting for agreement (a port can send it again at any
cycle, so a wait can last for ever, and the message model covers its end), the class of a tombstone (a hit counts whatever
the class), more than one way per set (an open can only take the one way, so
the choice of a free way over a tombstone is covered by the message model
alone), completion-ordered classes, other sets (every operation hits the
same set, so the set compare of the forwarding logic is not exercised), the
egress and walker (a handle is freed as soon as its conditions hold, which
is the fastest reuse), and more than one accept in the lane.

Out-of-order model
------------------

``evb_out_of_order.m`` models data-driven building with two ID-ordered
classes on one destination. Each port sends its headers in ascending ID order
and can lose any fragment by skipping its ID, so a newer event can open before
an older one. The ID lane decides each header in one step against the
watermark, the newest opened ID of the class, the free handles and the place
credits. A header of no open event that is not late and is older than the
newest opened ID of its class opens out of order and takes a place. Without a
free handle, or without a place where one is needed, class 0 answers retry
and class 1 drops the whole event and moves its watermark. A retrying port
sleeps until a release after its decision (a returned place or a freed
handle).

The steps that the design spreads over several cycles are separate rules, so
they interleave with everything else:

* an out-of-order open reaches the set one step after its decision;
* a commit (completion, or timeout at any moment) is followed by the retire
  and the watermark update, and until then a header of the event finds the
  closed handle and is late;
* a dispatched or skipped out-of-order event returns its place to the lane
  one step later, and the release is stepped with the returned credit;
* a handle is freed after its event has been dispatched or skipped and its
  retire has been applied.

Each class offers the older of its linked head and its oldest set entry. The
offer delay of 16 cycles is modelled as a condition rather than a count: an
ID-ordered event is offered only once the watermark update of its close has
been applied and no out-of-order open of its class is between the decision
and the set. This is what the delay must cover, as *Brandenburg-EVB design*,
section Output path, derives it. A discarded event (class 0 on timeout) is
skipped when it is the offered event. A timed-out event of class 1 is sent as
a partial event.

It checks:

* order: each class leaves in ascending ID order (serial arithmetic), and the
  linked queues ascend;
* data: every accepted fragment ends exactly once, as sent or as an error
  record of a discarded event, before its handle is freed;
* whole-event drop and lateness: no event ID is opened twice, a dropped event
  is never opened and no header joins it;
* places: the free places and the places held total 2, the places a class
  holds equal its out-of-order events not yet dispatched or skipped plus its
  returns in flight, and a lossless class that holds no place always finds
  one free;
* progress: a port sleeping on retry always has a release still to come (a
  handle in use or a place being returned), and no state is left without an
  enabled rule;
* unexpected messages: a dispatch of a linked event that is not the head of
  its queue, a dispatch of an out-of-order event that is not in the set, and
  a second header of one event from one port fail an assertion.

Out-of-order opens, a lossy refusal for want of a place, and a lossless
retry for want of a place (with both places held or still on their way back
to the lane) are all reached. This was confirmed by runs with an error placed
on each of these outcomes.

.. list-table:: Out-of-order model sizes
   :header-rows: 1

   * - Item
     - Size
   * - Ports
     - 2, both expected by both classes
   * - Handles
     - 3
   * - Out-of-order places
     - 2
   * - Event IDs
     - modulo 8 (newer means 1 to 3 ahead), ports send the newest 3
   * - Classes
     - class 0 lossless, discarding on timeout, class 1 lossy, forwarding
       partial events, both ID-ordered
   * - Destinations
     - 1

The out-of-order model leaves out the following, to finish within five
minutes:

* the table itself. Tombstones are taken as forgotten at once, so lateness
  rests on the watermark alone, which is the weakest case the specification
  allows;
* cells and shares, so a refusal for space means no free handle;
* a fragment is one message, accepted with its header, so fragments that end
  after the close are not covered here (the message model covers them);
* the configuration with both classes lossless. Both configurations
  together run past five minutes, so ``make model`` checks only the lossy
  class 1. With class 1 made lossless (one line of the start state) the model
  was run once by hand with no error found, 4,156,663 states in 166 s. With
  3 handles two classes cannot both hold out-of-order events, so the
  reservation is exercised only as a refusal of the second place;
* trigger-driven mode, in which no event opens out of order;
* liveness, which rumur did not prove in five minutes. The sleeping-port
  invariant stands in for the lost wake-up it would find;
* registers are cleared once they are 3 behind the newest ID, the scaled
  counterpart of 2^30, and the check of a header far older than the newest
  opened ID never fires at this size;
* destination policy, deficit round robin and the registered compare of the
  head choice;
* the newest ID and its window. A header dropped as out of window is a lost
  fragment here, which the model covers, and the wait for agreement at a run
  start is covered by the message model.

The ID lane model is not extended for out-of-order opens. The decide stage
against the watermark update and the place credits, cycle by cycle, is not
model-checked.

Held event model
----------------

``evb_hold.m`` models the holds of copied and frozen events as messages
between the monitor path, the spy, the hold of the scheduler, the outputs,
the buffer, the walker and admission. Two handles each carry one event whose
cells form one chain of two cells, so a chain can break at its one link.

When an event closes, it is chosen for monitoring or not. A chosen event is
then copied, skipped, or only marked monitored because its own destination is
``MON_DEST``. A copy takes a place in the monitor queue and a charge of the
class maximum event size, and sets the holder flag. The primary is taken only
after that decision, and the take reads the keep bit from the holder flag. A
kept primary reads its cells without freeing them and credits the whole
fragment to its class at its end. A primary without keep frees each cell as
it reads it. A copy always reads with keep and frees nothing.

A copy done is registered once before the hold judges it. The judge clears
the holder flag, and if the primary has not been taken it returns the whole
charge. A take that meets a copy done still in its register is therefore
kept. The release walk of a kept primary is owed once both dones have been
seen, in either order. The hold issues one walk at a time and holds it until
the walker takes it, and the walker runs one job at a time. The frees of a
release walk return nothing to the class. The walk done releases the handle
and returns the whole charge with the cells the walk could not reach. A
primary done without keep releases the handle. A released handle is free at
once and can close its next event.

The spy is the second holder. Arm and disarm writes can come at any step. The
monitor's keep bit is read in the step that takes the primary, and the spy
matches the primary in a later step, before the primary reads its first
cell. An armed spy with no frozen event then either freezes the event or lets
it pass, which stands for both a mismatch and a miss. A freeze needs room
under ``SPY_CELLS`` and is otherwise a free choice. It takes a spy charge of
the class maximum event size for the handle, sets the keep bit, clears the
arming and puts the handle in the frozen register. While the register is
set, no event freezes and the spy can read any cell of the frozen event,
also behind a break, because its chain places may already lie past it. An
arm write in that time leaves the spy armed for the first match after the
release.

A release write is registered only if an event is frozen in that step, and
it is judged in a later step, which clears the frozen register. A release
write in the step of a freeze is therefore ignored. A kept primary owes its
release walk in the step in which the last of three things is judged: its
done, the copy done if the copy was pending at the take, and the release if
the spy froze it. A primary done also judges a registered copy done and
release of its event, and a release can be judged with the copy done of its
event, so any two or all three can meet in one step. After a release and a
new arm, the other handle can freeze while the first still waits for its
primary and its walk. Each spy charge is kept per handle and returned by the
walk done of its handle, beside the monitor's charge if the copy's charge
was kept for the walk.

The link word of a first cell can turn uncorrectable at any step while the
cell is allocated, so the copy, the primary and the walk of one event may
each meet the break or not. A reader that meets it stops after the cell whose
link it read. The cells behind the break stay allocated until the leak sweep
on the next entry to drained. A reset can happen in any state and clears the
whole model.

A message that its receiver does not expect fails an assertion (a copy taken
for an event that holds none, a copy done with no holder, a walk issued for
an event that is not kept or is still read, a walk done of an event that was
not kept or holds no charge, a charge returned with none outstanding, a
second spy charge on one handle, a free of a cell that is not allocated, and
a release of a free or frozen handle).

It checks:

* reads: no cell is read after its free, and no cell is freed while the copy,
  the primary, the frozen spy or the release walk of its event can still read
  it;
* cells: when a handle is released, every cell of its event has been freed
  once and returned to its class once, or was left behind a broken link. A
  cell left behind is counted either by its class or in the leak count that
  comes with the charge return, never by both. An allocated cell that its
  class no longer counts is covered by a charge;
* charges: ``MON_CHARGED`` and ``SPY_CHARGED`` equal the charges held and stay
  within ``MON_CELLS`` and ``SPY_CELLS``. The charge of each copy and of each
  freeze returns exactly once, and the walk done returns the copy's charge
  exactly when the copy was pending at the take. The allocated cells that no
  class counts never exceed ``MON_CHARGED`` plus ``SPY_CHARGED``, the leak
  count equals the cells that release walks left, and no charge is held when
  the block is drained;
* walks: a kept event owes its walk exactly when its primary is done, no copy
  of it is pending and it is not frozen, and never owes a second one;
* handles: a handle is released exactly once, and only after its primary is
  done, its copy has finished, its release is judged, its walk is done and
  its hold flags and charges are clear;
* progress: in the run without reset, no state is left without an enabled
  rule, and from every state a state can be reached in which no hold, freeze,
  walk or charge is left (a ``liveness`` property).

A take that meets a copy done in its register, a kept primary done before its
copy, two copies waiting, both charges held, a walk waiting behind another, a
leak reported by a walk, cells left by a primary without keep and two broken
chains before a drain are all reached. For the spy, a second freeze while the
walk of the first is owed, both spy charges held, copy and spy charges on one
handle, a primary kept for the spy alone, a primary done waiting for the
release or for both holders, a release registered beside a copy done and a
primary at its end, an arm write while frozen, and the walk of a frozen event
with a broken chain are reached as well. This was confirmed with cover
statements in a copy of the model. The checks were also shown to fail with a
keep bit that is never set, a walk owed at a kept primary done while its copy
still reads, a walk that reports no leak, a walk done that keeps the charge,
a judge that ignores the keep bit, and a walk never issued for a broken chain.
For the spy they fail with a walk owed while the event is frozen, a release
that owes no walk, a walk done that keeps the spy charge, a freeze that does
not set the keep bit, a freeze while frozen, a spy charge returned at the
release, and a walk done that returns the copy's charge for every kept event.

.. list-table:: Held event model sizes
   :header-rows: 1

   * - Item
     - Size
   * - Handles
     - 2
   * - Cells
     - 2 per event, in one chain with one link
   * - Monitor queue places
     - 2
   * - Charge
     - 2 cells, with ``MON_CELLS`` at 4 cells
   * - Spy charge
     - 2 cells, with ``SPY_CELLS`` at 4 cells, so both handles can hold one
   * - Spy
     - 1 frozen register, with arm, disarm and release writes at any step
   * - Outputs
     - 2 and ``MON_DEST``
   * - Walker
     - 1, with release walks only
   * - Broken chains
     - at most 2 between drains

The held event model leaves out the following:

* the timing of the choice. The model takes the primary only after its copy
  decision, as *Brandenburg-EVB design*, section Monitor path, arranges (a
  chosen close never takes the bypass, and the earliest dispatch comes two
  cycles after the decision). That timing is not checked here;
* the outputs as queues. Each send moves on its own, which covers every order
  of the sends at the two outputs and ``MON_DEST``, including two events at
  one output, but not the events taken ahead or deficit round robin;
* the prescale counts and the room. Whether an event is chosen and whether a
  copy is skipped for its charge are free choices, and the cap never refuses
  at this size;
* events of more than one fragment, the memory of received masks, and the
  class ledgers beyond the credit of each cell;
* discard walks, which share the walker, and late fragments;
* a break at any link but the first, and the drain itself, which is taken as
  reached whenever both handles are free;
* the match itself. ``MODE``, ``SPY_MATCH``, the pool and headroom terms of
  the spy's room and the copies charged in the same cycle are free choices,
  so the model does not check which event freezes or that a miss is counted
  in ``SPY_MISSES``, nor the record registers or the interrupt;
* the spy's reads in detail. Its chain places, its last cell and the wait
  limit are not modelled, and a read is taken as done within its register
  access, so a read still waiting for a slot when its access ends at the
  wait limit is not covered (see the open points);
* the timing from the take to the match. Any number of steps can fall
  between them, which covers the one cycle of the design and more.

Decisions
~~~~~~~~~

These points were decided to write the held event model and must also go
into the specification.

* A primary starts, for the keep bit, when the scheduler dispatches it. A
  copy that finishes in that cycle is judged after the keep bit is read.
* A reader that meets an uncorrectable link word has read the cell that
  holds it. A primary without keep and a release walk free that cell, and
  only the cells behind it are unreached.
* A link word can turn uncorrectable between the reads of the copy, the
  primary and the walk, so they can stop at different points of one chain.
* A kept primary credits the whole fragment to its class, also the cells
  behind a break, so the cells its walk leaves are counted in the leak count.
  The cells that a primary without keep leaves stay counted by their class
  until the drain and are not in the leak count.
* A kept primary done that meets a copy done in its register owes the walk,
  and the judge of that copy done owes none, so every hold has one walk.
* Owed release walks are issued one at a time in any order.
* A copy done returns its charge whole only if the primary has not been
  taken. The keep bit does not decide it, because for a spy match it is
  complete only a cycle after the take (see the counterexample below).
* A primary kept for the spy alone, whose copy finished before the take or
  that has no copy, gets a release walk that returns the spy charge only.
* A ``RELEASE`` write is qualified by ``FROZEN`` in the cycle of the write,
  so a release registered while no event is frozen can never end a later
  freeze.
* The frozen spy can read any cell of its event until the release is judged,
  so a kept primary done before the release owes no walk until then.
* The spy charge is owed per handle and returns with the walk done of that
  handle, so two spy charges can be held after a release and a new arm.

Counterexample
~~~~~~~~~~~~~~

**Copy done between the take and the match.** A run with the whole return
of a copy done decided by the keep bit, and the keep bit completed in the
match step, failed the check that the allocated cells no class counts are
covered by the charges. That is the reading in which the spy's later match
completes the keep bit on which a copy done is judged:

#. Handle 1 closes, is chosen and copied. The copy's charge is taken and the
   holder flag set.
#. The primary is taken while the holder flag is set, so it is to be kept
   for the copy.
#. The copy reads both cells, and its done is registered and judged before
   the spy's match. The keep bit is not yet complete, so the charge returns
   whole.
#. The spy does not match, and the primary reads both cells with keep and
   credits them to the class.

Both cells are then allocated and counted by no class and no charge, so
admission can hand them out twice, and the walk done would later return the
same charge a second time. Decision: the whole return is decided when the
monitor's keep bit is read, as *Brandenburg-EVB design*, sections Monitor
path and Spy path, state, and a copy done judged between that read and the
match keeps its charge for the walk.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected outcome
   * - Copy done between the take and the match
     - Class with ``MON_PRESCALE`` 1, ``MON_DEST`` idle, the spy armed in
       ``MODE`` 3 and then in ``MODE`` 0 on the event's ID. Stall the
       primary's destination until the copy is nearly sent, then release it
       so that the dispatch falls in each of the 4 cycles around the copy's
       last beat.
     - Whenever the primary is kept, ``MON_CHARGED`` stays up until its
       cells are freed after both sends (and the release, when frozen), and
       falls once. No cell is freed twice or leaked, and the shared pool is
       whole when the block drains.
   * - Second freeze before the first walk
     - Spy armed in ``MODE`` 2 on a stalled destination. Freeze event A,
       release it, arm again and freeze event B while A waits at the
       stalled output. Release B, then unstall the output.
     - ``SPY_CHARGED`` holds both charges while A waits and falls by one
       charge as the cells of each event are freed. A's release does not
       free B's cells, and B stays readable until its own release.
   * - Release with both dones
     - Copied event frozen by the spy. Write ``RELEASE`` so that it falls in
       the cycle of the primary's last beat and of the copy's last beat, and
       in each order around them.
     - The cells are freed once after the last of the three, and both
       ``MON_CHARGED`` and ``SPY_CHARGED`` fall by one charge then.
   * - Release that meets a freeze
     - Spy armed, a matching event dispatched in the cycle of a ``RELEASE``
       write with no event frozen.
     - The release is ignored and the event stays frozen until the next
       ``RELEASE``.

Open points
~~~~~~~~~~~

* **Spy read at the wait limit.** *Brandenburg-EVB design*, section Spy path,
  drops a spy read that returns after its access has ended at the wait limit.
  A read that is still waiting for a slot then could be granted after a
  ``RELEASE`` write, once the walk has freed its cell. Its data is dropped,
  but its ECC check could count an error of a reallocated cell. The wait
  limit should also withdraw a read that has not been granted.

Results
-------

The figures are those of one run of ``make model``, with
``MODEL_THREADS=2``, on an 8-core machine shared with other jobs under a
load of about 3 to 8. Run times depend on the load. The two runs of the
message model are the closest to the five-minute limit.

.. list-table:: Model results
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Run time
     - Result
   * - evb_protocol, setup 0
     - 6,291,151
     - 37,358,930
     - 86 s
     - no error
   * - evb_protocol, setup 1
     - 6,522,187
     - 33,539,727
     - 80 s
     - no error
   * - evb_id_lane
     - 2,745,624
     - 6,801,457
     - 58 s
     - no error
   * - evb_out_of_order
     - 5,335,519
     - 28,126,231
     - 50 s
     - no error
   * - evb_hold, with reset
     - 429,736
     - 2,722,645
     - 4 s
     - no error
   * - evb_hold, without reset
     - 429,736
     - 2,292,909
     - 11 s
     - no error

Counterexamples and decisions
-----------------------------

The counterexamples below were found by these runs:

* cases 1 to 6, runs of the design as first described in *Brandenburg-EVB
  design*, section Event table;
* cases 7 to 9, runs of the out-of-order model with one condition of the
  design removed;
* case 10, a run of the message model with a tombstone rule that was proposed
  for *Brandenburg-EVB interface specification*, section Late fragments, and
  not adopted;
* cases 11 and 12, the first runs of the ID lane model with tombstone expiry;
* cases 13 to 15, runs of the message model with the header ID window as
  first drafted for *Brandenburg-EVB interface specification*, section Header
  ID window;
* case 16, a run of the ID lane model with the window registers read in
  stage 3 without the stage 4 write.

The models now contain the fix, and each decision must go into the
specification.

1. **Handle freed while a late fragment waits for the walker** (message model).
   The design frees a handle once the event is closed, every accepted port has
   closed, the egress or walker has finished and the scheduler has unlinked it.
   A fragment that closes after the timeout commit is late and goes to the
   walker, which reads its descriptor at (handle, port). The handle met every
   free condition while that walk was still queued, so the next event on the
   handle could overwrite the descriptor before the walker read it. Decision: a
   handle is also held until every late fragment of it has been walked.

2. **Stale expiry after two reopenings** (message model). An expiry for handle 0
   was queued, the event completed, and handle 0 was freed and reopened twice.
   With a one-bit generation the queued expiry matched again and timed out the
   newest event at once. Decision: a handle is not freed while an expiry for it
   is queued. The generation check then only has to reject expiries of closed
   handles, and no generation width depends on the scanner queue depth.

3. **Header accepted after the commit** (ID lane). A header hit the open way in
   stage 2, the event was committed by a timeout while the header was in stage
   3, and stage 4 accepted it in the next cycle. The commit had already returned
   that port's share, so the ledger would count it twice. Decision: stage 4 turns
   an accept or duplicate on a handle whose closed flag is set into a late drop.
   The closed flags are flops written by the commit, so a header in stage 4 in
   the commit cycle is in the event and one in a later cycle is late.

4. **Two opens take one handle** (ID lane, data-driven). Headers for two new IDs
   one cycle apart both decided to open in stage 3 and took the same free
   handle, because the first open writes the free list and the class ledger only
   in stage 4. Decision: stage 3 takes the handle free list and the class ledger
   with the stage 4 open forwarded, beside the tag, way state and per-event
   state that the design already forwards.

5. **ID-ordered opens out of order** (ID lane, data-driven). A header for ID 1
   opened its event, and a header for ID 0 one cycle behind it opened too,
   because the newest-opened register is written in stage 4. Decision: the
   newest-opened register of a class is also forwarded from stage 4 to stage 3.

6. **Refusal on stale admission state** (ID lane, data-driven). A header was
   refused in stage 3 in the same cycle as a handle free. The reference, stepped
   at stage 4, would have opened the event. The refusal is safe only if the port
   re-sends. Decision: a retry carries the release counter value read in stage
   3, together with the admission state it was decided on, so a release in that
   cycle or later wakes the port. A held accept is offered again in the same
   way.

7. **Offer ahead of an open on its way to the set** (out-of-order model, with
   the offer condition reduced to the watermark update). Class 1 IDs 0 and 1
   are issued. Port 0 loses ID 0 and sends ID 1, which opens in order. Port 1
   sends ID 0, which opens out of order and takes a place. Both time out and
   both watermark updates are applied. ID 1 is offered and sent before the
   open of ID 0 has reached the set, and ID 0 is sent after it. Decision: an
   ID-ordered event is not offered while an out-of-order open of its class
   decided before its close moved the watermark can still be on its way to
   the set.

8. **Offer ahead of the watermark update** (out-of-order model, with the offer
   condition reduced to the set fill). Class 1 IDs 0, 1 and 2 are issued. ID 0
   opens from port 1, ID 2 opens from port 0 (which lost ID 1), and port 1
   sends ID 1. IDs 0 and 2 time out and are sent before their watermark
   updates are applied. The header of ID 1 is then decided, finds no
   watermark, opens out of order and leaves after ID 2. Decision: an ID-ordered
   event is offered only after the watermark update of its close is visible to
   the decide stage. Together with case 7 this is the 16-cycle offer delay.

9. **Handle freed ahead of its retire** (out-of-order model, with the free
   condition reduced to dispatch or skip). Class 0 ID 0 opens from port 0 and
   times out. It is discarded, skipped at the head of its queue and its handle
   is freed before the retire and watermark update of its close. Port 1's
   header of ID 0 then finds neither a table entry nor a watermark and opens
   ID 0 a second time. Decision: a handle is freed only after the retire and
   watermark update of its close.

10. **Tombstone revived by its class watermark** (message model, data-driven,
    with a tombstone hit counted only while the watermark of the tombstone's
    class covers the ID, and a tombstone forgotten once its ID leaves the live
    span). Class 0 event 0 times out with port 1 silent, so way 0 keeps a
    tombstone of ID 0 and class 0. IDs 1 to 5 pass without an open, and the
    2^30 rule clears the class 0 watermark, so the tombstone no longer counts.
    ID 0 returns as a class 1 event, and port 1 sends its header. Before that
    header is decided, class 0 event 1 opens in way 1 (way 0 holds the
    tombstone) and times out, which sets the class 0 watermark to 1. The
    tombstone of ID 0 counts again, and the header of the new event 0 is
    dropped as a late fragment of class 0, although the watermark of its own
    class is clear. At full size a watermark that has moved 2^31 past a
    tombstone comes back to it after the next 2^31 IDs, so no watermark can
    tell an old tombstone from a current one. Decision: a tombstone hit is
    never judged by a watermark. It counts for as long as the tombstone is
    held, and the table forgets a tombstone by expiry against the newest ID.
    It can free the tombstone once the newest ID has moved more than 2^30
    past it, and must free it before the newest ID has moved 2^31 past it, so
    a returning ID never meets it. The message model now frees a tombstone at
    any step once the newest issued ID is more than 1 past it, and before its
    ID is issued again, and finds no error. With that last condition removed,
    so that a tombstone can stay until its ID returns, it finds the header of
    the returning event dropped by the old tombstone in 17 steps.

11. **Retry behind a rejected accept** (ID lane, trigger-driven). The accept of
    ID 0 and a header of ID 0 from port 1 one cycle behind it enter the lane.
    The accept compares against the starting tombstone, which is then freed,
    so the header misses. The accept is rejected, and the header is decided in
    the cycle of the accept's stage 4 write of the newest processed accept. It
    reads the old value and is answered retry, where the reference finds an
    orphan. Decision: the newest processed accept changes at the end of the
    accept's decide cycle, as the watermarks do, so the next header decide
    sees it. The ID lane model forwards it from stage 4 to stage 3.

12. **Orphan decided as a newer event closes** (ID lane, trigger-driven,
    lossy). The accept of ID 0 is rejected by the starting tombstone. The
    accept of ID 1 opens in the way and replaces the tombstone, so a header
    of ID 0 that follows misses, and because the accept of ID 0 has been
    processed it is decided an orphan. Event 1 times out in the cycle of that
    decision, and the commit moves the watermark past ID 0. The reference,
    which steps the commit before the header's stage 4, finds the header late.
    Both outcomes drop the header, but they are counted and recorded
    differently. At full size the same race needs only an accept that is
    rejected for its ID and the close of a newer event of its class. Decision:
    the order of a header decision and the close of another event in the same
    cycle is free, so such a header is an orphan or late. The ID lane model
    accepts either, and *Brandenburg-EVB interface specification*, section
    Requests that meet, lists the race.

13. **Corrupted header starts the run** (message model, data-driven). After
    the start, port 0 sends the header of event 0 and port 1 a corrupted
    header with ID 2. Port 0's header is answered retry for agreement. Port
    1's header does not lie within the window of ID 0, so it is answered retry
    as well and takes the place of the waiting header. Port 1's wait limit
    passes first, and its header is judged as usual. It opens event 2, which
    no source has sent, and sets the newest ID to 2. At full size the real
    IDs then lie far behind or far ahead of the newest ID. Decision: the
    specification keeps this outcome and lists it among the cases the window
    does not cover. The model leaves out the wait limit of a corrupted header,
    so the real header ends every such wait.

14. **Port confirms its own jump** (message model, data-driven, with a
    candidate confirmed by any header newer than it by 1 to ``ID_WINDOW``).
    The newest ID is 0. The faulty port sends a corrupted header with ID 2,
    which is out of window and becomes the candidate. Event 1 is issued, and
    the same port sends a corrupted header with ID 3. It is newer than the
    candidate by 1, so it confirms it, is judged, opens event 3 and moves the
    newest ID to 3. A link whose IDs are off by a constant does this with its
    second header. Decision: a header confirms the candidate from another
    port. The candidate's own port confirms it only for a class that expects
    that port alone, where nothing else can.

15. **Real jump costs two fragments** (message model, data-driven, with a
    candidate confirmed only by its own ID from another port or by a newer
    ID, and without corrupted headers). The newest ID is 0. Event 1 is issued
    and lost on both links. Port 1 sends the header of event 2, then event 3
    is issued and port 0 sends its header. Port 0's header of ID 3 is looked
    up first, is out of window and becomes the candidate. Port 1's header of
    ID 2 is older than the candidate, so it does not confirm it and is out of
    window as well. Ports that lag each other by one event lose a fragment
    each at every jump. Decision: a header from another port confirms the
    candidate when its ID lies within ``ID_WINDOW`` of it, older, equal or
    newer.

16. **Window registers read before the stage 4 write** (ID lane,
    data-driven, with the newest ID and the candidate taken in stage 3 from
    their registers alone). Port 0's header of ID 0 is judged and sets the
    newest ID in stage 4. Port 1's header of ID 1 is decided in stage 3 in the
    same cycle, finds no newest ID and is answered retry for agreement, where
    the reference judges it and opens event 1. Decision: the newest ID and
    the candidate are forwarded from stage 4 to stage 3, as the watermark and
    the newest processed accept are.

Other decisions
---------------

These were needed to write the models and must also go into the specification.

* The shares of unseen ports return in the cycle after the commit, with the
  received mask read, so the seen mask includes a header written in stage 4 of
  the commit cycle. Returning them in the commit cycle from the stored seen mask
  would return the share of such a header a second time.
* The trigger accepts at most one per 16 cycles, so only one accept is in the
  lane at a time. A held accept returns to the head of the trigger FIFO and no
  later accept overtakes it.
* A lossless class in data-driven mode and a held accept are woken by any
  release after the decision (cells, shares, handles or table entries).
* A returned out-of-order place is a release, stepped in the cycle its credit
  reaches the lane, not in the cycle the scheduler frees it. A retry decided
  between the two would otherwise sleep with a place free.
* A dropped lossy event moves its class's watermark in the decision, so its
  later headers are late even when no tombstone is written.
* A lossy refusal chooses the way of its tombstone in the decision, as an open
  does. If every way was open then, no tombstone is written, even when a way
  is retired before the write.
* The wait limit of a header waiting for agreement counts from its first
  retry answer. If a re-send restarted it, two ports whose headers disagree
  would wake each other for ever.
* A tombstone must be forgotten by the time the newest ID has moved half the
  ID space past it, as the specification requires, and not only before its
  ID returns. A header that hits a tombstone is judged and moves the newest
  ID, so a corrupted ID that met the tombstone of an earlier lap would move
  it. The message model frees a tombstone in the step that moves the newest
  ID half the ID space past it.

Open points
-----------

These follow from the models but are not shown by a counterexample.

* **Tombstone aliasing after an ID wrap.** A tombstone stays in its way until an
  open needs that way. If a set is not opened into for 2^32 IDs (about 72
  minutes at one accept per microsecond), the old tombstone holds an ID that
  returns, and the first header of the new event hits it and is dropped as
  late. The table therefore frees a tombstone once the newest ID seen is two
  or three quarters of the ID space past it, which the newest ID must pass
  through before it can come round. The message model reaches this case at
  its own scale, where a tombstone can stay until its ID is about to return,
  and the top-level tests ``tb/id_wrap_tombstone`` and
  ``tb/id_wrap_two_classes`` cover it at full size.
* **Per-event state writes.** In trigger-driven mode the accept slot's open and
  the header slot's seen update can write the per-event state in the same cycle.
  The seen masks must therefore be in flops, or the open must not need a write
  to the seen-mask memory.
* **CAM reservation.** Each enabled lossless class keeps one CAM entry, so the
  CAM must have at least as many entries as there can be lossless classes.
* **Lossy drop with no free way.** When a lossy event is dropped while its set
  and CAM are full, no tombstone is written. Its later fragments are still
  dropped as late through the watermark, which the dropped ID has moved, so the
  event is never built in part.

Test cases
----------

Each case below belongs to the counterexample or open point of the same name.
The expected outcomes assume the decisions above.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected outcome
   * - Late walk holds the handle
     - Data-driven lossless class with discard on timeout and the shortest
       timeout. Port 0 sends a fragment long enough to close after the timeout
       commit, and port 1 sends nothing. Then send new events until the handle
       is reused, with port 0 active on it.
     - The late fragment is counted and its cells are freed once. The handle is
       not reused before the walker has read the late descriptor. No double free
       or leak is flagged, and the next event on the handle is emitted intact.
   * - Expiry queued across reuse
     - Trigger-driven, 2 handles in use at most (use CAM or handle pressure),
       shortest timeout. Complete each event within a few cycles of its
       deadline, so expiries are queued for events that then complete, and
       keep reopening the same handles.
     - No event closes as timed out before its own deadline. Each handle is
       freed only after its queued expiry has been dropped.
   * - Header meets the commit
     - Trigger-driven. Send the second port's header for an event so that its
       lookup is in stage 3 in the cycle the timeout commits the event (sweep the
       header arrival over the 4 cycles around the deadline).
     - A header whose stage 4 falls after the commit cycle is late and its share
       is not returned twice. The ledger invariant holds and the event closes
       with the fragments accepted before the commit.
   * - Back-to-back opens
     - Data-driven, two ports send first fragments of IDs n and n+1 on
       consecutive cycles while exactly one handle is free, then while shares
       for exactly one event remain.
     - One event opens. The other header gets retry and opens after a release.
       No handle is shared and the ledger never goes negative.
   * - ID-ordered open order
     - Data-driven ID-ordered class. Port 0 sends ID n+1 and port 1 sends ID n
       one cycle later, both first fragments.
     - ID n+1 opens and ID n is dropped as late. The destination receives IDs in
       ascending order.
   * - Refusal at a release
     - Data-driven lossless class with one event's worth of shares. Send a new
       event's first header so that its stage 3 falls in the cycle a handle is
       freed, and no later release follows.
     - The port re-sends without another release, the event opens, and no
       fragment is dropped.
   * - Open on its way to the set
     - Data-driven ID-ordered class with forward on timeout and the shortest
       timeout. Port 0 loses ID n and sends ID n+1, and port 1 sends ID n so
       that it is decided within 8 cycles before ID n+1 closes. Sweep the
       arrival of ID n over the 16 cycles around that close.
     - ID n is either late or opens out of order. If it opens, ID n leaves
       before ID n+1. No event leaves after a newer event of its class.
   * - Watermark ahead of the offer
     - Data-driven ID-ordered class with forward on timeout. Events n and n+2
       open, port 0 loses ID n+1, and both time out in the same cycle. Port 1
       sends ID n+1 in each of the 16 cycles after that commit.
     - ID n+1 is late, or opens out of order and leaves between n and n+2.
       ID n+2 never leaves before an event with a lower ID that is still
       sent.
   * - Free after the retire
     - Data-driven ID-ordered class with discard on timeout and the shortest
       timeout. Port 0 sends ID n and port 1 sends nothing until the event
       times out, then sends ID n in each of the 8 cycles after the commit.
     - Every header of ID n from port 1 is late. ID n is not opened again and
       is recorded once as timed out.
   * - Tombstone after a wrap
     - Open and close an event with ID x. Then send events whose IDs step
       through the 32-bit space in increments below 2^30 and map to other sets,
       until the ID returns to x, and send event x again. The top-level test
       ``tb/id_wrap_tombstone`` and the event table test
       ``event_table_tomb_stale`` run this in both building modes.
     - Event x opens and is built. It is not dropped as late.
   * - Tombstone revived by its class watermark
     - Data-driven. Close event x of class 1, send class 1 events whose IDs
       step round the 32-bit space by 2^30, then event x + 1 of class 1, so
       that the class 1 watermark has come round past x. Send event x as class
       0 (top-level test ``tb/id_wrap_two_classes``). Headers of a remembered
       ID with another class field, and headers as the newest ID moves 2^30
       and 2^31 past a remembered ID, are covered by the event table tests
       ``event_table_tomb_class_field``, ``event_table_tomb_expiry`` and
       ``event_table_tomb_forget_race``.
     - Event x of class 0 opens and is built, and none of its fragments is
       late. A header of a remembered ID is dropped under the remembered
       class until the newest ID has moved more than 2^30 past it, either
       outcome is accepted until the table must forget it, and after that the
       header is treated as that of a new event.
   * - Retry behind a rejected accept
     - Trigger-driven. Remember event x of class 0, and move the newest ID
       2^31 past x. In the cycles around the move, send an accept of ID x of
       class 1 and a header of ID x one cycle behind it.
     - The accept is rejected or opens event x. If it is rejected, the header
       is late under class 0 or an orphan, and it is never held for retry.
   * - Orphan decided as a newer event closes
     - Trigger-driven. Send the accepts of IDs x + 1 and x of one class, so
       that the accept of x is rejected. Send a header of ID x so that it is
       decided in the cycle that event x + 1 times out (sweep the header over
       the 4 cycles around the deadline).
     - The header is an orphan or late, and is counted and recorded once as
       such.
   * - Corrupted header starts the run
     - Data-driven, two ports, ``ID_WINDOW`` 16. After a run start, port 1
       sends a header with ID 2^28 and port 0 the header of event 0 one cycle
       later. Neither port sends another header until ``ORPHAN_WAIT`` cycles
       have passed.
     - Both headers are answered retry for agreement and wake each other.
       Port 1's wait ends first, and its header opens event 2^28 and sets the
       newest ID to 2^28, as the specification lists among the cases the
       window does not cover. Port 0's header is then judged and opens event
       0.
   * - Port confirms its own jump
     - Data-driven, two ports expected by the class, ``ID_WINDOW`` 16. Run
       events 0 to 9 on both ports. Then port 1 sends IDs 2^28 + 10 and
       2^28 + 11 while port 0 sends 10 and 11.
     - Both headers of port 1 are out of window and counted in
       ``OUT_OF_WINDOW_FRAGS``. The newest ID stays below 2^28, and events 10
       and 11 are built from port 0 and time out without port 1.
   * - Real jump with lagging ports
     - Data-driven, two ports, ``ID_WINDOW`` 16. Run events 0 to 9, then skip
       to 1,000. Port 0 sends 1,001 before port 1 sends 1,000, so that
       port 0's header is looked up first.
     - Port 0's header of 1,001 is out of window. Port 1's header of 1,000
       confirms it and opens event 1,000, and every later header is judged.
       ``OUT_OF_WINDOW_FRAGS`` is 1.
   * - Window registers forwarded
     - Data-driven, two ports, ``ID_WINDOW`` 16, after a run start. Port 0
       sends event 0 and port 1 event 1 so that their lookups are one cycle
       apart, in both orders. Then, after event 9, both ports send event 100
       one cycle apart.
     - The first header of the run waits for agreement, the second confirms
       it, and both events open. The first header of event 100 is out of
       window, the second confirms it and opens event 100, which times out
       without the first port's fragment. ``OUT_OF_WINDOW_FRAGS`` is 1.

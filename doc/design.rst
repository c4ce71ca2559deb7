Brandenburg-EVB design
======================

Brandenburg-EVB is built as eleven units around one clock and one reset. Each
fragment is parsed at its port, looked up in the event table by its header,
packed into 64-byte cells and written into the cell buffer while it arrives.
When the last expected fragment of an event closes, or the event's deadline
passes, the close commit closes the event and hands it to the scheduler. The
output of the event's destination walks the cells of each fragment, adds the
framing and frees every cell once it has been read. This page describes how
the units do that. What is seen at the ports is specified in the interface
specification.

Clock, reset and builds
-----------------------

``rst_ni`` is synchronized by ``evb_reset_sync`` in ``evb_top``, and every
unit uses the synchronized reset. Each fragment port and the trigger FIFO have
a synchronizer of their own, because their ready outputs come from flops
cleared by it and the core reset net is too heavily loaded for a port path.
Ready outputs are low in reset and high in the first cycle after it. No RAM content is used before it is written: free
lists, handle lists and the lazy counters of the allocator hand out
never-used entries first.

The sizes live in ``evb_pkg``. A build is selected by a define: none for the
full build, ``EVB_BUILD_REDUCED`` for the layout build (4 ports, 1,024 cells,
64 handles) and ``EVB_BUILD_FORMAL`` for the proofs (4 ports, 32 cells,
8 handles). Every unit is written for all three.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Unit
     - Submodules
     - Job
   * - ``evb_ingress`` (x16)
     - ``evb_cell_packer``, ``evb_chain_tracker``
     - Parser, header check, CRC-32, lookup request and retry, two-cell
       ping-pong packing, four interleaved chains, descriptor and close.
   * - ``evb_cell_alloc``
     - ``evb_alloc_bank``
     - Per-bank free lists with lazy init and a four-row prefetch, push
       buffers for four frees per cycle, allocation state, double-free and
       leak checks, cell counts.
   * - ``evb_buffer``
     - ``evb_write_steer``, ``evb_read_arb``
     - Eight data banks with SECDED (72,64), read arbitration, write
       steering with the starvation guard, returns per output in issue
       order, frees of read cells.
   * - ``evb_frag_store``
     - ``evb_desc_store``, ``evb_link_store``, ``evb_link_queue``,
       ``evb_walker``
     - Descriptors per port bank, SECDED link banks with write queues,
       forwarding and aging, the walker for discard and release walks.
   * - ``evb_event_table``
     - ``evb_id_lane`` (with ``evb_id_lookup``, ``evb_accept_queue``,
       ``evb_open_space``, ``evb_id_decide``), ``evb_way_state``,
       ``evb_handle_state``, ``evb_handle_pool``, ``evb_watermarks``,
       ``evb_table_close``, ``evb_table_errors``
     - ID lane, done flags and completion, handle pool and release, close
       records, error records.
   * - ``evb_timeout``
     -
     - Deadlines, the scan of two handles per cycle and the close commit.
   * - ``evb_admit``
     - ``evb_admit_room``
     - Class ledgers, dynamic threshold, admission flags, release counter,
       monitoring charges, leaked cells and the charge room.
   * - ``evb_busy``
     -
     - BUSY causes, hysteresis, minimum time, busy-time counters.
   * - ``evb_sched``
     - ``evb_dest_select``, ``evb_sched_records``, ``evb_sched_commit``,
       ``evb_sched_queues``, ``evb_drr``, ``evb_sched_dispatch``,
       ``evb_sched_release``
     - Event records, destination policies, 16 linked queues, deficit round
       robin, handle release.
   * - ``evb_egress`` (x4)
     - ``evb_egress_walk``
     - Descriptor read-ahead, four-chain walk with read credits, framing,
       event CRC-32.
   * - ``evb_csr``
     - ``evb_csr_cfg``, ``evb_csr_stats``, ``evb_error_queue``
     - APB4 registers, shadowed configuration, drained check, statistics,
       error-record queue, interrupt.

Shared pieces are ``evb_fifo``, ``evb_rr_arb``, ``evb_secded_enc`` and
``evb_secded_dec`` (a Hsiao code whose check matrix ``evb_secded_pkg`` builds
at elaboration), ``evb_crc_pkg``, ``evb_reset_sync`` and the RAM wrappers
``evb_ram_1rw`` and ``evb_ram_1r1w``. The wrappers take their macro choice
and tiling from ``evb_ram_pkg`` and share the row select and output register
of ``evb_ram_read_stage``.

Fragment path
-------------

Each port keeps two fragment records. The front record is parsed and looked
up while the back record, already accepted, ended and closed, finishes its
cells, link writes and descriptor. So a port starts the next header while
the previous fragment is still being written, and takes one word per cycle
across fragment boundaries once its fragments are longer than the lookup
time. The header check is computed when word 2 arrives and the lookup request
leaves in the next cycle. The packer fills two cells while the disposition is
pending and lowers ``tready`` only when a word needs a third cell.

The port also follows the word position ahead of its two-word input queue.
It loads the length field as word 2 goes in, and when the next word is the
trailer it registers a hold until the front record has its final answer or
needs none. ``tready`` is the queue's registered ready gated by that
registered hold, so it has no path from the port inputs. Holding the trailer bounds the
work left after the last trailer of an event. Without it, 16 empty fragments
that end together leave their headers queued at the ID lane, and the last
one is answered 15 cycles after the first.

The 16 header requests meet in a round-robin arbiter in ``evb_top``. The
response of the ID lane returns to its port five cycles after the lane takes
the header.

Each cell goes to ``evb_write_steer``, which takes two ports per cycle into
a four-entry staging queue, encodes SECDED on entry, and writes two cells per
cycle into banks that have a prefetched free row. The banks are chosen in the
cycle the reads are granted, and a write keeps out of every bank that an
unblocked read request names in that cycle, because the granted reads share
its bank cycle. When the staging queue holds more than two cells or a cell has
waited four cycles, banks ranked a cycle ahead are reserved for the writes
and blocked for the reads, so reads that all hit one bank cannot starve the
writes. The address returns to the port two cycles after acceptance, and the
cell reaches its bank one cycle later. The port keeps the last four addresses
and queues one link write per cell from the fifth on.

A port closes a fragment in the cycle after it enters the back record, once
its trailer has been taken and checked, and before its last cells are
written. The close sets the done flag, returns the unused grant and carries
the fragment error bit. Once the last address is back and the port's link
queue is empty, the port writes the descriptor into its own bank of
``evb_frag_store``. Until then the descriptor is pending. A fragment that
ends in the front record behind a pending back record closes at once too, so
a port can hold two pending descriptors. Each descriptor bank refuses a read
of its port's pending handle, and every read while a second pending
descriptor waits, as if another reader had won the bank. The handle pool
holds a release while any port has a pending descriptor of that handle. So
the last close of an event comes a few cycles after its last trailer, however
many cells the ports still have to write, and an output that reaches a
pending descriptor waits for it. The descriptor write always takes its bank
at once. The output and walker reads of that bank wait for a cycle in which
the port does not write.

Event table
-----------

The ID lane takes one header and one accept per cycle. Each of the two lanes
reads its own copy of the tag RAM, which answers two cycles after the read, so
a lookup takes the cycles below. They are counted from the transfer of a
header (cycle 0) or the issue of an accept.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Header
     - Accept
     - Step
   * - 1
     - 0
     - Hash the ID to its set and read the tag row.
   * - 2
     - 1
     - Wait for the RAM. Add and subtract ``ID_WINDOW`` to and from the header
       ID.
   * - 3
     - 2
     - Patch the row with the last three row writes, compare the four ways and
       the overflow entries, and compare the ID and set with the table write of
       the cycle. Compare the header ID with the newest ID, the jump candidate
       and the header being decided. Decode the set for the way state select
       of the decide.
   * - 4
     - 3
     - Decide against the handle state, the watermarks, the window flags, the
       way state and the table write of the cycle before, then update the
       flops.
   * - 5
     - 4
     - Write the tag row and answer the header.

The accept lane runs one cycle ahead of the header lane, so an accept and a
header of one ID in the same cycle are decided accept first. The patches and
the correction by the previous cycle's write let back-to-back headers of one
event and two first fragments of one new event see each other.

The compares with the newest row write and the table write are made one stage
early and registered (in header cycle 2 for the patch and in cycle 3 for the
correction). The registers of those writes hold the same values as the open
record and the event facts, which drive the RAM write ports, and synthesis
merges identical registers into one heavily loaded net. A compare on that net
at the start of the decide missed the clock in the paths to the watermarks,
the way state and the handle pool. For the same reason the table
write register keeps its fields between writes, so it is never identical to
the open record.

The set of the ID is decoded in the same stage (header cycle 3, accept cycle
2) and registered as one bit per set for each lane. The decide selects the way
state row of the opening lane with these bits, so the path from the decided
set through the way choice into the way state starts at a flop and not at a
decode of the ID.

The admission result is the last input of the decide, so it is kept out of the
write enables of the way state. The lane passes the way state a separate way
write: whether the event reached the admission check, the set bits, the
admission result and the lossless flag of the class. The way state applies the
admission last, as the choice between an open way and a tombstone, and a
refused lossless event leaves the way as it was. A free overflow entry takes
the fields of the event when the event reaches the admission check, and only
its valid bit waits for the admission. The fields of an entry are read only
while it is valid.

Way state (free, open, tombstone), the overflow entries, the watermarks
and the out-of-order places change at the end of the decide cycle, so the next
decide sees them without a bypass. A retire is a direct write of the way
state. Only the opening lane of the building mode writes rows.

A tombstone keeps the top two bits of its ID (its quarter of the ID space) in
the way state. The newest ID moves at most one step per cycle, by the accept
in trigger-driven mode and by the judged header in data-driven mode, and each
step is less than 2^31. After each step the watermark block marks the two
quarters that are two and three quarters behind the new value, and registers
the marks. In the next cycle every tombstone in a marked quarter becomes free,
and a retire or a lossy drop into a marked quarter writes a free way instead
of a tombstone. The first step that takes the newest ID two quarters past a
tombstone's quarter comes no later than a move of 2^31 past its ID, and the
newest ID cannot come round to that ID without such a step, so a returning ID
meets no stale tombstone. The lookup needs no change, because a freed way is a
miss.

The lane is split into these modules:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``evb_id_lane``
     - Header stages, set select of the open, table and row writes with their
       history, handle and pool updates, watermark requests, release count
       delay, registered results.
   * - ``evb_id_lookup`` (x2)
     - One tag RAM copy, the row patches, the compare of ways and overflow
       entries, and the correction by the table write.
   * - ``evb_accept_queue``
     - Four-entry accept buffer, issue and re-issue of an accept that waits,
       accept stages. The buffer's idle flag enters the drained check, so a
       queued accept counts as in flight until its open takes a handle or it
       is rejected.
   * - ``evb_open_space``
     - Way or overflow entry for an open, reserves of handles, overflow
       entries and places for the enabled lossless classes, out-of-order
       place credits.
   * - ``evb_id_decide``
     - Decisions on the header and the accept, grant and port check per class.
   * - ``evb_id_window``
     - Jump candidate, the window compares of the compare stage and their
       forwarding, the window verdict, and the wake count of held headers.

The decide stage registers its open and join of a handle, and the handle's
flags (in use, closed, seen ports, truncated, mismatch) take them one cycle
later. The next decide and the settle of a commit read the pending open or
join through a bypass, so a second header of the event, a duplicate and a join
that meets the commit are judged as if the flags had already changed.

Done flags are flops per handle and port, set by all ports in one cycle. A
registered comparator per handle reports complete handles. ``evb_timeout``
commits up to two handles per cycle, complete handles first, and owns the
open flag of every handle. The received mask is read one cycle after the
commit, and the retire and watermark update follow one cycle later. A
fragment that closes after the commit is late, and its cells are freed by
the walker.

Each handle also has a fragment error flag, cleared at open and set by a
close with ``crc_error`` or ``length_error`` while the handle is open. It is
read with the received mask, so the close record's status covers exactly the
received ports, as the trailer that the output builds from their descriptors
does. An assertion in the output compares the two at the trailer.

A header of an ID-ordered class in data-driven mode that opens an event
older than its class's newest opened ID is an out-of-order open. The decide
stage already compares every miss with that ID, so it marks the open record
as out of order instead of dropping the header. A miss more than 2^30 older
than the newest opened ID is late. The newest opened ID has a valid bit, so
the first open of a class after reset or a run start is in order.

The lane keeps the places of the scheduler's out-of-order set as credits: a
count of free places and, per class, the places it holds. It takes one at
each out-of-order open and gets them back per class as the scheduler frees
them. A class may take a place only while the free places outnumber the
enabled lossless classes other than itself that hold none, so each enabled
lossless class always finds one. Without a place the open is refused like an
open without space (retry or drop by class, with the tombstone of a dropped
event). Each returned place steps the release counter in the same cycle as
the credit, so a retry answered with the count read before the return still
sees the counter move. ``OUT_OF_ORDER_FULL`` is counted for every refused
header that found no place for its class, whether or not space was also
short.

The header ID window is decided from one-bit flags, so the decide stage holds
no 32-bit compare for it. In header cycle 2 the lane registers the ID minus
and plus ``ID_WINDOW``. In cycle 3 it compares the ID and these two copies
with three references: the newest ID, the jump candidate, and the header in
the decide stage. For each reference it registers whether the header is newer,
beyond the window, more than 2^30 ahead, confirms it as a candidate, is the
same ID from the same port, or has reached it. While a header is in cycle 3,
the header ahead of it is decided and can move the newest ID to its own ID or
become the candidate. The lane registers which it did, and the next decide
takes the flags against that header instead of those against the old register.
In data-driven mode only judged headers move the newest ID, so the header one
cycle ahead is the only value to forward. Assertions compare the selected
flags with flags computed from the current registers.

A header forgets the candidate in the cycle in which it moves the newest ID
to or past it. In trigger-driven mode an accept can reach the candidate, and
a compare of the two registers forgets it one cycle later. No header is
judged against the candidate in that mode, so the delay is not seen.

While there is no newest ID the candidate register holds the header waiting
for agreement. The wake count that held ports compare with
(``accept_count_o``) steps for every processed accept, for every change of
the waiting header and when the newest ID is set, so it can step by up to
three in one cycle. A waiting header is answered with the count after its
own step, so its port does not wake on its own answer. An out-of-window
header makes its error record through the orphan record's slot, because a
header is never both.

Every open also steps the release counter. The admission flag of a class
with room for one event is down in every other cycle, so of two headers of
one new event in consecutive cycles the first can be refused and the second
open the event. The first port must then send its header again to join the
event, and no cell or handle may be released before the event times out.

A class's watermark and newest accepted and opened IDs are cleared when they
fall more than 2^30 behind the newest ID. One class is checked per cycle,
which is far faster than IDs can advance by 2^30. The newest processed accept,
which decides whether a header waits for its accept, is checked the same way
in every cycle. An advance in the same cycle wins over the clear.

A handle returns to its free list when the event is closed, every accepted
port has closed, the scheduler has released it, and the walker has finished
any job for it. These conditions are registered per handle into a ready flag,
and a flag per group of 32 handles marks the groups that hold a ready handle.
The release pick starts after the last handle released and takes the first
ready handle in rotating order, one per cycle. The group flags leave out the
handle picked in the same cycle, so a pick is made in every cycle in which a
ready handle has waited one cycle. A fragment close is the slowest condition
to reach the pick, which is 4 cycles after it, and the free count includes the
handle 2 cycles after the pick. An expiry carries the handle's two-bit open
generation and is dropped if the handle has closed or reopened since.

Deadlines are kept in two banks of even and odd handles. The scanner reads
one handle per bank per cycle, so it covers every handle in 256 cycles at
full size, and queues expiries of open handles for the commit.

Admission
---------

``evb_admit`` keeps a ledger per class. An open debits the class maximum
event size. Each accepted header returns its share less its grant, each
fragment close returns its unused grant (summed over the 16 ports by an adder
tree), each commit returns the shares of expected ports that sent nothing,
and each freed cell returns one cell. A primary that is read with the keep bit
returns the whole cell count of each fragment it has read as a class credit,
up to one per output and cycle. The frees of the release walk that follows
(``cell_free_t.held``) return nothing, because a monitoring charge covers
those cells. The admission flag of each class is
computed in four registered stages and allows for the holds still in flight,
so the ID lane can open one event per cycle on it. Each enabled lossless
class has an effective reservation of at least one maximum event, and keeps
one handle and one overflow entry that other classes cannot take.

Monitoring charges
~~~~~~~~~~~~~~~~~~

The scheduler charges each copy at its choice with the class maximum event
size. The charge counter (``MON_CHARGED``) adds the charges of both commit
slots, subtracts the one return a cycle, and is cleared by the reinit at a
drain. The counter joins the shared use of the classes in stage 2, so from
stage 3 on the free shared cells are net of the charges for admission, the
dynamic thresholds and the reservable cells that BUSY compares.
``MON_CELLS`` caps the counter and is not part of the reservations, so while
nothing is charged admission is exactly as with monitoring off.

A release walk that meets a broken chain cannot free the cells behind the
break. Its charges still return whole, and the cells left behind arrive on
``hold_leak_cells_i`` in the cycle of the returns, once for the walk whether
it returns the monitor's charge, the spy's or both. They are added to a
leaked count that joins the second pair sum of stage 2, so they are missing
from the free shared cells for admission, the reservable cells and the charge
rooms, but not from ``MON_CHARGED``, ``SPY_CHARGED`` or the caps. The reinit of the leak sweep at the
next drain clears the count. Because the return and the leak move in one
cycle and the leak is never larger than the return, the free shared cells
never fall when a charge returns.

A charge reaches stage 4 three cycles after the counter moves. Its size is
kept out of the admission compare: the pool path of every class is closed in
the cycle of a charge and the three cycles after it, while opens that fit the
class reserve go on. The end of such a window advances the release counter,
so a port that was answered retry in it sends its header again.

``mon_room_o`` is registered and bounds the sum of the charges the scheduler
may raise in the next cycle. ``evb_admit_room`` holds it with the charge and
leaked counts. The room is the smallest of three terms, taken from the state
two cycles back and then reduced by the charges and twice the holds since,
including those of the current cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Term
     - Value
   * - Cap
     - ``MON_CELLS`` less the charge counter.
   * - Pool
     - Free shared cells at stage 4, less the holds and charges that stage 4
       does not see yet, less two of the largest class maximum events.
   * - Headroom
     - For each enabled lossless class, its reservable cells less
       ``XOFF_CELLS`` + ``HEADROOM_CELLS``, divided by alpha when alpha is
       above 1, less the charges and twice the holds that the reservable
       count does not see yet. The smallest over the classes. Absent when no
       class is enabled and lossless.

The two events kept out of the pool term are the open that holds in the next
cycle and the open the event table may decide in it, both admitted on flags
that did not know the charge. So the room is zero when a class reserves the
whole buffer, and a charge may be refused while the pool still has up to two
events of room. The room is also zero while the configuration is invalid or
settling.

The room for charges and the monitor's decision form a loop within one cycle,
because the room of the next cycle takes out the charges decided on the room
of this one. ``evb_admit_room`` therefore builds the charge sum of each of the
four sets of valid bits from the charge cells, which arrive ahead of the
decision, and the room that each sum leaves. The valid bits only select one
room and one charge sum for the counters.

A charge of ``X`` cells lowers the free shared cells by ``X`` and the
threshold room of a class by alpha times ``X``, so the reservable count of a
class falls by at most ``X`` times the larger of 1 and alpha. The headroom
term divides the slack by that factor with a shift. It is exact for a class
whose alpha is 1 or less while its reservable cells are set by the free
shared cells, and it is cautious otherwise: with alpha 8 the room is an
eighth of the slack even where the free shared cells limit the class. A hold
can lower the reservable count of its own class by its size in the reserve
and again through its threshold, so holds in flight count twice.

The reservable count trails a charge by 6 cycles and a hold by 7, and the
headroom term takes five more stages (slack, scale, two compares of the
minimum, and the debits). A window of the last 9 registered debits, the
debit of the cycle before and the recent debits of the final stage cover
that delay. The room is held at zero for 16 cycles after the BUSY levels,
the class kinds or alpha change, which covers the same path.

The room also reads a copy of BUSY cause 0, stepped from the same
reservable counts and registered levels as ``evb_busy``, so the two never
differ. The room is zero in every cycle in which the cause is asserted,
including the hysteresis band between ``XOFF_CELLS`` + ``HEADROOM_CELLS`` and
``XON_CELLS`` where the slack alone would allow a charge.

Registers
---------

``MON_CELLS`` is held at the 16 bits of the full build, like the other count
fields, and reaches the block saturated to the build's width. The checks of
``MON_DEST`` against the enabled destinations and of ``MON_CELLS`` against
the buffer are registered as the shadow is written, beside the ``ID_WINDOW``
range, so a load needs no extra cycle. ``SPY_CELLS`` is held and checked in
the same way. ``MON_CHARGED`` and ``SPY_CHARGED`` are read live from their
charge counters. The statistics unit takes the two choice slots of
``mon_stat_t`` in one cycle, for one class or two, and ``EVENTS_SENT`` counts
only outputs whose ``copy`` bit is clear.

Input rate and the cell budget
------------------------------

Admission guarantees that an admitted event never waits for space, so the
buffer must hold every open event whole: the fragments its ports have stored
and the cells still owed to the ports that have not sent theirs. This sets
the input rate when lengths are drawn independently on each port.

A fragment of uniform length from 64 B to 16 KiB takes its length plus the
header and trailer at 4 B per cycle, on average 2,060 cycles with a standard
deviation of 1,180 cycles. After the 97 fragments of a 200,000-cycle run, the
position of one port spreads by about 1,180 x sqrt(97), which is 11,600
cycles or 5.6 events, and 16 ports span about 3.5 of those spreads, which is
20 events. Every event between the slowest and the fastest port is open. On
average each needs 16 x 128.5 cells, about 2,060, so 20 of them need about
41,000 cells against the buffer's 32,768, even if every fragment's size were
known at open. The buffer holds about 16 average events, so once the ports
drift further apart than that the leading ports wait for opens.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Value
     - Source
   * - Mean cells of one event, 16 ports
     - 2,060
     - 16 x mean of ceil(length / 64 B)
   * - Drift between the slowest and fastest port after 200,000 cycles
     - about 20 events
     - range of 16 ports, 3.5 x 5.6 events
   * - Cells needed for the open events
     - about 41,000
     - 20 x 2,060
   * - ``tready`` duty, independent lengths
     - 94.4% to 97.2%
     - ``tb/throughput`` at seeds 28 to 31 (``make test UNIT=tb`` runs
       seed 28)
   * - ``tready`` duty, complementary lengths
     - 100.0%
     - ``tb/throughput_pairs`` (``make test UNIT=tb``)

So the 98% target is missed by the budget, not by a pipeline stage, and the
admission rule is kept. With complementary lengths (``L`` and 16,448 B - ``L``
in turn) the ports stay together and the duty is 100%.

Output path
-----------

``evb_sched`` chooses the destination at open, links ID-ordered events into
their queue at open and completion-ordered ones at commit, and offers each
destination the head of the class chosen by deficit round robin. The charge
is the event's byte count, reported by the output when it finishes. A
destination holds up to 6 events that it has been offered and not finished,
so its output takes the next events while it sends one. A discarded event is
released at once (completion order) or when it reaches the head of its queue
(ID order). Releases leave one per cycle from pending bits per handle, so a
burst of discards cannot overflow a queue.

The top of ``evb_sched`` holds the select, which takes one queue head per
cycle, and the status. The rest is split into these submodules:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Submodule
     - Job
   * - ``evb_dest_select``
     - Destination of each open by hint, event-ID modulo or least load.
   * - ``evb_sched_records``
     - Class, destination and close slot of every handle in flops. The open
       fields and the close fields of each commit slot are in memories, read
       at dispatch.
   * - ``evb_sched_commit``
     - Registers the closes and looks up their queue a cycle later. It
       offers a close straight to an idle destination, links
       completion-ordered closes, marks their discards for release and
       delays the ID-ordered closes.
   * - ``evb_sched_queues``
     - Linked queues, the out-of-order set with its age matrix, the
       registered oldest entry of each queue and the registered head choice.
   * - ``evb_drr``
     - Deficit round robin of one destination (one instance per
       destination).
   * - ``evb_sched_dispatch``
     - Record read, the hold of an offer its destination does not take, the
       events in flight per destination, and the load count of each
       destination.
   * - ``evb_sched_release``
     - Pending release bits per handle and the pick of one per cycle.

An ID-ordered queue is a linked list in opening order, which is ID order
as long as its events open in order. An out-of-order open is not linked.
It goes into a set of 8 entries shared by all queues, each holding the
handle, the event ID and the queue, and an 8 x 8 age matrix that is written
when an entry is filled, by comparing the new ID with the IDs already held.
So the oldest entry of each queue is found from the matrix bits alone,
without a compare at the head choice. Each queue offers the older of its
linked head and its oldest entry, and that compare of two IDs is registered
ahead of the offer. The registered choice has a valid bit that any change of
the linked head or of the queue's oldest entry (link, fill, dispatch, skip)
clears, and the queue offers nothing until it has been computed again. A
queue without entries offers its linked head, and a queue with entries and
no linked event offers its oldest entry, both without the compare. The
oldest entry of each queue is itself registered as a one-hot pick, and the
offer, the pop and the set's count start from that register, so a pop does
not wait for the matrix in its own cycle. A fill or a pop of the set marks
the pick of its queue stale, and the queue offers nothing in the next cycle
while the pick is redone. A queue that holds only set entries therefore
offers again 2 cycles after a fill or a pop. A queue with a linked head loses
no cycle, because its registered choice is redone in that cycle too. The ID of
each linked head is kept per queue. It is written when an event is linked
into an empty queue, and read from a memory of the IDs of the linked events
when the next head loads after a dispatch, which holds back the compare of
that queue for 2 more cycles. An entry is freed when its event is dispatched
to its destination or skipped, and the free is reported to the ID lane with
its class one cycle later.

An ID-ordered event is offered no earlier than 16 cycles after its close
record reaches the scheduler. The close flags of ID-ordered events pass an
11-stage delay on their way to the queues, because the queue path alone
offers an event 5 cycles after its close. The commit moves the watermark
where the decide stage sees it 3 cycles later, and an out-of-order open
decided before that reaches the set and the registered choice within 8 more
cycles, so by the time the event can leave, every older header has either
been judged late or taken its place ahead of it. The scheduler keeps the
order as long as the open record of an older event arrives no more than 11
cycles after the close record of a newer one. Completion-ordered events do
not wait.

Monitor path
~~~~~~~~~~~~

Two submodules of ``evb_sched`` carry the monitoring copies:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Submodule
     - Job
   * - ``evb_sched_monitor``
     - Prescale counts, the choice at the close, the copy decision a cycle
       later, the charges and statistics, and the monitor queue.
   * - ``evb_sched_hold``
     - Holder, keep and walk flags per handle, the keep bit at dispatch, the
       release walks, their memory of received masks, and the charge returns.

Each close that is not a discard counts against its class prescale as it
arrives, slot 0 first. No close of a class with a prescale takes the bypass,
and a close in slot 1 does not take it either when slot 0 holds such a close,
so it cannot overtake that event. The commit reads a registered flag of the
class rather than the choice, which keeps the prescale compare off the path
from the close into the record read. The copy is decided one cycle later from registers: the places
left in the monitor queue (16 handles, a place freed when its copy is taken
for dispatch) and ``mon_room_i``. A copy pushes its handle, raises
``mon_charge_valid_o`` with the class maximum event size in that cycle, and
sets the holder flag of the handle. ``mon_stat_o`` follows a cycle later. The
earliest dispatch of the primary is two cycles after the decision, so the
holder flag is always set before the keep bit is read.

The choice reads registered flags only. Per class, the flags of a set
prescale and of a prescale of at most 1, 2 and 3 are registered from the
configuration, which changes only while the block is drained, so they are
current by the first close that reads them. The prescale hits of each class
(whether the next close, or the one after it, reaches the prescale) are
registered too. In each cycle the count of every class is compared with its
prescale one to four steps ahead, and the step that the closes of the cycle
take selects the hits of the next cycle. A count that restarts after a choice,
or at a run start, is zero or one, so its hits come from the small prescale
flags.

The charge of each choice (the class maximum event size) and the sum of the
charges of both slots are looked up when the choice is registered. The
decision then compares registers with ``mon_room_i`` and has no table read or
sum of its own, because the charges it raises run on through the charge
counter and the room in the same cycle. ``mon_charge_cells_o`` carries the
charge of each slot in every cycle, and only ``mon_charge_valid_o`` depends
on the decision.

At ``MON_DEST`` the monitor queue is a fifth contender of the deficit round
robin, and the bytes of every done with ``copy`` set are charged to it. When
it wins, it takes the record port in turn with the queue heads: its request
is granted in the cycle after the pick, which keeps it off the select
arbiter's grant path. A copy is thus offered up to one cycle later than a
queue head would be.

The keep bit of a primary is read one cycle after its take, from the holder
flag. Copy dones are registered once before they clear the holder flag, so a
copy that finishes in the cycle of the take still finds the flag set and the
primary is kept. A copy done that finds its primary not yet taken returns the
whole charge, and the primary then frees its cells as usual. For a kept
primary, the release walk is owed once both dones have been seen, in either
order or in one cycle. An owed walk is picked from its flags as the releases
are, a group of 32 handles at a time in turn. The pick is registered and
issued in the next cycle, which reads its class and its received mask from a
memory of one word per handle, written when the kept primary's record is
read. The job is held on ``release_walk_valid_o`` until the walker takes it.
One job at a time is in that four-cycle path from the pick, which is far
faster than copies finish.

The charge of a copy done is looked up from the class that the done carries
and registered with the copy done, so the whole return reads no per-handle
class. The sum of a whole return and a walk return is built in every cycle,
and the keep decision of the copy done only selects it. The handle is
released when the walk is done, and the whole charge is returned
with the walk's unreached cells on ``hold_leak_cells_o`` in the same cycle. A
whole return and a walk return that meet in one cycle are added into one
return on ``mon_return_cells_o``.

``idle_o`` stays low while a choice waits for its decision, the monitor
queue holds a copy, or any holder, keep or walk flag, copy done or return is
pending.

The deficit round robin registers the flag that lets a contender's unused
deficit be cleared at a refill (empty queue and nothing owed), which takes the
queue occupancy off the deficit path. A contender that is taken is still
occupied in that cycle and owes from the next, so the late flag never clears
a deficit that a send in flight will be charged to.

Each contender's deficit is held less one, so a contender is eligible when the
sign bit of its register is clear, and the pick needs no compare of the whole
word. A cleared deficit is stored as minus one. The pick takes the lowest
eligible contender at or after the last one granted, from a registered mask of
those contenders, and otherwise the lowest eligible one. The charged balance
and the charged balance plus the credit are both built in every cycle, and the
refill only selects between them.

The credit of each contender (its quantum shifted by the rounds without a
send) is registered one cycle behind the shift, so the grant, which arrives
late from the select arbiter, drives no credit register. A registered flag of
the last cycle's widening doubles the register at a refill. No round starts in
the cycle after a grant, while the register still holds the shift from before
the grant, which delays such a round by one cycle.

``evb_egress`` sends the event header in the cycle it takes the event. It
takes up to 4 events ahead of their headers, keeps up to 4 descriptor reads
in flight or waiting, and queues up to 8 fragments between the chain walk and
the framing. The walk loads the next fragment in the cycle of the last read
of the one before. A cell read of a chain waits for the link of the chain's
previous cell, and when that link returns for the chain next in turn, the
read issues in the same cycle. The four chains then keep 8 beats ahead of
the output against the buffer's return latency. Descriptors and returned cells
always pass through their queues. The flags that a fragment load takes from
its cell count (whether the fragment has cells, which of its four chains have
a first cell, and whether it is an empty fragment of a kept primary that
credits at its load) are decoded as the descriptor enters its queue and
stored beside it, so the load reads them from the queue head without a
compare. Passing them straight on when nothing waits
would save 3 cycles at the start of an output's first event, but the earlier
reads take banks that the writes need and lowered the input duty of the
throughput run by 3 points. The walk
issues a read only when it has room for the return (8 read credits), so a
stalled destination stalls only its own output. The event CRC-32 is one
balanced XOR tree per bit over the 256-bit beat, registered before and after.

The ``copy`` and ``monitored`` bits of the event record go straight into the
event header, and ``done_o.copy`` and ``stat_o.copy`` follow ``copy``. A copy
is framed exactly as a primary. Its header carries ``rec.dest``, the
destination of its primary, and not the output that sends it. Every cell read
of an event with ``keep`` set carries ``cell_read_t.keep``. For a kept primary
(``keep`` set, ``copy`` clear) the walk gives one class credit per fragment,
``{cls, cells}`` with the descriptor's whole cell count, one cycle after the
fragment's last cell is issued as a read or as unreachable, so a fragment cut
by a broken link is credited for cells that were never read. A fragment with
no cells is credited with zero cells when it loads. Such a fragment loads one
cycle after a last read that also credits, which keeps the output to one
credit per cycle. A copy never credits.

While its ``tready`` is high, an output sends a beat in every cycle from the
first payload beat of an event until it has no event left, as long as its
cell reads are granted in time. One busy output has room to spare for that.
When several outputs read at once, gaps can occur inside an event. The two
read slots per cycle only just cover four outputs that each need a cell every
two cycles, so a read that meets a busy bank costs its output a beat. A spy
read that has waited four cycles takes a read slot ahead of the outputs and
can cost a beat in the same way.

An output that takes an event while idle sends the header at once and then
waits for the first descriptor and the first cell, which are read one after
the other. Holding the header back until they arrive would add
the same cycles to the latency target. Four events are taken ahead, so more
than two events in a row that carry no fragment (two beats each) can leave
idle cycles.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Figure
     - Value
     - Measured by
   * - Idle cycles while ready, from the first payload beat on, one output
     - 0
     - ``egress/egress_gapless``, ``egress/egress_gapless_tready``,
       ``egress/egress_ahead_rate`` (``make test UNIT=egress``)
   * - Idle cycles after the header of an event taken while idle, with a
       descriptor latency of 3 and a buffer latency of 6 cycles
     - 9
     - ``egress/egress_rate`` (``make test UNIT=egress``)
   * - Payload bytes per cycle, one destination, 16 events of 16 fragments
       of 16 KiB (target 31.930, no idle cycle)
     - 31.926, 131,360 beats in 131,375 cycles
     - ``tb/egress_rate`` (``make test UNIT=tb``)

``evb_buffer`` grants two reads per cycle to different banks, round robin
over the four outputs, and avoids banks blocked by the link queues. Each
output offers its oldest read and the read behind it. The arbiter takes the
first head from its pointer and then another output's head in another bank,
and only when no such head is found, the first output whose two reads lie in
two free banks takes both slots. A pair that passes over the first head
leaves the pointer on it, so that head keeps its turn. The link of each read
cell returns a cycle ahead of its data, so a chain's next read can be formed
before the data arrives. In the
cycle after the grant it drives each bank from its read or its write, and the
RAM registers that request, so the data bank is read two cycles after the
grant. The link word of the same cell is requested from ``evb_frag_store`` in
the cycle after the grant as well, and its link bank is read in the same cycle
as the data bank. The read cell is freed three cycles after the grant, unless
the read carries ``keep``, and the data returns, corrected, six cycles after
it. A kept read is checked and counted for ECC like any other read. So a
chain of an output issues its next read eight cycles after the last, and four
chains give the half cell per cycle that a 32-byte output needs.

The walker takes jobs from two queues of two entries: the discard walks of
the event table and the release walks of held events from the scheduler. When
both queues hold a job it takes them in turn, so a job waits for at most two
jobs of the other queue. A release walk (``walk_job_t.held`` set) walks the
chains of its ports exactly as a discard walk does, and its frees carry
``cell_free_t.held``. When a link read returns uncorrectable, the walker
abandons that chain and adds the cells still left in it to the job's
unreached count. The count of each read slot is registered before it is
added, and ``walk_done_o`` reports the total with the handle and the job's
``held`` bit. Link errors of release walks are counted in the walker's ECC
statistics as for discard walks.

Each link bank performs one access per cycle: a buffer read, a walker read,
or else a write from the head of its queue. The walker leaves the banks that
the buffer reads, and it hands the link store the banks of its own reads as a
mask formed from one-hot picks, so the queue drain of a bank follows the
bank choice by a few gates. Queue lookups use the row registered a cycle
after the read, so no compare with the queue entries falls in the cycle of
the read.

Spy path
~~~~~~~~

The spy is the second holder of held events. Its pieces are:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Job
   * - ``evb_sched_spy``
     - Arming, the match as a primary's record is read for dispatch, the
       charge and the miss count.
   * - ``evb_sched_hold``
     - The frozen handle beside the monitor's holder flags, the release, the
       release walk once the primary and every holder are done, and the
       charge returns of both holders.
   * - ``evb_admit_room``
     - The spy's cap term and room beside the monitor's, from the same
       pool and headroom terms.
   * - ``evb_spy``
     - The frozen record, the descriptor of the selected port, the four
       chain places, the last cell read, the spy's cell reads and the wait
       limit.
   * - ``evb_buffer``
     - The spy's reads as a fifth reader in the read arbiter, with the
       starvation guard, and their returns.
   * - ``evb_frag_store``
     - A sixth reader of the descriptor banks for the spy.
   * - ``evb_csr``
     - The spy's registers, the wait states of its reads and ``SPY_MISSES``.

The match needs the event ID, which the record memory returns one cycle
after the monitor's keep bit is read, so the spy matches in that read cycle.
The record is offered to its output in the read cycle, and the spy's match
is ORed into its ``keep`` bit there, before the output can issue a read. The
match compares the ID, class or destination of the read record with the
arming registers, and the class maximum event size of the record's class
with ``spy_room_i`` less the charges of the copies whose decision falls in
the same cycle, all from registers and in parallel. The monitor's choice is
registered a cycle before its decision, with its charge, so the copies that
can be charged in the cycle are known early, and only their valid bits come
late. A match that fits raises ``spy_charge_valid_o`` with the size and the
freeze to the hold and to ``evb_spy``. A match that does not fit raises
``spy_miss_o`` and leaves the spy armed. A primary kept only for the spy is
therefore marked kept one cycle later than one kept for a copy. The copy's
own keep is still decided when the monitor's keep bit is read: a copy done
judged before that returns its charge whole, and one judged after it finds
the primary kept for the copy, whether or not the spy then matches.

The hold keeps the frozen handle in a register, since the spy holds one
event at a time. After a release and a new arming, though, a second event
can freeze before the cells of the first are freed, so the spy's charge is
owed per handle, in a flag beside the monitor's holder flag, and the class of
the handle is kept for its return. A kept primary owes its release
walk in the cycle in which the last of three things happens: its done, the
copy done if the copy was still pending at the take, and the release write
if the spy froze it. Any two or all three may happen in one cycle. The walk
done returns the monitor's charge if the copy's charge was kept for the
walk, and the spy's charge if the spy's flag of that handle is set, with
the walk's unreached cells reported once.

``SPY_CHARGED`` joins the shared use of the classes in stage 2 with
``MON_CHARGED``, and a spy charge closes the pool path of admission for the
same four cycles as a copy's charge and enters the debit window of the
headroom term. The drain's reinit clears both counters. The spy's room is
the smaller of ``SPY_CELLS`` less ``SPY_CHARGED`` and the monitor's pool and
headroom terms, reduced like the monitor's room by the debits since. A match
and up to two copies can be charged in one cycle. The spy's fit takes out
the copies' charges, and the monitor's room of the next cycle takes out the
spy's charge as it takes out its own, from a sum built for each set of valid
bits.

``evb_spy`` answers one request of the registers at a time. A request names
the operation (descriptor length, descriptor information, or data word), the
selected port and the word. The descriptor of the selected port is fetched
once per freeze and port through the sixth descriptor reader, and is kept
with the port number. A data word lies in cell ``k`` = word / 16, on chain
``k mod 4`` at depth ``k / 4``. Each chain keeps the address and depth of
the next cell the spy has not read. A target at or after that depth is
reached by reading forward. A target behind it starts from the chain's head
in the descriptor. Each read returns its link a cycle ahead of the data, and
the next read of the walk issues in the cycle after the link. The last cell
read is kept whole with its fragment and index, so the other 15 words of a
cell need no read. The read of the last cell of a chain carries
``chain_end``, so its link word is neither used nor checked. Every spy read
carries ``keep`` and never frees.

The spy's read offers one cell to the read arbiter. It takes a slot that the
outputs leave free, in a bank other than the other slot's. Once it has
waited four cycles the guard raises its priority until it is granted: the
outputs may take one slot only and not the spy's bank, and the spy takes the
other as soon as no link write blocks its bank. Its reads then return through
the same six-cycle pipeline, tagged as the spy's, and are checked and
counted for ECC with the others.

The wait limit runs in ``evb_spy`` from the cycle the register access starts.
A request that reaches it, meets a new freeze, or is still open when
``frozen_i`` falls is answered with an error, the chain places are reset to
the heads, and a read still in flight is dropped when it returns.
The registers hold ``pready_o`` low in the access phase of a spy read until
``evb_spy`` answers.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 30 28 42

   * - Memory
     - Full size
     - Implementation
   * - Data banks
     - 8 x 4,096 x 576
     - 30 fakeram7_2048x39 macros per bank
   * - Link banks
     - 8 x 4,096 x 21
     - 2 fakeram7_2048x39 macros per bank
   * - Free lists
     - 8 x 4,096 x 12
     - 2 fakeram7_2048x39 macros per bank
   * - Descriptors
     - 16 x 512 x 112
     - 8 fakeram7_128x64 macros per port
   * - Allocation state
     - 32,768 bits
     - Flops, 4,096 per bank
   * - Tags, per-event state, deadlines, scheduler event IDs
     - 2 x 128 x 128 and smaller (event IDs 512 x 32)
     - fakeregfile_128x64 macros, or flops at 4,096 bits and below
   * - Done flags, way state, overflow entries
     - 512 x 16 and smaller
     - Flops

The RAM wrappers keep arrays of up to 4,096 bits in flops and tile larger
ones from the macro shape that wastes least. The single-port wrapper
registers every request and drives the enable, write enable, address and
write data of the macros from those registers alone. The control and address
registers are copied for each group of up to eight macros, so a data bank of
30 macros has four copies. Its read data is valid three cycles after the
request where the wrapper registers the macro output (data banks), and two
cycles after it where the user takes the macro output directly (link banks,
free lists and descriptors). The two-port wrapper reads in the cycle of the
request and registers the macro output, so its data is valid two cycles after
the read.

Timing constraints
------------------

The block runs on ``clk_i`` at 600 MHz (1,666 ps) at the slow and fast ASAP7
corners. Both builds read the same constraints. Each port is given a share of
the period for the logic outside it.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Constraint
     - Value
   * - Input and output delay, maximum
     - 30% of the period (500 ps)
   * - Input and output delay, minimum
     - 5% of the period (83 ps)
   * - Setup uncertainty
     - 50 ps
   * - Hold uncertainty between registers
     - 10 ps
   * - Hold uncertainty at the outputs
     - 80 ps
   * - Ideal clock latency, before the clock tree is built
     - 560 ps

The neighbouring logic is clocked from the same root through a tree balanced
to the same insertion delay as the block's own, at each corner. The port
delays therefore refer to the clock's arrival at one register of the block,
the last stage of the core reset synchronizer. Until the clock tree is built
that arrival is the ideal latency, which is the insertion measured at the
slow corner. After it, each corner takes its own propagated arrival, about
560 ps at the slow corner and 260 to 330 ps at the fast one, so output hold at
the fast corner is checked against the neighbours' fast edge. The hold
uncertainty at the outputs adds the 70 ps spread of the fast tree to the
10 ps between registers, because the capturing register outside can see the
edge that much later than the reference register.

The reference register's own input is held to the same 80 ps. If you rename
the reset synchronizer or its stages, the layout flow stops at the port
delays, which cannot be set without the reference pin. Synthesis finds no
such register before mapping and times the ports from the ideal clock, which
gives the same budgets.

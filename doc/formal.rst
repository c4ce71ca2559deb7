Formal proofs
=============

The proofs run on the formal build (``EVB_BUILD_FORMAL``): 4 ports, 32 cells
in 8 banks of 4, and 8 handles. Each proof is a SymbiYosys job in
``dv/formal``. ``make formal`` runs the jobs listed in
``dv/formal/ci_proofs.txt``, which CI runs, and ``make formal-all`` runs every
job. Each fails if any of its proofs fails, ends undecided or cannot run. The
jobs run in parallel, ``FORMAL_JOBS`` at a time (half the cores by default),
each with a limit of ``FORMAL_TIMEOUT`` seconds (300 by default, and 3,600 in
``make formal-all``), and write their results below ``$(BUILD)/formal``. You
can run single jobs by name, for example ``bash dv/formal/run.sh sched_order
sched_bound``.

How the checks are built
------------------------

Each unit under proof has a checker module that is bound into it. The checker
reads the unit's ports and, where a property needs them, its internal
registers. It keeps whatever reference state the property needs, for example
a shadow of a free-list RAM or the ID and destination of every handle.

The proof front end accepts only immediate assertions, so the checkers state
every property through the macros of ``dv/formal/evb_formal.svh``. With
``FORMAL`` defined they become immediate assertions and assumptions that are
checked in every state outside reset. Without it the same expressions become
concurrent assertions through ``EVB_ASSERT``, and the input assumptions are
left out, because a testbench can break them on purpose (a double free, for
example). The design is read with ``SYNTHESIS`` defined in a proof, so the
unit's own concurrent assertions are not part of it.

A job names only the unit and its bind file. Every other module and package
is found by name in ``rtl`` and ``dv/formal``, so a job keeps working when a
unit's sources are split or renamed.

Two techniques keep the larger units within the limit of a job:

* A checker can take a ``Part`` parameter that selects the properties a job
  checks. The cell allocator's totals are split this way, and the job that
  adds them up takes the results of the other three jobs as assumptions.
  Each of those results is proved without the others, so the argument is not
  circular.
* A job can cut a submodule out and replace its outputs with free values,
  which the checker then constrains by the submodule's contract. The contract
  is proved for the submodule in a job of its own. The free-list banks are cut
  out of the cell allocator this way, and the deficit round robin out of the
  scheduler's order, offer and bypass jobs.

Every proof starts in reset. The reset input is free after the first cycle,
so a reset in mid-operation is part of every proof.

Block properties
----------------

Five properties are stated for the block as a whole. They are checked by
``evb_top_check``, which ``dv/formal/evb_top_bind.sv`` binds into ``evb_top``.
The checker reads the nets between the units and, for the cells in flight,
the pending total of the cell allocator. It keeps its own record of every
cell, every handle and every fragment of a lossless event, so the formal
build and the full build use the same code. Its ``Part`` parameter, set by
``EVB_TOP_PART``, selects one property, and 0 checks all five. The ``Env``
parameter, set by ``EVB_TOP_ENV``, selects the environment of a proof (see
`Environment of the block jobs`_).

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Property
     - Assertions
     - Statement
   * - Cells
     - ``CellTakenOnlyWhenFree``, ``CellFreedOnlyWhenHeld``,
       ``CellsHeldMatchAllocated``, ``CellsTotal``, ``LeakCheckWhileIdle``
     - A cell is taken only while no user holds it and freed only while one
       does, two frees of one cycle name different cells, the allocated
       count follows the takes and frees (three and four cycles late), and
       the free, allocated and pending counts total the cells of the buffer.
       The leak check runs only while the allocator is idle.
   * - Fragments
     - ``FragmentEndsOnce``, ``FragmentInItsClose``, ``FragmentSentOnce``,
       ``FragmentRecordedOnce``, ``FragmentsOutAtDone``,
       ``FragmentsOutBeforeReuse``
     - A fragment of a lossless event that ends while its event is open ends
       once, is in the received mask of the close record, and leaves exactly
       once: its descriptor is read once by the output that sends the event,
       or it is named in the error record of the discarded event. An output
       reports an event done only after reading every fragment of it, and a
       handle is not opened again while a fragment of its last event has not
       left. A fragment that ends in the cycle of the commit may fall on
       either side, as the interface specification allows.
   * - Space
     - ``NoStallForSpace``
     - While a port offers a cell of an accepted fragment, the buffer has a
       free cell or one on its way back to the free lists.
   * - ID order
     - ``IdOrderPerDest``
     - A destination takes the events of an ID-ordered class in ascending
       ID order (serial arithmetic), out-of-order opens included. The record
       of the last ID is dropped at a run start and when a header or accept
       carries an ID more than 2^30 newer, because the table may then clear
       the class's watermark.
   * - Emission bound
     - ``EmitWithinBound``
     - An event of a completion-ordered class whose complete flag rises
       while every output is idle and nothing else is closed and waiting
       sends its first beat no later than 24 cycles after the transfer of the
       last trailer that carried its ID, as long as every ``tready`` stays
       high and no other event closes meanwhile. An event with no trailer of
       its ID on record counts from the rise of its complete flag.

Environment of the block jobs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every block job starts in reset. Every stream source holds ``tvalid`` and its
data until the transfer, and the APB master keeps to the setup and access
phases. Fragments, accepts, resets and ``tready`` of the outputs are
otherwise free. The jobs also make no register access, so that no run start,
reload or rejected write happens, and hold one configuration from reset on:

.. list-table::
   :header-rows: 1
   :widths: 10 50 40

   * - Env
     - Configuration
     - Left out
   * - 0
     - Set by register writes in the trace. No job uses it, because the
       writes alone take most of the depth.
     - nothing
   * - 1
     - The reset values: every port, class and destination enabled,
       data-driven mode, every class lossless and completion-ordered, modulo
       policy, one cell per fragment and a timeout of 60,000 cycles.
     - ID-ordered and lossy classes, trigger-driven mode, fragments of more
       than one cell, and every timeout (so no discard and no error record
       within the depth)
   * - 2
     - A free constant that the job cuts in (``top_free_cfg.ys``). The
       checker constrains it to the values a load gives: the derived fields
       follow the register fields, the reservations fit the buffer and the
       configuration is valid. Each class timeout is 1 to 12 cycles and each
       fragment share 1 or 2 cells.
     - timeouts of 13 cycles or more and fragments of more than two cells

Note that the timeouts of environment 2 lie below the specified minimum of
600 cycles. The RTL takes any value of the field, and only a short timeout
falls inside the depth.

The payload is cut out of both jobs by ``top_abstract.ys``. The RAMs of the
buffer banks return free data, and the output data and keep, the register
read data, the interrupt and the BUSY pins are no longer outputs of the
model, so the payload, ECC and CRC logic and the statistics that fed only
them are removed. No property reads the payload. The only control that
depends on the returned cell data is the ECC error flag of a read, which
becomes free, so the cut can only add behaviour. The links of the cell chains
are kept, since they live in the fragment store. The model shrinks from about 75,000
register bits and 18,000 bits of buffer RAM to about 20,000 register bits,
beside about 5,000 bits of the other RAMs, which stay.
The job ``top_reach`` shows that environment 2 leaves traffic possible. Its
covers reach a header taken by the ID lane in cycle 7, an open in cycle 16
and the end of a fragment in cycle 17. The deeper covers (a cell freed, a
descriptor read, an event taken) lie beyond the depth that the block jobs
reach, and ``EVB_TOP_SHALLOW_COVERS`` leaves them out of that job.

Paths the properties need
~~~~~~~~~~~~~~~~~~~~~~~~~

The properties need long traces. A bounded check of ``evb_top`` with the
first output beat as its target, run outside the jobs, found that the first
event leaves 27 cycles after reset at the earliest (an empty fragment on
each of the four ports, the lookups, the close commit, the scheduler and the
output). The paths that a counterexample of each property needs are longer.
Their lengths below are estimated from that trace and the pipeline delays of
the design, not measured:

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Property
     - Longest path a counterexample needs
     - Cycles, estimated
   * - Cells
     - a row taken, sent, freed, and taken again after the never-used rows
       of its bank (32 cells)
     - about 60
   * - Fragments
     - an event sent and reported done, or its handle opened again
     - about 45
   * - Space
     - every cell held by admitted events with one more fragment waiting
     - about 60
   * - ID order
     - two events of one ID-ordered class taken by one destination, the
       second 16 cycles after its close
     - about 55
   * - Emission bound
     - the last trailer of an event followed by 25 cycles without a beat
     - about 45

The jobs ``top_block`` (environment 1) and ``top_block_free`` (environment
2) check all five properties to 64 cycles, which covers these paths. Neither
reaches that depth within its limit (see `Proofs`_).

Proofs
------

The times are those that ``make formal`` printed on an 8-core machine that
was shared with synthesis, layout and simulation jobs, at a load average
between 50 and 110, so they are several times what an idle machine gives. In
that run the jobs marked [2]_ reached the limit of 300 seconds. The table
gives their outcome and time from a second run of those jobs with a limit of
900 seconds, and on a machine as busy as that they fail ``make formal``. PDR
times vary from run to run. A bounded proof checks every input sequence up to
the depth given, counted in cycles from reset. An unbounded proof holds for
every reachable state.

The jobs that finish within about five minutes are listed in
``dv/formal/ci_proofs.txt`` and run in CI. The others run only in
``make formal-all``. Of the jobs for the block properties, ``write_steer_takes``
and ``alloc_bank_owner`` are in that list, and ``top_block``,
``top_block_free`` and ``top_reach`` are not. The block jobs end undecided
after an hour, and ``top_reach`` needs about 45 minutes, of which 10 to 15
go to building the model.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 14 8 8

   * - Property
     - Unit and job
     - Method
     - Depth
     - Result
     - Time
   * - Every row of a bank is in exactly one place (prefetch queue, never-used
       range, free-list RAM, read in flight, on its way to the list, or
       allocated), with any frees, double frees included. The free, allocated
       and pending counts total the rows of the bank, and each count follows
       the events of the previous cycle.
     - ``evb_alloc_bank``, shipped prefetch depth of 4 (``alloc_bank_rows``)
     - PDR (``abc pdr``)
     - unbounded
     - pass
     - 658 s [2]_
   * - As above, with a prefetch depth of 2, so that the never-used rows
       (lazy initialization) and the free-list RAM are used.
     - ``evb_alloc_bank`` (``alloc_bank_lazy``)
     - PDR
     - unbounded
     - pass
     - 782 s [3]_
   * - With legal frees: a row is never handed out while its user holds it,
       a legal free is never flagged as a double free, and the frees that
       reach the bank fit its push buffer.
     - ``evb_alloc_bank``, prefetch depth of 2 (``alloc_bank_owner``)
     - k-induction (smtbmc, Yices)
     - induction, k = 6
     - pass
     - 16 s [4]_
   * - Each of the free, allocated and pending totals equals the sum of the
       bank counts two cycles earlier. The sum is followed as a chain of
       running sums that adds one bank at a time, and each bank count follows
       its own events.
     - ``evb_cell_alloc``, banks cut (``cell_alloc_free``,
       ``cell_alloc_alloc``, ``cell_alloc_pending``)
     - k-induction (smtbmc, Yices)
     - induction, k = 2
     - pass
     - 109 s, 245 s [2]_, 193 s
   * - The three totals add up to the 32 cells of the buffer in every cycle,
       and the free total never exceeds 32.
     - ``evb_cell_alloc``, banks cut (``cell_alloc_sum``)
     - k-induction (smtbmc, Yices)
     - induction, k = 2
     - pass
     - 288 s
   * - No push when full, no pop when empty, ready while there is room, the
       count matches a reference queue, and entries leave once each and in
       order.
     - ``evb_fifo``, depths 3 and 4, width 4 (``fifo_depth3``,
       ``fifo_depth4``)
     - PDR
     - unbounded
     - pass
     - 19 s and 15 s
   * - The grant is one-hot, goes only to a requester, is valid exactly when
       a request is present, and a held request is granted before ``Num``
       grants to others.
     - ``evb_rr_arb``, 4 and 5 requesters (``rr_arb_num4``, ``rr_arb_num5``)
     - PDR
     - unbounded
     - pass
     - 5 s and 8 s
   * - A pick of the deficit round robin names a ready class of a free
       destination.
     - ``evb_drr`` (``drr_pick``)
     - PDR
     - unbounded
     - pass
     - 27 s
   * - A commit closes only an open handle, never the same handle twice
       without a reopen, and never before its deadline. Completions and
       expiries compete for the commit slots.
     - ``evb_timeout`` (``timeout_mixed``)
     - BMC (``abc bmc3``)
     - 13 cycles
     - pass
     - 104 s
   * - With no completions, so that the commit slots are free, an open
       handle is committed no later than its class timeout plus 10 cycles
       (a scan of 4 cycles and 6 cycles of pipeline) after its open.
     - ``evb_timeout`` (``timeout_bound``)
     - BMC
     - 16 cycles
     - pass
     - 581 s [3]_
   * - A handle is never given to an open while an earlier open holds it,
       a release returns only a held handle, and the free count equals the
       handles not held.
     - ``evb_handle_pool`` (``handle_pool_owner``)
     - BMC
     - 18 cycles
     - pass
     - 740 s [2]_
   * - Every offered record belongs to a held, closed and undiscarded event
       routed to that destination, and is taken once. The destinations may
       stall at any time.
     - ``evb_sched``, round robin cut (``sched_offers``)
     - BMC
     - 8 cycles
     - pass
     - 676 s
   * - A destination takes the events of an ID-ordered class in ascending ID
       order in serial arithmetic, out-of-order opens included: no event is
       taken while an older event of its class and destination waits, and
       the IDs taken from a queue only grow. The destinations may stall at
       any time. The traffic is one ID-ordered class on destination 0 in
       data-driven mode, and the close delay is cut to 1 stage.
     - ``evb_sched``, round robin cut (``sched_order``)
     - BMC
     - 12 cycles
     - undecided [1]_
     - over 1,200 s
   * - Every ID-ordered queue offers its oldest event, linked or held in the
       out-of-order set, discarded or not, and dispatches its events in
       ascending ID order. A freed place is reported exactly for each pop
       from the set, with the class of the queue. Appends, fills, closes and
       pops of all 16 queues are free within the assumptions.
     - ``evb_sched_queues`` (``sched_queue_order``)
     - BMC
     - 14 cycles
     - undecided [1]_
     - over 1,200 s
   * - Every offered record carries the class, destination and event ID of
       its open, and a handle is released only after its event is done or
       discarded.
     - ``evb_sched`` (``sched_records``)
     - BMC (smtbmc, Bitwuzla)
     - 8 cycles
     - undecided [1]_
     - over 900 s
   * - A completion-ordered close of a class with no monitoring prescale,
       whose destination has nothing else to send or finish, with no other
       close in the same cycle or the two before, is offered 2 cycles after
       the close.
     - ``evb_sched``, round robin cut (``sched_idle``)
     - BMC
     - 8 cycles
     - pass
     - 408 s [2]_
   * - While every destination takes each offer at once and finishes it
       within 2 cycles, a destination with a committed completion-ordered
       event waiting is offered an event at least every 6 cycles.
     - ``evb_sched`` (``sched_bound``)
     - BMC
     - 12 cycles
     - pass
     - 539 s [2]_
   * - A take names only a bank with a prefetched row, and at most two
       banks are taken per cycle.
     - ``evb_write_steer`` (``write_steer_takes``)
     - PDR
     - unbounded
     - pass
     - 46 s [3]_
   * - The five block properties (`Block properties`_) in environment 1
       (reset configuration), payload cut.
     - ``evb_top`` (``top_block``)
     - BMC (smtbmc, Yices)
     - 64 cycles
     - undecided [1]_, no counterexample in 26 cycles
     - limit of 4,800 s, 3,800 s in the solver [4]_
   * - The same in environment 2 (free constant configuration, short
       timeouts), payload cut.
     - ``evb_top`` (``top_block_free``)
     - BMC (``abc bmc3``)
     - 64 cycles
     - undecided [1]_, no counterexample in 27 cycles
     - limit of 3,600 s, 2,129 s in the solver [4]_
   * - Environment 2 leaves traffic possible: an event opens and a fragment
       ends (``CoverEventOpened``, ``CoverFragmentEnded``).
     - ``evb_top`` (``top_reach``)
     - cover (smtbmc, Yices)
     - 16 cycles
     - pass (an accepted header in cycle 7, an open in cycle 16, a
       fragment end in cycle 17)
     - 2,588 s [4]_

.. [1] The solver neither proved nor refuted the property within the limit.
.. [2] From the second run, with a limit of 900 seconds.
.. [3] From a run with two jobs at a time (``FORMAL_JOBS=2``) on the same
   shared machine, at a load average of about 50.
.. [4] From a run of three jobs at a time on the same shared machine, at a
   load average of 50 to 75.

The offer interval of 6 cycles covers the way of a close into its queue (3
cycles), up to two refills of the round robin when the class owes bytes, and
the record read. An event is therefore offered no later than 6(n + 1) cycles
after its commit while its destination takes events, where n is the number of
events its destination is offered first. In its own queue at most 7 events
can be ahead of it. Events of other classes at the same destination are
limited by the round-robin quanta, which no proof bounds.

The scheduler depths are small. A closed event reaches the offer of an idle
destination 6 cycles after reset, inside the depth of 8 of the offer, record
and bypass jobs. Each further cycle of depth roughly doubled the time of a
scheduler job.

The order of out-of-order opens is proved in two jobs. ``sched_queue_order``
takes the queues alone, where the set, the age matrix and the registered
choice live. The shortest path it needs is an event linked and an older one
filled into the set in cycle 1, both closed in cycle 2, and the choice
registered in cycle 3, so the first offer of a queue with both sides comes in
cycle 4. A dispatch of the linked head loads the next head 2 cycles later and
gets its ID back 2 cycles after that, so a second compare of the same queue
is registered 6 cycles after the first dispatch, and 14 cycles cover two
dispatches from one queue with a head reload between them. ``sched_order``
checks the whole scheduler with the record path, the destination choice and
the dispatch. With the close delay cut to 1 stage, an event opened in cycle 1
and closed in cycle 4 is taken in cycle 10 at the earliest, so a depth of 12
covers the first take of a queue that holds a linked event and an older
out-of-order entry. The delay line is a shift register, so cutting it to 1
stage only shortens the window that the proof gives out-of-order opens (1
cycle after the close of a newer event instead of 11). The checkers compare
each ID once, when its event joins, and keep the result in an age matrix of
their own, because the solver stalled on the compares of every pair at every
offer.

Neither job finished within its limit of 1,200 seconds on the shared
machine. ``sched_order`` found no counterexample in the first 9 cycles,
which end one cycle before the first take that it needs, and
``sched_queue_order`` none in the first 2 cycles, before any queue offers
both a linked event and an entry. A second run of each with Yices in place
of ``abc bmc3`` did no better. ``sched_order`` checked 10 cycles in 76
seconds and did not finish the 11th in 30 minutes, and ``sched_queue_order``
checked 3 cycles in 46 seconds and did not finish the 4th in the rest of a
40-minute limit. So the order of out-of-order opens rests
on simulation: the same checkers run as assertions in the scheduler tests,
whose model checks every take against the events of its queue
(``sched/sched_ooo_ahead``, ``sched/sched_ooo_timeout``,
``sched/sched_ooo_full``, ``sched/sched_ooo_random`` and the reduced build's
``sched_reduced/sched_reduced_ooo_full`` and
``sched_reduced/sched_reduced_ooo_random``).

Block properties and unit proofs
--------------------------------

A block property that is split over the units holds only if every
assumption of a unit proof is proved as an assertion of the unit that drives
the input. The table gives, for each block property, the unit proofs it rests
on, each assumption of those proofs and the proof that discharges it. The
block jobs ``top_block`` and ``top_block_free`` are bounded and ended
undecided (see `Proofs`_), so an assumption that only they discharge is not
discharged. The assumptions are stated in full in `Assumptions`_.

.. list-table::
   :header-rows: 1
   :widths: 14 22 30 34

   * - Block property
     - Unit proof
     - Assumption
     - Discharged by
   * - Cells
     - ``alloc_bank_rows``, ``alloc_bank_lazy`` (pass)
     - A take only while a row is available
     - ``TakeOnlyAvailable`` of ``evb_write_steer``, ``write_steer_takes``
       (pass)
   * -
     -
     - Frees that reach a bank fit its push buffer
     - ``PushBufferRoom`` of ``evb_alloc_bank`` under legal frees,
       ``alloc_bank_owner`` (pass), which rests on the legal frees below
   * -
     -
     - A reinit only while the bank is idle
     - ``LeakCheckWhileIdle`` of ``evb_top``, block jobs (undecided)
   * -
     - ``alloc_bank_owner`` (pass)
     - The user frees only rows it holds, each once
     - ``CellFreedOnlyWhenHeld`` of ``evb_top``, block jobs (undecided)
   * -
     -
     - Row placement and list reads
     - ``alloc_bank_rows`` (pass)
   * -
     - ``cell_alloc_free``, ``cell_alloc_alloc``, ``cell_alloc_pending``,
       ``cell_alloc_sum`` (pass)
     - A take only from a bank with a prefetched row, at most two per cycle
     - ``TakeOnlyAvailable`` and ``TakeAtMostTwo``, ``write_steer_takes``
       (pass)
   * -
     -
     - The leak check only while the allocator is idle
     - ``LeakCheckWhileIdle`` of ``evb_top``, block jobs (undecided)
   * -
     -
     - The count contract of each bank
     - ``alloc_bank_rows`` (pass)
   * -
     - ``write_steer_takes`` (pass)
     - none
     -
   * - Fragments
     - none, not split
     -
     - block jobs (undecided)
   * - Space
     - none, not split
     -
     - block jobs (undecided)
   * - ID order
     - ``sched_order`` (undecided)
     - An open names a handle that the scheduler does not hold
     - ``handle_pool_owner`` (pass, bounded at 18 cycles)
   * -
     -
     - Opens of an ID-ordered class come in ascending order, and the rules
       for out-of-order opens
     - none (``evb_id_lane`` has no proof)
   * -
     -
     - Every ID lies in the window of 32 values around 2^32
     - a restriction of the proof, not discharged
   * -
     -
     - A close names a held, open handle once, at least 3 cycles after its
       open, and the two slots name different handles
     - ``timeout_mixed`` in part (a commit closes only an open handle, once),
       bounded at 13 cycles. The close delay is not proved.
   * -
     -
     - A done names the oldest event its destination has taken
     - none (``evb_egress`` has no proof)
   * -
     -
     - A pick of the round robin names a ready class of a free destination
     - ``drr_pick`` (pass)
   * -
     - ``sched_queue_order`` (undecided)
     - Appends, fills, closes and pops as ``evb_sched`` drives them
     - none (``evb_sched`` has no proof of its queue inputs)
   * - Emission bound
     - ``sched_idle`` (pass)
     - As for ``sched_order``, and a commit of the close
     - as above
   * -
     - none
     - A complete handle is committed and its close record sent within a
       fixed number of cycles
     - none (``evb_timeout`` and ``evb_table_close``)
   * -
     - none
     - An idle output takes an offer and sends the event header beat within a
       fixed number of cycles
     - none (``evb_egress``)

So no block property is proved by the unit proofs. The cells property comes
closest: every unit assumption is discharged by a unit proof except the legal
frees and the idle leak check, which only the bounded block jobs check. Note
that the push buffer bound holds only where a bank has no more rows than its
push buffer has places, as in the formal build (4 rows, 8 places), and not in
the full build.

Assumptions
-----------

Each assumption states what a neighbour of the unit guarantees.

The write steer proof assumes nothing of its inputs, because its takes
follow from the prefetched banks of the same cycle.

The free-list bank proofs assume what the cell allocator guarantees: a take
only while a row is available, frees that fit the push buffer, and a reinit
only while the bank is idle. The legal-free proof also assumes that the user
frees only rows it holds, each once, and takes the row placement and the
count contract as known, because the first proof shows them for any frees.

The cell total proofs assume what the buffer guarantees: a take only from a
bank with a prefetched row, at most two takes per cycle, and a leak check
only while the allocator is idle. The banks are replaced by the count
contract that the first bank proof shows (counts start at the reset values
after a reset or reinit, follow the events of the previous cycle and total
the rows of the bank).

The handle pool proof assumes that the ID lane pops only a valid head, that
the handle state shows a handle in use only while it is held (and for one
cycle after its release), that a discard and a scheduler release name a
handle in use, each scheduler release once, and that the walker reports only
walks that were issued.

The timeout proofs hold the configuration constant, keep every class timeout
between 1 and 3 cycles so that expiries fall inside the depth, open only
closed handles, and raise a completion only for an open handle, where it
stays until the commit.

The scheduler proofs hold the configuration constant and assume:

* An open names a handle that the scheduler does not hold. The handle pool
  gives out only released handles.
* An open of an ID-ordered class has an ID newer than every event of its
  class that the scheduler still holds, unless it is marked out of order.
  The ID lane opens the events of such a class in ascending order, except
  for out-of-order opens.
* An out-of-order open is of an ID-ordered class, has a free place (the
  places given out less those reported freed), carries an ID that no event
  of its class holds, and is newer than every event of its class that closed
  more cycles before than the close delay. The ID lane refuses an open
  without a place and judges a header late once its class's watermark has
  passed it.
* Every ID lies in the 32 values around 2^32 (``0xFFFF_FFF0`` to
  ``0x0000_000F``). The scheduler uses IDs only through their differences
  in serial arithmetic and through the ID memory, so this window stands for
  any other of that span, and the events of a class in flight span less
  than 2^30 IDs anyway. Without the window the solver did not get past the
  third cycle of the queue job within 25 minutes.
* In the queue job, an event is appended in order (newer than every event
  of its queue and than the last one dispatched), a fill has a place and is
  newer than the last event dispatched from its queue, a close names a held
  event once, and a pop takes a queue that offers a ready or discarded
  event.
* A close names a held handle that is not closed yet, at least 3 cycles after
  its open, and the two commit slots name different handles. The close
  commit closes each open once, and its pipeline is longer than 3 cycles.
* A done names the oldest event that its destination has taken and not
  finished, with that event's class. An egress sends its events in the order
  it takes them.
* Where the round robin is cut, a pick names a ready class of a free
  destination, as the ``drr_pick`` job proves.
* In the offer interval proof only, every destination takes each offer in the
  cycle it is made and reports it done within 2 cycles, and the bytes charged
  for an event do not exceed its class quantum.

What is not proved
------------------

The following properties are checked in simulation only, or not at all:

* ``evb_event_table`` as a whole: a single open event per ID and no header
  accepted after the commit were not proved. Handle ownership is proved for
  the handle pool alone, to a bounded depth, and PDR did not finish the
  unbounded proof within five minutes.
* The five block properties on ``evb_top``. ``top_block`` (environment 1,
  Yices) found no counterexample in the first 26 cycles within
  its limit of 4,800 seconds, and ``top_block_free`` (environment 2, ``abc bmc3``) none in the
  first 27 cycles within its limit of 3,600 seconds. Both are short of the paths in
  `Paths the properties need`_, so the jobs end undecided and fail
  ``make formal-all``. Building the model of a block job takes 10 to 15
  minutes on the shared machine before the solver starts. The unit proofs do
  not close the chain for any of the five (see `Block properties and unit
  proofs`_). An unbounded attempt at the cells property alone (``abc pdr``
  on the model of ``top_block`` with ``EVB_TOP_PART=1``) reached frame 12
  without a result in 35 minutes. The same checks hold as concurrent assertions in the top-level
  tests.
* The records and handle returns of the scheduler (``sched_records``),
  which passed before the out-of-order set and the close delay were added,
  and ended undecided within 900 seconds in the last run.
* ID order per destination with out-of-order opens (``sched_order`` and
  ``sched_queue_order``), which ended undecided as described in `Proofs`_.
  A second run of both with Yices did not get further (see `Proofs`_).
  Even when it finishes, ``sched_order`` covers one queue only, and the
  queues that share the set are covered by ``sched_queue_order``.
* The lazy-initialization bank proof (``alloc_bank_lazy``) and the expiry
  bound (``timeout_bound``) passed within 900 seconds in the last run, after
  ending undecided in an earlier one. On a busy machine they can end either
  way within that limit.
* The scheduler bound for an event that waits behind events of other classes,
  which depends on the round-robin quanta and the event sizes.
* The held cells of the block (``HeldCellsCovered`` and
  ``HeldFreeOfKeptRead``), which run in the top-level tests only. The unit
  proofs of `Monitoring copies`_ cover the steps of a hold one unit at a
  time, but no proof joins the class credits of the outputs to the charges.

The block checks are also weaker than the requirements in places:

* Space is checked as a free or returning cell whenever a port offers a cell
  of an accepted fragment. It does not show that ``tready`` of the port stays
  high, and a port may wait while its cells return to the free lists.
* Every accepted lossless fragment must leave at most once, be read before
  its event is reported done, and be out before its handle opens again. A
  fragment of an event that never finishes and whose handle is never used
  again is not flagged, because that needs a liveness check.
* The emission bound is armed only while all four outputs are idle and no
  other event is closed and waiting, and it is dropped when any ``tready``
  falls or another event closes. The interface specification asks for it at
  one idle destination.
* Environment 1 has no ID-ordered class, so ID order holds there trivially,
  and it has no timeout within the depth. Environment 2 uses timeouts below
  the specified minimum.

A flat comparison of each cell total with the sum of the eight bank counts
did not close in any solver, because the solver must show sums equal that are
added in a different order. The chain of running sums avoids this, but only
when each total is proved in a job of its own.

The timeout bounds are small. A fault that needs a longer timeout, more than
a few opens or a reuse of a handle late in a run is not covered by them.

Header ID window
----------------

The checker ``evb_id_window_check`` is bound into ``evb_id_window`` by
``dv/formal/evb_id_window_bind.sv``. It keeps a jump candidate of its own,
built from the rules of the interface specification (section "Header ID
window"), and judges every data-driven header that misses the table against
that candidate and the newest ID: out of window, waiting for agreement, or
judged, and whether it confirms the candidate. Beside the ports it reads the
candidate register of the window, its confirm term and the two flags that
select the compare results forwarded from the header decided in the previous
cycle.

The newest ID lives in ``evb_watermarks``. In the proof the checker holds a
copy of that unit and feeds it as the ID lane does: with the headers that the
window lets move the newest ID in data-driven mode, and with accepts of free
IDs in trigger-driven mode. The window reads the output of that copy, so the
properties on the newest ID are proved on the window and the register
together.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Statement
   * - ``NewestStepBounded``
     - In data-driven mode the newest ID moves forward by at most 2^30 in one
       cycle.
   * - ``NewestStepWithinWindow``
     - In data-driven mode the newest ID moves forward by more than
       ``ID_WINDOW`` only in the cycle after a header that confirmed the
       candidate.
   * - ``NewestHeldUnlessJudged``
     - In data-driven mode the newest ID changes only in the cycle after a
       judged header. Headers that are out of window, wait for agreement or
       are not expected by their class, and every accept, leave it unchanged.
   * - ``NewestTakesJudgedHeader``
     - A judged header moves the newest ID to its own ID if that is newer,
       and sets it if none is set.
   * - ``NewestHeldInTriggerMode``
     - In trigger-driven mode only accepts move the newest ID. This check runs
       in simulation only, because the proof feeds the register by the same
       choice of source as the lane.
   * - ``ConfirmByRule``, ``WaitByRule``, ``OutOfWindowByRule``,
       ``MovesOnlyJudged``
     - The confirm, wait, out-of-window and move results of the window for a
       header that misses the table are those of the rules.
   * - ``OwnPortConfirm``
     - A header confirms a candidate of its own port only if its class field
       names a class that expects exactly one enabled port, and only with an
       ID 1 to ``ID_WINDOW`` newer than the candidate.
   * - ``CandidateClearedAtReset``, ``CandidateClearedAtRunStart``,
       ``ConfirmedCandidateCleared``
     - No candidate is held in the first cycle after a reset or a run start,
       or after a header that confirmed it. A confirming header that is more
       than 2^30 ahead is out of window and becomes the candidate instead.
   * - ``CandidateAhead``
     - In data-driven mode the candidate is always newer than the newest ID.
   * - ``CandidateByRule``
     - The candidate of the window equals that of the checker, once a
       candidate that the newest ID has reached is dropped from both.
   * - ``NewestForwardIsHeader``, ``CandidateForwardIsHeader``
     - Whenever the window takes forwarded compare results, the header
       decided in the previous cycle is the newest ID or the candidate. The
       induction needs these two, because a wrong forward would otherwise
       repeat itself from one header to the next.

The proof assumes the following of the ID lane and the rest of the table:

* The decided header is the compare-stage header of the previous cycle (ID,
  port and class), which is the fetch-stage header of the cycle before.
* A header is decided only once its three lane stages lie after the last
  reset and run start and within one configuration of the window, with an
  ``ID_WINDOW`` of 1 to 2^29. The configuration is applied only while the
  block is drained, and any other window makes it invalid.
* Accepts move the newest ID in trigger-driven mode only, and every
  processed accept of that mode moves it.
* A header that hits an open or remembered event has an ID no newer than the
  newest ID, which is set. Such an event was opened by a header or accept that
  moved the newest ID.
* A header that misses the table is expected exactly when its port is among
  the enabled expected ports of its class field.

IDs, ports, classes, the hit and expiry flags, resets, run starts and
configuration changes between headers are otherwise free.

.. list-table::
   :header-rows: 1
   :widths: 20 30 18 12 20

   * - Job
     - Method
     - Depth
     - Result
     - Time
   * - ``id_window_prove``
     - k-induction (smtbmc, Bitwuzla)
     - induction, k = 4
     - pass
     - 185 s in CI, 142 s alone
   * - ``id_window_cover``
     - cover (smtbmc, Yices)
     - 12 cycles
     - all 13 reached
     - 5 s

Both jobs are listed in ``dv/formal/ci_proofs.txt``. The time of
``id_window_prove`` is that of the formal lane of a CI run and of one run
alone, and the cover's time comes from the same shared machine with one
other job running. The
covers show that the proof reaches every case it judges. The cycle is
counted from reset, and the first header can be decided in cycle 4:

.. list-table::
   :header-rows: 1
   :widths: 30 56 14

   * - Cover
     - Case
     - Cycle
   * - ``CoverBeyondWindow``
     - A header more than ``ID_WINDOW`` ahead without confirmation is out of
       window.
     - 4
   * - ``CoverDistantConfirms``
     - A header more than 2^30 ahead is out of window although it confirms.
     - 5
   * - ``CoverJumpOtherPortNewer``, ``CoverJumpOtherPortOlder``
     - A header of another port confirms with an ID newer, or older, than
       the candidate and moves the newest ID past the window.
     - 5
   * - ``CoverJumpOwnPort``
     - A header of a one-port class confirms a candidate of its own port.
     - 5
   * - ``CoverOwnPortRefused``
     - A newer header of the candidate's port within the window does not
       confirm, because its class expects more than one port.
     - 5
   * - ``CoverAgreementWait``, ``CoverAgreement``
     - With no newest ID, a header waits and replaces a candidate, and a
       header confirms and sets the newest ID.
     - 5
   * - ``CoverExpiry``
     - With no newest ID, a header sent again after ``ORPHAN_WAIT`` is judged
       without confirmation.
     - 4
   * - ``CoverCandidateForgotten``, ``CoverRunStartClears``
     - The newest ID reaches a held candidate, and a run start meets one.
     - 6, 5
   * - ``CoverWideJump``, ``CoverHeaderRunJump``
     - The newest ID moves by more than the window after a confirmation, in
       the second cover in a run of headers alone.
     - 6, 7

Each property was shown to fail by planting one fault in a copy of the
window and running the job as a bounded check of 10 cycles with every other
assertion removed:

.. list-table::
   :header-rows: 1
   :widths: 56 32 12

   * - Fault
     - Failed assertion
     - Cycle
   * - No window term in the out-of-window verdict
     - ``NewestStepWithinWindow``, ``OutOfWindowByRule``
     - 5, 4
   * - No 2^30 term in the out-of-window verdict
     - ``NewestStepBounded``
     - 6
   * - A waiting header, an out-of-window header or a header not expected by
       its class counts as judged (three faults)
     - ``NewestHeldUnlessJudged``
     - 5
   * - A header that sets the newest ID does not move it
     - ``NewestTakesJudgedHeader``
     - 5
   * - A header of trigger-driven mode counts as judged
     - ``MovesOnlyJudged``
     - 4
   * - Own-port confirmation for any class, with an ID not newer, or with no
       upper limit (three faults)
     - ``OwnPortConfirm``, ``ConfirmByRule``
     - 5
   * - A header sent again after the wait still waits
     - ``WaitByRule``
     - 4
   * - A run start keeps the candidate
     - ``CandidateClearedAtRunStart``, ``CandidateByRule``
     - 6
   * - A confirmation keeps the candidate
     - ``ConfirmedCandidateCleared``
     - 6
   * - The candidate leaves reset valid
     - ``CandidateClearedAtReset``
     - 1
   * - A header that passes the candidate does not forget it
     - ``CandidateAhead``
     - 6
   * - The forward flags set for a header that did not move the newest ID
       or did not become the candidate (two faults)
     - ``NewestForwardIsHeader``, ``CandidateForwardIsHeader``
     - 5

In simulation the checker runs in the event table tests and the top-level
tests. There, a fault in the ID lane that let trigger-driven headers move
the newest ID failed ``NewestHeldInTriggerMode`` in a test that otherwise
passed, and one that let data-driven accepts move it failed
``NewestHeldUnlessJudged``.

The checker does not cover the following:

* The wake count and the count that a waiting header is answered with.
* The order in which headers of different ports reach the window, and the
  bound of 12 cycles to the answer. Both belong to the ID lane.
* The assumptions above, none of which is proved for ``evb_id_lane`` or
  ``evb_id_decide``.
* The other registers of ``evb_watermarks`` and the clearing of registers
  that lag the newest ID.

Monitoring copies
-----------------

Six checkers cover the monitoring copies, from the choice of a copy to the
return of its charge. Five are bound into the units that carry the copies
and run in the proofs, and one is bound into ``evb_top`` and runs in the
top-level tests only.

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Checker
     - Bound into
     - Reference state
   * - ``evb_sched_monitor_check``
     - ``evb_sched_monitor``
     - The choices of the last cycle with their class and charge, and a
       queue of the copies in the order they were made.
   * - ``evb_sched_hold_check``
     - ``evb_sched_hold``
     - Per handle: holder, copy sent and finished, primary sent and
       finished, kept, walk handed to the walker, charge and class.
   * - ``evb_admit_room_check``
     - ``evb_admit_room``
     - The charged and leaked cells of the last three cycles.
   * - ``evb_admit_check``
     - ``evb_admit``
     - A ledger per class kept from the moves at the ports, and the totals
       that stage 3 of admission is computed from.
   * - ``evb_buffer_check``
     - ``evb_buffer``
     - The reads taken in the last three cycles.
   * - ``evb_hold_cells_check``
     - ``evb_top``
     - A bit per cell read with the keep bit and not freed, and the count of
       cells credited to the classes by kept primaries and not yet freed.

Monitoring properties
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Statement
   * - ``ChargesFitRoom``
     - The charges raised in one cycle add up to no more than ``mon_room_i``.
   * - ``ChargeWithCopy``, ``ChargeIsEventSize``, ``CopyOfChoice``
     - A charge is raised exactly with a copy, is the maximum event size of
       the class at the choice, and names the handle and class chosen in the
       cycle before.
   * - ``QueueNeverOverflows``, ``HeadWhileQueued``, ``CopiesInChoiceOrder``
     - The pushes of a cycle fit the places left after its pop, the queue
       offers a head exactly while it holds a copy, and that head is the
       oldest copy made (slot 0 ahead of slot 1 in one cycle).
   * - ``KeepOnlyForHolder``, ``KeepForEveryHolder``
     - A primary is dispatched with the keep bit exactly when its handle has
       a copy that was made and had not finished one cycle before the
       dispatch. A copy that finishes in the cycle of the take therefore
       counts as finishing after it.
   * - ``WalkAfterBothDones``, ``WalkOncePerKeep``, ``WalkJobOfHold``
     - A release walk is handed to the walker only for a kept primary whose
       primary and copy are both done, at most once per keep, with the
       ``held`` bit and the class of the copy.
   * - ``ReleaseAfterLastReader``, ``WalkReleaseAfterWalk``
     - A primary done releases its handle only if the primary was not kept
       and no copy of the handle waits or is being sent. A kept handle is
       released only by the done of its walk.
   * - ``WalkDoneOnlyOutstanding``, ``WalkReleaseNamesDone``
     - A walk done is accepted, and releases its handle, exactly when a walk
       of that handle is with the walker. Any other walk done is dropped.
   * - ``ReturnOfCharge``, ``WalkReturnOfCharge``, ``ReturnWhenOwed``,
       ``ReturnEqualsCharge``, ``LeakOfWalk``
     - Each hold returns its charge once, in the cycle after the copy done
       of a primary that was not kept or after the done of its walk, and the
       return equals the charge of that handle (both added up when they
       meet). The leaked cells are the unreached cells of that walk.
   * - ``ChargedWithinCap``, ``ChargedAndLeakedWithinBuffer``
     - The charge count never exceeds ``MON_CELLS``, and the charged and
       leaked cells together never exceed the buffer.
   * - ``LedgerFollowsMoves``
     - The ledger of each class equals the event maxima debited at open,
       less the share returns, unseen shares, unused grants, non-held frees
       and keep credits that have reached it. Returns reach the ledger four
       cycles after they arrive and debits one cycle after, and a reinit
       empties both.
   * - ``CategoriesTotalBuffer``
     - Once the configuration has been held for 5 cycles, the categories add
       up to the cells of the buffer: the free shared cells and the unused
       reservations of stage 3, the class ledgers of three cycles before
       (unseen shares, grants not written and cells allocated to the class),
       and the charged and leaked cells of two cycles before.
   * - ``PoolNetOfCharges``
     - The pool term that the charge room starts from, plus the charged and
       leaked cells it was computed from (three cycles before), never exceeds
       the buffer.
   * - ``KeptReadNeverFrees``, ``FreeOfPlainRead``, ``PlainReadsFreed``
     - A read taken with the keep bit never frees its cell. Every free of the
       buffer names a read taken three cycles before without the keep bit,
       with its class and the ``held`` bit clear, and every such read frees
       its cell.
   * - ``HeldCellsCovered``, ``HeldCellsNotNegative``
     - The cells credited to their classes by kept primaries and not yet
       freed never exceed the charged plus the leaked cells.
   * - ``HeldFreeOfKeptRead``
     - A free with the ``held`` bit names a cell that was read with the keep
       bit and not freed since.

The ledger of a class is a single number at the ports of admission, so
``CategoriesTotalBuffer`` sums unseen shares, grants not yet written and
allocated cells as one term. Telling them apart needs the grants of the ID
lane and the writes of the ports. The other checkers add helper
assertions, which compare the reference state with the registers of the
unit (for example ``MatchHolder``, ``MatchOwed`` and ``PendingChargesSummed``)
or bound the pipeline terms. The induction needs them, and they run in
simulation like the properties.

The held cells of the block are counted from the class credits and not from
the keep bits alone. A copy reads every cell with the keep bit, and if it
finishes before its primary starts, its charge returns while the cells wait
for the primary, which frees them as it reads them. Those cells stay in the
ledger of their class, so they are covered, but not by a charge.
``CoverKeptReadsBeyondHeld`` reaches that case.

Assumptions of the monitoring jobs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every job starts in reset, and the reset is free after the first cycle.

The monitor job assumes only that a pop takes an offered head. The
configuration, the room, the closes and their classes are free.

The hold job assumes what the monitor, the dispatch, the outputs and the
walker guarantee:

* A copy is made for a handle with no hold state, whose primary has not been
  dispatched and is not dispatched in the same cycle, and the two slots name
  different handles. The charges in flight never exceed the buffer
  (``ChargedAndLeakedWithinBuffer``).
* A copy is dispatched once, while its handle holds it. A primary is
  dispatched once per event, and not while its handle is kept.
* A done names an event that was dispatched and not done, at most one copy
  done comes per cycle, and a copy done carries the class of its copy.
* A walk done never names the handle of the job on offer or in the hold's
  read path, and its unreached cells do not exceed the charge. The walker
  reports only jobs it took. The hold counts a walk as waiting from the
  cycle after its pick, three cycles before it is offered, and a done that
  named such a handle would be accepted. Walk dones of other handles are
  free, and are dropped.
* The configuration is constant.

The room job assumes that the charges of a cycle fit ``mon_room_o``
(``ChargesFitRoom``), that a return does not exceed the charge count, that
the leaked cells come with a return and do not exceed it, that the pool term
meets ``PoolNetOfCharges``, that the holds in flight are within the buffer,
and that ``MON_CELLS`` is constant. The headroom term and the mirror of BUSY
cause 0 are cut and free, because they can only lower the room.

The checker of ``evb_admit`` takes a ``Part`` parameter, set by
``EVB_ADMIT_PART``. The job ``admit_ledger`` (part 1) proves
``LedgerFollowsMoves`` with the sums of each stage of the return adders, and
assumes nothing of the moves. The jobs ``admit_totals`` (part 2, the
category total) and ``admit_pool`` (part 3, the pool term) take the ledgers
as proved by part 1 and assume that the returns of a class never exceed what
its ledger has debited, that the ledgers and the next holds fit the buffer,
that the charged and leaked cells fit it (``ChargedAndLeakedWithinBuffer``),
that the effective reservations and class maximum events fit it (a valid
configuration), and that the configuration is constant. All three jobs cut
the room unit, so the charged and leaked cells are free, and parts 2 and 3
also cut the admission flags, the reservable counts and the return adders,
which their properties do not read beyond the ledgers.

The buffer job cuts the RAM banks and the write steer. Their outputs do not
reach the read pipeline except through the banks a read may take, so the cut
only adds behaviour.

So the room job rests on the monitor job, the hold job (a return never
exceeds the charges, which ``ReturnEqualsCharge`` gives per hold) and
``admit_pool``, while the hold job and ``admit_pool`` rest on the bound of
the room job, and ``admit_totals`` and ``admit_pool`` on ``admit_ledger``.
The room job and the other two assume each other's results. This is sound
because each property holds in a cycle if the other holds in the cycles
before: the pool term reads the accounts three cycles late, a return follows
its charge by at least two cycles, and the accounts move only by charges that
fit the room registered a cycle earlier.

Monitoring jobs
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 34 18 12 12

   * - Job
     - Method
     - Depth
     - Result
     - Time
   * - ``sched_monitor``
     - PDR (``abc pdr``)
     - unbounded
     - pass
     - 3 s
   * - ``sched_monitor_cover``
     - cover (smtbmc, Yices)
     - 12 cycles
     - both reached (steps 2 and 3)
     - 2 s
   * - ``sched_hold``
     - k-induction (smtbmc, Yices)
     - induction, k = 4
     - pass
     - 119 s
   * - ``sched_hold_cover``
     - cover (smtbmc, Yices)
     - 16 cycles
     - all 3 reached (steps 1, 4 and 10)
     - 2 s
   * - ``admit_room_charges``
     - k-induction (smtbmc, Bitwuzla)
     - induction, k = 2
     - pass
     - 447 s
   * - ``admit_ledger``
     - k-induction (smtbmc, Bitwuzla)
     - induction, k = 2
     - pass
     - 160 s
   * - ``admit_pool``
     - k-induction (smtbmc, Bitwuzla)
     - induction, k = 5
     - pass
     - 8 s
   * - ``admit_totals``
     - k-induction (smtbmc, Bitwuzla)
     - induction, k = 5
     - undecided [1]_
     - over 300 s
   * - ``buffer_keep``
     - PDR
     - unbounded
     - pass
     - 5 s

The jobs that finish within the limit of a CI job (``sched_monitor``,
``sched_monitor_cover``, ``sched_hold``, ``sched_hold_cover``,
``admit_room_charges``, ``admit_pool`` and ``buffer_keep``) are listed in
``dv/formal/ci_proofs.txt``. ``admit_ledger`` and ``admit_totals`` run in
``make formal-all`` only. The times of the jobs in CI are those of the formal
lane of a CI run, one job at a time beside the test and coverage lanes, and
the others come from the same shared machine with up to three jobs running.
``admit_room_charges`` took 145 s alone and 447 s in CI, the nearest of the
CI jobs to its limit of 600 s.

``admit_totals`` ended undecided. Its induction did not finish within the
limit of 300 seconds, and without the range assertions of the pool term it
fails on unreachable states. Bounded checks of the category total with
Yices and Bitwuzla did not finish cycle 6, the first cycle in which it is
checked, in the 2 to 3 minutes they were given, and ``abc bmc3`` did not
finish that cycle in 15 minutes. PDR
(``abc pdr``) did not converge in 15 minutes either. The total adds the terms
of the four classes in another order than admission does, which is the
obstacle that the flat cell total of the allocator met (see `What is not
proved`_). The job is kept in ``make formal-all``, and the total holds as an
assertion in the top-level tests.

The checkers do not cover the following:

* That an owed release walk is issued at all. The hold job shows at most one
  walk per keep and no release of a kept handle without its walk. A walk
  that never comes leaves its handle and charge held, which the drain checks
  of the top-level tests (free cells and ``MON_CHARGED`` after the drain)
  would report.
* The port mask of a release walk, which is read from the memory of received
  masks.
* The split of a class ledger into unseen shares, grants not yet written and
  allocated cells.
* ``CategoriesTotalBuffer`` in a proof (see the result of ``admit_totals``).
  It runs in the top-level tests.
* The held cells of the block, which only the top-level tests check.

Each job was shown to fail by planting one fault in a copy of the RTL and
running it as a bounded check:

.. list-table::
   :header-rows: 1
   :widths: 56 32 12

   * - Fault
     - Failed assertion
     - Depth
   * - The keep bit set for every primary
     - ``KeepOnlyForHolder``
     - 12
   * - A walk done accepted without a walk waiting
     - ``WalkDoneOnlyOutstanding``
     - 14
   * - The whole charge returned at every copy done, kept or not
     - ``ReturnWhenOwed``
     - 14
   * - Slot 1 judged against the whole room when slot 0 is copied
     - ``ChargesFitRoom``
     - 8
   * - A kept read frees its cell
     - ``KeptReadNeverFrees``
     - 8
   * - The charges in flight left out of the pool term
     - ``PoolTermBound``
     - 26

Monitoring checks in simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/formal/top_checks.f`` binds all six checkers into every top-level
test, where they run as concurrent assertions without the assumptions. The
monitoring tests ``mon_prescale``, ``mon_stalled_primary``,
``mon_link_error`` and ``mon_reset``, and ``smoke``, passed with them and no
assertion fired (seeds 301, 302, 307, 308 and 11, with the arguments of ``dv/tb/tests.list``).

The spy as a holder
~~~~~~~~~~~~~~~~~~~

The spy is the second holder of held events, and ``sched_hold`` and
``admit_room_charges`` check it beside the copies. ``evb_sched_hold_check``
keeps, per handle, whether the spy froze it and whether its charge is still
owed, and ``evb_admit_room_check`` keeps the spy's account beside the
monitor's.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Statement
   * - ``MatchSpyKept``, ``MatchMonKept``, ``FrozenMatches``
     - A freeze keeps its primary, in the record read cycle, and a frozen
       handle is the one the freeze named.
   * - ``FrozenCharged``, ``SpyChargeKept``, ``HeldWhileCharged``,
       ``ChargedWhileHeld``
     - A frozen handle owes the spy's charge, and a handle owes a charge
       exactly while it is held for it.
   * - ``WalkAfterLastHolder``, ``WalkReturnOfCharge``
     - A release walk is handed on only after the primary, a copy pending at
       the take and the release are all done, and its done returns each
       charge the handle owes.
   * - ``SpyReturnWhenOwed``, ``SpyReturnEqualsCharge``, ``LeakOfWalk``
     - The spy's charge returns once, at the walk of its own handle, with the
       size it was charged, and the walk's unreached cells are reported once.
   * - ``ChargedIsBothAccounts``, ``SpyChargedWithinCap``,
       ``SpyRoomWithinCap``, ``SpyRoomWithinAccounts``
     - The total charge is the sum of both accounts, the spy's account stays
       within ``SPY_CELLS``, and the spy's room never lets a charge pass its
       cap or the room that both accounts leave.
   * - ``HeldCellsCovered`` (``evb_hold_cells_check``)
     - The cells that kept primaries gave up are at most the charges of both
       holders and the leaked cells. This runs in the top-level tests only.

The hold job assumes that a freeze comes only in the record read cycle of an
unfrozen spy (``FreezeInRead``), which ``evb_sched_spy`` guarantees and its
assertions check in simulation.

Spy reads
---------

Two checkers cover the spy's reads of a frozen event. ``evb_read_arb_check``
is bound into ``evb_read_arb``, the cell read arbiter of the buffer, and
``evb_spy_check`` into ``evb_spy``, the reader that answers the spy
registers. Both run in their own proofs and in every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Checker
     - Bound into
     - Reference state
   * - ``evb_read_arb_check``
     - ``evb_read_arb``
     - The cycles the spy has waited while its bank was not blocked, and
       the requests and grants of the last cycle.
   * - ``evb_spy_check``
     - ``evb_spy``
     - The open request with its age, whether an event was frozen when it
       was taken, the handle and class of the last freeze, the granted reads
       in flight, and the last descriptor returned with its port.

Spy read properties
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Statement
   * - ``SpyGrantedInTime``
     - A spy read is granted no later than the cycle after it has waited 4
       cycles (``SpyGuardCycles``) in which its bank was not blocked, so
       each cell read of the spy reaches a read slot within 5 such cycles.
       Cycles in which a write blocks its bank do not count.
   * - ``SpyGrantOnlyRequested``, ``SpyNeverBlocked``
     - The spy is granted only while it asks, and never in a blocked bank.
   * - ``SpyAloneInSlot``, ``SpyOnlyInLastSlot``, ``SpyOutsideOtherBank``
     - A spy grant fills the last slot alone with the spy's read, slot 0
       never carries the spy, and the spy's bank differs from that of a
       grant in slot 0.
   * - ``GrantOnlyRequests``, ``OneGrantPerSlot``, ``EverySlotGranted``,
       ``SlotsDiffer``
     - With the spy present, an output is granted only what it requests,
       the grants equal the filled slots in number, every filled slot
       carries the read of a granted requester, and two slots of one
       output are its head and its next read.
   * - ``GrantsInDifferentBanks``, ``GrantsAvoidBlockedBanks``,
       ``ReadBanksOfSlots``
     - The two slots read different banks, and no slot and no bank in
       ``read_banks_o`` is blocked.
   * - ``AnswerOwed``, ``AnswerWithinLimit``
     - Every answer belongs to an open request, and a request is answered
       no later than 1,023 cycles (``SpyWaitLimit`` - 1) after it arrives.
       Together they give exactly one answer per request.
   * - ``AnswerOkOnlyFrozen``
     - An answer without an error comes only for a request that arrived
       while an event was frozen and met no freeze before its answer.
   * - ``CellReadOnlyServing``, ``DescReadOnlyServing``
     - A new cell or descriptor read is issued only while such a request is
       open and unanswered. A read that waits for its grant may outlive an
       abandoned request, because the reader holds every read until it is
       taken.
   * - ``CellReadKept``, ``CellReadOfFrozen``
     - Every cell read carries ``keep``, and a new one carries the class of
       the last freeze.
   * - ``DescReadOfFrozen``
     - A new descriptor read names the handle of the last freeze and the
       port of the request.
   * - ``DataWithinStored``
     - A data answer without an error comes only for a word below the
       stored words of the last descriptor returned for the frozen event,
       and that descriptor is of the request's port.

The reader checker also asserts seven helper properties, which the proof
needs to be inductive and which run in simulation like the others. They tie
the reader's state and timer to the open request (``IdleWhenClosed``,
``BusyUntilAnswer``, ``TimerFollowsAge``), its cached descriptor to the last
one returned (``DescMatchesShadow``, ``DescOfRequest``) and its range
compare to the request's word (``RangeOfRequest``, ``WalkInRange``).

Assumptions of the spy read jobs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both jobs start in reset, and the reset is free after the first cycle.

The arbiter job assumes what the outputs and the spy promise, as the
arbiter's own assertions state it. Each output holds its head and next
read until the head is granted, moves the next read up when only the head
is granted, and has a next read only behind a head. The spy holds its read
until it is granted. The blocked banks and the read addresses are free.

The reader job assumes that requests come one at a time, a new one no
earlier than the cycle of the answer to the last. The buffer returns the
link of a granted cell read 5 cycles after the grant and its data 6 cycles
after it, and the descriptor banks return a descriptor 3 cycles after its
grant. The grants, the returned descriptors, links and data, the freezes
and the frozen flag are free. So the job also covers a freeze or a release
in the middle of a request, which the registers cannot cause because a spy
read holds the APB port. In simulation the three return delays are checked
as assertions (``DescReturnDelay``, ``LinkReturnDelay`` and
``DataReturnDelay``).

Spy read jobs
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 34 18 12 12

   * - Job
     - Method
     - Depth
     - Result
     - Time
   * - ``read_arb_spy``
     - PDR (``abc pdr``)
     - unbounded
     - pass
     - 2 s
   * - ``read_arb_spy_cover``
     - cover (smtbmc, Yices)
     - 12 cycles
     - all 3 reached (steps 1, 5 and 5)
     - 2 s
   * - ``spy_reader``
     - PDR
     - unbounded
     - pass
     - 87 s
   * - ``spy_reader_cover``
     - cover (smtbmc, Yices)
     - 24 cycles
     - both reached (steps 18 and 21)
     - 8 s

All four jobs are listed in ``dv/formal/ci_proofs.txt``. The times are those
of the formal lane of a CI run (``make formal``), one job at a time beside
the test and coverage lanes. The covers reach a
spy grant in the cycle the bound allows while outputs ask
(``CoverSpyAtBound``), a spy grant beside an output in slot 0, a spy whose
bank is blocked after the guard has risen, a word answered after a
descriptor read and a walk, and a word answered from the last cell read.

Each property was shown to fail by planting one fault in a copy of the RTL
and running the job as a bounded check, or as PDR for the wait limit:

.. list-table::
   :header-rows: 1
   :widths: 56 32 12

   * - Fault
     - Failed assertion
     - Depth
   * - The guard raised one cycle late
     - ``SpyGrantedInTime``
     - 12
   * - The spy granted in a blocked bank
     - ``SpyNeverBlocked``
     - 10
   * - The spy granted without a request
     - ``SpyGrantOnlyRequested``
     - 10
   * - The spy granted when a second head fills the last slot
     - ``OneGrantPerSlot``
     - 10
   * - The spy's bank not compared with slot 0
     - ``SpyOutsideOtherBank``
     - 10
   * - Slot 1 given the next read of the first output in place of the spy's
     - ``SpyAloneInSlot``, ``EverySlotGranted``
     - 1
   * - Slot 0 marked as the spy's
     - ``SpyOnlyInLastSlot``
     - 1
   * - A head granted without its request
     - ``GrantOnlyRequests``
     - 1
   * - Slot 1 named after the first output when a second head fills it
     - ``SlotsDiffer``, ``EverySlotGranted``
     - 1
   * - A pair allowed in one bank
     - ``GrantsInDifferentBanks``
     - 10
   * - The outputs granted in blocked banks
     - ``GrantsAvoidBlockedBanks``, ``ReadBanksOfSlots``
     - 10
   * - The last decision one cycle later (timer at 1,023)
     - ``AnswerWithinLimit``
     - 1,028
   * - The answer state repeated
     - ``AnswerOwed``
     - 22
   * - A request taken while no event is frozen
     - ``AnswerOkOnlyFrozen``, ``CellReadOnlyServing``,
       ``DescReadOnlyServing``
     - 16
   * - A freeze not abandoning the request
     - ``DescReadOfFrozen``
     - 16
   * - Cell reads without ``keep``
     - ``CellReadKept``
     - 16
   * - Cell reads with a class from the request
     - ``CellReadOfFrozen``
     - 16
   * - The cached descriptor kept across a freeze
     - ``DataWithinStored``, ``DescMatchesShadow``
     - 22
   * - The range compare without the stored words
     - ``DataWithinStored``, ``RangeOfRequest``
     - 22
   * - The cached descriptor used for any port
     - ``DataWithinStored``, ``DescOfRequest``
     - 22
   * - The timer not restarted by a request
     - ``TimerFollowsAge``
     - 12
   * - A descriptor return ending the request without an answer
     - ``BusyUntilAnswer``
     - 16
   * - A refused request left in the check state
     - ``IdleWhenClosed``
     - 12
   * - A word out of range walked
     - ``WalkInRange``
     - 22

The depth is that of the bounded check, except for the wait limit, where
it is the step of the counterexample.

The following are not proved:

* The spy's answer data. The data and the links returned are free, so the
  jobs show where the reader reads and when it answers, not what it answers.
  The top-level spy tests compare the data with the reference model.
* The flags of ``SPY_STATUS`` and the chain places of the reader.
* The wait budget of the whole block. The arbiter bound counts only cycles
  in which the spy's bank is not blocked, and the reader bound holds for
  any grants. That link and cell writes leave the spy enough free cycles
  within 1,024 is not proved.

Spy read checks in simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/formal/top_checks.f`` binds both checkers into every top-level test.
``smoke``, ``spy_id``, ``spy_busy_outputs``, ``spy_reset``, ``spy_meet`` and
``spy_not_frozen`` passed with them and no assertion fired (seeds 11, 401,
405, 409, 411 and 412, with the arguments of ``dv/tb/tests.list``).

Simulation
----------

The same checkers are bound into unit testbenches, which run them as
concurrent assertions under the simulator:

.. list-table::
   :header-rows: 1

   * - Test folder
     - Checkers bound
   * - ``buffer``, ``buffer_reduced``
     - free-list bank, cell allocator
   * - ``frag_store``, ``frag_store_reduced``
     - FIFO, round-robin arbiter
   * - ``sched``, ``sched_reduced``
     - round-robin arbiter
   * - ``egress``, ``egress_reduced``
     - FIFO
   * - ``event_table``, ``event_table_reduced``, ``event_table_formal``
     - handle pool, header ID window
   * - ``timeout``
     - close commit
   * - ``tb``
     - block properties, header ID window, the monitoring copy checkers and
       the spy read checkers (``dv/formal/top_checks.f``)

The row placement check of a bank grows with the square of the bank size, so
it runs only where a bank holds 16 rows or fewer. The other bank checks run at
every size.

In simulation the close commit checker measures the age of an open from the
unit's own cycle counter, because the timeout testbench moves that counter
forward to reach the longest timeout. The proofs count cycles in the checker.

The scheduler and round-robin pick checkers are compiled with the other
checkers but are not bound in a unit test yet. Adding
``dv/formal/evb_sched_bind.sv`` to the file list of ``dv/units/sched`` binds
the scheduler checker. Its offer interval check belongs to the proof only,
because it needs destinations that never stall.

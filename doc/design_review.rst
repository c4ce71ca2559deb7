Design review
=============

The plan of the block was reviewed against the requirements before design
work began, and again later by a second reader. Each row below is a fault
shown with a concrete failing case, the fix that was made, and the tests that
would fail without the fix. A test is named by its folder and name, where
``tb`` is the top-level testbench, ``formal`` a SymbiYosys job in
``dv/formal``, and the other folders are unit testbenches under ``dv/units``. A test in the known-issues list still fails for the reason
given there.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Shortest timeout with 16 KiB fragments: the event times out before any
       fragment ends, its handle is reused, and a late fragment close lands in
       the new event.
     - High
     - A handle is freed only when the event is closed, every accepted port
       has closed its fragment, the output or walker is done with it and the
       scheduler has unlinked it.
     - ``tb/handle_reuse``,
       ``event_table_formal/event_table_formal_random_seed1``
   * - ID-ordered queue A, B, C with B discarded while A waits: B's handle is
       reused and the queue breaks.
     - High
     - The handle waits until the scheduler has skipped and unlinked the
       discarded event.
     - ``sched/sched_discard_middle``,
       ``sched_reduced/sched_reduced_discard_middle``
   * - A single chain per fragment allows one cell read per link hop, about
       21 B per cycle per output.
     - High
     - Four interleaved chains per fragment, four reads in flight per output,
       the next descriptor read ahead.
     - ``egress/egress_rate``, ``egress/egress_ahead_rate``, ``tb/egress_rate``
       (listed)
   * - Header debits and fragment-close credits of one event reservation in
       overlapping pipeline stages lose an update.
     - Medium
     - No per-event remainder. The hold follows from the seen mask and the
       grants, decided in the ID lane alone, and returns go straight to the
       class ledger.
     - ``admit/admit_random``, ``event_table/event_table_random_seed1``
   * - A one-cell fragment's link word is never written, so its random
       content is reported as an uncorrectable link error.
     - Medium
     - The output and the walker take the cell count from the descriptor and
       ignore the link word of the last cell of each chain.
     - ``tb/one_bank`` under Verilator, ``tb/reset_mid_traffic``
   * - The last fragment wins the race with the timeout, the handle is
       reused, and a stale expiry closes the new event.
     - High
     - An expiry carries the handle's open generation and is dropped when it
       no longer matches.
     - ``timeout/timeout_commit``
   * - Data-driven retry: every port is refused before the only release and
       never looks again.
     - High
     - A retry carries the release count, and the port retries as soon as the
       live count differs.
     - ``tb/retry_wake``, ``admit/admit_random``,
       ``event_table/event_table_overflow``
   * - A held trigger accept turns the fragments of its event into orphans.
     - High
     - A header newer than the newest processed accept is retried until that
       accept is processed or the orphan wait passes. Table overflow use is a
       BUSY cause.
     - ``event_table/event_table_trigger``, ``tb/lossless_headroom``
   * - After reset, IDs continue at 0x9000_0000 while the watermark is 0, and
       every accept is rejected.
     - High
     - Watermarks and newest IDs have valid bits cleared by reset and run
       start, and are pulled forward when more than 2^30 older than the
       current ID.
     - ``tb/watermark_reset``, ``event_table/event_table_late``
   * - Reads in one link bank every cycle starve its queued link writes, so a
       complete event times out.
     - Medium
     - Link reads take matching queued entries, a port closes once its link
       writes are queued, and an aged entry blocks reads of its bank for a
       cycle.
     - ``frag_store/frag_store_seed1``, ``buffer/buffer_one_bank``
   * - One deadline read port and one commit per cycle close timed-out events
       up to 556 cycles late.
     - High
     - Even and odd deadline banks and two commits per cycle.
     - ``timeout/timeout_commit``, ``tb/timeout_discard``,
       ``tb/timeout_forward``
   * - Sixteen empty fragments ending together close one per cycle, about 29
       cycles of latency.
     - High
     - Done flags per handle and port in flops, descriptors in per-port
       banks, two commits per cycle.
     - ``timeout/timeout_commit``, ``tb/latency`` (listed)
   * - Accepts and retires share the one lookup slot, about 0.89 headers per
       cycle in trigger-driven mode.
     - Medium
     - A separate accept slot with its own tag read copy, retire as a direct
       write of way state.
     - ``tb/header_rate``, ``event_table/event_table_back_to_back``
   * - Reserving 16 maximum fragments per open event admits about 8 events,
       too few for the port skew of the throughput run.
     - High
     - The hold shrinks to the actual grant at each header.
     - ``tb/throughput`` (listed), ``tb/throughput_pairs``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Data-driven mode: a link error flips bit 20 of one event ID before
       lookup. The false event opens, times out and moves the watermark about
       a million IDs ahead, so every later event of the class is late.
     - High
     - The fragment header carries a CRC-8 header check in its spare bits. A
       mismatch is a framing error found before lookup.
     - ``tb/header_check``. Fixed.
   * - Data-driven mode: one class takes every handle while a port with a
       fragment of another class waits on retry in front of fragments that
       would complete those events.
     - High
     - Each enabled lossless class keeps one handle, one table overflow entry
       and the cells of one maximum event that no other class can take.
     - ``tb/class_reserve``, ``admit/admit_random``. Fixed.
   * - ID-ordered data-driven class: port 0 loses event 10 and opens event
       11, so the other ports' fragments of event 10 are late and no record
       is made.
     - High
     - Lateness is judged by the watermark and the tombstones alone. An
       older event opens out of order and leaves in its place in ID order
       (see the review of out-of-order opens below).
     - ``tb/id_order_lost``, ``tb/id_order_loss``. Fixed.
   * - Throughput run with independent uniform lengths: port skew needs more
       cells than the buffer, and leading ports lose about 10% of cycles.
     - High
     - No design that keeps admitted events from waiting for space can hold
       the leading ports, as the cell budget in the design description shows.
       The test reports the measured figure, and the miss is listed.
     - ``tb/throughput``. Listed.
   * - A configuration load in a drained cycle invalidates the watermarks,
       so a late fragment reopens an event that timed out long ago.
     - High
     - Watermarks, newest IDs, tombstones and previous IDs are cleared only
       by reset and the start-of-run command.
     - ``tb/cfg_keeps_history``. Fixed.
   * - A leaked cell keeps the block from ever being drained, so the leak is
       never reported and every configuration write is rejected until reset.
     - Medium
     - Drained no longer requires that no cell is allocated. On each entry to
       drained, allocated cells are counted as leaked and every cell is made
       free again.
     - ``buffer/buffer_leak``, ``csr/csr_all``, ``admit/admit_random``,
       ``tb/memory_errors``. Fixed. The top-level test breaks a stored link
       and then loads a new configuration.

Review of out-of-order opens
----------------------------

The change that lets an ID-ordered class in data-driven mode open an event
after a newer one was reviewed against the requirements before its RTL was
written. Every case below uses an ID-ordered class in data-driven mode.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Event 20 times out and is committed at cycle C and sent at C+1. A
       header of event 15 decided at C+2 still sees the old watermark and
       opens out of order, so 15 leaves after 20. A header of 15 decided at
       C-1 reaches the set after 20 has been offered, with the same result.
     - High
     - An ID-ordered event is offered no earlier than 16 cycles after its
       close, which covers the watermark update and the way of an
       out-of-order open into the set. The specification lets a header older
       than a just-closed event be late or open ahead of it.
     - ``sched/sched_ooo_ahead``, ``sched/sched_ooo_random``, ``tb/id_order_loss``
   * - The registered choice between a queue's linked head and its oldest
       set entry is one cycle stale after a skip, so the next offer takes the
       wrong side and sends a newer event first.
     - High
     - The registered choice has a valid bit that every change of either
       side clears, and the queue offers nothing until it is recomputed.
     - ``sched/sched_ooo_random``, ``sched/sched_ooo_timeout``
   * - A stalled destination keeps 8 closed out-of-order events of a lossy
       class in the set, so a lossless port answered retry for a place waits
       forever and every event expecting it times out.
     - High
     - Each enabled lossless class keeps one place that no other class can
       take.
     - ``event_table/event_table_out_of_order``, ``tb/id_order_full_lossless``
   * - Lossless retry for a place: the place frees in the cycle of the
       refusal, and a port that waits for the next release sleeps with a
       place free.
     - High
     - The retry carries the release count read at the decision, and a
       returned place steps that counter in the same cycle as its credit.
     - ``event_table/event_table_out_of_order``, ``tb/id_order_full_lossless``
   * - Lossy class, set full: port P's header of X is refused, a place
       frees, and port Q's header of X then opens X, which is later sent as
       a partial event.
     - High
     - A refused lossy open leaves a tombstone with reason dropped, as for a
       refusal for space, so later headers of X are dropped.
     - ``tb/id_order_full_lossy``
   * - With no watermark, IDs that span more than 2^31 make the age matrix
       cyclic, and the entries involved are never offered or freed.
     - High
     - A header more than 2^30 older than its class's newest opened ID is
       late, so the IDs of one class in flight span less than 2^30.
     - ``event_table/event_table_out_of_order``
   * - A port held by retry for a place can wait for the timeout of another
       class, not its own, and its header can be late when it is sent again.
     - Medium
     - The specification states the bound and that a retried header is
       judged again.
     - Specification change only.
   * - The specification and the design disagree on when a place is held,
       and the refusal count depends on lost wake-ups, so a model cannot
       predict OUT_OF_ORDER_FULL or a refusal near the limit.
     - Medium
     - The specification defines the held interval as the design has it,
       leaves the outcome free within 16 cycles of a place freeing, and
       counts every refused answer.
     - ``tb/id_order_full_lossy``
   * - The newest opened ID has no stated empty state, so after reset a run
       starting above 2^31 opens its first events out of order.
     - Medium
     - The newest opened ID has a valid bit, and the first open of a class
       is in order.
     - ``tb/watermark_reset``, ``event_table/event_table_out_of_order``
   * - A run start with out-of-order events still held mixes old and new
       runs in the set.
     - Low
     - None needed. A run start is rejected unless the block is drained,
       and the set is empty then.
     - ``tb/cfg_drained``
   * - A class idle for more than 2^31 IDs sees every new ID as older than
       its watermark, so its events are dropped as late. An ID exactly 2^31
       ahead moved the watermark onto itself.
     - High
     - A class's watermark and newest IDs are cleared once they are more
       than 2^30 behind the newest ID seen on any header or accept, checked
       one class per cycle. The move of the watermark to the looked-up ID is
       removed.
     - ``event_table/event_table_out_of_order``, ``tb/watermark_reset``

Review of remembered events across the ID wrap
----------------------------------------------

A tombstone used to stay in its way until an open needed it, so an ID that
came round after 2^32 IDs could meet the tombstone of its old event and be
dropped. The first remedy judged a tombstone by its class's watermark. Its
review found the faults in the first seven rows, and the remedy was replaced
by an expiry on the newest ID's quarter of the ID space, which a second
reader reviewed (the remaining rows). Both reviews read only the
requirements and the changed text.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Data-driven, two classes on one ID sequence. A tombstone of class B
       stops counting once B's watermark is 2^31 past it, and counts again
       when the watermark comes round. ID X returns as a class A event,
       B closes X + 1 first, and every header of X is dropped as late.
     - High
     - The watermark rule is replaced. A tombstone is freed for good once the
       newest ID is two or three quarters past it.
     - ``event_table/event_table_tomb_class_field``,
       ``event_table/event_table_tomb_stale``, ``tb/id_wrap_tombstone``
   * - A class's watermark is cleared by the 2^30 rule through another
       class's IDs, its recent tombstones stop counting, and a fragment of
       a timed-out event reopens it.
     - Medium
     - Tombstones no longer depend on watermarks. They live until the newest
       ID is more than 2^30 past them.
     - ``event_table/event_table_tomb_expiry`` (at exactly 2^30)
   * - The three documents disagreed on whether an ID exactly 2^31 from the
       watermark was covered.
     - Medium
     - The rule that caused it is gone, and each rule is stated once.
     - Specification change only.
   * - A refused lossy event's tombstone did not make an accept of its ID
       rejected, so the accept could open and one ID could sit in two ways.
     - Medium
     - An accept with the ID of any remembered event is rejected.
     - ``event_table/event_table_tomb_expiry``,
       ``event_table/event_table_tomb_close_race_trigger``
   * - Whether the table still remembers an event depends on the
       unspecified sets, so a model could not predict the outcome of a
       header with another class field.
     - Medium
     - The specification states when a test can count on a remembered event
       and leaves the outcome free otherwise.
     - Specification change only.
   * - An open placed by the way of a stale tombstone hit could overwrite an
       event that an open of another ID had just put in that way.
     - Medium
     - Placement by the hit was dropped with the watermark rule. A freed way
       is a miss, and an open takes a way from the way state of its cycle.
     - ``event_table/event_table_back_to_back``
   * - The specification left open whether a close or the 2^30 clear of a
       watermark wins in one cycle, and whether a lossy refusal moves the
       watermark.
     - Low
     - Both are stated: a close or an advance wins, and a refusal moves the
       watermark.
     - Specification change only.
   * - A header and an accept about 2^31 apart in one cycle move the newest
       ID round the ID space, and an accept of a returning ID decided in
       that cycle or the next still meets the old tombstone.
     - Medium
     - The marks are registered, so the specification lets a header or
       accept within 2 cycles of the move meet the old event. IDs that far
       apart in one cycle are outside normal trigger use.
     - ``event_table/event_table_tomb_forget_race``
   * - An event whose quarter the newest ID passed while it was open retires
       after the marks were applied, and its tombstone is never freed.
     - Medium
     - Marks are made every cycle from the newest ID as well as at each
       step, and a retire or lossy drop into a marked quarter leaves a free
       way. The specification counts only the moves after the close.
     - ``event_table/event_table_tomb_expiry``
   * - A corrupted header ID that passes the header check and lies far ahead
       moves the newest ID, frees tombstones and clears watermarks, so in
       data-driven mode a late fragment of a sent event can open it again.
     - Medium
     - None in this change. The watermark clear has the same exposure, and
       a header ID far ahead already blocks its class in data-driven mode.
       Listed in the known issues.
     - None
   * - The newest ID, the order of the IDs of one cycle, the overflow
       entries and the effect of a rejected accept were not stated.
     - Low
     - Stated in the specification.
     - Specification change only.

Review of the header ID window
------------------------------

A header whose ID was corrupted on its link and still passed the header check
could lie far ahead and move the newest ID. The remedy limits how far one
data-driven header can move it and adds a jump candidate that a second header
confirms. The plan of the remedy was reviewed first (the first two rows).
The specification text was then reviewed by a reader who had only the
requirements and the changed text (the other rows).

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Data-driven, no accepts, window 64. One port loses 65 fragments, every
       later header is refused for ever, and a run start needs a drain that
       streaming ports never give.
     - High
     - The refused ID becomes the jump candidate, and a later header that
       confirms it is judged as usual.
     - ``tb/window_jump_one``, ``tb/window_jump_all``,
       ``event_table/event_table_window_confirm``
   * - A corrupted or stale first header after reset or a run start sets the
       newest ID, and every real header is then out of window or late.
     - High
     - With no newest ID, headers wait until two ports agree within the
       window, or until one has waited ``ORPHAN_WAIT``.
     - ``tb/window_run_start``, ``event_table/event_table_window_agree``,
       ``event_table/event_table_window_run_start``
   * - One enabled port. After a run start the first header is a leftover of
       the earlier run, far ahead. Nothing agrees, it is taken after
       ``ORPHAN_WAIT``, and the real run's IDs are behind it for good.
     - High
     - None in the block. A class with one expected port has nothing to agree
       with. The specification requires that a source sends no fragment of
       an earlier run after a run start, and names the case. Listed in the
       known issues.
     - ``tb/window_run_start`` (the wait)
   * - ``ID_WINDOW`` at 2^30. A corrupted ID exactly 2^30 ahead is in window,
       clears the watermarks of active classes, and a late fragment reopens
       its event.
     - High
     - The largest window is 2^29. The specification says how to size the
       window, and that a corruption inside it is judged as real (listed).
     - ``tb/window_limits``, ``event_table/event_table_window_back_to_back``
   * - A confirmed jump of nearly 2^31 leaves open events more than 2^30
       behind the newest ID, and their close moves a watermark past every
       new ID.
     - High
     - A header more than 2^30 ahead of the newest ID is always out of
       window.
     - ``tb/window_limits``, ``event_table/event_table_window_out``
   * - Data-driven. A stale accept far ahead moves the newest ID with no
       check, and the watermarks behind it are cleared.
     - High
     - Accepts of data-driven mode move nothing.
     - ``tb/window_jump_one_accepts``, ``tb/window_jump_all_accepts``,
       ``event_table/event_table_window_accept``
   * - A link's event counter is off by 2^27. Its next header confirms its own
       candidate, and the other ports' events become late.
     - High
     - Confirmation needs another port within the window, either way. The
       candidate's own port confirms only for a class that expects that port
       alone (the remaining case is listed).
     - ``event_table/event_table_window_confirm``,
       ``event_table/event_table_window_single_port``
   * - Two ports whose first headers disagree replace each other as the
       waiting header, and each replacement wakes the other for ever.
     - Medium
     - ``ORPHAN_WAIT`` is counted from a header's first retry answer and is
       not restarted.
     - ``ingress/ingress_agreement``, ``event_table/event_table_window_wake``
   * - Window 1, two classes on alternate IDs. A port that runs one event ahead
       is dropped as out of window with no corruption at all.
     - Medium
     - The specification gives the smallest safe window: the largest ID gap
       plus the drift of the ports in events.
     - Specification change only.
   * - A candidate far ahead stays for 2^31 events and then compares as newer
       again, so one later corruption confirms it.
     - Low
     - The candidate is forgotten once the newest ID reaches or passes it.
     - ``formal/id_window_prove`` (``CandidateAhead``)
   * - Inclusive bounds, the order of the window against the other drop
       reasons, the answer time of a waiting header, and a run start against
       a held header were not stated.
     - Low
     - Stated in the specification. A held header keeps the block from being
       drained, so a run start cannot meet it.
     - ``event_table/event_table_window_precedence``, ``tb/window_dropped``

Review of held events and monitoring copies
-------------------------------------------

Monitoring copies and the spy rest on held events: a primary that reads its
cells with the keep bit, a release walk after the last reader, and holder
charges capped by ``MON_CELLS`` and ``SPY_CELLS``. The plan of the held
events was reviewed first (the first six rows). The specification of the
monitoring copies was then reviewed by a reader who had only the requirements
and the changed text (the other rows).

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``MON_CELLS`` and ``SPY_CELLS`` counted in the sum of reservations.
       With 16 KiB fragments a hold needs 4,096 cells, so the throughput
       class keeps 24,576 cells and the input duty falls from about 97% to
       about 94.7% with no copy made.
     - Target
     - The two are caps, charged from the free shared cells when a hold is
       taken and not counted in the reservations. The input target is
       claimed with no copies running.
     - ``tb/throughput_monitor_idle``, ``tb/throughput_monitor``
   * - Destination 1 stalls. Two of its events are copied to ``MON_DEST`` 3
       and the copies finish, but the primaries never read a cell, so no
       release walk starts, the charge never returns, and every later copy
       is skipped.
     - High
     - The keep bit is decided at the primary's dispatch. If every holder has
       finished by then, the charge returns and the primary frees as usual.
     - ``tb/mon_stalled_primary``, ``sched/sched_mon_hold``
   * - Software reads the truncation record of event 5000, which has closed
       and waits in its queue, and arms the spy with ID 5000. The match was
       made at the close commit, so the event is sent and freed and the spy
       stays armed for 2^32 IDs.
     - Medium
     - The spy matches at the primary's dispatch, before its first read.
     - ``tb/spy_queued``
   * - A keep read credits the class while its cell stays allocated, so the
       cell totals of release 1.0 count a held cell twice on the first read
       of any held event.
     - Invariant
     - The categories are unreserved, unseen share, granted and not written,
       allocated to a class, and covered by a holder's charge. Held cells
       are at most the charges in use, and the charges at most their caps.
     - ``formal/admit_room_charges``, ``formal/admit_ledger``, and the
       held-cell assertions (``HeldCellsCovered``) in every top-level test,
       among them ``tb/mon_stalled_primary``
   * - ``MON_DEST`` 3. A copy of event 8 and the single send of event 11,
       whose destination is 3, carry the same flag, so the scoreboard and the
       ID-order check count event 11 zero times or event 8 twice.
     - Medium
     - A ``copy`` bit apart from the ``monitored`` bit.
     - ``tb/mon_prescale``
   * - A double-bit error hits a link word of a held event after its primary
       has read and credited every cell. The release walk stops there and its
       charge returns whole, so up to 63 allocated cells are charged to
       nobody and admission counts them as free.
     - Invariant
     - The primary credits the descriptor's whole cell count, and the cells
       the release walk cannot reach are counted as leaked until the leak
       sweep at the next drain.
     - ``tb/mon_link_error``, ``tb/spy_link_error``, ``sched/sched_mon_hold``
   * - A charge taken from the free shared cells lowers what an enabled
       lossless class can reserve below ``XOFF_CELLS`` + ``HEADROOM_CELLS``
       without BUSY rising in time, so accepts already in flight find no
       room and lossless fragments are dropped.
     - High
     - A charge fits only if every enabled lossless class can still reserve
       ``XOFF_CELLS`` + ``HEADROOM_CELLS`` after it, so no copy is made while
       BUSY cause 0 is asserted.
     - ``tb/mon_headroom``, ``admit/admit_random``
   * - Reduced and formal builds. A monitor queue of 16 places against 64 or
       8 handles lets a stalled ``MON_DEST`` hold every handle, and opens
       stop for all classes.
     - High
     - The queue has one place per 32 handles, at least two, in the smaller
       builds.
     - ``sched_reduced/sched_reduced_mon_queue``
   * - The text claimed that copies run at full rate. Every copy is a
       second read of its cells and a charge against the shared pool, so the
       input and output rates with copies running are lower.
     - Low
     - The claim was removed. The input target is claimed with no copies,
       and the figures with copies are reported for information.
     - ``tb/throughput_monitor``, ``tb/egress_monitor``
   * - The time at which a charge returns was not stated, so a test could not
       tell whether a copy chosen soon after another must be skipped.
     - Medium
     - The specification says that the return lies in the background, and
       names the cases in which a test may rely on a skip or on none.
     - ``tb/mon_skips``, ``tb/mon_dest_stalled``
   * - A link word of a copied event is counted by the primary's read, the
       copy's read and the release walk, but the walk happens only when the
       copy was still pending at the primary's dispatch, so the count is 2 or
       3 and a test expecting either one fails at random.
     - Low
     - The specification allows either count.
     - ``tb/mon_link_error``
   * - A release walk that leaves leaked cells behind returned its charge
       less those cells, so every leak lowered the room for copies until the
       next drain, and a few leaks stopped monitoring.
     - High
     - The charge returns whole, and the leaked cells are counted apart. They
       stay out of the shared pool until the drain.
     - ``tb/mon_link_error``, ``admit/admit_random``
   * - A chosen event closes in the same cycle as an idle destination is
       free, takes the bypass, and is dispatched before its copy decision, so
       its primary frees cells the copy has still to read.
     - High
     - No close of a class with a prescale takes the bypass, and neither
       does a close in the second slot behind one. The choice is settled
       before the primary can start.
     - ``sched/sched_mon_random``, ``tb/mon_meet``, ``tb/mon_meet_dispatch``
   * - "Every lossless fragment is sent exactly once" and the ID order were
       stated for all events, which copies break by design.
     - Medium
     - Both rules apply to primaries, the events with the ``copy`` bit clear.
       A copy is compared with its primary instead.
     - ``tb/mon_prescale`` (the block checks' ``FragmentSentOnce`` and
       ``IdOrderPerDest``)

Review of the spy path
----------------------

The specification and design description of the spy were reviewed before
its RTL was written, by a reader who had only the requirements and the
changed text. The model of held events (see *Brandenburg-EVB protocol
models*, section Held event model) was extended with the spy at the same
time.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - One register held the frozen handle and the spy's charge returned at
       the walk of that handle. Event A freezes, is released while its
       destination is stalled, and event B freezes after a new arming. A's
       walk then finds B in the register and returns no charge, so
       ``SPY_CHARGED`` keeps one charge for good.
     - High
     - The spy's charge is owed per handle, beside the monitor's holder
       flag, and returns with the walk of its own handle. Both counters are
       cleared by the reinit at a drain.
     - ``tb/spy_refreeze``, the held-event model
   * - The spy's fit kept two of the largest class maximum events aside for
       copies in the same cycle. With the reset configuration the shared pool
       holds four such events, the copy rule keeps two for opens, and every
       match was a miss even with monitoring off.
     - High
     - The spy's fit takes out only the charges of the copies being decided
       in that cycle, which the monitor registers a cycle ahead.
     - ``tb/spy_reset_config``, ``sched/sched_spy_miss``
   * - The text did not say how the spy's charge enters admission. Counted
       nowhere, a frozen event's cells would be free for admission, and an
       admitted lossless event could stall for space.
     - Medium
     - ``SPY_CHARGED`` joins the shared use with ``MON_CHARGED``, closes the
       pool path of admission for the same four cycles as a copy's charge,
       and enters the debit window of the headroom term.
     - ``admit/admit_spy``, ``HeldCellsCovered`` in every top-level test
   * - A ``RELEASE`` write, or a spy read, in the cycle of a freeze had two
       readings. If the registers and the hold settled it differently, the
       hold kept an event that ``FROZEN`` did not show, and no later release
       could free it.
     - Medium
     - ``FROZEN`` is one flag, in the hold, which the registers and the spy
       reader follow. Both requests are judged on ``FROZEN`` as a read of
       ``SPY_STATUS`` in their place would show it, so until it reads set
       the release is ignored and the read ends with an error.
     - ``tb/spy_release_freeze``, ``sched/sched_spy_pulses``,
       ``spy/spy_random``
   * - The wait-limit budget did not say whether the guard keeps its
       priority over a blocked bank, so 64 reads could each lose 5 cycles and
       a working block could reach the limit.
     - Target
     - The guard stays raised until the spy is granted, and the budget
       names the cycles left for blocked banks.
     - ``buffer/buffer_spy``, ``formal/read_arb_spy``,
       ``tb/spy_busy_outputs``
   * - The text left open whether every ``SPY_CTRL`` write stores ``MODE``.
       A release written as 0x4 would then re-aim an armed spy at event ID 1.
     - Low
     - Only a write with ``ARM`` set stores ``MODE``.
     - ``csr/csr_spy``
   * - The spy's room is zero for 16 cycles after a load that changes the
       BUSY levels, and the specification did not say so, so a test could
       expect a freeze that is a miss.
     - Low
     - The specification states it, for copies as well.
     - Stated only. No test depends on the window.

Review of the early fragment close
----------------------------------

A fragment used to close only once its last cell was written, so 16 ports
that end fragments with cells in the same cycle left up to 32 cells for the
two write slots, and the last close came about 16 cycles after the last
trailer. The change closes a fragment once its trailer is checked and keeps
its descriptor pending until it is written. The changed text was reviewed
before its RTL was written, by a reader who had only the requirements and
that text.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Sixteen ports close in one cycle. A close path that takes one close
       per cycle would finish later than the write slots do today.
     - Target
     - None needed. The done flags, the grant returns of admission and the
       statistics already take a close from every port in the same cycle,
       which the text did not say.
     - ``tb/latency_cells``
   * - A port ends event A's fragment with many cells and, right behind it,
       an empty fragment of event B. B cannot enter the back record until A's
       descriptor is written, so B closes up to 16 cycles after its trailer.
     - Target
     - A fragment that has ended in the front record closes at once behind a
       pending back record, so a port holds up to two pending descriptors. A
       descriptor bank refuses reads of the first pending handle and, while
       a second one waits, every read.
     - ``tb/latency_follow``, ``ingress/ingress_close_backlog``
   * - A forward-partial event times out without port 3, is sent and
       unlinked. Port 3 then closes late with its descriptor pending. If the
       handle returned to the pool then, a new event could take it before the
       late descriptor is written into it.
     - Data loss
     - A late port stays in the seen mask, so the handle already waits for
       the walker's read of its descriptor, which the bank refuses while it
       is pending. The handle pool also holds a release while any port has a
       pending descriptor of that handle, and an assertion checks it.
     - ``event_table/event_table_release_pending``,
       ``NoReleaseWithPendingDesc`` in every test
   * - A reader granted the descriptor in the cycle after its write follows
       the chain links at once. A link write still queued at the port would
       be missed.
     - Data loss
     - The descriptor is written only once the port's own link queue is
       empty, so every link write is in the link banks or their queues,
       which link reads search.
     - ``frag_store/frag_store_seed1`` to ``_seed3``, ``tb/latency_cells``
   * - An output can now wait for a pending descriptor before any fragment
       of an event, not only the first, and the text placed the wait before
       the first payload beat only.
     - Low
     - The specification states that the beats of an event can be separated
       by cycles with ``evt_tvalid_o`` low. The bound from completion to
       emission counts to the header beat only, so no proof changes.
     - Stated only

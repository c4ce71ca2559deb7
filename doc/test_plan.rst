Test plan
=========

Brandenburg-EVB is verified mainly at its ports. The top-level testbench
``tb_evb_top`` drives the 16 fragment inputs through link models, sends
trigger accepts, holds back the event outputs when a test asks for it, and
reads and writes the registers. The reference model decides what each emitted
event, error record and statistic must hold. Unit testbenches in
``dv/units`` check the hardest units alone, where the ports of the block
cannot reach a case or cannot show it. The SymbiYosys proofs are described in
the formal proofs document and are named here only where they carry an item.

The tables below give one row per item of the requirements and of the
interface specification, with the tests that check it. A test is named by its
folder and name, where ``tb`` is the top-level testbench and any other folder
is a unit testbench. A row without a test says "no test" and gives the reason.
A test in the known-issues list still runs and still fails for the reason
given there. It is excused only when its sole errors are misses of the
figures that its line names, and any other failure fails the run.

How a top-level test checks
---------------------------

Every top-level test ends the same way. It waits until the block reports
``STATUS.DRAINED``, pops the remaining error records, and asks the model to
settle every fragment it has been given. It then compares ``FREE_CELLS``,
``FREE_HANDLES``, ``ERR_COUNT`` and all 105 statistics with the model. The
tests of out-of-order opens also compare ``OUT_OF_ORDER_OPENS`` and
``OUT_OF_ORDER_FULL``, and ``tb/memory_errors`` compares ``IRQ_STATUS``. While a
test runs, each emitted event is checked for its framing and event CRC-32 and
is handed to the model, which compares it beat by beat, and each popped error
record is handed to the model as well. The testbench also asserts the stream
rules at every port, the APB timing, known values on every output, and the
reset state of the outputs while ``rst_ni`` is low and for two edges after.

A figure that the requirements set a target for is printed as a ``FIGURE``
line with its target, and a miss fails the test. Other figures are printed
for information, and so are the input duty and output rate figures at the
reduced build (see `Reduced build`_).

You run the top-level tests with ``make test UNIT=tb``. ``make test
UNIT=tb_reduced`` runs the same list at the reduced build, and ``make test
UNIT=tb_reduced SIM=verilator`` runs it under Verilator, as ``make coverage``
also does. Every Verilator run starts each register from a random value drawn
from the test's seed.

Link models and sweep
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Item
     - Covered by
     - What is checked
   * - Link loses fragments
     - ``tb/timeout_discard``, ``tb/timeout_forward``, ``tb/race``,
       ``tb/header_check``, ``tb/id_order_lost``, ``tb/id_order_loss``
     - Events with missing ports time out. Discarded events are never sent,
       forwarded ones carry the partial flag and the received ports, and each
       has its timeout record.
   * - Link duplicates fragments
     - ``tb/errors``, ``tb/dup_same_port``
     - Back-to-back copies and a repeat while the event is open are dropped
       and counted in ``DUPLICATE_FRAGS``.
   * - Link corrupts fragments
     - ``tb/errors``, ``tb/header_check``, ``tb/window_corrupt``
     - Payload, CRC, header, marker, reserved-bit, length and ``tlast``
       faults, BCID range and mismatch. A flipped event ID is caught by the
       header check and opens no false event. An ID corrupted far ahead with
       a header check that passes is out of window (see `Header ID
       window`_).
   * - Link delays fragments
     - ``tb/id_order``, ``tb/policies``, ``tb/late_after_timeout``,
       ``tb/ports16``
     - Gaps of up to 400 cycles between the ports of one event, accepts up to
       40 cycles ahead of their fragments, bubbles inside fragments.
   * - Sweep over 1 and 16 ports, 1 and 4 classes, 1 and 4 destinations,
       empty and 16 KiB fragments, the shortest and longest timeouts
     - ``tb/sweep``
     - All 32 points, two events each, every output checked by the model.
       At the longest timeout every event completes, so that point checks
       only that the value is taken. See `What is not run`_.

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Item
     - Covered by
     - What is checked
   * - Every cell is free, allocated once or in flight, and the counts total
       32,768
     - Every top-level test, ``tb/space_cells``,
       ``buffer/buffer_invariant``, ``buffer/buffer_one_bank``, proof
       ``cell_alloc_sum``
     - At the end of each top-level test every cell is free.
       ``tb/space_cells`` reads ``FREE_CELLS`` with the buffer filled, where
       the outputs may already have read and freed up to six cells each.
       The buffer unit tests compare the allocated,
       free and per-bank counts with a reference at many settled points under
       traffic. The proof shows the totals of the allocator at the formal
       size. The total is not proved for the whole block.
   * - Every accepted lossless fragment appears exactly once, in an emitted
       event or an error record
     - Every top-level test, ``tb/lossless_headroom``
     - The model settles each fragment that passed the framing checks into
       exactly one event or record, or into a drop that its timing allows.
       ``tb/lossless_headroom`` counts zero drops of a lossless class across
       reservations from zero to the whole buffer.
   * - An admitted event never stalls an input for space
     - ``tb/space_no_stall``
     - With every output stalled, 30 admitted events fill the buffer to
       within 2,048 cells (14 events to within 128 cells at the reduced
       build). No input waits more than 64 cycles, and every
       fragment ends before any output moves. The next event that does not
       fit is held at its header.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Item
     - Covered by
     - What is checked
   * - Last fragment and timeout in the same cycle
     - ``tb/race``, ``event_table/event_table_commit_race``,
       ``timeout/timeout_commit``
     - ``tb/race`` moves the last trailer across the deadline window in
       10-cycle steps and checks that each event is sent exactly once,
       complete or partial, with the model accepting either outcome. The
       top level cannot show which step met the commit in the same cycle.
       The event-table test closes a port in the commit cycle and one after
       it, for both timeout actions.
   * - Fragment after its event timed out
     - ``tb/late_after_timeout``, ``tb/handle_reuse``,
       ``tb/cfg_keeps_history``
     - A fragment that starts after the timeout is late, and a 16 KiB
       fragment that is still arriving at the timeout is late at its close.
       Neither reopens the event.
   * - Event-ID wraparound in ID-ordered mode
     - ``tb/id_order``, ``tb/id_order_wrap_loss``, proof ``sched_order``
     - An ID-ordered class runs from 0xFFFFFFF0 to 0x10 with skewed ports.
       The model checks ascending serial order per destination. In
       ``tb/id_order_wrap_loss`` port 0 opens event 0x2 first and loses
       0xFFFFFFFE to 0x1, which open out of order and leave ahead of it as
       partial events. The proof shows the order of the scheduler to a
       bounded depth.
   * - Event ID that comes round again after the wrap
     - ``tb/id_wrap_tombstone``, ``tb/id_wrap_tombstone_trigger``,
       ``tb/id_wrap_idle_class``, ``tb/id_wrap_two_classes``
     - Event 0xC0000123 closes, and three events of its class 2^30 apart
       move the watermark 3 x 2^30 past it. The same ID then opens a new
       event, by its first header in data-driven mode and by its accept in
       trigger-driven mode, which the model checks beat by beat. In
       trigger-driven mode three events lie between the two uses of the ID,
       so no set of the table can fill and only the newest ID moving past
       the first event makes the table forget it. In data-driven mode a
       header may lie at most ``ID_WINDOW`` past the newest ID, so these
       tests set the widest window, 2^29, and send a hop event 2^29 before
       each step. Seven events then lie between the two uses, and the ID
       must open again whether a full set or the newest ID made the table
       forget it. ``tb/id_wrap_idle_class`` closes the ID in class 1,
       lets class 0 move the IDs on by 3 x 2^30, and sends the ID again with
       class field 0, which must open in class 0.
       ``tb/id_wrap_two_classes`` steps class 1 from 0x20000040 round to the
       next ID, so its watermark passes the first ID again, and then sends
       the first ID in class 0, which must open. Each test reads
       ``EVENTS_SENT`` and ``LATE_FRAGS``. ``tb/id_order``,
       ``tb/id_order_wrap_loss`` and ``tb/watermark_reset`` also step their
       IDs by at most 2^29 under the widest window, one event at a time, so
       that the events in flight never span more than 2^30 IDs.
   * - Header of a remembered event with another class field
     - ``tb/id_wrap_late_class``, ``tb/id_wrap_quarter``
     - Event 0x999 and the next ID close in class 1, and headers of 0x999
       with class field 0 then arrive on every port. Each is late and is
       counted in ``LATE_FRAGS`` of class 1, and class 0 counts none.
       ``tb/id_wrap_quarter`` closes 0xBFFFFFF0 in class 1 and the ID 2^30
       past it in class 0, so the table must still remember the first, and
       then sends its headers with class field 2.
   * - One port sending the same event twice
     - ``tb/dup_same_port``, ``tb/errors``, ``ingress/ingress_duplicate``
     - Both kinds of duplicate, with ``DUPLICATE_FRAGS`` read.
   * - All reads in one bank while both writes need banks
     - ``buffer/buffer_one_bank``, ``frag_store/frag_store_seed1``
     - Reads of one bank every cycle leave the writes above 1.8 cells per
       cycle, and queued link writes drain. No top-level test, because the
       ports can neither choose nor see the bank of a cell.

Out-of-order opens
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Item
     - Covered by
     - What is checked
   * - An ID-ordered event opened after a newer one leaves in ID order
     - ``tb/id_order_lost``, ``tb/id_order_loss``
     - Port 0 loses event 10 and opens 11. Event 10 leaves first as a partial
       event. ``tb/id_order_loss`` runs 160 events of a lossless and a lossy
       ID-ordered class over two destinations, with 8% of the fragments of
       two ports of each class lost and the other ports held back at random.
       The model checks order per destination, every byte, partial or
       discarded by class, the records and the statistics. The test needs
       at least one out-of-order open.
   * - Out-of-order places full, lossless class
     - ``tb/id_order_full_lossless``
     - Eight events held out of order. Port 1 stops with its ninth header
       and sends no further fragment until port 0 completes the eight and the
       first of them leaves. It goes on within 600 cycles of that and loses
       no fragment, and the ninth event leaves as a partial event ahead of
       the newer one. ``OUT_OF_ORDER_FULL`` counts at least one refusal.
   * - Out-of-order places full, lossy class
     - ``tb/id_order_full_lossy``
     - The ninth event is dropped whole and never sent, also when the
       fragments port 0 lost arrive later. ``EVENTS_REFUSED`` and
       ``OUT_OF_ORDER_FULL`` read 1, and the eight held events complete.

Header ID window
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Item
     - Covered by
     - What is checked
   * - Corrupted ID beyond the window
     - ``tb/window_corrupt``
     - One of 16 ports sends event 0x500A with bit 24 of its ID flipped and
       a header check that passes. The header is dropped with its
       out-of-window record and counted in ``OUT_OF_WINDOW_FRAGS`` and
       ``FRAGS_DROPPED``. It is answered as fast as any header, the false
       event is never sent, and the real event is forwarded without that
       port with its timeout record. Every other event is sent complete.
   * - Jump of the IDs beyond the window
     - ``tb/window_jump_one``, ``tb/window_jump_all``
     - Runs of six IDs in lock-step with three jumps beyond a window of
       4,096, the largest 0x30000000. Each jump costs one out-of-window
       header, on one port of 16 or on the single port of a class that
       expects one port, and the rest of each run is built. The one-port
       run also checks that its first header waits ``ORPHAN_WAIT``.
   * - Agreement at a run start
     - ``tb/window_run_start``, and every test that starts its run with a
       lead port (``tb/timeout_discard``, ``tb/timeout_forward``,
       ``tb/race``, ``tb/late_after_timeout``, ``tb/timeout_long``,
       ``tb/class_field``, ``tb/id_order_full_lossless``,
       ``tb/id_order_full_lossy``)
     - A candidate survives a configuration load and is cleared by a run
       start. A false first header is out of window once other ports agree,
       and a port alone waits ``ORPHAN_WAIT``. A test with a lead port sends
       the first event of its run on one port 200 cycles ahead of the
       others, requires the trailer of that port to be taken only after a
       second port has sent word 2, and requires the event complete.
   * - Window limits and the reach of 2^30
     - ``tb/window_limits``
     - Windows of 1 and 2^29 with steps of the window and one more, a step
       of 2^30 that another port confirms and one of 2^30 + 1 that none
       can, steps across the 32-bit wrap, and ``CFG_INVALID`` for windows
       of 0, 2^29 + 1, 2^30 and 2^31 - 1.
   * - No window in trigger-driven mode
     - ``tb/window_trigger``
     - Accepts step by two under a window of one. A header far ahead with
       no accept is an orphan and moves nothing, and an older accept is
       still rejected.
   * - Accept waiting for admission past ``ORPHAN_WAIT``
     - ``tb/late_accept``
     - Trigger-driven, one lossless class that holds the whole buffer with
       eight events of its maximum size, ``HEADROOM_CELLS`` zero and an
       accept latency of 200 cycles. Eight holder accepts open events with
       no fragment, and the four accepts sent after them wait at the head of
       the trigger FIFO until the holders time out after 4,000 cycles. The
       fragments of those four events start 200 cycles after their accepts
       were taken, are held, and become orphans after ``ORPHAN_WAIT``. The
       events open later and time out. The model
       checks every record and statistic, and the test requires at least
       one orphan record whose event opened after it, judged from the
       record cycles with the timeout, close and open allowances.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Item
     - Covered by
     - What is checked
   * - Throughput: ``tready`` high on at least 98% of 200,000 cycles
     - ``tb/throughput``, ``tb/throughput_pairs``
     - Every port offers data in every cycle with lengths from 64 B to
       16 KiB. ``tb/throughput`` is listed as a known issue at the full
       build.
   * - Latency of at most 24 cycles
     - ``tb/latency``
     - Counted from the transfer of the last trailer to the transfer of the
       first header beat, with a completion-ordered class and a ready,
       idle destination. Two figures are printed: 40 events of ordinary
       fragments sent one at a time, and sixteen empty fragments offered
       on every port in one cycle. For the latter every port must take
       word 0 in the offered cycle, and the held trailers may be taken
       later.
   * - Output rate, 128 B per cycle less framing
     - ``tb/egress_rate``
     - Each output is measured from its first beat to its last. A cycle
       with ``tready`` high and no beat counts as idle when the output is
       inside an event or has an event whose last trailer was taken at
       least 24 cycles before, because the wait from a close to the first
       beat belongs to the latency target. The payload bytes per beat and
       idle cycle are compared with the payload bytes per beat. One run
       sends 16 events of 16 fragments of 16 KiB to one destination, and
       a second holds 24 events of 16 fragments of 4 KiB behind four
       stalled outputs, releases them together and sends 8 more, with the
       sum over the four outputs as its figure. Listed as a known issue at
       the full build.
   * - Timeout no earlier than the deadline and at most 300 cycles after it
     - ``tb/timeout_discard``, ``tb/timeout_forward``, ``tb/timeout_long``,
       ``timeout/timeout_commit``
     - Each record's cycle is compared with the model's deadline, allowing
       the 12 cycles in which an event may open. ``tb/timeout_long`` does
       so for a 100,000-cycle timeout. The timeout unit test lets many
       deadlines fall together.
   * - Losslessness across reservations from zero to the whole buffer
     - ``tb/lossless_headroom``
     - Trigger-driven, accept latency of 64 cycles, every output stalled for
       20,000 cycles per reservation.

Reset
-----

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Item
     - Covered by
     - What is checked
   * - Each reset alone
     - ``tb/reset_mid_traffic``, ``reset_sync/reset_sync_release``
     - The block has one reset, ``rst_ni``. Every test checks the outputs
       while it is low and for the two edges after its release.
   * - Reset in mid-traffic
     - ``tb/reset_mid_traffic``, ``tb/watermark_reset``,
       ``tb/err_queue_full``
     - Traffic after the reset is checked by a fresh model.
       ``tb/watermark_reset`` sends IDs below those of the run before the
       reset and finds them not late.
   * - An access in the first cycle after reset
     - ``tb/reset_mid_traffic``
     - A fragment word on every port, an accept and an APB setup phase in
       that cycle are all taken.
   * - Start from a random initial state
     - ``tb/reset_mid_traffic``, every top-level test under Verilator
     - The simulator randomizes the state of ``evb_top`` in
       ``tb/reset_mid_traffic``. Under Verilator every register starts from
       a random value, and every top-level test passes that way at the
       reduced build.

Backpressure
------------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Item
     - Covered by
     - What is checked
   * - One destination stalled indefinitely
     - ``tb/backpressure``
     - Destination 0 is stalled for 40,000 cycles while the others run at
       70% ready and send every one of their events.
   * - Every destination stalled
     - ``tb/space_no_stall``, ``tb/lossless_headroom``, ``tb/lossy_refuse``
     - Inputs keep running for admitted events, lossless classes lose
       nothing, and a lossy class refuses whole events.
   * - Random output ready
     - ``tb/policies``, ``egress/egress_stalls``
     - Destination 2 ready on 30% of cycles.
   * - Input held for admission
     - ``tb/retry_wake``, ``tb/class_reserve``
     - All ports refused at once and woken by the next release.

Errors
------

These rows follow the fragment checks and the error table of the interface
specification.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Case
     - Covered by
     - What is checked
   * - Framing error
     - ``tb/errors``, ``tb/header_check``, ``ingress/ingress_errors``
     - Discarded up to ``tlast``, ``FRAMING_ERRORS``.
   * - Port disabled in ``PORT_ENABLE``
     - ``tb/cfg_drained``, ``ingress/ingress_disabled``
     - Every fragment of the port is counted dropped.
   * - Port not among the expected ports of the class
     - ``tb/dest_edges``
     - Fragments of 14 unexpected ports are dropped and the event is sent
       with the two expected ones.
   * - Class field different from the event's class
     - ``tb/class_field``
     - A fragment that arrives after its event opened joins it, whether or
       not the class in its field expects its port.
   * - CRC, length, BCID range or mismatch
     - ``tb/errors``, ``tb/dest_edges``
     - Kept and flagged, ``FRAGS_FLAGGED``. ``tb/dest_edges`` sends a late
       ``tlast`` after a 16 KiB payload.
   * - Declared length beyond the grant
     - ``tb/errors``, ``tb/dest_edges``, ``ingress/ingress_truncation``
     - Truncated to the grant, ``TRUNCATED_FRAGS``, truncation record.
   * - Duplicate
     - ``tb/dup_same_port``, ``tb/errors``
     - Dropped and counted.
   * - Late
     - ``tb/late_after_timeout``, ``tb/errors``, ``tb/cfg_keeps_history``
     - Dropped and counted, at lookup and after the close.
   * - Orphan
     - ``tb/trigger_mode``, ``tb/err_queue_full``, ``tb/late_accept``
     - A fragment with no accept that is older than the newest accept, and
       a newest fragment with no accept that waits out ``ORPHAN_WAIT``.
       ``tb/late_accept`` makes orphans of a lossless class whose accepts
       wait for admission.
   * - Header out of window
     - ``tb/window_corrupt``, ``tb/window_jump_one``, ``tb/window_jump_all``,
       ``tb/window_limits``, ``tb/window_run_start``
     - Dropped, ``OUT_OF_WINDOW_FRAGS``, ``FRAGS_DROPPED``, the out-of-window
       record with the header's class, port and BCID.
   * - Lossy event refused at open
     - ``tb/lossy_refuse``, ``tb/dest_edges``
     - Each event is sent whole or not at all. ``EVENTS_REFUSED`` equals the
       events not sent and ``FRAGS_DROPPED`` counts 16 fragments for each.
   * - Trigger accept rejected
     - ``tb/trigger_mode``, ``tb/cfg_keeps_history``,
       ``tb/id_wrap_accept_meets``
     - Repeated and older accepts, ``ACCEPTS_REJECTED``, rejection record.
       ``tb/id_wrap_accept_meets`` sends a class 0 accept of a closed class 1
       event and one of an open class 1 event, and both are rejected.
   * - Timeout
     - ``tb/timeout_discard``, ``tb/timeout_forward``
     - Discarded or forwarded partial, ``EVENTS_TIMED_OUT``, record.
   * - Uncorrectable memory error
     - ``tb/memory_errors``, ``tb/memory_data_errors``,
       ``buffer/buffer_ecc``, ``egress/egress_errors``
     - The testbench flips two bits of a stored payload word and of a chain
       link in the memory models. The word is sent as read with
       ``data_error``, the broken link ends its fragment's data, and each
       counts in ``ECC_UNCORRECTABLE`` with its interrupt cause.
   * - Correctable memory error
     - ``tb/memory_errors``, ``tb/memory_data_errors``, ``buffer/buffer_ecc``
     - One flipped bit in a payload word and in a link. The event is sent
       unchanged, with ``ECC_CORRECTED`` and its interrupt cause.
   * - Double free
     - ``buffer/buffer_double_free``
     - No top-level test. Only a faulty block frees a cell twice.
   * - Leak
     - ``tb/memory_errors``, ``buffer/buffer_leak``, ``csr/csr_all``
     - The cells cut off by a broken link are counted in ``LEAKED_CELLS``
       with the ``LEAK`` cause at the next drain, ``FREE_CELLS`` is whole
       again, a new configuration is accepted, and 40 events after it are
       checked by the model.
   * - Error queue full
     - ``tb/err_queue_full``, ``csr/csr_errq``
     - 73 orphans against a queue of 64: ``ERR_COUNT``, ``ERR_RECORDS_LOST``,
       BUSY cause 4, the ``ERR_RECORD_LOST`` interrupt, and every record
       popped in time order.
   * - Shadowed write or run start while not drained
     - ``tb/cfg_drained``, ``csr/csr_reject``
     - ``pslverr_o``, the value kept, ``CFG_REJECT`` and ``CFG_REJECTS``.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Requests
     - Covered by
     - What is checked
   * - Trigger accept and header of one ID in the same cycle
     - ``tb/accept_meets_header``
     - Fragments start from 12 cycles before to 12 cycles after their
       accept. Every event is sent complete, with no orphan and no
       rejected accept. The ports cannot show which offset met in the lookup
       in the same cycle.
   * - First fragments of one new event on two ports in the same cycle
     - ``tb/latency``, ``tb/cfg_drained``
     - Sixteen headers in one cycle open one event.
   * - Last fragment and the event's timeout in the same cycle
     - See `Corner cases`_.
     -
   * - Fragment of an event that has timed out
     - See `Corner cases`_.
     -
   * - One port sending the same event twice
     - See `Corner cases`_.
     -
   * - Two headers beyond the window from two ports, within 12 cycles
     - ``tb/window_jump_all``, ``tb/window_limits``
     - The ports send each jump in lock-step, so either header can be the
       out-of-window one. The test finds its port from the record and
       expects the event without that port.
   * - Two headers waiting for agreement from two ports
     - ``tb/window_run_start``, ``tb/race`` and the other tests with a lead
       port
     - Headers within the window start the run. A false header far from
       the others is replaced as the candidate and is then out of window.
   * - Shadowed write and traffic in the same cycle
     - ``tb/cfg_drained``
     - Word 0 on every port in the write cycle uses the old configuration.
   * - Statistics clear and increment in the same cycle
     - ``csr/csr_stats``
     - No top-level test, because the ports cannot place an increment in a
       given cycle.
   * - Interrupt cause raised in the same cycle as its clearing write
     - ``tb/irq_clear_race``, ``tb/irq_clear_race_leak``
     - A first trial raises the cause with only that cause enabled and
       finds its cycle from the rise of ``irq_o``. Later trials repeat the
       stimulus with the clearing write's access cycle placed on that
       cycle, one after it and one before it, and each is judged by the
       cycle in which ``irq_o`` rose. A write in the raise cycle or before
       must leave the cause set, one after it must clear it. A cause whose
       counter moved while ``irq_o`` never rose was cleared in its own
       cycle. ``ERR_RECORD`` is raised by an orphan, ``ERR_RECORD_LOST`` by
       an orphan with the queue full, ``ECC_CORRECTED`` and
       ``ECC_UNCORRECTABLE`` by one and two flipped data bits of a stored
       cell, and ``LEAK`` by two flipped bits of a chain link, in a test of
       its own because the broken link also counts in
       ``ECC_UNCORRECTABLE``. ``CFG_REJECT``
       is raised only by a rejected write on the same register port, so it
       never meets a clear. ``DOUBLE_FREE`` has no top-level test, because
       no stimulus at the ports or in the stored bits makes the block free
       a cell twice.
   * - Error record arriving while the queue is full
     - ``tb/err_queue_full``, ``csr/csr_errq``
     - The record is lost and counted.
   * - A copy finishing in the cycle in which its primary starts
     - ``tb/mon_meet``, ``tb/mon_meet_dispatch``
     - See `Monitoring copies`_.
   * - A copy and its primary finishing in the same cycle
     - ``tb/mon_meet``
     - See `Monitoring copies`_.
   * - Two events chosen for a copy in the same cycle
     - ``tb/mon_prescale``, ``tb/mon_skips``
     - Closes that fall together are not placed on purpose. The tests count
       the chosen events, which do not depend on the order of the two.
   * - Reset while copies wait or cells are kept for them
     - ``tb/mon_reset``, ``tb/mon_reset_walk``
     - See `Monitoring copies`_.

Monitoring copies
-----------------

The monitoring tests watch every output beat as well as handing each event
to the model. The watch signs every event with a CRC-32 over its beats and
byte enables, leaving out the ``copy`` and ``monitored`` bits and the event
CRC, so a copy must sign the same as its primary. It also checks the header
bits of each event against ``MON_DEST`` and the prescales, and ID order per
destination for the primaries of ID-ordered classes. At the end of each test
the block is drained, ``FREE_CELLS`` reads the whole buffer and
``MON_CHARGED`` reads zero. For each class, ``MON_COPIES`` must equal the
copies seen at ``MON_DEST``, and the copies, both skip counters and the
monitored primaries must add up to the chosen events, which are the sent
events divided by the prescale.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Item
     - Covered by
     - What is checked
   * - Choice by prescale, copy contents, header bits
     - ``tb/mon_prescale``
     - 160 events with random lengths on all ports and four destinations,
       with ``MON_DEST`` 2, prescale 1 on class 0, 3 on the ID-ordered class
       1 and 0 on a lossy class 2. The ports are paced so that ``MON_DEST``
       keeps up. Every event is sent once as a primary, complete. Every
       class 0 event off ``MON_DEST`` has one copy that matches it, and
       every class 0 event on ``MON_DEST`` is sent once with ``monitored``
       set. No skip is counted, ``EVENTS_SENT`` counts primaries only, and
       copies leave in the order of the last trailers of their events.
   * - A stalled primary destination
     - ``tb/mon_stalled_primary``
     - Destination 3 is stalled while 160 events run, with ``MON_CELLS`` of
       32 events, so 40 held events exceed the cap. Every other event and
       every copy, those of the held events included, leaves meanwhile, and
       no copy is skipped. ``MON_CHARGED``, read twice 1,000 cycles apart,
       then holds at most the charges of the six primaries the stalled
       output can have taken, because every other held event's copy
       finished before its primary started. After the release every held
       primary leaves after its copy, and every cell and charge returns.
   * - A stalled ``MON_DEST``
     - ``tb/mon_dest_stalled``
     - Trigger-driven, with destination hints that avoid ``MON_DEST``. The
       input ``tready`` duty of 96 events with every event chosen may be at
       most 0.02 below that of 96 events with no choice. ``MON_CHARGED`` is
       sampled every 40 cycles and never exceeds ``MON_CELLS``, which covers
       22 copies and more. With the queue full, ``MON_COPIES`` reads 16 to
       22, ``MON_CHARGED`` equals the copies made times the class maximum
       event size, the other choices are queue skips, and no fragment is
       dropped.
   * - Every kind of skip
     - ``tb/mon_skips``
     - Three runs, each with its own counts. With ``MON_DEST`` stalled, 24
       events fill the 16 queue places and the output behind them, so 16 to
       22 copies are made and the rest are queue skips. With
       ``MON_CELLS`` five times the class maximum event size, five copies
       take the cap exactly, ``MON_CHARGED`` reads ``MON_CELLS``, and seven
       charge skips follow. The charge returns once ``MON_DEST`` is
       released, and four more events sent one at a time are copied. With class 0 reserving
       the whole buffer, every choice off ``MON_DEST`` is a charge skip.
   * - Copy and primary finishing in one cycle, and a copy finishing as its
       primary starts
     - ``tb/mon_meet``, ``tb/mon_meet_dispatch``
     - A filler event and the target event of one class wait at stalled
       primary and monitoring outputs. The outputs are released at computed
       cycles so that the target's copy ends in the cycle of its primary's
       last beat, or of its first beat. The first trials steer onto the
       meeting at the ports, and eight more sweep four cycles either side,
       because the start inside the block cannot be seen. Each meeting must
       be hit at least once. After every trial ``FREE_CELLS`` and
       ``MON_CHARGED`` are back, and events on the other outputs reuse the
       freed cells meanwhile. ``DOUBLE_FREES`` and ``LEAKED_CELLS`` read
       zero. In ``tb/mon_meet_dispatch`` six one-beat fillers of another
       class hold the places of the stalled primary output, so the target
       is taken by the output when one of them ends. The copy's end is
       steered onto every cycle from two before the first filler's end to
       four after the last, and each cycle must be reached.
   * - Data errors in a copied event
     - ``tb/mon_data_error``
     - One port, ``MON_DEST`` 1. A double and a single error are placed in
       the stored payload before either send. Both trailers of the first
       event have ``data_error`` and the two sends match. A double error
       placed after the primary has left shows in the copy alone.
       ``ECC_UNCORRECTABLE`` reads 3 and ``ECC_CORRECTED`` 2.
   * - Link errors in a copied event
     - ``tb/mon_link_error``
     - With ``MON_DEST`` stalled, two bits and then one bit of a chain link
       are flipped after each primary has left. The copy with the double
       error has ``data_error`` and differs from its primary, and the
       primaries are clean. Because both primaries ended before their copies
       started, the freeing reads each link once more. Each counter must
       read 2 or 3, the two counts the specification allows for a link word
       of a copied event, and the model's range decides. ``LEAKED_CELLS``
       and the ``LEAK`` cause are set at the drain, ``MON_CHARGED`` is
       zero, and six later events are copied.
   * - Reset with copies held
     - ``tb/mon_reset``
     - ``MON_DEST`` is stalled and ``MON_CHARGED`` is non-zero when reset
       is asserted. A read of ``MON_CHARGED``, a fragment on every port and
       an accept in the first cycle after the release are all taken, and
       the read gives zero. The monitoring registers and statistics read
       their reset values. 60 events with copies then pass every check.
       ``tb/mon_reset_walk`` releases ``MON_DEST`` first and asserts reset 1
       to 6 cycles after a copy whose primary has left ends, while the
       cells of that event are being freed.
   * - Loads of the monitoring registers
     - ``tb/mon_cfg_load``
     - Reset values and read-back. ``MON_DEST`` moves from 1 to 3. With
       prescale 5 three events are sent one at a time and none is chosen,
       then prescale 2 chooses the first, third and fifth of five. Writes
       of ``MON_DEST``, ``MON_CELLS``, ``MON_QUANTUM`` and ``MON_PRESCALE``
       with an event open are rejected with ``pslverr_o``, keep their
       values and count 4 in ``CFG_REJECTS``. ``CFG_INVALID`` is set by a
       prescale with ``MON_DEST`` disabled, also with ``DEST_ENABLE`` zero,
       and by ``MON_CELLS`` one above the buffer, and a lossy event is then
       refused. It is clear with every prescale zero and with ``MON_CELLS``
       equal to the buffer.
   * - Throughput with monitoring configured
     - ``tb/throughput_monitor_idle``, ``tb/throughput_monitor``
     - The ``tb/throughput`` run with ``MON_DEST`` and ``MON_CELLS`` set and
       every prescale zero must meet the 98% input duty target over 200,000
       cycles, and no copy or monitored event may appear. A second run with
       prescale 8 leaves half of the buffer unreserved and sets
       ``XOFF_CELLS`` and ``HEADROOM_CELLS`` to zero, so that charges can
       fit, and prints its duty over 50,000 cycles for information. Under
       full input most of its choices are still skipped for the charge.
   * - Output rate with copies
     - ``tb/egress_monitor``
     - 20 events of 16 fragments of 4 KiB wait behind four stalled outputs
       with prescale 4, then leave together. Class 0 reserves the 20 events
       and ``XOFF_CELLS`` and ``HEADROOM_CELLS`` are zero, so every charge
       fits and no charge skip is allowed. The payload bytes per cycle of
       each output and their sum are printed for information.
   * - Copies near BUSY
     - ``tb/mon_headroom``
     - Trigger-driven lossless class 0 with prescale 1 and the headroom of
       ``tb/lossless_headroom``, reserving none and then half of the
       buffer. Every destination but ``MON_DEST`` is stalled for 20,000
       cycles, so held events bring BUSY cause 0 up while copies leave. The
       second run sets ``XON_CELLS`` above ``XOFF_CELLS`` +
       ``HEADROOM_CELLS``. ``MON_COPIES`` is read twice 8 cycles apart in a
       loop, and it must not move across a pair of reads where cause 0 was
       asserted from 16 cycles before the first read to the second. At least
       one such pair and one copy are required. No lossless fragment or
       event is dropped.

An output takes up to six events ahead of their header beats, so the tests
with a stalled output allow up to six events more than the queue places
hold, and up to six kept charges behind a stalled primary output. The charge
of a copy that finished before its primary started returns when the copy
finishes, as "Sending" states.

The failing cases of the review of monitoring copies are covered as
follows. Each test fails if the fix is taken out.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Test
   * - Caps counted as reservations lower the input duty with no copy made
     - ``tb/throughput_monitor_idle`` (the 98% target with ``MON_CELLS``
       set and every prescale zero), ``tb/throughput_monitor`` (figure with
       copies)
   * - A stalled primary destination keeps every charge, so later copies
       are skipped
     - ``tb/mon_stalled_primary``
   * - One flag for copies and for chosen events sent to ``MON_DEST``
     - ``tb/mon_prescale`` (prescale 1 on and off ``MON_DEST``, each
       primary once with the ``copy`` bit clear, ``monitored`` on copies and
       on events sent to ``MON_DEST``)
   * - A link error met after the primary, before the release of the cells
     - ``tb/mon_link_error``
   * - A charge that leaves a lossless class less than ``XOFF_CELLS`` +
       ``HEADROOM_CELLS``
     - ``tb/mon_headroom``
   * - A copy ending as its primary is taken, and a reset while cells are
       released
     - ``tb/mon_meet_dispatch``, ``tb/mon_reset_walk``

Spy
---

The spy tests arm the spy, wait for ``FROZEN`` by polling ``SPY_STATUS`` or
by ``irq_o`` with only ``SPY_FROZEN`` enabled, and then read the frozen event
whole: its record registers, the descriptor of each of the 16 port
selections, and every stored payload word of each fragment through
``SPY_DATA`` with the auto-increment, plus one read past the last stored
word, which must end with ``pslverr_o`` and leave ``SPY_WORD`` where it was.
Once the primary has left, the reads are compared with the reference model.
The model decides whether the event is a legal match of the arming, and
gives the record, the descriptors and each word with its expected fault. The
record is also checked against the event header seen at the output, with
the destination taken from the output the event left on, and ``SPY_CHARGED``
must equal the class maximum event size while the event is frozen. A word
read twice must read the same both times. After the release ``FROZEN`` is
clear, a data read ends with ``pslverr_o``, the record registers keep their
values, and ``SPY_CHARGED`` must return to zero within 20,000 cycles. At the
drain ``FREE_CELLS`` reads the whole buffer and ``LEAKED_CELLS``,
``DOUBLE_FREES`` and ``SPY_CHARGED`` read zero, except where a test places a
broken link.

The testbench allows wait states only in reads of ``SPY_FRAG_LEN``,
``SPY_FRAG_INFO`` and ``SPY_DATA``, and an assertion and the register driver
both fail an access phase longer than 1,024 cycles. A spy read that ends
with ``pslverr_o`` at the wait limit fails the test. Every test prints the
longest spy access it saw. Every completed read is handed to the model,
together with each change of ``FROZEN``.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Item
     - Covered by
     - What is checked
   * - Match by ID, class and destination under random traffic
     - ``tb/spy_id``, ``tb/spy_class``, ``tb/spy_dest``
     - Three rounds of 40 events each on three classes: a lossless class on
       every port with modulo destinations, an ID-ordered lossless class on
       a random port subset with the least-loaded policy, and a lossy class
       on another subset. Each output is ready on a random 50% to 100% of
       cycles. The spy is armed before each round, for an ID of a lossless
       event, for a class or for a destination. The words are read in
       order, with random jumps backward and forward and a check of
       ``SPY_WORD`` after each run. Ports without a fragment must read zero
       descriptors and end a data read with ``pslverr_o``. ``ARMED`` must
       clear with the freeze, and the ``SPY_FROZEN`` cause must be set and
       clear on a write of 1.
   * - An event that closed before the arming
     - ``tb/spy_queued``
     - Eight events wait ahead of the target at a stalled destination, more
       than the six an output takes, so the target has closed and is not yet
       passed to its output when the spy is armed 300 cycles after its last
       fragment. ``ARMED`` is set and ``FROZEN`` clear until the destination
       is released, and then the target is frozen and read.
   * - Reads while every output is busy
     - ``tb/spy_busy_outputs``
     - A 16 KiB fragment (256 cells) on port 0 is frozen first. Long events
       on every port are then stored behind stalled outputs, up to 35% of
       the buffer, and the outputs are released while the ports go on
       sending. The spy reads the last word, then the first word of cell
       251, which lies on chain 3 behind the place of that chain, then the
       last word again and the first word, and then the whole fragment in
       order. The longest access must stay within 1,024 cycles. The deep
       jump, the average access of a read that needs a new cell, the
       average per word and the share of cycles with all four outputs
       sending are printed for information, and the test fails if the four
       outputs never sent together during the jumps.
   * - Misses for the cap and for the shared pool
     - ``tb/spy_miss``
     - Armed by class, with ``SPY_CELLS`` one below the class maximum event
       size, three events are sent unfrozen and each adds one to
       ``SPY_MISSES``, while ``ARMED`` stays set and ``SPY_CHARGED`` stays
       zero. With the class reserving the whole buffer, two more events
       miss. With the cap equal to the charge and no reservation, the next
       event freezes. An ``ARM`` written while frozen leaves ``ARMED`` and
       ``FROZEN`` both set, the next event is neither frozen nor counted as
       a miss, and after the release the following event freezes.
   * - A frozen event that is also copied
     - ``tb/spy_monitor``
     - Prescale 1 with ``MON_DEST`` 2, the event frozen by ID on another
       destination. In the first pass its destination is stalled, the copy
       leaves while the event is frozen, and the spy is released before the
       primary starts. In the second the release follows the primary. Each
       copy must match its primary, both are checked by the model, and
       ``MON_CHARGED`` and ``SPY_CHARGED`` return to zero with every cell
       free.
   * - Configuration while frozen
     - ``tb/spy_cfg_refused``
     - With every event sent but one frozen, ``STATUS.DRAINED`` is clear,
       and writes of ``SPY_CELLS`` and ``PORT_ENABLE`` and a
       ``CTRL.RUN_START`` end with ``pslverr_o``, keep the old values, set
       ``CFG_REJECT`` and add 3 to ``CFG_REJECTS``. Writes of the spy's own
       registers are taken. After the release and the drain the same
       writes are taken, and an event after the run start is frozen.
   * - Reset while frozen and while armed
     - ``tb/spy_reset``
     - Reset is asserted with an event frozen behind a stalled output, and
       again with the spy armed for an ID not yet sent. A read of
       ``SPY_STATUS``, and in the second reset of ``SPY_DATA``, is offered
       in the first cycle after reset together with a fragment on every
       port and an accept, and all are taken. ``SPY_STATUS`` reads zero and
       ``SPY_DATA`` ends with ``pslverr_o``. Every spy register reads its
       reset value, ``FREE_CELLS`` reads the whole buffer, the armed ID sent
       after the reset is not frozen, and a later arming freezes an event.
       The test starts from a random two-state value of every register.
   * - Broken link and data error in a frozen event
     - ``tb/spy_link_error``
     - One port and one 16-cell fragment of known words. After the primary
       has left, two bits of the link from cell 9 to cell 13 and two bits
       of word 6 of cell 10 are flipped. The words are read in order.
       ``DATA_ERROR`` is clear before cell 10 and set after it, and the
       faulty word reads as stored, without ``pslverr_o``. ``LINK_ERROR``
       is clear until the first word of cell 13, whose read ends with
       ``pslverr_o`` and leaves ``SPY_WORD``. Cells 14 and 15 read correctly.
       After the release the drain counts leaked cells and sets ``LEAK``,
       ``ECC_UNCORRECTABLE`` reads at least 3, and a clean event is then
       frozen and read.
   * - Arming, matching and release writes that meet the block's steps
     - ``tb/spy_meet``
     - Eight fillers hold the places of a stalled output ahead of the
       target, and the output is released while the testbench hammers
       writes from 20 cycles before to 200 after: ``ARM`` and ``DISARM`` in
       turn, ``SPY_MATCH`` in turn between the target and another ID while
       armed, or ``RELEASE`` writes and data reads in turn while armed for
       the target. Any freeze must be of the target, ``ARMED`` must follow
       the last write (or clear with the freeze), no miss is counted, and
       in the third kind the record names the target and every data read
       that succeeded matches the model. Then release writes are steered
       onto the cycle of the frozen primary's last beat and swept two cycles
       either side. The meeting cycle and a cycle before and after it must
       each be hit, a data and a descriptor read right after each release
       end with ``pslverr_o``, and every cell and charge returns.
   * - Reads with nothing frozen and register fields
     - ``tb/spy_not_frozen``
     - Reset values, reads of ``SPY_FRAG_INFO`` and ``SPY_DATA`` with
       nothing frozen, read-write fields and their widths, ``MODE`` stored
       only by a write with ``ARM``, ``DISARM`` winning over ``ARM``, a
       release with nothing frozen, and writes to read-only spy registers.
       Mode 3 freezes nothing. A class on a subset of ports, with one empty
       fragment, is frozen. Ports outside it read zero descriptors, and
       reads past the stored words end with ``pslverr_o`` and leave
       ``SPY_WORD``.
   * - A second freeze while the first released event still waits
     - ``tb/spy_refreeze``
     - Armed in mode 2 for a stalled destination, event A is frozen, read
       and released while its primary waits, and the spy is armed again so
       that event B of the same destination freezes. ``SPY_CHARGED`` must
       then read two class maximum event sizes. In the first pass the
       output is released with B frozen. ``SPY_CHARGED`` must fall to one
       charge once A is sent, stay there for 200 cycles, and B must be read
       whole again against the model before its own release. In the second
       pass B is released before the output, and ``SPY_CHARGED`` must still
       read both charges until the output is released.
   * - The dispatch of a copied primary around the end of its copy
     - ``tb/spy_copy_meet``
     - Prescale 1 with ``MON_DEST`` 3 always ready, and six empty fillers
       holding the places of the stalled primary output, so that the target
       is taken when the first filler ends. The output is released from the
       first beat of the copy so that the first filler ends from 6 cycles
       before to 9 cycles after the copy's last beat, every cycle reached,
       first with the spy armed in mode 3 and then armed in mode 0 for the
       target. ``MON_CHARGED`` is read throughout and must read zero or one
       charge, hold the charge until the copy's last beat (and until the
       primary's end and the release when the copy ends after the primary's
       first beat), and fall once. The frozen target is read against the
       model before its release. After each trial ``FREE_CELLS`` reads the
       whole buffer and both charges, ``DOUBLE_FREES`` and ``LEAKED_CELLS``
       read zero.
   * - Release written around the ends of a frozen, copied event
     - ``tb/spy_release_both``
     - Prescale 1 with ``MON_DEST`` 3. The target is frozen by ID with its
       output and ``MON_DEST`` stalled and read whole. The two outputs are
       then released so that the primary and the copy end 50 cycles apart,
       and the ``RELEASE`` write is steered onto the last beat of the
       primary, then of the copy, and swept two cycles either side, with
       the other end before and after. ``SPY_CHARGED`` and ``MON_CHARGED``
       read between the first two of the three steps and the last must each
       hold one charge. Both must return to zero, and each trial ends
       drained with every cell free.
   * - A release write that meets a freeze
     - ``tb/spy_release_freeze``
     - With only ``SPY_FROZEN`` enabled, the spy is armed for a target held
       behind eight empty fillers at a stalled output, and the output is
       released. One read of ``SPY_STATUS`` and then one ``RELEASE`` write
       are placed so that the write falls on each cycle from 5 before to 5
       after the rise of ``irq_o``. The reads locate the first cycle in
       which ``FROZEN`` reads set. A release written before that cycle must
       leave the target frozen, readable against the model and freed by a
       further ``RELEASE``, and a release written in or after it must end
       the freeze. At least one write must fall in the cycle just before
       ``FROZEN`` reads set.
   * - A freeze with the reset configuration, where half the buffer is
       reserved and the shared pool holds four of the largest events
     - ``tb/spy_reset_config``
     - With no configuration written, the spy is armed on class 0 and eight
       events of class 0 are sent. One of them must freeze and read back
       against the model. Misses before it are allowed, because the open
       events hold shared cells.

At the reduced build the long fragment of ``tb/spy_busy_outputs`` is 4 KiB
(64 cells) and the deep jump goes to cell 59, because a charge of 256 cells
cannot fit in its 1,024-cell buffer. The ports cannot keep the four outputs
busy there for long, so the deep jumps are made right after the outputs are
released.

The spy cover points are counted as the other cover points are (see `Cover
points`_). The checker follows the spy from the register port alone: the
mode of the last write with ``ARM``, ``FROZEN`` from each ``SPY_STATUS``
read, and the frozen ID from the first ``SPY_EVENT_ID`` read of a freeze.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Cover point
     - Reached when
     - Test
   * - ``spy_freeze_id``, ``spy_freeze_class``, ``spy_freeze_dest``
     - ``FROZEN`` is read set after being read clear, with the spy last
       armed in mode 0, 1 or 2.
     - ``tb/spy_id``, ``tb/spy_class``, ``tb/spy_dest``
   * - ``spy_miss``
     - ``SPY_MISSES`` reads non-zero.
     - ``tb/spy_miss``
   * - ``spy_release_before_done``
     - A release is written while the frozen primary has not ended.
     - ``tb/spy_monitor``, ``tb/spy_meet``
   * - ``spy_release_after_done``
     - A release is written after the frozen primary ended.
     - ``tb/spy_id``, ``tb/spy_monitor``
   * - ``spy_release_meets_end``
     - A release write completes in the cycle of the frozen primary's last
       beat.
     - ``tb/spy_meet``
   * - ``spy_frozen_copied``
     - A copy of the frozen event ends while it is frozen.
     - ``tb/spy_monitor``
   * - ``spy_wait_state``
     - A spy read has ``pready_o`` low in its access phase.
     - ``tb/spy_busy_outputs``
   * - ``spy_long_wait``
     - A spy read ends after 64 or more wait states.
     - ``tb/spy_busy_outputs``
   * - ``spy_data_error``, ``spy_link_error``
     - ``SPY_STATUS`` is read with ``DATA_ERROR``, or ``LINK_ERROR``, set.
     - ``tb/spy_link_error``
   * - ``spy_read_refused_frozen``
     - A spy read ends with ``pslverr_o`` while an event is frozen.
     - Every test that reads a frozen event
   * - ``spy_read_refused_idle``
     - A spy read ends with ``pslverr_o`` with nothing frozen.
     - ``tb/spy_not_frozen``, ``tb/spy_reset``
   * - ``spy_reset_frozen``, ``spy_reset_armed``
     - The testbench has reset the block while an event was frozen, or
       while the spy was armed.
     - ``tb/spy_reset``

Registers and BUSY
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Behaviour
     - Covered by
     - What is checked
   * - Reset values, ``ID``, byte strobes
     - ``tb/smoke``, ``tb/cfg_drained``, ``tb/window_limits``,
       ``csr/csr_regs``
     - Read back against the specification.
   * - ``PSLVERR`` on an address outside the map
     - ``tb/dest_edges``, ``csr/csr_all``
     - The read returns zero with ``pslverr_o``.
   * - Shadowed write while not drained, load once drained
     - ``tb/cfg_drained``, ``csr/csr_reject``, ``csr/csr_all``
     - The rejected write keeps the old value and the active copy. An
       accepted write applies from the next drained cycle.
   * - History kept across a configuration load, cleared by ``RUN_START``
     - ``tb/cfg_keeps_history``
     - Watermarks, tombstones and newest IDs survive a load.
   * - ``CFG_INVALID``
     - ``tb/dest_edges``, ``tb/wide_fields``
     - Reservations beyond the buffer admit no event until they are
       reduced.
   * - Count fields as wide as the full build needs
     - ``tb/wide_fields``
     - ``RESERVED_CELLS`` and ``HEADROOM_CELLS`` are written as 63,488 and
       ``HANDLES_XOFF`` as 896, past the cells and handles of either build
       and with clear low bits, so that a field cut to the reduced build's
       count width would read zero. The configuration reads invalid and
       refuses a lossy event, and with the release levels at their maximum
       the space and handles causes are set.
   * - Interrupt
     - ``tb/err_queue_full``, ``tb/cfg_drained``, ``csr/csr_all``
     - ``irq_o`` follows ``IRQ_STATUS`` and ``IRQ_ENABLE``, a W1C write
       clears a cause, and ``ERR_RECORD`` clears itself when the queue
       empties. ``tb/cfg_drained`` sees ``CFG_REJECT`` set by a rejected
       write. The unit test raises every cause.
   * - Statistics
     - Every top-level test, ``tb/lossless_headroom``, ``csr/csr_stats``
     - All counters against the model at the end, and after
       ``STATS_CLEAR``.
   * - Error records
     - Every top-level test, ``tb/err_queue_full``
     - Each record matched by the model, in time order.
   * - BUSY causes, hysteresis and minimum time
     - ``tb/busy_causes``, ``tb/err_queue_full``, ``tb/space_no_stall``,
       ``busy/busy_random``
     - The software force, handles low with its XOFF and XON levels, table
       pressure against ``CAM_USED``, the full trigger FIFO against
       ``trig_tready_o``, a full error queue and low buffer space.
       ``busy_o`` stays high for ``BUSY_MIN_TIME`` cycles.
   * - ``BUSY_TIME``
     - ``tb/busy_causes``, ``csr/csr_stats``
     - Each counter matches the cycles its cause was seen at
       ``busy_cause_o``. Saturation is not reached.
   * - Headroom for accepts in flight
     - ``tb/lossless_headroom``, ``tb/late_accept``
     - No lossless accept is refused with ``HEADROOM_CELLS`` set for the
       latency. With no headroom, ``tb/late_accept`` shows what the
       specification allows once an accept waits past ``ORPHAN_WAIT``.
   * - Destination policy and ``DEST_ENABLE``
     - ``tb/policies``, ``tb/dest_edges``, ``sched/sched_policies``
     - Hint, modulo and least-loaded, no destination enabled, modulo over
       destinations 1 and 3, and hints to disabled destinations.
   * - Output order and sharing of a destination
     - ``tb/id_order``, ``tb/classes4``, ``sched/sched_drr_shares``,
       ``sched/sched_drr_zero_quantum``
     - ID and completion order are checked by the model. The shares of
       deficit round robin are checked in the scheduler test only, with a
       quantum of 0 given the share of a quantum of 1.
   * - Monitoring choices and returns that meet in one cycle
     - ``sched/sched_mon_pair``, ``sched/sched_mon_meet``
     - Two chosen closes in one cycle, both copied, with their charges and
       returns added up, and a whole return in the cycle of another event's
       walk return, reported as one return.

Cover points
------------

The cover points of the top-level tests are cover properties in the checker
``tb_evb_cover``, which is bound into ``tb_evb_top``. The checker sees the
ports of the block and the testbench's count of checked timeout records, and
nothing inside the block. It reads error records from the register port, as
the testbench reads ``ERR_HEAD0`` and then ``ERR_HEAD1`` of each record.
``make coverage`` runs every top-level test at the reduced build under
Verilator together with the unit tests, and prints each point as hit or
missed with its count over all tests. A point that no test
reaches fails the run, unless the coverage exclusions give the reason it is
missed. Each case is also checked by the test named beside it, which fails if
the case is not reached, so the other simulator covers it as well.

A port counts as held when it offers a word that is not taken for 128 cycles
in a row. Trailer holds and staging stalls end much sooner. The run start
points look at the first fragment of each port after reset or an accepted
``CTRL.RUN_START``, in a run in which no accept has been taken, so every
event of the run opened by a header.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Cover point
     - Reached when
     - Test
   * - ``table_pressure``
     - ``busy_cause_o`` bit 2 is set (table overflow entries in use above
       ``CAM_XOFF``).
     - ``tb/busy_causes``
   * - ``trigger_fifo_full``
     - ``busy_cause_o`` bit 3 is set (trigger FIFO full).
     - ``tb/busy_causes``
   * - ``handles_low``
     - ``busy_cause_o`` bit 1 is set (free handles below ``HANDLES_XOFF``).
     - ``tb/busy_causes``
   * - ``error_records_lost``
     - ``ERR_RECORDS_LOST`` reads non-zero after ``busy_cause_o`` bit 4
       (error queue full) was set.
     - ``tb/err_queue_full``
   * - ``lossy_refused_class_sent``
     - ``EVENTS_REFUSED`` of a class reads non-zero after an event of that
       class was sent.
     - ``tb/lossy_refuse``
   * - ``every_port_held``
     - Every port is held at once.
     - ``tb/retry_wake``
   * - ``buffer_full_outputs_stalled``
     - ``busy_cause_o`` bit 0 (buffer space) is set while every output has
       ``evt_tready_i`` low and a port is held.
     - ``tb/space_no_stall``
   * - ``timeout_record_checked``
     - The testbench checks the close cycle of a timeout record against the
       event's deadline.
     - ``tb/timeout_discard``, ``tb/timeout_forward``, ``tb/timeout_long``
   * - ``out_of_order_open``
     - ``OUT_OF_ORDER_OPENS`` reads non-zero.
     - ``tb/id_order_loss``
   * - ``event_id_wrapped``
     - The ID of the first event after reset leaves again, after an event
       2^31 or more IDs past it has left.
     - ``tb/id_wrap_tombstone``, ``tb/id_wrap_tombstone_trigger``,
       ``tb/id_wrap_idle_class``
   * - ``out_of_order_retry_held``
     - ``OUT_OF_ORDER_FULL`` reads non-zero after a port was held.
     - ``tb/id_order_full_lossless``
   * - ``out_of_window_record``
     - An out-of-window record (type 6) is read at ``ERR_HEAD0``.
     - ``tb/window_corrupt``, ``tb/window_jump_all``
   * - ``jump_confirmed_built``
     - After an out-of-window record of ID ``J`` is read, an event with an
       ID from ``J`` to ``J`` + 2^29 leaves, or has left before the read.
     - ``tb/window_jump_one``, ``tb/window_jump_all``,
       ``tb/window_run_start``
   * - ``run_start_agreement``
     - The first fragment of a port in a run is held and released within 64
       cycles after another port sent word 2, and an event with its ID and
       at least two ports leaves.
     - ``tb/race``, ``tb/timeout_discard``
   * - ``one_port_start``
     - The first fragment of a port in a run is held while no other port
       sends a header, and an event with its ID and port leaves.
     - ``tb/smoke``, ``tb/window_jump_one``, ``tb/window_run_start``
   * - ``orphan_accept_later``
     - An orphan record of ID ``X`` is read, and later a timeout record of
       ``X`` is read or an event ``X`` leaves, so its accept opened the
       event after the fragment was dropped.
     - ``tb/late_accept``

   * - ``mon_copy_sent``
     - A header beat with the ``copy`` bit leaves.
     - ``tb/mon_prescale``
   * - ``mon_monitored_primary``
     - A header beat with ``monitored`` set and ``copy`` clear leaves.
     - ``tb/mon_prescale``
   * - ``mon_copy_before_primary``
     - The first beat of a primary leaves after the last beat of its copy.
     - ``tb/mon_stalled_primary``
   * - ``mon_copy_meets_primary_end``
     - The last beats of a copy and of its primary leave in one cycle.
     - ``tb/mon_meet``
   * - ``mon_copy_meets_primary_start``
     - The last beat of a copy leaves in the cycle of its primary's first
       beat.
     - ``tb/mon_meet``
   * - ``mon_skip_queue``
     - ``MON_SKIPS_QUEUE`` of a class reads non-zero.
     - ``tb/mon_skips``, ``tb/mon_dest_stalled``
   * - ``mon_skip_charge``
     - ``MON_SKIPS_CHARGE`` of a class reads non-zero.
     - ``tb/mon_skips``
   * - ``mon_charged_at_cap``
     - ``MON_CHARGED`` reads the last value written to ``MON_CELLS``.
     - ``tb/mon_skips``
   * - ``mon_copy_data_error``
     - The trailer of a copy has ``data_error`` set.
     - ``tb/mon_data_error``, ``tb/mon_link_error``
   * - ``mon_copy_ends_space_busy``
     - A copy ends while BUSY cause 0 is asserted.
     - ``tb/mon_headroom``

``tb/race`` prints how many of its events completed and how many timed out,
but it does not require both.

Reduced build
-------------

The reduced build has 4 ports, 1,024 cells and 64 handles, and
``tb_reduced`` runs every top-level test on it. The tests take their port
masks, shares and cell counts from the build parameters, so most of them
check the same items at either size. The tests below differ at the reduced
build.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - At the reduced build
   * - ``tb/throughput``, ``tb/throughput_pairs``
     - The 98% duty target is set for 16 ports and 32,768 cells, so the duty
       is printed as an information figure and does not fail the test.
       Fragments longer than the reset share of 32 cells are truncated.
       Every event is still checked by the model.
   * - ``tb/egress_rate``
     - The output rate figures are printed for information. One output
       takes 16 events of 4 fragments of 512 words, the reset share, and
       four outputs take 32 events of 4 fragments of 128 words, which fill
       the buffer as the 4 KiB fragments do at the full build.
   * - ``tb/header_rate``
     - One accept per 16 cycles brings one header per port, which is 0.25
       headers per cycle with 4 ports. The test requires 98% of the offered
       rate, so one header per cycle is shown at the full build only.
   * - ``tb/lossless_headroom``
     - The share is 8 cells per port (64 at the full build), the fragments
       are 8 to 64 words, and ``HEADROOM_CELLS`` is 288 cells for the
       accept latency of 64 cycles. With the full build's share the
       headroom would exceed the buffer.
   * - ``tb/space_no_stall``, ``tb/space_cells``
     - 14 admitted events of 16-cell fragments fill the buffer to within
       128 cells. The share is doubled from 8 because the stalled outputs
       may free up to 32 cells, which is one event of 8-cell fragments, and
       the event beyond the buffer must not fit.
   * - ``tb/lossy_refuse``
     - The share is 2 cells (16 at the full build), so about seven events
       fit under alpha 1/16 at both sizes.
   * - ``tb/retry_wake``
     - 16 cells are shared (64 at the full build), half an event, so that
       no second event can open while one is held.
   * - ``tb/memory_errors``, ``tb/memory_data_errors``,
       ``tb/irq_clear_race``, ``tb/irq_clear_race_leak``
     - The chain links are held in flops rather than in a macro model, and
       the testbench flips their bits there.
   * - ``tb/ports16``, ``tb/sweep``
     - They run on 4 ports, so the sweep covers 1 and 4 ports.
   * - ``tb/late_accept``
     - The holders reserve 128 cells each (4,096 at the full build), and
       each late event has its fragments on one port rather than four.
   * - ``tb/mon_prescale``, ``tb/mon_meet``, ``tb/mon_reset`` and the
       other monitoring tests
     - The share is 4 cells per port at both builds, so a class's maximum
       event size is 16 cells rather than 64. The monitor queue has 2
       places rather than 16, and ``tb/mon_skips`` fills the cap with one
       copy rather than five so that the queue still has a place.
       ``tb/mon_stalled_primary`` runs 32 events rather than 80.
   * - ``tb/throughput_monitor_idle``, ``tb/throughput_monitor``,
       ``tb/egress_monitor``
     - The figures are printed for information, as for ``tb/throughput``.
       ``tb/egress_monitor`` sends fragments of 128 words.

What is not run
---------------

The longest timeout, 60,000,000 cycles, is not reached in simulation.
``tb/timeout_long`` sets it, checks that the event stays open for 101,000
cycles, and then completes the event. A deadline cut to 16 or 17 bits would
close that event within the wait, but a fault that shows only near the
longest deadline is not covered. The close window is measured for a
100,000-cycle timeout and for the shortest one. Throughput is measured over the required 200,000 cycles.
Statistics are never run to their wrap, and ``BUSY_TIME`` never to its
saturation. Memory errors and leaks are made by flipping bits in the memory
models, not at the ports. Double frees are covered by unit tests only,
because only a faulty block frees a cell twice.

Brandenburg-EVB interface specification
=======================================

Brandenburg-EVB builds events from fragments. Each of its fragment inputs
carries fragments of many events, one after another. The block collects the
fragments of one event from all ports that are expected to send one, stores
them in its cell buffer, and sends the complete event, with framing it adds,
on one of its event outputs. An event that does not complete in time is
discarded or sent as a partial event, depending on its class. A trigger input
announces events in trigger-driven mode, and BUSY tells the trigger to pause
when the block runs short of space.

This page describes what you see at the ports and registers of ``evb_top``.
It is complete enough to write a reference model and tests from it. Sizes are
given for the full build. The reduced build (``EVB_BUILD_REDUCED``) and the
formal build (``EVB_BUILD_FORMAL``) have the sizes in `Build sizes`_.

Ports
-----

There is one clock, ``clk_i``, and one asynchronous active-low reset,
``rst_ni``. Every input is sampled and every output changes at the rising
edge of ``clk_i``. All streams follow AXI4-Stream: a transfer takes place in a
cycle where ``tvalid`` and ``tready`` are both high, and a source must hold
``tvalid`` and its data until the transfer.

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Core clock, 600 MHz target.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low.
   * - ``frag_tdata_i[p]``
     - in
     - 16 x 32
     - Fragment word of port ``p``.
   * - ``frag_tvalid_i[p]``
     - in
     - 16
     - Fragment word valid.
   * - ``frag_tlast_i[p]``
     - in
     - 16
     - Last word of a fragment (its CRC trailer).
   * - ``frag_tready_o[p]``
     - out
     - 16
     - Port ``p`` accepts a word.
   * - ``trig_tdata_i``
     - in
     - 64
     - Trigger accept word.
   * - ``trig_tvalid_i``
     - in
     - 1
     - Trigger accept valid.
   * - ``trig_tready_o``
     - out
     - 1
     - The trigger FIFO accepts a word.
   * - ``evt_tdata_o[d]``
     - out
     - 4 x 256
     - Event beat of destination ``d``.
   * - ``evt_tkeep_o[d]``
     - out
     - 4 x 32
     - Byte enables of the beat, bit ``i`` for bits ``8i+7:8i``.
   * - ``evt_tlast_o[d]``
     - out
     - 4
     - Last beat of an event (its trailer).
   * - ``evt_tvalid_o[d]``
     - out
     - 4
     - Event beat valid.
   * - ``evt_tready_i[d]``
     - in
     - 4
     - Destination ``d`` takes the beat. It may stay low for any time.
   * - ``busy_o``
     - out
     - 1
     - BUSY to the trigger throttling system.
   * - ``busy_cause_o``
     - out
     - 6
     - BUSY causes, see `BUSY`_.
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address.
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control.
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data.
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write byte strobes.
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection. Ignored.
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data.
   * - ``pready_o``
     - out
     - 1
     - APB4 ready.
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error.
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, high while an enabled cause is pending.

Fragment input
--------------

Format
~~~~~~

A fragment is a sequence of 32-bit words on one port: three header words, the
payload, and a trailer word that carries ``tlast``.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Word
     - Bits
     - Field
   * - 0
     - 31:16
     - Marker, ``0xEB1D``.
   * - 0
     - 15:8
     - Header check (see below).
   * - 0
     - 7:2
     - Reserved, must be zero.
   * - 0
     - 1:0
     - Traffic class.
   * - 1
     - 31:0
     - Event ID.
   * - 2
     - 31:29
     - Reserved, must be zero.
   * - 2
     - 28:16
     - Payload length in 32-bit words, 0 to 4,096.
   * - 2
     - 15:12
     - Reserved, must be zero.
   * - 2
     - 11:0
     - Bunch-crossing ID (BCID).
   * - 3 to 2 + length
     - 31:0
     - Payload.
   * - 3 + length
     - 31:0
     - CRC-32 trailer.

The header check is a CRC-8 with polynomial x^8 + x^2 + x + 1 (0x07), initial
value 0, no reflection and no final XOR, computed over nine bytes in this
order: the four bytes of word 1 from bits 31:24 down to bits 7:0, the four
bytes of word 2 in the same order, then bits 7:0 of word 0. It lets the block
reject a header whose event ID or length was corrupted on the link before the
header is looked up, so that a single corrupted ID cannot open a false event.

The trailer is the CRC-32 of the Ethernet polynomial, exactly as zlib's
``crc32()`` computes it, over the bytes of words 0 to 2 + length. Each word
contributes its four bytes least significant first (bits 7:0, then 15:8,
23:16, 31:24). The trailer word holds the CRC value as a 32-bit number.

Word acceptance
~~~~~~~~~~~~~~~

A port takes one word per cycle while ``frag_tready_o`` is high. It keeps
accepting payload while the header is looked up, and lowers ``tready`` only
when its two-cell staging buffer is full, when the lookup answers retry (see
`Admission`_), when the buffer has no room for an admitted fragment's cells,
or to hold a trailer as described below. A fragment of an admitted event never
waits for buffer space. ``frag_tready_o`` is driven from registers and never
depends on ``tvalid``, ``tlast`` or ``tdata`` in the same cycle.

A port takes the trailer of a fragment only after the event table has given
the final answer to its header (accept or drop, not retry). The port counts
the words it takes and reads the length field of word 2, so it knows the
position of the trailer before the trailer arrives. The word at position
3 + length is held, whether or not it carries ``tlast``:

* ``tready`` can be low for this reason only in the cycles after the port has
  taken word 2 + length (word 2 for an empty fragment) and before it takes
  word 3 + length.
* It is high again, unless another reason above holds, in the cycle after the
  cycle in which the answer reaches the port. The answer takes the lookup time
  of the event table, and longer when several ports send headers at once,
  because the table takes one header per cycle.
* A fragment that is not looked up (a framing error, a duplicate of the port's
  previous ID, or a disabled port) is held only until the port has checked its
  header, for at most 3 cycles.
* A word with ``tlast`` before position 3 + length is not held.

So a port sends fragments that are shorter than the answer time at a lower
rate, and the last trailer of an event is taken only after every header of
the event has been answered. The latency target in `Output order and
destinations`_ counts from that trailer.

Fragment checks
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Condition
     - Outcome
   * - Wrong marker, nonzero reserved bits, header check mismatch, length
       above 4,096, or ``tlast`` within the three header words
     - Framing error. The port discards words up to and including ``tlast``
       and counts a framing error. The fragment is never looked up.
   * - Port disabled in ``PORT_ENABLE``
     - Every word is accepted and discarded without any check. Each fragment
       (each run of words up to ``tlast``) is counted as dropped.
   * - Port not among the expected ports of the event's class
     - Dropped after lookup and counted as dropped. It takes no cells.
   * - Event ID equal to the ID of the port's previous fragment that was
       accepted into an event
     - Duplicate. Dropped without lookup and counted.
   * - CRC-32 mismatch
     - Kept, flagged ``crc_error`` in its fragment header, counted.
   * - ``tlast`` earlier or later than word 3 + length
     - Flagged ``length_error``, counted. The word that carries ``tlast`` is
       taken as the trailer, and the CRC-32 covers every word before it. The
       stored payload is the first min(received, length, grant x 16) payload
       words.
   * - BCID above ``BCID_MAX``
     - Kept, flagged ``bcid_range``, counted.
   * - BCID different from the event's BCID
     - Kept, flagged ``bcid_mismatch``, counted.
   * - Declared length beyond the fragment's grant
     - Payload past the grant discarded, fragment flagged ``truncated``. See
       `Admission`_.

The previous accepted fragment ID of every port is cleared by reset and by a
start-of-run command, not by a configuration load. A fragment joins an open
event by its event ID alone. Its class field is used only when it opens an
event, so a fragment whose class differs from its event's class still joins.

Trigger input
-------------

The trigger input takes one 64-bit accept word per transfer into a four-entry
FIFO. ``trig_tready_o`` is low only while that FIFO is full or the block is in
reset. Accepts are expected at up to one per 16 cycles.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 31:0
     - Event ID.
   * - 43:32
     - BCID.
   * - 45:44
     - Traffic class.
   * - 47:46
     - Destination hint.
   * - 48
     - Hint valid.
   * - 63:49
     - Reserved, ignored.

Event output
------------

An event leaves on one destination as a sequence of 256-bit beats: one event
header beat, then for each received port in ascending port order a fragment
header beat followed by the fragment's payload beats, then one trailer beat
with ``tlast``. Word ``k`` of a beat is ``tdata[32k+31:32k]`` and byte 0 is
``tdata[7:0]``. ``tkeep`` is all ones on every beat except the last payload
beat of a fragment, where it marks the bytes of valid payload words. The
unused words of that beat are zero. The beats of an event can be separated by
cycles with ``evt_tvalid_o`` low, for example while the buffer is read for
other outputs or the last cells of a fragment that ended shortly before are
still being written.

Event header beat:

.. list-table::
   :header-rows: 1
   :widths: 10 15 75

   * - Word
     - Bits
     - Field
   * - 0
     - 31:16
     - Marker, ``0xEBE5``.
   * - 0
     - 15:8
     - Format version, ``0x01``.
   * - 0
     - 5
     - ``monitored``: a copy, or an event chosen for monitoring whose own
       destination is ``MON_DEST`` (see `Monitoring copies`_).
   * - 0
     - 4
     - ``copy``: a monitoring copy, sent to ``MON_DEST`` in addition to the
       event itself.
   * - 0
     - 3:2
     - Destination.
   * - 0
     - 1:0
     - Traffic class.
   * - 1
     - 31:0
     - Event ID.
   * - 2
     - 11:0
     - BCID of the event.
   * - 3
     - 15:0
     - Received port mask: the ports whose fragments follow.
   * - 3
     - 31:16
     - Expected port mask of the class, limited to enabled ports.
   * - 4
     - 4
     - Partial: the event timed out and is forwarded without every
       expected port.
   * - 5 to 7
     - 31:0
     - Zero.

All other bits are zero. The event's BCID is the BCID of its trigger accept in
trigger-driven mode and of its first accepted fragment in data-driven mode.

Fragment header beat:

.. list-table::
   :header-rows: 1
   :widths: 10 15 75

   * - Word
     - Bits
     - Field
   * - 0
     - 31:16
     - Marker, ``0xEBF4``.
   * - 0
     - 7:0
     - Port number.
   * - 1
     - 12:0
     - Declared payload length in words, from the fragment header.
   * - 1
     - 28:16
     - Stored payload words: the payload words that follow.
   * - 2
     - 11:0
     - BCID from the fragment header.
   * - 2
     - 16
     - ``truncated``.
   * - 2
     - 17
     - ``bcid_mismatch``.
   * - 2
     - 18
     - ``bcid_range``.
   * - 2
     - 19
     - ``length_error``.
   * - 2
     - 20
     - ``crc_error``.
   * - 3 to 7
     - 31:0
     - Zero.

The payload follows as stored, eight words per beat, word ``i`` of the
fragment in word ``i mod 8`` of beat ``i / 8``. A fragment with no stored
words has no payload beats.

Trailer beat:

.. list-table::
   :header-rows: 1
   :widths: 10 15 75

   * - Word
     - Bits
     - Field
   * - 0
     - 31:16
     - Marker, ``0xEBEE``.
   * - 1
     - 0
     - ``data_error``: an uncorrectable memory error was found while the
       event was read. The affected payload is sent as read.
   * - 1
     - 1
     - ``fragment_error``: some fragment has ``crc_error`` or
       ``length_error``.
   * - 1
     - 2
     - ``bcid_mismatch``: some fragment has ``bcid_mismatch``.
   * - 1
     - 3
     - ``truncated``: some fragment has ``truncated``.
   * - 1
     - 4
     - ``partial``, as in the event header.
   * - 2
     - 31:0
     - Number of beats of the event before the trailer.
   * - 3
     - 31:0
     - Event CRC-32 (zlib ``crc32()``) over all 32 bytes of every beat before
       the trailer, zero padding included.
   * - 4 to 7
     - 31:0
     - Zero.

Building events
---------------

Events and handles
~~~~~~~~~~~~~~~~~~

An event is open from the moment it is opened until its close, which happens
when every expected port has delivered its fragment or when its timeout
expires. The expected ports of an event are its class's ``EXPECTED_PORTS``
limited to the ports enabled in ``PORT_ENABLE``, in the configuration that
was active when the event opened. That is also the configuration at the
transfer of each of its fragments, because a shadowed write takes effect only
once the block is drained. Up to 512 events can be in
flight (open, closed and waiting, or being sent). An event keeps its place,
called its handle, until it has been sent or discarded and every fragment
accepted for it has ended.

A handle returns to the free pool (and to ``FREE_HANDLES``) once its event has
closed, every fragment accepted for it has ended, it has been sent or
discarded, and the stored data of any fragment that ended after the close has
been freed. An event has been sent once the trailer beat of its primary has
been transferred, or, if its cells are kept for a copy or a freeze, once they
have been freed after both sends and the release (see `Sending`_ and
`Release`_). One handle returns per cycle. A handle is counted free no later
than 8 cycles after the transfer of its primary's trailer beat, or 6 cycles
after the last of the other conditions where that comes later, plus one cycle
for each handle that returns ahead of it in the meantime. So with no other
handle waiting, a read of ``FREE_HANDLES`` that ends 9 cycles after the
trailer beat shows the handle free. Handles that wait together return in
rotating order of their numbers, so fewer than 512 return ahead of any one of
them.

Trigger-driven mode
~~~~~~~~~~~~~~~~~~~

With ``MODE.DATA_DRIVEN`` clear, a trigger accept opens its event and starts
its timer. A fragment header is matched against the open events by event ID.

* A header of an open event joins it, unless its port has already sent a
  fragment for this event (a duplicate, dropped).
* A header of no open event whose ID is newer than the newest accept the
  block has processed is held: the port stops and retries it, because its
  accept may still be in the trigger FIFO. It is an orphan once an accept with
  an equal or newer ID has been processed, or after ``ORPHAN_WAIT`` cycles.
* Any other header of no open event is late (see `Late fragments`_) or an
  orphan. An orphan is dropped, counted and recorded in the error queue.
* An accept whose ID is not newer than the newest accepted ID of its class is
  rejected, counted and recorded. So is an accept whose ID is that of an open
  event or of a remembered event (see `Late fragments`_), whatever their
  classes. A rejected accept does not move its class's newest accepted ID,
  and an accept that a lossy class refuses for space does.

Data-driven mode
~~~~~~~~~~~~~~~~

With ``MODE.DATA_DRIVEN`` set, the first header of an event opens it and
starts its timer. Trigger accepts are taken, counted, and otherwise ignored.
A header of no open event that is not late opens a new event. Lateness is
judged by the watermark and the recently closed events alone (see
`Late fragments`_), so an event of an ID-ordered class can open after a newer
event of its class has opened, for example when the fragment that would have
opened it first was lost on its link. Such an event is an out-of-order open.
It still leaves in its place in ID order (see `Output order and
destinations`_).

After reset or a run start a class has no newest opened ID, and its first
open is in order. A header more than 2^30 older than its class's newest
opened ID is late, so the events of one class in flight span less than 2^30
IDs and ID order is well defined among them.

The out-of-order places, whose number is given in `Build sizes`_, are shared
by all classes and destinations. An out-of-order event holds its place from
its open until it is handed to its output or, if discarded, until it is
skipped at the head of its queue. Each enabled lossless class keeps one place
that no other class can take: a class can take a place only while the free
places outnumber the enabled lossless classes other than itself that hold no
place. Where the enabled lossless classes outnumber the places, as they can
in the formal build, no class can take a place, and every out-of-order open
is refused. A header that would open an out-of-order event without a place is
refused as an open is refused for space (see `Admission`_). A lossless class answers retry, and its port sends the
header again once an out-of-order place, cells, a handle or a table entry
have been released, or another event has opened, after the refusal. The header is then judged again, and
it can have become late in the meantime. A lossy class drops the whole event,
and later fragments of the event are dropped as for any refused lossy event.

Because ``OUT_OF_ORDER_FULL`` counts each retry answer, its value for a
lossless class depends on timing. A place is returned to the
lookup a few cycles after it frees, so an out-of-order open within 16 cycles
of a place freeing can be refused or opened, and you must accept either.

A port held by such a retry cannot send the fragments that the held
out-of-order events may still wait for. Those places then free only as their
events time out and leave, so the port can wait for the largest
``TIMEOUT_CYCLES`` of the classes holding places, plus 300 cycles, plus the
time their destinations take to send them. Each lossless class's own
reserved place avoids this wait for the first out-of-order event of that
class. In trigger-driven mode accepts open events in ascending ID order per
class, so no event opens out of order.

Fragments of one new event from two ports meet only in the ID lane, one
header per cycle. The first opens the event and the second joins it, whatever
their order.

Late fragments
~~~~~~~~~~~~~~

Each class has a completion watermark: the newest event ID of that class that
has been closed (completed or timed out) or refused at open by a lossy class.
IDs are compared in 32-bit serial arithmetic: ``a`` is newer than ``b`` when
``(a - b) mod 2^32`` lies between 1 and 2^31 - 1. A header that matches no
open event is late when its class's watermark is the same ID or newer than it.
An ID exactly 2^31 away from the watermark is therefore not late. A late
fragment is counted and dropped and never reopens an event. A fragment that
was accepted into an open event but ends after the event closed is late as
well. It is counted and its stored data is freed.

The block also keeps the newest ID: the newest event ID that an accept in
trigger-driven mode, or a header judged in data-driven mode, has carried. An
accept in data-driven mode and a header in trigger-driven mode never move it.
Neither does a header dropped because its port is disabled or not expected
by its class, nor one that is out of window or waits for agreement (see
`Header ID window`_). Each accept or header moves the newest ID forward if its
ID is newer.

The table remembers recently closed events, and events that a lossy class
refused at open, each with its ID and class. A header with the ID of a
remembered event is dropped whatever its class field, and it is counted under
the remembered event's class: as late, or as a fragment of a refused event.
An accept with that ID is rejected (see `Trigger-driven mode`_). The table
forgets a remembered event in two ways:

* An open uses the entry of a remembered event only when every entry of its
  set (4 per set) holds an open or a remembered event. The overflow entries
  hold open events only.
* The table forgets the event no later than 2 cycles after the newest ID has
  moved 2^31 past its ID since its close, and it can forget it once the newest
  ID has moved more than 2^30 past it at any time.

So an ID that comes round again after the 2^32 IDs wrap does not meet its old
event. The sets are not specified, so a test can count on a remembered event
being kept only while fewer than four other events have opened since the last
reset or run start. Otherwise the outcome is free and the test must accept
both.

Watermarks, the newest accept and newest opened IDs, the newest ID, the
remembered events and each port's previous ID are cleared by reset and by the
start-of-run command (``CTRL.RUN_START``). A configuration load leaves them
unchanged. After reset or a run start a class has no watermark, so no ID of
that class is late until one of its events closes. A class's watermark, newest
accepted ID and newest opened ID are also cleared once they are more than 2^30
older than the newest ID, so a class that has been idle for a long time is not
left behind. The block checks one class per cycle, so this takes at most 4
cycles, and a header or accept judged in those cycles can see the register
cleared or not. A close or an advance in the cycle of the check wins over the
clear.

Header ID window
~~~~~~~~~~~~~~~~

A header whose event ID was corrupted on its link can pass the header check
and lie far ahead of the run. In data-driven mode the block therefore limits
how far one header can move the newest ID. In trigger-driven mode only
accepts move the newest ID, so no window applies there.

A data-driven header from a port that is disabled or not expected by its
class is dropped for that reason before any of this. Any other data-driven
header that misses the open and remembered events is judged against the
newest ID in this order:

1. It is out of window if its ID is newer than the newest ID by more than
   2^30, or by more than ``ID_WINDOW`` when it does not confirm the jump
   candidate (see below).
2. Otherwise it is judged as usual (it is late, opens an event or is refused
   for space) and moves the newest ID to its ID if that is newer.

An out-of-window header is dropped and counted in ``FRAGS_DROPPED`` and
``OUT_OF_WINDOW_FRAGS``, and makes an out-of-window record in the error
queue. It moves nothing else: no watermark, no newest ID, no remembered event
and no previous ID of its port. Its port consumes the rest of the fragment as
for any other drop. The block treats it as a link error, so an out-of-window
fragment of a lossless class is lost and its event closes without it.

The block keeps one jump candidate, an event ID with the port that sent it.
An out-of-window header becomes the candidate in place of any earlier one. A
header confirms the candidate in either of two ways:

* it comes from another port, and its ID differs from the candidate's by at
  most ``ID_WINDOW``, newer, older or equal;
* it comes from the candidate's port, its class field names a class that
  expects exactly one enabled port, and its ID is newer than the candidate's
  by 1 to ``ID_WINDOW``.

A header that confirms the candidate clears it, whether or not the header
lay beyond the window. So a real jump of the IDs on several ports
costs one out-of-window fragment, and a corrupted ID never confirms itself.
The candidate is also forgotten once the newest ID has reached or passed it,
and it is cleared by reset and by the start-of-run command. A configuration
load leaves it unchanged.

After reset or a run start the block has no newest ID until the first
judged header of data-driven mode, or the first accept of trigger-driven
mode, sets it. Until then, in data-driven mode, a header that misses the open
and remembered events waits for agreement. If it confirms the candidate, it
is judged as usual and sets the newest ID. Otherwise it is answered retry, its
port holds it, and it becomes the candidate. A port holding such a header
sends it again when another header has become the candidate or the newest ID
has been set, and once it has held the header for ``ORPHAN_WAIT`` cycles,
counted from the first retry answer to it. A header sent again after that
wait is judged as usual and sets the newest ID if none is set yet. So a run
on several ports starts as soon as two ports send headers within the window
of each other, and a class with one expected port starts ``ORPHAN_WAIT``
cycles after its first header. A header waiting for agreement is not
counted. Because a port holding a header is inside a fragment, the block is
not drained while a header waits, and a run start cannot meet it.

``ID_WINDOW`` is 1 to 2^29. Any other value makes the configuration invalid
(``STATUS.CFG_INVALID``). A corrupted ID within the window is judged as a
real one, so the window should be as small as the run allows. It must be at
least the largest step between the IDs of two headers that the block can
judge one after the other: the largest gap in the ID sequence plus the
number of events by which the ports can drift apart. A smaller window drops
real fragments as out of window.

Every header that waits for agreement or is out of window is answered within
the bound of an open by a header (see `Timeouts and partial events`_).
Headers of different ports are judged one at a time in an order the block
chooses, so of two headers that are both beyond the window and whose words 2
are transferred within that bound of each other, either can be the
out-of-window one, and a test must accept both.

The window does not help in three cases. A header corrupted within the
window opens an event that times out, and its ID moves the newest ID. At a run
start, a header that nothing agrees with within ``ORPHAN_WAIT`` sets the
newest ID unchecked. And a link whose event counter is off by a constant
confirms its own jump if its class expects that port alone. A fragment source
must not send fragments of an earlier run after a run start. A jump of the
IDs by more than 2^30 is never followed, because every header beyond it is
out of window. It needs a run start.

Admission
~~~~~~~~~

Each class has a fragment share, ``FRAG_MAX_CELLS`` cells of 64 bytes. Its
maximum event size is that share times the number of its expected ports. An
event is admitted at open only if its class can reserve its maximum event
size, a handle is free, and the event table has room for its ID.

A class reserves from its own pool of ``RESERVED_CELLS`` and then from the
shared pool (the cells not reserved by any class). Its use of the shared pool,
with the event counted, must stay below alpha times the shared cells free
before the event, where alpha is 2 to the power ``ALPHA_LOG2`` (a signed
field, -4 to 3). The cells that a class can reserve are the cells left in its
own pool plus the most free shared cells that it could take by this rule. A
class is enabled when at least one of its expected ports is enabled. An
enabled lossless class always keeps the cells of one maximum event, one
handle and one table entry that no other class can take, even with
``RESERVED_CELLS`` zero. Its effective reservation is the larger of
``RESERVED_CELLS`` and its maximum event size. If the effective reservations
add up to more than the buffer, the configuration is invalid
(``STATUS.CFG_INVALID``) and no event is admitted.

Each accepted header turns its port's share into a grant of
``min(ceil(length / 16), FRAG_MAX_CELLS)`` cells. The fragment stores at most
its grant. If its declared length needs more, the fragment is truncated: the
extra words are discarded, the fragment and its event are flagged truncated,
and the event's close makes an error record. A fragment whose payload runs
past its declared length is flagged ``length_error`` and stores no word past
that length, so it never needs more than its grant and is not flagged
``truncated`` for it.

A refused open depends on the class:

* Lossless, trigger-driven: the accept waits at the head of the trigger FIFO
  until it can open. ``trig_tready_o`` drops once the FIFO is full.
* Lossless, data-driven: the header is answered retry and its port stops
  until cells, a handle or a table entry are released or another event
  opens. An open wakes it because the header can belong to the event that
  opened, and its port must then join it before the close.
* Lossy: the whole event is dropped, but only for a shortage of cells,
  handles or table room. Its fragments are dropped and counted, and the event
  is counted as refused. A lossy class never sends part of an event because
  of space.

Admission is held off for up to 11 cycles after reset and after a
configuration load that changes a class's reservation, maximum event size,
``LOSSLESS`` bit or ``ALPHA_LOG2``, or a charge cap, and for 4 cycles after
a monitoring or spy charge. While it is held off, a header is answered retry
and an accept waits, for a lossy class as for a lossless one, and both are
decided again when the hold ends.

Timeouts and partial events
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An open event's deadline is its opening cycle plus its class's
``TIMEOUT_CYCLES`` (600 to 60,000,000, which is 1 us to 100 ms at 600 MHz).
An event that has not completed by then closes no earlier than its deadline
and no later than 300 cycles after it. A timed-out event of a class with
``TIMEOUT_FORWARD`` set is sent with the fragments received so far and the
partial flag. Otherwise it is discarded. Either way an error record names the
missing ports.

An event that opens by a trigger accept opens within 12 cycles of the accept's
transfer unless the accept waits for admission. An event that opens by a
header opens within 12 cycles of the transfer of the header's word 2, plus
one cycle for each header of another port that the table takes ahead of it,
unless the header is answered retry (for space, while admission is held
off, for an out-of-order place or to wait for agreement). The table takes the headers of the ports in turn, so
at most one header of each other port is taken ahead of it.

Output order and destinations
-----------------------------

Each class picks the destination of its events at open by its
``DEST_POLICY``:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Policy
     - Destination
   * - 0, hint
     - The accept's destination hint when its hint-valid bit is set, even if
       that destination is disabled. Otherwise, and always in data-driven
       mode, as for modulo.
   * - 1, modulo
     - The ``k``-th enabled destination in ascending order, where ``k`` is
       the event ID modulo the number of enabled destinations.
   * - 2, least-loaded
     - The enabled destination with the fewest events queued or being sent,
       the lowest index on a tie. The choice depends on timing, so a test
       must accept any enabled destination.
   * - 3
     - Reserved. Any enabled destination.

A class's ``ID_ORDERED`` bit selects its output order. In ID order, the
events of the class on one destination leave in ascending ID order (serial
arithmetic), and an event that has not closed holds back the later events of
its class on that destination. An out-of-order open leaves ahead of the newer
events of its class that are still waiting on its destination. A discarded
event is skipped in its place. An event of an ID-ordered class starts to
leave no earlier than 16 cycles after its close, by which time its close has
moved its class's watermark for every header still being looked up. So a
header older than an event that closed shortly before is either late or
opens out of order ahead of it, and you must accept either outcome. Either
way no event leaves after a newer event of its class and destination. In completion order, they leave in the order they closed. On one destination, the classes with an event ready share the
output by deficit round robin with ``QUANTUM_BYTES`` per class, so over time
each busy class gets bytes in proportion to its quantum. The interleaving of
events of different classes is otherwise free. A stalled destination delays
only its own events.

Latency: with a completion-ordered class and an idle destination whose
``tready`` is high, the first beat of an event leaves no more than 24 cycles
after the transfer of the last trailer word that completes it. This includes
an event whose fragments are empty and offered on all 16 ports in the same
cycle. Their trailers are taken as their headers are answered (see `Word
acceptance`_), and the last of them starts the count.

Monitoring copies
-----------------

The block can send a copy of every Nth event of a class to a monitoring
destination, ``MON_DEST``, while the event itself goes to its own destination
as usual. The event as sent to its own destination is called the primary,
and the second send is the copy. A copy uses the cells of its primary, so it
takes no buffer space of its own, but the cells of a copied event stay
allocated until both the primary and the copy have read them.

Choice
~~~~~~

Each class has a prescale, ``MON_PRESCALE``. With 0 the class is not
monitored. With N it counts the events of the class that are sent (complete
or partial), and every Nth of them is chosen. Discarded events are not
counted. The count is made when the event closes, in the order of the closes.
Two events that close in the same cycle are counted in an order that is
free, so a test can rely on the number of chosen events of a class and, with
N = 1, on every sent event being chosen, but not on which events a prescale
above 1 picks when closes lie close together. Reset and a run start clear
the counts. A count that is at or above a newly loaded prescale chooses the
next sent event of the class.

A chosen event whose own destination is ``MON_DEST`` is not copied. It is
sent once, with the ``monitored`` bit set in its event header, and is counted
neither as a copy nor as a skip. Any other chosen event is copied, provided
that:

#. the monitor queue, a FIFO of events waiting for their copy at
   ``MON_DEST``, has a free place. It has 16 places in the full build and
   one place per 32 handles, at least two, in the other builds (see `Build
   sizes`_). A place is free again once the copy is passed to the output at
   ``MON_DEST``. Each output holds up to six events, copies or primaries,
   that it has taken and not finished, so while ``MON_DEST`` is stalled
   between 16 and 22 copies are made in the full build before the queue
   stays full.
#. the copy's charge fits. The charge is the class's maximum event size (see
   `Admission`_). Added to ``MON_CHARGED`` it must not exceed ``MON_CELLS``,
   it must leave in the free shared cells (the cells of the shared pool that
   no class uses) room for two events of the largest class maximum event
   size, for the opens that admission may be deciding, and after it every
   enabled lossless class must still be able to reserve at least
   ``XOFF_CELLS`` + ``HEADROOM_CELLS`` cells (see `BUSY`_). So a copy never
   raises BUSY cause 0 and never takes the cells that the headroom keeps
   for accepts in flight.
#. BUSY cause 0 is not asserted. This matters where ``XON_CELLS`` lies above
   ``XOFF_CELLS`` + ``HEADROOM_CELLS``, because in the band between the two
   levels the cause stays asserted while the previous rule would allow a
   charge.

Otherwise the copy is skipped and counted in ``MON_SKIPS_QUEUE`` when the
queue is full, or in ``MON_SKIPS_CHARGE`` when the queue has a place and the
charge does not fit or BUSY cause 0 is asserted. A copy that is made is counted in ``MON_COPIES``. Two
events chosen in the same cycle are judged one after the other in a free
order, so either can take the last place or the last cells, and a place that
frees in the cycle of a choice may or may not be seen by it. A class that
reserves the whole buffer leaves no shared cells, and then every copy is
skipped for its charge.

The choice is settled before the event's primary can start, so a primary
never frees cells that its copy still has to read.

A charge returns when the copy finishes, if the primary was started after
it. Otherwise the primary's output keeps the cells (see `Sending`_), and the
charge returns once both are done and the cells of the event are freed. The
cells are freed in the background, and how long
that takes depends on the other freeing work of the block, so whether a
charge fits depends on timing. A test can rely on a skip for the charge only
where no charge can return in the meantime (for example while ``MON_DEST`` is
stalled), and on no skip for the charge only where ``MON_CELLS`` covers every
copy that can be held at once and the shared pool is far from full.

The charge is taken from the shared pool in the cycle of the choice, so it
lowers the cells that classes can take from the pool, and it never reduces
any class's reservation. ``MON_CELLS`` is a cap and not a reservation: it is
not counted in the sum of ``RESERVED_CELLS``, and with no copy in flight the
block admits events as it does with monitoring off.

Sending
~~~~~~~

A copy is the event exactly as its primary is sent, with the ``copy`` and
``monitored`` bits set in its event header and its own event CRC-32 and
trailer. The destination field of its header is that of the primary. The
fragment headers, payload beats and trailer status are those of the primary,
except that a memory error met by one of the two reads shows only in the
event that met it.

Copies leave ``MON_DEST`` in the order they were chosen and take no part in
ID order. At ``MON_DEST`` the monitor queue shares the output with the four
classes by deficit round robin, with ``MON_QUANTUM`` bytes per round, and the
bytes of every copy are charged to it. A copy may leave before its primary,
for example when the primary waits in ID order or its destination is
stalled. The rules for events in `Output order and destinations`_ and
`Building events`_ (ID order, every lossless fragment sent exactly once, the
events counted in ``EVENTS_SENT``) apply to primaries, the events with the
``copy`` bit clear. A copy is checked against its primary instead.

A copy and its primary can be read at the same time. The primary starts
when it is passed to its output, which can be well before its header leaves
(see `Choice`_ for the events an output holds). If the copy is still waiting
or being sent when the primary starts, the primary's output reads its cells
without freeing them, and they are freed after both are done. If the copy
has finished before the primary starts, the primary frees its cells as it
reads them and the charge returns when the copy finishes. A copy that
finishes in the cycle in which its primary starts counts as finishing after
it. So a copy whose last beat leaves before the primary's first beat may
still find its primary reading with the cells kept.

A copy keeps its event in flight, so the block is not drained while a copy
waits or is sent. A stalled ``MON_DEST`` therefore fills the monitor queue,
holds the handles of the copies that wait or have started, and holds up to
``MON_CELLS`` cells, after which every further copy is skipped. Other
destinations go on, and no lossless fragment is dropped. The cells held for
copies are missing from the shared pool, so a ``MON_CELLS`` that is large
against the shared pool narrows the admission window of every class while
``MON_DEST`` is stalled. Keep it to a small part of the shared pool if the
other destinations must keep their full rate.

The latency bound of `Output order and destinations`_ also holds for the
primary of a chosen event.

Errors in copied events
~~~~~~~~~~~~~~~~~~~~~~~

Every read of a cell checks its ECC, so an error in a copied event is counted
in ``ECC_CORRECTED`` or ``ECC_UNCORRECTABLE`` once for the primary's read and
once for the copy's read. An error in a link word is counted once more when
the cells are freed after both, which happens only if the copy had not
finished when the primary started. That depends on timing, so a test must
accept either count for a link word of a copied event. An uncorrectable error
sets ``data_error`` in the trailer of each event that read it. A link error
ends the fragment early in each event that meets it. The cells behind a link
error that the freeing could not reach stay allocated until the block next
drains, where they are counted in ``LEAKED_CELLS`` and recovered. Their
charge returns to ``MON_CHARGED`` as usual, so a leak does not stop later
copies, but the leaked cells stay out of the shared pool until the drain.

Spy
---

The spy freezes one event so that you can read it through the registers. The
event is still sent to its destination as usual, but its cells are not freed
until you release it, so you can read its record, the descriptor of each of
its fragments and every payload word while it stays frozen.

Arming and the match
~~~~~~~~~~~~~~~~~~~~

You arm the spy by writing ``SPY_MATCH`` and then ``SPY_CTRL`` with ``ARM``
set and a ``MODE``. Only a write with ``ARM`` set stores ``MODE``:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - ``MODE``
     - The spy matches
   * - 0
     - the event whose ID equals ``SPY_MATCH``.
   * - 1
     - the next event of the class in ``SPY_MATCH`` bits 1:0.
   * - 2
     - the next event whose destination is ``SPY_MATCH`` bits 1:0.
   * - 3
     - nothing. The spy stays armed until you disarm it.

The match is made as the primary of an event is passed to its output (the
dispatch, see `Sending`_), against ``MODE`` and ``SPY_MATCH`` as they are in
that cycle. So an event that closed before you armed the spy and still waits
in its queue, for example behind a stalled destination, is caught. A copy
never matches, and a discarded event is never passed to an output, so it
never matches either. The destination of mode 2 is the event's own
destination, also for an event whose destination is ``MON_DEST``.

An armed spy that holds no frozen event takes the first matching event, if
its charge fits (see `Spy charge`_). The event is then frozen: ``ARMED``
clears, ``FROZEN`` sets, the ``SPY_FROZEN`` interrupt cause is raised, the
record registers take the event's record, and the error bits of
``SPY_STATUS`` clear. If the charge does not fit, the event is sent without a
freeze, ``SPY_MISSES`` counts it, and the spy stays armed for the next
matching event. While an event is frozen the spy matches nothing, even when
armed, and counts no miss. A write with ``DISARM`` set disarms the spy at any
time without touching a frozen event.

The record registers keep the last frozen event's record after its release,
until the next freeze. Reset clears them.

Reading a frozen event
~~~~~~~~~~~~~~~~~~~~~~

``SPY_SELECT`` names a port. While an event is frozen, ``SPY_FRAG_LEN`` and
``SPY_FRAG_INFO`` give the descriptor of that port's fragment of the event,
and ``SPY_DATA`` gives payload word ``SPY_WORD`` of that fragment. Words are
numbered from 0 as they are sent in the payload beats of the event (see
`Event output`_). A read of ``SPY_DATA`` that ends without an error adds one
to ``SPY_WORD``, so a fragment can be read in order without writing
``SPY_WORD`` again. A port that is not in the event's received mask has no
fragment: its descriptor registers read zero without an error, and a read of
its ``SPY_DATA`` ends with an error.

A read of ``SPY_FRAG_LEN``, ``SPY_FRAG_INFO`` or ``SPY_DATA`` can take wait
states: ``pready_o`` stays low in the access phase until the word is known.
No other access takes a wait state. The spy reads the buffer with the
lowest priority, behind the four outputs, but a spy read that has waited
four cycles for a read slot takes the next one, so busy outputs cannot hold
it back for long. The spy keeps its place in each of the fragment's four
chains (cell ``k`` of a fragment is on chain ``k mod 4``), so a read that
moves forward in a fragment reads only the cells between, and words of the
cell read last are answered without a cell read. A read behind the place
of its chain starts again from the head of that chain, which for the last
cells of a 16 KiB fragment takes 64 dependent cell reads. Selecting
another port, or a new freeze, starts every chain from its head.

Every access is answered within the wait limit of 1,024 cycles, counted from
the first cycle of the access phase, whatever traffic the outputs carry. The
longest access is a backward jump to the last cells of a 16 KiB fragment: 64
dependent cell reads, each taking at most 5 cycles to a read slot, 5 more
to its link word and 1 to issue the next, about 740 cycles with the
descriptor read and the register cycles. The rest of the limit, about 4
cycles per read, is left for link writes, and cell writes that have waited
for a bank, that block the spy's bank. An access that reaches the limit ends with ``pslverr_o`` high and
reads zero, and sets ``SPY_STATUS.TIMEOUT``. A block that works never
reaches it.

A read of ``SPY_DATA`` ends with ``pslverr_o`` high, reads zero and leaves
``SPY_WORD`` as it is when no event is frozen, when the selected port has no
fragment in the event, when ``SPY_WORD`` is not below the fragment's stored
payload words, or when a chain link on the way to the word has an
uncorrectable error (see `Spy errors`_). A read of ``SPY_FRAG_LEN`` or
``SPY_FRAG_INFO`` ends with ``pslverr_o`` high and reads zero when no event is
frozen.

Spy charge
~~~~~~~~~~

The spy is charged the class's maximum event size (see `Admission`_), as a
copy is, when it freezes an event. The charge fits when the spy's charge,
together with the charges of the events whose copy is decided in the same
cycle (whether the copy is then made or skipped), does not exceed
``SPY_CELLS`` less ``SPY_CHARGED``, and would fit as one copy's charge by
the rules of `Choice`_ (free shared cells, the lossless headroom and BUSY
cause 0). No charge fits while the
configuration is invalid, or in the 16 cycles after a configuration load
that changes ``XOFF_CELLS``, ``XON_CELLS``, ``HEADROOM_CELLS``, a class's
``LOSSLESS`` bit, its expected ports or its ``ALPHA_LOG2``, which holds for a
copy's charge too. Like ``MON_CELLS``, ``SPY_CELLS`` is a cap, not a reservation, and it
is not counted in the sum of ``RESERVED_CELLS``. A class that reserves the
whole buffer leaves no shared cells, and then every match is a miss.

The charge returns when the cells of the event are freed after the release
(see `Release`_). Cells behind a broken chain that the freeing cannot reach
stay allocated and out of the shared pool until the block next drains, as
for a copy (see `Errors in copied events`_), while the charge returns
whole. A test can rely on a miss only where no charge can return in the
meantime, and on a freeze only where ``SPY_CELLS`` covers the charge and the
shared pool is far from full.

Release
~~~~~~~

A write of ``SPY_CTRL`` with ``RELEASE`` set ends the freeze. ``FROZEN``
clears in the cycle after the write, and from then on the spy's descriptor
and data reads end with an error. A read of ``SPY_STATUS`` set up in that
cycle reads ``FROZEN`` clear, and a ``RELEASE`` write set up in it is
ignored. The cells of the event are freed once both
the release and the primary's send are done, in the background, and then
``SPY_CHARGED`` falls by the charge. The order of the release and the end of
the send is free, so the event may still be sent after its release. A
``RELEASE`` write while no event is frozen is ignored without an error, and
so is one that meets a freeze: the new event stays frozen. After a release
and a new ``ARM`` the spy can freeze the next matching event while the cells
of the previous one still wait to be freed, and each charge returns when the
cells of its own event are freed.

A frozen event counts as in flight, so while it is frozen, and until its
cells are freed after the release, the block is not drained: shadowed
writes and ``CTRL.RUN_START`` are rejected (see `Registers`_). Reset
releases a frozen event and disarms the spy with the rest of the block.

Spy errors
~~~~~~~~~~

The spy's reads check the ECC of every cell and link word they read, and are
counted in ``ECC_CORRECTED`` and ``ECC_UNCORRECTABLE`` with the interrupt
causes like every other read. They never write or free a cell, so they
change nothing in the stored data. An uncorrectable error in the data of a
cell the spy reads sets ``SPY_STATUS.DATA_ERROR``, and the word is returned
as read without a bus error. An uncorrectable error in a chain link that
the spy must follow sets ``SPY_STATUS.LINK_ERROR``, and the read of a word
behind it ends with ``pslverr_o``. The link word of the last cell of each
chain is never used and never checked. An error in the frozen event is also
met by its primary's send, as described in `Errors in copied events`_ for a
copied event, and the release frees the cells as a copied event's cells are
freed.

BUSY
----

``busy_o`` is the OR of six causes, shown on ``busy_cause_o`` and in
``BUSY_STATUS``. Once ``busy_o`` rises it stays high for at least
``BUSY_MIN_TIME`` cycles, counted with the value of ``BUSY_MIN_TIME`` that
is active in the cycle in which it rises. A value loaded during the hold
applies from the next rise. ``busy_o`` is high during reset.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Cause
     - Asserted when, and released when
   * - 0
     - Buffer space
     - Some enabled lossless class can reserve (see `Admission`_) fewer
       than ``XOFF_CELLS`` + ``HEADROOM_CELLS`` cells. Released when every
       such class can reserve more than ``XON_CELLS``. If ``XON_CELLS`` is not above that sum, a
       class that can reserve a number of cells between the two levels
       releases the cause and sets it again in the next cycle.
   * - 1
     - Handles low
     - Free handles below ``HANDLES_XOFF``. Released above ``HANDLES_XON``.
   * - 2
     - Table pressure
     - Table overflow entries in use above ``CAM_XOFF``.
   * - 3
     - Trigger FIFO full
     - The trigger FIFO is full.
   * - 4
     - Error queue full
     - The error-record queue is full.
   * - 5
     - Software force
     - ``CTRL.BUSY_FORCE`` is set.

Set ``HEADROOM_CELLS`` to at least the cells of the events that the trigger
can still accept after ``busy_o`` rises, so that a lossless class in
trigger-driven mode never refuses an accept.

Registers
---------

The APB4 port has no wait states except in the spy's descriptor and data
reads (see `Reading a frozen event`_): ``pready_o`` is high in the access
phase of every other transfer after reset. Registers are 32 bits wide at word
addresses. Writes honour ``pstrb_i``. Bits outside the fields of a register
read zero. A read without wait states returns the value that the register
holds in the setup phase of the access. An access to an address not listed
returns ``pslverr_o`` and reads zero. A write to a read-only register is
ignored without error.

Registers are live or shadowed. Live registers act at once. A shadowed
register can be written only while the block is drained. A write while it is
not drained is rejected: ``pslverr_o`` is high, the register keeps its value,
``IRQ_STATUS.CFG_REJECT`` is set and ``CFG_REJECTS`` counts it. The block is
drained when no event is in flight (a frozen event counts until its cells
are freed, see `Release`_), no port is inside a fragment, no trigger accept
waits in the trigger FIFO or in the event table before its open or
rejection, and every output, the discard walker and the cell free path are
idle. Reads of a shadowed register return the written value of its
fields. The block uses the active copy, which is loaded from the shadow
registers in every cycle in which the block is drained. A transfer accepted at any port in the
same cycle as an accepted shadowed write is processed with the configuration
that was active before the write, and the write takes effect once the block
is drained again.

Live registers
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - ``0xEB0C0001``.
   * - 0x004
     - ``CTRL``
     - RW
     - Bit 0 ``RUN_START``: write 1 to start a run (reads 0). While the block
       is not drained, a write with this bit set is rejected whole, like a
       shadowed write. Bit 1 ``BUSY_FORCE``. Bit 2
       ``STATS_CLEAR``: write 1 to clear every statistics counter and busy
       time (reads 0).
   * - 0x008
     - ``STATUS``
     - RO
     - Bit 0 ``DRAINED``. Bit 1 ``CFG_INVALID``. Bit 2 ``BUSY``.
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - Bit 0 ``CFG_REJECT``, bit 1 ``ECC_UNCORRECTABLE``, bit 2
       ``DOUBLE_FREE``, bit 3 ``LEAK``, bit 4 ``ERR_RECORD`` (the error queue
       is not empty, a level that clears itself when the queue empties), bit 5
       ``ERR_RECORD_LOST``, bit 6 ``ECC_CORRECTED``, bit 7 ``SPY_FROZEN``. A cause raised in the
       cycle in which a write clears it (the access cycle, with ``psel_i``,
       ``penable_i`` and ``pready_o`` high) stays set. ``CFG_REJECT`` is raised
       only by a rejected write, so it never meets a clear. Writing 1 to
       ``ERR_RECORD`` has no effect.
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - Same bits. ``irq_o`` = OR of ``IRQ_STATUS & IRQ_ENABLE``.
   * - 0x014
     - ``BUSY_STATUS``
     - RO
     - Bits 5:0, the BUSY causes.
   * - 0x018
     - ``FREE_CELLS``
     - RO
     - Cells that a new fragment can be given, including those the
       allocator holds ready for the writer. An event output frees each
       cell once it has read it, so while a destination is stalled its
       output can hold the data of up to eight cells of its current event
       that already count as free. The cells of an event whose copy is
       still waiting or being sent are freed only after both are done, and
       those of a frozen event after its release.
   * - 0x01C
     - ``FREE_HANDLES``
     - RO
     - Handles free for new events.
   * - 0x020
     - ``CAM_USED``
     - RO
     - Table overflow entries in use.
   * - 0x024
     - ``ERR_COUNT``
     - RO
     - Records in the error queue.
   * - 0x028
     - ``ERR_POP``
     - WO
     - Any write removes the head record. Reads return zero.
   * - 0x030 to 0x03C
     - ``ERR_HEAD0`` to ``ERR_HEAD3``
     - RO
     - The four words of the head record, zero when the queue is empty.
   * - 0x040
     - ``MON_CHARGED``
     - RO
     - Bits 15:0, cells charged to monitoring copies (see `Monitoring
       copies`_). Never above ``MON_CELLS``.
   * - 0x080
     - ``SPY_CTRL``
     - RW
     - Bit 0 ``ARM``: write 1 to arm the spy. Bit 1 ``DISARM``: write 1 to
       disarm it, which wins over ``ARM`` in the same write. Bit 2
       ``RELEASE``: write 1 to end the freeze. Bits 5:4 ``MODE``, stored
       only by a write with ``ARM`` set. Bits 0 to 2 read 0 (see `Spy`_).
   * - 0x084
     - ``SPY_MATCH``
     - RW
     - Bits 31:0, the event ID in mode 0, the class or destination in bits
       1:0 in modes 1 and 2.
   * - 0x088
     - ``SPY_STATUS``
     - RO
     - Bit 0 ``ARMED``. Bit 1 ``FROZEN``. Bit 2 ``DATA_ERROR``, bit 3
       ``LINK_ERROR`` and bit 4 ``TIMEOUT``, set by the spy's reads since
       the last freeze (see `Spy errors`_).
   * - 0x08C
     - ``SPY_CHARGED``
     - RO
     - Bits 15:0, cells charged to the spy. Never above ``SPY_CELLS``.
   * - 0x090
     - ``SPY_EVENT_ID``
     - RO
     - Event ID of the frozen event.
   * - 0x094
     - ``SPY_EVENT_INFO``
     - RO
     - Bits 11:0 BCID, bits 17:16 class, bits 21:20 destination, bits 28:24
       status as in bits 4:0 of trailer word 1, known at the dispatch, so
       ``data_error`` reads 0.
   * - 0x098
     - ``SPY_PORTS``
     - RO
     - Bits 15:0 received ports, bits 31:16 expected ports, as in event
       header word 3.
   * - 0x09C
     - ``SPY_SELECT``
     - RW
     - Bits 3:0, the port whose fragment the next three registers read.
   * - 0x0A0
     - ``SPY_FRAG_LEN``
     - RO
     - Bits 12:0 declared payload length, bits 28:16 stored payload words,
       as in fragment header word 1. Can take wait states.
   * - 0x0A4
     - ``SPY_FRAG_INFO``
     - RO
     - Bits 11:0 BCID and bits 20:16 flags, as in fragment header word 2.
       Bits 31:23, the cells that hold the fragment's stored words (stored
       payload words / 16, rounded up). Can take wait states.
   * - 0x0A8
     - ``SPY_WORD``
     - RW
     - Bits 11:0, the payload word that ``SPY_DATA`` reads.
   * - 0x0AC
     - ``SPY_DATA``
     - RO
     - Payload word ``SPY_WORD`` of the selected fragment. Can take wait
       states.

``CTRL``, ``IRQ_STATUS``, ``IRQ_ENABLE`` and the spy's registers reset to
zero. A write to ``SPY_CTRL``, ``SPY_MATCH``, ``SPY_SELECT`` or ``SPY_WORD``
is never rejected for a block that is not drained.

Shadowed registers
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 18 52

   * - Offset
     - Name
     - Reset
     - Fields
   * - 0x100
     - ``PORT_ENABLE``
     - all ones
     - One bit per port.
   * - 0x104
     - ``MODE``
     - 1
     - Bit 0 ``DATA_DRIVEN``.
   * - 0x108
     - ``DEST_ENABLE``
     - 0xF
     - One bit per destination. Zero is treated as destination 0 alone.
   * - 0x10C
     - ``ORPHAN_WAIT``
     - 1,024
     - Bits 15:0, cycles.
   * - 0x110
     - ``BCID_MAX``
     - 3,563
     - Bits 11:0.
   * - 0x114
     - ``XOFF_CELLS``
     - 4,096 (cells / 8)
     - Bits 15:0, cells.
   * - 0x118
     - ``XON_CELLS``
     - 8,192 (cells / 4)
     - Bits 15:0, cells.
   * - 0x11C
     - ``HEADROOM_CELLS``
     - 4,096 (cells / 8)
     - Bits 15:0, cells.
   * - 0x120
     - ``BUSY_MIN_TIME``
     - 64
     - Bits 15:0, cycles.
   * - 0x124
     - ``HANDLES_XOFF``
     - 64 (handles / 8)
     - Bits 9:0, handles.
   * - 0x128
     - ``HANDLES_XON``
     - 128 (handles / 4)
     - Bits 9:0, handles.
   * - 0x12C
     - ``CAM_XOFF``
     - 7 (overflow entries - 1)
     - Bits 3:0, entries.
   * - 0x130
     - ``ID_WINDOW``
     - 65,536
     - Bits 30:0, event IDs, 1 to 2^29 (see `Header ID window`_).
   * - 0x134
     - ``MON_DEST``
     - 0
     - Bits 1:0, the monitoring destination.
   * - 0x138
     - ``MON_CELLS``
     - 4,096 (cells / 8)
     - Bits 15:0, cells, at most the number of cells. The cap on
       ``MON_CHARGED``.
   * - 0x13C
     - ``MON_QUANTUM``
     - 16,384
     - Bits 15:0, bytes per round of the monitor queue at ``MON_DEST``. 0
       acts as 1.
   * - 0x140
     - ``SPY_CELLS``
     - 4,096 (cells / 8)
     - Bits 15:0, cells, at most the number of cells. The cap on
       ``SPY_CHARGED``.

Each class ``c`` has a block of shadowed registers at 0x200 + 0x20 x c:

.. list-table::
   :header-rows: 1
   :widths: 10 22 16 52

   * - Offset
     - Name
     - Reset
     - Fields
   * - +0x00
     - ``CLASS_CTRL``
     - 0x0000_0015
     - Bit 0 ``LOSSLESS``. Bit 1 ``ID_ORDERED``. Bits 3:2 ``DEST_POLICY``.
       Bit 4 ``TIMEOUT_FORWARD``. Bits 10:8 ``ALPHA_LOG2``, signed.
   * - +0x04
     - ``EXPECTED_PORTS``
     - all ones
     - One bit per port.
   * - +0x08
     - ``TIMEOUT_CYCLES``
     - 60,000
     - Bits 25:0.
   * - +0x0C
     - ``FRAG_MAX_CELLS``
     - 256 (cells / (8 x ports), at most 256)
     - Bits 8:0, 1 to 256. Other values are not supported.
   * - +0x10
     - ``RESERVED_CELLS``
     - 0
     - Bits 15:0, cells.
   * - +0x14
     - ``QUANTUM_BYTES``
     - 16,384
     - Bits 15:0, bytes per round of the class at each destination. 0 acts
       as 1.
   * - +0x18
     - ``MON_PRESCALE``
     - 0
     - Bits 15:0. 0 is off, N copies every Nth sent event of the class (see
       `Monitoring copies`_).

Where a reset value is given with a rule, the number is that of the full
build, and another build follows the rule with its own sizes (see `Build
sizes`_). The reset values make a working configuration, so the block builds
events without any register write.

The configuration is invalid (``STATUS.CFG_INVALID``), and no event is
admitted, when some class has a non-zero ``MON_PRESCALE`` and ``MON_DEST`` is
not an enabled destination (with ``DEST_ENABLE`` zero, only destination 0 is
enabled), or when ``MON_CELLS`` or ``SPY_CELLS`` is above the number of
cells.

Statistics
~~~~~~~~~~

Statistics are 32-bit read-only counters that wrap. Reset and
``CTRL.STATS_CLEAR`` clear them. A counter includes an outcome no later than
5 cycles after the cycle in which the block decides it, so a read that ends 6
or more cycles after that cycle returns it. For a rejected write that cycle
is the write's response, and for a sent event it is the transfer of the
event's trailer beat. Late fragments that end after their event has closed,
and events that a lossy class refuses at a trigger accept, are counted one
per cycle in cycles in which the table counts no header, so they can lag
further behind while such counts wait.

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Offset
     - Name
     - Counts
   * - 0x400 + 0x10 x p
     - ``FRAGS_ACCEPTED``
     - Fragments of port ``p`` accepted into an event.
   * - +0x04
     - ``FRAGS_DROPPED``
     - Fragments of port ``p`` dropped: late at lookup, orphan, duplicate,
       refused, out of window, port not expected by the event's class, or
       port disabled.
   * - +0x08
     - ``FRAGS_FLAGGED``
     - Accepted fragments with ``crc_error``, ``length_error``,
       ``bcid_range`` or ``bcid_mismatch``.
   * - +0x0C
     - ``FRAMING_ERRORS``
     - Framing errors of port ``p``.
   * - 0x500 + 0x20 x c
     - ``EVENTS_OPENED``
     - Events of class ``c`` opened.
   * - +0x04
     - ``EVENTS_SENT``
     - Events sent, partial ones included. Copies are not counted.
   * - +0x08
     - ``EVENTS_TIMED_OUT``
     - Events closed by their timeout.
   * - +0x0C
     - ``EVENTS_REFUSED``
     - Lossy events dropped at open.
   * - +0x10
     - ``LATE_FRAGS``
     - Late fragments, at lookup or after the close.
   * - +0x14
     - ``ORPHAN_FRAGS``
     - Orphan fragments.
   * - +0x18
     - ``DUPLICATE_FRAGS``
     - Duplicate fragments, of both kinds.
   * - +0x1C
     - ``ACCEPTS_REJECTED``
     - Trigger accepts rejected.
   * - 0x580
     - ``ECC_CORRECTED``
     - Corrected single-bit errors, data and links.
   * - 0x584
     - ``ECC_UNCORRECTABLE``
     - Uncorrectable errors, data and links.
   * - 0x588
     - ``DOUBLE_FREES``
     - Frees of a cell that was not allocated.
   * - 0x58C
     - ``LEAKED_CELLS``
     - Cells found allocated when the block drained.
   * - 0x590
     - ``ERR_RECORDS_LOST``
     - Error records lost because the queue was full.
   * - 0x594
     - ``CFG_REJECTS``
     - Rejected shadowed writes and run starts.
   * - 0x598
     - ``TRUNCATED_FRAGS``
     - Fragments flagged truncated.
   * - 0x59C
     - ``ACCEPTS_RECEIVED``
     - Trigger accepts taken from the FIFO.
   * - 0x5A0
     - ``OUT_OF_ORDER_OPENS``
     - Events of ID-ordered classes opened after a newer event of their
       class.
   * - 0x5A4
     - ``OUT_OF_ORDER_FULL``
     - Headers refused because no out-of-order place was free for their
       class, each retry answer included.
   * - 0x5A8
     - ``OUT_OF_WINDOW_FRAGS``
     - Headers dropped as out of window (see `Header ID window`_).
   * - 0x5AC
     - ``SPY_MISSES``
     - Events that matched the armed spy and were not frozen because the
       spy's charge did not fit (see `Spy`_).
   * - 0x5C0 + 0x10 x c
     - ``MON_COPIES``
     - Copies of events of class ``c`` made (see `Monitoring copies`_).
   * - +0x04
     - ``MON_SKIPS_QUEUE``
     - Chosen events of class ``c`` not copied because the monitor queue was
       full.
   * - +0x08
     - ``MON_SKIPS_CHARGE``
     - Chosen events of class ``c`` not copied because their charge did not
       fit.
   * - 0x600 + 4 x k
     - ``BUSY_TIME``
     - Cycles with BUSY cause ``k`` asserted, ``k`` from 0 to 5. These
       counters stop at 2^32 - 1 rather than wrap.

Error records
~~~~~~~~~~~~~

The error queue holds 64 records of four words. A record that finds the queue
full is counted in ``ERR_RECORDS_LOST``. An event makes at most one
record: a timeout record if it timed out, otherwise a truncation record if it
was truncated by its declared length.

.. list-table::
   :header-rows: 1
   :widths: 10 15 75

   * - Word
     - Bits
     - Field
   * - 0
     - 3:0
     - Type: 1 timed out and discarded, 2 timed out and forwarded partial,
       3 truncated, 4 orphan fragment, 5 trigger accept rejected, 6 header
       out of window.
   * - 0
     - 5:4
     - Class. For an orphan or out-of-window record, the class field of the
       header.
   * - 0
     - 11:8
     - Port, for an orphan or out-of-window record.
   * - 0
     - 31:16
     - Missing ports (expected and not received), for a timeout record.
   * - 1
     - 31:0
     - Event ID.
   * - 2
     - 11:0
     - BCID (of the event, the fragment or the accept).
   * - 2
     - 31:16
     - Received ports, for a timeout or truncation record.
   * - 3
     - 31:0
     - Cycle count when the record was queued, counted from 0 in the cycle
       that begins at the second rising edge of ``clk_i`` after ``rst_ni``
       rises (see `Reset`_). Records are queued in time order.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Framing error
     - Fragment discarded up to ``tlast``, ``FRAMING_ERRORS``.
   * - CRC, length, BCID range or BCID mismatch
     - Fragment kept and flagged, ``FRAGS_FLAGGED``.
   * - Declared length beyond the grant
     - Fragment and event flagged truncated, extra words discarded,
       ``TRUNCATED_FRAGS``, truncation record at close.
   * - Duplicate
     - Dropped, ``DUPLICATE_FRAGS`` and ``FRAGS_DROPPED``.
   * - Late
     - Dropped, ``LATE_FRAGS`` (and ``FRAGS_DROPPED`` when late at lookup).
   * - Orphan
     - Dropped, ``ORPHAN_FRAGS``, ``FRAGS_DROPPED``, orphan record.
   * - Header out of window
     - Dropped, ``OUT_OF_WINDOW_FRAGS``, ``FRAGS_DROPPED``, out-of-window
       record, and it becomes the jump candidate.
   * - Lossy event refused at open
     - Whole event dropped, ``EVENTS_REFUSED``, each fragment in
       ``FRAGS_DROPPED``.
   * - Trigger accept rejected
     - ``ACCEPTS_REJECTED``, rejection record.
   * - Timeout
     - Discarded or forwarded partial, ``EVENTS_TIMED_OUT``, timeout record.
   * - Uncorrectable memory error
     - ``ECC_UNCORRECTABLE``, interrupt cause, ``data_error`` in the event
       trailer. An error in a chain link ends that fragment's data early.
       The cells that could not be reached stay allocated until the block
       drains, where they are counted as leaked and recovered.
   * - Correctable memory error
     - Corrected, ``ECC_CORRECTED``.
   * - Double free
     - Cell not freed, ``DOUBLE_FREES``, interrupt cause.
   * - Leak
     - On each entry to drained, any cell still allocated is counted in
       ``LEAKED_CELLS``, the ``LEAK`` interrupt cause is set, and every cell
       is made free again.
   * - Error queue full
     - Record lost, ``ERR_RECORDS_LOST``, BUSY cause 4.
   * - Shadowed write or run start while not drained
     - Rejected, ``pslverr_o``, ``CFG_REJECTS``, ``CFG_REJECT`` cause.
   * - Spy read with no frozen event, of a port with no fragment, beyond
       the stored words, behind a broken link, or at the wait limit
     - ``pslverr_o``, reads zero (see `Reading a frozen event`_).

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - Trigger accept and header of one ID in the same cycle
     - The accept is processed first, so the header joins the event it
       opens.
   * - First fragments of one new event on two ports in the same cycle
     - One event opens and both fragments join it. The order of the two
       lookups is free.
   * - Last fragment and the event's timeout in the same cycle
     - The order is free. Either the event completes and no timeout record
       is made, or it times out and the fragment is late. A test must accept
       both, and must see exactly one of them.
   * - Fragment of an event that has timed out
     - Late, dropped and counted. It never reopens the event.
   * - Header of no open event and the close of a newer event of its class
       in the same cycle
     - The order is free. The header is late, or it is judged as if the close
       had not happened (an orphan in trigger-driven mode). A test must
       accept both.
   * - One port sending the same event twice
     - The second fragment is a duplicate, dropped and counted.
   * - Two headers beyond the window from two ports, with words 2 closer
       together than the bound of an open
     - The order is free. The one judged first is out of window and becomes
       the candidate. The other confirms it if their IDs differ by at most
       ``ID_WINDOW``, and is otherwise out of window too.
   * - Two headers waiting for agreement from two ports
     - The one judged first becomes the candidate. The other is judged and
       sets the newest ID if their IDs differ by at most ``ID_WINDOW``, and
       otherwise replaces the candidate.
   * - A copy finishing in the cycle in which its primary starts
     - The copy counts as finishing after the primary started. The primary
       keeps its cells, and they are freed after both are done.
   * - A copy and its primary finishing in the same cycle
     - The cells are freed after both, as for any other order.
   * - Two events chosen for a copy in the same cycle
     - Judged one after the other in a free order, each against the queue
       places and charge room the other left.
   * - Arm or disarm write in the cycle of a match
     - The match is judged on the arming before the write. A freeze or miss
       then happens as usual, and the write sets the arming from the next
       cycle: ``ARM`` leaves the spy armed (a frozen spy matches again after
       its release), ``DISARM`` leaves it disarmed.
   * - ``SPY_MATCH`` or ``MODE`` written while armed
     - The match uses the new values from the cycle after the write.
   * - Release write and the end of the frozen event's send in the same
       cycle, or in either order
     - The cells are freed after both, and the charge returns then.
   * - Spy descriptor or data read set up in the cycle after a release
       write, or later while the cells are freed
     - No event is frozen, so the read ends with ``pslverr_o`` and reads
       zero, whatever step it has reached.
   * - Release write or spy read that meets a freeze
     - Judged on ``FROZEN`` as a read of ``SPY_STATUS`` in its place would
       return it, which is the state before the freeze until ``FROZEN``
       reads set: the release is ignored and the new event stays frozen, and
       the read ends with ``pslverr_o``.
   * - A match and copies chosen in the same cycle
     - Each charge is judged as described in `Spy charge`_, and all of them
       fit together.
   * - Reset while an event is frozen or the spy is armed
     - The freeze ends and the spy is disarmed, with the rest of the block.
       ``SPY_CHARGED`` is zero and every cell is free after the reset. An
       access in the first cycle after the reset (see `Reset`_) sees the
       reset values.
   * - Reset while copies wait or cells are kept for them
     - Everything is cleared with the rest of the block. ``MON_CHARGED`` is
       zero and every cell is free after the reset.
   * - Shadowed write and traffic in the same cycle
     - See `Registers`_. The transfer uses the old configuration.
   * - Statistics clear and increment in the same cycle
     - The clear wins.
   * - Interrupt cause raised in the same cycle as a write that clears it
     - The cause stays set (see ``IRQ_STATUS``).
   * - Error record arriving while the queue is full
     - The record is lost and counted in ``ERR_RECORDS_LOST``.

Reset
-----

While ``rst_ni`` is low, every ``frag_tready_o``, ``trig_tready_o``,
``evt_tvalid_o``, ``pready_o`` and ``irq_o`` is low and ``busy_o`` is high.
The release of ``rst_ni`` is synchronized inside the block, so these outputs
leave their reset state at the second rising edge of ``clk_i`` after
``rst_ni`` rises. From the cycle that begins at that edge the block takes a
transfer on every port, and a fragment, an accept or an APB access offered in
that first cycle is accepted. Reset clears every event, cell, statistic and
error record, ends a freeze, clears the watermarks, and returns the registers
to their reset values. No memory content is relied on across reset.

The block has one clock domain, so ``rst_ni`` is its only reset and always
resets the whole block. A transfer in progress when ``rst_ni`` falls is lost
with the event it belongs to. A fragment source must start again with a
header after reset, and words of a fragment that was cut by the reset are
parsed as a new header and dropped as a framing error. An event output that
was cut stops without its trailer beat, and the receiver must discard the
partial event.

Build sizes
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Size
     - Full
     - Reduced
     - Formal
   * - Fragment ports
     - 16
     - 4
     - 4
   * - Cells of 64 bytes
     - 32,768
     - 1,024
     - 32
   * - Events in flight
     - 512
     - 64
     - 8
   * - Table sets x ways + overflow entries
     - 128 x 4 + 8
     - 16 x 4 + 8
     - 2 x 4 + 2
   * - Out-of-order places
     - 8
     - 8
     - 2
   * - Monitor queue places
     - 16
     - 2
     - 2

Port masks keep 16 bits in every register and record. Bits of ports the build
does not have read as zero, and so do the statistics of those ports, without
an error. Register fields that hold a count of cells, handles or table
entries are as wide as the full build needs.

Window capture and window memory
================================

Each of the 32 channelizer slots can hold one window at a time. A window
takes a run of the slot's decimated samples, writes them into a buffer of the
window memory and then closes, which sends a close event to the correlator
(slots 0 to 23) or to the scheduler (slots 24 to 31). Slot *n* of a tracking
channel is channel *n*, and its buffer is buffer *n*. The acquisition slots
write into snapshot buffers that the scheduler reserves from the buffer pool.
The window memory holds all 88 buffers in one single-port SRAM, which the
capture, the correlator and the acquisition engine share.

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - Stream
     - Flow control
     - Content
   * - ``trk_open``, ``acq_open``
     - valid/ready
     - ``window_desc_t`` of a window to arm
   * - ``abort_valid_i``, ``abort_slot_i``
     - always accepted
     - Slot whose armed window closes at once, from the abort merge
   * - ``dec_valid_i``, ``dec_i``
     - always accepted
     - One ``dec_sample_t`` per lane and cycle at most
   * - ``slot_settled_i``
     - level
     - Settled flag of every slot
   * - ``wr``
     - valid/ready
     - Capture write of one word
   * - ``trk_close``, ``snap_close``
     - valid/ready
     - ``close_event_t`` of a closed window
   * - ``corr_rd``, ``eng_rd``
     - valid/ready, then data valid
     - Read of one word
   * - ``reserve``
     - request, then done
     - Reservation of 1 to 4 pool buffers
   * - ``free_valid_i``, ``free_buffer_i``
     - always accepted
     - Pool buffer to release

Every valid/ready request holds its valid and payload until it is accepted.

Opening a window
----------------

You open a window by presenting a ``window_desc_t`` on ``trk_open`` (slots 0
to 23) or ``acq_open`` (slots 24 to 31). The open is accepted when the slot
has no armed window and no close event that has not yet left on its close
stream. ``trk_open_ready_o`` and ``acq_open_ready_o`` depend on the ``slot``
field of the presented descriptor. Both are low in reset and in the first
cycle after it. A slot becomes free in the cycle after its close event is
accepted.

The capture uses these descriptor fields. Every other field is carried
unchanged into the close event.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Use
   * - ``slot``
     - Slot that captures the window
   * - ``kind``
     - ``WIN_TRACK`` and ``WIN_SNAPSHOT`` write their samples,
       ``WIN_EMPTY`` only counts them
   * - ``buffer``
     - Buffer written, 0 to 87
   * - ``start``
     - Sample time at which capture may begin
   * - ``length``
     - Number of decimated samples, 1 to 392 for a window that writes and 1
       to 511 for ``WIN_EMPTY``

Capture
-------

A window begins at the first decimated sample of its slot that is delivered
in the cycle of the open or later and whose ``stamp`` has reached ``start``.
A time *a* has reached *b* when (*a* - *b*) mod 2\ :sup:`48` is below
2\ :sup:`47`.
That sample is sample 0 of the window, and every later output of the slot is
taken until sample ``length - 1``. Samples are never skipped.

Sample *k* goes to word ``buffer * 196 + k / 2`` (integer division) of the
window memory. Every 64-bit word holds two samples.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Bits
     - Content
   * - 15:0
     - I of sample 2\ *j*
   * - 31:16
     - Q of sample 2\ *j*
   * - 47:32
     - I of sample 2\ *j* + 1
   * - 63:48
     - Q of sample 2\ *j* + 1

A word is written when its odd sample is taken. When ``length`` is odd, the
last word is written when the last sample is taken, with bits 63:32 zero. The
words of a window are written in increasing address order. Words past the
window's end keep their old contents.

Close events
------------

The window closes when sample ``length - 1`` is taken. Its close event holds
the descriptor and these fields.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - ``first_time``
     - ``stamp`` of sample 0
   * - ``nco``
     - ``nco`` of sample 0
   * - ``close_time``
     - ``nco.sample_time`` of sample ``length - 1``, the input sample that
       completed the last decimated output
   * - ``unsettled``
     - ``slot_settled_i`` of the slot was low in the cycle that sample 0 was
       delivered
   * - ``aborted``
     - The window was aborted

Close order
~~~~~~~~~~~

Close events of slots 0 to 23 leave on ``trk_close`` in order of
``close_time``. Events with equal ``close_time`` leave in channel order, lowest
first. This holds whatever the cycle order in which the two lanes deliver the
outputs of one input sample. Close events of slots 24 to 31 leave on
``snap_close`` by the same rule, with slot order among equal close times. Two
close times are ordered by their modular difference, as above.

To apply the rule, the capture holds a close at time *T* until it knows that no
other close at or before *T* can still arrive. Slots 0 to 15 run on lane 0 and
slots 16 to 31 on lane 1. Because each lane delivers its outputs in order of
completing sample, a lane is known to be past *T* once it has delivered an
output whose ``nco.sample_time`` is after *T*. A tracking close leaves once
both lanes are past its close time, or once the other lane holds a later
close. A snapshot close leaves once lane 1 is past its close time. Every slot
decimates all the time, so a close normally waits less than 256 input
samples. Note that while the input stream is stopped, closes wait for it to
resume.

A close event leaves only after every word of its window has been written
to the memory, so the correlator can read the window as soon as it has the
event.

Every slot has at most one undelivered close, so the tracking stream never
holds more than 24 events and the snapshot stream never more than 8. A slot
whose close is waiting refuses a new open until the event has left.

Aborts
~~~~~~

``abort_valid_i`` is always accepted. It closes the armed window of
``abort_slot_i`` at once, with ``aborted`` set. Outputs of the slot delivered
before the abort cycle are taken as usual, and those delivered in the abort
cycle or later are not. The ``close_time`` is the ``nco.sample_time`` of the
latest output that the slot's lane delivered before the abort cycle (0 if the
lane has delivered nothing since reset), and the event then takes its place
in the close order like any other. A window aborted before sample 0 has
``first_time``, ``nco`` and ``unsettled`` zero. An abort of a slot without an
armed window is ignored, as is an abort in the cycle that a window of the
slot is opened.

Abort merge
~~~~~~~~~~~

The tracking bank aborts windows of slots 0 to 23 and the scheduler those of
slots 24 to 31. The abort merge (``ctr_abort_merge``) puts both onto
``abort_valid_i`` and ``abort_slot_i``, tracking aborts first.

.. list-table::
   :header-rows: 1
   :widths: 40 8 52

   * - Port
     - Dir
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock and active-low asynchronous reset
   * - ``trk_abort_valid_i``, ``trk_abort_slot_i``
     - in
     - Tracking bank's abort, always passed on in the same cycle
   * - ``acq_abort_valid_i``, ``acq_abort_slot_i``
     - in
     - Scheduler's abort of an acquisition slot (slot at least
       ``FIRST_ACQ_SLOT``)
   * - ``acq_open_valid_i``, ``acq_open_ready_i``, ``acq_open_slot_i``
     - in
     - Scheduler's open of an acquisition window on ``acq_open``, taken when
       valid and ready
   * - ``abort_valid_o``, ``abort_slot_o``
     - out
     - Abort to the window capture

The outputs are combinational from the inputs and the held flags, with no
added cycle. The merge behaves as follows.

* A tracking abort (``trk_abort_valid_i``) is passed on in the same cycle:
  ``abort_valid_o`` = 1 and ``abort_slot_o`` = ``trk_abort_slot_i``.
* The merge keeps one held flag per acquisition slot (``NUM_ACQ_SLOTS``
  flags, slot index = slot - ``FIRST_ACQ_SLOT``), reset to 0.
* In each cycle the wanted set is the held flags, plus the slot of
  ``acq_abort_slot_i`` if ``acq_abort_valid_i`` is high, minus the slot
  opened in this cycle. An open taken in the cycle (``acq_open_valid_i`` and
  ``acq_open_ready_i``) clears the flag of ``acq_open_slot_i``, also for an
  abort of that slot that arrives in the same cycle.
* Without a tracking abort, the lowest wanted slot is sent:
  ``abort_valid_o`` = 1, ``abort_slot_o`` = ``FIRST_ACQ_SLOT`` + lowest
  wanted index, and its flag is not held on. With a tracking abort, no
  acquisition abort is sent in that cycle.
* The held flags of the next cycle are the wanted set minus the slot sent.
* ``abort_valid_o`` = ``trk_abort_valid_i`` or some slot wanted.

A held abort is dropped when its slot opens a new window, because the old
window has closed by then and a late abort would close the new one.
Assertions in the module check that a tracking abort passes unchanged, that
scheduler aborts and opens name acquisition slots only, and that a held flag
is served within ``ABORT_HOLD_MAX`` = ``NUM_CHANNELS`` + 2 ×
``NUM_ACQ_SLOTS`` (40) cycles.

Unsettled windows
~~~~~~~~~~~~~~~~~

The channelizer holds ``slot_settled_o`` low after a change of decimation
until the slot's filters are refilled. A window whose sample 0 arrives while
the slot is unsettled is captured as usual and closes with ``unsettled`` set,
and the correlator answers it without reading its samples.

Capture writes
~~~~~~~~~~~~~~

Each lane passes its words through a 16-word FIFO to the window memory's
capture port, and the two FIFOs are served alternately. In the worst case all
32 slots complete a word from the same input sample. The capture port is
never refused, so the FIFOs drain at one word a cycle and never fill.

Window memory
-------------

The memory holds 17,248 words of 64 bits (88 buffers of 196 words). It is
built from nine banks of 2,048 words, the last of 864 words, behind the
single-port RAM wrapper. It has one capture write port and two read ports.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Priority
     - Ready
   * - ``wr_valid_i``, ``wr_addr_i``, ``wr_data_i``
     - 1
     - High except in reset and in the first cycle after it
   * - ``corr_rd_valid_i``, ``corr_rd_addr_i``
     - 2
     - Low in a cycle with a capture write request
   * - ``eng_rd_valid_i``, ``eng_rd_addr_i``
     - 3
     - Low in a cycle with a capture write or correlator read request

At most one request is served per cycle. A read accepted in cycle *c*
returns its word on ``corr_rd_data_o`` or ``eng_rd_data_o`` with the matching
``rd_data_valid`` high in cycle *c* + 2. Reads of one port therefore return in
request order, one word per cycle at most. A read returns the word as written
by every write accepted before it. Addresses must be below 17,248, and an
assertion flags any other.

Buffer pool
-----------

Buffers 24 to 87 form the snapshot pool. The pool keeps a free bitmap, the
owner of every allocated buffer and the number of buffers in use by each
client (``in_use_o``). Reset frees every buffer.

Reservations
~~~~~~~~~~~~

A reservation asks for ``reserve_count_i`` buffers (1 to 4, or exactly 1 with
the ramp combine built out) for ``reserve_client_i``. You assert
``reserve_valid_i`` for one cycle, and you may make the next request in the
cycle of ``reserve_done_o`` or later. A request made earlier is ignored, and an
assertion flags it.

For a request in cycle *c*, ``reserve_done_o`` is high in cycle *c* + 5 with
the outcome. The request is granted when both hold:

* the free bitmap of cycle *c* + 1 has at least ``reserve_count_i`` free
  buffers, and
* the client's buffers in use plus ``reserve_count_i`` do not exceed its
  quota, both taken in cycle *c* + 4.

Otherwise it is refused, and nothing changes. A grant takes the lowest
numbered buffers free in cycle *c* + 1 and returns them in increasing order
in ``reserve_buffers_o[0]`` upward. Entries past the count, and all entries
of a refusal, are zero. The grant takes effect in cycle *c* + 4, so
``in_use_o`` shows it from cycle *c* + 5. A count of 0, or above the build's
limit, is refused.

Frees
~~~~~

A free returns one buffer a cycle (``free_valid_i``, ``free_buffer_i``). It
credits the client that reserved the buffer, whoever asks for the free, and
``in_use_o`` shows it in the next cycle. A buffer freed in cycle *c* can be
granted to a request made in cycle *c* or later. A free of a buffer that is
not allocated, or outside 24 to 87, changes nothing and is flagged by an
assertion.

Architecture
============

Cetara-NAV runs on one clock, ``clk_i`` at 450 MHz, with one asynchronous
active-low reset, ``rst_ni``. One input sample arrives every 16 cycles
(28.125 MS/s). Time inside the block is counted in input samples. The input
sample with index *t* is the *t*-th sample accepted on the stream since reset,
counting from 0, and every timestamp, window start, close time and update
epoch is such an index, modulo 2\ :sup:`48`. Two sample times are compared by
their modular difference, so the counter may wrap.

Data flow
---------

.. code-block:: text

   AXIS I/Q -> ingest -> channelizer (2 lanes x 16 slots) -> window capture -> window memory
                              ^ NCO updates                     |    |             |       |
                              |                                 |    v             v       v
   APB -> registers <-> scheduler (slots, buffers, jobs)        | window queue  correlator  engine
                              |      ^                          |    |             |       |
                              v      |                          v    v             |       | peaks
                           tracking bank <--------- results in close order <-------+-------+
                              |
                              v
                        measurement DMA -> AXI4 write master -> four client rings

Every window of every enabled channel yields exactly one 32-byte record, in
window order, in the ring of the client that owned the channel when the
window opened.

Units
-----

The top level (``ctr_top``) holds these units and the wiring between them.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``ctr_ingest``
     - Ingest FIFO, stream flow control, sample counter, 16-cycle frame
   * - ``ctr_channelizer``
     - 32 slots of NCO, CIC and compensating FIR on two lanes
   * - ``ctr_wcapture``
     - Per-slot windows, writes into the window memory, close events
   * - ``ctr_wmem``
     - Window memory SRAM and its port arbiter
   * - ``ctr_bufpool``
     - Snapshot buffer pool with per-client quotas
   * - ``ctr_abort_merge``
     - Merge of the tracking and scheduler window aborts
   * - ``ctr_correlator``
     - Fine correlation of tracking windows and verification jobs
   * - ``ctr_track``
     - Tracking bank, predictor, windows, NCO updates, records
   * - ``ctr_acq_engine``
     - Map pipeline, ramp combine, CA-CFAR, peak list
   * - ``ctr_scheduler``
     - Acquisition slots, snapshot captures, job queues, verification
   * - ``ctr_dma``
     - Record queues, AXI4 write master, client rings
   * - ``ctr_regs``
     - APB pages, configuration, interrupts, PPS latch

Unit boundaries
---------------

Every stream between units is a valid/ready handshake unless it is marked as
always accepted. A valid is held with its payload until ready. Struct types
are those of ``ctr_pkg``.

Time base
~~~~~~~~~

``ctr_ingest`` keeps a free-running 4-bit frame phase. At frame phase 0, if
its FIFO holds a sample, it pops the sample and asserts ``frame_valid_o`` for
that one cycle with the sample and its index on ``frame_time_o``. Between
frames ``frame_time_o`` holds the index of the latest sample that entered the
channelizer. This is the block's present time (``now``) for every decision
that compares with a sample time. ``sample_count_o`` counts accepted stream
transfers and feeds the sample counter and PPS latch registers.

NCO updates
~~~~~~~~~~~

An ``nco_update_t`` is always accepted. It replaces any update still pending
on its slot and is applied when the slot mixes input sample ``epoch``. The
tracking bank drives slots 0 to 23 and the scheduler slots 24 to 31, on
separate ports. A change of ``decim`` flushes the slot's CIC and FIR, and
``slot_settled_o`` for that slot is low until the flushed state has been
refilled.

Decimated samples
~~~~~~~~~~~~~~~~~

Each lane delivers at most one ``dec_sample_t`` per cycle, always accepted.
``stamp`` is the compensated timestamp (the input sample index of the instant
the decimated sample represents). ``nco`` is the NCO state that mixed the
input sample that completed the CIC output (``nco.sample_time``). Outputs are
delivered a fixed number of samples after their completing input sample, so
they arrive in order of completing sample.

Windows
~~~~~~~

A ``window_desc_t`` arms one window on its slot. The tracking bank opens the
windows of slots 0 to 23 and the scheduler those of slots 24 to 31. Open is
accepted only when the slot has no armed window and no undelivered close.
Capture begins at the first decimated sample whose ``stamp`` has reached
``start``, and that sample is index 0 of the window. Sample *k* of a
``WIN_TRACK`` or ``WIN_SNAPSHOT`` window is written to word
``buffer * 196 + k / 2`` of the window memory, even *k* in bits 31:0 and odd
*k* in bits 63:32, with I in the low half of each sample. A ``WIN_EMPTY``
window counts its samples and writes nothing. The window closes when sample
``length - 1`` is taken. ``first_time`` is the stamp of sample 0 and
``nco`` is the NCO latch of sample 0. ``close_time`` is ``nco.sample_time`` of
the last sample. ``unsettled`` is set when the slot was not settled at
sample 0. An abort closes the slot's armed window at once with ``aborted``
set. The tracking bank aborts slots 0 to 23 and the scheduler slots 24 to
31, and ``ctr_abort_merge`` passes both to the capture. A tracking abort
passes in its own cycle. A scheduler abort that meets one is held for its
slot and sent in a later cycle without a tracking abort, unless the slot
opens a new window first.

Close events of slots 0 to 23 leave on the tracking stream in order of
``close_time``, and in channel order among equal close times. Snapshot closes
leave on the snapshot stream in the same order.

Window memory
~~~~~~~~~~~~~

One single-port SRAM of 17,248 words of 64 bits serves three requesters in
fixed priority: capture writes, correlator reads, engine reads. A read
request is accepted when its ready is high, and its data returns with
``rd_data_valid`` a fixed number of cycles later, in request order.

Buffer pool
~~~~~~~~~~~

A reservation asks for 1 to 4 pool buffers for one client. It is granted
whole, or refused, within a few cycles, and ``reserve_done_o`` pulses with the
outcome. A grant takes the lowest free buffers. It is refused when fewer are
free or the client's buffers in use plus the count would exceed its quota.
A free always credits the client that reserved the buffer.

Correlator
~~~~~~~~~~

A tracking job comes from the window queue and a verification job from the
scheduler. A verification job is started only when no tracking job waits.
Results of tracking jobs leave in job order on the tracking result stream,
and results of verification jobs on their own stream. Jobs of kind
``WIN_EMPTY``, aborted or unsettled windows are answered without memory reads
with ``CORR_EMPTY``, ``CORR_ABORTED`` or ``CORR_UNSETTLED``.

Tracking bank
~~~~~~~~~~~~~

The bank accepts correlator results in order and hand-offs from the
scheduler. For each result it asserts ``cfg_epoch_valid_o`` for the channel.
The registers make a pending shadow configuration active on the next edge, and
the bank reads the channel's configuration no earlier than the second cycle
after ``cfg_epoch_valid_o``. ``cfg_pending_i`` tells the bank that a new
configuration is taking effect. The bank writes the record (always accepted by
the DMA), opens the channel's next window, and sends the NCO update for the
update epoch. Windows of acquiring channels are also offered to the scheduler
on ``acq_window``, which is always accepted.

Acquisition
~~~~~~~~~~~

The scheduler captures snapshots of acquiring channels on the acquisition
slots, forms jobs of 1 to 4 snapshots, sends them to the engine, sends the
engine's strongest peaks to the correlator for verification, and hands the
first verified peak to the tracking bank. Every job carries its channel's
generation, and the scheduler and tracking bank discard work whose generation
no longer matches.

Records
~~~~~~~

``record_valid_i`` of the DMA is always accepted. A record is queued for its
client, or dropped and counted when the client's queue is full, its ring is
full, disabled, or stopped by a bus error. The DMA shows on
``record_queued_o`` which channels have a record in each client's queue. The
tracking bank holds a channel's next window that cannot settle while the
channel has a record in its owner's queue, for at most ``HOLD_MAX`` passes,
and stops a channel with a window outstanding only when that record has left
or ``RECORD_WAIT`` cycles after it (see "Windows that cannot settle" and "Enable and
disable" in the tracking chapter).

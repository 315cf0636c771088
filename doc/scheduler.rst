Scheduler
=========

The scheduler turns the windows of acquiring channels into acquisition jobs.
It lends the eight acquisition slots (24 to 31) to snapshot captures,
reserves snapshot buffers in the buffer pool, queues finished collections per
client, dispatches them to the acquisition engine, verifies the engine's
peaks on the correlator and hands the first good peak to the tracking bank.
Every decision is taken by one sequential control path per stage, so the
order of events below is exact.

In this chapter *R* is the channel's decimation ratio, *G* the guard rows
(``ctr_pkg::guard_rows(R)`` in the default build and 0 without the ramp
combine) and *B* the bursts of a job (``ACQ[2:0]``, always 1 without the ramp
combine).

Job states
----------

Each channel has at most one job at a time. Its state is one of the
following.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Meaning
   * - Idle
     - No job. The channel's next acquisition window starts a collection.
   * - Collecting
     - *B* buffers are reserved and snapshots are being captured.
   * - Queued
     - All *B* snapshots are in and the job waits in its client's queue.
   * - Running
     - The job has been given to the acquisition engine.
   * - Verifying
     - The engine's result is being checked peak by peak on the correlator.

A job carries the client and generation of the window that started it. The
client is the one whose buffers it holds, and freeing a buffer always credits
that client.

Windows and collections
-----------------------

The tracking bank offers every window of an acquiring channel on
``acq_window``, with the search centre frequency and rate centre words valid
at the window's ``start``. The scheduler accepts every offer into an
eight-entry queue and takes the offers one at a time, in arrival order. An
offer that finds the queue full is skipped and counted. Snapshot closes are
taken one at a time as well, and a waiting close is always taken before the
next offer.

An offer is ignored when its generation differs from the channel's present
generation, or when the channel's job is queued, running or verifying.

When the channel is idle, the scheduler asks the buffer pool for *B* buffers
for the window's client in one request. If the pool refuses, the window is
skipped and the channel stays idle, so a quota never fills with partial
jobs. If the pool grants, the job enters the collecting state with the
granted buffers in the order the pool returns them (buffer *k* holds burst
*k*), and the same window is captured as burst 0.

A collecting job whose generation differs from the offer's generation is
stale. If none of its captures is open, its buffers are freed and the offer
is treated as for an idle channel. Otherwise the offer is skipped and
counted. A collecting job is also cancelled, with its buffers freed, as soon
as its channel's generation changes and none of its captures is open, so a
disabled or reassigned channel never keeps buffers.

Snapshot capture
----------------

A collecting job captures burst *k* from an offer whose ``start`` is *S*.
When *k* is above 0 and the offer of the job's last kept snapshot started
more than 28,125,000 input samples (1 s) before *S*, the collection restarts
from burst 0 with the same buffers. The difference is taken modulo 2\ :sup:`48`
and compared unsigned.

The snapshot window and the slot's NCO update are derived as follows.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Quantity
     - Value
   * - Snapshot start
     - *S* - *G* × *R*, modulo 2\ :sup:`48`
   * - Snapshot length
     - 64 + 2\ *G* + 255 decimated samples
   * - Update epoch *E*
     - snapshot start - 20 × *R*
   * - NCO frequency
     - ``centre_freq`` + floor(``centre_rate`` × (*E* - *S*) / 2\ :sup:`32`),
       wrapped to 32 bits. *E* - *S* is negative.
   * - NCO rate
     - ``centre_rate``
   * - NCO ``decim``
     - *R*

The 20 *R* input samples between the epoch and the snapshot start let the
CIC and FIR fill with samples mixed at the new frequency before the first
snapshot sample.

The window descriptor has kind ``WIN_SNAPSHOT``, the borrowed slot, the
channel, the job's client and generation, the offer's ``seq``, buffer *k* of
the job, burst *k*, and the offer's correlation settings with ``offsets``
set to 64.

The slot is the lowest-numbered free acquisition slot, and it is borrowed
only while the client holds fewer slots than its ``SLOT_QUOTA``. A slot is
free from the moment its snapshot close is accepted. In the cycle in which
the NCO update would be sent, the scheduler checks the epoch. If the present
time has reached *E* (``time_reached(now, E)``), the capture is skipped.
Otherwise the update is sent in that cycle and the window is opened after it.

A capture that finds no slot or a passed epoch is skipped and counted, and
the job stays at burst *k* for the channel's next window. While a job's
capture is open, further offers of that channel are skipped and counted.

Snapshot closes
---------------

Each snapshot close frees its slot. A close with ``aborted`` or
``unsettled`` set does not count, and the job captures burst *k* again at the
channel's next window. Otherwise the scheduler keeps the close's
``first_time`` for burst *k*. After burst *B* - 1 it also keeps the whole
close event, and the job enters the queued state and joins the tail of its
client's queue.

Skips are counted per client in a counter inside the scheduler. The counter
is not visible in the register map.

Dispatch
--------

When the engine is free, the scheduler serves the four client queues round
robin, starting with the client after the one served last and skipping empty
queues. It takes the oldest job of the chosen queue. If the job's generation
differs from the channel's present generation, the job is discarded, its
buffers are freed and no result is reported. Otherwise it is sent to the
engine with these fields.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``channel``, ``client``, ``generation``
     - Those of the job
   * - ``bursts``
     - *B*
   * - ``buffer[k]``
     - Buffer of burst *k*, zero for *k* ≥ *B*
   * - ``first_time[k]``
     - ``first_time`` of the snapshot of burst *k*, zero for *k* ≥ *B*
   * - ``last_nco``, ``last_close``
     - ``nco`` and ``close_time`` of the snapshot of burst *B* - 1
   * - ``cfg``
     - Correlation settings of that snapshot (``offsets`` is 64)
   * - ``guard_rows``
     - *G*
   * - ``centre_freq``, ``centre_rate``
     - Search centre and rate centre of the offer of burst *B* - 1
   * - ``hypotheses``, ``cfar``, ``verify_count``
     - The channel's active ``ACQ`` and ``CFAR_THRESHOLD`` settings at dispatch

Verification and hand-off
-------------------------

The scheduler takes one engine result at a time and holds the engine's
result stream until the result has been reported. It checks the first
min(``verify_count``, ``count``) peaks in the order of the peak list, which
is strongest first. Before each check, and again before a hand-off, it
compares the job's generation with the channel's present generation. A
mismatch ends the job at once with ``found`` = 0.

A check is one correlator verification job with ``close`` set to the kept
close event of burst *B* - 1, ``verify`` = 1, ``bin`` set to the peak's bin
and ``first_row`` = *G*. The first peak whose result has status ``CORR_OK``
and ``cn0`` at least the channel's active ``LOCK`` threshold is handed to the
tracking bank with these values.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``channel``, ``generation``
     - Those of the job
   * - ``handoff_time``
     - Present time in the cycle before the hand-off is first offered
   * - ``toa``
     - ``toa`` of the verification result
   * - ``freq``
     - ``close.nco.freq`` + ``resid_freq`` of the verification result, wrapped
       to 32 bits
   * - ``rate``
     - ``centre_rate`` + (hypothesis - 8) × 1,166,016, wrapped to 32 bits.
       1,166,016 rate LSBs are 50 Hz/s (2\ :sup:`64` / *fs*\ :sup:`2` LSBs per
       Hz/s, rounded).
   * - ``cn0``
     - ``cn0`` of the verification result

The tracking bank answers every hand-off with an acknowledgement. The result
is found when the bank accepts it, and the acknowledgement's sequence number
is reported. When no peak passes, when the bank refuses the hand-off, or when
the generation no longer matches, the result is reported with ``found`` = 0.

Release and report
------------------

At the end of verification the job's *B* buffers are freed, one per cycle in
burst order, the channel returns to idle and one report is sent to the
registers of the job's client.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``client``, ``channel``, ``generation``
     - Those of the job
   * - ``found``
     - 1 when the tracking bank accepted the hand-off
   * - ``handoff_seq``
     - Sequence number from the acknowledgement, zero when not found
   * - ``cn0``
     - ``cn0`` of the handed-off peak, zero when not found
   * - ``count``, ``peaks``
     - The engine's peak count and peak list

A job discarded at dispatch and a collection cancelled for a stale generation
produce no report.

Without the ramp combine
------------------------

With ``COMBINE_EN`` = 0 every job has one burst and *G* is 0, so a snapshot
is 319 samples long, starts at the window's own start and is dispatched as
soon as it closes.

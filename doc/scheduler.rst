Scheduler
=========

The scheduler turns the windows of acquiring channels into acquisition jobs
and shares the acquisition engine among the four clients. It lends the eight
acquisition slots (24 to 31) to snapshot collections, reserves snapshot
buffers in the buffer pool, queues finished collections and searches over
retained snapshot sets per client, dispatches them to the engine by weighted
deficit round robin, verifies the engine's peaks on the correlator while no
tracking window waits, and hands the first good peak to the tracking bank.
Every decision is taken by one sequential control path per stage, so the
order of events below is exact.

In this chapter *R* is the channel's decimation ratio, *G* the guard rows
(``ctr_pkg::guard_rows(R)`` in both builds) and *B* the bursts of a job
(``ACQ[2:0]``, always 1 without the ramp combine).

Job states
----------

Each channel has at most one capture job at a time. Its state is one of the
following.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Meaning
   * - Idle
     - No job. The channel's next acquisition window can start a collection.
   * - Collecting
     - *B* buffers and one acquisition slot are reserved and snapshots are
       being captured.
   * - Queued
     - All *B* snapshots are in and the job waits in its client's queue.
   * - Running
     - The job has been given to the acquisition engine.
   * - Verifying
     - The engine's result is being checked peak by peak on the correlator.

A job carries the client and generation of the window that started it. The
client is the one whose buffers it holds, and freeing a buffer always credits
that client. Searches over retained sets are separate jobs and never change a
channel's job state.

Windows and collections
-----------------------

The tracking bank offers every window of an acquiring channel on
``acq_window``, with the search centre frequency and rate centre words valid
at the window's ``start``. The scheduler accepts every offer into a 24-entry
queue and takes the offers one at a time, in arrival order. Snapshot closes
are taken one at a time as well, and a waiting close is always taken before
the next offer.

The queue has an entry for every channel, and a channel offers its next
window only after its previous window has closed, which is far longer than
the queue takes to drain (see `Skipped offers`_). So the queue fills only
when channels are disabled and enabled again while their earlier offers
still wait. An offer that arrives while the queue holds 24 offers is
refused, even in a cycle in which the head is taken, because the queue's
ready depends on its count alone. The refused offer is skipped and counted
for its ``window.client``, whatever its generation. Its channel becomes a
waiting channel as described below only if, in the cycle after the offer
arrived, the offer's generation is still the channel's present generation.
An offer that is already in the queue when its channel's generation
changes keeps its entry and is ignored when it is taken, so a generation
change never empties the queue by itself.

An offer and a close can arrive in the same cycle. Both are accepted, and
the close is taken first. An offer of the closing capture's channel that
reaches the head of the queue later therefore finds the capture closed and
is decided at once. If the offer is being decided when the close arrives,
the close waits, and the offer is held as described in `Held continuations`_
and decided when the close is taken. Either way the same window is
captured.

An offer is ignored when it is of an old generation (see `Generations`_), or
when the channel's job is queued, running or verifying.

A collection reserves everything it needs before it starts, so a quota never
fills with partial jobs. When the channel is idle, the offer starts a
collection only if all of the following hold.

#. An acquisition slot is free.
#. The client holds fewer slots than its ``SLOT_QUOTA``.
#. No other channel of the same client that is waiting for a collection has
   waited longer (see below).
#. The buffer pool grants *B* buffers for the window's client in one request.

The slot is the lowest-numbered free one. The collection keeps it for all of
its windows, from the grant until its last snapshot closes, so the slot time
of every window of the collection is reserved before the first capture. If
any condition fails, the window is skipped and counted, and the channel
becomes a waiting channel of its client unless it already is one.

A channel also becomes a waiting channel when an offer of its present
generation finds the offer queue full, or finds a collection of an older
generation with a capture still open, while its job is idle or is such an
older collection. An overflowed channel starts waiting two cycles after its
offer arrived, behind every channel that is already waiting. A channel whose
job is queued, running or verifying never waits.

A waiting channel keeps its place until it starts a collection or its
generation changes, and a further skipped offer of a waiting channel leaves
its place unchanged. A wait is recorded one cycle after the decision that
started it, or two cycles after the overflowed offer arrived. Among the
waiting channels of one client, the one whose wait was recorded first is
served first. At most one wait of each kind can be recorded in a cycle, and
when a decision and an overflow record waits of two channels in the same
cycle, the channel of the decision goes first. When both are of the same
channel, the wait is recorded once, at the place of the decision. A channel
that stops waiting, because it started a collection or its generation
changed, loses its place, and if it waits again it goes behind every
waiting channel of its client. The scheduler sees a generation change one
cycle late, so in that cycle the channel still counts as waiting. A channel
that is not waiting (for example one whose job has just finished) goes
behind every waiting channel of its client. So channels searching for absent satellites cannot keep another
channel of the same client from ever acquiring. For example, with a slot quota
of 2 and three channels whose windows start 0.1 ms apart, the third channel
gets a slot as soon as one of the first two finishes its collection, and the
channel that finished waits for the next free slot.

When the pool grants, the job enters the collecting state with the granted
buffers in the order the pool returns them (buffer *k* holds burst *k*), and
the same window is captured as burst 0.

A collecting job of an old generation is stale. If none of its captures is
open, its buffers and slot are freed and the offer is then treated as for an
idle channel. Otherwise the offer is skipped
and counted. A collecting job is also cancelled, with its buffers and slot
freed, as soon as its channel's generation changes and none of its captures
is open, so a disabled or reassigned channel never keeps buffers.

A snapshot window is armed well before its start, so an open capture could
hold a stale collection for a whole window. To avoid this, the scheduler
aborts the armed snapshot window on the collection's slot when the generation
changes. The close then returns with ``aborted`` set, and the collection is
cancelled. Each channel is checked once every 24 cycles, and the abort is
sent again at each check until the close returns. No abort is sent in the
cycle in which the window opens, because the window capture ignores it there.

The scheduler's aborts share the window capture's abort input with the
tracking bank, whose aborts go first. A scheduler abort that meets a tracking
abort is held at the top level, one flag for each acquisition slot, and is
sent in the next cycle without a tracking abort, lowest slot first. A held
abort is dropped when its slot opens a window, because the slot's old window
has closed by then. A held abort must be sent or dropped within 40 cycles
(24 for a run of tracking aborts, one for each channel, and two for each
other acquisition slot), and an assertion at the top level checks this
bound. The held abort only delays the close, and no buffer is at risk,
because the collection frees its buffers only after the close returns, and
the close leaves the window capture only after every word of the window is
written.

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

The window descriptor has kind ``WIN_SNAPSHOT``, the collection's slot, the
channel, the job's client and generation, the offer's ``seq``, buffer *k* of
the job, burst *k*, and the offer's correlation settings with ``offsets``
set to 64.

In the cycle in which the NCO update would be sent, the scheduler checks the
epoch. If the present time has reached *E* (``time_reached(now, E)``), the
capture is skipped and counted, and the job stays at burst *k* for the
channel's next window. Otherwise the update is sent in that cycle and the
window is opened after it.

The tracking bank offers a window only when the epoch of its snapshot is at
least ``OFFER_MARGIN`` samples (512 cycles) after the epoch of the bank's
own update, and the offer leaves the bank with that update. The offer
therefore reaches the scheduler at least 14,761 cycles before *E* after a
result and at least 1,440 cycles before *E* after an enable (see the
tracking bank's "Update timing", whose bound of 14,778 cycles this rounds
down). An offer that is not held is decided within 568 cycles of its
arrival (see `Skipped offers`_). That is more than ``OFFER_MARGIN`` alone but
well inside both margins, so for such an offer the check can fire only when
the bank's update was late itself, or for a window that the bank opened
after ``MAX_PASSES`` windows that could not settle. For a held offer it
fires when the capture that held it closes too late, which the second term
of condition 1 of the `Waiting bound`_ rules out.

Held continuations
------------------

The tracking bank offers a channel's next window soon after the channel's
window closes, but the snapshot of that window runs *G* × *R* samples past
the window, so the capture of the same collection is normally still open
when the next offer is taken. Such an offer is held, not skipped. Each
acquisition slot has one held offer register, and an offer of the present
generation whose channel's job is collecting with its own capture open is
written to the register of the collection's slot. The offer is decided when
the close of that capture is taken, as if it had just been taken from the
queue, after the close has updated the job. So a collection captures
consecutive windows whenever the epoch check allows, and it never restarts,
because ``PERIOD_MAX`` keeps the spacing of a channel's windows under 1 s for
every centre frequency within ±40 kHz. The epoch check allows it when the
window spacing is at least (356 + 2\ *G*) × *R* + 302 samples, the second
term of condition 1 of the `Waiting bound`_, which matters only with fewer
than 64 offsets. Below it a held continuation reaches the check after its
snapshot's epoch, its capture is skipped and counted, and the job captures
every other window.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Close of the capture
     - Outcome of the held offer
   * - Kept, and not of burst *B* - 1
     - Continues the collection with burst *k* + 1
   * - Kept, and of burst *B* - 1
     - Ignored, because the job is queued
   * - Aborted or unsettled, generation unchanged
     - Captures burst *k* again
   * - After a generation change
     - Ignored, because its generation is old

A held offer waits for the close only. The close reaches the scheduler
within 4,672 cycles of the frame of its ``close_time`` (the tracking bank's
"Update timing" bounds it by 4,655 cycles, and the bound holds for the
snapshot stream as well). It then waits for at most one offer in progress and for the closes
ahead of it. An offer takes at most 19 cycles when the pool answers at
once. A close with a held offer takes 14 cycles and sends its NCO update in
the 13th, and a close without one takes 2. The update of a held
continuation is therefore sent within 4,672 + 19 + 8 × 14 = 4,803 cycles
(301 samples) of its capture's ``close_time``, unless the pool delays a
reservation or a release.

A second offer of the same collection does not arrive while one is held in
the whole design, because the bank offers a channel's next window only after
the result of the held offer's own window, long after that snapshot has
closed. If one arrives, the held offer is skipped and counted and the newer
one is held in its place. The register of
a slot is empty whenever the slot is free, because an offer is held only
while the slot's capture is open and is decided at that capture's close.

Snapshot closes
---------------

A close with ``aborted`` or ``unsettled`` set does not count, and the job
captures burst *k* again at the channel's next window. Otherwise the
scheduler keeps the close's ``first_time`` for burst *k*, together with its
grid offset, ``first_time`` - ``window.start`` of the close (0 to *R* - 1
input samples). The grid offset is the distance from the start that the
snapshot window asked for to the first sample that the slot delivered, and
the engine uses it to place each burst's rows. After burst *B* - 1 it also
keeps the whole close event, frees the collection's slot, and the job
enters the queued state and joins the tail of its client's capture queue.
A held offer of the slot is then decided (see `Held continuations`_).

Skipped offers
--------------

The scheduler counts skipped offers per client, modulo 2\ :sup:`16`, and
shows each client's count in ``OFFER_SKIPS`` on its page. An offer counts
for the client in its ``window.client`` field. Every offer has exactly one
outcome: it is ignored, it starts or continues a capture, or it is skipped.
Only skips count.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Offer
     - Outcome
   * - Finds the offer queue full
     - Skipped and counted, whatever its generation. The channel waits if
       its job is idle or an older collection.
   * - Of an old generation when it is taken
     - Ignored
   * - Channel's job is queued, running or verifying
     - Ignored
   * - Channel idle, and no free slot, the client at ``SLOT_QUOTA``, an
       older waiting channel of the client, or a refused reservation
     - Skipped and counted, and the channel waits
   * - Channel idle and none of the above
     - Starts a collection (one capture, or a skip at the epoch check below)
   * - Channel collecting with its own capture open
     - Held for the collection's slot and decided at the capture's close,
       with one of the outcomes of this table. An offer already held there
       is skipped and counted.
   * - Channel collecting with a capture of an older collection open
     - Skipped and counted, and the channel waits
   * - Channel collecting without a capture open
     - Continues the collection (one capture, or a skip at the epoch check
       below). An older collection is freed first and the offer is then
       taken as for an idle channel.
   * - Capture reaches the epoch check with the epoch passed
     - Skipped and counted, the job stays at its burst

So for each client the count equals the offers of its channels less the
ignored offers and the captures sent (``update_valid_o``, one for each
opened snapshot window). A held offer is not yet an outcome, and it counts
only once it is decided. The count moves two cycles after the offer is
decided, or two cycles after the offer met a full queue.

Offers are decided one at a time in arrival order, and held offers at the
closes that release them. An offer takes 2 cycles when it is ignored,
skipped or held in the first step, 8 when the pool refuses, 13 when it
continues a collection and 19 when it starts one. Each waiting snapshot
close goes first and takes 2 cycles, or 14 when it releases a held offer.
An offer that is not held is therefore decided within 24 × 19 + 8 × 14 =
568 cycles of its arrival, and its skip is counted by 570 cycles, unless a
generation changes meanwhile (an aborted snapshot closes early, and freeing
an older collection waits for the buffer release). A held offer is decided
when its capture's close is taken, up to 4,803 cycles after the capture's
``close_time``, and its skip is counted 2 cycles later. A read of
``OFFER_SKIPS`` shows every skip when it comes 576 or more cycles after the
last offer and 4,805 or more cycles after the ``close_time`` of every
capture that was open, whichever is later.

Waiting bound
-------------

A waiting channel starts its collection at the first of its offers that
finds it the longest waiting channel of its client, a slot free and below
``SLOT_QUOTA``, and a grant from the pool. Because the ``SLOT_QUOTA`` values
of the four clients add up to at most 8, a client below its quota finds a
free slot unless another client still holds more slots than a lowered quota
allows. The wait is bounded under these conditions, each of which you can
set up or check from the registers:

#. Every acquiring channel of the client has a ``PERIOD`` of at most *P*
   and offers each window at most *P* samples before the window starts (the
   tracking bank offers a window when the one before it has closed, and the
   first one when the channel is enabled). Each of these channels spaces
   its windows by at least

      max((``offsets`` + 292 + *G*) × *R* + 4,128, (356 + 2\ *G*) × *R* + 302)

   samples, with its own ``offsets``, *R* and *G*. The spacing is
   ``PERIOD`` shortened by a positive centre frequency, by at most
   ``PERIOD`` × 40 kHz / 1.5 GHz + 1 samples (4 samples at 100,000), so
   ``PERIOD`` must exceed the bound by that much. The first term lets the
   bank offer every window. A window's ``close_time`` is at most
   (``offsets`` + 272) × *R* samples after its start (the stamp of its last
   sample plus the filter delay of 17 *R* + 1), and the next snapshot must
   start ``EPOCH`` + settle(*R*) + ``OFFER_MARGIN`` = 4,096 + 20 *R* + 32
   samples after that, *G* × *R* before its window. The second term lets
   every held continuation send its update before its epoch. A snapshot
   closes at most (336 + *G*) × *R* samples after its window's start, the
   held offer sends its update within 301 samples of that (see `Held
   continuations`_), and the next snapshot's epoch lies (*G* + 20) × *R*
   samples before the next window. At *R* = 64 with 64 offsets (*G* = 36)
   the bound is 29,216 samples.
#. Every reservation of the client is granted (its ``BUF_QUOTA``, less the
   buffers of its held sets, covers its collections and its jobs that wait
   for the engine or for verification).
#. No capture of the client's collections is skipped, so a collection ends
   after exactly *B* windows, and no collection restarts (the window spacing
   stays under 1 s when *B* > 1 and the centre frequency is within
   ±40 kHz).
#. The generations of the client's channels do not change, and no
   ``SLOT_QUOTA`` has been lowered below the slots its client holds.

Let *Q* be the client's ``SLOT_QUOTA`` and *j* the number of channels of the
client that waited ahead of the channel when it started waiting (at most the
number of the client's acquiring channels less one). A collection then frees
its slot within (*B* + 1) × *P* samples of the offer that started it, and the
channel starts its collection within

   *W* = (*j* + 1) + (⌊*j* / *Q*⌋ + 1) × (*B* + 1)

periods *P* of the offer that made it wait. When all the client's acquiring
channels have the same ``PERIOD``, this is *W* windows of the channel, counted
from the window whose offer made it wait to the first window of its
collection. Each channel ahead of it can cost a period (its offer may come
after the channel's own in that period), and each slot turn costs *B* + 1
periods. For 24 channels of one client with all eight slots, *j* is at most
23 and *W* is 39 windows for *B* = 4 and 30 for *B* = 1.

The bound also covers a channel whose offer overflowed the queue. An
overflowed channel waits from its overflow, and it is served by its next
offer that the queue accepts.

Retained snapshot sets
----------------------

Each client has four retained sets, numbered 0 to 3 on its own page. A set
keeps the snapshots of one capture job so that the client can search them
again with other preambles or rate centres. Searches use the engine without
new captures, so a client can keep the engine busy with them. You drive the
sets through ``SET_CMD`` (see the register map).

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Meaning
   * - Free
     - The set holds nothing.
   * - Armed
     - The set waits for the next capture job of its channel to finish.
   * - Held
     - The set holds the *B* buffers and the kept snapshots of one job.
   * - Releasing
     - The set's buffers are being returned to the pool.

A retain command arms a free set on a channel that the client owns. When a
capture job of that channel and client finishes verification, its buffers and
kept snapshots move into the set instead of being freed, and the set is held.
A job discarded before verification leaves the set armed. A held set keeps
its buffers, so they count against the client's ``BUF_QUOTA``.

A search command queues one search over a held set, with a channel that the
client owns and whose active ratio equals the set's *R*, and the rate centre
in ``SET_RATE``. The search takes that channel's generation when it is
queued. A client can have at most 8 searches queued or running. The search
job has the set's buffers, first sample times and last snapshot, the search
channel's preamble, preamble length, hypotheses, CFAR settings and verify
count, and ``centre_rate`` from the command. Its peaks are verified with the
search channel's preamble, and a verified peak is handed to the search
channel.

A release command frees an armed set at once. A held set with no search
queued or running goes to releasing, its buffers are freed one per cycle, and
it is then free. It reads free from the cycle in which ``BUF_IN_USE`` no longer
counts its last buffer. A release that meets the end of the set's job in the same
cycle wins, and the job's buffers are freed as usual.

The kept snapshots live in 40 stores, one per channel and one per set. A
retain swaps the channel's store with the set's spare store, so no snapshot
is copied.

Queues and weighted dispatch
----------------------------

Each client has a capture queue and a search queue. Within a client, a capture
job always goes ahead of the searches, so a new collection waits only for
other clients' turns.

Before any dispatch, the scheduler discards a job at the head of a client's
queues whose channel moved on, without waiting for the engine. A capture job
moved on when it is of an old generation or the channel's owner is no longer
the job's client. Its buffers are freed and no result is reported. A search moved on under the same rules, or when its
set is not held or the channel's active *R* differs from the set's. It is
dropped and counts as finished for its set.

A discard needs no credit and does not move the round-robin turn, so it
removes only the head that was found to have moved on. A capture job that is
queued while a stale search of the same client waits to be discarded stays in
its queue until the search is dropped, and it is then served by the rules
below.

The engine is shared by deficit round robin with weights 1 to 8
(``WEIGHT[c]``). Each client *c* has a signed deficit *D*\ :sub:`c`, 0 after
reset.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Event
     - Deficit change
   * - Job handed to the engine
     - *D*\ :sub:`c` - (64 + 2\ *G*) × 256
   * - Engine result taken
     - *D*\ :sub:`c` + (64 + 2\ *G*) × 256 - ``cycles`` of the result
   * - The dispatcher is idle, and in the cycle before some client had a
       queued job, none of those clients had *D*\ :sub:`c` > 0 or a stale
       queue head, no deficit change was made or pending, and no job was
       started or discarded
     - *D*\ :sub:`c` + ``WEIGHT[c]`` × 2,048 for every client that had a
       queued job in the cycle before, so at most every second cycle
   * - Queues empty and *D*\ :sub:`c` > 0
     - *D*\ :sub:`c` = 0

Each job is therefore charged its exact engine cycles, and deficits carry
over between rounds. When the engine can take a job, the scheduler serves the
next client after the one served last, round robin, that has a queued job and
*D*\ :sub:`c` > 0. The quantum of 2,048 cycles per weight unit is far smaller
than a job (36,096 cycles at *R* = 64 with four bursts), so a light client's
jobs spread evenly among the heavy clients' jobs.

The dispatched job has these fields.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``channel``, ``client``, ``generation``
     - Those of the job (for a search, the search channel and the generation
       it took)
   * - ``bursts``
     - *B*
   * - ``buffer[k]``
     - Buffer of burst *k*, zero for *k* ≥ *B*
   * - ``first_time[k]``
     - ``first_time`` of the snapshot of burst *k*, zero for *k* ≥ *B*
   * - ``grid_offset[k]``
     - Grid offset of the snapshot of burst *k* (see `Snapshot closes`_),
       zero for *k* ≥ *B*
   * - ``last_nco``, ``last_close``
     - ``nco`` and ``close_time`` of the snapshot of burst *B* - 1
   * - ``cfg``
     - Correlation settings of that snapshot (``offsets`` is 64). A search
       takes the preamble and preamble length of its channel.
   * - ``guard_rows``
     - *G*
   * - ``centre_freq``
     - Search centre of the offer of burst *B* - 1
   * - ``centre_rate``
     - Rate centre of that offer, or the search's rate centre
   * - ``hypotheses``, ``cfar``, ``verify_count``
     - The channel's active ``ACQ`` and ``CFAR_THRESHOLD`` settings at dispatch

Verification and hand-off
-------------------------

The scheduler takes every engine result as soon as it is valid into a
two-entry verification queue, so the engine can start its next job while
earlier results wait for the correlator. A queued result keeps its job's
buffers and kept snapshots until its report. The engine's result stream is
held only while the queue is full. Results are verified one at a time, in
the order the engine returned them, and the job's deficit is corrected when
its result enters the queue.

For each result the scheduler checks the first
min(``verify_count``, ``count``) peaks in the order of the peak list, which
is strongest first. Before each check, and again before a hand-off, it
checks that the job is not of an old generation and that the job's client is
the channel's owner. Otherwise the job ends at once with ``found`` = 0.

A check is one correlator verification job with ``close`` set to the kept
close event of burst *B* - 1 (with the job's ``cfg``, so 64 offsets),
``verify`` = 1, ``bin`` set to the peak's bin and

   ``first_row`` = min(max(*G* + *r* - 32, 0), 2\ *G*),

where *r* is the peak's ``row``. Map row *r* starts at snapshot sample
*G* + *r*, so the verification window covers the peak row and its neighbours
on both sides, using the snapshot's guard rows. The peak row is offset
*G* + *r* - ``first_row`` of the job, which is 32 unless the window meets an
end of the snapshot, and it lies between 1 and 62 for every *G* from 1 to 36.
A peak on row 0 or row 63 is therefore measured with both neighbours and is
not an edge result unless the correlator finds its strongest offset at the
end of the window. The window ends at snapshot sample ``first_row`` + 318,
inside the 319 + 2\ *G* samples of the snapshot. This holds in both
builds, because the snapshot keeps its guard rows without the ramp combine
as well.

The correlator's ``toa`` is already in input samples of the snapshot's own
time base (it adds ``first_row`` + *p* offsets of *R* samples to
``close.first_time``), so the hand-off takes it unchanged. The scheduler
offers the job only in a cycle after one in which no tracking window waited
at the correlator, and the correlator starts it only while none waits, so a
tracking window waits behind at most one verification job of at most 2,048
cycles.

The first peak whose result has status ``CORR_OK`` and ``cn0`` at least the
channel's active ``LOCK`` threshold is handed to the tracking bank with these
values.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``channel``, ``generation``
     - Those of the job
   * - ``handoff_time``
     - The job's due time *D* (see `Hand-off time`_), or the present time if
       that has reached *D* when the hand-off is formed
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

The tracking bank answers every hand-off with an acknowledgement, and it
discards a hand-off whose generation no longer matches. The result is found
when the bank accepts it, and the acknowledgement's sequence number is
reported. When no peak passes, when the bank refuses the hand-off, or when
the job is of an old generation, the result is reported with ``found`` = 0.
The bank answers a hand-off within 29,602 cycles, and it discards a
hand-off whose channel's catch-up is held for its record queue instead of
waiting for it (see "Order of inputs" in the tracking bank chapter), so a
slow ring never holds up the verification flow.

Hand-off time
-------------

The tracking bank starts a handed-off channel at the first window whose start
is at least ``handoff_time`` + ``UPDATE_EPOCH`` + settle(*R*). So that the
window depends on the job and not on the traffic around it, the scheduler
stamps a hand-off with the job's due time

   *D* = ``last_close`` + ``cycles`` / 16 + *R* + 32 *B* + 128 *V* + 32

in input samples, modulo 2\ :sup:`48`. Here ``last_close`` is the
``close_time`` of the snapshot of burst *B* - 1, ``cycles`` the engine's job
time (``result.cycles``, a multiple of 16), *R* the job's ``cfg.decim`` and
*V* the job's ``verify_count``. When the hand-off is formed and the present
time has already reached *D* (``time_reached(now, D)``), the present time is
used instead. A stamp later than the present time is harmless, because it
only moves the start of tracking later. A search over a retained set has the
``last_close`` of its set, which is normally long past, so its hand-off
carries the present time.

The table shows what *D* allows for, in cycles, when the job meets an idle
scheduler, engine and correlator.

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - Step
     - Cycles
     - Allowance in *D*
   * - Snapshot close reaches the scheduler (the close waits for lane 1 to
       pass ``close_time``)
     - at most 16 *R*
     - *R* samples
   * - Close, queue and dispatch steps
     - 15, and 2 more for each deficit replenishment the client needs
       (at most 51 in all)
     - 32 samples in all
   * - Engine load, 196 words per burst, and the job
     - ``cycles`` + 200 *B* + 4 without read stalls
     - ``cycles`` / 16 + 32 *B* samples
   * - Each verification (result read, offer, correlator job)
     - at most 2,048 + 8
     - 128 samples
   * - Rate product and hand-off
     - 4
     - within the 32 samples

So with at most 300 cycles of engine read stalls per burst and every
verification taken by the correlator at once, the hand-off is formed before
*D* and ``handoff_time`` equals *D* exactly. For *R* = 64, *G* = 36, *B* = 4
and *V* = 2, *D* is ``last_close`` + 2,256 + 64 + 128 + 256 + 32 =
``last_close`` + 2,736 samples (97 µs).

Under contention the hand-off can be formed after *D*, and ``handoff_time``
is then the present time. It is bounded by

   ``handoff_time`` ≤ *D* + (*Q*\ :sub:`engine` + *Q*\ :sub:`verify` +
   48 × 2,052 × *V*) / 16

with these terms, in cycles.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Term
     - Bound
   * - *Q*\ :sub:`engine`
     - ``cycles`` of the job that the engine runs when the job is queued,
       plus ``cycles`` of every job that the engine starts before it. By the
       deficit rules, while a capture job of client *c* waits, each other
       client *d* is served at most 2 + ⌈18 / ``WEIGHT[c]``⌉ ×
       ``WEIGHT[d]`` / 8 times for every capture job of client *c* ahead of
       it and for itself. A search queued by the client does not go ahead
       of it.
   * - *Q*\ :sub:`verify`
     - 49 × 2,052 × ``verify_count`` + 29,602 cycles for every result that
       the engine returns before its own and that is not yet reported when
       the job is queued, the last term for the tracking bank's answer to
       its hand-off. This also covers the time that the engine holds a
       result while the verification queue is full.
   * - 48 × 2,052 × *V*
     - Tracking jobs ahead of its own verifications. A verification is
       offered only after a cycle without a waiting tracking job. Such a
       wait lasts far less than ``PERIOD_MIN``, so no more than two windows
       of each of the 24 channels can close during it.

The window that a hand-off lands on is therefore known exactly for a job that
meets an idle engine and correlator. Otherwise it is the first window whose
start is at least ``handoff_time`` + ``UPDATE_EPOCH`` + settle(*R*) for some
``handoff_time`` between *D* and the bound, and the reported ``handoff_seq``
tells which one it was.

Release and report
------------------

At the end of verification one report is sent to the registers of the job's
client. Then the job's *B* buffers are kept in an armed set (see above) or
freed one per cycle in burst order, and the channel returns to idle. A search
keeps its set's buffers and counts as finished for the set.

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
   * - search, set
     - Whether the job searched a retained set, and which one
       (``SET_RESULT``)

A job discarded at dispatch and a collection cancelled for a stale generation
produce no report.

Generations
-----------

The tracking bank changes a channel's generation when the channel is enabled
or disabled, changes owner (which needs it disabled), loses lock, accepts a
hand-off or makes a new configuration active. Accepting a hand-off is the
point at which the channel leaves acquisition, so the generation changes once
there and not again when the pull-in window opens. The scheduler discards work of
an old generation at every stage.

Work is of an old generation when its channel's generation has changed at
least once since the work took it. Because the 4-bit generation reads the same
again after 16 changes, the scheduler does not decide by the value alone.
Every offer, held offer, job, queued search and engine result carries a flag
that each later change of its channel's generation sets. A stage treats the
work as old when its flag is set or its generation differs from the channel's
present generation, so every change counts, however many follow it.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Stage
     - Outcome of a generation change
   * - Collecting
     - An open capture is aborted, and the collection is cancelled once no
       capture is open, with its buffers and slot freed. A capture that closed
       with the old generation before the abort still completes the
       collection, which is then discarded as queued.
   * - Queued
     - The job is discarded from the head of its queue without engine time,
       and its buffers are freed.
   * - Running
     - The result is reported with ``found`` = 0 and no verification, and the
       buffers are freed (or kept by an armed set).
   * - Verifying
     - No further check and no hand-off are issued, the result is reported
       with ``found`` = 0 and the buffers are freed. A hand-off already
       offered is refused by the tracking bank.

Fences
------

Every request is checked against the owner table. A client's page can name
only its own sets, and a set command is refused unless its channel is owned by
the client. Jobs are discarded when the channel's owner is no longer the
job's client, so work of one client never seeds another client's channel or
uses its engine share. Buffers are always freed to the client that reserved
them, and quota writes are checked against the buffers in use and those of a
reservation in progress.

Checks
------

The scheduler carries concurrent assertions on its handshakes and
invariants. The correlator reservation is checked by ``ctr_sched_reserve`` in
a form that a bounded proof can take (one expression per assertion).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``NoVerifyWhileTrackingWaits``
     - No verification job starts in a cycle in which a tracking window waits
   * - ``VerifyOfferedAfterClear``
     - A verification offer rises only after a cycle without a waiting
       tracking window
   * - ``TrackingBehindOneVerify``
     - A waiting tracking window is passed by at most one verification job
   * - ``TrackingVerifyWaitBound``
     - A tracking window waits at most 2,052 cycles behind a verification
       (the 2,048-cycle job and its result hand-over)
   * - ``HandoffNotBeforeDue``
     - A hand-off is never stamped before its job's due time *D*
   * - ``BufQuotaCoversUse``
     - Buffers in use never exceed the client's ``BUF_QUOTA``
   * - ``SlotQuotaKept``
     - A collection is granted only below the client's ``SLOT_QUOTA``
   * - ``GrantOnlyOldestWaiter``
     - A collection is granted only to the longest waiting channel of its
       client, among the channels that waited when the offer was decided
   * - ``WaitPassedOnlyByEarlier``
     - While a channel waits, its client is granted at most as many
       collections as there were channels waiting ahead of it, plus one
       reservation already under way, when it started waiting
   * - ``HeldOnlyWhileCapturing``
     - An offer is held only on a busy slot whose collection has its
       capture open
   * - ``FreeHeldBuffer``
     - Only buffers held by a job or a set are freed

Without the ramp combine
------------------------

With ``COMBINE_EN`` = 0 every job has one burst, which is queued as soon as
its snapshot closes. The snapshot has the same guard rows, start and length
as in the default build. The job is charged (64 + 2\ *G*) × 256 cycles at
hand-over like any other, and the correction when its result is taken
leaves the engine's 17,408 cycles.

Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and were given only the requirements and the plan. A second review of
the plan followed. Each finding below has its failing case, its severity, the
fix and the test or run that covers it. A test named here is a line of
``dv/tests/unit.txt`` or ``dv/tests/tests.txt``, run by ``make test`` unless
the row says otherwise. Where the covering test belongs to work not yet built,
the row says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 22 8 34 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Six channels of one client acquire cold with a 16-buffer quota. Each
       snapshot took its buffer when captured, so the quota filled with
       partial jobs and every set expired and restarted.
     - Serious
     - A collection starts only when all of its 1 to 4 buffers are reserved
       at once. A non-zero quota is at least 4 with the combine built, and is
       never set below the buffers in use.
     - ``sched_cold_start`` (six channels of one client, 16 buffers, every
       channel completes jobs), ``sched_cold_quota`` (the same at the top
       level: six cold four-burst channels, ``BUF_IN_USE`` never above 16,
       every channel completes a job), ``window`` (whole-job grant and
       refusal at the quota), ``case_sched_cold_quota`` (the same scenario
       with every record and register read predicted by the reference
       model's engine queue).
   * - DR-2
     - A channel lost lock after long tracking at 40 kHz. Its acquisition
       windows stayed on the first window's grid and missed the burst, so it
       never reacquired.
     - Serious
     - Acquiring channels coast the carrier-aided predictor on the search
       centre and rate centre. Loss of lock takes centre, rate and grid from
       the last prediction.
     - ``track_loss`` (grid after loss of lock, bit-exact against the unit
       model)
   * - DR-3
     - With a 0.5 s burst period no four-burst job could form within 1 s, and
       a 3 s span needs 33 rows of shift against 16 guard rows.
     - Serious
     - Consecutive snapshots may be 1 s apart. Guard rows are ceil(2,304 / R),
       the carrier register is limited to 1.5 to 1.7 GHz, buffers hold 392
       samples and rings 2G + 1 rows.
     - ``acq_engine`` (four bursts 1 s apart with G = 36, bit-exact)
   * - DR-4
     - A preamble and R change while a window is open applied before the
       correlator ran, so old samples met the new preamble and R.
     - Serious
     - Each window carries the correlation settings it opened with. The
       shadow configuration becomes active at the channel's update epoch,
       and a change of R flushes the slot.
     - ``track_cfg_epoch``, ``case_retune_open_window`` (preamble and R
       written while the window is open, records bit-exact)
   * - DR-5
     - One client's stalled writes filled shared 8-record queues and dropped
       another client's records.
     - Serious
     - 24-record queues per client, drops only for a full, disabled or
       stopped ring or a full queue, per-client write IDs, and a stated stall
       bound.
     - ``dma`` (per-client B latency and 512-cycle ready stalls with no
       loss)
   * - DR-6
     - Nothing carried the NCO phase from the channelizer to the record's
       carrier phase.
     - Serious
     - The window latches NCO phase, whole cycles, frequency and rate at its
       first sample and carries them in the close event.
     - ``window`` (latch in the close event), ``chan_directed`` (latch
       values bit-exact), ``track_warm_ramp`` (phase formula),
       ``case_phase_continuity``
   * - DR-7
     - The hand-off window depended on other clients' traffic, so records
       could not be predicted.
     - Serious
     - Tracking starts at the first window whose start is at least the
       hand-off time plus the epoch plus settling, and that window's sequence
       number is reported.
     - ``track_handoff``
   * - DR-8
     - A job queued for a channel that then moved to another client ran,
       was charged to the old client and seeded the new one's channel.
     - Serious
     - Channels carry a generation that changes on disable, owner change,
       leaving acquisition and a new configuration. Stale jobs and hand-offs
       are discarded and their buffers freed to the owner.
     - ``track_handoff`` (stale hand-off refused), ``sched_moved`` (job of
       a channel moved to another client discarded, buffers returned),
       ``sched_moved_job`` (the same at the top level: the job never reaches
       the engine, neither client gets a report, the new owner holds no
       buffer and the old owner's buffers return)
   * - DR-9
     - Close time was undefined, and two lanes could close windows in the
       same sample.
     - Minor
     - Close time is the physical index of the sample that completed the
       last captured output. Equal close times leave in channel order.
     - ``window`` (same-sample closes on both lanes in either delivery
       order), ``case_close_same_sample``
   * - DR-10
     - A new four-burst job waited behind its own client's retained-set
       searches for about 21 ms.
     - Minor
     - Capture jobs go ahead of retained-set searches within a client.
     - ``sched_overtake``, ``sched_capture_first`` (at the top level, with
       eight searches kept queued, the capture job starts before every
       search queued after it)
   * - DR-11
     - An outer bin's row shift fell outside the row ring and read a stale
       row.
     - Minor
     - Shifts beyond G are left out and the cell is marked partial. Bins
       outside ±40 kHz are not detected. Bins 128 to 255 are negative.
     - ``acq_engine`` (partial cells and the ±40 kHz limit), the model
       self-test of a grid difference that pushes a burst past the guard
       rows. No top-level case leaves a contribution out, because that
       needs spans of more than about 0.6 s.
   * - DR-12
     - At R = 64 all hypotheses gave the same bin shift, so the rate handed
       over was an arbitrary tie.
     - Minor
     - Ties go to the hypothesis nearest the rate centre.
     - ``acq_engine`` (rate tie at R = 64), ``case_combine_edge_rows`` (at
       the top level, 17 hypotheses at R = 64 all give one bin shift and the
       handed-over rate is the rate centre)
   * - DR-13
     - A 32-tap symmetric FIR has a half-sample group delay, not an integer
       for odd R.
     - Minor
     - The FIR has 31 taps.
     - ``chan_random1`` (stamps bit-exact at R = 65 and 91)
   * - DR-14
     - One shared FIR history RAM needed a read every cycle with all slots
       decimating together.
     - Minor
     - One history RAM per lane.
     - ``chan_directed`` (after reset all 32 slots decimate at R = 64 in
       the same sample)
   * - DR-15
     - The snapshot load could not overlap the running job, so the charged
       cost differed from the engine's occupancy.
     - Minor
     - Double-buffered snapshot copies. Job time is a fixed function of the
       job.
     - ``acq_engine`` (back-to-back jobs at the formula's spacing)
   * - DR-16
     - A quota lowered below buffers in use, the sample counter wrapping,
       records in flight at a bus error, and a reset during a burst.
     - Minor
     - Such a quota write is refused. Sample times compare by modular
       difference. In-flight records at a bus error count as dropped. Reset
       abandons bursts and the interconnect shares it.
     - ``quota_in_use``, ``sched_fences``, ``window`` (times wrapping past
       2^48), ``dma`` (bus error with bursts outstanding, reset in
       mid-burst), ``bus_error`` and ``case_bus_error`` (records in flight
       at the error counted), ``reset_traffic`` (reset in mid-traffic). No
       top-level test wraps the 48-bit counter.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 22 8 34 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - A search centred at +30 kHz corrected the search centre's drift twice,
       because acquiring windows already follow it, so four bursts of a
       satellite at the centre landed in different rows.
     - Serious
     - The time shift is the bin's offset from the search centre over the
       span between the snapshots' first-sample times.
     - ``acq_engine`` (+30 kHz centre, all four bursts in one cell)
   * - SR-2
     - A client that disabled its ring made its queue fill, and the shared
       tracking bank would have waited, so every client missed windows.
     - Serious
     - The DMA never holds up the tracking bank. A record for a disabled,
       stopped or full ring, or a full queue, is dropped and counted.
     - ``dma`` (disabled ring and full queue), ``ring_full``
   * - SR-3
     - The record's carrier phase added the correlator's angle to an NCO
       phase latched about a thousand samples earlier, wrong by cycles away
       from zero Doppler.
     - Serious
     - The latched total phase is advanced with the latched frequency and
       rate to the preamble time before the angle is added.
     - ``track_warm_ramp`` (formula, bit-exact against the unit model)
   * - SR-4
     - A ring moved while a burst was outstanding let the write land in
       memory given to another client.
     - Serious
     - A disabled ring drains: no new bursts, queued records dropped and
       counted, outstanding responses awaited, then idle. Base and size
       writes are refused until idle.
     - ``dma`` (disable with bursts outstanding), ``ring_idle``
   * - SR-5
     - Retuning an acquiring channel kept its half-collected job, which mixed
       snapshots of two settings.
     - Serious
     - A new configuration taking effect changes the generation, so the old
       collection or job is discarded and acquisition restarts.
     - ``track_cfg_epoch`` (generation change), ``sched_stages`` (new
       configuration while collecting, queued, running and verifying)
   * - SR-6
     - Channels searching for absent satellites took a client's slots first
       in every period, so another channel never captured.
     - Minor
     - Slot time is reserved for all of a collection's windows before it
       starts, and within a client a free slot goes to the channel that has
       waited longest.
     - ``sched_slots`` (three channels share two slots, each completes
       jobs)

Review of the landed block
--------------------------

The block as built was read again before sign-off, unit by unit, and the
top-level tests added with the fixes found further defects. Each row gives
the failing case, its severity, the fix and the test or run that covers it.
A row whose fix is not made says so, and the README lists it as a known
issue.

.. list-table::
   :header-rows: 1
   :widths: 6 22 8 34 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LR-1
     - A one-burst job in the default build left three map pipelines running
       on snapshot copies that were never written, so their FFT rounding
       assertions fired on unknown data.
     - Minor
     - Only the pipelines of the job's bursts start. The others read no
       copy, deliver no cell and feed zero to the combine, and their row
       rings are neither written nor read.
     - ``acq_engine`` and ``acq_engine_random`` (a one-burst job straight
       after a four-burst job, from random initial state, bit-exact, with a
       check that unused rings stay disabled), ``warm_no_signal``,
       ``case_cold_acquisition``, ``case_lock_loss_reacquisition``
   * - LR-2
     - A snapshot starts 0 to *R* - 1 input samples after the start it asked
       for. The combine ignored this, so with later bursts *R* / 2 or
       *R* - 1 off the grid a burst on the centre trajectory was added one
       row off and the combined cell lost 8 to 12% in the unit model.
     - Serious
     - The job carries each snapshot's grid offset, and the row shift adds
       the offset difference to the Doppler term before its one rounding.
     - ``acq_engine`` (later bursts *R* / 2 and *R* - 1 off the grid, and
       random offsets on four more jobs, bit-exact), ``make detection``
       (offsets uniform in 0 to *R* - 1)
   * - LR-3
     - Under saturation in the reduced build the engine was busy 94% of the
       time, because a finished result waited on the engine's output while
       its verification queued behind tracking windows.
     - Minor
     - Results enter a two-entry verification queue and keep their buffers
       until their report. The engine is held only while the queue is full.
     - ``make fairness`` (engine busy 100% in the default build, 99.76% in
       the reduced build), ``sched_reserve``
   * - LR-4
     - The hand-off time was the time at which the hand-off was formed, so
       the window it landed on depended on other clients' traffic and the
       reference model refused such cases.
     - Serious
     - A hand-off is stamped with its job's due time, a fixed function of
       the last close and the job parameters, or the present time once that
       has passed. doc/scheduler.rst gives the due time and its bound under
       contention.
     - ``sched_handoff`` (the stamp equals the due time), the stamp check on
       every hand-off of the scheduler's unit testbench, the model
       self-tests. With an idle engine the due time never decides the window
       (the first eligible window starts at least 15,540 samples later for
       every legal format), so no top-level case in which it decides can be
       built.
   * - LR-5
     - With fewer than 10 offsets a peak can leave no offset 5 or more away,
       so the noise estimate was empty and C/N0 read 0 for a valid burst.
     - Serious
     - ``FORMAT`` refuses fewer than 10 offsets. At 10 every peak position
       leaves an offset for the noise estimate.
     - ``corr_unit`` (10 offsets, peaks at 0, 2, 4, 5, 7 and 9),
       ``regs_limits`` (refusal), ``case_min_offsets``
   * - LR-6
     - A channel enabled less than (20 + offsets / 2) *R* + 64 samples before
       its ``START``, or a period shorter than window, epoch and settling,
       skipped that window with no record and no sequence number.
     - Serious
     - Every window that cannot settle takes its sequence number and yields
       a miss record (``MISS_NOT_SETTLED``, or ``MISS_ACQUIRING`` while
       acquiring). A pending hand-off is also taken after such windows.
     - ``track_first_window`` (``START`` one sample inside the lead and
       exactly at it), ``track_skip``, ``case_first_window_lead``
   * - LR-7
     - At periods below 262,144 samples the 16-bit rate gain could not remove
       a frequency error within one period.
     - Minor
     - ``GAIN_RATE[18:16]`` shifts the rate correction left by 0 to 7
       bits, the jerk has its own gain and shift in ``GAIN_RATE[31:19]``,
       and ``PERIOD`` refuses values below 32,768.
     - ``track_rate_shift`` (period 32,768, step removed to below 1/16 from
       the fourth window), ``case_rate_gain_shift``, ``regs_limits``
   * - LR-8
     - The APB decode went from the address pins through the register checks
       into register state and the read data in one cycle, 286 to 325 ps
       over the clock.
     - Serious
     - The request is registered in the setup phase, decoded and checked in
       the first access cycle, and written and answered in the second, with
       one wait state.
     - ``make synth-ctr_regs``, ``regs_access``, ``regs_reset``,
       ``first_cycle``, ``quota_in_use``, the assertions ``ApbRequestStable``
       and ``apb_one_wait_state``
   * - LR-9
     - The tracking bank's entry select and state read, the CORDIC and
       divider stages, the engine's combine coefficients and the scheduler's
       dispatch missed 2,222 ps.
     - Serious
     - A skid register before the tracking state reads, two stages per
       CORDIC iteration and per divider bit in the correlator, registered
       and narrowed coefficient operands, registered dispatch state.
     - ``make synth-units`` (figures in the README)
   * - LR-10
     - 24-entry arrays were read with 5-bit channel numbers, and RAM models
       of depths that are not powers of two could be read past their end.
     - Minor
     - Channel tables are padded to 32 entries or read through guarded
       indices, and the RAM models hold a row for every address code.
     - ``make elab`` (no out-of-range read reported)
   * - LR-11
     - Deliberate test faults M15, M22 and M26 survived their tests.
     - Minor
     - M15 and M26 are proved equivalent, M26 by a proof cut down to the
       tracking bank's entry select. M22 is waived on its argument, the second and
       last waiver: the scheduler reads a slot's start only at a kept close
       of a window that it opened on that slot, which it does only after
       writing the start, so the reset value is never read.
     - ``make mutants``, ``make mutant-proofs``
   * - LR-12
     - A combined peak on row 63, and in one noise draw on row 0, fails its
       verification as an edge result, so no hand-off follows and the
       channel can keep acquiring a satellite that sits at the edge.
     - Serious
     - A peak is verified over 64 offsets centred on its row, using the
       snapshot's guard rows, so rows 0 and 63 keep both neighbours. The
       reduced build captures guard rows for this too.
     - ``case_combine_edge_rows``, ``case_edge_rows_single_burst`` (rows 0 and 63
       reach tracking, bit-exact, on both builds), ``acq_engine``,
       ``sched_edge_rows``
   * - LR-13
     - With grid offsets the guard rows cover 2,176 instead of 2,304 input
       samples, so over a 3 s span bins near ±40 kHz can be partial below
       about 1.55 GHz.
     - Minor
     - The guard is the smallest *G* with 2 *G* *R* ≥ 4,500 + *R*, which
       covers 40 kHz over 3 s at 1.5 GHz with grid offsets *R* - 1 apart for
       every *R*, in the same 392-sample buffers.
     - ``acq_engine`` (worst point of the guard at every *R*, from the
       exact integer row shifts), ``make detection``
   * - LR-14
     - After a capture job's result, ``SET_RESULT`` read unknown bits,
       because the dispatcher latched the head of the client's unreset
       search queue into the job's set field.
     - Minor
     - A dispatched capture job takes a cleared search entry and reports set
       0.
     - ``sched_cold_quota``, ``sched_moved_job``, ``sched_capture_first``,
       ``sched_set_fences`` (every read checked known by the APB model)
   * - LR-15
     - Channels disabled while their snapshot windows were armed far ahead
       kept their client's buffers counted until those windows would have
       closed, about a period later.
     - Serious
     - A change of the channel's generation aborts the collection's armed
       snapshot window, and the window closes as aborted and frees its
       buffers and slot.
     - ``sched_moved_job`` (``BUF_IN_USE`` back to 0 after the channels are
       disabled)
   * - LR-16
     - A released retained set read free while ``BUF_IN_USE`` still counted
       its buffers.
     - Minor
     - The set stays in releasing until its last buffer is back, so it reads
       free in the cycle that ``BUF_IN_USE`` stops counting it.
     - ``sched_set_fences``

Review of the measurement changes
---------------------------------

The per-burst frequency estimator, the predictor's limits and gains, the
guard rows and edge verification, and the held scheduler abort changed the
architecture, so their specification was reviewed in the same way by a
reviewer who had no part in them and read no RTL. Every finding is minor.
Those whose fix is not made are listed in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 22 8 34 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - MR-1
     - At *R* = 256 the guard rows take 2,560 of the 4,096 samples between
       a close and a snapshot's epoch. With 16 tracking windows closing just
       before an acquiring window while a verification job runs, the
       correlator is busy for 24,826 cycles and the offer reaches the
       scheduler 16 samples after the epoch, so the capture is skipped. In
       the reduced build, with one burst per job, a period that repeats this
       alignment never captures.
     - Minor
     - The tracking bank tests an offered acquiring window for settling on
       its snapshot start, the window start less *G* *R*, so the snapshot's
       epoch is never before the update epoch of a tracking window. The
       worst time from a close to its update and offer is given in the
       tracking bank's "Update timing".
     - Unit test ``track_snapshot_epoch``, top-level
       ``case_capture_behind_tracking_load`` in both builds (failed before
       the fix with the offers skipped at the epoch check)
   * - MR-2
     - At enable the update epoch is the enable time plus 64 samples, but
       the update leaves 74 + 73 *p* cycles after it, where *p* counts the
       windows that cannot settle. From *p* = 55 the first settled window's
       filters lack up to 1,104 samples of refill at *R* = 64 and the window
       is not marked unsettled.
     - Minor
     - The update epoch of a start moves by ``LEAD_STEP`` samples for each
       window that cannot settle, more than the 73 cycles that each test and
       its held passes take (RV4-1). A window
       opened after ``MAX_PASSES`` windows that cannot settle is marked, and
       its result is read as unsettled.
     - Unit test ``track_enable_passes`` (254 and 255 windows that cannot
       settle), top-level ``case_refill_after_enable`` (failed before the
       fix with window 255 measured where a not-settled miss is due)
   * - MR-3
     - The gain table gave the noise of the corrected frequency estimate
       as that of the prediction. The frequency carried to the next window
       is noisier (4.4 σ at *p* = 0), which is what must stay inside the
       correlator's range.
     - Minor
     - The specification names the corrected estimate and gives the noise
       of the next window's frequency.
     - doc/tracking.rst
   * - MR-4
     - ``GAIN_RATE`` described the jerk shift as a plain right shift of the
       correction and omitted the fixed scaling, so a reader of the register
       map alone would set it 2\ :sup:`10` wrong.
     - Minor
     - The register map gives both correction formulas.
     - doc/interface.rst
   * - MR-5
     - A hand-off search of *n* passes holds the tracking result stream for
       74 + 73 *n* cycles. A retained-set hand-off 0.3 s old at a period of
       32,768 takes 256 passes, and with 24 windows closing together the
       last result is taken after 4,629 samples, past the 4,096-sample
       epoch, so its NCO update is late.
     - Minor
     - The search is limited to 64 propagations, so a result waits at most
       4,696 cycles behind it, and every update leaves at least 14,266 cycles
       before its epoch (the recount of RV-2). Older hand-offs are refused.
     - Assertion ``result_hold_a``, unit test ``track_handoff_long``,
       top-level ``long_handoff_search`` (checks every NCO update against its
       epoch)
   * - MR-6
     - A scheduler abort that met a tracking abort in the same cycle was
       dropped and raised again only on the next sweep.
     - Minor
     - The abort is held per acquisition slot and sent in the next cycle
       without a tracking abort, and dropped when the slot opens its next
       window.
     - Assertion ``HeldAbortServed`` (served within 40 cycles), top-level
       tests

Review of the defect fixes
--------------------------

The snapshot settling test, the moving start epoch, the hand-off search limit
and the rules for skipped offers changed the architecture, so their
specification was reviewed by a reviewer who had no part in them and read no
RTL. The reviewer worked each case of MR-1, MR-2, MR-5 and the offer queue
overflow through the new text. The MR-1 case as reported is fixed, but its
bound rested on the budget of RV-2. MR-2 was fixed for a start and not after
a result (RV-3). MR-5 is fixed. The overflow fix left the corners of RV-6 and
RV-7 open.

.. list-table::
   :header-rows: 1
   :widths: 6 22 8 34 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV-1
     - A multi-burst collection captures a window of its channel, the
       channel's window closes, and the tracking bank offers the next window
       while the snapshot, which runs *G* × *R* samples past the window, is
       still open. The rule that skips offers during an open capture skips
       it, so the collection captures every other window. At a period in
       (0.5 s, 1 s] the gap between captures exceeds the 1 s limit between
       consecutive snapshots, the collection restarts, and no job ever
       finishes. At shorter periods it runs at half rate.
     - Serious
     - The continuation offer is held in one register per acquisition slot
       and decided when the open capture's close is taken, so a collection
       captures consecutive windows and never restarts for periods up to
       1 s. A second offer while one is held replaces it and the older one is
       skipped and counted.
     - Unit tests ``sched_consecutive`` and ``sched_long_period`` (0.75 s
       period), top-level ``sched_consecutive_bursts`` (failed before the fix
       with the job on windows 0, 2, 4 and 6), ``case_four_burst_acquisition``
   * - RV-2
     - The first row of the tracking bank's update budget gave 64,985 cycles
       where the correlator's job-time formula gives about 4,617, and the
       margin before the snapshot's epoch was about 30 cycles, not 551. That
       is below the 472 cycles that the scheduler may take to decide an
       offer, so the epoch check could still skip an offered capture.
     - Minor
     - An offered snapshot must start at least ``OFFER_MARGIN`` (32
       samples, 512 cycles) after the update epoch of the bank's own update, and the
       budget is recounted from the correlator's formula.
     - Unit tests ``track_offer_margin`` and ``track_snapshot_epoch``,
       top-level ``case_capture_behind_tracking_load``
   * - RV-3
     - After a result whose next window start lies about 510 periods in the
       past, the update epoch stayed fixed while the bank caught up, so the
       update left about 83,308 cycles after its epoch.
     - Minor
     - The update epoch moves by ``LEAD_STEP`` for every window that cannot
       settle after a result too, as after a start.
     - Unit test ``track_catch_up``, top-level ``case_refill_after_enable``
   * - RV-4
     - The first condition of the scheduler's waiting bound did not cover
       the capture of a full snapshot, so the bound could be exceeded at
       periods that met it.
     - Minor
     - Condition 1 reads *P* ≥ max((``offsets`` + 292 + *G*) × *R* +
       4,128, (356 + 2 *G*) × *R* + 302) samples, derived from the close
       timing of a held offer and the next snapshot's epoch.
     - ``offer_queue_overflow`` (checks its period against the
       condition and the waiting bound)
   * - RV-5
     - The cold-start rule for ``START_LO`` in the interface chapter still
       read (20 + offsets / 2) × *R* + 64 samples, which is short of the
       guard rows.
     - Minor
     - The rule reads (20 + *h* + *G*) × *R* + 96 samples, as the tracking
       chapter derives it (the 32 samples of ``OFFER_MARGIN`` included).
     - doc/interface.rst
   * - RV-6
     - The outcome of an offer that meets a full offer queue in the cycle of
       a generation change, and of an offer and a close in one cycle, was
       not stated.
     - Minor
     - A full queue refuses an offer even in a cycle in which its head is
       taken. The refused offer is counted, and its channel waits only if its
       generation is unchanged one cycle later. A queued offer of an old
       generation keeps its entry and is ignored when taken. An offer and a
       close in one cycle are both accepted and the close is taken first.
     - Unit test ``sched_queue_corners``
   * - RV-7
     - The order among waiting channels of one client that started waiting
       in the same cycle, and of a channel that waits again, was not stated.
     - Minor
     - The wait recorded first is served first. When a decision and an
       overflow record waits in the same cycle, the decision's channel goes
       first. A channel that stops waiting loses its place and waits again
       at the back, and a generation change ends a wait.
     - Unit test ``sched_queue_corners`` and the scheduler's ordering
       assertions (no directed test of a tie)

Review of the held continuations and the update budget
------------------------------------------------------

The held continuation offers, the offer queue corners, the waiting bound and
the recounted update budget of the tracking bank changed the architecture
again, so their specification was reviewed by a reviewer who had no part in
them and read no RTL. The reviewer worked four-burst collections at
*R* = 64 and 256 and at a 0.75 s period, every outcome of a held offer, the
waiting bound and the update budget through the text. Those held, apart from
the findings below. The reviewer ran no test.

.. list-table::
   :header-rows: 1
   :widths: 6 22 8 34 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV2-1
     - At ``PERIOD`` = 28,125,000 with a centre frequency of -40 kHz at
       1.6 GHz, an acquiring channel's windows are 28,125,703 samples
       apart, more than the 1 s after which a collection restarts. Every
       burst after the first restarts the collection, which never finishes
       and keeps its slot and buffers. Any centre below about -57 Hz does
       this at that period.
     - Serious
     - ``PERIOD_MAX`` is 28,124,000, so the spacing stays under 1 s for every
       centre within ±40 kHz and every carrier from 1.5 GHz.
     - ``regs_limits`` (both edges of the new limit),
       ``period_max_collection`` (a four-burst collection at ``PERIOD_MAX``,
       -40 kHz and -400 Hz/s)
   * - RV2-2
     - Both chapters said that ``OFFER_MARGIN`` alone covers the scheduler's
       decision, but a queued offer may take 568 cycles. A held continuation
       at *R* = 128, 10 offsets and ``PERIOD`` = 48,000 reaches the epoch
       check after its snapshot's epoch, so the job captures every other
       window.
     - Minor
     - The claim rests on the update budget's margins of 14,778 and 1,440
       cycles. The scheduler chapter states the period at which consecutive
       captures hold, (356 + 2 *G*) × *R* + 302 samples.
     - doc/scheduler.rst, doc/tracking.rst
   * - RV2-3
     - Condition 1 of the waiting bound assumed that windows are ``PERIOD``
       apart, but a positive centre frequency shortens the spacing by up to
       ``PERIOD`` × 40 kHz / 1.5 GHz + 1 samples. At *R* = 256, 64 offsets
       and ``PERIOD`` exactly on the bound, every other window cannot settle
       and the bound is exceeded.
     - Minor
     - The condition is stated on the window spacing, and ``PERIOD`` must
       exceed the bound by the shortening.
     - doc/scheduler.rst
   * - RV2-4
     - The chapter said a second offer of a held collection arrives when
       ``PERIOD`` is below the snapshot's span, but in the whole design the
       next offer follows the result of the held offer's own window, after
       its snapshot has closed, so a test cannot reach it.
     - Minor
     - The chapter says that the case does not arise in the whole design.
     - doc/scheduler.rst
   * - RV2-5
     - A read of ``OFFER_SKIPS`` 576 cycles after the last offer could miss
       the skip of a held offer, which is decided up to 4,803 cycles after
       its capture's ``close_time``.
     - Minor
     - The read rule also waits 4,805 cycles after the ``close_time`` of
       every open capture.
     - doc/scheduler.rst
   * - RV2-6
     - The scheduler chapter quoted the bank's close and offer bounds as
       4,672 and 14,761 cycles where the tracking chapter gives 4,655 and
       14,778, and pointed a held offer to the wrong section.
     - Minor
     - The scheduler keeps its rounded bounds and names the tracking
       chapter's figures, and the reference is fixed.
     - doc/scheduler.rst
   * - RV2-7
     - The RV-5 row gave the cold-start rule as (20 + *h* + *G*) × *R* +
       64 samples.
     - Minor
     - The row reads + 96, as the interface and tracking chapters do.
     - This table

Review of the RTL against the specification
--------------------------------------------

The RTL changed by the last two reviews' fixes was then read line by line
against the chapters by a reviewer who had no part in it: the tracking bank
(``ctr_track.sv``, ``ctr_track_update.sv``, ``ctr_track_prop.sv``,
``ctr_track_div.sv`` and its adders), the scheduler's dispatch and capture
(``ctr_sched_dispatch.sv``, ``ctr_sched_capture.sv``), the register pages
and the acquisition butterfly (``ctr_fft_bf.sv``). The held offers, the
update budget, the register pages and the butterfly held. The reviewer
confirmed RV3-1 and RV3-3 with a probe simulation of the tracking bank and
read the others from the text. The acquisition and correlator chapters,
the verification, set and reservation parts of the scheduler and most of
the window capture were not read.

.. list-table::
   :header-rows: 1
   :widths: 6 22 8 34 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV3-1
     - A channel whose enable is written 0 and then 1 while one of its
       tokens is in the tracking datapath (73 cycles per result, longer in
       catch-up) is never stopped. It keeps its grid, sequence numbers and
       generation, ignores the new ``START`` and keeps stale jobs and
       hand-offs of the old generation.
     - Serious
     - The bank keeps a stop-pending flag per channel, set while a running
       or starting channel has its enable low, and takes the stop when the
       datapath frees. A start waits for it. An assertion bounds the wait
       (496,624 cycles since the per-channel pacing, R5-3).
     - Unit test ``track_disable_pulse`` (failed before the fix)
   * - RV3-2
     - A search head found stale while dispatch is busy, with a capture job
       of the same client pushed in the hand-over cycle, lets the discard
       pop the capture job. The job runs without the credit check and the
       round-robin turn does not move. The job is still charged, so only
       the shares suffer.
     - Minor
     - A flag per client records which queue's head was judged stale, and
       a discard pops that queue. The assertion ``DiscardOnlyStaleHead``
       checks it.
     - Unit test ``sched_discard_push`` (failed before the fix)
   * - RV3-3
     - An acquiring channel's search centre was not limited. After a loss
       of lock it ramped with the rate centre without end, and beyond about
       -53 kHz at ``PERIOD_MAX`` the windows are over 1 s apart, so every
       collection restarts (the case of RV2-1 by another route).
     - Minor
     - The bank limits the next frequency of every acquiring window but a
       hand-off search to 40 kHz, with an assertion. A ``CENTRE_FREQ``
       beyond it is searched at the limit, as the register table says.
     - Unit test ``track_centre_limit`` (failed before the fix)
   * - RV3-4
     - The divider's latency assertion failed falsely when the reset was
       released on a clock edge, because the divider starts one cycle
       after its request.
     - Minor
     - The check counts from the cycle the divider becomes busy.
     - The reviewer's probe, not in the suite
   * - RV3-5
     - The RV-2 row gave ``OFFER_MARGIN`` as 512 samples.
     - Minor
     - The row reads 32 samples (512 cycles).
     - This table

Defects found after the layout
------------------------------

The defects below were found after the units had been laid out. Each fix of
RTL behaviour has a test that failed on the tree before it. LD-8 to LD-11
changed no behaviour at the ports and are checked by ``make pnr`` and the
existing tests.

.. list-table::
   :header-rows: 1
   :widths: 6 22 8 34 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LD-1
     - A start 60 periods behind its ``START`` on a bus whose ready lines
       are high one cycle in 41. The records of the windows that cannot
       settle left the bank every 73 cycles, and the client's 24-record
       queue dropped 10 of them from a ring far from full (201 of 251 with
       ready low for 100 to 255 cycles at a time).
     - Serious
     - The bank holds a pass that would test a further window of a
       catch-up while the channel's record is in its owner's queue, for at
       most ``HOLD_MAX`` passes per window (on the whole queue being empty at
       first, on the channel's own queued bit since LD-6). The bus bound of
       the no-loss rule is stated in cycles.
     - Top-level ``start_catch_up_slow_bus`` and
       ``start_catch_up_long_stalls``, unit tests ``track_queue_hold`` and
       ``track_queue_shared`` (all failed before the fix)
   * - LD-2
     - A cold channel is disabled and enabled eight times while its job
       runs in the engine. The 4-bit generation came back to the job's
       value, so the old job was verified and handed off into the new run.
       The same held for a job queued behind another, a queued search and a
       result waiting for verification.
     - Serious
     - Every scheduler stage that holds work across generation changes keeps
       a moved-on flag per entry (per channel for capture jobs), set by any
       later change of the channel, beside the value compare. The
       verification stage counts each channel's jobs in flight and how many
       of the oldest have moved on.
     - Top-level ``generation_running`` and ``generation_queued``, unit
       tests ``sched_wrap`` and ``sched_discard_push`` (all failed before
       the fix)
   * - LD-3
     - ``CTRL`` = 3 followed at once by ``CTRL`` = 0. The bank took the start
       with the enable but read the warm bit later, from the new ``CTRL``,
       so the start was cold (and the reverse for ``CTRL`` = 1 then 3).
     - Minor
     - The warm bit travels in the start's token from the cycle that takes
       the enable.
     - Top-level ``start_warm_latch``, unit test ``track_warm_write`` (both
       failed before the fix)
   * - LD-6
     - Client 3 owns all 24 channels, its ready lines are low 512 cycles of
       every 513 and B comes up to 2,047 cycles late. Every channel starts
       40 periods behind its ``START``, and all 24 are stopped 1,400 to
       3,200 cycles later, while their catch-ups hold. Each stop turned a
       held pass into a closing record at once, beside the channel's
       queued record, so the 24-record queue dropped 5 of 31 records from a
       ring far from full.
     - Serious
     - The DMA shows per client and channel whether a record of the channel
       is queued. A catch-up holds on the channel's own bit, a pending stop
       does not end a hold, and the closing record comes only when the holds
       end.
     - Top-level ``pacing_stop_catch_up`` (both seeds, both builds, failed
       before the fix), unit tests ``track_hold_stop_wait`` and
       ``track_queue_hold_stop``
   * - LD-7
     - The same client and bus, 24 tracking channels at ``PERIOD_MIN`` with
       window 1 outstanding, all stopped once the 24 records of window 0
       are queued. The aborted window 1 of each channel was recorded while
       its window 0 record was still queued, and 17 of 48 records were
       dropped. 24 channels restarted within one stall overflowed the queue
       in the same way (RV4-4).
     - Serious
     - A stop of a channel with a window outstanding is taken only once the
       channel's queued bit is low or ``RECORD_WAIT`` cycles after its last
       record. A start's first record is a catch-up record and is held on
       the bit.
     - Top-level ``pacing_stop_tracking`` (failed before the fix) and
       ``pacing_restart_storm``, unit tests ``track_stop_queued`` and
       ``track_restart_paced``
   * - LD-4
     - The reset input had no input delay, so recovery, removal and the
       reset's data paths (the stream's ready and the ingest pointers) were
       not timed in any layout.
     - Minor
     - See the README's layout section for what the layout now times.
     - ``make pnr``
   * - LD-5
     - Every unit port had 600 ps of input and output delay, so the two
       sides of a unit boundary could use 3,144 ps of a 2,222 ps period.
     - Minor
     - See the README's layout section for the port budgets.
     - ``make pnr``
   * - LD-8
     - ``pps_i`` had no input delay, only a false path, so the first
       register of its synchronizer was an unconstrained end point and the
       port had neither delay. No layout check counted either.
     - Minor
     - ``pps_i`` takes the block input budget with no exception. The layout
       check fails a unit with a data port that lacks a minimum or maximum
       delay, an unconstrained or unclocked end point, or, without
       ``UNIT``, a unit instance of the top that was not laid out.
     - ``make pnr`` (``ctr_regs``)
   * - LD-9
     - The abort merge and the buffer pool lay in no laid-out unit, so the
       150 ps allowed for the merge in the port budgets was never checked.
       Laid out as a unit, the merge missed setup by 64.5 ps from the window
       capture's open ready to ``abort_slot_o``.
     - Minor
     - The merge is the unit ``ctr_abort_merge``. It forms the pick with and
       without the opened slot and lets the ready select the result last.
       Both units are laid out.
     - ``make pnr``, unit test ``abort_merge``
   * - LD-10
     - The acquisition engine's layout stopped in the router with 25,591
       violations. The macro placer had packed the 372 register files with
       pin edges against other macros and off the M3 track grid, and 94% of
       the violations lay within 0.3 um of a macro edge.
     - Serious
     - The register files are placed as an array in columns above and
       below a logic band, each pin edge facing a channel of its own at one
       offset from the grid (``syn/pnr/macro_array.tcl``).
     - ``make pnr`` (``ctr_acq_engine``)
   * - LD-11
     - The combine's burst sums were built by synthesis as 32-bit ripple
       chains (depth 48), which missed by 90.2 ps in the engine's own
       synthesis and by 223.7 ps after placement.
     - Minor
     - The four terms are compressed carry-save and added in 8-bit slices,
       with the slice carries passed on in the next stage, at the same
       latency. An assertion compares each total with the terms.
     - Unit tests ``acq_engine`` and ``acq_engine_random``

Review of the record pacing and the generation fix
--------------------------------------------------

The plan for LD-1 to LD-3 was reviewed by a reviewer who had no part in it,
from the requirements and the specification alone, before the RTL was
final. The reviewer read no RTL and ran no simulation. The first plan moved
the update epoch with every held pass and marked stale work with one flag
per channel.

.. list-table::
   :header-rows: 1
   :widths: 6 22 8 34 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV4-1
     - A warm start whose window 1 lies 3 samples inside its settling
       limit. With the epoch moving 5 samples for each held pass, a burst
       of another client with ``wready`` low held the pass, and window 1
       became a miss instead of a measurement, so records depended on bus
       timing and on other clients.
     - Serious
     - The epoch moves only for a tested window, by ``LEAD_STEP`` = 12,328
       samples, which covers ``HOLD_MAX`` = 2,701 held passes, enough for a
       record behind a full client queue under the bus bound. Records no
       longer depend on the bus.
     - ``start_catch_up_slow_bus`` and ``start_catch_up_long_stalls``
       (records predicted exactly), ``track_queue_hold`` (holds that run
       out), ``track_queue_shared`` (three channels of one client)
   * - RV4-2
     - The port text made ``chan_busy_o`` "a window outstanding", so a
       channel between a result and its next window looked free to an
       ``OWNER`` write or a shadow update.
     - Serious as read
     - No RTL change: the bank keeps a running channel busy from the start
       until the record of its last window after a stop. The interface and
       tracking chapters now say so, and a stop that meets a held pass
       clears busy once its last record is written.
     - ``track_queue_hold_stop``, ``quota_owner``
   * - RV4-3
     - A hand-off waits for any catch-up of its channel, and the scheduler
       offers one hand-off at a time, so a held catch-up under a slow bus
       stalls every client's hand-offs.
     - Minor
     - A hand-off at the head of its stream while its channel's catch-up is
       on a held pass is discarded at once, so no hand-off waits for a hold.
       It otherwise waits at most 24,929 cycles.
     - Top-level ``pacing_handoff_held``, unit test ``track_handoff_held``
   * - RV4-4
     - 24 channels of one client restarted within one 512-cycle stall each
       write a first record that is never held, and the queue overflows.
     - Minor
     - Fixed with LD-7. Each first record of a start is held on the
       channel's queued bit, and each stop waits for the channel's record.
     - Top-level ``pacing_restart_storm``, unit test
       ``track_restart_paced``
   * - RV4-5
     - "B within 24 burst periods", read with the ``PERIOD`` register's
       meaning, lets 24 channels at ``PERIOD_MIN`` lose records.
     - Minor
     - The bound is given in cycles (B within 2,048 cycles of the last
       beat, ready low at most 512 cycles) with the waits it implies.
     - This table and the interface chapter
   * - RV4-6
     - Two searches of one channel queued across sixteen changes. With one
       flag per channel, discarding the first cleared it and the second
       matched by value.
     - Serious
     - Flags per queue entry, updated in parallel by the entry's channel,
       and in-order counts in the verification stage.
     - ``sched_discard_push`` (a wrapped search behind another)
   * - RV4-7
     - An accepted hand-off changes the generation, which a per-channel
       flag would take as a change against the job being reported.
     - Serious
     - The verification stage checks the job only before each check and
       before the hand-off, and the acknowledgement decides the report.
     - ``case_handoff_behind_engine_job`` and every model case with a
       hand-off, in the regression
   * - RV4-8
     - A channel stopped while its offer's buffers are being reserved: a
       flag set only on existing work misses the change.
     - Minor
     - The job's flag is cleared when the offer is decided and set by every
       later change, and the value compare stays at every stage.
     - Not tested directly
   * - RV4-9
     - The interface said ``CTRL`` applies in the cycle after the write,
       but a start takes enable and warm when the bank takes it, which can
       be much later while a stop is pending.
     - Minor
     - The ``CTRL`` row and the conflict table state when enable and warm
       are sampled.
     - ``start_warm_latch``, ``track_warm_write``

Review of the per-channel record pacing
---------------------------------------

The plan for LD-6 and LD-7 was reviewed by a reviewer who had no part in it,
from the requirements and the specification alone, before the RTL was
final. The reviewer read no RTL and ran no simulation. The first plan took a
stop of a channel with a window outstanding only while the channel's queued
bit was low.

.. list-table::
   :header-rows: 1
   :widths: 6 22 8 34 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R5-1
     - A cold channel whose window after each result cannot settle, with a
       hand-off 2,000 cycles after a result. On a quiet bus the result's
       record leaves at once and the hand-off is accepted. With one burst
       of each other client at the bus bound the record waits up to 8,215
       cycles, the catch-up holds and the hand-off is discarded. A stop of
       a tracking channel that waits for its queued bit lands before or
       after its window's first sample in the same way, which changes the
       aborted record.
     - Serious
     - Not changed. A decision that waits for a record to leave a shared bus
       depends on that bus, and a fixed wait would either discard most
       hand-offs of such channels or delay every stop. The interface and
       tracking chapters state where records depend on the bus.
     - Not tested (README known issues)
   * - R5-2
     - The hand-off answer bound of 25,003 cycles left out the search, which
       answers up to 4,673 cycles after the hand-off is taken.
     - Minor
     - The bound is 24,929 + 4,673 = 29,602 cycles, also in the scheduler's
       verification term.
     - ``track_handoff_held`` (answer time from the search's passes)
   * - R5-3
     - A B response that never comes, outside the bus bound. A stop that
       waits for the queued bit waits for good, and the stop bound
       assertion fires.
     - Serious
     - The stop also goes ahead ``RECORD_WAIT`` = 197,185 cycles after the
       channel's last record, so the stop bound of 496,624 cycles holds on
       any bus. Beyond the bound this can drop a record, never hang.
     - ``stop_hold_a`` in every test, unit test ``track_stop_record_wait``
       (records queued past ``RECORD_WAIT`` while their channels are stopped)
   * - R5-4
     - The specification did not say which pass writes the record of a
       window that cannot settle, and one reading left a start's window-0
       record unpaced.
     - Minor
     - A pass writes the record of the window that the previous pass found
       unsettled, so a start's first pass writes none.
     - ``track_restart_paced``, ``pacing_restart_storm``
   * - R5-5
     - "Discarded when it reaches the head" read literally lets a hand-off
       that reached the head during passes that were not held wait through
       the holds that follow.
     - Minor
     - A hand-off is discarded in any cycle in which it is at the head and
       its channel is on a held pass.
     - ``track_handoff_held``
   * - R5-6
     - The specification did not say whether a waiting stop blocks the stops
       and starts of other channels, which would let one client's ring delay
       another client's start.
     - Minor
     - A waiting stop is not a candidate in the input order.
     - ``pacing_restart_storm`` (another client's channels keep their
       timing)
   * - R5-7
     - The README, the earlier review rows and the model's guide still gave
       the old pacing and bounds, and the interface chapter's no-loss
       argument left out the hold limit and the aborted window.
     - Minor
     - Those texts are brought up to date.
     - This table and the documents

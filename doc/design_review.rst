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
       channel completes jobs), ``window`` (whole-job grant and refusal at
       the quota)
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
       a channel moved to another client discarded, buffers returned)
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
     - ``sched_overtake``
   * - DR-11
     - An outer bin's row shift fell outside the row ring and read a stale
       row.
     - Minor
     - Shifts beyond G are left out and the cell is marked partial. Bins
       outside ±40 kHz are not detected. Bins 128 to 255 are negative.
     - ``acq_engine`` (partial cells and the ±40 kHz limit)
   * - DR-12
     - At R = 64 all hypotheses gave the same bin shift, so the rate handed
       over was an arbitrary tie.
     - Minor
     - Ties go to the hypothesis nearest the rate centre.
     - ``acq_engine`` (rate tie at R = 64)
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
       mid-burst)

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

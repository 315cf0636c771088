Verification
============

The top-level testbench ``ctr_tb`` places ``ctr_top`` between bus-functional
models of the sample stream, the APB master and an AXI4 write memory, and a
scoreboard that watches every record written to the rings. A test is either a
directed test written in SystemVerilog, which needs no model and takes its
expected values from the rules of the interface chapter, or a case from the
Python reference model, whose stimulus and expected records the testbench
plays back. Expected values never come from the design.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Module
     - File
     - Job
   * - ``ctr_tb``
     - ``dv/tb/ctr_tb.sv``
     - Clock, reset, the design, the models below, cycle watchdog, case
       runner, test selection and the final summary
   * - ``ctr_axis_source``
     - ``dv/tb/ctr_axis_source.sv``
     - Offers one sample every 16 cycles from a sample file or a noise
       generator, holds a sample until ``s_axis_tready_o``, inserts gaps,
       floods the stream, raises ``pps_i``
   * - ``ctr_apb_master``
     - ``dv/tb/ctr_apb_master.sv``
     - APB4 writes and reads that expect OKAY or PSLVERR, with protocol
       assertions
   * - ``ctr_axi_mem``
     - ``dv/tb/ctr_axi_mem.sv``
     - AXI4 write memory with a B latency per ID, fixed or drawn for each
       burst from a range, bounded random AWREADY and WREADY stalls, ready
       lines high in one cycle of a set period or low for random runs of a
       set length, SLVERR on a chosen burst of a chosen ID, and protocol
       assertions
   * - ``ctr_scoreboard``
     - ``dv/tb/ctr_scoreboard.sv``
     - Compares completed records with a case's expected records and checks
       the structure of every ring
   * - (tasks)
     - ``dv/tb/ctr_tests.sv``
     - Directed tests, included in ``ctr_tb``
   * - (tasks)
     - ``dv/tb/ctr_corner_tests.sv``
     - Sample time wrap and offer queue tests, included in ``ctr_tb``
   * - (tasks)
     - ``dv/tb/ctr_start_tests.sv``
     - Tests of starts far behind ``START`` and of the start's settings,
       included in ``ctr_tb``
   * - (tasks)
     - ``dv/tb/ctr_restart_tests.sv``
     - Tests of restarts within single stalls of a slow bus and of a
       hand-off beside a held catch-up, included in ``ctr_tb``
   * - (tasks)
     - ``dv/tb/ctr_generation_tests.sv``
     - Generation wrap tests on a case's stream, included in ``ctr_tb``
   * - ``ctr_tb_pkg``
     - ``dv/tb/ctr_tb_pkg.sv``
     - Register map and record helpers

``dv/tb/ctr_tb.f`` lists the testbench files, and it follows the design's own
list, ``rtl/ctr.f``, on the command line. The testbench drives every design input just after a rising
clock edge and reads the design's outputs either on the falling edge or as
they were before the rising edge, so it never races the design. Time is
counted in clock cycles, and one input sample takes 16.

Running a test
--------------

``dv/tests/tests.txt`` lists every top-level test with its builds, seed, top
module, file lists and plusargs, and marks the tests of the CI set (see
below). To run the top-level tests whose name matches a pattern, on every
build that the list gives them, type:

.. code-block:: text

   make regress ONLY=ring_full

Each run writes its log to ``build/regress/NAME.BUILD/sim.log``. ``make
regress`` without ``ONLY`` runs every top-level test. ``make test-sim``
runs what CI runs, every unit test of ``dv/tests/unit.txt`` and the CI set,
and takes ``ONLY`` in the same way, with its logs in ``build/test``. Both
print a line as each test ends, with its wall and CPU seconds, and end with
the summary ``N passed, N failed``. To run a test by hand, give the simulator the file list ``dv/tests/top.f``, the top
``ctr_tb``, a seed, the parameters ``COMBINE_EN`` and ``CARRIER_PHASE_EN``
when the build is not the default, and the plusargs below.
``tools/tools.mk`` holds the simulator command. ``dv/tests/top.f`` names
the design, the testbench, the engine probe, the bound checkers of the proofs
and the counter paths of ``sample_count_carry``, so every top-level test of
a build compiles to the same image, which the runner builds once.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Plusarg
     - Effect
   * - ``+TEST=NAME``
     - Runs the directed test ``NAME`` (see below)
   * - ``+CASE=DIR``
     - Plays the case in ``DIR`` (``samples.hex``, ``script.txt``,
       ``expected.txt``)
   * - ``+STREAM=DIR``
     - Gives a directed test the samples of the case in ``DIR`` and the
       script lines before sample 64, which set up and enable the case's
       channel. The test does the rest and ignores ``expected.txt``.
   * - ``+PERIOD=N``
     - Burst period of the directed tests in input samples, 32,768 (``PERIOD_MIN``)
       by default
   * - ``+TIMEOUT=N``
     - Cycles before the watchdog ends the run as failed, 40,000,000 by
       default
   * - ``+VERBOSE``
     - Prints every record that completes
   * - ``+RANDOM_INIT=N``
     - Prints that the design state started random from seed *N*. The
       ``random=N`` field of a test list line makes the test runner start the
       state of ``ctr_top`` random with that seed.

The seed also sets the pattern of ready stalls in the AXI memory, so a test
repeats exactly for one seed.

Results
~~~~~~~

The testbench prints its progress with the cycle number as it runs, and every
failed check as an error that names the check and the values seen and
expected. The last line of the log is the summary of all checks, for example:

.. code-block:: text

   488 passed, 0 failed

A run fails when any check fails, when an assertion of the testbench or the
design fails, when the design reports an error, or when the watchdog expires.
The simulator then exits with status 1. The test runner also fails a run
without a summary line or without a passed check.

Checks in every test
--------------------

These checks run whatever the test.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Where
     - Check
   * - Reset
     - While ``rst_ni`` is low, ``s_axis_tready_o``, ``pready_o``,
       ``m_axi_awvalid_o``, ``m_axi_wvalid_o``, ``m_axi_bready_o`` and every
       interrupt are low.
   * - APB
     - A setup phase is followed by an access phase, an access completes in
       its first cycle, and the response is known.
   * - Stream
     - TDATA holds while a sample waits for TREADY, and TREADY is known.
   * - AXI memory
     - AW and W payloads hold while waiting, ``awlen`` is 3, ``awsize`` 3,
       ``awburst`` INCR, ``awcache`` and ``awprot`` 0, the address is 32-byte
       aligned, ``wlast`` marks exactly the fourth beat, and no ID has more
       than 4 bursts outstanding.
   * - Scoreboard
     - Burst *k* after a ring is enabled goes to base + 32 (*k* mod size). No
       new burst starts for a disabled or stopped ring. A record lands in the
       ring of the client that owns its channel, and its reserved bits are
       zero. Per channel, sequence numbers increase within a start, and the
       sequence numbers missing from a client's ring never exceed its
       ``DROP_COUNT``. A restart can come before the last records of the run
       it stops, so the new run begins at the first record below the old
       run's next sequence number.

Directed tests
--------------

The directed tests configure channels as warm starts on a noise stream (R =
64, 32 preamble symbols, 16 offsets, zero centre frequency and rate) with a
lock threshold that noise cannot reach, so every window yields a miss record
and acquisition finds nothing. Windows of channels started together close in
the same input sample.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - What it shows
     - Corner case or rule
   * - ``regs_reset``
     - Every management, client, retained-set and channel register reads
       its reset value, and the feature word matches the build.
     - Reset clears every control register
   * - ``regs_access``
     - The management page refuses accesses without ``PPROT[0]``, channel
       windows follow ownership, unmapped addresses, partial strobes, writes
       to read-only registers and out-of-range values are refused, and a
       refused access reads zero and writes nothing.
     - Client fences
   * - ``quota_owner``
     - Buffer quotas sum to at most 64 and a non-zero quota is at least 4
       with the ramp combine, slot quotas sum to at most 8, weights are 1 to
       8, and ``OWNER`` is refused while the channel is enabled or busy.
     - Quota reservation, owner change of a channel with work in flight
   * - ``quota_in_use``
     - A buffer quota below the buffers that a collecting job holds is
       refused, and a quota equal to them is accepted.
     - Quota lowered below buffers in use
   * - ``ring_idle``
     - Ring base and size are refused while the ring is enabled and while a
       burst is outstanding after it is disabled, and accepted once it is
       idle.
     - No write of an old ring reaches memory given to another client
   * - ``sample_count_carry``
     - Reads of ``SAMPLE_COUNT_LO`` and ``SAMPLE_COUNT_HI`` across the carry
       of the low word stay consistent and monotonic. The test presets the
       counter through the macro ``CTR_SAMPLE_COUNT_PATH``, the counter's
       hierarchical name, and fails when the macro is not given.
     - Counter read and carry in one cycle
   * - ``first_cycle``
     - A write, a read, a client-page write and a refused read each start in
       the first cycle after reset, and a stream transfer is accepted in that
       cycle.
     - Access in the first cycle after reset
   * - ``reset_traffic``
     - A reset during an outstanding burst leaves every output low, the
       registers return to reset, and after re-configuration the records
       restart at sequence 0 in ring slot 0.
     - Block reset during an AXI burst
   * - ``pps_latch``
     - PPS edges at each of the 16 cycles of a sample move the latched time
       by exactly the cycles between them, the latch is within one sample of
       the stream's count, and an edge in either of the last two cycles of
       reset is not latched.
     - PPS latch to 1/16 sample
   * - ``irq_set_clear``
     - While the stream is held off on every cycle, a write-1-to-clear of the
       held-off bit leaves the bit set and ``irq_mgmt_o`` high without a
       gap. The bit clears once the stream drains, and a disabled bit raises
       no interrupt.
     - Status event and clear in one cycle
   * - ``irq_threshold``
     - A record in a ring with a threshold of 1 raises only that client's
       interrupt, a write-1-to-clear while the ring stays that full leaves
       ``irq_client_o`` high without a gap, and the clear holds once software
       has consumed the record.
     - Status event and clear in one cycle, client isolation
   * - ``warm_no_signal``
     - A warm-started channel on noise gives one miss record per window with
       contiguous sequence numbers, the predicted time of arrival on the
       period grid, zero Doppler, a rising miss count, loss of lock at the
       programmed miss count and acquiring records after it.
     - One record per window, acquiring windows on the predicted grid
   * - ``ring_full``
     - Six channels fill a 16-record ring while one channel on each other
       client runs. Only the full ring drops, ``HEAD`` plus ``DROP_COUNT``
       equals the windows closed, records of one sample leave in channel
       order, and once software frees the ring the sequence gaps equal the
       drops.
     - One ring full while the others run, same-sample closes
   * - ``bus_error``
     - SLVERR on the second burst of client 1 stops its ring, sets the
       status, error count and interrupt, and counts the failed and later
       records as drops. The other rings lose nothing, and the ring restarts
       at slot 0 after it is disabled and enabled.
     - Records in flight at a bus error
   * - ``backpressure``
     - Three channels per client with B latencies of 0, 300, 3,000 and
       20,000 cycles and ready stalls of up to 512 cycles lose no record, and
       every ring holds its records in channel order.
     - The specification's stall bound
   * - ``regs_limits``
     - Every field with a write rule (``FORMAT``, ``PERIOD``, ``ACQ``,
       ``LOCK``, ``CARRIER_FREQ``, ``WEIGHT``, ``BUF_QUOTA``, ``SLOT_QUOTA``,
       ``RING_SIZE`` and ``IRQ_THRESHOLD``) is written at both ends of its
       range and one step outside each, and a refused write leaves the
       register as it was. ``PERIOD`` runs from ``PERIOD_MIN`` to
       ``PERIOD_MAX``, and values with bits above a management field are
       refused. A smaller ring clamps ``IRQ_THRESHOLD`` to its size, a
       larger one leaves it, ``GAIN_RATE`` keeps every value of its fields,
       and ``OWNER`` ignores the bits above the client. A miss count of 16
       does not fit the ``LOCK`` field, so only its lower end is refused.
     - Register ranges
   * - ``sched_cold_quota``
     - Six cold channels of one client with four-burst jobs share a 16-buffer
       quota and all eight slots. ``BUF_IN_USE`` reaches the quota and never
       passes it, every channel reports a result within 18 windows (6 in
       the reduced build), and every window yields an acquiring record on
       the predicted grid. The stream stops before the start of the window
       that follows the last channel's first result, and never before the
       second window, because later windows only repeat the jobs. The last
       two channels wait for the first four jobs, so their results come
       about 15 windows after the start in the default build. In the
       reduced build the one-burst jobs all fit the quota and report within
       the first window.
     - A cold start that fills the quota with partial jobs
   * - ``sched_moved_job``
     - Five jobs of client 0 finish together. While the last waits for the
       engine its channel is disabled and moved to client 1. The engine never
       takes the job, no result is reported for it to either client, client
       1 never holds a buffer, and client 0 gets all its buffers back.
     - A queued job whose channel changes owner
   * - ``sched_capture_first``
     - A client keeps eight searches of a held set queued. Its next capture
       job starts on the engine before any search queued after it, and its
       result comes back within four job times of its last close. The
       channel takes two-burst jobs in the default build (one in the
       reduced build). Two bursts are enough to fill a set through the
       ramp combine, and four would double the wait for each capture
       result.
     - A capture job behind its own client's searches
   * - ``sched_set_fences``
     - ``SET_CMD`` is refused, and changes no set, buffer count or result,
       for another client's channel, a channel from 24 up, operation 0, a
       set that is not free or not held, a second arm of one channel, a
       channel whose active R differs from the set's, and a release of a
       set with a search queued. An armed set releases at once, and a held
       set returns its buffers to its own client.
     - Retained-set fences
   * - ``sched_consecutive_bursts``
     - Channel 7 of client 2 starts cold at ``PERIOD_MIN`` (32,768
       samples) with four-burst jobs of 17 hypotheses (one burst in the
       reduced build) and no verification. The first result must be read
       within the four windows of its bursts plus the job time,
       (64 + 2\ *G*) × 256 + 1,280 engine cycles as 16ths of a sample plus
       *R* + 32 *B* + 32 samples (17,408 cycles in the reduced build), and
       within that job time of the job's last snapshot close. The engine
       job's bursts must be the snapshots of windows 0 to *B* - 1, each
       first sample within *R* samples of the start that its snapshot asked
       for and equal to it plus the job's grid offset. No offer of any client
       is skipped (``OFFER_SKIPS`` 0), because the offer that arrives while a
       snapshot is open is held and decided at its close. In six windows the
       captures are windows 0 to 3, 5 and 6 (0, 2, 4 and 6 in the reduced
       build), and every window yields one acquiring record on the period
       grid.
     - Consecutive windows of a multi-burst collection
   * - ``sample_count_wrap``
     - The sample counter is preset so that the 48-bit sample time wraps inside
       the third window of three channels: one that loses lock after two
       misses, one that starts cold with two-burst jobs of one hypothesis (one
       burst in the reduced build) and one that keeps missing. Every window
       yields one record in order, with its time of arrival on the period grid
       modulo 2\ :sup:`48`. The cold channel reports its first result before
       window 4 starts. Its first job takes windows 0 and 1, because the offer
       that meets an open snapshot is held to its close, so it ends before the
       wrap. ``collection_wrap`` runs a collection across the wrap. The counter
       and a PPS latch read after the wrap
       equal the preset plus the accepted samples, modulo 2\ :sup:`48`. Like
       ``sample_count_carry`` it presets the counter through
       ``CTR_SAMPLE_COUNT_PATH`` and ``CTR_SAMPLE_INDEX_PATH``, and the stream
       then runs for 2,048 samples before any channel starts.
     - Sample time wrap
   * - ``offer_queue_overflow``
     - All 24 channels start cold with aligned windows and one-burst jobs of
       one hypothesis. Channels 0 to 19 belong to client 0, which has all
       eight slots and a quota of 64 buffers, and channels 20 to 23 to client
       1, which has neither, so every window brings 24 offers at once. Every
       window still yields one acquiring record on the period grid, in order
       and without a drop, and every channel of client 0 completes a job.
       ``OFFER_SKIPS`` of client 1 equals its offers (one per window and one
       for the window after the last record), clients 2 and 3 read 0, and
       client 0 reads its offers less its snapshot captures, less at most
       the offers that came while a job of the channel was between its first
       snapshot sample and its result (an offer that meets the open snapshot
       is held to its close and then ignored, because the one-burst job is
       queued). The first eight channels collect their first windows,
       and channels 8 to 19, which waited from their first offers with
       *n* - 8 channels ahead, start collecting within the scheduler's
       waiting bound, whose shortest ``PERIOD`` the test's period must
       meet. The offers and captures are counted by the probes
       below.
     - Offer queue and skipped offers, waiting channels
   * - ``long_handoff_search``
     - Channel 0 fills retained set 0 with a capture job, and the sample
       counter is then moved on through ``CTR_SAMPLE_COUNT_PATH`` and
       ``CTR_SAMPLE_INDEX_PATH``, which stands in for about 0.3 s of idle
       stream. Channel 0 restarts cold without slots and with a lock
       threshold of 0, and channels 1 to 23 track 64-offset windows that
       close together with channel 0's. A search of the set is timed so that
       its hand-off reaches the tracking bank just before window 2 closes,
       about 255 periods after the set's peak. The bank must refuse it
       (``ACQ_STATUS`` not found, ``ACQ_HANDOFF_SEQ`` 0, channel 0 stays
       acquiring) and answer within 4,696 cycles, and every NCO update of
       the bank must reach the channelizer before the frame of its epoch.
       Every window yields one record in order.
     - Hand-off search that holds the result stream (MR-5)
   * - ``period_max_collection``
     - Channel 5 of client 1 starts cold at ``PERIOD_MAX`` with four-burst
       jobs of one hypothesis, a centre of -40 kHz (-6,108,397) and a rate
       centre of -400 Hz/s (-9,328,131), with ``CARRIER_FREQ`` at 1.5 GHz,
       so its windows are stretched the most that the ``PERIOD`` rule
       allows. A write of ``PERIOD_MAX`` + 1 before the start must be
       refused and leave ``PERIOD_MAX`` (``regs_limits`` checks both edges
       of the range). The testbench predicts the window grid with the
       tracking bank's propagation. The rate centre carries the centre past
       -40 kHz after window 0, so the bank holds it at the limit of the
       tracking bank chapter from window 1 on, and the prediction does the
       same. This gives windows 28,124,753 to 28,124,754 samples apart, under
       the 1 s after which a collection restarts. The first job must take the snapshots of windows 0 to 3
       after exactly four captures, each first sample within *R* of its
       snapshot start and equal to it plus the grid offset, and its result
       must be reported as not found. ``OFFER_SKIPS`` of every client stays
       0, and the four windows yield one acquiring record each, in order,
       with the predicted time of arrival, Doppler and rate. Simulating
       whole periods is out of reach (448 million cycles each), so after
       each of windows 0 to 2 the stream runs 32,768 samples past the
       window's start and then stops, and the sample counter and index are
       preset through ``CTR_SAMPLE_COUNT_PATH`` and ``CTR_SAMPLE_INDEX_PATH``
       to 2,048 samples before the next capture's update epoch. By then the
       window, its snapshot and its record are done, the channel's next NCO
       update has passed its epoch and the next capture has been sent, so
       no window is open and no epoch is passed by the jump. The counter
       only moves forward and every rule checked is in samples, so a jump
       stands in for samples of an idle stream. What the jumps leave out is
       the channelizer running for those samples and any register access
       in them.
     - Multi-burst collection at ``PERIOD_MAX`` and the lowest centre (RV2-1)
   * - ``collection_wrap``
     - Channel 11 of client 2 starts cold at 32,768 samples with four-burst
       jobs of one hypothesis, after the sample counter is preset so that
       the 48-bit sample time wraps 8,192 samples before window 2 starts.
       Windows 0 and 1 lie before the wrap and their snapshots close before
       it, and the capture epochs of windows 2 and 3 lie after it. The first
       job must take the snapshots of windows 0 to 3, modulo
       2\ :sup:`48`, after exactly four captures, and report a result.
       ``OFFER_SKIPS`` stays 0, the counter reads the preset plus the
       accepted samples modulo 2\ :sup:`48`, and the five windows yield one
       acquiring record each, in order, with the time of arrival on the
       period grid modulo 2\ :sup:`48` (48.6 bits). The test runs on the
       default build only, because the reduced build has no multi-burst
       collection.
     - Multi-burst collection across the sample time wrap
   * - ``irq_timeout``, ``irq_drop``, ``irq_bus_error``, ``irq_acq_result``,
       ``irq_lock_loss``, ``irq_pps``
     - Each cause sets its status bit with the enable off and leaves the line
       low, raises the line when enabled and clears by write-1. The test then
       clears the bit back to back while the events repeat, shifting the
       writes by one cycle after each event. Every event must give one pulse,
       and at least one must meet a clearing write in its own cycle (a pulse
       as long as the distance between the two writes around it). The timeout
       test also checks the wait from a ``RING_TAIL`` or ``IRQ_TIMEOUT``
       write, one event per wait and none with an empty ring.
     - Status event and clear in one cycle, every interrupt cause
   * - ``start_catch_up_slow_bus``
     - Channel 9 of client 2 starts warm at ``PERIOD_MAX`` with ``START``
       60 periods before the sample count plus 2,000 samples, so its first
       61 windows cannot settle and each yields a miss record, at most one
       per pass of the tracking bank (73 cycles). AWREADY is high in one cycle of 41 and WREADY
       20 cycles later, every B response is OKAY 0 to 7 cycles after the
       last beat, and the test consumes the 4,096-record ring every 2,000
       cycles. ``DROP_COUNT`` must stay 0. Every window before the first
       one opened must yield one record, with contiguous sequence numbers
       from 0, the time of arrival on the period grid, lock state pull-in,
       miss reason 5 and every other field zero. The epoch moves by
       ``LEAD_STEP`` for every tested window and not for a held pass, so the
       count of those windows follows from the sample time at which the
       start is taken, which the test brackets by reading the sample count
       before and after the ``CTRL`` write. The count must also equal the
       windows that start before the opened window's epoch plus settle(*R*),
       that epoch must be the start's sample time plus ``LEAD`` plus
       ``LEAD_STEP`` per window, and its NCO update must leave at least 58
       samples before it.
     - The specification's bus bound for a ring below its size
   * - ``start_catch_up_long_stalls``
     - As ``start_catch_up_slow_bus``, with ``START`` 250 periods back and
       AWREADY and WREADY each low for random runs of 100 to 255 cycles
       with one high cycle between runs, on seed 5.
     - The specification's bus bound for a ring below its size
   * - ``start_warm_latch``
     - Channel 3 of client 1 is started with ``START`` five periods before
       the sample count by ``CTRL`` = 3 and, as the next APB access,
       ``CTRL`` = 0. The windows that start before their epoch plus
       settle(*R*), windows 0 to 8 with the epoch moving by ``LEAD_STEP``,
       must yield miss records in pull-in with miss reason 5, on the period
       grid, and window 9 an aborted record. Channel 4 is then started by
       ``CTRL`` = 1 followed at once by ``CTRL`` = 3, which must be a cold
       start: ``STATUS`` shows lock state 0 and windows 0 to 8 yield
       acquiring records with miss reason 1.
     - A start takes enable and warm from one cycle
   * - ``pacing_stop_catch_up``
     - Client 3 owns all 24 channels and has a 4,096-record ring, whose
       ``TAIL`` the test sets to ``HEAD`` every 2,000 cycles. AWREADY is
       high in one cycle of 513 and WREADY 256 cycles later, and every B
       response is OKAY 0 to 2,047 cycles after the last beat, which keeps
       the specification's bus bound. The seed draws each channel's
       ``PERIOD`` (20,000,000 to 28,124,000), *R* (64 to 256), offsets (10
       to 64), centre frequency and rate (within ±8,000,000 and
       ±2\ :sup:`24`, or any 32-bit word for one in eight) and warm bit, and
       a stop delay of 1,400 to 3,200 cycles. ``START`` lies 40 periods
       before the sample count plus 20,000 samples, so windows 0 to 40 of
       every channel cannot settle. The test writes ``CTRL`` = 1 or 3 to
       channels 0 to 23, one write after another, and after the stop delay,
       while the first records wait on the bus and the catch-ups hold,
       ``CTRL`` = 0 to each. ``DROP_COUNT`` must stay 0, every busy bit must
       clear within the stop bound (496,624 cycles) of its channel's stop,
       and no tracking slot may get an NCO update. Each channel must yield 1
       to 41 records with sequence numbers from 0 in ring order, and every
       record, the closing one included, must have every field of a window
       that cannot settle. The time of arrival and Doppler follow the
       carrier-aided propagation from ``START`` and the centre, which is
       limited to 40 kHz after a cold start, the rate follows the rate
       centre, lock state and miss reason are pull-in and 5 after a warm
       start and acquiring and 1 after a cold one, and the other fields are
       zero. ``HEAD`` must equal the records seen, and the ring must hold
       at most four records before a ``TAIL`` write. It runs on seeds 1 and
       2.
     - A stop that ends held catch-ups of one client loses no record
   * - ``pacing_stop_tracking``
     - Client 1, ring and bus as in ``pacing_stop_catch_up``. The 24
       channels (*R* = 64, 10 offsets, 32 preamble symbols, ``PERIOD``
       32,768, lock threshold 30 dB-Hz) start warm with one ``START``
       2,200 samples after the sample count, so window 0 of each is
       captured. Once every channel has had the NCO update of window 1,
       which comes with the processing of its window 0 result, the test
       writes ``CTRL`` = 0 to each while most records of window 0 still
       wait on the bus. ``DROP_COUNT`` must stay 0, each channel must yield
       exactly the records of windows 0 and 1 in that order, and each
       busy bit must clear within twice the stop bound, because the
       specification bounds the stop but not the close of the aborted
       window. The record of window 0 must be in pull-in, either measured
       (C/N0 at least the threshold, misses 0) or a miss with reason 2 (C/N0
       below the threshold) or 3, with the measured, edge and phase-valid
       flags to match, no hand-off or retuned flag and misses 1 after a
       miss. A missed window 0 must carry the time of arrival of ``START``
       with Doppler, rate and phase zero. The test does not check the time
       of arrival, Doppler, rate, carrier phase and C/N0 value of a
       measured record, which come from the correlator, and on the noise
       stream every window 0 was measured in the runs so far, so the miss
       rules have not been exercised. The aborted record of window 1 must
       have lock state acquiring, miss reason 4 and every other field zero,
       because the abort reaches the window before its first sample. Each
       channel must have had the NCO updates of windows 0 and 1 alone.
     - A stop of a channel with a window outstanding waits for its queued
       record and loses none
   * - ``pacing_restart_storm``
     - Client 1 owns channels 0 to 21 and client 3 channels 22 and 23.
       AWREADY and WREADY are high in one cycle of 513, at phases 0 and 256,
       client 1's B responses come 0 to 2,047 cycles after the last beat, and
       the test consumes client 1's 4,096-record ring every 2,000 cycles.
       Channels 0 to 21 have ``PERIOD`` 20,000,000 to 28,123,997, *R* from
       64 to 256, 10 to 64 offsets and centres from -6,108,397 to 6,108,397.
       The even channels have ``START`` 3 to 8 periods before the sample
       count plus 20,000, so window 0 cannot settle and each start catches
       up over 4 to 9 windows. The odd channels have window 0 about
       4,000,000 samples ahead, so it is captured. After the first starts
       (``CTRL`` = 1 or 3, the warm bit alternating from start to start),
       the channels are stopped and restarted (``CTRL`` = 0, then 1 or 3)
       one after another in four rounds, each within one stall of AWREADY.
       The first round comes 2,000 cycles after the first starts, while the
       catch-ups hold, and the second once every start has been seen, in the
       middle of the catch-ups. The third comes once every start has opened
       its window and the ring has drained, so every channel has a window
       outstanding. The fourth restarts the odd channels alone as soon as
       they have restarted, while their aborted records are still queued. A
       last stall stops every channel.
       ``DROP_COUNT`` must read 0 after each round. The records of each
       channel must form one run per start, contiguous from sequence 0. A
       record of a window that cannot settle must have the time of arrival
       and Doppler of the predicted grid, the lock state and miss reason of
       the start's warm bit and every other field zero. A run must end with
       the aborted record of the window that its start opened, whose
       sequence number is the count of windows that cannot settle, or, where
       the stop ended the catch-up, with an earlier window, and the starts
       of the second round must reach their windows. The testbench predicts
       the count with the tracking bank's propagation and settling test at
       both ends of the interval in which each start is taken, and the two
       must agree. Channels 22 and 23 track warm at ``PERIOD_MIN`` with B
       latency 0 through the storm. Each of their windows must yield one
       record in order on the grid with ``DROP_COUNT`` 0, and their NCO
       updates after results must be exactly ``PERIOD`` apart and leave at
       least 891 samples (14,266 cycles) before their epochs.
     - Restarts within one stall, paced by each channel's queued record under
       the bus bound
   * - ``pacing_handoff_held``
     - Channel 9 of client 2 and channel 4 of client 0 each fill retained
       set 0 from a capture job and are stopped, and every slot quota goes to
       0. Channel 4 restarts cold, verifying one peak at lock threshold 0
       and CFAR threshold ``0x0800``, and client 2 gets the bus of
       ``pacing_restart_storm``. A search of set 0 is queued on channel 9,
       which is then started cold with ``START`` 120 periods before the
       sample count plus 2,000, so windows 0 to 192 cannot settle and the
       catch-up holds on its record queue. The generation of a start shows
       only when the start leaves the datapath, so the scheduler still forms
       the search's hand-off, which reaches the bank while ``STATUS`` shows
       the old generation. Because a burst is chosen at least 1,541 cycles
       after the one before it, every pass of the catch-up that is not held
       is followed by held ones, and the bank must take the hand-off within
       194 cycles (twice a pass and the 24 cycles of the tokens ahead of it)
       and so within the 24,929 cycles of "Order of inputs" in the tracking
       bank chapter. It must answer 74 cycles later with ``accepted`` = 0,
       and the report must have ``found`` = 0 with ``ACQ_HANDOFF_SEQ`` 0. The
       catch-up must still run when the hand-off is answered. A search of
       set 0 on channel 4, queued once the first hand-off has reached the
       bank, must give a hand-off within 125,559 cycles of its engine result
       (the first hand-off's wait and answer, one verification and the
       tracking jobs ahead of it), taken within 24,929 cycles and answered
       74 + 73 *k* cycles later with *k* below 64, and its report's
       ``found`` must equal the answer's ``accepted``. Channel 9 must then
       yield one acquiring miss record on the period grid for each window
       that cannot settle and the aborted record of the window it opened,
       with ``DROP_COUNT`` 0.
     - A hand-off beside a catch-up held for its record queue, and a later
       hand-off of another client

Every top-level test compiles ``dv/tb/ctr_probe.f``, which binds four
probes to ports that the unit chapters specify. ``ctr_acq_probe`` logs the
jobs and results on the acquisition engine's job and result ports with the
sample count at the handshake. ``ctr_track_probe`` logs every NCO update of
the tracking bank (``update_valid_o``, ``update_o``) with the bank's present
time (``now_i``), the cycle and channel at which each hand-off first reaches
the bank (``handoff_valid_i``, ``handoff_i.channel``), the cycles of the
hand-off handshake and its acknowledgement, and the acknowledgement's
``accepted`` bit (``handoff_ack_o.accepted``). ``ctr_sched_probe`` logs the sample count of every snapshot
capture that the scheduler sends (``update_valid_o``). ``ctr_chan_probe``
watches the channelizer's frames (``frame_valid_i``, ``frame_time_i``) and
its tracking update port (``trk_update_valid_i``, ``trk_update_i``), and its
assertion ``TrackUpdateBeforeEpoch`` fails every test in which a tracking
NCO update arrives in or after the cycle of the frame of its epoch sample.
At the end of the run it prints the number of updates, the late ones and the
least lead of an update over the latest frame, in samples. The probes name no
other signal of the design.

Generation wrap tests
~~~~~~~~~~~~~~~~~~~~~

A channel's generation is 4 bits wide, so sixteen changes bring it back to
the value that an old job of the channel carries, and the job must still be
discarded. These tests restart a channel eight times, which changes its
generation sixteen times, while its job runs or waits, and check the outcome
through the registers, the records and the probes. Each restart writes
``CTRL`` = 0, reads ``STATUS`` every 16 cycles until busy is 0, waits for
the aborted window's record on the bus, writes ``CTRL`` = 1 and waits 200
cycles, after which ``STATUS`` must show the generation two steps on. Eight
restarts take about 8,000 to 8,500 cycles.

The tests play the stream of the case ``generation_control`` (``+STREAM``),
whose script sets up and enables channel 9 of client 1 cold: R = 64, 10
offsets, one-burst jobs of one hypothesis, two peaks verified and a lock
threshold of 25 dB-Hz. The stream holds one strong burst, in window 0.
Played as a case, that burst is found, handed off and pulled in on window 2,
so the tests below restart a channel whose job would otherwise succeed. A
test fails when its own timing does not hold, that is when the job leaves
the engine, or leaves its place behind another job, before the eighth
restart.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - What it shows
     - Corner case or rule
   * - ``generation_running``
     - Channel 9 is restarted as soon as the job of window 0 enters the
       engine (36,096 cycles, 17,408 in the reduced build). The result must
       be reported within 1,419 cycles of the engine result, the time of the
       shortest verification job, with ``ACQ_STATUS`` valid, not found,
       channel 9, the job's generation, the engine's peak count and C/N0 0,
       and with ``ACQ_HANDOFF_SEQ`` 0 and ``BUF_IN_USE`` 0. No hand-off
       reaches the tracking bank, ``OFFER_SKIPS`` stays 0 and no further
       result comes. The stream runs to the record of window 2 of the last
       start, and every record of the channel is acquiring and without the
       hand-off flag, with nine starts.
     - A running job of an old generation is reported not found without
       verification
   * - ``generation_queued``
     - Channels 5 to 8 of client 1 copy channel 9's settings with a
       ``START`` 4 to 1 rows earlier and no verification, so their jobs
       queue ahead of channel 9's. The engine loads the next job while it
       runs one, so channel 9's job stays behind the head of the queue
       until channel 6's job ends. The restarts begin once every snapshot
       has closed by the scheduler's bound, (336 + *G*) × *R* samples after
       its window's start and 300 samples for the close to arrive. Channel
       9's job must never reach the engine and never be reported, and
       ``BUF_IN_USE`` must read 0 after channel 8's report. Channels 5 to 8
       report once each, not found. The hand-off, status, offer and record
       checks are those of ``generation_running``.
     - A queued job of an old generation behind the head of its queue is
       discarded without engine time

Load run
--------

``make load`` runs outside CI. It plays noise to all 24 channels, six per
client, each tracked with a lock threshold of 0 dB-Hz and zero loop gains,
so every window is measured and no measurement moves the window grid. The
first channel of each client starts cold with a retained set armed, and its
first four-burst, 17-hypothesis job fills the set. From then on every client
keeps eight searches of its set queued, which saturates the engine, and one
of the first five channels of each client in turn is taken back to a cold
start every 20 ms, so capture jobs meet the searches. The last channel of
each client is never restarted. The run takes one simulation per weight set
(``LOAD_WEIGHTS``, 1:1:1:1 and 1:2:3:4 by default) in parallel.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Figure
     - Measured as
   * - Engine share (T3)
     - The ``cycles`` of every engine result of the client, over all
       results, in each window of ``LOAD_WINDOW_SAMPLES`` input samples
       (2,812,500, 100 ms), against the client's weight over the sum of the
       weights. The error must stay within 5% of the target. A job counts in
       the window in which its result is taken. The summary repeats this for
       every 100 ms window in 1 ms steps, and checks that no two results are
       closer together than the later one's ``cycles``, so the reported
       cycles are engine time.
   * - Records
     - No drop and no sequence gap in any ring. Every channel that was never
       restarted has one record for every window that closed. A restarted
       channel is checked by its sequence numbers alone, so a record lost
       at the end of one of its enable periods is not seen. The records of
       each client are counted by miss reason.
   * - T4
     - For every capture job, from the ``last_close`` of the job to its
       engine result. A search repeats the client and last close of the job
       that filled its set, so it is not counted. The target is 20 ms. The
       log names the first window of every restart, and the summary gives
       the offset of each capture job's last close on that grid for each
       channel, and flags a channel with more than one. A channel restarted
       twice in the run normally has two offsets, which is expected (see
       below).

``build/load/load.txt`` holds the figures of each weight set and the
simulated cycles per second. A run with a shorter window than 100 ms says
so in its log and summary. The summary can be made again from the logs
without running anything, for example after the parser has changed:

.. code-block:: sh

   python3 dv/scripts/run_load.py --report-only --out build/load \
     --console build/load.out 1:1:1:1 1:2:3:4

``--console`` names a saved copy of the run's console output, from which
the speed is taken. A 100 ms window is 45 million cycles, which the
simulator can take hours to run, so ``make load-verilator`` builds the same
testbench with Verilator on ``LOAD_THREADS`` threads (3 by default) and runs
the weight sets one after the other. ``tools/README.rst`` gives the speed of
each.

Results on this tree
~~~~~~~~~~~~~~~~~~~~

On commit ``3cabdef``, ``make load LOAD_WINDOWS=1
LOAD_WINDOW_SAMPLES=3515625`` measured samples 218,452 to 3,734,077, 125 ms
after the warm-up, with 24 tracking channels and four-burst, 17-hypothesis
jobs at *R* = 64. The run of 1:2:3:4 passed (458,389 checks, none failed).
The simulation of 1:1:1:1 stopped after cycle 34,649,132 with an internal
fault of the simulator, which then started the simulation anew and printed
nothing more before the run was stopped. Its figures therefore cover samples
218,452 to 2,165,322 (69.2 ms) only, which hold no whole 100 ms window, and
its records were not checked.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Figure
     - 1:2:3:4
     - 1:1:1:1 (to sample 2,165,322)
   * - Engine busy
     - 99.98%
     - not reported, no window ended
   * - Share error of clients 0 to 3 over the measured span
     - 0.13%, 0.13%, -0.09% and -0.03%
     - 0.12%, 0.12%, 0.12% and -0.35%
   * - Worst share error over every 100 ms window in 1 ms steps (26
       windows), clients 0 to 3
     - 0.56%, 0.32%, 0.29% and 0.16%
     - no whole window
   * - Results closer together than their cycles, longest idle gap
     - none, 0 samples (1,558 results)
     - none, 0 samples (863 results)
   * - Records
     - 2,727 records, no drop, no sequence gap, every window of the
       never-restarted channels recorded, none repeated or out of order
     - not checked, the run did not end
   * - T4 of the capture jobs under load
     - 24 jobs, worst 0.573 ms, mean 0.353 ms, median 0.335 ms, 90th
       percentile 0.524 ms, last closes from sample 426,303 to 3,660,735
     - 13 jobs, worst 0.392 ms, mean 0.291 ms, median 0.284 ms, last closes
       from sample 426,303 to 2,113,855

The T4 figures of 1:2:3:4 spread as follows: 2 jobs from 0.1 to 0.2 ms, 7
from 0.2 to 0.3 ms, 7 from 0.3 to 0.4 ms, 5 from 0.4 to 0.5 ms and 3 from 0.5
to 0.6 ms. The simulation of 1:2:3:4 ran 59,846,170 cycles in 44.8 minutes of
CPU time, at about 24,000 cycles a second while it had a core to itself.

Last-close offsets
~~~~~~~~~~~~~~~~~~

The offset of a capture job's last close depends on the sample *f* of the
restart's first window modulo 64. Reset sets every slot's *R* to 64 and
flushes the slot at sample 0, and no slot is flushed again in the run, because
every update carries the same *R*. Each slot therefore completes its outputs
on samples that are 63 modulo 64, and so is every ``close_time``. A snapshot's
first sample is the first output at or after the start that it asked for,
which is the grid offset of 0 to 63 samples that the scheduler keeps for each
burst. A cold channel starts with a centre frequency and rate of 0, so the
carrier-aided term of its predicted advance is zero while it acquires, and
each window starts exactly one period (32,768 samples, a multiple of 64) after
the one before. The last close of a job on windows 0 to 3 is therefore 21,759
less (*f* mod 64) samples after *f* + 3 × 32,768, and a channel that is
restarted twice gets two offsets up to 63 samples apart unless both of its *f*
are equal modulo 64. The grid check of the summary expects one offset for each
channel, so it flags such a channel although nothing is wrong.

In the run of 1:2:3:4 above, all 28 last closes were 63 modulo 64, each of
the 24 capture jobs after a restart took windows 0 to 3, and every offset
plus *f* mod 64 was 21,759. Channels 0, 6, 12 and 18 were restarted twice.
Their offsets were 21,720 and 21,742, 21,710 and 21,716, 21,712 and 21,718,
and 21,717 and 21,751, for *f* mod 64 of 39 and 17, 49 and 43, 47 and 41,
and 42 and 8.

Scheduler saturation run
~~~~~~~~~~~~~~~~~~~~~~~~

``make fairness`` measures the engine shares on the scheduler alone, in its
unit testbench (``dv/unit/scheduler``) with behavioural models of the
correlator, the acquisition engine and the tracking bank. Its 24 channels,
six per client, have a period of 36,000 samples, and every client keeps six
searches of its retained set queued. The engine model takes a fixed time for
each job, given by the job's guard rows and hypotheses. In each window of
45,000,000 cycles (100 ms) the testbench counts the engine's busy cycles by
client and checks that:

* every client's share is within 5% of its weight over the sum of the
  weights,
* no client is ever without a queued job,
* the latest finish of a tracking window after its close is within 25
  correlator jobs of 2,049 cycles (51,225 cycles), the wait of a window that
  closes with the 23 others and one verification job, and within the
  update epoch of 65,536 cycles.

``FAIRNESS_WEIGHTS`` (1:1:1:1, 1:2:3:4 and 1:8:8:8 by default) and
``FAIRNESS_WINDOWS`` (2) choose the runs. Every weight set runs on both
builds, two simulations at a time, and the summary is written to
``build/fairness/fairness.txt``.

On commit ``3cabdef``, ``make fairness FAIRNESS_WINDOWS=2
FAIRNESS_WEIGHTS="1:1:1:1 1:8:8:8"`` passed on both builds. The engine was
busy in every cycle of every window. The two builds gave the same figures
to the cycle, and the same count of verification jobs (10,072). Note that
the engine model's job time does not depend on the bursts, so the reduced
build's shorter capture jobs do not show in the engine time. Each simulation
took 12 to 16 minutes of CPU time.

.. list-table::
   :header-rows: 1

   * - Weights
     - Worst share error, window 0 and window 1
     - Latest tracking finish after close, window 0 and window 1
   * - 1:1:1:1
     - 0.04% and 0.15%
     - 51,223 and 51,187 cycles
   * - 1:8:8:8
     - 0.13% and 0.22%
     - 51,201 and 51,165 cycles

Coverage
--------

``make coverage`` builds the tests of ``COVERAGE_LISTS`` with Verilator, with
line, branch and cover-point coverage and the assertions on, runs them, merges
their data and writes ``build/coverage/report.txt``. The run fails when a file
of ``rtl/ctr.f`` or the design total is below 90% of its lines or branches,
or when a cover point of ``dv/coverage/cover_points.txt`` is not hit, unless
``dv/coverage/known_misses.txt`` lists the file or point with its reason.
For a listed file the report prints every missed line and branch with the
reason that the list gives for it as ``FILE:LINE``, or ``NO REASON LISTED``.
Exclusions and their reasons are in ``dv/coverage/exclusions.txt``.

The runner keeps each test's outcome in ``build/coverage/results.json`` as
the test ends, beside the outcomes of earlier passes into the same folder. A
pass narrowed with ``ONLY`` therefore adds to an earlier one, and
``--report-only`` reports all of them together. ``--shortest-first`` runs the
shortest tests first, so that a pass that is stopped still holds the most
tests.

The set of CI takes the unit tests and the short directed top-level tests.
``make coverage COVERAGE_TOP=.`` takes every top-level test, which costs
Verilator far more than the simulator, because it runs the top level at
about 1,500 to 2,000 cycles a second with coverage. The estimate below takes
the cycles of each model case from its scenario (samples and drain) and those
of each directed test from its recorded simulator time, at 11,300 cycles a
second on the default build and 20,000 on the reduced build. Those times
include compiling and linking, so the directed figure is an upper bound
(``pps_latch`` was estimated at 220,000 cycles and ran 11,500).

.. list-table::
   :header-rows: 1

   * - Part of ``COVERAGE_TOP=.``
     - Runs
     - Cycles
     - CPU hours
   * - Model cases
     - 51
     - 200 million
     - 28 to 37
   * - Directed tests
     - 57
     - at most 91 million
     - at most 13 to 17
   * - ``long_handoff_search``
     - 2
     - no recorded time
     - not estimated
   * - Two top-level builds (543 s of CPU for the reduced build)
     - 2
     -
     - 0.3

The whole set therefore needs about 30 to 55 CPU hours, which is 5 to 9
hours on six cores and 15 to 27 hours on two.

Reference model cases
---------------------

A case is generated by the reference model from a scenario in
``dv/tests/cases/NAME.json`` for one build, and the testbench plays it with
``+CASE=DIR``. The test list runs the generator as the test's preparation
step. Every case line of the test list names its build, because the expected
records differ between builds.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Scenario
   * - ``track_warm``
     - Warm-started channel tracked with records bit-exact
   * - ``close_same_sample``
     - Windows of three channels closing in the same sample
   * - ``phase_continuity``
     - Carrier phase continuity across bursts
   * - ``doppler_zero_crossing``
     - Doppler through zero at closest approach at the pass's peak rate of
       -419 Hz/s, at 90 dB-Hz. The run holds 16 bursts (517,000 samples,
       18 ms) with the crossing in the middle, so the Doppler moves by
       7.4 Hz and the rms per-burst Doppler error (1.1 Hz) is a seventh of
       that change. The preparation fails unless the true Doppler, the NCO
       word of the channel's windows and the measured Doppler of the
       records all change sign, and the testbench compares the records bit
       for bit. Fewer bursts bring the first and last quarters of the
       records within the per-burst error of zero. With 12 bursts the
       preparation fails, because the measured Doppler of those quarters no
       longer carries the sign of the truth.
   * - ``retune_open_window``
     - Channels retuned while their windows are open
   * - ``edge_peak``
     - Correlator peak at the window edge
   * - ``two_satellites_overlap``
     - Two satellites overlapping within one Doppler bin
   * - ``ring_full``
     - One ring full while the others run
   * - ``bus_error``
     - Bus error on one ring
   * - ``axi_backpressure``
     - Per-ring backpressure within the stall bound
   * - ``lock_loss_reacquisition``
     - Loss of lock after a fade and reacquisition. The hand-off window is
       the first in pull-in, and the stream ends 1,500 samples after the
       record of the window after it, which is back in tracking.
   * - ``cold_acquisition``
     - Cold acquisition of a single burst ending in tracking
   * - ``four_burst_acquisition``
     - Cold acquisition combining four bursts over 17 hypotheses. Each
       next window is offered while the snapshot before it is still open,
       so its offer is held and captured at that snapshot's close, and the
       job combines windows 0 to 3. The reduced build refuses the four-burst
       ``ACQ`` write and acquires from one burst.
   * - ``combine_edge_rows``
     - Combined peaks on rows 0 and 63 verified over the guard rows, both
       channels handed off and tracking (default build only, because the
       reduced build refuses two-burst jobs)
   * - ``edge_rows_single_burst``
     - Single-burst peaks on rows 0 and 63 verified over the guard rows,
       handed off and tracking, in both builds. The stream ends 1,500
       samples after the first window in which both channels track, so the
       run holds seven windows of the first channel and five of the second.
       The noise is drawn as for the longer run that the case was tuned on.
   * - ``sched_cold_quota``
     - Six cold channels of one client on a 16-buffer quota, whose jobs queue
       for the engine behind each other
   * - ``generation_control``
     - The stream and channel of the generation wrap tests without a
       restart. The burst of window 0 is found, verified and handed off, and
       window 2 opens in pull-in. The acquisition registers, ``STATUS`` and
       ``BUF_IN_USE`` are read after the report.
   * - ``handoff_behind_engine_job``
     - A hand-off whose job waited for the engine behind another job of its
       client. In the default build it is still formed before its due time,
       which decides its window, although the specification's bound for a
       waiting job would allow the next one. In the reduced build it carries
       the present time.
   * - ``rate_gain_shift``
     - Warm start 400 Hz and 300 Hz/s off the truth with the pole-0.5 gains
   * - ``track_freq_step``, ``track_rate_step``
     - A 60 Hz Doppler step and a 400 Hz/s rate step at the shortest period
       with the pole-0.5 gains, at 66 dB-Hz. The step lies at sample
       127,500, after the end of burst 3 and before the preamble of burst 4
       (bursts counted from 0), so window 4 is the first to see it.
   * - ``track_rate_limit``
     - The largest gains drive the rate and jerk words to their limits,
       which the records' Doppler rate shows without a wrap. The stream
       ends 1,500 samples after the sixth record, the last that the longer
       run gave, and the noise is drawn as for that run.
   * - ``track_low_cn0``
     - 20 dB-Hz with a 15 dB-Hz lock threshold, so noise peaks bring large
       residual frequencies, with the pole-0.9 gains
   * - ``capture_behind_tracking_load``
     - A cold channel at *R* = 256 whose windows close 15 samples after
       those of 22 tracking channels with 64 offsets, while another
       channel's four noise peaks are verified, so its offer waits behind a
       verification and 22 tracking jobs. Its period leaves the next grid
       window 82 samples past the earliest settled start of a tracking
       window. The first window it offers once its client gets a slot must
       be captured. The preparation fails unless that offer follows the
       load and every snapshot epoch of the channel is at least
       ``OFFER_MARGIN`` samples after its window's update epoch, and the
       testbench compares the acquisition registers and ``OFFER_SKIPS`` of
       the two acquiring clients.
   * - ``refill_after_enable``
     - Three warm starts. The first channel's window 3 starts exactly
       settle(*R*) after its update epoch, moved by ``LEAD_STEP`` for each
       of the 3 windows before it that cannot settle, and is measured. The
       second channel's window 3 starts one sample earlier, so window 4 is
       opened and measured. The third channel's ``START`` lies 255 periods
       before its window 255, which starts settle(*R*) after the unmoved
       epoch, where its slot would lack most of its refill. It is opened
       after ``MAX_PASSES`` windows that cannot settle and marked, and its
       record is a miss with ``MISS_NOT_SETTLED``. The preparation fails
       unless the counts, the update time and the marks are as stated.
   * - ``catch_up_after_result``
     - Three warm starts more than 255 periods back, whose window 255 is
       opened marked with its start already past. Its result finds the grid
       3 periods behind. The first channel's window 259 starts exactly
       settle(*R*) after the update epoch moved by 3 × ``LEAD_STEP`` and is
       measured. The second channel's window starts one sample earlier, so
       window 260 is opened, where an epoch left unmoved after the result
       would have opened window 258. The third channel's grid is 252
       periods further back, so its 255 windows after the result cannot
       settle and window 511 is opened marked, and its record is a miss
       although the window holds a burst. The preparation fails unless the
       counts, the epochs and the marks are as stated.

Some checks need more windows than a top-level run can take, or test a rule
on both sides of its limit, so they run as reference model self-tests
(``make test-model``) on the model's own arithmetic, which the cases above tie
to the design bit for bit:

* the settling of a frequency step and a rate step within the periods of
  the tracking chapter's pole table, for its examples at the shortest
  period and at 281,250 samples and for pole 0 at ``PERIOD_MAX``
  (28,124,000 samples), the longest period that ``PERIOD`` takes, with the
  gains of each computed by the placement formulas,
* the settling test of an offered acquiring window on its snapshot start
  with ``OFFER_MARGIN``, after a cold start and after a result, at *R* = 64
  and 256, on both sides of the limit,
* the update epoch of a start after 1, 54, 55 and 254 windows that cannot
  settle, and the marked window after ``MAX_PASSES``, whose result is read
  as unsettled,
* the update epoch after a result after 1, 40 and 254 windows that cannot
  settle, on both sides of the limit, and a window marked again after the
  result of a marked window whose grid is still more than 255 periods
  behind,
* the hand-off search, accepted after ``HANDOFF_PASSES`` propagations and
  refused after one more,
* the write rules of ``PERIOD``, ``ACQ`` and ``IRQ_THRESHOLD``, and the
  clamp of the threshold by a smaller ring,
* the limits of *F* and *W* in propagation and of *F*, *W*, *J* and the rate
  and jerk corrections in a measurement, on both sides,
* the search-centre limit of an acquiring channel on both sides, reached by
  a centre that ramps with its rate after a loss of lock, by a cold start and
  a retune with ``CENTRE_FREQ`` beyond 40 kHz and by the windows of a start
  that cannot settle, and left alone by a warm start, a tracking or coasting
  channel and a hand-off search,
* the guard rows against the largest row shift of any bin inside the Doppler
  limit over a 3 s span at 1.5 GHz, for every *R* from 64 to 256,
* the hand-off window that the specification's bound would give to the
  waiting job of ``handoff_behind_engine_job``, which differs from the one
  that its due time gives.

The step cases run 13 windows, which shows the step and the first periods
after it. The residual that a settled step leaves (a sixteenth of a frequency step)
is below the per-burst noise, so the settling is checked in the self-tests, and
the cases check the records bit for bit.

Case files
~~~~~~~~~~

``samples.hex`` holds one stream word a line in 8 hex digits, with I in bits
11:0 and Q in bits 27:16. ``script.txt`` holds one command a line as
``<sample> <command> <arguments>``, sorted by sample index. A command applies
just before the sample with that index is offered. Sample indexes, cycles,
clients, latencies and burst numbers are decimal, and addresses, data and
masks are hex without a prefix.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Command
     - Action
   * - ``W <addr> <data> <prot>``
     - APB write, expect OKAY
   * - ``WE <addr> <data> <prot>``
     - APB write, expect PSLVERR
   * - ``R <addr> <expect> <mask> <prot>``
     - APB read, expect OKAY and (data & mask) = expect
   * - ``RE <addr> <prot>``
     - APB read, expect PSLVERR and zero data
   * - ``PPS <cycle>``
     - Raise ``pps_i`` for 8 cycles from that cycle of the sample's 16
   * - ``RESET <cycles>``
     - Hold ``rst_ni`` low for that many cycles
   * - ``AXI <client> <b_latency> <aw_stall> <w_stall>``
     - B latency of the client's ID in cycles, and the longest AWREADY and
       WREADY stalls (the largest given applies to all IDs)
   * - ``BERR <client> <burst>``
     - Answer that burst of the client, counted from 0 since reset, with
       SLVERR
   * - ``GAP <cycles>``
     - Hold ``s_axis_tvalid_i`` low for that many more cycles before the
       sample
   * - ``END <drain>``
     - Stop the stream, wait that many sample periods and check

``expected.txt`` holds ``REC <client> <slot> <w0> <w1> <w2> <w3>`` for each
record in the order it completes in the client's ring, with the four words in
16 hex digits each, ``HEAD <client> <value>`` and ``DROPS <client> <value>``
with decimal values, and optional ``MASK <w0> <w1> <w2> <w3>`` lines. The
set bits of the latest mask are left out of the comparison of the records
that follow it.

A record is compared when its burst completes with OKAY, in completion order
per client, slot and masked words both. At the end the testbench reads
``RING_HEAD`` and ``DROP_COUNT`` of every client and compares them with the
``HEAD`` and ``DROPS`` lines, and it fails any expected record that never
completed.

Corner cases
------------

Every corner case of the requirements has a named top-level test.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Corner case
     - Tests
   * - Doppler passing through zero at closest approach, at peak rate
     - ``case_doppler_zero_crossing``
   * - Two satellites' bursts overlapping within one Doppler bin
     - ``case_two_satellites_overlap``
   * - A peak at the edge of the time window
     - ``case_edge_peak``, ``case_combine_edge_rows`` (default build),
       ``case_edge_rows_single_burst``
   * - A channel retuned while its window is open
     - ``case_retune_open_window``
   * - One ring full while the others run
     - ``ring_full``, ``case_ring_full``

Each runs on both builds unless the table says otherwise.

CI set
------

``make ci`` runs every unit test and the top-level tests that
``dv/tests/tests.txt`` marks ``set=ci``. The mark ``set=ci`` takes every
build of its line, and ``set=ci:reduced`` or ``set=ci:default`` takes that
build alone. A line without the mark runs only in ``make regress``, which
runs every top-level test on every build of its line.

The set is kept small for ``.ci/run`` on two cores. It keeps at least one
top-level test of each feature, error, reset and corner case of the
requirements, and tests were left out of it for run time only. Its 29
top-level tests before the ones below took 2,973 CPU seconds of a two-core
run that took longer than the 90-minute limit, mostly in the unit tests and
the coverage step (``tools/README.rst`` gives the figures). The ramp
combine and the carrier phase are tested in the default build, and the
other rows mostly in the reduced build, which simulates faster.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Requirement
     - CI-set tests (build)
   * - Sample stream input and its hold-off
     - ``irq_set_clear`` (default), ``first_cycle`` (both)
   * - Channelizer NCO, CIC and FIR
     - Every model case below, whose records are compared bit for bit
   * - Window memory and per-client quotas
     - ``quota_owner`` (reduced), ``quota_in_use`` (default),
       ``sched_cold_quota`` (reduced)
   * - Acquisition engine, from matched filters to the peak list
     - ``case_two_satellites_overlap`` (reduced)
   * - Multi-burst ramp combine
     - ``sched_capture_first`` (default)
   * - Burst correlator timing, frequency and C/N0
     - ``case_two_satellites_overlap``, ``case_retune_open_window``
       (reduced)
   * - Carrier phase
     - ``case_phase_continuity`` (default)
   * - Tracking bank, next window, loss of lock and hand-back
     - ``warm_no_signal``, ``case_two_satellites_overlap`` (reduced)
   * - Scheduler job order, fences and owner changes
     - ``sched_set_fences``, ``sched_moved_job`` (reduced),
       ``sched_capture_first`` (default)
   * - Measurement DMA rings, head and tail pointers
     - ``warm_no_signal``, ``ring_full`` (reduced)
   * - Register pages and interrupts
     - ``regs_access``, ``irq_set_clear``, ``irq_pps`` (default),
       ``irq_threshold`` (reduced)
   * - Sample counter latched by PPS
     - ``pps_latch``, ``sample_count_carry`` (default)
   * - One record for every window, in window order
     - ``warm_no_signal`` (reduced), and the scoreboard of every test
   * - Client isolation of registers, quotas and DMA
     - ``regs_access`` (default), ``sched_set_fences``, ``sched_moved_job``,
       ``irq_threshold`` (reduced)
   * - Error: bus error on one ring
     - ``bus_error`` (reduced)
   * - Error: refused register access and out-of-range values
     - ``regs_access``, ``regs_limits`` (default), ``ring_idle``,
       ``quota_owner`` (reduced)
   * - Backpressure on the AXI write channel
     - ``backpressure_seed2`` (reduced)
   * - Reset: values of every register
     - ``regs_reset`` (both)
   * - Reset: in mid-traffic
     - ``reset_traffic`` (reduced)
   * - Reset: access in the first cycle after reset
     - ``first_cycle`` (both)
   * - Reset: random initial state
     - ``regs_reset_random`` (default)
   * - Corner: Doppler through zero at closest approach, at peak rate
     - ``case_doppler_zero_crossing`` (reduced)
   * - Corner: two satellites' bursts within one Doppler bin
     - ``case_two_satellites_overlap`` (reduced)
   * - Corner: a peak at the edge of the time window
     - ``case_edge_peak`` (reduced)
   * - Corner: a channel retuned while its window is open
     - ``case_retune_open_window`` (reduced)
   * - Corner: one ring full while the others run
     - ``ring_full`` (reduced)
   * - Sample time wrap at 2\ :sup:`48`
     - ``sample_count_wrap`` (reduced), ``collection_wrap`` (default)
   * - Corner: a four-burst collection at ``PERIOD_MAX`` with the most
       negative centre frequency and rate
     - ``period_max_collection`` (default)
   * - Error: window offer queue overflow and skipped offers
     - ``offer_queue_overflow`` (reduced)
   * - Error: hand-off of a search that took too long
     - ``long_handoff_search`` (reduced)
   * - Snapshot capture behind a tracking load
     - ``case_capture_behind_tracking_load`` (reduced)
   * - Refill of slots after a start far in the past
     - ``case_refill_after_enable`` (reduced)
   * - Windows after a result that cannot settle
     - ``case_catch_up_after_result`` (reduced)
   * - Multi-burst collection on consecutive windows
     - ``sched_consecutive_bursts`` (default)
   * - Stops of channels whose records wait on a slow bus
     - ``pacing_stop_catch_up``, ``pacing_stop_tracking`` (reduced)
   * - Record pacing: restarts within one stall of a slow bus, and a
       hand-off beside a held catch-up
     - ``pacing_restart_storm``, ``pacing_handoff_held`` (reduced)

The set runs the ramp combine at the top level in ``sched_capture_first``
and ``sched_consecutive_bursts``, which check when the results come back and
which windows the bursts came from, but not the combined map.
``sched_consecutive_bursts`` runs on the default build, because the reduced
build has no multi-burst collection (its own expectation runs in ``make
regress``). The unit tests ``acq_engine`` and ``acq_engine_random`` compare
every combined cell with the model, and ``case_four_burst_acquisition`` and
``case_combine_edge_rows`` check the combine against the model at the top
level in ``make regress``.

Each test that joined the set after its first selection runs on the reduced
build, which costs less CPU, because the case it covers does not depend on the
ramp combine or the carrier phase. The other build of each runs in ``make
regress``. The seconds below are either the CPU seconds of one run measured by
``make regress`` with ``JOBS=2`` on a shared machine, on an empty simulator
cache, or the runner's record in ``dv/tests/durations.txt``, which holds the
wall seconds of an 8-job run.

.. list-table::
   :header-rows: 1
   :widths: 32 18 50

   * - Test
     - Seconds (reduced)
     - Reason for the build
   * - ``sample_count_wrap``
     - 233 (record)
     - The wrap of the sample time and its records are the same in both
       builds. The cold channel takes one-burst jobs in the reduced build, so
       a two-burst collection across the wrap runs only in ``make regress``.
   * - ``offer_queue_overflow``
     - 167 (record)
     - Every job has one burst in both builds, so the offers and skips are
       the same.
   * - ``long_handoff_search``
     - 251 (CPU)
     - In both builds the hand-off reaches the tracking bank about 255
       periods after the set's peak, and the refusal and its answer time are
       checked in both.
   * - ``case_capture_behind_tracking_load``
     - 355 (CPU)
     - The snapshot epoch and the skipped offers do not depend on the
       combine.
   * - ``case_refill_after_enable``
     - 168 (CPU)
     - The start epoch and the marked windows are the same in both builds.
   * - ``case_catch_up_after_result``
     - 148 (CPU)
     - The moving update epoch after a result and the marked windows are the
       same in both builds.
   * - ``pacing_stop_catch_up``
     - 25 (CPU)
     - The catch-ups, their holds and stops and the records of windows that
       cannot settle do not depend on the combine or the carrier phase.
   * - ``pacing_stop_tracking``
     - 38 (CPU)
     - The holds of the stops do not depend on the combine. The phase-valid
       flag of a measured record is checked on the default build in ``make
       regress``.
   * - ``pacing_restart_storm``
     - 111 (CPU)
     - The restarts, holds and records do not depend on the combine or the
       carrier phase.
   * - ``pacing_handoff_held``
     - 70 (CPU)
     - The set holds one burst in the reduced build and two in the default,
       and the held catch-up, the discarded hand-off and its answer are the
       same in both.

A test listed in ``dv/tests/known_failures.txt`` stays in the set. The
runner prints it as ``KNOWN`` with the reason from the list and does not fail
the run for it, but a time-out of such a test fails the run, because it is no
verdict. A listed test that passes is printed as passed and named again in the
summary that ends ``make test-sim`` and ``make ci``, so that its line can be
removed from the list.

No top-level test of the set loads acquisition until tracking could miss a
window. The correlator's tracking-first reservation is proved by ``make
formal`` and tested by the unit test ``sched_reserve``, and the engine
shares are measured by ``make fairness`` outside CI.

Disk use
--------

The runners delete what no later step reads, so a clean ``make ci`` needs
little free disk. The test runner deletes a simulator image, its kept link
and the workers' copies of both once the last queued test of that image has
ended, and each worker's cache folder when the worker has no test left. The
coverage runner keeps the executable, ``build.log`` and ``command.txt`` of each
Verilator build, so that a later run still finds the build up to date, and
deletes its objects, archives, generated C++ and precompiled headers. Of each
passed coverage run it keeps ``sim.log``, ``prep.log`` and ``coverage.dat``,
and of a failed run every file. A deliberate fault's copy of ``rtl`` and
``dv`` is deleted when its run ends, and only the log of a killed fault is
kept. To keep all of these for a later run, set ``KEEP_INTERMEDIATE=1``.

``make ci`` prints ``df -h .`` at its start and at the start of each stage,
and the end line of each step gives the free space. It fails at once when
less than ``CI_DISK_GB`` (6 GB) is free. When a write finds the disk full, the
runner stops with ``no space left on the device`` and the free space, and the
step's ``FAILED`` line names the free space as well. ``tools/README.rst``
gives the size of ``build`` measured during a clean ``.ci/run``.

Lint
----

The testbench is linted on both builds with the design, by Verilator
(``--lint-only -Wall --timing``, with the waivers and their reasons in
``dv/tb/ctr_tb.vlt``) and by slang:

.. code-block:: text

   verilator --lint-only -Wall --timing --top-module ctr_tb dv/tb/ctr_tb.vlt \
     -f rtl/ctr.f -f dv/tb/ctr_tb.f
   slang --top ctr_tb -f rtl/ctr.f -f dv/tb/ctr_tb.f

Random initial state
--------------------

The lines of the test list with ``random=N`` start the design's state from
random values with the fixed seed *N*, so that no control path relies on an
initial value. Every register of the design must still reach its reset value
in reset, and the test must pass as it does from a known state.

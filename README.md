# Cetara-NAV

Cetara-NAV is a 24-channel L-band navigation baseband for LEO burst signals,
written in SystemVerilog. It takes complex 12-bit samples at 28.125 MS/s,
acquires the operator's TDMA bursts over ±40 kHz of Doppler and ±400 Hz/s of
Doppler rate, tracks them from burst to burst, and writes one 32-byte record
per expected burst window into the ring of the software client that owns the
channel. Four isolated clients share the block through APB register pages and
a 64-bit AXI4 write master.

```
 AXIS I/Q -> ingest -> channelizer (2 lanes x 16 slots) -> window capture -> window memory
                          ^ NCO updates                      |    |            |        |
                          |                                  |    v            v        v
 APB -> registers <-> scheduler (slots, buffers, jobs)       | window queue correlator  acquisition
                          |      ^                           |    |            |     engine
                          v      |                           v    v            |        | peaks
                       tracking bank <------- results in close order <---------+--------+
                          |
                          v
                    measurement DMA -> AXI4 write master -> four client rings
```

## Features

- Channelizer with 32 slots on two lanes, each with a 32-bit phase, 64-bit
  frequency accumulator and 32-bit rate NCO, a fourth-order CIC decimating by
  any R from 64 to 256, and a 31-tap compensating FIR. Decimated samples carry
  compensated timestamps and the NCO state of their first sample.
- Window capture into an 88-buffer window memory, with close events in close
  order and channel order among equal close times, and a snapshot pool with
  per-client quotas and whole-job reservation.
- Burst correlator with 16 segment sums per offset for up to 64 offsets,
  interpolated timing to 1/64 input sample, frequency from segment phase
  differences, carrier phase and C/N0.
- Tracking bank with one pipelined datapath for all 24 channels, a
  third-order carrier-aided predictor, lock states, loss of lock with a
  re-acquisition grid that follows the last prediction, and NCO updates at an
  exact update epoch.
- Acquisition engine with partial matched filters and 16-point FFTs over 16
  segments, a 64-offset by 256-bin map per burst, a multi-burst ramp combine
  over up to four bursts and 17 rate hypotheses, CA-CFAR and an eight-entry
  peak list, with peaks verified on the correlator before hand-off.
- Scheduler for acquisition slots, snapshot captures and jobs, generation
  checks on every job and hand-off.
- Measurement DMA with 24-record queues per client, per-client write IDs,
  drop counting that never stalls tracking, bus-error stop of one ring and a
  draining disable.
- APB register block with a privileged management page, four client pages
  with owner-only channel windows, shadow and active channel configuration,
  interrupts and a PPS latch. The C register header is `include/ctr_regs.h`.

Build parameters: `COMBINE_EN` (ramp combine) and `CARRIER_PHASE_EN`
(cycle counters and carrier phase), both 1 by default. Lint and tests run on
the default build and on the build with both at 0.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Design, file list `rtl/ctr.f`, top `ctr_top` |
| `doc/` | Specification: `interface.rst` (ports, registers, records), `architecture.rst`, one chapter per unit, `verification.rst`, `design_review.rst` |
| `dv/` | Testbenches, reference model, test lists, mutants, coverage and formal set-up |
| `syn/` | Timing constraints and table generators |
| `include/` | C register header |
| `tools/` | Everything that names the team's tools (see `tools/README.rst`) |

## Running

The test command, which CI runs, is

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on both builds, and Verible
formatting of every RTL file with the flags in `rtl/format.flags`), `make
elab` (whole-design read for latches, loops, undriven and multiply driven
nets on both builds), the reference model self-tests and `make formal` (the
proofs in `dv/formal/`) side by side, then `make test-sim` (every unit and
top-level simulation in `dv/tests/unit.txt` and `dv/tests/tests.txt`, with
assertions on, directed and random on fixed seeds) beside `make
mutant-proofs` (the equivalence proofs in `dv/mutants/equivalent/`), then
`make coverage` and
`make mutants` (each deliberate test fault of `dv/mutants/mutants.tsv`
applied to a copy and run against its test). Tests listed in
`dv/tests/known_failures.txt` are reported but do not fail the run. The
runners start the longest tests first, from the times recorded in
`dv/tests/durations.txt` (`make test-sim RECORD=1` records them).

The concurrent form of every proved property (`dv/formal/*_props.sv`, bound
by `*_bind.sv`) also runs in the simulations: the top-level tests compile
`dv/tests/top.f`, which names them, and the correlator, DMA and window unit
tests add their checker's list (`dv/formal/*_check.f`). All top-level tests
of a build compile to one image, which the test runner compiles once and
shares between its workers, each of which keeps a simulator cache of its
own in `build/sim-cache` (up to about 1 GB per image and worker; the reason
is in `tools/README.rst`).

`make coverage` measures line and branch coverage with Verilator and fails
below 90% of either. In CI it runs every unit test, the short directed
top-level tests and three model cases (`COVERAGE_TOP` in the Makefile),
because a model case runs six to ten times slower with coverage than in the
simulator.
`make coverage COVERAGE_TOP=.` runs every top-level test. Exclusions and
their reasons are in `dv/coverage/exclusions.txt`, the cover points in
`dv/coverage/cover_points.txt`.

Python 3 with NumPy, SciPy and pytest, Verilator, slang and Verible are
needed; `.ci/run` installs the Python packages, and Verible where it is
missing. A single test runs with `make test-sim ONLY=name`. The top-level
tools are described in `tools/README.rst`.

Other targets, outside CI: `make accuracy` (T2), `make detection` (T1),
`make fairness` (T3 on the scheduler), `make load` (T3 and T4 on the whole
design), `make synth` and `make synth-units`.

## Measured results

Each figure names the make target that measured it. Targets T1 to T4 are
the customer's.

| Target | Figure | Measured by |
|---|---|---|
| T1: Pd 0.9 at 1e-3 false alarms per map, four bursts combined at rates up to ±400 Hz/s, within 0.5 dB of the floating-point model | Met on the fixed-point model with a grid offset per snapshot: 40.31 dB-Hz against 40.27 dB-Hz, +0.03 dB (R = 256, 17 hypotheses, grid offsets uniform in 0 to R - 1, 400 noise maps for the threshold, 200 signal trials at each of 15 C/N0 points, paired draws; each Pd has a 95% interval of about ±0.04) | `make detection` |
| T2: per-burst Doppler and timing RMS within 1.25 times the floating-point model's, 40 to 55 dB-Hz | Met on the fixed-point model: ratios 0.999 to 1.001 for timing and Doppler at 40, 45, 50 and 55 dB-Hz, 200 bursts each (196 detected at 40 dB-Hz) | `make accuracy` |
| T3: each client's engine share within 5% of its weight over every 100 ms, no tracking window missed | Met on the scheduler RTL with behavioural engine, correlator and tracking models, one 100 ms window per weight set at R = 64: worst share error 0.04% (1:1:1:1), 0.22% (1:2:3:4), 0.13% (1:8:8:8) in the default build and 0.09%, 0.09%, 0.49% in the reduced build. Engine busy 100% (default) and 99.76% (reduced). The worst tracking window finished 51,220 cycles after its close, against a 65,536-cycle epoch. Not yet measured on the whole design over 100 ms (see known issues). | `make fairness` |
| T4: four-burst, 17-hypothesis combine within 20 ms of the last burst | Job time 36,096 cycles (80.2 µs) at R = 64 from the engine's formula, asserted on every four-burst 17-hypothesis job of the engine's unit test. Not measured at the top level under load. | `make test` (`acq_engine`) |

The fixed-point model's bit-exact agreement with the RTL is shown by the
model cases of `make test` (records compared word for word) and, for the
acquisition engine, by every map cell, combined cell and peak list of the
`acq_engine` unit tests.

Timing at the ASAP7 slow corner, 2,222 ps, netlist timing before placement:

| Unit alone (`make synth-units`) | Worst setup slack (ps) |
|---|---|
| `ctr_acq_engine` | +27.4 |
| `ctr_correlator` | +98.4 |
| `ctr_regs` | +61.7 |
| `ctr_scheduler` | +16.2 |
| `ctr_track` | +12.7 |
| `ctr_channelizer` | +43.8 (before this round, not rerun) |
| `ctr_dma` | +28.9 (before this round, not rerun) |
| `ctr_wcapture` | +314.0 (before this round, not rerun) |
| `ctr_wmem` | +840.0 (before this round, not rerun) |

The whole default design (`make synth`, after the second timing pass) has
883,694 cells, 305,858 µm² and 471 RAM macros, with a worst setup slack of
-146.0 ps (+24.0 ps with the synthesis tool's layout estimate). The units
that meet the clock alone miss it by small margins in the whole design:
tracking bank -146.0 ps (a multiplier of the predictor), correlator
-72.5 ps, scheduler -57.5 ps, registers -20.1 ps (the ring tail range
check) and channelizer -1.7 ps. Place and route, the equivalence check and
the fast corner have not been run.

Proofs (`make formal`, in CI): the ring invariants of the DMA (every record
written once or counted as dropped, HEAD within TAIL plus the ring size, no
write outside the ring, at most four bursts per client) and the correlator's
tracking-first reservation are proved unbounded; record order on the bus is
proved to depth 12, and the buffer pool's quota and no-double-grant checks to
depth 14.

Coverage (`make coverage`, in CI, over every unit test, the directed
top-level tests and two model cases on both builds): 98.9% of lines (5,052
of 5,106) and 98.2% of branches (5,814 of 5,920) of the RTL, with 13 of the
14 cover points hit. Three files stay below 90% on their own and one cover
point is missed; they are listed with their reasons in
`dv/coverage/known_misses.txt` and below.

## Known issues

Each line is a failing test, a missed target, a weakness or a part not
built, with its reason.

- Timing: the whole design misses 450 MHz by 146.0 ps after the second of
  the two closure passes (figures above), although every reworked unit meets
  it alone. The misses are thin multiplier and compare paths that move by
  tens of picoseconds between synthesis runs.
- `make pnr` (place and route, equivalence of the routed netlist, gate-level
  start from X) does not exist yet.
- T3 and T4 are not measured on the whole design over 100 ms windows. `make
  load` runs the load scenario (24 tracked channels, four clients saturating
  the engine with four-burst, 17-hypothesis searches), but the simulator ran
  at about 3,700 cycles per second on this design, so a 100 ms window (45
  million cycles) takes hours, and the Verilator build of the load run did
  not finish compiling. The only run was one shortened window of 65,536
  samples (2.33 ms) at 1:2:3:4, with the engine 99.83% busy, no window
  missed and no drop. With 29 jobs in that window one job is 3.4% of a
  share, so it says nothing about T3.
- `make fairness` ran one 100 ms window per weight set, not the two that its
  default asks for, because the simulator restarted the longer runs.
- Acquisition: a combined peak on row 63, and in one noise draw on row 0,
  fails its verification as an edge result, so no hand-off follows and a
  channel whose satellite sits at the edge of the window can stay in
  acquisition (`case_combine_edge_rows`, which matches the model).
  Verifying over the snapshot's guard rows would remove it.
- Acquisition: with grid offsets the guard rows cover 2,176 instead of 2,304
  input samples, so over a 3 s span bins near ±40 kHz can be partial below
  about 1.55 GHz when two snapshots' grid offsets differ by nearly R.
- Tracking: the jerk term always takes 1/8 of the rate correction, so a step
  response decays by only about 0.87 per period in its tail, and a
  frequency step above P / 2.25 frequency words wraps the rate word (about
  95 Hz at the shortest period). At the shortest period with the gains that
  remove a step in one period, the tracked rate is noisy at 50 dB-Hz
  (`case_rate_gain_shift`).
- Per-burst Doppler from one burst is about 12 times the Cramér-Rao bound at
  40 dB-Hz in both the fixed-point and floating-point models (`make
  accuracy`), a property of the segment phase-difference estimator.
- With an idle engine the hand-off due time never decides the hand-off
  window, so no top-level case shows the due time deciding it. Under
  contention the reference model still refuses a hand-off whose window
  would differ between the due time and its bound.
- `doppler_zero_crossing` moves the true Doppler by only about 5 Hz over
  its span, so the sign changes in its records are measurement noise rather
  than the crossing at peak rate.
- Deliberate test faults (`make mutants` and `make mutant-proofs`, in CI):
  of the 30 in `dv/mutants/mutants.tsv`, M18 is waived on its argument; M06
  and M26 are proved equivalent by Yosys equivalence scripts of the window
  capture and of the tracking bank with their blocks cut out
  (`dv/mutants/equivalent/M06.ys`, `M26.ys`), and M09, M12, M15 and M21 by
  eqy, each with its reason in the table. M22 is open and does not fail CI:
  no legal test can kill it and a proof of the scheduler alone cannot settle
  it (its reason is in the table and the lead's findings). The eqy proof of
  M12 gave no answer within 30 minutes on 2 jobs at a load average of 45,
  so `make mutant-proofs` allows it an hour.
- The buffer pool's quota proof is bounded (depth 14), and the correlator
  proof cuts the datapath and bounds jobs at 8 cycles.
- No top-level test wraps the 48-bit sample counter; `sample_count_carry`
  covers the 32-bit carry and the window unit test covers the wrap.
- `case_sched_cold_quota` (both builds) fails in its preparation: the
  reference model refuses the case, because six channels' jobs queue for the
  engine behind each other and the model does not predict when a queued job
  starts or when its hand-off forms. The directed test `sched_cold_quota`
  runs the same scenario without records and passes. Listed in
  `dv/tests/known_failures.txt`, and marked as an expected failure in the
  model self-tests.
- Coverage: the cover point `OfferQueueOverflow` is never hit, because no
  test overflows the scheduler's window offer queue; it is listed in
  `dv/coverage/known_misses.txt` and does not fail CI. The earlier misses are
  resolved: the uncovered lines of `ctr_mult.sv` were its elaboration-time
  sizing functions and the missed branches of `ctr_ram_sp.sv` its guards for
  rows past a bank's depth, which the window memory never addresses (both
  excluded with their reasons, and 100% of the rest in the acquisition and
  window unit tests), and the missed branch of `ctr_top.sv` was the tracking
  side of the abort merge, which `case_retune_open_window`, now in the CI
  coverage set, takes (run by hand in the default top-level coverage build:
  272 checks passed, every line and branch of `ctr_top.sv` hit, 899 s of CPU).
- CI time does not allow coverage over every top-level test: a model case
  runs six to ten times slower with coverage. CI takes the short directed
  top-level tests and three model cases (`COVERAGE_TOP` in the Makefile), and
  `make coverage COVERAGE_TOP=.` is to run once before release; it has not
  been run yet, so no figure over every top-level test exists.
- Not every test has been run under Verilator: the unit tests, the directed
  top-level tests and two model cases pass there (the coverage run); the
  other top-level tests have been run only in the simulator.
- CI is far above its half-hour aim. One `.ci/run` on 8 jobs took 67
  minutes up to the end of coverage: about 3 minutes for lint, elab, the
  model self-tests and the proofs side by side, 37 minutes for the 151
  simulations and 27 minutes for coverage (each top-level Verilator build
  takes about 13 minutes, and a model case about 15 minutes with coverage).
  Its mutant step was not reached in that run; the mutants, run on their
  own on 3 jobs, took under 10 minutes. The longest simulations are
  `sched_capture_first.default` (687 s), `sched_cold_quota.default` (428 s)
  and `warm_no_signal.default` (423 s). Since then the simulator's cache is
  kept per worker, so a run no longer rebuilds the linked code that another
  run spoiled (up to about 80 s of CPU each, `tools/README.rst`), every
  top-level test of a build shares one image, and coverage builds two
  top-level images instead of three; `make ci` has not been timed since,
  because the machine was never quiet (load average 40 to 55 on 8 cores).
  `dv/tests/durations.txt` holds only the unit tests; from those (1,352 s
  in all) and the 37 to 50 minutes that the 151 simulations took on 8 jobs,
  the simulations alone come to about 2.5 to 3.5 hours of one job, so
  `JOBS=2` needs that run time to fall about threefold to meet 100 minutes.

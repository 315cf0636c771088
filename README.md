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

It runs `make lint` (Verilator `-Wall` and slang on both builds), `make elab`
(whole-design read for latches, loops, undriven and multiply driven nets on
both builds), `make test` (reference model self-tests, then every unit and
top-level simulation in `dv/tests/unit.txt` and `dv/tests/tests.txt`, with
assertions on, directed and random on fixed seeds), `make formal` (the
proofs in `dv/formal/`) and `make mutants` (each deliberate test fault of
`dv/mutants/mutants.tsv` applied to a copy and run against its test). Tests
listed in `dv/tests/known_failures.txt` are reported but do not fail the run.
Python 3 with NumPy, SciPy and pytest is needed; `.ci/run` installs them. A
single test runs with `make test-sim ONLY=name`. The top-level tools are
described in `tools/README.rst`.

Other targets, outside CI: `make accuracy` (T2), `make detection` (T1),
`make fairness` (T3), `make coverage`, `make synth` and `make synth-units`.

## Measured results

Each figure names the make target that measured it. Targets T1 to T4 are
the customer's.

| Target | Figure | Measured by |
|---|---|---|
| T1: Pd 0.9 at 1e-3 false alarms per map, four bursts combined at rates up to ±400 Hz/s, within 0.5 dB of the floating-point model | Met on the fixed-point model: 40.61 dB-Hz against 40.50 dB-Hz, +0.11 dB (R = 256, 17 hypotheses, 400 noise maps for the threshold, 200 signal trials at each of 15 C/N0 points, paired draws; each Pd has a 95% interval of about ±0.04) | `make detection` |
| T2: per-burst Doppler and timing RMS within 1.25 times the floating-point model's, 40 to 55 dB-Hz | Met on the fixed-point model: ratios 0.999 to 1.001 for timing and Doppler at 40, 45, 50 and 55 dB-Hz, 200 bursts each (196 detected at 40 dB-Hz) | `make accuracy` |
| T3: each client's engine share within 5% of its weight over every 100 ms, no tracking window missed | Met on the scheduler RTL with behavioural engine, correlator and tracking models: worst share error 0.16% (1:1:1:1), 0.16% (1:2:3:4), 0.25% (1:8:8:8), two 100 ms windows per weight set at R = 64, worst tracking window finished 49,176 cycles after close against a 65,536-cycle epoch | `make fairness` |
| T4: four-burst, 17-hypothesis combine within 20 ms of the last burst | Job time 36,096 cycles (80.2 µs) at R = 64 from the engine's formula, asserted on every four-burst 17-hypothesis job of the engine's unit test. Not measured at the top level. | `make test` (`acq_engine`) |

The fixed-point model's bit-exact agreement with the RTL is shown by the
model cases of `make test` (records compared word for word) and, for the
acquisition engine, by every map cell, combined cell and peak list of the
`acq_engine` unit test.

Timing at the ASAP7 slow corner, 2,222 ps, netlist timing before placement
(`make synth-units`), after the first timing pass:

| Unit | Worst setup slack (ps) |
|---|---|
| `ctr_channelizer` | +43.8 |
| `ctr_dma` | +28.9 |
| `ctr_wcapture` | +314.0 |
| `ctr_wmem` | +840.0 |
| `ctr_correlator` | -90.6 |
| `ctr_track` | -182.7 |
| `ctr_scheduler` | -193.6 |
| `ctr_acq_engine` | -282.4 |
| `ctr_regs` | -324.8 (before the pass, not yet reworked) |

The whole default design (`make synth`, before the timing pass) had 765,870
cells, 286,118 µm² and 471 RAM macros, with a worst slack of -332 ps. It was
not synthesized again after the pass. Place and route, the equivalence check
and the fast corner have not been run.

Proofs (`make formal`, in CI): the ring invariants of the DMA (every record
written once or counted as dropped, HEAD within TAIL plus the ring size, no
write outside the ring, at most four bursts per client) and the correlator's
tracking-first reservation are proved unbounded; record order on the bus is
proved to depth 12, and the buffer pool's quota and no-double-grant checks to
depth 14.

Coverage (`make coverage`, outside CI, unit tests only, measured before the
timing pass): 85.9% of lines and 98.0% of branches.

## Known issues

Each line is a failing test, a missed target, a weakness or a part not
built, with its reason.

- Timing: 450 MHz is missed by the correlator, tracking bank, scheduler,
  acquisition engine and registers (figures above). The remaining paths are
  the CORDIC and divider stages, the engine's combine coefficients, the
  tracking bank's result entry, the scheduler's dispatch, and the APB address
  decode straight into register state. One of the two allowed closure passes
  has been made.
- `make pnr` (place and route, equivalence of the routed netlist, gate-level
  start from X) does not exist yet.
- Coverage is below the 90% target and not in CI: the gain table is read only
  at the decimations the tests use (15% of its lines), the registers,
  scheduler and top level are not in the coverage run, and the DMA and
  tracking unit testbenches fail their checks under Verilator while passing
  in the simulator.
- T4 is shown by the engine's job-time formula and a unit-test assertion, not
  by a top-level measurement under load.
- The top-level tests for the cold-start quota case, a channel moved between
  clients, a capture overtaking retained-set searches and the retained-set
  fences are not written; these cases run only in the scheduler's unit test.
- Acquisition: a job does not carry the start its snapshots were asked for,
  so each snapshot's 0 to R - 1 sample offset on the decimation grid is not
  removed and the bursts of a combine can sit one row apart, losing up to
  half of an early burst's power in the worst case.
- Tracking: the 16-bit rate gain cannot remove a frequency error in one
  period for periods below 262,144 samples (9.3 ms).
- Correlator: with fewer than 10 offsets the off-peak noise estimate has no
  offsets, so C/N0 reads 0 and the window is never measured, although
  `FORMAT` accepts 3 to 64 offsets.
- A channel's first acquiring window is skipped unless `START` is at least
  (G + 20 + offsets / 2) R + 64 samples after the enable.
- A window close waits until both lanes have delivered a later output, so it
  does not leave while the input stream is stopped.
- Per-burst Doppler from one burst is about 12 times the Cramér-Rao bound at
  40 dB-Hz in both the fixed-point and floating-point models (`make
  accuracy`), a property of the segment phase-difference estimator.
- No bound is stated on the time from the last snapshot's close to the
  hand-off, so the reference model refuses a case in which that time decides
  the hand-off window.
- In the reduced build the engine is busy 94% under saturation, because the
  scheduler holds an engine result while its verification waits behind
  tracking windows. A collection holds its acquisition slot between captures,
  so at most 8 collections run at once.
- Deliberate test faults (`make mutants`, in CI): of the 30 in
  `dv/mutants/mutants.tsv`, M06 and M18 are waived and M09, M12 and M21 are
  proved equivalent, with their reasons in the table. M15, M22 and M26
  survive their tests and have no test or proof yet, so they are listed
  there as open and do not fail CI.
- The buffer pool's quota proof is bounded (depth 14), and the correlator
  proof cuts the datapath and bounds jobs at 8 cycles.
- `warm_no_signal.default`, `case_cold_acquisition.default` and
  `case_lock_loss_reacquisition.default` fail: in the default build the FFT
  twiddle rounding assertions fire in the map pipelines that a one-burst job
  leaves unused, because their snapshot copies hold unknown data. Every record
  of these runs matches its expected value, and the same cases pass in the
  reduced build. The unused pipelines should be fed zeros. The three runs are
  listed in `dv/tests/known_failures.txt` and do not fail CI.
- `make elab` warns that 24-entry arrays are indexed by 5-bit channel numbers
  in the tracking bank and scheduler; simulation asserts the indices below
  24.
- CI takes longer than the ten-minute aim because the top-level tests run
  about two million cycles each.

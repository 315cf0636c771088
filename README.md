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
  interpolated timing to 1/64 input sample, frequency from the products of
  every pair of segments weighted by their distance, carrier phase and C/N0.
- Tracking bank with one pipelined datapath for all 24 channels, a
  third-order carrier-aided predictor whose state and corrections saturate at
  their ranges, with its own jerk gain and gains set by pole placement, lock
  states, loss of lock with a re-acquisition grid that follows the last
  prediction, an acquiring search centre held within ±40 kHz, a disable
  that is held until the channel's stop is taken, and NCO updates at an
  exact update epoch. A channel's records of windows that cannot settle
  wait for its previous record to leave the owner's DMA queue, a stop waits
  for it too, and the update epoch of a catch-up does not depend on that
  pacing, so a queue never holds two records of one channel.
- Acquisition engine with partial matched filters and 16-point FFTs over 16
  segments, a 64-offset by 256-bin map per burst, a multi-burst ramp combine
  over up to four bursts and 17 rate hypotheses, guard rows that cover
  ±40 kHz over a 3 s span across the whole carrier range, CA-CFAR and an
  eight-entry peak list. Peaks are verified on the correlator over a window
  centred on the peak row, so a peak on the first or last row hands off.
- Scheduler for acquisition slots, snapshot captures and jobs, weighted
  deficit round robin of the engine, generation checks on every job and
  hand-off, exact however often a channel's 4-bit generation wraps while
  its work waits. A multi-burst collection holds its next offer until the open
  capture closes, so it captures consecutive windows, and each client's
  skipped offers are counted in ``OFFER_SKIPS``. A job found stale at the
  head of a queue is dropped from that queue alone.
- Measurement DMA with 24-record queues per client, per-client write IDs,
  drop counting that never stalls tracking, a queued-record bit per client
  and channel that paces catch-up records and stops, bus-error stop of one
  ring and a draining disable.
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
| `dv/` | Testbenches, reference model, test lists, mutants, coverage and formal set-up, gate-level RAM models |
| `syn/` | Timing constraints, layout settings (`syn/pnr/`), the layout check and table generators |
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
proofs in `dv/formal/`) side by side. It then runs `make test-sim` (every
unit test of `dv/tests/unit.txt` on its builds, and the top-level CI set of
`dv/tests/tests.txt`, with assertions on, directed and random on fixed
seeds) beside `make mutant-proofs` (the equivalence proofs in
`dv/mutants/equivalent/`) and the coverage builds, then `make coverage` and
`make mutants` (each deliberate test fault of `dv/mutants/mutants.tsv`
applied to a copy and run against its test). Each stage prints the wall and
CPU time of its steps.

The CI set is the lines of `dv/tests/tests.txt` marked `set=ci`, on every
build of the line or on the one named after the colon. It keeps at least one
test of each feature, error case, reset case and corner case of the
requirements; `doc/verification.rst` gives the set, the case each test
covers and the reason for its build. `make regress` runs every line of
`dv/tests/tests.txt` on every build. Tests listed in
`dv/tests/known_failures.txt` are printed as known failures with their reason
and do not fail the run, a time-out of such a test does, and a listed test
that passes is named in the summary. The runners start the longest tests
first, from the times in `dv/tests/durations.txt`. A single test runs with
`make test-sim ONLY=name` (CI set) or `make regress ONLY=name`.

The concurrent form of every proved property (`dv/formal/*_props.sv`, bound
by `*_bind.sv`) also runs in the simulations: the top-level tests compile
`dv/tests/top.f`, which names them, and the correlator, DMA and window unit
tests add their checker's list (`dv/formal/*_check.f`). Every top-level test
also checks that no tracking NCO update reaches the channelizer after its
epoch. All top-level tests of a build compile to one image. Each worker
keeps a simulator cache of its own in `build/sim-cache` (the reason is in
`tools/README.rst`).

`make coverage` measures line and branch coverage with Verilator and fails
below 90% of either in any file not listed in `dv/coverage/known_misses.txt`,
and on any cover point of `dv/coverage/cover_points.txt` that is not hit. It
runs every unit test and the short directed top-level tests (`COVERAGE_TOP`
in the Makefile), because Verilator runs the top level at about 1,500 to
2,000 cycles a second with coverage. Exclusions and their reasons are in
`dv/coverage/exclusions.txt`.

Python 3 with NumPy, SciPy and pytest, Verilator, slang, Verible, Yosys and
SymbiYosys are needed; `.ci/run` installs the Python packages, and Verible
where it is missing. The team's own tools are described in
`tools/README.rst`.

Other targets, outside CI: `make regress`, `make accuracy` (T2), `make
detection` (T1), `make fairness` (T3 on the scheduler), `make load` and
`make load-verilator` (T3 and T4 on the whole design), `make synth` and
`make synth-units`, `make pnr` (layout of every unit, `make pnr
UNIT=ctr_dma` for one) and `make gate-sim` (the top-level testbench on the
synthesized netlist).

## Measured results

Each figure names the make target that measured it. Targets T1 to T4 are
the customer's.

| Target | Figure | Measured by |
|---|---|---|
| T1: Pd 0.9 at 1e-3 false alarms per map, four bursts combined at rates up to ±400 Hz/s, within 0.5 dB of the floating-point model | Met on the fixed-point model with the guard rows of every R and a grid offset per snapshot: 40.44 dB-Hz against 40.40 dB-Hz, +0.04 dB (R = 256, 17 hypotheses, grid offsets uniform in 0 to R - 1, 400 noise maps for the threshold, 200 signal trials at each of 15 C/N0 points, paired draws) | `make detection` |
| T2: per-burst Doppler and timing RMS within 1.25 times the floating-point model's, 40 to 55 dB-Hz | Met on the fixed-point model: ratios 0.999 to 1.001 for timing and Doppler at 40, 45, 50 and 55 dB-Hz, 200 bursts each. Doppler RMS 288, 179, 94.8 and 48.8 Hz, which is 1.04, 1.15, 1.08 and 0.99 times the Cramér-Rao bound. Timing RMS 4.6, 3.2, 1.2 and 1.2 times its bound | `make accuracy` |
| T3: each client's engine share within 5% of its weight over every 100 ms, no tracking window missed | Met on the whole design at 1:2:3:4: 24 tracking channels, four clients saturating the engine with four-burst, 17-hypothesis searches at R = 64, 125 ms after the warm-up (samples 218,452 to 3,734,077), engine 99.98% busy. Worst share error of any client over the 26 windows of 100 ms in 1 ms steps: 0.56% (clients 0 to 3: 0.56%, 0.32%, 0.29%, 0.16%). 2,727 records, none lost, repeated, out of order or dropped. Run on commit `3cabdef`, before this tree's timing and review fixes. At 1:1:1:1 the run stopped at a simulator internal fault after 69.2 ms (share error over that span 0.35% at most), so no 100 ms window was measured there (on `ed499ff`: 0.24%). On the scheduler with behavioural models, both builds, two 100 ms windows each: 0.04% and 0.15% (1:1:1:1), 0.13% and 0.22% (1:8:8:8); 0.22% and 0.67% (1:2:3:4, default build, last tree); the worst tracking window finished 51,223 cycles after its close, against a 65,536-cycle epoch | `make load LOAD_WINDOWS=1 LOAD_WINDOW_SAMPLES=3515625`, `make fairness` |
| T4: four-burst, 17-hypothesis combine within 20 ms of the last burst | Met on the whole design under the same load at 1:2:3:4: 24 jobs, worst 0.573 ms (mean 0.353, median 0.335, 90th percentile 0.524 ms); at 1:1:1:1 over the 69.2 ms measured, 13 jobs, worst 0.392 ms. Job time 36,096 cycles (80.2 µs) at R = 64 from the engine's formula, asserted on every four-burst job of the engine's unit test | `make load`, `make test` (`acq_engine`) |

The fixed-point model's bit-exact agreement with the RTL is shown by the
model cases (records compared word for word) and, for the acquisition
engine, by every map cell, combined cell and peak list of the `acq_engine`
unit tests.

### Timing

Netlist timing at the ASAP7 slow corner, 2,222 ps, before placement. `make
synth` synthesizes the whole default design flat. Steps of modules whose
text, settings and port times are unchanged are taken from
`build/synth-cache`. Keeping the units and building them alone
(`SYNTH_KEEP`) was tried and timed worse (-146.4 ps, with failing paths
across unit ports), and it did not stop unedited units from moving, so it is
not used.

| Tree | Worst slack | Failing end points | Cells | Area (µm²) | Macros |
|---|---|---|---|---|---|
| Before the last two rounds of timing changes | -148.3 ps | 5 | 1,522,728 | 386,387 | 471 |
| With the multiplier, channelizer and scheduler timing changes | -84.2 ps | 38 | 1,521,344 | 386,486 | 471 |
| With the DMA pick, ring capacity and tracking constant scaling (`6f3f704`) | -3.5 ps | 1 | 1,476,080 | 414,791 | 471 |
| With the split register-page compares (`27ada8f`) | +62.0 ps | 0 | 1,479,794 | 414,915 | 471 |
| With the record pacing and the generation flags (`88ee3a8`) | -45.3 ps | 3 | 1,485,876 | 416,063 | 471 |
| With the window count stepped in halves (`70affc5`) | -40.3 ps | 1 | 1,486,890 | 416,325 | 471 |
| With the guard rows as one-hot terms (`8acf12b`) | +26.3 ps | 0 | 1,486,386 | 416,145 | 471 |
| With the per-channel queued-record bits, before the stop's count (`c007531`) | -175.0 ps | 5 | 1,485,526 | 416,183 | 471 |
| With the stop's count (`8b3812e`) | +83.1 ps | 0 | 1,490,461 | 417,032 | 471 |
| This tree's RTL, with the abort merge as a unit and the carry-save combine (`1409e77`) | +17.6 ps | 0 | 1,488,982 | 416,903 | 471 |

On this tree's RTL every end point meets the clock at the slow corner. The
worst is in the channelizer NCO's phase step (lane 1, `u_nco.s2_apply_q`
to `s3_phase_next_q[31]`, built as a ripple of full-adder cells,
+17.6 ps), and by unit the worst slack is: channelizer +17.6, tracking bank
+48.0, correlator +85.6, acquisition engine +117.8, window capture +160.2,
DMA +208.1, scheduler +220.9, register block +269.8, ingest +325.2, top
level +473.8, buffer pool +591.1, abort merge +714.2, window memory
+791.1 ps. The 10% of the period aimed at (222 ps) is not in hand in seven
units. The synthesis report's layout estimate, which adds wire load and
clock latency, puts that NCO step at -109.4 ps. Its RTL has not changed
since `8acf12b`, but synthesis builds it differently from run to run of
the flat design: on `8b3812e` the estimate was -23.3 ps, and on `c007531`
synthesis chose the update select before the adder and missed by 175.0 ps
at five end points in lane 0. No RTL change was made for it; the
channelizer's own layout meets setup with +212.5 ps.

The record pacing added a hold flag to the tracking bank's tokens, and the
next whole run failed in the propagation's second stage (`tok_q[1]` to
`tok_q[2]`). Stepping the window count in two 16-bit halves moved the worst
path to the guard-row function of the same stage, which synthesis had built
as a chain of 26 prioritized compares; written as an OR of one-hot interval
terms, with the same rows for every 9-bit decimation, it meets the clock.

The changes since the -84.2 ps run: the tracking bank scales by its two
constants (Doppler and record rate) with shift-and-add rows at the old
latency instead of general multipliers; the DMA picks its next client from
a flag that ignores the current cycle's write response, so
`m_axi_bvalid_i` no longer reaches the queue macros' read address; the
register block decodes each ring's capacity when its size is written; the
register pages build their 32-bit head and tail compares from byte flags
and subtract the occupancy in halves. The first whole run after the first
three gave -3.5 ps at one end point (`u_regs.u_pages.head_q` to
`head_from_tail_q`, a 40-cell ripple compare), which the split compares
fixed. Unedited cones still move by tens of picoseconds between whole runs.

### Layout

`make pnr` lays out every unit of the design alone, each whole and at its
full size, under the stock OpenROAD-flow-scripts on ASAP7, from one flow
configuration (`syn/pnr/config.mk`) and one SDC (`syn/ctr.sdc`). The units
are the twelve modules that `ctr_top` instantiates, and `ctr_top` itself
holds only their instances and wiring. Each unit is synthesized again with
its register polarity kept, placed, given a clock tree, routed, and timed
after extraction at the slow (WC) and fast (BC) corners against one
2,222 ps clock. The unit's ports are timed against a clock generated at one
of its own registers, so that after the clock tree they see the unit's own
insertion delay at each corner, as the neighbouring units' registers would.
The routed netlist is then proven equal to the unit's RTL by the
equivalence checker. The sample ingest (`ctr_ingest`, which drives
`s_axis_tready_o` from `rst_ni`) is laid out as a unit of its own, so that
its reset-to-ready path is timed.

`syn/pnr_check.py` fails a unit on an unrouted net, a router violation, a
negative setup, hold, recovery or removal slack at either corner, a failed
or missing equivalence result, or a report line or section it cannot read.
It also fails a unit whose final constraints leave something untimed: a
data port (every input but the clock, and every output) without both a
maximum and a minimum delay, an unconstrained or unclocked end point, or a
register without a clock. These are counted once, because one SDC serves
both corners, and the first of each kind are named in `signoff_untimed.rpt`
beside `signoff.rpt`. Without `UNIT`, `make pnr` also fails unless every
unit instance of `ctr_top` is among the units checked. With `UNIT`, that
check is skipped and the output says so.

Each boundary between two units has one hand-over time in the SDC. The
driving unit must deliver its output by that time, and the receiving units
assume the input arrives 150 ps later to allow for the wire between them.
The output and input maxima of a boundary therefore add up to 2,322 ps (the
period less the 50 ps uncertainty, plus the wire), and the minima (25 ps
each) add up to the uncertainty, so the two layouts of a boundary together
fit one period for setup and cover hold. The default time is 1,011 ps; 33
boundaries whose paths pass through a unit in logic alone (a ready that
follows a valid, for example) take their own time, which splits the slack
that the port paths on both sides left in the first layouts. The abort
merge (`ctr_abort_merge`) sits on four of them and keeps the times that its
neighbours had before it was a unit. The block's own ports and `pps_i` keep
600 ps maximum and 50 ps minimum delays. `rst_ni` takes the budget of a
block input. Its paths are cut until the clock tree is built, because the
reset net is unbuffered before placement; the step after the clock tree
removes the cut and repairs with the reset timed, so routing and the final
report check recovery, removal and the reset's data paths at both corners.

Every unit was laid out on the RTL of `49c7c23` with the flow settings of
`1409e77`. The only later RTL change (`19a4117`) is an assertion register
that synthesis leaves out, so the netlists are those of this tree. `make
synth` and then `make pnr` were started in a clean clone on 8 cores shared
with CI and other runs. The first four units passed in that call, which was
then stopped during the acquisition engine for time. The engine was laid out
by `make pnr UNIT=ctr_acq_engine` from the same commit in another folder
and copied into the clone's build folder, and the other seven units by one
`make pnr` call with them in `UNIT` in the clone. The table is the output of
`make pnr-check` over all twelve units of that build folder, which also
passed its check that every unit of `ctr_top` was laid out. No single plain
`make pnr` call ran all twelve to the end. The engine's layout took 7,753 s
on 4 cores of the loaded machine, most of it in the router.

| Unit | Cells after layout | Synthesized | Hold buffers | Area (µm²) | Macros | WC setup / hold (ps) | BC setup / hold (ps) | WC recovery / removal (ps) | BC recovery / removal (ps) | Router violations | Untimed | Equivalence | Layout (s) |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `ctr_ingest` | 2,104 | 1,217 | 673 | 272 | 0 | +244.5 / +85.9 | +332.8 / +19.9 | +1,381.3 / +62.3 | +1,482.0 / +33.2 | 0 | 0 | proved | 56 |
| `ctr_channelizer` | 328,330 | 201,199 | 110,953 | 43,057 | 4 | +212.5 / +67.0 | +349.4 / +14.7 | +486.9 / +208.0 | +1,042.3 / +102.6 | 0 | 0 | proved | 504 |
| `ctr_correlator` | 224,218 | 144,794 | 70,167 | 28,679 | 0 | +162.0 / +74.2 | +346.7 / +13.5 | +740.6 / +136.8 | +1,166.7 / +64.3 | 0 | 0 | proved | 504 |
| `ctr_track` | 714,377 | 698,539 | 302,840 | 99,896 | 9 | +79.3 / +42.3 | +162.1 / +8.3 | +797.9 / +224.9 | +1,175.3 / +110.6 | 0 | 0 | proved | 1,943 |
| `ctr_acq_engine` | 305,750 | 204,459 | 70,067 | 145,401 | 372 | +95.3 / +52.5 | +386.5 / +2.7 | +380.5 / +298.8 | +954.2 / +145.4 | 0 | 0 | proved | 7,753 |
| `ctr_scheduler` | 146,774 | 86,041 | 43,569 | 21,252 | 11 | +104.3 / +61.6 | +227.9 / +13.0 | +362.9 / +130.2 | +970.2 / +66.1 | 0 | 0 | proved | 406 |
| `ctr_dma` | 15,962 | 8,769 | 5,393 | 3,037 | 4 | +216.5 / +59.7 | +287.6 / +16.7 | +1,236.1 / +86.7 | +1,407.4 / +44.3 | 0 | 0 | proved | 77 |
| `ctr_regs` | 129,597 | 73,165 | 34,895 | 17,289 | 0 | +61.7 / +58.2 | +230.8 / +15.2 | +413.0 / +108.8 | +1,003.2 / +54.8 | 0 | 0 | proved | 324 |
| `ctr_wcapture` | 144,924 | 87,016 | 48,259 | 18,668 | 0 | +23.5 / +58.8 | +113.3 / +17.1 | +653.4 / +66.9 | +1,122.4 / +35.1 | 0 | 0 | proved | 271 |
| `ctr_wmem` | 11,637 | 4,714 | 2,227 | 49,095 | 71 | +114.8 / +36.8 | +244.3 / +21.5 | +1,263.9 / +150.9 | +1,423.1 / +75.1 | 0 | 0 | proved | 134 |
| `ctr_bufpool` | 3,345 | 2,481 | 665 | 440 | 0 | +263.9 / +75.8 | +337.7 / +19.1 | +1,412.7 / +71.6 | +1,492.4 / +35.9 | 0 | 0 | proved | 60 |
| `ctr_abort_merge` | 141 | 110 | 9 | 15 | 0 | +12.5 / +57.0 | +85.5 / +20.3 | +1,510.0 / +45.3 | +1,539.9 / +22.0 | 0 | 0 | proved | 63 |

Cells are counted after layout without fillers, taps and decaps. Most hold
buffers pad paths between registers of a unit: a register that keeps its
value through its own enable multiplexer has about 80 ps from its clock at
the fast corner, against a hold time of 14.4 ps, the 50 ps clock
uncertainty and the 20 ps margin of the repair. Tie cells for the reset
pins and port buffers add the rest, so the layouts are 1.5 to 2.7 times
their synthesized cell counts.
The tracking bank's synthesized netlist holds about 333,700 cells that
drive nothing, mostly token register bits that the pipeline carries but no
later stage reads and that synthesis keeps for the equivalence check; the
floorplan removes them. With the default routing seed its layout on the RTL
of `8acf12b` left 228 router violations (spacing and shorts), and with seed
2 none, so `syn/pnr/config.mk` gives it seed 2, which also routed this
tree's RTL with none. On `8acf12b` the router also reported 3 violations
among cells that its violation report does not count, and these were not
examined.

The layout under the earlier SDC (600 ps on every unit port, reset
untimed) fails the new check: the DMA laid out that way has no recovery
path in its final report. The 150 ps wire allowance is checked by no
layout, because the whole design has not been placed. The hand-over times were derived with scripts that are not in the tree
(`tools/README.rst`); after an RTL change at a unit port a time may need
to be derived again, which the layout check shows as a negative port
slack.

The acquisition engine's 372 register files are placed by
`syn/pnr/macro_array.tcl` rather than by the macro placer. They stand in 31
columns, six above and six below a band of logic across the middle of the
core, in name order, so that each column holds the banks of one memory.
Every register file faces its pin edge left into an 8 µm channel of its
own, with the edge 3 nm short of an M3 track and each row on the 2.16 µm
step of the rows and supply stripes. Left to the macro placer, the register
files were packed with pin edges against other macros and at random offsets
from the grid, and the router stopped with 25,591 violations, 94% of them
within 0.3 µm of a macro edge. The engine is also placed without
timing-driven placement, because that removed synthesis's buffer tree from
one ring write-address bit to the write masks of the 320 ring register
files (20,483 pins), which the repair did not rebuild.

The router reports no violation in the engine, but a rule check of its
final layout (`drt::check_drc`, run by hand on this tree's layout) finds 24
shorts and 24 spacing violations, all between two M5 supply stripes and the
M5 routing blockages that `syn/pnr/macro_access.tcl` puts over the
register files' pin edges. The blockages are routing blockages, not metal,
so these are not counted, and the pass check does not read them. About
15,100 markers of M4 spacing between fixed shapes, which the router does not count
either, stay through its passes on the engine, while it works for about an
hour and a half on a loaded machine on fewer than 100 of its own. Each
names two signal nets; where they lie was not examined.

The synthesized whole design passed `regs_reset` in the simulator from
unknown values on an earlier netlist, with every control output known after
the first reset (`make gate-sim`). On the netlist of an earlier tree (1,522,728 cells)
the record-writing test `irq_threshold` (485,734 cycles) was stopped at
40,000 cycles after 47 minutes, with no unknown control output up to there;
it would have needed about ten hours.

### Proofs, coverage and deliberate faults

Proofs (`make formal`, in CI): the ring invariants of the DMA (every record
written once or counted as dropped, HEAD within TAIL plus the ring size, no
write outside the ring, at most four bursts per client, and each
channel's queued-record bit set exactly while a record of the channel is in
the client's queue, for records of channels 0 to 23) and the correlator's
tracking-first reservation are proved unbounded; record order on the bus is
proved to depth 12, and the buffer pool's quota and no-double-grant checks to
depth 14. Their concurrent twins run in every top-level simulation and in
the correlator, DMA and window unit tests.

Coverage (`make coverage`, in CI, from the CI run of `668fea9`, before the abort merge became a unit): all RTL files together reach 99.2% of
lines and 98.5% of branches, every file reaches 90% but `ctr_top.sv` and
`ctr_sched_reserve.sv`, and every cover point of the test plan is hit but
`TrackingWaitsBehindVerify`. These three are listed with their reasons in
`dv/coverage/known_misses.txt`, and the report meets the target. The cover point
`OfferQueueOverflow` is hit by the scheduler unit test `sched_offer_skips`
under Verilator. `make coverage COVERAGE_TOP=.` over every top-level test
was not run: from the tests' cycle counts it needs about 30 to 55 CPU hours
under Verilator. A narrowed run with the directed top-level tests on both
builds gave `ctr_top.sv` 85.7% of lines and 76.5% of branches and
`ctr_sched_reserve.sv` 91.2% and 85.4%; each missed line of both is
analysed in `dv/coverage/known_misses.txt`.

Deliberate test faults (`make mutants` and `make mutant-proofs`, in CI): of
the 30 in `dv/mutants/mutants.tsv`, the others are killed by their tests,
M06 and M26 are proved equivalent by Yosys equivalence scripts of the window
capture and of the tracking bank with their other blocks cut out, M15 by a
Yosys induction proof of the correlator's post stage, M09 and M21 by eqy,
M12 by eqy on the acquisition map alone, and M18 and M22 are waived on
their arguments, given in the table (the two waivers).

### CI time and regression

`.ci/run` ran on a clean clone of commit `19a4117`, which has this tree's
RTL and tests, with an empty home and `JOBS=8` on the 8-core machine, while
no layout ran. Steps, wall and CPU seconds: lint 48 / 56, formal 204 / 654;
the 166 unit and CI-set simulations 1,196 / 8,752 (all passed) and the six
mutant proofs 615 / 385, side by side with the two top-level coverage
builds; then the deliberate faults 130 s wall (22 killed, 6 proved equivalent, 2 waived). Its coverage step had not finished when this README was written, so no coverage figure of this tree is given; the figures below are of `668fea9`. The run before it, on `15ab826` with `JOBS=4` beside the
layouts, passed lint, proofs and all 166 simulations and failed coverage,
because the combine's new `$past` assertion failed under Verilator in the
two acquisition unit tests; `19a4117` replaced it, and those tests then
passed under Verilator with every acquisition file above 90%. On `668fea9`
the whole run took 38 minutes and 231 CPU minutes with `JOBS=6`. The
two-core time was not measured this session.

`make regress` (every top-level test on both builds, 138 runs) ran on
commit `8b3812e` with `JOBS=6`: all 138 passed, in 39 minutes (2,354 s)
and 16,845 CPU seconds. On this tree's RTL it was started and stopped after
25 runs (all passed) to give the layouts the cores; the other 113 runs were
not made on this tree.

## Known issues

Each line is a failing test, a missed target, a weakness or a part not
built, with its reason.

- CI time on two cores: `.ci/run` on a clean clone of `421cfa7` under
  `taskset -c 0,1` (`JOBS=2`) was stopped after 125 minutes in its coverage
  step, against the 90-minute limit, after two attempts. It had used about
  13,700 CPU seconds by then, most of it in the unit and top-level
  simulations (5,660 s) and in coverage, which runs every unit test again
  under Verilator (2 to 3 times slower there for the scheduler tests) and
  builds 21 unit testbenches (2,299 s). The CI set is not the cause.
  Running each unit test once, under Verilator with coverage and
  assertions, would save about 2,600 CPU seconds; this is not done. Two
  scheduler unit tests hit a simulator internal fault and restarted, which
  cost about 950 CPU seconds in that run (`tools/README.rst`).
- CI time on 8 cores: 38 minutes on `JOBS=6` (above), against the
  30-minute aim; coverage and its two top-level builds are the longest
  steps. The record pacing's tests and proofs added about 36 CPU minutes to
  the 195 of the run before them, which also lengthens the two-core time
  above. No run on all 8 cores with nothing beside it is recorded.
- Timing: the whole design meets 450 MHz at the slow corner in synthesis
  (+17.6 ps, `make synth` on `1409e77`), but the aimed 10% of the period is
  not in hand in seven units, and the synthesis report's layout estimate
  puts the channelizer NCO's phase step at -109.4 ps. The step's timing
  depends on how synthesis happens to structure it (-23.3 ps on `8b3812e`,
  a 175.0 ps miss on `c007531`, same RTL). The whole design has not been
  placed.
- Layout: every unit passes `make pnr` on this tree, but no single plain
  `make pnr` call ran all twelve units to its end in this session (see
  Layout). The acquisition engine's router run is long (7,753 s of layout
  on 4 loaded cores), through about 15,100 M4 spacing markers between
  fixed shapes that it does not count and that were not examined, and a
  rule check of its final layout finds 48 violations between M5 supply
  stripes and the M5 routing blockages over the register files' pin edges,
  which the router and the pass check do not count. Fast-corner hold slack
  is below the repair's 20 ps margin, though not negative, in the
  acquisition engine (+2.7 ps), the tracking bank (+8.3 ps), the scheduler
  (+13.0 ps), the correlator (+13.5 ps), the channelizer (+14.7 ps), the
  register block (+15.2 ps), the DMA (+16.7 ps), the window capture
  (+17.1 ps), the buffer pool (+19.1 ps) and the ingest (+19.9 ps). The
  abort merge keeps +12.5 ps of setup at its ports. The 150 ps wire
  allowance of the port budgets is checked by no layout, because the whole
  design has not been placed. The scripts that derived the hand-over times
  are not in the tree.
- Gate-level: no record-writing test has run to its end on the synthesized
  netlist; the simulator needs about ten hours for the shortest one.
- `make load` at 1:1:1:1 stopped at a simulator internal fault after
  69.2 ms of its 125 ms and measured no whole 100 ms window; the load runs
  are of commit `3cabdef`, before this tree's timing and review fixes.
  `make fairness` at 1:2:3:4 was not rerun on both builds, and the
  scheduler testbench's engine model charges the same time for every job,
  so its reduced-build runs give the default build's figures.
- The load run's grid check expects one last-close offset per channel, but
  a restarted channel's offset depends on the sample of its first window
  modulo 64, because every snapshot slot keeps its decimation phase from
  reset (`doc/verification.rst`). The check's rule and its comment are not
  corrected.
- Coverage over every top-level test (`make coverage COVERAGE_TOP=.`) was
  not run (30 to 55 CPU hours); `ctr_top.sv` and `ctr_sched_reserve.sv` stay
  below 90% in the CI coverage set, and the cover point
  `TrackingWaitsBehindVerify` is not hit; each miss is analysed in
  `dv/coverage/known_misses.txt`.
- The simulator sometimes stops with an internal fault and starts the run
  anew, more often on a loaded machine; runs of
  `case_capture_behind_tracking_load`, `case_track_warm`,
  `case_sched_cold_quota.reduced`, `sched_reserve.default`,
  `sched_moved.default`, `sample_count_wrap.reduced` and
  `offer_queue_overflow.reduced` ran into their wall-clock limits that way,
  and the load run at 1:1:1:1 stopped. Each such test passed when run
  again.
- With fewer than 64 offsets, consecutive captures of a collection need a
  window spacing of at least (356 + 2G) × R + 302 samples; below it a
  collection captures every other window (RV2-2, `doc/scheduler.rst`).
- The model refuses to predict an offer whose snapshot epoch lies within 600
  samples of the offer, so the cold-start `START_LO` limit with
  `OFFER_MARGIN` is checked by the model's self-tests only.
- The tracking bank's bound on a held stop (496,624 cycles) is asserted in
  simulation only. `start_warm_latch` and the unit test
  `track_queue_hold_stop` drive a stop into a catch-up, but no test drives
  one into a hand-off search. A warm start with a centre beyond ±40 kHz is tracked from that
  centre, because the limit applies to acquiring channels only.
- A capture job pushed in the cycle before a dispatch serve start is served
  in place of the search that was judged eligible; if that capture job has
  gone stale it is freed in a serve turn, which moves the round-robin turn
  without a charge. The window capture's reservation request and done
  exchange has no bound assertion.
- Per-burst timing from one burst is 4.6 times the Cramér-Rao bound at
  40 dB-Hz and 3.2 times at 45 dB-Hz in both models (`make accuracy`). At
  these C/N0 the error comes from noise peaks chosen over the true peak.
- With the search centre away from 0, bins more than 40 kHz from the centre
  can be partial over a 3 s span at 1.5 GHz; the guard covers ±40 kHz around
  the centre.
- The reference model does not model searches over retained snapshot sets,
  so no model case issues a retained-set command; the directed tests
  `sched_set_fences` and `sched_capture_first` check them without records.
- The buffer pool's quota proof is bounded (depth 14), and the correlator
  proof cuts the datapath and bounds jobs at 8 cycles.
- Not every test has been run under Verilator: the unit tests and the
  top-level tests of the coverage set pass there; the other top-level tests
  have been run only in the simulator.
- Whether a hand-off that arrives during a catch-up of its channel is
  accepted, and whether a stop that waits for its channel's record aborts
  the outstanding window before its first sample, depend on when that
  record leaves its client's queue, which the client's own bus and the
  other clients' bursts (up to 8,215 cycles through the DMA's round robin)
  decide (R5-1). Hand-offs meet catch-ups only on channels whose window
  after a result cannot settle. No test shows either case.
- A catch-up's second and later tested windows need `LEAD_STEP` = 12,328
  samples more of lead each, so that the held passes of a full queue fit
  before the epoch. A start whose window 0 cannot settle therefore also
  misses window 1 when that window starts less than about 12,400 samples
  plus the settling time after the enable, and at `PERIOD_MIN` a start
  reaches `MAX_PASSES` only from about 159 periods back. Channels spaced as
  the scheduler's waiting bound asks are not affected.
- A channel stopped while its offer's buffers are being reserved (RV4-8) is
  handled by the job's moved-on flag and the value compare, but no test
  drives a change into a reservation.

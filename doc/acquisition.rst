Acquisition engine
==================

The acquisition engine (``ctr_acq_engine``) searches a channel's snapshots
for its preamble over 64 time offsets and 256 Doppler bins. One map pipeline
per burst builds an offset by bin map with partial matched filters and two
stages of 16-point FFTs. In the default build (``COMBINE_EN = 1``) up to four
pipelines run in lock step, one map cell per cycle each, and the combine adds
the bursts' maps along ramp trajectories of 1 to 17 Doppler rate hypotheses
spaced 50 Hz/s apart, keeping the best hypothesis of every cell. The
pipelines of bursts the job does not use stay idle. A cell-averaging CFAR
then runs along the bin axis of every combined row, and the eight strongest
detections that are also local maxima are returned with the job. A job takes
a fixed number of cycles that depends only on its guard rows. Snapshots are
copied from the window memory into double-buffered local copies, so the next
job loads while the current one runs.

With ``COMBINE_EN = 0`` the engine has one map pipeline and no combine. Its
snapshot keeps the guard rows, which only the verification of its peaks
reads. That build is described in `Without the ramp combine`_.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Dir
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock and asynchronous active-low reset
   * - ``carrier_freq_i[31:0]``
     - in
     - Carrier frequency *f*\ :sub:`c` in Hz (``CARRIER_FREQ``), sampled when
       a job is accepted. Unused with ``COMBINE_EN = 0``.
   * - ``job_valid_i``, ``job_ready_o``
     - in, out
     - Job handshake
   * - ``job_i``
     - in
     - Job (``acq_job_t``)
   * - ``rd_valid_o``, ``rd_ready_i``
     - out, in
     - Window memory read request handshake
   * - ``rd_addr_o[14:0]``
     - out
     - Window memory word address
   * - ``rd_data_valid_i``, ``rd_data_i[63:0]``
     - in
     - Read data, in request order, always accepted
   * - ``result_valid_o``, ``result_ready_i``
     - out, in
     - Result handshake
   * - ``result_o``
     - out
     - Result (``acq_result_t``)

Jobs and snapshot copies
------------------------

A job names 1 to 4 snapshot buffers in ``buffer[0]`` to ``buffer[3]``, and
``bursts`` (*B*, 1 to 4) says how many are used. Burst *k* is in
``buffer[k]`` and its first sample was captured at ``first_time[k]``, which
is ``grid_offset[k]`` (*g*\ :sub:`k`) input samples after the start that its
capture window asked for. Burst *B* - 1 is the last, and the combined map is
placed on its snapshot. The
engine also takes ``cfg.preamble``, ``cfg.preamble_len``, ``cfg.decim``
(*R*), ``guard_rows`` (*G*), ``centre_freq``, ``hypotheses`` and ``cfar``
from the job, and it returns the whole job with the result. *G* must be
``guard_rows(R)`` as the scheduler sets it, and values above 36 act as 36. *R*
is clamped to 64 to 256.

``guard_rows(R)`` is the smallest *G* with 2 *G* *R* ≥ 4,500 + *R*, that is
ceil(2,250 / *R* + 1/2). It is 36 at *R* = 64, 19 at *R* = 128 and 10 at
*R* = 256, and never more than 36. `Partial cells and the Doppler limit`_
explains the value.

The engine holds two copies of every burst's snapshot, 392 samples each.
``job_ready_o`` is high when no snapshot load is in progress, no loaded job
is waiting to start and a copy is free. The engine then reads the 196 words
of each buffer in burst order, word ``buffer[k] * 196 + j`` for *j* = 0 to
195 in increasing order. The first request is made two cycles after
acceptance, and the first request of each further burst two cycles after the
last word of the burst before it has arrived. One request is made in every
cycle in which ``rd_ready_i`` is high, and while ``rd_ready_i`` is low the
request and its address are held. Read data returns in request order and is
always accepted.

The combine coefficients of the job are worked out while its snapshots load.
They are ready 78 cycles after acceptance, which is before the shortest load
can end. A loaded job starts in the cycle after its last word arrives, or in
the last cycle of the job ahead of it, whichever is later. A copy is freed
when its job ends. A job therefore loads while the previous one runs, and
back-to-back jobs start exactly ``cycles`` apart (see `Job time`_).

Word *k* of a buffer holds snapshot sample 2\ *k* in bits 31:0 and sample
2\ *k* + 1 in bits 63:32. A sample holds I in its low 16 bits and Q in its
high 16 bits, both two's complement.

Map
---

Each burst's map has rows *r* = -*G* to 63 + *G*. Row *r* correlates the
snapshot samples *G* + *r* + *n*, *n* = 0 to 255, with the reference, so the
map reads samples 0 to 318 + 2\ *G*, which fit the 392-sample buffer for
every *G* up to 36. Row *r* of the last burst starts *g*\ :sub:`B-1` input
samples after the time the scheduler gave as row *r* of the window, because
the capture asks for a start *G* rows before the window. Rows are produced in
increasing order, and the maps of all bursts produce the same cell in the
same cycle.

Only the pipelines of bursts 0 to *B* - 1 run. The pipelines of bursts *B* to
3 are held idle for the whole job. They read no snapshot copy and deliver no
cell, and the combine takes zero for their cells and leaves them out of every
sum.

Wipe
~~~~

Reference sample *n* comes from preamble symbol *n* / 4 (integer division),
which is bit *n* / 4 of ``cfg.preamble``. A bit of 1 gives +1 and a bit of 0
gives -1. Symbols at or past ``cfg.preamble_len`` give 0, and a length above
64 acts as 64. The wiped sample is the snapshot sample times the reference,
on I and Q separately, as a 17-bit signed value, so -32768 times -1 gives
+32768 without overflow.

16-point FFT
~~~~~~~~~~~~

Both FFT stages use the same 16-point structure, a radix-2\ :sup:`2`
decimation in frequency. Every add and subtract in it is exact, and the only
rounding is at the twiddle multiply. For an input frame *x*\ [0..15], in
complex integers:

1. *u*\ [*n*] = *x*\ [*n*] + *x*\ [*n* + 8] and
   *u*\ [*n* + 8] = *x*\ [*n*] - *x*\ [*n* + 8], for *n* = 0 to 7.
2. *u*\ [12] to *u*\ [15] are multiplied by -j, so (re, im) becomes (im, -re).
3. For each half *h* (0 and 1) and *m* = 0 to 3,
   *v*\ [8\ *h* + *m*] = *u*\ [8\ *h* + *m*] + *u*\ [8\ *h* + 4 + *m*] and
   *v*\ [8\ *h* + 4 + *m*] = *u*\ [8\ *h* + *m*] - *u*\ [8\ *h* + 4 + *m*].
4. *v*\ [*p*] is multiplied by the twiddle *W*\ :sup:`e(p)`, where
   *e*\ (*p*) = *p*\ [1:0] × (*p*\ [3] + 2 *p*\ [2]), and rounded (below).
   Call the result *t*\ [*p*].
5. For each group *g* (0 to 3) and *m* = 0 and 1,
   *y*\ [4\ *g* + *m*] = *t*\ [4\ *g* + *m*] + *t*\ [4\ *g* + 2 + *m*] and
   *y*\ [4\ *g* + 2 + *m*] = *t*\ [4\ *g* + *m*] - *t*\ [4\ *g* + 2 + *m*].
6. *y*\ [4\ *g* + 3] is multiplied by -j.
7. For each group *g* and *m* = 0 and 1,
   *z*\ [4\ *g* + 2\ *m*] = *y*\ [4\ *g* + 2\ *m*] + *y*\ [4\ *g* + 2\ *m* + 1]
   and *z*\ [4\ *g* + 2\ *m* + 1] = *y*\ [4\ *g* + 2\ *m*] - *y*\ [4\ *g* + 2\ *m* + 1].
8. *z*\ [*p*] is output *X*\ [bitrev(*p*)], where bitrev reverses the four
   bits of *p*. Without the rounding, *X* is the DFT
   *X*\ [*k*] = Σ *x*\ [*n*] exp(-j 2π *nk* / 16).

The twiddle *W*\ :sup:`e` has components *w*\ :sub:`re` =
round(16384 cos(2π\ *e*/16)) and *w*\ :sub:`im` = round(-16384 sin(2π\ *e*/16)),
16-bit signed. Only these exponents occur:

.. list-table::
   :header-rows: 1

   * - *e*
     - *w*\ :sub:`re`
     - *w*\ :sub:`im`
   * - 0
     - 16384
     - 0
   * - 1
     - 15137
     - -6270
   * - 2
     - 11585
     - -11585
   * - 3
     - 6270
     - -15137
   * - 4
     - 0
     - -16384
   * - 6
     - -11585
     - -11585
   * - 9
     - -15137
     - 6270

The twiddle product of *v* = *a* + j\ *b* is rounded once per component:
re = (*a w*\ :sub:`re` - *b w*\ :sub:`im` + 8192) >> 14 and
im = (*a w*\ :sub:`im` + *b w*\ :sub:`re` + 8192) >> 14, where >> is an
arithmetic shift (floor division by 2\ :sup:`14`). The output of the
structure is 5 bits wider than its input, and no value can overflow.

Segment and cross-segment FFTs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 256 wiped samples of a row form 16 segments of 16 samples. Segment *s*
(0 to 15) holds samples 16\ *s* to 16\ *s* + 15, and its FFT gives
*X*\ :sub:`s`\ [*k*] for the 16 coarse offsets *k*. Each component is then
scaled by a rounded shift, *X'* = (*X* + 4) >> 3, which fits 18 bits signed.

For each coarse offset *k*, the 16 values *X'*\ :sub:`s`\ [*k*],
*s* = 0 to 15, are the input frame of the second FFT, which gives
*Y*\ :sub:`k`\ [*q*] for *q* = 0 to 15. Each component is scaled by
*Y'* = (*Y* + 32) >> 6, which fits 16 bits signed.

Bins
~~~~

*Y'*\ :sub:`k`\ [*q*] is bin

   *b* = (16 *k* + *q* - 16 [*q* ≥ 8]) mod 256,

so coarse offset *k* supplies the 16 bins centred on 16 *k*, from 16 *k* - 8
to 16 *k* + 7. Bin *b* is a frequency of *b* / 256 cycles per decimated
sample, and bins 128 to 255 are negative frequencies (*b* - 256). A complex
tone exp(j 2π *b n* / 256) in the snapshot peaks in bin *b*.

The map cell is the squared magnitude re\ :sup:`2` + im\ :sup:`2` of
*Y'*, an unsigned value below 2\ :sup:`30`, reported in 32 bits.

The wipe and the two FFTs together scale a coherent sum of 256 samples down
by 2\ :sup:`9`, so a full-scale preamble does not overflow and the noise of a
typical input stays well above one LSB.

Combine
-------

The combine works on output rows 0 to 63 of the last burst, 2\ *G* + 1 map
rows behind the pipelines. It starts once row *G* of every map is complete
and then delivers one combined cell per cycle, row by row and from bin 0 to
bin 255, without a gap. For output cell (*r*, *b*) and hypothesis *h*, burst
*k* contributes its map cell

   (*r* + Δo\ :sub:`k`\ (*b*), (*b* + Δb\ :sub:`k`\ (*h*)) mod 256).

Δo is the row shift of the bin's Doppler between burst *k* and the last
burst, and Δb is the bin shift of the hypothesis's rate. The combined value
is the largest sum over the hypotheses in use, and the winning hypothesis is
kept with the cell. For the last burst both shifts are zero.

Trajectories
~~~~~~~~~~~~

In the ACQUIRING state the tracking bank moves the windows with the drift of
the search centre and the rate centre, and the slot's NCO follows the same
centre trajectory. A satellite exactly on the centre trajectory therefore
sits in the same row and bin of every snapshot. The expected arrival shift of
a bin with absolute Doppler *f* over the time *T* between two bursts is
*f* *T* / *f*\ :sub:`c`, and the windows already carry the shift of the
centre. So the shift left in the snapshots is that of the bin's offset from
the search centre, which is the bin's signed frequency (*b* for *b* < 128,
*b* - 256 above) times *fs* / (256 *R*). Likewise only the rate's offset
from the rate centre, (*h* - 8) × 50 Hz/s, moves the bin.

A burst of offset δ\ *f* from the centre lies δ\ *f* *T* / *f*\ :sub:`c`
later in an earlier snapshot, so its row there is larger for a positive
offset. A positive rate offset gives an earlier burst a lower frequency, so
its bin there is smaller.

The first sample of each snapshot lies *g*\ :sub:`k` input samples (0 to
*R* - 1) after the start the scheduler asked for, on the slot's own
decimation grid. A burst on the centre trajectory therefore sits
*g*\ :sub:`k` input samples earlier in the rows of snapshot *k* than the
windows alone would place it. The row shift adds the difference
*g*\ :sub:`B-1` - *g*\ :sub:`k` to the Doppler term, both in input samples,
and rounds the sum once to the nearest row.

Coefficients
~~~~~~~~~~~~

All quantities below are integers, and >> is an arithmetic shift (floor
division by a power of two). When the job is accepted, the engine works out
for each burst *k* = 0 to 3:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Quantity
     - Value
   * - Span *t*\ :sub:`k`
     - (``first_time[B-1]`` - ``first_time[k]``) mod 2\ :sup:`48`, limited
       to 2\ :sup:`27` - 1, for *k* < *B*, and 0 for *k* ≥ *B*
   * - Divisor *D*
     - (*R*\ :sup:`2` × *f*\ :sub:`c`) >> 24
   * - Quotient *Q*
     - floor(28,125,000 × 2\ :sup:`15` / *D*), limited to 2\ :sup:`24` - 1
   * - Row step *a*\ :sub:`k`
     - (*t*\ :sub:`k` × *Q*) >> 31, rows per bin with 16 fraction bits
   * - Rate step *d*\ :sub:`k`
     - (*t*\ :sub:`k` × *R* × 1,166,016) >> 32, bins per hypothesis with 24
       fraction bits
   * - Inverse *N*
     - floor(2\ :sup:`24` / *R*)
   * - Grid difference Δg\ :sub:`k`
     - *g*\ :sub:`B-1` - *g*\ :sub:`k`, signed, for *k* < *B*, and 0 for
       *k* ≥ *B*
   * - Grid term *c*\ :sub:`k`
     - (Δg\ :sub:`k` × *N*) >> 8, rows with 16 fraction bits

1,166,016 rate LSBs are 50 Hz/s. The grid offsets are used as given, also
when they are not below *R*. The products are formed one at a time by a
pipelined multiplier, and the quotient and the inverse by two dividers that
take two cycles per quotient bit. For every bin and hypothesis:

   Δo\ :sub:`k`\ (*b*) = (*s* × *a*\ :sub:`k` + *c*\ :sub:`k` +
   2\ :sup:`15`) >> 16, with *s* the signed bin,

   Δb\ :sub:`k`\ (*h*) = -(((*h* - 8) × *d*\ :sub:`k` + 2\ :sup:`23`) >> 24),
   limited to -3 to +3.

Δo is stepped along the bins by an accumulator that starts at
*c*\ :sub:`k` + 2\ :sup:`15` at bin 0, adds *a*\ :sub:`k` per bin and
restarts at *c*\ :sub:`k` + 2\ :sup:`15` - 128 *a*\ :sub:`k` at bin 128.
Δb is stepped over the hypotheses by an accumulator while the job loads. At
*R* = 256 a rate offset of 400 Hz/s over 3 s moves a burst by 2.8 bins, so
±3 bins cover every hypothesis.

Partial cells and the Doppler limit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rings keep map rows -*G* to 63 + *G*, so a burst whose \|Δo\ :sub:`k`\ (*b*)\|
exceeds *G* has no row to contribute. Its contribution is left out of every
hypothesis of that cell, and the cell is marked partial. A bin is also
blocked when its absolute Doppler lies outside ±40 kHz, which is when

   2 × \|``centre_freq`` × *R* + *s* × 2\ :sup:`24`\| > 12,216,795 × *R*.

Partial and blocked cells keep their values and take part in the CFAR means
and the local-maximum tests of their neighbours, but they are never detected.

The guard covers the whole search at the worst point of the carrier range.
Because only the offset from the centre moves a burst, a bin is complete when
its arrival shift *e* = δ\ *f* *T* *fs* / *f*\ :sub:`c` input samples, with
the grid difference added, rounds to at most *G* rows. A grid difference is
at most *R* - 1 samples, so every bin with \|*e*\| < (*G* + 1/2) *R* - (*R* -
1) is complete whatever the grid offsets. With 2 *G* *R* ≥ 4,500 + *R* this
holds for every \|*e*\| ≤ 2,250 input samples, which is an offset of
40 kHz from the centre over 3 s at 1.5 GHz. A job spans at most 3 s, because
a collection restarts when two of its snapshots are more than 1 s apart, and
a higher carrier frequency only shortens the shift. With the centre at 0,
every bin inside ±40 kHz is therefore complete for every span, every carrier
frequency the register accepts, every *R* and every pair of grid offsets.
The Doppler rate does not enter Δo, which depends on the output bin alone.

The coefficients round *a*\ :sub:`k` and *c*\ :sub:`k` down, so the guard
was also checked with the exact integer formulas above. At 1.5 GHz, with
``first_time[B-1]`` - ``first_time[0]`` = 84,375,000 ± (*R* - 1), grid
offsets 0 and *R* - 1 in either order, and every bin inside the Doppler limit
with ``centre_freq`` = 0, the largest \|Δo\| is 36 at *R* = 64, 18 at
*R* = 128 and 10 at *R* = 256, and never exceeds ``guard_rows(R)`` for any
*R* from 64 to 256. The vector generator of the ``acq_engine`` unit test
(``make test``) repeats this check every time it runs, and the test compares
``guard_rows(R)`` of the package with the formula for every *R*.

With the centre away from 0, bins more than 40 kHz from it can be partial
over a 3 s span at 1.5 GHz, for example absolute Doppler below -10 kHz with
the centre at +30 kHz. Such a search covers them only with a shorter span.
A longer guard does not fit the 392-sample buffer at *R* = 64, where *G* is
already 36.

Hypotheses
~~~~~~~~~~

With *H* = ``hypotheses`` (0 acts as 1, above 17 as 17) the hypotheses in
use are *h* = 8 - floor(*H* / 2) to 8 - floor(*H* / 2) + *H* - 1, whose rates
are the rate centre plus (*h* - 8) × 50 Hz/s. When several hypotheses give
the largest sum, the one nearest the rate centre wins, and of two at the same
distance the one below it (the smaller *h*). At *R* = 64 a bin is 1,716 Hz,
so neighbouring hypotheses often select the same cells, and the reported
hypothesis is then the one nearest the centre among them.

The combined value is the exact sum of up to four cells. Map cells stay below
2\ :sup:`30`, so the sum fits its 32 bits.

CFAR
----

The CFAR works on each combined row separately, along the bin axis, and bins wrap
(bin -1 is bin 255). With *g* = ``cfar.guard`` (0 to 7) and
*L* = 2\ :sup:`min(ref_log2, 6)`, the reference cells of bin *b* are the *L*
bins *b* - *g* - *L* to *b* - *g* - 1 and the *L* bins *b* + *g* + 1 to
*b* + *g* + *L*, all modulo 256. *L* is the count on each side, so the
reference count is 2\ *L*, at most 128. The noise mean is the exact sum of
the 2\ *L* reference cells shifted right by log2(2\ *L*), that is, rounded
down.

``cfar.threshold`` is an unsigned factor with 12 fraction bits (4096 is 1.0).
Cell (*r*, *b*) with value *c* and noise mean *m* passes the threshold when

   *c* × 4096 > *m* × ``cfar.threshold``,

computed exactly.

Local maximum
-------------

A cell that passes the threshold is a detection only when it is also a local
maximum over its eight neighbours, rows *r* ± 1 and bins *b* ± 1 (bins
modulo 256). It must be strictly greater than the three neighbours in row
*r* - 1 and the neighbour at bin *b* - 1 of its own row, and at least equal to
the neighbour at bin *b* + 1 and the three neighbours in row *r* + 1. Of two
equal neighbours, only the one earlier in scan order can be a detection. The
exception is the pair of bin 255 and bin 0 in the same row, where bin 255 can
be a detection and bin 0 cannot.

Rows do not wrap. Row 0 has no row above it and row 63 none below, and those
neighbours are left out of the comparison, so a peak on row 0 or row 63 is
detected when it beats the five neighbours that exist.

Peak list
---------

Cells are scanned in row order, row 0 first, and within a row from bin 0 to
bin 255. The peak list holds the eight detections with the largest values in
descending order of value. A detection enters the list when fewer than eight
are held or its value is strictly greater than the smallest held value, which
then leaves. Among equal values, the detection found earlier in scan order
stays ahead. Each entry is a ``peak_t``:

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - ``row``
     - Map row *r*, 0 to 63
   * - ``bin``
     - Bin *b*, 0 to 255
   * - ``hypothesis``
     - Winning hypothesis *h* of the cell, 8 without the combine. The
       scheduler hands the rate centre plus (*h* - 8) × 50 Hz/s to tracking.
   * - ``value``
     - Cell value *c*
   * - ``noise``
     - Noise mean *m* of the cell

Result
------

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - ``job``
     - The job as accepted
   * - ``count``
     - Number of peaks held, 0 to 8
   * - ``peaks``
     - ``peaks[0]`` is the strongest. Entries from ``count`` on are zero.
   * - ``cycles``
     - Engine cycles of the job (see `Job time`_)

The result is held on ``result_o`` with ``result_valid_o`` until
``result_ready_i``.

Job time
--------

A job runs for

   ``cycles`` = (64 + 2\ *G*) × 256 + *F*

cycles, with *F* = 1,280 in the default build. It depends only on *G*, so it
is known when the job is dispatched, and ``result.cycles`` reports it. The
scheduler charges exactly this cost.

.. list-table::
   :header-rows: 1

   * - *R*
     - *G*
     - ``cycles``
     - Time at 450 MHz
   * - 64
     - 36
     - 36,096
     - 80.2 µs
   * - 128
     - 19
     - 27,392
     - 60.9 µs
   * - 256
     - 10
     - 22,784
     - 50.6 µs

A result becomes valid ``cycles`` + 1 cycles after the cycle in which its job
starts, provided the previous result has been taken. With an idle engine and
no read stalls, it is valid ``cycles`` + 2 cycles after the last snapshot
word arrives. When the next job is loaded and results are taken at once,
back-to-back results are exactly ``cycles`` of the later job apart. A result
that is not taken holds the next job in its last cycle until it is taken.

A four-burst, 17-hypothesis job therefore needs at most 80.2 µs of engine
time, and its loading (784 words) overlaps the job ahead of it. The rest of
the time from the last burst to the result is queueing in the scheduler.
With all four clients saturating the engine at weights 1, 8, 8 and 8, a
new capture job of the weight-1 client waits for about 25 jobs of the
others, about 2 ms, which leaves a wide margin to the 20 ms that the
specification allows. The unit testbench checks every four-burst,
17-hypothesis job against that limit from its submission.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Store
     - Size
   * - Snapshot copies
     - One 1R1W RAM per burst, 512 words of 64 bits (two copies of 256
       words), 131 kbit in all
   * - Row rings
     - Per burst, eight banks (bin mod 8) of 76 rows × 32 words of 32 bits,
       2.49 Mbit in all. A ring holds 2\ *G* + 1 rows being read, one being
       written and two spare.
   * - CFAR rows
     - Four rows of 256 cells with their hypothesis and blocked flag, and
       the prefix sums

Every store sits behind the RAM wrappers. Each cycle the combine reads eight
adjacent bins (*b* - 3 to *b* + 4) of one row from each ring, one bin from
every bank, and the hypotheses pick their cells from that window.

Reset
-----

A reset abandons the running job, any load in progress and any waiting
result. Read data that was requested before the reset must not arrive after
it, so the window memory must be reset with the engine. In the first cycle
after reset the engine can accept a job.

Without the ramp combine
------------------------

With ``COMBINE_EN = 0`` the engine loads only ``buffer[bursts - 1]``, and
``bursts`` must be 1. The scheduler captures the snapshot with the same guard
rows as in the default build, so the verification window can reach past
rows 0 and 63. The engine's one map has rows 0 to 63, row *r* correlating
snapshot samples *G* + *r* + *n* with *G* = ``guard_rows`` (values above 36
act as 36), and it goes to the CFAR directly. The guard rows themselves are
not searched. ``hypotheses`` and ``centre_freq`` are not used, every cell is
complete and inside the Doppler limit, and every peak reports hypothesis 8.
A job takes

   ``cycles`` = 64 × 256 + 1,024 = 17,408

cycles whatever its parameters.

Acquisition engine
==================

The acquisition engine (``ctr_acq_engine``) searches one snapshot per job for
a preamble over 64 time offsets and 256 Doppler bins. It builds the offset by
bin map with partial matched filters and two stages of 16-point FFTs, runs a
cell-averaging CFAR along the bin axis of every row, keeps the eight strongest
detections that are also local maxima, and returns them with the job. The map
pipeline takes one snapshot sample per cycle and delivers one map cell per
cycle, so a job takes a fixed number of cycles. Snapshots are copied from the
window memory into a local double-buffered copy, so the next job loads while
the current one runs.

This chapter describes the single-burst engine. With ``COMBINE_EN = 0`` it is
the whole engine. With ``COMBINE_EN = 1`` the engine runs the same
single-burst search, because the ramp combine over several bursts is not yet
built. The map pipeline is instantiated once per burst, so that the copies can
run in lock step once it is.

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
     - Programmed carrier frequency. The single-burst engine does not use it.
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
``bursts`` says how many are used. The single-burst engine searches only the
last one, ``buffer[bursts - 1]``. ``bursts`` must be 1 to 4, and it must be 1
with ``COMBINE_EN = 0``.

The engine holds two snapshot copies of 392 samples each. ``job_ready_o`` is
high when no snapshot load is in progress, no loaded job is waiting to start
and a copy is free. The engine then reads the 196 words of the buffer, word
``buffer * 196 + k`` for *k* = 0 to 195 in increasing order. The first request
is made two cycles after acceptance, and one request is made in every cycle
in which ``rd_ready_i`` is high. While ``rd_ready_i`` is low, the request and
its address are held. Read data returns in request order and is always
accepted.

A loaded job starts in the cycle after its last word arrives, or in the last
cycle of the job ahead of it, whichever is later. A copy is freed when its
job ends. A job therefore loads while the previous one runs, and
back-to-back jobs start exactly ``cycles`` apart (see `Job time`_).

Word *k* of a buffer holds snapshot sample 2\ *k* in bits 31:0 and sample
2\ *k* + 1 in bits 63:32. A sample holds I in its low 16 bits and Q in its
high 16 bits, both two's complement.

Map
---

Row *r* (0 to 63) of the map correlates the snapshot samples
``guard_rows + r + n``, *n* = 0 to 255, with the reference. ``guard_rows``
comes from the job with ``COMBINE_EN = 1`` and is 0 with ``COMBINE_EN = 0``.
Any ``guard_rows`` up to 63 stays inside the 392-sample buffer.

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

CFAR
----

The CFAR works on each row separately, along the bin axis, and bins wrap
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
     - 8, the zero-rate hypothesis, for the single-burst engine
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

A job runs in the map pipeline for

   ``cycles`` = 64 × 256 + 1,024 = 17,408

cycles with either build, whatever its parameters. Its result becomes valid
``cycles`` + 1 cycles after the cycle in which it starts, provided the
previous result has been taken. With an idle engine and no read stalls, the
result is valid ``cycles`` + 2 cycles after the last snapshot word arrives.
When the next job is loaded and results are taken at once, results of
back-to-back jobs are exactly ``cycles`` apart. A result that is not taken
holds the next job in its last cycle until it is taken.

Reset
-----

A reset abandons the running job, any load in progress and any waiting
result. Read data that was requested before the reset must not arrive after
it, so the window memory must be reset with the engine. In the first cycle
after reset the engine can accept a job.

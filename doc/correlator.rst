Burst correlator
================

The burst correlator measures one burst per job. It loads the job's window
from the window memory into a local buffer, correlates it with the channel's
preamble at every time offset, and from the strongest offset it derives the
time of arrival, the residual frequency, the carrier angle and C/N0. It runs
one job at a time. Tracking jobs come from the window queue and verification
jobs from the scheduler, and each kind has its own result stream.

All arithmetic below is exact integer arithmetic. Shifts written ``>>`` on
signed values are arithmetic shifts (floor division by a power of two), and
"round" means add half and shift. A value described as *w*-bit signed never
overflows *w* bits.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Port
     - Direction
     - Use
   * - ``trk_job_valid_i``, ``trk_job_ready_o``, ``trk_job_i``
     - in
     - Tracking jobs (``corr_job_t``) in close order
   * - ``ver_job_valid_i``, ``ver_job_ready_o``, ``ver_job_i``
     - in
     - Verification jobs (``corr_job_t``)
   * - ``rd_valid_o``, ``rd_ready_i``, ``rd_addr_o``
     - out
     - Read requests to the window memory
   * - ``rd_data_valid_i``, ``rd_data_i``
     - in
     - Read data, in request order, always accepted
   * - ``trk_result_valid_o``, ``trk_result_ready_i``, ``trk_result_o``
     - out
     - Results of tracking jobs (``corr_result_t``)
   * - ``ver_result_valid_o``, ``ver_result_ready_i``, ``ver_result_o``
     - out
     - Results of verification jobs (``corr_result_t``)

Every stream is a valid/ready handshake. Both job readies are low in reset
and in the first cycle after it.

Job order
---------

The correlator takes a job only when it is idle. A waiting tracking job is
always taken first. ``ver_job_ready_o`` is high only when the correlator is
idle and ``trk_job_valid_i`` is low, so a verification job starts only when
no tracking job waits. Because a job takes at most 2,048 cycles, a tracking
job never waits behind more than one verification job.

A finished job leaves its result in the output register of its stream. The
correlator becomes idle as soon as that register is free, so results of one
stream leave in job order. If the register still holds the previous result
of the stream, the correlator waits until it is taken.

The correlator reads these job fields. Every field of ``close`` is copied to
the result, together with ``verify`` and ``bin``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Use
   * - ``close.window.buffer``
     - Buffer that holds the samples
   * - ``close.window.kind``, ``close.aborted``, ``close.unsettled``
     - Decide whether the job is correlated
   * - ``close.window.cfg.preamble``, ``cfg.preamble_len``
     - Reference
   * - ``close.window.cfg.decim``
     - Offset step *R* in input samples
   * - ``close.window.cfg.offsets``
     - Number of offsets *M*
   * - ``close.first_time``
     - Input sample time of window sample 0
   * - ``first_row``
     - First window sample of offset 0 (0 for tracking jobs)
   * - ``verify``, ``bin``
     - Rotation of a verification job

The job's settings come from ``close.window.cfg``, which was frozen when the
window opened. The correlator uses *M* = ``offsets`` limited to 1 to 64,
*L* = ``preamble_len`` limited to 1 to 64, and *R* = ``decim`` as given
(64 to 256). *N* = 4 *L* is the number of reference samples.

The ``FORMAT`` register accepts 10 to 64 offsets, so every window that
software can set up has *M* of at least 10. That is the smallest *M* at which
the noise estimate of C/N0 (below) always holds an offset. At *M* = 9 a peak at
offset 4 leaves no offset 5 or more away, while at *M* = 10 a peak at offset 4
or 5 still leaves offset 9 or 0. The correlator itself still measures any *M*
from 1 to 64, and reports ``cn0`` = 0 where the estimate is empty.

Loading
-------

Local sample *l* is window sample *k* = *k0* + *l*, where *k0* is
``first_row`` rounded down to even and *f0* = ``first_row`` mod 2. The
correlator reads window memory words ``buffer * 196 + k0 / 2 + i`` for *i* = 0
to *W* - 1, in increasing order, where

    *W* = (``first_row`` + *M* + 254) / 2 - ``first_row`` / 2 + 1

(integer division). That is 160 words for 64 offsets. Word *i* holds local
samples 2 *i* (bits 31:0) and 2 *i* + 1 (bits 63:32), I in the low 16 bits of
each. The reads must stay inside the buffer, so ``first_row`` + *M* + 255
must not exceed 392, and samples past the end of a shorter window are read as
the buffer holds them. A tracking window therefore needs at least *M* + 255
samples.

Rotation
~~~~~~~~

Samples are complex values I + jQ, and every sample is rotated on its way
into the local buffer. The rotation bin
*b* is ``bin`` for a verification job and 0 for a tracking job. Local sample
*l* has the rotation phase *q* = (*b* *l*) mod 256 and is rotated by -*q* / 256
of a turn:

    I' = sat((I c + Q s + 2\ :sup:`13`) >> 14)

    Q' = sat((Q c - I s + 2\ :sup:`13`) >> 14)

where c = round(2\ :sup:`14` cos(2π *q* / 256)) and s = round(2\ :sup:`14`
sin(2π *q* / 256)), rounded half up, and sat() limits to the 16-bit range
-32,768 to 32,767. With *b* = 0 the rotation returns every sample unchanged.
The tables are in ``rtl/ctr_tables_pkg.sv``.

Correlation
-----------

Reference sample *n* (0 to 255) is taken from preamble bit *n* / 4 (bit 0 of
``preamble`` is the first symbol). It is +1 for a 1 bit, -1 for a 0 bit and 0
when *n* >= *N*.

Offset *r* (0 to *M* - 1) correlates local samples *f0* + *r* + *n*, that is
window samples ``first_row`` + *r* + *n*, with the reference. The 256 samples
form 16 segments of 16. With y(*l*) the rotated local sample *l*, the sums
are exact:

    S\ :sub:`j`\ (r) = Σ\ :sub:`n=16j..16j+15` ref(n) y(f0 + r + n), 21-bit signed I and Q

    C(r) = Σ\ :sub:`j=0..15` S\ :sub:`j`\ (r), 25-bit signed I and Q

    P(r) = C\ :sub:`I`\ (r)\ :sup:`2` + C\ :sub:`Q`\ (r)\ :sup:`2`, 48-bit unsigned

The peak *p* is the offset with the largest P. Among equal values the lowest
offset wins.

The correlator forms one segment sum (16 samples) per cycle and scans the
offsets in increasing order. After the scan it forms the segment sums of
offsets max(*p* - 1, 0), *p* and min(*p* + 1, *M* - 1) once more, which give
C(*p* - 1), C(*p*), C(*p* + 1) and the segment sums of the peak.

Vectors
~~~~~~~

The correlator then forms the phase vector of the peak, in which the product
of every pair of segments is weighted by their distance:

    D = Σ\ :sub:`0<=i<j<=15` (*j* - *i*) conj(S\ :sub:`i`\ (p)) S\ :sub:`j`\ (p)

The weights make the phase error that of a linear fit over all segments,
which approaches the Cramér-Rao bound above the threshold, and the angle is taken only after
all pairs are summed, which keeps the threshold low. For a carrier of constant
frequency the angle of D is exactly the phase advance over *N* / 2 decimated
samples, for any *L*, because the weights are symmetric about the middle of
the reference and the segments past *N* are zero.

D is exact. The hardware forms it with the running sums

    Q\ :sub:`j` = Σ\ :sub:`i=0..j-1` (*j* - *i*) S\ :sub:`i`\ (p), 27-bit signed I and Q

    D = Σ\ :sub:`j=1..15` conj(Q\ :sub:`j`) S\ :sub:`j`\ (p), 50-bit signed I and Q

which give the same value as the sum over pairs.

Because only the angle of D is used, D is first scaled to fill 30 bits. With
*m* the number of bits below the sign in the longer of D\ :sub:`I` and
D\ :sub:`Q` (the bit length of *x* for *x* >= 0, and of -*x* - 1 for *x* <
0), the scaled vector D' is D 2\ :sup:`29-m` when *m* <= 29 and D >> (*m* -
29) otherwise.

Four vectors then pass through one CORDIC (``IN_W`` = 30,
``ANGLE_W`` = 16, described below): C(*p* - 1), C(*p*) and C(*p* + 1), each
sign-extended, and D'. This gives the magnitudes *a*\ :sub:`-1`,
*a*\ :sub:`0`, *a*\ :sub:`+1`, the angle *u* of C(*p*) and the angle *v* of
D'. The angles are 16-bit values in 2\ :sup:`-16` turn, and *v*\ :sub:`s` is
*v* read as a signed value.

Time of arrival
~~~~~~~~~~~~~~~

The peak is interpolated on the magnitudes, which fall off linearly from the
true peak for rectangular symbols. With *lo* = min(*a*\ :sub:`-1`,
*a*\ :sub:`+1`) and *den* = *a*\ :sub:`0` - *lo*:

- When *p* is 0 or *M* - 1, or *den* <= 0, the fraction *φ* is 0.
- Otherwise *q* = (\|*a*\ :sub:`+1` - *a*\ :sub:`-1`\| 32 *R* + *den* / 2) / *den*
  (integer division), limited to 32 *R*, and *φ* = *q* when *a*\ :sub:`+1` >=
  *a*\ :sub:`-1`, else -*q*.

*φ* is the fraction of an offset step in 1/64 input sample, so half a step is
32 *R*. The time of arrival, in 48.6 fixed point and modulo 2\ :sup:`54`, is

    ``toa`` = 64 ``first_time`` + 64 *R* (``first_row`` + *p*) + *φ*

Residual frequency
~~~~~~~~~~~~~~~~~~

*v*\ :sub:`s` is the phase advance over *N* / 2 decimated samples, so the
residual after the rotation is 2 *v*\ :sub:`s` / *N* in 2\ :sup:`-16` turn per
decimated sample. With the rotation bin *b*\ :sub:`s` (*b* read as a signed
8-bit value, so bins 128 to 255 are negative) the total frequency is *F* / *L*
in 2\ :sup:`-20` turn per decimated sample, where

    *F* = 8 *v*\ :sub:`s` + 4096 *L* *b*\ :sub:`s`, 27-bit signed

In NCO word units (2\ :sup:`-32` turn per input sample) that is *F* 4096 /
(*L* *R*), rounded half away from zero:

    *g* = (\|*F*\| 4096 + ⌊*L* *R* / 2⌋) / (*L* *R*) (integer division)

and ``resid_freq`` = *g* with the sign of *F*. The division uses the shared
divider.

The estimate is unambiguous while the residual after the rotation stays below
1 / *N* cycle per decimated sample, which is where the coherent sum C has its
first null, so every carrier that the scan can find lies inside that range.
The acquisition's rotation bin leaves at most half a bin (1/512 cycle per
decimated sample), which is half the range at *L* = 64. With *L* of 4 or
less the reference fits in segment 0, D is 0 and ``resid_freq`` has no
meaning, although it still follows the rules above.

Carrier angle
~~~~~~~~~~~~~

``angle`` is the carrier phase relative to the NCO at the preamble start
``toa``, in 2\ :sup:`-16` turn. With

    *t* = (\|*v*\ :sub:`s`\| + 2 *L*) / (4 *L*) (integer division)

negated when *v*\ :sub:`s` < 0, it is

    ``angle`` = (*u* + 256 ((*b* (*f0* + *p*)) mod 256) - *v*\ :sub:`s` + *t* + ((``resid_freq`` *φ* + 2\ :sup:`21`) >> 22)) mod 2\ :sup:`16`

*u* is the phase of the coherent sum, which is the phase at the centre of the
reference. The second term undoes the rotation, whose phase is zero at local
sample 0. The third and fourth move the phase back to the first reference
sample, that is by the phase advance over (*N* - 1) / 2 samples, which is
*v*\ :sub:`s` (*N* - 1) / *N* with *t* the rounded *v*\ :sub:`s` / *N*. The
fifth moves it on by *φ* with the residual frequency, so that it refers to
``toa`` like the NCO phase in the tracking bank. *t* also uses the shared
divider.

Floating-point form
~~~~~~~~~~~~~~~~~~~

The floating-point twin forms the same D from unquantized segment sums and
takes

    *ω* = arg(D) / (π *N*) cycle per decimated sample, bin rotation excluded

    residual frequency = *ω* 28.125 MHz / *R*

    carrier phase = arg(C(*p*)) / 2π - *ω* (*N* - 1) / 2 turn

with arg() the exact angle in radians, and *N* = 4 *L* as above.

C/N0
~~~~

The noise estimate is the sum *Z* of P(*r*) over the offsets with \|*r* -
*p*\| >= 5, and *K* is the number of such offsets. C/N0 is the peak power
over the mean noise power, divided by the coherent integration time *T* =
*N* *R* / 28.125 MHz:

    C/N0 = 10 log10(P(p) *K* / *Z*) - 10 log10(*N* *R*) + 10 log10(28,125,000)

The ratio includes the noise in the peak, so it reads 10 log10(1 + 1/SNR)
high. At high C/N0 the off-peak offsets also hold the preamble's sidelobes
and the correlation with the payload, and the estimate flattens out there.

In hardware each logarithm goes through the shared log2 unit (input width 64,
8 fraction bits, written Λ below):

    Δ = Λ(P(p)) + Λ(K) - Λ(Z) - Λ(N) - Λ(R)

    ``cn0`` = ((Δ 12,330 + 2,048) >> 12) + 19,070

12,330 is 10 log10 2 in 2\ :sup:`-12` and 19,070 is 10 log10(28.125 x
10\ :sup:`6`) in 2\ :sup:`-8`. ``cn0`` is 0 when *Z* is 0, which includes *K*
= 0. Otherwise it lies between 23 and 232 dB-Hz for any input, so it needs no
limit.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value of a correlated job
   * - ``close``, ``verify``, ``bin``
     - Copied from the job
   * - ``status``
     - ``CORR_EDGE`` when *p* is 0 or *M* - 1, else ``CORR_OK``
   * - ``peak_offset``
     - *p*
   * - ``toa``
     - Preamble start in input samples, 48.6 fixed point
   * - ``resid_freq``
     - Frequency of the signal relative to the window's NCO, 2\ :sup:`-32`
       turn per input sample, bin rotation included
   * - ``angle``
     - Carrier phase relative to the NCO, 2\ :sup:`-16` turn
   * - ``cn0``
     - C/N0 in dB-Hz, unsigned 8.8

An edge result has *φ* = 0 and every other field computed as usual.

Jobs without correlation
~~~~~~~~~~~~~~~~~~~~~~~~

A job is answered without memory reads in these cases, checked in this
order. Its measurement fields (``peak_offset``, ``toa``, ``resid_freq``,
``angle``, ``cn0``) are 0.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - ``status``
   * - ``close.aborted``
     - ``CORR_ABORTED``
   * - ``close.window.kind`` is ``WIN_EMPTY``
     - ``CORR_EMPTY``
   * - ``close.unsettled``
     - ``CORR_UNSETTLED``

Such a job takes its place in the job order like any other.

Job time
--------

Times are counted from the cycle in which the job handshake completes to the
first cycle in which the result is valid on its stream. A job without
correlation takes 3 cycles. A correlated job takes *W* + 16 *M* + 224 cycles
for *M* up to 53, and *W* + 17 *M* + 171 cycles from 53 on, where the noise
sum finishes after the refine pass. This holds when ``rd_ready_i`` stays high
and read data returns 2 cycles after the request, as from the window memory.
Every cycle in which it holds back a pending read adds one. With 64 offsets
that is 1,419 cycles, so up to 629 cycles of read stalls fit in the
2,048-cycle budget. Waiting for a full result register adds its wait.

Shared arithmetic
-----------------

The correlator, the tracking bank and other units share three pipelined
units. Each takes one input per cycle and has a fixed latency.

CORDIC
~~~~~~

``ctr_cordic`` returns the angle and scaled magnitude of (*x*, *y*) after
2 ``ANGLE_W`` + 6 cycles, two for each iteration. It works on (``IN_W`` +
2)-bit signed *x* and *y* and a (``ANGLE_W`` + 4)-bit angle *z* in
2\ :sup:`-(ANGLE_W+4)` turn, modulo one turn.

#. If *x* < 0, *x* and *y* are negated and *z* = 1/2 turn, else *z* = 0.
#. For *i* = 0 to ``ANGLE_W`` + 1: if *y* >= 0, then *x* += *y* >> *i*,
   *y* -= *x* >> *i*, *z* += *t*\ :sub:`i`, else *x* -= *y* >> *i*, *y* += *x*
   >> *i*, *z* -= *t*\ :sub:`i`. Both updates use the old *x* and *y*.
#. ``angle_o`` = ((*z* + 8) >> 4) mod 2\ :sup:`ANGLE_W` and ``magnitude_o`` =
   *x*.

The step *t*\ :sub:`i` = (*T*\ :sub:`i` + 2\ :sup:`27-ANGLE_W`) >> (28 -
``ANGLE_W``), where *T*\ :sub:`i` = round(2\ :sup:`32` atan(2\ :sup:`-i`) /
2π). The magnitude carries the gain 1.64676 (the product of
sqrt(1 + 2\ :sup:`-2i`)). ``angle_o`` runs from 0 to one turn,
counter-clockwise from the positive *x* axis. The input (0, 0) gives a
magnitude of 0 and an angle of no meaning.

Divider
~~~~~~~

``ctr_div`` returns floor(``numerator_i`` / ``denominator_i``) after ``N_W``
cycles, one quotient bit per stage by non-restoring division. A zero
denominator gives all ones. With ``SPLIT`` set, each quotient bit takes two
stages, the lower half of the remainder add in the first and the upper half
in the second, and the result comes after 2 ``N_W`` cycles. The correlator sets
``SPLIT``, because its single-stage remainder add missed the clock at the slow
corner.

Log2
~~~~

``ctr_log2`` returns log2 of an unsigned input in fixed point with
``FRAC_W`` fraction bits (at most 8) after 3 cycles. For *x* > 0, *e* is the
position of the leading one and *m* the 8 bits below it (zeros fill in below
bit 0). The result is 2\ :sup:`FRAC_W` *e* + (*F*\ :sub:`m` >> (8 -
``FRAC_W``)), where *F*\ :sub:`m` = round(256 log2(1 + *m* / 256)), rounded
half up. The log2 of 0 is 0.

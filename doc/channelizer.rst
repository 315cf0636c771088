Channelizer
===========

The channelizer turns the input stream into 32 narrowband streams, one per
slot. Each slot has its own NCO, mixer, fourth-order CIC decimator and
compensating FIR, and delivers 16-bit complex samples at four samples per
symbol with a timestamp and the NCO state that produced them. Two lanes of 16
slots share the work. Slot *s* runs on lane *s* / 16 (integer division), and
each lane processes one slot per cycle, so every slot processes every input
sample. This chapter
gives the arithmetic exactly, so that you can build a bit-exact model from it.

All arithmetic below is on integers. ``floor`` rounds towards minus infinity,
``>>`` is an arithmetic right shift (the same as ``floor`` of a division by a
power of two), and ``sat16(x)`` clamps *x* to -32768 to 32767.

Time base
---------

``ctr_ingest`` takes the AXI4-Stream samples into an eight-entry FIFO and
counts every accepted transfer. The sample with index *t* is the *t*-th
transfer accepted since reset, counting from 0, and all sample times are 48
bits wide and wrap modulo 2\ :sup:`48`.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Port
     - Behaviour
   * - ``s_axis_tready_o``
     - High unless the FIFO is full or ``rst_ni`` is low. A transfer is
       accepted in the first cycle after reset.
   * - ``frame_phase_o``
     - Free-running 4-bit count, 0 in the first cycle after reset
   * - ``frame_valid_o``
     - High for one cycle at frame phase 0 when the FIFO holds a sample. The
       sample is popped in that cycle.
   * - ``frame_sample_o``
     - The popped sample, I from ``tdata[11:0]`` and Q from ``tdata[27:16]``
   * - ``frame_time_o``
     - Index of the popped sample while ``frame_valid_o`` is high, and of the
       latest popped sample otherwise (0 before the first one)
   * - ``sample_count_o``
     - Number of transfers accepted since reset
   * - ``input_stall_o``
     - ``s_axis_tvalid_i`` high while ``s_axis_tready_o`` is low

A sample therefore enters the channelizer at most once every 16 cycles. When
the stream has gaps, frames are simply skipped, and every timing rule below
counts input samples, not cycles.

Slot processing
---------------

For each input sample *t* a slot takes these steps in order:

#. Apply a pending NCO update whose epoch has been reached.
#. Mix sample *t* with the current phase.
#. Record the NCO latch for sample *t*.
#. Advance the NCO.
#. Add the mixer output to the CIC integrators.
#. At the end of a decimation period, run the combs, normalize the gain and
   start a FIR output.

NCO
~~~

Each slot holds a 32-bit phase *P*, a 64-bit frequency accumulator *F*, a
signed 32-bit rate word *W* and, when ``CARRIER_PHASE_EN`` is set, a 32-bit
whole-cycle count *C*. The applied frequency word is the top 32 bits of *F*,
read as signed (*f* = *F* >> 32). After sample *t* is mixed:

.. code-block:: text

   {C, P} = ({C, P} + sign_extend_64(f)) mod 2^64
   F      = (F + sign_extend_64(W)) mod 2^64

So one rate LSB changes the frequency by 2\ :sup:`-32` of a frequency LSB per
sample, and *C* counts whole cycles of the applied frequency, wrapping at
2\ :sup:`32`. Without ``CARRIER_PHASE_EN``, *C* is not built and reads 0.

Reset sets *P*, *F*, *W* and *C* to 0 and *R* to 64 in every slot.

NCO updates
~~~~~~~~~~~

An ``nco_update_t`` is accepted in every cycle on either port. The tracking
bank drives slots 0 to 23 on the ``trk`` port and the scheduler slots 24 to
31 on the ``acq`` port. If both ports name the same slot in the same cycle,
the ``trk`` update is kept. An update replaces any update still pending on
its slot. Its ``decim`` is clamped to 64 to 256.

A pending update is applied in step 1 of the first sample *t* that the slot
processes with ``time_reached(t, epoch)`` true. The update sets
*F* = ``freq`` × 2\ :sup:`32` (the fraction is cleared), *W* = ``rate``, and
leaves *P* and *C* alone. Sample ``epoch`` is mixed with the phase reached
under the old words, and the advance after it uses the new ``freq``. If
``decim`` differs from the slot's *R*, the slot takes the new *R* and is
flushed (see below) before sample *t* enters the CIC.

An update presented on its port in any cycle before the cycle in which
``frame_valid_i`` carries sample ``epoch`` takes effect at exactly sample
``epoch``. In general, an update presented in cycle *u* is seen by slot *s*
for sample *t* when *u* + 1 ≤ *F*\ :sub:`t` + (*s* mod 16), where
*F*\ :sub:`t` is the ``frame_valid_i`` cycle of sample *t*. So an update that
arrives late, in the frame of sample ``epoch`` or after it, is applied at that
sample by the slots that come later in the lane and at the next sample by the
others. An update seen together with a newer one for the same slot is never
applied.

Mixer
~~~~~

The mixer table holds a quarter wave of 257 entries:

.. code-block:: text

   T[k] = floor(32767 * sin(pi * k / 512) + 0.5),   k = 0 .. 256

The phase is rounded to a 10-bit index *p*, and sine and cosine come from the
table by symmetry:

.. code-block:: text

   p = ((P + 2^21) >> 22) mod 1024
   q = p >> 8,  k = p mod 256
   S(p) = T[k] (q = 0), T[256 - k] (q = 1), -T[k] (q = 2), -T[256 - k] (q = 3)
   s = S(p)
   c = S((p + 256) mod 1024)

The input sample (*x*\ :sub:`I`, *x*\ :sub:`Q`, 12-bit signed) is multiplied
by e\ :sup:`-j2πP/2^32`, so a tone at frequency word *f* moves to 0 Hz:

.. code-block:: text

   y_I = x_I * c + x_Q * s
   y_Q = x_Q * c - x_I * s
   m_I = (y_I + 2^12) >> 13
   m_Q = (y_Q + 2^12) >> 13

*m* fits in 15 bits signed, and a full-scale input gives about four times the
input amplitude.

CIC decimator
~~~~~~~~~~~~~

The CIC has four integrators and four combs, each 48 bits wide and computed
modulo 2\ :sup:`48`. The integrators are pipelined, so each one adds the value
its predecessor held before this sample:

.. code-block:: text

   I4 = I4 + I3      (old I3)
   I3 = I3 + I2      (old I2)
   I2 = I2 + I1      (old I1)
   I1 = I1 + m

All four updates use the values from before sample *t*. A per-slot counter
runs from 0 to *R* - 1, and it is 0 at the first sample after a flush. When
the counter is *R* - 1 after sample *t*, sample *t* completes a decimation
period, and the combs run on the new *I4*:

.. code-block:: text

   c0 = I4
   c1 = c0 - Z1,  Z1 = c0
   c2 = c1 - Z2,  Z2 = c1
   c3 = c2 - Z3,  Z3 = c2
   c4 = c3 - Z4,  Z4 = c3

The result *c4* equals the sum of *m*\ (*t* - 3 - *k*) over *k* = 0 to
4\ *R* - 4, weighted by the fourth power of a length-*R* boxcar, and is
exact, because it never needs more than 47 bits.

Gain normalization
~~~~~~~~~~~~~~~~~~

Let *e* be the smallest integer with 2\ :sup:`e` ≥ *R*\ :sup:`4` (24 at
*R* = 64, 32 at *R* = 256). The CIC output is rounded to 16 bits by a shift
and scaled by a gain word from a table:

.. code-block:: text

   sh = e - 1
   G  = floor((2^(14 + e) + floor(R^4 / 2)) / R^4)        16384 .. 32767
   u  = (c4 + 2^(sh - 1)) >> sh
   v  = sat16((u * G + 2^13) >> 14)

So *v* is twice the CIC output divided by *R*\ :sup:`4`, about eight times
the input amplitude at 0 Hz. The table is generated by
``syn/gen/ctr_chan_tables.py``.

Compensating FIR
~~~~~~~~~~~~~~~~

The FIR runs on the slot's decimated stream *v*\ :sub:`j` (*j* counts
decimated samples from 0 at the first one after a flush). It has 31
symmetric taps in Q14, summing to 16384:

.. list-table::
   :header-rows: 1

   * - Taps
     - Values
   * - h0 .. h7
     - -2, 7, -7, -6, 28, -35, -14, 118
   * - h8 .. h15
     - -170, -65, 844, -2214, 3702, -3898, -726, 21260

with h\ :sub:`30-i` = h\ :sub:`i`. The taps invert the CIC droop up to 0.35
of the output rate and roll off to Nyquist (a Hamming-windowed frequency
sampling design, generated by the same script). Samples from before the flush
count as zero:

.. code-block:: text

   acc = sum of h_i * v_(j-i) for i = 0 .. min(j, 30)
   w   = sat16((acc + 2^13) >> 14)

The output sample has I = *w*\ :sub:`I` and Q = *w*\ :sub:`Q`.

Decimated outputs
-----------------

Every decimation period produces one ``dec_sample_t`` on the slot's lane:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``slot``
     - The slot
   * - ``sample``
     - *w*\ :sub:`I`, *w*\ :sub:`Q`
   * - ``stamp``
     - (*t* - *D*) mod 2\ :sup:`48`, with *D* = 17 *R* + 1
   * - ``nco.sample_time``
     - *t*, the sample that completed the decimation period
   * - ``nco.phase``
     - *P* used to mix sample *t*
   * - ``nco.cycles``
     - *C* when sample *t* was mixed (0 without ``CARRIER_PHASE_EN``)
   * - ``nco.freq``
     - *f* used to advance from sample *t*
   * - ``nco.rate``
     - *W* used to advance from sample *t*

*D* is the group delay in input samples: 2 *R* + 1 for the CIC (including the
three-sample delay of the pipelined integrators) and 15 *R* for the FIR. *R*
is the value in effect at sample *t*.

The output for sample *t* is delivered while sample *t* + 32 is processed. In
cycles, ``dec_valid_o`` for slot *s* is high exactly 9 + (*s* mod 16) cycles
after the ``frame_valid_i`` cycle of sample *t* + 32. Outputs therefore leave
in order of *t*, at most one per lane per cycle, and an output waits for
sample *t* + 32 when the stream pauses. Lane 0 carries slots 0 to 15 and lane
1 slots 16 to 31, and both lanes can deliver in the same cycle.

Flush and settling
------------------

A flush clears the slot's integrators, combs, decimation counter and FIR
history, so the slot starts from rest at the sample that caused it. Reset
flushes every slot at sample 0. A flush leaves *P*, *C*, *F* and *W* alone.

``slot_settled_o[s]`` is low after reset. A flush at sample *t* pulls it low
6 + (*s* mod 16) cycles after the ``frame_valid_i`` cycle of sample *t*. It
rises in the cycle that delivers output *j* = 33 after the flush, the first
output whose FIR window holds only CIC outputs that started after the flush,
and it stays high until the next flush. An output completed before a flush but
delivered after it keeps its old arithmetic and leaves with
``slot_settled_o[s]`` low.

Pipeline notes
--------------

Each lane runs a slot through the NCO and integrators in seven cycles and
writes its state back well before the slot comes round again 16 cycles
later, so no forwarding is needed. The combs, gain and FIR history write run
behind that once per decimation period. The FIR is time-shared within the
lane: a slot computes one tap per input sample in its own cycle, reading its
history from the lane's 1R1W RAM (16 slots × 32 entries of I and Q), so the
31 taps take 31 samples and need no queue. *R* ≥ 64 keeps one slot's FIR
outputs from overlapping.

Tracking bank
=============

The tracking bank (``ctr_track``) keeps the state of the 24 tracking channels
and runs every channel through one pipelined fixed-point datapath. For each
correlator result it writes the window's record, updates the channel's
predictor, opens the channel's next window and sends the NCO update for that
window's slot. It also starts and stops channels, accepts hand-offs from the
scheduler and offers the windows of acquiring channels to the scheduler.

Channel *c* uses slot *c* and window buffer *c*. A channel has at most one
window outstanding, from the cycle its window is queued for opening until the
record of that window has been written. A new window is opened only while the
result of the previous one is processed, so records leave in window order.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Description
   * - ``now_i``
     - in
     - Present sample time, used only when a channel is enabled
   * - ``chan_cfg_i``, ``chan_owner_i``
     - in
     - Active channel configuration and owner client of every channel
   * - ``carrier_freq_i``
     - in
     - Carrier frequency *f*\ :sub:`c` in Hz
   * - ``cfg_pending_i``
     - in
     - A shadow configuration waits for the channel's epoch
   * - ``cfg_epoch_valid_o``, ``cfg_epoch_channel_o``
     - out
     - Configuration epoch of a channel, one cycle per correlator result
   * - ``chan_busy_o``
     - out
     - The bank has taken the channel's enable and the record of its last
       outstanding window has not yet left (``outstanding`` below)
   * - ``chan_lock_o``, ``chan_generation_o``
     - out
     - Lock state and generation of every channel
   * - ``result_valid_i``, ``result_ready_o``, ``result_i``
     - in
     - Correlator results of tracking windows, in close order
   * - ``handoff_valid_i``, ``handoff_ready_o``, ``handoff_i``
     - in
     - Verified acquisitions from the scheduler
   * - ``handoff_ack_valid_o``, ``handoff_ack_o``
     - out
     - Answer to each hand-off, always accepted
   * - ``open_valid_o``, ``open_ready_i``, ``open_o``
     - out
     - Window descriptors for slots 0 to 23
   * - ``abort_valid_o``, ``abort_slot_o``
     - out
     - Abort of a slot's armed window, always accepted
   * - ``acq_window_valid_o``, ``acq_window_o``
     - out
     - Windows of acquiring channels, always accepted
   * - ``update_valid_o``, ``update_o``
     - out
     - NCO updates for slots 0 to 23, always accepted
   * - ``record_valid_o``, ``record_client_o``, ``record_o``
     - out
     - Records, always accepted
   * - ``lock_lost_valid_o``, ``lock_lost_channel_o``
     - out
     - Loss of lock of a channel, one cycle
   * - ``record_queued_i``
     - in
     - A record of the channel is in the DMA's record queue of the client, one
       bit per client and channel

Notation
--------

All quantities are integers. ``>>`` is an arithmetic shift right, that is a
division rounded towards minus infinity. ``wrapN(x)`` keeps the low *N* bits
of *x* and reads them as signed, ``satN(x)`` limits *x* to
-2\ :sup:`N-1` to 2\ :sup:`N-1` - 1, and ``sN(x)`` reads the *N*-bit value *x*
as signed. Products are exact. Times of arrival are 48.6 fixed point
(1/64 input sample) and wrap at 2\ :sup:`54`, and sample times wrap at
2\ :sup:`48`. ``time_reached(a, b)`` is true when ``s48(a - b)`` is not
negative.

The constants are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Name
     - Value
   * - *fs*
     - 28,125,000 input samples per second
   * - ``EPOCH``
     - 4,096 input samples
   * - ``settle(R)``
     - 20 *R* input samples, for decimation *R*
   * - ``LEAD``
     - 64 input samples
   * - ``MAX_PASSES``
     - 255
   * - ``HANDOFF_PASSES``
     - 64
   * - ``LEAD_STEP``
     - 12,328 input samples
   * - ``HOLD_MAX``
     - 2,701 held passes
   * - ``RECORD_WAIT``
     - 197,185 cycles
   * - ``OFFER_MARGIN``
     - 32 input samples
   * - *K*
     - min(floor(*fs* 2\ :sup:`32` / *f*\ :sub:`c`), 2\ :sup:`31` - 1)
   * - ``C_DOPPLER``
     - 109,863,281 (*fs* 1,000 / 2\ :sup:`8`, rounded down)
   * - ``C_RATE``
     - 184,172,677 (*fs*\ :sup:`2` 1,000 / 2\ :sup:`32`, rounded)

The settling time covers the channelizer's CIC and FIR group delay of
17 *R* + 1 input samples with a margin of 3 *R* - 1. *K* is computed by the
bank's own divider, one quotient bit every two cycles, after reset and
whenever ``carrier_freq_i`` changes. A division starts in the cycle the
divider is idle and finds a new value, and *K* is valid 116 cycles after that,
so at most 232 cycles after a change. It is 0 until the first division after
reset ends, so you must write the carrier frequency before you enable a
channel, and you should change it only while every channel is disabled.

Channel state
-------------

Each channel has an entry in a 24-entry state RAM and a few flops.

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - Name
     - Width
     - Meaning
   * - *T*
     - u54
     - Predicted preamble start of the outstanding window, 48.6 samples
   * - *F*
     - s48
     - Predicted Doppler at *T*, NCO frequency word with 16 more fraction
       bits (2\ :sup:`-48` cycle per sample)
   * - *W*
     - s32
     - Predicted Doppler rate at *T*, NCO rate word (2\ :sup:`-64` cycle per
       sample squared)
   * - *J*
     - s32
     - Change of *W* over one burst period, NCO rate word units
   * - ``seq``
     - u32
     - Sequence number of the outstanding window
   * - ``misses``
     - u8
     - Consecutive misses, saturating at 255
   * - ``hits``
     - u2
     - Measurements since the channel entered pull-in
   * - ``win_handoff``, ``win_retuned``, ``win_unsettled``
     - 1 each
     - Flags of the outstanding window (first after a hand-off, first after
       a new configuration, opened although it cannot settle)
   * - *T*\ :sub:`h`, *F*\ :sub:`h`, *W*\ :sub:`h`, ``seq_h``
     - u54, s48, s32, u32
     - Predicted state and sequence number of a pending hand-off window
   * - ``running``, ``pending_h``
     - 1 each (flops)
     - The channel is enabled, a hand-off is pending
   * - ``lock``, ``generation``
     - 2 and 4 (flops)
     - Lock state and generation, visible on ``chan_lock_o`` and
       ``chan_generation_o``. Those of a start show once the start has left
       the datapath
   * - ``outstanding``
     - 1 (flop)
     - Set when the bank takes the enable, held through the start's windows
       that cannot settle and while a window is outstanding, and cleared
       with the record of the last outstanding window after a stop. Visible
       on ``chan_busy_o``

A channel that is not running shows lock state ``LOCK_ACQUIRING``.

Propagation
-----------

The predictor moves a state (*T*, *F*, *W*, *J*) forward by a step of *s*
input samples, where *s* is the burst period ``chan_cfg.period`` (unsigned) or
0. The time of arrival is carrier aided: the burst period is shortened by the
carrier phase advance over the step, converted to samples with *fs* /
*f*\ :sub:`c`.

.. code-block:: text

   a    = W + ((J * 21845) >> 16)
   phi  = ((F * s) >> 32) + ((a * s * s) >> 49)       carrier advance, 2^-16 cycle
   d    = (phi * K) >> 42                            delay, 1/64 sample
   T'   = (T + 64 s - d) mod 2^54
   F'   = sat48(F + (((2 W + J) * s) >> 17))
   W'   = sat32(W + J)   if s != 0, else W
   J'   = J

*phi* is the integral of the cubic frequency model *F* + *W* *t* +
*J* *t*\ :sup:`2` / (2 *s*) over the step, with 1/3 approximated by
21,845 / 65,536. With *s* = 0 the state is unchanged. The sums for *F'* and
*W'* are exact, and only the result is limited, so a state at the end of
its range stays there instead of wrapping to the other end. *a*, *phi* and
*d* never overflow (\|*phi*\| is below 2\ :sup:`50`).

Processing a result
-------------------

The bank takes a correlator result for channel *c* = ``close.window.channel``.
In the cycle after it takes the result it asserts ``cfg_epoch_valid_o`` with
``cfg_epoch_channel_o`` = *c* and samples ``cfg_pending_i[c]``. It reads
``chan_cfg_i[c]`` from the second cycle after that, so every rule below uses
the configuration that is active after the epoch.

When ``win_unsettled`` of the channel is set, a ``status`` of ``CORR_OK`` or
``CORR_EDGE`` is read as ``CORR_UNSETTLED`` by every rule below, because the
window was opened before its slot could settle (see "Next window").

A result of a channel that is not running (it was disabled while the window
was outstanding) yields its record, clears ``outstanding`` and does nothing
else. For a running channel the steps below are taken in this order.

Measurement
~~~~~~~~~~~

The window is measured when ``status`` is ``CORR_OK``, ``cn0`` is at least
``chan_cfg.lock_threshold`` and the lock state is not ``LOCK_ACQUIRING``.
Otherwise it is a miss. With *g*\ :sub:`t`, *g*\ :sub:`f`, *g*\ :sub:`r` and
*g*\ :sub:`j` the unsigned gains ``gain_time``, ``gain_freq``, ``gain_rate``
and ``gain_jerk``, *k* the rate gain shift ``gain_rate_shift`` (0 to 7) and
*k*\ :sub:`j` the jerk gain shift ``gain_jerk_shift`` (0 to 31), a
measurement corrects the state:

.. code-block:: text

   et = sat32(s54(toa - T))
   ef = resid_freq
   ct = (et * gt) >> 16
   cf = ef * gf
   cr = sat32((ef * gr * 2^k) >> 2)
   cj = sat32((ef * gj * 2^10) >> kj)
   T  = (T + ct) mod 2^54
   F  = sat48(F + cf)
   W  = sat32(W + cr)
   J  = sat32(J + cj)

The products are exact, and the shifts are applied to them before they are
limited, so the low bits of the rate and jerk corrections are not lost. All
four corrections are computed from the state before the measurement. On a
miss the state is kept and the channel coasts. *g*\ :sub:`t` and
*g*\ :sub:`f` are fractions in units of 2\ :sup:`-16`.

Ranges of the predictor
~~~~~~~~~~~~~~~~~~~~~~~

Every state and correction word of the predictor is limited to the range of
its width, so no measurement and no propagation wraps it. *T* is a time and
wraps at 2\ :sup:`54` like every time of arrival.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Word
     - Width
     - Range and where it is limited
   * - *T*
     - u54
     - Modulo 2\ :sup:`54`, not limited
   * - *F*
     - s48
     - sat48 after the measurement correction and after each propagation
       (±14.06 MHz, the NCO's whole frequency range)
   * - *W*
     - s32
     - sat32 after the measurement correction and after each propagation
       (±92,100 Hz/s)
   * - *J*
     - s32
     - sat32 after the measurement correction
   * - *et*
     - s32
     - sat32 of the time difference
   * - *ct*
     - s32
     - Never limited, because \|*ct*\| is at most \|*et*\|
   * - *cf*
     - s48
     - Never limited, because \|*ef* *g*\ :sub:`f`\| is below
       2\ :sup:`47`
   * - *cr*
     - s32
     - sat32 of the shifted product
   * - *cj*
     - s32
     - sat32 of the shifted product

The hand-off state and the centres are loaded from 32-bit words and are in
range.

Choosing the gains
~~~~~~~~~~~~~~~~~~

Counted in frequency words and periods *P*, a measurement moves the
frequency by *G*\ :sub:`f` *ef*, its change over one period by
*G*\ :sub:`r` *ef*, and the change of that over one period by
*G*\ :sub:`j` *ef*:

.. code-block:: text

   Gf = gf / 2^16
   Gr = gr 2^k P / 2^34
   Gj = gj 2^10 P / 2^(32 + kj)

You set the three gains from one number, the pole *p* (0 to below 1) that
the predictor's error takes after each period. Placing all three poles of the
loop at *p* gives

.. code-block:: text

   Gf = 1 - p^3
   Gr = 1.5 (1 - p)^2 (1 + p)
   Gj = (1 - p)^3

and in register units

.. code-block:: text

   gain_freq       = min(round(2^16 Gf), 65,535)
   gain_rate_shift = the smallest k for which gain_rate is at most 65,535
   gain_rate       = round(Gr 2^(34 - k) / P)
   gain_jerk_shift = the largest kj up to 31 for which gain_jerk is at most 255
   gain_jerk       = round(Gj 2^(22 + kj) / P)

Because no pole is slower than the others, the error of a step decays at the
rate of *p* without a slow tail. *p* = 0 removes a frequency step in three
periods, and a larger *p* averages more measurements. A frequency step of
size *D* that the first measured window after it sees in full leaves every
residual below *D* / 16 from period *n*\ :sub:`f` on, counting that window as
period 0. A step of the Doppler rate at the time of a measured window, after
which the frequency moves by *D* per period, leaves every residual below
*D* / 4 from period *n*\ :sub:`r` on, counting that window as period 0.

.. list-table::
   :header-rows: 1
   :widths: 10 12 12 14 14 14 24

   * - *p*
     - *n*\ :sub:`f`
     - *n*\ :sub:`r`
     - *B*\ :sub:`L` *T*
     - *c*\ :sub:`f`
     - *c*\ :sub:`r`
     - Use
   * - 0
     - 3
     - 3
     - 0.50
     - 1.00
     - 2.55
     - Pull-in at high C/N0
   * - 0.5
     - 8
     - 7
     - 0.40
     - 0.90
     - 0.64
     -
   * - 0.75
     - 10
     - 18
     - 0.23
     - 0.68
     - 0.19
     -
   * - 0.9
     - 25
     - 62
     - 0.10
     - 0.45
     - 0.044
     -
   * - 0.95
     - 51
     - 146
     - 0.051
     - 0.32
     - 0.015
     -
   * - 0.99
     - 258
     - 955
     - 0.010
     - 0.14
     - 0.0013
     - Narrowest at ``PERIOD_MIN``

*B*\ :sub:`L` is the loop's noise bandwidth and *T* = *P* / *fs* the period
in seconds. For *p* of 0.8 and more, *B*\ :sub:`L` *T* is within 5 % of
1 - *p*. With *σ* the standard deviation of ``resid_freq`` of one measurement,
the frequency estimate after the correction has a noise of *c*\ :sub:`f` *σ*
and the rate a noise of *c*\ :sub:`r` *σ* / *T*. The frequency carried on to
the next window is noisier, about 4.4, 1.5, 0.86, 0.49, 0.33 and 0.15 *σ* for
*p* = 0, 0.5, 0.75, 0.9, 0.95 and 0.99 (a simulation of the placed loop), and
it is this noise that must stay well inside the correlator's range of 1 / *N*
cycle per decimated sample.

To choose the gains for a period and a C/N0:

#. Estimate *σ* at the channel's C/N0. For a preamble of *L* symbols at
   decimation *R* the coherent time is *T*\ :sub:`c` = 4 *L* *R* / *fs*, and
   the frequency noise is at least
   √12 / (2π *T*\ :sub:`c` √(*T*\ :sub:`c` C/N0)) Hz, with C/N0 as a ratio
   in Hz (124 Hz for 64 symbols at *R* = 64 and 50 dB-Hz). The correlator
   reaches this bound only at high C/N0, so use the measured noise where you
   have it.
#. Take the smallest *p* of the table for which the rate noise
   *c*\ :sub:`r` *σ* / *T* is within what you accept, and check that
   *n*\ :sub:`f` *T* is within the time you allow for a pull-in.
#. Compute the registers as above.

Keep ``gain_rate`` above about 100, because a smaller value moves the poles
by its rounding. That limits *p* to about 0.99 at ``PERIOD_MIN`` and to
smaller values at long periods, where the rate gain has few bits. The pole
placement also needs periods below 2\ :sup:`31` samples (76 s), because the
NCO frequency of a longer period's window is wrong by the rate times the
excess (see "Next window").

.. list-table:: Examples
   :header-rows: 1
   :widths: 22 10 14 14 10 14 16

   * - *P*
     - *p*
     - ``gain_freq``
     - ``gain_rate``
     - *k*
     - ``gain_jerk``
     - *k*\ :sub:`j`
   * - 32,768
     - 0.5
     - 57,344
     - 36,864
     - 3
     - 128
     - 3
   * - 32,768
     - 0.9
     - 17,760
     - 14,942
     - 0
     - 131
     - 10
   * - 281,250
     - 0.9
     - 17,760
     - 1,741
     - 0
     - 244
     - 14
   * - 2\ :sup:`31` - 1
     - 0
     - 65,535
     - 12
     - 0
     - 128
     - 16

The reset gains (``gain_freq`` and ``gain_time`` 0x4000, ``gain_rate``
0x1000 with *k* = 0, ``gain_jerk`` 128 with *k*\ :sub:`j` = 10) are not a
pole placement. Their jerk correction is 1/8 of the rate correction. Set the
gains for the channel's period before you enable it.

Lock state and misses
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - State
     - Measured
     - Miss
   * - ``LOCK_ACQUIRING``
     - (never measured)
     - stays
   * - ``LOCK_PULL_IN``
     - ``hits`` + 1, to ``LOCK_TRACKING`` at the second
     - stays
   * - ``LOCK_TRACKING``
     - stays
     - to ``LOCK_COASTING``
   * - ``LOCK_COASTING``
     - to ``LOCK_TRACKING``
     - stays

A measurement clears ``misses``, and a miss of a channel that is not
acquiring adds one to it. When a miss makes ``misses`` reach
``chan_cfg.miss_limit`` (a limit of 0 never does), the channel loses lock:
the state becomes ``LOCK_ACQUIRING``, ``lock_lost_valid_o`` is pulsed for *c*
with the record, the generation changes, *J* is set to 0 and ``misses`` and
``hits`` are cleared after the record is written. The search centre, rate
centre and window grid are then the last prediction (*T*, *F*, *W*).

Configuration epoch
~~~~~~~~~~~~~~~~~~~

When ``cfg_pending_i[c]`` was high at the epoch, the generation changes and
the next window carries the retuned flag. If the channel was acquiring before
this result, acquisition restarts from the new settings: *F* =
``centre_freq`` × 2\ :sup:`16`, *W* = ``centre_rate``, *J* = 0, and a pending
hand-off is dropped. *T* is kept, so the grid goes on.

The generation changes by one for each result however many of these rules
apply (loss of lock, configuration epoch).

Next window
~~~~~~~~~~~

The state is propagated by one period (*s* = *P*), except when the channel is
acquiring, a hand-off is pending and ``seq_h`` = ``seq`` + 1. Then the hand-off
state (*T*\ :sub:`h`, *F*\ :sub:`h`, *W*\ :sub:`h`, *J* = 0) is taken with
*s* = 0, the lock state becomes ``LOCK_PULL_IN`` with ``hits`` = 0, the
pending hand-off is cleared and the window carries the hand-off flag.

With *R* = ``chan_cfg.corr.decim`` and *h* = ``chan_cfg.corr.offsets`` >> 1,
the window and its NCO update are:

.. code-block:: text

   E      = close.close_time + EPOCH + LEAD_STEP * p   update epoch after a result
   start  = ((T' + 32) >> 6) - h * R                        mod 2^48
   Tn     = T' >> 6
   fE     = wrap48(F' - ((W' * sat32(s48(Tn - E))) >> 16))
   fS     = wrap48(F' - ((W' * sat32(s48(Tn - start))) >> 16))

Here *p* counts the windows of this result that could not settle before the
one being built, from 0 (see below). The time from *E* to the window is
limited to 2\ :sup:`31` - 1 samples in *fE*. With a period of more than
about 2\ :sup:`31` samples and a rate that is not zero, the NCO frequency at
the window then differs from *F'*.

The settling test is made on the earliest sample that the window's slot
must deliver settled. For a tracking window, and for an acquiring window that
is not offered because a hand-off is pending, that is ``start``. For an
acquiring window that is offered on ``acq_window_o`` (see below), it is the
start of the scheduler's snapshot of that window, which begins *G* *R*
samples earlier, with *G* = ``guard_rows(R)`` the guard rows of the search
(``ctr_pkg``, from 10 to 36), and the snapshot's own update must also come
at least *A* = ``OFFER_MARGIN`` samples after *E*. Let *G* = *A* = 0 for the
other windows. If

.. code-block:: text

   time_reached(start - G * R, E + settle(R) + A)

is false, the window would start before the slot has settled after the
update, or too close to it for the scheduler, so it cannot be captured. It
is not opened, but it still counts as a window of the channel: it takes the
next sequence number and yields a miss record (see "Windows that cannot
settle"). The state is then propagated by
one more period (*s* = *P*) and the test is repeated for the following
window, with its own *G*. If a hand-off is still pending and ``seq_h``
equals the sequence number of that following window, the hand-off is taken
there instead, as above. *E* moves by ``LEAD_STEP`` for every further window
that is tested, after a result as after a start (see "Enable and disable"),
and not for passes that are held (see "Windows that cannot settle"). A pass
takes 73 cycles, and a window is tested after at most ``HOLD_MAX`` held
passes, so a tested window takes at most 2,702 × 73 = 197,246 cycles, less
than the 197,248 cycles by which the epoch moves. The epochs, and with them
the windows that are opened and the records, therefore do not depend on the
bus, except where a stop ends a catch-up, a stop waits for its channel's
last record (see "Enable and disable") or a hand-off meets a catch-up (see
"Order of inputs").
``LEAD_STEP`` matters only from the
second tested window of a catch-up (*p* ≥ 1), so a channel whose windows are
spaced as the scheduler's waiting bound asks is not affected by it.

After ``MAX_PASSES`` windows that cannot settle, the next window is opened
where it is, even if it fails the test as well. It then carries
``win_unsettled``, so its result is read as unsettled and its record is never
reported as measured. This happens only when a start names a ``START`` so
far in the past that its grid is still behind after 255 periods, with the
epoch then 255 ``LEAD_STEP`` = 3,143,640 samples further on, and again after
the result of such a window while its grid is still that far behind. At
``PERIOD_MIN`` that is about 159 periods, and at longer periods close to 255.
Held passes do not count toward ``MAX_PASSES``.

Because an offered window passes the test on its snapshot start, the
snapshot's own update epoch, 20 *R* before the snapshot start, is at least
``OFFER_MARGIN`` samples (512 cycles) after *E*. The offer leaves the bank in
the same cycle as the channel's NCO update. The scheduler's time to decide
the offer and send the snapshot's update rests on the margins of "Update
timing" below, not on ``OFFER_MARGIN`` alone, and a continuation that the
scheduler holds until its previous capture closes is bounded by the
scheduler's own period condition.

The window descriptor has ``slot`` = ``channel`` = ``buffer`` = *c*,
``client`` = ``chan_owner_i[c]``, ``generation`` = the new generation,
``seq`` = the window's sequence number (``seq`` + 1 after a result, 0 after
a start, plus one for each window before it that could not settle),
``kind`` = ``WIN_EMPTY`` when the new lock state is
``LOCK_ACQUIRING`` and ``WIN_TRACK`` otherwise, ``burst`` = 0, ``start``,
``length`` = ``offsets`` + 255 and ``cfg`` = ``chan_cfg.corr``. The NCO update
has ``slot`` = *c*, ``epoch`` = *E*, ``freq`` = low 32 bits of fE >> 16,
``rate`` = *W'* and ``decim`` = *R*.

The window of an acquiring channel without a pending hand-off is also sent on
``acq_window_o`` with ``centre_freq`` = low 32 bits of fS >> 16 and
``centre_rate`` = *W'*, the words valid at the window's start.

The state RAM then holds (*T'*, *F'*, *W'*, *J'*), the sequence number
of the opened window and its flags.

Records
-------

Every result yields one record, ``record_client_o`` = ``close.window.client``.
Let *m* be the measurement flag above. For a channel that is not running,
*m* is true when ``status`` is ``CORR_OK`` and ``cn0`` reaches the lock
threshold.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - ``toa``
     - ``toa`` of the result if *m*, else *T* before the update (``toa`` of
       the result for a channel that is not running)
   * - ``channel``
     - *c*
   * - ``lock_state``
     - Lock state after the lock and miss step, ``LOCK_ACQUIRING`` for a
       channel that is not running. A hand-off taken by the next-window step
       shows first in the record of the window it opens.
   * - ``miss_reason``
     - ``MISS_NONE`` if *m*. Otherwise by ``status``: ``CORR_OK`` gives
       ``MISS_LOW_CN0`` (``MISS_ACQUIRING`` when the channel was acquiring
       before this result), ``CORR_EDGE``
       ``MISS_EDGE``, ``CORR_EMPTY`` ``MISS_ACQUIRING``, ``CORR_UNSETTLED``
       ``MISS_NOT_SETTLED``, and ``CORR_ABORTED`` or any other value
       ``MISS_ABORTED``
   * - ``doppler``
     - sat32((*x* ``C_DOPPLER`` + 2\ :sup:`23`) >> 24) in mHz, with *x* =
       ``nco.freq`` + ``resid_freq`` if *m*, otherwise *F* >> 16 before the
       update, or ``nco.freq`` for a channel that is not running
   * - ``doppler_rate``
     - (*W* ``C_RATE`` + 2\ :sup:`31`) >> 32 in mHz/s, with *W* after the
       measurement correction (0 for a channel that is not running)
   * - ``carrier_phase``
     - With ``CARRIER_PHASE_EN`` and *m*: *p* below, else 0
   * - ``cn0``
     - ``cn0`` of the result
   * - ``seq``
     - ``close.window.seq``
   * - ``flags``
     - ``FLAG_MEASURED`` = *m*, ``FLAG_EDGE`` = (``status`` is
       ``CORR_EDGE``), ``FLAG_PHASE_VALID`` = ``CARRIER_PHASE_EN`` and *m*,
       ``FLAG_HANDOFF`` = ``win_handoff``, ``FLAG_RETUNED`` =
       ``win_retuned`` (both 0 for a channel that is not running)
   * - ``misses``
     - ``misses`` after the update (0 for a channel that is not running)
   * - ``reserved``
     - 0

Windows that cannot settle
~~~~~~~~~~~~~~~~~~~~~~~~~~

A window that cannot settle (see "Next window") has no correlator result, so
the bank writes its record itself, with ``record_client_o`` =
``chan_owner_i[c]`` sampled in the cycle before ``record_valid_o``. *T'*,
*F'* and *W'* are the window's predicted state, and the lock state is the one
that the opened window will have (after the lock and miss step,
``LOCK_PULL_IN`` after a hand-off is taken, and the start lock state after a
start).

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - ``toa``
     - *T'*
   * - ``channel``
     - *c*
   * - ``lock_state``
     - The lock state above
   * - ``miss_reason``
     - ``MISS_ACQUIRING`` when the lock state is ``LOCK_ACQUIRING``, else
       ``MISS_NOT_SETTLED``
   * - ``doppler``
     - sat32((*x* ``C_DOPPLER`` + 2\ :sup:`23`) >> 24) with *x* = *F'* >> 16
   * - ``doppler_rate``
     - (*W'* ``C_RATE`` + 2\ :sup:`31`) >> 32
   * - ``carrier_phase``, ``cn0``, ``flags``, ``reserved``
     - 0
   * - ``seq``
     - The window's sequence number
   * - ``misses``
     - ``misses`` as written to the state RAM (0 after a start or a loss of
       lock)

Such a window changes neither ``misses`` nor ``hits``, because the channel
did not try to measure it. The flags of a hand-off or a new configuration go
to the window that is opened.

A pass writes the record of the window that the previous pass found
unsettled. So the first pass of a start writes no record, and the first
pass of a result writes only the result's record.

The bank tests a further window of channel *c* only while
``record_queued_i[chan_owner_i[c]][c]`` is low in the cycle in which the
previous pass leaves the datapath, 47 cycles after that pass's record, or
once ``HOLD_MAX`` passes have been held for that window. Otherwise the next
pass is held: it tests no window, writes no record and changes no channel
state, and the channel passes through the datapath again 73 cycles later.
The first pass of a result or a start is never held, and neither is a pass
of a hand-off search. The holds of a window end 47 + 73 × 2,701 = 197,220
cycles after the record, later than the record can stay in its client's
queue under the bus bound, where at most 23 records are ahead of it (see
"Rings and the DMA" in the interface chapter). A window whose holds run out
is therefore tested with the channel's record still queued only when the bus
breaks that bound.

A pending stop does not end a hold. When the holds of a window end while a
stop of the channel is pending, the next pass writes the record of the
window that the last tested pass found unsettled, tests no further window
and ends the catch-up. The channel is left with no window outstanding, and
the stop is then taken without an abort. A pass that is not held goes on
testing windows while a stop is pending, as it would without the stop.

The NCO latch of a window refers to input sample ``nco.sample_time``, the
sample that completed the window's first decimated output, and not to the
preamble. The carrier phase is therefore advanced from that sample to the
preamble start ``toa`` with the latched frequency and rate before the
correlator's angle is added. In cycles, 32.16:

.. code-block:: text

   dt = sat32(s54(toa - 64 nco.sample_time))          1/64 sample
   p  = ((nco.cycles * 2^16 + (nco.phase >> 16))
         + ((nco.freq * dt) >> 22)
         + ((nco.rate * dt * dt) >> 61)
         + angle) mod 2^48

The second term is the frequency word times the elapsed time and the third
half the rate word times its square, both moved to 2\ :sup:`-16` cycle.

Acquiring channels
------------------

An acquiring channel has windows of kind ``WIN_EMPTY`` on the grid that the
rules above give with no measurement, so they follow the search centre and
rate centre. Each yields a record with ``MISS_ACQUIRING`` (or the miss reason
of an aborted or unsettled window) and is offered on ``acq_window_o`` unless
a hand-off is pending.

The search centre of an acquiring channel is held within the Doppler range.
When a propagation ends in ``LOCK_ACQUIRING``, *F'* is limited to
±400,319,966,877 (40,000 × 2\ :sup:`48` / *fs*, rounded down, just under
40 kHz) after the saturation above. A channel that lost lock with a nonzero
rate therefore stops at the edge of the range instead of ramping on, and its
window spacing stays within the range that ``PERIOD_MAX`` allows for. The
limit also applies to the first window of a start, so a ``centre_freq``
beyond 40 kHz is searched at 40 kHz. The propagation of a hand-off search is
not limited.

Hand-off
--------

A hand-off for channel *c* is discarded, with ``handoff_ack_o.accepted`` = 0
and ``seq`` = 0, when the channel is not running, is not acquiring, has a
hand-off pending, or ``handoff_i.generation`` differs from its generation. It
is also discarded when it is at the head of its stream in a cycle in which
the channel's catch-up is on a held pass (see "Order of inputs").

Otherwise the bank looks for the first window after the outstanding one
whose predicted start is at least *H* = ``handoff_time`` + ``EPOCH`` +
``settle(R)``. It starts from *T* = ``toa``, *F* = ``freq`` × 2\ :sup:`16`,
*W* = ``rate`` and *J* = 0 of the hand-off and a count *n* equal to ``seq``
of the outstanding window, and repeats these steps:

#. Propagate by one period (*s* = *P*) and compute ``start`` as for a window.
#. If s54(*T'* - (*T*\ :sub:`o` + 32 *P*)) > 0, where *T*\ :sub:`o` is the
   outstanding window's *T*, add one to *n*.
#. Stop if that test was true and ``time_reached(start, H)``.

The stopping state becomes the pending hand-off (*T*\ :sub:`h`,
*F*\ :sub:`h`, *W*\ :sub:`h`, ``seq_h`` = *n*), the generation changes, and
the ack has ``accepted`` = 1 and ``seq`` = *n*. Window *n* is then opened in
pull-in from that state, after the windows before it have been processed as
acquiring windows. If the loop has not stopped after ``HANDOFF_PASSES``
propagations, the hand-off is discarded.

The search holds the channel's next result for 73 cycles per propagation,
and with it the result stream (see "Update timing"), so the number of
propagations is limited to keep every NCO update in time. Note that a
hand-off is therefore accepted only when window *n* lies within 64 periods
of the hand-off's ``toa``. A search over a retained snapshot set whose peak
is older than about 63 periods (63 s at a period of 1 s, 73 ms at
``PERIOD_MIN``) is refused.

Note that the windows between the hand-off and window *n* are not offered to
the scheduler, and that a configuration epoch of the acquiring channel before
window *n* drops the pending hand-off although it was acknowledged.

Enable and disable
------------------

A channel is started when ``chan_cfg_i[c].enable`` is high, the channel is
not running, no stop is pending and no window is outstanding. The generation
changes, ``seq`` is 0, ``misses`` and ``hits`` are 0, and the state is *T* = 64
``chan_cfg.start``, *F* = ``centre_freq`` × 2\ :sup:`16`, *W* =
``centre_rate``, *J* = 0. With ``warm`` = 0 the lock state is
``LOCK_ACQUIRING``, and with ``warm`` = 1 it is ``LOCK_PULL_IN``, so an almanac
prediction is tracked at once. A start takes enable and warm from the cycle in
which the bank takes the enable, and a later CTRL write does not change it. The first window is built as in "Next window"
with *s* = 0, where ``now_i`` is sampled when the bank takes the enable. Its
sequence number is 0. The update epoch of window *p* of the start, counted
from 0 over the windows that cannot settle, is

.. code-block:: text

   E(p) = now_i + LEAD + LEAD_STEP * p

So the update of the window that is opened always leaves the bank at least
58 samples before its epoch, and the slot has settle(*R*) samples to refill
after it. Window 0 is captured when

.. code-block:: text

   time_reached(START - h R - G R, now_i + LEAD + settle(R) + A)

with *G* and *A* as in "Next window", that is, when ``START`` is at least
(20 + *h*) *R* + 64 input samples after ``now_i`` for a warm start and
(20 + *h* + *G*) *R* + 96 for a cold start.
Otherwise it cannot settle and yields its miss record with sequence number
0, and the channel goes on by whole periods as for any window, so the first
window that is opened has the next free sequence number.

A channel is stopped when ``chan_cfg_i[c].enable`` is low and the channel is
running. A channel with a window outstanding is stopped only while
``record_queued_i[chan_owner_i[c]][c]`` is low, or once ``RECORD_WAIT``
cycles have passed since its last record left the bank (``record_valid_o``),
by when under the bus bound that record has left its client's queue (see
"Rings and the DMA" in the interface chapter). So the outstanding window's
record never enters the queue beside an earlier record of the channel, and a
bus beyond the bound delays a stop by at most ``RECORD_WAIT``. The
generation changes, the lock state becomes ``LOCK_ACQUIRING``, a
pending hand-off is dropped, and if a window is outstanding
``abort_valid_o`` is pulsed for slot *c*. The outstanding window still yields
its one record, with ``MISS_ABORTED`` when the abort reached it before it
closed. A new enable waits until that record has been written.

A stop is pending from the first cycle in which the enable is low while the
channel is running or its start is in the datapath, until the stop has left
the datapath. The enable can therefore be low for a single cycle and still
stop the channel, even though the stop is taken only after the channel's
own input has left. So a CTRL write of 0 followed by a write of 1 always gives
one stop, with its abort and generation change, and then a new start after
the aborted window's record. A pending stop waits for the channel's input in
the datapath, for at most one result and two hand-offs of the channel that
reach the head of their streams first, for the inputs of the other
channels ahead of it in the order below, for at most one run of held passes
(see "Windows that cannot settle") and, with a window outstanding, for at
most ``RECORD_WAIT`` cycles after the channel's last record. The stop therefore
leaves the datapath within
(``MAX_PASSES`` + ``HOLD_MAX`` + 2 ``HANDOFF_PASSES`` + 3)(73 + 24) +
``RECORD_WAIT`` = 496,624 cycles of the first low cycle on any bus, and an
assertion in the bank checks this bound.

Order of inputs
---------------

The datapath takes at most one input per cycle, in this priority:

#. a state still being propagated (windows that cannot settle, held passes,
   hand-off search),
#. the correlator result at the head of its stream,
#. the hand-off,
#. a stop, lowest channel first,
#. a start, lowest channel first.

A stop that waits for its channel's token or record, and a start that waits
for a stop, is not a candidate, so it never holds up the stops
and starts of other channels.

An input is taken only if no other input of its channel is in the datapath,
so two updates of one channel never overlap. A held result or hand-off stalls
its stream until the channel's earlier input has left. The exception is a
hand-off at the head of its stream in a cycle in which its channel's
catch-up is on a held pass. It is taken then, changes no channel state and
is discarded (see "Hand-off"), so no hand-off waits for a held catch-up. A
hand-off otherwise waits for at most the passes of a catch-up that are not
held, the first pass and a closing pass included, that is
(``MAX_PASSES`` + 2)(73 + 24) = 24,929 cycles, and is answered at most
74 + 73 (``HANDOFF_PASSES`` - 1) = 4,673 cycles after it is taken, so within
29,602 cycles. Whether a hand-off that arrives during a catch-up meets a
held pass depends on when the channel's record leaves its client's queue,
which the other clients' bursts can delay by up to 8,215 cycles (see "Rings
and the DMA" in the interface chapter). So for a channel whose window after a
result cannot settle, such a hand-off can be accepted on a quiet bus and
discarded on a busy one. A result never waits for a catch-up, because a
channel in a catch-up has no window outstanding. The chosen input is registered before
the channel state is read. The datapath accepts an input in
every cycle, so its initiation interval is one cycle, and its latency is
fixed:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Output
     - Cycles after the input is taken
   * - ``cfg_epoch_valid_o``
     - 1
   * - Record and loss-of-lock pulse
     - 26
   * - Record of the *p*-th window after the input that cannot settle, with
       *q* passes held before it (at most ``HOLD_MAX`` for each window)
     - 26 + 73 (*p* + *q*)
   * - Window (queued), NCO update, acquisition window, ack, abort
     - 74, plus 73 for each further pass

The records of one channel leave in window order, with contiguous
sequence numbers from 0 at the enable. Records of different channels can
interleave in another order than their inputs. The other outputs of
different channels can leave in another order than their inputs, because a
hand-off search or a window that cannot settle takes extra passes, so an ack
must be matched to its hand-off by channel. The records, NCO updates, aborts,
acquisition windows, acks and loss-of-lock pulses are always accepted. Window descriptors pass a 24-entry queue, which
cannot overflow because a channel queues its next window only after its
previous one was taken. The queue delivers in order, so a descriptor that the
window capture does not accept holds back those behind it. In normal
operation this does not happen, because a channel's next window is queued
only after the close of its previous one was delivered.

Reset clears the channel flags, the queue and the datapath. The state RAM is
not cleared, because a channel reads it only after a start has written it.
The bank takes no input in reset and in the first cycle after it.

Update timing
-------------

The NCO update of a window must reach the channelizer before the frame of
its epoch sample *E*. After a result, *E* is ``EPOCH`` samples (65,536
cycles) after ``close_time`` for the first window of the loop. The table gives
the worst time from the frame of ``close_time`` to the update when the 24
tracking windows close together, a verification job has just started on the
correlator and hand-off searches are in place.

.. list-table::
   :header-rows: 1
   :widths: 62 20 18

   * - Step
     - Cycles
     - Total
   * - Close event leaves the window capture
     - (256 + 32) × 16 + 9 + 38
     - 4,655
   * - One verification job, then the 24 tracking jobs
     - 25 × (1,419 + 64 + 2)
     - 41,780
   * - Result stream held by at most two hand-off searches
     - 2 × 4,696
     - 51,172
   * - Last result taken, then the datapath
     - 24 + 74
     - 51,270

So the update of the first window of a loop leaves at least 14,266 cycles
before its epoch. Each further tested window, with the passes held before
it, adds at most (``HOLD_MAX`` + 1) × 73 = 197,246 cycles and moves *E* by
``LEAD_STEP`` samples (197,248 cycles), so the margin grows by at least
2 cycles for every tested window. A record queue that drains slowly
therefore delays the window that is opened, but never makes its update
late. The terms are bounded as follows.

* A close waits until both lanes are past its ``close_time``. Every slot
  completes an output within 256 samples of its last one, and the output
  completed at sample *t* is delivered 9 + (*s* mod 16) cycles into the frame
  of sample *t* + 32. A lane is therefore past ``close_time`` at the latest
  when all its slots complete their next output 256 samples later, and its
  lowest slot then delivers 9 cycles into the frame of ``close_time`` + 288.
  The capture takes 4 cycles to group the closes of that lane, 2 to compare
  the groups, and 2 to queue the close. A release also waits until the words
  queued for the memory have been written, at most one word of each of the
  32 slots from that frame, so the close leaves within 38 cycles of the
  delivery.
* A correlated job with 64 offsets takes *W* + 17 *M* + 171 = 1,419 cycles
  (*W* = 160) without stalls. The correlator's reads yield only to capture
  writes, one cycle for each word. A slot writes a word for every second
  decimated output, and the last word of a window of odd length (such as
  the 319 samples of a 64-offset window) one output after the word before
  it. Its outputs are at least 1,024 cycles apart (*R* = 64), and its next
  window starts at least settle(*R*) samples after that window's update, so
  at most two words of each of the 32 slots, 64 stall cycles, fall within
  one job. The correlator takes the next job within 2 cycles of a result. A
  tracking result that is not held is taken while the next job runs, so it
  never keeps the correlator waiting.
* A hand-off search holds a result only when it is of the searching channel,
  and only until the search leaves the datapath. A search of
  ``HANDOFF_PASSES`` propagations leaves 74 + 73 × 63 cycles after it was
  taken, and tokens of other channels recirculate in at most 23 further
  cycles, so a result waits at the head of its stream for at most
  73 × ``HANDOFF_PASSES`` + 24 = 4,696 cycles. The assertion
  ``result_hold_a`` checks this bound on every result. A result that is not
  held waits only for the recirculating tokens, at most 24 cycles.
* The scheduler offers one hand-off at a time and forms a new one only after
  a verification, which the correlator starts only while no tracking job
  waits. While the results of windows that closed together are held or
  processed, tracking jobs wait, so only the searches that were running or
  offered when the windows closed can hold them, and these end within two
  search times.

An offered window is placed so that its snapshot epoch is at least
``OFFER_MARGIN`` samples after *E*, and its offer leaves with the update. The
snapshot of an offered window therefore starts at least ``EPOCH`` +
``OFFER_MARGIN`` + settle(*R*) input samples after the ``close_time`` of the
result that opened it, and the offer reaches the scheduler at least
14,266 + 512 = 14,778 cycles before the snapshot's epoch. That is well over
the scheduler's own decision time for a queued offer (568 cycles). After a
start the update leaves at least 58 samples (928 cycles) before *E* (see
"Enable and disable"), so the offer of the first windows reaches the
scheduler at least 928 + 512 = 1,440 cycles before the snapshot's epoch.

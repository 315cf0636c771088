Interface
=========

This chapter gives what you see at the ports and registers of ``ctr_top``.
Every rule a testbench or driver needs is stated here once. Arithmetic of the
datapath units is in the unit chapters (channelizer, window capture,
correlator, tracking bank, acquisition engine), and those chapters are part of
the specification.

Clock and reset
---------------

The block has one clock, ``clk_i``, at 450 MHz, and one asynchronous
active-low reset, ``rst_ni``, whose deassertion you must synchronize to
``clk_i``. Reset clears every control register, counter, queue and window,
and sets every register to the reset value in the tables below. While
``rst_ni`` is low, ``s_axis_tready_o``, ``pready_o``, ``m_axi_awvalid_o``,
``m_axi_wvalid_o`` and ``m_axi_bready_o`` are low and no interrupt is
asserted. A reset abandons outstanding AXI bursts, so the interconnect must be
reset with the block. In the first cycle after reset the block accepts a
stream transfer and an APB access as in any other cycle. The PPS input passes
a two-flop synchronizer, and a PPS edge in the last two cycles of reset is
not latched.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Dir
     - Description
   * - ``clk_i``
     - in
     - 450 MHz clock
   * - ``rst_ni``
     - in
     - Asynchronous reset, active low
   * - ``s_axis_tvalid_i``
     - in
     - Sample valid
   * - ``s_axis_tready_o``
     - out
     - Sample ready. Low only when the ingest FIFO is full, or in reset.
   * - ``s_axis_tdata_i[31:0]``
     - in
     - I in [11:0] and Q in [27:16], two's complement. Other bits are ignored.
   * - ``pps_i``
     - in
     - PPS strobe, asynchronous, rising edge active
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - APB4 control
   * - ``paddr_i[15:0]``
     - in
     - APB4 byte address. Bits 1:0 are ignored.
   * - ``pwdata_i[31:0]``, ``pstrb_i[3:0]``
     - in
     - APB4 write data and byte strobes
   * - ``pprot_i[2:0]``
     - in
     - APB4 protection. Bit 0 set marks a privileged access.
   * - ``prdata_o[31:0]``, ``pready_o``, ``pslverr_o``
     - out
     - APB4 read data, ready and error
   * - ``m_axi_aw*``
     - out/in
     - AXI4 write address: ``awid[1:0]``, ``awaddr[39:0]``, ``awlen[7:0]``,
       ``awsize[2:0]``, ``awburst[1:0]``, ``awcache[3:0]``, ``awprot[2:0]``,
       ``awvalid``, ``awready``
   * - ``m_axi_w*``
     - out/in
     - AXI4 write data: ``wdata[63:0]``, ``wstrb[7:0]``, ``wlast``,
       ``wvalid``, ``wready``
   * - ``m_axi_b*``
     - in/out
     - AXI4 write response: ``bid[1:0]``, ``bresp[1:0]``, ``bvalid``,
       ``bready``
   * - ``irq_client_o[3:0]``
     - out
     - Level interrupt of each client
   * - ``irq_mgmt_o``
     - out
     - Level interrupt of the management page

The block issues no AXI reads, so it has no read-channel ports.

Sample stream
-------------

One sample is expected every 16 cycles (28.125 MS/s). The ingest FIFO absorbs
jitter of a few samples. A sample that arrives faster than one per 16 cycles
on average fills the FIFO and holds ``s_axis_tready_o`` low until a slot
frees. Gaps in the stream delay processing but never skew a timestamp,
because every time in the block is an index of accepted samples. The input
sample with index *t* is the *t*-th transfer accepted since reset, counting
from 0. Every sample time is 48 bits and wraps modulo 2\ :sup:`48`.

Timestamps in records are 48.6 fixed point, in input samples, so the least
significant bit is 1/64 sample.

APB
---

Every access takes exactly one wait state. ``pready_o`` is low in the first
cycle of the access phase, while the address is decoded, and high in the
second, in which a write takes effect and read data and ``pslverr_o`` are
valid. Reads and writes are 32 bits wide. A write with
``pstrb_i`` other than ``4'b1111`` is refused. A refused access returns
``pslverr_o`` high, writes nothing and reads zero. An access is refused when
it hits an unmapped address, a management register without ``pprot_i[0]``, a
channel window of a channel that the page's client does not own, a read-only
register by a write, or a write that breaks its register's write rule. The
write rules of each page are in one table with the page.

The access is decided on the register state of the first access cycle, and
read data is taken in that cycle. The side effects of a read (the held high
word of ``SAMPLE_COUNT_LO`` and ``PPS_LO``, the cleared valid bit of
``ACQ_STATUS``) happen at the end of it. A write takes effect at the end of
the second cycle. Two checks use the state of the second cycle instead,
because the scheduler changes that state without a register write: a
``BUF_QUOTA`` write against the client's buffers in use and reservation in
progress, and an ``OWNER`` write against a busy channel. A ``RING_TAIL``
write is checked against ``HEAD`` as it was in the cycle before the first
access cycle. ``HEAD`` never decreases until the ring is enabled again, and
it counts OKAY responses that return after a disable. A write that names a
record completed since then is therefore refused and can be repeated.

The address space has five pages of 4 KiB.

.. list-table::
   :header-rows: 1

   * - Base
     - Page
   * - ``0x0000``
     - Management, privileged accesses only
   * - ``0x1000``
     - Client 0
   * - ``0x2000``
     - Client 1
   * - ``0x3000``
     - Client 2
   * - ``0x4000``
     - Client 3

Addresses from ``0x5000`` up are unmapped.

Management page
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 58

   * - Offset
     - Name
     - Access
     - Description
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x43544E31``
   * - ``0x004``
     - ``FEATURES``
     - RO
     - [0] ramp combine built, [1] carrier phase built, [12:8] channels
       (24), [18:16] clients (4), [27:24] acquisition slots (8)
   * - ``0x008``
     - ``CARRIER_FREQ``
     - RW
     - Carrier frequency in Hz. Reset 1,600,000,000.
   * - ``0x00C``
     - ``INPUT_STATUS``
     - RW1C
     - [0] the stream was held off by a full FIFO since last cleared
   * - ``0x010``
     - ``IRQ_STATUS``
     - RW1C
     - [0] PPS latched, [1] input held off
   * - ``0x014``
     - ``IRQ_ENABLE``
     - RW
     - Enable of each ``IRQ_STATUS`` bit. Reset 0.
   * - ``0x018``
     - ``SAMPLE_COUNT_LO``
     - RO
     - Sample counter [31:0]. Reading it holds [47:32] for the next read of
       ``SAMPLE_COUNT_HI``.
   * - ``0x01C``
     - ``SAMPLE_COUNT_HI``
     - RO
     - [15:0] held sample counter [47:32]
   * - ``0x020``
     - ``PPS_LO``
     - RO
     - Sample count at the last PPS edge [31:0]. Reading it holds the
       high word.
   * - ``0x024``
     - ``PPS_HI``
     - RO
     - [15:0] held count [47:32], [19:16] cycle within the sample (1/16
       sample)
   * - ``0x040 + 4c``
     - ``WEIGHT[c]``
     - RW
     - Acquisition weight of client *c*. Reset 1.
   * - ``0x050 + 4c``
     - ``BUF_QUOTA[c]``
     - RW
     - Snapshot buffer quota of client *c*. Reset 16.
   * - ``0x060 + 4c``
     - ``SLOT_QUOTA[c]``
     - RW
     - Acquisition slot quota of client *c*. Reset 2.
   * - ``0x070 + 4c``
     - ``BUF_IN_USE[c]``
     - RO
     - Snapshot buffers held by client *c*
   * - ``0x100 + 16c``
     - ``RING_BASE_LO[c]``
     - RW
     - Ring base [31:0], 32-byte aligned ([4:0] read zero). Reset 0.
   * - ``0x104 + 16c``
     - ``RING_BASE_HI[c]``
     - RW
     - [7:0] ring base [39:32]. Reset 0.
   * - ``0x108 + 16c``
     - ``RING_SIZE[c]``
     - RW
     - [4:0] log2 of the ring size in records. Reset 4.
   * - ``0x10C + 16c``
     - ``RING_STATE[c]``
     - RO
     - [0] idle: the ring is disabled and has no queued or outstanding record
   * - ``0x200 + 4n``
     - ``OWNER[n]``
     - RW
     - [1:0] client that owns channel *n*, 0 to 23. Reset 0.

The PPS input passes a two-flop synchronizer. The latch holds the sample
counter and the cycle within the sample as they were in the clock cycle that
ends with the edge at which the synchronizer's first flop samples ``pps_i``
high. So the synchronizer delay is removed and the latched time lies within
one cycle after the true edge. The cycle within the sample is the number of
cycles since the sample counter last advanced, 0 in the cycle in which it
advances, and it stops at 15 while the stream pauses. With a steady stream
the latched count × 16 plus the cycle therefore advances by exactly one per
clock cycle. Reading
``PPS_LO`` holds ``PPS_HI`` for the next read, so a new PPS between the two
reads cannot mix two latches. A PPS that is already high when reset ends is
not latched until it has been low. ``IRQ_STATUS[0]`` is set in the cycle
after the latch changes, and ``IRQ_STATUS[1]`` and ``INPUT_STATUS[0]`` are
set in every cycle in which the ingest FIFO holds off the stream.

The write rules of the management page are in the table below. Where a
range is given, it applies to the whole 32-bit value, so a value with a bit
set above the field is refused. A lowered ``SLOT_QUOTA`` is accepted and
applies to the next collection.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Register
     - A write is accepted when
   * - ``CARRIER_FREQ``
     - The value is 1,500,000,000 to 1,700,000,000
   * - ``INPUT_STATUS``, ``IRQ_STATUS``, ``IRQ_ENABLE``
     - Always. Bits above the register's own are ignored.
   * - ``WEIGHT[c]``
     - The value is 1 to 8
   * - ``BUF_QUOTA[c]``
     - The value is 0 to 64, and with the ramp combine built either 0 or at
       least 4. The four quotas with the new value sum to at most 64. The
       value is at least the client's buffers in use plus the buffers of a
       reservation in progress for the client, so the buffers in use never
       exceed the quota.
   * - ``SLOT_QUOTA[c]``
     - The value is 0 to 8, and the four quotas with the new value sum to at
       most 8
   * - ``RING_BASE_LO[c]``, ``RING_BASE_HI[c]``
     - The ring is idle. Bits [4:0] of ``RING_BASE_LO`` and [31:8] of
       ``RING_BASE_HI`` are ignored.
   * - ``RING_SIZE[c]``
     - The ring is idle and the value is 4 to 16. A size below the client's
       ``IRQ_THRESHOLD`` lowers that threshold to the new ring size (see the
       client page).
   * - ``OWNER[n]``
     - Channel *n* is neither enabled nor busy. Bits [31:2] are ignored.

The record address of a ring, base + 32 × (``HEAD`` mod size), is taken
modulo 2\ :sup:`40`.

Client page
~~~~~~~~~~~

Offsets are from the page base ``0x1000 * (c + 1)``.

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 58

   * - Offset
     - Name
     - Access
     - Description
   * - ``0x000``
     - ``RING_HEAD``
     - RO
     - Records completed into the ring since it was last enabled, modulo
       2\ :sup:`32`
   * - ``0x004``
     - ``RING_TAIL``
     - RW
     - Records consumed by software. Reset 0.
   * - ``0x008``
     - ``RING_CTRL``
     - RW
     - [0] enable. Reset 0. Enabling clears ``HEAD`` and ``TAIL`` and
       restarts a ring stopped by a bus error.
   * - ``0x00C``
     - ``RING_STATUS``
     - RO
     - [0] enabled, [1] idle, [2] stopped by a bus error, [3] full
       (``HEAD - TAIL`` equals the ring size, with ``HEAD`` sampled two cycles
       and ``TAIL`` one cycle before the first access cycle)
   * - ``0x010``
     - ``IRQ_STATUS``
     - RW1C
     - [0] occupancy reached threshold, [1] timeout, [2] record dropped,
       [3] bus error, [4] acquisition result, [5] loss of lock
   * - ``0x014``
     - ``IRQ_ENABLE``
     - RW
     - Enable of each ``IRQ_STATUS`` bit. Reset 0.
   * - ``0x018``
     - ``IRQ_THRESHOLD``
     - RW
     - Occupancy at which bit 0 is set. Reset 1.
   * - ``0x01C``
     - ``IRQ_TIMEOUT``
     - RW
     - Input samples that a non-zero occupancy may wait before bit 1 is
       set. 0 disables the timeout. Reset 0.
   * - ``0x020``
     - ``DROP_COUNT``
     - RO
     - Records of this client dropped since reset, modulo 2\ :sup:`32`.
       Reset 0.
   * - ``0x024``
     - ``ERROR_COUNT``
     - RO
     - SLVERR and DECERR responses on this client's ring since reset,
       modulo 2\ :sup:`32`. Reset 0.
   * - ``0x028``
     - ``OFFER_SKIPS``
     - RO
     - [15:0] acquisition window offers that the scheduler skipped since
       reset, modulo 2\ :sup:`16`, counted for the client named in the
       offered window. [31:16] read zero. Reset 0. The scheduler chapter
       gives the cases that count.
   * - ``0x040``
     - ``ACQ_STATUS``
     - RO
     - Last acquisition result: [0] valid, [1] found, [6:2] channel,
       [11:8] generation, [15:12] peak count, [31:16] verified C/N0
   * - ``0x044``
     - ``ACQ_HANDOFF_SEQ``
     - RO
     - Sequence number of the window at which tracking starts
   * - ``0x060 + 8k``
     - ``PEAK_POS[k]``
     - RO
     - Peak *k* of the last result: [5:0] row, [15:8] bin, [20:16]
       hypothesis
   * - ``0x064 + 8k``
     - ``PEAK_VALUE[k]``
     - RO
     - Peak *k* value
   * - ``0x100``
     - ``SET_CMD``
     - WO
     - Retained-set command: [1:0] operation (1 retain, 2 search, 3
       release), [5:4] set, [12:8] channel. Reads zero.
   * - ``0x104``
     - ``SET_RATE``
     - RW
     - Rate centre of the next search, a signed NCO rate word. Reset 0.
   * - ``0x108``
     - ``SET_RESULT``
     - RO
     - For the last acquisition result: [0] it searched a retained set,
       [5:4] that set
   * - ``0x110 + 4s``
     - ``SET_STATUS[s]``
     - RO
     - Set *s* of this client: [1:0] state (0 free, 1 armed, 2 held, 3
       releasing), [6:2] channel it was armed on, [10:8] bursts, [15:12]
       searches queued or running, [24:16] decimation *R*. A free set keeps the
       channel, bursts and *R* fields from its last use (zero after reset).
   * - ``0x400 + 64n``
     - channel window
     - RW
     - Registers of channel *n*, below. Only the owner of channel *n* may
       access them.

A read of ``ACQ_STATUS`` clears its valid bit. Every acquisition register
reads zero after reset, and a new result replaces the whole set, including
``SET_RESULT``.

The write rules of the client page are in the table below. Ranges apply to
the whole 32-bit value.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Register
     - A write is accepted when
   * - ``RING_TAIL``
     - The new value lies between the present ``TAIL`` and ``HEAD``, counted
       modulo 2\ :sup:`32` (``new - TAIL`` at most ``HEAD - TAIL``), so the
       occupancy ``HEAD - TAIL`` never becomes negative or larger than the
       ring
   * - ``RING_CTRL``
     - Bit 0 is 0, or the ring is enabled, or the ring reports idle. So a
       write that enables a disabled ring is refused until the ring is idle.
       Bits [31:1] are ignored.
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - Always. Bits [31:6] are ignored.
   * - ``IRQ_THRESHOLD``
     - The value is 1 to the ring size in records (2\ :sup:`RING_SIZE`).
       When a ``RING_SIZE`` write makes the ring smaller than the threshold,
       the threshold is clamped to the new ring size at the end of the cycle
       after the one in which that write takes effect, so the next access
       reads the clamped value. The ring is disabled then, so bit 0 of
       ``IRQ_STATUS`` is not affected.
   * - ``IRQ_TIMEOUT``, ``SET_RATE``
     - Always
   * - ``SET_CMD``
     - The operation is allowed, as the table below gives

Each client has four retained snapshot sets, and its page names only its
own. A ``SET_CMD`` write is carried out in the cycle it is accepted. It is
refused in these cases.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Operation
     - Refused when
   * - Retain
     - The channel is not below 24 or not owned by this client, the set is
       not free, or another set of this client is armed on the channel
   * - Search
     - The channel is not below 24 or not owned by this client, the set is
       not held, the channel's active *R* differs from the set's, or this
       client already has 8 searches queued or running
   * - Release
     - The set is free or releasing, or it is held with a search queued or
       running
   * - 0
     - Always

A retain arms the set on the channel. The next capture job of that channel
for this client that finishes verification leaves its buffers and snapshots
in the set, which is then held. A search queues a search of the held set with
the channel's preamble and ``SET_RATE`` as rate centre, behind the client's
capture jobs. A release frees an armed set at once, and returns a held set's
buffers to the pool before the set reads free. A held set's buffers count
against the client's ``BUF_QUOTA``. The scheduler chapter gives the jobs that
searches make and how they are verified and reported.

Channel registers
~~~~~~~~~~~~~~~~~

Offsets are from the channel window ``0x400 + 64 * n`` of the owner's page.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Description
   * - ``0x00``
     - ``CTRL``
     - RW
     - [0] enable, [1] warm start. Writing enable from 0 to 1 starts the
       channel, from 1 to 0 stops it and aborts its armed window. The
       tracking bank samples enable and warm in the cycle in which it takes
       the start. That is the cycle after the write, or later while an
       earlier stop of the channel is pending, by up to the stop bound of
       the tracking bank chapter plus the time until the aborted window's
       record, which is bounded by the update timing chain of that
       chapter. A later write applies to the next start.
       Reset 0.
   * - ``0x04``
     - ``STATUS``
     - RO
     - [1:0] lock state, [7:4] generation, [8] busy, [9] configuration
       pending. Busy is 1 from when the tracking bank takes the enable,
       through the start's windows that cannot settle, until the record of
       the channel's last outstanding window. The lock state and generation
       of a start show once the start has left the tracking datapath.
   * - ``0x08``
     - ``PREAMBLE_LO``
     - RW
     - Preamble symbols 31 to 0, symbol *i* in bit *i*, 1 for +1 and 0 for
       -1. Reset 0.
   * - ``0x0C``
     - ``PREAMBLE_HI``
     - RW
     - Preamble symbols 63 to 32. Reset 0.
   * - ``0x10``
     - ``FORMAT``
     - RW
     - [6:0] preamble length in symbols, [16:8] decimation *R*, [30:24]
       offsets per window. Reset ``0x40004020`` (32 symbols, *R* = 64, 64
       offsets).
   * - ``0x14``
     - ``PERIOD``
     - RW
     - Burst period in input samples. Reset 281,250 (10 ms).
   * - ``0x18``
     - ``START_LO``
     - RW
     - Predicted preamble start of the first window (sequence number 0)
       [31:0]. The window is captured when it lies at least
       (20 + *h*) *R* + 64 input samples (warm start) or
       (20 + *h* + *G*) *R* + 96 input samples (cold start) after the
       sample time at which the tracking bank takes the enable, with *h* and
       *G* as defined in the tracking bank chapter. An earlier window still
       yields its record, as a miss (see the tracking bank chapter). Reset 0.
   * - ``0x1C``
     - ``START_HI``
     - RW
     - [15:0] predicted preamble start [47:32]. Reset 0.
   * - ``0x20``
     - ``CENTRE_FREQ``
     - RW
     - Search centre as a signed NCO frequency word (28.125 MHz / 2\ :sup:`32`
       per LSB). A centre beyond ±40 kHz (±6,108,397) is searched at 40 kHz
       of the same sign. Reset 0.
   * - ``0x24``
     - ``CENTRE_RATE``
     - RW
     - Rate centre as a signed NCO rate word (2\ :sup:`-32` of a frequency LSB
       per input sample). Reset 0.
   * - ``0x28``
     - ``ACQ``
     - RW
     - [2:0] bursts per job, [12:8] hypotheses, [18:16] peaks verified,
       [22:20] CFAR guard cells, [26:24] CFAR reference cells on each side,
       log2. Reset ``0x03210101`` (1 burst, 1 hypothesis, 1 peak, guard 2,
       8 reference cells).
   * - ``0x2C``
     - ``CFAR_THRESHOLD``
     - RW
     - [15:0] CFAR threshold factor. Reset ``0x6000`` (6.0).
   * - ``0x30``
     - ``LOCK``
     - RW
     - [15:0] lock threshold C/N0 in dB-Hz, 8.8, [19:16] consecutive misses
       before loss of lock. Reset ``0x41E00`` (30 dB-Hz, 4 misses).
   * - ``0x34``
     - ``GAIN_TIME``
     - RW
     - [15:0] time gain of the predictor. Reset ``0x4000``.
   * - ``0x38``
     - ``GAIN_FREQ``
     - RW
     - [15:0] frequency gain of the predictor. Reset ``0x4000``.
   * - ``0x3C``
     - ``GAIN_RATE``
     - RW
     - [15:0] rate gain *g*\ :sub:`r` of the predictor, [18:16] rate gain
       shift *k*, [23:19] jerk gain shift *k*\ :sub:`j`, [31:24] jerk gain
       *g*\ :sub:`j`. With the measured frequency error
       *e*\ :sub:`f`, the rate correction is
       (*e*\ :sub:`f` *g*\ :sub:`r` 2\ :sup:`k`) >> 2 and the jerk
       correction (*e*\ :sub:`f` *g*\ :sub:`j` 2\ :sup:`10`) >>
       *k*\ :sub:`j`, each limited as the tracking chapter states. Reset
       ``0x80501000`` (rate gain 0x1000 with shift 0, jerk gain 128 with
       shift 10).

Every channel register except ``CTRL`` and ``STATUS`` has a shadow and an
active copy. A write goes to the shadow. The shadow becomes active at once
while the channel is not busy, and otherwise at the channel's next update
epoch, after the record of the window that was open when it was written. So a
window always completes with the settings it opened with. A read returns the
shadow. Bits that no field uses are ignored on writes and read as zero.

The write rules of the channel registers are in the table below. A refused
write changes neither the shadow nor ``STATUS[9]``. Ranges apply to each
field, and a register with several fields is refused when any of them is out
of range. ``PERIOD`` has one field of 32 bits.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Register
     - A write is accepted when
   * - ``CTRL``, ``PREAMBLE_LO``, ``PREAMBLE_HI``, ``START_LO``,
       ``START_HI``, ``CENTRE_FREQ``, ``CENTRE_RATE``, ``CFAR_THRESHOLD``,
       ``GAIN_TIME``, ``GAIN_FREQ``, ``GAIN_RATE``
     - Always. Every value of every field is taken as written. The tracking
       bank limits the search centre that it forms from ``CENTRE_FREQ`` to
       ±40 kHz.
   * - ``FORMAT``
     - The preamble length is 32 to 64 symbols, *R* is 64 to 256 and the
       offsets are 10 to 64. Fewer than 10 offsets would leave the
       correlator no off-peak offset for its noise estimate.
   * - ``PERIOD``
     - The value is 32,768 (``PERIOD_MIN``) to 28,124,000 (``PERIOD_MAX``).
       An acquiring channel's windows are spaced by ``PERIOD`` stretched by
       its centre frequency, up to 751 samples more at -40 kHz and 1.5 GHz,
       and bursts of one job more than 1 s (28,125,000 samples) apart
       restart the collection, so the limit keeps that spacing under 1 s for
       every centre within ±40 kHz.
   * - ``ACQ``
     - Bursts are 1 to 4 with the ramp combine built and 1 without it,
       hypotheses are 1 to 17, peaks verified 0 to 4, and the reference
       cells' log2 is 0 to 6. The CFAR window holds at most 64 reference
       cells on each side. The guard cells (0 to 7) take every value.
   * - ``LOCK``
     - The misses are 1 to 15. The lock threshold takes every value.

``STATUS[9]`` (``cfg_pending``) is high from the cycle after a write that
found the channel busy until the shadow becomes active. The shadow becomes
active in the cycle after the tracking bank's configuration epoch for the
channel (``cfg_epoch_valid``), or in the cycle after the channel stops being
busy, whichever comes first. ``CTRL`` has no shadow. The register takes the
write in the cycle after it, and the tracking bank samples it as the ``CTRL``
row says.

Records
-------

Each record is 32 bytes, written as one AXI4 INCR burst of four 64-bit beats
at ``base + 32 * (HEAD mod size)``. Word *w* is beat *w*.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - 0
     - 53:0
     - Time of arrival of the preamble peak, input samples, 48.6 unsigned
   * - 0
     - 58:54
     - Channel
   * - 0
     - 60:59
     - Lock state after this window: 0 acquiring, 1 pull-in, 2 tracking,
       3 coasting
   * - 0
     - 63:61
     - Miss reason: 0 none (measured), 1 acquiring, 2 C/N0 below the lock
       threshold, 3 peak at the window edge, 4 window aborted, 5 slot not
       settled
   * - 1
     - 31:0
     - Doppler in mHz, signed
   * - 1
     - 63:32
     - Doppler rate in mHz/s, signed
   * - 2
     - 47:0
     - Carrier phase in cycles, signed 32.16 (zero without the carrier-phase
       build)
   * - 2
     - 63:48
     - C/N0 in dB-Hz, 8.8
   * - 3
     - 31:0
     - Window sequence number of the channel, from 0 at enable
   * - 3
     - 39:32
     - Flags: [0] measured, [1] edge, [2] carrier phase valid, [3] first
       window after a hand-off, [4] first window after a new configuration
   * - 3
     - 47:40
     - Consecutive misses
   * - 3
     - 63:48
     - Zero

The time of arrival is the timestamp of the interpolated correlation peak.
Because the preamble's symbols are rectangular and sampled four times per
symbol, the peak lies on average half a decimated sample (*R* / 2 input
samples) after the edge that starts the first symbol. The offset is the same
for every burst of a channel, so it cancels in time differences at one *R*.
The carrier phase refers to the same instant.

A record without a measurement carries the predicted time of arrival,
Doppler and rate, and its miss reason. A window that would start before its
slot has settled after the channel's NCO update is not captured. It still
yields a record, with miss reason 5 (1 while the channel is acquiring), so
that every burst period of a running channel has exactly one record and the
sequence numbers of a channel are contiguous.

Rings and the DMA
-----------------

Each client has a ring of 2\ :sup:`size` records at its base, a record
queue of 24 records, and a write ID equal to its number. The DMA serves the
four queues round robin, starting with the client after the one served last,
one burst at a time, with at most 4 outstanding bursts per client. A record
leaves its queue in the cycle its burst is chosen, two cycles before the
burst's address is offered, and is outstanding from then until its response.
The next burst is chosen once the previous burst's address and last data beat
have been accepted. When the client next in turn takes a SLVERR or DECERR
response in that cycle, no burst is chosen in it, and the choice passes to
the other clients in the following cycle. ``awlen`` is 3, ``awsize`` 3, ``awburst`` INCR,
``awcache`` 0 and ``awprot`` 0. Write data follows address order. ``HEAD``
advances by one for each OKAY response, in issue order. Responses of one
client return in order because they share one ID.

A record is dropped and counted in its client's ``DROP_COUNT`` when, at the
cycle it leaves the tracking bank, its client's ring is disabled or stopped,
or the ring's occupancy counting queued and outstanding records (the records
accepted since the ring was enabled, less ``TAIL``) equals the ring size, or
the client's queue is full. The DMA never stalls the record port of the
tracking bank. The DMA shows which channels have a record in each client's
queue on ``record_queued_o``, one bit per client and channel. A bit is set
in the cycle after a record of the channel is accepted into that queue and
cleared in the cycle after the channel's last record there leaves it, or
when the queue is emptied by a disable or a bus error. The tracking bank
paces by the channel's bit for its owner the records that do not come
straight from a correlator result. It holds the next window that cannot
settle while the bit is high, for at most ``HOLD_MAX`` passes (see "Windows
that cannot settle" in the tracking bank chapter). It stops a channel that
has a window outstanding only while the bit is low, or ``RECORD_WAIT``
cycles after the channel's last record, when under the bus bound that
record has left the queue (see "Enable and disable" in the tracking bank
chapter). The pacing reads only the channel's own bit in its own client's
queue, so a slow ring holds up only its own client's channels.
The other clients' bursts still delay a record's burst by at most three
bursts through the round robin. The epochs, windows and records do not
depend on the bus, except where a stop ends a catch-up or waits for its
channel's record, or a hand-off meets a catch-up (see "Enable and disable"
and "Order of inputs" in the tracking bank chapter).
A SLVERR or DECERR response stops the client's ring and sets
``RING_STATUS[2]`` and the bus-error interrupt. In that cycle the record of
the failed burst, the records still outstanding behind it, the queued records
and a record arriving for the client are all counted as dropped. ``HEAD``
advances neither for the failed burst nor for any later response of the
stopped ring, whatever its code. ``ERROR_COUNT`` counts every SLVERR and
DECERR response. To restart the ring, you disable it, wait until it reports
idle and enable it again. The other rings carry on.

The bus bound used below is stated in cycles. ``awready`` and ``wready`` are
each never low for more than 512 consecutive cycles, and every B response of
a client returns within 2,048 cycles of the last data beat of its burst. The DMA
offers a burst's address and first beat together, two cycles after it
chooses the burst, so the last beat is accepted within 2 + 4 × 513 - 1 =
2,053 cycles and the next burst is chosen at most 2,054 cycles after the
previous one. A record that enters a queue holding no other record waits at
most for the burst in progress and one burst of each other client, so its
own burst is chosen within 4 × 2,054 - 1 = 8,215 cycles of the record.
The limit of 4 outstanding bursts does not lengthen this wait. A client with
4 outstanding bursts chose the oldest of them before at least three others,
so its last beat came at least 13 cycles before the record, its response
comes within 2,035 cycles of the record, and the client is then chosen within
three more bursts, within 8,197 cycles of the record. Each further record
ahead of it in the queue adds up to 4 × 2,054 = 8,216 cycles, so a record with
23 others ahead of it is chosen, and so leaves the queue, within
8,215 + 23 × 8,216 = 197,183 cycles of the record. Its bit of
``record_queued_o`` falls a cycle later, and the tracking bank, which
registers the bit of each channel's owner, sees it within 197,185 cycles
(``RECORD_WAIT``) of the record, before the holds of a window end.

No record of a ring whose occupancy stays below its size is lost while the
bus keeps this bound, the records of windows that cannot settle and of
stopped channels included. A record of a window that cannot settle enters a
client's queue only while no record of its channel is in that queue. The
record of a result comes at least a window spacing after the channel's
previous record, which is longer than a record stays queued under the bound,
except the result of a window aborted by a stop, which the stop lets in only
after the channel's previous record has left. A queue therefore holds at
most one record of each channel, 24 in all, also when channels change
owner, and no record waits behind more than 23 others.
Records reach the bus in the order the tracking bank emits them, per client.

When a ring is disabled, the DMA issues no new bursts for it, drops and
counts the queued records, and waits for the outstanding responses. The ring
then reports idle, and only then are base and size writes accepted. So no
write of the old ring reaches memory that software has given to another
client.

Interrupts
----------

``irq_client_o[c]`` is high while any enabled bit of client *c*'s
``IRQ_STATUS`` is set, and ``irq_mgmt_o`` likewise for the management page.
A status bit is set by its event and cleared by writing 1. When an event and
a clearing write meet in one cycle, the bit stays set. The events of a client
page are these.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Bit
     - Set in the cycle after
   * - 0
     - Any cycle in which the ring is enabled and ``HEAD - TAIL`` is at least
       ``IRQ_THRESHOLD``. ``HEAD`` is sampled two cycles late and ``TAIL`` one
       cycle late, so the bit is set again after a clearing write while the
       ring stays that full.
   * - 1
     - The input sample in which the occupancy has been non-zero for
       ``IRQ_TIMEOUT`` consecutive input samples. The count restarts at zero
       on every accepted ``RING_TAIL``, ``RING_CTRL`` or ``IRQ_TIMEOUT`` write
       and whenever the
       occupancy is zero or the ring is disabled, and the bit is set once per
       wait.
   * - 2
     - A change of ``DROP_COUNT``
   * - 3
     - A change of ``ERROR_COUNT``
   * - 4
     - An acquisition result for the client
   * - 5
     - A loss of lock of a channel that the client owns at that cycle

Conflicts on one resource
-------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Windows of several channels close in the same input sample
     - Their records leave in channel order
   * - A configuration write while the channel's window is open
     - The window completes with the old settings and the new ones apply at
       its update epoch
   * - Two clients' records ready in one cycle
     - Served round robin, each client's records in order
   * - A status event and its write-1-to-clear in one cycle
     - The bit stays set
   * - ``SAMPLE_COUNT_LO`` read and the counter's carry in one cycle
     - The read returns the count before the carry, and the held high word
       matches it
   * - A write whose rule depends on state that the block changes without
       a register write (``BUF_QUOTA``, ``OWNER``, ring base and size,
       ``RING_CTRL``, ``RING_TAIL``, ``SET_CMD``)
     - Accepted or refused by the page's write rules, on the state of the
       cycle that the APB section gives
   * - A ``SET_CMD`` release and the end of the armed set's job in one cycle
     - The release wins, and the job's buffers are freed
   * - A full ring
     - Only its own client's records are dropped and counted
   * - A channel register write in the cycle of that channel's
       configuration epoch, with nothing pending
     - The write goes to the shadow and waits for the next epoch, or until
       the channel is not busy
   * - A read of ``ACQ_STATUS`` and a new acquisition result of the same
       client in one cycle
     - The read returns the old result, and the valid bit stays set for the
       new one
   * - A read of ``PPS_LO`` and a new PPS latch in one cycle
     - The read returns the old latch and holds its high word
   * - A bus error response and a record of the same client in one cycle
     - The record is dropped and counted
   * - A ``CTRL`` write that enables a channel while its earlier stop is
       pending, and further ``CTRL`` writes before the start is taken
     - The start is taken after the stop and the aborted window's record,
       with enable and warm as they are in that cycle. A write after it
       applies to the next start

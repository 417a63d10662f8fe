Handloom-TDC interface specification
====================================

Handloom-TDC takes the sampled tap vectors of up to sixteen delay-line macros,
turns every accepted input edge into a 58-bit time tag, and writes the tags of
all channels as one time-ordered stream into a ring in host memory. Everything
runs on one clock (``clk``, 480 MHz, T0 = 2.0833 ns), which is both the coarse
counting clock and the AXI clock. This document specifies what you see at the
ports and registers, with every rule that a reference model needs to predict
the tags, the stream and the counters bit for bit.

Units that are not built yet (calibration, measurement, histograms and wander)
are specified at the level of their registers and results in `Analysis units`_.

Build parameters
----------------

======================  =================  ===========================================
Parameter               Shipped value      Meaning
======================  =================  ===========================================
``CHANNELS``            16                 Channels built (2 for layout, 4 for proofs)
``HAS_HST``             1 or 0             Histogram and coincidence unit present
``HAS_WND``             1 or 0             Wander unit present
``HST_BANKS``           4                  Histogram banks (1 for layout)
``QUEUE_DEPTH``         1024               Channel queue entries (4 for proofs)
======================  =================  ===========================================

The shipped builds are the full build and the builds with ``HAS_HST = 0`` or
``HAS_WND = 0``. Smaller values of ``CHANNELS``, ``QUEUE_DEPTH`` and
``HST_BANKS`` exist for proofs and layout only.

Ports
-----

All ports are synchronous to ``clk``. Vectors per channel are flat, with
channel 0 in the lowest bits.

===================  =====  ===========================  ==============================================
Port                 Dir    Width                        Description
===================  =====  ===========================  ==============================================
``clk``              in     1                            Clock, rising edge
``rst_n``            in     1                            Synchronous reset, active low
``tap_data``         in     CHANNELS x 4 x 192           Sampled taps, see `Tap vectors`_
``cal_select``       out    CHANNELS                     Selects the calibration source per channel
``irq``              out    1                            Interrupt, level, active high
``s_axil_*``         \-     \-                           AXI4-Lite subordinate, 20-bit address, 32-bit data
``m_axi_*``          \-     \-                           AXI4 manager, write channels only, 128-bit data
===================  =====  ===========================  ==============================================

The AXI4-Lite subordinate has the signals ``awvalid``, ``awready``,
``awaddr[19:0]``, ``awprot[2:0]``, ``wvalid``, ``wready``, ``wdata[31:0]``,
``wstrb[3:0]``, ``bvalid``, ``bready``, ``bresp[1:0]``, ``arvalid``,
``arready``, ``araddr[19:0]``, ``arprot[2:0]``, ``rvalid``, ``rready``,
``rdata[31:0]`` and ``rresp[1:0]``, each prefixed ``s_axil_``. ``awprot`` and
``arprot`` are ignored.

The AXI4 manager has the signals ``awvalid``, ``awready``, ``awid[3:0]``,
``awaddr[63:0]``, ``awlen[7:0]``, ``awsize[2:0]``, ``awburst[1:0]``,
``awlock``, ``awcache[3:0]``, ``awprot[2:0]``, ``awqos[3:0]``, ``wvalid``,
``wready``, ``wdata[127:0]``, ``wstrb[15:0]``, ``wlast``, ``bvalid``,
``bready``, ``bid[3:0]`` and ``bresp[1:0]``, each prefixed ``m_axi_``. The
block never reads host memory, so the read channels are absent. Every burst
uses ``awid = 0``, ``awsize = 3'b100`` (16 bytes), ``awburst = INCR``,
``awlock = 0``, ``awcache = 4'b0011``, ``awprot = 3'b000`` and ``awqos = 0``.
``bid`` is ignored.

Tap vectors
-----------

Bit ``(channel * 4 + line) * 192 + tap`` of ``tap_data`` is tap ``tap`` of
line ``line`` of that channel. The macro samples every tap at a rising edge of
``clk`` and presents the result until the next edge, and the block registers
it at that next edge. Tap ``j`` holds the input level about ``j + 1`` tap
delays before the sampling edge, so tap 0 is the newest. A high input is 1.

Clock edges are numbered from the first rising edge at which ``rst_n`` is
sampled high, which is edge 0. The tap vector presented between edges ``n``
and ``n + 1`` was taken at edge ``n`` and is called sample ``n``. Its coarse
count ``C`` is ``n`` modulo 2^46 until the counter is loaded (see
`Coarse counter`_).

Time format and records
-----------------------

A time is 58 bits: a 46-bit coarse count above a 12-bit fraction of T0. The
LSB is T0 / 4096 = 0.5086 ps and the count wraps every 2^46 periods (about
40.7 hours). Time arithmetic is modulo 2^58. Time ``a`` is before time ``b``
when the 58-bit difference ``a - b`` has its top bit set, so ordering holds
across a wrap for times less than 2^57 LSB apart.

Every record is 64 bits.

=================  ===========  ==============================================
Record             Bits         Content
=================  ===========  ==============================================
Tag                63           0
\                  62           Edge: 0 rising, 1 falling
\                  61:58        Channel
\                  57:0         Time
Rollover marker    63           1
\                  62:60        Kind, 3'd1
\                  59:32        0
\                  31:0         Epoch count after the wrap (low 32 bits)
Overflow record    63           1
\                  62:60        Kind, 3'd2
\                  59:56        Channel that lost tags
\                  55:48        0
\                  47:0         Number of tags lost
=================  ===========  ==============================================

Other kinds are reserved. A reader must skip a special record of a kind that it
does not know.

Capture
-------

Each channel has four independent lines. For every sample the capture stage
filters bubbles, finds the transitions of each polarity on each line, decides
whether the channel accepts a new edge of that polarity, and collects one code
per line for it. All rules below are applied per channel and polarity, on the
sample after the bubble filter.

Bubble filter
~~~~~~~~~~~~~

Filtered tap ``f[j]`` is the majority of raw taps ``t[j-1]``, ``t[j]`` and
``t[j+1]`` for ``1 <= j <= 190``. The end taps pass unchanged
(``f[0] = t[0]``, ``f[191] = t[191]``).

Transitions
~~~~~~~~~~~

A line shows a rising transition at code ``c`` (0 to 190) when
``f[c] = 1`` and ``f[c+1] = 0``, and a falling transition when ``f[c] = 0`` and
``f[c+1] = 1``. A higher code is an older transition. Code 191 never occurs.

Window
~~~~~~

Each line has a window code ``W`` (1 to 192) and a guard ``G`` (0 to 31),
stored with its table version. The effective window of a line in sample ``k``
is ``W - G`` if the same line showed a transition of the same polarity at a code
below ``G`` in sample ``k - 1``, and ``W`` otherwise (``W - G`` is taken as 0 when
negative). This holds whether or not sample ``k - 1`` was dead. The line's
candidate in sample ``k`` is its highest-coded transition of that polarity below
the effective window, if it has one.

The rule keeps an edge that first shows in a dead sample from being accepted
from the guard region of the next sample, where it would read about a guard's
width too young.

Acceptance and dead time
~~~~~~~~~~~~~~~~~~~~~~~~

A polarity is dead in samples ``k + 1`` and ``k + 2`` after an edge of that
polarity is accepted in sample ``k``. In a sample where the polarity is not dead,
the channel accepts an edge when at least one line has a candidate. The other
polarity is independent.

For an edge accepted in sample ``k``, line ``l`` contributes a code ``c_l`` and
a sample-offset bit ``o_l``:

* its candidate in sample ``k``, with ``o_l = 0``, or else
* its candidate in sample ``k + 1``, with ``o_l = 1``, or else
* nothing, and the line is missing.

The sample ``k + 1`` candidate is found with that sample's effective window and
table version, whether or not the polarity is dead in ``k + 1``.

A candidate counts as new even when its edge already showed in an earlier sample
that could not accept it: a dead sample, a sample of a disabled channel, a sample
before the table is ready, or a sample discarded by a channel soft reset. With a
calibrated window the guard rule covers the only such case that can occur. On
the reset table, whose window covers the whole line, an edge can then be
accepted one or two samples after its first appearance, and its time is computed
from the sample that accepts it.

A missing line takes the code, sample-offset bit and table of the first present
line among ``l xor 1``, ``l xor 2`` and ``l xor 3``, in that order. The
channel's missing-line counter counts each accepted edge with at least one
missing line once.

Window misses
~~~~~~~~~~~~~

The window-miss counter counts, per sample and polarity, the samples in which
the polarity is not dead, no edge of it is accepted, and some line shows a
transition of that polarity at a code at or above its ``W`` while that line
showed no transition of that polarity in the sample before. Such an edge aged
past the window before it first showed, so it was lost. The counter rises when
the delay line drifts past the guard.

Two edges from one sample
~~~~~~~~~~~~~~~~~~~~~~~~~

A sample can yield a rising and a falling edge. They leave in time order, one
per clock. The order key of an edge is the sum over the four lines, after
substitution of missing lines, of ``256 * (1 - o_l) + c_l``. The edge with the
larger key is older and goes first. On equal keys the rising edge goes first.
The second edge carries a held bit, so it keeps the coarse count of its own
sample although it leaves a clock later. Each polarity is then dead for two
samples, so the two-entry buffer never overflows.

Table version
~~~~~~~~~~~~~

The channel's active table version is latched with each accepted edge in the
sample in which it is accepted. The edge's table lookups use that version, and
so does the window of that sample. See `Tables`_.

Calibration hits
~~~~~~~~~~~~~~~~

Calibration hits are found only on the channel and polarity under calibration,
separately from acceptance, with the window fully open. For each line, the
lowest-coded transition of that polarity in sample ``k`` is a hit at that code
when the same line showed no transition of that polarity in sample ``k - 1`` at a
lower code. Each line's hits are counted separately. A hit has then moved in
from below code 0 since the previous sample, so it is the edge's first
appearance, and an older edge still on the line never blocks a new one.

Time computation
----------------

For an accepted edge with table values ``v_l`` (the entry of its code in the
table of the line that supplied it, in the edge's latched version), let

    S = v_0 + v_1 + v_2 + v_3 - 4096 * (o_0 + o_1 + o_2 + o_3)

    A = floor((S + 2) / 4)

so ``A`` is the average rounded half up. The tag time is

    time = (C * 4096 - A + offset) mod 2^58

where ``C`` is the coarse count of the edge's sample and ``offset`` is the
channel's signed 16-bit offset in LSB. Because ``S`` lies between -12,288 and
32,764, ``A`` lies between -3,072 and 8,191, and the period of the edge follows
from ``A`` with half-open ranges:

===================  =================  ==================
Average ``A``        Count              Fraction
===================  =================  ==================
-3,072 to 0          ``C``              ``-A``
1 to 4,096           ``C - 1``          ``4096 - A``
4,097 to 8,191       ``C - 2``          ``8192 - A``
===================  =================  ==================

The offset is then added over the full 58 bits.

Offset rule
~~~~~~~~~~~

A channel's offset changes only while the channel is disabled and its
pipeline, queue and loss report are empty (``CH_STATUS.IDLE``). An apply that
would change the offset of any other channel leaves that offset unchanged, sets
``ERROR.OFFSET`` and raises the ``APPLY_ERROR`` interrupt. The other settings of
the same apply still take effect.

Per-channel order
~~~~~~~~~~~~~~~~~

A channel's tags reach the filters in non-decreasing time. A tag whose time
is before the previous tag of the same channel is given that tag's time. This
only happens with a table that misplaces an edge by more than the distance to
its neighbour, such as the linear reset table at PVT scale 0.75 with pulses under
a quarter period.

Tables
------

A table maps each of a line's 192 codes to the centre of its bin, measured back
from the sampling edge in LSB, as a 13-bit unsigned value (12-bit fraction of T0
plus one integer bit). Each line has two versions of its table and of its window
pair (``W``, ``G``). Versions are per channel: one active-version bit selects the
version of all four lines.

After reset both versions hold the linear table for a 16 ps tap

    v(c) = ((2c + 1) * 1030792 + 32768) >> 16

with ``W = 192`` and ``G = 8``. A reset sequence writes it, because the table RAM
has no reset. A transition at code ``c`` lies between ``c + 1`` and ``c + 2`` tap
delays back, so the linear table reads about one tap delay plus the line's input
skew late. A calibrated table measures from the start of code 0 and keeps the same
constant. The channel offset removes it. A channel accepts no edge until the sequence has finished
(``CH_STATUS.READY``), which takes fewer than 100 clocks after reset.

The host writes only the inactive version, through ``TABLE_SELECT``,
``TABLE_DATA`` and ``WINDOW_DATA``. A swap (``TABLE_SWAP``) flips the channel's
active version between two samples. Every edge latched before the swap uses the
old version and every later edge the new one, so no tag mixes the two. After a
swap the freed version (the old active one) is not written until every edge that
latched it has left the time computation. A table or window write to that channel
waits, with its write response held, until then. The reset tables and any table a
host writes must be non-decreasing in ``c`` for per-channel order to hold.

Channel filters and queue
-------------------------

Every accepted edge leaves the time computation as a tag and passes the filters
in this order:

1. Edge select: ``CH_CTRL.RISING`` and ``CH_CTRL.FALLING`` pass the edges of
   each polarity.
2. Gate: with ``CH_CTRL.GATE_ENABLE`` set, a tag passes only while the gate
   level of channel ``CH_CTRL.GATE`` equals ``CH_CTRL.GATE_LEVEL``. The gate
   level of a channel is high after a rising and low after a falling edge of that
   channel, taken from every edge it accepts (before its own filters) that
   reached the filter stage in an earlier clock. It is low after reset and after
   the gate channel's soft reset, and it does not change while that channel is
   disabled.
3. Dead time: with ``CH_DEAD_TIME = D`` above 0, a tag is dropped when it
   reaches the filter stage at most ``D`` clocks after the last tag that passed
   this filter.
4. Divider: with ``CH_DIVIDER = N`` above 1, only the first of every ``N`` tags
   that reach it passes. The count restarts with the channel soft reset and
   with every apply that changes ``N``.

The filter-stage clock of an edge from sample ``k`` is a fixed latency after
edge ``k``, plus one for an edge with the held bit. A tag that passes every
filter goes onto the channel's analysis lane, and into the queue if
``CH_CTRL.STREAM`` is set. The channel counters are:

=============  ====================================================
Counter        Counts
=============  ====================================================
ACCEPTED       Edges accepted by capture while the channel is enabled
FILTERED       Tags dropped by any filter
LOST           Tags dropped because the queue was full
MISS           Window misses (see `Window misses`_)
MISSING        Accepted edges with a missing line
=============  ====================================================

Counters are 48 bits, count while the channel is enabled, wrap at 2^48, and are
cleared by ``rst_n`` and the channel soft reset.

Loss reporting
~~~~~~~~~~~~~~

The queue holds ``QUEUE_DEPTH`` tags. A tag that arrives at a full queue is
dropped and counted. A loss never takes a queue entry while the queue is full.
The drops in a row form a run, and the run is reported in one of two ways:

* The next tag that enters the queue carries a loss flag, and the run's count
  goes into the channel's count FIFO of four entries.
* If no tag has arrived by the time the queue holds ``QUEUE_DEPTH / 2`` entries
  or fewer, a tagless loss entry with the time and edge of the run's last dropped
  tag enters the queue instead, flagged the same way.

If the count FIFO is full, the run's count is added to its newest entry and the
tag that ends the run carries no flag. The loss is then reported earlier in the
stream than it happened, but the count stays exact. Counts saturate at
2^48 - 1.

The loss flag travels with its entry through the merge. The stream writer puts
an overflow record with the count just ahead of a flagged tag, and writes only
the overflow record for a tagless entry.

Stream
------

Merge order
~~~~~~~~~~~

Each record has a key ``{time, source}``, where the source of channel ``c`` is
``c + 1`` and the rollover marker has source 0 and time 0. Records are written in
increasing key order: by time as defined in `Time format and records`_, and on
equal times by source. At equal times the rollover marker therefore leaves first,
then channel 0, channel 1 and so on, and two entries of one channel keep their
queue order. A record is written only when no channel can still produce a
smaller key, so the stream is in key order over all records, whatever the
channels' rates. An idle channel never holds the stream back for longer than the
pipeline latency.

The rollover marker is emitted when the coarse counter wraps from 2^46 - 1 to 0.
``EPOCH`` counts the wraps, and the marker carries the new epoch count.

Host ring
~~~~~~~~~

The stream is written into a ring of ``2^RING_SIZE`` bytes (``RING_SIZE`` from
13 to 31) at ``RING_BASE``, which must be aligned to the ring size. Records are
numbered from 0 as they are written since the last DMA reset. Record ``i`` goes
to byte address ``RING_BASE + 8 * (i mod R)``, where ``R = 2^RING_SIZE / 8`` is
the ring's size in records. Two records share a 16-byte beat, the earlier in the
low half.

``RING_HEAD`` is the number of records written and acknowledged, modulo 2^32.
``RING_TAIL`` is written by the host with the number of records it has consumed,
modulo 2^32. The ring is empty when head equals tail and full when head minus
tail equals ``R``. The block never writes record ``i`` unless ``i - tail < R``,
so it never passes the tail.

Bursts
~~~~~~

Records are written in INCR bursts that never cross a 256-byte block. A full
burst is 16 beats of 32 records covering one aligned block. A burst is issued
only when all its records fit before the tail. Up to 16 bursts can be
outstanding. ``RING_HEAD`` advances over a burst when its write response is OKAY
and every earlier burst has advanced it.

A partial burst is written when the flush timeout expires (``FLUSH_TIMEOUT``
clocks, not 0, after the oldest record waiting for its burst arrived) or when the
host writes ``DMA_CTRL.FLUSH``. It covers the waiting records, and later bursts
continue from the next record. A beat that holds only one record of the burst
has ``wstrb`` set for that record's eight bytes only. In a full burst every byte
strobe is set.

Interrupt moderation
~~~~~~~~~~~~~~~~~~~~

The block keeps a reported head. ``IRQ_STATUS.THRESHOLD`` is set, and the
reported head is set to ``RING_HEAD``, when ``RING_HEAD`` minus the reported head
reaches ``IRQ_THRESHOLD`` (not 0). ``IRQ_STATUS.TIMER`` is set, and the reported
head is set to ``RING_HEAD``, when ``RING_HEAD`` has differed from the reported
head for ``IRQ_TIMER`` clocks (not 0).

Errors
~~~~~~

A write response of SLVERR or DECERR stops the stream writer. It issues no new
burst, completes the write data of bursts already issued and takes their
responses. ``RING_HEAD`` does not advance over the failed burst or any later one.
``DMA_STATUS`` records the error and its response code, ``DMA_ERROR`` holds the
failed burst's address, and ``IRQ_STATUS.DMA_ERROR`` is set. Records then back up
into the queues, where they are dropped and counted as usual. The stream writer
restarts only after a DMA soft reset.

Registers
---------

The register space is 20 bits of byte address with 32-bit registers. Reads and
writes of unmapped addresses, of channel registers above ``CHANNELS - 1``, and of
the ranges of units not present in the build return SLVERR, and such writes have
no effect. Writes to read-only registers are ignored with OKAY. ``wstrb`` is
honoured byte by byte. The subordinate takes one write and one read at a time,
and ``awvalid`` and ``wvalid`` may come in either order.

Shadowed registers (marked S) are read back as written, and take effect only
at the next apply.

Global registers
~~~~~~~~~~~~~~~~

==========  ====================  ======  ============  ==============================================
Offset      Name                  Access  Reset         Fields
==========  ====================  ======  ============  ==============================================
0x00000     BUILD_ID              RO      see below     Build identification
0x00004     SCRATCH               RW      0             Free for software
0x00008     APPLY                 WO      \-            Bit 0: send the apply token
0x0000C     SOFT_RESET            WO      \-            Bits: 0 channels, 1 DMA, 2 tables, 3 calibration, 4 analysis
0x00010     STATUS                RO      \-            Bit 0: table sequence busy, 1: channel reset busy, 2: DMA reset busy, 3: every channel idle
0x00014     IRQ_STATUS            W1C     0             Interrupt causes, sticky
0x00018     IRQ_ENABLE            RW      0             One enable per cause
0x00020     COARSE_LO             RO      \-            Coarse count bits 31:0, snapshot of the high word
0x00024     COARSE_HI             RO      \-            Coarse count bits 45:32 from the snapshot
0x00028     LOAD_LO               RW      0             Counter load value bits 31:0
0x0002C     LOAD_HI               RW      0             Counter load value bits 45:32
0x00030     LOAD                  WO      \-            Bit 0: load the coarse counter
0x00034     EPOCH                 RO      0             Counter wraps since reset
0x00038     CAL_SELECT            RW      0             Bits CHANNELS-1:0 drive ``cal_select``
0x0003C     ERROR                 W1C     0             Bit 0: offset apply refused, 1: load refused
0x00040     DMA_CTRL              RW      0             Bit 0: enable; bit 1 (write 1): flush
0x00044     DMA_STATUS            RO      0             Bit 0: running, 1: stopped on error, 3:2: response, 4: no burst outstanding
0x00048     RING_BASE_LO          RW      0             Ring base bits 31:0 (bits 12:0 ignored)
0x0004C     RING_BASE_HI          RW      0             Ring base bits 63:32
0x00050     RING_SIZE             RW      13            Log2 of the ring size in bytes, 13 to 31
0x00054     RING_HEAD             RO      0             Records written and acknowledged
0x00058     RING_TAIL             RW      0             Records consumed by the host
0x0005C     IRQ_THRESHOLD         RW      0             Records per threshold interrupt, 0 off
0x00060     IRQ_TIMER             RW      0             Clocks per timer interrupt, 0 off
0x00064     FLUSH_TIMEOUT         RW      0             Clocks before a partial burst, 0 off
0x00068     DMA_ERROR_LO          RO      0             Address of the failed burst, bits 31:0
0x0006C     DMA_ERROR_HI          RO      0             Address of the failed burst, bits 63:32
0x00080     TABLE_SELECT          RW      0             Bits 3:0 channel, 5:4 line, 15:8 code
0x00084     TABLE_DATA            WO      \-            Bits 12:0 table value, see below
0x00088     WINDOW_DATA           WO      \-            Bits 7:0 ``W``, 12:8 ``G``
0x0008C     TABLE_SWAP            WO      \-            Bits CHANNELS-1:0: swap the channel's version
0x00090     TABLE_STATUS          RO      0             Bits CHANNELS-1:0: freed version still in use
==========  ====================  ======  ============  ==============================================

``BUILD_ID`` holds 0x48 in bits 31:24, the version (0x01) in bits 23:16,
``CHANNELS`` in bits 15:11, ``HAS_HST`` in bit 10, ``HAS_WND`` in bit 9 and
``HST_BANKS`` in bits 8:6.

A write to ``TABLE_DATA`` writes the entry of the selected channel, line and code
in the channel's inactive version, then advances the code field of
``TABLE_SELECT`` by one (191 wraps to 0). A write to ``WINDOW_DATA`` writes the
window pair of the selected channel and line in the inactive version. A ``W``
of 0 or above 192 is written as 192.

``RING_BASE``, ``RING_SIZE`` and the DMA enable may be changed only while the DMA
is disabled and no burst is outstanding. Writing ``RING_TAIL`` with a value that
puts the tail ahead of the head is the host's error and is not checked.

Channel registers
~~~~~~~~~~~~~~~~~

Channel ``c`` has a block of 0x40 bytes at ``0x00100 + 0x40 * c``.

==========  ==================  ======  ======  ==========================================================
Offset      Name                Access  Reset   Fields
==========  ==================  ======  ======  ==========================================================
0x00        CH_CTRL             RW S    0x0C    0 ENABLE, 1 STREAM, 2 RISING, 3 FALLING, 4 GATE_ENABLE,
                                                5 GATE_LEVEL, 11:8 GATE
0x04        CH_OFFSET           RW S    0       15:0 signed offset in LSB
0x08        CH_DEAD_TIME        RW S    0       15:0 dead time in clocks, 0 off
0x0C        CH_DIVIDER          RW S    0       15:0 divider, 0 and 1 pass every tag
0x10        CH_STATUS           RO      \-      0 IDLE, 1 active VERSION, 2 READY, 3 queue EMPTY, 4 loss pending
0x14        CH_QUEUE_LEVEL      RO      0       10:0 entries in the queue
0x18        CH_ACCEPTED_LO      RO      0       Counter bits 31:0, snapshot of the high word
0x1C        CH_ACCEPTED_HI      RO      0       Counter bits 47:32 from the snapshot
0x20        CH_FILTERED_LO/HI   RO      0       As above
0x28        CH_LOST_LO/HI       RO      0       As above
0x30        CH_MISS_LO/HI       RO      0       As above
0x38        CH_MISSING_LO/HI    RO      0       As above
==========  ==================  ======  ======  ==========================================================

``CH_STATUS.IDLE`` is set when the channel is disabled, no edge of it is in the
pipeline, its queue and count FIFO are empty and no loss run is pending.

Apply token
~~~~~~~~~~~

A write of 1 to ``APPLY`` copies every shadowed register into a pending set and
sends an apply token down every channel pipeline beside the data. Each stage
takes its new settings from the pending set when the token passes, so every stage
changes over between the same two edges. The token enters between two samples.
The write response of ``APPLY`` is returned once the token has passed the last
stage, so a shadow write after it can never reach a stage before the token.

Wide counters
~~~~~~~~~~~~~

A read of a ``_LO`` register returns the low word and copies the high word of the
same value into one shared snapshot register. A read of any ``_HI`` register
returns the snapshot. Software reads the low word first. A read returns the
counter as it was at the clock the read was taken. An event counted in that same
clock appears in the next read.

Interrupts
~~~~~~~~~~

===  ==============  ================================================
Bit  Cause           Set when
===  ==============  ================================================
0    THRESHOLD       See `Interrupt moderation`_
1    TIMER           See `Interrupt moderation`_
2    DMA_ERROR       A write response of SLVERR or DECERR
3    LOSS            A tag was dropped at a full queue
4    APPLY_ERROR     An apply refused an offset change
5    LOAD_ERROR      A counter load was refused
6    WINDOW_MISS     A window miss was counted
7    ROLLOVER        The coarse counter wrapped
8    RESET_DONE      A soft reset finished
9    CAL_DONE        A calibration run finished (not built yet)
10   CAL_TIMEOUT     A calibration run timed out (not built yet)
===  ==============  ================================================

Status bits are sticky and cleared by writing 1. ``irq`` is the OR of the status
bits that are enabled, registered. A cause that is set in the same clock as the
write that clears it stays set.

Coarse counter
--------------

A write of 1 to ``LOAD`` loads ``{LOAD_HI, LOAD_LO}`` into the coarse counter.
If the write is accepted at edge ``n``, sample ``n + 4`` has count ``LOAD`` and the
count goes on from there. A load is accepted only when every channel is idle and
the merge and stream writer hold no record, so old tags never wait behind the
new watermarks of idle channels. Otherwise the counter is unchanged,
``ERROR.LOAD`` is set and the ``LOAD_ERROR`` interrupt is raised. A load does not
change ``EPOCH`` and emits no rollover marker.

The write response of an accepted load returns at least eight clocks after the
write is accepted, once the loaded count has reached every stage that reads it.
An apply that follows therefore cannot enable a channel on a sample whose period
choice would mix counts from before and after the load.

Resets
------

``rst_n`` resets the whole block. While it is low no port takes a transfer:
``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low, and the AXI4
manager drives no ``awvalid`` or ``wvalid``. In the first clock after reset the
registers read their reset values and a register write takes effect. A table or
window write waits until the table reset sequence has finished.

Soft resets are written to ``SOFT_RESET``. The write response returns when the
reset has finished, and ``RESET_DONE`` is raised.

=============  ==============================================================
Bit            Effect
=============  ==============================================================
CHANNELS       Empties every channel pipeline, queue and count FIFO, the merge
               and the loss runs, and clears the filter state, gate levels and
               channel counters. Records that have reached the stream writer are
               kept. Settings, offsets and tables are kept.
DMA            Stops taking records, lets the bursts already issued finish and
               takes their responses, then discards the records waiting for a
               burst and clears the head, the record numbering, the reported
               head and the error status. The ring base and size are kept,
               and ``RING_TAIL`` is cleared to 0 with the head.
TABLES         Rewrites both versions of every table with the linear table,
               sets the version of every channel to 0 and the windows to
               ``W = 192``, ``G = 8``. Channels accept no edge until it ends.
CALIBRATION    Aborts calibration (not built yet).
ANALYSIS       Clears measurement, histogram and wander state (not built yet).
=============  ==============================================================

A channel soft reset whose write is accepted at edge ``n`` discards every edge
in the channel pipelines and sample ``n + 1``. Capture starts again with sample
``n + 2`` with no history: no polarity is dead and no line showed a transition
in the sample before. During a DMA reset the merge holds its records. A soft reset does not touch the registers of the register block.

Where requests meet
-------------------

=====================================  ===================================================
Requests                               Outcome
=====================================  ===================================================
Table write and swap                   The host's order holds, because the subordinate
                                       takes one write at a time. A write after a swap
                                       waits while the freed version is in use.
Register write and apply               A shadow write before the apply is taken by it;
                                       one after it waits for the next apply.
Tail write and space check             The space check uses a registered copy of
                                       the tail, so a tail that moves on lets a
                                       waiting burst go up to three clocks later.
                                       The tail only moves on, so a late copy is
                                       never unsafe.
Soft reset and traffic                 See `Resets`_. Edges in flight are discarded by
                                       a channel reset without counts.
Counter read and increment             See `Wide counters`_.
Interrupt clear and set                The cause stays set.
Counter load and edges                 A load is refused unless every channel is idle.
Offset apply and a live channel        The offset is unchanged, see `Offset rule`_.
=====================================  ===================================================

Analysis units
--------------

The calibration unit writes tables and offsets. The measurement, histogram and
wander units read the analysis bus. Their registers lie in these ranges, and an
access to the range of a unit that is not built returns SLVERR.

=====================  ===========================================
Range                  Unit
=====================  ===========================================
0x00800 to 0x008FF     Calibration
0x01000 to 0x017FF     Measurement, context ``c`` at 0x01000 + 0x100 * ``c``
0x02000 to 0x02FFF     Histogram banks and coincidence counters
0x03000 to 0x030FF     Wander
0x40000 to 0x7FFFF     Histogram bins, bank ``b`` at 0x40000 + 0x10000 * ``b``
=====================  ===========================================

Analysis bus
~~~~~~~~~~~~

Each channel's analysis lane carries its filtered tags, delayed by
``(offset + 32768) >> 12`` clocks, the whole-clock part of the channel's offset
measured from the lowest offset the register can hold. A lane's delay therefore
changes only while its own channel is disabled. The analysis units apply their
rules to the tag times (corrected time), and their results do not depend on the
order in which the lanes deliver tags.

.. @analysis-bus@

Calibration
~~~~~~~~~~~

.. @calibration@

Measurement
~~~~~~~~~~~

.. @measurement@

Histograms and coincidences
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. @histogram@

Wander
~~~~~~

.. @wander@

Handloom-TDC interface specification
====================================

Handloom-TDC takes the sampled tap vectors of up to sixteen delay-line macros,
turns every accepted input edge into a 58-bit time tag, and writes the tags of
all channels as one time-ordered stream into a ring in host memory. Everything
runs on one clock (``clk``, 480 MHz, T0 = 2.0833 ns), which is both the coarse
counting clock and the AXI clock. This document specifies what you see at the
ports and registers, with every rule that a reference model needs to predict
the tags, the stream and the counters bit for bit.

The calibration, measurement, histogram and wander units are specified at the
level of their registers and results in `Analysis units`_.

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
``HFL_FILTERS``         4                  Heralded filters (0 for none)
======================  =================  ===========================================

The shipped builds are the full build and the builds with ``HAS_HST = 0`` or
``HAS_WND = 0``. Smaller values of ``CHANNELS``, ``QUEUE_DEPTH``,
``HST_BANKS`` and ``HFL_FILTERS`` exist for proofs and layout only.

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
``cal_select``       out    CHANNELS                     Calibration source per channel, see `Calibration source`_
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
Triple             63           1
\                  62:60        Kind, 3'd3
\                  59:40        Third entry, 20 bits
\                  39:20        Second entry, 20 bits
\                  19:0         First entry, 20 bits
Pair               63           1
\                  62:60        Kind, 3'd4
\                  59:30        Second entry, 30 bits
\                  29:0         First entry, 30 bits
Single             63           1
\                  62:60        Kind, 3'd5
\                  59:30        0
\                  29:0         Entry, 30 bits
=================  ===========  ==============================================

Kinds 0, 6 and 7 are reserved. A reader must skip a special record of a kind
that it does not know.

The triple, pair and single appear only in a compressed stream (see
`Compression`_). Each entry carries one tag as its edge, its channel and its
delta from the tag before it in the stream. The entries of a record are in
stream order, with the earliest tag in the lowest bits.

=================  ======  =======  ======
Entry              Edge    Channel  Delta
=================  ======  =======  ======
20 bits (triple)   19      18:14    13:0
30 bits (pair)     29      28:24    23:0
=================  ======  =======  ======

The single's entry has the layout of a pair's entry. The edge bit is 0 for
rising and 1 for falling, as in a tag record. The channel field has five bits,
and bit 4 is 0 in every build with 16 channels or fewer.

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
the delay line drifts past the guard. Samples in which the channel is not
``READY`` count no miss.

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
is before the previous tag of the same channel is given that tag's time. The
previous tag is forgotten at a channel soft reset and at an accepted counter
load, so the first tag on a new count is never held to a time from the old one. This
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
waits, with its write response held, until then. A written entry reaches the
table in a clock that has no lookup on the channel. Writes to a channel are
taken one per clock while the table keeps up, and otherwise wait a few clocks,
because capture never hands a channel edges in three clocks in a row. A
channel's bit in
``TABLE_STATUS`` is 1 while a write to it would wait: while its freed version is
in use, while an earlier entry waits for the table, and during the reset
sequence. A write that waits for a calibration write phase shows in
``CAL_STATUS.WRITING``, not in ``TABLE_STATUS``. The reset tables and any
table a host writes must be non-decreasing in ``c`` for per-channel order to
hold.

The table soft reset (``SOFT_RESET`` bit 2) is safe on running channels. If its
write is accepted at edge ``n``, every channel accepts edges up to sample ``n + 1``
as usual, and samples from ``n + 2`` on accept no edge until the reset has ended.
An edge accepted up to sample ``n + 1`` is computed entirely with the tables,
windows and version in force before the reset, including the window and version
of sample ``n + 2`` when the edge takes a line from that sample. Every such edge
has left the time computation 17 clocks after sample ``n + 1``. Then the
channel's version is set to 0, both windows to ``W = 192``, ``G = 8``, and the
reset sequence rewrites both versions with the linear table in 96 clocks.
``CH_STATUS.READY`` is low from sample ``n + 2`` until the sequence has finished,
and the channel accepts edges again from the first sample with ``READY`` set.
No tag mixes entries of the reset table with entries of an earlier one. After
the reset every channel's version is 0, whatever swaps came before it.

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

The loss flag travels with its entry through the merge. The count leaves the
count FIFO when its entry leaves the queue, and from then on it travels with the
entry through the merge and the heralded filters, so a reset that discards the
entry discards its count with it. The stream writer puts an overflow record with
the count just ahead of a flagged tag, and writes only the overflow record for a
tagless entry.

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
burst is 16 beats of 32 records covering one aligned block. A burst is written
as soon as its records reach the end of its block, so after a partial burst the
rest of the block is written without a flush. A burst is issued only when all
its records fit before the tail. Up to 16 bursts can be outstanding.
``RING_HEAD`` advances over a burst when its write response is OKAY and every
earlier burst has advanced it.

A partial burst is written when the flush timeout expires (``FLUSH_TIMEOUT``
clocks, not 0, after the oldest record waiting for its burst arrived) or when the
host writes ``DMA_CTRL.FLUSH``. It covers the waiting records, and later bursts
continue from the next record. With compression on, the tags that the encoder
holds are waiting records, see `Held tags in the stream writer`_. A record
still inside the heralded filters is not waiting yet, see `Latency and
flushes`_. A beat that holds only one record of the burst has ``wstrb`` set for
that record's eight bytes only. In a full burst every byte strobe is set.

Interrupt moderation
~~~~~~~~~~~~~~~~~~~~

The block keeps a reported head. ``IRQ_STATUS.THRESHOLD`` is set, and the
reported head is set to ``RING_HEAD``, when ``RING_HEAD`` minus the reported head
reaches ``IRQ_THRESHOLD`` (not 0). ``IRQ_STATUS.TIMER`` is set, and the reported
head is set to ``RING_HEAD``, when ``RING_HEAD`` has differed from the reported
head for ``IRQ_TIMER`` clocks (not 0). Both comparisons use the values of
``IRQ_THRESHOLD`` and ``IRQ_TIMER`` in force in each clock. The timer counts
from the first clock in which ``RING_HEAD`` differs from the reported head,
whatever ``IRQ_TIMER`` held then, so a new ``IRQ_THRESHOLD`` or ``IRQ_TIMER``
that is already reached sets its cause at once.

Errors
~~~~~~

A write response of SLVERR or DECERR stops the stream writer. It issues no new
burst, completes the write data of bursts already issued and takes their
responses. ``RING_HEAD`` does not advance over the failed burst or any later one.
``DMA_STATUS`` records the error and its response code, ``DMA_ERROR`` holds the
failed burst's address, and ``IRQ_STATUS.DMA_ERROR`` is set. Records then back up
into the queues, where they are dropped and counted as usual. The stream writer
restarts only after a DMA soft reset.

Heralded filters
~~~~~~~~~~~~~~~~

The heralded filters keep the tags of a busy channel group only near the tags
of another group, the heralds, so that the ring receives a small part of a high
rate. A typical use keeps the laser sync tags that follow a detector click and
drops the rest. The filters sit between the merge and the stream writer and see
every record in stream order, which is the key order of `Merge order`_, so
their decisions are exact whatever the channels' rates. With every filter
disabled, as after reset, every record passes unchanged and the stream is the
one described in the other sections.

The filters act on the stream only. The analysis bus and the channel counters
see every tag that passed the channel filters, and a tag dropped by a heralded
filter is not counted in ``CH_FILTERED``. The build has ``HFL_FILTERS`` filters,
four in the shipped builds, and each has these settings (see `Filter
registers`_):

===============  ==============================================================
Setting          Meaning
===============  ==============================================================
ENABLE           The filter takes part in the decisions
Herald mask      Channels whose tags are the filter's heralds
Filtered mask    Channels whose tags the filter decides on
``W``            Window width in LSB, 32 bits (up to about 2.18 ms)
WINDOW           A filtered tag must lie in the window of the latest herald
FIRST            A filtered tag must be the first one passed since a herald
===============  ==============================================================

For one filter, a channel in its herald mask is a herald channel, and a channel
in its filtered mask but not in its herald mask is a filtered channel. A channel
in both masks is therefore a herald channel of that filter. Both edges of a
channel count. The filters see only streamed tags, so a herald channel needs
``CH_CTRL.STREAM``, and you choose the edges that herald with ``CH_CTRL.RISING``
and ``CH_CTRL.FALLING``.

Pass rule
^^^^^^^^^

Each enabled filter keeps this state:

===========  ====================================================================
State        Content
===========  ====================================================================
Open         Set by a herald, cleared when the window closes
``t_h``      Time of the filter's latest herald
Crossed      Set when a rollover marker leaves the window open
Armed        Set by a herald, cleared when the filter passes a filtered tag
===========  ====================================================================

The filters take the records from the merge one at a time in stream order. For
each record, every enabled filter applies these steps on its own:

1. Close. If Open is set, let ``d = (t - t_h) mod 2^58`` while Crossed is
   clear and ``d = t + 2^58 - t_h`` while Crossed is set, read as unsigned
   numbers, where ``t`` is the time of the tag or tagless loss entry, or 0 for
   a rollover marker. A rollover marker clears Open if Crossed is set.
   Otherwise Open is cleared when ``d >= W``, and a rollover marker with
   ``d < W`` sets Crossed.
2. Decide. A tag on a filtered channel passes the filter when Open is set or
   WINDOW is clear, and Armed is set or FIRST is clear. Otherwise the filter
   drops it.
3. Update. A filtered tag that passes the filter clears Armed. A tag on a
   herald channel sets ``t_h`` to its time, sets Open and Armed, and clears
   Crossed.

A tag is dropped when an enabled filter for which it is on a filtered channel
drops it and its channel is a herald channel of no enabled filter. Every other
record is written. A tag on a herald channel of an enabled filter is therefore
written whatever the filters that have its channel in their filtered masks
decide, and every herald that opens a window is in the stream. Rollover markers
and tagless loss entries are always written. The result does not depend on the
order of the filters, because a filter applies the steps to every record
whatever the other filters decide and whether or not the record is written. A
filter with neither WINDOW nor FIRST set drops nothing, but it still counts its
heralds and keeps their tags in the stream.

Windows and heralds
^^^^^^^^^^^^^^^^^^^

With WINDOW set, a filtered tag passes only when its time lies in
``[t_h, t_h + W)`` for the latest herald before it in the stream, the difference
taken modulo 2^58. Every window starts at its herald, so the window of the
latest herald covers all that an earlier one still covers, and one herald time
per filter is enough. A ``W`` of 0 gives an empty window.

The window opens at the herald's own time. A filtered tag with the same time as
the herald is decided after it when its channel number is higher, because
equal times are in channel order, so it lies in the window. With a lower channel
number it is decided before the herald and sees only the earlier heralds. A
filtered tag that is earlier in time than its herald comes before the herald in
the stream, so that herald cannot keep it. To keep tags that come shortly
before the herald, give the herald channel a negative offset (see `Offset
rule`_), which moves the herald and its window earlier. A positive offset on
the herald channel delays the window. Note that the offset also moves the
herald's time in the stream and is limited to the 16-bit range of about
16.7 ns.

A window closes for good at the first record at or past ``t_h + W``, whatever
its channel or kind, and only the next herald opens a window again. Because a
rollover marker counts as time 0, it closes every window whose herald lies
``W`` or more before the counter wrap. A window that spans the wrap stays open across
that marker and closes at the first later record at or past ``t_h + W``, or at
the next rollover marker at the latest. A herald from before a wrap therefore
never opens a window after the following one, and a counter load clears the
state (see `Filter settings and resets`_).

With FIRST set, a filtered tag passes only if a herald of the filter has come
since the last filtered tag that the filter passed, or, when it has passed
none, since it started with no herald seen. Several heralds before a filtered
tag arm the filter once. With both bits set, the filter passes at most one
filtered tag per herald, the first one that lies in the window of the latest
herald.

Loss reports in a filtered stream
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The filters take a flagged entry together with its count (see `Loss
reporting`_). A flagged tag that is written keeps its flag, and the stream
writer puts its overflow record just ahead of it as usual. When the filters
drop a flagged tag, they replace it with a tagless loss entry of the same
channel, edge, time and count, and the stream writer writes the overflow record
alone in the place of the tag. Every loss therefore stays reported. A tagless
loss entry from a queue passes unchanged.

A herald dropped at a full queue never reaches the filters. Its loss shows in
the stream as an overflow record, and the filtered tags after it are decided
without that herald. A herald removed by the channel filters is likewise never
seen.

Filter counters
^^^^^^^^^^^^^^^

Each filter has two 48-bit counters, which count while the filter is enabled and
wrap at 2^48:

===========  ====================================================================
Counter      Counts
===========  ====================================================================
HERALDS      Tags on the filter's herald channels
DROPPED      Tags that the filter drops and that are not written
===========  ====================================================================

A tag dropped by two filters counts in the DROPPED counter of each. A tag that
the filter drops but that is written, because its channel is a herald channel of
another enabled filter, is not counted. A dropped flagged tag counts as dropped.
A record is counted at most four clocks after the filters take it. Both
counters are cleared by ``rst_n`` and by the DMA soft reset, and they read 0
after a DMA soft reset has finished until the filters take a record. Drops by
the filters are deliberate, and apart from these counters they leave no trace
in the stream or the interrupts.

Filter settings and resets
^^^^^^^^^^^^^^^^^^^^^^^^^^

The filter registers are shadowed. The filters take the settings of every
filter from the pending set in the clock after the ``APPLY`` write is accepted,
as the stream writer takes ``STREAM_CTRL``, and the settings never travel with
the apply token. The change falls between two records. Every record that the
filters take before that clock is decided under the old settings, and every
record from that clock on under the new ones. Tags that are already in the
queues and the merge when you apply passed the channel filters under the
settings before the token, but the heralded filters decide them under the new
settings. The ``APPLY`` write response does not wait for the filters or the
stream writer, so an apply is answered while the ring is full or the stream
writer is stopped on an error, and a ``RING_TAIL`` write or a DMA soft reset
after it is not held up.

A filter starts with no herald seen, with Open, Crossed and Armed clear. A
disabled filter keeps no state, decides nothing and counts nothing. The table
gives the effect of each event on the filters.

===================================  =========================================================
Event                                Effect on the filters
===================================  =========================================================
``rst_n``                            Every setting, state and counter is reset
Apply that turns ENABLE on           That filter starts with no herald seen
Apply that changes a setting of an   That filter starts again with no herald seen. Any change
enabled filter                       of ``HF_CTRL``, a mask or ``W`` counts
Apply that leaves a filter's         Its state is kept
settings unchanged
Accepted counter load                Every filter starts again with no herald seen, in the
                                     clock in which the load is accepted
DMA soft reset                       The records inside the filters are discarded with the
                                     counts they carry, every filter starts again with no
                                     herald seen, and the counters are cleared
Channel soft reset                   The records inside the filters, the filter state and the
                                     counters are kept
Table, calibration and analysis      No effect
soft resets
===================================  =========================================================

A DMA soft reset stops the filters together with the stream writer. The filters
discard every record inside them, those taken in the clock in which the reset
starts included, and take no record from the merge until the reset has
finished, while the merge holds its records. A flagged tag discarded this way
takes its count with it, and the channel's later overflow records report only
their own runs. A channel soft reset empties the merge but keeps the records
that have reached the filters, as it keeps those in the stream writer, and they
go out as decided. An accepted counter load finds the filters empty, because a load is
refused while they hold a record.

Latency and flushes
^^^^^^^^^^^^^^^^^^^

The filters can take a record from the merge in every clock, and they add a
fixed latency of at most four clocks. While the stream writer takes every
record that it is offered, each record reaches it the same number of clocks,
four or fewer, after the filters took the record. When the stream writer stops taking records,
the filters hold theirs and the merge holds the rest, so backpressure still
stops at the channel queues and no record is lost or repeated.

A record inside the filters is not a waiting record in the sense of `Bursts`_.
It becomes one in the clock in which it leaves the filters and enters the stream
writer, and the flush timeout counts from that clock. A host flush or an expired
timeout covers only the records that have entered the stream writer, and with
compression on it releases only the tags that the encoder holds at that time. A
record that is inside the filters at a flush goes out with a later flush, the
flush timeout or a full burst, like a record that arrives after the flush. The
filters hold a record for longer than their latency only while the stream
writer takes no record. With the flush timeout set, every kept record therefore
reaches the ring without a host flush, as in a stream without filters.

The filters count as part of the stream wherever the stream must be empty. A
counter load is refused while a record is inside the filters, as while one is
in the merge or the stream writer (see `Coarse counter`_). ``STATUS`` bit 3
(every channel idle) and ``CH_STATUS.IDLE`` describe the channels only and keep
their meaning, so a record inside the filters, which has left its queue, holds
neither of them low. ``STATUS`` bit 2 (DMA reset busy) stays set until the DMA
soft reset has discarded the records inside the filters. No status bit shows the records
inside the filters, because they reach the stream writer within four clocks
while it takes records.

In a build with ``HFL_FILTERS = 0`` no filter is built. Every record passes
unchanged, the filter registers answer SLVERR and ``BUILD_ID`` bits 2:0 read 0.

Filter examples
^^^^^^^^^^^^^^^

In the cases below ``cN @ t`` is a tag of channel ``N`` at time ``t`` in LSB,
the records are listed in stream order, and only the filters named are enabled.
Every herald and filtered channel streams.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Settings
     - Records taken by the filters
     - Written and counted
   * - Filter 0: herald mask channel 1, filtered mask channel 0, WINDOW,
       ``W = 1,000``
     - ``c1 @ 5,000``, ``c0 @ 5,400``, ``c0 @ 5,999``, ``c0 @ 6,000``,
       ``c1 @ 6,500``, ``c0 @ 6,600``
     - Every record but ``c0 @ 6,000``, whose ``d`` of 1,000 closes the window.
       HERALDS 2, DROPPED 1
   * - Filter 0 as above
     - ``c1 @ 5,000``, no record until the counter wraps, rollover marker,
       ``c0 @ 5,400``
     - ``c1 @ 5,000`` and the marker. The marker's ``d`` is
       ``2^58 - 5,000``, so it closes the window. HERALDS 1, DROPPED 1
   * - Filter 0 as above
     - ``c1 @ 2^58 - 300``, rollover marker, ``c0 @ 500``, no record for one
       counter period, rollover marker, ``c0 @ 600``
     - Every record but ``c0 @ 600``. The first marker's ``d`` of 300 sets
       Crossed, ``c0 @ 500`` has a ``d`` of 800 and passes, and the second
       marker closes the window. HERALDS 1, DROPPED 1
   * - Filter 0: herald mask channel 1, filtered mask channel 0, FIRST
     - ``c1 @ 100``, ``c1 @ 200``, ``c0 @ 300``, ``c0 @ 400``, ``c1 @ 500``,
       ``c0 @ 600``
     - Every record but ``c0 @ 400``. The two heralds arm the filter once, and
       ``c0 @ 300`` uses it up. HERALDS 3, DROPPED 1
   * - Filter 0: herald mask channel 2, filtered mask channels 0 and 5,
       WINDOW, ``W = 1,000``, no earlier herald
     - ``c0 @ 800``, ``c2 @ 800``, ``c5 @ 800``
     - ``c2 @ 800`` and ``c5 @ 800``. ``c0 @ 800`` is decided before the herald
       of equal time. HERALDS 1, DROPPED 1
   * - Filter 0: herald mask channel 1, filtered mask channel 3, WINDOW,
       ``W = 1,000``. Channel 3 lost 7 tags before ``c3 @ 9,000`` and 2 before
       ``c3 @ 9,300``
     - ``c3 @ 9,000`` flagged with 7, ``c1 @ 9,100``, ``c3 @ 9,300`` flagged
       with 2
     - Overflow record (channel 3, 7 lost), ``c1 @ 9,100``, overflow record
       (channel 3, 2 lost), ``c3 @ 9,300``. HERALDS 1, DROPPED 1
   * - Filter 0: herald mask channel 0, filtered mask channel 2, WINDOW,
       ``W = 1,000``. Filter 1: herald mask channel 2, filtered mask channel 3,
       WINDOW, ``W = 1,000``
     - ``c2 @ 100``, ``c3 @ 300``, ``c3 @ 1,200``
     - ``c2 @ 100`` and ``c3 @ 300``. Filter 0 drops ``c2 @ 100``, but channel 2
       heralds for filter 1, so the tag is written and opens filter 1's window.
       ``c3 @ 1,200`` has a ``d`` of 1,100 in filter 1 and is dropped. Filter 0
       HERALDS 0, DROPPED 0. Filter 1 HERALDS 1, DROPPED 1

Compression
~~~~~~~~~~~

With ``STREAM_CTRL.COMPRESS`` in force the stream writer codes each tag as the
time difference from the tag before it and packs up to three tags into one
record. At full rate a merged tag usually follows the one before it by less
than four periods, so most records then carry three tags. The encoder sits in
the stream writer after the record intake, where an overflow record is placed
ahead of its flagged tag, and before the beat buffer. It therefore sees the
records in ring order and numbers them as the ring does. With compression off
every record passes unchanged, and the stream is bit for bit the one described
in the sections above.

Deltas
^^^^^^

The reference of a tag is the time of the tag before it in the stream, on any
channel, whether that tag was written as a tag record or as an entry of a coded
record. Special records do not move the reference. The delta of a tag is

    delta = (time - reference) mod 2^58

read as an unsigned number. In merge order it is the time from the previous
tag, and a tag after a rollover marker is coded across the wrap like any other.
A tag falls into one of three classes by its delta:

=====  =====================  =================================
Class  Delta                  Written as
=====  =====================  =================================
Short  below 2^14             Entry of a triple, pair or single
Long   2^14 to 2^24 - 1       Entry of a pair or single
Wide   2^24 and above         Tag record
=====  =====================  =================================

A short delta is under four periods, and a long one under about 8.5 us. A tag
written as a tag record is called a full tag below, whatever its delta.

Encoder state
^^^^^^^^^^^^^

==============  ==============================================================
State           Content
==============  ==============================================================
Held tags       Up to two tags with their deltas, in stream order, not yet
                written
Record number   Number of the ring slot that the next written record takes,
                from 0 at each DMA reset (the ring's numbering)
Anchor flag     Set when the record number becomes a multiple of 32, cleared
                when a full tag is written
Reference       Time of the last tag that the encoder has taken
==============  ==============================================================

Writing a record puts it into the slot of the record number and advances the
number by one. The anchor flag is cleared when the record is a full tag, and it
is then set if the new record number is a multiple of 32. The flag is therefore
set whatever record will fill the block's first slot, a rollover marker or an
overflow record included. After every write, if the flag is set and a tag is
held, the oldest held tag is written at once as a full tag. At most one tag can
be held at that point, so no tag is held while the flag is set.

Releasing the held tags writes one held tag as a single and two held tags as a
pair.

Coding procedure
^^^^^^^^^^^^^^^^

The encoder takes the records from the intake one at a time in ring order. A
special record releases the held tags and is then written unchanged. A tag's
delta is computed against the reference when the tag is taken, the tag becomes
the reference, and the first of these rules that applies decides what happens:

1. If the anchor flag is set, the tag is written as a full tag.
2. If the tag is wide, the held tags are released and the tag is written as a
   full tag.
3. If no tag is held, the tag is held.
4. If one tag is held and both it and the new tag are short, the new tag is
   held as well.
5. If one tag is held, the held tag and the new tag are written as a pair.
6. If two tags are held and the new tag is short, the three are written as a
   triple.
7. If two tags are held, they are written as a pair and the new tag is held.

Rule 5 applies when the held tag or the new tag is long, so two held tags are
always short. A held tag keeps the delta it
was given when it was taken. The table gives the same rules by the held tags and
the class of the new tag while the anchor flag is clear.

==============  ===============  ===============  ===============
Held tags       Short tag        Long tag         Wide tag
==============  ===============  ===============  ===============
None            Hold             Hold             Full
One short       Hold             Pair             Single, full
One long        Pair             Pair             Single, full
Two short       Triple           Pair, hold       Pair, full
==============  ===============  ===============  ===============

Every tag takes at most one ring slot, so a compressed stream never takes more
slots than the plain stream of the same records.

Anchors
^^^^^^^

The first tag in every aligned block of 32 records (one 256-byte block of the
ring), the first tag after a DMA reset and the first tag after compression is
turned on are full tags. A DMA reset sets the record number to 0, and turning
compression on sets the anchor flag, so the flag gives all three. Because no
tag is held while the flag is set, no coded record lies between a block's
first slot and its first full tag.

The cases below show where the records go when a block boundary meets held
tags or special records. Slot 64 starts a block, and in each case the tags
after the last one shown are short.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Records written
   * - Tag ``a`` held, next record 63, then a flagged tag ``b`` with its
       overflow record, then ``c``, ``d``, ``e``
     - 63 single ``a``, 64 overflow record, 65 full ``b``, 66 triple ``c``,
       ``d``, ``e``
   * - Tags ``a1``, ``a2`` held, next record 63, then ``b`` with its overflow
       record, then ``c``, ``d``, ``e``
     - 63 pair ``a1``, ``a2``, 64 overflow record, 65 full ``b``, 66 triple
       ``c``, ``d``, ``e``
   * - Tag ``a`` held, next record 62, then ``b`` with its overflow record
     - 62 single ``a``, 63 overflow record, 64 full ``b``
   * - Tags ``a1``, ``a2`` held, next record 63, then a long tag ``b``
     - 63 pair ``a1``, ``a2``, 64 full ``b``
   * - Tags ``a1``, ``a2`` held, next record 63, then a short tag ``b``
     - 63 triple ``a1``, ``a2``, ``b``, and the next tag is full in 64
   * - Tag ``a`` held, next record 63, then a rollover marker, then ``b`` to
       ``e``
     - 63 single ``a``, 64 rollover marker, 65 full ``b``, 66 triple ``c``,
       ``d``, ``e``

In the first case the overflow record fills slot 64 and the flag stays set, so
``b`` goes out full and a decoder that starts at slot 64 has its reference from
slot 65 on. In the last case the rollover marker fills slot 64 in the same way.

Example
^^^^^^^

The records below follow a DMA reset, so record 0 is an anchor. Channel 9 lost
three tags before its tag at ``0x101008464``, and a host flush follows the last
tag.

======  ===================  =======  =====  ===============  ================
Record  Word                 Channel  Edge   Time             Delta
======  ===================  =======  =====  ===============  ================
0       0000000100000000     0        rise   0x100000000      Full, anchor
1       B07FFF140008C3E8     3        fall   0x1000003E8      1,000
\                            5        rise   0x1000003E8      0
\                            1        rise   0x1000043E7      16,383
2       C800001922004000     2        fall   0x1000083E7      16,384
\                            0        fall   0x10000844B      100
3       1C0000010100844B     7        rise   0x10100844B      Full, 2^24
4       D000000004000005     4        rise   0x101008450      5
5       A900000000000003     \-       \-     \-               Overflow, 3 lost
6       D000000009000014     9        rise   0x101008464      20
======  ===================  =======  =====  ===============  ================

Record 1 is a triple, record 2 a pair (its first tag is long), record 3 a full
tag, and records 4 and 6 are singles. The overflow record releases the tag
held before it, and the flush releases the last one.

Rate
^^^^

The encoder takes up to two records per clock, of which at most one is a tag
(an overflow record and its flagged tag), and writes up to two records per
clock. Whenever more than two records would have to go out in one clock, the
intake waits and the encoder takes the rest in the next clock. Examples are a
pair for two held tags, an overflow record and a wide tag, or held tags
released by a flush beside two incoming records. Backpressure still stops at the channel queues, as in the plain stream. The
merge still delivers one record per clock at full rate.

Ring pointers, bursts, flushes, the interrupt thresholds and timers, and
errors count ring records exactly as in the plain stream. A coded record counts
as one record, whatever number of tags it carries.

Held tags in the stream writer
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Held tags are records waiting for their burst, and each counts as waiting from
the clock in which it entered the stream writer. The flush timeout therefore
counts from the arrival of the oldest waiting record, held tags included, and a
coded record carries the arrival of the oldest tag in it.

A flush releases the held tags before it covers the waiting records. When the
flush timeout expires or the host writes ``DMA_CTRL.FLUSH``, the encoder writes
its held tags as a single or a pair, and the partial burst covers every record
that entered the stream writer before the flush, that single or pair included.
The flush timeout therefore bounds the wait of every tag as in the plain
stream, and a lone tag at the end of a frame reaches the ring with the timeout
alone. Without a flush or a timeout a tag waits until its block is full, which
takes up to three times as many tags as in the plain stream.

The release falls between two records of the stream. Every record that entered
the stream writer before the clock of the release is coded ahead of it, and
every later record after it. The encoder takes a record in the clock after the
record entered the stream writer, so the records that it takes in the clock of
the release are coded first, and a tag among them can join the held tags and
go out in the release's single or pair. The release is made in the clock of the
flush or of the expiry, or later while the intake waits (see `Rate`_).

A channel soft reset keeps the held tags, as it keeps every record that has
reached the stream writer. A DMA soft reset discards the held tags with the
other records waiting for a burst. It clears the record number to 0, so the
anchor flag is set and the first tag after the reset is full.

After a DMA error stop no further record reaches the ring, held tags included.
The encoder keeps its held tags, a flush and the flush timeout write nothing,
and the held tags are discarded by the DMA soft reset that restarts the stream
writer.

A held tag is a record in the stream writer, so a counter load is refused while
a tag is held (see `Coarse counter`_). Write ``DMA_CTRL.FLUSH`` before the load.
A load does not move the reference. The first tag after it is coded against
the last tag before it, and a load that moves the count back makes that tag
wide, so it is written full.

Mode change
^^^^^^^^^^^

``STREAM_CTRL.COMPRESS`` is a shadowed setting. The encoder takes its new value
from the pending set in the clock after the ``APPLY`` write is accepted, and the
change falls between two records. Every record that the encoder takes before
that clock is coded in the old mode, and every record from that clock on in the
new mode. When
compression is turned off the held tags are released first, so they are written
ahead of the first plain record. When it is turned on the anchor flag is set, so
the first tag in the new mode is full. An apply that leaves the bit unchanged
does not touch the encoder. The encoder takes the new mode before the ``APPLY``
write response returns, but the response does not wait for the held tags to be
written.

A decoder does not need to know where the change fell, because it decodes
plain and compressed records alike.

Decoding
^^^^^^^^

You decode the stream one record at a time, keeping a reference time that is
unknown at the start. Apply the actions below in ring order.

=======================  ====================================================
Record                   Action
=======================  ====================================================
Tag record               Output the tag and make its time the reference
Triple, pair or single   For each entry from the lowest bits up, add the delta
                         to the reference modulo 2^58, output a tag with the
                         entry's edge, channel and that time, and make that
                         time the reference
Rollover marker          Handle as in the plain stream, reference unchanged
Overflow record          Handle as in the plain stream, reference unchanged
Reserved kind            Skip, reference unchanged
=======================  ====================================================

You can start at the first record of any 256-byte block of the ring (a record
number that is a multiple of 32). The anchors make sure that a tag record comes
before any coded record of the block, so the reference is known when it is first
needed. A coded record met while the reference is unknown means that decoding
did not start at a block's first record. To decode on from where you stopped,
keep the reference between reads. To start at a record inside a block, decode
from the block's first record, or skip the coded records up to the first tag
record and accept that their tags are lost to you. A reader that does not know
the three coded kinds skips them and loses their tags, so only a reader that
knows them can be used with compression on.

The order of the entries and of the records is fixed, and the encoder has no
choice anywhere in the procedure, so the compressed stream is determined by the
records and the clocks of the flushes and mode changes. The only free order is
across blocks: because each block starts from its own full tag, you can decode
different blocks in any order or in parallel and get the same tags as a
decoder that runs through the ring in order. The epoch, which only rollover
markers carry, still has to be followed in ring order, as in the plain stream.

Registers
---------

The register space is 20 bits of byte address with 32-bit registers. Reads and
writes of unmapped addresses, of channel registers above ``CHANNELS - 1``, of
filter registers above ``HFL_FILTERS - 1``, and of the ranges of units not
present in the build return SLVERR, and such writes have no effect. Writes to
read-only registers are ignored with OKAY. Bits that a register's table does
not list read as 0, and writes to them are ignored. ``wstrb`` is honoured byte
by byte. The subordinate takes one write and one read at a time, and
``awvalid`` and ``wvalid`` may come in either order.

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
0x00038     CAL_SELECT            RW      0             Bits CHANNELS-1:0 select the calibration source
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
0x00070     STREAM_CTRL           RW S    0             Bit 0: COMPRESS, see `Compression`_
0x00080     TABLE_SELECT          RW      0             Bits 3:0 channel, 5:4 line, 15:8 code
0x00084     TABLE_DATA            WO      \-            Bits 12:0 table value, see below
0x00088     WINDOW_DATA           WO      \-            Bits 7:0 ``W``, 12:8 ``G``
0x0008C     TABLE_SWAP            WO      \-            Bits CHANNELS-1:0: swap the channel's version
0x00090     TABLE_STATUS          RO      0             Bits CHANNELS-1:0: a table write would wait, see `Tables`_
==========  ====================  ======  ============  ==============================================

``BUILD_ID`` holds 0x48 in bits 31:24, the release's major number in bits 23:20
and its minor number in bits 19:16 (0x11 for release 1.1),
``CHANNELS`` in bits 15:11, ``HAS_HST`` in bit 10, ``HAS_WND`` in bit 9,
``HST_BANKS`` in bits 8:6 and ``HFL_FILTERS`` in bits 2:0. Bits 5:3 read as 0.
A build without the heralded filters reads 0 in bits 2:0.

A write to ``TABLE_DATA`` writes the entry of the selected channel, line and code
in the channel's inactive version, then advances the code field of
``TABLE_SELECT`` by one (191 wraps to 0). A write to ``WINDOW_DATA`` writes the
window pair of the selected channel and line in the inactive version. A ``W``
of 0 or above 192 is written as 192.

``RING_BASE``, ``RING_SIZE`` and the DMA enable may be changed only while the DMA
is disabled and no burst is outstanding. ``STREAM_CTRL`` is the only shadowed
register in the table above. A read returns the value last written, which is in
force only from the next apply. With ``COMPRESS`` at its reset value of 0 the
stream is the plain stream. Writing ``RING_TAIL`` with a value that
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

Filter registers
~~~~~~~~~~~~~~~~

Filter ``f`` of the heralded filters has a block of 0x20 bytes at
``0x00C00 + 0x20 * f``.

==========  ==================  ======  ======  ==========================================================
Offset      Name                Access  Reset   Fields
==========  ==================  ======  ======  ==========================================================
0x00        HF_CTRL             RW S    0       0 ENABLE, 1 WINDOW, 2 FIRST
0x04        HF_HERALD_MASK      RW S    0       CHANNELS-1:0 herald channels
0x08        HF_FILTERED_MASK    RW S    0       CHANNELS-1:0 filtered channels
0x0C        HF_WIDTH            RW S    0       31:0 window width ``W`` in LSB
0x10        HF_HERALDS_LO       RO      0       Counter bits 31:0, snapshot of the high word
0x14        HF_HERALDS_HI       RO      0       Counter bits 47:32 from the snapshot
0x18        HF_DROPPED_LO/HI    RO      0       As above
==========  ==================  ======  ======  ==========================================================

The masks have room for 32 channels. The counters are described in `Filter
counters`_, and they share the snapshot register of `Wide counters`_ with the
global and channel counters.

Apply token
~~~~~~~~~~~

A write of 1 to ``APPLY`` copies every shadowed register into a pending set and
sends an apply token down every channel pipeline beside the data. Each stage
takes its new settings from the pending set when the token passes, so every stage
changes over between the same two edges. The token enters between two samples.
The write response of ``APPLY`` is returned once the token has passed the last
stage, so a shadow write after it can never reach a stage before the token.

``STREAM_CTRL`` does not travel with the token. The stream writer takes it from
the pending set in the clock after the ``APPLY`` write is accepted, between two
records, as described in `Mode change`_. The filter registers do not travel
with the token either, and the heralded filters take them in the same clock, as
described in `Filter settings and resets`_.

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
9    CAL_DONE        A calibration run finished
10   CAL_TIMEOUT     A calibration run timed out
11   MEASURE         See `Measurement`_
12   HISTOGRAM       See `Histograms and coincidences`_
13   WANDER          See `Wander`_
14   CAL_ERROR       An offset run failed a channel, see `Close tags`_
===  ==============  ================================================

Status bits are sticky and cleared by writing 1. ``irq`` is the OR of the status
bits that are enabled, registered. A write of 1 clears a cause only as a read
accepted at the same edge would show it, and a cause set later stays set.

Coarse counter
--------------

A write of 1 to ``LOAD`` loads ``{LOAD_HI, LOAD_LO}`` into the coarse counter.
If the write is accepted at edge ``n``, sample ``n + 4`` has count ``LOAD`` and the
count goes on from there. A load is accepted only when every channel is idle,
the merge, the heralded filters and the stream writer hold no record, and no
analysis unit has a run in progress or an event waiting for the horizon. A run
is in progress while a
histogram bank or the coincidence counters have ``RUN`` or ``BUSY`` set, while a
measurement context has ``CTX_STATUS.RUNNING`` set, and while ``WND_STATUS``
is not 0. An event is waiting while a tag is still in an analysis lane, which
can last up to 20 clocks after its channel reads idle, and while a measurement
context holds an edge of one of its sources, which it keeps taking after its
run has ended until the horizon has passed it. Old tags therefore never wait
behind the new watermarks of idle channels, and no run or buffered event ever
meets a horizon or tick from the new count. Otherwise the counter is unchanged, ``ERROR.LOAD`` is set and the
``LOAD_ERROR`` interrupt is raised. A load does not change ``EPOCH`` and emits
no rollover marker. Results and snapshots taken before the load are kept, and
the analysis units need no soft reset after it. An accepted load clears the
state of every heralded filter, so no window from the old count stays open.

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
               channel counters. Records that have reached the heralded filters
               or the stream writer are kept, and so are the state and counters
               of the heralded filters. Settings, offsets and tables are kept.
DMA            Stops taking records, and for a write accepted at edge ``n``
               raises ``m_axi_awvalid`` for no new burst after edge ``n + 2``.
               It lets the bursts already issued finish and takes their
               responses, then discards the records waiting for a
               burst, the tags held by the encoder and the records taken in
               the clock in which the reset starts included, and clears the
               head, the record numbering, the reported head and the error
               status. The ring base and size are kept,
               and ``RING_TAIL`` is cleared to 0 with the head. The heralded
               filters discard their records and start with no herald seen,
               and their counters are cleared, see `Filter settings and
               resets`_.
TABLES         Rewrites both versions of every table with the linear table,
               sets the version of every channel to 0 and the windows to
               ``W = 192``, ``G = 8``, once the edges already accepted have
               left the time computation (see `Tables`_). Channels accept no
               edge until it ends. It stops a busy calibration unit as the
               calibration soft reset does.
CALIBRATION    Stops calibration and clears its histograms, see `Ending a run`_.
ANALYSIS       Clears measurement, histogram and wander state, see the units'
               own soft reset paragraphs.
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
Counter load and analysis runs         A load is refused while an analysis unit has a
                                       run in progress or an event waiting, see
                                       `Coarse counter`_.
Offset apply and a live channel        The offset is unchanged, see `Offset rule`_.
Host write and calibration writes      The host write waits until the calibration swap
                                       has been issued.
Host swap and calibration writes       On the channel being written, host swaps
                                       follow the calibration swap and each takes
                                       effect, so an odd number of them makes the
                                       old table active again. A soft reset in the
                                       write phase drops them.
Table soft reset and edges in flight   Edges accepted up to sample ``n + 1`` keep the
                                       old tables, later samples wait for ``READY``,
                                       see `Tables`_.
Table soft reset and calibration       With ``CAL_STATUS.BUSY`` set, the calibration
                                       unit is reset in the same clock as by
                                       ``SOFT_RESET`` bit 3, so a write phase ends
                                       without its swap or ``CAL_DONE``, and
                                       ``CAL_STATUS.STOPPED`` is set. The tables are
                                       then rewritten. The write response and
                                       ``RESET_DONE`` follow once both resets have
                                       ended. An idle unit is not touched.
Offset run and a fast source           Pairs with a close tag are left out and counted,
                                       see `Close tags`_.
Calibration register access and a run  Answered at once. Settings act from the next
                                       start.
Start command and a run in progress    The command is ignored.
Channel disabled in background mode    The run is abandoned without a time-out and the
                                       unit moves on.
``CAL_SELECT`` and the unit selection  ``cal_select`` is their OR.
Flush and held tags                    The encoder writes its held tags as a single or a
                                       pair, and the partial burst covers that record,
                                       see `Held tags in the stream writer`_.
Flush timeout and held tags            The timeout counts from the arrival of the oldest
                                       held tag, and it expires as a host flush does.
DMA soft reset and held tags           The held tags are discarded with the records
                                       waiting for a burst, and the next tag is full.
DMA error stop and held tags           The held tags are never written. A flush writes
                                       nothing, and the DMA soft reset discards them.
Compression change and held tags       Turning compression off writes the held tags
                                       first. Turning it on makes the next tag full.
                                       See `Mode change`_.
Block start and a special record       A rollover marker or overflow record in a block's
                                       first slot leaves the anchor flag set, so the
                                       block's first tag is full, see `Anchors`_.
Counter load and held tags             The load is refused while a tag is held. A flush
                                       releases it.
Filter apply and records in flight     Records that the heralded filters take before the
                                       clock after the ``APPLY`` write is accepted are
                                       decided under the old settings, later ones under
                                       the new, see `Filter settings and resets`_.
Filter apply and a full ring           The ``APPLY`` response does not wait for the
                                       stream, so a ``RING_TAIL`` write after it drains
                                       the ring.
Herald and filtered tag at one time    Channel order decides, see `Windows and heralds`_.
Flush and a record in the filters      The flush does not cover it. It goes out with a
                                       later flush, the timeout or a full burst.
DMA soft reset and the filters         The records inside the filters are discarded with
                                       their counts, and every filter starts with no
                                       herald seen.
Channel soft reset and the filters     The records inside the filters and the filter
                                       state are kept.
Counter load and the filters           The load is refused while the filters hold a
                                       record. An accepted load clears every filter's
                                       state.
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

A write to a unit's register that is accepted at edge ``n`` reaches the unit in
clock ``n + 2``. The units share one register port, which carries one access at
a time. If a unit read holds the port in clock ``n + 1``, the write reaches the
unit in the clock after the one in which ``s_axil_rvalid`` rises for that read,
and every figure below that is given from edge ``n`` moves later by as many
clocks.

Analysis bus
~~~~~~~~~~~~

Each channel's analysis lane carries its filtered tags, delayed by
``(offset + 32768) >> 12`` clocks, the whole-clock part of the channel's offset
measured from the lowest offset the register can hold. A lane's delay therefore
changes only while its own channel is disabled. The analysis units apply their
rules to the tag times (corrected time), and their results do not depend on the
order in which the lanes deliver tags.

The tag of an edge accepted in sample ``n`` reaches the analysis units in clock
``n + 23 + d``, where ``d = (offset + 32768) >> 12``, or one clock later for the
second edge of a sample (see `Two edges from one sample`_). With every clock the
units also receive a horizon. In clock ``t`` it is

    horizon = ((C - 32) * 4096 + 1) mod 2^58

where ``C`` is the coarse count of sample ``t - 1``. The horizon gives two
guarantees, which the analysis units rely on:

* Every tag that reaches the units after clock ``t`` has a time at or after the
  horizon of clock ``t``.
* Every tag that reaches the units in clock ``t`` has a time before the horizon of
  clock ``t + 4``.

Neither bound has any margin. A tag can have exactly the horizon of the clock
before it arrives, and a tag can lie 3,070 LSB after the horizon three clocks
after it arrives. A tag that reaches the units in a later clock than another can
therefore have a time up to 15,358 LSB earlier, and tags of one clock come in
any order. You get the largest step with two channels whose offsets are 4095 and
0 (both ``d = 8``). Let ``C`` be the count of sample ``n``. The first edge of
sample ``n`` on the first channel, with ``A = -3,072`` (three lines from sample
``n + 1`` and every table value 0), has the time ``C * 4096 + 7,167`` and
arrives in clock ``n + 31``. The second edge of the same sample on the other
channel, with ``A = 8,191`` (every line from sample ``n`` and every table value
8,191), has the time ``C * 4096 - 8,191`` and arrives one clock later, exactly
at the horizon of clock ``n + 31``.

A channel soft reset discards the tags that have not yet reached the units. The
horizon follows a new count at once after a counter load, which is why a load is
refused while an analysis unit has a run in progress or an event waiting.

Calibration
~~~~~~~~~~~

The calibration unit builds each channel's tables from code-density
histograms, one channel at a time, and proposes channel offsets from the
calibration source. A code-density run counts ``N = 2^K`` calibration hits on
each line of one channel and polarity, turns the four histograms into tables and
windows, writes them into the channel's inactive version and swaps. An offset
run puts every channel on the calibration source and compares each channel's
tags with those of a reference channel. You control the unit through the
registers below, all in the calibration range.

Calibration registers
^^^^^^^^^^^^^^^^^^^^^

==========  ====================  ======  ============  ==============================================
Offset      Name                  Access  Reset         Fields
==========  ====================  ======  ============  ==============================================
0x00800     CAL_CTRL              WO      \-            Bit 0 START, 1 ABORT, 2 OFFSET_START, 3 LOAD_OFFSETS
0x00804     CAL_CONFIG            RW      0x00080E00    3:0 CHANNEL, 4 FALLING, 5 SOURCE, 6 BACKGROUND,
                                                        12:8 ``K``, 20:16 GUARD
0x00808     CAL_SETTLE            RW      16            15:0 settle time in clocks
0x0080C     CAL_TIME_LIMIT        RW      0             31:0 time limit in clocks, 0 off
0x00810     CAL_OFFSET_CONFIG     RW      0x00000A00    3:0 REFERENCE, 12:8 ``M``, 16 AUTO_LOAD
0x00814     CAL_STATUS            RO      0             0 BUSY, 1 WRITING, 2 OFFSET, 3 TIMEOUT, 4 CLEARING,
                                                        5 CLOSE, 6 STOPPED, 11:8 LINES_DONE, 19:16 CHANNEL
0x00818     CAL_LINE_COUNT0       RO      0             24:0 hits counted on line 0
0x0081C     CAL_LINE_COUNT1       RO      0             24:0 hits counted on line 1
0x00820     CAL_LINE_COUNT2       RO      0             24:0 hits counted on line 2
0x00824     CAL_LINE_COUNT3       RO      0             24:0 hits counted on line 3
0x00828     CAL_RUN_COUNT         RO      0             31:0 code-density runs finished, wraps
0x0082C     CAL_DONE_MASK         W1C     0             Bits CHANNELS-1:0: a run of the channel finished
0x00830     CAL_TIMEOUT_MASK      W1C     0             Bits CHANNELS-1:0: a run of the channel timed out
0x00834     CAL_OFFSET_MASK       RO      0             Bits CHANNELS-1:0: the channel has a proposed offset
0x00838     CAL_CLOSE_COUNT       RO      0             31:0 pairs left out for a close tag, saturating
0x0083C     CAL_CLOSE_MASK        RO      0             Bits CHANNELS-1:0: the channel failed on close tags
0x00840     CAL_PROPOSED          RO      0             15:0 proposed offset of channel ``c`` at
                                                        0x00840 + 4 * ``c``, signed
==========  ====================  ======  ============  ==============================================

The commands in ``CAL_CTRL`` act on a write of 1 with byte strobe 0 set:

* START begins a code-density run, or background mode with
  ``CAL_CONFIG.BACKGROUND`` set. It is ignored while ``CAL_STATUS.BUSY`` is
  set.
* ABORT stops the unit, see `Ending a run`_.
* OFFSET_START begins an offset run. It is ignored while ``BUSY`` is set, and
  when it is written together with START.
* LOAD_OFFSETS copies the proposed offset of every channel in
  ``CAL_OFFSET_MASK`` into that channel's ``CH_OFFSET`` shadow register.

``K`` below 14 is taken as 14 and above 24 as 24. ``M`` above 20 is taken as
20. A START takes ``CAL_CONFIG``, ``CAL_SETTLE`` and ``CAL_TIME_LIMIT``, and an
OFFSET_START takes these and ``CAL_OFFSET_CONFIG``, so a write to them during a
run is stored and read back but acts only from the next start. Background mode
keeps the settings of its START until it stops. ``CAL_STATUS`` has these fields:

============  =============================================================
Field         Meaning
============  =============================================================
BUSY          A code-density run, background mode or an offset run is in
              progress, from the start command until the unit stops and
              its histograms are clear
WRITING       Tables of ``CHANNEL`` are being written
OFFSET        An offset run is in progress
TIMEOUT       The last run timed out, cleared when a run starts
CLEARING      The histograms are being cleared
CLOSE         The last offset run failed a channel on close tags, cleared
              when a run starts
STOPPED       A calibration soft reset or table soft reset stopped the unit
              while ``BUSY`` was set, cleared when a run starts and by a
              calibration soft reset of an idle unit
LINES_DONE    Lines of the current or last run that have counted ``N`` hits
CHANNEL       Channel of the current or last code-density run
============  =============================================================

``CAL_LINE_COUNTl`` holds the hits counted on line ``l`` in the current run, or
in the last one once it has ended, and is cleared when a run starts.
``CAL_RUN_COUNT`` and ``CAL_DONE_MASK`` count and mark every finished
code-density run, background runs included. The masks are sticky. A write of 1
clears a mask bit only as the mask stands in the clock in which the write
reaches the unit, and a bit set in that clock or later stays set.

Code-density runs
^^^^^^^^^^^^^^^^^

A run of channel ``c`` starts in cycle ``b``, the first cycle in which the
unit drives ``cal_enable`` of that channel. For a START accepted at edge ``n``
while the unit is idle, ``b`` is ``n + 5``. After ``rst_n`` the unit clears its
histograms, with ``CAL_STATUS.CLEARING`` set in clocks 0 to 190. A START
written during that clear is taken, and ``b`` is then the later of ``n + 5``
and 193.
With ``SOURCE`` set the unit also selects the calibration source of the channel
from cycle ``b`` (see `Calibration source`_), so ``b`` is the first cycle in
which the run raises ``cal_select``. Capture reports the hits of the polarity
``FALLING`` for every sample from ``b`` on (see `Calibration hits`_). A hit of
sample ``k`` on line ``l`` is counted when all of these hold:

* ``k`` is at least ``b + SETTLE``, and below ``b + LIMIT`` when ``LIMIT``
  (``CAL_TIME_LIMIT``) is not 0,
* bit ``c`` of ``cal_select`` equalled ``SOURCE`` in every cycle from
  ``k - SETTLE`` to ``k``,
* line ``l`` has counted fewer than ``N`` hits in this run.

Each line is counted on its own, and one hit per line and clock is counted
exactly, however often a bin repeats. A line stops at ``N`` hits and the run
ends when all four lines have ``N``. A bin holds up to ``N`` (25 bits).

With ``h_c`` the count of bin ``c`` and ``S_c`` the sum of the bins below ``c``
on the same line, the table of the line is

    v(c) = (2 * S_c + h_c + 2^(K - 12)) >> (K - 11)

for every code ``c`` from 0 to 191, which is the centre of the bin in LSB
rounded half up and lies between 0 and 4,096. The window is
``W = min(H + 1 + G, 192)``, where ``H`` is the highest code with ``h_c`` above 0
and ``G`` is ``CAL_CONFIG.GUARD``, and the guard of the pair is ``G``. The
formulas hold for any histogram. A line with no hit gets ``v(c) = 0`` for every
code and ``W = 192``. A line whose hits all fall in bin ``c0`` gets 0 below
``c0``, 2,048 at ``c0`` and 4,096 above it. A run ends only when every line has
``N`` hits, so a line without hits never reaches the table port.

Once the run has ended, the unit writes the channel's inactive version through
the table port in this order: the 192 entries of line 0 from code 0 up, then
lines 1, 2 and 3, then the window pairs of lines 0 to 3, and then it swaps the
channel's version. The write phase begins when no host table or window write is
waiting and the channel's freed version is no longer in use
(``TABLE_STATUS``), and it takes one entry per clock. The ``CAL_DONE``
interrupt is raised with the swap, ``CAL_RUN_COUNT`` is incremented and the
channel's bit in ``CAL_DONE_MASK`` is set. The histograms are cleared while they
are read, so the next run can start right after the swap.

Background mode and time limit
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

In background mode the unit calibrates the enabled channels in turn without
end. The first run takes the first channel at or after ``CHANNEL`` whose
``CH_CTRL.ENABLE`` is in force, and each later run the next such channel after
the previous one, counting up and wrapping from the last channel to 0. With a
single enabled channel every run takes that channel. While no channel is
enabled the unit waits, with ``BUSY`` set.

A run that has not ended with the hits of sample ``b + LIMIT - 1`` times out:
its histogram is discarded, the channel's tables are kept, ``CAL_STATUS.TIMEOUT``
and the channel's bit in ``CAL_TIMEOUT_MASK`` are set and the ``CAL_TIMEOUT``
interrupt is raised. The histograms are then cleared, which takes 192 clocks, and
background mode moves on to the next channel. A single run keeps ``BUSY`` set
until the clear has ended, so a START that follows it never counts into a
histogram that is still being cleared. An idle channel therefore never
holds up the others. Set the limit to a few times ``N`` divided by the
expected hits per clock.

In background mode a run whose channel is disabled before the run has ended is
abandoned in the same way, without the timeout flags or interrupt, and the unit
moves on. A single run (``BACKGROUND`` clear) does not depend on the enable,
because capture finds calibration hits on a disabled channel as well, so you
can calibrate a channel before you enable it.

Ending a run
^^^^^^^^^^^^

ABORT ends background mode and the current run. A run that is still counting is
discarded as on a time-out, without the timeout flags or interrupt. A run that
has counted all its hits still writes its tables, swaps and raises ``CAL_DONE``,
and then the unit stops. An offset run that has not yet ended stops, and the
channels that had completed keep their proposals. It raises no ``CAL_DONE`` and loads no
proposal. ``BUSY`` falls once the unit has stopped and its histograms are
clear.

The calibration soft reset (``SOFT_RESET`` bit 3) stops the unit at once,
without another table write or swap and without an interrupt, drops its source
selection and clears the histograms, ``CAL_STATUS`` and ``CAL_LINE_COUNT``. A
write phase cut short leaves the inactive version partly written, and the active
version is unchanged. A host swap that was waiting behind the calibration swap
is dropped. The settings, ``CAL_RUN_COUNT``, the masks, the proposed
offsets and ``CAL_CLOSE_COUNT`` are kept. ``CAL_STATUS.STOPPED`` is set when
``BUSY`` was set in the clock of the reset, and cleared otherwise. The reset ends
once the histograms are clear.

A table soft reset that comes while ``BUSY`` is set stops the unit in the same
clock, exactly as the calibration soft reset does, and sets ``STOPPED``, so it
never leaves a mixed table. A write phase that it cuts short has written only the
inactive version, and the table reset then rewrites both versions with the
linear table and sets version 0. A host swap that was waiting behind the
calibration swap is dropped. In background mode the unit stays stopped until you
start it again. A table soft reset while ``BUSY`` is clear leaves the unit and its
registers unchanged.

Calibration source
^^^^^^^^^^^^^^^^^^

The calibration source is one asynchronous source fanned out to every channel's
macro, and ``cal_select`` switches a channel's macro to it. Bit ``c`` of
``cal_select`` is the OR of ``CAL_SELECT`` bit ``c`` and the unit's own
selection of channel ``c``. The switch creates transitions on the line that
belong to no edge, so the tags of a channel near and on the source do not reach
the stream. Let the capture cycle ``j`` of an edge accepted in sample ``k`` be
``k``, or ``k + 1`` for the second edge of a sample. Its tag goes to the
calibration unit only when bit ``c`` of ``cal_select`` was high in any cycle
from ``j - 5`` to ``j``. Such a tag counts as ACCEPTED (and MISSING) and takes
part in the per-channel order clamp, but passes no filter. It does not change
the gate level, the dead time, the divider or FILTERED, and it never reaches
the analysis lane or the queue. The channel's watermark keeps advancing, so the
merge is not held up. The unit discards every such tag outside an offset run.

Offset calibration
^^^^^^^^^^^^^^^^^^

An offset run starts in cycle ``b``, the first cycle in which the unit selects
the calibration source on every channel. It ends when every participating
channel has completed, and the selection is dropped. The participating channels
are those with ``CH_CTRL.ENABLE`` in force in cycle ``b``, except the reference
channel ``REFERENCE``. At the start ``CAL_OFFSET_MASK`` and every proposal are
cleared to 0. With no participating channel the run ends at once.

Only tags of the polarity ``CAL_CONFIG.FALLING`` with a capture cycle ``j`` of at
least ``b + SETTLE``, and below ``b + LIMIT`` when ``LIMIT`` is not 0, are used.
The raw time of a tag is its time minus its channel's offset. A tag of a
participating channel with capture cycle ``j`` pairs with the reference tag
whose capture cycle lies from ``j - 2`` to ``j + 2`` and whose raw time differs
from its own by at most 2,047 LSB. If two reference tags qualify, the one with
the earlier capture cycle is taken. A tag that finds no pair is not used. Each
pair gives the signed difference ``d = t - t_ref`` of the two tag times.

A channel completes with its ``2^M``-th pair, and later pairs are ignored. With
``D`` the sum of its ``d``, the mean is ``(D + 2^(M - 1)) >> M``, an arithmetic
shift rounded half up, or ``D`` itself for ``M = 0``. The proposed offset is the
channel's offset minus the mean, saturated to -32,768 and 32,767. It is stored
in the channel's ``CAL_PROPOSED`` register and the channel's bit in
``CAL_OFFSET_MASK`` is set. The run raises ``CAL_DONE`` when it ends, and with
``AUTO_LOAD`` set it then loads the proposals as LOAD_OFFSETS does. Pairs are
found on raw times, so the offsets in force do not matter, but the delays of the
channels must agree with the reference to within half a period. During an offset
run the calibration source must give edges of the calibrated polarity at least
four periods apart. Closer edges meet the dead time of capture, which can drop an
edge on one channel that another channel keeps or takes a sample later, and such
pairs carry a bias. The unit therefore leaves them out, see `Close tags`_. A
code-density run has no such limit, because calibration hits do not pass the
dead time.

A run that has not ended with the tags of capture cycle ``b + LIMIT - 1`` times
out as a code-density run does. The channels that completed keep their
proposals and mask bits, and the others that have not failed are marked in
``CAL_TIMEOUT_MASK``. A time-out never loads the proposals.

Close tags
^^^^^^^^^^

The unit checks the source rule on every channel of an offset run, the
reference included. Consider the tags of the calibrated polarity that a channel
gives from capture cycle ``b`` on, inside the settle and limit window or not. A
channel's tags come in time order. Such a tag is close when the previous or the
next of them on the same channel has a time less than 16,384 LSB (four periods)
away. Pairs are found as described above, close tags included. A pair is left out
when its channel tag or its reference tag is close: it is not summed and does not
count toward ``2^M``.

``CAL_CLOSE_COUNT`` counts the pairs left out, over every participating channel,
while their channel has neither completed nor failed. It is cleared at
OFFSET_START and saturates at 2^32 - 1. A channel fails when ``2^M`` of its
pairs have been left out before it completes. It then takes no more pairs and gets
no proposal, its bit in ``CAL_CLOSE_MASK`` is set, ``CAL_STATUS.CLOSE`` is set and
the ``CAL_ERROR`` interrupt is raised. The mask is cleared at OFFSET_START.

The run ends when every participating channel has completed or failed, and it
raises ``CAL_DONE`` then, after any ``CAL_ERROR``. ``AUTO_LOAD`` loads the
proposals only when no channel failed. LOAD_OFFSETS still loads those of the
channels that completed. The offsets in force are unchanged by a run with a
failed channel unless you load them.

The loaded values sit in the shadow registers until you write ``APPLY``, and
then follow the `Offset rule`_, so disable each channel you want to change.

Register access during a run
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every calibration register can be read and written during a run, and the unit
answers each access in the clock after it arrives. A write to the settings
acts from the next start. While the calibration soft reset runs, accesses wait
until it has ended. An access to an offset inside the range that is not in the
table above, or to ``CAL_PROPOSED`` of a channel not built, returns SLVERR.

The unit passes host table writes and swaps on to the channels. During a
calibration write phase (``CAL_STATUS.WRITING``) a host table or window write
to any channel waits, with its write response held, until the calibration swap
has been issued. Host swaps of the channel being written are held and passed on
in the clock after the calibration swap, each taking effect, so an odd number of
them makes the old table active again. A soft reset that cuts the write phase
short drops them. Host swaps of other channels pass at once. A host write to a
channel before its write phase begins lands in the inactive version and is
overwritten by the calibration.

Measurement
~~~~~~~~~~~

The measurement unit has eight contexts. Each context takes the events of up to
three roles from the analysis bus, pairs them by the rules of its mode on
corrected time, and accumulates the results of one run. Context ``c`` has its
registers at ``0x01000 + 0x100 * c``.

Roles and modes
^^^^^^^^^^^^^^^

A context has three roles: start, stop and ready. Each role selects a channel
and an edge in its source register (``CTX_START_SOURCE``,
``CTX_STOP_SOURCE``, ``CTX_READY_SOURCE``). An event of a role is a tag on the
analysis bus from the role's channel with the role's edge. One tag can be an
event of several roles, and of several contexts. ``CTX_MODE`` selects the mode
and the roles that it uses:

======  ================  =============================  ==========================================
Value   Mode              Roles                          Result
======  ================  =============================  ==========================================
0       INTERVAL          start, stop                    Time from a start to the stop that pairs with it
1       ARMED_INTERVAL    start, stop, ready             As INTERVAL, with a start counted only once armed
2       PULSE_WIDTH       start                          Time from a start edge to the next opposite edge
3       PERIOD            start                          Time between consecutive start events
4       FREQUENCY         start                          Time of ``M`` consecutive periods
5       TOTALIZE_LEVEL    start, ready (gate)            Start events while the gate level is open
6       TOTALIZE_WINDOW   start, ready (trigger)         Start events in a time window after a trigger
7       reserved          none                           No result
======  ================  =============================  ==========================================

In PULSE_WIDTH the stop role is the start channel with the opposite edge, and
``CTX_STOP_SOURCE`` is not used. In TOTALIZE_LEVEL the ready role takes both
edges of its channel: its selected edge opens the gate and the opposite edge
closes it. A role that the mode does not use takes no events.

Event order
^^^^^^^^^^^

A context applies its rules to its events one at a time in order of corrected
time (the tag time), whatever order the lanes deliver them in. Times are
compared as in `Time format and records`_. Events with equal times are taken in
this order:

1. control events of the context: a window end, then a run start or host stop
   (see below)
2. stop events
3. ready events (also gate and trigger events)
4. start events

Two events of the same role with equal times are taken in bus order (they come
from one channel, whose lane keeps its order). An edge that is an event of
several roles is therefore first a stop, then a ready and then a start. In
particular an edge selected as both start and stop first ends the interval that
an earlier start began, then begins the next one.

The context holds every event until ``bus_horizon`` has passed its time (see
`Analysis bus`_) and only then decides, so the order above is exact for any
arrival order that the bus allows.

Pairing rules
^^^^^^^^^^^^^

Each mode keeps a little state between events. The state is cleared at the
start of every run. ``D`` below is the raw result: a 58-bit difference taken
modulo 2^58 as an unsigned number, or a count. Because events are taken in time
order, a difference is the true distance for events less than 2^57 LSB apart.

INTERVAL
   A start event records its time as the pending start and replaces any pending
   start, so a second start before a stop restarts the interval. A stop event
   with a pending start gives ``D = stop - start`` and clears the pending start.
   A stop event without a pending start is ignored. A start and a stop with equal
   times on different channels therefore give no result from each other, and a
   stop at the same time as a start pairs with the earlier pending start.

ARMED_INTERVAL
   The context is disarmed, armed or started. A ready event arms a disarmed
   context and is ignored otherwise, so several readies arm once. A start event
   is ignored while disarmed. While armed or started it records its time as the
   pending start (replacing an earlier one) and the context is started. A stop
   event while started gives ``D = stop - start`` and disarms the context. Stops
   while disarmed or armed are ignored. After each result a new ready is needed.
   By the event order a start at the same time as the ready that arms counts,
   and a stop at the same time as that ready does not.

PULSE_WIDTH
   As INTERVAL, with the stop role on the start channel and the opposite edge.
   With a rising start edge it measures the high time of the input.

PERIOD
   Each start event gives ``D = t - t_prev`` where ``t_prev`` is the time of the
   previous start event of the run. The first start event of a run only records
   its time.

FREQUENCY
   The first start event of a run opens a group at its time ``t_0``. Every later
   start event adds one period to the group. The ``M``-th one, at time ``t``,
   gives ``D = t - t_0`` and opens the next group at ``t``. ``M`` is
   ``CTX_PERIODS`` (a value of 0 is taken as 1), and you divide ``M`` by the mean
   result to get the frequency. With ``M = 1`` the mode equals PERIOD.

TOTALIZE_LEVEL
   The gate is closed at the start of a run. An opening edge of the ready
   channel opens a closed gate and sets the count to 0, and is ignored while the
   gate is open. A closing edge closes an open gate and gives ``D = count``, and
   is ignored while the gate is closed. A start event while the gate is open adds
   one to the count. By the event order a start at the time of the opening edge
   is counted and one at the time of the closing edge is not. The first gate of a
   run opens only at an opening edge inside the run, even if the gate channel's
   level is already open.

TOTALIZE_WINDOW
   A trigger (ready event) while the window is closed opens it at its time
   ``t_0`` and sets the count to 0. Triggers while the window is open are
   ignored. The window closes with a control event at ``t_0 + W``, where ``W`` is
   ``CTX_WINDOW`` in LSB (a value of 0 is taken as 1), and gives ``D = count``.
   A start event while the window is open adds one to the count, so the window
   counts start events with ``t_0 <= t < t_0 + W``. A trigger at exactly
   ``t_0 + W`` opens the next window.

The count of a gate or window saturates at 2^48 - 1.

Results
^^^^^^^

A raw result becomes the result

    r = D - OFFSET

where ``OFFSET`` is the signed 48-bit value of ``CTX_OFFSET_LO`` and
``CTX_OFFSET_HI`` (use it to remove a known cable or path delay, or leave it at
0). A result is accepted when ``-2^47 <= r <= 2^47 - 1``, so every accepted
result is a signed 48-bit value. A result outside that range is not
accumulated, does not count towards ``N``, and is counted in
``CTX_OVERRANGE``. The mode's state changes as if it had been accepted (an
interval stop still clears its pending start).

Runs and accumulation
^^^^^^^^^^^^^^^^^^^^^

A run accumulates the accepted results exactly: their number ``count``, their
sum (72 bits, signed), the sum of their squares (120 bits, unsigned), and their
minimum and maximum. A run ends at ``N`` accepted results, where ``N`` is
``CTX_COUNT_LIMIT`` (1 to 2^24; a value of 0 or above 2^24 is taken as 2^24),
or when you stop it. With at most 2^24 results of magnitude at most 2^47 the
sum lies within -2^71 and 2^71 - 2^24 and the sum of squares is at most 2^118, so
neither can exceed its width and nothing is ever rounded or saturated.

A write of 1 to ``CTX_CONTROL.START`` starts a run when the context is not
running. The context copies its mode, sources, ``N``, ``M``, ``W`` and
``OFFSET`` at that moment, so writes to them during a run take effect at the
next start. The run begins with a control event at its start time, which is
``bus_horizon`` of clock ``n - 1`` plus 21 * 4096 LSB (21 clocks) for a write
accepted at edge ``n``, so that every event of the run arrives after the
write. The start time is recorded in ``SNAP_START``. The run takes exactly the
events at or after its start time. By the event order an event at the start
time itself belongs to the run. A ``START`` while a run is in progress is
ignored.

The run ends at the event that gives its ``N``-th accepted result, and that
event's time is recorded as the run's end time. A write of 1 to
``CTX_CONTROL.STOP`` while the run is in progress ends it with a control event
at the horizon that the context has reached when the write takes effect (a
``bus_horizon`` value of a few clocks before), and that time is the end time. A
window that ends at the end time itself still gives its result. A run stopped by
you keeps every result accepted from events before its end time (an event at the
end time itself is not in the run). These are the first ``count`` results of the
run. The run then discards its pending state (a pending start, an open gate or
window, a partial frequency group). A stop written before the run's start time
has passed ends the run at its start time, with no result. ``STOP`` when no run
is in progress is ignored.

A channel that is disabled in mid-run, or emptied by a channel soft reset,
only stops delivering events. The run goes on with the events it has, keeps
any pending start, and ends at ``N`` results or when you stop it.

Snapshot
^^^^^^^^

When a run ends, the context copies its count, sums, minimum, maximum, start and
end times and status into the snapshot registers, sets ``CTX_STATUS.DONE``,
clears ``CTX_STATUS.RUNNING`` and raises the ``MEASURE`` interrupt. This
happens within 32 clocks of the end event passing the horizon. A run that
reaches ``N`` while your stop is still waiting for the horizon ends by the
limit, and the stop is dropped. The snapshot registers change only at the end of a run, so
you read a consistent snapshot by waiting for ``DONE`` (or the interrupt),
reading the snapshot registers in any order, and only then starting the next
run. ``SNAP_STATUS.SEQUENCE`` counts the snapshots since reset and lets you
check that no run ended between two reads. A run without an accepted result has
count and sums of 0, minimum ``2^47 - 1`` and maximum ``-2^47``.

Throughput and loss
^^^^^^^^^^^^^^^^^^^

Every context takes every event of its roles at the full input rate of their
channels, and its accumulator takes one result per clock, so a result is never
refused. Each context handles one event per clock in time order. A role other
than the TOTALIZE_LEVEL gate carries one edge polarity of one channel, at most
one event every three clocks on average, and the gate carries at most two
every three. The roles of one mode therefore bring at most one event per clock
on average. Each role holds up to 16 events waiting for the horizon, which
covers bursts at the capture limit on every role at once.

An event that arrives at a full role buffer is dropped. While the context is
running it is counted in ``CTX_LOST``, and ``CTX_STATUS.LOST`` is set for the
run. This does not happen within the capture limits above.

Soft reset and counter load
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The analysis soft reset stops every run without a snapshot, empties the role
buffers, and clears the mode state, the accumulators, the snapshots, the status
and the counters of every context. The configuration registers (mode, sources,
``N``, ``M``, ``W`` and ``OFFSET``) are kept. It takes at most 32 clocks, and
register accesses to the unit wait until it has finished. After a coarse
counter load the horizon jumps, so a load is refused while a context is
running (see `Coarse counter`_).

Registers
^^^^^^^^^

The unit answers every register access within 8 clocks (outside a soft reset).
Reads and writes of offsets not listed below return SLVERR. Writes to
read-only registers are ignored with OKAY. The snapshot registers and
``CTX_STATUS`` are cleared by ``rst_n`` and the analysis soft reset.
Configuration registers are cleared by ``rst_n`` only.

==========  ======================  ======  ======  ==========================================================
Offset      Name                    Access  Reset   Fields
==========  ======================  ======  ======  ==========================================================
0x00        CTX_CONTROL             WO      \-      0 START, 1 STOP
0x04        CTX_MODE                RW      0       2:0 mode
0x08        CTX_START_SOURCE        RW      0       3:0 channel, 8 edge (0 rising, 1 falling)
0x0C        CTX_STOP_SOURCE         RW      0       As above
0x10        CTX_READY_SOURCE        RW      0       As above (opening edge of a gate, edge of a trigger)
0x14        CTX_COUNT_LIMIT         RW      0       24:0 ``N``
0x18        CTX_PERIODS             RW      0       23:0 ``M``
0x1C        CTX_WINDOW_LO           RW      0       ``W`` bits 31:0
0x20        CTX_WINDOW_HI           RW      0       15:0 ``W`` bits 47:32
0x24        CTX_OFFSET_LO           RW      0       ``OFFSET`` bits 31:0
0x28        CTX_OFFSET_HI           RW      0       15:0 ``OFFSET`` bits 47:32 (read back sign-extended)
0x30        CTX_STATUS              RO      0       0 RUNNING, 1 DONE, 2 LIMIT, 3 HOST, 4 LOST, 5 OVERRANGE
0x34        CTX_LIVE_COUNT          RO      0       24:0 accepted results of the run so far
0x38        CTX_LOST                RO      0       Events dropped at a full role buffer in the run, saturating
0x3C        CTX_OVERRANGE           RO      0       Results out of range in the run, saturating
0x40        SNAP_STATUS             RO      0       2 LIMIT, 3 HOST, 4 LOST, 5 OVERRANGE, 31:16 SEQUENCE
0x44        SNAP_COUNT              RO      0       24:0 count
0x48        SNAP_SUM_0              RO      0       Sum bits 31:0
0x4C        SNAP_SUM_1              RO      0       Sum bits 63:32
0x50        SNAP_SUM_2              RO      0       Sum bits 71:64, sign-extended to 32 bits
0x54        SNAP_SQUARES_0          RO      0       Sum of squares bits 31:0
0x58        SNAP_SQUARES_1          RO      0       Bits 63:32
0x5C        SNAP_SQUARES_2          RO      0       Bits 95:64
0x60        SNAP_SQUARES_3          RO      0       23:0 bits 119:96
0x64        SNAP_MIN_LO             RO      0       Minimum bits 31:0
0x68        SNAP_MIN_HI             RO      0       Minimum bits 47:32, sign-extended to 32 bits
0x6C        SNAP_MAX_LO             RO      0       Maximum bits 31:0
0x70        SNAP_MAX_HI             RO      0       Maximum bits 47:32, sign-extended to 32 bits
0x74        SNAP_START_LO           RO      0       Start time bits 31:0
0x78        SNAP_START_HI           RO      0       25:0 start time bits 57:32
0x7C        SNAP_END_LO             RO      0       End time bits 31:0
0x80        SNAP_END_HI             RO      0       25:0 end time bits 57:32
0x84        SNAP_LOST               RO      0       ``CTX_LOST`` at the end of the run
0x88        SNAP_OVERRANGE          RO      0       ``CTX_OVERRANGE`` at the end of the run
==========  ======================  ======  ======  ==========================================================

``CTX_STATUS.RUNNING`` is set from the ``START`` write until the snapshot is
taken. ``DONE`` is set with the snapshot and cleared by the next ``START``.
``LIMIT`` and ``HOST`` tell how the last run ended. ``LOST`` and ``OVERRANGE``
are set when ``CTX_LOST`` or ``CTX_OVERRANGE`` is not 0. ``START`` clears
``CTX_LIVE_COUNT``, ``CTX_LOST``, ``CTX_OVERRANGE`` and the status bits other
than ``RUNNING``. A ``CTX_CONTROL`` write with both bits set is a ``START``
when no run is in progress and a ``STOP`` otherwise.

Histograms and coincidences
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The histogram and coincidence unit (``hl_hst``) has ``HST_BANKS`` histogram
banks of ``BINS`` = 16,384 bins of 32 bits and sixteen coincidence counters,
and it reads the analysis bus. The build with ``HAS_HST = 0`` leaves the unit
out, and its register and bin ranges then return SLVERR.

The unit relies on the two horizon guarantees of the analysis bus, on
``bus_horizon`` advancing by 4096 every clock, and on the times of each lane
never decreasing (a channel's tags are in time order and its lane delay is
constant while it is enabled). It decides an event only once ``bus_horizon``
has passed the event's time, so its results do not depend on the order in
which the lanes deliver events. Times are compared as in `Time format and
records`_.

Run intervals
^^^^^^^^^^^^^

Each bank and the set of coincidence counters have their own run interval. A
register write that sets ``RUN`` opens the interval at ``OPEN``, which is
``bus_horizon`` of clock ``n + 2`` plus 32,768 (eight clocks of 4096 LSB, at
least the four clocks of the second guarantee in `Analysis bus`_) for a write
accepted at edge ``n``. For a request that waits for the analysis soft reset,
the clock is instead the last clock of the wait. A write that clears ``RUN``
closes the interval at ``CLOSE``, found the same way from that write. Because
of the added clocks, every event of the interval reaches the bus after the
request that opened it. The interval takes exactly the events with
``OPEN <= time < CLOSE`` and ignores every other event. ``OPEN`` and ``CLOSE``
can be read back. After the close the unit finishes the events of the
interval, and ``BUSY`` stays set until it has.

Histogram banks
^^^^^^^^^^^^^^^

A bank takes the edges of polarity ``START_FALLING`` (0 rising, 1 falling) on
channel ``START_CHANNEL`` as starts, and the edges of the polarities selected by
``STOP_RISING`` and ``STOP_FALLING`` on the channels of ``STOP_MASK`` as stops.
One edge can be both a start and a stop. A ``START_CHANNEL`` of ``CHANNELS``
or above gives no starts.

A stop is binned against the latest start at or before it, in this order of the
bank's events:

1. Events are ordered by time.
2. At equal times a start comes before a stop of another channel, so the stop
   is binned against it with a difference of 0.
3. Events of the start channel keep their order on the bus. An edge that is
   both a start and a stop is a stop first: it is binned against the start
   before it and then becomes the new start.

A stop with no start before it in the interval is counted in ``NO_START`` and
not binned. Otherwise, with the start at time ``S`` and the stop at time ``P``,
the bin is found in three steps:

=======  ==============================  ==========================================
Step     Value                           Width
=======  ==============================  ==========================================
``d``    ``(P - S) mod 2^58``            58 bits, unsigned
``e``    ``d - OFFSET``                  59 bits, signed, ``OFFSET`` zero-extended
``q``    ``e >> SHIFT``                  58 bits, unsigned, only when ``e >= 0``
=======  ==============================  ==========================================

``d`` is the true interval for a start less than 2^58 LSB (about 40 hours)
before its stop. The stop then ends in exactly one of these results:

==============  ==========================================================
Result          Condition and effect
==============  ==========================================================
UNDERFLOW       ``e < 0``, no bin changes
OVERFLOW        ``q >= BINS``, no bin changes
SATURATED       Bin ``q`` holds 2^32 - 1 and keeps that value
HITS            Otherwise bin ``q`` is incremented
==============  ==========================================================

Each result has its own counter, so after a run the counters add up to the
stops of the interval that were not lost or counted in ``NO_START``.

A bank bins one stop per clock, including a run of hits on one bin in every
clock. It holds stops in a buffer of eight per channel and the events of the
start channel in a buffer of sixteen, where they wait until the horizon has
passed them. A stop that finds its buffer full is counted in ``LOST`` and not
binned. A start that finds its buffer full is dropped, and every later stop
that is binned against the last kept start before it is counted in ``LOST``
instead, because it might belong to the dropped start. Such a stop is counted
in ``LOST`` only, even when it has no start. Bins and counters are exact while
``LOST`` is 0. Nothing is lost while no channel delivers two
events within 8192 LSB of each other and the bank's stops, taken in time order,
are at least 4096 LSB apart. The buffers absorb short bursts beyond that.

Settings and clearing
^^^^^^^^^^^^^^^^^^^^^

A bank is idle when ``RUN``, ``BUSY`` and ``CLEARING`` are all 0. A write to
``HB_CTRL`` of an idle bank takes every field, and the settings hold for the
interval that the same write opens. While ``RUN`` is set, a write to
``HB_CTRL`` changes only ``RUN``. While the bank is busy or clearing, writes to
``HB_CTRL`` are ignored, and ``HB_STOP_MASK`` and ``HB_OFFSET`` are written only
while the bank is idle. Ignored writes answer OKAY.

A write of 1 to ``HB_COMMAND.CLEAR`` of an idle bank starts the clear engine.
It zeroes the bank's counters, ``OPEN`` and ``CLOSE`` at once, then writes zero
into two bins per clock, ``BINS / 2`` clocks in all, with ``CLEARING`` set from
the clock after the request for exactly those clocks. A clear of a bank that is
not idle is ignored. A clearing bank takes no hits, because a write that sets
``RUN`` is ignored until the clear has finished. At the end of the clear
``HISTOGRAM`` is raised. After ``rst_n`` every bank clears its bins the same
way, with ``CLEARING`` set in the first ``BINS / 2`` clocks after reset (edges
0 to ``BINS / 2 - 1``), and without raising ``HISTOGRAM``.

The host reads bin ``i`` of bank ``b`` at ``0x40000 + 0x10000 * b + 4 * i``. A
read of an idle bank returns the bin. A read of a bank that is running, busy or
clearing returns SLVERR with data 0, and so do every write to the bin range and
every access to a bank of ``HST_BANKS`` or above or a bin of ``BINS`` or above.

Coincidence counters
^^^^^^^^^^^^^^^^^^^^

Counter ``c`` takes the edges of the polarities selected by its ``RISING`` and
``FALLING`` bits on the channels of its ``MASK``. All counters share one window
``W`` in LSB and one run interval. The rule is applied to the events of the
interval one at a time in this order: by time, then by channel number, then
(within one channel) by bus order.

Each counter keeps a used point, which lies before the first event when the
interval opens. An edge ``e`` of the counter at time ``T`` completes a
coincidence when every channel of the mask has an edge of the counter after the
used point, at or before ``e`` in the order, with a time of at least ``T - W``.
The counter then counts one and moves its used point to ``e``: that edge and
every earlier edge are used for this counter. In effect each channel of the mask
contributes its latest unused edge, and all of these lie within ``W`` of each
other, because none is later than ``T``. A mask with one channel counts every
edge of the counter, and an empty mask counts nothing. The counters are
independent, so one edge can be used by several counters.

The counters hold the edges of each channel in a buffer of eight until the
horizon has passed them. An edge of a channel in any counter's mask that finds
the buffer full is counted in ``CO_LOST`` and is seen by no counter. Counts are
exact while ``CO_LOST`` is 0, and nothing is lost while no channel delivers two
events within 8192 LSB of each other.

Histogram registers
^^^^^^^^^^^^^^^^^^^

Bank ``b`` has a block of 0x100 bytes at ``0x02000 + 0x100 * b``. The blocks of
banks ``HST_BANKS`` and above and the unmapped offsets of the range return
SLVERR.

==========  ===================  ======  ======  ==========================================================
Offset      Name                 Access  Reset   Fields
==========  ===================  ======  ======  ==========================================================
0x00        HB_CTRL              RW      0       0 RUN, 1 START_FALLING, 2 STOP_RISING, 3 STOP_FALLING,
                                                 7:4 START_CHANNEL, 13:8 SHIFT
0x04        HB_STOP_MASK         RW      0       CHANNELS-1:0 stop channels
0x08        HB_OFFSET            RW      0       31:0 unsigned offset in LSB
0x0C        HB_COMMAND           WO      \-      0 CLEAR
0x10        HB_STATUS            RO      0       0 RUN, 1 BUSY, 2 CLEARING
0x18        HB_OPEN_LO/HI        RO      0       ``OPEN``, 58 bits
0x20        HB_CLOSE_LO/HI       RO      0       ``CLOSE``, 58 bits
0x28        HB_HITS_LO/HI        RO      0       Stops binned
0x30        HB_UNDERFLOW_LO/HI   RO      0       Stops with ``e < 0``
0x38        HB_OVERFLOW_LO/HI    RO      0       Stops with ``q >= BINS``
0x40        HB_SATURATED_LO/HI   RO      0       Stops on a saturated bin
0x48        HB_LOST_LO/HI        RO      0       Stops lost
0x50        HB_NO_START_LO/HI    RO      0       Stops with no start before them
==========  ===================  ======  ======  ==========================================================

The coincidence registers start at 0x02800.

==================  ===================  ======  ======  ==================================================
Address             Name                 Access  Reset   Fields
==================  ===================  ======  ======  ==================================================
0x02800             CO_CTRL              RW      0       0 RUN
0x02804             CO_WINDOW            RW      0       15:0 window ``W`` in LSB
0x02808             CO_COMMAND           WO      \-      0 CLEAR
0x0280C             CO_STATUS            RO      0       0 RUN, 1 BUSY
0x02810             CO_OPEN_LO/HI        RO      0       ``OPEN``, 58 bits
0x02818             CO_CLOSE_LO/HI       RO      0       ``CLOSE``, 58 bits
0x02820             CO_LOST_LO/HI        RO      0       Edges lost at a full buffer
0x02880 + 4 * c     CO_MASK              RW      0       CHANNELS-1:0 MASK, 16 RISING, 17 FALLING
0x02900 + 8 * c     CO_COUNT_LO/HI       RO      0       Coincidences of counter ``c``
==================  ===================  ======  ======  ==================================================

``CO_WINDOW`` and ``CO_MASK`` are written only while ``RUN`` and ``BUSY`` are
0, and a write that sets ``RUN`` while ``BUSY`` is set is ignored.
``CO_COMMAND.CLEAR`` zeroes every coincidence counter, ``CO_LOST``, ``OPEN``
and ``CLOSE`` at once, and is ignored while ``RUN`` or ``BUSY`` is set.

Counters are 48 bits and start from 0. They are zeroed by ``rst_n``, by the
analysis soft reset and by the clear commands above. The unit keeps its own
snapshot register, which follows `Wide counters`_ for every ``_LO``/``_HI`` pair
of the unit (``OPEN`` and ``CLOSE`` included) and is separate from the snapshot
register of the global and channel counters. Bin reads do not touch it.

``HISTOGRAM`` (interrupt bit 12) is raised when a bank's clear command has
finished, and when a bank or the coincidence counters become idle after their
interval closed. You read the status registers to find out which.

The analysis soft reset closes every interval at once, discards every buffered
event and every hit in flight, zeroes every counter, ``OPEN``, ``CLOSE``, the
snapshot register and the bins of every bank, and keeps the other settings.
``RUN`` reads 0 afterwards. ``reset_busy`` rises in the clock after the
``soft_reset`` pulse and stays high for ``BINS / 2`` clocks, while the banks
clear in parallel. A register request that arrives meanwhile is answered after
the reset. Every other request is answered within 64 clocks. A counter load
moves the horizon, so a load is refused while a bank or the coincidence
counters are running or busy (see `Coarse counter`_).

Wander
~~~~~~

The wander unit measures the time error (TE) of a tested channel against a
reference channel once per sampling interval tau0 and keeps the statistics that
the host needs for TIE, MTIE and TDEV. The quantities follow the definitions in
the reference document "FPGA-based time counters with a wander measurement mode",
section V, "Wander measurement": TE is the delay from a reference edge to the
following tested edge, a TIE sample is the difference of two successive TE
samples, and MTIE over an observation interval of ``n`` sampling intervals is the
largest peak-to-peak TE over every such interval. The unit is present when
``HAS_WND = 1``. In the build with ``HAS_WND = 0`` every access to 0x03000 to
0x030FF returns SLVERR and ``BUILD_ID`` bit 9 is 0.

Runs and ticks
^^^^^^^^^^^^^^

A run starts when a write sets ``WND_CTRL.ENABLE`` while it is clear. The unit
then latches the channel and edge fields of ``WND_CTRL``, tau0 from
``WND_TAU0`` and the nominal period ``P`` from ``WND_PERIOD``, clears every
result, and sets the start count

    ``START = (c + 64) mod 2^46``

where ``c`` is the coarse count of sample ``n + 4`` for a write accepted at edge
``n``. ``WND_START`` reads ``START``. Tick ``i`` (from 0)
is at the corrected time

    ``T_i = ((START + i * tau0) * 4096) mod 2^58``

and window ``i`` is the half-open interval ``[T_i, T_{i+1})``. The 64 clocks of
lead exceed the lag of ``bus_horizon`` behind the coarse count plus the four
clocks of the second guarantee in `Analysis bus`_, so every event that was on
the analysis bus before the run started is before ``T_0``. A write that clears
``ENABLE`` ends the run. The window in progress is dropped without a count, and
a sample already handed to the engine is finished. A start drops a sample of the
previous run that the engine still holds, because the start clears every result
anyway. Writing ``ENABLE`` while it is set does nothing. A counter load would
move the ticks of a running run, so a load is refused while ``WND_STATUS`` is
not 0 (see `Coarse counter`_).

Time comparisons use the rule of `Time format and records`_: time ``a`` is at or
after time ``b`` when the 58-bit difference ``a - b`` has its top bit clear.

tau0 is ``WND_TAU0.COUNT`` clocks, or a preset selected by ``WND_TAU0.PRESET``:

======  =============  ============
PRESET  tau0           Clocks
======  =============  ============
0       COUNT          COUNT
1       1 ms           480,000
2       2 ms           960,000
3       5 ms           2,400,000
4       10 ms          4,800,000
5       20 ms          9,600,000
6       1/30 s         16,000,000
7       COUNT          COUNT
======  =============  ============

``COUNT`` is 24 bits. A value below the minimum tau0 of 8,192 clocks is
written as 8,192. The minimum covers the engine's worst case, see
`Engine timing`_.

TE samples
^^^^^^^^^^

The reference events are the analysis-bus events of channel
``WND_CTRL.REFERENCE`` whose polarity (``bus_falling``) equals
``WND_CTRL.REFERENCE_FALLING``. The tested events are those of channel
``WND_CTRL.TESTED`` with polarity ``WND_CTRL.TESTED_FALLING``. The two roles may
name the same channel. For window ``i``:

* ``R_i`` is the earliest reference event time with ``T_i <= t < T_{i+1}``.
* ``D_i`` is the earliest tested event time with ``R_i <= t < T_{i+1}``. An event
  that is both the reference and the tested event counts for both.

If both exist, the window gives a valid sample with the raw TE
``r = D_i - R_i``, an unsigned value below ``tau0 * 4096 < 2^36`` LSB.
Otherwise the window is missing. A missing window is counted in
``WND_MISSING`` and is otherwise skipped entirely: it changes no other result,
no deque and no prefix sum, and the next valid sample follows the previous valid
sample as if the missing window had not been there. ``k`` numbers the valid
samples of a run from 0 and ``N`` is their count (``WND_SAMPLES``).

Unwrap
^^^^^^

The raw TE wraps by one tested period whenever the phase between the two signals
drifts past a tested edge. The unit removes these steps with ``P`` (32 bits, in
LSB) and ``H = P >> 1``, and it keeps the unwrapped TE ``x_k`` as a 48-bit two's
complement value:

* ``x_0 = r_0``.
* For ``k >= 1``, ``e_k = r_k - r_{k-1}`` (exact, signed). If ``e_k < -H`` then
  ``P`` is added to ``e_k``, else if ``e_k >= P - H`` then ``P`` is subtracted
  from it. At most one correction is made.
  ``x_k = (x_{k-1} + e_k)`` modulo 2^48, read as two's complement.

The corrected step ``e_k`` is TIE sample ``k`` and lies within
``(-2^36 - 2^32, 2^36 + 2^32)``. With ``P = 0`` the TE is not unwrapped. When the
tested edges come at the period ``P`` and ``P`` is set to it, every corrected
step lies in ``[-H, P - H)``. A TE that leaves ``[-2^47, 2^47)`` (71.6 s) wraps,
and the statistics then no longer describe the signal.

Statistics
^^^^^^^^^^

For ``n`` in 1, 2, 5, 10, 20, 50, 100, 200, 500 and 1,000 (index ``j`` = 0 to 9
in ``WND_SELECT``) the unit keeps these results, all exact integers:

===================  ==========  ====================================================
Result               Width       Value after ``N`` valid samples
===================  ==========  ====================================================
``SAMPLES``          40          ``N``
``MISSING``          40          Missing windows
``TE``               48 signed   ``x_{N-1}`` (0 while ``N = 0``)
``TIE_SUM``          64 signed   Sum of ``e_k`` for ``k`` = 1 to ``N - 1``
``TIE_SQUARES``      128         Sum of ``e_k^2`` for ``k`` = 1 to ``N - 1``
``MTIE(n)``          48          See below, 0 while ``N <= n``
``TDEV_COUNT(n)``    40          ``N - 3n + 1`` when ``N >= 3n``, else 0
``TDEV_SUM(n)``      160         See below
===================  ==========  ====================================================

``MTIE(n)`` is the largest ``max - min`` of ``x`` over every window of ``n + 1``
consecutive valid samples ``x_{k-n}`` to ``x_k`` seen in the run, as a 48-bit
unsigned difference. The unit keeps it exactly with a monotonic maximum deque and
a monotonic minimum deque per ``n`` over the last ``n + 1`` samples, so the host
divides nothing and searches nothing.

The TDEV sums use the prefix sums ``X_0 = 0`` and
``X_{k+1} = (X_k + x_k) mod 2^64``, kept in a 4,096-entry ring. For every ``k``
from 0 with ``k + 3n <= N``,

    ``d_k = X_{k+3n} - 3 X_{k+2n} + 3 X_{k+n} - X_k``

which equals ``sum(x_{k..k+n-1}) - 2 sum(x_{k+n..k+2n-1}) + sum(x_{k+2n..k+3n-1})``.
Because ``|x| <= 2^47`` and ``n <= 1000``, ``|d_k| < 2^59`` and the 64-bit
arithmetic is exact. ``TDEV_SUM(n)`` is the sum of ``d_k^2`` and
``TDEV_COUNT(n)`` the number of terms. The host computes

    ``TDEV(n * tau0)^2 = TDEV_SUM(n) / (6 * n^2 * TDEV_COUNT(n))``

in LSB squared, and the rms TIE from ``TIE_SUM``, ``TIE_SQUARES`` and ``N - 1``.
No result wraps within 2^40 valid samples (over 200 days at the minimum
tau0), which bounds the length of a run.

Engine timing
^^^^^^^^^^^^^

A window closes when ``bus_horizon`` has passed ``T_{i+1}`` and the last tested
event before it has been seen, a few tens of clocks after the tick. Its sample
is then handed to a sequential engine, which updates the ring, the TIE sums and,
for each ``n`` in turn, both deques, ``MTIE(n)`` and ``TDEV_SUM(n)``, with one
16 x 16 multiplier and one deque RAM. The engine needs at most ``1,000 + 3 p``
clocks per sample, where ``p`` is the number of entries that the sample removes
from the backs of the twenty deques, three clocks each. ``p`` is at most 1,908
(``n + 2`` per ``n``, because one sample can empty only one deque of a pair), so
the engine always finishes within 6,724 clocks, inside the minimum tau0 of 8,192
clocks.

Snapshots
^^^^^^^^^

Every result register reads a snapshot, never the live results. Write 1 to
``WND_SNAPSHOT`` to take one: ``WND_STATUS.SNAPSHOT_BUSY`` is set, and at the
first clock in which the engine holds no sample every result is copied at once,
``SNAPSHOT_BUSY`` clears and the ``WANDER`` interrupt cause is raised (a one-clock
pulse on ``irq_event``). A snapshot therefore always holds the results after a
whole number of windows, ``SAMPLES + MISSING`` of them. It keeps its contents
until the next snapshot or an analysis soft reset, and a new run does not clear
it. A snapshot request while one is busy is merged with it. The per-``n``
registers show the ``n`` selected by ``WND_SELECT``, and you can change the
selection between reads without taking a new snapshot.

Soft reset and register port
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The analysis soft reset ends the run (``WND_CTRL.ENABLE`` reads 0 afterwards),
drops the window in progress and the engine's work, and clears the live results,
the snapshot, ``WND_START`` and ``SNAPSHOT_BUSY``. The other fields of
``WND_CTRL``, ``WND_TAU0``, ``WND_PERIOD`` and ``WND_SELECT`` are kept. It takes
4 clocks, and a register access that arrives meanwhile is answered after it.
Otherwise the unit answers every access within 4 clocks, well inside the 64
clocks that the unit register port allows. ``wstrb`` is honoured byte by byte,
writes to read-only registers are ignored with OKAY, and ``WND_SNAPSHOT``
reads 0. An access to an offset beyond 0x74 returns SLVERR.

Wander registers
^^^^^^^^^^^^^^^^

The registers are at 0x03000 plus the offset. "Snap" marks the snapshot
registers. A 40-bit or wider value is split into 32-bit words, lowest first, and
the top word holds the remaining bits with zero (or sign, for signed values)
above them.

======  =================  ======  ==========  ==================================================
Offset  Name               Access  Reset       Fields
======  =================  ======  ==========  ==================================================
0x00    WND_CTRL           RW      0           0 ENABLE, 7:4 TESTED, 8 TESTED_FALLING,
                                               15:12 REFERENCE, 16 REFERENCE_FALLING
0x04    WND_TAU0           RW      0x01075300  23:0 COUNT (at least 8,192), 26:24 PRESET
0x08    WND_PERIOD         RW      0           31:0 nominal period ``P`` in LSB, 0 off
0x0C    WND_SNAPSHOT       WO      \-          0: take a snapshot
0x10    WND_STATUS         RO      0           0 RUNNING, 1 SNAPSHOT_BUSY, 2 ENGINE_BUSY
0x14    WND_START_LO       RO      0           ``START`` bits 31:0
0x18    WND_START_HI       RO      0           13:0 ``START`` bits 45:32
0x1C    WND_SELECT         RW      0           3:0 index ``j`` of ``n`` for the per-``n`` registers
0x20    WND_SAMPLES_LO/HI  RO      0           Snap, ``SAMPLES`` (40 bits)
0x28    WND_MISSING_LO/HI  RO      0           Snap, ``MISSING`` (40 bits)
0x30    WND_TE_LO/HI       RO      0           Snap, ``TE`` (48 bits, signed)
0x38    WND_TIE_SUM_LO/HI  RO      0           Snap, ``TIE_SUM`` (64 bits, signed)
0x40    WND_TIE_SQUARES_0  RO      0           Snap, ``TIE_SQUARES`` in four words,
                                               0x40 to 0x4C
0x50    WND_N              RO      1           ``n`` of the selected index, 0 for ``j`` above 9
0x54    WND_MTIE_LO/HI     RO      0           Snap, ``MTIE(n)`` (48 bits)
0x5C    WND_TDEV_COUNT_LO  RO      0           Snap, ``TDEV_COUNT(n)`` (40 bits), HI at 0x60
0x64    WND_TDEV_SUM_0     RO      0           Snap, ``TDEV_SUM(n)`` in five words, 0x64 to 0x74
======  =================  ======  ==========  ==================================================

The per-``n`` registers read 0 when ``WND_SELECT`` is above 9. ``RUNNING`` is
set from the write that starts a run until the write that ends it or a soft
reset. ``ENGINE_BUSY`` is set while the engine holds a sample.

Handloom-TDC microarchitecture
==============================

This document is the designers' view of the block: the units, the signals
between them and the pipeline timing they share. The externally visible
behaviour is in the Handloom-TDC interface specification, which decides
wherever the two disagree.

Structure
---------

``hl_tdc`` contains one ``hl_reg``, one ``hl_crs``, one ``hl_channel`` per
channel, one ``hl_mrg`` and one ``hl_dma``, which contains the stream encoder
``hl_cmp``. ``hl_channel`` contains the channel pipeline ``hl_cap``, ``hl_fin``
and ``hl_chq``, which is identical for every channel. Nothing upstream of the queue in ``hl_chq`` ever stalls.

::

   tap_data --> hl_cap --> hl_fin --> hl_chq --(queue)--> hl_mrg --> hl_dma --> m_axi
                  ^          ^  ^        ^                  ^
                  |          |  +--------|------ hl_crs ----+ (rollover source)
                  +----------+-----------+------ hl_reg <-- s_axil

Cycles are named after the rising edge that starts them. Sample ``n`` is on
``tap_data`` in cycle ``n``.

Pipeline timing
---------------

The shared latencies are fixed in the common header and every unit meets them
exactly, padding with registers where it has slack.

=========================  =====  ===========================================================
Macro                      Value  Meaning
=========================  =====  ===========================================================
``HL_CAP_LATENCY``         7      A non-held edge of sample ``n`` is on the ``hl_cap`` output
                                  in cycle ``n + 7``, a held edge in cycle ``n + 8``
``HL_FIN_CHOICE_STAGE``    4      An edge on the ``hl_fin`` input in cycle ``x`` reaches the
                                  period choice in cycle ``x + 4``
``HL_FIN_LATENCY``         8      and leaves ``hl_fin`` as a tag in cycle ``x + 8``
``HL_WM_LAG``              32     Watermark lag in clocks, see `Watermarks`_
``HL_LOAD_DELAY``          3      ``load_valid`` in cycle ``x`` gives sample ``x + 3`` the count
=========================  =====  ===========================================================

``hl_crs`` drives ``choice_count`` with four 46-bit copies, copy ``i`` in bits
``46 * i`` up, where copy 0 in cycle ``m`` is the count of sample
``m - HL_CAP_LATENCY - HL_FIN_CHOICE_STAGE`` and copy ``i`` is the count of the
sample ``i`` earlier. A non-held edge takes copies 0 to 2 and a held edge copies
1 to 3 for the period choice.

Watermarks
----------

``hl_crs`` drives ``wm_base`` in cycle ``m`` as
``((count of sample m) - HL_WM_LAG) * 4096`` modulo 2^58. Each ``hl_chq`` adds
its channel's sign-extended active offset, registered, and presents the sum as
its watermark when its queue is empty. Any tag that has not yet reached the
queue comes from a sample taken less than ``HL_WM_LAG - 2`` clocks before, and
its time is at least ``(C - 2) * 4096 + 1 + offset``, so the watermark is a lower
bound of every later key. The rollover source presents ``wm_base`` too.

Stage plans
-----------

The tables give the register stages of the channel pipeline. Sample ``n`` is on
``tap_data`` in cycle ``n``, and a stage is named by the cycle in which its
register holds the sample or the edge.

======  ==========================================================================
Cycle   ``hl_cap``
======  ==========================================================================
n + 1   Taps, window and guard per line, version, ready, enable and token
n + 2   Filtered taps, the transition flag per line, and the effective window
        from the previous sample's transitions below the guard
n + 3   Transition vectors, window masks and the first encoder level (12 groups
        of 16), and the flag of a transition at or above ``W``
n + 4   Candidate and lowest code per line and polarity, and the per-line miss
n + 5   Acceptance and dead time, window misses per polarity, calibration hits
n + 6   Line contributions from sample ``n`` or ``n + 1``, substitution of
        missing lines
n + 7   Order key and compare, first edge on the outputs, second edge held
======  ==========================================================================

======  ==========================================================================
Cycle   ``hl_fin``, edge on its input in cycle ``x``
======  ==========================================================================
x       Table read address ``{version, code[7:2]}`` and the edge's offset
x + 1   Lane select or held entry, ``v - 4096 * late``, substitution
x + 2   Two pair sums, with the rounding constant in the second
x + 3   ``S + 2`` and ``A``
x + 4   Period choice from the count copies and the fraction
x + 5   Low 16 bits of the offset add, carry and sign registered
x + 6   Bits 36:16 adjusted by the carry and sign
x + 7   Bits 57:37 adjusted, tag on the outputs in cycle ``x + 8``
======  ==========================================================================

``hl_chq`` takes a tag from ``hl_fin`` into its input register and order clamp
(ACCEPTED, MISSING and MISS count here), runs edge select, gate and dead time in
the next stage, the divider and the stream enable in the one after, and decides
the queue write (drop, flag or tagless entry) in the fourth, which also drives
the analysis lane and ``token_out``. The RAM write follows, and a record can
reach ``queue_valid`` four clocks after its decision. An edge of sample ``k``
reaches the filter stage in cycle ``k + 17``, or ``k + 18`` when held, which
leaves nine clocks of margin under ``HL_WM_LAG``.

A record moves through ``hl_mrg`` in one clock per tree level plus one for the
input buffer, five or six clocks with seventeen inputs. Every node compares the
two presented keys as one subtract over ``{time, source}``, built from 16-bit
parts, and a second compare with the operands swapped drives only the pop
decisions, so the 177-bit select and the pops do not share a net.

Resets
------

``rst_n`` comes from a port with a large input delay and reaches nearly every
register, so its buffer tree is deep. A register whose reset joins the
module's own clear or flush would add a second tree behind the first, and
such paths miss the clock. Every module therefore resets its registers in one
of two ways:

=================  ==============================================  ==================================
Reset              Registers                                       Examples
=================  ==============================================  ==================================
``rst_n``          Valid bits, pointers, states, timers and        ``in_valid_reg``, a FIFO's count,
                   counters that run on their own, everything      the clear engine's address, the
                   that leaves its reset value in the clock after  port handshake
                   reset, and everything read without a valid
``data_rst_n_reg`` Accumulators, counts, sums, extremes and        A context's sums and extremes, a
                   payloads that keep both rules below             counter, a queue's held record
=================  ==============================================  ==================================

``data_rst_n_reg`` is the module's own ``rst_n`` registered once, with no reset
of its own. It holds a register in reset for one clock longer than ``rst_n``
and lets it take one more step in the clock in which ``rst_n`` falls. A
register takes ``data_rst_n_reg`` only where neither can be seen:

1. While every register of the module holds its reset value, its next value
   is its reset value, whatever the module's inputs. A valid input may
   enable it only if it comes from a register that the same reset holds.
2. Every register, output or port that reads it, in this module or another,
   does so only under a condition that is false in the clock after an edge at
   which the module's ``rst_n`` is low.

A register that keeps both rules holds its reset value in the clock after
reset anyway, and the step that it takes as ``rst_n`` falls is never read. A
payload that loads its input in every clock (a context's pushed times, the
measurement bus) breaks the first rule, and may still take ``data_rst_n_reg``
where everything that reads it does so only under a valid that is also low in
the first clock after reset, so neither differing clock is read. The
same holds where a module's ``rst_n`` is already joined with a soft reset, as
in a measurement context. The path from the port then ends at the ``rst_n``
registers and at one ``data_rst_n_reg`` per module, and every wide join of a
data reset with a clear starts at registers. Synthesis may merge the
``data_rst_n_reg`` of several modules, which are equal after the first clock
of the reset.

Unit ports
----------

Every unit has ``clk`` and ``rst_n``. Units that empty on a channel soft reset
have ``flush``, a one-clock pulse that clears every valid bit, pointer and filter
state in that clock. ``MREC`` is ``HL_MREC_WIDTH``, the merge record
``{tagless, loss, loss count[47:0], record[63:0]}``. Packed per-line buses hold
line 0 in the lowest bits.

hl_cap
~~~~~~

======================  ===  ========  ==========================================================
Port                    Dir  Width     Meaning
======================  ===  ========  ==========================================================
``flush``               in   1         Channel soft reset
``tap_data``            in   768       This channel's taps, line-major
``apply_token``         in   1         Apply token from ``hl_reg``
``pending_enable``      in   1         ``CH_CTRL.ENABLE`` of the pending set
``table_ready``         in   1         Table reset sequence finished
``active_version``      in   1         Channel's active table version
``active_window``       in   32        ``W`` of each line in the active version
``active_guard``        in   20        ``G`` of each line in the active version
``cal_enable``          in   1         Search calibration hits on this channel
``cal_falling``         in   1         Polarity under calibration
``edge_valid``          out  1         Edge valid this cycle
``edge_falling``        out  1         Polarity
``edge_held``           out  1         Second edge of a sample, one clock late
``edge_version``        out  1         Latched table version
``edge_code``           out  32        Code per line
``edge_late``           out  4         Sample-offset bit per line
``edge_source``         out  8         Line whose code and table serve each line
``edge_missing``        out  1         At least one line was missing
``token_out``           out  1         Apply token, in order with the edges
``active_enable``       out  1         Enable in force
``miss_count``          out  2         Window misses counted this cycle (0 to 2)
``cal_hit_valid``       out  4         Calibration hit per line
``cal_hit_code``        out  32        Code of each hit
``busy``                out  1         A live sample, an edge or a token is inside ``hl_cap``
======================  ===  ========  ==========================================================

``hl_channel`` registers ``channel_idle`` from the enable in force, the busy flags
of its three units, the queue's empty flag and the pending loss report, and holds
it from ``apply_token`` until the token leaves ``hl_chq``. ``busy`` counts a live
sample in the tap stage whatever its taps show, because the transition flag of
each line is only registered a clock later, so no tap register reaches the idle
flag in one clock. A live sample was taken with the enable in force, which keeps
the channel from reading idle anyway, so the idle flag changes in the same clock
as it would with the transition tested at once.

hl_fin
~~~~~~

========================  ===  ========  ==========================================================
Port                      Dir  Width     Meaning
========================  ===  ========  ==========================================================
``flush``                 in   1         Channel soft reset
``table_reset``           in   1         Pulse: rewrite both versions once the pipeline drains
``edge_*``                in   \-        From ``hl_cap``
``token_in``              in   1         From ``hl_cap``
``choice_count``          in   184       From ``hl_crs``
``pending_offset``        in   16        ``CH_OFFSET`` of the pending set
``channel_idle``          in   1         ``CH_STATUS.IDLE`` for the offset rule
``table_write_valid``     in   1         Host table entry write
``window_write_valid``    in   1         Host window write
``table_write_ready``     out  1         Write taken (also for windows)
``table_write_line``      in   2
``table_write_code``      in   8
``table_write_value``     in   13
``window_write_window``   in   8
``window_write_guard``    in   5
``table_swap``            in   1         Pulse: flip the active version
``tag_valid``             out  1
``tag_falling``           out  1
``tag_time``              out  58
``tag_missing``           out  1         Edge had a missing line
``token_out``             out  1
``offset_error``          out  1         Pulse: an apply refused an offset change
``active_offset``         out  16
``active_version``        out  1
``active_window``         out  32
``active_guard``          out  20
``table_ready``           out  1         No table reset waiting or running
``table_busy``            out  1         Freed version still in use, table reset not done, or writes blocked
``busy``                  out  1         An edge or a token is inside ``hl_fin``
========================  ===  ========  ==========================================================

A window pair written in clock ``t`` is in force from clock ``t + 1``. A table
entry taken in clock ``t`` is in place for lookups from clock ``t + 1``, held in
the write registers described below until it reaches the RAM. The version is
fixed in clock ``t``, so a swap in the same clock does not redirect the write.
No edge looks up the written version in clock ``t + 1``, because an edge of a
newly active version, or the first edge after the reset sequence, reaches
``hl_fin`` at least ``HL_CAP_LATENCY`` clocks later. If you drive ``hl_fin``
directly, keep that gap.

A ``table_reset`` pulse in clock ``t`` lowers ``table_ready`` from ``t + 1``, so
capture accepts no edge from the sample it takes then. The last edge of an
earlier sample reaches ``hl_fin`` by ``t + HL_CAP_LATENCY + 1`` and leaves the time
computation ``HL_FIN_LATENCY`` clocks later. The reset therefore waits on the
drain counter, loaded with ``HL_CAP_LATENCY + HL_FIN_LATENCY + 1``, with the
version, the windows and both tables unchanged, and ``hl_fin_linear`` starts in
clock ``t + 17``, when the version and windows return to their reset values. The
wait is fixed rather than taken from the busy flags, so every channel is ready
again in the same clock. Every edge accepted before the pulse reads the old
tables, and the sequence writes land while no edge is in flight, so the swap
checker and the swap proof count them like any other write. A swap or table
write during the wait or the sequence is not taken.

Table storage
^^^^^^^^^^^^^

Each line keeps both versions of its table in one one-port 128 x 64 macro
(``fakeram7_128x64`` through ``hl_ram_1p``). Word ``{version, code[7:2]}`` holds
the entries of four codes, each in the low 13 bits of a 16-bit lane, and words
48 to 63 of each version are not used. A lookup has the port in its own clock,
and the entry is selected from the word in the next clock, as before.

Table writes reach the RAM through three registers, which are shared by the
four lines of the channel:

====================  ============================================================
Register              Contents
====================  ============================================================
Entry                 The entry taken last clock: line, version, code and value
Gather                Entries of one word, with a flag per lane for the lanes held
Holding               One word on its way to the RAM, complete or waiting for a fill
====================  ============================================================

An entry moves from the entry register into the gather register in the next
clock. Entries of the same line, version and word collect there, so the four
entries of a word that the calibration builder writes in sequence become one
whole-word write without a read. The gathered word moves on to the holding
register when an entry of another word arrives or when no entry follows. A
complete word is written in the next clock without a lookup. A partial word,
as a single host entry leaves it, first reads the RAM word in a free clock,
takes the lanes it does not hold from the read data in the clock after, and is
then written in a free clock. A lookup of a word held in any of the three
registers takes the lane from the newest register that holds it, so an entry
is in place for lookups from the clock after it is taken, wherever it waits.
No entry for the freed version is taken until its edges have left, as
before. A word taken before a swap can still reach the RAM after it, while
edges of its version are in flight, but every lookup of that word has taken
its entries from the registers since the clock after they were taken, so the
RAM write changes no lookup result. The reset sequence writes
whole words on the port directly. A table soft reset empties the registers,
because the sequence overwrites every word.

The entry is taken (``table_write_ready``) while the entry register is empty or
will empty in this clock: the gather register is empty, holds the same word,
or can pass its word to an empty holding register. The condition uses
registers only, so the ready never waits on a lookup. ``table_busy`` also
reads high while the entry register is blocked, so ``TABLE_STATUS`` can show a
channel busy for a few clocks after a table write.

The writes rely on this bound on the lookups:

* Capture hands over at most two edges in consecutive clocks, because each
  polarity is dead for two samples after an edge, and a held edge takes only
  the next clock. A clock without a lookup therefore comes within two clocks.

Under this bound a complete word is written within three clocks, and a partial
word leaves the holding register within seven. Back-to-back host writes of
different words can therefore block the entry register for up to seven clocks.
The calibration builder, which hands over one entry per clock and so a whole
word every four clocks, is never blocked while its entries come without a gap.
``hl_fin_lookup_checker`` asserts the bound, and a limit of eight blocked
clocks, in every top-level test. Without the bound the tables stay correct,
because lookups read the registers, but a write waits as long as lookups fill
every clock.

``hl_fin_table_checker`` keeps a copy of every entry taken and of every
sequence word, and checks that every lookup returns the entry of its version,
line and code. It also checks that a lookup always has the port and that no
register is overwritten while its content waits. The swap proof counts an entry
as landed in the clock after it is taken, and proves the port and register
rules as well.

The registers add about 220 flip-flops per channel, about 140 more than the
landing registers of the two-port storage.

hl_chq
~~~~~~

=====================  ===  ========  ==========================================================
Port                   Dir  Width     Meaning
=====================  ===  ========  ==========================================================
``flush``              in   1         Channel soft reset
``tag_*``              in   \-        From ``hl_fin``
``token_in``           in   1         From ``hl_fin``
``miss_count``         in   2         From ``hl_cap``
``active_enable``      in   1         From ``hl_cap``
``pending_ctrl``       in   16        ``CH_CTRL`` of the pending set
``pending_dead_time``  in   16
``pending_divider``    in   16
``active_offset``      in   16        From ``hl_fin``, for the watermark
``wm_base``            in   58        From ``hl_crs``
``gate_levels``        in   CHANNELS  Every channel's gate level
``gate_level``         out  1         This channel's gate level
``queue_valid``        out  1         Head record to the merge
``queue_ready``        in   1
``queue_record``       out  MREC
``queue_watermark``    out  58        Lower bound of any later key's time
``lane_valid``         out  1         Analysis lane (undelayed)
``lane_falling``       out  1
``lane_time``          out  58
``counter_select``     in   3         Counter read bus
``counter_value``      out  48        Registered, one clock after the select
``queue_level``        out  11
``queue_empty``        out  1
``loss_pending``       out  1         A run not yet reported, or a count FIFO entry
``loss_event``         out  1         Pulse: a tag was dropped
``miss_event``         out  1         Pulse: a window miss was counted
``token_out``          out  1         Token has passed the last stage
``busy``               out  1         Any tag in the filters or entry in the queue
=====================  ===  ========  ==========================================================

The queue keeps its entries (61 bits: time, edge, loss flag and tagless flag)
in ``hl_ram_fifo``, which places four entries in each word of one
fakeram7_256x256 macro per channel (see `First-in first-out storage`_). The
queue writes the entry in the clock after its decision and reads it at the
earliest in the clock after that, and two prefetch slots in front of the
storage let the merge pop every clock. At the proof size of four entries a word
holds two entries, so the four-entry queue still spans two words.

A run of losses that finds the count FIFO full is added to its newest count
over two clocks. The first clock adds both halves, the upper half with and
without the carry of the lower, and the second picks the upper half by that
carry and saturates.

hl_crs
~~~~~~

======================  ===  ========  ==========================================================
``load_valid``          in   1         Accepted counter load
``load_value``          in   46
``choice_count``        out  184       See `Pipeline timing`_
``wm_base``             out  58
``coarse_count``        out  46        Count of the sample of this cycle
``epoch``               out  32
``rollover_valid``      out  1         Rollover marker to the merge (source 0)
``rollover_ready``      in   1
``rollover_record``     out  MREC
``rollover_watermark``  out  58
``rollover_event``      out  1         Pulse for the interrupt
======================  ===  ========  ==========================================================

hl_mrg
~~~~~~

Input ``i`` of ``CHANNELS + 1`` has source number ``i``: input 0 is the rollover
source and input ``c + 1`` is channel ``c``.

======================  ===  ============  ======================================================
``flush``               in   1             Channel soft reset
``in_valid``            in   N
``in_ready``            out  N
``in_record``           in   N x MREC
``in_watermark``        in   N x 58
``out_valid``           out  1
``out_ready``           in   1
``out_record``          out  MREC          Tag records carry their channel in bits 61:58
``empty``               out  1             No record inside the tree
======================  ===  ============  ======================================================

hl_dma
~~~~~~

======================  ===  ========  ==========================================================
``in_valid``            in   1         Merged record
``in_ready``            out  1
``in_record``           in   MREC
``m_axi_*``             \-   \-        See the interface specification
``enable``              in   1         ``DMA_CTRL.ENABLE``
``flush``               in   1         Pulse, ``DMA_CTRL.FLUSH``
``compress``            in   1         ``STREAM_CTRL.COMPRESS`` in force
``ring_base``           in   64
``ring_size``           in   5         Log2 of bytes
``ring_tail``           in   32
``irq_threshold``       in   32
``irq_timer``           in   32
``flush_timeout``       in   32
``soft_reset``          in   1         Pulse
``soft_reset_done``     out  1         Pulse
``ring_head``           out  32
``running``             out  1
``stopped``             out  1
``error_response``      out  2
``outstanding_none``    out  1         No burst outstanding
``empty``               out  1         No record waiting for a burst and no tag held
``error_address``       out  64
``threshold_event``     out  1         Pulse
``timer_event``         out  1         Pulse
``error_event``         out  1         Pulse
======================  ===  ========  ==========================================================

The assembly buffer (``hl_dma_buffer``) holds 256 records in ``hl_ram_fifo``,
64 words of four records in one fakeram7_64x256 macro. A clock can add two
records (an overflow record and its tag) and a beat can take two, so the
buffer uses the wrapper with two lanes. The writer reads records in the order
it wrote them, so the buffer ignores the beat address and keeps the parity of
the next record to read instead. A beat that starts on an odd record has its
one record in the high half, and the data path zeroes the half that a beat does
not use.

The data engine (``hl_dma_data``) reads one beat per clock while its four-beat
skid queue toward the W channel has room. The read enable and the beat's record
count set the pop of the buffer's head, which shifts a wide register file, so
both are a short decode of registers. The skid credit, the flag that a burst is
pending and whether the burst in progress or the next one in the burst list has
more than one record left are each formed a clock ahead. The bound checker
``hl_dma_checker`` compares every such flag with the count it stands for.

First-in first-out storage
~~~~~~~~~~~~~~~~~~~~~~~~~~

``hl_ram_fifo`` turns the one-port RAM of ``hl_ram_1p`` into a first-in
first-out buffer that accepts a push and a pop in every clock. It is the only
module besides ``hl_ram_1p`` that knows how entries sit in a RAM word.

======================  ===  ===============  ==================================================
Port                    Dir  Width            Meaning
======================  ===  ===============  ==================================================
``clear``               in   1                Empty the buffer in this clock
``push_count``          in   log2(LANES + 1)  Entries pushed in this clock
``push_data``           in   LANES x WIDTH    Oldest entry in lane 0
``pop_count``           in   log2(LANES + 1)  Entries popped in this clock
``pop_data``            out  LANES x WIDTH    Popped entries, registered, held until the next pop
``level``               out  log2(DEPTH) + 1  Entries pushed before this clock and not popped
======================  ===  ===============  ==================================================

You may pop only entries counted in ``level``, so an entry can be popped from
the clock after its push, and you must never hold more than ``DEPTH`` entries.

The entries move through four parts, oldest first:

=============  ========================================  ==================================
Part           Contents                                  Size
=============  ========================================  ==================================
Head           The oldest entries, in flip-flops         ``GATHER + 2 * LANES - 1`` entries
RAM            Whole words of ``GATHER`` entries         ``DEPTH / GATHER`` words
Holding        A complete word waiting for the port      One word
Gather         Entries of the word being filled          ``GATHER - 1`` entries
=============  ========================================  ==================================

A pop takes its entries from the head. Behind the remaining head entries the
wrapper appends, in one clock, exactly one of the following: the word read from
the RAM in the last clock, the oldest held word when the RAM holds nothing and
no read is in flight, or the gathered and pushed entries when the holding
registers are empty too. Pushed entries that do not go to the head join the
gather register, and a completed word moves to the holding registers. While the
RAM holds nothing older, entries therefore reach the head one clock after their
push, and an empty buffer adds no latency.

The port follows a fixed schedule:

* A read is issued when the RAM holds a word and the head, after the pop of this
  clock and any word already read, has room for one more word. The head is
  smaller than two words, so reads never fall in consecutive clocks.
* The read wins the port. The held word is written in any clock without a read,
  unless it moves straight to the head.
* The data of a read is used only in the next clock, so the unknown read output
  that the macro leaves after a write is never seen.

A held word therefore waits at most one clock. ``GATHER`` must be at least
twice ``LANES``, so that a word takes two clocks to fill, and the next word
completes no earlier than the clock in which the held one leaves. One holding
register is then enough. With two lanes pushing and popping at full rate the
port is busy in every clock, a read in one and a write in the next. The bound
checker ``hl_ram_fifo_checker`` asserts this schedule in every simulation:

* Every entry counted in ``level`` is in exactly one part, a word in the RAM or
  in flight counting ``GATHER`` entries.
* The head holds at least ``min(level, LANES)`` entries, so every allowed pop
  finds its entries.
* Entries appended to the head fit, a completed word always finds the holding
  register free or leaving, and a held word waits at most one clock.
* The port is used once per clock, never reads an empty RAM and never writes a
  full one, and a held word goes to the head only when the RAM holds nothing.
* Every pushed entry leaves once, in push order, on ``pop_data`` in the clock
  after its pop.

The ``queue`` tasks of the merge proof (``make formal-merge``) prove the same
properties without bound, with numbered entries, for one lane with words of two
(the queue at its proof size) and of four, and for two lanes over eight and
sixteen entries in words of four. The proofs keep the RAM in flip-flops, so the
macro path of ``hl_ram_1p`` is covered by the unit and top-level tests only.

hl_cmp
~~~~~~

``hl_cmp`` is the stream encoder inside ``hl_dma``. It takes the records of the
intake stage (an overflow record and its flagged tag arrive as one pair) and
hands its output to the beat buffer in place of the stage. With compression
off and nothing left inside, the records pass through without a register, so
the plain stream keeps its timing clock for clock.

==================  ===  =====  ==============================================================
Port                Dir  Width  Meaning
==================  ===  =====  ==============================================================
``clear``           in   1      DMA soft reset in progress: drops every record inside,
                                number 0, anchor set
``compress``        in   1      ``STREAM_CTRL.COMPRESS`` in force
``release_held``    in   1      Flush or timeout: write the held tags after the records taken
                                up to this clock
``in_0_valid``      in   1      Earlier record of the clock
``in_0_record``     in   64
``in_1_valid``      in   1      Flagged tag, only behind its overflow record on ``in_0``
``in_1_record``     in   64
``in_time``         in   58     Time of the clock's tag, when one of its records is a tag
``in_stamp``        in   32     Clock in which the records entered the stage
``in_ready``        out  1      The clock's records are taken
``out_0_valid``     out  1      Earlier output record
``out_0_record``    out  64
``out_1_valid``     out  1      Later output record, only with ``out_0_valid``
``out_1_record``    out  64
``out_saved``       out  2      Ring slots saved by the coded records of this clock
``released``        out  1      The records of a ``release_held`` are out in this clock
``held_count``      out  2      Tags held
``oldest_valid``    out  1      A record is inside: on the outputs, held or queued
``oldest_stamp``    out  32     ``in_stamp`` of the oldest record inside
``idle``            out  1      No tag held and no record inside
==================  ===  =====  ==============================================================

The parameters ``TIME_WIDTH`` (58), ``SHORT_BITS`` (14), ``LONG_BITS`` (24) and
``BLOCK_BITS`` (5) are reduced only in the proof, and ``STAMP_WIDTH`` (32)
is the width of the stream writer's clock count.

Pipeline
^^^^^^^^

With compression on a record takes two clocks from ``in_0_valid`` to the
output registers.

=====  ====================================================================
Clock  Work
=====  ====================================================================
0      The tag's time (``in_time``) is split at bit 29. The low half is
       subtracted from the reference in two parts of 14 and 15 bits, the
       upper part formed for both borrows of the lower. The high half is
       compared with the reference's high half and with that half plus one,
       which is formed when the reference is taken. The high half of the
       delta is zero when the compare that the borrow selects is true, so
       the class comes from that and two zero checks of the low half. The
       entry goes into a two-entry queue with its class and its low 24 delta
       bits.
1      Three coding steps (``hl_cmp_step``) run the head entry's two records
       and its release in order. The coder state after the accepted steps and
       the output records go to their registers.
=====  ====================================================================

No subtract in clock 0 is longer than 15 bits. The only longer carry chain
is the 29-bit increment of the reference's high half, which loads its register
directly. The coding steps hold only selects, a 5-bit record number add and
the rules of the specification.

The output records are picked from registers, not from the later steps. The
first output is the first step's first record when that step writes. Otherwise
it is a release of what the first step leaves held: the tags held before the
head when the head has no record, else the head's tag alone or paired with the
one held tag. The second output is the overflow record when the first step
writes two records, the flagged tag of a pair when no tag is held and the
anchor is set before or by the overflow record's write or the tag is wide, and
otherwise the head's tag released alone. The bound checker
``hl_cmp_internal_checker`` compares these selects with the step counts.
``hl_dma`` drives ``in_time`` from the second staged record, which holds the
tag of every entry that has one, so no record select sits ahead of the
subtract.

Each step can write two records, so a clock can need up to four. The steps
that do not fit stay at the head of the queue for the next clock. A lone
record that writes two records leaves no tag held for a release, so the head
needs a second clock exactly when an overflow record writes the held tags and
itself and its flagged tag then goes out full (the anchor set before or by the
two writes, or a wide tag) or a release follows it. This is decided from
registers, so the queue loads and the output selects do
not wait for the steps, and the bound checker compares the decision with the
record counts of the steps. The queue holds two entries and ``in_ready`` is low
while both are taken, so an entry that needs a second clock costs the intake
one clock. The entry left at the head for that second clock is never a pair,
so an entry taken behind it moves to the head in the next clock and the tail
is loaded from the intake only. ``make formal-cmp-track`` proves that the tail
never waits behind such an entry. ``in_ready`` is a decode of registers and ``compress``, and
``hl_dma`` holds its stage while it is low.

Releases and mode changes
^^^^^^^^^^^^^^^^^^^^^^^^^

A release rides on the last entry taken at or before its clock and runs after
that entry's records, so it falls exactly between the records that entered
before the flush and those after it. ``released`` is raised with the output of
the release step. ``hl_dma`` sends ``release_held`` for a host flush or an
expired timeout while the encoder is not idle, and applies the flush to its
waiting count only when ``released`` comes back, so the partial burst covers
the single or pair. A request waits while the encoder holds off the stage, so
the records of the stage go ahead of the release. It sends one release per
timeout, none while a flush is still pending and none while stopped on an
error. A flush on an idle encoder in plain mode is applied at once, as
before.

A new ``release_held`` can only join the head entry in a clock that takes no
entry and has an empty tail, and no entry moves into the head in such a clock.
The load enables of the head and tail are therefore decided without it, and it
reaches only the select of the head's first record, which moves up when the
head stays for a second clock.

When ``compress`` falls the encoder releases its held tags after the entries
already taken, and ``in_ready`` stays low until it is idle, so no plain record
passes a coded one. When ``compress`` rises the next entry taken carries a flag
that sets the anchor before its first step. While the encoder is idle in plain
mode it counts the records that pass, so the record number stays the ring's.

Buffer level and waiting time
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The beat buffer reserves space for every record the intake takes. A coded
record returns the slots it saved through ``out_saved``, which ``hl_dma``
subtracts from the buffer's intake count, so the level counts ring records.

``hl_dma`` counts a record as waiting from the clock it reaches the stage, as
before, and treats a busy encoder as holding waiting records. The oldest
waiting time therefore starts with the first tag held.

Each intake entry carries the clock of its arrival in the stage through the
encoder's queue. ``oldest_stamp`` is the stamp of the oldest record inside the
encoder: the output registers' when they hold records, else the held tags',
else the head entry's. After a burst the next oldest time is the stamp of the
next block in the beat buffer when the burst left part of the buffer behind,
else ``oldest_stamp`` when ``oldest_valid`` is set, else the stage's stamp when
the stage holds a record, else the current clock. Every record therefore keeps
its own arrival time, also a tag that stays held while a burst waits for the
address channel or for room in the ring. The expired timeout issues a burst
only once the encoder is idle or has released.

Proof
^^^^^

``make formal-cmp`` checks ``hl_cmp`` at a 10-bit time, short deltas below 4,
long deltas below 16 and blocks of four records, with ``clear``, ``compress``,
``release_held`` and the intake records free, except that two records in a
clock are an overflow record and its flagged tag. A host decoder in the harness
follows a chosen input record. The proof shows that the record decodes to that
input at its place, that every coded record follows a full tag of its block,
that the first tag after the mode is turned on is full, that no more records or
tags come out than went in, and that an idle encoder has written every record
it took. It is bounded to depth 8, which a cover task shows is deep enough to
reach a triple, an intake stall, a release that writes a pair, a special record
in a block's first slot and a mode change with tags held. The bound checker
``hl_cmp_internal_checker`` states the same properties for simulation, at the
shipped sizes, and also checks that ``oldest_valid`` is set whenever a record
is inside and that ``oldest_stamp`` is then the arrival of the oldest record
not yet written. The proof ties the stamp to a constant, so the
stamps are checked in simulation only.

``make formal-cmp-track`` proves the order, decode, anchor, count and idle
properties without bound, by k-induction at depth 3, at the same size. It also
checks ``out_saved`` and, with 2-bit stamps, ``oldest_stamp``. Its
harness follows one record that the solver picks as it is taken and one rise of
``compress`` that the solver picks to watch, so it needs no queue of all
records. Each record written is decoded with the reference the host holds at
that point. The induction closes on invariants that are proved with the
properties. They tie the held entries, the queue entries and the output
registers to the count of records in flight, place the followed record inside
the encoder, and state that the encoder's reference is the time of the last
tag taken and that the decoder's reference, carried through the output
registers and held deltas, is the time of the last tag before each queued tag.
They also state that no tag is held while the anchor flag is set, that the
record number is the host's slot count plus the records in the output
registers, and that a cleared flag means the block already has its full tag.

hl_reg
~~~~~~

``hl_reg`` holds the register map, the shadow and pending sets, the interrupt
status and the snapshot register. It drives ``apply_token`` and the pending sets
to every channel, the table write port per channel (one-hot valid, shared line,
code, value, window and guard), ``table_swap`` per channel, ``table_reset``,
``flush``, the counter read bus (``counter_select`` to every channel and a
registered channel mux), ``load_valid``, the DMA settings and ``cal_select``. It
returns the write response of ``APPLY`` when ``token_out`` of every channel has
been seen after the token was sent. Its parts are these modules:

==================  ==============================================================
Module              Contents
==================  ==============================================================
``hl_reg_write``    Write channel, address decode, write sequence, load response
                    count and token collection
``hl_reg_global``   Global settings and the command pulses
``hl_reg_table``    Host table port
``hl_reg_irq``      Interrupt status, enables and ``ERROR``
``hl_reg_reset``    Soft reset sequence
``hl_reg_channel``  Shadow and pending set of one channel
``hl_reg_read``     Read channel
``hl_reg_unit``     Unit register port
==================  ==============================================================

Calibration and analysis units
------------------------------

``hl_tdc`` also contains ``hl_cdt``, ``hl_lane``, ``hl_msr``, ``hl_hst``
(when ``HAS_HST = 1``) and ``hl_wnd`` (when ``HAS_WND = 1``).

::

   hl_reg --table port--> hl_cdt --table port--> hl_channel x N
   hl_channel --cal hits, cal tags--> hl_cdt --cal_enable, cal_source--> hl_channel
   hl_channel --lane--> hl_lane --analysis bus--> hl_msr, hl_hst, hl_wnd
   hl_reg --unit register port--> hl_cdt, hl_msr, hl_hst, hl_wnd

Analysis bus
~~~~~~~~~~~~

``hl_lane`` delays each channel's lane by ``(active_offset + 32768) >> 12``
clocks and drives the bus, one ``{valid, falling, time}`` lane per channel,
together with ``bus_horizon``. The horizon is derived from ``wm_base``, so it
advances by 4096 every clock, and it gives the consumers two guarantees:

* Every event on the bus in a cycle after ``t`` has a time at or after
  ``bus_horizon`` of cycle ``t``. An event whose time is before the horizon
  therefore has no earlier event still to come.
* Every event on the bus in cycle ``t`` has a time before ``bus_horizon`` of
  cycle ``t + HL_BUS_SETTLE``.

A consumer keeps each event until the horizon has passed its time and only
then applies its time rules, so its results do not depend on arrival order.
``HL_BUS_SETTLE`` bounds how long that is and sizes the consumers' buffers. A
channel soft reset empties ``hl_lane``. After a counter load the horizon jumps
with the count, so ``hl_reg`` accepts a load only while ``analysis_idle`` is
high. It is the AND of one registered ``idle`` flag from each of ``hl_lane``,
``hl_msr``, ``hl_hst`` and ``hl_wnd`` (tied high for a unit that is not built):

=========  ================================================================
Unit       ``idle`` is low while
=========  ================================================================
hl_lane    a lane's input, entry register, slots or output registers hold an
           event
hl_msr     a context is running, a role buffer or its input register holds an
           event, or the registered bus carries one
hl_hst     a bank or the coincidence counters are running or busy, or the
           registered bus carries an event
hl_wnd     ``WND_STATUS`` is not 0, or the sampler is running, arming or
           handing over a sample
=========  ================================================================

Each flag counts the register that feeds the next unit's intake, so an event
is seen in every clock on its way from ``hl_chq`` to the units, and one
register stage matches the registered ``channel_idle``. ``hl_lane`` counts its
input because ``hl_chq`` does not count its lane output as busy.

Each lane is a 16-slot buffer (one ``hl_ram_1r1w`` of 16 x 59 bits and a valid
bit per slot). An event is registered on entry and written into the slot of the
clock in which it is due, and every clock reads the slot due next. The delay is
fixed when the event is written, so an offset change never moves an event that
is already waiting. The path through ``hl_lane`` takes ``4 + d`` clocks, where
``d`` is the lane's delay.

The lane buffers are the largest flip-flop arrays of the block (16 x 59 bits in
each of 16 lanes), and the 16-way read select of every bit accounts for most of
their gates. Every slot and bit is needed. A lane takes one event a clock and
holds it for up to 16 clocks at the largest delay, and each event keeps its
full time, because the horizon jumps at a counter load and the high bits of a
waiting time cannot be rebuilt from it. Two 32 x 46 register-file macros would
hold a lane in about 200 um2, against about 270 um2 for its flip-flops alone,
but they would add 32 macros to the floorplan, so the lanes stay in flip-flops.

The horizon and ``HL_BUS_SETTLE = 4`` follow from the timing of one event. An
edge of sample ``k`` is on ``lane_valid`` in cycle ``k + 19``
(``HL_CAP_LATENCY + HL_FIN_LATENCY`` and four ``hl_chq`` stages), or ``k + 20``
when held, so it is on the bus in cycle ``b = k + 23 + h + d``. With the offset
written as ``4096 * (d - 8) + r`` (``r`` from 0 to 4095), its time is
``4096 * C(k) - A + offset``, where ``C(x)`` is the count of sample ``x``, so

    time - 4096 * C(b) = -4096 * (31 + h) - A + r

which lies between ``-4096 * 32 - 8191`` and ``-4096 * 31 + 7167``. The order
clamp only raises a time to that of an earlier tag of the same channel, which
was on the bus at least a clock before, so it stays inside this range. The
offset changes only on an idle channel, and the apply that enables the channel
again comes after the one that disabled it has passed ``hl_chq``. The first new
edge is therefore more than 19 samples younger than the last old one, which
keeps the clamp out of an offset change from -32768 to 32767 or back.
``hl_lane`` registers ``wm_base`` and sets bit 0, so the horizon in cycle ``t``
is ``4096 * (C(t) - 33) + 1``.

* An event in cycle ``t + 1`` or later has a time of at least
  ``4096 * (C(t + 1) - 32) - 8191``, which is the horizon of cycle ``t``. A held
  edge with ``A = 8191`` and ``r = 0`` meets it exactly, so no higher horizon
  holds.
* An event in cycle ``t`` has a time of at most ``4096 * (C(t) - 31) + 7167``.
  That is 1,026 below the horizon of cycle ``t + 4`` and 3,070 above that of
  cycle ``t + 3``, so ``HL_BUS_SETTLE`` is 4.

The largest step back in time between two events of different clocks is
therefore 7,167 + 8,191 = 15,358 LSB. The bound checker ``hl_lane_checker``
asserts both guarantees outside a window of 32 clocks after each jump of
``wm_base``, and the unit test drives both extremes.

Unit register port
~~~~~~~~~~~~~~~~~~

``hl_reg`` decodes the unit ranges of the register map and forwards each access
in them to the unit as one request. Only one request is outstanding at a time
over all units, and a write that waits for the port goes first. An access to the
range of a unit that is not built is answered with SLVERR by ``hl_reg`` and never
reaches the port.

======================  ===  ==========  ==================================================
Port                    Dir  Width       Meaning
======================  ===  ==========  ==================================================
``unit_request``        out  4           One-clock pulse to unit ``HL_UNIT_*``
``unit_write``          out  1           Write (1) or read (0), held until done
``unit_address``        out  20          Byte address, word aligned, held until done
``unit_write_data``     out  32          Held until done
``unit_write_strobe``   out  4           Held until done
``unit_done``           in   4           One-clock pulse, at least one clock after the request
``unit_read_data``      in   4 x 32      Valid with ``unit_done``
``unit_error``          in   4           With ``unit_done``: answer SLVERR
======================  ===  ==========  ==================================================

A unit answers every request within ``HL_UNIT_ANSWER_LIMIT`` clocks, except
while its soft reset runs, when it answers after the reset has ended. Each unit
ties the bits of ``unit_done``, ``unit_read_data`` and ``unit_error`` that are
not its own to nothing: ``hl_tdc`` connects one slice per unit.

Every unit also has ``soft_reset``, a one-clock pulse from ``SOFT_RESET``
(calibration bit for ``hl_cdt``, analysis bit for the others), and
``reset_busy``, which it raises within one clock of the pulse and holds until
its reset has finished. The ``SOFT_RESET`` write response waits for it.
Interrupt causes are one-clock pulses into ``hl_reg``.

hl_lane
~~~~~~~

======================  ===  ==============  ==============================================
``flush``               in   1               Channel soft reset
``lane_valid``          in   CHANNELS        From ``hl_channel``, undelayed
``lane_falling``        in   CHANNELS
``lane_time``           in   CHANNELS x 58
``active_offset``       in   CHANNELS x 16   From ``hl_channel``
``wm_base``             in   58              From ``hl_crs``
``bus_valid``           out  CHANNELS        Analysis bus
``bus_falling``         out  CHANNELS
``bus_time``            out  CHANNELS x 58
``bus_horizon``         out  58              See `Analysis bus`_
``idle``                out  1               No event in any lane, registered
======================  ===  ==============  ==============================================

hl_msr, hl_hst and hl_wnd
~~~~~~~~~~~~~~~~~~~~~~~~~

The three analysis units share these ports. ``hl_wnd`` also takes
``coarse_count`` from ``hl_crs``.

======================  ===  ==============  ==============================================
``unit_*``              \-   \-              Unit register port, own slice
``soft_reset``          in   1               Analysis soft reset
``reset_busy``          out  1
``irq_event``           out  1               ``MEASURE``, ``HISTOGRAM`` or ``WANDER`` cause
``idle``                out  1               No run and no event held, registered
``bus_valid``           in   CHANNELS        Analysis bus
``bus_falling``         in   CHANNELS
``bus_time``            in   CHANNELS x 58
``bus_horizon``         in   58
======================  ===  ==============  ==============================================

hl_msr
~~~~~~

``hl_msr`` registers the analysis bus once and delays ``bus_horizon`` by four
clocks, the time an event needs to reach the head of its role buffer. Each of the
eight contexts (``hl_msr_context``) then works alone:

* Role selection picks each role's lane and edge with the settings copied at the
  run start, and keeps the low 22 bits of the time (plus the end of a short
  window for the ready role). The end is added in two 11-bit parts, the upper
  formed for both carries of the lower, because the lane select comes first.
* Three role buffers (``hl_msr_buffer``) of 16 entries and a head register hold
  the events until the horizon passes them.
* ``hl_msr_order`` takes one event per clock, the earliest released head of the
  stop, ready and start buffers, the host marker (run start or stop) and the
  window end, with that order on equal times. Times are compared on 22 bits,
  which is exact because every buffered time lies within 2^21 LSB of the
  horizon. A window of 2^20 LSB or more joins the comparison only once a
  pipelined 58-bit distance to the horizon shows it near. The pipeline rebuilds
  the open time from the horizon, adds the window length and subtracts the
  horizon, one clock each. The run's start time (the horizon plus the start
  lead), the window end and the distance are each added in parts of 20, 19 and
  19 bits, every upper part formed for both carries of the part below, so the
  carries only pick and no carry runs further than 20 bits. The open time adds
  the difference to the low 22 bits in two parts, and their carry and the sign
  then pick the upper bits of the horizon, one up or one down, each stepped in
  two halves of 18 bits.
* ``hl_msr_mode`` applies the mode's rules to the ordered events in one clock,
  rebuilds the full time from the horizon, pairs it with the reference time,
  subtracts the offset, and admits results until the limit (five stages). The
  full time is rebuilt in two steps. Stage 2 adds the 22-bit distance to the low
  bits of the base time and registers the upper 36 bits with their increment and
  decrement, and stage 3 picks one of the three by the carry and the sign. The
  difference to the reference is split over stages 3 and 4. Stage 3 registers
  the low 22 bits with their borrow and the next 18 bits for either borrow in.
  It subtracts these 18 bits from each of the three upper values and picks the
  result after the subtraction, by a carry and sign registered for that pick
  alone. Stage 4 picks the middle part by the low borrow and subtracts the top
  18 bits with the borrow of the middle part. Stage 5 subtracts the offset in
  three 20-bit parts, each upper part formed for either borrow in and picked by
  the borrow of the part below. Increments and decrements of 36 and 48 bits are
  built in halves, the upper half taking its carry from an AND or a NOR of the
  lower half.
* ``hl_msr_acc`` accumulates count, minimum and maximum in one clock, the sum
  in three 24-bit chunks and the sum of squares in five, each chunk a clock
  behind the one below with a registered carry. Each chunk is added in two
  halves, the upper half formed for either carry and picked by the carry of the
  lower half, and a chunk of the sum of squares first reduces its three words
  and two-bit carry to two vectors with carry-save adders. The minimum and
  maximum take the split compare on 49 bits (three 12-bit parts whose carry
  picks one of two top differences). ``hl_msr_square`` registers the
  magnitude, negated in halves, and forms its square from twelve 16 x 8
  products. Each product is taken as four 8 x 4 products in one stage and
  summed in the next, and the twelve sums are reduced to two carry-save vectors
  in the third.
* ``hl_msr_regs`` holds the settings, status and snapshot of one context. The
  snapshot is copied 16 clocks after the run's last admission.

Each context keeps its own multiplier, so every context takes one result per
clock. Synthesized alone at the slow corner (``make synth SYNTH_TOP=hl_msr
SYNTH_FILES=rtl/hl_msr.f``), the unit has 187,100 cells (42,900 registers),
27,100 um2, and meets 480 MHz with 39 ps of slack before layout.

hl_hst
~~~~~~

Each histogram bank pairs the stops of its stop channels with the latest
start before them, one pair per clock. The events of the start channel wait in
a start buffer of 16 entries and the stops of every other channel in a stop
buffer of 8 entries. A start retires once the horizon has passed it and no
waiting stop lies before it, and a round robin takes one stop a clock from
those that lie before the first waiting start. A clock that retires a start
also takes a stop that lies before the second start, so a start costs no clock
of its own. The stops before the second start have a round robin of their own,
and the retire picks its grant and stop time at the end, because the retire
waits for every stop request. The pair registers and the round robin's pointer
are loaded the same way: each has a value for a clock that retires and one for
a clock that does not, and the retire selects between them last. The pointer
is formed from the requests and not from the grant. Times in the buffers are
compared on their low 24 bits. The borrow into the top bit of each compare
comes from a tree of bit compares, because synthesis builds a compare operator
as a ripple chain.

Each stop buffer's head is compared with the first waiting start, the second
waiting start and the horizon. The valid flags of the start buffer's first two
entries then pick the results, one bit per stop buffer, and not the limits
that feed every compare. This keeps the load on the flags small, because their
next state waits for the run interval compare of the push. The retire and the
start channel's own grant can only happen with a first start waiting, so they
use the compares with it directly and the select stays off the path to the
pop.

The buffers (``hl_hst_fifo``, also used for the step buffers of the
coincidence unit) are built for a pop that is decided late in its clock by
these compares and the round robin. The first three entries are registers, and
the others wait in slots addressed by a read and a write pointer. A pop only
updates the count and sets a pending flag, and the entries move in the next
clock, by the pending flag. Until then the head and next outputs are taken one
entry further on, through a multiplexer selected by the pending flag. The
registers and slots hold one entry more than the buffer's depth, for the
popped head that has not moved out yet, so every push is written at the write
pointer before the pop of its clock is known. The slot there is free, or it is
the one that moves into the registers in the same clock. A push into a full
buffer is refused unless the same clock pops. The slot at the read pointer is
read by comparing the pointer with every slot number, so no value of the
pointer can read outside the slots.

The buffers of a bank and the step buffers of the coincidence unit are built
with ``REGISTERED_HEAD`` set. They load a head and a next register in the
clock of the pop with the entries that the pending flag will select in the
next clock, so the compares that read them start at a register and not at the
pending flag's multiplexer. Their pop selects the inputs of these registers as
well. The outputs are the same in every clock either way. Synthesis copies the
start buffer's head and next registers, which feed the compares of every stop
buffer. The pending flags of a bank's buffers are not copied, because each
copy would add a load to the pop, which ends the path through the round robin.

The step buffers of the coincidence unit order their heads against every
other lane's second entry and the horizon with a split compare (two 8-bit
parts whose carry picks one of two top differences), in place of a 24-bit
subtraction, because that compare decides the pop that loads the head
register.

The coincidence unit registers the drops of its step buffers before it adds
them to ``CO_LOST``, so the late pop of a step buffer ends at a register and
not in the counter's adder. A drop is counted one clock after it happens, and
the unit stays busy until it has been counted.

A popped head stays in the first register until the clock after its pop, so
the bank selects only the low half of the granted stop's time in the clock of
the grant. The high half, which the bin only registers in its first clock, is
selected in the next clock from the registered grant and the first registers
of the buffers.

The bin stage of a bank (``hl_hst_bin``) forms the pair's 58-bit modular
difference less the bank offset in three clocks and shifts it to the bin width
in a fourth. Each half of the times is split into parts of 15 and 14 bits, and
no subtract is wider than one part. The first clock subtracts the start's
parts from the stop's, each part apart, and registers each part's borrow and
whether its two operands are equal. The second clock finds the borrow into
each part from these flags, takes it from the part, and subtracts the
offset's low half part by part in the same way. The third clock takes those
borrows and subtracts the offset's high part from the third part. The top
part takes a borrow only when the third part's bits above the offset's are
zero, which is found beside that subtract. The offset's low half is therefore
read in the second clock and its high part in the third, as with a plain
subtract by halves. The fourth clock also registers whether the result is a
bin hit, apart from the flags it is sorted from, because the hit selects the
bin of the table lookup.

The bins of a bank are counted by ``hl_hst_rmw`` in ``hl_ram_count``, which
holds two copies of every bin in one-port macros (one bin per word,
``fakeram7_2048x39``, eight per copy) and a live-value table of one flip-flop
per bin that names the copy holding the bin's latest value. The table has
16,384 bits per bank. It is the one array above 4,096 bits that is kept in
flip-flops, because it needs a read and a write in every clock.

In every clock the RAM can serve one read and one write-back. The read takes
the copy that the table names for its bin, and the write-back goes to the other
copy, whichever bin it is for, and sets its bin's table bit to the copy
written. A clock without a read may write either copy. The clear engine writes
zero into bin ``2k`` of copy 0 and bin ``2k + 1`` of copy 1 in the same clock
and sets both table bits to match, so a clear still takes ``BINS / 2`` clocks.

The table is a multiplexer of 16,384 inputs, so it is read a clock ahead of
the RAM. A hit therefore spends one clock in a lookup stage, and every stage
after it keeps its old timing relative to the RAM read:

=======  ===================================================================
Cycle    ``hl_hst_rmw``, hit on ``hit_valid`` in cycle ``h``
=======  ===================================================================
h        Table lookup of ``hit_bin``, with the table write of this clock
         bypassed into it
h + 1    RAM read of the copy looked up
h + 2    Read data registered, bin compared with the three hits ahead of it
h + 3    Newest value chosen from the RAM or the forwarded results, plus one
h + 4    Write-back into the other copy, table bit updated
=======  ===================================================================

The lookup must bypass the table write of its own clock. Without it, a hit on
a bin four clocks after the last hit on that bin would read the table before
the earlier write-back has updated it, and take the copy without that count.
Hits one to three clocks apart are forwarded from the results in flight as
before, so the copy they read does not matter.

A host read arrives only while the bank is idle, so no write-back competes with
it. It reads both copies in its request clock and the table bit looked up in
the same clock selects the data. That bit is taken from the lookup register in
the next clock and held in the select register from the clock after, so the
table read ends only at the lookup register. ``read_done`` therefore still
follows the request by two clocks. The ``hit`` and ``saturated`` outputs to the
bank counters are set in cycle ``h + 3``, and ``busy`` is set from ``h + 1`` to
``h + 4``.

The count in cycle ``h + 3`` is split into four parts of 8 bits. Every value
that it can start from (the registered RAM data and the three forwarded
results) is held with three flags that say whether its low 8, 16 and 24 bits
are all ones. The flags are chosen with the value, and each part adds its
carry from them, so no carry runs through the parts below. The flags of a new
result are taken from the value it was counted from: its low ``n`` bits are
all ones when those of the old value were all ones except bit 0, or when the
count is saturated.

The histogram registers (``hl_hst_regs``) decode the unit address in the clock
of ``unit_request`` and register the decode. The request is taken a clock
later at the earliest and the address is held until the answer, so the reads,
writes and snapshot loads of the access all use the registered decode.

hl_wnd
~~~~~~

``hl_wnd_sampler`` closes each window and hands its raw TE to
``hl_wnd_engine``, which works through one sample at a time. It unwraps the TE,
appends it to the prefix ring (``hl_wnd_ring``) and squares the TIE
(``hl_wnd_tdev``), and then for each ``n`` in turn it updates the maximum and
minimum deques (``hl_wnd_deque``) and ``MTIE(n)``, fetches ``d`` from the ring
and adds its square. Each step waits for the one before, so the unit needs one
multiplier, one ring port and one deque port. The clock counts are those of
the engine timing in the interface specification.

The ring (4,096 prefix sums of 64 bits) and the deque store (4,096 entries of
a 12-bit index and a 48-bit TE) are one-port RAMs (``hl_ram_1p``), 32
``fakeram7_128x64`` macros each. A clock either reads or writes, and the read
data is unknown after a write until the next read. The checker asserts that
neither unit asks for a read and a write in one clock. Every address pin is
driven by a register that is loaded a clock ahead of the access.

The ring is written in the clock after an append, at the new sample count, and
a clear writes ``X_0 = 0`` at position 0 in the clock after it. A fetch reads
the three older sums in its steps 1 to 3, and the engine starts a fetch only
after the deques of the same ``n`` are done, well after the append's write.
The fetch never reads the position that the append wrote, because ``n`` is at
least 1.

The deque ports are used as in the table below. A pop decision loops through
``READ``, ``COMPARE`` and ``DECIDE``, three clocks per popped entry.

===============  ==========================================================
State            Deque port
===============  ==========================================================
``BACK``         Reads the back entry
``READ``         Idle
``COMPARE``      Reads the front entry
``DECIDE``       Reads the entry behind the back
``PUSH``         Writes the new entry behind the back
``FRONT_READ``   Idle
``FRONT``        Idle
``EXPIRE``       Reads the entry behind the front
===============  ==========================================================

Because the push clock cannot read, the front entry is read in every compare
clock, and the push copies it into ``front_entry_reg`` for the expiry test. A
pop cannot change the front unless it empties the deque, and then the pushed
value becomes the front.

No carry chain in the ring is longer than 22 bits. The append sum is split into
parts of 11 bits (9 at the top). In the append clock each part of the prefix
sum is added apart, with and without a carry in, and the part's carry out and
propagate (every bit of the two operands differs) are registered. In the write
clock the carry into each part is found from these flags, and the parts are
picked by those carries, so the write data is a multiplexer on registers. The
prefix register takes its parts through incrementers of its own, because the
write data net drives all 32 macros. The fetch arithmetic is split into parts
of 22, 21 and 21 bits. The fetch forms ``inner = X2 - X1``, ``outer = X3 -
X0``, ``3 inner``, ``d`` and ``-d`` with each part one clock after the part
below it (steps 4 to 8), and picks the magnitude by the sign of ``d`` in step
9, the clock of the done pulse. The square unit takes the magnitude in the next
clock.

The engine takes its own sums in slices of 16 bits, one slice per clock, and
the carry or borrow between slices waits in a register. The unwrap takes three
clocks in each of ``STEP`` and ``WRAP``. TE, the TIE sum and the TIE magnitude
take the four clocks of ``TE``, the range the three clocks of ``RANGE``, and the
comparison with ``MTIE(n)`` the four clocks of ``MTIE``, the last of which
writes ``MTIE(n)``. Each of these states has a one-hot part register that is
loaded as the state is entered and enables its slices, so no slice waits on a
decode of the state. The upper unwrap limit ``P - floor(P / 2)`` is never
formed, because ``step`` less the limit is taken as ``step - floor(P / 2)`` with
``P[0]`` as the first borrow. These clocks add 7 clocks per sample and 5 per
``n``, 57 in all.

The sample count is incremented in two clocks, its low 12 bits first. Beside
its upper 28 bits the engine counts the same bits less one, and the snapshot
copies both. The registers form ``WND_TDEV_COUNT = N - 3n + 1`` by subtracting
``3n - 1``, which is below 2^12, from the low 12 bits only, and a borrow takes
the upper bits less one. The term count is therefore ready one clock after the
snapshot and two clocks after a write of ``WND_SELECT``, with no carry chain
longer than 12 bits. The ring takes TE from a copy that is loaded in the last
clock of ``TE``, so its append sums do not hang on the TE register, which also
feeds the deques and the snapshot.

In ``hl_wnd_tdev`` each 16 x 16 digit product is formed from the four 8 x 8
products of the digits' halves, which are registered and added in the next
clock. Each column of a product is kept as its low digit and a 24-bit high
part. The carry out of the low digit is added into the high part a clock later,
and when the column is emitted it is added into the low digit of the next
column instead, so no add of the column is wider than 24 bits.

``hl_wnd_sampler`` adds the window boundaries in two parts, split at bit 37,
above every bit that twice tau0 can reach. The first two ends take the first
two of three arming clocks, their lower parts in the first, and the end after
next settles two clocks after ``next_end_reg`` changes, far ahead of the next
close. The raw TE
is subtracted in halves of 18 bits, so a sample reaches the engine three clocks
after its window closes.

hl_cdt
~~~~~~

``hl_cdt`` sits between the table port of ``hl_reg`` and the channels, so that it
can order host and calibration writes, and it drives the calibration source
selection.

============================  ===  ==============  ==========================================
``unit_*``                    \-   \-              Unit register port, own slice
``soft_reset``                in   1               Calibration soft reset
``table_reset``               in   1               Table soft reset, stops a busy unit
``reset_busy``                out  1
``done_event``                out  1               ``CAL_DONE`` cause
``timeout_event``             out  1               ``CAL_TIMEOUT`` cause
``error_event``               out  1               ``CAL_ERROR`` cause, a channel failed on close tags
``channel_enabled``           in   CHANNELS        Enable in force per channel
``active_offset``             in   CHANNELS        x 16   Offset in force per channel, for raw times
``cal_enable``                out  CHANNELS        Search calibration hits (one-hot or 0)
``cal_falling``               out  1               Polarity under calibration
``cal_hit_valid``             in   CHANNELS        x 4    From ``hl_cap``
``cal_hit_code``              in   CHANNELS        x 32
``host_cal_select``           in   CHANNELS        ``CAL_SELECT`` register
``cal_select``                out  CHANNELS        Block port
``cal_source``                out  CHANNELS        Tags of the channel go to ``cal_tag_*`` only
``cal_tag_valid``             in   CHANNELS        From ``hl_chq``
``cal_tag_falling``           in   CHANNELS
``cal_tag_time``              in   CHANNELS        x 58
``host_table_write_valid``    in   CHANNELS        Table port from ``hl_reg``
``host_window_write_valid``   in   CHANNELS
``host_table_write_ready``    out  CHANNELS
``host_table_write_line``     in   2
``host_table_write_code``     in   8
``host_table_write_value``    in   13
``host_window_write_window``  in   8
``host_window_write_guard``   in   5
``host_table_swap``           in   CHANNELS
``table_write_valid``         out  CHANNELS        Table port to the channels
``window_write_valid``        out  CHANNELS
``table_write_ready``         in   CHANNELS
``table_write_line``          out  2
``table_write_code``          out  8
``table_write_value``         out  13
``window_write_window``       out  8
``window_write_guard``        out  5
``table_swap``                out  CHANNELS
``table_busy``                in   CHANNELS
``active_version``            in   CHANNELS
``offset_load``               out  1               Pulse: copy proposals into ``CH_OFFSET``
``offset_load_mask``          out  CHANNELS        Channels with a proposal
``proposed_offset``           out  CHANNELS        x 16
============================  ===  ==============  ==========================================

Calibration hits of sample ``k`` reach ``hl_cdt`` in cycle ``k + 7``, and a tag of
capture cycle ``j`` (the sample of its edge, plus one for a held edge) reaches it
on ``cal_tag_*`` in cycle ``j + 17``.

``hl_channel`` adds ``cal_source`` (in), ``cal_tag_valid``, ``cal_tag_falling``,
``cal_tag_time``, ``active_offset`` and ``channel_enabled`` (out). A tag of a
channel with ``cal_source`` set leaves ``hl_chq`` on ``cal_tag_*`` after the order
clamp and never reaches the filters, the lane or the queue.

``hl_cdt`` connects these modules and passes the table port to the channels from
the host or from the write phase:

* ``hl_cdt_control`` decodes the unit register port, keeps the status, masks
  and events, and sequences the runs (clear, channel choice, count, drain, write
  phase, swap and offset run). ``hl_cdt_settings`` inside it holds the settings
  registers and the copy that a start takes.
* ``hl_cdt_count`` counts the hits of a run into one ``hl_cdt_histogram`` per
  line.
* ``hl_cdt_build`` walks the histograms and issues the table and window writes.

* ``hl_cdt_offset`` pairs the tags of an offset run with the reference and
  forms the proposals.

Each calibration histogram (192 bins of 25 bits) uses the same ``hl_ram_count``
as the banks, with two copies in ``fakeram7_256x32`` macros. Its table has only
192 bits, so it is read in the clock of the RAM read and adds no stage. The
build walk reads a bin and clears it in one clock, which the two copies serve
as a read of one copy and a write of the other. The walk data and the hit
forwarding keep their timing.

``hl_cdt`` takes ``table_reset`` as its own soft reset while it is busy, in the
clock the channels see it, and ``hl_reg`` answers a table soft reset once the
tables are ready and no unit reset is busy. The calibration unit drops its write
phase at once, and a write it issued in that clock lands in the inactive version
before the table reset sequence begins, so the sequence overwrites it.

While ``hl_cdt`` owns the table port (``WRITING``, up to and including the clock
of the calibration swap), it masks the host swaps of the channel being written
and keeps their parity in one register. In the clock after the calibration swap
the parity is combined with ``host_table_swap`` by XOR, so a new host swap of
the channel in that clock cancels an odd parity instead of merging with it.
``run_mask`` still names the channel then, because it changes only when the next
count starts. A stop clears the parity together with the port ownership and
suppresses the calibration swap, before ``hl_cdt_control`` resets ``run_mask``
to channel 0. A stop in the clock after the calibration swap finds the write
phase over and lets the parity pass. A table soft reset in that clock takes
priority over the swap in ``hl_fin``, which sets version 0 in any case.

``hl_cdt_offset`` judges close tags before pairing. Each channel's tags of the
calibrated polarity from the first capture cycle of the run pass an eight-stage
delay with a close bit per stage, and a one-hot register marks the stage of the
channel's previous tag. A new tag compares its 16-bit raw time with that tag's,
sets its own close bit when they lie less than 16,384 LSB apart, and sets the
previous tag's bit in place. Tags reach the delay in time order, and a tag eight
or more capture cycles after another lies at least 17,409 LSB later, so the
comparison is exact. The pairing stages then carry the close bit of the channel
tag and of each reference slot. A pair with either bit set goes to a per-channel
left-out counter instead of the sum, the channel fails at its ``2^M``-th left-out
pair, and a 32-bit counter adds the left-out pairs of every channel, saturating,
one clock after they are counted. The counter adds them to its low byte and
steps its upper bits by that byte's carry, from an increment and an all-ones
test formed beside the add. The delay adds eight clocks to the pairing,
and the time-out margin grows from 56 to 64 clocks.

Each channel judges the reach of every reference slot a clock ahead, on the
tag and the reference tags that shift into place in the next clock, and
registers the five results. The choice of the pair and the decision to sum it
or leave it out then start from registers, and the pairing takes no extra clock.

Each channel's 32-bit sum is kept as two 16-bit halves. A difference is added
to the low half and its sign bits to the high half. The low half's carry is
registered and enters the high half in the next clock, whether a difference
arrives then or not, so a sum is whole one clock after its channel completes.

The proposal stages register the scanned channel's sum, shift twice the sum
right by ``M``, then add one and drop the lowest bit. This gives the rounded
mean with a 19-bit add in place of a 33-bit one. The last stage subtracts the
mean from the reference offset. A proposal is written five clocks after the
scan reaches its completed channel, which is within the time-out margin.

Handloom-TDC design review
==========================

The plan was reviewed before design by working concrete cases through it:
operations that meet on the same state, full queues, errors and resets in
mid-operation, and the budgets. Each row gives the failing case, its severity,
the fix now in the design, and the test or run that covers it. Rows DR11 to
DR16 come from a second reading of the plan against the requirements. Rows DR17
and DR18 come from the review of stream compression, and rows DR19 to DR21 from
the review of the storage on one-port macros. The fixes of DR17 and DR18 are in
the specification and in ``hl_cmp``, and the encoder unit test, the
top-level compression tests and the encoder proofs cover them.

Tests are named as in the test plan. A test without ``make`` in front of it is
in ``dv/testlist.txt`` (``top-main`` stands for both of its halves), and a
``make`` target is a proof, a longer run kept out of the list or a sign-off
run. Each named test or run was read to confirm that it drives the row's case.
The README's known-issues list names every test that fails.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - DR1
     - A merge tree that only forwards the smaller key has no second key ready
       after a pop, so four channels at a quarter rate each get one record out
       every seven clocks or more and the queues overflow.
     - high
     - Buffered two-input nodes with a two-entry output FIFO that decide each pop
       in one clock from registered keys. The compare is one subtract of the
       ``{time, source}`` keys in 16-bit parts, and a second copy with the
       operands swapped decides the pops.
     - ``mrg`` (winner alternating every clock at one record per clock, and
       sixteen inputs live at one record per clock) and ``top-stream`` (one tag
       per clock over sixteen channels, no overflow record allowed).
   * - DR2
     - With the ring held full, an overflow report that takes a queue or merge
       slot causes the next drop after release, so loss reports never end.
     - high
     - A loss takes no queue entry while the queue is full. The next tag carries
       a flag, the count waits in a count FIFO, and the stream writer inserts the
       overflow record in the spare half of a beat.
     - ``chq`` (run of drops, count FIFO overflow) and ``top-corners`` (ring held
       full for 10,000 clocks at one tag per clock).
   * - DR3
     - Lowering the offset of a live channel puts its later tags before tags
       already queued, and the stream steps back.
     - high
     - An offset changes only on an idle channel. Otherwise the apply leaves it
       unchanged and sets ``ERROR.OFFSET``.
     - ``fin`` (apply with and without an idle channel), ``top-corners``
       (apply on a live and on an idle channel) and ``top-smoke``.
   * - DR4
     - A window set from accepted edges grows by one code per run, so a channel
       calibrated from reset at PVT scale 0.75 never accepts a quarter of its
       edges, and drift past the guard loses edges uncounted.
     - high
     - Linear reset table over the whole line with ``W = 192``, calibration hits
       with the window fully open, a guard of eight codes and a window-miss
       counter.
     - ``cap`` (window, guard and window-miss cases), ``top-cal-live`` (a
       calibration from reset on live data at PVT scale 1.5), and the longer
       runs ``make test-top-cal-reset-075`` and ``make test-top-cal-reset-150``
       (calibration from reset on the source) and ``make test-top-cal-drift``
       (the PVT scale changed between background runs, every later table and
       tag against the model). The longer runs are not in the list for their
       run time, and their Verilator halves have not been run.
   * - DR5
     - Analysis units that read the lanes in capture order pair a stop with the
       wrong start when offsets or held edges reorder them.
     - high
     - Offsets of 16 bits and lanes delayed by the whole-clock part of the
       offset. The planned skew bound of two clocks did not hold once the
       fine-time range was counted (see the changes below), so the analysis
       bus carries a horizon and every consumer holds an event until the
       horizon has passed it.
     - ``lane`` (events at both bounds of the bus horizon), ``hst`` and
       ``msr-bus`` (stops and starts delivered out of time order by the largest
       step the bus allows) and ``top-analysis`` (offsets across the whole
       range with two-edge samples).
   * - DR6
     - A narrow pulse with both edges in one sample. The second edge waits a
       clock and picks up the next count, so the width reads one period long.
     - high
     - The waiting edge carries a held bit, and the period choice reads the
       count copies one older.
     - ``cap`` (two edges in one sample), ``fin`` (held edge keeps the count of
       its own sample), ``make formal-coarse`` with the held bit free, and
       ``make formal-cap`` (the held edge follows the first edge of its
       sample).
   * - DR7
     - Two lines see an edge at code 0 and two in the next sample, the average
       is exactly 0, and a closed range gives count ``C - 1`` with fraction 4096.
     - medium
     - Half-open ranges: an average of 0 or below gives count ``C``.
     - ``fin`` (the straddling case and averages on both sides of each range
       boundary) and ``make formal-coarse`` (every code and table value).
   * - DR8
     - A 32-bit offset spreads channels by milliseconds, so tags wait behind
       watermarks far longer than a queue lasts.
     - medium
     - Offsets limited to 16 bits, a spread of at most 16 clocks.
     - ``fin`` (offsets at both ends of the range), ``top-stream`` and
       ``top-stream-analysis`` (one tag per clock with offsets at both ends,
       no overflow record allowed).
   * - DR9
     - Tables in flip-flops cost about 20,000 flops per channel and alone exceed
       the layout size of a two-channel build.
     - high
     - Each line's two table versions in one 96 x 64 register-file macro behind
       the RAM wrapper, four entries a word, masked writes.
     - ``make synth`` (its cell report counts the register-file macros of the
       sixteen-channel build) and ``make formal-swap`` (the two versions of a
       line in one RAM, each lookup reading its own version). ``make pnr``
       places the two-channel build with these macros but does not route it:
       the router leaves spacing violations at the macro pins (see the
       README's known issues), so no finished layout confirms the size.
   * - DR10
     - Calibration runs at two PVT scales and the 2^20-tag stream run do not fit
       a ten-minute CI.
     - medium
     - Accuracy on a two-channel build with the source at the dead-time limit,
       further PVT points in the longer CI stage, and the simulator's clock rate
       measured on the first top-level build.
     - Every top-level check prints the simulator's clock rate.
       ``make test-top-accuracy`` (two channels, simulator only, outside CI)
       measures the accuracy target at four PVT scales, and
       ``top-accuracy-short`` checks the same flow's tables and tags bit for
       bit in CI, without judging its accuracy figures.
   * - DR11
     - Calibration from live data at PVT scale 1.5 with an edge every four
       clocks. An edge still on the line two samples later blocks the next hit,
       so every edge younger than a fifth of a period is discarded and the table
       is stretched.
     - high
     - A calibration hit is the lowest-coded transition of a line when that line
       showed no transition of the polarity at a lower code in the sample
       before. Only an edge that moved in from below code 0 qualifies, and an old
       edge higher on the line blocks nothing.
     - ``cap`` (live edges every four clocks at PVT scale 1.5 with drifting
       phase) and ``top-cal-live`` (a calibration of one channel from such live
       data, its table against the model).
   * - DR12
     - Tags dropped at the end of a burst are never reported when no later tag
       arrives to carry the loss flag.
     - high
     - When a run is still unreported and the queue has drained to half, a
       tagless loss entry with the last dropped tag's time takes its place, and
       the stream writer turns it into an overflow record alone.
     - ``chq`` (a run then silence, with the count FIFO free and full) and
       ``top-corners`` (drops at the end of traffic).
   * - DR13
     - Changing the offset of a disabled channel moves the lowest offset, so the
       lane delays of every live channel change and edges on them are skipped or
       repeated.
     - high
     - Each lane's delay is measured from the lowest offset the register can
       hold, so it changes only with its own channel's offset.
     - ``lane`` (a disabled lane's offset changed with events waiting and the
       other lanes at full rate) and ``top-analysis`` (one channel's offset
       moved across the range while fifteen run into the coincidence counters).
   * - DR14
     - An edge that first shows during dead time reaches the guard region of a
       later live sample and is accepted about a guard's width too young.
     - high
     - A line's window shrinks by the guard in a sample after one in which it
       showed a transition of that polarity below the guard, dead or not.
     - ``cap`` (second edge about 5 ns after an accepted one on a calibrated
       line).
   * - DR15
     - A counter load with tags still queued leaves an old head that waits for
       the new watermarks for hours, and the channel's later tags are dropped or
       leave out of order.
     - high
     - A load is accepted only when every channel is idle and the merge and
       stream writer hold no record. Otherwise ``ERROR.LOAD`` is set.
     - ``reg`` (a load accepted, and refused on each condition) and
       ``top-load-back`` (a load refused with every channel idle and a record
       in the stream writer, then accepted).
   * - DR16
     - A channel without signal stops background calibration of every other
       channel, because the unit waits for its hits forever.
     - high
     - A per-channel time limit ends the run, keeps the current table, raises
       ``CAL_TIMEOUT`` and moves on.
     - ``cdt`` and ``cdt-smoke`` (time-out of an idle channel in background
       mode), ``top-cal-idle`` (an idle channel in background mode, the other
       still calibrated) and ``top-errors-cal`` (time limits on an idle and a
       live channel).
   * - DR17
     - Compression on, tag ``a`` held, next record 63. A flagged tag ``b``
       arrives with its overflow record. ``a`` goes out as a single in 63, the
       overflow record fills 64 (a block's first slot), and ``b``, ``c`` and
       ``d`` go out as a triple in 65, coded against a tag in the block before.
       A decoder that starts at that block has no reference. A rollover marker
       in a block's first slot does the same.
     - high
     - An anchor flag is set when the record number enters a new block,
       whatever record fills its first slot, and cleared when a full tag is
       written. While it is set, the oldest tag still to be written goes out as
       a full tag. The bound checker and the model decode from every block
       start.
     - ``top-cmp-anchors`` (a rollover marker in a block's first slot after a
       held tag written as a single, and an overflow record in a block's first
       slot after a pair of held tags, with its flagged tag full behind it,
       every ring decoded from each block start), ``cmp`` (overflow records and
       rollover markers in blocks' first slots under random traffic, points
       ``cmp-anchor-overflow`` and ``cmp-anchor-rollover``, and the bound
       checker's decoder, which fails a coded record ahead of its block's first
       full tag) and ``make formal-cmp`` (every coded record follows a full tag
       of its block, to depth 8, with a cover of a special record in a block's
       first slot before a full tag), and ``make formal-cmp-track`` (the same
       without bound at the proof's size).
   * - DR18
     - Flush timeout 1,000, a lone tag held for a partner and no later tag (the
       end of a frame). The timeout counts only the records waiting in the
       stream writer, so it never starts, a host flush covers no record, and
       the tag never reaches the ring.
     - high
     - Held tags are waiting records. The timeout counts from the arrival of
       the oldest held tag, and a flush or the timeout makes the encoder write
       its held tags as a single or a pair before the partial burst covers
       them.
     - ``top-cmp-held`` (a host flush and the flush timeout, each with one and
       with two tags held and no later traffic: ``RING_HEAD`` unchanged before
       the flush, then covering the single or pair, and the timer interrupt),
       ``top-cmp-modes`` (compression turned off with tags held, DMA soft
       resets with tags held, and a flush after an error stop that writes
       nothing), ``cmp`` (the same host flush and timeout cases in the stream
       writer under the simulator, releases under random traffic, points
       ``cmp-flush-one-held`` and ``cmp-flush-two-held``, and a release in the
       clock of an overflow record and its tag) and ``make formal-cmp`` (an
       idle encoder has written every record it took, to depth 8, with a cover
       of a pair written by a release), and ``make formal-cmp-track`` (an idle
       encoder holds nothing, and the oldest arrival stamp it reports is that of
       the oldest record written or held, without bound at the proof's size).
   * - DR19
     - One-port storage, two bins per word, no write mask. Hits on bins 6 and 7
       of one word in consecutive clocks both read the word, and the second
       write-back writes bin 6's stale value, losing a count. With an emulated
       mask the live-value table flips per word and strands one half in the
       other copy.
     - high
     - The two copies hold one bin per word and the live-value table has one
       bit per bin (``hl_ram_count``).
     - ``hst`` (runs of rising neighbouring bins and bursts of stops a few LSB
       apart), ``top-hst-storage`` (neighbouring bins in consecutive clocks in
       every bank, 595 pairs within one old word and 495 across words per
       bank), ``make formal-bin`` (bin counts on the two copies) and
       ``make formal-live``.
   * - DR20
     - The live-value table needs a read and a write every clock. Read a clock
       early for timing, a hit on bin ``b`` four clocks after the last one
       reads the table before the earlier write-back updates it and takes the
       copy without that count.
     - high
     - The table is a flip-flop array (16,384 bits per bank, the named
       exception to the 4,096-bit rule), read a clock ahead with a bypass of
       the write of that clock, and the forwarding of the hits in flight is
       unchanged. A write goes to the copy that the read of its clock does not
       use.
     - ``hst`` (one bin every 2, 3, 4 and 5 clocks among random other bins),
       ``top-hst-storage`` (one bin every 3, 4 and 5 clocks and at spacings of
       2 and 4 among other bins in every bank), ``make formal-bin`` and
       ``make formal-live`` (the table names the copy with the bin's last
       write, with and without the lookahead). Without the bypass the unit
       test's four-clock case and both proofs fail.
   * - DR21
     - One macro per table version. 48 x 64 bits falls under the 4,096-bit
       flip-flop rule, giving 393,216 flip-flops in the full build and about
       49,000 in the layout build, or 128 mostly empty macros if forced.
     - medium
     - Both versions of a line stay in one macro. A lookup has the port in its
       clock, and a table entry waits in a register for a clock without a
       lookup, which comes within two clocks because capture never hands a
       channel edges in three clocks in a row. Single host entries read, merge
       and write in free clocks.
     - ``make formal-swap`` (on the one-port table storage), ``fin`` (table
       writes and swaps at capture's full rate), ``top-table-load`` (host
       table loads and swaps on a channel at the capture limit while the other
       channels stream) and the bound checker of the lookup bound in the
       top-level tests and in ``fin``, ``top-smoke`` and ``cdt-smoke``.

Changes found during design
---------------------------

These faults in the plan came up while the units were built and verified. Each
fix is in the specification. They have not been put through a separate review
of their own.

.. list-table::
   :header-rows: 1
   :widths: 30 10 35 25

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The plan bounds the lane skew at two clocks, but the fine-time range of
       an edge (an average from -0.75 to 2 periods) adds to the offset
       remainder and the held bit, so tags can arrive out of time order by up
       to 15,358 LSB.
     - high
     - The analysis bus carries a horizon derived from the count. Consumers
       keep each event until the horizon has passed its time, which takes at
       most four clocks.
     - ``lane`` (both bounds reached exactly), ``hst`` and ``msr-bus`` (events
       out of time order by the largest step) and ``top-analysis``.
   * - A table soft reset rewrites both versions while edges latched before it
       are still in the pipeline, so such a tag can mix two tables.
     - medium
     - Every edge accepted up to the sample after the reset write is finished
       on the old tables, windows and version, which takes 17 clocks, and only
       then are both versions rewritten. Channels accept no edge until
       ``READY`` is set again.
     - ``make formal-swap`` (table soft resets free), ``fin`` (table reset
       during full-rate traffic with held edges in flight),
       ``top-table-reset`` (resets in bursts at the capture limit, every tag of
       both tables) and ``top-cal-reset-write``.
   * - After a counter load that moves the count back, the per-channel order
       clamp holds every new tag to the last time before the load.
     - high
     - The clamp forgets the last time at an accepted counter load.
     - ``top-load-back`` (a load back below every earlier tag on sixteen
       channels, every tag after it against the model) and ``top-load-guard``
       (loads back and forward with traffic on each side). The ``chq`` unit
       test ties the load input low and does not cover it.
   * - An offset calibration run with a calibration source faster than the dead
       time pairs tags of different source edges, and biases the proposals.
     - medium
     - The source must give edges of the calibrated polarity at least four
       periods apart. The unit leaves out every pair with a tag that has a
       neighbour of its channel closer than that, counts those pairs, and fails
       a channel after ``2^M`` of them (``CAL_CLOSE_MASK``, ``CAL_ERROR``)
       instead of proposing a biased offset.
     - ``top-offset-close`` (a fast source fails the channel, then single
       pulses between double pulses give proposals within the mean error
       target), ``cdt`` and ``cdt-smoke`` (offset runs with close tags), and
       ``top-accuracy-short`` and ``make test-top-accuracy`` (a source that
       keeps the rule).
   * - A counter load moves the horizon and the wander ticks at once. A
       histogram interval, a coincidence run, a measurement run or a wander run
       that is open across the load, or an event still waiting in a lane or a
       context, then meets times from both counts, and its results mix them.
     - high
     - A load is also refused while a bank or the coincidence counters have
       ``RUN`` or ``BUSY`` set, a context is running, ``WND_STATUS`` is not 0,
       a tag is still in an analysis lane, or a context holds an edge the
       horizon has not passed. The units then need no soft reset after a load.
     - ``reg`` (a load refused with the analysis units busy) and
       ``top-load-guard`` (a load refused by each busy unit alone with every
       channel idle, then loads back and forward with runs on each side, the
       earlier results read again unchanged).
   * - After a single calibration run times out or is aborted while counting,
       ``CAL_STATUS.BUSY`` falls while the histograms are still being cleared,
       so a START in that window counts hits into a histogram that the clear
       then zeroes in part, and the run's table is wrong.
     - high
     - ``BUSY`` stays set until the clear has ended, so such a START is
       ignored.
     - ``cdt`` (START in every clock of the clear after a time-out and a table
       soft reset in that clear),
       ``top-cal-clear`` (STARTs during the clear after a time-out and after an
       abort, then a run whose tables are checked bit for bit) and
       ``top-errors-cal`` (``BUSY`` and ``CLEARING`` read right after a
       time-out).

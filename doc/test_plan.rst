Handloom-TDC test plan
======================

The block is verified at two levels. The hardest units (capture, merge and
stream writer) have testbenches of their own, and every unit has a
self-checking unit test. The top level is checked against one
transaction-level model in Python and NumPy, which is written from the
interface specification and predicts tags, stream, ring contents and counters
bit for bit. Proofs in SymbiYosys cover what simulation misses most easily, and
each proved property is also a bound SystemVerilog checker that runs in
simulation.

Every test runs on fixed seeds and is listed in ``dv/testlist.txt``, which
``make test`` runs. A test that fails and cannot be fixed yet stays in the list
marked ``known-fail`` and is named in the README's known issues. The tables
below name a test of the list without its simulator suffix, so ``top-main``
stands for ``top-main-sim`` and ``top-main-verilator``, and every other run by
its make target. ``make check-test-plan`` fails when the list holds a test that
this plan does not name, when a cover point of ``dv/bind/hl_*_cover.sv`` is
missing from the table of cover points, or when the plan names a test, make
target or cover point that does not exist. ``make check`` runs it with the
static checks.

Unit tests
----------

Every unit test but ``model`` runs under the simulator and under Verilator, and
most also start their unit from random register contents.

=========  ==============================================================  ==================
Test       What it covers                                                  Expected values
=========  ==============================================================  ==================
model      Self-tests of the reference model: the time equation and        Values worked out
           period choice, capture rules, filters, loss runs and their      from the
           counts, merge order, ring layout, the heralded filters on       specification
           the specification's examples and on hand-worked windows,
           wraps, resets and loss entries, calibration tables, hits
           and offsets, close tags, histogram and coincidence rules,
           measurement modes and the wander statistics against a direct
           computation, and the compression encoder on the
           specification's example and block-start cases with its
           decoder returning the plain stream, from every block start
           and over random clock logs with clears, flushes and mode
           changes
ram        RAM wrapper in flip-flops and in macro tiles: read latency,     Model in the
           read during write, write masks, random traffic                  testbench
cap-smoke  Capture on hand-built tap vectors, each cycle's outputs         Worked out by hand
           checked against values worked out from the capture rules        from the rules
cap        Capture rules: bubbles, edges at the clock edge, two edges in   Python model
           one sample, dead time, window and guard, a second edge about
           5 ns after an accepted one, window misses, missing lines,
           calibration hits from live edges every four clocks at PVT
           scale 1.5 with drifting phase, apply and flush, and the
           busy status after live samples without a transition
fin        Time equation, period choice, held bit, straddling lines,       Equation in the
           offsets at both ends, offset rule, counter wrap, swaps during   testbench
           full-rate traffic, table soft reset with held edges in flight,
           reset table
chq        Filters and their order, counters, queue, loss runs, count      Model in the
           FIFO overflow, a run then silence (tagless loss entry),         testbench
           saturating loss counts, watermark, flush, reset in
           mid-traffic
mrg        Key order, ties, rollover marker, backpressure, winner          Priority queue in
           alternating every clock at one record per clock, sixteen        the testbench
           inputs live at one record per clock
dma        Ring layout, bursts, tail, flush and WSTRB, overflow records,   Ring model in the
           moderation, SLVERR and DECERR stop, soft reset with bursts      testbench
           outstanding, stream rate at write latency 100 to 400
cmp        Encoder alone (lint, both simulators, random start state):      Host decoder of
           plain records unchanged, compression at full rate and with      the bound checker,
           gaps, overflow records, rollover markers, every delta class     records worked out
           and its bounds, flushes, mode changes and DMA soft resets in    from the
           mid-traffic, a release in the clock of a take and in the        specification
           clock of an overflow record and its tag with one and with two
           tags held, three records from one step, and two overflow
           records with wide tags around a held tag. Held tags in the
           stream writer, simulator only (``test-cmp-dma-sim``): a host
           flush and the flush timeout with one and with two tags held,
           a DMA soft reset dropping a held tag, a held tag behind a
           waiting burst, the timer interrupt, a mode change and an
           error stop with a tag held, a held tag that keeps the
           writer busy, and the flush timeout of a tag that reaches the
           encoder as a flush's burst issues, equal to that of a lone
           tag
reg        Register map against the C header, access types, SLVERR, W1C,   C header and the
           snapshots, apply, counter load accepted and refused on each     specification
           condition (busy channel, merge, stream writer, analysis
           units), load response, table port, soft resets, first
           access, unit register port, unit resets and causes, offset
           load, at 16, 4 and 2 channels and without hl_hst and hl_wnd
           (``test-reg-header`` compiles the C header and checks it
           against the register block)
lane       Lane delays over the whole offset range, both horizon bounds    Queue per lane in
           reached exactly, a disabled lane's offset changed with events   the testbench
           waiting, flushes and counter loads
cdt-smoke  Code density on live data and on the source, one bin every      Model in the
           clock with a host write and swap in the write phase, time-out   testbench
           on an idle channel, soft reset in mid-run, an offset run on a
           slow and on a fast source, background mode with an idle
           channel
cdt        Tables and windows for K = 14 and K = 24 (the K = 24 run in     Python model
           the Verilator half), one bin every clock, empty and
           single-hit lines, time limits, host writes meeting
           calibration writes, table soft resets in a write phase, idle
           channel in background mode, offset runs with close tags, soft
           reset in mid-run with an access right after it, START in every
           clock of the clear after a time-out, table soft reset in that
           clear, ABORT one and two clocks after START
hst        One bin every clock, neighbouring bins in consecutive clocks,   Python model
           one bin every 2, 3, 4 and 5 clocks among random other bins,
           stops and starts out of time order by the largest bus step,
           several stops in one clock, out-of-range bins, readout, clear,
           coincidences, soft reset in mid-traffic, at 256 and 16,384
           bins, ``idle`` low two clocks after every bus event
msr-acc    Accumulators over 2^24 results of -2^47 and 2^47 - 1            Exact integer sums
msr        Every mode at the normal rate and the capture limit, soft       Model in the
           reset in mid-run, ``idle`` low two clocks after every bus       testbench
           event
msr-bus    Every mode on every context, events out of time order by up     Python model
           to the largest step the bus allows, results near the 48-bit
           limit, host stops, long windows and intervals
msr-cases  Armed intervals with stops before arming and several readies,   Values in the
           N = 1, host stops with a pending start, an open window or a     testbench and the
           stop before the start time, results at +2^47 - 1, +2^47 and     Python model
           -2^47 + 1, long windows, soft reset with accesses around it
wnd        MTIE, TDEV sums, TIE sums over 4,300 samples with the ring      NumPy model
           wrapping and every deque growing, emptying and wrapping, at
           the minimum tau0, missing samples, snapshots, soft reset
=========  ==============================================================  ==================

The longest unit tests, ``cdt``, ``hst``, ``cdt-smoke`` and ``wnd``, are two
entries each in the list, a simulator half (``cdt-sim``, run by
``test-cdt-simulator``) and a Verilator half (``cdt-verilator``), so that the
halves run side by side. ``make test-cdt`` still runs both.

Top-level tests
---------------

The top-level testbench drives a behavioural model of the delay-line macro
(four lines of 192 taps per channel, tap delays averaging 16 ps with +/-30%
mismatch, a PVT scale from 0.75 to 1.5, per-line skew, and random taps within
2 ps of the sampling edge). An AXI4 memory model answers writes after 100 to
400 clocks with random ready and injected errors, and a host model consumes the
ring. The top-level checker compares each run with the model. The calibration
and table tests use the calibration checker, which predicts the tables that the
calibration unit writes.

=====================  ============================================================
Test                   What it covers
=====================  ============================================================
top-env                Self-checks of the test environment: the delay-line model
                       against its definition at PVT scales 0.75 to 1.5 with the
                       calibration source (``test-top-delay-line``), and the AXI4
                       memory and host models against a burst writer with random
                       ready, latency and error responses (``test-top-axi``)
top-smoke              The block from reset: build ID, table reset sequence,
                       counter load, two channels streamed with an offset taken
                       while idle, each tag's order, channel, edge and time, a
                       refused offset change on a live channel, the threshold
                       interrupt and the calibration source select
top-main               Sixteen channels end to end with backpressure and an error
                       response followed by a DMA soft reset
top-stream             One tag per clock into the memory model with no loss and no
                       overflow record, with offsets at both ends of the range,
                       and the stream rate judged
top-corners            Rollover at a clock-edge hit, sixteen channels at one
                       instant, ring held full for 10,000 clocks at one tag per
                       clock then released, drops at the end of traffic, offset
                       apply on a live and an idle channel
top-resets             ``rst_n`` and each soft reset alone and in mid-traffic, with
                       an access in the first clock after each
top-filters            Dead time, divider and gate filters, host table writes and
                       swaps
top-cal-live           Calibration from live data, an edge every four clocks at
                       PVT scale 1.5
top-cal-idle           An idle channel in background calibration times out and the
                       others are still calibrated
top-analysis           Histograms, coincidences and intervals with offsets across
                       the whole range and two-edge samples, sixteen channels at
                       one instant, every measurement mode on every context, the
                       analysis soft reset in mid-traffic, and a disabled
                       channel's offset moved across the range while fifteen run
                       into the coincidence counters
top-histogram          The histogram target: four hits per clock across the four
                       banks for 20,000 clocks, one bank on a single bin, every
                       bin read back, then fifteen stop channels at the capture
                       limit into one bank with the counters adding up
top-stream-analysis    The stream at one tag per clock with every analysis unit
                       loaded, 2^16 tags: four banks, sixteen coincidence
                       counters, eight contexts and the write latency spread,
                       and the stream rate judged
top-no-hst             The build without hl_hst: ``BUILD_ID``, every histogram
                       range answering SLVERR with no effect, and the stream
top-wander             Wander at the minimum tau0 with windows missing a tested or
                       a reference edge, a snapshot while running, and the
                       analysis soft reset in mid-run
top-wander-absent      The build without hl_wnd at two channels: ``BUILD_ID`` and
                       the wander range answering SLVERR
top-accuracy-short     Calibration, offset calibration and 300 intervals on the
                       two-channel build, tables and tags bit for bit (the
                       accuracy figures are printed, not judged)
top-table-reset        Two table soft resets, each in a burst at the capture limit
                       on every channel with host tables on version 1, on version
                       0 after two swaps and the reset table: every tag of both
                       tables, the version and READY after each reset
top-cal-reset-write    Table soft resets at the first, a middle and one of the
                       last entries of a calibration write phase, the middle one
                       in background mode with a host swap waiting behind the
                       calibration swap: the status, counts and masks after each,
                       the unit stopped, no swap, the tags on the reset table,
                       then a whole run
top-offset-close       An offset run on a source toggling every 0.5 to 1 period,
                       which fails on close tags (close count, masks, interrupt,
                       no load), then one on single pulses between double pulses,
                       whose proposals give intervals within the mean error
                       target on the two-channel build
top-load-back          A load refused while the stream writer holds a record, then
                       a counter load back to a count below every earlier tag,
                       with tags, a histogram bank and a context on both sides,
                       stopped before the load and started again after it
                       without a soft reset, and the count read back
top-load-guard         Loads refused while a bank interval is open, the
                       coincidence counters run, a context runs, a wander run is
                       enabled and a bank is still busy after its close, each
                       alone with every channel idle (``ERROR.LOAD``,
                       ``LOAD_ERROR``, the count going on), then loads back and
                       forward with a bank, a context, the coincidence counters
                       and a wander run on traffic on each side and no soft
                       reset, the results from before each load read again
                       unchanged
top-cal-clear          START written every few clocks while the histograms clear
                       after a single run timed out and after an abort while
                       counting, each ignored (``BUSY`` set until ``CLEARING``
                       falls), then a run from the next START whose tables are
                       checked bit for bit
top-cal-write-swaps    Host swaps of the channel being written during a
                       calibration write phase: one cut short by the calibration
                       soft reset, after which a streaming channel and the
                       calibrated one keep version 0, then runs with two host
                       swaps and with one, ending on version 1 and 0. The
                       version is read after each, and the tags of every channel
                       are compared with the model on the table in force
top-hst-close          Histogram intervals closed while stops are lost at the
                       capture limit: the counters read in the first access after
                       the bank reads idle, and a clear taken in its first idle
                       clock leaves every counter at 0
top-hst-bounds         Every stop channel of two banks at the capture limit, first
                       with the start channel idle and then with it at the
                       capture limit too, against the model, with the pairing
                       buffer bound checked in every clock
top-hst-storage        Every bank with a stop in every clock on three stop
                       channels in turn and bins one period wide: a start every
                       12 clocks, so that neighbouring bins are hit in
                       consecutive clocks both within and across pairs of bins,
                       then starts every 3, 4 and 5 clocks and alternately 2.3
                       and 3.7 clocks apart, so that one bin is hit 2, 3, 4 and
                       5 clocks after its last hit with other bins hit between.
                       Every bin and counter against the model, and the checker
                       counts each case from the model and fails a bank with
                       fewer than a quarter of the phase's clocks
top-hst-pairing        Every bank on mirrored lines, so that edges at one instant
                       have equal times: every channel at one instant on one or
                       both edges and in two consecutive clocks, stops a few tap
                       delays either side of their starts, three starts before
                       a stop, starts alone and stops before the first start.
                       Then a burst into one bank behind 77 stops that hold it
                       busy, with 17 starts, 9 stops on one channel and 8 on
                       another, and stops after the dropped start. Then pairs
                       across the 58-bit wrap and differences at both ends of
                       the bin range and near 2^24 LSB, with the coincidence
                       counters at windows 0 and 3000. The checker finds the
                       lost events from the clocks in which they reach the unit
                       and the binning rate, fails an event whose loss those
                       leave open, and compares every bin read, counter and
                       ``LOST`` with the model
top-table-load         Host table loads and swaps with every channel streaming:
                       one channel loaded twice at the capture limit, the freed
                       version written at once after each swap (its held
                       response, then ``TABLE_STATUS`` clear and the version
                       read), then two channels loaded line by line in turn
                       while each takes a pulse with both edges in one sample
                       every 6 clocks and swapped together. Every tag against
                       the model on the written tables, and the checker fails a
                       swap with fewer than 100 tags that only the new table
                       gives or a load with fewer than 500 edges taken during it
top-errors-reg         Every unmapped range, absent block and unit offset answers
                       SLVERR with no effect, every register word read once and a
                       sweep of 300 reads checked against the register map,
                       read-only writes, byte strobes in the register block and
                       every unit, bins written and read while running, a read and
                       a write meeting on the unit register port, and reads
                       waiting on the calibration and analysis soft resets
top-errors-dma         SLVERR in mid-traffic (no new burst, ``RING_HEAD`` at the
                       failed burst, a flush while stopped, loss in the queues), a
                       DMA soft reset with the queues full, and DECERR answered
                       during a DMA soft reset, each with an access in the first
                       clock after the reset
top-errors-cal         Time limits on an idle and a live channel, starts while
                       busy, aborts with and without byte strobe 0, a channel
                       disabled in background mode, background mode wrapping to
                       channel 0, calibration soft resets while counting, while
                       clearing, in a write phase and in an offset run, an abort
                       in a write phase with a host swap and a held host table
                       write, and offset runs to a time-out, an abort and
                       completion at M = 0
top-errors-analysis    Measurement runs stopped by the host in every mode (STOP
                       before the start time, START and STOP together, STOP after
                       the limit, a window above 2^20 LSB), coincidence buffers and
                       a bank beyond their rates with ``CO_LOST`` equal to the
                       edges the counters miss and the bank counters adding up,
                       writes ignored while running, and an analysis soft reset
                       with a read waiting on it
top-errors-wander      Runs on every tau0 preset stopped before their first tick,
                       edges before the first tick, a run whose first window is
                       missing with three missing windows in a row, empty windows
                       and missing windows before a snapshot and the stop, and a
                       run with both roles on one channel and edge
top-reset-race         A read of a setting of each unit (calibration, measurement,
                       histogram bank, wander) taken 1 to 3 clocks before the
                       unit's soft reset write and 0 to 3 clocks after it. The
                       read returns the value written, which the reset keeps, a
                       read taken after a calibration or histogram reset write is
                       answered after the reset, and the port checkers of the
                       calibration, measurement and histogram units see no answer
                       while their reset runs
top-reset-race-no-hst  The same races on the build without hl_hst, for the
                       calibration, measurement and wander units
top-reset-pulse        ``rst_n`` low for one clock, for two and for 3 to 12, each in
                       mid-traffic at a clock drawn from the seed: streamed
                       channels with bursts outstanding, eight contexts, two
                       histogram banks, the coincidence counters, a wander run
                       whose engine holds a window and a calibration run on the
                       source. A read, a write or both in the first clock after
                       each pulse, the long pulse with both valids raised during
                       it. Every register read after a pulse against its reset
                       value, no subordinate ready or manager valid in a clock
                       after an edge with ``rst_n`` low, no burst, interrupt or
                       source select before the testbench enables them, and a
                       calibration START during the histogram clear beginning in
                       cycle 193. Then fresh traffic on every unit with no clear
                       command, against the model: tags, counters, context
                       results, bins, coincidences, the wander snapshot and the
                       line counts of a timed-out calibration run
top-msr-carries        Measurement contexts on event times placed to the LSB
                       (mirrored lines, one phase, channel offsets) after counter
                       loads below time bit 39. Windows of 2^20 - 1, 2^20 and
                       2^20 + 1 LSB and longer end with carries into bits 20, 22
                       and 39, with starts one LSB inside, at and one LSB past
                       the end. Intervals, periods and frequencies borrow across
                       bits 20, 22, 30 and 39, over a few clocks and over 1 ms.
                       Offsets of 2^47 - 1 and -2^47, and offsets that put a
                       result at the top of the range, one below it and one above
                       it, check the sums, minimum, maximum and OVERRANGE counts
                       on all eight contexts
top-cmp-random         Compression on with sixteen channels at about 0.7 tags per
                       clock and host flushes, an overload burst and sparse
                       traffic with long and wide deltas: the ring decoded as the
                       host does against the model's plain stream, a decode from
                       every block start, and the ring and the unit's output bit
                       for bit against the model's encoder replaying the unit's
                       logged inputs
top-cmp-held           A host flush and the flush timeout, each with one and with
                       two tags held and no later traffic: nothing written before
                       the flush, then ``RING_HEAD`` and the timer interrupt
                       covering the single or pair
top-cmp-anchors        A rollover marker in a block's first slot after a held tag
                       released as a single, then an overflow record in a block's
                       first slot after a pair of held tags, with its flagged tag
                       full behind it and a triple after that. The ring is held
                       full after a DMA reset until one channel drops tags, its
                       counters give the tags ahead of the drops, and short tags
                       of a second channel bring two held tags to the block's
                       last slot. The host then frees the ring one block at a
                       time until the queue holds between half and three
                       quarters of its depth, and drives the flagged tag while
                       the ring is full again, so the loss is reported on that
                       tag and not by a tagless entry
top-cmp-deltas         Deltas of exactly 0, 2^14 - 1, 2^14, 2^24 - 1 and 2^24 from
                       channel offsets on mirrored lines, a delta above 2^40 after
                       a counter load, and a tag every period across the 58-bit
                       wrap, one of them coded across it next to the rollover
                       marker
top-cmp-modes          Compression turned off and on six times at one tag per
                       clock, turned off with tags held, DMA soft resets with tags
                       held and in mid-traffic, and an error stop with a flush
                       that writes nothing
top-cmp-held-full      The ring held full for 10,000 clocks at one tag per clock
                       with compression on, then released: overflow counts exact
                       and no loss after the release
top-cmp-stream         The stream target with compression, 2^16 tags at one per
                       clock with offsets at both ends of the range: no loss, no
                       overflow record, the stream rate judged and the
                       compression ratio printed and required to reach 2.5 tags
                       per record
top-check-faults       Faults planted in a copy of the top-corners log (two tags of
                       different channels swapped, two tags swapped in the ring
                       log alone, a tag written one slot up, a tag dropped, an
                       overflow count raised by one), each of which the top-level
                       checker must fail with the right kind of error
=====================  ============================================================

The stream tests (top-stream, top-stream-analysis, top-cmp-stream and the
longer runs made from them) judge their rate over the write window, which runs
from the clock in which the memory model completes the first burst to the clock
in which it completes the last. A run that writes n tags (counted in the
decoded ring with compression on) passes when its window is at most n + 61
clocks long, which is a rate of at least n / (n + 61) tags per clock (0.99907
at 2^16 tags and 0.99994 at 2^20). The 61 clocks are the drain of the last
burst (the flush timeout of 64 clocks that the testbench sets, and 16 beats)
and up to 12 clocks without a tag at the end of the offered stream, less the 31
clocks in which the first burst fills before the window opens. A run whose log
gives no rate fails.

``top-env`` and ``top-check-faults`` are one entry each in the list.
``top-env`` runs both simulators in one target, and ``top-check-faults`` runs
the checker alone on the log of ``top-corners-sim``. Every other test above
has a simulator half and a Verilator half in the list. The simulator half of
``top-smoke`` runs sixteen channels, two channels and a random start state,
and its Verilator half two channels. The
sixteen-channel Verilator build is made once and shared by the Verilator
halves, and so is the two-channel build of ``top-accuracy-short`` and
``top-offset-close``. ``top-no-hst`` (Verilator half at two channels) and
``top-wander-absent`` have builds of their own (``make
build-top-verilator-no-hst`` and ``build-top-verilator-no-wnd``), which
``make check`` makes one after the other beside the sixteen-channel build.
``top-reset-race-no-hst`` runs on the builds of ``top-no-hst``. Every
Verilator build of the top-level testbench runs the bound checkers'
assertions. A run goes on past an error and fails at its end on any error it
reported, as in the simulator.

``make check`` runs one half of most tests, and ``make check-full`` runs
``make check`` and then every half that it leaves out. A run of a top-level
test under Verilator takes about twice the CPU time of the same test under the
simulator, so the simulator half is the one kept, except where the Verilator
half is needed for the coverage:

* Both halves run in ``make check`` for the unit tests not named below, and
  for top-no-hst and top-reset-race-no-hst, whose simulator halves run sixteen
  channels and their Verilator halves two.
* Only the Verilator half runs in ``make check`` for top-main, top-wander-absent
  (the coverage report requires the counts of these two and top-no-hst, one
  run of each shipped build), top-cmp-held (four lines and two branches of
  ``hl_dma``), top-errors-wander (two lines), top-errors-analysis and
  top-errors-reg (a cover point each), and for top-hst-bounds, whose
  Verilator half takes less CPU time than its simulator half. Their
  simulator halves are listed apart (kind ``top-long``), and
  ``make check-top-long`` runs them.
* Only the simulator half runs in ``make check`` for every other top-level
  test, top-smoke among them. Their Verilator halves are listed apart (kind ``top-verilator-long``),
  and ``make check-top-verilator-long`` runs them.
* Only the simulator half runs in ``make check`` for the unit tests cap,
  cap-smoke, lane, mrg, msr, msr-acc and msr-cases. Their Verilator halves are
  listed apart (kind ``unit-long``), and ``make check-unit-long`` runs them.

Each half left out runs the same test, seed and checks as the half kept, which
runs under the simulator from a random start state and under Verilator from
random values of its own. Every bound checker's assertions run in both
simulators, and none uses a sequence operator that Verilator accepts without
checking. The coverage of ``make check`` has the same lines, branches and cover
points hit as that of every Verilator half of the list together (lines 4,807
of 4,825, branches 1,614 of 1,624 and 61 of 61 cover points, from the counts
of one run of each half). ``make test`` runs every row of the list.

A saturated histogram bin is not reached in simulation. It needs 2^32 hits on
one bin, about nine seconds of traffic at one hit per clock, and the
specification gives no way to preset a bin, because every write to the bin
range answers SLVERR. The bin proof covers saturation at two-bit bins.

Longer runs
-----------

These runs are kept out of the list for their run time and have make targets
of their own. Each top-level target runs the simulator half and then the
Verilator half (``-sim`` and ``-verilator`` targets run one), except
``test-top-accuracy``, which runs the simulator only.

========================  ========================================================
Target                    What it covers
========================  ========================================================
test-top-cal-reset-075    Code-density runs from the reset table on the
                          calibration source (channels 0 to 3, both polarities,
                          K = 14) at PVT scale 0.75, then random traffic on every
                          channel, tags and counters against the model
test-top-cal-reset-150    The same at PVT scale 1.5
test-top-cal-drift        Background runs on two live channels with the PVT scale
                          moved from 1.0 to 1.3 after the second run, every table
                          and tag against the model (the error against the true
                          edges is printed, not judged)
test-top-cal-source       ``CAL_SELECT`` on groups of channels under traffic, then
                          an offset run on the source with automatic load and the
                          loaded offsets applied on disabled channels
test-top-cal-swap         A swap of all sixteen channels in a burst near the
                          capture limit, twice, with random host tables
test-top-histogram        Both halves of top-histogram (the simulator half is
                          also in the list)
test-top-accuracy         The accuracy target: 2^18 hits per line, offsets from
                          2^10 pairs, 20,000 intervals of 10 ns to 1 us on the
                          two-channel build at PVT scales 0.75, 1.0, 1.5 and one
                          drawn from the seed, sigma and mean judged
test-top-stream-long      The stream target: top-stream-analysis with 2^20 tags,
                          every bin of every bank read back and the stream rate
                          judged
test-top-cmp-stream-long  The compressed stream target: top-cmp-stream with 2^20
                          tags into the memory model at a write latency of 100 to
                          400 clocks, with the stream rate judged and the
                          compression ratio required to reach 2.5 tags per record
test-cdt-long             The K = 24 run of the calibration unit test under the
                          simulator
check-top-verilator-long  The Verilator halves of kind ``top-verilator-long``
                          with both shared builds
check-top-long            The simulator halves of kind ``top-long``
check-unit-long           The Verilator halves of kind ``unit-long``
check-full                ``make check``, then ``check-top-long``,
                          ``check-top-verilator-long`` and ``check-unit-long``
                          side by side
========================  ========================================================

The targets ``test-top``, ``test-top-cal``, ``test-top-analysis-all``,
``test-top-hardening``, ``test-top-errors`` and ``test-top-cmp`` run groups of the top-level
tests above under both simulators. ``test-top-cal`` includes the longer
calibration runs.

Static checks and sign-off runs
-------------------------------

==================  ============================================================
Target              What it covers
==================  ============================================================
lint                Verilator ``-Wall`` and slang on each shipped build, with
                    the waivers and their reasons in ``rtl/lint_waivers.vlt``
elab                Each shipped build read by synthesis, which refuses
                    latches, combinational loops and undriven or multiply
                    driven nets
check-test-plan     This plan against the test list, the make targets and the
                    cover points
synth               Synthesis of the sixteen-channel build at the ASAP7 slow
                    corner and 480 MHz, with area, cell and macro counts and
                    the worst paths
pnr                 Synthesis, placement and routing of the build with two
                    channels and one histogram bank, and its figures
pnr-trials          Layout of one memory macro each with a few registers
                    around it, through the layout's settings
equiv               The routed netlist against its RTL in the equivalence
                    checker, macros compared at their pins
equiv-synth         The synthesized two-channel netlist against its RTL, as
                    ``equiv`` does
test-gate           ``main``, ``load-back`` (histogram bank 0),
                    ``accuracy-short`` (calibration) and ``cmp-random``
                    (compression on), or ``GATE_TESTS``, on the
                    synthesized two-channel netlist, started from unknown
                    values, with every control output required to be known
                    after reset, the RTL run beside the netlist on the same
                    inputs with every output and macro input compared, and the
                    results checked against the model
==================  ============================================================

Coverage
--------

``make coverage`` measures the line and branch coverage of ``rtl/`` and counts
the cover points below. Every Verilator build of a unit or top-level
testbench is made with line and user coverage, so the Verilator halves of the
tests in the list give the counts as they run, and no test is run twice for
them. The counts of all runs are merged, over the three shipped builds (the
full build, the build without hl_hst and the build without hl_wnd), and a
point of a source line counts as hit if any instance in any run hit it. A
line is hit when every coverage point whose lines include it was hit. The
target is 90% of lines and 90% of branches, where each arm of an ``if`` (an
``if`` without ``else`` included) and each ``case`` item is a branch.

Exclusions stand in ``dv/coverage/exclusions.txt``, a file pattern and line
range and a reason on each line. The simulation models of the register-file
macros are outside ``rtl/`` and are not measured. The report,
``build/coverage/report.txt``, gives the figures per file, the exclusions,
every cover point with its count and the lines and branches never hit.
``make check`` runs the report once its test groups have ended, and it fails
below either target or when a cover point was never hit.

Cover points
------------

Each cover point is a ``cover property`` in a checker bound to its unit
(``dv/bind/hl_<unit>_cover.sv``). The Verilator builds add the checkers of
the units in their file list to every testbench. The property's action counts
the hits, and at the end of a run every instance appends its counts to the
file named by ``+COVER_POINTS``, because a covergroup's coverage cannot be read
back under Verilator. The report adds the counts of all instances and runs.
Every point in the table must be hit.

============================  ================================================
Cover point                   Hit when
============================  ================================================
top-sixteen-at-once           All sixteen channels pass a tag to their analysis
                              lanes in the same clock
cap-two-edges                 A sample holds a rising and a falling edge
cap-missing-line              An edge is reported with a line missing
cap-calibration-hit           A line gives a calibration hit
crs-rollover-marker           A rollover marker is taken by the merge
crs-counter-load              The coarse counter is loaded
fin-rollover-edge             An edge is placed in a period before the sample's
                              own, where the sample's own count is the first
                              after the coarse counter wrapped to zero
fin-previous-period           An edge is placed in a period before the
                              sample's own
fin-offset-lowest             A tag leaves with the channel offset -32,768
fin-offset-highest            A tag leaves with the channel offset +32,767
fin-swap-in-flight            A table swap takes effect with edges in the time
                              computation
chq-queue-full                A channel queue holds 1,024 entries
chq-loss                      A channel loses a tag to a full queue
chq-gate-drop                 The gate filter drops a tag
chq-dead-time-drop            The dead-time filter drops a tag
chq-divider-drop              The event divider drops a tag
mrg-tie                       Both inputs of a merge node hold the same time
mrg-backpressure              A merge node holds its output for its consumer
dma-sixteen-bursts            Sixteen bursts are outstanding
dma-held-full-10000           The stream writer accepts a record after refusing
                              records for 10,000 clocks in a row
dma-half-beat                 A beat is written with one record of two
dma-reset-outstanding         A DMA soft reset starts with bursts outstanding
dma-error-stop                An error response stops the stream writer
dma-threshold-interrupt       The ring level reaches the interrupt threshold
dma-timer-interrupt           The interrupt timer expires
reg-write-slverr              A register write is answered with SLVERR
reg-read-slverr               A register read is answered with SLVERR
reg-apply                     An apply token is sent to the channels
cdt-timeout                   A calibration run reaches its time limit
cdt-offset-load               Offset calibration loads proposed offsets
cdt-reset-running             The calibration soft reset arrives during a run
cdt-host-meets-calibration    A host table write meets a calibration write
msr-interval                  A time interval result is accumulated
msr-armed-interval            An armed time interval result is accumulated
msr-pulse-width               A pulse width result is accumulated
msr-period                    A period result is accumulated
msr-frequency                 A frequency result is accumulated
msr-total-level               A totalize-by-level result is accumulated
msr-total-window              A totalize-by-window result is accumulated
msr-host-stop                 The host stops a running context
msr-count-limit               A context ends at its result count
hst-every-bank                All four histogram banks count a hit in one clock
hst-reset-running             The analysis soft reset reaches a running bank
hst-same-bin-repeat           A bank counts the same bin in two clocks in a row
hst-below-range               A stop falls before the first bin
hst-above-range               A stop falls after the last bin
hst-coincidence               A coincidence counter finds a coincidence
hst-coincidence-lost          An event is counted as lost by the coincidence
                              counters
wnd-missing-sample            A tau0 window has no tested or reference edge
wnd-ring-wrap                 A sample is written to the last slot of the ring
wnd-reset-running             The analysis soft reset reaches the wander unit
                              while its engine is busy
cmp-triple                    The encoder writes a triple (``cmp``)
cmp-pair                      The encoder writes a pair (``cmp``)
cmp-single                    The encoder writes a single (``cmp``)
cmp-anchor-overflow           A tag taken with compression on is written
                              full as the first tag of a block whose first
                              slot holds an overflow record (``cmp``)
cmp-anchor-rollover           The same behind a rollover marker in the
                              block's first slot (``cmp``)
cmp-anchor-reset              The first tag after a DMA soft reset that found
                              compression on and tags taken is written full
                              (``cmp``)
cmp-anchor-mode-on            The first tag taken after compression is turned
                              on is written full, in a block that already
                              holds a tag (``cmp``)
cmp-flush-one-held            A flush writes one held tag as a single
                              (``cmp``)
cmp-flush-two-held            A flush writes two held tags as a pair (``cmp``)
cmp-off-held                  Compression is turned off with tags held
                              (``cmp``)
cmp-queued-behind-tag         An entry is taken into the encoder's queue
                              while the head's flagged tag waits a clock
                              (``cmp``)
============================  ================================================

The compression points are counted at the encoder's ports, against the
records it takes and writes. Only ``cmp-queued-behind-tag`` reads two
internal signals of ``hl_cmp``, the take and the decision that the head needs
a second clock. Within ``make check`` they are hit only by the Verilator half of
the encoder unit test, because the top-level tests of that group leave
compression off and the Verilator halves of the top-level compression tests
run outside it. ``top-cmp-anchors``, ``top-cmp-held`` and ``top-cmp-modes``
drive the same cases at the top level, and their simulator halves run in
``make check``.

Proofs
------

``make formal`` runs the proofs below. Each is a SymbiYosys run at a small
size, and each property is also a concurrent assertion in a bound checker that
runs in the simulator tests. An unbounded proof is by k-induction or PDR. A
bounded proof holds from reset up to the depth given, and its covers show that
the case it is written for falls within that depth.

``make formal-msr-near`` and ``make formal-split`` (``formal-split-reg``,
``formal-split-cdt``, ``formal-split-dma`` and ``formal-split-pair``) are
outside ``make formal``. They are equivalence proofs in Yosys, which read the
earlier versions of the modules from the git history and so need a full clone,
and they have no bound checker. ``make formal`` also runs ``make
formal-head``, which compares the two forms of the histogram event buffer (with
and without registered head entries) with each other. It has no bound checker,
because no design holds both forms.

===============  ==========================================  ==============  ========================================
Proof            Property                                    Depth           Size
===============  ==========================================  ==============  ========================================
formal-cap       The held edge of a sample never meets a     Unbounded       Full size
                 new edge and follows the first edge of its
                 sample, no token sits beside a held edge,
                 and nothing leaves within six clocks of
                 ``busy`` low
formal-cap       The held edge has the smaller order key,    Unbounded,      Full size
                 or the same key with the first edge rising  covers to 14
formal-coarse    Coarse assignment is never off by a         Unbounded       Full widths, every code, table value,
                 period, wrap included                                       offset, count and held bit
formal-merge     Merge output never decreases in time, and   Unbounded       4 channels and the rollover source,
                 every queued record leaves exactly once                     depth-4 queues, times a fixed base
                                                                             (below the wrap, or mid-range) plus a
                                                                             free 6-bit offset
formal-merge     Both key compares of a node follow the      Complete (no    Every pair of 58-bit times less than
                 order of the specification                  state)          2^57 LSB apart, every two sources
formal-dma       No burst passes the host tail               Unbounded       Blocks of 4 records, 4 bursts in flight,
                                                                             ring of 8 records
formal-dma       Records leave in order, each at its ring    20, covers to   As above with a ring of 4 records, so
                 place and never past the tail               20              that the first write after the wrap
                                                                             (step 18) is within the depth
formal-swap      No tag mixes old and new tables             Unbounded,      Full size, host writes, swaps,
                                                             covers to 120   flushes and table soft resets free
formal-bin       Each histogram bin count equals its hits    Unbounded       8 bins of 2 bits, with forwarding and
                                                                             saturation, on two one-port copies and
                                                                             the live-value table
formal-live      The live-value table names the copy that    Unbounded       8 bins of 2 bits, reads, writes and
                 holds each bin's last write, and every                      clears free, with and without the
                 read returns that write                                     lookahead
formal-pair      Every time in a start or stop buffer of a   24              2 channels (the start channel, also a
                 bank lies within a quarter of the low-bit                   stop channel, and one stop channel),
                 compare span of the horizon                                 buffers of 3, 24-bit times, 18-bit
                                                                             compares (the bound is 16 clocks)
formal-msr-near  hl_msr_order equals its version before      Complete        Full size
                 the window-near clears were removed         (equivalence)
formal-split     hl_reg, hl_cdt and hl_dma each equal their  Complete        Full size, hl_reg also at 2 channels
                 version before their split into files       (equivalence)   and without hl_hst and hl_wnd
formal-split     hl_hst_pair equals its version before the   Complete        Full size
                 stops of a retiring clock got a round       (equivalence)
                 robin of their own
formal-head      An event buffer with registered head and    Unbounded       Depths 3, 8 and 16, 4-bit entries,
                 next outputs shows the same entries, flags                  pushes, pops and flushes free
                 and drops as one with the pending flag's
                 multiplexer
===============  ==========================================  ==============  ========================================

``make formal-cmp-track`` proves the properties of ``formal-cmp`` without
bound, by k-induction at depth 3, at the same reduced size and with the same
inputs free. It follows one record that the solver picks as it is taken, and
shows that the record comes out once, at its place among the records taken
since the last clear, and decodes to itself from the host decoder's reference
at that point. It also shows that the first tag of every block and after the
mode is turned on is full, that no more records come out than went in, that
the saved count is the tags written less their records, that the oldest stamp
is the arrival of the oldest record written or held, and that an idle encoder
holds nothing. A cover task reaches the followed record in
a triple, held and written by a release within depth 12.

The buffered compares of hl_hst use the low 24 time bits, which order two
times exactly while they are less than 2048 clocks apart. The bound checker on
every bank's pairing (``hl_hst_near_checker``) keeps a copy of each buffer and
requires every buffered time to stay within 1024 clocks of the horizon. It runs
in every test that includes hl_hst and reports the widest distance seen.
``top-hst-bounds`` drives the worst case that the specification allows, and
its buffered times stay within about 120 clocks of the horizon. At the proof's
size with three channels, a stop was seen to wait more than 16 clocks behind
a start channel that is also a stop channel, which is why the proof runs with
two. Its compares there are still exact, since they order times up to 32
clocks apart.

Mutants
-------

Thirty one-line faults are drawn with ``shuf`` across the units of the
time-tag path, half in control logic, each with an operator from a fixed list
(``dv/mutants/draw.py``). Ten more were drawn the same way, as added rows,
across the calibration and analysis units (``hl_lane``, ``hl_cdt``,
``hl_hst``, ``hl_msr`` and ``hl_wnd``). The hl_msr row M36 left the table when
its line, a clear of a flag that nothing reads while the window is closed, was
removed (``make formal-msr-near`` proves the module unchanged by it), and one
hl_msr row, M41, was drawn in its place. Twenty more, M42 to M61, were drawn
across ``hl_mrg``, ``hl_lane``, ``hl_cdt``, ``hl_hst``, ``hl_msr`` and ``hl_wnd``
with their own seed (``make mutants-draw MUTANT_DRAW_UNITS=... MUTANT_SEED=handloom3
MUTANT_FIRST=42 MUTANT_COUNT=20``), and a draw leaves out every line that already
has a row. ``hl_lane`` has five of the 804 lines in that pool and drew none
of them, so two more rows, M62 and M63, were drawn from ``hl_lane`` alone
(``MUTANT_CONTROL=0``, because all five of its lines are data path). Two of
the twenty first survived their tests and got new checks: M52 (the coincidence
close time's high word) is caught by the histogram test's snapshot case, which
reads each ``_LO`` register after one whose high word differs, and M60 (the
first sample skipping the maximum of the shortest window) by a run of the
wander short scenario whose largest step is its first. The merge node rows M53
and M55 left the table when the split compare of the merge node, the
coincidence unit, the bank pairing and the measurement order became one shared
function, which removed their lines, and two more ``hl_mrg`` rows, M64 and
M65, were drawn in their place. Rows M45 and M46 follow their lines into
``hl_cdt_count``, where the hit counting of the calibration unit moved, and
M46's text follows the rename of ``run_channel_reg`` to the port
``run_channel`` there. Rows M31, M42, M43 and M44 follow their lines into
``hl_cdt_control``, where the register port and the run sequencing of the
calibration unit moved.

Eight rows, M66 to M73, were drawn from the stream encoder (``hl_cmp`` and
``hl_cmp_step``), four of them in control logic, with ``make mutants-draw
MUTANT_DRAW_UNITS=cmp MUTANT_SEED=handloom-cmp MUTANT_FIRST=66 MUTANT_COUNT=8``,
and were committed before their first run. They are caught by the encoder unit
test under the simulator (``test-cmp-sim``), which takes under a second. The
stream writer's ``test-dma-sim`` takes about two seconds and runs with
compression off, so it codes no tag and was not chosen. All eight are killed.
M68 (the held tags released after every intake entry) and M72 (the anchor flag
updated only in steps that write no record) still write streams that decode to
their input, so the host decode of the bound checker passes them. They are
caught by the directed cases of the unit test, which compare the output record
for record with the coding of the specification.

Two rows, M74 and M75, were written by hand, not drawn, for the offset sums of
the calibration unit: M74 drops the registered carry between the halves of a
channel's sum, and M75 leaves the rounding increment out of the mean. Both were
committed before their first run and must be caught by ``test-cdt-sim``.

A second encoder in the unit test runs directed cases beside the random
traffic: the example of the specification with its printed words, its six
block-start cases and a wide tag into a block's first slot, the coding table at
every class bound, the 2^58 wrap and the borrow at bit 29, a release in the clock of a long
tag's take, mode changes (one of them for a single clock) and a DMA reset with
a tag held. Each checks the records written, the saved slots of every clock
and the count of ``released``. A watchdog ends the test at 1,000,000 clocks, so
a fault that stalls the intake fails the test instead of reaching the runner's
wall-clock limit. ``make mutants MUTANT_RUN_UNITS=cmp MUTANT_JOBS=2`` runs the
eight rows in about 8 s and 6 CPU-seconds.

The table ``dv/mutants/mutants.tsv`` keeps the old text, the new text and the
test that must catch each fault. ``make mutants`` applies each fault to a copy
of the tree and runs its test, and ``MUTANT_RUN_UNITS`` (unit names) or
``MUTANT_ONLY`` (row ids) runs part of the table. A unit's rows run once its
own tests pass (``dv/mutants/units.txt``). A mutant that does not build or
whose line is gone is an error, not a kill, and a wall-clock time-out is never
a kill. In a mutant run the simulator ends a test at its first error, which
already fails the test, so a fault that fails on every clock does not write a
log of many gigabytes. Every row is a deliberate
test bug and is only ever applied to a copy.
A row that survives and is equivalent to the design is proved so with
``make mutant-prove MUTANT=<id>``, which compares the mutated module with the
design in the equivalence checker eqy and passes only if every partition is
proved.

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
marked ``known-fail`` and is named in the README's known issues.

Unit tests
----------

=========  ==============================================================  ==================
Test       What it covers                                                  Expected values
=========  ==============================================================  ==================
ram        RAM wrapper in flip-flops and in macro tiles: read latency,     Model in the
           read during write, write masks, random traffic                  testbench
cap        Capture rules: bubbles, edges at the clock edge, two edges in   Python model
           one sample, dead time, window and guard, window misses,
           missing lines, calibration hits, apply and flush
fin        Time equation, period choice, held bit, straddling lines,       Equation in the
           offsets at both ends, offset rule, swap, reset table            testbench
chq        Filters and their order, counters, queue, loss runs, count      Model in the
           FIFO overflow, tagless loss entry, watermark, flush             testbench
mrg        Key order, ties, rollover marker, backpressure, winner          Priority queue in
           alternating every clock at one record per clock                 the testbench
dma        Ring layout, bursts, tail, flush and WSTRB, overflow records,   Ring model in the
           moderation, error stop, soft reset, stream rate                 testbench
reg        Register map against the C header, access types, SLVERR, W1C,   C header and the
           snapshots, apply, load, table port, soft resets, first access,  specification
           unit register port, unit resets and causes, offset load
lane       Lane delays over the whole offset range, both horizon bounds    Queue per lane in
           reached exactly, a disabled lane's offset changed with events   the testbench
           waiting, flushes and counter loads
cdt        Tables and windows for K = 14 and K = 24, one bin every clock,  Python model
           empty and single-hit lines, host writes meeting calibration
           writes, time-out, idle channel in background mode, offset
           runs, soft reset in mid-run with an access right after it
hst        One bin every clock, neighbouring bins, stops and starts out    Python model
           of time order by the largest bus step, several stops in one
           clock, out-of-range bins, readout, clear, coincidences, soft
           reset in mid-traffic, at 256 and 16,384 bins
msr-bus    Every mode on every context, results near the 48-bit limit,     Python model
           host stops, long windows and intervals
msr        Every mode at the normal rate and the capture limit, soft       Model in the
           reset in mid-run                                                testbench
msr-acc    Accumulators over 2^24 results of -2^47 and 2^47 - 1            Exact integer sums
msr-cases  Armed intervals with stops before arming and several readies,   Values in the
           N = 1, host stops with a pending start, an open window or a     testbench and the
           stop before the start time, results at +2^47 - 1, +2^47 and     Python model
           -2^47 + 1, long windows, soft reset with accesses around it
wnd        MTIE, TDEV sums, TIE sums over 4,300 samples with the ring      NumPy model
           wrapping and every deque growing, emptying and wrapping, at
           the minimum tau0, missing samples, snapshots, soft reset
=========  ==============================================================  ==================

Top-level tests
---------------

The top-level testbench drives a behavioural model of the delay-line macro
(four lines of 192 taps per channel, tap delays averaging 16 ps with +/-30%
mismatch, a PVT scale from 0.75 to 1.5, per-line skew, and random taps within
2 ps of the sampling edge). An AXI4 memory model answers writes after 100 to
400 clocks with random ready and injected errors, and a host model consumes the
ring.

=============  ============================================================
Test           What it covers
=============  ============================================================
top-main       Sixteen channels end to end with backpressure and an error
               response followed by a DMA soft reset
top-stream     One tag per clock into the memory model with no loss and no
               overflow record, with offsets at both ends of the range
top-corners    Rollover at a clock-edge hit, sixteen channels at one instant,
               ring held full for 10,000 clocks then released, drops at the
               end of traffic, offset apply on a live and an idle channel
top-resets     ``rst_n`` and each soft reset alone and in mid-traffic, with an
               access in the first clock after each
top-filters    Dead time, divider and gate filters, host table writes and
               swaps
top-cal-live   Calibration from live data, an edge every four clocks at PVT
               scale 1.5
top-cal-idle   An idle channel in background calibration times out and the
               others are still calibrated
top-analysis   Histograms, coincidences and intervals with offsets across
               the whole range and two-edge samples, sixteen channels at one
               instant, every measurement mode on every context, the
               analysis soft reset in mid-traffic, and a disabled channel's
               offset changed while fifteen run
top-wander     Wander at the minimum tau0 with windows missing a tested or a
               reference edge, and the analysis soft reset in mid-run
top-accuracy-  Calibration, offset calibration and intervals on the
short          two-channel build, tables and tags bit for bit
=============  ============================================================

Every test above runs under both simulators in the list. The sixteen-channel
Verilator build is made once and shared by the Verilator halves. The Verilator
halves of top-analysis, top-cal-live, top-cal-idle, top-accuracy-short and
top-stream-analysis are listed apart (kind ``top-verilator-long``), so
``make test`` and ``make check-top-verilator-long`` run them and ``make check``
does not. Their simulator halves run the same tests in less time, and the
coverage measured without them has the same lines, branches and cover points
hit. The list also
runs ``top-stream-analysis`` (the stream with every analysis unit loaded, at
2^16 tags), ``top-no-hst`` and ``top-wander-absent`` (the builds without hl_hst
and without hl_wnd), and ``top-check-faults``, which plants faults in a copy of
the top-corners log (two records swapped, a record moved in the ring, a tag
dropped, an overflow count raised by one) and requires the top-level checker to
fail on each.

Longer top-level runs have their own make targets and are not in the list:
``test-top-cal-reset-075`` and ``test-top-cal-reset-150`` (calibration from
reset), ``test-top-cal-drift`` (a scale change between background runs),
``test-top-cal-source`` (the calibration source path and offset run),
``test-top-cal-swap`` (a swap during a full-rate burst on all sixteen
channels), ``test-top-histogram`` (the histogram target), and the targets
``test-top-accuracy`` and ``test-top-stream-long`` (the stream target with every
analysis unit loaded, 2^20 tags).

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
============================  ================================================

Proofs
------

==============  ================================================================
Proof           Property
==============  ================================================================
formal-coarse   Coarse assignment is never off by a period, for every code,
                table value, offset, count and held bit, wrap included
formal-merge    Merge output never decreases in time, and every queued record
                leaves exactly once (4 channels, depth-4 FIFOs, depth 24)
formal-dma      The stream writer never passes the host tail and keeps record
                order
formal-swap     No tag mixes old and new tables: a table write never lands in a
                version that an edge in the time computation latched (without
                table soft resets)
formal-bin      Each histogram bin count equals its hits, with forwarding and
                saturation (eight bins of two bits)
==============  ================================================================

Mutants
-------

Thirty one-line faults are drawn with ``shuf`` across the units of the
time-tag path, half in control logic, each with an operator from a fixed list
(``dv/mutants/draw.py``). Ten more were drawn the same way, as added rows,
across the calibration and analysis units (``hl_lane``, ``hl_cdt``,
``hl_hst``, ``hl_msr`` and ``hl_wnd``). The hl_msr row M36 left the table when
its line, a clear of a flag that nothing reads while the window is closed, was
removed (``make formal-msr-near`` proves the module unchanged by it), and one
hl_msr row, M41, was drawn in its place.
The table ``dv/mutants/mutants.tsv`` keeps the old text, the new text and the
test that must catch each fault. ``make mutants`` applies each fault to a copy
of the tree and runs its test. A unit's rows run once its own tests pass
(``dv/mutants/units.txt``). A mutant that does not build or whose line is gone
is an error, not a kill, and a wall-clock time-out is never a kill.

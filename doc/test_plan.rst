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
           snapshots, apply, load, table port, soft resets, first access   specification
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
=============  ============================================================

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
==============  ================================================================

Mutants
-------

Thirty one-line faults are drawn with ``shuf`` across the units, half in
control logic, each with an operator from a fixed list (``dv/mutants/draw.py``).
The table ``dv/mutants/mutants.tsv`` keeps the old text, the new text and the
test that must catch each fault. ``make mutants`` applies each fault to a copy
of the tree and runs its test. A unit's rows run once its own tests pass
(``dv/mutants/units.txt``). A mutant that does not build or whose line is gone
is an error, not a kill, and a wall-clock time-out is never a kill.

Cases for units not built yet
-----------------------------

These cases go into the tests of the calibration and analysis units when they
are built.

* Calibration from reset at PVT scales 0.75 and 1.5, and a drift test in which
  the window-miss counter rises and a background run restores accuracy.
* Calibration from live data with an edge every four clocks at PVT scale 1.5.
* A channel without signal during background calibration: its run times out and
  the other channels are still calibrated.
* The offset of a disabled channel changed while other channels are live: no
  edge on a live lane is skipped or repeated.
* Coincidences, histograms and intervals with offsets that move pairs across
  clock boundaries and with two-edge samples.
* A table swap during a full-rate burst, and the proof that no tag mixes old and
  new tables.
* A tau0 window with missing tested edges.

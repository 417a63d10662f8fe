# Handloom-TDC

Handloom-TDC is the digital back end of a sixteen-channel time-to-digital
converter. It takes the sampled taps of one delay-line macro per channel (four
independent lines of 192 taps), turns every input edge into a 58-bit time tag
with a 0.51 ps LSB, and writes the tags of all channels as one time-ordered
stream into a ring in host memory over AXI4. Beside the stream it calibrates
the delay lines by code density, and it runs measurement contexts, histograms,
coincidence counters and wander statistics on the tags. Everything runs on one
480 MHz clock. This is release 1.1, which `BUILD_ID` reports as version 0x11.

```
            +--------------------------- hl_channel x 16 ---------------------------+
tap_data -->| hl_cap -----> hl_fin ------------> hl_chq --(queue)--+                |
            | capture,      tables, period       filters,          |                |
            | dead time     choice, offset       counters, loss    |                |
            +-----|------------^-----------------------|---------- | ---------------+
                  | cal hits   | tables                | lanes     v
cal_select <-- hl_cdt ---------+         hl_lane <-----+      hl_mrg ----> hl_dma ----> m_axi_*
               calibration               lane delays          17-way      128-bit
                                              |               merge       AXI4 writer
                                              v
                                 hl_msr, hl_hst, hl_wnd
                                 measurement, histograms and coincidences, wander
                          hl_crs: coarse count, rollover
s_axil_* <--> hl_reg (registers, apply token, interrupts, unit register port) --------> irq
```

## Features

- Three shipped builds: the full block, the block without the histogram and
  coincidence unit (`HAS_HST = 0`) and the block without the wander unit
  (`HAS_WND = 0`). `BUILD_ID` gives the release, the channel count and the
  units present, and the ranges of an absent unit answer SLVERR.
- Capture of rising and falling edges on four independent lines of 192 taps
  per channel, with a three-tap bubble filter, a window and guard per line, a
  dead time of two samples per polarity, and two edges from one sample kept in
  time order. A line without a transition takes the code of another line, and
  missing lines and window misses are counted.
- Coarse assignment from the average of the four lines, with half-open ranges,
  so an edge at the clock edge is never off by one period, and a 46-bit coarse
  counter with rollover markers and an `EPOCH` count. The counter can be
  loaded. A load is refused while a channel, the stream or an analysis unit is
  busy, so the analysis units need no reset after it.
- 58-bit tags in 64-bit records (0.5086 ps LSB, a 40.7-hour wrap), with
  rollover markers and overflow records in the same stream.
- Double-buffered 13-bit tables and window pairs per line in one-port RAM
  macros, reset to a linear 16 ps table. The host writes the inactive version
  and swaps it in between two samples, and no tag mixes two tables. The table
  soft reset is safe on running channels.
- Code-density calibration of one channel and polarity at a time, from live
  data or the calibration source, with 2^14 to 2^24 hits per line, single runs
  or background runs over every enabled channel, a settle time, a per-channel
  time limit and abort.
- Channel-offset calibration against a reference channel from the calibration
  source, over 2^M pairs (M up to 20), with proposals loaded by the host or
  automatically. Pairs with a close tag are left out and counted, and a channel
  with too many fails with `CAL_ERROR` instead of taking a biased offset.
- Signed 16-bit channel offsets, changed only on an idle channel.
- Per-channel edge select, gating by another channel, dead time and event
  divider, a 1,024-entry queue, and five 48-bit counters (accepted, filtered,
  lost, window misses, missing lines). Every loss is reported in the stream
  with its exact count, including drops at the end of traffic.
- A time-ordered 17-way merge at one record per clock, with watermarks so an
  idle channel never stalls it, and ties ordered by channel.
- A 128-bit AXI4 stream writer into a host ring of 8 KB to 2 GB, with 256-byte
  bursts, 16 bursts in flight, head and tail pointers, a flush timeout and
  command, threshold and timer interrupts, and a stop on SLVERR or DECERR with
  the failed address.
- Optional stream compression (`STREAM_CTRL.COMPRESS`), which packs up to
  three tags into one record, see below.
- An analysis bus that delays each channel's filtered tags by the whole-clock
  part of its offset, with a time horizon so the analysis units decide in time
  order whatever the arrival order.
- Eight measurement contexts (time interval, armed time interval, pulse width,
  period, frequency over M periods, totalize by level or in a window), each
  with a result offset and exact count, sum, sum of squares, minimum and
  maximum over up to 2^24 results, host stop, and snapshots with the start and
  end times.
- Four histogram banks of 16,384 32-bit bins with start-multistop binning at
  one hit per clock per bank, bin widths of 2^k LSB, an offset, run intervals
  with their open and close times, and counters for hits, underflow, overflow,
  saturation, lost stops and stops without a start. Sixteen coincidence
  counters over channel masks and polarities share one window.
- Wander: TE sampled once per tau0 (a clock count or one of six presets from
  1 ms to 1/30 s), unwrapped with the nominal period, with TIE sums, exact MTIE
  and the TDEV sums for n = 1 to 1,000 samples over a 4,096-sample ring,
  missing windows counted and skipped, and snapshots of every result.
- An AXI4-Lite register block with shadow registers applied by a token at a
  sample boundary, wide counters read through a snapshot, fifteen sticky
  interrupt causes, `rst_n` and five soft resets (channels, DMA, tables,
  calibration, analysis) that can be used in mid-traffic, and a register port
  to the calibration and analysis units. The C header is `sw/hl_tdc_regs.h`.

The specification is `doc/interface.rst`. The designers' view is
`doc/microarchitecture.rst`, the review of the plan `doc/design_review.rst` and
the test plan `doc/test_plan.rst`.

## Stream compression

With compression on, the stream writer codes each tag as its time difference
(delta) from the tag before it in the stream, on any channel, and packs up to
three tags into one 64-bit record. A tag whose delta is below 2^14 LSB (about
four periods) can go into a triple, and one below 2^24 LSB (about 8.5 us) into
a pair or a single. A tag with a wider delta is written as a plain tag record,
and so is the first tag of every 256-byte block of the ring, the first tag
after a DMA soft reset and the first tag after compression is turned on.
Rollover markers and overflow records are written unchanged. The encoder
(`hl_cmp`) sits in the stream writer between the record intake and the beat
buffer, so ring pointers, bursts, flushes, interrupts and errors count ring
records as before, whatever number of tags a record carries.

To turn compression on, write 1 to `STREAM_CTRL.COMPRESS` and then write
`APPLY`. The setting is shadowed, and the stream writer takes it between two
records in the clock after the `APPLY` write is accepted. Turning it off the
same way writes the tags that the encoder still holds ahead of the first plain
record. With `COMPRESS` at its reset value of 0 the stream is bit for bit the
plain stream of release 1.0.

The encoder holds up to two tags while it waits for partners. Held tags count
as records waiting for a burst, so a host flush (`DMA_CTRL.FLUSH`) or the
flush timeout writes them as a single or a pair. Set `FLUSH_TIMEOUT` if your
traffic can stop, or the last tags of a frame wait until their block is full.
A counter load is refused while a tag is held, so write `DMA_CTRL.FLUSH`
before a load. A DMA soft reset discards the held tags with the other waiting
records.

To decode the ring, you keep a reference time:

| Record | Action |
|---|---|
| Tag record | Output the tag and make its time the reference |
| Triple (kind 3), pair (kind 4) or single (kind 5) | For each entry from the lowest bits up, add its delta to the reference modulo 2^58, output a tag with the entry's edge and channel at that time, and make it the reference |
| Rollover marker or overflow record | As in the plain stream, reference unchanged |
| Reserved kind | Skip, reference unchanged |

You can start decoding at the first record of any 256-byte block (a record
number that is a multiple of 32), because a tag record always comes before
the first coded record of a block. The C header `sw/hl_tdc_regs.h` gives the
record kinds and the entry fields. A reader that does not know the three coded
kinds loses their tags, so use compression only with a reader that knows them.
The rules, the record layouts, the anchors at block starts and a worked example
are in the interface specification, section "Stream", subsection
"Compression".

The compression figures (ratio, stream target, ring held full, synthesis) are
in Measured results below.

## Building and testing

The test command is

```
make check
```

It runs four groups side by side: the top-level tests under the simulator, the
top-level tests under Verilator, the unit tests, and the static checks (the
lints and `make elab` side by side, then the proofs of `make formal` and the
mutants of `make mutants`). It then runs the coverage report
(`make coverage-report`) on the counts that the Verilator runs left, so
coverage costs no second run of any test. Every group runs to its end even
when another has failed. `lint` runs Verilator `-Wall` and slang on each
shipped build, with the waivers and their reasons in `rtl/lint_waivers.vlt`.
`elab` reads each shipped build in synthesis and refuses latches,
combinational loops and undriven or multiply driven nets. `make
check-test-plan`, which runs with the static checks, fails if the test plan
misses a test of the list or a cover point, or names one that does not exist.
Each test prints its wall and CPU time, and each group its total.

The tests are listed in `dv/testlist.txt`. Every unit and top-level test has a
simulator half and a Verilator half, and `make check` runs one or both of them.

```
make check-full
```

runs `make check` and then every half that it leaves out, through
`make check-top-long`, `make check-top-verilator-long` and
`make check-unit-long`. A half is left out only where the other half runs the
same test, seed and checks, and the coverage of `make check` is the same
without it. A top-level test takes about twice the CPU time under Verilator
that it takes under the simulator, so most top-level tests keep their
simulator half:

| Tests | Half in `make check` | Half added by `make check-full` |
|---|---|---|
| Unit tests ram, chq, fin, reg, dma, cmp, msr-bus, cdt, cdt-smoke, hst and wnd | Both | |
| Unit tests cap, cap-smoke, lane, mrg, msr, msr-acc and msr-cases | Simulator | Verilator (`make check-unit-long`) |
| top-env | Both, in one target | |
| top-no-hst and top-reset-race-no-hst | Both (sixteen channels under the simulator, two under Verilator) | |
| top-main, top-wander-absent, top-hst-bounds, top-cmp-held, top-errors-reg, top-errors-analysis and top-errors-wander | Verilator | Simulator (`make check-top-long`) |
| Every other top-level test, top-smoke and top-histogram among them | Simulator (for top-smoke at sixteen and two channels) | Verilator (`make check-top-verilator-long`) |

The model self-test (`model`) has no halves, and `top-check-faults` runs the
top-level checker on the simulator run of top-corners. The test plan
(`doc/test_plan.rst`) gives the lines, branches and cover points for which each
top-level Verilator half in `make check` is kept.

The proofs' properties are also written as concurrent assertions in the bound
checkers (`dv/bind/*checker*.sv`), and every checker runs under the simulator
in `make check`. The top-level testbench binds every checker but
`hl_channel_checker`, so each runs in top-corners, top-stream, top-resets and
the other top-level simulator halves of `make check`. The unit tests and
top-smoke bind them as follows, each in its simulator half:

| Checkers | Unit and smoke tests in `make check` |
|---|---|
| `hl_cap_checker` | cap, cap-smoke, cdt-smoke, top-smoke |
| `hl_crs_checker`, `hl_swap_checker` | fin |
| `hl_fin_checker`, `hl_fin_table_checker`, `hl_fin_lookup_checker` | fin, cdt-smoke, top-smoke |
| `hl_lane_checker` | lane |
| `hl_chq_checker` | chq, cdt-smoke, top-smoke |
| `hl_ram_fifo_checker` | chq, dma, cdt-smoke |
| `hl_mrg_checker` | mrg |
| `hl_dma_checker`, `hl_cmp_checker` | dma, top-smoke |
| `hl_cmp_internal_checker` | cmp, dma, top-smoke |
| `hl_reg_checker` | reg, top-smoke |
| `hl_cdt_checker` | cdt, cdt-smoke |
| `hl_ram_count_checker` | cdt, cdt-smoke, hst |
| `hl_unit_port_checker` | cdt, cdt-smoke, hst, msr, msr-bus, msr-cases, wnd |
| `hl_hst_checker`, `hl_hst_fifo_checker`, `hl_hst_bin_checker`, `hl_hst_pair_checker`, `hl_hst_step_checker`, `hl_hst_near_checker` | hst |
| `hl_msr_checker`, `hl_msr_context_checker` | msr, msr-bus, msr-cases |
| `hl_wnd_checker` | wnd |
| `hl_channel_checker` | top-smoke |

The sixteen-channel Verilator build of the top-level testbench
(`make build-top-verilator`) is made once and shared by the top-level tests,
and so is the two-channel one (`make build-top-verilator-two`) outside
`make check`. The two-channel builds without the histogram unit and without the
wander unit (`make build-top-verilator-no-hst` and `build-top-verilator-no-wnd`)
serve `top-no-hst`, `top-reset-race-no-hst` and `top-wander-absent`. Before
the Verilator tests start, `make check` makes the sixteen-channel build beside
the other two, which follow each other, because each compiles a testbench of
about 30 MB of C++ in up to 4 GB. The builds keep the capture line as a block of their own and the modules
apart, and count coverage in `rtl/` and the checkers only
(`dv/coverage/testbench.vlt`). Every Verilator run of the top-level testbench
checks the bound checkers' assertions, goes on past an error, and then fails on
any error in its output, which it keeps as `output.txt` in the run folder.

`make coverage` runs the Verilator halves that `make check` runs and then the
same report. It measures line and branch coverage of `rtl/` with Verilator,
merged over the three shipped builds, and counts the test plan's cover points,
which are cover properties in `dv/bind/hl_*_cover.sv` that count their own
hits. It fails below 90% of lines or branches, on any cover point never hit,
and on a missing build's counts. The exclusion file `dv/coverage/exclusions.txt`
excludes nothing in `rtl/`.

### Check time

The aims for `make check` are 30 minutes of wall time and 150 CPU-minutes on
eight cores, and at most 120 minutes on a machine with two. The job counts
follow `nproc` (`CHECK_TOP_JOBS`, `CHECK_TEST_JOBS`, `CHECK_VERILATOR_JOBS` and
`CHECK_FORMAL_JOBS` in the Makefile). On eight cores the top-level simulator
group runs four tests at a time, the unit and top-level Verilator groups three
each and the proofs four. On two cores every group runs one test at a time.
The Verilator build inside a test compiles on one job
(`CHECK_TEST_BUILD_JOBS`), the two top-level builds made side by side take half
the cores each (`CHECK_TOP_BUILD_JOBS`), and every simulator run simulates and
builds on one thread (see `tools/README.rst`). `dv/run_tests.sh` keeps the wall
and CPU time of every test in `build/tests/results-<kind>/<name>.time`.

In the last full run (see Measured results) the tests took 223 of the 321
CPU-minutes: 88 in the unit tests, 83 in the top-level simulator tests and 52
in the top-level Verilator tests. The sixteen-channel Verilator build took
1,476 s of wall and 1,527 s of user time, each Verilator lint of a shipped
build about 300 s on one thread, the proofs about 18 minutes of wall and the
mutants about 8. A top-level simulator test spends about 2 s compiling the
design and the rest simulating. The Verilator builds spend most of their time
in the C++ compiler, and the largest single file was the top-level
testbench's initial block, 58 MB of C++, because Verilator copied the host
model's register access into each of its 2,487 call sites.

Since that run, the host model makes its accesses through a class method, the
Verilator builds count no coverage in the testbenches and models, the
top-level Verilator builds are made two at a time, the three lints run side by
side, the Verilator builds of the unit tests whose runs take seconds are
compiled without optimization (`VERILATOR_UNOPTIMIZED`), the halves of `cdt`,
`hst`, `cdt-smoke` and `wnd` run as rows of their own, the top-level
simulator and unit groups run more tests at a time, the capture model finds
each transition map's lowest and highest code once instead of searching the
map several times, the top-level check decodes each distinct logged line once,
and a mutant's test ends at its first error instead of its hundredth. No test, check or case was
dropped. The parts were measured one at a time on the same shared eight-core
machine, with `VERILATOR_JOBS=2`:

| Part | Before | After | Measured by |
|---|---|---|---|
| Sixteen-channel Verilator build | 1,106 s, 1,391 CPU-s (conversion 227 s, the 58 MB file compiled in 749 s) | 691 s, 1,030 CPU-s (conversion 69 s, the file now 30 MB and compiled in 231 s); 512 s, 1,021 CPU-s in a second run | `make build-top-verilator` |
| Verilator half of `top-no-hst`, build and run | 1,131 s, 874 CPU-s in the last full run | 321 s, 435 CPU-s | `make test-top-no-hst-verilator` |
| Verilator half of `top-wander-absent`, build and run | 1,074 s, 952 CPU-s in the last full run | 288 s, 562 CPU-s | `make test-top-wander-absent-verilator` |
| Verilator half of `hst` | 467 s, 462 CPU-s | 268 s, 240 CPU-s | `make test-hst-verilator` |
| Verilator halves of `reg`, `mrg`, `msr-bus`, `lane`, `fin` and `chq`, without optimization | 140, 120, 103, 177, 59 and 58 CPU-s | 70, 80, 73, 79, 46 and 49 CPU-s | `make test-reg-verilator` and the others |
| Verilator half of `top-no-hst` with the design also compiled without optimization, not taken | 321 s, 435 CPU-s | 285 s, 469 CPU-s | `make test-top-no-hst-verilator` |
| Verilator half of `cdt-smoke` without optimization, not taken | 220 s, 356 CPU-s | 331 s, 359 CPU-s (the run grew from 31 s to 213 s) | `make test-cdt-smoke-verilator` |
| Run of `top-main` under Verilator, build excluded | 65.5 CPU-s | 62.8 CPU-s | `make test-top-main-verilator` (its run alone) |
| Run of `top-corners` under Verilator, build excluded | 346 s, 172 CPU-s in the last full run | 117 s, 116 CPU-s | `make test-top-corners-verilator` |
| Verilator lint of the full build | 271 s, 120 CPU-s | unchanged | `make lint-full` |
| The three lints and the elaboration check | one after another, about 300 s for each lint in the last full run | 146 s, 334 CPU-s side by side | `make -j 4 lint-full lint-no-hst lint-no-wnd elab`, as `make check` runs them |
| Top-level check (`dv/top/check_top.py`) on the 29 run folders of the last full run that it reads | 620 CPU-s in all, of which 111 for `top-stream-analysis`, 39 for `top-resets` and 34 for `top-histogram` | 327 CPU-s in all, of which 66, 23 and 14 | `python3 dv/top/check_top.py --simulator simulator <run folder>` under `/usr/bin/time`, two at a time |
| Top-level check with the histogram model's interval test inlined and the coincidence counters' events filtered before their sort, not taken | 327 CPU-s | 342 CPU-s, the same output on every folder but no gain beyond the shared machine's spread | `python3 dv/top/check_top.py` on the same 29 folders |
| Model self-tests | 4.9 and 5.8 CPU-s in two runs | 5.5 and 5.8 CPU-s in two runs | `python3 dv/model/test_model.py`, as `make test-model` runs it |

The runs of `top-main` under both simulators wrote the same event, ring,
memory and tap logs before and after the host model change, and so did the
simulator's run of `top-errors-reg`, which failed before and after it in the
same way, because its list of unmapped addresses still held `STREAM_CTRL`
(since taken out of that list, and the test passes). The Verilator
runs of `top-main`, `hst`, `reg`, `mrg`, `msr-bus`, `lane`, `fin` and `chq` hit
the same lines and branches of `rtl/` and counted the same cover points before
and after. The coverage of `top-no-hst` and `top-wander-absent` was not
compared. As rows of their own, the wander unit test's halves
(`make test-wnd-simulator`, 88 s and 116 CPU-s, and `make test-wnd-verilator`,
176 s and 198 CPU-s) and the calibration unit test's Verilator half
(`make test-cdt-verilator`, 377 s and 375 CPU-s, with the K = 24 run) passed.

The top-level check printed the same lines, byte for byte, and gave the same
verdict before and after the capture model and decoding changes on each of the
29 run folders of the last full run (`--simulator Verilator` for the Verilator
runs and `--channels 2` for `top-wander-absent`). `top-errors-reg` fails on
both for the reason given above. The capture model's search results, edges,
tokens, misses and calibration hits were also the same on 400 random
stimuli with random windows, guards, tokens, flushes and calibration
selections, and `make test-model` passes. The capture unit test passes
(`make test-cap-sim`), and the calibration unit test's check
(`dv/unit/cdt/check_cdt.py`) printed the same lines on the four logs of the
last full run (both seeds, the random start and the Verilator run). That check
took 62 to 93 CPU-s on each log before and after (since cut, see below). The
top-level tests whose folders
were not in that run, the compression tests among them, were not timed. The
top-level check took about 10 of the 135 CPU-minutes of the top-level tests in
the last full run, so the change saves about 5 CPU-minutes.

A mutant's catching test ends at its first error, which fails the test just as
the hundredth did, because the simulator exits with an error and every recipe
stops on it. A fault that the model comparison catches after the simulation
runs as before. Four mutants, each killed under both limits:

| Mutant | Caught by | Errors at 100 | CPU-s at 100 | CPU-s at 1 |
|---|---|---|---|---|
| M01 | `test-cap-sim`, model comparison | 0 | 24.7 | 24.0 |
| M03 | `test-cap-sim`, bound checker | 37 | 19.5 | 18.6 |
| M59 | `test-msr-bus-sim`, bound checker | 66 | 7.5 | 2.9 |
| M34 | `test-hst-sim`, testbench | 100 | 63.6 | 18.5 |

These were measured with `python3 dv/mutants/run.py --only <id> --jobs 1
--error-limit 100`, then `--error-limit 1`, under `/usr/bin/time`.

Two changes came after these measurements. The groups beside the top-level
Verilator builds run at a lower priority (`CHECK_NICE`), because those builds
are the longest chain of the check: in two full runs the builds took 1,692 s
of wall before and 993 s and 1,053 s after. And the Verilator run of the
capture line's hierarchical block starts once (`dv/verilator_hier.mk`), where
Verilator's own makefile could start it twice under a parallel make and
compile against half-written headers, which failed the smoke test's build in
one full run.

The last full run (`.ci/run` on a clean clone, nothing else on the machine)
took 2,056 s of wall and 244 CPU-minutes: 70.8 CPU-minutes in the top-level
simulator tests, 65.6 in the unit tests, 14.2 in the top-level Verilator
tests, 34 in the three top-level Verilator builds, 13 in the mutants, and the
rest in the lints, the elaboration check, the proofs and the coverage report.
Both aims were missed.

#### Changes since the last full run

Since that run, the following changes were made. Every case, check, proof and
mutant still runs in `make check` in at least one simulator, and no threshold
changed.

* Each test keeps its cheaper half in `make check` where the coverage allows,
  and `make check-full` runs the other halves (see the table of halves above).
  The simulator halves of seven top-level tests, the Verilator halves of five
  top-level tests (top-corners, top-errors-cal, top-errors-dma, top-filters and
  top-smoke) and of seven unit tests moved to `make check-full`, and the
  simulator halves of top-errors-cal, top-errors-dma and top-filters came back
  to `make check`. The simulator half of top-smoke also runs the two-channel
  build that its Verilator half runs.
* The calibration unit check finds the start and abort writes once for all
  status reads, where it searched every host request for each of about 34,000
  status reads.
* Every simulator run simulates and builds on one thread, every Verilator build
  inside a test compiles on one job, and each top-level build made beside
  another takes half the cores. More threads and jobs than cores cost CPU time
  in every case measured.
* A mutant is checked to build with slang instead of a Verilator lint.
* `dv/run_tests.sh` reads the whole list before it starts the first test. It
  read the list line by line while the tests ran, so an edit to the list
  during a run changed the tests that ran.

The parts were measured one at a time on the shared eight-core machine, with
other work running on it (a load of 12 to 25):

| Part | Before | After | Measured by |
|---|---|---|---|
| Calibration unit check on the Verilator log, with the K = 24 run | 36.6 CPU-s | 7.2 CPU-s, the same lines printed | `python3 dv/unit/cdt/check_cdt.py <log>` under `/usr/bin/time` |
| The same check on the three simulator logs (two seeds and the random start) | 28.0, 28.5 and 28.6 CPU-s | 0.8, 0.9 and 1.1 CPU-s, the same lines printed | as above |
| The same check on a simulator log with the BUSY bit flipped in every 40th status read | | the same 839 errors as before the change | as above |
| Simulator run of the calibration smoke test, seed 1 | 20.3, 19.8 and 18.7 CPU-s | 14.0 and 13.4 CPU-s on one thread (14.5 with the build alone on one thread, 18.8 with the simulation alone) | `make test-cdt-smoke-sim`, its first run, under `/usr/bin/time` |
| Simulator run of top-main | 21.9 CPU-s, 15.8 s | 19.8 CPU-s, 17.8 s, the same event, ring, memory and tap logs | `make test-top-main-sim`, its run alone |
| Verilator build of the measurement bus testbench, on one core | 29.1 CPU-s on eight jobs | 20.3 CPU-s on one job | `make test-msr-bus-verilator`, its build alone under `taskset` |
| Mutants M06 and M59 | 13 CPU-s | 9 CPU-s | `python3 dv/mutants/run.py --only M06 M59 --jobs 1` |

Each group was then run alone, two tests at a time, with `VERILATOR_JOBS=1`:

| Group | Tests | CPU-minutes | Measured by |
|---|---|---|---|
| Unit tests, the list before the changes | 23 | 25.6 (msr-acc, msr, msr-bus and msr-cases with the simulator on one thread) | `dv/run_tests.sh dv/testlist.txt unit` |
| Unit tests, the new list | 23 | 16.7 | as above, with the earlier builds removed |
| Unit test halves outside `make check` | 7 | 6.7 | `make check-unit-long` |
| Top-level simulator tests, the list before the changes | 39 | 24.6, of which 2.6 for top-smoke with its Verilator half | `dv/run_tests.sh dv/testlist.txt top` |
| Simulator half of top-smoke, the new row | 1 | 0.1 (5.9 CPU-s) | `make test-top-smoke-simulator` |
| Top-level Verilator tests, the list before the changes, with the builds without the histogram and wander units | 12 | 13.7 | `dv/run_tests.sh dv/testlist.txt top-verilator` |
| Sixteen-channel Verilator build | 1 | 6.8 (409 CPU-s, 333 s on two jobs, 3.6 GB at most) | `make build-top-verilator` under `/usr/bin/time -v` |
| Two-channel Verilator build | 1 | 3.9 (236 CPU-s, 2.2 GB at most) | `make build-top-verilator-two` |
| Top-level Verilator halves outside `make check`, the list before the changes | 23 | 26.2, against 15.0 for their simulator halves | `make check-top-verilator-long` |
| Verilator half of top-histogram, new in `make check-full` | 1 | 7.1 (426 CPU-s, 428 s), passed | `make test-top-histogram-verilator` |
| Proofs | 10 targets | 15.3 (920 CPU-s, 472 s, 0.9 GB at most), every proof passed | `make -j 2 formal` under `/usr/bin/time -v` |
| Mutants | 69 | 4.6 (274 CPU-s, 114 s), 69 of 69 killed or waived | `make mutants MUTANT_JOBS=2` |
| The three lints and the elaboration check, one after another | 4 targets | 3.3 (195 CPU-s, 195 s, 1.3 GB at most) | `make -j 1 lint-full lint-no-hst lint-no-wnd elab` under `/usr/bin/time -v` |

From these figures the new `make check` takes about 77 CPU-minutes when its
groups run one after another: 19.9 in the top-level simulator tests (24.6
less 4.8 for the seven simulator halves and the top-smoke row that left, plus
0.1 for the new top-smoke row), 17.0 in the top-level Verilator group (6.8 for
the sixteen-channel build and 10.2 for the eight tests, the builds without the
histogram and wander units included), 16.7 in the unit tests and 23.2 in the
static checks (15.3 for the proofs, 4.6 for the mutants and 3.3 for the lints
and the elaboration check, which took 5.6 side by side in the earlier
measurement). The coverage of the new `make check` is the same as in the last
full run: lines 99.6% (4,807 of 4,825), branches 99.4% (1,614 of 1,624) and 61
of 61 cover points. It was measured by `python3 dv/coverage/report.py`, as
`make coverage-report` runs it, on the counts that the runs above left for the
Verilator halves of the new `make check`.

`make check-full` adds about 52 CPU-minutes to these: 2.2 for the seven
simulator halves, 43.1 for the Verilator halves of `make check-top-verilator-long`
with the two-channel build (26.2, 3.4 for the four halves that joined them, 2.5
for top-smoke's, 7.1 for top-histogram's and 3.9 for the build) and 6.7 for
`make check-unit-long`.

These figures come from groups run alone, two tests at a time. The full run
that followed the changes (`.ci/run` on a clean clone of the final code, with
the proof of the histogram event buffer's two forms added to `make formal` and
nothing else heavy on the machine) took 1,287 s of wall time and 120.8
CPU-minutes (6,942 s user, 303 s system): 28.4 CPU-minutes in the top-level
simulator tests, 23.6 in the unit tests, 4.0 in the top-level Verilator tests,
21.7 in the three top-level Verilator builds (670 s of wall), 6.9 in the
mutants, and the rest in the lints, the elaboration check, the proofs and the
coverage report. Both aims are met: 30 minutes and 150 CPU-minutes. A run of
the code before the second round of timing changes and without that proof,
with a layout, a synthesis and three design changes running beside it, took
1,177 s and 90.7 CPU-minutes and failed on one mutant that the capture change
had let survive (M04, since killed by a new check of the capture unit test).
The run of the final code, with the histogram pairing and measurement carries
tests added, took 909 s and 89.2 CPU-minutes (5,139 s user, 213 s system): 22.7
CPU-minutes in the top-level simulator tests, 17.4 in the unit tests, 3.0 in
the top-level Verilator tests, 17.7 in the three top-level Verilator builds
(548 s of wall) and 3.8 in the mutants, with nothing else heavy on the
machine. On two cores every group
runs one test at a time on one thread, so the check should take about half
its CPU time in wall time, about an hour, inside CI's 120 minutes; no run on
two cores was made.

The largest memory peaks measured were 3.6 GB for the sixteen-channel
Verilator build on two jobs, 2.2 GB for the two-channel build, 2.1 GB for the
calibration unit check on the log with the K = 24 run, 0.9 GB for the proofs
and 0.8 GB for the top-level check, under `/usr/bin/time -v`, and 1.3 GB for
the lints one after another. On two cores the largest sum of these peaks
that can meet is about 10 GB: the two top-level builds side by side, the
calibration unit check, a top-level check and the lints. The peak of the
sixteen-channel build on four jobs, as an eight-core machine makes it, was not
measured.


`make synth` synthesizes the sixteen-channel build for the ASAP7 slow corner at
480 MHz, `make layout-synth` the build with two channels and one histogram
bank, and each fails when its build misses the limit that `syn/README.rst`
gives for it. `make pnr` places and routes the two-channel build. The tools, their versions and the step
each one runs are listed in `tools/README.rst`.

Some runs are kept out of `make check` for their run time. Each has its own
make target:

| Target | What it runs |
|---|---|
| `make test-top-stream-long` | The stream target, 2^20 tags, with every analysis unit loaded |
| `make test-top-cmp-stream-long` | The compressed stream target, 2^20 tags, under both simulators |
| `make test-top-accuracy` | The interval accuracy target on the two-channel build, simulator only |
| `make test-top-histogram` | The histogram intake target under both simulators (its simulator half is also in `make check`) |
| `make check-full` | `make check`, then `make check-top-long`, `make check-top-verilator-long` and `make check-unit-long` side by side |
| `make check-top-long` | The simulator halves of top-main, top-wander-absent, top-hst-bounds, top-cmp-held, top-errors-reg, top-errors-analysis and top-errors-wander, whose Verilator halves run in `make check` |
| `make check-top-verilator-long` | The Verilator halves of every top-level test whose simulator half runs in `make check` alone (top-smoke and top-histogram among them), with the two-channel Verilator build |
| `make check-unit-long` | The Verilator halves of the unit tests cap, cap-smoke, lane, mrg, msr, msr-acc and msr-cases, whose simulator halves run in `make check` |
| `make test-top-cal-reset-075`, `test-top-cal-reset-150`, `test-top-cal-drift`, `test-top-cal-source`, `test-top-cal-swap` | Further top-level calibration tests |
| `make test-cdt-long` | The K = 24 calibration unit run under the simulator |
| `make formal-split` | The proofs that splitting hl_reg, hl_cdt and hl_dma into files changed no logic, and that the pairing of the histogram banks with the retiring clock's round robin apart equals its version before (read the files before and after each change from the git history) |
| `make formal-msr-near` | The proof that removing the window-near clears left hl_msr_order unchanged (reads the earlier file from the git history) |
| `make synth` | Synthesis of the sixteen-channel build, judged against its limit |
| `make layout-synth` | Synthesis of the two-channel, one-bank build, judged against its limit |
| `make pnr` | Synthesis and layout of the two-channel, one-bank build, and its figures |
| `make pnr-trials` | Layout trials of one memory macro each, through the layout's settings (see `syn/README.rst`) |
| `make equiv` | Equivalence of the routed netlist and its RTL |
| `make equiv-synth` | Equivalence of the synthesized two-channel netlist and its RTL |
| `make test-gate` | The top-level tests `main`, `load-back` (a histogram bank), `accuracy-short` (calibration) and `cmp-random` (compression on) on the synthesized two-channel netlist, from unknown values, each with every control output checked to be known after reset and the RTL run beside the netlist on the same inputs |
| `make mutant-prove MUTANT=<id>` | The equivalence proof of one mutant row |

## Layout size

Place and route runs on the build with two channels and one histogram bank
(`CHANNELS = 2`, `HST_BANKS = 1`), with every unit present. The full block has
about 1.6 million cells, far past the 40,000 cells at which the requirements let
a block be laid out at a reduced size, and the two-channel build is the
smallest that still has a merge tree and a pair of channels for the histograms
and coincidence counters. Even so it has about 463,600 cells after synthesis,
because the calibration, measurement, histogram and wander units do not scale
with the channel count. The sixteen-channel build is synthesized and timed by
`make synth`.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Stream rate, 2^20 tags, write latency 100 to 400 clocks, all sixteen channels at one edge every four clocks into the histograms, coincidence counters and eight contexts | 0.99999 tags per clock (1,048,584 tags in a write window of 1,048,599 clocks) under both simulators, no loss, no overflow record, every bin, counter and context result equal to the model; 14 min 43 s under the simulator and 48 min 35 s under Verilator with its build, checker peak 13.3 GB | 1 tag per clock, judged as at least n / (n + 61) over the write window (0.99994 at 2^20 tags) | `make test-top-stream-long` |
| Interval accuracy, 2^18-hit calibration, offset calibration, 20,000 intervals of 10 ns to 1 us, PVT scale 0.75 | sigma 3.156 ps, mean +0.002 ps, on the one-port storage | sigma at most 6 ps, mean at most 1 ps | `make test-top-accuracy` |
| The same at PVT scale 1.0 | sigma 4.028 ps, mean -0.294 ps | as above | `make test-top-accuracy` |
| The same at PVT scale 1.5 | sigma 5.441 ps, mean +0.258 ps | as above | `make test-top-accuracy` |
| The same at a PVT scale drawn in 0.75 to 1.5 with seed 1 (1.0241) | sigma 3.950 ps, mean +0.397 ps | as above | `make test-top-accuracy` |
| Mean interval error after an offset run on a source that breaks the four-period rule, 2^14-hit calibration, 2,000 intervals, two channels | mean -0.586 ps, sigma 7.402 ps, 683 pairs left out as close | mean at most 1 ps (the sigma target is for a 2^18-hit calibration) | `make test-top-offset-close-sim` |
| Histogram intake, four banks, one bank in a single bin | 4.000 hits per clock (20,480 stops per bank in 20,482 clocks), every bin equal to the model | 4 hits per clock | `make test-top-histogram-sim` |
| Histogram pairing buffers, every stop channel of two banks at the capture limit, start channel idle and then busy | buffered times at most 120 clocks from the horizon, every result equal to the model | 1,024 clocks | `make test-top-hst-bounds-sim` |
| Counter load with an analysis unit busy | refused with `ERROR.LOAD` by an open bank, running coincidence counters, a running context, a wander run and a bank just closed; accepted loads back and forward then need no soft reset, and every tag, bin, context and wander result equals the model | | `make test-top-load-guard` |
| Calibration START during the histogram clear after a time-out or an abort | every START ignored until `BUSY` falls after `CLEARING`, the next run's tables equal to the model | | `make test-top-cal-clear` |
| Ring held full for 10,000 clocks at one tag per clock | every loss reported with its exact count, order kept | | `make test-top-corners` |
| Compressed stream target, 2^20 tags at one tag per clock, write latency 100 to 400 clocks | Verilator half: 1,048,578 tags in 356,966 ring records, 2.937 tags per record, no loss, no overflow record, the ring decoded equal to the model's plain stream and bit for bit equal to the model's encoder (on the RTL before the second round of timing changes, which left the stream writer alone); the simulator half gave 356,964 records before this release's encoder changes | no loss; at least 2.5 tags per record | `make test-top-cmp-stream-long-verilator`, `make test-top-cmp-stream-long-sim` |
| Compressed stream, 2^16 tags at one tag per clock | 2.937 tags per record under both simulators, no loss, no overflow record | at least 2.5 tags per record | `make test-top-cmp-stream` |
| Ring held full for 10,000 clocks at one tag per clock, compression on | every loss reported with its exact count, no loss after the release | | `make test-top-cmp-held-full` |
| Sixteen-channel build, slow corner | 530,982 um2, 1,582,251 cells, 331,366 flops, 161 macros; worst ideal slack +43.0 ps, no endpoint failing; 108 ps to spare by the layout estimate, the latest paths under the 60 ps mark (3.5 to 20.6 ps, see Known issues); within the limit of `make synth` | 480 MHz; ideal slack at least 0 with no endpoint failing, estimated slack at least 0, and the synthesis notes' 60 ps mark | `make synth` |
| Two-channel, one-bank build, slow corner | 159,988 um2, 460,663 cells, 108,022 flops, 43 macros; worst ideal slack +85.6 ps, no endpoint failing; 119 ps to spare by the layout estimate, the latest paths under the 60 ps mark (14.9 to 15.8 ps); within the limit of `make layout-synth` | as above | `make layout-synth` |
| Stream encoder and stream writer alone, slow corner | `hl_cmp` 430.5 um2, 742 flops, 286 ps to spare by the layout estimate, worst ideal slack +245 ps; `hl_dma` 3,616.2 um2, 3,504 flops, 200 ps to spare, worst ideal slack +254 ps; no path under the 60 ps mark in either | 480 MHz | `make synth SYNTH_TOP=hl_cmp`, `make synth SYNTH_TOP=hl_dma` |
| Layout of the two-channel, one-bank build | every net routed, 0 router violations, final GDS written; setup +379.1 ps (WC) and +1,072.0 ps (BC); hold +37.0 ps (WC) and +13.7 ps (BC); 540,153 cells, 43 macros, 169,147 um2 of cells at 42.0% utilization; the flow took 22 min 3 s from the synthesized netlist to the final GDS on four threads, with `make check` and a synthesis beside it | every net routed, no violation, no negative slack at WC and BC | `make pnr` |
| Equivalence of the routed two-channel netlist and its RTL, from a two-clock reset | equal: 3,292 compare points (285 outputs, 3,007 macro pins), and 219,334 between the netlist and its copy-free form; 11 min 23 s, 14.1 GB, with `make check` beside it | | `make equiv` |
| Register, calibration and stream writer units before and after their split into files | equal: 4,313, 9,569 and 19,004 equivalence points proven (hl_reg also at `CHANNELS = 2`, with and without the histogram and wander units) | | `make formal-split` |
| Gate-level tests, synthesized two-channel netlist from unknown values | `main`, `load-back`, `accuracy-short` and `cmp-random` (compression on: 930 tags in 434 ring records, equal to the model's encoder) pass, every control output known after reset, every output and macro input equal to the RTL's in every clock (about 9 minutes for the four, with `make check` and the equivalence check beside them) | | `make test-gate` |
| Line coverage of `rtl/`, three shipped builds | 99.7% (5,171 of 5,187) | 90% | `make coverage` (the counts of `make check`'s Verilator runs) |
| Branch coverage of `rtl/` | 99.4% (1,709 of 1,720) | 90% | `make coverage` |
| Test plan cover points | 62 of 62 hit, the eleven compression points among them | every point | `make coverage` |
| Mutants | 71 of 71 killed or proved equivalent: 69 killed, 2 waived as proved equivalent (M33, M37; M33's proof ran on the histogram registers before their address decode was registered, and on the current module it did not end within 15 minutes); M74 and M75, written by hand for the calibration unit's offset sums, among the killed | | `make mutants` |
| `make check` on eight cores | 15.2 minutes (909 s) and 89.2 CPU-minutes (5,139 s user, 213 s system) in `.ci/run` on a clean clone, with nothing else heavy on the machine, on the RTL before the registered data reset; every test, proof and mutant passed. On the final RTL, with a layout, the equivalence check and the gate-level tests beside it, every test group passed; the run's time, coverage and mutant figures were not read before this was written | 30 minutes, 150 CPU-minutes | `.ci/run` |

The stream target was run under both simulators on the RTL before the second
round of timing repairs, which changed the histogram, measurement, wander,
calibration, channel queue and encoder structures named in `syn/README.rst`
without changing their behaviour, and not on the final RTL. The
accuracy target and the Verilator halves of the tests that run only in `make
check-full` were last run on release 1.1 as it first landed, before its timing
changes, and not on the final RTL, apart from the Verilator halves of
`top-cal-write-swaps` and `top-reset-race`, which passed on the RTL before the
second round, and of `top-hst-pairing` and `top-msr-carries`, which passed on
that RTL too. The Verilator
halves of `test-top-cal-reset-075`, `test-top-cal-reset-150`,
`test-top-cal-drift`, `test-top-cal-source` and `test-top-cal-swap` passed
before the storage change and were not run again after it.

The proofs in `make formal` pass: capture output order and the key order of
the two edges of one sample (both unbounded, full size), coarse assignment
(unbounded), merge order and exactly-once delivery (unbounded, four channels,
depth-4 queues, times from two fixed bases plus a 6-bit offset), the merge
node's key compares for every pair of 58-bit times, the stream writer's tail
rule (unbounded at reduced size) and record order (bounded, depth 20, on a ring
of four records, which reaches the first write after the wrap at step 18), the
table swap rule on the one-port table storage (unbounded, with table soft
resets free), the histogram bin counts with forwarding on the two copies
(k-induction, eight bins of two bits), the live-value table naming the copy
with each bin's last write (unbounded, with and without the lookahead), the
queue wrapper's exactly-once in-order delivery and port schedule (unbounded,
at four sizes) and the histogram pairing buffer bound (bounded, depth 24, two
channels, buffers of three entries), and the stream encoder at 10-bit times
and blocks of four records with clear, release, mode and intake free: every
record taken comes out once, in order, and decodes to itself, no more records
come out than went in, the first tag of every block and after the mode is
turned on is full, and an idle encoder holds nothing (unbounded, k-induction
at depth 3, `make formal-cmp-track`; also bounded to depth 8 with its covers,
`make formal-cmp`). The same proof shows that the entry the encoder keeps at
its head for a second clock is never a pair. `make formal-head` shows that the
histogram event buffer with registered head entries presents the same entries,
flags and drops as the buffer without them (unbounded, by PDR). Each proved
property is also a bound assertion in the simulator tests, apart from the
comparison of the two buffer forms, which no single design holds.

## Known issues

Release 1.1 has every feature of release 1.0 and stream compression, and no
data corruption or hang is known. The layout of the two-channel build with the
stream encoder routes clean with positive slack at both corners and is proved
equal to its RTL (see Measured results).

- The first layout of this release (`make pnr` at 45% utilization, a
  placement density of 0.60 and 2 um macro halos) stopped in global routing on
  congestion: the hold repair after global routing added 21,574 buffers to the
  52,773 of clock tree synthesis, and the overflow in the corner that holds the
  input pins grew past the router's limit. The second attempt, at 40%
  utilization, a density of 0.42 and 4 um halos, routed clean, and so did the
  same settings on the final RTL, in one attempt. No clock, port delay or rule
  was changed.
- Heralded filtering, the next feature, is specified (`doc/interface.rst`,
  section "Stream", subsection "Heralded filters", with its register block
  and the `BUILD_ID` field of the filter count), and the reference model and
  the top-level checker have the filters (`make test-model` checks every
  worked example of the specification). The filters are not built yet: every
  shipped build reads 0 filters in `BUILD_ID`, the filter registers answer
  SLVERR, and the stream passes the merge's records unchanged, as the
  specification says of a build without filters.
- The synthesis figures cannot show every path that layout breaks. The
  capture-to-idle path that failed the earlier layout by 308.1 ps had about a
  nanosecond to spare by every figure up to clock tree synthesis and lost it
  in global routing, where nets near the input pins were detoured (see
  `syn/README.rst`, "Reading the slack"). The idle flag now takes a registered
  transition flag per line, so no tap register reaches it in one clock.
- In `make check` the compression cover points are hit by the Verilator
  halves of the encoder unit test and of `top-cmp-held`. The other top-level
  tests of the check leave compression off, and the Verilator halves of the
  other six compression tests run in `make check-full`. Two points are counted conservatively at the
  encoder's ports. `cmp-flush-two-held` counts a flush only when two tags were
  held at the start of its clock, and `cmp-anchor-mode-on` only when the block
  already holds a tag.
- The encoder branch that kept the queue's tail in place while the head's
  flagged tag waited a clock could not be reached: the entry left at the head
  for a second clock is never a pair. `make formal-cmp-track` proves this
  without bound, and the branch was removed. The directed case that was to
  reach it (two overflow records with wide tags around a held tag) is in the
  encoder unit test, and the cover point `cmp-queued-behind-tag` counts the
  nearest reachable state, an entry taken while the head's flagged tag waits.
- The storage sits in one-port `fakeram7` macros, because the register-file
  macros did not route (see `syn/README.rst`). The histogram banks pay for it:
  two copies of every bin and a live-value table of 16,384 flip-flops per bank,
  so the sixteen-channel build grew from 297,650 to 520,255 um2 and from
  1,091,528 to 1,472,896 cells (`make synth`).
- Neither build meets the 60 ps mark of the synthesis notes by the estimate,
  which is why the limits of `make synth` and `make layout-synth` ask only
  that no path fails the estimate. In the sixteen-channel build the latest
  paths run from the register block's unit address to a histogram bank's
  table lookup (3.5 ps), from a bank's clear flag to the histogram register
  read data (16.5 ps), inside a calibration histogram's write stage
  (20.3 ps) and between two merge inputs' keys (20.6 ps). In the two-channel
  build they run to the same table lookup (14.9 ps) and from the analysis soft
  reset's busy flag to a measurement context's far open time (15.2 to
  15.8 ps). The estimate shows four paths of each kind, so more may be under
  the mark (`syn/README.rst`, "Results").
- The data registers reset from a registered copy of the reset in the
  measurement, histogram, calibration and channel capture units, the stream
  writer and the register block (the microarchitecture's "Resets"). The
  wander unit, the measurement order stage (whose registers `formal-msr-near`
  pairs by name with an earlier commit) and the channel counters (which the
  `counter_value` port reads in every clock) keep `rst_n` on every register.
  That each moved register keeps the two rules of that section was read from
  the RTL and tested, in the unit tests and in `top-reset-pulse` with resets
  of one and two clocks in mid-traffic; it is not proved.
- Synthesis is not part of `make check`, so a change can move these figures
  without failing the check.
- `make check` meets its aims on this eight-core machine (15.2 minutes and
  89.2 CPU-minutes in `.ci/run` on a clean clone, see Check time). On two
  cores it should take about an hour by its CPU time; no run on two cores was
  made.
- The accuracy target was last run on release 1.1 as it first landed, before
  its timing changes (registered transition flags in capture, the wander
  unit's sums in parts, the encoder's registered selects and the histogram
  event buffers' registered heads), and not on the final RTL, where its short
  version passes in `make check`. The stream target was last run before the
  second round of timing repairs.
- The calibration unit test's close-tag case expects every channel of its
  M = 4 offset run to complete, but channel 5, with 30% doubled tags, can
  legally have 2^M pairs left out first and fail with `CAL_STATUS.CLOSE`. That
  happens on about 7% of seeds: seed 24 fails the case under the simulator,
  with the design and the log checker in agreement. The seeds of `make check`
  pass. The case's stimulus or its check must change; neither was changed.
- The same test's close-pair traffic gives each event a random fraction of a
  period plus 32 LSB of jitter either way, so a channel's tags can go back in
  time, which capture never delivers. The design judges such a tag close only
  to the tags before it in arrival order, and the log checker's model by the
  distance either way, so on seeds 28 and 29 they disagree on the clock in
  which a channel fails with `CAL_ERROR`. The traffic should keep each
  channel's times in order; it was not changed.
- The calibration checker's count bound (`hl_cdt_checker`) compares the line
  counts of a finished run with the hit count that the next START has already
  taken, although `CAL_LINE_COUNT` keeps the last run's counts until the next
  run begins. A run with a smaller K after a finished run with a larger K
  trips it falsely. The held-swap cases of the calibration unit test, which
  follow the K = 24 run, begin with a calibration soft reset to step around it.
  The checker was not changed.
- The calibration unit judges a tag close only to the tags of the eight
  capture cycles before it, a limit that the specification does not give. It
  can matter only for a tag whose time was raised to the time of the tag
  before it.
- A table entry reaches the table only in a clock without a lookup on its
  channel. Capture never hands a channel edges in three clocks in a row, and a
  bound assertion checks this at the time computation's input in every test
  that builds a channel. The unit test of the time computation (`fin`) used to
  drive an edge in every clock, which capture cannot deliver and under which
  table writes would wait without end. Its capture model now keeps the dead
  time and the held-edge rule, with every phase and check unchanged, and it
  has fewer held edges than before (236 against 825 with seed 1).
- The equivalence check of the synthesized and routed netlists compares the
  copies that synthesis makes of some registers with their sources, assuming
  that each copy starts like its source after the reset. Every copy takes a
  constant in reset or loads from the same source in every clock, but that is
  read from the netlist and seen in the lockstep runs of `make test-gate`, not
  proved. An RTL value read past the end of a vector may take any value in the
  netlist.
- `make test-gate` bins about a quarter of a stop per clock in its histogram
  test, so the neighbouring and repeated bins of `top-hst-storage` are not
  driven at gate level.
- Mutant M37 became equivalent when the deque store moved to one port, because
  the front entry is now held from the push on. It is proved equivalent with
  the RAM macros as black boxes (`make mutant-prove MUTANT=M37` with the top
  and files in its row).
- The histogram stop buffers take a pop as a pending flag and move their
  entries in the next clock, and their pop is still decided from the compares
  and the arbitration of its own clock. The start buffer and the coincidence
  step buffers now present registered head and next entries
  (`make formal-head` proves both forms alike), and the pairing compares each
  stop with both starts and the horizon before the start buffer's valid flags
  select a result.
- The merge order and delivery proof takes times from two fixed bases plus a
  6-bit offset. A depth-24 proof with times free apart from the
  specification's rules did not get past step 5 with any engine (bitwuzla,
  yices, abc bmc3, 3 to 10 minutes each), so the node compares are proved for
  every pair of 58-bit times instead. The stream writer's tail proof runs at a
  reduced ring size.
- hl_hst compares buffered times on their low 24 bits, which is exact while
  every buffered time stays within 1,024 clocks of the horizon. A bound
  assertion checks this in every test with hl_hst, and `formal-pair` proves it
  at a small size to depth 24 with two channels. With three channels the
  16-clock bound of that proof fails at step 21, where a stop waits behind a
  start channel that is also a stop channel, although the compares in that
  trace are still exact. At full size the bound is argued, not proven.
- Bins are exact only while the bank's LOST counter is 0. A saturated bin is
  reached only in the bin proof: it needs 2^32 hits on one bin, and the host
  cannot preset a bin.
- The stream target takes about 15 minutes under the simulator and 49 minutes
  under Verilator with its build, on eight shared cores, and its checker needs
  up to 13.3 GB. Its two halves should not run at the same time on a machine
  with less than 32 GB.
- `make test-top-offset-close` uses 2^14-hit tables and 2,000 intervals, so it
  enforces the mean error target only. Its sigma (about 7.4 ps) is above the
  6 ps target, which applies to the 2^18-hit calibration of
  `make test-top-accuracy`. `make test-top-accuracy-short` runs 300 intervals
  and checks its tables and tags bit for bit, but judges no accuracy target.
- An offset run on a source that breaks the four-period rule now fails its
  channels (`CAL_ERROR`, `CAL_CLOSE_MASK`) instead of proposing biased offsets.
  Close tags are judged on raw times, so a channel that keeps only one edge of
  a close pair cannot see the pair, and its partner is left out only if the
  reference saw it.
- A table soft reset makes the channels ready 17 clocks later than the rewrite
  alone takes, because it waits for the edges already accepted to leave the
  time computation.
- `test-top-hst-close` closes banks while stops are still being lost, reads the
  counters in the first access after the bank reads idle and clears at the
  first idle clock the host reaches. The host makes one access every few
  clocks, so a count pending for a single clock can still slip between
  accesses.
- The model saturates loss reports at 2^48 - 1 (`make test-model`). No
  top-level test reaches it.
- `make formal-msr-near`, the proof that removing the window-near clears
  left hl_msr_order unchanged, reads the earlier file from the git history, so
  it needs a full clone. It is not in `make formal`.
- A measurement run starts about 21 clocks after its START write, at a time the
  host reads back in the snapshot, and a host stop ends at the horizon the
  context has reached, a few clocks behind the bus.
- The model decides a counter load from the host's own accesses and status
  reads. It does not decide a load written while a tag may still be in an
  analysis lane or waiting for the horizon; the checker fails such a test
  instead of guessing, so every load in the tests is made clear of traffic. In
  `test-top-load-guard` the load refused by a bank just closed is shown by the
  bank's `CLOSE` time read afterwards, because its status already reads idle.
- No drawn mutant falls on the analysis term of the counter load guard. The
  register unit test checks the refusal directly.
- The calibration tests use their own checker, because the top-level checker
  predicts tags from the linear table only.
- The top-level checker imports every plugin checker, so a fault in one of
  them fails every top-level test.
- The capture unit test's Verilator build finds its modules through a library
  search path, so it counts no cover points. Its lines and branches are
  counted.
- Uncalibrated tags read about one tap delay plus the line skew late (12 to
  47 ps at PVT scale 1.0), and on the reset table an edge first seen in a
  sample that could not accept it is accepted from a later sample. Both are
  specified, and calibration removes them.
- As the specification says, a channel soft reset discards the tags still in
  the channel pipelines, and a DMA soft reset the records waiting for a burst.
  Neither writes an overflow record, so the host cannot count what was
  discarded.
- Some features are tested at unit level only or in part: wander presets 2
  to 6 are checked for their tau0 and start, but only preset 1 runs windows
  (`make test-wnd`); no test makes `CTX_LOST` non-zero, which the
  specification rules out within the capture limits; calibration with
  K = 24 runs only in `make test-cdt-long` and the calibration unit test's
  Verilator half; measurement accumulators reach 2^24 results only in
  `make test-msr-acc`.
- `make formal-split` reads the files before and after each split from the git
  history, so it needs a full clone. It is not in `make check`.

# Handloom-TDC

Handloom-TDC is the digital back end of a sixteen-channel time-to-digital
converter. It takes the sampled taps of one delay-line macro per channel (four
independent lines of 192 taps), turns every input edge into a 58-bit time tag
with a 0.51 ps LSB, and writes the tags of all channels as one time-ordered
stream into a ring in host memory over AXI4. Beside the stream it calibrates
the delay lines by code density, and it runs measurement contexts, histograms,
coincidence counters and wander statistics on the tags. Everything runs on one
480 MHz clock.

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

- Capture of rising and falling edges on four lines per channel with a bubble
  filter, a per-line window and guard, a dead time of two samples per polarity,
  and two edges from one sample kept in time order.
- Coarse assignment by the fine code's place against the period boundary, and a
  46-bit coarse counter with rollover markers.
- Double-buffered 13-bit tables in register-file macros, reset to a linear
  16 ps table, with host writes and swaps at a sample boundary.
- Code-density calibration of one channel and polarity at a time, from live
  data or the calibration source, with 2^14 to 2^24 hits per line, single runs
  or background runs over every enabled channel, a per-channel time limit, and
  channel-offset calibration against a reference channel.
- Signed 16-bit channel offsets, changed only on an idle channel.
- Per-channel edge select, gating by another channel, dead time and event
  divider, a 1,024-entry queue, and loss reported in the stream.
- A time-ordered 17-way merge at one record per clock, with watermarks so an
  idle channel never stalls it.
- A 128-bit AXI4 stream writer with 256-byte bursts, 16 bursts in flight, a
  host ring with head and tail, flush, interrupt moderation and error stop.
- An analysis bus that delays each channel's filtered tags by the whole-clock
  part of its offset, with a time horizon so the analysis units decide in time
  order whatever the arrival order.
- Eight measurement contexts (time interval, armed time interval, pulse width,
  period, frequency over N periods, totalize by level or window) with exact
  count, sum and sum of squares over up to 2^24 results.
- Four histogram banks of 16,384 32-bit bins with start-multistop binning at
  one hit per clock per bank, and sixteen coincidence counters over channel
  masks with one window.
- TE sampling at tau0, TIE sums, exact MTIE and the TDEV sums for n = 1 to
  1,000 samples over a 4,096-sample ring.
- An AXI4-Lite register block with shadow registers, an apply token,
  interrupts, a build ID and a register port to the calibration and analysis
  units. The C header is `sw/hl_tdc_regs.h`.

The specification is `doc/interface.rst`. The designers' view is
`doc/microarchitecture.rst`, the review of the plan `doc/design_review.rst` and
the test plan `doc/test_plan.rst`.

## Building and testing

The test command is

```
make check
```

It runs four groups side by side: the top-level tests under the simulator, the
top-level tests under Verilator, the unit tests, and `make lint elab` followed
by the proofs (`make formal`) and the mutants (`make mutants`). The simulator
and unit groups run two tests at a time and the Verilator group three. `lint`
runs Verilator `-Wall` and slang on each shipped build, with the waivers and
their reasons in `rtl/lint_waivers.vlt`. The tests are listed in
`dv/testlist.txt`, and every unit and top-level test runs under the simulator
and under Verilator. The sixteen-channel Verilator build
(`make build-top-verilator`) is made once and shared by the top-level tests. It
builds the capture line as a block of its own and keeps the modules apart,
which brings its build to about four minutes here. `elab` reads each shipped
build in synthesis and refuses latches, combinational loops and undriven or
multiply driven nets.
`make synth` synthesizes the sixteen-channel build for the ASAP7 slow corner at
480 MHz (see `syn/README.rst`). The tools, their versions and the step each one
runs are listed in `tools/README.rst`.

Some runs are kept out of `make check` for their run time. Each has its own
make target:

| Target | What it runs |
|---|---|
| `make test-top-stream-long` | The stream target, 2^20 tags, with every analysis unit loaded |
| `make test-top-accuracy` | The interval accuracy target on the two-channel build, simulator only |
| `make test-top-histogram` | The histogram intake target |
| `make test-top-cal-reset-075`, `test-top-cal-reset-150`, `test-top-cal-drift`, `test-top-cal-source`, `test-top-cal-swap` | Further top-level calibration tests |
| `make test-cdt-long` | The K = 24 calibration unit run under the simulator |
| `make formal-msr-near` | The proof that removing the window-near clears left hl_msr_order unchanged (reads the earlier file from the git history) |

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Stream rate, 2^20 tags, write latency 100 to 400 clocks, all sixteen channels at one edge every four clocks into the histograms, coincidence counters and eight contexts | 1.0000 tags per clock (1,048,584 records in 1,048,599 clocks), no loss, no overflow record, every bin, counter and context result equal to the model | 1 tag per clock | `make test-top-stream-long-sim` |
| Interval accuracy, 2^18-hit calibration, offset calibration, 20,000 intervals of 10 ns to 1 us, PVT scale 0.75 | sigma 3.155 ps, mean +0.019 ps | sigma at most 6 ps, mean at most 1 ps | `make test-top-accuracy` |
| The same at PVT scale 1.0 | sigma 4.034 ps, mean -0.281 ps | as above | `make test-top-accuracy` |
| The same at PVT scale 1.5 | sigma 5.448 ps, mean +0.201 ps | as above | `make test-top-accuracy` |
| The same at a PVT scale drawn in 0.75 to 1.5 with seed 1 (1.0241) | sigma 3.962 ps, mean +0.391 ps | as above | `make test-top-accuracy` |
| Histogram intake, four banks, one bank in a single bin | 4.000 hits per clock (20,480 stops per bank in 20,482 clocks), every bin equal to the model | 4 hits per clock | `make test-top-histogram-sim` |
| Ring held full for 10,000 clocks at one tag per clock | every loss reported with its exact count, order kept | | `make test-top-corners` |
| Sixteen-channel build, slow corner | 293,630 um2, 1,064,120 cells, 522 macros; 134 ps to spare by the layout estimate, worst ideal slack -180 ps in the histogram start buffers (see the known issues) | 480 MHz | `make synth` |
| Mutants | 40 of 40 killed or waived: 38 killed, 2 waived as equivalent | | `make mutants` |

The proofs in `make formal` pass: capture output order (unbounded), coarse
assignment (unbounded), merge order and exactly-once delivery (unbounded, see
the known issues for its time window), the stream writer's tail rule
(unbounded at reduced size) and record order (bounded, depth 18), the table
swap rule (unbounded, without table soft resets) and the histogram bin counts
with forwarding (unbounded, eight bins of two bits).

## Known issues

- The full build misses 480 MHz in synthesis by 180 ps in the ideal figure
  (`make synth`, slacks by ideal clocks and wires by fan-out), and meets it
  with 134 ps to spare by the layout estimate. The ideal miss is in the start
  buffers of the histogram banks, where the pop that follows the horizon
  compare and the bank's arbitration loads every entry of a shifting buffer.
  Two rounds of changes were made for the clock: the coincidence window
  compare and the lost counters of hl_hst were split, its RAM write port was
  registered, the far-window distance of hl_msr was split in two halves, and
  the registers that drive a bank's 64 macros and the measurement horizon are
  copied by synthesis. The start buffer was not changed. No layout has been
  run.
- The stream target with analysis load (`make test-top-stream-long-sim`)
  took 57 minutes here, most of it in the checker, which needs up to about
  12 GB. Its Verilator half has not been run. CI runs it at 2^16 tags under
  both simulators.
- The longer top-level tests outside `make check` (`test-top-cal-reset-075`,
  `test-top-cal-reset-150`, `test-top-cal-drift`, `test-top-cal-source`,
  `test-top-cal-swap` and `test-top-histogram`) have passed under the simulator
  only. Their Verilator halves have not been run.
- A table soft reset with edges still in a channel pipeline can give those
  edges entries of either table. The specification tells you to set the channel
  bit in the same write. The swap proof assumes no table soft reset.
- A table soft reset during a calibration write phase leaves a mixed table. The
  specification tells you to stop calibration first; the hardware does not
  prevent it.
- An offset calibration run needs calibration-source edges of the calibrated
  polarity at least four periods apart, as the specification states. A faster
  source biases the proposals (about +22 ps of mean interval error was seen
  with a source toggling every 0.5 to 1 period).
- hl_hst compares buffered times on their low 24 bits, which is exact while
  every event leaves its buffer within a bounded time. That bound is argued,
  not proven. Pairing and the coincidence step order are checked in simulation
  only, and bins are exact only while the bank's LOST counter is 0. Saturated
  bins are covered by the bin proof only, since 2^32 hits are out of reach in
  simulation.
- No test closes a histogram interval while a lost count is still on its way
  to the counter, so the rule that an idle bank has no count pending is held
  by a bound assertion but no test fails without it. Histogram saturation is
  reached only in the bin proof, and a register access during the analysis
  soft reset only in the unit tests, because the top-level host makes one
  access at a time.
- `make formal-msr-near`, the proof that removing the window-near clears
  left hl_msr_order unchanged, reads the earlier file from the git history, so
  it needs a full clone. It is not in `make formal`.
- A measurement run starts about 21 clocks after its START write, at a time the
  host reads back in the snapshot, and a host stop ends at the horizon the
  context has reached, a few clocks behind the bus.
- The per-channel order clamp now forgets the last time at a counter load, so
  a load that moves the count back does not hold new tags to an old time. No
  test loads the counter backwards with tags on both sides yet.
- After a counter load the analysis units must be cleared with the analysis
  soft reset, and a wander run must be stopped first. The units do not detect a
  load themselves.
- Coverage (`make coverage`, 90% of lines and branches) and place and route
  (`make pnr`) are not set up yet and have not been run.
- The merge proof takes times from two fixed bases plus a 6-bit offset, one
  base just below the wrap. Other times are covered by simulation only. The
  stream writer's order proof is bounded at depth 18, three steps short of the
  first wrapped ring write, and its tail proof runs at a reduced ring size.
- The key-order property of the two edges of one sample is checked in
  simulation only. Its proof did not finish.
- The calibration tests use their own checker, because the top-level checker
  predicts tags from the linear table only.
- The top-level checker imports every plugin checker, so a fault in one of
  them fails every top-level test, and the model's loss accounting does not
  model counts saturating at 2^48 - 1, which no test reaches.
- Uncalibrated tags read about one tap delay plus the line skew late (12 to
  47 ps at PVT scale 1.0), and on the reset table an edge first seen in a
  sample that could not accept it is accepted from a later sample. Both are
  specified, and calibration removes them.
- Tags still in the channel pipelines at a channel soft reset, and records
  waiting for a burst at a DMA soft reset, are discarded without an overflow
  record.
- `.ci/run`, which runs `make check`, took 28 minutes on eight cores here on a
  clean clone, with the proofs and mutants the last to end. That is within the
  45-minute limit but over the ten-minute aim for lint, test and elab.

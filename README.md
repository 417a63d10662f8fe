# Handloom-TDC

Handloom-TDC is the digital back end of a sixteen-channel time-to-digital
converter. It takes the sampled taps of one delay-line macro per channel (four
independent lines of 192 taps), turns every input edge into a 58-bit time tag
with a 0.51 ps LSB, and writes the tags of all channels as one time-ordered
stream into a ring in host memory over AXI4. Everything runs on one 480 MHz
clock.

```
            +--------------------------- hl_channel x 16 ---------------------------+
tap_data -->| hl_cap -----> hl_fin ------------> hl_chq --(queue)--+                |
            | capture,      tables, period       filters,          |                |
            | dead time     choice, offset       counters, loss    |                |
            +------------------------^---------------------------- | ---------------+
                                     |                             v
                          hl_crs ----+---(rollover)---------> hl_mrg ----> hl_dma ----> m_axi_*
                          coarse count                        17-way      128-bit
                                                              merge       AXI4 writer
s_axil_* <--> hl_reg (registers, apply token, interrupts) ----------------------------> irq
```

## Features

- Capture of rising and falling edges on four lines per channel with a bubble
  filter, a per-line window and guard, a dead time of two samples per polarity,
  and two edges from one sample kept in time order.
- Coarse assignment by the fine code's place against the period boundary, and a
  46-bit coarse counter with rollover markers.
- Double-buffered 13-bit tables in register-file macros, reset to a linear
  16 ps table, with host writes and swaps at a sample boundary.
- Signed 16-bit channel offsets, changed only on an idle channel.
- Per-channel edge select, gating by another channel, dead time and event
  divider, a 1,024-entry queue, and loss reported in the stream.
- A time-ordered 17-way merge at one record per clock, with watermarks so an
  idle channel never stalls it.
- A 128-bit AXI4 stream writer with 256-byte bursts, 16 bursts in flight, a
  host ring with head and tail, flush, interrupt moderation and error stop.
- An AXI4-Lite register block with shadow registers, an apply token,
  interrupts and a build ID. The C header is `sw/hl_tdc_regs.h`.

The specification is `doc/interface.rst`. The designers' view is
`doc/microarchitecture.rst`, the review of the plan `doc/design_review.rst` and
the test plan `doc/test_plan.rst`.

## Building and testing

The test command is

```
make check
```

It runs `make lint test elab`, then the proofs (`make formal`) and the mutants
(`make mutants`). `lint` runs Verilator `-Wall` and slang on each shipped build,
with the waivers and their reasons in `rtl/lint_waivers.vlt`. `test` runs every
test in `dv/testlist.txt`, and every RTL test runs under the simulator and under Verilator.
`elab` reads the whole design in synthesis and refuses latches, combinational
loops and undriven or multiply driven nets. `make synth` synthesizes the
sixteen-channel build for the ASAP7 slow corner at 480 MHz (see
`syn/README.rst`). The tools, their versions and the step each one runs are
listed in `tools/README.rst`. A full `make check` takes about 25 minutes on
eight cores, most of it the Verilator build of the sixteen-channel top.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Stream rate, 2^20 tags, write latency 100 to 400 clocks | 1.0000 tags per clock, no loss, no overflow record | 1 tag per clock | `make test-top-stream-long` |
| Stream rate, 2^16 tags | 0.9997 tags per clock, no loss | 1 tag per clock | `make test-top-stream` |
| Ring held full for 10,000 clocks at one tag per clock | every loss reported with its exact count, order kept | | `make test-top-corners` |
| Sixteen-channel build, slow corner | 113,800 um2, 446,277 cells, 194 macros, worst slack +58 ps (about +117 ps by the layout estimate) | 480 MHz | `make synth` |
| Simulator speed, sixteen-channel top | 5,500 to 16,700 clocks per second under the simulator, 2,100 to 2,460 under Verilator | | `make test-top-stream` |
| Mutants | 29 of 30 killed, 1 waived as equivalent | | `make mutants` |

The proofs in `make formal` pass: capture output order (unbounded), coarse
assignment (unbounded), merge order and exactly-once delivery (unbounded, see
the known issues for its time window), and the stream writer's tail rule
(unbounded at reduced size) and record order (bounded, depth 18).

## Known issues

- The calibration unit (hl_cdt), the measurement contexts (hl_msr), the
  histogram and coincidence unit (hl_hst) and the wander unit (hl_wnd) are not
  built. Their register ranges return SLVERR, and `HAS_HST` and `HAS_WND` only
  change the build ID. The interval accuracy target and the histogram intake
  target are therefore not measured.
- The analysis bus lane delays are not built. The lanes leave the channel
  filters undelayed.
- Coverage (`make coverage`, 90% of lines and branches) and place and route
  (`make pnr`) are not set up yet and have not been run.
- The full build meets 480 MHz with 58 ps of slack before layout. No layout
  has been run, and the merge tree holds the worst paths.
- The merge proof takes times from two fixed bases plus a 6-bit offset, one
  base just below the wrap. Other times are covered by simulation only. The
  stream writer's order proof is bounded at depth 18, three steps short of the
  first wrapped ring write, and its tail proof runs at a reduced ring size.
- The key-order property of the two edges of one sample is checked in
  simulation only. Its proof did not finish.
- The top-level tests do not drive the dead time, divider, gate, table writes
  and swaps or the calibration source. Those are covered by the unit tests only.
- The top-level checker works out merge order, loss accounting and ring layout
  itself instead of calling the reference model's stream module, so those rules
  exist twice in the testbench code. There are also two AXI4 write memory
  models, one for the stream writer's unit test and one for the top level.
- Uncalibrated tags read about one tap delay plus the line skew late (12 to
  47 ps at PVT scale 1.0), and on the reset table an edge first seen in a
  sample that could not accept it is accepted from a later sample. Both are
  specified, and calibration removes them.
- Tags still in the channel pipelines at a channel soft reset, and records
  waiting for a burst at a DMA soft reset, are discarded without an overflow
  record.
- `make check` takes about 25 minutes, over the ten-minute aim for lint, test
  and elab.

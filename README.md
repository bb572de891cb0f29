# Dwight-DAS

Dwight-DAS is a receive beamformer for medical ultrasound. It takes AFE sample
streams, stores them per channel, and forms up to 32 dynamic-focus
delay-and-sum beams per transmit event with 8-tap, 1/16-sample fractional
delays and dynamic apodization. Lines go to frame memory as RF or IQ, written
or summed coherently across events, which also serves retrospective transmit
focusing. It is written in Verilog-2005 for one
480 MHz clock on ASAP7, in two builds.

| build | channels | beam units x lanes | beams | sample stream |
| --- | --- | --- | --- | --- |
| large (`LANES=16 UNITS=8`) | 256 | 8 x 16 | 32 | 256-bit AXI4-Stream |
| small (`LANES=8 UNITS=4`) | 64 | 4 x 8 | 16 | 128-bit AXI4-Stream |

```
 s_axis --> ingest --> channel memory <--refill--+
            (trims, mute,  (banks, arrival       |
             packing)       tracker)             |
                                   focus --> window bank --> beam units x U
 tx_fire --> sequencer             apod  -->  (shared       (lanes, 4:2 sum,
               |  ^                            windows)       tile accumulator)
   descriptors |  | status                                        |
               v  |                                          IQ demodulators
 m_axi <----- AXI master <----------- output DMA <-----------------+
 s_apb -----> registers, counters, table bus                 irq
```

## Features

- Event sequencer with a descriptor ring, four events live, sample-exact
  capture from the transmit fire plus an offset, fire debt and MISSED events,
  per-event status records and a completion interrupt.
- Per-channel offset and gain trim, mute map and saturation counters.
- Channel memory of 2,048 samples per channel in single-port banks, with an
  arrival tracker that answers every refill as arrived, outside the capture or
  overwritten.
- Delays for every channel, beam and output from a pool of square-root units
  at anchors and quintic forward-difference steppers in between, for linear,
  phased and convex arrays and plane, focused and diverging transmits. A pair
  that comes within 16 samples of its element over a tile gets dense anchors
  around its closest approach, for any element table. A second planner
  context runs the next event's hold pass while the current one is planned.
  In a short last tile the steppers spend one cycle per output of a block
  (four at least), but the planner still runs the anchor rounds of every
  block, about 37 cycles large and 21 small for a block of 32 outputs or
  fewer, so a last tile of very short blocks waits on the focusing
  generator (see the known issues). Span conversion
  runs up to two blocks ahead of the steppers, across events, with a span
  queue per pair and a near-span store per beam unit.
- An aborted or overrun event is purged from every queue of the generators
  and the window bank at once, and its tag is handed to a new event only when
  no work of it is left anywhere.
- Aperture growth at the programmed f-number, element acceptance angle and a
  256-entry programmable window, with zero flags that gate lanes, planned up
  to eight blocks ahead.
- Shared windows with two prefetch windows per lane, read by every beam
  unit, a 16-phase 8-tap
  polyphase FIR per lane, 4:2 compressor trees and a double-buffered tile
  accumulator with forwarding.
- Retrospective transmit focusing: a focused transmit model with a virtual
  source joined through a focal zone (transmit model 3), a transmit weight per
  beam and output from a programmable 256-entry window with two banks,
  applied to each beam's tile sum on its way to the IQ demodulator, a beam
  that has no transmit weight over a block left out of it, write or
  accumulate chosen per line, and four compounding sets that can interleave,
  each with its own broken state.
- RF output or NCO mixing with a 16-tap decimating FIR (1 to 8).
- Output DMA with 2 KiB segments staged in eight word-interleaved banks of
  256-bit single-port RAM, residue registers so that only whole words are
  written, and compounding reads and line writes held behind every earlier
  event's writes to the same bytes.
- APB4 register file with two banks per table. The ID register reports
  version 1.1 (0x44570101). The register map for software is
  `include/dwd_regs.h`.

The specification is in `doc/`: `interface.rst` (ports, registers,
descriptors, errors), `arithmetic.rst`, `focusing.rst`, `apodization.rst`,
`envelope.rst` (the rated envelope), `microarchitecture.rst`,
`design_review.rst`, `test_plan.rst` and `known_issues.rst`.

## Building and testing

```
make lint elab test formal mutants
```

This is what CI runs (`.ci/run`). `make lint` runs Verilator `-Wall` and slang
on both builds, and `make elab` has synthesis read the whole design and refuse
latches, loops and undriven or multiply driven nets. `make test` runs the unit
testbenches and the top-level harness against the reference model on both
builds in one make call, with the short rated cases of `RATE_CI_TESTS`. The
small build's cases run on its Verilator coverage build with every checker
bound and with line, branch and cover-point coverage, and `make test` fails
when its lines or branches fall below 90 %, a cover point of
`dv/coverage/cover_points.txt` is missed, or a run or its data is missing.
The large build's cases run on the simulator's faster builds, with every
checker in eight cases, the utilization monitor in the rated cases and the
drop monitor where a case states where its drops land. `make coverage` runs
both builds on their coverage builds with every checker (see
`dv/README.rst`). `make formal` runs the proofs (see `dv/formal/README.rst`),
and `make mutants` applies the deliberate test bugs of
`dv/mutants/mutants.tsv` one by one and runs each against its tests.
On this tree `.ci/run` passed on a clean clone with an empty home folder in
12.3 minutes on 8 cores (lint and elaboration 46 s, `make test` 452 s, `make
formal` 101 s, `make mutants` 140 s), with about 4,400 s of processor time:
456 tests, 442 pass and the 14 known failures fail, 23 of 23 proofs and 54
mutant rows as in the table below. It was not run pinned to 2 cores on this
tree; the tree before the window position and framing mends took 32.4
minutes there.

Further targets run outside CI: `make test-rate` (every rated point with the
utilization monitor), `make phantom-top` and `make phantom-rtb` (phantom data through the
testbench, scored against the accuracy targets), `make phantom-rtb-weights`,
`make run-rtb-study`, `make release-compare` (the cases without the new feature
on this tree's RTL and on the release RTL, port records compared), `make coverage`, `make coverage-report`,
`make test-top-checked-large`, `make test-rate-sweep` (the named rated points
at lines of 64 to 768 outputs), `make synth`, `make synth-units`, `make pnr`,
`make pnr-units` and the gate-level tests `make gate-reset gate-top`.
Synthesis and layout are described in `syn/README.rst`. The tools behind each
target, and their versions, are listed in `tools/README.rst`.

## Measured results

Each figure names the target that measured it. Synthesis figures are the
layout estimate at the ASAP7 slow corner at 2.083 ns.

| result | figure | target |
| --- | --- | --- |
| lint, both builds | Verilator `-Wall` and slang clean, waivers with reasons in `lint/verilator.vlt` | `make lint` |
| elaboration, both builds | no latch, loop, undriven or multiply driven net | `make elab` |
| unit testbenches | 126 runs (sequencer with model 3 validation and sets, channel memory with framing faults in the wait for sample time O, focusing with drops, stalls, the study's densest near block and transmit model 3 against the study's bit-exact model, span converter, evaluation pipeline against the integer arithmetic, apodization with the transmit weight, a ramp window whose pairs enter the aperture from the left, drops swept over the cycles after a beam walk and one-cycle resets, against a Python model, window bank, tile accumulator with the drain weight, DMA with per-line modes, the write-after-write hold, the prompt release of held reads and bursts, the backlog on either side of the output rule's burst term, drops swept around a segment's completion, bursts held in each phase of an earlier write and one-word segments, checked at the ports); 116 pass, `apod_runs_*`, `apod_runs_rtb_*`, `focus-behind-*`, `focus-near-most-*` and `dma_drop_together_*` fail as known issues | `make test` |
| top level against the reference model | 142 cases and 14 short rated cases, 292 runs over both builds (the small build's on its coverage build with every checker, the large build's on the simulator's builds): linear, phased and convex arrays, virtual-apex and 45-degree scans from the skin, plane, focused and diverging transmits, 10 to 60 MSPS, 1,350 to 1,700 m/s, f-number 0.5 to 4, lines up to 16,384 outputs, random envelope draws, the named corner cases and range edges, aborts timed against a descriptor fetch, a status write (also swept from 100 cycles before to the first AWVALID of one queued behind line writes under AW back pressure) and the next event's hold pass (where each drop lands checked) with the tag coming straight back, fires timed against a descriptor's last beat, compounding after a dropped event, compounding reads held behind in-flight writes of the same lines on both builds, AXI latency up to 480, framing faults in the wait for sample time O and at its edges (offsets 0 and 1, one group and the most groups, fires in a group-0 cycle, a new fire or an abort in the wait), windows whose two ends differ (ramps and random windows at both aperture edges, steered, phased, convex, deep lines, acceptance cuts and transmit model 3 with ramp and random transmit windows), resets of one cycle at power-up and in mid-traffic with every checker bound, and invalid beam counts in the first descriptors after power-up from a random state; retrospective transmit focusing: lines through the focal zone with no step clamp on a weighted pair, two passes with beams out of the mask and no SPREAD, frames with a MISSED, an overrun and an abort, interleaved sets with a failure in each, short accumulating lines then a write-mode frame, bank swaps with PSLVERR, IQ with decimation, phased sectors, RTB events mixed with release events, and short rated RTB frames, linear and phased at 60 and 30 MSPS, none with a step clamp on a weighted pair; every line word, status record, register and counter bit-exact; `top_rate_random_short_small` and the two short phased RTB frames of the small build below 98 %, and the held-read count of `top_compound_inflight` on the large build, fail as known issues | `make test` |
| release outputs with retrospective transmit focusing off | 129 cases, 246 pairs of runs over both builds, each run on this tree's RTL and on the release RTL with the same testbench and its port record compared: no unexplained difference; 163 differ only in the ID register's minor version, 3 also where the model leaves ABORTED and OVERRUN events open, 54 are compared only up to the first fire that the testbench, timing it against the block's progress, placed on another sample (see known issues), and the 26 runs of the window edge and capture-wait framing cases fail on the release RTL, which has the two faults that this tree mends; `top_apb` also reads the new transmit window table | `make release-compare` |
| delays equal to exact geometry rounded to 1/16 sample | 99.985 % over 17 geometries (each at least 99.958 %), none off by more than one step; every line from n0 = 0 to 130 at least 99.958 % | `make run-focus-study` |
| transmit model 3 delays equal to exact geometry rounded to 1/16 sample | 99.983 % over 14 geometries of retrospective transmit focusing (linear, phased and convex, focus 10 to 60 mm, lines out to the edge of the event, 1,350 and 1,700 m/s; each at least 99.962 %), none off by more than one step, no step clamp on a counted pair; the departure from an ideal virtual source is reported (1 to 7 wavelengths for the outermost lines); every pass of every rated RTB frame spreads over at most 24 samples (widest 23) | `make run-rtb-study` |
| RF lines against a double-precision delay-and-sum with the same quantized delays, weights and coefficients | -81.5 to -93.2 dB on all 8 phantom cases (linear, phased and convex arrays), lines bit-exact with the model | `make phantom-top` |
| RF lines against exact delays and ideal interpolation | -35.2 to -44.8 dB, 7 of 8 cases meet -36 dB (phased diverging at 10 MSPS misses, see known issues), all 56 point targets within one output sample on their line | `make phantom-top` |
| delays of the phantom cases | 99.980 % of 11.25 M counted delays exact, none off by more than one step | `make phantom-top` |
| retrospective transmit focusing phantoms (point and speckle, a linear frame at 20 MSPS on the large build and a phased frame at 10 MSPS on the small build, focus mid-image), image lines summed over events | against the double-precision RTB sum with the same quantized delays, weights and coefficients -84.8 dB (linear) and -92.4 dB (phased); against exact model 3 delays and ideal interpolation -43.8 and -42.2 dB over outputs with at least 32 contributing channels; every point within one output sample on its line; -6 dB lateral width of a point at twice the focal depth 1.77 lines against 1.77 in the NumPy RTB image and 5.14 with one line per transmit (linear), 2.73 against 2.73 and 3.56 (phased), with zones of 2 and 4 mm (see known issues); lines bit-exact with the model | `make phantom-rtb` |
| sum of the transmit weights against depth over the RTB phantoms, Hann window | ripple 1.025 (linear) and 1.053 (phased) in double precision, 1.007 and 1.013 with the model's weights, against the stated 1.1 | `make phantom-rtb-weights` (double precision), `make phantom-rtb` (model weights) |
| proofs | 23 of 23 tasks: accumulator pass order, drain (with the transmit weight of the first group), drain bound and forwarding by induction, tracker answers on a freely chosen lane and landed count by induction, the retimed span converter equal to the previous one stage by stage (under five carry-save sums left unproved, see known issues), the DMA's write-after-write hold on its send queues by induction at two slots (under rules that the rest of the DMA keeps, see known issues), 50 covers reached | `make formal` |
| mutants | 54 rows: 30 drawn across the units (six of them redrawn after the lines of earlier rows went), 13 drawn on the lines that retrospective transmit focusing added or changed, and 11 placed on the DMA fixes, the drop rule, the span converter, the planner's look-ahead and the status record's take (one of them moved with its term into the DMA's hazard module); 49 killed, 3 proved equivalent, 2 waived with their reasons, every row run on this tree | `make mutants` |
| lane utilization at rated points, three events back to back from the skin, f-number 0.5, target 98 % | 100 % at 128 x 8, 64 x 16 (60 MSPS) and 256 x 8 (30 MSPS) large and at 16 x 16, 32 x 8 (60 MSPS) small, 99.94 % at 64 x 4 small; 99.21 % at 32 x 32 (60 MSPS, RF and accumulate); phased sectors and virtual-apex scans 99.76 to 100 %; lines of 1,032 outputs 99.18 % large and 99.42 % small; short events back to back and random lengths 99.54 to 100 %; below target: one event with a last tile of 2-output blocks 96.76 % (small) and one 72-output event right behind another at 256 x 8 76.49 % (see known issues); retrospective transmit focusing, frames of each event's lines sliding by one line per event under random latency up to 480: 100 % at 128 x 16 (30 MSPS) and 64 x 16 (60 MSPS) large, linear and phased, 99.96 to 100 % linear and 99.01 to 99.38 % phased at 32 x 8 (60 MSPS) and 64 x 8 (30 MSPS) small (the phased waits are channel-memory refills, mostly in the first tile); no step clamp on a weighted pair of any rated RTB frame; no sample lost in any rated event. The 46 rated runs that `make test-rate` held before the four newest short RTB frames were run on this tree one target at a time: 44 pass and the two listed misses fail. Those four were run by their own targets: phased 64 x 16 at 60 MSPS and linear 128 x 16 at 30 MSPS large reach 100 % and 99.92 %, phased 32 x 8 at 60 MSPS and 64 x 8 at 30 MSPS small 96.15 to 97.57 % (refill waits in the first tile, see known issues) | `make test-rate` |
| shortest line length at which each named rated point meets 98 % | 64 outputs for all six: 128 x 8, 64 x 16 (60 MSPS) and 256 x 8 (30 MSPS) large, 64 x 4, 32 x 8 and 16 x 16 in RF (60 MSPS) small | `make test-rate-sweep` |
| timing, units alone | met in both builds; thinnest `dwd_beam_unit` +0.2 ps small and +1.9 ps large, `dwd_focus` +0.3 ps large and +0.6 ps small, `dwd_window_bank` +0.5 ps small, `dwd_regs` +0.5 ps large (`syn/README.rst`; `dwd_apod` and `dwd_dma` synthesized on this tree, units whose RTL did not change keep the figures of the tree they were last synthesized on) | `make synth-units` |
| timing, whole block | whole-top estimate of the flat top: small +10 ps, large +54 ps. The small top (2.00 M cells) has its worst path in the apodization beam pipeline, below the +44 ps of the tree before the DMA's push registers (see known issues). The large top (4.97 M cells) has its worst whole-top path in the same pipeline and a worst module estimate of +0.2 ps. `make synth` fails on the flat top when its whole-top estimate is below this row's figure | `make synth SYN_TOP=dwd_top SYN_BUILD=small`, `make synth SYN_BUILD=large` |
| layout, small build | every unit in one run, 26 units and submodules (the ingest whole, the apodization stepper at four pairs), each at the parameters of its instance in the build and with its internal ports timed from one of its own flops, and `dwd_dma` and `dwd_apod_beam_sets` laid out again on this tree: every net routed, no router DRC violation, setup and hold met at WC and BC (thinnest +45.2 ps setup in `dwd_apod_tables`, +8.6 ps hold in `dwd_chmem`), every routed netlist proved equal to its RTL. No ECO or metal-change script exists in the tree or its history | `make pnr-units PNR_BUILD=small` |
| gate level, small flat netlist | on this tree's netlist: leaves reset from X with every control output known, ID reads 0x44570101, and `top_plane_rf`, `top_compound_inflight` and `top_apod_window_ramp` (`GATE_CASE`) bit-exact | `make gate-reset gate-top` |
| line and branch coverage of the small build, target 90 % | 99.8 % of lines and 99.4 % of branches, every cover point reached, in CI | `make test` |
| line and branch coverage of both builds, target 90 % | large 99.8 % of lines and 99.5 % of branches, small 99.8 % and 99.4 %, both builds together 99.8 % and 99.6 % (the generated sine table included, five exclusions, each checked against the text of its line), every cover point reached on both builds, every large case with every checker bound (292 runs, 288 pass and the 4 listed known failures fail; 14.5 minutes with `-j8` on 8 cores, 6,290 s of processor time) | `make coverage` |

Everything that is not met or not yet run is listed in `doc/known_issues.rst`.

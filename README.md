# Dwight-DAS

Dwight-DAS is a receive beamformer for medical ultrasound. It takes AFE sample
streams, stores them per channel, and forms up to 32 dynamic-focus
delay-and-sum beams per transmit event with 8-tap, 1/16-sample fractional
delays and dynamic apodization. Lines go to frame memory as RF or IQ, written
or summed coherently across events. It is written in Verilog-2005 for one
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
  phased and convex arrays and plane, focused and diverging transmits.
- Aperture growth at the programmed f-number, element acceptance angle and a
  256-entry programmable window, with zero flags that gate lanes.
- Shared windows with prefetch read by every beam unit, a 16-phase 8-tap
  polyphase FIR per lane, 4:2 compressor trees and a double-buffered tile
  accumulator with forwarding.
- RF output or NCO mixing with a 16-tap decimating FIR (1 to 8).
- Output DMA with 2 KiB segments and compounding reads held behind
  overlapping writes.
- APB4 register file with two banks per table. The register map for software
  is `include/dwd_regs.h`.

The specification is in `doc/`: `interface.rst` (ports, registers,
descriptors, errors), `arithmetic.rst`, `focusing.rst`, `apodization.rst`,
`envelope.rst` (the rated envelope), `microarchitecture.rst`,
`design_review.rst`, `test_plan.rst` and `known_issues.rst`.

## Building and testing

```
make lint elab test formal
```

This is what CI runs (`.ci/run`). `make lint` runs Verilator `-Wall` and slang
on both builds, `make elab` has synthesis read the whole design and refuse
latches, loops and undriven or multiply driven nets, `make test` runs the unit
testbenches and the top-level harness against the reference model on both
builds, and `make formal` runs the bounded proofs.

Further targets run outside CI: `make test-rate` (rated points with the
utilization monitor), `make phantom-top` (phantom data through the testbench,
scored by `dv/scripts/das_reference.py` and `dv/scripts/delay_accuracy.py`),
`make mutants`, `make coverage`, `make synth` and `make pnr`. The tools behind
each target, and their versions, are listed in `tools/README.rst`.

## Measured results

Each figure names the target that measured it. Synthesis figures are the
layout estimate at the ASAP7 slow corner at 2.083 ns, unit by unit.

| result | figure | target |
| --- | --- | --- |
| lint, both builds | Verilator `-Wall` and slang clean, waivers with reasons in `lint/verilator.vlt` | `make lint` |
| elaboration, both builds | no latch, loop, undriven or multiply driven net | `make elab` |
| unit testbenches | 24 runs pass (sequencer, channel memory, focusing, apodization, window bank, tile accumulator, DMA) | `make test` |
| top level against the reference model | 29 cases, 53 runs over both builds, every line word, status record, register and counter bit-exact, AXI latency up to 480 | `make test` |
| delays equal to exact geometry rounded to 1/16 sample | 99.985 % of 38.0 M counted delays over 12 geometries, none off by more than one step | `make run-focus-study` |
| RF lines against a double-precision delay-and-sum with the same quantized delays, weights and coefficients | -81.3 to -93.1 dB on 6 phantom cases (linear and convex arrays), lines bit-exact with the model | `make phantom-top`, then `dv/scripts/das_reference.py` |
| RF lines against exact delays and ideal interpolation | -36.3 to -44.6 dB on the same cases, and all 44 point targets within one output sample on their line | `make phantom-top`, then `dv/scripts/das_reference.py` |
| delays of the phantom cases | 99.981 % of 8.9 M counted delays exact, none off by more than one step, every step 0 to 16 sixteenths | `dv/scripts/delay_accuracy.py` |
| bounded proofs (accumulator forwarding and drain, tracker answers and landed count) | 5 of 5 pass, depths 9 to 11 | `make formal` |
| mutants | 30 rows: 28 killed, 2 proved equivalent, none waived (rows run per unit, not yet in one run) | `make mutants` |
| window bank utilization against the channel memory's port timing | 99.38 % small, 100 % large | `make run-window_refill_small run-window_refill_large` |
| lane utilization at rated points, lines from the skin | 81.9 % (16 x 16 at 60 MSPS, 512 outputs) and 89.7 % (64 x 4 at 60 MSPS, 1,024 outputs) on the small build, below the 98 % target; the first-tile anchors cause most of the idle cycles (see known issues) | `make test-rate` |
| timing, every unit but focusing | met, worst unit slack +0.4 ps (`dwd_beam_unit` small) to +129 ps | `make synth SYN_TOP=<unit>` |
| timing, `dwd_focus` large | -66 ps, 1.0 M cells | `make synth SYN_TOP=dwd_focus` |
| layout, `dwd_seq` small | routed globally, +195 ps setup (slow), +18.5 ps hold (fast) | `make pnr` |

Everything that is not met or not yet run is listed in `doc/known_issues.rst`.

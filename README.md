# Methone-DAS

Methone-DAS is the digital back end of a coherent fiber-sensing (DAS)
interrogator for Golay-coded BPSK probes, written in SystemVerilog for one
480 MHz clock in ASAP7. Nine 14-bit converter lanes come in. The probe code
bit and acousto-optic gate, an AXI4 write master that fills a frame ring in
DDR, and one interrupt go out, with AXI4-Lite control. Two variants build from
one source: D (two fibers with X and Y lanes, up to 32,768 bins) and S (eight
single-lane fibers with reflector arrays).

```
 lane 0 ──> mth_ddc (2 dumps/chip) ──> mth_timing <──> mth_carrier
                                          │ held delay, frequency, phasor, verdict
 lanes 1..L ──> mth_ddc x L ──> mth_derot ──> mth_golay ──> mth_pair
        ──> mth_phase ──> mth_unwrap ──> mth_dma ──> AXI4 write (frame ring)
 PPS, 10 MHz ──> mth_timebase ──> code bit, AO gate, launches, shot records
 AXI4-Lite <──> mth_regs ──> configuration, counters, interrupt
```

## Features

- Launch grid counted from PPS in one continuous sequence, launches exactly
  `GRID_LAUNCH_DELAY` clocks after their grid points, spacing checked against
  the configured fiber round trip, 64-bit PPS time, PPS and 10 MHz checks.
- Recursive Golay A/B generation, 64 to 512 chips, 8 clocks per chip.
- Multiplierless fs/6 mixer, half-band and weighted chip-matched dump with no
  intersymbol or image term for aligned chips, realigned at every launch.
- Reference path: coarse code-start correlator, zero-crossing timing detector,
  held delay in samples with hysteresis, re-acquisition after repeated
  missing peaks, burst carrier estimation with a frequency aid, launch phase
  and a Q2.14 phasor that holds +1 exactly, missing and clipped burst checks.
- One interleaved CORDIC derotator, efficient Golay correlator with RAM
  stages, A store of 13 block-floating-point samples per 312-bit row, one
  time-shared complex multiplier for B rotation, pairing rules with one drop
  cause per pair.
- Gauge products with a shared vectoring CORDIC and fading flag, per-bin
  unwrap with a dithered leaky high-pass, and a DMA writing whole frames in
  256-byte bursts with at most eight outstanding.
- Register file with a staging bank applied at pair boundaries, commit
  checks, one counter per event and a maskable interrupt. The C register
  header is `rtl/mth_regs.h`.

The specification is in `doc/`: `interface.rst` (ports, registers, frames,
ring, events), `architecture.rst` (units and their contracts), one page per
unit under `doc/units/`, `design_review.rst` and `test_plan.rst`.

## Build and test

```
make lint        # Verilator -Wall and slang, variants D and S
make test        # every unit and top-level case, prints "N passed, N failed"
make elab        # synthesis reads the design: no latch, loop, undriven or multiply driven net
make synth       # D at full size: cell area per unit, macros, timing estimate
make coverage    # line and branch coverage of all tests, and the cover points
make formal      # ring-pointer and pair-formation proofs
make mutants     # the mutant table in dv/mutants/, each mutant in its own copy
make pnr         # layout of both variants at 2,048 bins and 64-chip codes
```

The test command is `make test`. CI runs `bash .ci/run`, which calls
`make lint`, `make elab`, `make test`, `make coverage`, `make formal` and
`make mutants-ci` (every row of the mutant table) and ends with the line
`N passed, N failed`. Test cases that fail and are listed as known issues
below stand in `dv/known_failures.txt` and do not fail the run. RTL file lists are
`rtl/mth.f` (both variants; the variant is the top-level parameter `VARIANT`)
and `rtl/macros.f` (simulation models of the platform RAM macros). The tools
that run each step, and their versions, are listed in `tools/README.rst`.

## Measured results

| Item | Target | Measured | Make target |
|---|---|---|---|
| D state per fiber bin, in SRAM macros | at most 96 bits | 87.75 bits (72 macros of 2048x39 for 65,536 fiber bins) | `make synth` |
| Clock, 480 MHz, D at full size | met | met by the synthesis layout estimate with 8 ps to spare | `make synth` |
| Clock after layout, D at 2,048 bins | no negative slack | WC setup +198.9 ps, WC hold +41.0 ps, BC setup +542.8 ps, BC hold +11.4 ps, on the RTL before the last two fixes (see known issues) | `make pnr` |
| Datapath phase error against the double-precision model | under 2 mrad rms | 1.769 mrad rms (`top_phase_error`); 2.356 mrad in the worst of six model scenes (`model_accuracy`, a known issue) | `make test` |
| Residual frequency error after the first burst, ±100 kHz, 30 dB | under 2 kHz | 1429 Hz rms at 64 chips, 38 Hz at 512 (`refpath_acquire_64`, `_512`) | `make test` |
| Launch-phase error | under 10 mrad rms | 4.55 mrad at 64 chips, 1.34 at 512 | `make test` |
| Code-start standard deviation | under 1/16 chip | 0.002 chip | `make test` |
| Launch after its grid point | zero variation | 540 launches over 3 s, every one exactly 40 clocks (`top_launch_grid`) | `make test` |
| Isolated reflector after A plus B | exactly one nonzero bin | one bin per lane in 38 frames (`top_reflector`) | `make test` |
| Strain tracking, scatterers at whole-chip lags | under 20 mrad rms | 6.14 mrad rms (`top_strain`) | `make test` |
| Line and branch coverage of rtl/ | 90% each | 100.0% of lines (976), 99.8% of branches (888 of 890), all 60 cover points hit | `make coverage` |
| Proofs | pass | 15 of 15 SymbiYosys runs pass; unbounded but for the BMC runs `dma_ring.advance` (depth 100) and the cover runs | `make formal` |
| Mutants | every one killed or proved equivalent | 30 rows: 24 killed, 6 proved equivalent, none waived | `make mutants` |

Cell area of each unit in D at full size, from `make synth` (slow corner,
um^2, logic without macros):

| Unit | Logic area | Macros |
|---|---|---|
| mth_regs | 845 | |
| mth_timebase | 462 | |
| mth_ddc (reference lane / each sensing lane) | 186 / 146 | |
| mth_timing | 1,608 | |
| mth_carrier | 2,719 | |
| mth_derot | 1,897 | |
| mth_golay | 3,396 | 5,301 (12 macros) |
| mth_pair | 1,224 | 134,154 (40 macros of 2048x39) |
| mth_phase | 2,769 | |
| mth_unwrap | 330 | 107,323 (32 macros of 2048x39) |
| mth_dma | 425 | 275 (FIFO register file) |
| Total | 16,449 | 247,054 |

`make pnr` takes mth_top whole for each variant, at 2,048 bins per fiber and
64-chip codes, through synthesis, the stock OpenROAD flow scripts, sign-off at
the WC and BC corners, equivalence of the synthesized and routed netlists
with the RTL, and a gate-level reset test from unknown state. On the RTL as
it stood before the last two small fixes (the frame-flag timing in
mth_timebase and a publication at an enable edge in mth_dma), D gave 112,024
cells and 29 macros, 34,196 um^2, 120,583 nets routed with no router DRC
violation, and passed every check. S routes and meets timing, but see the
known issues.

## Known issues

- Scatterers between chip boundaries pass part of the fs/3 image of the
  converter lane. For Rayleigh backscatter at continuous delays the image
  floor is about -19 dB and strain tracking is far worse than at whole-chip
  lags (the mth_ddc page gives the figures and the reason: the chip spectrum
  sidelobes overlap the wanted band, so no kernel after the converter removes
  them).
- Variant S elaborates and lints, but its reflector selection, sensor table
  and sensor outputs are not built. In S no shot reaches the end of mth_phase,
  so a commit never completes, and `make pnr` fails on S: the equivalence of
  its synthesized netlist with the RTL ends with no answer, because the
  unbuilt S path leaves logic that nothing observes.
- `model_accuracy` (a listed known failure): the bit-true chain is 2.356 and
  2.187 mrad rms against the double-precision model in two of the six model
  scenes (scatterers between chips, noise), over the 2 mrad bound with the
  specified bin selection. Pair quantization to 10-bit mantissas dominates.
- The synthesized netlist has passed the gate-level reset test, but not a
  top-level test: the top-level harness reads internal wires and runs at
  512 bins.
- `make pnr` fails on the current RTL: the D layout ends with 39 shorts
  beside the pins of the DMA's register-file macro (fakeregfile_128x64),
  which the router leaves in some layouts of both variants and not in
  others. Utilization, a row halo, via-in-pin, off-track spreading and hand
  placement of the macro did not remove them reliably.

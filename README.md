# Methone-DAS

Methone-DAS is the digital back end of a coherent fiber-sensing (DAS)
interrogator for Golay-coded BPSK probes, written in SystemVerilog for one
480 MHz clock in ASAP7. Nine 14-bit converter lanes come in. The probe code
bit and acousto-optic gate, an AXI4 write master that fills a frame ring in
DDR, and one interrupt go out, with AXI4-Lite control. Two variants build from
one source: D (two fibers with X and Y lanes, up to 32,768 bins) and S (eight
single-lane fibers with reflector arrays and up to 256 sensors per fiber).

```
 lane 0 ──> mth_ddc (2 dumps/chip) ──> mth_timing <──> mth_carrier
                                          │ held delay, frequency, phasor, verdict
 lanes 1..L ──> mth_ddc x L ──> mth_derot ──> mth_golay ──> mth_pair
        ──> mth_phase ──> mth_unwrap ──> mth_dma ──> AXI4 write (frame ring)
 PPS, 10 MHz ──> mth_timebase ──> code bit, AO gate, launches, shot records
 AXI4-Lite <──> mth_regs ──> configuration, S tables, counters, interrupt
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
  stages, A store of block-floating-point samples in whole rows, B rotation
  and requantization on one complex multiplier, pairing rules with one drop
  cause per pair.
- D: gauge products with a shared vectoring CORDIC and fade flag.
- S: a reflector bitmap and a sensor table of two reflector indices per
  sensor for each fiber, mark counting with a limit of 512 per fiber, summed
  reflectors kept in a reflector store, and a sensor walk at the end of each
  B window (one sensor every two clocks, invalid indices flagged by a fixed
  word, header-only frames for pairs without sensors).
- Per-output unwrap with a dithered leaky high-pass, and a DMA writing whole
  frames in 256-byte bursts with at most eight outstanding, its FIFO in a
  single-port RAM macro.
- Register file with a staging bank applied at pair boundaries, commit
  checks, table write guards, one counter per event and a maskable
  interrupt. The C register header is `rtl/mth_regs.h`.

The specification is in `doc/`: `interface.rst` (ports, registers, S tables,
frames, ring, events), `architecture.rst` (units, contracts, budgets and the
error budget), one page per unit under `doc/units/`, `design_review.rst` and
`test_plan.rst`.

## Build and test

```
make lint        # Verilator -Wall and slang, variants D and S
make test        # every unit and top-level case in the simulator, prints "N passed, N failed"
make elab        # synthesis reads the design: no latch, loop, undriven or multiply driven net
make synth       # D at full size: cell area per unit, macros, timing estimate
make coverage    # the same cases built by Verilator: line and branch coverage, and the cover points
make formal      # ring-pointer, pair-formation, mark and sensor-walk proofs
make mutants     # the mutant table in dv/mutants/, each mutant in its own copy
make pnr         # layout of both variants at 2,048 bins and 64-chip codes
make gate-top    # the port-only top-level cases on the synthesized D netlist
make gate-top-s  # the same for S
```

The test command is `make test`. CI runs `bash .ci/run`, which calls
`make lint`, `make elab`, `make test`, `make coverage`, `make formal` and
`make mutants-ci` (every row of the mutant table) and ends with the line
`N passed, N failed`. Test cases that fail and are listed as known issues
below stand in `dv/known_failures.txt` and do not fail the run. RTL file
lists are `rtl/mth.f` (both variants; the variant is the top-level parameter
`VARIANT`) and `rtl/macros.f` (simulation models of the platform RAM
macros). The tools that run each step, and their versions, are listed in
`tools/README.rst`, with the cases that Verilator runs in place of the
simulator and the reason for each.

## Measured results

| Item | Target | Measured | Make target |
|---|---|---|---|
| D state per fiber bin, in SRAM macros | at most 96 bits | 87.75 bits (72 macros of 2048x39 for 65,536 fiber bins) | `make synth` |
| Clock, 480 MHz, D at full size | met | met by the synthesis layout estimate with 15 ps to spare | `make synth` |
| Layout of D at 2,048 bins | routed, no DRC, no negative slack | 110,416 cells and 29 macros, 34,196 um^2, 118,897 nets routed, 0 router DRC violations, WC setup +253.9 ps, WC hold +38.0 ps, BC setup +561.5 ps, BC hold +11.4 ps, equivalence of the routed netlist passed, reset from X passed | `make pnr` |
| Layout of S at 2,048 bins | routed, no DRC, no negative slack | 108,164 cells and 29 macros, 36,820 um^2, 116,766 nets routed, 0 router DRC violations, WC setup +201.7 ps, WC hold +38.4 ps, BC setup +547.2 ps, BC hold +12.5 ps, equivalence passed, reset from X passed | `make pnr` |
| Synthesized netlist on a top-level test | passes | D: `port_frames`, `port_ring_full`, `port_reset_states` pass on the netlist; S: `port_s_frames`, `port_s_tables` pass | `make gate-top`, `make gate-top-s` |
| Datapath phase error against the double-precision model, D | under 2 mrad rms over outputs above a tenth of their fiber's mean output magnitude | 1.189 mrad rms at the top level (`top_phase_error`); worst scene 1.537 of 6 (`model_accuracy_output`) and 1.560 of 12 (`model_budget_output`); 1 of 60 scenes above the bound at 2.087 (`model_budget_output_60`), a known issue. By bin amplitudes, without a bound: 1.769 at the top level, worst scenes 2.356 (`model_accuracy`) and 2.408 (`model_budget`) | `make test` |
| Datapath phase error against the double-precision model, S | under 2 mrad rms, same selection | 0.773 mrad rms at the top level (`top_s_frames`); 1.136 mrad in the worst of 8 model scenes (`model_s_accuracy_output`). By bin amplitudes 0.774 and 1.274 (`model_s_accuracy`) | `make test` |
| Residual frequency error after the first burst, ±100 kHz, 30 dB | under 2 kHz | 1429 Hz rms at 64 chips, 38 Hz at 512 (`refpath_acquire_64`, `_512`) | `make test` |
| Launch-phase error | under 10 mrad rms | 4.55 mrad at 64 chips, 1.34 at 512 | `make test` |
| Code-start standard deviation | under 1/16 chip | 0.002 chip | `make test` |
| Launch after its grid point | zero variation | 540 launches over 3 s, every one exactly 40 clocks (`top_launch_grid`) | `make test` |
| Isolated reflector after A plus B | exactly one nonzero bin | one bin per lane in 38 frames (`top_reflector`); one sum per fiber in S (`pair_s_cancel`, `top_s_reflector`) | `make test` |
| Strain tracking | under 20 mrad rms | D 6.14 mrad rms at whole-chip lags (`top_strain`); S 3.3 mrad rms (`top_s_strain`) | `make test` |
| S sensor walk of 2,048 sensors | within `WALK_CLOCKS` (4,224) | 4,127 clocks (`phase_s_full`) | `make test` |
| Line and branch coverage of rtl/ | 90% each | 100.0% of lines (1,148), 100.0% of branches (1,040), one exclusion with its reason, all 70 cover points of the test plan hit | `make coverage` |
| Proofs | pass | 22 of 22 SymbiYosys runs pass; the BMC run `dma_ring.advance` has depth 100, the S mark and walk proofs are by induction at small sizes (the test plan gives each depth) | `make formal` |
| Mutants | every one killed or proved equivalent, at most two waived | 43 rows: 35 killed, 6 proved equivalent, 2 waived (m39, m45, reasons in `dv/mutants/README.rst`) | `make mutants` |

Cell area of each unit in D at full size, from `make synth` (slow corner,
um^2, logic without macros):

| Unit | Logic area | Macros |
|---|---|---|
| mth_regs | 861 | |
| mth_timebase | 464 | |
| mth_ddc (reference lane / each sensing lane) | 191 / 150 | |
| mth_timing | 1,605 | |
| mth_carrier | 2,714 | |
| mth_derot | 1,901 | |
| mth_golay | 3,396 | 5,301 (12 macros) |
| mth_pair | 1,224 | 134,154 (40 macros of 2048x39) |
| mth_phase | 2,791 | |
| mth_unwrap | 328 | 107,323 (32 macros of 2048x39) |
| mth_dma | 387 | 344 (FIFO, one 128x64 RAM) |
| Total | 16,471 | 247,123 |

`make pnr` takes mth_top whole for each variant, at 2,048 bins per fiber and
64-chip codes, through synthesis, the stock OpenROAD flow scripts, sign-off at
the WC and BC corners, equivalence of the routed netlist with the RTL, and a
gate-level reset test from unknown state. The figures above are from the RTL
as it stands.

## Known issues

- Datapath accuracy in D: over the selection of the bound, the outputs
  above a tenth of their fiber's mean output magnitude, one of the 60
  scenes of `model_budget_output_60` is at 2.087 mrad rms, above the 2 mrad
  bound. The stricter selection by bin amplitudes, which has no bound, is
  above 2 mrad in 2 of the 6 scenes of `model_accuracy` (2.356 and 2.187
  mrad) and in 3 of the 12 scenes of `model_budget` (up to 2.408 mrad). The
  three cases are listed known failures. The error budget (architecture
  page, "Error budget") shows that the two 10-bit quantizations of the pair
  store set the error. The store format is fixed by the D state budget: 11-bit
  mantissas would take 97.5 macro bits per fiber bin. The top-level
  measurement (`top_phase_error`) is within the bound, at 1.189 mrad rms by
  output magnitude and 1.769 mrad by bin amplitudes.
- Laser phase noise. The testbench laser feeds both the probe and the local
  oscillator. Strain tracking against the injected strain is above the 20 mrad
  bound at a 100 Hz linewidth: 28.9 mrad rms in D (`top_strain_laser`) and
  25.8 mrad in S (`top_s_strain_laser`). Each output then also carries the
  laser phase noise over its lags, and the A and B shots of a pair see
  different laser phases, so part of the Golay sidelobes stays. At its 1 kHz
  linewidth `top_phase_error` reads 3.64 mrad rms with the bin-amplitude
  selection, set by a few outputs whose X and Y gauge products cancel (1.21
  mrad over the outputs whose gauge product is above a tenth of its mean).
  The three cases are listed known failures. The interface states no
  linewidth for either bound.
- Scatterers between chip boundaries pass part of the fs/3 image of the
  converter lane. For Rayleigh backscatter at continuous delays the image
  floor is about -19 dB and strain tracking is far worse than at whole-chip
  lags (the mth_ddc page gives the figures and the reason).
- The gate-level runs of the port-only cases (`make gate-top`,
  `make gate-top-s`) start from random register values. The start from
  unknown values is covered by the reset test of `make pnr` only.
- A cross-check of the S mark proof with a second solver was not finished.

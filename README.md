# Methone-DAS 1.5

Methone-DAS is the digital back end of a coherent fiber-sensing (DAS)
interrogator for Golay-coded BPSK probes, written in SystemVerilog for one
480 MHz clock in ASAP7. Nine 14-bit converter lanes come in. The probe code
bit and acousto-optic gate, an AXI4 write master that fills a frame ring in
DDR, and one interrupt go out, with AXI4-Lite control. Two variants build from
one source: D (two fibers with X and Y lanes, up to 32,768 bins) and S (eight
single-lane fibers with reflector arrays and up to 256 sensors per fiber).
This is release 1.5, which the block reports in its read-only `VERSION`
register (major 1, minor 5). Release 1.1 added the cancellation of laser
phase noise from an auxiliary interferometer lane, and release 1.2 moved
that lane's beat to fs/4 with a DDC of its own and a settled frequency
average. Release 1.3 adds output decimation: one frame per period of M grid
pairs in both variants, and in D the complex sum of K gauge products per
output, so that a host can keep up with a long fiber at the full shot rate.
Release 1.4 adds per-output event triggers: each output of every kept pair
is compared with the threshold of its zone, with hysteresis, and each
trigger becomes a 64-bit record in an event ring of its own, so that a
host can watch where activity is without reading frames. Release 1.5 lets
the write data of a burst start with its address, so that the block works
with any AXI4 slave, makes the laser lock wait until the narrow loop has
settled, removes a converter offset from the aux lane, and splits mth_dma,
mth_regs, mth_carrier and mth_laser into submodules.

```
 lane 0 ──> mth_ddc (2 dumps/chip) ──> mth_timing <──> mth_carrier
                                          │ held delay, frequency, phasor, verdict
 lanes 1..L ──> mth_ddc x L ──> mth_derot ──> mth_golay ──> mth_pair
        ──> mth_phase ──> mth_unwrap ──> mth_dma ──> AXI4 write (frame ring, event ring)
                              │ triggers ──> mth_dma (records)
 aux lane ──> mth_ddc (fs/4) ──> mth_laser ──> angle per chip ──> mth_derot
                              │ verdict ──> mth_dma (trailer), status ──> mth_regs
 PPS, 10 MHz ──> mth_timebase ──> code bit, AO gate, launches, shot records
 AXI4-Lite <──> mth_regs ──> configuration, S tables, counters, interrupt
```

## Features

- Launch grid counted from PPS in one continuous sequence, launches exactly
  `GRID_LAUNCH_DELAY` clocks after their grid points, spacing checked against
  the configured fiber round trip, 64-bit PPS time, PPS and 10 MHz checks.
  The first point of a new origin keeps the same spacing from the previous
  launch of any origin, so every code goes out whole and its bin window
  ends before the next launch.
- Recursive Golay A/B generation, 64 to 512 chips, 8 clocks per chip.
- Multiplierless fs/6 mixer, half-band and weighted chip-matched dump with no
  intersymbol or image term for aligned chips, realigned at every launch.
- Reference path: coarse code-start correlator, zero-crossing timing detector,
  held delay in samples with hysteresis, re-acquisition after repeated
  missing peaks, burst carrier estimation with a frequency aid, launch phase
  and a Q2.14 phasor that holds +1 exactly, missing and clipped burst checks.
  A burst found off its predicted chip while timing is locked discards its
  pair, whatever the jump tolerance. A burst is found only where the window
  of its winning start holds a whole code (its energy, both half
  correlations and, at 256 and 512 chips, the segments that follow the first
  64 chips), so a start outside the search window is never taken on a
  sidelobe or on a repeat of the first 64 chips.
  A B whose own predicted start lies more than 16 samples after the held
  delay of its sensing lanes is searched on its A's delay and window, so
  every burst verdict reaches the pairing rules before the first bin of its
  shot.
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
  single-port RAM macro. The write data of a burst may start in the clock
  its address is raised, one address is raised at a time, and the slave
  may take an address before, with or after any of its data.
- Laser phase-noise correction from an unbalanced interferometer beating at
  fs/4 on an aux lane (lane 5 in D, lane 8 in S, where it replaces fiber 7
  while the correction is enabled): an fs/4 mth_ddc of its own in both
  variants (in S beside fiber 7's fs/6 one), a folded vectoring CORDIC per
  aux chip, a tracker with a frequency aid, a wide and a narrow
  second-order loop and a lock indicator that rises only after three
  narrow-loop time constants with the residual below its limit and
  restarts that dwell when the bandwidth changes or the correction is
  enabled, a converter offset removed ahead of the fs/4 mixer, the per-chip sum of the laser
  phase change from each code start added to the derotator angle of every
  sensing lane, weak and clipped aux chips skipped, a first-order average
  of the burst frequencies with its shift in the bank, held for corrected
  pairs, an APPLIED bit of the shot record (enabled, locked and the average
  settled at the A launch) that both the held frequency and the correction
  follow (never at the A of a change of `LASER`, and after a change of the
  shift only once the update count has come back to 2^k), and a trailer
  word in every frame with the pair's verdict and skip counts. Disabled, every header field and body word is as in
  release 1.0.
- Output decimation. Temporal, both variants: `DECIMATE_PAIRS` (M, 1 to
  256) groups the grid pairs from each origin into periods, every kept pair
  still updates the unwrap state, and only the last pair of a period gives
  a frame. In increment mode the accumulator field holds the period's
  boxcar, and in accumulate mode the accumulator is sampled. A period whose
  last pair is discarded carries into the next frame. A decimated frame has
  two trailer words with the grid pairs it covers, its applied and
  degraded pairs and the summed skip counts. Spatial, D only:
  `DECIMATE_BINS` (K of 1, 2, 4, 8 or 16) sums K gauge products of a fiber
  before the vectoring CORDIC. Both are layout fields, and neither adds
  per-bin state.
- Event triggers, both variants. Every output index has an armed bit in the
  spare bit of its unwrap state word, so D gains no state. An armed output
  whose fade flag is clear triggers when the magnitude of its increment
  reaches the threshold of its zone (64 zones per fiber, 14 bits, a
  power-of-two zone size in the bank). A fade disarms without a record, and
  an output re-arms on a clear pair below half its threshold. Each pair
  takes an allowance (`EVENT.LIMIT`, 1 to 64, and the room of the ring, 0
  while an earlier group awaits its responses). Triggers within it make a
  record and disarm, later ones are counted and stay armed. A pair's
  records are collected in a 64-record buffer and written in bursts of
  aligned 8-record blocks, interleaved with frame bursts, and the event
  producer advances only after every response of the group is OKAY.
  Thresholds are written at any time and never re-initialize. Disabled,
  every frame and register is as in release 1.3 apart from `VERSION`.
- Register file with a staging bank applied at pair boundaries, commit
  checks, table write guards, one counter per event and a maskable
  interrupt, the `ID`, `CAPS` and `VERSION` registers, the laser
  correction's bank words (`LASER`, `LASER_AVERAGE`) and status registers,
  the decimation words (`DECIMATE_PAIRS`, `DECIMATE_BINS`), the `EVENT`
  bank word, the event ring registers and the threshold table. The C
  register header is `rtl/mth_regs.h`.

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
make formal      # frame and event ring, pair-formation, mark and sensor-walk proofs
make mutants     # the mutant table in dv/mutants/, each mutant in its own copy
make pnr         # layout of both variants at 2,048 bins and 64-chip codes
make gate-top    # the port-only top-level cases on the synthesized D netlist
make gate-top-s  # the same for S
make split-proofs # each unit split into submodules proved equal to the unit before its split
make laser-study # double-precision model study of the laser correction
make laser-strain # strain at a 45 Hz laser over seeds 1 to 16, with and without the correction
make laser-acquire # tracker acquisition from reset at LASER.BANDWIDTH 10 to 14 (2 to 9 run in make test)
```

The test command is `make test`. CI runs `bash .ci/run`, which calls
`make lint` and `make elab`, then runs the cases of `make test`, the
coverage cases (`make coverage-cases`) and the proofs of `make formal` in
one make with one job per core, judges each of them (`make coverage-report`
merges and reports the coverage data), runs `make mutants-ci` (every row of
the mutant table) and ends with the line `N passed, N failed`. Each phase
prints its wall time and the processor time of all that it ran. On a clean
clone with an empty HOME, on 8 cores, the run at commit 9dc4754 gave 392
passed and 0 failed in 62 minutes. The commits after it change README.md,
one row of the design review and the set-up of two D cases outside the
search window, which were run again.

| Phase | Wall | Processor |
|---|---|---|
| lint, elab | 8 s | 0.1 core-minutes |
| test cases (`make test`) | 56.3 min, beside the next two | 229.5 core-minutes |
| coverage cases | 29.6 min, beside the test cases | 99.6 core-minutes |
| proofs (`make formal`) | 7.4 min, beside the test cases | 18.2 core-minutes |
| coverage report | 14 s | 0.2 core-minutes |
| mutants (`make mutants-ci`) | 5.2 min | 31.8 core-minutes |
| total | 62 min | 379 core-minutes |

The machine of that run was slower than the one of the run before it: the
proofs, whose work did not change, took 1.69 times the processor time (18.2
against 10.6 core-minutes). Scaled by that figure the run holds 224
core-minutes of the earlier machine's work, against 209 before, and the test
phase ended with `refpath_average_count`, which started 23 minutes into the
run and took 33 minutes.

The same run held to 2 cores (`taskset -c 0,1`), on a clean clone of commit
9f82cf4 with an empty HOME, gave 378 passed and 0 failed in 99 minutes (91 for
the cases and proofs, 8 for the mutants), within the 2-hour limit. It was not
repeated for this release. Scaled by the work above it comes to about 106
minutes on the machine of that run, and on a machine as slow as the one of the
last 8-core run it would exceed the 2-hour limit. Test cases that fail and are
listed as known issues below stand in `dv/known_failures.txt` and do not fail
the run. RTL file lists are `rtl/mth.f` (both variants; the variant is the
top-level parameter `VARIANT`) and `rtl/macros.f` (simulation models of the
platform RAM macros). The tools that run each step, and their versions, are
listed in `tools/README.rst`, with the cases that Verilator runs in place of
the simulator and the reason for each.

## Measured results

Every figure below was measured on the RTL of this release. Each row names
the make target that measured it and, where the optics matter, the laser
linewidth of the testbench model, whose laser feeds both the probe and the
local oscillator. The model scenes of `dv/model` carry no laser phase noise.

| Item | Target | Measured | Make target |
|---|---|---|---|
| D state per fiber bin, in SRAM macros | at most 96 bits | 87.75 bits (72 macros of 2048x39 for 65,536 fiber bins) | `make synth` |
| Clock, 480 MHz, D at full size | met | met by the synthesis layout estimate with 52 ps to spare (the latest path is in the gauge sum of mth_phase) | `make synth` |
| Layout of D at 2,048 bins | routed, no DRC, no negative slack | 151,161 cells and 29 macros, 39,467 um^2, 160,447 nets routed, 0 router DRC violations, WC setup +58.4 ps, WC hold +35.9 ps, BC setup +467.0 ps, BC hold +11.6 ps; on the paths to the outputs, against the port budget of the interface page, WC setup +122.6 ps and hold +342.7 ps, BC setup +467.0 ps and hold +166.4 ps; equivalence of the routed netlist passed, reset from X passed | `make pnr` |
| Layout of S at 2,048 bins | routed, no DRC, no negative slack | 137,333 cells and 31 macros, 41,347 um^2, 146,785 nets routed, 0 router DRC violations, WC setup +73.3 ps, WC hold +41.7 ps, BC setup +477.3 ps, BC hold +13.5 ps; on the paths to the outputs WC setup +145.2 ps and hold +358.7 ps, BC setup +477.3 ps and hold +175.1 ps; equivalence passed, reset from X passed | `make pnr` |
| Synthesized netlist on top-level tests | passes | D: `port_frames`, `port_frames_order` (mixed slave orders), `port_ring_full`, `port_reset_states`, `port_registers`, `port_decimate`, `port_event` pass on the netlist; S: `port_s_frames`, `port_s_tables`, `port_s_registers` pass | `make gate-top`, `make gate-top-s` |
| Datapath phase error against the double-precision model, D | "Against a double-precision model of the same chain, datapath phase error stays under 2 mrad rms over bins above one tenth of the shot's mean amplitude." | missed: 3.638 mrad rms at the top level at 1 kHz (`top_phase_error_bins`); 11.692 mrad rms over one output whose two gauge products nearly cancel, 8.153 to 15.260 by gauge and way of summing, worst draw 19.849 (`top_phase_error_cancel`); worst model scene 2.356 of 6 (`model_accuracy`), 2.408 of 12 (`model_budget`); 21 of 60 scenes above 2 mrad, worst 6.250 (`model_budget_60`), all known issues | `make test` |
| The same, D, over outputs above a tenth of their fiber's mean output magnitude (an extra measurement) | reported | 1.211 mrad rms at the top level at 1 kHz (`top_phase_error`); worst model scene 1.537 of 6 (`model_accuracy_output`), 1.560 of 12 (`model_budget_output`); 59 of 60 scenes under 2 mrad, worst 2.087 (`model_budget_output_60`, a known issue) | `make test` |
| Datapath phase error, S | the same requirement | 0.777 mrad rms at the top level at 500 Hz (`top_s_frames`); worst model scene 1.274 of 8 (`model_s_accuracy`). By output magnitude 0.775 and 1.136 (`model_s_accuracy_output`) | `make test` |
| Residual frequency error after the first burst, ±100 kHz, 30 dB | under 2 kHz | 100 Hz laser over a 20-sample tap: 1429 Hz rms at 64 chips, 38 Hz at 512 (`refpath_acquire_64`, `_512`). Over a 64-sample tap (the modulator delay of the test): 2245 Hz at 64 chips, a known issue, and 74 Hz at 512 (`refpath_acquire_64_tap`, `_512_tap`) | `make test` |
| Launch-phase error | under 10 mrad rms | 4.55 mrad at 64 chips and 1.35 at 512 over the 20-sample tap; 7.74 and 2.47 over the 64-sample tap (100 Hz laser) | `make test` |
| Code-start standard deviation | under 1/16 chip | 0.002 chip at 64 chips (100 Hz laser) | `make test` |
| Reset of exactly one clock | the block as after a longer reset, no assertion fires | D: 5 to 40 idle clocks after the first reset, in an A code, with bursts outstanding, with a W beat held, and five in a row (`top_reset_one_idle`, `_code`, `_bursts`, `_w_data`, `_traffic`); S: idle, in a sensor walk, and mixed (`top_s_reset_one_idle`, `_walk`, `_traffic`). After each reset every register reads its reset value, a CSR access is taken in the first clock after the reset, and later frames and counters equal the model | `make test` |
| Launches after a new origin | no launch closer than round trip plus code to the previous one, every pair gives its frame or one counted drop | first points of new origins inside A and B codes, after a code inside its bin window, with ENABLE set again, two origins within one code and launch delays that differ between origins: every launch clock, COUNT[3] and every other counter and frame equal to the model in D (`top_origin_in_a`, `_in_b`, `_in_window`, `_in_window_64`, `_enable`, `_two`, `_small`, `_span`) and S (`top_s_origin_in_a`, `_in_b`, `_enable`, `_two`); one reflector per lane at bin 0 leaves every other bin at 0; a spacing shortened while stopped (`timebase_origin_shrink`) | `make test` |
| Pairs whose bins or launch phase come from a start that is not their code's | never kept | starts outside the search window on a sidelobe of A of 64 (45 chips later at 64 chips, and steps of 33 to 48 chips) and on the repeat of the first 64 chips (128 chips earlier at 256 chips), D and S: every such burst missing (event 4), timing unlocked at the miss limit and locked again once the start is back, every counter, lock state and frame equal to the model (`top_sidelobe`, `top_sidelobe_steps`, `top_repeat`, `top_s_sidelobe`, `top_s_repeat`); at the unit level also steps of 33 to 64 chips, repeats at 128, 256 and 384 chips in codes of 512, starts outside the window from reset, and the last 3 chips of a code in the first dumps of the window at 20 dB over 200 bursts, every burst missing (`refpath_sidelobe_64`, `refpath_sidelobe_sweep_64`, `refpath_repeat_256`, `refpath_repeat_512`, `refpath_outside_unlocked`, `refpath_code_end_64`); every whole and half-chip start of every code and window, without noise, found at its lag inside the window and missing outside it (`model_timing_starts`); a start 5 chips outside a locked window of 3 chips: 8 pairs discarded as missing (event 4), timing unlocked at the miss limit; steps of 2 chips at a tolerance of 52 samples and of 1 chip at 9: discarded as jumps (event 6); every published frame within 0.0005 turn of the true B minus A launch phase, D and S (`top_grid_outside`, `top_grid_tolerance`, `top_s_grid_outside`, `top_s_grid_tolerance`, `refpath_grid_outside`, `refpath_grid_tolerance`) | `make test` |
| Starts anywhere within the search window | found and locked | a start 62 and 63 chips after the prediction in an unlocked window of 63 chips at 256 and 512 chips: found at its lag and locked at the next A (`refpath_late_in_window`); in the block, a start 50 chips late in an unlocked window of 63 chips at 256 chips and `BURST_ENERGY` 0x1000, 14 of whose chips lie in the dumps W' to W' + 63: acquired, locked at the next A, and 6 frames equal to the model (`top_late_start`) | `make test` |
| Burst verdict before the first bin of its shot | every shot | publication at most 96 clocks after the sensing lanes' chip N - 1, 8 clocks before the first bin, in every shot of every reference path case; code-start steps of 1 to 8 chips later and earlier at an A launch at 64 and 512 chips, and `MOD_DELAY` of 12 to 16 chips from reset, every counter equal to the loop and pairing rules and every frame to the model (`top_verdict_later`, `_earlier`, `_later_512`, `_earlier_512`, `_start`, `top_s_verdict_later`, `_start`, `refpath_steps_*`, `refpath_start_*`) | `make test` |
| Launch after its grid point | zero variation | 540 launches over 3 s, every one exactly 40 clocks (`top_launch_grid`) | `make test` |
| Isolated reflector after A plus B | exactly one nonzero bin | one bin per lane in 38 frames (`top_reflector`); one sum per fiber in S (`pair_s_cancel`, `top_s_reflector`); no laser noise, as the condition states | `make test` |
| Strain tracking | under 20 mrad rms | no laser noise: D 6.14 mrad rms at whole-chip lags (`top_strain`), S 3.30 (`top_s_strain`). 100 Hz laser: D 28.89 (`top_strain_laser`), S 25.79 (`top_s_strain_laser`), a known issue | `make test` |
| S sensor walk of 2,048 sensors | within `WALK_CLOCKS` (4,224) | 4,127 clocks (`phase_s_full`) | `make test` |
| Isolated reflector with the laser correction on, `GRID_PERIOD` 4 mod 8, noiseless aux beat at +100 kHz | other bins below 1e-5 of the reflector's power | largest 1.22e-6 in 12 frames (`top_laser_realign`) | `make test` |
| Laser-induced phase noise on reflectors more than N chips apart, 5 kHz, 64 chips, tau_a one chip, 60 dB aux, measured over the corrected pairs after the average has settled | at least 20 dB lower with the correction | S sensors 24.5 dB over 80 chips and 23.5 dB over 160 over every corrected pair after the lock dwell, at `LASER_AVERAGE.SHIFT` 8 (`top_s_laser_target`), and the same figures, with APPLIED equal in all 200 pairs, with a 64 LSB converter offset on the aux lane (`top_s_laser_offset`); D gauge-16 products 11.5 dB (`top_laser_target`), a known issue. With tau_a of 0.9 and 1.1 chips and the matching gain, D 11.7 and 12.2 dB (`top_laser_tau_short`, `_long`) | `make test` |
| The same, block against the double-precision model driven by the block's own control values | within 1 dB | S: 24.5 against 24.4 dB over 80 chips, 23.5 against 23.4 dB over 160 (`top_s_laser_target`) | `make test` |
| Laser-induced phase noise on Rayleigh scatter, 400 bins, gauge 16, 5 kHz, aux beat at fs/6 | bit-true chain within 1 dB of the double-precision model's reduction | 6.37 dB against 6.55 dB (`model_laser_bit_true`) | `make test` |
| Strain at the linewidth where the bound is first exceeded without the correction | under 20 mrad rms with the correction | D at 45 Hz: 12.75 mrad rms over seeds 1 to 16, against 19.55 without the correction in the same runs, no corrected seed above 20 (`make laser-strain`), seed 5 15.40 against 39.39 over pairs 274 to 443 with the lock dwell (`top_laser_strain`); S at 100 Hz: 5.9 mrad against 26.2 before the lock (`top_s_laser_strain`) | `make laser-strain`, `make test` |
| Laser tracker acquisition from reset, +100 kHz beat | locked within the time the interface page gives | bandwidth setting 2 at the top level: 200,364 clocks after the first launch against 196,736 expected after the lock dwell, frames before the lock equal to the uncorrected prediction and flagged (`top_laser_acquire`). Unit: every setting from 2 to 9 (and 8 at -100 kHz) locked exactly at chip 2^(s+3) + 16,384 within 3 Hz of the offset (`laser_acquire_b2` to `_b9`, `laser_acquire_b8_minus`); 10 and 11 under `make laser-acquire` locked exactly at 2,113,536 and 4,210,688 chips, and 12 to 14 were not run with the dwell | `make test`, `make laser-acquire` |
| Frames and trailers with the correction on, against the bit-true model | every word equal | 98 frames in D with back-pressure and write errors (`top_laser_frames`), 44 in S (`top_s_laser_frames`), every trailer equal; with the correction off, 89 frames in D (`top_laser_off`) and 27 in S with fiber 7 on the aux lane (`top_s_laser_off`) equal to the model | `make test` |
| Decimated outputs against the double-precision model of the same sum, D, by the summed magnitude (an extra measurement) | under 2 mrad rms, checked by the case | 1.766 mrad rms at K = 4 (1,566 of 1,568 outputs selected), 1.572 at K = 16 (377 of 384) (`top_decimate_accuracy`). By bin amplitudes see the first row (`top_phase_error_cancel` at K = 2) | `make test` |
| Strain tracking at M = 8, accumulated output | under 20 mrad rms | 2.98 mrad rms over 168 outputs in 21 frames, no laser noise (`top_decimate_strain`) | `make test` |
| Decimated frames against the bit-true model | every word equal | D: a commit of K alone gives an initialization frame and a new layout epoch (`top_decimate_bins_commit`, 47 frames); M = 256 with a discarded emitting pair, one frame covering 512 pairs and one 256, both trailer words equal (`top_decimate_pairs_256`); M and K changed under back-pressure, write errors, a full ring at an emitting pair and a reset in mid-period, 20 frames published, 4 dropped, 5 lost to write errors (`top_decimate_mixed`). S: 13 frames at M = 4 and 7 with a carried period, a write error, a full ring and a reset (`top_s_decimate`). Ports only: 7 frames at M = K = 2 (`port_decimate`). With the laser correction settling in mid-run, a PPS one clock late and a missing reference tick inside spans and two carried spans, 37 frames with their headers, flags and both trailer words equal, applied and degraded counts both nonzero in two of them (`top_decimate_laser`) | `make test` |
| Event records against the trigger model | every record, burst and count equal | D: 62 records in 25 groups over 29 frames (`top_event_basic`); LIMIT 3 with 205 triggers counted and MORE on the last records (`top_event_limit`); 8 fades above threshold without a record (`top_event_fade`); 144 threshold writes under traffic without an initialization (`top_event_threshold_write`); an error response on a group followed at once by another pair's triggers, the next group at the same indexes (`top_event_error`); a full ring of 8 records (`top_event_ring_full`); 8 bursts outstanding with 24 event bursts inside frames (`top_event_slow`); a dropped frame's group published (`top_event_frame_drop`); M of 4 with 92 of 117 records from pairs without a frame (`top_event_decimate`); reset with a group in flight (`top_event_reset`); triggers off, no event burst (`top_event_off`); rings of 16 and 64 records wrapped 4 times by a host of its own pace, 149 and 559 records, no held record overwritten (`top_event_wrap_16`, `top_event_wrap_64`); `EVENT.ZONE` 5 over 8 zones a fiber and 15, 504 and 646 records, every other zone size changing the records of every pair in the model (`top_event_zone_5`, `top_event_zone_15`); `EVENT.ENABLE` committed on, off and on, no burst or count while off (`top_event_enable_commit`); 33 allowances left open by a response or a consumer write near a pair's first output, 32 of them decided by the records, and 8 responses or writes more than 8 clocks late leaving the pair without a group (`top_event_open_allowance`); the last six also under the mixed slave order. S: 687 records in 42 groups over 43 frames, invalid sensors never triggering (`top_s_event`), `top_s_event_limit`, `top_s_event_off`. Ports only: 48 records in 12 groups (`port_event`) | `make test` |
| Settled average before correction, `LASER_AVERAGE.SHIFT` 9 | no pair corrected before 2^k updates | 146 locked pairs DEGRADED and uncorrected until the model's count reached 512, then 43 corrected; 298 frames equal to the model (`top_laser_settle`) | `make test` |
| APPLIED of the shot record | one decision for the held frequency and the correction | lock and loss of lock one clock before, at and after an A launch, held frequency and APPLIED equal to the model (`top_laser_lock_edge`, `timebase_apply_clock`); a change of BANDWIDTH committed while pairs run leaves its boundary pair and the pairs of the new dwell uncorrected, 45 pairs from 2 to 3 and 22 from 3 to 2, corrected again 108,270 and 52,932 clocks after the boundary launch against dwells of at least 98,304 and 49,152 (`top_laser_bandwidth_up`, `_down`); SHIFT raised from 2 to 5, 14 pairs uncorrected while the count returns to 32 (`top_laser_shift_up`); aux bias steps of 2 rad in an A and in a B window of applied pairs, both pairs APPLIED, DEGRADED and LOCK_LOST and counted as event 13 (`top_laser_bias_step`); held values, trailers and frames equal to the model in all four | `make test` |
| Line and branch coverage of rtl/ | 90% each | 99.7% of lines (1,583 of 1,588), 99.7% of branches (1,332 of 1,336), 13 exclusions each with its reason in `dv/coverage_waivers.txt`, all 126 cover points of the test plan hit; the one branch of mth_timing counted as missed is the early return of its magnitude function, which the simulator never counts (as for the waived ones of mth_ddc and mth_cordic_stage) | `make coverage` |
| Proofs | pass | 29 of 29 SymbiYosys runs pass, with a memory slave that may take each address before, with or after any of its write data; the event ring runs `dma_events.*` are BMC at depths 16 to 40, the others proofs by induction or PDR at small sizes, and the two cover runs check from step 72 and 32 (the test plan gives each depth) | `make formal` |
| Proof properties in simulation | every property set bound into a simulation | the frame ring, pairing, frame, mark and walk properties run as concurrent assertions in the DMA, pair and S phase unit cases and in the D and S top-level cases, and the event ring properties in every D and S top-level case but `top_registers`, which runs in a D build of its own without them (test plan, "Proofs") | `make test` |
| Mutants | every one killed or proved equivalent, at most two waived | 87 rows: 76 killed, 9 proved equivalent, 2 waived (m39, m45, reasons in `dv/mutants/README.rst`); m29 left the table with its line, the energy path of mth_timing, and m20 follows its line; the rows of release 1.5 (m95 to m110) killed, m102 proved equivalent; m15, m35, m37, m42, m47, m51 and m64 left the table, and m97, m99, m107, m109 and m111 were drawn and left it, because slang refuses them | `make mutants` |

Cell area of each unit in D at full size, from `make synth` (slow corner,
um^2, logic without macros):

| Unit | Logic area | Macros |
|---|---|---|
| mth_regs | 2,108 (1,792 bits of thresholds in flops) | |
| mth_timebase | 588 | |
| mth_ddc (reference lane / each sensing lane / aux lane at fs/4) | 191 / 149 to 152 / 212 (with the offset removal) | |
| mth_timing | 1,985 | |
| mth_carrier | 2,850 | |
| mth_derot | 2,112 | |
| mth_golay | 3,408 | 5,301 (12 macros) |
| mth_pair | 1,229 | 134,154 (40 macros of 2048x39) |
| mth_phase | 3,055 | |
| mth_unwrap | 424 | 107,323 (32 macros of 2048x39) |
| mth_dma | 1,796 (the 64-record event buffer in flops) | 344 (FIFO, one 128x64 RAM) |
| mth_laser | 764 | |
| Total | 21,326 | 247,123 |

`make pnr` takes mth_top whole for each variant, at 2,048 bins per fiber and
64-chip codes, through synthesis, the stock OpenROAD flow scripts, sign-off at
the WC and BC corners, equivalence of the routed netlist with the RTL, and a
gate-level reset test from unknown state that also reads `ID`, `CAPS` and
`VERSION`.

## Known issues

None of these hangs the block or corrupts the data of a kept pair.

- CI time on 2 cores. The run held to 2 cores was not repeated for this
  release. Scaled by its work it comes to about 106 minutes on the machine
  of the last 2-core run, within the 2-hour limit, but on a machine as slow
  as the one of the last 8-core run (1.69 times the processor time for the
  same proofs) it would take about 3 hours.
- Datapath accuracy in D. The requirement of 2 mrad rms over bins above a
  tenth of the shot's mean amplitude is missed. The error is largest on
  outputs whose gauge products nearly cancel. A scene of one such output,
  the X and Y products of one bin or the two products of a `DECIMATE_BINS`
  2 sum at 0.053 of the summed product magnitudes, is 8.153 to 15.260 mrad
  rms off the double-precision model at gauges 1 to 8, 19.849 mrad rms in
  its worst draw and 30.317 mrad in its worst frame
  (`top_phase_error_cancel`, 11.692 mrad rms over 48 draws, every frame
  equal to the bit-true model). On Rayleigh scatter the top level gives
  3.638 mrad rms with a 1 kHz laser and single outputs up to 150.3 mrad off
  (`top_phase_error_bins`). The model scenes are above 2 mrad in 2 of 6
  (`model_accuracy`, up to 2.356 mrad), 3 of 12 (`model_budget`, up to 2.408
  mrad) and 21 of 60 (`model_budget_60`, up to 6.250 mrad rms and single
  outputs up to 85.0 mrad). The phase error of an output is the bin error
  divided by the ratio of its magnitude to the sum of its product
  magnitudes, and the two 10-bit quantizations of the pair store set the bin
  error (architecture page, "Error budget"). The store format is fixed by
  the D state budget, because 11-bit mantissas would take 97.5 macro bits
  per fiber bin. By output magnitude, an extra measurement, one of the 60
  scenes of `model_budget_output_60` is above 2 mrad (2.087 mrad rms).
- Strain tracking with laser phase noise. At a 100 Hz linewidth the unwrapped
  phase is 28.89 mrad rms from the injected strain in D (`top_strain_laser`)
  and 25.79 mrad in S (`top_s_strain_laser`), above the 20 mrad bound, which
  holds without laser noise. Each output carries the laser's phase change over
  its own lags, and the A and B shots of a pair see different laser phases over
  their launch windows, so part of the Golay sidelobes stays on Rayleigh
  scatter. These cases run without the laser correction.
- Loop frequency error with laser phase noise. With a 100 Hz laser seen by the
  reference tap over a 64-sample path, the frequency error after the first
  burst is 2245 Hz rms at 64 chips (`refpath_acquire_64_tap`), above the 2 kHz
  target. The laser's own frequency noise over the tap path sets it. Over a
  20-sample path, and at 512 chips over either path, the target is met.
- Laser correction on reflectors in D. The planned reduction of
  laser-induced phase noise by 20 dB at a 5 kHz linewidth is not reached
  on D gauge-16 products: they gain 11.5 dB (`top_laser_target`), and an
  ideal aux lane is within 0.3 dB of the fs/4 beat in the model
  (`model_laser_target_d`, 13.0 dB on its own pairs), because the two
  reflectors of a product lie 16 chips apart, inside a 64-chip code, and
  keep the transmit-time sidelobes. That is a physical limit of a
  receive-side correction. S sensors meet the target since the lock waits
  for a dwell of three narrow-loop time constants (24.5 and 23.5 dB over
  80 and 160 chips in `top_s_laser_target`, at `LASER_AVERAGE.SHIFT` 8).
- Laser correction on strain. At 45 Hz in D the correction holds the strain
  bound over seeds 1 to 16 (12.75 mrad rms, `make laser-strain`), against
  19.55 mrad in the same runs without it, a gain of 3.7 dB, and every
  corrected seed is below 20 mrad (5 uncorrected seeds are above). The
  uncorrected figure differs from the 17.72 mrad of release 1.4 because
  both runs measure the pairs from the first corrected one, which the lock
  dwell moves later, so they cover other pairs of each scene.
- Laser correction range. The loop bandwidth rule s >= log2(150
  `ROUND_TRIP`) cannot be met beyond 27,962 chips, so D at its full range
  of 32,768 chips is one step short at `LASER.BANDWIDTH` 14. The aux noise
  summed from the code start differs between A and B. At 60 dB per chip
  the double-precision model puts this floor at 132 mrad rms at the full D
  range (40 mrad at 70 dB, 13 mrad at 80 dB, figures of the fs/6 beat), so
  long fibers need a cleaner aux lane than the targets assume. The Rayleigh
  figures of the interface page were not run again with the fs/4 beat.
- Laser correction in S. Commit still refuses fiber 7 while the correction
  is enabled, so a corrected S block serves seven fibers and at most 1,792
  sensors, and the full-load case with the correction runs 1,792 sensors
  with 512-chip codes at 20 kHz (`top_s_laser_full`) rather than 2,048.
- Laser correction, frequency average. `LASER_AVERAGE.SHIFT` resets to 6,
  while the interface page recommends 13 for 64-chip codes, where the reset
  value triples the corrected residual over 160 chips. At 13 the average
  settles after 0.41 s in S at 20 kHz and 4.6 s in D at 1.8 kHz, and no pair
  is corrected before that. The top-level settle case runs at a shift of 9
  (`top_laser_settle`), which asserts the same rule in fewer pairs than 13
  would need. The S target case runs at a shift of 8, the setting that the
  model study of this release points to, and at `LASER.BANDWIDTH` 6, one
  step below the bandwidth rule for its round trip, to keep the run short.
- Laser correction, weaknesses. The first A launched after reset always
  counts as a change of `LASER`, which is harmless because the tracker
  cannot be locked then. The aux offset removal handles offsets up to
  2,047 LSB and settles with a time constant of 16,384 samples, and the
  S offset case forms its figures from the files that `top_s_laser_target`
  writes, so it runs after that case. `laser_acquire_b12` to `_b14` were
  not run again with the lock dwell. The top-level benches infer the updates of
  the frequency average from register reads rather than from the bursts,
  which holds in their scenes (no bad reference bursts). `top_laser_target`,
  the tau cases and the strain cases measure figures and do not compare
  frames with the model. The B without its A keeps its own loop values, which
  are not visible at the ports and are checked in the timebase unit case
  only.
- Output decimation, what the cases do not show. A kept pair that does not
  end its period has no header, so its held values, launch phases and lane
  bins are not visible at the ports. The D top-level bench takes the lane
  bins of those pairs from the output of mth_pair for its model and
  compares everything after them. The S and port cases read `LOOP_FREQ` and
  `LOOP_DELAY` before each A and run scenes whose reference bursts are all
  alike, so they cover no IF offset or laser noise in a decimated run. One
  D case runs decimation with the laser correction and timing faults inside
  a span (`top_decimate_laser`), with one seed and fixed fault placement.
  The saturation of the span counts and a mid-frame overflow of a decimated
  frame are covered by the unit cases only (`dma_trailer_span`). The period
  remainder is
  exercised up to pair 3,400 (`timebase_period`); a simulation-only
  assertion compares it with the pair number modulo M in every run.
- Output decimation, behaviour to note. Across an origin the verdict sums of
  a span count every verdict since the previous closing pair, while its
  PAIRS field counts from pair 0 of the origin, as the interface page
  states. The group sum adds 4 clocks to mth_phase in D (34 instead of 30).
  The mth_unwrap of this release was not proved equivalent to release 1.2
  at M = 1 (the check ran out of time), and frames at M = K = 1 match the
  model in every earlier case.
- Write channels, what the proofs do not show. The frame ring proof
  claims progress only while body words arrive at most every other clock,
  the S peak of the unit page. With a word every clock and a slave that
  takes each address only after its last beat, the FIFO can gain about
  2.5 beats a burst, and that case is not proved. Neither ring proof
  checks the write data against the frame, only the beat count and order;
  the DMA cases check every beat. The port case under mixed orders
  (`port_frames_order`) writes 14 bursts, 3 of them with all their data
  ahead of the address.
- Event triggers, what the proofs and cases do not show. The event ring
  properties are bounded proofs (BMC to depths 16 to 40 at 8 or 16
  records, `make formal`), not inductive ones, and each checks one chosen
  record of a group bit for bit. An unbounded attempt (the `prove` task of
  `formal/dma_events.sby`) gave no answer in 15 minutes and is not in
  `FORMAL_RUNS`. The cover run reaches a publication, an error, a full
  ring and a restart, but not a wrap of the event producer, which depth 60
  did not reach in 36 minutes, so that cover is left out of the run (the
  unit and top cases wrap the ring in simulation). The D top bench takes the allowance of a pair
  from the groups and consumer writes between 8 clocks before and 16
  clocks after its first output and accepts any value they allow. That is
  wider than the 8 clocks the interface leaves open, so a response or a
  write 9 to 16 clocks after the first output is checked only by
  `top_event_open_allowance`, for the responses and writes that it places.
  The zone clamp at 63 is not reached at the top level (`EVENT.ZONE` of 5
  and 15 over 253 outputs a fiber). The S top cases assume
  every pair gets its full `EVENT.LIMIT` and do not check it. Where a
  threshold write meets a pair (`top_event_threshold_write`), the case
  only checks that each record agrees with the old or the new threshold.
- Event triggers, behaviour to note. A record holds the low 31 bits of the
  pair number. The armed bits follow the hysteresis whether or not
  triggers are enabled, so before the host writes the thresholds (the RAM
  is not reset) an output that a random threshold left disarmed cannot
  trigger until a clear pair re-arms it. An S pair without sensors has no
  group.
- Event triggers, area. The 64-record buffer (2,048 bits) and the D
  threshold table (128 x 14 bits) are kept in flops. With them mth_dma
  grew by 1,300 um^2 and mth_regs by 1,129 um^2, and the logic of D at
  full size went from 18,281 to 20,879 um^2 (`make synth`). In S the threshold table of
  512 x 14 bits takes two 256x32 macros.
- Scatterers between chip boundaries pass part of the fs/3 image of the
  converter lane. For Rayleigh backscatter at continuous delays the image
  floor is about -19 dB and strain tracking is far worse than at whole-chip
  lags (the mth_ddc page gives the figures and the reason).
- The accuracy cases take the DUT's phase outputs from the wires between
  mth_phase and mth_unwrap (`top_phase_error`), or compare accumulated phase
  with each sensor's mean removed (`top_s_frames`), not the frame words alone.
- The gate-level runs of the port-only cases (`make gate-top`,
  `make gate-top-s`) start from random register values. The start from
  unknown values is covered by the reset test of `make pnr` only.
- A cross-check of the S mark proof with a second solver was not finished, and
  a planted fault in the bitmap chunk select left that proof undecided rather
  than failed (the S pair cases catch it).
- Reference path, behaviour to note. After a jump to a start more than 16
  samples later, or when the first A after reset is found that late, the B
  is searched on its A's delay and window and cannot lock timing, so the
  next pair is discarded as well (event 7). A B that takes its A's values
  while timing is still locked, which needs a jump tolerance of 16 samples
  or more, is published as a jump. No case reaches it, so its cover point
  (`cover_b_takes_a_locked`) is not in the test plan.

Architecture
============

Methone-DAS is one synchronous block clocked by the converter sample clock
(480 MHz, fs). Every port is synchronous to it and there is one synchronous
active-low reset, so the block has no clock crossing and no synchronizer.
What is seen at the ports and registers is specified in the interface
specification. This page sets the units, what passes between them, the rates
and the rules that tie them together. The arithmetic of each unit is fixed in
the unit's own page.

Variants and parameters
-----------------------

Both variants are built from one source by the top-level parameter
``VARIANT``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - D
     - S
   * - Sensing lanes (``sense_lanes()``)
     - 4
     - 8
   * - Fibers
     - 2 (lanes 1 and 2 are fiber 0 X and Y, lanes 3 and 4 fiber 1)
     - 8 (lane k is fiber k-1)
   * - ``MAX_BINS`` per fiber
     - 32768
     - 4096
   * - Outputs per fiber and pair
     - bins minus gauge
     - one per sensor, up to 256
   * - ``MAX_CODE_LOG2``
     - 9
     - 9

``CLOCKS_PER_SECOND`` (480,000,000) is a parameter so that tests can run many
seconds. D leaves lanes 5 to 8 unused. Tests run at small sizes. The layout
runs both variants at 2,048 bins per fiber and 64-chip codes, and synthesis of
D runs at full size.

Data flow
---------

.. code-block:: text

   lane 0 --> mth_ddc (2 dumps/chip) --> mth_timing <--> mth_carrier
                                            | held delay, frequency, burst result
   lanes 1..L --> mth_ddc x L --> mth_derot --> mth_golay --> mth_pair
       --> mth_phase --> mth_unwrap --> mth_dma --> AXI4 write
   mth_timebase --> code bit, AO gate, launch, shot record
   mth_regs <--> AXI4-Lite, configuration, counters, interrupt

The sample stream never stalls. Each unit accepts one sample per slot, every
slot, from reset onwards. The only elastic buffer is the FIFO in mth_dma, and
the only back-pressure is the AXI write channel.

Rates
-----

.. list-table::
   :header-rows: 1

   * - Point
     - D
     - S
   * - Converter lane
     - 1 sample per clock
     - 1 sample per clock
   * - DDC output, per lane
     - 1 chip per 8 clocks
     - 1 chip per 8 clocks
   * - Slot stream (derot, golay, pair input)
     - 1 lane sample per 2 clocks
     - 1 lane sample per clock
   * - Bin stream (pair output)
     - 1 lane bin per 2 clocks
     - reflector bins only, bursts of 1 per clock
   * - Phase, unwrap and DMA input
     - 1 fiber bin per 4 clocks
     - 1 sensor per 2 clocks at most

Shots, pairs and held values
----------------------------

Grid points, launches, pair boundaries and the shot record are defined in the
interface specification. A and B must be processed identically for the
sidelobes to cancel, so the tracked code delay, the derotation frequency, the
code length and the bin window are latched at the A launch and held through
its B. The loops keep tracking, and their new values take effect at the next
pair boundary.

The held delay is kept in samples. Hysteresis is applied to that whole value,
so the whole-chip part and the decimation phase always come from one number
and cannot split at the 7-to-0 wrap. Every sensing DDC realigns its dump
counter at every launch, so dumps fall at launch plus held delay plus 8m
samples whatever ``PERIOD`` is modulo 8.

A shot record is made by mth_timebase at every launch. It is stable from that
launch to the next. mth_derot takes it at the launch and hands it on with the
shot's first chip, and each later unit hands it on in the same way with the
first sample of that shot at its own output. A unit therefore never reads the
record of a later shot while it still works on an earlier one. From mth_pair
on, a smaller frame context (``frame_ctx_t``) travels in the same way, and the
frame header goes from mth_pair to mth_dma directly.

Unit contracts
--------------

Every stream below is valid-only. A flag named first marks the first sample of
a shot (or of a frame, from mth_pair on) and last its final one. Signals and
types are those of ``mth_pkg`` and the port lists of ``mth_top``.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Contract
   * - mth_timebase
     - all
     - ``o_launch`` is high for one clock, the clock in which ``o_code_bit``
       carries the first clock of chip 0. ``o_shot`` changes in that clock
       and holds until the next launch. ``o_pair_boundary`` is high for one
       clock at every even grid point, at least 8 clocks before its launch.
   * - mth_regs
     - mth_timebase and others
     - ``o_cfg`` is the active bank. It changes only in the clock after a pair
       boundary, or at once when ``i_running`` is low.
   * - mth_timing
     - mth_timebase
     - ``o_track_delay`` is the current held-value candidate, in samples, with
       hysteresis already applied. The timebase copies it into the record at
       every A launch and repeats it for the B.
   * - mth_carrier
     - mth_timebase
     - ``o_track_freq`` is the current frequency estimate, NCO increment per
       chip. The timebase copies it into the record at every A launch.
   * - mth_timing
     - reference mth_ddc
     - ``o_ref_delay`` is the dump delay of the reference lane for the next
       launch. The DDC takes it in the launch clock, and it does not change
       at the end of that clock.
   * - mth_ddc
     - mth_derot, mth_timing, mth_carrier
     - One chip sample per 8 clocks per lane (two for the reference lane, with
       ``o_mid`` high on the mid-chip one). ``o_first`` marks chip 0, the dump
       that starts ``i_delay`` samples after the launch. All sensing lanes are
       aligned to the same clock.
   * - mth_carrier
     - mth_pair
     - ``o_burst_valid`` is high for one clock per launched shot, carrying a
       ``burst_t`` tagged with the shot number. It comes no later than
       ``BURST_LATENCY`` clocks after the last reference chip of that shot.
   * - mth_derot
     - mth_golay
     - Slot stream of one rotated lane sample per slot, lanes ascending within a
       chip period, ``o_first`` high on every lane sample of chip 0, and the
       shot record in ``o_ctx``. The stream is delayed so that the burst
       result of a shot reaches mth_pair before that shot's first bin.
   * - mth_golay
     - mth_pair
     - Both correlations of each lane sample, ``o_first`` high on the lane
       samples of lag 0, ``o_ctx`` handed on with it.
   * - mth_pair
     - mth_phase
     - Lane bins of one frame (complete pairs only), ``o_first`` on the first,
       ``o_last`` on the final one, ``o_ctx`` handed on. ``o_shot_end`` is
       high once per shot, A or B, kept or not, after the last sample of its
       bin window has been dealt with.
   * - mth_pair
     - mth_dma
     - ``o_header_valid`` is high for one clock before the first bin of a
       frame leaves mth_pair, with the header less the fields that mth_dma
       fills.
   * - mth_phase
     - mth_unwrap, mth_regs
     - One output per fiber bin (D) or sensor (S), first and last flags, the
       context handed on. ``o_shot_done`` repeats ``o_shot_end`` once the last
       output of that shot has left the unit.
   * - mth_unwrap
     - mth_dma
     - One 32-bit body word per output, first and last flags.
   * - all
     - mth_regs
     - Each unit drives only its own bits of a ``logic [EV_COUNT-1:0]`` event
       vector, one clock per event. mth_top ORs them.

S back end
----------

A fiber of S carries a discrete reflector array. The S tables (bitmap,
sensor table, sensor counts) are defined in the interface specification and
held in mth_regs, the bitmap and sensor table in RAM behind the
single-port wrapper. mth_regs serves the datapath in every clock it asks
and lets a host access through only in a clock the datapath leaves free.

In the A shot mth_pair reads each enabled fiber's bitmap in step with the
bins, passes on only marked bins and counts the marks of each fiber,
saturating at ``REFLECTOR_MAX``. The marked samples enter the A store in
stream order in the 24-bit format. In the B shot the same bitmap and window
give the same sequence, so the store is read back in order. Each B sample
is rotated and requantized, added to its A sample, and handed to mth_phase
with its fiber and reflector index. Reflector samples can come one per
clock for as long as every fiber has adjacent marks, so this path accepts a
sample in every clock. mth_phase normalizes each sum as it does a D lane
bin and writes it to the reflector store at fiber * 512 + index. The store
keeps the 36-bit (n, s) pair of the D delay store, because the S products
then carry the same arithmetic as the D gauge products, whose error is
measured against the double-precision model.

When a kept B shot's window ends, mth_pair raises ``o_walk`` with the frame
context and the mark counts of the A shot, whether or not any bin was
marked. mth_phase then walks the sensor tables of the enabled fibers, fibers
ascending and sensors in table order. For each sensor it reads the table
entry, reads both sums from the single-port store in two clocks, forms
conj(x(first)) * x(second) on its complex multiplier and vectors it on the
shared CORDIC. An index not below the fiber's mark count gives the invalid
word and no store read of it counts. The walk of 2,048 sensors takes about
4,100 clocks and ends within ``WALK_CLOCKS`` of the end of the B window.
The next write to the reflector store comes from the next pair's B, two
grid periods later, and commit check 10 keeps the grid period at least
``WALK_CLOCKS``. mth_phase reports the B shot done only when the walk's last
output has left, so a commit completes after the walk of the old epoch.

mth_unwrap indexes its state by fiber * 256 + sensor, which mth_phase
hands on with every output. A pair with no sensors yields a frame of its
header alone.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Contract (S only)
   * - mth_pair
     - mth_regs
     - ``o_bitmap_read`` with ``o_bitmap_addr`` = {fiber, word} asks for
       bitmap word w (bins 32w to 32w + 31 of the window) of a fiber. The
       word is on ``o_bitmap_data`` exactly ``TABLE_READ_LATENCY`` clocks
       later. Every request is served.
   * - mth_phase
     - mth_regs
     - ``o_sensor_read`` with ``o_sensor_addr`` = {fiber, sensor} asks for
       a sensor entry, on ``o_sensor_data`` exactly ``TABLE_READ_LATENCY``
       clocks later. Every request is served.
   * - mth_regs
     - mth_pair, mth_phase
     - ``o_sensor_count`` holds ``SENSORS[f]``. It cannot change for a
       fiber enabled in the active bank, nor while a commit is pending for
       a fiber the staging bank enables.
   * - mth_pair
     - mth_phase
     - During a kept B shot, one sum per marked bin on ``o_valid``, with
       the fiber on ``o_lane``, the reflector index on ``o_index`` and the
       sum on ``o_i`` and ``o_q``. ``o_first`` and ``o_last`` stay low.
       ``o_walk`` is high together with the ``o_shot_end`` of a kept B,
       after its last sum, and ``o_ctx`` and ``o_marks`` (M(f) per fiber,
       0 for a fiber the pair does not enable) are valid in that clock.
   * - mth_phase
     - mth_unwrap
     - One output per sensor, ``o_index`` = fiber * 256 + sensor,
       ``o_invalid`` for a sensor with an index not below its mark count,
       ``o_first`` on the walk's first output and ``o_last`` on its final
       one, ``o_ctx`` the walk's context, carried with the data.

Shared blocks
-------------

.. list-table::
   :header-rows: 1

   * - Block
     - Use
   * - ``mth_pkg``
     - Widths, variant functions, configuration and record types, event
       indices, the Golay construction, the release, the bit length, shift
       and rounding of block floating-point magnitudes, and the table of
       platform RAM macros from which the RAM wrappers choose.
   * - ``mth_cordic_pkg``
     - Arctangent table, generated by ``rtl/gen/cordic_table.py``.
   * - ``mth_ram_sp``
     - Single-port RAM. Arrays over 4,096 bits map onto the platform's
       single-port macros, smaller ones stay in flops. Read data appear two
       clocks after the request.
   * - ``mth_ram_1r1w``
     - One read and one write port, on the platform's register-file macros
       above 4,096 bits. Read latency two clocks. One entry is never read and
       written in the same clock.
   * - ``mth_fifo``
     - Small synchronous FIFO in flops.
   * - ``mth_cordic_stage``
     - One registered CORDIC iteration, rotating or vectoring. The shifted
       terms are rounded half away from zero, so the stage is odd-symmetric.
   * - ``mth_cordic``
     - A chain of ``mth_cordic_stage``, by default after a registered
       half-turn pre-rotation into the range the stages converge over. Used
       by mth_carrier, by mth_derot without the pre-rotation and by the
       vectoring path of mth_phase.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Item
     - Budget
   * - Clock
     - 2.083 ns. A 32-bit add takes 1.1 ns at the slow corner, so one wide add
       per stage. A 16x16 multiply takes 1.5 ns, so multipliers have
       registered inputs and outputs and at least two stages. RAM outputs are
       registered before use.
   * - D state per fiber bin
     - 48 bits in mth_pair (13 samples in a 312-bit row across eight 2048x39
       macros) plus 38 bits in mth_unwrap, about 88 macro bits against the
       96 allowed.
   * - Multipliers
     - One complex multiplier in mth_pair, one in mth_phase, small ones in
       mth_carrier, none in mth_ddc, mth_golay or mth_derot.
   * - AXI write bandwidth
     - D peak 480 MB/s during a B window, S peak 960 MB/s during a walk,
       against 3.84 GB/s.
   * - Launch-phase latency
     - Estimation ends about 65 clocks after the last reference chip. The
       sensing path is delayed in mth_derot to match, never stalled.

Error budget
~~~~~~~~~~~~

The phase error of the D chain is split by stage in the bit-true model.
Each column of the table below computes one stage in double precision and
keeps every other stage bit-true, and the outputs are compared with the
double-precision model over the selection of the accuracy bound, the outputs
above one tenth of their fiber's mean output magnitude (Interface
specification, "Invariants and accuracy"). A value with fraction bits that
enters a bit-true stage is rounded on that stage's own first grid, which is
the 4 fraction bits of the rotator or the 14-bit normalization of mth_pair
and mth_phase, so the stage rounds as it would with a wider input. The
scenes are those of the model's accuracy test (a Rayleigh scatterer per chip
at a random fraction of a chip on each of four lanes, converter noise of 4
LSB, an IF offset of up to 100 kHz, 200 bins), drawn by the same code.

The budget program checks the bound on every bit-true scene, that the chain
with every stage exact gives the double model within 1e-9 rad, and that its
phases give the same figure through the model's accuracy function. It prints
every table under both selections and checks the bound on one of them. Each
case runs in ``make test`` and alone as ``make build/results/<case>``.

.. list-table::
   :header-rows: 1

   * - Case
     - Scenes
     - Bound checked on
     - Runtime
   * - ``model_budget_output``
     - 12 from seed 1
     - Output magnitude
     - 5 s
   * - ``model_budget``
     - 12 from seed 1
     - Bin amplitudes
     - 5 s
   * - ``model_budget_output_60``
     - 60 from seed 7
     - Output magnitude
     - 25 s

The table below is from ``model_budget_output``. Each entry is the rms and
the worst error over the selected outputs, in mrad. The bin phase row is the
phase error of the pair sums themselves over bins above a tenth of their
fiber's mean amplitude, each polarization weighted by its share of the bin,
with no gauge product involved, and does not depend on the selection. The
last two rows give the same scenes over the bin-amplitude selection.

.. list-table::
   :header-rows: 1

   * - Scene
     - All bit-true
     - ddc exact
     - derot exact
     - golay exact
     - pair exact
     - phase exact
   * - 64 chips, gauge 1, +44.1 kHz
     - 1.297 / 6.7
     - 1.363 / 7.4
     - 1.345 / 7.7
     - 1.297 / 6.7
     - 0.365 / 2.4
     - 1.291 / 6.6
   * - 128 chips, gauge 4, +50.1 kHz
     - 1.227 / 6.2
     - 1.231 / 5.8
     - 1.193 / 6.6
     - 1.227 / 6.2
     - 0.308 / 1.3
     - 1.218 / 6.2
   * - 64 chips, gauge 16, +78.0 kHz
     - 1.494 / 10.0
     - 1.605 / 8.9
     - 1.399 / 7.3
     - 1.494 / 10.0
     - 0.447 / 3.1
     - 1.485 / 9.9
   * - 128 chips, gauge 1, -95.9 kHz
     - 1.276 / 6.1
     - 1.407 / 6.7
     - 1.402 / 6.7
     - 1.276 / 6.1
     - 0.317 / 1.7
     - 1.258 / 6.3
   * - 64 chips, gauge 4, -54.4 kHz
     - 1.387 / 7.0
     - 1.581 / 10.7
     - 1.494 / 14.1
     - 1.387 / 7.0
     - 0.386 / 1.6
     - 1.385 / 7.3
   * - 128 chips, gauge 16, -56.3 kHz
     - 1.398 / 7.9
     - 1.367 / 7.0
     - 1.425 / 7.9
     - 1.398 / 7.9
     - 0.346 / 2.6
     - 1.396 / 7.7
   * - 64 chips, gauge 1, +71.9 kHz
     - 1.402 / 8.7
     - 1.347 / 7.6
     - 1.395 / 7.6
     - 1.402 / 8.7
     - 0.389 / 1.8
     - 1.402 / 8.7
   * - 128 chips, gauge 4, -58.1 kHz
     - 1.239 / 7.4
     - 1.235 / 9.6
     - 1.050 / 4.6
     - 1.239 / 7.4
     - 0.317 / 1.4
     - 1.217 / 7.4
   * - 64 chips, gauge 16, +63.9 kHz
     - 1.451 / 8.8
     - 1.378 / 8.8
     - 1.243 / 5.6
     - 1.451 / 8.8
     - 0.410 / 2.4
     - 1.431 / 8.6
   * - 128 chips, gauge 1, -14.4 kHz
     - 1.449 / 12.0
     - 1.457 / 14.3
     - 1.409 / 11.6
     - 1.449 / 12.0
     - 0.344 / 2.7
     - 1.451 / 12.1
   * - 64 chips, gauge 4, -24.3 kHz
     - 1.560 / 8.3
     - 1.449 / 6.7
     - 1.429 / 7.9
     - 1.560 / 8.3
     - 0.425 / 1.9
     - 1.553 / 8.1
   * - 128 chips, gauge 16, -38.6 kHz
     - 1.175 / 6.6
     - 1.207 / 8.9
     - 1.256 / 6.6
     - 1.175 / 6.6
     - 0.294 / 1.4
     - 1.180 / 6.7
   * - All scenes, rms
     - 1.368
     - 1.391
     - 1.343
     - 1.368
     - 0.365
     - 1.360
   * - Pair sums, bin phase rms
     - 0.544
     - 0.526
     - 0.528
     - 0.544
     - 0.125
     - 0.544
   * - By bin amplitudes, all scenes rms
     - 1.832
     - 1.842
     - 1.676
     - 1.832
     - 0.502
     - 1.828
   * - By bin amplitudes, scenes at 2 mrad or above
     - 3 of 12
     - 4 of 12
     - 1 of 12
     - 3 of 12
     - 0 of 12
     - 3 of 12

Every scene is within the bound, the largest at 1.560 mrad rms. The two
10-bit quantizations in mth_pair, of the stored A and of the rotated B, set
the error. Making mth_pair exact lowers the bin error from 0.544 to 0.125
mrad and the output error from 1.368 to 0.365 mrad, while an exact mth_ddc
or mth_derot lowers the bin error by 0.018 and 0.016 mrad (0.14 and 0.13
mrad in quadrature). mth_golay is exact and mth_phase adds nothing
measurable. The output error of the other columns moves up or down by up to
0.21 mrad from scene to scene, because a change anywhere moves the pair
roundings of the outputs that dominate the rms.

Those outputs are the ones whose X and Y gauge products nearly cancel. The
phase error of such an output is the bin error divided by the ratio of the
output's magnitude to the sum of the magnitudes of its X and Y products. The
bin-amplitude selection keeps outputs with a small ratio, because their bins
are strong, and its scene rms is then set by its one or two worst-conditioned
outputs. Over the 60 scenes of ``model_budget_output_60`` the selection by output
magnitude takes no output below a ratio of 0.05 and 249 between 0.05 and 0.2,
against 30 and 409 by bin amplitudes, and the bit-true errors fall as
follows:

.. list-table::
   :header-rows: 1

   * - Ratio
     - Outputs by magnitude
     - Rms error
     - Share of the squared error
     - Outputs by bin amplitudes
     - Rms error
     - Share of the squared error
   * - 0.5 to 1
     - 88.69 %
     - 1.171 mrad
     - 58.5 %
     - 87.15 %
     - 1.242 mrad
     - 24.3 %
   * - 0.2 to 0.5
     - 10.19 %
     - 2.338 mrad
     - 26.8 %
     - 10.95 %
     - 3.217 mrad
     - 20.5 %
   * - 0.05 to 0.2
     - 1.11 %
     - 5.248 mrad
     - 14.7 %
     - 1.77 %
     - 8.710 mrad
     - 24.4 %
   * - Below 0.05
     - none
     -
     -
     - 0.13 %
     - 36.177 mrad
     - 30.8 %

By output magnitude the 60 scenes give 1.442 mrad rms over all outputs, a
median scene rms of 1.405 mrad, and one scene above the bound (64 chips,
gauge 1, +41.7 kHz, 2.087 mrad rms, a known failure of
``model_budget_output_60``). That scene is at 0.470 mrad with an exact
mth_pair and at 1.552 mrad with an exact mth_ddc. By bin amplitudes 21 of
the 60 scenes are above 2 mrad (median 1.809 mrad, 2.351 mrad rms over all
outputs). The prototypes of mth_pair below change only that unit and keep the
other stages bit-true. They are held in the budget program, apart from the
model, and the figures are from ``model_budget_output_60``.

.. list-table::
   :header-rows: 1

   * - mth_pair arithmetic
     - Bin phase rms
     - Scenes above 2 mrad, by magnitude
     - Median scene rms, by magnitude
     - Scenes above 2 mrad, by bin amplitudes
     - Median scene rms, by bin amplitudes
   * - As specified
     - 0.544 mrad
     - 1 of 60
     - 1.405 mrad
     - 21 of 60
     - 1.809 mrad
   * - B rotated and not requantized
     - 0.394 mrad
     - 0 of 60
     - 1.025 mrad
     - 10 of 60
     - 1.374 mrad
   * - 11-bit mantissas in A and B
     - 0.294 mrad
     - 0 of 60
     - 0.784 mrad
     - 4 of 60
     - 1.027 mrad
   * - 12-bit mantissas in A and B
     - 0.185 mrad
     - 0 of 60
     - 0.505 mrad
     - 1 of 60
     - 0.662 mrad
   * - As specified, mth_ddc and mth_derot exact
     - 0.531 mrad
     - 0 of 60
     - 1.409 mrad
     - 24 of 60
     - 1.909 mrad

An unrounded B breaks the isolated-reflector invariant, because an A
sidelobe and its B sidelobe then no longer round to opposite values. Wider
mantissas change the A store format, which takes 52 bits per fiber bin at 11
bits and 56 at 12. No change to mth_ddc, mth_derot or mth_golay lowers the bin
error much, since making both of the first two exact leaves it at 0.531
mrad. With both exact every scene is under the bound by output magnitude
(largest 1.803 mrad) although the bin error is nearly unchanged, so the one
scene above the bound is set by the roundings of a few of its outputs.

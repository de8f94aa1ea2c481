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
   * - Aux lane (``aux_lane()``)
     - 5, with an fs/4 mth_ddc of its own
     - 8, with an fs/4 mth_ddc of its own beside fiber 7's fs/6 mth_ddc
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
seconds. D leaves lanes 6 to 8 unused. Tests run at small sizes. The layout
runs both variants at 2,048 bins per fiber and 64-chip codes, and synthesis of
D runs at full size.

Data flow
---------

.. code-block:: text

   lane 0 --> mth_ddc (2 dumps/chip) --> mth_timing <--> mth_carrier
                                            | held delay, frequency, burst result
   lanes 1..L --> mth_ddc x L --> mth_derot --> mth_golay --> mth_pair
       --> mth_phase --> mth_unwrap --> mth_dma --> AXI4 write
   aux lane --> mth_ddc --> mth_laser --> correction angle per chip --> mth_derot
                               | verdict of each pair to mth_dma, status to mth_regs
   mth_timebase --> code bit, AO gate, launch, shot record
   mth_regs <--> AXI4-Lite, configuration, counters, interrupt

The aux mth_ddc is realigned at every launch like the sensing lanes, so aux
chip m and sensing chip m cover the same samples. mth_laser gives one
correction angle per aux chip, and mth_derot adds it to the NCO angle of that
chip on every sensing lane.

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
       The record of a B carries the period fields of its pair.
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
     - ``o_track_freq`` is the current frequency estimate and
       ``o_freq_average`` the average of the burst frequencies, NCO
       increment per chip, and ``o_average_count`` its update count. The
       timebase copies the average into the record at the A launch of a
       pair whose APPLIED bit it sets and the estimate at every other A
       launch.
   * - mth_laser
     - mth_timebase
     - ``o_locked``, read in the clock before the launch clock of an A to
       form the record's APPLIED bit, which chooses the held frequency and
       decides the pair in mth_laser.
   * - mth_timing
     - reference mth_ddc
     - ``o_ref_delay`` is the dump delay of the reference lane for the next
       launch. The DDC takes it in the launch clock. In the launch clock of a
       B it can give the delay of the A before it.
   * - mth_ddc
     - mth_derot, mth_timing, mth_carrier
     - One chip sample per 8 clocks per lane (two for the reference lane, with
       ``o_mid`` high on the mid-chip one). ``o_first`` marks chip 0, the dump
       that starts ``i_delay`` samples after the launch. All sensing lanes and
       the aux lane are aligned to the same clock. ``o_clip`` marks a chip
       whose window held a sample at full scale.
   * - aux mth_ddc
     - mth_laser
     - The aux chips, on the same clocks as the sensing chips.
   * - mth_laser
     - mth_derot
     - One correction angle per aux chip, in chip order from the first chip
       after reset, ``LASER_LATENCY`` clocks after the chip (at most
       ``LASER_LATENCY_MAX``, 32). ``o_first`` marks the angle of chip 0.
   * - mth_laser
     - mth_dma, mth_regs
     - The verdict of the latest pair and the shot number of its B, held
       until the next verdict, and ``o_verdict_valid`` for one clock when a
       new verdict is presented. ``o_degraded`` is event 13. The tracker status is read
       live through the registers.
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
       fills, for kept pairs that end their output period only.
   * - mth_phase
     - mth_unwrap, mth_regs
     - One output per group of K gauge products of a fiber (D) or per sensor
       (S), for every kept pair, first and last flags, the context handed
       on. ``o_shot_done`` repeats ``o_shot_end`` once the last
       output of that shot has left the unit.
   * - mth_unwrap
     - mth_dma
     - One 32-bit body word per output, first and last flags, for the
       frames of emitting pairs only.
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

Output decimation
-----------------

Temporal decimation is placed where each quantity already lives. The
timebase knows the pair number and the bank of every pair, so it forms the
period fields. A remainder by M is a serial shift and subtract of about 40
clocks. It starts at the pair boundary and is ready long before the B
launch of any pair that can be kept (a kept pair has its A, so its B is at
least 8 * (``ROUND_TRIP`` + N + ``GUARD``) clocks later). The fields
therefore ride in the record of the B, which is the record that mth_pair's
rules, mth_phase and mth_unwrap read for the frame.

mth_pair's rules see every pair and decide which are kept. They hold back
the header of a kept pair that does not end its period, OR the header flags
over the span and count its grid pairs. mth_unwrap updates every output at
every kept pair and emits words only for emitting pairs, so the boxcar
needs no state beyond the 24-bit accumulator. The laser verdicts of a span
arrive after the headers in D and before them in S, so mth_dma sums them
itself and closes a span when both the header and the verdict of its pair
have arrived. The next verdict is at least two grid periods later, so one
set of sums is enough.

Spatial decimation sits in mth_phase between the X and Y sum and the
vectoring CORDIC, where the products are still complex. One running sum per
fiber is enough because products arrive fiber-interleaved in bin order. The
sum widens by at most 4 bits. A sum that does not fit the 32-bit
normalizer before the CORDIC is first divided by 16, which is exact because
such a sum loses at least 18 bits in the normalization, so the CORDIC and
everything after it are unchanged. The X and Y sum and the group sum share
one adder path, and a decimated output leaves 34 clocks after the last lane
bin of its group (30 before). Neither kind of decimation adds per-bin state, so the D state
stays at 87.75 macro bits per fiber bin.

Event triggers
--------------

The trigger decision must set the armed bit that is written back, so it
sits in the read-modify-write of mth_unwrap, which already holds the
increment of every output of every kept pair. The armed bit takes the spare
39th bit of the unwrap state word, so D keeps 87.75 macro bits per fiber
bin. The threshold of an output is read from a small RAM in mth_regs in the
same clock as its state, three clocks ahead of the compare. The host shares
that RAM with the datapath on a free clock, as it does the S tables, and
because thresholds shape no layout they need no bank.

Admission is settled in mth_unwrap too, from an allowance taken at the
pair's first output, so that a trigger that cannot be recorded stays armed.
The allowance comes from mth_dma, which holds the room of the event ring and
knows whether the buffer is busy. The buffer keeps the 32 bits of each
record that differ within a pair (output, fiber, increment) in flops, 64 x
32 bits, and adds the pair number and the MORE bit when it reads a record
out, so it costs half of whole records.

mth_dma writes a group after the pair's last output in bursts of aligned
8-record blocks, and the write channels are shared at burst boundaries with
the frame bursts. A queue of burst kinds in address order steers the W data
and the write responses, because the responses of both kinds return in order
on one ID. The buffer is held from a group's first record to its last
response, so a group is written only after the previous one has its
responses, and the allowance of a pair that comes while it is held is 0.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Contract (both variants)
   * - mth_unwrap
     - mth_regs
     - ``o_threshold_read`` with ``o_threshold_addr`` = {fiber, zone}, in
       the clock of the output's state read. The threshold is on
       ``o_threshold`` exactly ``TABLE_READ_LATENCY`` clocks later. Every
       request is served, and a host access waits for a free clock.
   * - mth_dma
     - mth_unwrap
     - ``o_event_room`` is min(64, room of the event ring), or 0 from the
       first record of a group to its last response, while the ring
       restarts and in the clock in which ENABLE rises. mth_unwrap takes it
       3 clocks after the first output of a frame.
   * - mth_unwrap
     - mth_dma
     - One ``o_event_valid`` per admitted trigger, with ``o_event``
       (output, fiber, increment), at most one every two clocks and never
       beyond the allowance. ``o_group_end`` once per frame, in the clock
       of its last record or later and before the next frame's first, with
       ``o_group_more`` and ``o_group_pair``. ``o_event_limited`` once per
       trigger beyond the allowance (event 16).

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
       mth_carrier, one small serial multiplier in mth_laser, none in
       mth_ddc, mth_golay or mth_derot.
   * - AXI write bandwidth
     - D peak 480 MB/s during a B window, S peak 960 MB/s during a walk,
       against 3.84 GB/s.
   * - Launch-phase latency
     - Estimation ends about 65 clocks after the last reference chip. The
       sensing path is delayed in mth_derot to match, never stalled.
   * - Laser correction latency
     - The angle of a chip must reach mth_derot before the chip leaves its
       delay line. The spare for each variant and code length is given in
       the mth_derot page ("Correction angles").

Error budget
~~~~~~~~~~~~

The phase error of the D chain is split by stage in the bit-true model.
Each column of the table below computes one stage in double precision and
keeps every other stage bit-true, and the outputs are compared with the
double-precision model over the outputs above one tenth of their fiber's mean
output magnitude, the extra selection of the interface specification
("Invariants and accuracy"). A value with fraction bits that enters a
bit-true stage is rounded on that stage's own first grid, which is the 4
fraction bits of the rotator or the 14-bit normalization of mth_pair and
mth_phase, so the stage rounds as it would with a wider input. The
scenes are those of the model's accuracy test (a Rayleigh scatterer per chip
at a random fraction of a chip on each of four lanes, converter noise of 4
LSB, an IF offset of up to 100 kHz, 200 bins), drawn by the same code.

The budget program checks 2 mrad rms on every bit-true scene over the
selection it is given, that the chain with every stage exact gives the double
model within 1e-9 rad, and that its phases give the same figure through the
model's accuracy function. It prints every table under both selections. Each
case runs in ``make test`` and alone as ``make build/results/<case>``.

.. list-table::
   :header-rows: 1

   * - Case
     - Scenes
     - 2 mrad checked on
     - Runtime
   * - ``model_budget_output``
     - 12 from seed 1
     - Output magnitude
     - 5 s
   * - ``model_budget``
     - 12 from seed 1
     - Bin amplitudes, the bound
     - 5 s
   * - ``model_budget_output_60``
     - 60 from seed 7
     - Output magnitude
     - 25 s
   * - ``model_budget_60``
     - 60 from seed 7
     - Bin amplitudes, the bound
     - 12 s

The table below is from ``model_budget_output``. Each entry is the rms and
the worst error over the selected outputs, in mrad. The bin phase row is the
phase error of the pair sums themselves over bins above a tenth of their
fiber's mean amplitude, each polarization weighted by its share of the bin,
with no gauge product involved, and does not depend on the selection. The
last two rows give the same scenes over the bin-amplitude selection, the
selection of the bound.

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

By output magnitude every scene is under 2 mrad rms, the largest at 1.560
mrad. By bin amplitudes, the selection of the bound, 3 of the 12 scenes are
at 2 mrad or above. The two 10-bit quantizations in mth_pair, of the stored A
and of the rotated B, set the error. Making mth_pair exact lowers the bin error from 0.544 to 0.125
mrad and the output error from 1.368 to 0.365 mrad, while an exact mth_ddc
or mth_derot lowers the bin error by 0.018 and 0.016 mrad (0.14 and 0.13
mrad in quadrature). mth_golay is exact and mth_phase adds nothing
measurable. The output error of the other columns moves up or down by up to
0.21 mrad from scene to scene, because a change anywhere moves the pair
roundings of the outputs that dominate the rms.

Those outputs are the ones whose X and Y gauge products nearly cancel (or
the K products of a decimated output). The phase error of such an output is
the bin error divided by the ratio of the output's magnitude to the sum of
the magnitudes of its products. The bin-amplitude selection keeps outputs
with a small ratio, because their bins are strong, and its scene rms is then
set by its one or two worst-conditioned outputs. Over the 60 scenes of ``model_budget_output_60`` the selection by output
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
median scene rms of 1.405 mrad, and one scene above 2 mrad (64 chips,
gauge 1, +41.7 kHz, 2.087 mrad rms, a known failure of
``model_budget_output_60``). That scene is at 0.470 mrad with an exact
mth_pair and at 1.552 mrad with an exact mth_ddc. By bin amplitudes, the
selection of the bound, 21 of the 60 scenes are above 2 mrad (median 1.809
mrad, 2.351 mrad rms over all outputs, a known failure of
``model_budget_60``). The prototypes of mth_pair below change only that unit
and keep the other stages bit-true. They are held in the budget program, apart from the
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
mrad. With both exact every scene is under 2 mrad by output magnitude
(largest 1.803 mrad) although the bin error is nearly unchanged, so the one
scene above 2 mrad is set by the roundings of a few of its outputs.

Laser phase-noise cancellation: model study
-------------------------------------------

This study was made before the correction was designed, and its figures
are those that the interface specification states for the double-precision
model ("Laser correction"). The correction planned for the block
reads an unbalanced interferometer of delay tau_a (about one chip) on one
converter lane (lane 5 in D, lane 8 in S), takes from every aux chip the
laser phase change over tau_a, sums it from the code start of each shot with
the gain G = chip / tau_a, and adds the sum to the derotator angle of every
sensing lane of that chip. This cancels the receive-time part of the laser
phase, which every scatterer of a sample shares. The transmit-time part, the
laser wander within the code's launch window, is left. This section gives a
double-precision study of the correction and the figures a specification
of it can take.

Model
~~~~~

The converter samples come from the testbench optics model, with its one
laser on the probe and the local oscillator (Test plan, "Top-level
testbenches"). Launches follow a grid of fixed period, A and B in turn. The
held delay is the modulator delay of 64 samples and the held frequency is 0,
because the IF is exactly fs/6. The chain is the double-precision model of
``dv/model`` (DDC, derotation, Golay correlation, pair sum, gauge or sensor
products), with the correction angle added in the derotation. The phasor of
each pair comes from launch phases formed from the reference tap in double
precision as mth_carrier forms them. The study is held in ``dv/model/laser``.

The aux lane is made per converter sample as the beat
A cos(2 pi t / P + theta(t) + omega_a t + phi(t) - phi(t - tau_a)) plus white
noise, rounded and clipped to 14 bits, with phi the laser phase of the optics
model. Its chips are dumped with the chip kernel of mth_ddc, in the same
clocks as the sensing chips. The correction unit vectors every aux chip. A
chip below a quarter of the nominal chip magnitude, or with a sample at full
scale, adds nothing and does not update the tracker. The tracker begins with
a cross-product frequency aid over 16 shots, runs its second-order loop
(damping 0.707) ten times wider for ten time constants of that wide loop,
and then at its narrow bandwidth. Its prediction advances by the samples
since the previous aux chip, and its gains are scaled by the share of
clocks that carry aux chips. Each run is measured after five time constants
of the narrow loop.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value in the figures
   * - tau_a, G
     - 8 samples (one chip), G = 1
   * - Beat
     - fs/6 (P = 6) as planned, and fs/4 (P = 4) as the alternative below
   * - Beat offset omega_a
     - +73 kHz
   * - Bias theta
     - 1 rad at the start, drifting by 2 rad/s
   * - Aux SNR per chip
     - 60 dB, chip power over noise variance at the aux DDC output
       (amplitude 4000 LSB)
   * - Narrow loop bandwidth
     - 0.005 / round trip, the round trip being ``ROUND_TRIP`` chips (9.2 Hz
       at 32,768 chips, 455 Hz at 660 chips)
   * - Laser
     - Lorentzian, 5 kHz linewidth unless stated
   * - Codes
     - 64 chips (the S strain scene 128 chips, as in its top-level case)

Every scene runs twice, with the laser and without it, with the same
scatterers, converter noise and aux noise. The laser-induced phase noise of
an output is its phase in the run with the laser, processed as stated, less
its phase in the uncorrected run without the laser. It therefore includes
the correction's own noise, which the column "correction alone" gives
separately (the corrected run without the laser against the uncorrected
one). Every run is processed in the following ways.

.. list-table::
   :header-rows: 1

   * - Processing
     - Correction angle
   * - Uncorrected
     - None.
   * - fs/6 lane
     - The plan: the beat at fs/6 through the mth_ddc mixer and kernel.
   * - fs/4 beat
     - The beat at fs/4, mixed by 2 exp(-j pi t / 2) and dumped with the
       same kernel.
   * - Ideal aux
     - The analytic beat without noise or quantization, theta and omega_a
       0 and known, which leaves the transmit-time part alone.

Each processing is made with the launch phase of the reference tap as it is
and with the correction angle applied to the reference chips before the
launch phase is formed ("tap corrected"). D products are selected by
output magnitude, the outputs above a tenth of their fiber's mean output
magnitude, or on reflector scenes the products of two reflectors.

Results
~~~~~~~

The figures are rms values in mrad, with the reduction against the
uncorrected value in parentheses. Measured pairs lie about one time
constant of the narrow loop apart, so that the loop's share is sampled. The
theory column gives the uncorrected term of a product over s chips with an
N-chip code, the pair sum halving the variance of each shot,
2 pi dnu Tc (s^2 / N - s^3 / (3 N^2)) for s up to N and
2 pi dnu Tc (s - N / 3) above, with Tc the chip time. The tap correction
changes the reflector figures by less than 0.2 mrad and is shown for
Rayleigh scatter only.

.. list-table::
   :header-rows: 1

   * - Scene
     - Uncorrected (theory)
     - fs/6 lane
     - fs/4 beat
     - Ideal aux
     - Correction alone, fs/6 / fs/4
   * - D, gauge-16 products of two reflectors 16 chips apart, groups 96
       chips apart, 616 bins, 32 pairs, seed 1
     - 36.7 (31.0)
     - 10.6 (10.8 dB)
     - 10.2 (11.1 dB)
     - 10.0 (11.3 dB)
     - 1.06 / 0.90
   * - S, sensors over neighbouring reflectors 80 chips apart, 7 fibers of
       8 reflectors, 660 bins, 32 pairs, seed 1
     - 119.4 (123.9)
     - 15.4 (17.8 dB)
     - 8.6 (22.9 dB)
     - 0.34 (51.0 dB)
     - 3.70 / 3.73
   * - S, sensors from the first reflector, 160 to 560 chips, same run
     - 317.3
     - 50.8 (15.9 dB)
     - 37.9 (18.5 dB)
     - 0.35 (59.3 dB)
     - 9.0 / 9.5
   * - D Rayleigh, 400 bins, gauge 16, seeds 1 to 4 of 16 pairs, tap
       corrected for fs/4 and ideal aux
     - 305
     - 149 (6.2 dB)
     - 137 (7.0 dB)
     - 136 (7.0 dB)
     - 8.6 / 8.4
   * - Same, outputs at or above their fiber's mean magnitude
     - 144
     - 65 (6.9 dB)
     - 59 (7.7 dB)
     - 59 (7.7 dB)
     - 4.2 / 4.0
   * - D Rayleigh, 32,768 bins, gauge 16, seed 1, 4 pairs, tap corrected
       for fs/4 and ideal aux
     - 1,122
     - 313 (11.1 dB)
     - 172 (16.3 dB)
     - 128 (18.9 dB)
     - 132 / 124
   * - Same, outputs at or above their fiber's mean magnitude
     - 966
     - 136 (17.0 dB)
     - 71 (22.6 dB)
     - 54 (25.1 dB)
     - 55 / 52

Isolated reflectors 200 chips apart (1,700 bins, 16 pairs, no sensing
noise) give the integrated sidelobes of the pair sum relative to its
mainlobe.

.. list-table::
   :header-rows: 1

   * - Processing
     - Tap as is
     - Tap corrected
   * - Without laser
     - -67.0 dB
     -
   * - Uncorrected
     - -10.5 dB
     -
   * - fs/6 lane
     - -22.3 dB
     - -24.0 dB
   * - fs/4 beat
     - -23.0 dB
     - -25.2 dB
   * - Ideal aux
     - -23.1 dB
     - -25.3 dB
   * - 2 pi dnu N Tc / 6 (the plan's estimate)
     - -22.5 dB
     -

Strain tracking is measured in the scenes of ``top_strain`` and
``top_s_strain``, under the conditions of the bound (Interface
specification, "Invariants and accuracy"), for seeds 1 to 16 at each
linewidth. The table gives the rms over the 16 runs and, in parentheses, the
runs at or above the 20 mrad bound.

.. list-table::
   :header-rows: 1

   * - Linewidth
     - D uncorrected
     - D fs/6 lane
     - D fs/4 beat, tap corrected
     - D ideal aux
     - S uncorrected
     - S fs/6 lane
     - S fs/4 beat, tap corrected
     - S ideal aux
   * - 0
     - 3.7 (0)
     - 6.8 (0)
     - 5.9 (0)
     - 3.7 (0)
     - 1.3 (0)
     - 4.7 (0)
     - 4.6 (0)
     - 1.3 (0)
   * - 10 Hz
     - 10.3 (1)
     - 10.0 (1)
     - 8.9 (0)
     - 7.0 (0)
     - 6.3 (0)
     - 5.4 (0)
     - 4.8 (0)
     - 2.5 (0)
   * - 30 Hz
     - 16.5 (3)
     - 14.5 (3)
     - 12.7 (1)
     - 11.1 (1)
     - 10.9 (0)
     - 6.5 (0)
     - 5.7 (0)
     - 3.8 (0)
   * - 50 Hz
     - 20.9 (4)
     - 17.9 (3)
     - 15.7 (3)
     - 14.2 (3)
     - 14.0 (1)
     - 7.5 (0)
     - 6.5 (0)
     - 4.8 (0)
   * - 70 Hz
     - 24.4 (5)
     - 20.8 (6)
     - 18.1 (3)
     - 16.7 (3)
     - 16.6 (2)
     - 8.4 (0)
     - 7.3 (0)
     - 5.6 (0)
   * - 100 Hz
     - 28.9 (9)
     - 24.4 (6)
     - 21.3 (5)
     - 19.9 (5)
     - 19.8 (5)
     - 9.5 (0)
     - 8.4 (0)
     - 6.6 (0)
   * - 200 Hz
     - 40.3 (14)
     - 33.6 (11)
     - 29.5 (9)
     - 28.2 (9)
     - 28.1 (15)
     - 12.6 (1)
     - 11.2 (0)
     - 9.2 (0)
   * - 500 Hz
     - 62.9 (16)
     - 51.9 (15)
     - 46.4 (15)
     - 44.9 (15)
     - 44.4 (16)
     - 19.0 (5)
     - 17.3 (3)
     - 14.4 (2)
   * - 1 kHz
     - 88.6 (16)
     - 72.4 (16)
     - 66.7 (16)
     - 64.0 (16)
     - 62.9 (16)
     - 26.4 (16)
     - 24.4 (11)
     - 20.3 (5)

One setting at a time changed on the S reflectors (6 per fiber, 16 pairs)
gives the following, over neighbouring sensors (80 chips) and over the
spans of 160 chips and more.

.. list-table::
   :header-rows: 1

   * - Change
     - fs/6 lane
     - fs/4 beat
     - fs/4 beat, correction alone
   * - None
     - 15.8 / 39.7 (19.0 / 17.0 dB)
     - 7.9 / 27.1 (25.0 / 20.3 dB)
     - 3.6 / 7.2
   * - Loop bandwidth 0.1 times
     - 15.0 / 30.9 (18.7 / 19.3 dB)
     - 3.9 / 8.8 (30.4 / 30.2 dB)
     - 3.7 / 7.5
   * - Loop bandwidth 0.3 times
     - 13.7 / 37.1 (19.5 / 17.2 dB)
     - 5.7 / 18.0 (27.2 / 23.5 dB)
     - 4.1 / 11.1
   * - Loop bandwidth 10 times
     - 28.2 / 97.6 (12.3 / 8.3 dB)
     - 25.7 / 92.0 (13.1 / 8.8 dB)
     - 3.7 / 6.4
   * - Aux SNR 50 dB per chip
     - 20.3 / 45.5 (16.8 / 15.8 dB)
     - 13.7 / 36.6 (20.3 / 17.7 dB)
     - 11.5 / 23.1
   * - Aux SNR 40 dB per chip
     - 42.7 / 84.1 (10.4 / 10.5 dB)
     - 37.4 / 81.2 (11.5 / 10.8 dB)
     - 36.2 / 72.7
   * - Beat offset -100 kHz
     - 14.5 / 42.0 (19.8 / 16.5 dB)
     - 8.2 / 28.1 (24.7 / 20.0 dB)
     - 3.8 / 9.3
   * - Bias drift 200 rad/s
     - 14.2 / 33.4 (20.0 / 18.5 dB)
     - 7.4 / 23.7 (25.6 / 21.5 dB)
     - 3.8 / 7.6
   * - Bias random walk 1e-4 rad^2/s
     - 21.0 / 66.7 (16.6 / 12.5 dB)
     - 16.2 / 58.2 (18.8 / 13.7 dB)
     - 13.9 / 49.6
   * - Bias tone of 100 urad at 1 kHz
     - 16.7 / 44.1 (18.5 / 16.1 dB)
     - 9.5 / 33.2 (23.4 / 18.6 dB)
     - 6.9 / 22.3
   * - Dropouts of 20 chips, 1e-3 per chip
     - 30.0 / 62.7 (13.4 / 13.1 dB)
     - 28.0 / 66.6 (14.0 / 12.5 dB)
     - 12.5 / 22.0
   * - Clipped bursts of 20 chips, 1e-3 per chip
     - 24.3 / 59.9 (15.3 / 13.4 dB)
     - 24.2 / 69.0 (15.3 / 12.2 dB)
     - 5.5 / 13.5
   * - tau_a 7 samples, G = 8/7
     - 17.7 / 35.3 (18.0 / 18.1 dB)
     - 15.7 / 27.3 (19.1 / 20.3 dB)
     - 4.1 / 8.3

Design observations
~~~~~~~~~~~~~~~~~~~

A converter lane is real, so the beat's phase noise at fs/3 from the carrier
folds onto a beat at fs/6, and no filter on the lane can separate the two.
The laser change over one chip, phi(t) - phi(t - 8 samples), has no spectral
null at fs/3, so every aux chip of the planned lane carries an error of 1.94
mrad rms at 5 kHz, against the kernel-weighted laser change over the chip.
That is 8 % of the laser change over a chip (22.9 mrad), and both scale
with the square root of the linewidth. Adjacent chip errors are correlated
by 0.25, and the running sum turns them into a random walk (20.4 mrad over
80 chips), which limits the plan to 16 to 19 dB on reflectors more than N
chips apart. With the beat at fs/4 the fold lies at fs/2, where the laser
change over an even number of samples has a null. The chip error (2.23
mrad) is then correlated by -0.50 with its neighbour and does not
accumulate (2.18 mrad over 80 chips). The fs/4 mixer needs no multiplier.
It needs the frequency shifter of the aux arm at fs/4 (120 MHz) and tau_a
an even number of samples.

The loop takes the laser frequency noise within its bandwidth Bn for bias,
and that part of the laser is missed and summed over the span of every
product, the same in A and B. Over s chips it amounts to
sqrt(4 pi dnu Bn) s Tc rms (7.1 mrad at 80 chips, 455 Hz and 5 kHz), and it
relates to the uncorrected term as about 4 Bn s Tc in power. At 0.005 per
round trip it is therefore -17 dB for a span of the whole round trip, which
makes the loop, together with the aux noise, the limit of the fs/4 beat at
long spans. At a tenth of that bandwidth the fs/4 beat reached 30 dB at 80
chips and over 160 chips and more. The frequency aid leaves an error set by
the laser's own noise through the aux, estimated at 150 Hz after 16 shots at
these sizes, which is outside the lock-in range of a loop that narrow (about
0.42 Bn). In a run without the wide stage the narrow loop did not settle, so
the study runs the loop ten times wider for ten of its time constants
first. A narrower loop asks more of the aux path. Every change of theta that
the loop does not follow is summed over the span like the laser. A random
walk of theta of 1e-4 rad^2/s doubled the fs/4 figure at 80 chips and a
tone of 100 urad at 1 kHz added about 5 mrad, while a linear drift of 200
rad/s and a beat offset of -100 kHz are followed without loss.

A skipped aux chip (weak or clipped) loses the laser change over that chip
for the rest of the shot, and no later chip restores it. With 2 % of the
chips lost in bursts of 20, the fs/4 result at 80 chips rose from 7.9 to 24
to 28 mrad. The unit should count the skipped chips of every shot, so that
the outputs whose span covers one can be flagged. The plan does not say
what the frame carries for them. A tau_a of 7 samples with G = 8/7 doubles
the fs/4 error at 80 chips, because increments of 7 samples taken every 8
do not sum to the laser change, so tau_a must be one chip.

The transmit-time part cannot be removed on the receive side, and on
Rayleigh scatter it sets the result. With an ideal aux lane the pair sum of
an isolated reflector keeps integrated sidelobes of -25.3 dB at 5 kHz with
the tap corrected, and -23.1 dB with the tap as is, near the plan's
-22.5 dB. That floor is 136 mrad rms by output magnitude at 400 bins
(59 mrad over outputs at or above the mean). At 400 bins the uncorrected
phase is already dominated by the same floor, so the correction gains only
7 dB. At full range A and B are unrelated without the correction (1,122
mrad), and the correction gains 11 dB with the planned lane and 16 dB with
the fs/4 beat. Reflectors more than N chips apart are free of it (51 to 59
dB with an ideal aux lane). A D gauge product pairs two bins at most 16
chips apart, so on reflectors the residual sidelobes of each reflector on
the other stay (10.0 mrad with an ideal aux lane, 11.3 dB). The plan's 20
dB cannot be met for D gauge products on reflectors with 64-chip codes at
5 kHz.

The running sum of the aux noise is a random walk from the code start that
differs between A and B. At bin L the two shots differ by about
sigma sqrt(2 L), with sigma the aux phase noise per chip (0.7 mrad at 60 dB,
0.18 rad at 32,768 bins). Like the uncorrected receive-time part, this
breaks the Golay complementarity at long range. Without a laser the
correction alone moved the full-range Rayleigh outputs by 124 to 132 mrad
rms (52 to 55 mrad over outputs at or above the mean), against 8 mrad at
400 bins. The floor scales with the aux noise, to 40 and 13 mrad at 70 and
80 dB per chip (17 and 6 mrad over outputs at or above the mean). At full
range the planned 60 dB per chip therefore leaves the correction a floor
of its own far above the 20 mrad of the strain bound, and only about 80 dB
per chip brings it below.

With the correction, the sensing mainlobes carry the transmit-time phase
relative to the code start, while the launch phase of the reference tap
carries the laser change over the modulator delay. A and B of a pair then
differ by the laser wander over the burst. Applying the correction angle
of chips 0 to N - 1 to the reference chips before the launch phase removes
that difference. It lowered the integrated sidelobes by 2 dB and the
full-range Rayleigh figure of the fs/4 beat from 200 to 172 mrad, and it
changes nothing on reflectors. The angle of chip N - 1 is ready with the
last reference chip, before mth_carrier forms the launch phase.

Without the correction the strain bound is exceeded from about 45 Hz in D
and about 100 Hz in S, taking the rms over 16 runs. Single runs exceed it
from 10 Hz in D and 50 Hz in S. The correction holds S up to about 550 Hz
with the planned lane and 650 Hz with the fs/4 beat. In D it moves the
limit to about 65 Hz with the planned lane, 85 Hz with the fs/4 beat and
100 Hz with an ideal aux lane, because the transmit-time floor of the
Rayleigh scene remains. The correction does not hold D at 100 Hz. The
interface states no linewidth for the bound. At 100 Hz the model gives 28.9
mrad in D (runs from 10.8 to 59.8, median 20.9) and 19.8 mrad in S (runs
from 13.9 to 33.9), which contains the 28.9 and 25.8 mrad that
``top_strain_laser`` and ``top_s_strain_laser`` measured in one run each.
The spread comes from the few outputs just above a tenth of the frame's
mean, whose phase the sidelobe residue moves most, and from the
initialization pair, whose error enters every accumulated output of its
run. Without a laser the top-level cases measure 6.14 and 3.3 mrad against
3.7 and 1.3 here. The difference is the bit-true datapath and the reference
loops, which the study takes as exact. At 0 Hz the correction's own noise
adds 4 to 6 mrad in quadrature in both variants.

Release 1.2: fs/4 beat, loop bandwidth and frequency average
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below use the tracker of the mth_laser page in place of the
windowed tracker above. It runs on every aux chip, in shots and between
them, with the narrow-stage gains 2^-s and 2^-(2s+1) (s = 8 +
``LASER.BANDWIDTH``), after the frequency aid over 16,384 chips and the
wide stage for 2^(s+1) chips. The narrow loop's time constant is 2^(s+1)
chips, and runs are measured after three of them. The fs/4 beat is dumped
as the aux mth_ddc of this release dumps it, with the mixer weights
2, 0, -2, 0 and 0, -2, 0, 2, the half-band and dump of the sensing lanes
and no restore on the Q rail. The other parameters are those of the table
under "Model".

Control values of the block
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The top-level cases compare the block with the double-precision model
driven by the block's own control values, and
``dv/model/laser/mth_laser_drive.h`` drives the study's chain in that way.
It takes every launch clock and, for each pair, the held delay, the held
frequency, the launch phases of A and B and APPLIED of its frame. It runs
the tracker on the aux chips of the recorded lane and corrects the pairs
that the block corrected. Ideal control values are the true IF offset (0
here) for the held frequency and launch phases formed from the reference
tap in double precision. The laser figure is formed as in
``top_s_laser_target``. The laser-induced phase of a sensor is its phase in
the run with the laser less its phase in the run without it, initialization
pairs are left out, and the mean of every sensor is removed over the
uncorrected and over the corrected pairs, because the block's accumulated
phases carry the noise of their first pair.

Given ``+laser_values``, ``top_s_laser_target`` writes the launches and
frames of both its runs to the build folder, and the study makes the
converter samples again with the testbench optics model. The samples made
again give the block's outputs within 0.83 mrad rms in the run without the
laser. The scene is that of the case, on the block of release 1.1:
reflectors at bins 20, 100 and 180 of fibers 0 to 6, 200 bins,
``LASER.BANDWIDTH`` 6 (Bn 1,373 Hz), the beat at fs/6 and 100 pairs, of
which the last 55 were corrected. The figures are the laser-induced phase
on the uncorrected and on the corrected pairs in mrad rms, with the
reduction. "Settled" is a tracker started in its narrow loop at the true
beat.

.. list-table::
   :header-rows: 1

   * - Chain
     - Control values
     - 80 chips
     - 160 chips
   * - Block
     -
     - 151.0 / 31.9 (13.5 dB)
     - 260.4 / 62.1 (12.5 dB)
   * - Model, tracker acquired as in the unit
     - The block's
     - 151.0 / 31.1 (13.7 dB)
     - 260.4 / 60.5 (12.7 dB)
   * - Same
     - The block's held frequency, ideal launch phases
     - 151.0 / 31.1 (13.7 dB)
     - 260.4 / 60.5 (12.7 dB)
   * - Same
     - Ideal
     - 120.3 / 30.0 (12.1 dB)
     - 185.7 / 58.2 (10.1 dB)
   * - Model, tracker settled
     - The block's
     - 151.0 / 15.8 (19.6 dB)
     - 260.4 / 28.4 (19.3 dB)
   * - Same
     - Ideal
     - 120.3 / 15.1 (18.0 dB)
     - 185.7 / 26.7 (16.9 dB)
   * - Model, tracker settled, beat at fs/4
     - The block's
     - 151.0 / 8.6 (24.9 dB)
     - 260.4 / 16.6 (23.9 dB)
   * - Same
     - Ideal
     - 120.3 / 6.8 (25.0 dB)
     - 185.7 / 12.6 (23.4 dB)

Driven by its own control values, the model is within 0.2 dB of the block.
The block's launch phases give the same figures as those of the double
chain, and the held frequency makes the whole difference between the
block's values and the ideal ones. An uncorrected pair holds the latest
burst estimate, which lies 13,539 Hz rms from that of the run without the
laser and turns a sensor by a ramp of 113 mrad rms over 80 chips. This
raises the uncorrected reference from 120 to 151 mrad (186 to 260 mrad over
160 chips). A corrected pair holds the 64-burst average, 1,486 Hz rms
from that of the run without the laser, which raises the corrected figure
from 30.0 to 31.1 mrad. The held frequency therefore adds 1.6 dB to the
block's reduction at 80 chips and 2.6 dB at 160 chips.

The gap to the 17.8 dB of the study scene is made by the tracker. The block
reads locked 1,024 chips into the narrow stage, and the 55 corrected pairs
follow the wide stage by 0 to 2 narrow-loop time constants (2^15 chips, 60
shots at this period). The wide stage takes 16 times as much of the laser
frequency noise for bias, and the narrow loop is still leaving it. A
settled tracker halves the corrected figure, and with ideal values the
model then gives 18.0 dB, close to the study scene. Of the 4.3 dB between
the study and the block, the unsettled tracker takes 5.9 dB and the
datapath 0.2 dB, while the held frequency returns 1.6 dB and the scene
0.2 dB. ``LASER_STATUS.LOCKED`` therefore waits for a dwell of three
narrow-loop time constants (3 * 2^(s+1) chips) in the narrow stage
(interface specification, "Laser correction"), so that the block corrects
no pair before the narrow loop has settled. The uncorrected reference of a
measurement still carries the ramp of the latest estimate.

With the beat at fs/4 and a settled tracker the same scene gives 25.0 and
23.4 dB with ideal values. With the block's values the 64-burst average
adds 5.4 mrad in quadrature at 80 chips and 10.8 mrad at 160 chips, which
the shift of the average below removes.

Beat at fs/4
^^^^^^^^^^^^

The reflector scenes of "Results" (32 pairs, seed 1) with the tracker of
the unit, at ``LASER.BANDWIDTH`` from the present rule
s >= log2(75 ``ROUND_TRIP``) and from the rule derived below, give the
following reductions at 5 kHz. The tap correction changes the figures by
less than 0.2 dB.

.. list-table::
   :header-rows: 1

   * - Scene
     - ``LASER.BANDWIDTH``
     - Uncorrected
     - fs/6 lane
     - fs/4 beat
     - Ideal aux
   * - D, gauge-16 products of two reflectors 16 chips apart, 616 bins
     - 8 (343 Hz)
     - 33.2
     - 11.6 (9.2 dB)
     - 11.4 (9.3 dB)
     - 11.2 (9.4 dB)
   * - Same
     - 9 (172 Hz)
     - 31.8
     - 12.2 (8.4 dB)
     - 11.7 (8.7 dB)
     - 11.6 (8.7 dB)
   * - S, sensors over 80 chips, 660 bins
     - 8 (343 Hz)
     - 118.8
     - 15.3 (17.8 dB)
     - 8.6 (22.8 dB)
     - 0.31 (51.7 dB)
   * - Same
     - 9 (172 Hz)
     - 122.3
     - 13.7 (19.0 dB)
     - 5.7 (26.6 dB)
     - 0.31 (51.9 dB)
   * - S, sensors over 160 to 560 chips, same runs
     - 8 (343 Hz)
     - 254.2
     - 46.4 (14.8 dB)
     - 37.4 (16.6 dB)
     - 0.32 (58.0 dB)
   * - Same
     - 9 (172 Hz)
     - 287.3
     - 35.5 (18.2 dB)
     - 20.6 (22.9 dB)
     - 0.31 (59.3 dB)

The fs/4 beat meets 20 dB on S sensors over every span at the derived rule,
and misses it over 160 chips and more at the present one. D gauge products
stay at the transmit-time floor whatever the aux lane. Their figure depends
on the pairs sampled (8.7 to 13.0 dB over the runs of this study), and the
ideal aux lane is always within 0.3 dB of the fs/4 beat.

Loop bandwidth
^^^^^^^^^^^^^^

The loop's share over a span of s chips is sqrt(4 pi dnu Bn) s Tc, and it
relates to the uncorrected term as 4 Bn s Tc in power. A reduction of 20 dB
over spans up to the round trip therefore needs Bn below about 0.0025 per
round trip, with the aux noise (about -30 dB at 60 dB per chip) on top.
The sweep runs the tracker at every ``LASER.BANDWIDTH`` from 2 to 14 on S
reflectors 80 chips apart over the whole round trip, with sensors over
neighbours and from the first reflector to every later one, the fs/4 beat
and 16 pairs about a narrow-loop time constant apart (at most 151 pairs).
Each entry is the lowest of four reductions in dB: over 80 chips, over 160
chips, over 160 chips and more, and over the longest quarter of the spans.

.. list-table::
   :header-rows: 1

   * - ``LASER.BANDWIDTH`` (Bn)
     - ``ROUND_TRIP`` 260
     - 500
     - 980
     - 2,020
     - 4,020
   * - 2 (21,973 Hz)
     - 4.9
     - 4.2
     - -0.9
     - -1.8
     - -0.4
   * - 3 (10,986 Hz)
     - 8.3
     - 4.4
     - 1.7
     - -0.5
     - 0.9
   * - 4 (5,493 Hz)
     - 11.1
     - 6.9
     - 4.2
     - 1.4
     - 1.7
   * - 5 (2,747 Hz)
     - 13.5
     - 10.3
     - 7.2
     - 6.5
     - 3.6
   * - 6 (1,373 Hz)
     - 16.5
     - 15.0
     - 10.3
     - 7.9
     - 7.6
   * - 7 (687 Hz)
     - 20.4
     - 18.1
     - 14.3
     - 9.3
     - 9.6
   * - 8 (343 Hz)
     - 24.2
     - 21.1
     - 18.9
     - 17.0
     - 15.6
   * - 9 (172 Hz)
     - 27.6
     - 21.3
     - 18.7
     - 15.4
     - 17.6
   * - 10 (86 Hz)
     - 25.3
     - 23.9
     - 21.0
     - 22.1
     - 21.6
   * - 11 (43 Hz)
     - 29.6
     - 26.4
     - 26.2
     - 27.9
     - 20.9
   * - 12 (21 Hz)
     - 29.5
     - 26.6
     - 26.2
     - 25.1
     - 21.8
   * - 13 (11 Hz)
     - 27.7
     - 27.4
     - 25.4
     - 27.3
     - 25.2
   * - 14 (5.4 Hz)
     - 29.6
     - 26.6
     - 25.4
     - 27.6
     - 25.2

Where the loop's share is small the entries scatter by about 1.5 dB
between neighbouring settings, because every fiber sees the same laser and
16 pairs sample the loop's share. From about 2,000 chips on, the
uncorrected phase of the longest spans lies above its linear theory (1.0 to
1.5 rad against 0.95 rad at 4,020 chips), because A and B then differ by
more than a radian at the far bins and the phase of their sum jumps. The
table below therefore also gives the longest quarter of the spans against
that theory.

.. list-table::
   :header-rows: 1

   * - ``ROUND_TRIP``
     - log2(75 ``ROUND_TRIP``)
     - Lowest / longest quarter against theory
     - log2(150 ``ROUND_TRIP``)
     - Lowest / longest quarter against theory
   * - 260
     - 7
     - 20.4 / 21.2 dB
     - 8
     - 24.2 / 26.2 dB
   * - 500
     - 8
     - 21.1 / 20.9 dB
     - 9
     - 21.3 / 24.8 dB
   * - 980
     - 9
     - 18.7 / 19.1 dB
     - 10
     - 21.0 / 23.5 dB
   * - 2,020
     - 10
     - 22.1 / 22.0 dB
     - 11
     - 27.9 / 24.7 dB
   * - 4,020
     - 11
     - 20.9 / 20.3 dB
     - 12
     - 21.8 / 20.3 dB

The present rule misses 20 dB at 980 chips. The rule

.. code-block:: text

   s = 8 + LASER.BANDWIDTH >= log2(150 * ROUND_TRIP)      (Bn <= 0.0025 / round trip)

is one step narrower and meets 20 dB over every span at every round trip of
the sweep, as does every narrower setting up to 14. The smallest margin is
at 4,020 chips (21.8 dB, 20.3 dB against theory). With
``LASER.BANDWIDTH`` at most 14 the rule can be met up to a round trip of
27,962 chips (2^22 / 150), so D at full range (32,768 chips) is one step
short. S sensors span at most 4,096 chips, and in S ``LASER.BANDWIDTH`` 14
holds the target at any longer round trip. A narrower loop acquires and
settles more slowly, since both the wide stage and the narrow time constant
last 2^(s+1) chips, and it follows less of the aux bias (see "Design
observations").

Frequency average
^^^^^^^^^^^^^^^^^

The burst frequency that mth_carrier measures follows the laser frequency
noise over the reference tap (64 samples at ``MOD_DELAY`` 64). At 5 kHz its
error is white from burst to burst (adjacent bursts correlated by less than
0.01) and falls with the code length:

.. list-table::
   :header-rows: 1

   * - Code
     - 64 chips
     - 128 chips
     - 256 chips
     - 512 chips
   * - Burst frequency error, 20,000 bursts
     - 12,782 Hz
     - 4,159 Hz
     - 1,469 Hz
     - 522 Hz

The average of the interface specification ("Frequency average") over the
64-chip estimates leaves 2,246, 1,076 and 525 Hz rms at k = 4, 6 and 8,
against 2,296, 1,134 and 565 Hz for white estimates,
sigma sqrt(2^-k / (2 - 2^-k)). A held frequency error e (in cycles per
second) turns a sensor over s chips by 2 pi e s Tc, which is 16.8 urad per
Hz over 160 chips. The shift k is chosen so that the average adds at most
a third of the corrected residual over 160 chips, which raises the
residual by at most 0.5 dB. The residual is measured with the fs/4 beat on
reflectors at bins 20, 100 and 180, at the launch period and round trip of
each rate and the derived bandwidth rule (D at 1.8 kHz is at
``LASER.BANDWIDTH`` 14, the rule's limit).

.. list-table::
   :header-rows: 1

   * - Rate
     - Period, ``ROUND_TRIP``, s
     - Residual over 160 chips
     - k for 64-chip codes
     - Residual with the average
     - Settled after 2^k bursts
   * - S at 20 kHz
     - 24,000 clocks, 2,920 chips, 19
     - 6.74 mrad
     - 13
     - 6.94 mrad (+0.26 dB)
     - 0.41 s
   * - D at 1.8 kHz
     - 266,664 clocks, 33,253 chips, 22
     - 7.01 mrad
     - 13
     - 7.21 mrad (+0.24 dB)
     - 4.55 s

.. list-table::
   :header-rows: 1

   * - k
     - Average error, 64-chip codes
     - Over 160 chips
     - Settled at 20 kHz
     - Settled at 1.8 kHz
   * - 6 (reset)
     - 1,134 Hz
     - 19.0 mrad
     - 3.2 ms
     - 36 ms
   * - 10
     - 283 Hz
     - 4.73 mrad
     - 51 ms
     - 0.57 s
   * - 11
     - 200 Hz
     - 3.35 mrad
     - 0.10 s
     - 1.14 s
   * - 12
     - 141 Hz
     - 2.37 mrad
     - 0.20 s
     - 2.28 s
   * - 13
     - 100 Hz
     - 1.67 mrad
     - 0.41 s
     - 4.55 s
   * - 14
     - 71 Hz
     - 1.18 mrad
     - 0.82 s
     - 9.10 s

k = 13 is recommended for 64-chip codes at both rates. At the reset value
of 6 the average triples the corrected residual over 160 chips. Taking the
residual of 64-chip codes, the required k falls by about 3 for each
doubling of the code, to 9, 6 and 4 at 128, 256 and 512 chips (3 in D at
512 chips). The average follows a change of the true IF offset with a time constant of
2^k bursts, so at 1.8 kHz and k = 13 a step of the frequency shifter's
offset takes about 4.6 s to be followed.

Release 1.5: lock dwell and the S target
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the dwell of the interface specification the tracker reads locked
three narrow-loop time constants into the narrow stage. The S target scene
of ``top_s_laser_target`` (seed 1, reflectors at bins 20, 100 and 180 of
fibers 0 to 6, ``LASER.BANDWIDTH`` 6, beat at fs/4) was run on the block of
release 1.4 for 220 pairs with ``LASER_AVERAGE.SHIFT`` at its reset value
of 6, and the double model was run over exactly the pairs that the dwell
corrects. These are the pairs whose A launch lies at least
16,384 + 4 * 2^15 chips after the first launch, pairs 135 to 219.
The other pairs hold the ``LOOP_FREQ`` read before their A, as the block
then holds it. The average at any shift is formed again from the block's
own ``LOOP_FREQ`` reads, and at shift 6 it equals the held frequency of all
175 pairs that the block corrected. One cause is changed at a time.
"Settled" is the narrow loop started at the true beat. The figures are the
laser-induced phase on the uncorrected and on the corrected pairs in mrad
rms, with the reduction.

.. list-table::
   :header-rows: 1

   * - Change
     - 80 chips
     - 160 chips
     - Held error of corrected pairs
   * - None (acquired, ``BANDWIDTH`` 6, ``SHIFT`` 6)
     - 151.4 / 13.5 (21.0 dB)
     - 262.5 / 26.7 (19.8 dB)
     - 1,294 Hz
   * - Tracker settled
     - 151.4 / 13.8 (20.8 dB)
     - 262.5 / 27.2 (19.7 dB)
     - 1,294 Hz
   * - ``SHIFT`` 8
     - 151.4 / 9.1 (24.4 dB)
     - 262.5 / 17.8 (23.4 dB)
     - 494 Hz
   * - Held frequency exact, in both sets of pairs
     - 120.4 / 8.0 (23.6 dB)
     - 187.6 / 15.3 (21.8 dB)
     - 0
   * - ``BANDWIDTH`` 7, settled
     - 151.4 / 10.9 (22.9 dB)
     - 262.5 / 21.3 (21.8 dB)
     - 1,294 Hz
   * - ``BANDWIDTH`` 8, settled
     - 151.4 / 9.8 (23.8 dB)
     - 262.5 / 19.1 (22.8 dB)
     - 1,294 Hz
   * - ``BANDWIDTH`` 7, settled, ``SHIFT`` 8
     - 151.4 / 6.1 (27.9 dB)
     - 262.5 / 11.4 (27.2 dB)
     - 494 Hz
   * - ``BANDWIDTH`` 8, settled, ``SHIFT`` 8
     - 151.4 / 5.0 (29.6 dB)
     - 262.5 / 9.0 (29.3 dB)
     - 494 Hz

After the dwell a settled tracker gains nothing, so the loop's settling no
longer limits the figure. The held frequency does: at the reset shift the
average leaves 1,294 Hz rms, a ramp of 10.9 mrad over 80 chips, and shift 8
brings the scene to 24.4 and 23.4 dB. The loop width comes second.
``BANDWIDTH`` 6 is one step below the bandwidth rule at a round trip of 200
chips, and the rule's setting gains 1.9 and 2.0 dB. The target needs no
change of the unit. ``top_s_laser_target`` therefore runs at ``SHIFT`` 8,
which settles after 256 bursts, before the lock at about pair 135, and for
200 pairs. It keeps ``BANDWIDTH`` 6, because at 7 the lock comes after
about 253 pairs. On the block of this release the case corrects the 66 pairs
from pair 135 on and reaches 24.5 and 23.5 dB, and the double model driven by its
values 24.4 and 23.4 dB. ``make laser-study`` gives the table for the case's
own run as the part ``dwell``.

Make targets and what was not run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Target
     - Content
     - Runtime
   * - ``model_laser_study``
     - In ``make test``. A known laser phase (3 rad at 100 kHz) recovered
       within 1e-4 rad by both beats with an ideal aux lane, and the fold
       error accumulating over 80 chips at fs/6 and not at fs/4. The
       uncorrected reflector figures within 25 % of theory. Without a
       laser, the correction moves the products by its aux-noise theory
       within 40 %, and an ideal aux lane by nothing. The fs/4 beat within
       1.5 times its aux-noise and loop theory, and an ideal aux lane at
       least 30 dB on S reflectors. Seed 1, 8 contiguous pairs.
     - 11 s
   * - ``model_laser_target_d``, ``model_laser_target_s``
     - In ``make test``. The 20 dB with the fs/4 beat and the unit's
       tracker at the bandwidth rule s >= log2(150 ``ROUND_TRIP``) on the D
       and S reflectors (4 groups and 6 reflectors, 8 pairs). D is a known
       failure at 13.0 dB (13.3 dB with an ideal aux lane). S reaches 27.6
       dB over 80 chips and 23.7 dB over 160 chips and more.
     - 15 s, 30 s
   * - ``model_laser_bit_true``
     - In ``make test``. The bit-true chain within 1 dB of the double
       model on D Rayleigh scatter (Test plan).
     - 38 s
   * - ``make laser-study``
     - The reflector, Rayleigh (400 bins), sidelobe, sensitivity and
       strain figures of release 1.1, and the fs/4 beat, bandwidth sweep,
       frequency average and control-value figures of release 1.2 and the
       dwell figures of release 1.5, one log each in ``build/laser``. The
       last two run ``top_s_laser_target`` first.
     - 98 s, 26 s, 24 s, 365 s, 796 s, 332 s, 1,460 s, 852 s, 12 s, 17 s
   * - ``make laser-full-range``
     - The full-range Rayleigh figures, and the correction alone at full
       range for 60, 70 and 80 dB per chip (seed 1, 4 pairs).
     - 407 s, 624 s

Runtimes were taken with two jobs on a shared machine, and the bandwidth
sweep runs on two threads. The study does not model the unit's word
widths, its lock indicator, its register interface or where it sits in
mth_derot, nor the reference loops outside the control values taken from
the block (elsewhere the held frequency is 0 and the IF exact), the timing
loop, scatterers between chips, code lengths other than
64 chips outside the S strain scene, linewidths other than 5 kHz outside
the strain table, the frequency shifter's own phase noise, or intensity
and polarization changes of the aux beat other than the stated dropouts and
clipped bursts. The full-range figures are from one seed of 4 pairs. The
block's own measurements of the correction are the laser cases of the test
plan.

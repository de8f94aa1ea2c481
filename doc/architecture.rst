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
     - 1 sensor per clock at most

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
       indices, the Golay construction.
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

mth_derot
=========

mth_derot takes the chip samples of all sensing lanes, places them on one
slot stream, delays that stream by a fixed number of samples and rotates each
sample by minus the phase of a chip-rate NCO plus the laser correction angle
of its chip. One CORDIC rotator serves every lane. It contains no multiplier,
and every rounding in it is symmetric about zero, so a negated input sample
gives exactly the negated output sample.

Ports
-----

The unit takes the parameters ``VARIANT`` and ``MAX_CODE_LOG2`` of the top
level. ``MAX_CODE_LOG2`` sets the length of the delay line and of the angle
queue only.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_launch``
     - in
     - 1
     - Launch clock of a shot.
   * - ``i_shot``
     - in
     - ``shot_t``
     - Shot record, taken in the launch clock.
   * - ``i_valid``
     - in
     - 1
     - Chip samples of all lanes present.
   * - ``i_first``
     - in
     - 1
     - The chip is chip 0 of a shot.
   * - ``i_i``, ``i_q``
     - in
     - ``LANES`` x ``CHIP_W``
     - Chip sample of each sensing lane, two's complement.
   * - ``i_angle_valid``
     - in
     - 1
     - Correction angle of one chip present, chips in input order.
   * - ``i_angle_first``
     - in
     - 1
     - The angle belongs to chip 0 of a shot.
   * - ``i_angle``
     - in
     - ``NCO_W``
     - Correction angle, turns * 2^24, modulo one turn.
   * - ``o_valid``
     - out
     - 1
     - One lane sample on the slot stream.
   * - ``o_first``
     - out
     - 1
     - The sample belongs to chip 0 of a shot.
   * - ``o_lane``
     - out
     - ``LANE_W``
     - Sensing lane, 0 to ``LANES`` - 1.
   * - ``o_i``, ``o_q``
     - out
     - ``CHIP_W``
     - Rotated sample.
   * - ``o_ctx``
     - out
     - ``shot_t``
     - Record of the shot whose chip 0 was last marked by ``o_first``.

Slot stream
-----------

The chip samples of all lanes are registered in the clock in which
``i_valid`` is high. Call that clock t. Lane j is then issued to the delay
line in clock t + 1 + j in S and in clock t + 1 + 2j in D, so a chip period
of 8 clocks carries every lane once, lanes ascending. S issues a sample in
every clock and D in every second clock.

The sequence restarts at every ``i_valid``. mth_ddc presents chips at least
8 clocks apart, and chip 0 of a shot 8 to 15 clocks after the last chip of
the earlier schedule, so every lane of every chip is issued and the stream is
regular from chip 0 until the next realignment. Should a chip follow the
previous one after fewer than 8 clocks, the lanes of the older chip that have
not been issued by then are dropped, and D can then issue two samples in
consecutive clocks. The lane order is kept in either case.

Delay and latency
-----------------

The delay line is a shift register of ``DELAY_SAMPLES`` entries that moves by
one entry for each issued sample. A sample leaves it in the clock in which
the sample ``DELAY_SAMPLES`` places later is issued. The rotator that follows
has a fixed latency of 22 clocks. The length is chosen so that lag 0 of lane 0
reaches mth_pair at least 104 clocks (``BURST_LATENCY`` plus 8) after the
input clock of chip N-1:

.. code-block:: text

   DELAY_SAMPLES = ceil((104 - 1 - 22 - golay_latency(VARIANT, MAX_CODE_LOG2)) / step)

with a step of 2 clocks per sample in D and 1 in S. ``golay_latency()`` of
``mth_pkg`` is the latency of mth_golay, so the unit takes the parameter
``MAX_CODE_LOG2`` of the top level. The table gives the figures for
``MAX_CODE_LOG2`` = 9.

.. list-table::
   :header-rows: 1

   * - Quantity
     - D
     - S
   * - ``DELAY_SAMPLES``
     - 32
     - 62
   * - Delay in clocks
     - 64
     - 62
   * - ``i_valid`` of chip n to ``o_valid`` of lane j of chip n
     - 87 + 2j
     - 85 + j
   * - Latency of mth_golay
     - 17
     - 19
   * - ``i_valid`` of chip N-1 to lag 0 of lane 0 at the input of mth_pair
     - 104
     - 104
   * - Storage of the delay line
     - 32 x 35 bits
     - 62 x 36 bits
   * - Storage of the angle queue
     - 9 x 25 bits
     - 9 x 25 bits

An entry holds the sample (2 x ``CHIP_W``), the first flag and the lane
number (2 bits in D, 3 in S). The carrier publishes the burst result of a
shot no later than ``BURST_LATENCY`` (96) clocks after the clock in which the
sensing DDCs emit chip N-1 of that shot. The first bin of the shot (lag 0 of
lane 0) reaches mth_pair 104 clocks after that clock, which leaves a margin of
8 clocks. A sample keeps the latencies of the table when the stream stays
regular for the ``DELAY_SAMPLES`` samples issued after it, which is the case
from chip 0 of a shot until shortly before the next launch.

NCO
---

The NCO runs on the delayed stream and steps once per chip, on the sample of
lane 0. It holds the rotation angle directly, with the rounding offset
included:

.. code-block:: text

   chip 0 of a shot:   acc = 32
   any later chip:     acc = (acc - F) mod 2^24
   so chip n has       acc(n) = (32 - n * F) mod 2^24

F is ``held_freq`` of the shot record (turns * 2^24 per chip, the same value
read as signed or unsigned), taken from the pending record when the delayed
chip 0 appears. The 32 rounds the angle of 2^24 steps per turn to the 2^18
steps of the rotator. With phi(n) the correction angle of chip n, the chip is
rotated by

.. code-block:: text

   a = ((acc(n) + phi(n)) mod 2^24)[23:6]              (turns * 2^18)

that is by phi(n) minus n * F, rounded to nearest, ties upward. With every
angle 0 the rotation is that of the NCO alone. After reset acc is 32 and F
is 0.

The unit holds acc - F, the value of the next chip, in place of acc. In
every clock it registers the sum of that value and of 32 with the angle at
the head of the queue, so the step only selects one of the two sums. Two
steps must therefore be at least 2 clocks apart, which holds whenever chips
come at least 2 clocks apart, and an assertion checks it.

Correction angles
-----------------

mth_laser gives one angle for every chip presented on ``i_valid``, in the
same order and from the first chip after reset, whether or not the chip lies
in a shot. Each angle arrives a fixed number of clocks L after the
``i_valid`` of its chip, with L from 1 to ``LASER_LATENCY_MAX`` (32). The
angles are placed in a queue of flops with their first flags, and the head is
taken at the NCO step of its chip, when lane 0 leaves the delay line. The
angle must be in the queue in the clock before that step. A regular stream
steps chip n in clock t + 1 + step * ``DELAY_SAMPLES``, so the angle has a
spare of step * ``DELAY_SAMPLES`` - 1 - L clocks. Gaps in the stream only
add to it.

.. list-table::
   :header-rows: 1

   * - ``MAX_CODE_LOG2``
     - Step, D
     - Spare, D
     - Step, S
     - Spare, S
     - Queue, D
     - Queue, S
   * - 6
     - 75
     - 41
     - 72
     - 38
     - 11
     - 10
   * - 7
     - 71
     - 37
     - 69
     - 35
     - 10
     - 10
   * - 8
     - 69
     - 35
     - 66
     - 32
     - 10
     - 10
   * - 9
     - 65
     - 31
     - 63
     - 29
     - 9
     - 9

The step column counts clocks from the ``i_valid`` of a chip to its NCO step
in a regular stream, and the spare is taken at L = 32.

The queue holds ceil(``DELAY_SAMPLES`` / ``LANES``) + 1 angles. That many
minus one can wait in a regular stream when L is 1, and the extra entry
covers one realignment that drops lanes inside the delay line.

Assertions check the alignment. At every step the queue held an angle in the
clock before and the first flag at its head equals that of the lane-0
sample, and an angle never arrives at a full queue without a step in the
same clock. Reset empties the
queue, so an angle of a chip presented before a reset must not arrive after
it.

Rotator
-------

The rotator works on XY_W = 22 bit values with 4 fraction bits and on a
Z_W = 18 bit angle in turns * 2^18. It has three parts.

**Quadrant.** q = (a[17:16] + a[15]) mod 4 is the nearest quarter turn and
z0 = a[15:0], read as a signed 16-bit number, is the residue within
[-1/8, 1/8) turn. With x = 16 * i and y = 16 * q_in (the sample scaled to the
fraction bits), the quadrant step gives, exactly:

.. list-table::
   :header-rows: 1

   * - q
     - x0
     - y0
   * - 0
     - x
     - y
   * - 1
     - -y
     - x
   * - 2
     - -x
     - -y
   * - 3
     - y
     - -x

**Iterations.** ``mth_cordic`` in rotation mode and without its half-turn
pre-rotation, which the quadrant step replaces: sixteen ``mth_cordic_stage``
instances with SHIFT = 0 to 15, each one registered. Stage k computes, with z the remaining
angle:

.. code-block:: text

   s(v)  = v                                          if k = 0
         = (v + 2^(k-1) - (v < 0 ? 1 : 0)) >> k       otherwise (arithmetic)
   z >= 0:  x' = x - s(y), y' = y + s(x), z' = z - atan(k)
   z <  0:  x' = x + s(y), y' = y - s(x), z' = z + atan(k)
   atan(k) = (ATAN_TURNS[k] + 2^13) >> 14

s(v) rounds v / 2^k half away from zero, and every add is exact in 22 bits.
``ATAN_TURNS`` is the table of ``mth_cordic_pkg``.

**Gain.** The sixteen iterations have a gain of 1.6467603. It is removed with
the constant 311/512 built from four shifted terms, and the result is rounded
and limited:

.. code-block:: text

   g = 256x + 64x - 8x - x                            (exact, 311 x)
   r = (g + 2^12 - (g < 0 ? 1 : 0)) >> 13             (arithmetic)
   out = min(max(r, -32767), 32767)

The same applies to y. The overall gain is 1.000278. The limit is symmetric,
so it keeps the rotator odd-symmetric. It can act only when the input
magnitude exceeds about 32,750. The result is ``o_i`` (from x) and ``o_q`` (from y).

Odd symmetry
------------

The quadrant step and the iterations take their decisions from the angle
alone. Every shifted term is rounded half away from zero, the gain rounding is
the same rule and the limit is symmetric. A lane sample (i, q) and its
negation (-i, -q) on the same chip therefore give exactly negated outputs. The
input -32768 has no negation in ``CHIP_W`` bits and is outside this rule.

Shot record
-----------

The record is registered from ``i_shot`` in the launch clock into a pending
register. ``F`` is taken from it when chip 0 leaves the delay line, and
``o_ctx`` takes the whole record in the clock in which chip 0 of lane 0 leaves
the rotator, so ``o_ctx`` changes together with the first ``o_first`` of the
shot. The next launch must not come before that clock, and an assertion
checks it. With the launch spacing of at least 8 * (``ROUND_TRIP`` + N +
``GUARD``) clocks this holds unless the held delay comes within about 100
clocks of the spacing.

Reset
-----

Reset clears the slot sequencer, the fill count of the delay line, the
pointers of the angle queue, the valid flags of the rotator, the NCO
(acc = 32, F = 0) and the flag that marks a chip 0 inside the unit. Sample
data, the delay line contents, the queued angles, the precomputed rotations
and the records need no reset. After reset the first ``DELAY_SAMPLES``
issued samples fill the delay line, and the first output is the first sample
issued after reset.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Clock
     - Step
   * - t
     - Chip samples registered.
   * - t + 1 + j (S), t + 1 + 2j (D)
     - Lane j issued to the delay line.
   * - c
     - Sample leaves the delay line. For lane 0 the NCO steps and takes the
       rotation of the chip at the end of the clock.
   * - c + 1
     - Quadrant step.
   * - c + 2 to c + 17
     - Iterations 0 to 15.
   * - c + 18
     - Gain, two partial sums.
   * - c + 19
     - Gain, final sum.
   * - c + 20
     - Rounding.
   * - c + 21
     - Limit, output register. ``o_valid`` is high in c + 22.

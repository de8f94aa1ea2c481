mth_laser
=========

mth_laser cancels the receive-time part of the laser phase noise. It reads
the chips of an unbalanced interferometer on one converter lane (the aux
lane), tracks the slowly moving part of their phase, and sums the rest from
the code start of every shot. mth_derot adds that sum to the NCO angle of
every sensing lane of the same chip. The interferometer and its assumptions
are given in the interface specification ("Laser correction").

Every step of the unit is exact integer arithmetic, fixed below, so that a
bit-true model predicts every output. The unit contains one small serial
multiplier for the gain and no divider.

Ports
-----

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
     - Shot record, taken in the launch clock. Its ``laser_apply`` bit
       decides an A.
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - Active bank. ``LASER.ENABLE``, ``LASER.BANDWIDTH`` and
       ``LASER.AUX_MIN`` are read in the ``i_valid`` clock of every chip.
   * - ``i_valid``
     - in
     - 1
     - An aux chip is presented by the aux mth_ddc.
   * - ``i_first``
     - in
     - 1
     - The chip is chip 0 of a shot.
   * - ``i_clip``
     - in
     - 1
     - A converter sample of the chip's window was at full scale.
   * - ``i_i``, ``i_q``
     - in
     - ``CHIP_W``
     - Aux chip, two's complement.
   * - ``o_valid``
     - out
     - 1
     - One correction angle, exactly ``LASER_LATENCY`` clocks after the
       ``i_valid`` of its chip.
   * - ``o_first``
     - out
     - 1
     - The angle belongs to chip 0 of a shot.
   * - ``o_angle``
     - out
     - ``NCO_W``
     - Correction angle of the chip, turns times 2^24, modulo one turn.
   * - ``o_locked``
     - out
     - 1
     - Lock indicator, read by mth_timebase to form ``laser_apply``.
   * - ``o_stage``
     - out
     - 2
     - Tracker stage: 0 aid, 1 wide, 2 narrow.
   * - ``o_freq``
     - out
     - 32
     - Tracker frequency f >>> 29, turns per chip times 2^32.
   * - ``o_mag``
     - out
     - 16
     - Magnitude of the latest aux chip.
   * - ``o_verdict_valid``
     - out
     - 1
     - The verdict of a pair is complete (end of its B window).
   * - ``o_verdict_shot``
     - out
     - ``SHOT_W``
     - Shot number of the B of the verdict, held until the next verdict.
   * - ``o_verdict``
     - out
     - 32
     - Trailer word of that pair, held with the shot number.
   * - ``o_degraded``
     - out
     - 1
     - One-clock event: the pair of this verdict is counted as degraded.

Chips are numbered by their ``i_valid`` clocks. Each aux chip gets one
output, in order, whether or not it lies in a shot, so mth_derot can pair
outputs and chips by count.

Phase and magnitude
-------------------

Every chip is vectored by a CORDIC with 18-bit x and y and an 18-bit angle
w in turns times 2^18 that wraps modulo 2^18. It starts from

.. code-block:: text

   I >= 0:   x = I,    y = Q,    w = 0
   I <  0:   x = -I,   y = -Q,   w = -2^17

and runs 16 stages, k = 0 to 15, with the stage rule of mth_phase
(rounding half away from zero, A(k) the table of ``mth_cordic_pkg`` rounded
to 18 bits):

.. code-block:: text

   y < 0:   x' = x - r(y, k),  y' = y + r(x, k),  w' = w - A(k)
   y >= 0:  x' = x + r(y, k),  y' = y - r(x, k),  w' = w + A(k)

The phase a is w / 4 rounded half away from zero, modulo 2^16 (bits
[17:2] of w + 2 - (1 if w < 0)), a 16-bit angle in turns times 2^16. The
magnitude is mag = min(65535, x) with the final x. A chip is skipped when
mag < 16 * ``AUX_MIN`` or ``i_clip`` is set.

Tracker
-------

The tracker keeps a phase p (40 bits, turns times 2^40, modulo one turn), a
frequency f (54 bits, signed, turns per chip times 2^61), a stage and the
lock indicator. It runs on every aux chip from the first after reset, in
shots and between them. With s = 8 + ``LASER.BANDWIDTH`` of the active bank
(10 to 22), the loop shifts are

.. list-table::
   :header-rows: 1

   * - Stage
     - kp
     - ki
   * - 1, wide
     - s - 4
     - 2 s - 7
   * - 2, narrow
     - s
     - 2 s + 1

so that the loop has a damping of 0.707 and a noise bandwidth of
2.25e7 * 2^-s Hz in the narrow stage (5.4 Hz at s = 22, 22 kHz at s = 10)
and 16 times that in the wide stage.

For every chip, with n the clocks since the ``i_valid`` of the previous
chip (saturating at 15, and 8 for the first chip after reset), the unit
computes in this order:

.. code-block:: text

   q   = (p + ((f * n) >>> 24)) mod 2^40               prediction
   e   = (a - q[39:24]) mod 2^16, read as signed         residual
   if stage is 0 or the chip is skipped:  e_used = 0, else e_used = e

   stage 0 (aid):
     d = (a - a_prev) mod 2^16, read as signed
     if the chip and the previous one are not skipped, a previous chip
     exists since reset or since the stage was entered, and n = 8:
       D = D + d,  K = K + 1
     if K reaches 2^14:
       f = clamp(D * 2^31),  p = a * 2^24,  stage = 1,  T = 0
     else:
       p = q
   stage 1 or 2, skipped chip:
     p = q
   stage 1 or 2, chip not skipped:
     p = (q + e * 2^(24 - kp)) mod 2^40
     f = clamp(f + e * 2^(45 - ki))
   stage 1:
     T = T + 1; if T >= 2^(s + 1), stage = 2

   clamp(v) = min(2^53 - 1, max(-2^53, v))
   a_prev = a

D and K are cleared when stage 0 is entered, and the chip whose window end
returns the tracker to stage 0 is not a previous chip of the aid. The stage and the shifts used
for a chip are those before the chip. Every chip of the wide stage counts in
T, skipped or not. A change of ``LASER.BANDWIDTH`` in the wide stage moves
the end of the stage with it, and a T already past the new end ends the
stage at the next chip.

Lock indicator
~~~~~~~~~~~~~~

The lock indicator waits for the narrow loop to settle. It is set only
after a dwell of R = 3 * 2^(s+1) chips in the narrow stage, three time
constants of the narrow loop, in which every window held its mean residual
below the lock limit.

In stages 1 and 2 each chip adds to a window sum W: 2^14 for a skipped chip
and ``|e|`` otherwise (``|e|`` of -2^15 is 2^15). After 2^10 chips the window ends
and W and its chip count return to 0. In stage 2 each chip, skipped or not,
adds 1 to the dwell count C, which saturates at R. At the end of a window,
with the stage before the chip and C counting the chip:

.. code-block:: text

   W >= 2^23:                       stage = 0 (D and K cleared), locked = 0
   stage 2 and W >= 2^22:           locked = 0, C = 0
   stage 2 and W < 2^22 and C = R:  locked = 1
   otherwise:                       locked = 0

The window is judged after the tracker steps of its last chip. When the
same chip ends the wide stage, a return to stage 0 takes precedence. The
window restarts when stage 1 is entered. In stage 0 the window is held at 0
and locked is 0. So the tracker reads locked once its narrow loop has held a
mean residual below 1/16 turn over every window of the dwell, and it starts
again from the aid when the mean reaches 1/8 turn, which a window in which
more than half the chips are skipped does too.

C returns to 0 with the chip that ends the wide stage, with a window of
stage 2 whose W is 2^22 or more, and with a chip of stage 2 that reads a
``LASER.BANDWIDTH`` other than that of the previous chip or a
``LASER.ENABLE`` of 1 where the previous chip read 0. Such a chip also sets
locked = 0, whatever its window gives. The first chip after reset is compared with
``BANDWIDTH`` 0 and ``ENABLE`` 0. A change in stage 0 or 1 does nothing more
than the tracker rules above, because the dwell starts with the narrow
stage.

Counting the first chip after reset as chip 0, with chips 8 clocks apart and
none skipped, the aid ends with chip 16,384, the wide stage with chip
16,384 + 2^(s+1), and the dwell with chip 16,384 + 2^(s+3), which also ends
a window. A tracker that holds its residual below the lock limit from there
shows ``o_locked`` first with chip 2^(s+3) + 16,384 (24,576 at
``BANDWIDTH`` 2 and 33,570,816 at 14). A change that restarts the dwell in
stage 2 sets ``o_locked`` again at the first window end at least R chips
later, or exactly R chips after a window that failed the limit.

Shots and the sum
-----------------

In the launch clock of an A, the unit records the shot's ``LASER.ENABLE``,
``LASER.GAIN``, window and pair number, and takes the decision of the pair
from the record: the pair is *applied* when ``laser_apply`` is 1. mth_timebase
forms that bit from ``LASER.ENABLE``, ``o_locked``, the frequency average
and the change of ``LASER`` at the A (interface specification, "Laser
correction") of the clock before the launch clock, and uses it for the held
frequency too, so the unit does not read its own lock indicator for the
decision. A B takes the decision of
its A when ``after_a`` of its record is 1, which mth_timebase sets when the
previous launch was the A of its pair in the same origin, and its own
``laser_apply`` is not read. Otherwise (a B without its A) it is not
applied and gets no verdict.

A B with its A takes the ``LASER.ENABLE``, ``LASER.GAIN`` and decision of
its A, and its window and shot number from its own record.

At a chip with ``i_first`` the shot of the latest launch becomes current and
its sum restarts. A launch in the ``i_valid`` clock of a chip 0 counts for
that chip. A launch must not fall in the 10 clocks after it, which holds
because mth_ddc presents chip 0 well after its launch and launches are a
shot apart. With G =
``LASER.GAIN`` (unsigned, 1024 is 1.0) the correction of chip m of the shot
is

.. code-block:: text

   phi(m) = (phi(m-1) + G * e_used(m)) mod 2^26,  phi(-1) = 0
   o_angle = phi(m) >> 2   if the shot is applied, else 0

in turns times 2^26 and 2^24. Before the first chip 0 after reset, and in
every chip of a shot that is not applied, ``o_angle`` is 0, so mth_derot
then rotates exactly as without the correction.

Window, verdict and trailer
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The window of a shot is its chips 0 to ``BIN_OFFSET`` + ``BINS`` + N - 2,
which are the chips that reach its bins, with the fields of the shot's
bank. It ends at its last chip, or at the next chip 0 if that comes first,
which then belongs to the next window only. In the window the unit counts
skipped chips, saturating at 4,095, and notes whether ``o_locked`` was 0
at any of its chips, taken after the chip's own tracker step as it is shown
with the chip's ``o_valid``.

When the window of a B that has its A ends, the unit presents the pair's
verdict for one clock with ``o_verdict_valid``, and holds the shot number
of the B and the trailer word until the next verdict:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [0]
     - ENABLED, ``LASER.ENABLE`` of the pair's bank.
   * - [1]
     - APPLIED, ``laser_apply`` of the A record, the correction was applied
       to A and B.
   * - [2]
     - DEGRADED, ENABLED and any of: not APPLIED, LOCK_LOST, a skipped chip
       in either window.
   * - [3]
     - LOCK_LOST, ``o_locked`` was 0 in a chip of either window.
   * - [15:4]
     - Skipped chips in the window of A.
   * - [27:16]
     - Skipped chips in the window of B.
   * - [31:28]
     - 0.

The skip counts and LOCK_LOST are given whether or not the correction is
enabled. ``o_degraded`` is raised with ``o_verdict_valid`` when DEGRADED is
set, so an enabled pair that was not applied (the tracker unlocked or the
average not settled at its A launch) is DEGRADED and counted once as event
13. Verdicts are given for every pair whose A and B were launched, also for
a pair that a later unit discards.

An assertion at the end of mth_laser keeps the record bits of the latest
four launches and traces every verdict to the launch before its B, which
must be an A. APPLIED must equal that A's ``laser_apply``. Another checks
at every A launch with ``laser_apply`` that ``o_locked`` was 1 in the clock
before and that the chips since the start of its dwell, counted apart from
C, reached R at the ``BANDWIDTH`` of the A's record.

The window of A counts only when the A was the current shot just before
its B. An A whose chip 0 never came, because a later launch cancelled its
start, has no window, so the verdict reads 0 skipped chips in A and takes
LOCK_LOST from the window of B alone.

Reset
-----

Reset returns the stage to 0, clears p, f, D, K, T, C, W, the lock indicator,
the ``BANDWIDTH`` and ``ENABLE`` of the previous chip,
the shot state, the held verdict (shot 0, word 0) and the magnitude of the
latest aux chip (``o_mag`` reads 0), and ``o_angle`` is 0
until the next chip 0 of an applied pair.

Timing
------

``LASER_LATENCY`` is the same for every chip and below the clocks from the
``i_valid`` of a sensing chip to the NCO step of its lane 0 in mth_derot, so
the angle of chip m is queued before mth_derot needs it. The CORDIC is
folded over the 8 clocks of a chip, and adds wider than 32 bits are split
over two clocks of the fold. The tracker update of one chip completes
before that of the next begins, which the minimum of 8 clocks between aux
chips allows.

``o_locked`` changes in the clock of the ``o_valid`` of the chip that
changes it, and mth_timebase forms ``laser_apply`` of an A from ``o_locked``
of the clock before the launch clock. ``o_mag`` changes 9 clocks after the ``i_valid`` of its
chip, ``o_stage`` and ``o_freq`` 11 clocks after it. A verdict is presented 12 clocks after the
``i_valid`` of the chip that ends the window.

Pipeline
~~~~~~~~

``LASER_LATENCY`` is 15 clocks. The steps of a chip are placed in the clocks
after its ``i_valid`` as follows:

.. list-table::
   :header-rows: 1

   * - Clock
     - Step
   * - 0
     - CORDIC stages 0 and 1, straight from ``i_i`` and ``i_q``.
   * - 1 to 7
     - CORDIC stages 2 to 15, two per clock.
   * - 3 to 7
     - Prediction q. The terms 8 f, f, 2 f and 4 f of f * n (n = 8 + j) are
       added to p, each over two 32-bit halves, the high half one clock after
       the low half.
   * - 8
     - Phase, magnitude, skip, residual e (d in stage 0), loop shifts.
   * - 9
     - Low halves of p and f, aid or window sum, counters.
   * - 10
     - High halves of p and f with the clamp, stage and lock indicator.
   * - 11
     - Window and verdict of the shot. At a chip 0 the shot becomes current
       here, and the gain steps before it take G from the launch.
   * - 9 to 14
     - G * e_used into phi, two gain bits per clock.
   * - 15
     - ``o_valid`` with ``o_angle``, and ``o_locked`` of the chip.

The CORDIC with the phase and magnitude steps of clock 8 sits in the
submodule mth_laser_vector, which takes the fold step from the chip tokens
of mth_laser. A chip with negative I is not negated. Its x and y run through the stages
with the decision mirrored (y > 0 in place of y < 0), which gives exactly
-x and -y of the stage rule above because the rounding is odd-symmetric, and x
is negated for the magnitude. Because ``i_i`` and ``i_q`` feed the first two
stages in their own clock, they must come straight from registers, as the
outputs of mth_ddc do.

p is kept as the upper 40 bits of a 64-bit sum whose lower 24 bits hold the
fraction of (f * n) >>> 24, and they are cleared when p is written. The aid
sum D and count K share their registers with W and its chip count, because
stage 0 holds the window at 0. T and C share one 25-bit register, because T
is used in stage 1 only and C in stage 2 only. R is formed from
``BANDWIDTH`` in clock 8 and compared with the count in clocks 9 and 10.

mth_derot steps the NCO of lane 0 about 62 clocks after the ``i_valid`` of a
sensing chip, so the correction angle arrives 47 clocks ahead of its use when
the aux chip and the sensing chips share their ``i_valid`` clock.
